`include "lub_assert.svh"

module lub_gate_rem
  import lub_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // job, taken while idle
    input  logic                 start_i,
    input  logic                 wire_i,
    input  logic [    TOD_W-1:0] value_i,
    input  logic [    TOD_W-1:0] base_i,
    input  logic [GATE_NS_W-1:0] divisor_i,
    output logic                 idle_o,
    // result
    output logic                 done_o,
    output logic [    TOD_W-1:0] result_o
);

  localparam int unsigned HALF_W = TOD_W / 2;
  localparam int unsigned COUNT_W = $clog2(TOD_W);

  typedef enum logic [2:0] {
    REM_IDLE,
    REM_SUB_LO,
    REM_SUB_HI,
    REM_CHECK,
    REM_DIVIDE,
    REM_ROUND,
    REM_ADD_LO,
    REM_ADD_HI
  } rem_state_e;

  rem_state_e state_q;
  logic wire_q;
  logic [TOD_W-1:0] value_q;
  logic [TOD_W-1:0] base_q;
  logic [GATE_NS_W-1:0] divisor_q;
  logic [TOD_W-1:0] work_q;
  logic [GATE_NS_W-1:0] rest_q;
  logic borrow_q;
  logic [COUNT_W-1:0] count_q;
  logic [GATE_NS_W-1:0] step_q;
  logic carry_q;
  logic done_q;
  logic [TOD_W-1:0] result_q;
  logic [GATE_NS_W:0] shifted;
  logic fits;

  // one quotient bit a cycle
  assign shifted = {rest_q, work_q[TOD_W-1]};
  assign fits = shifted >= {1'b0, divisor_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= REM_IDLE;
      wire_q    <= 1'b0;
      value_q   <= '0;
      base_q    <= '0;
      divisor_q <= '0;
      work_q    <= '0;
      rest_q    <= '0;
      borrow_q  <= 1'b0;
      count_q   <= '0;
      step_q    <= '0;
      carry_q   <= 1'b0;
      done_q    <= 1'b0;
      result_q  <= '0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        REM_IDLE: begin
          if (start_i) begin
            wire_q    <= wire_i;
            value_q   <= value_i;
            base_q    <= base_i;
            divisor_q <= divisor_i;
            rest_q    <= '0;
            count_q   <= '0;
            work_q    <= value_i;
            state_q   <= wire_i ? REM_DIVIDE : REM_SUB_LO;
          end
        end

        // time from the base to the earliest start
        REM_SUB_LO: begin
          {borrow_q, work_q[HALF_W-1:0]} <= {1'b0, value_q[HALF_W-1:0]}
              - {1'b0, base_q[HALF_W-1:0]};
          state_q <= REM_SUB_HI;
        end
        REM_SUB_HI: begin
          {borrow_q, work_q[TOD_W-1:HALF_W]} <= {1'b0, value_q[TOD_W-1:HALF_W]}
              - {1'b0, base_q[TOD_W-1:HALF_W]} - {{HALF_W{1'b0}}, borrow_q};
          state_q <= REM_CHECK;
        end
        REM_CHECK: begin
          if (borrow_q || work_q == '0) begin
            result_q <= base_q;
            done_q   <= 1'b1;
            state_q  <= REM_IDLE;
          end else begin
            state_q <= REM_DIVIDE;
          end
        end

        REM_DIVIDE: begin
          rest_q  <= fits ? GATE_NS_W'(shifted - {1'b0, divisor_q}) : GATE_NS_W'(shifted);
          work_q  <= {work_q[TOD_W-2:0], fits};
          count_q <= count_q + 1'b1;
          if (count_q == '1) begin
            state_q <= REM_ROUND;
          end
        end

        // the wire time rounds up, the change time moves to the next cycle start
        REM_ROUND: begin
          if (wire_q) begin
            result_q <= TOD_W'(work_q[GATE_NS_W-1:0] + GATE_NS_W'(rest_q != '0));
            done_q   <= 1'b1;
            state_q  <= REM_IDLE;
          end else begin
            step_q  <= (rest_q == '0) ? '0 : divisor_q - rest_q;
            state_q <= REM_ADD_LO;
          end
        end
        REM_ADD_LO: begin
          {carry_q, result_q[HALF_W-1:0]} <= {1'b0, value_q[HALF_W-1:0]} + {1'b0, step_q};
          state_q <= REM_ADD_HI;
        end
        REM_ADD_HI: begin
          result_q[TOD_W-1:HALF_W] <= value_q[TOD_W-1:HALF_W] + HALF_W'(carry_q);
          done_q <= 1'b1;
          state_q <= REM_IDLE;
        end
        default: state_q <= REM_IDLE;
      endcase
    end
  end

  assign idle_o   = (state_q == REM_IDLE);
  assign done_o   = done_q;
  assign result_o = result_q;

  `LUB_ASSERT(StartWhenIdle, start_i |-> idle_o)
  `LUB_ASSERT(DivisorNotZero, (state_q == REM_DIVIDE) |-> divisor_q != '0)
  `LUB_ASSERT(RestBelowDivisor, (state_q == REM_ROUND) |-> rest_q < divisor_q)
  `LUB_ASSERT_KNOWN(DoneKnown, done_o)

endmodule
