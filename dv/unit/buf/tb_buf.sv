module tb_buf #(
    parameter int unsigned WATCHDOG_CYCLES = 100000
);
  import lub_pkg::*;
  import tb_buf_pkg::*;

  logic clk = 1'b0;

  always #5 clk = !clk;

  tb_buf_if buf_if (.clk_i(clk));

  lub_buf u_dut (
      .clk_i        (clk),
      .rst_ni       (buf_if.rst_ni),
      .gnt_valid_i  (buf_if.gnt_valid),
      .gnt_ptr_i    (buf_if.gnt_ptr),
      .wr_valid_i   (buf_if.wr_valid),
      .wr_ptr_i     (buf_if.wr_ptr),
      .wr_data_i    (buf_if.wr_data),
      .wr_ready_o   (buf_if.wr_ready),
      .rd_valid_i   (buf_if.rd_valid),
      .rd_ptr_i     (buf_if.rd_ptr),
      .rd_lossless_i(buf_if.rd_lossless),
      .rd_tag_i     (buf_if.rd_tag),
      .rd_ready_o   (buf_if.rd_ready),
      .rdata_valid_o(buf_if.rdata_valid),
      .rdata_tag_o  (buf_if.rdata_tag),
      .rdata_o      (buf_if.rdata),
      .read_banks_o (buf_if.read_banks)
  );

  initial begin
    buf_bench bench;
    bench = new(buf_if);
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
