module tb_formal_alloc #(
    parameter int unsigned CELLS  = 16,
    parameter int unsigned BANKS  = 4,
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned NUM_FREE = 4;
  localparam int unsigned P_W = $clog2(CELLS);

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic [         1:0]          take = '0;
  logic [   BANKS-1:0]          read_banks = '0;
  logic [NUM_FREE-1:0]          free_valid = '0;
  logic [NUM_FREE-1:0][P_W-1:0] free_ptr = '0;

  always #1 clk = !clk;

  formal_alloc #(
      .CELLS(CELLS),
      .BANKS(BANKS)
  ) u_harness (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .gnt_take_i  (take),
      .read_banks_i(read_banks),
      .free_valid_i(free_valid),
      .free_ptr_i  (free_ptr)
  );

  // what the run went through
  int unsigned grants;
  int unsigned pairs;
  int unsigned frees;
  int unsigned empty_cycles;
  int unsigned full_cycles;

  // one cycle of stimulus, drawn from the state after the last edge
  task automatic drive(int unsigned take_pct, int unsigned free_pct);
    logic [CELLS-1:0] chosen;
    chosen = '0;
    for (int d = 0; d < 2; d++) begin
      take[d] = u_harness.gnt_valid[d] && ($urandom_range(99) < take_pct);
    end
    for (int i = 0; i < int'(NUM_FREE); i++) begin
      int unsigned ptr;
      ptr = $urandom_range(CELLS - 1);
      free_valid[i] = 1'b0;
      if ($urandom_range(99) < free_pct && !u_harness.free_q[ptr] && !chosen[ptr]) begin
        chosen[ptr]   = 1'b1;
        free_valid[i] = 1'b1;
        free_ptr[i]   = P_W'(ptr);
      end
    end
    for (int b = 0; b < int'(BANKS); b++) begin
      read_banks[b] = $urandom_range(99) < 30;
    end
  endtask

  function automatic void count();
    grants += 32'(take[0]) + 32'(take[1]);
    pairs += 32'(&take);
    for (int i = 0; i < int'(NUM_FREE); i++) begin
      frees += 32'(free_valid[i]);
    end
    empty_cycles += 32'(u_harness.free_count == '0);
    full_cycles += 32'(32'(u_harness.free_count) == CELLS);
  endfunction

  initial begin
    grants = 0;
    pairs = 0;
    frees = 0;
    empty_cycles = 0;
    full_cycles = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      // phases that drain and refill the buffer
      case ((cycle / 400) % 4)
        0: drive(90, 10);
        1: drive(30, 40);
        2: drive(95, 30);
        default: drive(10, 60);
      endcase
      count();
      @(negedge clk);
    end
    take = '0;
    free_valid = '0;
    repeat (10) @(negedge clk);
    $display("formal_alloc: %0d grants (%0d in pairs), %0d frees", grants, pairs, frees);
    $display("formal_alloc: %0d empty cycles, %0d full cycles", empty_cycles, full_cycles);
    if (pairs == 0 || empty_cycles == 0 || full_cycles == 0) begin
      $error("the run missed a case it is meant to cover");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
