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

  localparam int unsigned WHOLE_W = TOKEN_W - RATE_FRAC_W;

  typedef logic signed [TOKEN_W-1:0] token_t;
  typedef logic signed [WHOLE_W-1:0] whole_t;

  token_t                   tokens_q;
  token_t                   tokens_d;
  token_t                   burst;
  token_t                   cost;
  token_t                   fill_sum;
  token_t                   fill_charged;
  token_t                   cap_charged;
  logic                     shaper_off;
  logic                     over;
  logic   [  RATE_FRAC_W:0] frac_sum;
  logic   [RATE_FRAC_W-1:0] frac;
  logic                     carry;
  whole_t                   tokens_whole;
  whole_t                   rate_whole;
  whole_t                   burst_whole;
  whole_t                   cost_whole;
  whole_t [            1:0] over_whole;
  whole_t [            1:0] fill_whole;
  whole_t [            1:0] charged_whole;

  assign burst = token_t'({1'b0, burst_i, {RATE_FRAC_W{1'b0}}});
  assign cost = token_t'({1'b0, cost_i, {RATE_FRAC_W{1'b0}}});
  assign shaper_off = (rate_i == '0);

  // the fraction and the whole bytes are summed apart, and the whole-byte sums are formed for
  // both carries out of the fraction, so that no carry runs the full width of the bucket
  assign frac_sum = {1'b0, tokens_q[RATE_FRAC_W-1:0]} + {1'b0, rate_i[RATE_FRAC_W-1:0]};
  assign frac = frac_sum[RATE_FRAC_W-1:0];
  assign carry = frac_sum[RATE_FRAC_W];
  assign tokens_whole = tokens_q[TOKEN_W-1:RATE_FRAC_W];
  assign rate_whole = whole_t'({1'b0, rate_i[RATE_W-1:RATE_FRAC_W]});
  assign burst_whole = whole_t'({1'b0, burst_i});
  assign cost_whole = whole_t'({1'b0, cost_i});

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      fill_whole[c] = tokens_whole + rate_whole + whole_t'(c);
      over_whole[c] = tokens_whole + rate_whole - burst_whole + whole_t'(c);
      charged_whole[c] = tokens_whole + rate_whole - cost_whole + whole_t'(c);
    end
  end

  // the cap test is tokens + rate > burst
  assign over = ($signed(over_whole[carry]) > 0) || ((over_whole[carry] == '0) && (frac != '0));
  assign fill_sum = {fill_whole[carry], frac};
  assign fill_charged = {charged_whole[carry], frac};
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
