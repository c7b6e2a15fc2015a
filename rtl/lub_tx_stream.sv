`include "lub_assert.svh"

module lub_tx_stream
  import lub_pkg::*;
#(
    parameter int unsigned DATA_W = DU_DATA_W,
    parameter int unsigned FIFO_CELLS = 8,
    parameter int unsigned LOOKAHEAD_BEATS = 8,
    parameter bit STRICT_FIRST = 1'b1,
    parameter bit HOLD_RELIEF = 1'b0,
    localparam int unsigned CAP_W = $clog2(LOOKAHEAD_BEATS + 1),
    localparam int unsigned KEEP_W = DATA_W / 8
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   init_done_i,
    input  logic        [       TS_W-1:0]          now_i,
    // heads of the selected frames on this stream
    input  logic        [  NUM_PRIOS-1:0]          go_i,
    input  logic                                   enable_i,
    input  lub_frame_t  [  NUM_PRIOS-1:0]          head_frame_i,
    input  logic        [  NUM_PRIOS-1:0]          head_strict_i,
    input  logic        [  NUM_PRIOS-1:0]          held_i,
    input  logic        [  NUM_PRIOS-1:0][CAP_W:0] queue_beats_i,
    input  logic        [  NUM_PRIOS-1:0]          pause_i,
    input  logic                                   pushed_i,
    input  logic        [  NUM_PRIOS-1:0]          head_new_i,
    output logic                                   lookahead_ok_o,
    // gate check
    input  lub_gate_view_t                         gate_i,
    input  logic        [            7:0]          overhead_i,
    output logic                                   overrun_o,
    // frame started
    output logic                                   start_o,
    output logic        [  NUM_PRIOS-1:0]          start_pick_o,
    output logic                                   active_o,
    // next cell read of this stream
    output logic                                   req_valid_o,
    output logic                                   req_lossless_o,
    output lub_ptr_t                               req_ptr_o,
    output logic                                   req_last_o,
    output lub_acct_t                              req_acct_o,
    output logic                                   req_mcast_o,
    output logic        [     NUM_RU-1:0]          req_members_o,
    output lub_budget_e                            req_last_budget_o,
    input  logic                                   grant_i,
    input  logic                                   chain_valid_i,
    input  lub_ptr_t                               chain_next_i,
    // read data
    input  logic                                   cell_valid_i,
    input  logic        [     CELL_W-1:0]          cell_data_i,
    // egress stream and events
    output logic        [     DATA_W-1:0]          m_tdata_o,
    output logic        [     KEEP_W-1:0]          m_tkeep_o,
    output logic                                   m_tlast_o,
    output logic        [ RES_TIME_W-1:0]          m_tuser_o,
    output logic                                   m_tvalid_o,
    input  logic                                   m_tready_i,
    output logic                                   end_o,
    output logic        [     PRIO_W-1:0]          end_prio_o,
    output logic                                   boundary_o,
    output logic                                   txf_valid_o,
    output logic        [FRAME_LEN_W-1:0]          txf_len_o,
    output logic        [     PRIO_W-1:0]          txf_prio_o,
    output logic        [     PRIO_W-1:0]          txf_cls_o,
    output logic        [ RES_TIME_W-1:0]          txf_res_time_o
);

  localparam int unsigned KEEP_IDX_W = $clog2(KEEP_W);
  // beats of the started and unsent frames of the stream
  localparam int unsigned PEND_W = 16;
  localparam int unsigned LOOK_W = $clog2((NUM_PRIOS + 1) * LOOKAHEAD_BEATS + 1);
  // bytes of the gate check, wide enough for a frame, its overhead and the bytes ahead
  localparam int unsigned SUM_W = GATE_BYTES_W + 2;
  localparam int unsigned AHEAD_MAX = 2 ** (SUM_W - 1) - 1;

  typedef logic [PEND_W-1:0] pend_t;
  typedef logic [SUM_W-1:0] sum_t;

  logic        [    NUM_PRIOS-1:0] head_single;
  logic        [    NUM_PRIOS-1:0] head_lossless;
  logic        [    NUM_PRIOS-1:0] strict_go;
  logic        [    NUM_PRIOS-1:0] other_go;
  logic        [    NUM_PRIOS-1:0] strict_pick;
  logic        [    NUM_PRIOS-1:0] other_pick;
  logic        [    NUM_PRIOS-1:0] start_pick;
  logic        [       PRIO_W-1:0] strict_idx;
  logic        [       PRIO_W-1:0] other_idx;
  logic                            strict_any;
  logic                            other_any;
  logic        [       PRIO_W-1:0] start_idx;
  lub_frame_t                      start_frame;
  logic        [FRAME_CELLS_W-1:0] start_cells;
  logic                            start_single;
  logic                            start_lossless;
  logic                            start_ok;
  logic                            start;
  logic                            next_ok;
  logic                            egress_full;
  logic                            beat;
  pend_t                           run_q;
  pend_t                           start_beats;
  logic        [       LOOK_W-1:0] ahead;
  logic                            ahead_ok_q;
  logic                            pushed_q;
  logic        [    NUM_PRIOS-1:0] paused_q;

  // gate check
  logic        [    NUM_PRIOS-1:0] go;
  sum_t                            ahead_bytes;
  sum_t        [    NUM_PRIOS-1:0] frame_bytes;
  sum_t        [    NUM_PRIOS-1:0] head_ahead;
  sum_t        [    NUM_PRIOS-1:0] total_bytes;
  logic                            idle;
  logic        [    NUM_PRIOS-1:0] fits;
  logic        [    NUM_PRIOS-1:0] too_long;
  logic        [    NUM_PRIOS-1:0] allow;
  logic        [    NUM_PRIOS-1:0] below_ok;
  logic                            strict_change;
  logic        [    NUM_PRIOS-1:0] gate_go;
  logic                            check_q;
  logic                            started_q;
  logic        [    NUM_PRIOS-1:0] allow_q;
  logic        [    NUM_PRIOS-1:0] below_ok_q;
  logic        [    NUM_PRIOS-1:0] overrun_q;
  logic        [    NUM_PRIOS-1:0] gate_held_q;
  logic        [    NUM_PRIOS-1:0] gate_held_prev_q;

  // frame being read
  logic                            active_q;
  logic                            wait_q;
  lub_ptr_t                        ptr_q;
  logic        [FRAME_CELLS_W-1:0] left_q;
  logic        [  FRAME_LEN_W-1:0] len_q;
  logic        [         TS_W-1:0] ts_q;
  logic        [       PRIO_W-1:0] prio_q;
  lub_acct_t                       acct_q;
  logic                            mcast_q;
  logic        [       NUM_RU-1:0] members_q;
  lub_budget_e                     last_budget_q;
  logic        [  CELL_BYTE_W-1:0] last_bytes_q;

  function automatic logic [CELL_BYTE_W-1:0] last_cell_bytes(logic [FRAME_LEN_W-1:0] len);
    return CELL_BYTE_W'((len - 1'b1) & FRAME_LEN_W'(CELL_BYTES - 1)) + 1'b1;
  endfunction

  function automatic pend_t frame_beats(logic [FRAME_LEN_W-1:0] len);
    return (pend_t'(len) + pend_t'(KEEP_W - 1)) >> KEEP_IDX_W;
  endfunction

  function automatic logic [CAP_W-1:0] capped(pend_t beats);
    return (beats > pend_t'(LOOKAHEAD_BEATS)) ? CAP_W'(LOOKAHEAD_BEATS) : CAP_W'(beats);
  endfunction

  function automatic logic [CAP_W-1:0] capped_sum(logic [CAP_W:0] beats);
    return (beats > (CAP_W + 1)'(LOOKAHEAD_BEATS)) ? CAP_W'(LOOKAHEAD_BEATS) : CAP_W'(beats);
  endfunction

  // bytes ahead, beats times bytes per beat
  function automatic sum_t ahead_of(pend_t beats);
    return (beats > pend_t'(AHEAD_MAX >> KEEP_IDX_W)) ? sum_t'(AHEAD_MAX) : sum_t'(beats) << KEEP_IDX_W;
  endfunction

  // Each check reads only some fields of the view. The caller sums bytes and queued, so that the
  // frame length and the bytes ahead, both from registers, are added before the port's overhead.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fits_view(lub_gate_view_t view, logic [PRIO_W-1:0] q, sum_t bytes,
                                     sum_t queued, sum_t total);
    sum_t room;
    sum_t hold;
    logic whole;
    logic relieved;
    room = sum_t'(view.room[q]);
    hold = sum_t'(view.hold_bytes);
    whole = (total <= room);
    relieved = HOLD_RELIEF && view.active && view.relief[q] && (queued + hold <= room)
        && (bytes <= sum_t'(view.relief_room[q]) + hold);
    return view.open[q] && (whole || relieved);
  endfunction

  function automatic logic too_long_view(lub_gate_view_t view, logic [PRIO_W-1:0] q, sum_t bytes);
    return bytes > sum_t'(view.longest[q]);
  endfunction

  // a frame ends before the gate of every waiting strict head above it next opens
  function automatic logic below_view(lub_gate_view_t view, logic [PRIO_W-1:0] q, sum_t bytes,
                                      logic [NUM_PRIOS-1:0] limits, logic [NUM_PRIOS-1:0] strict);
    logic ok;
    ok = 1'b1;
    for (int w = 0; w < NUM_PRIOS; w++) begin
      if (PRIO_W'(w) != q && limits[w] && (!strict[q] || PRIO_W'(w) > q)
          && (bytes > sum_t'(view.until_open[w]))) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int q = 0; q < NUM_PRIOS; q++) begin
      head_single[q]   = (head_frame_i[q].desc.cells == FRAME_CELLS_W'(1));
      head_lossless[q] = head_frame_i[q].desc.acct.lossless;
    end
  end

  // gate check, formed from registers one cycle ahead of its use
  assign ahead_bytes = ahead_of(run_q);
  assign idle = (run_q == '0) && !active_q;

  always_comb begin
    for (int q = 0; q < NUM_PRIOS; q++) begin
      frame_bytes[q] = sum_t'(head_frame_i[q].desc.len) + sum_t'(overhead_i);
      head_ahead[q] = sum_t'(head_frame_i[q].desc.len) + ahead_bytes;
      total_bytes[q] = head_ahead[q] + sum_t'(overhead_i);
      fits[q] = fits_view(gate_i, PRIO_W'(q), frame_bytes[q], ahead_bytes, total_bytes[q]);
      too_long[q] = too_long_view(gate_i, PRIO_W'(q), frame_bytes[q]);
    end
  end

  // a frame too long for any window starts on an idle stream
  assign allow = fits | (too_long & gate_i.open & {NUM_PRIOS{idle}});

  // Every strict head that is not paused limits the lower frames, also one that may start or is
  // flushed, since such a head starts or leaves ahead of them anyway. This keeps the gate state
  // and the port enable out of the waiting set.
  if (STRICT_FIRST) begin : g_below
    logic [NUM_PRIOS-1:0] waiting;

    assign waiting = held_i & head_strict_i & ~pause_i;

    always_comb begin
      for (int q = 0; q < NUM_PRIOS; q++) begin
        below_ok[q] = below_view(gate_i, PRIO_W'(q), total_bytes[q], waiting, head_strict_i);
      end
    end

    assign strict_change = (((head_new_i | (paused_q & ~pause_i)) & head_strict_i) != '0);

    `LUB_ASSERT(GateStartBelowStrict,
                start && gate_i.check |-> below_view(
                    $past(gate_i), start_idx,
                    sum_t'(start_frame.desc.len) + sum_t'($past(overhead_i)) + ahead_bytes, waiting,
                    head_strict_i))
  end else begin : g_no_below
    assign below_ok = '1;
    assign strict_change = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q          <= 1'b0;
      started_q        <= 1'b0;
      allow_q          <= '0;
      below_ok_q       <= '0;
      overrun_q        <= '0;
      gate_held_q      <= '0;
      gate_held_prev_q <= '0;
    end else begin
      check_q          <= gate_i.check;
      started_q        <= start;
      allow_q          <= allow;
      below_ok_q       <= below_ok;
      overrun_q        <= ~fits;
      gate_held_q      <= {NUM_PRIOS{gate_i.check}} & held_i & ~(allow & below_ok);
      gate_held_prev_q <= gate_held_q;
    end
  end

  // A bit formed before a start on the stream, a new head, a new strict head or a strict pause
  // cleared is not used, since the bytes ahead or the limiting strict heads have changed.
  assign gate_go = gate_i.check ? ({NUM_PRIOS{check_q && !started_q && !strict_change}}
      & gate_i.open & allow_q & below_ok_q & ~head_new_i) : '1;
  assign go = go_i & gate_go;

  // strict frames first, highest priority first
  if (STRICT_FIRST) begin : g_strict
    assign strict_go = go & head_strict_i;
    assign other_go  = go & ~head_strict_i;

    always_comb begin
      strict_pick = '0;
      strict_idx  = '0;
      for (int q = 0; q < NUM_PRIOS; q++) begin
        if (strict_go[q]) begin
          strict_pick = NUM_PRIOS'(1) << q;
          strict_idx  = PRIO_W'(q);
        end
      end
    end
  end else begin : g_no_strict
    assign strict_go   = '0;
    assign other_go    = go;
    assign strict_pick = '0;
    assign strict_idx  = '0;
  end

  // other frames in turn, so that a selected frame is not passed indefinitely
  lub_rr_arb #(
      .N(NUM_PRIOS)
  ) u_other_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (other_go),
      .advance_i  (start && !strict_any),
      .gnt_o      (other_pick),
      .gnt_idx_o  (other_idx),
      .gnt_valid_o(other_any)
  );

  assign strict_any = (strict_go != '0);
  assign start_pick = strict_any ? strict_pick : other_pick;
  assign start_idx  = strict_any ? strict_idx : other_idx;

  // one-hot selects, with the flags that the read engine arbitrates on decoded per queue first
  always_comb begin
    start_frame  = '0;
    start_single = 1'b0;
    for (int q = 0; q < NUM_PRIOS; q++) begin
      if (start_pick[q]) begin
        start_frame  = start_frame | head_frame_i[q];
        start_single = start_single | head_single[q];
      end
    end
  end

  // The lossless flag is taken from the strict and round-robin picks apart, because the bits of
  // the start pick drive the whole frame select and would slow the read arbitration.
  assign start_lossless = strict_any ? ((strict_pick & head_lossless) != '0)
      : ((other_pick & head_lossless) != '0);

  assign start_cells = start_frame.desc.cells;

  // the port enable stops a start after the pick, which keeps it out of the pick
  assign start_ok = !active_q && enable_i && (strict_any || other_any);
  assign next_ok = active_q && !wait_q;

  assign start = grant_i && !active_q;
  assign start_o = start;
  assign overrun_o = start && gate_i.check && ((start_pick & overrun_q) != '0);
  assign start_pick_o = start_pick;
  assign active_o = active_q;

  // cell read request
  assign req_valid_o = !egress_full && (next_ok || start_ok);
  assign req_lossless_o = active_q ? acct_q.lossless : start_lossless;
  // The pointer of an idle stream on a disabled port stays zero, as the chain read address
  // follows the first requester in a cycle without a grant.
  assign req_ptr_o = active_q ? ptr_q : (enable_i ? start_frame.first : '0);
  assign req_last_o = active_q ? (left_q == FRAME_CELLS_W'(1)) : start_single;
  assign req_acct_o = active_q ? acct_q : start_frame.desc.acct;
  assign req_mcast_o = active_q ? mcast_q : start_frame.desc.mcast;
  assign req_members_o = active_q ? members_q : start_frame.desc.members;
  assign req_last_budget_o = active_q ? last_budget_q : start_frame.desc.last_budget;

  // cursor
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      wait_q        <= 1'b0;
      ptr_q         <= '0;
      left_q        <= '0;
      len_q         <= '0;
      ts_q          <= '0;
      prio_q        <= '0;
      acct_q        <= '0;
      mcast_q       <= 1'b0;
      members_q     <= '0;
      last_budget_q <= BUDGET_NONE;
      last_bytes_q  <= '0;
    end else begin
      if (start) begin
        active_q      <= !req_last_o;
        wait_q        <= !req_last_o;
        left_q        <= start_cells - 1'b1;
        len_q         <= start_frame.desc.len;
        ts_q          <= start_frame.desc.ts;
        prio_q        <= start_idx;
        acct_q        <= start_frame.desc.acct;
        mcast_q       <= start_frame.desc.mcast;
        members_q     <= start_frame.desc.members;
        last_budget_q <= start_frame.desc.last_budget;
        last_bytes_q  <= last_cell_bytes(start_frame.desc.len);
      end else if (grant_i) begin
        active_q <= !req_last_o;
        wait_q   <= !req_last_o;
        left_q   <= left_q - 1'b1;
      end
      if (chain_valid_i) begin
        ptr_q  <= chain_next_i;
        wait_q <= 1'b0;
      end
    end
  end

  // beats still to send of the frames started, and of those selected whose priority is not paused
  assign start_beats = start ? frame_beats(start_frame.desc.len) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else begin
      run_q <= run_q + start_beats - pend_t'(beat);
    end
  end

  // each term is cut at the threshold, which keeps the sum narrow and its comparison exact
  always_comb begin
    ahead = LOOK_W'(capped(run_q));
    for (int q = 0; q < NUM_PRIOS; q++) begin
      if (held_i[q] && !pause_i[q] && !gate_held_q[q]) begin
        ahead = ahead + LOOK_W'(capped_sum(queue_beats_i[q]));
      end
    end
  end

  // the sum is registered to keep it out of the selection path; a selection taken, a pause
  // cleared or a gate wait ended since it was formed closes the look-ahead for the cycle, so it
  // never opens early
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_ok_q <= 1'b0;
      pushed_q   <= 1'b0;
      paused_q   <= '0;
    end else begin
      ahead_ok_q <= (ahead < LOOK_W'(LOOKAHEAD_BEATS));
      pushed_q   <= pushed_i;
      paused_q   <= pause_i;
    end
  end

  assign lookahead_ok_o = ahead_ok_q && !pushed_q && ((paused_q & ~pause_i) == '0)
      && ((gate_held_prev_q & ~gate_held_q) == '0);

  lub_tx_egress #(
      .DATA_W    (DATA_W),
      .FIFO_CELLS(FIFO_CELLS)
  ) u_egress (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_done_i(init_done_i),
      .now_i(now_i),
      .issue_i(grant_i),
      .issue_first_i(!active_q),
      .issue_last_i(req_last_o),
      .issue_bytes_i(req_last_o ? (active_q ? last_bytes_q : last_cell_bytes(
          start_frame.desc.len
      )) : CELL_BYTE_W'(CELL_BYTES)),
      .issue_len_i(active_q ? len_q : start_frame.desc.len),
      .issue_ts_i(active_q ? ts_q : start_frame.desc.ts),
      .issue_prio_i(active_q ? prio_q : start_idx),
      .issue_cls_i(active_q ? acct_q.cls : start_frame.desc.acct.cls),
      .full_o(egress_full),
      .cell_valid_i(cell_valid_i),
      .cell_data_i(cell_data_i),
      .m_tdata_o(m_tdata_o),
      .m_tkeep_o(m_tkeep_o),
      .m_tlast_o(m_tlast_o),
      .m_tuser_o(m_tuser_o),
      .m_tvalid_o(m_tvalid_o),
      .m_tready_i(m_tready_i),
      .beat_o(beat),
      .end_o(end_o),
      .end_prio_o(end_prio_o),
      .boundary_o(boundary_o),
      .txf_valid_o(txf_valid_o),
      .txf_len_o(txf_len_o),
      .txf_prio_o(txf_prio_o),
      .txf_cls_o(txf_cls_o),
      .txf_res_time_o(txf_res_time_o)
  );

  `LUB_ASSERT(GrantOnRequest, grant_i |-> req_valid_o)
  `LUB_ASSERT(ChainWhileWaiting, chain_valid_i |-> active_q && wait_q)
  `LUB_ASSERT(NoGrantWhileWaiting, grant_i |-> !wait_q)
  `LUB_ASSERT(StartPicksOne, start |-> $onehot(start_pick & go_i))
  `LUB_ASSERT(StrictStartsFirst, start && strict_any |-> head_strict_i[start_idx])
  `LUB_ASSERT(NoStartWhilePaused, start |-> !pause_i[start_idx])
  if (!STRICT_FIRST) begin : g_no_strict_check
    `LUB_ASSERT(NoStrictStart, start |-> !head_strict_i[start_idx])
  end

  `LUB_ASSERT(PendingNoWrap, run_q < (pend_t'(1) << (PEND_W - 1)))

  // gate rules, the bytes against the view that the check was formed from
  `LUB_ASSERT(GateStartOpen, start && gate_i.check |-> gate_i.open[start_idx])
  `LUB_ASSERT(GateStartFits,
              start && gate_i.check |-> fits_view(
                  $past(gate_i), start_idx, sum_t'(start_frame.desc.len) + sum_t'($past(overhead_i)),
                  ahead_bytes,
                  sum_t'(start_frame.desc.len) + sum_t'($past(overhead_i)) + ahead_bytes)
                  || (idle && too_long_view(
                  $past(gate_i), start_idx, sum_t'(start_frame.desc.len) + sum_t'($past(overhead_i)))))
  `LUB_ASSERT(GateOverrunOnLongStart,
              overrun_o |-> start && idle && too_long_view(
                  $past(gate_i), start_idx, sum_t'(start_frame.desc.len) + sum_t'($past(overhead_i))))
  `LUB_ASSERT(GateOpenWithoutCheck, !gate_i.check |-> (go == go_i))

endmodule
