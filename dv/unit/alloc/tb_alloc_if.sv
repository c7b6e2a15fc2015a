interface tb_alloc_if #(
    parameter int unsigned CELLS = 16384,
    parameter int unsigned BANKS = 16,
    parameter int unsigned NUM_FREE = 4,
    localparam int unsigned P_W = $clog2(CELLS)
) (
    input logic clk_i
);

  logic                         rst_ni;
  logic [         1:0]          gnt_valid;
  logic [         1:0][P_W-1:0] gnt_ptr;
  logic [         1:0]          gnt_take;
  logic [   BANKS-1:0]          read_banks;
  logic [NUM_FREE-1:0]          free_valid;
  logic [NUM_FREE-1:0][P_W-1:0] free_ptr;
  logic [       P_W:0]          free_count;

endinterface
