`include "lub_assert.svh"

module lub_tx
  import lub_pkg::*;
#(
    parameter int unsigned NUM_OUT = NUM_DU,
    parameter int unsigned DATA_W = DU_DATA_W,
    parameter int unsigned QUEUE_BASE = NUM_DL_QUEUES,
    parameter int unsigned FIFO_CELLS = 8,
    parameter bit PREEMPT_EN = 1'b1,
    localparam int unsigned NQ = NUM_OUT * NUM_PRIOS,
    localparam int unsigned LQ_W = $clog2(NQ),
    localparam int unsigned KEEP_W = DATA_W / 8
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         init_done_i,
    input  logic         [   TS_W-1:0]                                   now_i,
    // selections from the schedulers
    input  logic         [NUM_OUT-1:0]                                   sel_valid_i,
    input  logic         [NUM_OUT-1:0][     PRIO_W-1:0]                  sel_prio_i,
    input  logic         [NUM_OUT-1:0]                                   sel_strict_i,
    input  lub_stream_e  [NUM_OUT-1:0]                                   sel_stream_i,
    output logic         [NUM_OUT-1:0]                                   sel_ready_o,
    output logic         [NUM_OUT-1:0][NUM_STREAMS-1:0]                  lookahead_ok_o,
    output logic         [     NQ-1:0]                                   room_o,
    output logic         [     NQ-1:0][NUM_STREAMS-1:0]                  queue_busy_o,
    // queue manager
    input  lub_frame_t   [     NQ-1:0]                                   head_i,
    output logic                                                         pop_valid_o,
    output logic         [   LQ_W-1:0]                                   pop_queue_o,
    output logic                                                         chain_rd_valid_o,
    output lub_ptr_t                                                     chain_rd_ptr_o,
    input  lub_chain_t                                                   chain_rd_data_i,
    output logic                                                         rel_valid_o,
    output lub_release_t                                                 rel_o,
    output logic         [ NUM_RU-1:0]                                   rel_members_o,
    output logic                                                         ret_valid_o,
    output lub_frame_t                                                   ret_frame_o,
    output logic         [     NQ-1:0][            1:0]                  out_frames_o,
    // buffer reads
    output logic                                                         rd_valid_o,
    output lub_ptr_t                                                     rd_ptr_o,
    output logic                                                         rd_lossless_o,
    output lub_port_t                                                    rd_tag_o,
    input  logic                                                         rd_ready_i,
    input  logic                                                         rdata_valid_i,
    input  lub_port_t                                                    rdata_tag_i,
    input  logic         [ CELL_W-1:0]                                   rdata_i,
    // port controls
    input  logic         [NUM_OUT-1:0][  NUM_PRIOS-1:0]                  pause_i,
    input  logic         [NUM_OUT-1:0]                                   port_enable_i,
    input  logic                                                         flush_valid_i,
    input  logic         [   LQ_W-1:0]                                   flush_queue_i,
    // gate check
    input  lub_gate_view_t [NUM_OUT-1:0]                                 gate_i,
    input  logic         [NUM_OUT-1:0][          7:0]                    wire_overhead_i,
    output logic         [NUM_OUT-1:0]                                   gate_overrun_o,
    // egress streams
    output logic         [NUM_OUT-1:0][     DATA_W-1:0]                  m_tdata_o,
    output logic         [NUM_OUT-1:0][     KEEP_W-1:0]                  m_tkeep_o,
    output logic         [NUM_OUT-1:0]                                   m_tlast_o,
    output logic         [NUM_OUT-1:0][ RES_TIME_W-1:0]                  m_tuser_o,
    output logic         [NUM_OUT-1:0]                                   m_tvalid_o,
    input  logic         [NUM_OUT-1:0]                                   m_tready_i,
    output logic         [NUM_OUT-1:0][     DATA_W-1:0]                  pm_tdata_o,
    output logic         [NUM_OUT-1:0][     KEEP_W-1:0]                  pm_tkeep_o,
    output logic         [NUM_OUT-1:0]                                   pm_tlast_o,
    output logic         [NUM_OUT-1:0][ RES_TIME_W-1:0]                  pm_tuser_o,
    output logic         [NUM_OUT-1:0]                                   pm_tvalid_o,
    input  logic         [NUM_OUT-1:0]                                   pm_tready_i,
    // events
    output logic         [NUM_OUT-1:0]                                   boundary_o,
    output logic         [NUM_OUT-1:0]                                   open_o,
    output logic         [NUM_OUT-1:0][NUM_STREAMS-1:0]                  txf_valid_o,
    output logic         [NUM_OUT-1:0][NUM_STREAMS-1:0][FRAME_LEN_W-1:0] txf_len_o,
    output logic         [NUM_OUT-1:0][NUM_STREAMS-1:0][     PRIO_W-1:0] txf_prio_o,
    output logic         [NUM_OUT-1:0][NUM_STREAMS-1:0][     PRIO_W-1:0] txf_cls_o,
    output logic         [NUM_OUT-1:0][NUM_STREAMS-1:0][ RES_TIME_W-1:0] txf_res_time_o
);

  localparam int unsigned OUT_W = (NUM_OUT > 1) ? $clog2(NUM_OUT) : 1;
  localparam int unsigned PORT_BASE = QUEUE_BASE / NUM_PRIOS;
  // selection to first beat with a read retry and a three-cycle bank read, so that the lower-class
  // beats queued ahead of a strict frame are sent within its own latency
  localparam int unsigned LOOKAHEAD_BEATS = 8;
  localparam int unsigned STREAMS = PREEMPT_EN ? NUM_STREAMS : 1;
  localparam int unsigned NUM_REQ = NUM_OUT * STREAMS;
  // With the 16 streams of the RU ports to arbitrate, the chain read of a grant cannot also reach
  // the chain memory in the same cycle, so it is registered. A stream then reads a cell every
  // three cycles, where an RU port needs one every 16.4 cycles at line rate.
  localparam bit CHAIN_STAGE = NUM_OUT > NUM_DU;

  lub_frame_t  [NUM_OUT-1:0]                port_frame;
  logic        [NUM_OUT-1:0][NUM_PRIOS-1:0] room;
  logic        [NUM_OUT-1:0][NUM_PRIOS-1:0] pause_q;
  logic        [NUM_OUT-1:0]                sel_req;
  logic        [NUM_OUT-1:0]                sel_strict_req;
  logic        [NUM_OUT-1:0]                sel_arb_req;
  logic        [NUM_OUT-1:0]                sel_gnt;
  logic        [  OUT_W-1:0]                sel_idx;
  logic                                     sel_any;
  logic        [NUM_OUT-1:0]                port_flush;
  logic        [ PRIO_W-1:0]                flush_prio;
  logic        [NUM_OUT-1:0]                ret_req;
  lub_frame_t  [NUM_OUT-1:0]                ret_frame;
  logic        [NUM_OUT-1:0]                ret_gnt;
  logic        [NUM_OUT-1:0][   PRIO_W-1:0] ret_prio;
  logic        [NUM_OUT-1:0][NUM_PRIOS-1:0] ended;
  logic        [     NQ-1:0][          1:0] out_frames_q;
  logic        [  OUT_W-1:0]                ret_idx;
  logic                                     ret_any;
  logic        [NUM_OUT-1:0]                active;
  logic        [NUM_OUT-1:0]                reading;
  logic        [NUM_REQ-1:0]                req_valid;
  logic        [NUM_REQ-1:0]                req_lossless;
  lub_ptr_t    [NUM_REQ-1:0]                req_ptr;
  logic        [NUM_REQ-1:0]                req_last;
  lub_acct_t   [NUM_REQ-1:0]                req_acct;
  logic        [NUM_REQ-1:0]                req_mcast;
  logic        [NUM_REQ-1:0][   NUM_RU-1:0] req_members;
  lub_budget_e [NUM_REQ-1:0]                req_last_budget;
  logic        [NUM_REQ-1:0]                grant;
  logic        [NUM_REQ-1:0]                chain_valid;
  lub_ptr_t                                 chain_next;
  logic        [NUM_REQ-1:0]                cell_valid;

  // selection, strict first and one port a cycle
  always_comb begin
    for (int p = 0; p < NUM_OUT; p++) begin
      port_frame[p] = head_i[p*NUM_PRIOS+int'(sel_prio_i[p])];
      sel_req[p] = sel_valid_i[p];
    end
  end

  // the schedulers offer only queues with room, which keeps the selected priority out of the
  // request path
  assign room_o = room;
  assign sel_strict_req = sel_req & sel_strict_i;
  assign sel_arb_req = (sel_strict_req != '0) ? sel_strict_req : sel_req;

  lub_rr_arb #(
      .N(NUM_OUT)
  ) u_sel_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (sel_arb_req),
      .advance_i  (1'b1),
      .gnt_o      (sel_gnt),
      .gnt_idx_o  (sel_idx),
      .gnt_valid_o(sel_any)
  );

  assign sel_ready_o = sel_gnt;
  assign pop_valid_o = sel_any;
  assign pop_queue_o = LQ_W'(32'(sel_idx) * NUM_PRIOS + 32'(sel_prio_i[sel_idx]));

  // flush of one queue
  assign flush_prio  = flush_queue_i[PRIO_W-1:0];

  // The port is shifted out rather than part-selected, because a single port has no port bits.
  always_comb begin
    for (int p = 0; p < NUM_OUT; p++) begin
      port_flush[p] = flush_valid_i && ((32'(flush_queue_i) >> PRIO_W) == 32'(p));
    end
  end

  // Pause states are registered on entry, as lub_top registers them for the schedulers, so that
  // the start pick sees no logic outside the unit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pause_q <= '0;
    end else begin
      pause_q <= pause_i;
    end
  end

  // egress ports
  for (genvar p = 0; p < NUM_OUT; p++) begin : g_port
    logic [NUM_STREAMS-1:0][DATA_W-1:0] tdata;
    logic [NUM_STREAMS-1:0][KEEP_W-1:0] tkeep;
    logic [NUM_STREAMS-1:0] tlast;
    logic [NUM_STREAMS-1:0][RES_TIME_W-1:0] tuser;
    logic [NUM_STREAMS-1:0] tvalid;

    lub_tx_port #(
        .DATA_W         (DATA_W),
        .FIFO_CELLS     (FIFO_CELLS),
        .LOOKAHEAD_BEATS(LOOKAHEAD_BEATS),
        .PREEMPT_EN     (PREEMPT_EN)
    ) u_port (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .init_done_i      (init_done_i),
        .now_i            (now_i),
        .push_i           (sel_gnt[p]),
        .push_strict_i    (sel_strict_i[p]),
        .push_stream_i    (sel_stream_i[p]),
        .push_prio_i      (sel_prio_i[p]),
        .push_frame_i     (port_frame[p]),
        .room_o           (room[p]),
        .lookahead_ok_o   (lookahead_ok_o[p]),
        .queue_busy_o     (queue_busy_o[p*NUM_PRIOS+:NUM_PRIOS]),
        .active_o         (active[p]),
        .pause_i          (pause_q[p]),
        .port_enable_i    (port_enable_i[p]),
        .flush_i          (port_flush[p]),
        .flush_prio_i     (flush_prio),
        .gate_i           (gate_i[p]),
        .overhead_i       (wire_overhead_i[p]),
        .gate_overrun_o   (gate_overrun_o[p]),
        .req_valid_o      (req_valid[p*STREAMS+:STREAMS]),
        .req_lossless_o   (req_lossless[p*STREAMS+:STREAMS]),
        .req_ptr_o        (req_ptr[p*STREAMS+:STREAMS]),
        .req_last_o       (req_last[p*STREAMS+:STREAMS]),
        .req_acct_o       (req_acct[p*STREAMS+:STREAMS]),
        .req_mcast_o      (req_mcast[p*STREAMS+:STREAMS]),
        .req_members_o    (req_members[p*STREAMS+:STREAMS]),
        .req_last_budget_o(req_last_budget[p*STREAMS+:STREAMS]),
        .grant_i          (grant[p*STREAMS+:STREAMS]),
        .chain_valid_i    (chain_valid[p*STREAMS+:STREAMS]),
        .chain_next_i     (chain_next),
        .ret_req_o        (ret_req[p]),
        .ret_frame_o      (ret_frame[p]),
        .ret_grant_i      (ret_gnt[p]),
        .ret_prio_o       (ret_prio[p]),
        .ended_o          (ended[p]),
        .cell_valid_i     (cell_valid[p*STREAMS+:STREAMS]),
        .cell_data_i      (rdata_i),
        .tdata_o          (tdata),
        .tkeep_o          (tkeep),
        .tlast_o          (tlast),
        .tuser_o          (tuser),
        .tvalid_o         (tvalid),
        .tready_i         ({pm_tready_i[p], m_tready_i[p]}),
        .boundary_o       (boundary_o[p]),
        .txf_valid_o      (txf_valid_o[p]),
        .txf_len_o        (txf_len_o[p]),
        .txf_prio_o       (txf_prio_o[p]),
        .txf_cls_o        (txf_cls_o[p]),
        .txf_res_time_o   (txf_res_time_o[p])
    );

    assign m_tdata_o[p] = tdata[STREAM_EXPRESS];
    assign m_tkeep_o[p] = tkeep[STREAM_EXPRESS];
    assign m_tlast_o[p] = tlast[STREAM_EXPRESS];
    assign m_tuser_o[p] = tuser[STREAM_EXPRESS];
    assign m_tvalid_o[p] = tvalid[STREAM_EXPRESS];
    assign pm_tdata_o[p] = tdata[STREAM_PREEMPT];
    assign pm_tkeep_o[p] = tkeep[STREAM_PREEMPT];
    assign pm_tlast_o[p] = tlast[STREAM_PREEMPT];
    assign pm_tuser_o[p] = tuser[STREAM_PREEMPT];
    assign pm_tvalid_o[p] = tvalid[STREAM_PREEMPT];

    // a started frame with cells still to read, or a read of the port not yet released
    assign open_o[p] = active[p] || reading[p];
  end

  // read engine
  lub_tx_engine #(
      .NUM_OUT    (NUM_OUT),
      .PORT_BASE  (PORT_BASE),
      .PREEMPT_EN (PREEMPT_EN),
      .CHAIN_STAGE(CHAIN_STAGE)
  ) u_engine (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (req_valid),
      .req_lossless_i   (req_lossless),
      .req_ptr_i        (req_ptr),
      .req_last_i       (req_last),
      .req_acct_i       (req_acct),
      .req_mcast_i      (req_mcast),
      .req_members_i    (req_members),
      .req_last_budget_i(req_last_budget),
      .grant_o          (grant),
      .reading_o        (reading),
      .chain_rd_valid_o (chain_rd_valid_o),
      .chain_rd_ptr_o   (chain_rd_ptr_o),
      .chain_rd_data_i  (chain_rd_data_i),
      .chain_valid_o    (chain_valid),
      .chain_next_o     (chain_next),
      .rd_valid_o       (rd_valid_o),
      .rd_ptr_o         (rd_ptr_o),
      .rd_lossless_o    (rd_lossless_o),
      .rd_tag_o         (rd_tag_o),
      .rd_ready_i       (rd_ready_i),
      .rdata_valid_i    (rdata_valid_i),
      .rdata_tag_i      (rdata_tag_i),
      .cell_valid_o     (cell_valid),
      .rel_valid_o      (rel_valid_o),
      .rel_o            (rel_o),
      .rel_members_o    (rel_members_o)
  );

  // frames returned unsent, one a cycle
  lub_rr_arb #(
      .N(NUM_OUT)
  ) u_ret_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ret_req),
      .advance_i  (1'b1),
      .gnt_o      (ret_gnt),
      .gnt_idx_o  (ret_idx),
      .gnt_valid_o(ret_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_o <= 1'b0;
      ret_frame_o <= '0;
    end else begin
      ret_valid_o <= ret_any;
      if (ret_any) begin
        ret_frame_o <= ret_frame[ret_idx];
      end
    end
  end

  // frames of each queue that ended on the wire or came back unsent, registered for timing; a
  // later count only delays the end of a remap hold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_frames_q <= '0;
    end else begin
      for (int p = 0; p < NUM_OUT; p++) begin
        for (int c = 0; c < NUM_PRIOS; c++) begin
          out_frames_q[p*NUM_PRIOS+c] <= 2'(ended[p][c]) + 2'(ret_gnt[p] && ret_prio[p] == PRIO_W'(c));
        end
      end
    end
  end

  assign out_frames_o = out_frames_q;

  for (genvar p = 0; p < NUM_OUT; p++) begin : g_room
    `LUB_ASSERT(SelectionHasRoom, sel_valid_i[p] |-> room[p][sel_prio_i[p]])
  end

  for (genvar p = 0; p < NUM_OUT; p++) begin : g_stream_check
    `LUB_ASSERT(StrictOnExpress,
                sel_valid_i[p] && sel_strict_i[p] |-> (sel_stream_i[p] == STREAM_EXPRESS))
    if (!PREEMPT_EN) begin : g_off
      `LUB_ASSERT(PreemptableIdle, !pm_tvalid_o[p])
    end
  end

  `LUB_ASSERT(OneSelection, $onehot0(sel_ready_o))
  `LUB_ASSERT(OneCellRead, $onehot0(grant))
  `LUB_ASSERT(SelectionOnValid, (sel_ready_o & ~sel_valid_i) == '0)
  `LUB_ASSERT(PopWithSelection, pop_valid_o == (sel_ready_o != '0))
  `LUB_ASSERT(FlushInRange, flush_valid_i |-> (32'(flush_queue_i) < NQ))
  `LUB_ASSERT_KNOWN(ReadValidKnown, rd_valid_o)
  `LUB_ASSERT_KNOWN(PopValidKnown, pop_valid_o)

endmodule
