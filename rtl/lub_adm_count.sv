`include "lub_assert.svh"

module lub_adm_count
  import lub_pkg::*;
#(
    parameter int unsigned N = 8,
    parameter int unsigned NUM_INC = NUM_DIRS,
    parameter int unsigned NUM_DEC = 2 * NUM_DIRS,
    parameter int unsigned CELLS = NUM_CELLS,
    localparam int unsigned COUNT_W = $clog2(CELLS) + 1,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned INC_W = $clog2(NUM_INC + 1),
    localparam int unsigned DEC_W = $clog2(NUM_DEC + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // charges decided in the cycle before, from registers
    input  logic [NUM_INC-1:0]              inc_valid_i,
    input  logic [NUM_INC-1:0][  IDX_W-1:0] inc_idx_i,
    // releases
    input  logic [NUM_DEC-1:0]              dec_valid_i,
    input  logic [NUM_DEC-1:0][  IDX_W-1:0] dec_idx_i,
    // count with every charge decided before this cycle, and without those of the cycle before
    output logic [      N-1:0][COUNT_W-1:0] count_o,
    output logic [      N-1:0][COUNT_W-1:0] base_o
);

  typedef logic [COUNT_W-1:0] count_t;

  count_t [N-1:0] count_q;
  count_t [N-1:0] count_d;
  count_t [N-1:0] count;
  count_t [N-1:0] released;
  count_t [N-1:0][NUM_INC:1] step;
  logic [N-1:0][INC_W-1:0] inc_count;
  logic [N-1:0][DEC_W-1:0] dec_count;

  // hits per entry
  always_comb begin
    for (int i = 0; i < int'(N); i++) begin
      inc_count[i] = '0;
      dec_count[i] = '0;
      for (int c = 0; c < int'(NUM_INC); c++) begin
        inc_count[i] += INC_W'(inc_valid_i[c] && (inc_idx_i[c] == IDX_W'(i)));
      end
      for (int r = 0; r < int'(NUM_DEC); r++) begin
        dec_count[i] += DEC_W'(dec_valid_i[r] && (dec_idx_i[r] == IDX_W'(i)));
      end
    end
  end

  // the charges of the cycle before only select among sums formed from the registers
  always_comb begin
    for (int i = 0; i < int'(N); i++) begin
      released[i] = count_q[i] - COUNT_W'(dec_count[i]);
      count[i]    = count_q[i];
      count_d[i]  = released[i];
      for (int n = 1; n <= int'(NUM_INC); n++) begin
        step[i][n] = released[i] + COUNT_W'(n);
        if (inc_count[i] == INC_W'(n)) begin
          count[i]   = count_q[i] + COUNT_W'(n);
          count_d[i] = step[i][n];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign count_o = count;
  assign base_o  = count_q;

  for (genvar i = 0; i < N; i++) begin : g_check
    `LUB_ASSERT(ReleaseHasCharge, 32'(count_q[i]) + 32'(inc_count[i]) >= 32'(dec_count[i]))
    `LUB_ASSERT(CountWithinBuffer, 32'(count[i]) <= CELLS)
  end

endmodule
