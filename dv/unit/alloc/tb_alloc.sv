module tb_alloc #(
    parameter int unsigned CELLS = 16384,
    parameter int unsigned BANKS = 16,
    parameter int unsigned CACHE_DEPTH = 8,
    parameter int unsigned STORE_DEPTH = 16,
    parameter int unsigned FREE_PER_BANK = 4,
    parameter int unsigned WATCHDOG_CYCLES = 400000
);
  import tb_alloc_pkg::*;

  localparam int unsigned NUM_FREE = 4;

  logic clk = 1'b0;

  always #5 clk = !clk;

  tb_alloc_if #(
      .CELLS   (CELLS),
      .BANKS   (BANKS),
      .NUM_FREE(NUM_FREE)
  ) alloc_if (
      .clk_i(clk)
  );

  lub_alloc #(
      .CELLS      (CELLS),
      .BANKS      (BANKS),
      .NUM_FREE   (NUM_FREE),
      .CACHE_DEPTH(CACHE_DEPTH),
      .STORE_DEPTH(STORE_DEPTH)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (alloc_if.rst_ni),
      .gnt_valid_o (alloc_if.gnt_valid),
      .gnt_ptr_o   (alloc_if.gnt_ptr),
      .gnt_take_i  (alloc_if.gnt_take),
      .read_banks_i(alloc_if.read_banks),
      .free_valid_i(alloc_if.free_valid),
      .free_ptr_i  (alloc_if.free_ptr),
      .free_count_o(alloc_if.free_count)
  );

  initial begin
    alloc_bench #(CELLS, BANKS, NUM_FREE, FREE_PER_BANK) bench;
    bench = new(alloc_if);
    bench.run();
    if (bench.errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d checks failed", bench.errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
