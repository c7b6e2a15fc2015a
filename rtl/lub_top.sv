`include "lub_assert.svh"

module lub_top
  import lub_pkg::*;
#(
    parameter bit MCAST_EN  = 1'b1,
    parameter bit SHAPER_EN = 1'b1,
    parameter bit HIST_EN   = 1'b1,
    parameter bit PREEMPT_EN = 1'b1,
    parameter bit GATE_EN    = 1'b1
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // time of day in nanoseconds
    input  logic [       TOD_W-1:0]                  tod_i,
    // radio-unit ports
    input  logic [      NUM_RU-1:0][  RU_DATA_W-1:0] ru_s_tdata_i,
    input  logic [      NUM_RU-1:0][RU_DATA_W/8-1:0] ru_s_tkeep_i,
    input  logic [      NUM_RU-1:0]                  ru_s_tlast_i,
    input  logic [      NUM_RU-1:0]                  ru_s_tuser_i,
    input  logic [      NUM_RU-1:0]                  ru_s_tvalid_i,
    output logic [      NUM_RU-1:0]                  ru_s_tready_o,
    output logic [      NUM_RU-1:0][  RU_DATA_W-1:0] ru_m_tdata_o,
    output logic [      NUM_RU-1:0][RU_DATA_W/8-1:0] ru_m_tkeep_o,
    output logic [      NUM_RU-1:0]                  ru_m_tlast_o,
    output logic [      NUM_RU-1:0][ RES_TIME_W-1:0] ru_m_tuser_o,
    output logic [      NUM_RU-1:0]                  ru_m_tvalid_o,
    input  logic [      NUM_RU-1:0]                  ru_m_tready_i,
    output logic [      NUM_RU-1:0][  RU_DATA_W-1:0] ru_pm_tdata_o,
    output logic [      NUM_RU-1:0][RU_DATA_W/8-1:0] ru_pm_tkeep_o,
    output logic [      NUM_RU-1:0]                  ru_pm_tlast_o,
    output logic [      NUM_RU-1:0][ RES_TIME_W-1:0] ru_pm_tuser_o,
    output logic [      NUM_RU-1:0]                  ru_pm_tvalid_o,
    input  logic [      NUM_RU-1:0]                  ru_pm_tready_i,
    input  logic [      NUM_RU-1:0][  NUM_PRIOS-1:0] ru_pause_i,
    output logic [      NUM_RU-1:0][  NUM_PRIOS-1:0] ru_xoff_o,
    output logic [      NUM_RU-1:0]                  ru_hold_o,
    // distributed-unit ports
    input  logic [      NUM_DU-1:0][  DU_DATA_W-1:0] du_s_tdata_i,
    input  logic [      NUM_DU-1:0][DU_DATA_W/8-1:0] du_s_tkeep_i,
    input  logic [      NUM_DU-1:0]                  du_s_tlast_i,
    input  logic [      NUM_DU-1:0]                  du_s_tuser_i,
    input  logic [      NUM_DU-1:0]                  du_s_tvalid_i,
    output logic [      NUM_DU-1:0]                  du_s_tready_o,
    output logic [      NUM_DU-1:0][  DU_DATA_W-1:0] du_m_tdata_o,
    output logic [      NUM_DU-1:0][DU_DATA_W/8-1:0] du_m_tkeep_o,
    output logic [      NUM_DU-1:0]                  du_m_tlast_o,
    output logic [      NUM_DU-1:0][ RES_TIME_W-1:0] du_m_tuser_o,
    output logic [      NUM_DU-1:0]                  du_m_tvalid_o,
    input  logic [      NUM_DU-1:0]                  du_m_tready_i,
    output logic [      NUM_DU-1:0][  DU_DATA_W-1:0] du_pm_tdata_o,
    output logic [      NUM_DU-1:0][DU_DATA_W/8-1:0] du_pm_tkeep_o,
    output logic [      NUM_DU-1:0]                  du_pm_tlast_o,
    output logic [      NUM_DU-1:0][ RES_TIME_W-1:0] du_pm_tuser_o,
    output logic [      NUM_DU-1:0]                  du_pm_tvalid_o,
    input  logic [      NUM_DU-1:0]                  du_pm_tready_i,
    input  logic [      NUM_DU-1:0][  NUM_PRIOS-1:0] du_pause_i,
    output logic [      NUM_DU-1:0][  NUM_PRIOS-1:0] du_xoff_o,
    output logic [      NUM_DU-1:0]                  du_hold_o,
    // registers
    input  logic                                     pclk_i,
    input  logic                                     presetn_i,
    input  logic                                     psel_i,
    input  logic                                     penable_i,
    input  logic                                     pwrite_i,
    input  logic [  APB_ADDR_W-1:0]                  paddr_i,
    input  logic [  APB_DATA_W-1:0]                  pwdata_i,
    input  logic [APB_DATA_W/8-1:0]                  pstrb_i,
    input  logic [             2:0]                  pprot_i,
    output logic                                     pready_o,
    output logic [  APB_DATA_W-1:0]                  prdata_o,
    output logic                                     pslverr_o,
    output logic                                     irq_o
);

  localparam int unsigned UL_NQ = NUM_UL_QUEUES;
  localparam int unsigned DL_NQ = NUM_DL_QUEUES;
  localparam int unsigned UL_LQ_W = $clog2(UL_NQ);
  localparam int unsigned DL_LQ_W = $clog2(DL_NQ);

  // core reset
  logic core_rst_n;

  lub_reset_sync u_core_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(core_rst_n)
  );

  // registers and configuration
  logic                                               init_done;
  logic            [       TS_W-1:0]                  now;
  logic            [           15:0]                  flow_ethertype;
  logic            [  NUM_PRIOS-1:0]                  lossless;
  lub_port_cfg_t   [  NUM_PORTS-1:0]                  port_cfg;
  lub_queue_cfg_t  [ NUM_QUEUES-1:0]                  queue_cfg;
  lub_pp_cfg_t     [     NUM_PP-1:0]                  pp_cfg;
  lub_partition_t                                     part_shadow;
  lub_partition_t                                     part_target;
  logic                                               part_load;
  logic                                               part_pending;
  logic            [ NUM_QUEUES-1:0]                  queue_min_pending;
  logic            [NUM_RGROUPS-1:0]                  resv_pending;
  logic            [  NUM_PORTS-1:0]                  port_enable_shadow;
  logic            [ NUM_QUEUES-1:0]                  queue_enable_shadow;
  lub_mc_groups_t                                     mc_groups_shadow;
  logic            [            1:0][  NUM_PORTS-1:0] port_enable;
  logic            [ NUM_QUEUES-1:0]                  queue_enable;
  lub_mc_groups_t  [            1:0]                  mc_groups;

  // staging and commit
  logic                                               stage_valid;
  lub_stage_req_t                                     stage_req;
  logic                                               stage_busy;
  logic                                               stage_done;
  lub_stage_err_e                                     stage_err;
  logic            [  STAGE_LOG_W:0]                  log_count;
  logic            [  NUM_PORTS-1:0]                  staged_ports;
  logic            [STAGE_LOG_W-1:0]                  log_rd_idx;
  logic                                               log_rd_pcp;
  lub_flow_key_t                                      log_rd_key;
  lub_dest_t                                          log_rd_old;
  logic                                               log_rd_old_valid;
  lub_dest_t                                          log_rd_new;
  logic                                               log_rd_new_valid;
  logic                                               commit_pending;
  logic                                               replay;
  logic                                               replay_done;
  logic                                               commit_valid;
  lub_commit_req_t                                    commit_req;
  logic                                               commit_busy;
  logic                                               commit_checking;
  lub_commit_err_e                                    commit_err;
  lub_over_e                                          commit_over;
  logic            [            6:0]                  commit_over_idx;
  lub_epoch_t                                         epoch;
  lub_epoch_t                                         commit_epoch;
  lub_epoch_t                                         applied_epoch;
  logic                                               commit_error_event;
  logic                                               applied_event;
  logic            [  NUM_PORTS-1:0][           15:0] cross_time;

  // ingress
  logic            [  NUM_PORTS-1:0]                  rx_cell_valid;
  lub_cell_t       [  NUM_PORTS-1:0]                  rx_cell;
  logic            [  NUM_PORTS-1:0]                  rx_cell_ready;
  logic            [  NUM_PORTS-1:0]                  rx_sof;
  lub_epoch_t      [  NUM_PORTS-1:0]                  rx_sof_epoch;
  logic            [  NUM_PORTS-1:0]                  rx_eof;
  lub_rx_status_e  [  NUM_PORTS-1:0]                  rx_eof_status;
  logic            [  NUM_PORTS-1:0][FRAME_LEN_W-1:0] rx_eof_len;
  logic            [   NUM_DIRS-1:0]                  merge_valid;
  lub_cell_t       [   NUM_DIRS-1:0]                  merge_cell;
  logic            [   NUM_DIRS-1:0]                  merge_ready;
  logic            [   NUM_DIRS-1:0]                  cls_valid;
  lub_cell_t       [   NUM_DIRS-1:0]                  cls_cell;
  lub_cls_res_t    [   NUM_DIRS-1:0]                  cls_res;
  logic            [   NUM_DIRS-1:0]                  cls_ready;
  logic                                               cls_init_done;

  // admission, allocation and buffer
  logic            [   NUM_DIRS-1:0]                  alloc_valid;
  lub_ptr_t        [   NUM_DIRS-1:0]                  alloc_ptr;
  logic            [   NUM_DIRS-1:0]                  alloc_take;
  logic            [   NUM_DIRS-1:0]                  wr_valid;
  lub_ptr_t        [   NUM_DIRS-1:0]                  wr_ptr;
  logic            [   NUM_DIRS-1:0][     CELL_W-1:0] wr_data;
  logic            [   NUM_DIRS-1:0]                  wr_ready;
  logic            [   NUM_DIRS-1:0]                  ev_valid;
  lub_cell_ev_t    [   NUM_DIRS-1:0]                  ev;
  logic            [ 2*NUM_DIRS-1:0]                  rel_valid;
  lub_charge_t     [ 2*NUM_DIRS-1:0]                  rel_charge;
  logic            [ 2*NUM_DIRS-1:0]                  free_valid;
  lub_ptr_t        [ 2*NUM_DIRS-1:0]                  free_ptr;
  lub_cnt_t                                           free_count;
  logic            [  NUM_BANKS-1:0]                  read_banks;
  logic            [   NUM_DIRS-1:0]                  rd_valid;
  lub_ptr_t        [   NUM_DIRS-1:0]                  rd_ptr;
  logic            [   NUM_DIRS-1:0]                  rd_lossless;
  lub_port_t       [   NUM_DIRS-1:0]                  rd_tag;
  logic            [   NUM_DIRS-1:0]                  rd_ready;
  logic            [   NUM_DIRS-1:0]                  rdata_valid;
  lub_port_t       [   NUM_DIRS-1:0]                  rdata_tag;
  logic            [   NUM_DIRS-1:0][     CELL_W-1:0] rdata;
  logic            [  NUM_PORTS-1:0][  NUM_PRIOS-1:0] xoff;
  lub_cnt_t        [ NUM_QUEUES-1:0]                  queue_cells;
  lub_cnt_t        [  NUM_POOLS-1:0]                  pool_used;
  lub_cnt_t                                           headroom_used;
  lub_cnt_t        [     NUM_PP-1:0]                  pp_cells;
  lub_cnt_t        [     NUM_PP-1:0]                  pp_headroom;
  lub_cnt_t                                           charged_cells;
  logic                                               lossless_drop;

  // multicast copy budgets
  lub_copy_cfg_t   [     NUM_RU-1:0]                  copy_cfg;
  logic            [     NUM_RU-1:0]                  copy_rel_valid;
  lub_copy_t       [     NUM_RU-1:0]                  copy_rel;
  lub_cnt_t                                           mc_cells;
  lub_copies_t                                        copy_status;

  // queues and egress, per direction
  logic            [   NUM_DIRS-1:0]                  qm_init_done;
  logic            [      UL_NQ-1:0]                  ul_head_valid;
  lub_frame_t      [      UL_NQ-1:0]                  ul_head;
  logic            [      DL_NQ-1:0]                  dl_head_valid;
  lub_frame_t      [      DL_NQ-1:0]                  dl_head;
  logic                                               ul_pop_valid;
  logic            [    UL_LQ_W-1:0]                  ul_pop_queue;
  logic                                               dl_pop_valid;
  logic            [    DL_LQ_W-1:0]                  dl_pop_queue;
  logic            [   NUM_DIRS-1:0]                  chain_rd_valid;
  lub_ptr_t        [   NUM_DIRS-1:0]                  chain_rd_ptr;
  lub_chain_t      [   NUM_DIRS-1:0]                  chain_rd_data;
  logic            [   NUM_DIRS-1:0]                  tx_rel_valid;
  lub_release_t    [   NUM_DIRS-1:0]                  tx_rel;
  logic            [   NUM_DIRS-1:0][     NUM_RU-1:0] tx_rel_members;
  logic            [   NUM_DIRS-1:0]                  ret_valid;
  lub_frame_t      [   NUM_DIRS-1:0]                  ret_frame;
  logic            [   NUM_DIRS-1:0]                  flush_valid;
  lub_queue_t      [   NUM_DIRS-1:0]                  flush_queue;
  logic            [   NUM_DIRS-1:0]                  flush_ready;
  logic            [   NUM_DIRS-1:0]                  walker_idle;
  lub_hold_t       [   NUM_DIRS-1:0][  NUM_HOLDS-1:0] hold;
  logic            [   NUM_DIRS-1:0][  NUM_HOLDS-1:0] hold_release;
  logic            [   NUM_DIRS-1:0][  NUM_HOLDS-1:0] hold_parked;
  logic            [   NUM_DIRS-1:0]                  done_valid;
  lub_port_t       [   NUM_DIRS-1:0]                  done_port;
  lub_epoch_t      [   NUM_DIRS-1:0]                  done_epoch;
  lub_queue_t      [   NUM_DIRS-1:0]                  done_queue;
  logic            [   NUM_DIRS-1:0]                  done_drop;
  logic            [   NUM_DIRS-1:0]                  done_queue_valid;
  logic            [   NUM_DIRS-1:0]                  done_lossless;
  logic            [   NUM_DIRS-1:0][FRAME_LEN_W-1:0] done_len;
  logic            [ NUM_QUEUES-1:0][           15:0] enq_frames;
  logic            [ NUM_QUEUES-1:0][           15:0] deq_frames;
  logic            [ NUM_QUEUES-1:0][            1:0] out_events;
  logic            [   NUM_DIRS-1:0]                  pop_valid;
  lub_queue_t      [   NUM_DIRS-1:0]                  pop_queue;
  logic            [ NUM_QUEUES-1:0][           15:0] queue_frames;
  lub_cnt_t        [   NUM_DIRS-1:0]                  cells_held;

  // scheduling
  logic            [  NUM_PORTS-1:0]                  sel_valid;
  logic            [  NUM_PORTS-1:0][     PRIO_W-1:0] sel_prio;
  logic            [  NUM_PORTS-1:0]                  sel_strict;
  logic            [  NUM_PORTS-1:0]                  sel_ready;
  logic            [  NUM_PORTS-1:0][NUM_STREAMS-1:0] lookahead_ok;
  lub_stream_e     [  NUM_PORTS-1:0]                  sel_stream;
  logic            [ NUM_QUEUES-1:0][NUM_STREAMS-1:0] queue_busy;
  logic            [  NUM_PORTS-1:0]                  egress_open;
  logic            [ NUM_QUEUES-1:0]                  sel_room;
  logic            [ NUM_QUEUES-1:0]                  head_valid;
  logic            [ NUM_QUEUES-1:0][FRAME_LEN_W-1:0] head_len;
  logic            [  NUM_PORTS-1:0][  NUM_PRIOS-1:0] pause_q;
  logic            [  NUM_PORTS-1:0]                  port_enable_now;
  logic            [  NUM_PORTS-1:0]                  boundary;
  logic            [  NUM_PORTS-1:0][NUM_STREAMS-1:0]                  txf_valid;
  logic            [  NUM_PORTS-1:0][NUM_STREAMS-1:0][FRAME_LEN_W-1:0] txf_len;
  logic            [  NUM_PORTS-1:0][NUM_STREAMS-1:0][     PRIO_W-1:0] txf_prio;
  logic            [  NUM_PORTS-1:0][NUM_STREAMS-1:0][     PRIO_W-1:0] txf_cls;
  logic            [  NUM_PORTS-1:0][NUM_STREAMS-1:0][ RES_TIME_W-1:0] txf_res_time;

  // time-aware gates
  logic                                               gate_init_done;
  lub_gate_view_t  [  NUM_PORTS-1:0]                  gate_view;
  logic            [  NUM_PORTS-1:0]                  gate_hold;
  logic            [  NUM_PORTS-1:0]                  gate_overrun;
  logic            [            3:0]                  gate_event;
  lub_gate_req_t                                      gate_req;
  logic                                               gate_rsp_valid;
  logic            [ APB_DATA_W-1:0]                  gate_rsp_rdata;
  logic                                               gate_rsp_err;
  logic            [  NUM_PORTS-1:0][  NUM_PRIOS-1:0] pause_or_closed;
  logic            [  NUM_PORTS-1:0][            7:0] wire_overhead;

  // Pause states are registered on entry for the schedulers, and the transmit units register
  // theirs alike, so a change takes effect one cycle later on both sides.
  always_ff @(posedge clk_i or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pause_q <= '0;
    end else begin
      pause_q <= {du_pause_i, ru_pause_i};
    end
  end

  // a closed gate makes its queue ineligible, as a received pause does
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      wire_overhead[p] = port_cfg[p].wire_overhead;
      for (int q = 0; q < NUM_PRIOS; q++) begin
        pause_or_closed[p][q] = pause_q[p][q] || (gate_view[p].check && !gate_view[p].open[q]);
      end
    end
  end

  assign ru_hold_o = gate_hold[NUM_RU-1:0];
  assign du_hold_o = gate_hold[NUM_PORTS-1:NUM_RU];

  // port enables in force for egress follow the current epoch
  assign port_enable_now = port_enable[epoch[0]];

  // selections in queue numbers
  assign pop_valid[DIR_UL] = ul_pop_valid;
  assign pop_queue[DIR_UL] = lub_queue_t'(ul_pop_queue) + lub_queue_t'(NUM_DL_QUEUES);
  assign pop_valid[DIR_DL] = dl_pop_valid;
  assign pop_queue[DIR_DL] = lub_queue_t'(dl_pop_queue);
  assign ru_xoff_o = xoff[NUM_RU-1:0];
  assign du_xoff_o = xoff[NUM_PORTS-1:NUM_RU];

  always_comb begin
    for (int q = 0; q < int'(DL_NQ); q++) begin
      head_valid[q] = dl_head_valid[q];
      head_len[q]   = dl_head[q].desc.len;
    end
    for (int q = 0; q < int'(UL_NQ); q++) begin
      head_valid[DL_NQ+q] = ul_head_valid[q];
      head_len[DL_NQ+q]   = ul_head[q].desc.len;
    end
  end

  // ingress ports
  for (genvar p = 0; p < NUM_RU; p++) begin : g_ru_rx
    lub_rx #(
        .DATA_W(RU_DATA_W),
        .PORT  (lub_port_t'(p))
    ) u_rx (
        .clk_i           (clk_i),
        .rst_ni          (core_rst_n),
        .init_done_i     (init_done),
        .now_i           (now),
        .epoch_i         (epoch),
        .flow_ethertype_i(flow_ethertype),
        .port_cfg_i      (port_cfg[p]),
        .s_tdata_i       (ru_s_tdata_i[p]),
        .s_tkeep_i       (ru_s_tkeep_i[p]),
        .s_tlast_i       (ru_s_tlast_i[p]),
        .s_tuser_i       (ru_s_tuser_i[p]),
        .s_tvalid_i      (ru_s_tvalid_i[p]),
        .s_tready_o      (ru_s_tready_o[p]),
        .cell_valid_o    (rx_cell_valid[p]),
        .cell_o          (rx_cell[p]),
        .cell_ready_i    (rx_cell_ready[p]),
        .sof_o           (rx_sof[p]),
        .sof_epoch_o     (rx_sof_epoch[p]),
        .eof_o           (rx_eof[p]),
        .eof_status_o    (rx_eof_status[p]),
        .eof_len_o       (rx_eof_len[p])
    );
  end

  for (genvar p = 0; p < NUM_DU; p++) begin : g_du_rx
    lub_rx #(
        .DATA_W(DU_DATA_W),
        .PORT  (lub_port_t'(NUM_RU + p))
    ) u_rx (
        .clk_i           (clk_i),
        .rst_ni          (core_rst_n),
        .init_done_i     (init_done),
        .now_i           (now),
        .epoch_i         (epoch),
        .flow_ethertype_i(flow_ethertype),
        .port_cfg_i      (port_cfg[NUM_RU+p]),
        .s_tdata_i       (du_s_tdata_i[p]),
        .s_tkeep_i       (du_s_tkeep_i[p]),
        .s_tlast_i       (du_s_tlast_i[p]),
        .s_tuser_i       (du_s_tuser_i[p]),
        .s_tvalid_i      (du_s_tvalid_i[p]),
        .s_tready_o      (du_s_tready_o[p]),
        .cell_valid_o    (rx_cell_valid[NUM_RU+p]),
        .cell_o          (rx_cell[NUM_RU+p]),
        .cell_ready_i    (rx_cell_ready[NUM_RU+p]),
        .sof_o           (rx_sof[NUM_RU+p]),
        .sof_epoch_o     (rx_sof_epoch[NUM_RU+p]),
        .eof_o           (rx_eof[NUM_RU+p]),
        .eof_status_o    (rx_eof_status[NUM_RU+p]),
        .eof_len_o       (rx_eof_len[NUM_RU+p])
    );
  end

  // merge, one per direction
  lub_merge #(
      .NUM_IN(NUM_RU)
  ) u_merge_ul (
      .clk_i      (clk_i),
      .rst_ni     (core_rst_n),
      .in_valid_i (rx_cell_valid[NUM_RU-1:0]),
      .in_cell_i  (rx_cell[NUM_RU-1:0]),
      .in_ready_o (rx_cell_ready[NUM_RU-1:0]),
      .out_valid_o(merge_valid[DIR_UL]),
      .out_cell_o (merge_cell[DIR_UL]),
      .out_ready_i(merge_ready[DIR_UL])
  );

  lub_merge #(
      .NUM_IN(NUM_DU)
  ) u_merge_dl (
      .clk_i      (clk_i),
      .rst_ni     (core_rst_n),
      .in_valid_i (rx_cell_valid[NUM_PORTS-1:NUM_RU]),
      .in_cell_i  (rx_cell[NUM_PORTS-1:NUM_RU]),
      .in_ready_o (rx_cell_ready[NUM_PORTS-1:NUM_RU]),
      .out_valid_o(merge_valid[DIR_DL]),
      .out_cell_o (merge_cell[DIR_DL]),
      .out_ready_i(merge_ready[DIR_DL])
  );

  // classification
  lub_cls u_cls (
      .clk_i             (clk_i),
      .rst_ni            (core_rst_n),
      .init_done_o       (cls_init_done),
      .epoch_i           (epoch),
      .in_valid_i        (merge_valid),
      .in_cell_i         (merge_cell),
      .in_ready_o        (merge_ready),
      .out_valid_o       (cls_valid),
      .out_cell_o        (cls_cell),
      .out_res_o         (cls_res),
      .out_ready_i       (cls_ready),
      .stage_valid_i     (stage_valid),
      .stage_req_i       (stage_req),
      .stage_busy_o      (stage_busy),
      .stage_done_o      (stage_done),
      .stage_err_o       (stage_err),
      .log_count_o       (log_count),
      .staged_ports_o    (staged_ports),
      .log_rd_idx_i      (log_rd_idx),
      .log_rd_pcp_o      (log_rd_pcp),
      .log_rd_key_o      (log_rd_key),
      .log_rd_old_o      (log_rd_old),
      .log_rd_old_valid_o(log_rd_old_valid),
      .log_rd_new_o      (log_rd_new),
      .log_rd_new_valid_o(log_rd_new_valid),
      .commit_pending_i  (commit_pending),
      .replay_i          (replay),
      .replay_done_o     (replay_done)
  );

  // admission
  lub_adm #(
      .MCAST_EN(MCAST_EN)
  ) u_adm (
      .clk_i              (clk_i),
      .rst_ni             (core_rst_n),
      .in_valid_i         (cls_valid),
      .in_cell_i          (cls_cell),
      .in_res_i           (cls_res),
      .in_ready_o         (cls_ready),
      .alloc_valid_i      (alloc_valid),
      .alloc_ptr_i        (alloc_ptr),
      .alloc_take_o       (alloc_take),
      .wr_valid_o         (wr_valid),
      .wr_ptr_o           (wr_ptr),
      .wr_data_o          (wr_data),
      .wr_ready_i         (wr_ready),
      .ev_valid_o         (ev_valid),
      .ev_o               (ev),
      .rel_valid_i        (rel_valid),
      .rel_charge_i       (rel_charge),
      .lossless_i         (lossless),
      .queue_cfg_i        (queue_cfg),
      .pp_cfg_i           (pp_cfg),
      .epoch_bank_i       (epoch[0]),
      .port_enable_i      (port_enable),
      .queue_enable_i     (queue_enable),
      .mc_groups_i        (mc_groups),
      .copy_cfg_i         (copy_cfg),
      .copy_rel_valid_i   (copy_rel_valid),
      .copy_rel_i         (copy_rel),
      .part_target_i      (part_target),
      .part_load_i        (part_load),
      .part_pending_o     (part_pending),
      .queue_min_pending_o(queue_min_pending),
      .resv_pending_o     (resv_pending),
      .xoff_o             (xoff),
      .queue_cells_o      (queue_cells),
      .pool_used_o        (pool_used),
      .headroom_used_o    (headroom_used),
      .pp_cells_o         (pp_cells),
      .pp_headroom_o      (pp_headroom),
      .charged_cells_o    (charged_cells),
      .mc_cells_o         (mc_cells),
      .copy_status_o      (copy_status),
      .lossless_drop_o    (lossless_drop)
  );

  // allocation
  lub_alloc u_alloc (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_n),
      .gnt_valid_o (alloc_valid),
      .gnt_ptr_o   (alloc_ptr),
      .gnt_take_i  (alloc_take),
      .read_banks_i(read_banks),
      .free_valid_i(free_valid),
      .free_ptr_i  (free_ptr),
      .free_count_o(free_count)
  );

  // buffer
  lub_buf u_buf (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .gnt_valid_i  (alloc_valid),
      .gnt_ptr_i    (alloc_ptr),
      .wr_valid_i   (wr_valid),
      .wr_ptr_i     (wr_ptr),
      .wr_data_i    (wr_data),
      .wr_ready_o   (wr_ready),
      .rd_valid_i   (rd_valid),
      .rd_ptr_i     (rd_ptr),
      .rd_lossless_i(rd_lossless),
      .rd_tag_i     (rd_tag),
      .rd_ready_o   (rd_ready),
      .rdata_valid_o(rdata_valid),
      .rdata_tag_o  (rdata_tag),
      .rdata_o      (rdata),
      .read_banks_o (read_banks)
  );

  // uplink queues, egress on the distributed-unit ports
  lub_qm #(
      .NUM_OUT   (NUM_DU),
      .QUEUE_BASE(NUM_DL_QUEUES),
      .MCAST_EN  (1'b0)
  ) u_qm_ul (
      .clk_i             (clk_i),
      .rst_ni            (core_rst_n),
      .init_done_o       (qm_init_done[DIR_UL]),
      .ev_valid_i        (ev_valid[DIR_UL]),
      .ev_i              (ev[DIR_UL]),
      .head_valid_o      (ul_head_valid),
      .head_o            (ul_head),
      .pop_valid_i       (ul_pop_valid),
      .pop_queue_i       (ul_pop_queue),
      .chain_rd_valid_i  (chain_rd_valid[DIR_UL]),
      .chain_rd_ptr_i    (chain_rd_ptr[DIR_UL]),
      .chain_rd_data_o   (chain_rd_data[DIR_UL]),
      .rel_valid_i       (tx_rel_valid[DIR_UL]),
      .rel_i             (tx_rel[DIR_UL]),
      .rel_members_i     (tx_rel_members[DIR_UL]),
      .ret_valid_i       (ret_valid[DIR_UL]),
      .ret_frame_i       (ret_frame[DIR_UL]),
      .free_valid_o      (free_valid[2*DIR_UL+:2]),
      .free_ptr_o        (free_ptr[2*DIR_UL+:2]),
      .chg_valid_o       (rel_valid[2*DIR_UL+:2]),
      .chg_o             (rel_charge[2*DIR_UL+:2]),
      .flush_valid_i     (flush_valid[DIR_UL]),
      .flush_queue_i     (UL_LQ_W'(flush_queue[DIR_UL] - lub_queue_t'(NUM_DL_QUEUES))),
      .flush_ready_o     (flush_ready[DIR_UL]),
      .walker_idle_o     (walker_idle[DIR_UL]),
      .hold_i            (hold[DIR_UL]),
      .hold_release_i    (hold_release[DIR_UL]),
      .hold_parked_o     (hold_parked[DIR_UL]),
      .done_valid_o      (done_valid[DIR_UL]),
      .done_port_o       (done_port[DIR_UL]),
      .done_epoch_o      (done_epoch[DIR_UL]),
      .done_queue_o      (done_queue[DIR_UL]),
      .done_queue_valid_o(done_queue_valid[DIR_UL]),
      .done_drop_o       (done_drop[DIR_UL]),
      .done_lossless_o   (done_lossless[DIR_UL]),
      .done_len_o        (done_len[DIR_UL]),
      .enq_frames_o      (enq_frames[NUM_QUEUES-1:NUM_DL_QUEUES]),
      .deq_frames_o      (deq_frames[NUM_QUEUES-1:NUM_DL_QUEUES]),
      .queue_frames_o    (queue_frames[NUM_QUEUES-1:NUM_DL_QUEUES]),
      .cells_held_o      (cells_held[DIR_UL]),
      /* verilator lint_off PINCONNECTEMPTY */
      // the uplink has no copies
      .copy_rel_valid_o  (),
      .copy_rel_o        ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // downlink queues, egress on the radio-unit ports
  lub_qm #(
      .NUM_OUT   (NUM_RU),
      .QUEUE_BASE(0),
      .MCAST_EN  (MCAST_EN)
  ) u_qm_dl (
      .clk_i             (clk_i),
      .rst_ni            (core_rst_n),
      .init_done_o       (qm_init_done[DIR_DL]),
      .ev_valid_i        (ev_valid[DIR_DL]),
      .ev_i              (ev[DIR_DL]),
      .head_valid_o      (dl_head_valid),
      .head_o            (dl_head),
      .pop_valid_i       (dl_pop_valid),
      .pop_queue_i       (dl_pop_queue),
      .chain_rd_valid_i  (chain_rd_valid[DIR_DL]),
      .chain_rd_ptr_i    (chain_rd_ptr[DIR_DL]),
      .chain_rd_data_o   (chain_rd_data[DIR_DL]),
      .rel_valid_i       (tx_rel_valid[DIR_DL]),
      .rel_i             (tx_rel[DIR_DL]),
      .rel_members_i     (tx_rel_members[DIR_DL]),
      .ret_valid_i       (ret_valid[DIR_DL]),
      .ret_frame_i       (ret_frame[DIR_DL]),
      .free_valid_o      (free_valid[2*DIR_DL+:2]),
      .free_ptr_o        (free_ptr[2*DIR_DL+:2]),
      .chg_valid_o       (rel_valid[2*DIR_DL+:2]),
      .chg_o             (rel_charge[2*DIR_DL+:2]),
      .flush_valid_i     (flush_valid[DIR_DL]),
      .flush_queue_i     (DL_LQ_W'(flush_queue[DIR_DL])),
      .flush_ready_o     (flush_ready[DIR_DL]),
      .walker_idle_o     (walker_idle[DIR_DL]),
      .hold_i            (hold[DIR_DL]),
      .hold_release_i    (hold_release[DIR_DL]),
      .hold_parked_o     (hold_parked[DIR_DL]),
      .done_valid_o      (done_valid[DIR_DL]),
      .done_port_o       (done_port[DIR_DL]),
      .done_epoch_o      (done_epoch[DIR_DL]),
      .done_queue_o      (done_queue[DIR_DL]),
      .done_queue_valid_o(done_queue_valid[DIR_DL]),
      .done_drop_o       (done_drop[DIR_DL]),
      .done_lossless_o   (done_lossless[DIR_DL]),
      .done_len_o        (done_len[DIR_DL]),
      .enq_frames_o      (enq_frames[NUM_DL_QUEUES-1:0]),
      .deq_frames_o      (deq_frames[NUM_DL_QUEUES-1:0]),
      .queue_frames_o    (queue_frames[NUM_DL_QUEUES-1:0]),
      .cells_held_o      (cells_held[DIR_DL]),
      .copy_rel_valid_o  (copy_rel_valid),
      .copy_rel_o        (copy_rel)
  );

  // schedulers, one per egress port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_sched
    lub_sched #(
        .SHAPER_EN (SHAPER_EN),
        .PREEMPT_EN(PREEMPT_EN)
    ) u_sched (
        .clk_i         (clk_i),
        .rst_ni        (core_rst_n),
        .head_valid_i  (head_valid[p*NUM_PRIOS+:NUM_PRIOS] & sel_room[p*NUM_PRIOS+:NUM_PRIOS]),
        .head_len_i    (head_len[p*NUM_PRIOS+:NUM_PRIOS]),
        .queue_frames_i(queue_frames[p*NUM_PRIOS+:NUM_PRIOS]),
        .pause_i       (pause_or_closed[p]),
        .queue_enable_i(queue_enable[p*NUM_PRIOS+:NUM_PRIOS]),
        .port_enable_i (port_enable_now[p]),
        .queue_cfg_i   (queue_cfg[p*NUM_PRIOS+:NUM_PRIOS]),
        .port_cfg_i    (port_cfg[p]),
        .sel_valid_o   (sel_valid[p]),
        .sel_prio_o    (sel_prio[p]),
        .sel_strict_o  (sel_strict[p]),
        .sel_stream_o  (sel_stream[p]),
        .sel_ready_i   (sel_ready[p]),
        .lookahead_ok_i(lookahead_ok[p]),
        .queue_busy_i  (queue_busy[p*NUM_PRIOS+:NUM_PRIOS])
    );
  end

  // uplink egress on the distributed-unit ports
  lub_tx #(
      .NUM_OUT   (NUM_DU),
      .DATA_W    (DU_DATA_W),
      .QUEUE_BASE(NUM_DL_QUEUES),
      .FIFO_CELLS(8),
      .PREEMPT_EN(PREEMPT_EN)
  ) u_tx_ul (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .init_done_i     (init_done),
      .now_i           (now),
      .sel_valid_i     (sel_valid[NUM_PORTS-1:NUM_RU]),
      .sel_prio_i      (sel_prio[NUM_PORTS-1:NUM_RU]),
      .sel_strict_i    (sel_strict[NUM_PORTS-1:NUM_RU]),
      .sel_stream_i    (sel_stream[NUM_PORTS-1:NUM_RU]),
      .sel_ready_o     (sel_ready[NUM_PORTS-1:NUM_RU]),
      .lookahead_ok_o  (lookahead_ok[NUM_PORTS-1:NUM_RU]),
      .room_o          (sel_room[NUM_QUEUES-1:DL_NQ]),
      .queue_busy_o    (queue_busy[NUM_QUEUES-1:NUM_DL_QUEUES]),
      .head_i          (ul_head),
      .pop_valid_o     (ul_pop_valid),
      .pop_queue_o     (ul_pop_queue),
      .chain_rd_valid_o(chain_rd_valid[DIR_UL]),
      .chain_rd_ptr_o  (chain_rd_ptr[DIR_UL]),
      .chain_rd_data_i (chain_rd_data[DIR_UL]),
      .rel_valid_o     (tx_rel_valid[DIR_UL]),
      .rel_o           (tx_rel[DIR_UL]),
      .rel_members_o   (tx_rel_members[DIR_UL]),
      .ret_valid_o     (ret_valid[DIR_UL]),
      .ret_frame_o     (ret_frame[DIR_UL]),
      .out_frames_o    (out_events[NUM_QUEUES-1:NUM_DL_QUEUES]),
      .rd_valid_o      (rd_valid[DIR_UL]),
      .rd_ptr_o        (rd_ptr[DIR_UL]),
      .rd_lossless_o   (rd_lossless[DIR_UL]),
      .rd_tag_o        (rd_tag[DIR_UL]),
      .rd_ready_i      (rd_ready[DIR_UL]),
      .rdata_valid_i   (rdata_valid[DIR_UL]),
      .rdata_tag_i     (rdata_tag[DIR_UL]),
      .rdata_i         (rdata[DIR_UL]),
      .pause_i         (du_pause_i),
      .port_enable_i   (port_enable_now[NUM_PORTS-1:NUM_RU]),
      .flush_valid_i   (flush_valid[DIR_UL]),
      .flush_queue_i   (UL_LQ_W'(flush_queue[DIR_UL] - lub_queue_t'(NUM_DL_QUEUES))),
      .gate_i          (gate_view[NUM_PORTS-1:NUM_RU]),
      .wire_overhead_i (wire_overhead[NUM_PORTS-1:NUM_RU]),
      .gate_overrun_o  (gate_overrun[NUM_PORTS-1:NUM_RU]),
      .m_tdata_o       (du_m_tdata_o),
      .m_tkeep_o       (du_m_tkeep_o),
      .m_tlast_o       (du_m_tlast_o),
      .m_tuser_o       (du_m_tuser_o),
      .m_tvalid_o      (du_m_tvalid_o),
      .m_tready_i      (du_m_tready_i),
      .pm_tdata_o      (du_pm_tdata_o),
      .pm_tkeep_o      (du_pm_tkeep_o),
      .pm_tlast_o      (du_pm_tlast_o),
      .pm_tuser_o      (du_pm_tuser_o),
      .pm_tvalid_o     (du_pm_tvalid_o),
      .pm_tready_i     (du_pm_tready_i),
      .boundary_o      (boundary[NUM_PORTS-1:NUM_RU]),
      .open_o          (egress_open[NUM_PORTS-1:NUM_RU]),
      .txf_valid_o     (txf_valid[NUM_PORTS-1:NUM_RU]),
      .txf_len_o       (txf_len[NUM_PORTS-1:NUM_RU]),
      .txf_prio_o      (txf_prio[NUM_PORTS-1:NUM_RU]),
      .txf_cls_o       (txf_cls[NUM_PORTS-1:NUM_RU]),
      .txf_res_time_o  (txf_res_time[NUM_PORTS-1:NUM_RU])
  );

  // downlink egress on the radio-unit ports
  lub_tx #(
      .NUM_OUT   (NUM_RU),
      .DATA_W    (RU_DATA_W),
      .QUEUE_BASE(0),
      .FIFO_CELLS(2),
      .PREEMPT_EN(PREEMPT_EN)
  ) u_tx_dl (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .init_done_i     (init_done),
      .now_i           (now),
      .sel_valid_i     (sel_valid[NUM_RU-1:0]),
      .sel_prio_i      (sel_prio[NUM_RU-1:0]),
      .sel_strict_i    (sel_strict[NUM_RU-1:0]),
      .sel_stream_i    (sel_stream[NUM_RU-1:0]),
      .sel_ready_o     (sel_ready[NUM_RU-1:0]),
      .lookahead_ok_o  (lookahead_ok[NUM_RU-1:0]),
      .room_o          (sel_room[DL_NQ-1:0]),
      .queue_busy_o    (queue_busy[NUM_DL_QUEUES-1:0]),
      .head_i          (dl_head),
      .pop_valid_o     (dl_pop_valid),
      .pop_queue_o     (dl_pop_queue),
      .chain_rd_valid_o(chain_rd_valid[DIR_DL]),
      .chain_rd_ptr_o  (chain_rd_ptr[DIR_DL]),
      .chain_rd_data_i (chain_rd_data[DIR_DL]),
      .rel_valid_o     (tx_rel_valid[DIR_DL]),
      .rel_o           (tx_rel[DIR_DL]),
      .rel_members_o   (tx_rel_members[DIR_DL]),
      .ret_valid_o     (ret_valid[DIR_DL]),
      .ret_frame_o     (ret_frame[DIR_DL]),
      .out_frames_o    (out_events[NUM_DL_QUEUES-1:0]),
      .rd_valid_o      (rd_valid[DIR_DL]),
      .rd_ptr_o        (rd_ptr[DIR_DL]),
      .rd_lossless_o   (rd_lossless[DIR_DL]),
      .rd_tag_o        (rd_tag[DIR_DL]),
      .rd_ready_i      (rd_ready[DIR_DL]),
      .rdata_valid_i   (rdata_valid[DIR_DL]),
      .rdata_tag_i     (rdata_tag[DIR_DL]),
      .rdata_i         (rdata[DIR_DL]),
      .pause_i         (ru_pause_i),
      .port_enable_i   (port_enable_now[NUM_RU-1:0]),
      .flush_valid_i   (flush_valid[DIR_DL]),
      .flush_queue_i   (DL_LQ_W'(flush_queue[DIR_DL])),
      .gate_i          (gate_view[NUM_RU-1:0]),
      .wire_overhead_i (wire_overhead[NUM_RU-1:0]),
      .gate_overrun_o  (gate_overrun[NUM_RU-1:0]),
      .m_tdata_o       (ru_m_tdata_o),
      .m_tkeep_o       (ru_m_tkeep_o),
      .m_tlast_o       (ru_m_tlast_o),
      .m_tuser_o       (ru_m_tuser_o),
      .m_tvalid_o      (ru_m_tvalid_o),
      .m_tready_i      (ru_m_tready_i),
      .pm_tdata_o      (ru_pm_tdata_o),
      .pm_tkeep_o      (ru_pm_tkeep_o),
      .pm_tlast_o      (ru_pm_tlast_o),
      .pm_tuser_o      (ru_pm_tuser_o),
      .pm_tvalid_o     (ru_pm_tvalid_o),
      .pm_tready_i     (ru_pm_tready_i),
      .boundary_o      (boundary[NUM_RU-1:0]),
      .open_o          (egress_open[NUM_RU-1:0]),
      .txf_valid_o     (txf_valid[NUM_RU-1:0]),
      .txf_len_o       (txf_len[NUM_RU-1:0]),
      .txf_prio_o      (txf_prio[NUM_RU-1:0]),
      .txf_cls_o       (txf_cls[NUM_RU-1:0]),
      .txf_res_time_o  (txf_res_time[NUM_RU-1:0])
  );

  // reconfiguration
  lub_recfg #(
      .MCAST_EN(MCAST_EN)
  ) u_recfg (
      .clk_i                (clk_i),
      .rst_ni               (core_rst_n),
      .commit_valid_i       (commit_valid),
      .commit_req_i         (commit_req),
      .commit_busy_o        (commit_busy),
      .commit_checking_o    (commit_checking),
      .commit_err_o         (commit_err),
      .commit_over_o        (commit_over),
      .commit_over_idx_o    (commit_over_idx),
      .epoch_o              (epoch),
      .commit_epoch_o       (commit_epoch),
      .applied_epoch_o      (applied_epoch),
      .commit_error_event_o (commit_error_event),
      .applied_event_o      (applied_event),
      .cross_time_o         (cross_time),
      .sof_i                (rx_sof),
      .sof_epoch_i          (rx_sof_epoch),
      .done_valid_i         (done_valid),
      .done_port_i          (done_port),
      .done_epoch_i         (done_epoch),
      .boundary_i           (boundary),
      .egress_open_i        (egress_open),
      .commit_pending_o     (commit_pending),
      .stage_busy_i         (stage_busy),
      .staged_ports_i       (staged_ports),
      .log_count_i          (log_count),
      .log_rd_idx_o         (log_rd_idx),
      .log_rd_pcp_i         (log_rd_pcp),
      .log_rd_key_i         (log_rd_key),
      .log_rd_old_i         (log_rd_old),
      .log_rd_old_valid_i   (log_rd_old_valid),
      .log_rd_new_i         (log_rd_new),
      .log_rd_new_valid_i   (log_rd_new_valid),
      .replay_o             (replay),
      .replay_done_i        (replay_done),
      .part_shadow_i        (part_shadow),
      .part_target_o        (part_target),
      .part_load_o          (part_load),
      .port_enable_shadow_i (port_enable_shadow),
      .queue_enable_shadow_i(queue_enable_shadow),
      .mc_groups_shadow_i   (mc_groups_shadow),
      .port_enable_o        (port_enable),
      .queue_enable_o       (queue_enable),
      .mc_groups_o          (mc_groups),
      .flush_valid_o        (flush_valid),
      .flush_queue_o        (flush_queue),
      .flush_ready_i        (flush_ready),
      .walker_idle_i        (walker_idle),
      .enq_frames_i         (enq_frames),
      .deq_frames_i         (deq_frames),
      .pop_valid_i          (pop_valid),
      .pop_queue_i          (pop_queue),
      .out_events_i         (out_events),
      .hold_o               (hold),
      .hold_release_o       (hold_release),
      .hold_parked_i        (hold_parked)
  );

  // time-aware gates
  if (GATE_EN) begin : g_gate
    lub_gate #(
        .PREEMPT_EN(PREEMPT_EN)
    ) u_gate (
        .clk_i      (clk_i),
        .rst_ni     (core_rst_n),
        .init_done_o(gate_init_done),
        .tod_i      (tod_i),
        .port_cfg_i (port_cfg),
        .req_i      (gate_req),
        .rsp_valid_o(gate_rsp_valid),
        .rsp_rdata_o(gate_rsp_rdata),
        .rsp_err_o  (gate_rsp_err),
        .view_o     (gate_view),
        .hold_o     (gate_hold),
        .overrun_i  (gate_overrun),
        .event_o    (gate_event)
    );
  end else begin : g_no_gate
    /* verilator lint_off UNUSEDSIGNAL */
    // without the gates the time of day, the window requests and the overruns go nowhere
    logic unused;
    assign unused = ^{tod_i, gate_req, gate_overrun};
    /* verilator lint_on UNUSEDSIGNAL */
    assign gate_init_done = 1'b1;
    assign gate_view = {NUM_PORTS{gate_view_open()}};
    assign gate_hold = '0;
    assign gate_event = '0;
    assign gate_rsp_valid = 1'b0;
    assign gate_rsp_rdata = '0;
    assign gate_rsp_err = 1'b0;
  end

  // registers, counters and interrupts
  lub_csr #(
      .MCAST_EN (MCAST_EN),
      .SHAPER_EN(SHAPER_EN),
      .HIST_EN   (HIST_EN),
      .PREEMPT_EN(PREEMPT_EN),
      .GATE_EN   (GATE_EN)
  ) u_csr (
      .pclk_i               (pclk_i),
      .presetn_i            (presetn_i),
      .psel_i               (psel_i),
      .penable_i            (penable_i),
      .pwrite_i             (pwrite_i),
      .paddr_i              (paddr_i),
      .pwdata_i             (pwdata_i),
      .pstrb_i              (pstrb_i),
      .pprot_i              (pprot_i),
      .pready_o             (pready_o),
      .prdata_o             (prdata_o),
      .pslverr_o            (pslverr_o),
      .clk_i                (clk_i),
      .rst_ni               (core_rst_n),
      .unit_init_done_i     ({gate_init_done, cls_init_done, qm_init_done}),
      .init_done_o          (init_done),
      .now_o                (now),
      .irq_o                (irq_o),
      .flow_ethertype_o     (flow_ethertype),
      .lossless_o           (lossless),
      .port_cfg_o           (port_cfg),
      .queue_cfg_o          (queue_cfg),
      .pp_cfg_o             (pp_cfg),
      .part_shadow_o        (part_shadow),
      .port_enable_shadow_o (port_enable_shadow),
      .queue_enable_shadow_o(queue_enable_shadow),
      .mc_groups_shadow_o   (mc_groups_shadow),
      .copy_cfg_o           (copy_cfg),
      .gate_req_o           (gate_req),
      .gate_rsp_valid_i     (gate_rsp_valid),
      .gate_rsp_rdata_i     (gate_rsp_rdata),
      .gate_rsp_err_i       (gate_rsp_err),
      .gate_event_i         (gate_event),
      .stage_valid_o        (stage_valid),
      .stage_req_o          (stage_req),
      .stage_busy_i         (stage_busy),
      .stage_done_i         (stage_done),
      .stage_err_i          (stage_err),
      .log_count_i          (log_count),
      .commit_valid_o       (commit_valid),
      .commit_req_o         (commit_req),
      .commit_busy_i        (commit_busy),
      .commit_checking_i    (commit_checking),
      .commit_err_i         (commit_err),
      .commit_over_i        (commit_over),
      .commit_over_idx_i    (commit_over_idx),
      .epoch_i              (epoch),
      .commit_epoch_i       (commit_epoch),
      .applied_epoch_i      (applied_epoch),
      .commit_error_event_i (commit_error_event),
      .applied_event_i      (applied_event),
      .cross_time_i         (cross_time),
      .free_cells_i         (free_count),
      .charged_cells_i      (charged_cells),
      .queue_cells_i        (queue_cells),
      .queue_frames_i       (queue_frames),
      .pool_used_i          (pool_used),
      .headroom_used_i      (headroom_used),
      .pp_cells_i           (pp_cells),
      .pp_headroom_i        (pp_headroom),
      .part_pending_i       (part_pending),
      .queue_min_pending_i  (queue_min_pending),
      .resv_pending_i       (resv_pending),
      .xoff_i               (xoff),
      .mc_cells_i           (mc_cells),
      .copy_status_i        (copy_status),
      .rx_eof_i             (rx_eof),
      .rx_status_i          (rx_eof_status),
      .rx_len_i             (rx_eof_len),
      .done_valid_i         (done_valid),
      .done_port_i          (done_port),
      .done_queue_i         (done_queue),
      .done_queue_valid_i   (done_queue_valid),
      .done_drop_i          (done_drop),
      .done_lossless_i      (done_lossless),
      .done_len_i           (done_len),
      .lossless_drop_i      (lossless_drop),
      .txf_valid_i          (txf_valid),
      .txf_len_i            (txf_len),
      .txf_prio_i           (txf_prio),
      .txf_cls_i            (txf_cls),
      .txf_res_time_i       (txf_res_time),
      .enq_frames_i         (enq_frames),
      .deq_frames_i         (deq_frames)
  );

  // every cell is free, or held by one of the directions
  `LUB_ASSERT(CellsConserved,
              32'(free_count) + 32'(cells_held[DIR_UL]) + 32'(cells_held[DIR_DL]) == NUM_CELLS,
              clk_i, core_rst_n)
  `LUB_ASSERT(ChargedWithinHeld,
              32'(charged_cells) <= 32'(cells_held[DIR_UL]) + 32'(cells_held[DIR_DL]), clk_i,
              core_rst_n)

endmodule
