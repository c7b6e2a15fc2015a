`include "lub_assert.svh"

module lub_gate_port
  import lub_pkg::*;
#(
    parameter bit          PREEMPT_EN = 1'b1,
    parameter int unsigned FIFO_BYTES = 2 * CELL_BYTES
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    // time of day: the raw sample, the sample of this cycle's move and the move itself
    input  logic              [            TOD_W-1:0]                 tod_i,
    input  logic              [            TOD_W-1:0]                 now_i,
    input  logic              [                  6:0]                 delta_i,
    input  logic                                                      step_i,
    // registers
    input  logic                                                      enable_i,
    input  logic              [        NUM_PRIOS-1:0]                 admin_gates_i,
    input  logic                                                      active_i,
    input  logic              [                  7:0]                 wire_overhead_i,
    input  logic              [        GATE_NS_W-1:0]                 hold_advance_i,
    input  logic              [GATE_HOLD_BYTES_W-1:0]                 hold_bytes_i,
    input  logic              [      GATE_RATE_W-1:0]                 rate_i,
    input  logic              [     GATE_BYTES_W-1:0]                 allowance_i,
    input  logic                                                      change_i,
    input  logic              [                  1:0][     TOD_W-1:0] base_i,
    input  logic              [                  1:0][ GATE_NS_W-1:0] cycle_i,
    input  logic              [                  1:0][GATE_LEN_W-1:0] length_i,
    // state for the registers
    output logic                                                      oper_bank_o,
    output logic                                                      pending_o,
    output logic                                                      step_pending_o,
    output logic                                                      time_known_o,
    output logic                                                      running_o,
    output logic              [     GATE_ENTRY_W-1:0]                 entry_o,
    output logic              [        NUM_PRIOS-1:0]                 gates_o,
    output logic              [            TOD_W-1:0]                 change_time_o,
    output logic              [        NUM_PRIOS-1:0]                 short_gates_o,
    output logic                                                      changed_o,
    output logic                                                      wire_ready_o,
    output logic                                                      change_done_o,
    // remainder unit
    output logic                                                      rem_req_o,
    output logic                                                      rem_wire_o,
    output logic              [            TOD_W-1:0]                 rem_value_o,
    output logic              [            TOD_W-1:0]                 rem_base_o,
    output logic              [        GATE_NS_W-1:0]                 rem_divisor_o,
    input  logic                                                      rem_gnt_i,
    input  logic                                                      rem_done_i,
    input  logic              [            TOD_W-1:0]                 rem_result_i,
    // list and result reads
    output logic                                                      fetch_req_o,
    output logic                                                      fetch_bank_o,
    output logic              [     GATE_ENTRY_W-1:0]                 fetch_entry_o,
    input  logic                                                      fetch_gnt_i,
    input  lub_gate_entry_t                                           fetch_entry_i,
    input  lub_gate_result_t                                          fetch_result_i,
    // pass
    output logic                                                      pass_req_o,
    output logic                                                      pass_urgent_o,
    output logic                                                      pass_bank_o,
    input  logic                                                      pass_gnt_i,
    input  logic                                                      pass_done_i,
    input  logic                                                      pass_done_bank_i,
    input  lub_gate_summary_t                                         pass_summary_i,
    // transmit unit and MAC
    output lub_gate_view_t                                            view_o,
    output logic                                                      hold_o
);

  localparam int unsigned HALF_W = TOD_W / 2;
  localparam int unsigned LATE_W = 12;
  localparam int unsigned LEAD_W = GATE_NS_W + 2;
  localparam int unsigned WIRE_BYTES = MAX_FRAME_BYTES + FIFO_BYTES;
  localparam int unsigned WIRE_W = 17;
  localparam logic [GATE_NS_W-1:0] NS_MAX = '1;
  localparam int unsigned MARGIN_SHIFT = GATE_RATE_FRAC_W - $clog2(GATE_MARGIN_NS);
  // the hold rise is compared this early, for the cycle its sum takes
  localparam int unsigned RISE_EARLY_NS = 8;

  typedef enum logic [1:0] {
    JOB_IDLE,
    JOB_WANT,
    JOB_BUSY
  } job_state_e;

  typedef enum logic [1:0] {
    FETCH_NEXT,
    FETCH_START,
    FETCH_CURRENT
  } fetch_kind_e;

  // schedule
  logic                                 running_q;
  logic                                 oper_bank_q;
  logic              [GATE_ENTRY_W-1:0] entry_q;
  logic              [   GATE_NS_W-1:0] left_cycle_q;
  logic              [   GATE_NS_W-1:0] left_next_q;
  logic                                 has_next_q;
  lub_gate_entry_t                      current_q;
  lub_gate_result_t                     current_result_q;
  logic                                 current_ok_q;
  // the time to the next hold rise does not depend on the rate, so a pass leaves it in place
  logic                                 current_loaded_q;
  logic              [             1:0] start_loaded_q;
  lub_gate_entry_t                      next_q;
  lub_gate_result_t                     next_result_q;
  logic                                 next_ok_q;
  logic                                 next_fresh_q;
  lub_gate_entry_t   [             1:0] start_q;
  lub_gate_result_t  [             1:0] start_result_q;
  logic              [             1:0] start_ok_q;
  lub_gate_summary_t [             1:0] summary_q;
  logic              [             1:0] summary_ok_q;
  logic                                 hold_state_q;
  logic                                 first_cycle_q;

  // changes and restarts
  logic                                 pending_q;
  logic                                 restart_q;
  logic                                 frozen_q;
  logic                                 known_q;
  logic                                 cut_valid_q;
  logic              [             1:0] cut_settle_q;
  logic              [       TOD_W-1:0] cut_time_q;
  logic              [      HALF_W-1:0] cut_hi_less_q;
  logic              [       TOD_W-1:0] change_time_q;
  logic              [       TOD_W-1:0] request_time_q;
  logic              [             1:0] lead_stage_q;
  logic                                 lead_carry_q;
  logic              [      LEAD_W-1:0] lead_q;
  job_state_e                           job_q;
  logic                                 job_wire_q;
  logic                                 job_need_q;
  logic                                 wire_need_q;
  logic              [   GATE_NS_W-1:0] wire_ns_q;
  logic                                 wire_ready_q;
  logic              [ GATE_RATE_W-1:0] rate_seen_q;
  logic              [GATE_BYTES_W-1:0] allowance_seen_q;
  logic              [             7:0] overhead_seen_q;
  logic              [   GATE_NS_W-1:0] advance_seen_q;
  logic              [             1:0] pass_need_q;
  logic              [             1:0] stale_q;
  logic                                 lead_fresh_q;
  logic                                 pass_busy_q;
  logic              [ GATE_RATE_W-1:0] rate;
  logic              [      WIRE_W-1:0] wire_bytes;
  logic                                 pend_bank;
  logic                                 params_moved;

  // fetch
  logic                                 fetch_wait_q;
  fetch_kind_e                          fetch_kind_q;
  logic                                 fetch_bank_q;
  logic              [GATE_ENTRY_W-1:0] fetch_index_q;
  logic                                 want_next;
  logic                                 want_start;
  logic                                 want_current;
  fetch_kind_e                          fetch_kind;
  logic                                 fetch_back;
  logic                                 stalled;

  // distance to the change or restart time
  logic              [        HALF_W:0] cut_lo_q;
  logic                                 cut_hi_same_q;
  logic                                 cut_hi_next_q;
  logic                                 cut_hi_after_q;
  logic                                 cut_ready_q;
  logic                                 cut_ready;
  logic                                 cut_passed;
  logic              [   GATE_NS_W-1:0] cut_left;
  logic              [   GATE_NS_W-1:0] cut_aligned_q;
  logic                                 cut_aligned_ready_q;
  logic              [             6:0] cut_over;

  // schedule moves
  logic                                 frozen_now;
  logic                                 take;
  logic                                 cycle_cross;
  logic                                 entry_cross;
  logic              [             6:0] over_cycle;
  logic              [      LATE_W-1:0] over_entry;
  logic              [      LATE_W-1:0] late_q;
  logic                                 take_bank;
  lub_gate_entry_t                      take_start;
  logic              [   GATE_NS_W-1:0] take_cycle;
  logic              [  GATE_LEN_W-1:0] take_length;
  logic              [  GATE_LEN_W-1:0] oper_length;
  logic              [   GATE_NS_W-1:0] left_entry;
  logic                                 advance;

  assign rate = (rate_i == '0) ? GATE_RATE_W'(1) : rate_i;
  assign pend_bank = !oper_bank_q;
  assign oper_length = length_i[oper_bank_q];

  function automatic logic hold_after(logic state, lub_gate_op_e op);
    case (op)
      GATE_OP_HOLD: return 1'b1;
      GATE_OP_RELEASE: return 1'b0;
      default: return state;
    endcase
  endfunction

  // lead of a change: the unit's work, HOLD_ADVANCE and the wire time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_q <= '0;
    end else begin
      lead_q <= LEAD_W'(GATE_WORK_NS) + LEAD_W'(hold_advance_i) + LEAD_W'(wire_ns_q);
    end
  end

  // distance to the cut, from the raw sample so that it matches now_i in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_lo_q       <= '0;
      cut_hi_same_q  <= 1'b0;
      cut_hi_next_q  <= 1'b0;
      cut_hi_after_q <= 1'b0;
      cut_ready_q    <= 1'b0;
      cut_hi_less_q  <= '0;
    end else begin
      cut_lo_q       <= {1'b0, cut_time_q[HALF_W-1:0]} - {1'b0, tod_i[HALF_W-1:0]};
      cut_hi_same_q  <= cut_time_q[TOD_W-1:HALF_W] == tod_i[TOD_W-1:HALF_W];
      cut_hi_next_q  <= cut_hi_less_q == tod_i[TOD_W-1:HALF_W];
      cut_hi_after_q <= cut_time_q[TOD_W-1:HALF_W] > tod_i[TOD_W-1:HALF_W];
      cut_ready_q    <= cut_valid_q && cut_settle_q == '0;
      cut_hi_less_q  <= cut_time_q[TOD_W-1:HALF_W] - 1'b1;
    end
  end

  assign cut_ready = cut_ready_q && cut_valid_q;

  always_comb begin
    cut_passed = 1'b0;
    cut_left   = NS_MAX;
    if (cut_hi_same_q) begin
      cut_passed = cut_lo_q[HALF_W] || cut_lo_q[HALF_W-1:0] == '0;
      cut_left   = cut_lo_q[HALF_W] ? '0 : cut_lo_q[HALF_W-1:0];
    end else if (cut_hi_next_q) begin
      cut_left = cut_lo_q[HALF_W] ? cut_lo_q[HALF_W-1:0] : NS_MAX;
    end else if (!cut_hi_after_q) begin
      cut_passed = 1'b1;
      cut_left   = '0;
    end
  end

  assign cut_over = 7'(-cut_lo_q[HALF_W-1:0]);

  // The distance to the cut is a cycle ahead of the schedule registers, which hold the result of
  // the move made with it. The view takes both of the same time. In the cycle of a step the
  // distance is from the new tod to a cut made before the step, so it is not passed on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_aligned_q       <= '0;
      cut_aligned_ready_q <= 1'b0;
    end else begin
      cut_aligned_q       <= cut_left;
      cut_aligned_ready_q <= cut_ready && !take && !step_i;
    end
  end

  // moves of the running list
  assign frozen_now = frozen_q || step_i;
  assign take = enable_i && (pending_q || restart_q) && known_q && cut_ready && cut_passed
      && !step_i;
  assign take_bank = pending_q ? pend_bank : oper_bank_q;
  assign take_start = start_q[take_bank];
  assign take_cycle = cycle_i[take_bank];
  assign take_length = length_i[take_bank];
  assign cycle_cross = (left_cycle_q[GATE_NS_W-1:7] == '0) && (left_cycle_q[6:0] <= delta_i);
  assign entry_cross = has_next_q && (left_next_q[GATE_NS_W-1:7] == '0)
      && (left_next_q[6:0] <= delta_i);
  assign over_cycle = delta_i - left_cycle_q[6:0];
  assign over_entry = late_q + LATE_W'(delta_i) - LATE_W'(left_next_q[6:0]);
  assign left_entry = (has_next_q && left_next_q < left_cycle_q) ? left_next_q : left_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q        <= 1'b0;
      oper_bank_q      <= 1'b0;
      entry_q          <= '0;
      left_cycle_q     <= '0;
      left_next_q      <= '0;
      late_q           <= '0;
      has_next_q       <= 1'b0;
      current_q        <= '0;
      current_result_q <= '0;
      current_ok_q     <= 1'b0;
      current_loaded_q <= 1'b0;
      start_loaded_q   <= '0;
      next_q           <= '0;
      next_result_q    <= '0;
      next_ok_q        <= 1'b0;
      next_fresh_q     <= 1'b0;
      start_q          <= '0;
      start_result_q   <= '0;
      start_ok_q       <= '0;
      hold_state_q     <= 1'b0;
      first_cycle_q    <= 1'b0;
      changed_o        <= 1'b0;
      change_done_o    <= 1'b0;
    end else begin
      changed_o     <= 1'b0;
      change_done_o <= 1'b0;

      // fetched words
      if (fetch_back) begin
        case (fetch_kind_q)
          FETCH_NEXT: begin
            if (running_q && fetch_bank_q == oper_bank_q
                && fetch_index_q == entry_q + 1'b1 && !(next_ok_q && next_fresh_q)) begin
              next_q        <= fetch_entry_i;
              next_result_q <= fetch_result_i;
              next_ok_q     <= 1'b1;
              next_fresh_q  <= 1'b1;
            end
          end
          FETCH_START: begin
            start_q[fetch_bank_q]        <= fetch_entry_i;
            start_result_q[fetch_bank_q] <= fetch_result_i;
            start_ok_q[fetch_bank_q]     <= 1'b1;
            start_loaded_q[fetch_bank_q] <= 1'b1;
          end
          default: begin
            if (running_q && fetch_bank_q == oper_bank_q && fetch_index_q == entry_q
                && !stalled) begin
              current_result_q <= fetch_result_i;
              current_ok_q     <= 1'b1;
              current_loaded_q <= 1'b1;
            end
          end
        endcase
      end

      if (change_i) begin
        start_ok_q[pend_bank] <= 1'b0;
        start_loaded_q[pend_bank] <= 1'b0;
      end

      // a pass leaves the copies of its list stale
      if (pass_done_i) begin
        start_ok_q[pass_done_bank_i] <= 1'b0;
        if (pass_done_bank_i == oper_bank_q) begin
          current_ok_q <= 1'b0;
          next_fresh_q <= 1'b0;
        end
      end

      if (!enable_i) begin
        running_q    <= 1'b0;
        hold_state_q <= 1'b0;
      end else if (take) begin
        // the new list starts from entry 0 at the change time
        running_q <= 1'b1;
        oper_bank_q <= take_bank;
        entry_q <= '0;
        current_q <= take_start;
        current_result_q <= start_result_q[take_bank];
        current_ok_q <= start_ok_q[take_bank] && !(pass_done_i && pass_done_bank_i == take_bank);
        current_loaded_q <= start_loaded_q[take_bank];
        next_ok_q <= 1'b0;
        left_cycle_q <= take_cycle - GATE_NS_W'(cut_over);
        left_next_q <= take_start.interval - GATE_NS_W'(cut_over);
        late_q <= '0;
        has_next_q <= take_length > GATE_LEN_W'(1);
        hold_state_q <= hold_after(1'b0, take_start.op);
        first_cycle_q <= 1'b1;
        changed_o <= 1'b1;
        change_done_o <= pending_q;
      end else if (running_q && !frozen_now) begin
        if (cycle_cross) begin
          entry_q <= '0;
          current_q <= start_q[oper_bank_q];
          current_result_q <= start_result_q[oper_bank_q];
          current_ok_q <= start_ok_q[oper_bank_q];
          current_loaded_q <= start_loaded_q[oper_bank_q];
          next_ok_q <= 1'b0;
          left_cycle_q <= cycle_i[oper_bank_q] - GATE_NS_W'(over_cycle);
          left_next_q <= start_q[oper_bank_q].interval - GATE_NS_W'(over_cycle);
          late_q <= '0;
          has_next_q <= oper_length > GATE_LEN_W'(1);
          first_cycle_q <= 1'b0;
          // the last entry may be cut to less than a cycle and pass unseen, but not its operation
          hold_state_q <= hold_after(
              (entry_cross && next_ok_q && left_next_q < left_cycle_q) ? hold_after(
                  hold_state_q, next_q.op
              ) : hold_state_q,
              start_q[oper_bank_q].op
          );
        end else if (entry_cross && !next_ok_q) begin
          // Without the next entry the schedule waits and counts the time it is late, so that
          // it catches up exactly. The rooms read zero meanwhile.
          left_cycle_q     <= left_cycle_q - GATE_NS_W'(delta_i);
          left_next_q      <= '0;
          late_q           <= over_entry[LATE_W-1] ? late_q : over_entry;
          current_ok_q     <= 1'b0;
          current_loaded_q <= 1'b0;
        end else if (entry_cross) begin
          late_q           <= '0;
          entry_q          <= entry_q + 1'b1;
          current_q        <= next_q;
          current_result_q <= next_result_q;
          current_ok_q     <= next_ok_q && next_fresh_q;
          current_loaded_q <= next_ok_q;
          next_ok_q        <= 1'b0;
          left_cycle_q     <= left_cycle_q - GATE_NS_W'(delta_i);
          left_next_q      <= next_q.interval - GATE_NS_W'(over_entry);
          has_next_q       <= GATE_LEN_W'(entry_q) + GATE_LEN_W'(2) < oper_length;
          hold_state_q     <= hold_after(hold_state_q, next_q.op);
        end else begin
          left_cycle_q <= left_cycle_q - GATE_NS_W'(delta_i);
          left_next_q  <= left_next_q - GATE_NS_W'(delta_i);
        end
      end
    end
  end

  // changes, restarts and the jobs of the remainder unit
  assign params_moved = rate_i != rate_seen_q || allowance_i != allowance_seen_q
      || wire_overhead_i != overhead_seen_q || hold_advance_i != advance_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q        <= 1'b0;
      restart_q        <= 1'b0;
      frozen_q         <= 1'b0;
      known_q          <= 1'b0;
      cut_valid_q      <= 1'b0;
      cut_settle_q     <= '0;
      cut_time_q       <= '0;
      change_time_q    <= '0;
      request_time_q   <= '0;
      lead_stage_q     <= '0;
      lead_carry_q     <= 1'b0;
      job_q            <= JOB_IDLE;
      job_wire_q       <= 1'b0;
      job_need_q       <= 1'b0;
      wire_need_q      <= 1'b1;
      wire_ns_q        <= '0;
      wire_ready_q     <= 1'b0;
      rate_seen_q      <= '0;
      allowance_seen_q <= '0;
      overhead_seen_q  <= '0;
      advance_seen_q   <= '0;
      pass_need_q      <= '0;
      stale_q          <= '0;
      lead_fresh_q     <= 1'b0;
      pass_busy_q      <= 1'b0;
    end else begin
      rate_seen_q      <= rate_i;
      allowance_seen_q <= allowance_i;
      overhead_seen_q  <= wire_overhead_i;
      advance_seen_q   <= hold_advance_i;
      if (cut_settle_q != '0) begin
        cut_settle_q <= cut_settle_q - 1'b1;
      end

      // The wire time and the stored bytes follow the rate, allowance and overhead. Bytes stored
      // at another rate are not used until a pass has made them again.
      lead_fresh_q <= !wire_need_q && !(job_wire_q && job_q != JOB_IDLE);
      if (rate_i != rate_seen_q) begin
        stale_q <= '1;
      end
      if (pass_done_i && !pass_need_q[pass_done_bank_i]) begin
        stale_q[pass_done_bank_i] <= 1'b0;
      end
      if (params_moved) begin
        wire_need_q <= 1'b1;
        if (running_q) begin
          pass_need_q[oper_bank_q] <= 1'b1;
        end
        if (pending_q) begin
          pass_need_q[pend_bank] <= 1'b1;
        end
      end

      // earliest start X = t0 + lead, in two halves
      case (lead_stage_q)
        2'd1: begin
          // the lead waits for a wire time of the rate now in force
          if (lead_fresh_q && !wire_need_q) begin
            {lead_carry_q, cut_time_q[HALF_W-1:0]} <= {1'b0, request_time_q[HALF_W-1:0]}
                + {1'b0, lead_q[HALF_W-1:0]};
            lead_stage_q <= 2'd2;
          end
        end
        2'd2: begin
          cut_time_q[TOD_W-1:HALF_W] <= request_time_q[TOD_W-1:HALF_W]
              + HALF_W'(lead_q[LEAD_W-1:HALF_W]) + HALF_W'(lead_carry_q);
          cut_valid_q <= 1'b1;
          cut_settle_q <= 2'd2;
          job_need_q <= 1'b1;
          lead_stage_q <= 2'd0;
        end
        default: ;
      endcase

      // jobs, change times first
      case (job_q)
        JOB_IDLE: begin
          if (job_need_q && lead_stage_q == 2'd0) begin
            job_q      <= JOB_WANT;
            job_wire_q <= 1'b0;
          end else if (wire_need_q) begin
            job_q      <= JOB_WANT;
            job_wire_q <= 1'b1;
          end
        end
        JOB_WANT: begin
          if (!rem_req_o) begin
            job_q <= JOB_IDLE;
          end else if (rem_gnt_i) begin
            job_q <= JOB_BUSY;
            if (job_wire_q) begin
              wire_need_q <= params_moved;
            end else begin
              job_need_q <= 1'b0;
            end
          end
        end
        JOB_BUSY: begin
          if (rem_done_i) begin
            job_q <= JOB_IDLE;
            if (job_wire_q) begin
              if (!wire_need_q) begin
                wire_ns_q    <= rem_result_i[GATE_NS_W-1:0];
                wire_ready_q <= 1'b1;
              end
            end else if (!job_need_q && lead_stage_q == 2'd0 && (pending_q || restart_q)) begin
              known_q      <= 1'b1;
              cut_time_q   <= rem_result_i;
              cut_settle_q <= 2'd2;
            end
          end
        end
        default: job_q <= JOB_IDLE;
      endcase

      // passes
      if (pass_gnt_i) begin
        pass_busy_q <= 1'b1;
        pass_need_q[pass_bank_o] <= 1'b0;
      end
      if (pass_done_i) begin
        pass_busy_q <= 1'b0;
      end

      // Software may rewrite the administrative list once no change is pending, so a pass of it
      // still wanted after a cancel or a change is dropped.
      if (!pending_q) begin
        pass_need_q[pend_bank] <= 1'b0;
      end

      if (!enable_i) begin
        // clearing ENABLE stops the list and cancels what is pending
        pending_q    <= 1'b0;
        restart_q    <= 1'b0;
        frozen_q     <= 1'b0;
        known_q      <= 1'b0;
        cut_valid_q  <= 1'b0;
        job_need_q   <= 1'b0;
        lead_stage_q <= '0;
      end else if (take) begin
        pending_q     <= 1'b0;
        restart_q     <= 1'b0;
        frozen_q      <= 1'b0;
        known_q       <= 1'b0;
        cut_valid_q   <= 1'b0;
        change_time_q <= cut_time_q;
      end else if (change_i || (step_i && (pending_q || restart_q || running_q))) begin
        // a change, or a step on a port with a list: a new earliest start from now
        pending_q      <= pending_q || change_i;
        restart_q      <= restart_q || (step_i && !pending_q && !change_i);
        frozen_q       <= frozen_q || (step_i && running_q);
        known_q        <= 1'b0;
        cut_valid_q    <= 1'b0;
        request_time_q <= now_i;
        lead_stage_q   <= 2'd1;
        job_need_q     <= 1'b0;
        if (change_i) begin
          pass_need_q[pend_bank] <= 1'b1;
        end
      end
    end
  end

  // a change time is asked for only while its change or restart is pending and X is in place
  assign rem_req_o = (job_q == JOB_WANT)
      && (job_wire_q || ((pending_q || restart_q) && enable_i && lead_stage_q == 2'd0));
  assign rem_wire_o = job_wire_q;
  assign wire_bytes = WIRE_W'(WIRE_BYTES) + WIRE_W'(wire_overhead_i) + WIRE_W'(allowance_i);
  assign rem_value_o = job_wire_q ? (TOD_W'(wire_bytes) << GATE_RATE_FRAC_W) : cut_time_q;
  assign rem_base_o = base_i[pending_q?pend_bank : oper_bank_q];
  assign rem_divisor_o = job_wire_q ? GATE_NS_W'(rate) : cycle_i[pending_q?pend_bank : oper_bank_q];

  // passes, the pending list first
  assign pass_req_o = !pass_busy_q && (pass_need_q != '0);
  assign pass_urgent_o = pending_q && pass_need_q[pend_bank];
  assign wire_ready_o = wire_ready_q;
  assign pass_bank_o = pass_need_q[pend_bank] ? pend_bank : oper_bank_q;

  // reads: the next entry first, then entry 0 of either list, then the current entry again
  assign want_next = running_q && has_next_q && !(next_ok_q && next_fresh_q);
  assign want_start = (!start_ok_q[oper_bank_q] && running_q && summary_ok_q[oper_bank_q])
      || (!start_ok_q[pend_bank] && pending_q && summary_ok_q[pend_bank]);
  assign stalled = has_next_q && left_next_q == '0;
  assign want_current = running_q && !current_ok_q && !stalled && summary_ok_q[oper_bank_q];

  always_comb begin
    fetch_kind    = FETCH_CURRENT;
    fetch_bank_o  = oper_bank_q;
    fetch_entry_o = entry_q;
    if (want_next) begin
      fetch_kind    = FETCH_NEXT;
      fetch_entry_o = entry_q + 1'b1;
    end else if (want_start) begin
      fetch_kind    = FETCH_START;
      fetch_bank_o  = (!start_ok_q[oper_bank_q] && running_q) ? oper_bank_q : pend_bank;
      fetch_entry_o = '0;
    end
  end

  // One read in flight. A pass of the running list leaves each result word old or new, and the
  // words read meanwhile are read again when it ends.
  assign fetch_req_o = !fetch_wait_q && (want_next || want_start || want_current);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_wait_q  <= 1'b0;
      fetch_kind_q  <= FETCH_NEXT;
      fetch_bank_q  <= 1'b0;
      fetch_index_q <= '0;
    end else begin
      fetch_wait_q <= fetch_req_o && fetch_gnt_i;
      if (fetch_req_o && fetch_gnt_i) begin
        fetch_kind_q  <= fetch_kind;
        fetch_bank_q  <= fetch_bank_o;
        fetch_index_q <= fetch_entry_o;
      end
    end
  end

  assign fetch_back = fetch_wait_q && !(pass_done_i && pass_done_bank_i == fetch_bank_q);

  // summaries of the passes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_q    <= '0;
      summary_ok_q <= '0;
    end else begin
      if (pass_gnt_i) begin
        summary_ok_q[pass_bank_o] <= 1'b0;
      end
      if (pass_done_i) begin
        summary_q[pass_done_bank_i]    <= pass_summary_i;
        summary_ok_q[pass_done_bank_i] <= !pass_need_q[pass_done_bank_i];
      end
      if (change_i) begin
        summary_ok_q[pend_bank] <= 1'b0;
      end
    end
  end

  // view and hold
  lub_gate_view_t view_d;
  logic hold_d;

  lub_gate_port_view #(
      .PREEMPT_EN(PREEMPT_EN),
      .MARGIN_SHIFT(MARGIN_SHIFT),
      .RISE_EARLY_NS(RISE_EARLY_NS)
  ) u_view (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_i),
      .admin_gates_i (admin_gates_i),
      .active_i      (active_i),
      .rate_i        (rate),
      .allowance_i   (allowance_i),
      .hold_advance_i(hold_advance_i),
      .hold_bytes_i  (hold_bytes_i),
      .running_i     (running_q),
      .frozen_i      (frozen_q),
      .pending_i     (pending_q),
      .restart_i     (restart_q),
      .known_i       (known_q),
      .cut_ready_i   (cut_aligned_ready_q),
      .cut_left_i    (cut_aligned_q),
      .left_entry_i  (left_entry),
      .current_i     (current_q),
      .result_i      (current_result_q),
      .result_ok_i   (current_ok_q && !stalled && !stale_q[oper_bank_q]),
      .rise_ok_i     (current_loaded_q && !stalled),
      .hold_state_i  (hold_state_q),
      .took_i        (changed_o),
      .first_cycle_i (first_cycle_q),
      .oper_summary_i(summary_q[oper_bank_q]),
      .oper_ok_i     (summary_ok_q[oper_bank_q] && !stale_q[oper_bank_q]),
      .pend_summary_i(summary_q[pend_bank]),
      .pend_ok_i     (summary_ok_q[pend_bank] && pending_q && !stale_q[pend_bank]),
      .view_o        (view_d),
      .hold_o        (hold_d)
  );

  assign view_o = view_d;
  assign hold_o = hold_d;

  // state for the registers
  assign oper_bank_o = oper_bank_q;
  assign pending_o = pending_q;
  assign step_pending_o = restart_q;
  assign time_known_o = known_q;
  assign running_o = running_q;
  assign entry_o = entry_q;
  assign gates_o = view_d.open;
  // the change time of the pending change or restart once known, else of the last one taken
  assign change_time_o = known_q ? cut_time_q : change_time_q;
  assign short_gates_o  = (running_q && summary_ok_q[oper_bank_q]) ?
      summary_q[oper_bank_q].short_gates : '0;

  `LUB_ASSERT(EntryBelowLength, running_q |-> GATE_LEN_W'(entry_q) < oper_length)
  assign advance = running_q && !frozen_now && !take && entry_cross && !cycle_cross && next_ok_q;

  `LUB_ASSERT(LateBelowInterval, advance |-> GATE_NS_W'(over_entry) < next_q.interval)
  `LUB_ASSERT(SmallOverrun,
              take |-> (cut_lo_q[HALF_W-1:0] == '0 || cut_lo_q[HALF_W-1:0] >= HALF_W'(-64)))
  `LUB_ASSERT(PassBeforeChange, take |-> summary_ok_q[take_bank])
  `LUB_ASSERT_KNOWN(StateKnown, {running_q, pending_q, restart_q, entry_q, hold_o})

endmodule
