`include "lub_assert.svh"

module lub_sched_shaper
  import lub_pkg::*;
#(
    parameter  int unsigned COST_W  = FRAME_LEN_W + 1,
    localparam int unsigned TOKEN_W = BURST_W + 2 + RATE_FRAC_W
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [ RATE_W-1:0] rate_i,
    input  logic [BURST_W-1:0] burst_i,
    input  logic               charge_i,
    input  logic [ COST_W-1:0] cost_i,
    output logic               negative_o
);

  typedef logic signed [TOKEN_W-1:0] token_t;

  token_t tokens_q;
  token_t tokens_d;
  token_t rate;
  token_t burst;
  token_t cost;
  token_t over_sum;
  token_t fill_sum;
  token_t fill_charged;
  token_t cap_charged;
  logic   shaper_off;
  logic   over;

  assign rate = token_t'({1'b0, rate_i});
  assign burst = token_t'({1'b0, burst_i, {RATE_FRAC_W{1'b0}}});
  assign cost = token_t'({1'b0, cost_i, {RATE_FRAC_W{1'b0}}});
  assign shaper_off = (rate_i == '0);

  // the cap test and both charged results are separate sums so that they run in parallel
  assign over_sum = tokens_q + rate - burst;
  assign over = (over_sum > 0);
  assign fill_sum = tokens_q + rate;
  assign fill_charged = tokens_q + rate - cost;
  assign cap_charged = burst - cost;

  always_comb begin
    if (shaper_off) begin
      tokens_d = '0;
    end else if (charge_i) begin
      tokens_d = over ? cap_charged : fill_charged;
    end else begin
      tokens_d = over ? burst : fill_sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tokens_q <= '0;
    end else begin
      tokens_q <= tokens_d;
    end
  end

  assign negative_o = tokens_q[TOKEN_W-1];

  // the bucket never holds more than its burst, nor less than two charges below zero
  `LUB_ASSERT(TokensBelowBurst, tokens_q <= (token_t'(1) <<< (BURST_W + RATE_FRAC_W)))
  `LUB_ASSERT(TokensAboveFloor, tokens_q >= -(token_t'(2) <<< (COST_W + RATE_FRAC_W)))

endmodule
