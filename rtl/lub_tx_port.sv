`include "lub_assert.svh"

module lub_tx_port
  import lub_pkg::*;
#(
    parameter int unsigned DATA_W = DU_DATA_W,
    parameter int unsigned FIFO_CELLS = 8,
    parameter int unsigned LOOKAHEAD_BEATS = 8,
    parameter bit PREEMPT_EN = 1'b1,
    localparam int unsigned STREAMS = PREEMPT_EN ? NUM_STREAMS : 1,
    localparam int unsigned KEEP_W = DATA_W / 8
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           init_done_i,
    input  logic        [       TS_W-1:0]                  now_i,
    // selections
    input  logic                                           push_i,
    input  logic                                           push_strict_i,
    input  lub_stream_e                                    push_stream_i,
    input  logic        [     PRIO_W-1:0]                  push_prio_i,
    input  lub_frame_t                                     push_frame_i,
    output logic        [  NUM_PRIOS-1:0]                  room_o,
    output logic        [NUM_STREAMS-1:0]                  lookahead_ok_o,
    output logic        [  NUM_PRIOS-1:0][NUM_STREAMS-1:0] queue_busy_o,
    output logic                                           active_o,
    // port controls
    input  logic        [  NUM_PRIOS-1:0]                  pause_i,
    input  logic                                           port_enable_i,
    input  logic                                           flush_i,
    input  logic        [     PRIO_W-1:0]                  flush_prio_i,
    // gate check
    input  lub_gate_view_t                                 gate_i,
    input  logic        [            7:0]                  overhead_i,
    output logic                                           gate_overrun_o,
    // next cell read of each stream
    output logic        [    STREAMS-1:0]                  req_valid_o,
    output logic        [    STREAMS-1:0]                  req_lossless_o,
    output lub_ptr_t    [    STREAMS-1:0]                  req_ptr_o,
    output logic        [    STREAMS-1:0]                  req_last_o,
    output lub_acct_t   [    STREAMS-1:0]                  req_acct_o,
    output logic        [    STREAMS-1:0]                  req_mcast_o,
    output logic        [    STREAMS-1:0][     NUM_RU-1:0] req_members_o,
    output lub_budget_e [    STREAMS-1:0]                  req_last_budget_o,
    input  logic        [    STREAMS-1:0]                  grant_i,
    input  logic        [    STREAMS-1:0]                  chain_valid_i,
    input  lub_ptr_t                                       chain_next_i,
    // frames returned unsent
    output logic                                           ret_req_o,
    output lub_frame_t                                     ret_frame_o,
    input  logic                                           ret_grant_i,
    output logic        [     PRIO_W-1:0]                  ret_prio_o,
    // frames ended on the wire
    output logic        [  NUM_PRIOS-1:0]                  ended_o,
    // read data
    input  logic        [    STREAMS-1:0]                  cell_valid_i,
    input  logic        [     CELL_W-1:0]                  cell_data_i,
    // egress streams and events
    output logic        [NUM_STREAMS-1:0][     DATA_W-1:0] tdata_o,
    output logic        [NUM_STREAMS-1:0][     KEEP_W-1:0] tkeep_o,
    output logic        [NUM_STREAMS-1:0]                  tlast_o,
    output logic        [NUM_STREAMS-1:0][ RES_TIME_W-1:0] tuser_o,
    output logic        [NUM_STREAMS-1:0]                  tvalid_o,
    // the preemptable ready is not read in a build without preemption
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [NUM_STREAMS-1:0]                  tready_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                           boundary_o,
    output logic        [NUM_STREAMS-1:0]                  txf_valid_o,
    output logic        [NUM_STREAMS-1:0][FRAME_LEN_W-1:0] txf_len_o,
    output logic        [NUM_STREAMS-1:0][     PRIO_W-1:0] txf_prio_o,
    output logic        [NUM_STREAMS-1:0][     PRIO_W-1:0] txf_cls_o,
    output logic        [NUM_STREAMS-1:0][ RES_TIME_W-1:0] txf_res_time_o
);

  localparam int unsigned CELL_IDX_W = $clog2(CELL_BYTES);
  localparam int unsigned KEEP_IDX_W = $clog2(KEEP_W);
  localparam int unsigned CAP_W = $clog2(LOOKAHEAD_BEATS + 1);
  // frames of a queue started on a stream and not ended: those in the egress FIFO, the one being
  // unpacked and the one being read
  localparam int unsigned OPEN_W = $clog2(FIFO_CELLS + 3);

  typedef logic [15:0] beats_t;

  logic        [NUM_PRIOS-1:0]                  push;
  logic        [NUM_PRIOS-1:0]                  full;
  logic        [NUM_PRIOS-1:0]                  head_valid;
  lub_frame_t  [NUM_PRIOS-1:0]                  head_frame;
  logic        [NUM_PRIOS-1:0]                  head_strict;
  logic        [NUM_PRIOS-1:0]                  head_marked;
  lub_stream_e [NUM_PRIOS-1:0]                  head_stream;
  logic        [NUM_PRIOS-1:0][NUM_STREAMS-1:0] held;
  logic        [NUM_PRIOS-1:0]                  pop;
  logic        [NUM_PRIOS-1:0][        CAP_W:0] queue_beats;
  logic        [NUM_PRIOS-1:0]                  go;
  logic        [NUM_PRIOS-1:0]                  back;
  logic        [NUM_PRIOS-1:0]                  ret_pick;
  logic        [   PRIO_W-1:0]                  ret_idx;
  logic        [    CAP_W-1:0]                  push_beats;
  logic        [  STREAMS-1:0]                  start;
  logic        [  STREAMS-1:0][  NUM_PRIOS-1:0] start_pick;
  logic        [  STREAMS-1:0]                  active;
  // the preemptable stream's boundary is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  STREAMS-1:0]                  boundary;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  STREAMS-1:0]                  ended;
  logic        [  STREAMS-1:0][     PRIO_W-1:0] ended_prio;
  logic        [NUM_PRIOS-1:0][NUM_STREAMS-1:0] open;
  logic        [NUM_PRIOS-1:0][NUM_STREAMS-1:0] busy_q;
  logic        [NUM_PRIOS-1:0]                  head_new_q;
  logic        [  STREAMS-1:0]                  overrun;
  logic        [          1:0]                  overruns_q;

  function automatic logic [FRAME_CELLS_W-1:0] frame_cells(logic [FRAME_LEN_W-1:0] len);
    return FRAME_CELLS_W'((len + FRAME_LEN_W'(CELL_BYTES - 1)) >> CELL_IDX_W);
  endfunction

  function automatic logic [CAP_W-1:0] capped_beats(beats_t beats);
    return (beats > beats_t'(LOOKAHEAD_BEATS)) ? CAP_W'(LOOKAHEAD_BEATS) : CAP_W'(beats);
  endfunction

  function automatic beats_t length_beats(logic [FRAME_LEN_W-1:0] len);
    return (beats_t'(len) + beats_t'(KEEP_W - 1)) >> KEEP_IDX_W;
  endfunction

  // selected frames, one queue per priority, so that a paused priority holds back only itself;
  // beats are kept capped at the look-ahead threshold, which is all the look-ahead needs
  assign push_beats = capped_beats(length_beats(push_frame_i.desc.len));

  for (genvar q = 0; q < NUM_PRIOS; q++) begin : g_queue
    assign push[q] = push_i && (push_prio_i == PRIO_W'(q));

    lub_tx_selq #(
        .BEATS_W(CAP_W)
    ) u_selq (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .push_i       (push[q]),
        .push_frame_i (push_frame_i),
        .push_strict_i(push_strict_i),
        .push_stream_i(PREEMPT_EN ? push_stream_i : STREAM_EXPRESS),
        .push_beats_i (push_beats),
        .full_o       (full[q]),
        .mark_i       (flush_i && (flush_prio_i == PRIO_W'(q))),
        .head_valid_o (head_valid[q]),
        .head_frame_o (head_frame[q]),
        .head_strict_o(head_strict[q]),
        .head_marked_o(head_marked[q]),
        .head_stream_o(head_stream[q]),
        .pop_i        (pop[q]),
        .beats_o      (queue_beats[q]),
        .streams_o    (held[q])
    );
  end

  assign room_o = ~full;

  // start and return checks
  assign go = head_valid & ~head_marked & ~pause_i;
  assign back = head_valid & (head_marked | {NUM_PRIOS{!port_enable_i}});

  // heads replaced at the last clock edge, whose gate check is formed anew
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_new_q <= '0;
    end else begin
      head_new_q <= pop | (push & ~head_valid);
    end
  end

  // streams, each with its own cursor and egress FIFO
  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    logic [NUM_PRIOS-1:0] on_stream;
    logic [NUM_PRIOS-1:0] held_here;

    always_comb begin
      for (int q = 0; q < NUM_PRIOS; q++) begin
        on_stream[q] = (head_stream[q] == lub_stream_e'(s));
        held_here[q] = held[q][s];
      end
    end

    lub_tx_stream #(
        .DATA_W         (DATA_W),
        .FIFO_CELLS     (FIFO_CELLS),
        .LOOKAHEAD_BEATS(LOOKAHEAD_BEATS),
        .STRICT_FIRST   (s == int'(STREAM_EXPRESS)),
        .HOLD_RELIEF    (s == int'(STREAM_PREEMPT))
    ) u_stream (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .init_done_i      (init_done_i),
        .now_i            (now_i),
        .go_i             (go & on_stream),
        .enable_i         (port_enable_i),
        .head_frame_i     (head_frame),
        .head_strict_i    (head_strict),
        .held_i           (held_here),
        .queue_beats_i    (queue_beats),
        .pause_i          (pause_i),
        .pushed_i         (push_i && (push_stream_i == lub_stream_e'(s))),
        .head_new_i       (head_new_q),
        .lookahead_ok_o   (lookahead_ok_o[s]),
        .gate_i           (gate_i),
        .overhead_i       (overhead_i),
        .overrun_o        (overrun[s]),
        .start_o          (start[s]),
        .start_pick_o     (start_pick[s]),
        .active_o         (active[s]),
        .req_valid_o      (req_valid_o[s]),
        .req_lossless_o   (req_lossless_o[s]),
        .req_ptr_o        (req_ptr_o[s]),
        .req_last_o       (req_last_o[s]),
        .req_acct_o       (req_acct_o[s]),
        .req_mcast_o      (req_mcast_o[s]),
        .req_members_o    (req_members_o[s]),
        .req_last_budget_o(req_last_budget_o[s]),
        .grant_i          (grant_i[s]),
        .chain_valid_i    (chain_valid_i[s]),
        .chain_next_i     (chain_next_i),
        .cell_valid_i     (cell_valid_i[s]),
        .cell_data_i      (cell_data_i),
        .m_tdata_o        (tdata_o[s]),
        .m_tkeep_o        (tkeep_o[s]),
        .m_tlast_o        (tlast_o[s]),
        .m_tuser_o        (tuser_o[s]),
        .m_tvalid_o       (tvalid_o[s]),
        .m_tready_i       (tready_i[s]),
        .end_o            (ended[s]),
        .end_prio_o       (ended_prio[s]),
        .boundary_o       (boundary[s]),
        .txf_valid_o      (txf_valid_o[s]),
        .txf_len_o        (txf_len_o[s]),
        .txf_prio_o       (txf_prio_o[s]),
        .txf_cls_o        (txf_cls_o[s]),
        .txf_res_time_o   (txf_res_time_o[s])
    );

    // frames of each queue started on this stream and not ended on the wire
    for (genvar q = 0; q < NUM_PRIOS; q++) begin : g_open
      logic [OPEN_W-1:0] count_q;
      logic              opened;
      logic              closed;

      assign opened = start[s] && start_pick[s][q];
      assign closed = ended[s] && (ended_prio[s] == PRIO_W'(q));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          count_q <= '0;
        end else begin
          count_q <= count_q + OPEN_W'(opened) - OPEN_W'(closed);
        end
      end

      assign open[q][s] = (count_q != '0);

      `LUB_ASSERT(OpenNoUnderflow, closed |-> (count_q != '0) || opened)
      `LUB_ASSERT(OpenNoOverflow, !(&count_q))
    end

    `LUB_ASSERT(StartAndReturnApart, start[s] && ret_grant_i |-> ((start_pick[s] & ret_pick) == '0))
  end

  if (PREEMPT_EN) begin : g_apart
    `LUB_ASSERT(StartsApart,
                start[STREAM_EXPRESS] && start[STREAM_PREEMPT] |-> ((start_pick[
                STREAM_EXPRESS] & start_pick[STREAM_PREEMPT]) == '0))
    `LUB_ASSERT(EndsApart,
                ended[STREAM_EXPRESS] && ended[STREAM_PREEMPT] |-> (ended_prio[
                STREAM_EXPRESS] != ended_prio[STREAM_PREEMPT]))
  end

  assign boundary_o = boundary[STREAM_EXPRESS];

  if (!PREEMPT_EN) begin : g_no_preempt
    assign lookahead_ok_o[STREAM_PREEMPT] = 1'b0;
    assign tdata_o[STREAM_PREEMPT] = '0;
    assign tkeep_o[STREAM_PREEMPT] = '0;
    assign tlast_o[STREAM_PREEMPT] = 1'b0;
    assign tuser_o[STREAM_PREEMPT] = '0;
    assign tvalid_o[STREAM_PREEMPT] = 1'b0;
    assign txf_valid_o[STREAM_PREEMPT] = 1'b0;
    assign txf_len_o[STREAM_PREEMPT] = '0;
    assign txf_prio_o[STREAM_PREEMPT] = '0;
    assign txf_cls_o[STREAM_PREEMPT] = '0;
    assign txf_res_time_o[STREAM_PREEMPT] = '0;

    for (genvar q = 0; q < NUM_PRIOS; q++) begin : g_open
      assign open[q][STREAM_PREEMPT] = 1'b0;
    end
  end

  // frames of a flushed queue or a disabled port, lowest priority first
  always_comb begin
    ret_pick = '0;
    ret_idx  = '0;
    for (int q = NUM_PRIOS - 1; q >= 0; q--) begin
      if (back[q]) begin
        ret_pick = NUM_PRIOS'(1) << q;
        ret_idx  = PRIO_W'(q);
      end
    end
  end

  assign ret_req_o   = (back != '0);
  assign ret_frame_o = head_frame[ret_idx];
  assign ret_prio_o  = ret_idx;

  always_comb begin
    pop = {NUM_PRIOS{ret_grant_i}} & ret_pick;
    ended_o = '0;
    for (int s = 0; s < STREAMS; s++) begin
      pop = pop | ({NUM_PRIOS{start[s]}} & start_pick[s]);
      for (int q = 0; q < NUM_PRIOS; q++) begin
        ended_o[q] = ended_o[q] | (ended[s] && (ended_prio[s] == PRIO_W'(q)));
      end
    end
  end

  assign active_o = (active != '0);

  // Frames started too long for any window, one pulse each. Both streams may start one in the
  // same cycle, and neither starts another until it has sent that frame.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overruns_q <= '0;
    end else begin
      overruns_q <= overruns_q + 2'($countones(overrun)) - 2'(overruns_q != '0);
    end
  end

  assign gate_overrun_o = (overruns_q != '0);

  // The busy bits are registered because they cross to the schedulers, which cover the cycle
  // after a selection themselves.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= held | open;
    end
  end

  assign queue_busy_o = busy_q;

  for (genvar q = 0; q < NUM_PRIOS; q++) begin : g_rule
    `LUB_ASSERT(OneStreamBusy, (held[q] | open[q]) != '1)
  end

  `LUB_ASSERT(ReturnOnRequest, ret_grant_i |-> ret_req_o)
  `LUB_ASSERT(OverrunsBounded, overruns_q != 2'd3)
  `LUB_ASSERT(StrictOnExpress, push_i && push_strict_i |-> (push_stream_i == STREAM_EXPRESS))
  `LUB_ASSERT(NoPushWhenFull, push_i |-> !full[push_prio_i])
  `LUB_ASSERT(
      LengthInRange,
      push_i |-> (push_frame_i.desc.len != '0) && (32'(push_frame_i.desc.len) <= MAX_FRAME_BYTES))
  `LUB_ASSERT(CellsMatchLength, push_i |-> (push_frame_i.desc.cells == frame_cells(
                                push_frame_i.desc.len)))

endmodule
