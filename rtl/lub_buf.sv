`include "lub_assert.svh"

module lub_buf
  import lub_pkg::*;
#(
    parameter  int unsigned TAG_W      = PORT_W,
    parameter  int unsigned ROWS       = BANK_ROWS,
    localparam int unsigned ROW_ADDR_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // allocator offers, wired beside the writes
    input  logic     [ NUM_DIRS-1:0]             gnt_valid_i,
    input  lub_ptr_t [ NUM_DIRS-1:0]             gnt_ptr_i,
    // writes, one per direction
    input  logic     [ NUM_DIRS-1:0]             wr_valid_i,
    input  lub_ptr_t [ NUM_DIRS-1:0]             wr_ptr_i,
    input  logic     [ NUM_DIRS-1:0][CELL_W-1:0] wr_data_i,
    output logic     [ NUM_DIRS-1:0]             wr_ready_o,
    // reads, one per direction
    input  logic     [ NUM_DIRS-1:0]             rd_valid_i,
    input  lub_ptr_t [ NUM_DIRS-1:0]             rd_ptr_i,
    input  logic     [ NUM_DIRS-1:0]             rd_lossless_i,
    input  logic     [ NUM_DIRS-1:0][ TAG_W-1:0] rd_tag_i,
    output logic     [ NUM_DIRS-1:0]             rd_ready_o,
    output logic     [ NUM_DIRS-1:0]             rdata_valid_o,
    output logic     [ NUM_DIRS-1:0][ TAG_W-1:0] rdata_tag_o,
    output logic     [ NUM_DIRS-1:0][CELL_W-1:0] rdata_o,
    // banks read next cycle, for write steering
    output logic     [NUM_BANKS-1:0]             read_banks_o
);

  logic [ NUM_DIRS-1:0]             wr_hold;
  logic [NUM_BANKS-1:0]             bank_en;
  logic [NUM_BANKS-1:0]             bank_we;
  logic [NUM_BANKS-1:0][ ROW_W-1:0] bank_row;
  logic [NUM_BANKS-1:0]             bank_from_hold;
  logic [NUM_BANKS-1:0]             bank_dir;
  logic [NUM_BANKS-1:0][CELL_W-1:0] bank_wdata;
  logic [NUM_BANKS-1:0][CELL_W-1:0] bank_rdata;
  logic [ NUM_DIRS-1:0][CELL_W-1:0] held_data_q;
  logic [ NUM_DIRS-1:0]             ret_valid;
  logic [ NUM_DIRS-1:0][BANK_W-1:0] ret_bank;
  logic [ NUM_DIRS-1:0][ TAG_W-1:0] ret_tag;
  logic [NUM_BANKS-1:0]             bank_en_q;
  logic [NUM_BANKS-1:0]             bank_we_q;
  logic [NUM_BANKS-1:0][ ROW_W-1:0] bank_row_q;
  logic [NUM_BANKS-1:0]             bank_from_hold_q;
  logic [NUM_BANKS-1:0]             bank_dir_q;
  logic [ NUM_DIRS-1:0][CELL_W-1:0] wr_data_q;
  logic [ NUM_DIRS-1:0]             wr_hold_q;
  logic [ NUM_DIRS-1:0]             ret_valid_q;
  logic [ NUM_DIRS-1:0][BANK_W-1:0] ret_bank_q;
  logic [ NUM_DIRS-1:0][ TAG_W-1:0] ret_tag_q;

  lub_buf_sched #(
      .TAG_W(TAG_W)
  ) u_sched (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .gnt_valid_i     (gnt_valid_i),
      .gnt_ptr_i       (gnt_ptr_i),
      .wr_valid_i      (wr_valid_i),
      .wr_ptr_i        (wr_ptr_i),
      .wr_ready_o      (wr_ready_o),
      .wr_hold_o       (wr_hold),
      .rd_valid_i      (rd_valid_i),
      .rd_ptr_i        (rd_ptr_i),
      .rd_lossless_i   (rd_lossless_i),
      .rd_tag_i        (rd_tag_i),
      .rd_ready_o      (rd_ready_o),
      .read_banks_o    (read_banks_o),
      .bank_en_o       (bank_en),
      .bank_we_o       (bank_we),
      .bank_row_o      (bank_row),
      .bank_from_hold_o(bank_from_hold),
      .bank_dir_o      (bank_dir),
      .ret_valid_o     (ret_valid),
      .ret_bank_o      (ret_bank),
      .ret_tag_o       (ret_tag)
  );

  // bank ports are registered beside the macros, so every access and return is one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_en_q        <= '0;
      bank_we_q        <= '0;
      bank_row_q       <= '0;
      bank_from_hold_q <= '0;
      bank_dir_q       <= '0;
      wr_hold_q        <= '0;
      ret_valid_q      <= '0;
      ret_bank_q       <= '0;
      ret_tag_q        <= '0;
    end else begin
      bank_en_q        <= bank_en;
      bank_we_q        <= bank_we;
      bank_row_q       <= bank_row;
      bank_from_hold_q <= bank_from_hold;
      bank_dir_q       <= bank_dir;
      wr_hold_q        <= wr_hold;
      ret_valid_q      <= ret_valid;
      ret_bank_q       <= ret_bank;
      ret_tag_q        <= ret_tag;
    end
  end

  // write data and holding registers
  always_ff @(posedge clk_i) begin
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      if (wr_valid_i[d]) begin
        wr_data_q[d] <= wr_data_i[d];
      end
      if (wr_hold_q[d]) begin
        held_data_q[d] <= wr_data_q[d];
      end
    end
  end

  // rows within the row field of a cell pointer
  if (ROWS > BANK_ROWS) begin : g_rows_check
    $error("lub_buf: ROWS exceeds the row field of a cell pointer");
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign bank_wdata[b] = bank_from_hold_q[b] ? held_data_q[bank_dir_q[b]] : wr_data_q[bank_dir_q[b]];

    lub_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(CELL_W)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .en_i     (bank_en_q[b]),
        .wr_i     (bank_we_q[b]),
        .addr_i   (ROW_ADDR_W'(bank_row_q[b])),
        .wr_data_i(bank_wdata[b]),
        .rd_data_o(bank_rdata[b])
    );

    `LUB_ASSERT(RowInRange, bank_en_q[b] |-> (32'(bank_row_q[b]) < ROWS))
  end

  for (genvar d = 0; d < NUM_DIRS; d++) begin : g_return
    assign rdata_o[d] = bank_rdata[ret_bank_q[d]];
  end

  assign rdata_valid_o = ret_valid_q;
  assign rdata_tag_o   = ret_tag_q;

  `LUB_ASSERT_KNOWN(WriteReadyKnown, wr_ready_o)
  `LUB_ASSERT_KNOWN(ReadReadyKnown, rd_ready_o)
  `LUB_ASSERT_KNOWN(ReturnValidKnown, rdata_valid_o)
  `LUB_ASSERT(HeldWriteFollowsHold, (bank_from_hold_q != '0) |-> $past(wr_hold_q != '0))

endmodule
