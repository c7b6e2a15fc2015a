`timescale 1ns / 1ps

module tb_merge;
  import lub_pkg::*;

  localparam int unsigned NUM_IN = 8;
  localparam int unsigned CELLS = 4000;
  localparam int unsigned WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NUM_IN-1:0] in_valid;
  lub_cell_t [NUM_IN-1:0] in_cell;
  logic [NUM_IN-1:0] in_ready;
  logic out_valid;
  lub_cell_t out_cell;
  logic out_ready;

  always #1.25 clk = ~clk;

  lub_merge #(
      .NUM_IN(NUM_IN)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_cell_i  (in_cell),
      .in_ready_o (in_ready),
      .out_valid_o(out_valid),
      .out_cell_o (out_cell),
      .out_ready_i(out_ready)
  );

  // expected cells per port, in the order they were offered
  lub_cell_t expected[NUM_IN][$];
  int received;
  int errors;
  int stall_percent;
  int cycle;

  function automatic lub_cell_t make_cell(int port, int index);
    lub_cell_t item;
    item = '0;
    item.hdr.port = lub_port_t'(port);
    item.hdr.bytes = CELL_BYTE_W'(1 + (index % CELL_BYTES));
    item.hdr.ts = TS_W'(index);
    for (int w = 0; w < CELL_W / 32; w++) begin
      item.data[32*w+:32] = $urandom();
    end
    return item;
  endfunction

  // ingress side: each port offers its next cell at random and holds it until taken
  int offered[NUM_IN];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_IN; p++) begin
        bit taken;
        taken = in_valid[p] && in_ready[p];
        if (taken) begin
          expected[p].push_back(in_cell[p]);
        end
        if (!in_valid[p] || taken) begin
          if ((offered[p] < int'(CELLS / NUM_IN)) && ($urandom_range(99) < 60)) begin
            in_cell[p]  <= make_cell(p, offered[p]);
            in_valid[p] <= 1'b1;
            offered[p]++;
          end else begin
            in_valid[p] <= 1'b0;
          end
        end
      end
      out_ready <= ($urandom_range(99) >= stall_percent);
    end
  end

  // egress side: every cell matches the oldest cell of its port
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      int port;
      port = int'(out_cell.hdr.port);
      if (port >= NUM_IN || expected[port].size() == 0) begin
        $error("cell from port %0d that was never offered", port);
        errors++;
      end else begin
        lub_cell_t want;
        want = expected[port].pop_front();
        if (want != out_cell) begin
          $error("port %0d: cell %0h out of order or changed, expected %0h", port, out_cell.hdr.ts,
                 want.hdr.ts);
          errors++;
        end
      end
      received++;
    end
  end

  initial begin
    in_valid = '0;
    in_cell = '0;
    out_ready = 1'b0;
    stall_percent = 40;
    if ($value$plusargs("stall=%d", stall_percent)) begin
    end
    foreach (offered[p]) offered[p] = 0;
    received = 0;
    errors   = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    for (cycle = 0; cycle < WATCHDOG; cycle++) begin
      @(posedge clk);
      if (received == CELLS) break;
    end
    if (received != CELLS) begin
      $fatal(1, "watchdog: %0d of %0d cells received after %0d cycles", received, CELLS, cycle);
    end
    repeat (10) @(posedge clk);
    if (out_valid) begin
      $error("cell left over after every offered cell was received");
      errors++;
    end
    $display("cells %0d, cycles %0d, output stalled %0d %%", received, cycle, stall_percent);
    if (errors == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
