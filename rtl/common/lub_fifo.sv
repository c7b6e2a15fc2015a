`include "lub_assert.svh"

module lub_fifo #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               flush_i,
    input  logic               push_i,
    input  logic [  WIDTH-1:0] push_data_i,
    output logic               full_o,
    input  logic               pop_i,
    output logic [  WIDTH-1:0] pop_data_o,
    output logic               empty_o,
    output logic [COUNT_W-1:0] count_o
);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;

  function automatic logic [PTR_W-1:0] advance(logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // storage
  always_ff @(posedge clk_i) begin
    if (push_i && !full_o) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end

  // pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= advance(wr_ptr_q);
      end
      if (pop_i) begin
        rd_ptr_q <= advance(rd_ptr_q);
      end
      count_q <= count_q + COUNT_W'(push_i) - COUNT_W'(pop_i);
    end
  end

  assign full_o = (32'(count_q) == DEPTH);
  assign empty_o = (count_q == '0);
  assign count_o = count_q;
  assign pop_data_o = mem_q[rd_ptr_q];

  `LUB_ASSERT(NoPushWhenFull, push_i |-> !full_o)
  `LUB_ASSERT(NoPopWhenEmpty, pop_i |-> !empty_o)
  `LUB_ASSERT(CountInRange, 32'(count_q) <= DEPTH)

endmodule
