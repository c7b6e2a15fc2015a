`include "lub_assert.svh"

module lub_ram_2r2w #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 4,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // port a
    input  logic              wr_a_en_i,
    input  logic [ADDR_W-1:0] wr_a_addr_i,
    input  logic [ WIDTH-1:0] wr_a_data_i,
    input  logic              rd_a_en_i,
    input  logic [ADDR_W-1:0] rd_a_addr_i,
    output logic [ WIDTH-1:0] rd_a_data_o,
    // port b
    input  logic              wr_b_en_i,
    input  logic [ADDR_W-1:0] wr_b_addr_i,
    input  logic [ WIDTH-1:0] wr_b_data_i,
    input  logic              rd_b_en_i,
    input  logic [ADDR_W-1:0] rd_b_addr_i,
    output logic [ WIDTH-1:0] rd_b_data_o
);

  // the platform has no two-port macro, so only arrays that stay in registers are allowed
  localparam int unsigned FLOP_BITS = 4096;

  if (DEPTH * WIDTH > FLOP_BITS) begin : g_too_large
    $error(
        "lub_ram_2r2w holds %0d bits, above the %0d-bit line for registers",
        DEPTH * WIDTH,
        FLOP_BITS
    );
  end

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rd_a_data_q;
  logic [WIDTH-1:0] rd_b_data_q;

  always_ff @(posedge clk_i) begin
    if (wr_a_en_i) begin
      mem_q[wr_a_addr_i] <= wr_a_data_i;
    end
    if (wr_b_en_i) begin
      mem_q[wr_b_addr_i] <= wr_b_data_i;
    end
  end

  // read-during-write of one address returns the old word
  always_ff @(posedge clk_i) begin
    if (rd_a_en_i) begin
      rd_a_data_q <= (32'(rd_a_addr_i) < DEPTH) ? mem_q[rd_a_addr_i] : '0;
    end
    if (rd_b_en_i) begin
      rd_b_data_q <= (32'(rd_b_addr_i) < DEPTH) ? mem_q[rd_b_addr_i] : '0;
    end
  end

  assign rd_a_data_o = rd_a_data_q;
  assign rd_b_data_o = rd_b_data_q;

  `LUB_ASSERT(WritesApart, !(wr_a_en_i && wr_b_en_i && (wr_a_addr_i == wr_b_addr_i)))

endmodule
