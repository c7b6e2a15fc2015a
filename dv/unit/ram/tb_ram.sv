`timescale 1ns / 1ps

module tb_ram #(
    parameter  bit          SINGLE_PORT = 1'b0,
    parameter  int unsigned DEPTH       = 1024,
    parameter  int unsigned WIDTH       = 32,
    localparam int unsigned ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
);

  localparam int unsigned HOT_ADDRS = 8;
  localparam int unsigned MIN_CHECKS = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] wr_data;
  logic [WIDTH-1:0] flops_rd_data;
  logic [WIDTH-1:0] macros_rd_data;

  always #1.25 clk = ~clk;

  // the same wrapper twice, behavioural and mapped
  if (SINGLE_PORT) begin : g_single
    logic en;
    logic [ADDR_W-1:0] addr;

    assign en   = wr_en || rd_en;
    assign addr = wr_en ? wr_addr : rd_addr;

    lub_ram_sp #(
        .DEPTH (DEPTH),
        .WIDTH (WIDTH),
        .MACROS(1'b0)
    ) u_flops (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .en_i     (en),
        .wr_i     (wr_en),
        .addr_i   (addr),
        .wr_data_i(wr_data),
        .rd_data_o(flops_rd_data)
    );

    lub_ram_sp #(
        .DEPTH (DEPTH),
        .WIDTH (WIDTH),
        .MACROS(1'b1)
    ) u_macros (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .en_i     (en),
        .wr_i     (wr_en),
        .addr_i   (addr),
        .wr_data_i(wr_data),
        .rd_data_o(macros_rd_data)
    );
  end else begin : g_dual
    lub_ram_1r1w #(
        .DEPTH (DEPTH),
        .WIDTH (WIDTH),
        .MACROS(1'b0)
    ) u_flops (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(flops_rd_data)
    );

    lub_ram_1r1w #(
        .DEPTH (DEPTH),
        .WIDTH (WIDTH),
        .MACROS(1'b1)
    ) u_macros (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(macros_rd_data)
    );
  end

  bit written[int];
  int unsigned hot[HOT_ADDRS];
  bit data_known;
  bit fresh;
  int unsigned checked_addr;
  int checks;
  int held_checks;
  int collisions;
  int errors;

  // filled in whole 32-bit words, so no part-select runs past the word
  function automatic logic [WIDTH-1:0] random_word();
    logic [((WIDTH+31)/32)*32-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word[bit_index+:32] = $urandom();
    end
    return WIDTH'(word);
  endfunction

  // half the accesses go to a few addresses, among them both ends and the middle
  function automatic int unsigned pick_addr();
    if ($urandom_range(1) == 0) begin
      return hot[$urandom_range(HOT_ADDRS-1)];
    end
    return $urandom_range(DEPTH - 1);
  endfunction

  // after a read of a written word both paths give that word until the next read
  always @(posedge clk) begin
    if (rst_n) begin
      if (data_known) begin
        if (macros_rd_data !== flops_rd_data) begin
          $error("address %0d: mapped %0h, behavioural %0h", checked_addr, macros_rd_data,
                 flops_rd_data);
          errors++;
        end
        checks += int'(fresh);
        held_checks += int'(!fresh);
      end
      if (rd_en) begin
        data_known   <= written.exists(int'(rd_addr));
        checked_addr <= int'(rd_addr);
      end
      fresh <= rd_en;
      if (rd_en && wr_en && (rd_addr == wr_addr)) begin
        collisions++;
      end
      if (wr_en) begin
        written[int'(wr_addr)] = 1'b1;
      end
    end
  end

  task automatic drive(bit do_write, int unsigned write_addr, bit do_read, int unsigned read_addr);
    wr_en   <= do_write;
    wr_addr <= ADDR_W'(write_addr);
    wr_data <= random_word();
    rd_en   <= do_read;
    rd_addr <= ADDR_W'(read_addr);
    @(posedge clk);
  endtask

  initial begin
    int unsigned cycles;
    bit do_write;
    bit do_read;

    cycles = 20000;
    if ($value$plusargs("cycles=%d", cycles)) begin
    end
    hot[0] = 0;
    hot[1] = DEPTH - 1;
    hot[2] = DEPTH / 2;
    hot[3] = (DEPTH / 2) - 1;
    for (int index = 4; index < HOT_ADDRS; index++) begin
      hot[index] = $urandom_range(DEPTH - 1);
    end
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    data_known = 1'b0;
    fresh = 1'b0;
    checks = 0;
    held_checks = 0;
    collisions = 0;
    errors = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // fill, with reads of earlier words on the second port
    for (int unsigned address = 0; address < DEPTH; address++) begin
      drive(1'b1, address, !SINGLE_PORT && ($urandom_range(1) == 0), $urandom_range(address));
    end

    // random accesses
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      do_write = ($urandom_range(99) < 40);
      do_read  = ($urandom_range(99) < 60);
      if (SINGLE_PORT && do_write) begin
        do_read = 1'b0;
      end
      drive(do_write, pick_addr(), do_read, pick_addr());
    end
    drive(1'b0, 0, 1'b0, 0);
    drive(1'b0, 0, 1'b0, 0);

    $display("depth %0d, width %0d, reads compared %0d, held cycles compared %0d", DEPTH, WIDTH,
             checks, held_checks);
    $display("read and write of one address in one cycle %0d", collisions);
    if (checks < int'(MIN_CHECKS)) begin
      $error("only %0d reads compared", checks);
      errors++;
    end
    if (held_checks < int'(MIN_CHECKS)) begin
      $error("only %0d held cycles compared", held_checks);
      errors++;
    end
    if (!SINGLE_PORT && (collisions == 0)) begin
      $error("no read and write of one address in the same cycle");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
