`include "lub_assert.svh"

module lub_csr
  import lub_pkg::*;
#(
    parameter bit MCAST_EN   = 1'b1,
    parameter bit SHAPER_EN  = 1'b1,
    parameter bit HIST_EN    = 1'b1,
    parameter bit PREEMPT_EN = 1'b1,
    parameter bit GATE_EN    = 1'b1
) (
    // register domain
    input logic pclk_i,
    input logic presetn_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic [APB_DATA_W-1:0] pwdata_i,
    input logic [APB_DATA_W/8-1:0] pstrb_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection attributes are not checked
    input logic [2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic pready_o,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic pslverr_o,
    // core domain
    input logic clk_i,
    input logic rst_ni,
    input logic [3:0] unit_init_done_i,
    output logic init_done_o,
    output logic [TS_W-1:0] now_o,
    output logic irq_o,
    // configuration
    output logic [15:0] flow_ethertype_o,
    output logic [NUM_PRIOS-1:0] lossless_o,
    output lub_port_cfg_t [NUM_PORTS-1:0] port_cfg_o,
    output lub_queue_cfg_t [NUM_QUEUES-1:0] queue_cfg_o,
    output lub_pp_cfg_t [NUM_PP-1:0] pp_cfg_o,
    output lub_partition_t part_shadow_o,
    output logic [NUM_PORTS-1:0] port_enable_shadow_o,
    output logic [NUM_QUEUES-1:0] queue_enable_shadow_o,
    output lub_mc_groups_t mc_groups_shadow_o,
    output lub_copy_cfg_t [NUM_RU-1:0] copy_cfg_o,
    // gate window and events
    output lub_gate_req_t gate_req_o,
    input logic gate_rsp_valid_i,
    input logic [APB_DATA_W-1:0] gate_rsp_rdata_i,
    input logic gate_rsp_err_i,
    input logic [3:0] gate_event_i,
    // staging
    output logic stage_valid_o,
    output lub_stage_req_t stage_req_o,
    input logic stage_busy_i,
    input logic stage_done_i,
    input lub_stage_err_e stage_err_i,
    input logic [STAGE_LOG_W:0] log_count_i,
    // commit
    output logic commit_valid_o,
    output lub_commit_req_t commit_req_o,
    input logic commit_checking_i,
    input logic commit_busy_i,
    input lub_commit_err_e commit_err_i,
    input lub_over_e commit_over_i,
    input logic [6:0] commit_over_idx_i,
    input lub_epoch_t epoch_i,
    input lub_epoch_t commit_epoch_i,
    input lub_epoch_t applied_epoch_i,
    input logic commit_error_event_i,
    input logic applied_event_i,
    input logic [NUM_PORTS-1:0][15:0] cross_time_i,
    // status
    input lub_cnt_t free_cells_i,
    input lub_cnt_t charged_cells_i,
    input lub_cnt_t [NUM_QUEUES-1:0] queue_cells_i,
    input logic [NUM_QUEUES-1:0][15:0] queue_frames_i,
    input lub_cnt_t [NUM_POOLS-1:0] pool_used_i,
    input lub_cnt_t headroom_used_i,
    input lub_cnt_t [NUM_PP-1:0] pp_cells_i,
    input lub_cnt_t [NUM_PP-1:0] pp_headroom_i,
    input logic part_pending_i,
    input logic [NUM_QUEUES-1:0] queue_min_pending_i,
    input logic [NUM_RGROUPS-1:0] resv_pending_i,
    input logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] xoff_i,
    input lub_cnt_t mc_cells_i,
    input lub_copies_t copy_status_i,
    // counter events
    input logic [NUM_PORTS-1:0] rx_eof_i,
    input lub_rx_status_e [NUM_PORTS-1:0] rx_status_i,
    input logic [NUM_PORTS-1:0][FRAME_LEN_W-1:0] rx_len_i,
    input logic [NUM_DIRS-1:0] done_valid_i,
    input lub_port_t [NUM_DIRS-1:0] done_port_i,
    input lub_queue_t [NUM_DIRS-1:0] done_queue_i,
    input logic [NUM_DIRS-1:0] done_queue_valid_i,
    input logic [NUM_DIRS-1:0] done_drop_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // lossless drops are counted from the admission pulse
    input logic [NUM_DIRS-1:0] done_lossless_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_DIRS-1:0][FRAME_LEN_W-1:0] done_len_i,
    input logic lossless_drop_i,
    input logic [NUM_PORTS-1:0][NUM_STREAMS-1:0] txf_valid_i,
    input logic [NUM_PORTS-1:0][NUM_STREAMS-1:0][FRAME_LEN_W-1:0] txf_len_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // dequeues are counted from the queue manager's frame counts
    input logic [NUM_PORTS-1:0][NUM_STREAMS-1:0][PRIO_W-1:0] txf_prio_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_PORTS-1:0][NUM_STREAMS-1:0][PRIO_W-1:0] txf_cls_i,
    input logic [NUM_PORTS-1:0][NUM_STREAMS-1:0][RES_TIME_W-1:0] txf_res_time_i,
    input logic [NUM_QUEUES-1:0][15:0] enq_frames_i,
    input logic [NUM_QUEUES-1:0][15:0] deq_frames_i
);

  import lub_csr_pkg::*;

  // bridge signals
  logic apb_alive;
  logic req;
  logic req_write;
  logic [APB_ADDR_W-1:0] req_addr;
  logic [APB_DATA_W-1:0] req_wdata;
  logic [APB_DATA_W/8-1:0] req_strb;
  logic ack;
  logic [APB_DATA_W-1:0] ack_rdata;
  logic ack_err;
  logic core_ready;

  // register file signals
  logic acc_valid;
  logic acc_write;
  logic [APB_ADDR_W-1:0] acc_addr;
  logic [APB_DATA_W-1:0] acc_wdata;
  logic [APB_DATA_W/8-1:0] acc_strb;
  logic rsp_valid;
  logic [APB_DATA_W-1:0] rsp_rdata;
  logic rsp_err;
  csr_reg_e cfg_reg;
  logic [INDEX_W-1:0] cfg_index;
  logic cfg_wr_valid;
  logic [APB_DATA_W-1:0] cfg_wr_data;
  logic [APB_DATA_W/8-1:0] cfg_wr_strb;
  logic [APB_DATA_W-1:0] cfg_rd_word;
  logic [15:0] hist_width;
  logic cnt_req_valid;
  csr_bank_e cnt_req_bank;
  logic [ENTRY_W-1:0] cnt_req_entry;
  logic cnt_rsp_valid;
  logic [COUNTER_W-1:0] cnt_rsp_data;
  logic hist_req_valid;
  logic hist_req_clear;
  logic hist_rsp_valid;
  logic [APB_DATA_W-1:0] hist_rsp_data;
  logic counters_init_done;
  logic hist_init_done;

  logic init_done_q;
  logic [TS_W-1:0] now_q;

  // register domain
  lub_csr_apb u_apb (
      .pclk_i      (pclk_i),
      .presetn_i   (presetn_i),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .paddr_i     (paddr_i),
      .pwdata_i    (pwdata_i),
      .pstrb_i     (pstrb_i),
      .pready_o    (pready_o),
      .prdata_o    (prdata_o),
      .pslverr_o   (pslverr_o),
      .apb_alive_o (apb_alive),
      .req_o       (req),
      .req_write_o (req_write),
      .req_addr_o  (req_addr),
      .req_wdata_o (req_wdata),
      .req_strb_o  (req_strb),
      .ack_i       (ack),
      .ack_rdata_i (ack_rdata),
      .ack_err_i   (ack_err),
      .core_ready_i(core_ready)
  );

  // core domain
  lub_csr_bridge u_bridge (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_i (init_done_q),
      .core_ready_o(core_ready),
      .apb_alive_i (apb_alive),
      .req_i       (req),
      .req_write_i (req_write),
      .req_addr_i  (req_addr),
      .req_wdata_i (req_wdata),
      .req_strb_i  (req_strb),
      .ack_o       (ack),
      .ack_rdata_o (ack_rdata),
      .ack_err_o   (ack_err),
      .acc_valid_o (acc_valid),
      .acc_write_o (acc_write),
      .acc_addr_o  (acc_addr),
      .acc_wdata_o (acc_wdata),
      .acc_strb_o  (acc_strb),
      .rsp_valid_i (rsp_valid),
      .rsp_rdata_i (rsp_rdata),
      .rsp_err_i   (rsp_err)
  );

  lub_csr_regs #(
      .MCAST_EN  (MCAST_EN),
      .SHAPER_EN (SHAPER_EN),
      .HIST_EN   (HIST_EN),
      .PREEMPT_EN(PREEMPT_EN),
      .GATE_EN   (GATE_EN)
  ) u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .init_done_i         (init_done_q),
      .now_i               (now_q),
      .irq_o               (irq_o),
      .acc_valid_i         (acc_valid),
      .acc_write_i         (acc_write),
      .acc_addr_i          (acc_addr),
      .acc_wdata_i         (acc_wdata),
      .acc_strb_i          (acc_strb),
      .rsp_valid_o         (rsp_valid),
      .rsp_rdata_o         (rsp_rdata),
      .rsp_err_o           (rsp_err),
      .cfg_reg_o           (cfg_reg),
      .cfg_index_o         (cfg_index),
      .cfg_wr_valid_o      (cfg_wr_valid),
      .cfg_wr_data_o       (cfg_wr_data),
      .cfg_wr_strb_o       (cfg_wr_strb),
      .cfg_rd_word_i       (cfg_rd_word),
      .flow_ethertype_o    (flow_ethertype_o),
      .lossless_o          (lossless_o),
      .hist_width_o        (hist_width),
      .cnt_req_valid_o     (cnt_req_valid),
      .cnt_req_bank_o      (cnt_req_bank),
      .cnt_req_entry_o     (cnt_req_entry),
      .cnt_rsp_valid_i     (cnt_rsp_valid),
      .cnt_rsp_data_i      (cnt_rsp_data),
      .hist_req_valid_o    (hist_req_valid),
      .hist_req_clear_o    (hist_req_clear),
      .hist_rsp_valid_i    (hist_rsp_valid),
      .hist_rsp_data_i     (hist_rsp_data),
      .gate_req_o          (gate_req_o),
      .gate_rsp_valid_i    (gate_rsp_valid_i),
      .gate_rsp_rdata_i    (gate_rsp_rdata_i),
      .gate_rsp_err_i      (gate_rsp_err_i),
      .gate_event_i        (gate_event_i),
      .stage_valid_o       (stage_valid_o),
      .stage_req_o         (stage_req_o),
      .stage_busy_i        (stage_busy_i),
      .stage_done_i        (stage_done_i),
      .stage_err_i         (stage_err_i),
      .log_count_i         (log_count_i),
      .commit_valid_o      (commit_valid_o),
      .commit_req_o        (commit_req_o),
      .commit_checking_i   (commit_checking_i),
      .commit_busy_i       (commit_busy_i),
      .commit_err_i        (commit_err_i),
      .commit_over_i       (commit_over_i),
      .commit_over_idx_i   (commit_over_idx_i),
      .epoch_i             (epoch_i),
      .commit_epoch_i      (commit_epoch_i),
      .applied_epoch_i     (applied_epoch_i),
      .commit_error_event_i(commit_error_event_i),
      .applied_event_i     (applied_event_i),
      .cross_time_i        (cross_time_i),
      .free_cells_i        (free_cells_i),
      .charged_cells_i     (charged_cells_i),
      .queue_cells_i       (queue_cells_i),
      .queue_frames_i      (queue_frames_i),
      .pool_used_i         (pool_used_i),
      .headroom_used_i     (headroom_used_i),
      .pp_cells_i          (pp_cells_i),
      .pp_headroom_i       (pp_headroom_i),
      .part_pending_i      (part_pending_i),
      .queue_min_pending_i (queue_min_pending_i),
      .resv_pending_i      (resv_pending_i),
      .xoff_i              (xoff_i),
      .mc_cells_i          (mc_cells_i),
      .copy_status_i       (copy_status_i),
      .lossless_drop_i     (lossless_drop_i)
  );

  lub_csr_cfg #(
      .MCAST_EN  (MCAST_EN),
      .SHAPER_EN (SHAPER_EN),
      .PREEMPT_EN(PREEMPT_EN)
  ) u_cfg (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .reg_id_i             (cfg_reg),
      .index_i              (cfg_index),
      .wr_valid_i           (cfg_wr_valid),
      .wr_data_i            (cfg_wr_data),
      .wr_strb_i            (cfg_wr_strb),
      .rd_word_o            (cfg_rd_word),
      .port_cfg_o           (port_cfg_o),
      .queue_cfg_o          (queue_cfg_o),
      .pp_cfg_o             (pp_cfg_o),
      .part_shadow_o        (part_shadow_o),
      .port_enable_shadow_o (port_enable_shadow_o),
      .queue_enable_shadow_o(queue_enable_shadow_o),
      .mc_groups_shadow_o   (mc_groups_shadow_o),
      .copy_cfg_o           (copy_cfg_o)
  );

  // counters
  lub_csr_counters #(
      .PREEMPT_EN(PREEMPT_EN)
  ) u_counters (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (counters_init_done),
      .rx_eof_i          (rx_eof_i),
      .rx_status_i       (rx_status_i),
      .rx_len_i          (rx_len_i),
      .done_valid_i      (done_valid_i),
      .done_port_i       (done_port_i),
      .done_queue_i      (done_queue_i),
      .done_queue_valid_i(done_queue_valid_i),
      .done_drop_i       (done_drop_i),
      .done_len_i        (done_len_i),
      .txf_valid_i       (txf_valid_i),
      .txf_len_i         (txf_len_i),
      .enq_frames_i      (enq_frames_i),
      .deq_frames_i      (deq_frames_i),
      .req_valid_i       (cnt_req_valid),
      .req_bank_i        (cnt_req_bank),
      .req_entry_i       (cnt_req_entry),
      .rsp_valid_o       (cnt_rsp_valid),
      .rsp_data_o        (cnt_rsp_data)
  );

  if (HIST_EN) begin : g_hist
    lub_csr_hist #(
        .PREEMPT_EN(PREEMPT_EN)
    ) u_hist (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .init_done_o   (hist_init_done),
        .bin_width_i   (hist_width),
        .txf_valid_i   (txf_valid_i),
        .txf_cls_i     (txf_cls_i),
        .txf_res_time_i(txf_res_time_i),
        .req_valid_i   (hist_req_valid),
        .req_index_i   (cnt_req_entry[HIST_INDEX_W-1:0]),
        .req_clear_i   (hist_req_clear),
        .rsp_valid_o   (hist_rsp_valid),
        .rsp_data_o    (hist_rsp_data)
    );
  end else begin : g_no_hist
    /* verilator lint_off UNUSEDSIGNAL */
    // without the histogram its requests and inputs go nowhere
    logic unused;
    assign unused = ^{hist_req_valid, hist_req_clear, hist_width, txf_cls_i, txf_res_time_i};
    /* verilator lint_on UNUSEDSIGNAL */
    assign hist_init_done = 1'b1;
    assign hist_rsp_valid = 1'b0;
    assign hist_rsp_data = '0;
  end

  // initialization pass and time base
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      now_q <= '0;
    end else begin
      init_done_q <= counters_init_done && hist_init_done && (&unit_init_done_i);
      now_q <= now_q + 1'b1;
    end
  end

  assign init_done_o = init_done_q;
  assign now_o = now_q;

  `LUB_ASSERT(InitDoneStays, init_done_q |=> init_done_q)
  `LUB_ASSERT(StageOnlyAfterInit, stage_valid_o |-> init_done_q)
  `LUB_ASSERT(CommitOnlyAfterInit, commit_valid_o |-> init_done_q)

endmodule
