interface tb_buf_if
  import lub_pkg::*;
#(
    parameter int unsigned TAG_W = PORT_W
) (
    input logic clk_i
);

  logic                                 rst_ni;
  logic     [ NUM_DIRS-1:0]             gnt_valid;
  lub_ptr_t [ NUM_DIRS-1:0]             gnt_ptr;
  logic     [ NUM_DIRS-1:0]             wr_valid;
  lub_ptr_t [ NUM_DIRS-1:0]             wr_ptr;
  logic     [ NUM_DIRS-1:0][CELL_W-1:0] wr_data;
  logic     [ NUM_DIRS-1:0]             wr_ready;
  logic     [ NUM_DIRS-1:0]             rd_valid;
  lub_ptr_t [ NUM_DIRS-1:0]             rd_ptr;
  logic     [ NUM_DIRS-1:0]             rd_lossless;
  logic     [ NUM_DIRS-1:0][ TAG_W-1:0] rd_tag;
  logic     [ NUM_DIRS-1:0]             rd_ready;
  logic     [ NUM_DIRS-1:0]             rdata_valid;
  logic     [ NUM_DIRS-1:0][ TAG_W-1:0] rdata_tag;
  logic     [ NUM_DIRS-1:0][CELL_W-1:0] rdata;
  logic     [NUM_BANKS-1:0]             read_banks;

endinterface
