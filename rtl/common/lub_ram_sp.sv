`include "lub_assert.svh"

module lub_ram_sp #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              en_i,
    input  logic              wr_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  // behavioural model, mapped to macros in synthesis
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rd_data_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (wr_i) begin
        mem_q[addr_i] <= wr_data_i;
      end else begin
        rd_data_q <= (32'(addr_i) < DEPTH) ? mem_q[addr_i] : '0;
      end
    end
  end

  assign rd_data_o = rd_data_q;

  `LUB_ASSERT(AddrInRange, en_i |-> (32'(addr_i) < DEPTH))

endmodule
