`include "lub_assert.svh"

module lub_gate_port_view
  import lub_pkg::*;
#(
    parameter bit          PREEMPT_EN    = 1'b1,
    parameter int unsigned MARGIN_SHIFT  = 7,
    parameter int unsigned RISE_EARLY_NS = 8
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // registers
    input  logic                                      enable_i,
    input  logic              [        NUM_PRIOS-1:0] admin_gates_i,
    input  logic                                      active_i,
    input  logic              [      GATE_RATE_W-1:0] rate_i,
    input  logic              [     GATE_BYTES_W-1:0] allowance_i,
    input  logic              [        GATE_NS_W-1:0] hold_advance_i,
    input  logic              [GATE_HOLD_BYTES_W-1:0] hold_bytes_i,
    // schedule
    input  logic                                      running_i,
    input  logic                                      frozen_i,
    input  logic                                      pending_i,
    input  logic                                      restart_i,
    input  logic                                      known_i,
    input  logic                                      cut_ready_i,
    input  logic              [        GATE_NS_W-1:0] cut_left_i,
    input  logic              [        GATE_NS_W-1:0] left_entry_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the interval of the current entry is the schedule's
    input  lub_gate_entry_t                           current_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lub_gate_result_t                          result_i,
    input  logic                                      result_ok_i,
    input  logic                                      rise_ok_i,
    input  logic                                      hold_state_i,
    input  logic                                      took_i,
    input  logic                                      first_cycle_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // each list gives the view only part of its summary
    input  lub_gate_summary_t                         oper_summary_i,
    input  logic                                      oper_ok_i,
    input  lub_gate_summary_t                         pend_summary_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      pend_ok_i,
    // to the transmit unit and the MAC
    output lub_gate_view_t                            view_o,
    output logic                                      hold_o
);

  localparam logic [GATE_RUN_W-1:0] RUN_MAX = '1;
  localparam int unsigned SUM_W = GATE_RUN_W + 1;
  localparam int unsigned ADM_W = GATE_BYTES_W + 1;
  localparam int unsigned PROD_W = 2 * GATE_RATE_W;
  localparam int unsigned HALF_NS_W = GATE_NS_W / 2;
  localparam int unsigned RISE_W = GATE_NS_W + 1;
  localparam int unsigned RATE_SETTLE = 12;
  localparam int unsigned RATE_SETTLE_W = $clog2(RATE_SETTLE + 1);
  localparam int unsigned UPPER_KEEP = GATE_RUN_W - (HALF_NS_W - GATE_RATE_FRAC_W);

  // what one sample of the schedule carries down the pipeline
  typedef struct packed {
    logic enable;
    logic running;
    logic frozen;
    logic first_cycle;
    logic pending;
    logic restart;
    logic known;
    logic ok;
    logic [NUM_PRIOS-1:0] open;
    logic [NUM_PRIOS-1:0][GATE_RUN_W-1:0] run;
    logic [NUM_PRIOS-1:0] close_hold;
    logic [NUM_PRIOS-1:0][GATE_RUN_W-1:0] relief_run;
  } sample_t;

  function automatic logic [GATE_RUN_W-1:0] add_run(logic [GATE_RUN_W-1:0] a,
                                                    logic [GATE_RUN_W-1:0] b);
    logic [SUM_W-1:0] sum;
    sum = SUM_W'(a) + SUM_W'(b);
    return sum[GATE_RUN_W] ? RUN_MAX : sum[GATE_RUN_W-1:0];
  endfunction

  function automatic logic [GATE_BYTES_W-1:0] take_off(logic [GATE_RUN_W-1:0] value,
                                                       logic [ADM_W-1:0] amount);
    logic [SUM_W-1:0] rest;
    rest = SUM_W'(value) - SUM_W'(amount);
    if (rest[SUM_W-1]) begin
      return '0;
    end else if (rest[SUM_W-2:GATE_BYTES_W] != '0) begin
      return '1;
    end
    return rest[GATE_BYTES_W-1:0];
  endfunction

  logic [NUM_PRIOS-1:0] open_now;
  logic hold_q;
  logic rise_q;
  logic rise_new_q;
  logic [GATE_NS_W-1:0] left_entry_q;
  logic [GATE_NS_W-1:0] to_rise_q;
  logic [GATE_NS_W-1:0] cut_rise_q;
  logic [GATE_NS_W-1:0] first_rise_q;
  logic rise_old_ok_q;
  logic rise_new_ok_q;
  logic [RISE_W-1:0] rise_limit_q;
  logic hold_d;
  logic sel_q;
  logic [GATE_NS_W-1:0] mul_in_q;
  logic mul_cut_q;
  logic mul_cut_ok_q;
  logic [GATE_NS_W-1:0] cut_hold_q;
  logic pair_q;
  sample_t sample;
  sample_t sample1_q;
  sample_t sample2_q;
  sample_t sample3_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // the last stage reads the flags it needs, and the low product bits are fractions of a byte
  sample_t sample4_q;
  logic [PROD_W-1:0] prod_lo_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PROD_W-1:0] prod_hi_q;
  logic prod_cut_q;
  logic prod_cut_ok_q;
  logic [PROD_W:0] upper;
  logic [GATE_RUN_W-1:0] bytes;
  logic [GATE_RUN_W-1:0] bytes_left_q;
  logic [GATE_RUN_W-1:0] bytes_cut_q;
  logic cut_ok_q;
  logic [NUM_PRIOS-1:0][GATE_RUN_W-1:0] room_q;
  logic [NUM_PRIOS-1:0][GATE_RUN_W-1:0] until_q;
  logic [ADM_W-1:0] margin_q;
  logic [ADM_W-1:0] admit_q;
  logic longest_kept_q;
  logic [GATE_RATE_W-1:0] rate_prev_q;
  logic [RATE_SETTLE_W-1:0] rate_settle_q;
  logic rate_settling;

  // gate states now
  always_comb begin
    if (!enable_i) begin
      open_now = '1;
    end else if (running_i) begin
      open_now = current_i.gates;
    end else begin
      open_now = admin_gates_i;
    end
  end

  // Hold compares one cycle after the schedule and so starts RISE_EARLY_NS early, which is
  // allowed since hold may rise before HOLD_ADVANCE but not after it. The next set-and-hold start
  // after an entry is also the next one after the entry that follows it unless that one sets
  // hold itself, so the sum of the entry before carries hold across a short release entry.
  // Right after a change the sum of the old list is dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_entry_q  <= '0;
      to_rise_q     <= '0;
      cut_rise_q    <= '0;
      first_rise_q  <= '0;
      rise_old_ok_q <= 1'b0;
      rise_new_ok_q <= 1'b0;
      rise_limit_q  <= '0;
    end else begin
      left_entry_q  <= left_entry_i;
      to_rise_q     <= result_i.to_rise;
      cut_rise_q    <= cut_left_i;
      first_rise_q  <= pend_summary_i.first_rise;
      rise_old_ok_q <= running_i && !frozen_i && rise_ok_i;
      rise_new_ok_q <= running_i && !frozen_i && pending_i && known_i && cut_ready_i && pend_ok_i;
      rise_limit_q  <= RISE_W'(hold_advance_i) + RISE_W'(RISE_EARLY_NS);
    end
  end

  assign rise_q = rise_old_ok_q && (RISE_W'(left_entry_q) + RISE_W'(to_rise_q) <= rise_limit_q);
  assign rise_new_q = rise_new_ok_q
      && (RISE_W'(cut_rise_q) + RISE_W'(first_rise_q) <= rise_limit_q);

  always_comb begin
    hold_d = 1'b0;
    if (PREEMPT_EN && active_i && enable_i && running_i) begin
      if (frozen_i) begin
        hold_d = hold_q;
      end else begin
        hold_d = hold_state_i || ((rise_q || rise_new_q) && !took_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold_d;
    end
  end

  assign hold_o = hold_q;

  // The bytes to the end of the current entry and, while a change or restart is pending, to the
  // cut of the same sample share a multiplier in turns. The view reaches the transmit unit up to
  // ten cycles after the sample it was made from, and GATE_MARGIN_NS, taken off every room,
  // covers that age at the usual pace of tod.
  assign sample.enable = enable_i;
  assign sample.running = running_i;
  assign sample.frozen = frozen_i;
  assign sample.first_cycle = first_cycle_i;
  assign sample.pending = pending_i;
  assign sample.restart = restart_i;
  assign sample.known = known_i;
  assign sample.ok = result_ok_i;
  assign sample.open = open_now;
  assign sample.run = result_i.run;
  assign sample.close_hold = result_i.close_hold;
  assign sample.relief_run = result_i.relief_run;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q        <= 1'b0;
      mul_in_q     <= '0;
      mul_cut_q    <= 1'b0;
      mul_cut_ok_q <= 1'b0;
      cut_hold_q   <= '0;
      sample1_q    <= '0;
    end else begin
      sel_q     <= !sel_q && (pending_i || restart_i);
      mul_in_q  <= sel_q ? cut_hold_q : left_entry_i;
      mul_cut_q <= sel_q;
      if (!sel_q) begin
        cut_hold_q   <= cut_left_i;
        mul_cut_ok_q <= cut_ready_i && (pending_i || restart_i);
        sample1_q    <= sample;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_lo_q     <= '0;
      prod_hi_q     <= '0;
      prod_cut_q    <= 1'b0;
      prod_cut_ok_q <= 1'b0;
      sample2_q     <= '0;
    end else begin
      prod_lo_q     <= PROD_W'(mul_in_q[HALF_NS_W-1:0]) * PROD_W'(rate_i);
      prod_hi_q     <= PROD_W'(mul_in_q[GATE_NS_W-1:HALF_NS_W]) * PROD_W'(rate_i);
      prod_cut_q    <= mul_cut_q;
      prod_cut_ok_q <= mul_cut_ok_q;
      sample2_q     <= sample1_q;
    end
  end

  assign upper = (PROD_W + 1)'(prod_hi_q) + (PROD_W + 1)'(prod_lo_q[PROD_W-1:HALF_NS_W]);
  assign bytes = (upper[PROD_W:UPPER_KEEP] != '0) ? RUN_MAX :
      {upper[UPPER_KEEP-1:0], prod_lo_q[HALF_NS_W-1:GATE_RATE_FRAC_W]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bytes_left_q <= '0;
      bytes_cut_q  <= '0;
      cut_ok_q     <= 1'b0;
      sample3_q    <= '0;
      pair_q       <= 1'b0;
    end else if (prod_cut_q) begin
      bytes_cut_q <= prod_cut_ok_q ? bytes : '0;
      cut_ok_q    <= prod_cut_ok_q;
      pair_q      <= 1'b1;
    end else begin
      bytes_left_q <= bytes;
      sample3_q    <= sample2_q;
      pair_q       <= !sample2_q.pending && !sample2_q.restart;
    end
  end

  // Rooms before the allowance and margin, once both products of a sample are in. Each product
  // rounds down, so an open run that ends at the change time may read one byte short of it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q    <= '0;
      until_q   <= '0;
      sample4_q <= '0;
    end else if (pair_q) begin
      sample4_q <= sample3_q;
      for (int g = 0; g < int'(NUM_PRIOS); g++) begin
        logic [GATE_RUN_W-1:0] own;
        logic [GATE_RUN_W-1:0] shorter;
        if (!sample3_q.running || sample3_q.frozen) begin
          own = RUN_MAX;
        end else if (!sample3_q.ok) begin
          own = '0;
        end else begin
          own = add_run(bytes_left_q, sample3_q.run[g]);
        end
        shorter = (own < bytes_cut_q) ? own : bytes_cut_q;
        if (!sample3_q.pending && !sample3_q.restart) begin
          room_q[g]  <= own;
          until_q[g] <= own;
        end else if (sample3_q.pending && sample3_q.known && cut_ok_q && add_run(
                own, GATE_RUN_W'(1)
            ) >= bytes_cut_q) begin
          room_q[g]  <= add_run(bytes_cut_q, pend_ok_i ? pend_summary_i.start_run[g] : '0);
          until_q[g] <= shorter;
        end else begin
          room_q[g]  <= shorter;
          until_q[g] <= shorter;
        end
      end
    end
  end

  // allowance and margin, at the port's rate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      margin_q <= '0;
      admit_q  <= '0;
    end else begin
      margin_q <= ADM_W'((GATE_RATE_W'(rate_i) + GATE_RATE_W'((1 << MARGIN_SHIFT) - 1))
                         >> MARGIN_SHIFT);
      admit_q <= ADM_W'(allowance_i) + margin_q;
    end
  end

  // A new rate reaches the products, the stored runs and the margin in different cycles, so the
  // rooms read 0 until every stage holds bytes of one rate.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_prev_q   <= '0;
      rate_settle_q <= '0;
    end else begin
      rate_prev_q <= rate_i;
      if (rate_i != rate_prev_q) begin
        rate_settle_q <= RATE_SETTLE_W'(RATE_SETTLE);
      end else if (rate_settle_q != '0) begin
        rate_settle_q <= rate_settle_q - 1'b1;
      end
    end
  end

  assign rate_settling = rate_i != rate_prev_q || rate_settle_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_o <= gate_view_open();
    end else begin
      view_o.check <= enable_i;
      view_o.active <= PREEMPT_EN && active_i;
      view_o.open <= open_now;
      view_o.hold_bytes <= hold_bytes_i;
      for (int g = 0; g < int'(NUM_PRIOS); g++) begin
        logic [GATE_BYTES_W-1:0] room;
        logic relief;
        room = (open_now[g] && sample4_q.open[g] && !rate_settling) ?
            take_off(room_q[g], admit_q) : '0;
        // The stored hold states are those of every cycle after the first, which starts with hold
        // clear, so the first cycle of a list gives no relief.
        relief = open_now[g] && sample4_q.open[g] && sample4_q.running && !sample4_q.frozen
            && !sample4_q.first_cycle
            && sample4_q.ok && !sample4_q.pending && !sample4_q.restart && !rate_settling
            && sample4_q.close_hold[g]
            && sample4_q.relief_run[g] != '0;
        if (!enable_i) begin
          view_o.room[g] <= '1;
          view_o.until_open[g] <= '1;
          view_o.relief[g] <= 1'b0;
          view_o.relief_room[g] <= '0;
          view_o.longest[g] <= '1;
        end else if (!sample4_q.enable) begin
          view_o.room[g] <= '0;
          view_o.until_open[g] <= '0;
          view_o.relief[g] <= 1'b0;
          view_o.relief_room[g] <= '0;
          view_o.longest[g] <= '1;
        end else begin
          view_o.room[g] <= room;
          view_o.until_open[g] <= (open_now[g] || rate_settling) ? room :
              take_off(until_q[g], admit_q);
          view_o.relief[g] <= relief;
          view_o.relief_room[g] <= relief ? take_off(
              sample4_q.relief_run[g], ADM_W'(allowance_i)
          ) : '0;
          if (!running_i) begin
            view_o.longest[g] <= '1;
          end else if (oper_ok_i) begin
            view_o.longest[g] <= take_off(oper_summary_i.longest[g], admit_q);
          end else if (!longest_kept_q || took_i) begin
            view_o.longest[g] <= '0;
          end
        end
      end
    end
  end

  // While a pass remakes the operating list, longest keeps the reading of the old values, and
  // reads 0 when no reading of this list is there to keep.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      longest_kept_q <= 1'b0;
    end else begin
      longest_kept_q <= enable_i && sample4_q.enable && running_i && !took_i
          && (oper_ok_i || longest_kept_q);
    end
  end

  logic [NUM_PRIOS-1:0] listed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '1;
    end else begin
      listed_q <= running_i ? current_i.gates : admin_gates_i;
    end
  end

  `LUB_ASSERT(OpenOnlyByList, view_o.check |-> (view_o.open & ~listed_q) == '0)
  `LUB_ASSERT(OpenWithoutCheck, !view_o.check |-> (view_o.open == '1 && view_o.relief == '0))
  `LUB_ASSERT(LongestOpenWithoutList, (view_o.check && !$past(running_i)) |-> view_o.longest == '1)
  `LUB_ASSERT(NoHoldWithoutList, hold_o |-> $past(running_i))
  `LUB_ASSERT(ReliefOnlyOpen, (view_o.relief & ~view_o.open) == '0)
  for (genvar g = 0; g < NUM_PRIOS; g++) begin : g_bounds
    `LUB_ASSERT(ClosedHasNoRoom, !view_o.open[g] |-> view_o.room[g] == '0)
    `LUB_ASSERT(OpenUntilIsRoom,
                (view_o.check && view_o.open[g]) |-> view_o.until_open[g] == view_o.room[g])
    `LUB_ASSERT(ReliefRoomOnlyRelief, !view_o.relief[g] |-> view_o.relief_room[g] == '0)
  end
  `LUB_ASSERT(HoldOnlyActive, hold_o |-> $past(PREEMPT_EN && active_i && enable_i && running_i))
  `LUB_ASSERT_KNOWN(ViewKnown, {view_o, hold_o})

endmodule
