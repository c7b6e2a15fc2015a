`include "lub_assert.svh"

module lub_gate_pass
  import lub_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // job, taken while idle
    input  logic                                 start_i,
    input  logic              [  GATE_LEN_W-1:0] length_i,
    input  logic              [   GATE_NS_W-1:0] cycle_i,
    input  logic              [ GATE_RATE_W-1:0] rate_i,
    input  logic              [             7:0] wire_overhead_i,
    input  logic              [GATE_BYTES_W-1:0] allowance_i,
    output logic                                 idle_o,
    // list reads, the word the cycle after the grant
    output logic                                 rd_req_o,
    output logic              [GATE_ENTRY_W-1:0] rd_entry_o,
    input  logic                                 rd_gnt_i,
    input  lub_gate_entry_t                      rd_data_i,
    // results
    output logic                                 wr_en_o,
    output logic              [GATE_ENTRY_W-1:0] wr_entry_o,
    output lub_gate_result_t                     wr_data_o,
    output logic                                 done_o,
    output lub_gate_summary_t                    summary_o
);

  localparam logic [GATE_NS_W-1:0] NS_MAX = '1;
  localparam logic [GATE_RUN_W-1:0] RUN_MAX = '1;
  localparam int unsigned HALF_NS_W = GATE_NS_W / 2;
  localparam int unsigned PROD_W = 2 * GATE_RATE_W;
  localparam int unsigned UPPER_KEEP = GATE_RUN_W - (HALF_NS_W - GATE_RATE_FRAC_W);
  localparam int unsigned SHORT_W = GATE_RUN_W;
  localparam logic [1:0] LAST_LAP = 2'd2;

  typedef enum logic [2:0] {
    PASS_IDLE,
    PASS_LOAD,
    PASS_PREP,
    PASS_LAP,
    PASS_DRAIN,
    PASS_TAIL,
    PASS_WAIT
  } pass_state_e;

  typedef enum logic [1:0] {
    CONV_RUN,
    CONV_RELIEF,
    CONV_LONGEST,
    CONV_START
  } conv_kind_e;

  // values of one entry, or of its successor in the backward laps
  typedef struct packed {
    logic [NUM_PRIOS-1:0][GATE_NS_W-1:0] run;
    logic [NUM_PRIOS-1:0] close_hold;
    logic [NUM_PRIOS-1:0][GATE_NS_W-1:0] relief;
    logic [NUM_PRIOS-1:0][GATE_NS_W-1:0] release_run;
    logic [GATE_NS_W-1:0] to_rise;
  } chain_t;

  function automatic logic [GATE_NS_W-1:0] add_ns(logic [GATE_NS_W-1:0] a, logic [GATE_NS_W-1:0] b);
    logic [GATE_NS_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[GATE_NS_W] ? NS_MAX : sum[GATE_NS_W-1:0];
  endfunction

  pass_state_e state_q;
  logic [GATE_LEN_W-1:0] length_q;
  logic [GATE_NS_W-1:0] cycle_q;
  logic [GATE_RATE_W-1:0] rate_q;
  logic [SHORT_W-1:0] short_limit_q;

  // entries of the list as they run
  logic [GATE_ENTRIES-1:0][NUM_PRIOS-1:0] gates_q;
  logic [GATE_ENTRIES-1:0] hold_op_q;
  logic [GATE_ENTRIES-1:0] release_op_q;
  logic [GATE_ENTRIES-1:0][GATE_NS_W-1:0] span_q;
  logic [GATE_ENTRIES-1:0] seen_q;
  logic [GATE_ENTRIES-1:0] last_q;
  logic [GATE_LEN_W-1:0] running_q;
  logic end_state_q;

  // load
  logic [GATE_LEN_W-1:0] req_index_q;
  logic [GATE_LEN_W-1:0] got_index_q;
  logic back_q;
  logic back2_q;
  lub_gate_entry_t word_q;
  logic [GATE_ENTRY_W-1:0] word_index_q;
  logic [GATE_NS_W:0] offset_q;
  logic [GATE_NS_W-1:0] rest_q;
  logic runs_q;
  logic seen_run_q;
  logic last_run_q;

  // laps
  logic [1:0] lap_q;
  logic [GATE_ENTRY_W-1:0] index_q;
  logic [GATE_ENTRY_W-1:0] succ_q;
  logic [GATE_NS_W-1:0] succ_span_q;
  logic [NUM_PRIOS-1:0] succ_gates_q;
  logic succ_hold_op_q;
  logic succ_release_q;
  logic succ_state_q;
  logic longest_valid_q;
  logic [NUM_PRIOS-1:0] longest_mask_q;
  logic [NUM_PRIOS-1:0][GATE_NS_W-1:0] longest_sum_q;
  chain_t chain_q;
  chain_t chain_d;
  logic step;
  logic [NUM_PRIOS-1:0][GATE_NS_W-1:0] sum;
  logic [GATE_NS_W-1:0] rise_sum;
  logic [NUM_PRIOS-1:0][GATE_NS_W-1:0] longest_q;
  logic [NUM_PRIOS-1:0][GATE_NS_W-1:0] start_run_q;
  logic [GATE_NS_W-1:0] first_rise_q;

  // emitter and converter
  logic emit_q;
  logic emit_phase_q;
  logic [GATE_ENTRY_W-1:0] emit_index_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // the release runs stay in the laps
  chain_t emit_chain_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tail_phase_q;
  logic conv_valid;
  conv_kind_e conv_kind;
  logic [NUM_PRIOS-1:0][GATE_NS_W-1:0] conv_in;
  logic conv1_valid_q;
  conv_kind_e conv1_kind_q;
  logic [GATE_ENTRY_W-1:0] conv1_index_q;
  logic [NUM_PRIOS-1:0] conv1_hold_q;
  logic [GATE_NS_W-1:0] conv1_rise_q;
  logic [NUM_PRIOS-1:0][PROD_W-1:0] conv1_lo_q;
  logic [NUM_PRIOS-1:0][PROD_W-1:0] conv1_hi_q;
  logic [NUM_PRIOS-1:0][GATE_RUN_W-1:0] conv_bytes;
  logic [NUM_PRIOS-1:0][GATE_RUN_W-1:0] run_bytes_q;
  lub_gate_summary_t summary_q;
  logic done_q;

  // load: offsets in the first stage, spans and hold states in the second
  assign rd_req_o   = (state_q == PASS_LOAD) && (req_index_q < length_q);
  assign rd_entry_o = GATE_ENTRY_W'(req_index_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= PASS_IDLE;
      length_q       <= '0;
      cycle_q        <= '0;
      rate_q         <= '0;
      short_limit_q  <= '0;
      req_index_q    <= '0;
      got_index_q    <= '0;
      back_q         <= 1'b0;
      back2_q        <= 1'b0;
      word_q         <= '0;
      word_index_q   <= '0;
      offset_q       <= '0;
      rest_q         <= '0;
      runs_q         <= 1'b0;
      gates_q        <= '0;
      hold_op_q      <= '0;
      release_op_q   <= '0;
      span_q         <= '0;
      seen_q         <= '0;
      last_q         <= '0;
      seen_run_q     <= 1'b0;
      last_run_q     <= 1'b0;
      running_q      <= '0;
      end_state_q    <= 1'b0;
      lap_q          <= '0;
      index_q        <= '0;
      succ_q         <= '0;
      succ_span_q    <= '0;
      succ_gates_q   <= '0;
      succ_hold_op_q <= 1'b0;
      succ_release_q <= 1'b0;
      succ_state_q   <= 1'b0;
      chain_q        <= '0;
      longest_q      <= '0;
      start_run_q    <= '0;
      first_rise_q   <= '0;
      tail_phase_q   <= 1'b0;
    end else begin
      back_q  <= rd_req_o && rd_gnt_i;
      back2_q <= back_q;
      case (state_q)
        PASS_IDLE: begin
          if (start_i) begin
            length_q <= length_i;
            cycle_q <= cycle_i;
            rate_q <= (rate_i == '0) ? GATE_RATE_W'(1) : rate_i;
            short_limit_q <= SHORT_W'(MAX_FRAME_BYTES) + SHORT_W'(wire_overhead_i)
                + SHORT_W'(allowance_i);
            req_index_q <= '0;
            got_index_q <= '0;
            offset_q <= '0;
            running_q <= '0;
            seen_run_q <= 1'b0;
            last_run_q <= 1'b0;
            state_q <= PASS_LOAD;
          end
        end

        PASS_LOAD: begin
          if (rd_req_o && rd_gnt_i) begin
            req_index_q <= req_index_q + 1'b1;
          end
          if (back_q) begin
            word_q <= rd_data_i;
            word_index_q <= GATE_ENTRY_W'(got_index_q);
            rest_q <= cycle_q - offset_q[GATE_NS_W-1:0];
            runs_q <= !offset_q[GATE_NS_W] && offset_q[GATE_NS_W-1:0] < cycle_q;
            offset_q     <= (offset_q[GATE_NS_W] || offset_q[GATE_NS_W-1:0] >= cycle_q) ? offset_q
                : {1'b0, offset_q[GATE_NS_W-1:0]} + {1'b0, rd_data_i.interval};
            got_index_q <= got_index_q + 1'b1;
          end
          if (back2_q) begin
            // an entry that starts at or after the cycle's end is cut
            if (runs_q) begin
              logic last;
              last = (GATE_LEN_W'(word_index_q) + 1'b1 == length_q);
              span_q[word_index_q] <= (last || word_q.interval >= rest_q) ? rest_q : word_q.interval;
              gates_q[word_index_q] <= word_q.gates;
              hold_op_q[word_index_q] <= (word_q.op == GATE_OP_HOLD);
              release_op_q[word_index_q] <= (word_q.op == GATE_OP_RELEASE);
              seen_q[word_index_q] <= seen_run_q || word_q.op == GATE_OP_HOLD
                  || word_q.op == GATE_OP_RELEASE;
              last_q[word_index_q] <= (word_q.op == GATE_OP_HOLD) ? 1'b1 :
                  (word_q.op == GATE_OP_RELEASE) ? 1'b0 : last_run_q;
              seen_run_q <= seen_run_q || word_q.op == GATE_OP_HOLD || word_q.op == GATE_OP_RELEASE;
              last_run_q <= (word_q.op == GATE_OP_HOLD) ? 1'b1 :
                  (word_q.op == GATE_OP_RELEASE) ? 1'b0 : last_run_q;
              running_q <= GATE_LEN_W'(word_index_q) + 1'b1;
            end
            if (GATE_LEN_W'(word_index_q) + 1'b1 == length_q) begin
              state_q <= PASS_PREP;
            end
          end
        end

        // entry 0 is the successor of the last entry that runs
        PASS_PREP: begin
          succ_span_q    <= span_q[0];
          succ_gates_q   <= gates_q[0];
          succ_hold_op_q <= hold_op_q[0];
          succ_release_q <= release_op_q[0];
          succ_state_q   <= seen_q[0] ? last_q[0] : end_state_q;
          state_q        <= PASS_LAP;
        end

        // Three laps backward from the last entry that runs. A run is exact after the first
        // lap, the run after a release after the second and the relief after the third.
        PASS_LAP: begin
          if (step) begin
            chain_q        <= chain_d;
            succ_q         <= index_q;
            succ_span_q    <= span_q[index_q];
            succ_gates_q   <= gates_q[index_q];
            succ_hold_op_q <= hold_op_q[index_q];
            succ_release_q <= release_op_q[index_q];
            succ_state_q   <= seen_q[index_q] ? last_q[index_q] : end_state_q;
            if (lap_q == LAST_LAP && succ_q == '0) begin
              for (int g = 0; g < int'(NUM_PRIOS); g++) begin
                start_run_q[g] <= succ_gates_q[g] ? sum[g] : '0;
              end
              first_rise_q <= succ_hold_op_q ? '0 : rise_sum;
            end
            if (index_q == '0) begin
              index_q <= GATE_ENTRY_W'(running_q - 1'b1);
              lap_q   <= lap_q + 1'b1;
              if (lap_q == LAST_LAP) begin
                state_q <= PASS_DRAIN;
              end
            end else begin
              index_q <= index_q - 1'b1;
            end
          end
        end

        PASS_DRAIN: begin
          if (!emit_q) begin
            state_q      <= PASS_TAIL;
            tail_phase_q <= 1'b0;
          end
        end

        PASS_TAIL: begin
          tail_phase_q <= 1'b1;
          if (tail_phase_q) begin
            state_q <= PASS_WAIT;
          end
        end

        PASS_WAIT: begin
          if (done_q) begin
            state_q <= PASS_IDLE;
          end
        end

        default: state_q <= PASS_IDLE;
      endcase

      if (longest_valid_q) begin
        for (int g = 0; g < int'(NUM_PRIOS); g++) begin
          if (longest_mask_q[g] && longest_sum_q[g] > longest_q[g]) begin
            longest_q[g] <= longest_sum_q[g];
          end
        end
      end

      // a new job starts its laps from the virtual successor of the last entry
      if (state_q == PASS_IDLE && start_i) begin
        lap_q           <= '0;
        succ_q          <= '0;
        longest_q       <= '0;
        start_run_q     <= '0;
        chain_q         <= '0;
        chain_q.run     <= {NUM_PRIOS{NS_MAX}};
        chain_q.to_rise <= NS_MAX;
      end
      if (state_q == PASS_LOAD && back2_q && GATE_LEN_W'(word_index_q) + 1'b1 == length_q) begin
        index_q <= GATE_ENTRY_W'(runs_q ? GATE_LEN_W'(word_index_q) : running_q - 1'b1);
        end_state_q <= runs_q ?
            ((word_q.op == GATE_OP_HOLD) || ((word_q.op != GATE_OP_RELEASE) && last_run_q)) :
            last_run_q;
      end
    end
  end

  // longest open runs, a cycle after the step that gives them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      longest_valid_q <= 1'b0;
      longest_mask_q  <= '0;
      longest_sum_q   <= '0;
    end else begin
      longest_valid_q <= step && lap_q == LAST_LAP;
      longest_mask_q  <= succ_gates_q;
      longest_sum_q   <= sum;
    end
  end

  // one backward step: entry index_q from its successor
  assign rise_sum = add_ns(succ_span_q, chain_q.to_rise);

  always_comb begin
    for (int g = 0; g < int'(NUM_PRIOS); g++) begin
      logic same;
      same = (gates_q[index_q][g] == succ_gates_q[g]);
      sum[g] = add_ns(succ_span_q, chain_q.run[g]);
      chain_d.run[g] = same ? sum[g] : '0;
      chain_d.close_hold[g] = same ? chain_q.close_hold[g] : succ_state_q;
      chain_d.release_run[g] = succ_release_q ? (succ_gates_q[g] ? sum[g] : '0) :
          chain_q.release_run[g];
      chain_d.relief[g] = same ? chain_q.relief[g] : chain_q.release_run[g];
    end
    chain_d.to_rise = succ_hold_op_q ? '0 : rise_sum;
  end

  // in the last lap a step waits until the emitter has taken the runs of the entry before
  assign step = (state_q == PASS_LAP) && !(lap_q == LAST_LAP && emit_q && !emit_phase_q);

  // emitter: the runs of an entry in one cycle, its reliefs in the next
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_q       <= 1'b0;
      emit_phase_q <= 1'b0;
      emit_index_q <= '0;
      emit_chain_q <= '0;
    end else begin
      if (emit_q) begin
        emit_phase_q <= !emit_phase_q;
        if (emit_phase_q) begin
          emit_q <= 1'b0;
        end
      end
      if (step && lap_q == LAST_LAP) begin
        emit_q       <= 1'b1;
        emit_phase_q <= 1'b0;
        emit_index_q <= index_q;
        emit_chain_q <= chain_d;
      end
    end
  end

  always_comb begin
    conv_valid = 1'b0;
    conv_kind  = CONV_RUN;
    conv_in    = emit_chain_q.run;
    if (emit_q) begin
      conv_valid = 1'b1;
      conv_kind  = emit_phase_q ? CONV_RELIEF : CONV_RUN;
      conv_in    = emit_phase_q ? emit_chain_q.relief : emit_chain_q.run;
    end else if (state_q == PASS_TAIL) begin
      conv_valid = 1'b1;
      conv_kind  = tail_phase_q ? CONV_START : CONV_LONGEST;
      conv_in    = tail_phase_q ? start_run_q : longest_q;
    end
  end

  // ns to bytes at the rate, in two stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conv1_valid_q <= 1'b0;
      conv1_kind_q  <= CONV_RUN;
      conv1_index_q <= '0;
      conv1_hold_q  <= '0;
      conv1_rise_q  <= '0;
      conv1_lo_q    <= '0;
      conv1_hi_q    <= '0;
    end else begin
      conv1_valid_q <= conv_valid;
      conv1_kind_q  <= conv_kind;
      conv1_index_q <= emit_index_q;
      conv1_hold_q  <= emit_chain_q.close_hold;
      conv1_rise_q  <= emit_chain_q.to_rise;
      for (int g = 0; g < int'(NUM_PRIOS); g++) begin
        conv1_lo_q[g] <= PROD_W'(conv_in[g][HALF_NS_W-1:0]) * PROD_W'(rate_q);
        conv1_hi_q[g] <= PROD_W'(conv_in[g][GATE_NS_W-1:HALF_NS_W]) * PROD_W'(rate_q);
      end
    end
  end

  always_comb begin
    for (int g = 0; g < int'(NUM_PRIOS); g++) begin
      logic [PROD_W:0] upper;
      upper = (PROD_W + 1)'(conv1_hi_q[g]) + (PROD_W + 1)'(conv1_lo_q[g][PROD_W-1:HALF_NS_W]);
      conv_bytes[g] = (upper[PROD_W:UPPER_KEEP] != '0) ? RUN_MAX :
          {upper[UPPER_KEEP-1:0], conv1_lo_q[g][HALF_NS_W-1:GATE_RATE_FRAC_W]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_bytes_q <= '0;
      wr_en_o     <= 1'b0;
      wr_entry_o  <= '0;
      wr_data_o   <= '0;
      summary_q   <= '0;
      done_q      <= 1'b0;
    end else begin
      wr_en_o <= 1'b0;
      done_q  <= 1'b0;
      if (conv1_valid_q) begin
        case (conv1_kind_q)
          CONV_RUN: run_bytes_q <= conv_bytes;
          CONV_RELIEF: begin
            wr_en_o              <= 1'b1;
            wr_entry_o           <= conv1_index_q;
            wr_data_o.run        <= run_bytes_q;
            wr_data_o.close_hold <= conv1_hold_q;
            wr_data_o.relief_run <= conv_bytes;
            wr_data_o.to_rise    <= conv1_rise_q;
          end
          CONV_LONGEST: begin
            summary_q.longest <= conv_bytes;
            for (int g = 0; g < int'(NUM_PRIOS); g++) begin
              summary_q.short_gates[g] <= conv_bytes[g] < short_limit_q;
            end
          end
          default: begin
            summary_q.start_run  <= conv_bytes;
            summary_q.first_rise <= first_rise_q;
            done_q               <= 1'b1;
          end
        endcase
      end
    end
  end

  assign idle_o    = (state_q == PASS_IDLE);
  assign done_o    = done_q;
  assign summary_o = summary_q;

  `LUB_ASSERT(StartWhenIdle, start_i |-> idle_o)
  `LUB_ASSERT(LengthInRange,
              (state_q == PASS_LOAD) |-> (length_q != '0 && 32'(length_q) <= GATE_ENTRIES))
  `LUB_ASSERT(SomeEntryRuns, (state_q == PASS_LAP) |-> running_q != '0)
  `LUB_ASSERT(IndexBelowRunning, (state_q == PASS_LAP) |-> GATE_LEN_W'(index_q) < running_q)
  `LUB_ASSERT(RunningNotAboveLength, running_q <= length_q)
  `LUB_ASSERT(SpanWithinCycle, (state_q == PASS_LAP) |-> succ_span_q <= cycle_q)
  `LUB_ASSERT(WriteInRange, wr_en_o |-> GATE_LEN_W'(wr_entry_o) < length_q)
  `LUB_ASSERT_KNOWN(DoneKnown, {done_o, wr_en_o, rd_req_o})

endmodule
