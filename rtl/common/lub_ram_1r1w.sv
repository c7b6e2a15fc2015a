`include "lub_assert.svh"

module lub_ram_1r1w #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  // behavioural model, mapped to macros in synthesis
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rd_data_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  // read-during-write of one address returns the old word
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_q <= (32'(rd_addr_i) < DEPTH) ? mem_q[rd_addr_i] : '0;
    end
  end

  assign rd_data_o = rd_data_q;

  `LUB_ASSERT(WrAddrInRange, wr_en_i |-> (32'(wr_addr_i) < DEPTH))
  `LUB_ASSERT(RdAddrInRange, rd_en_i |-> (32'(rd_addr_i) < DEPTH))

endmodule
