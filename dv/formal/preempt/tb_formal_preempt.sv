module tb_formal_preempt #(
    parameter int unsigned CYCLES = 20000
);
  import lub_pkg::*;

  localparam int unsigned NUM_OUT = NUM_DU;
  localparam int unsigned NQ = NUM_OUT * NUM_PRIOS;
  localparam int unsigned LQ_W = $clog2(NQ);
  localparam int unsigned MAX_IN_FLIGHT = 3;

  logic                                      clk = 1'b0;
  logic                                      rst_n = 1'b0;
  logic                                      init_done = 1'b0;
  logic       [NUM_OUT-1:0]                  preempt_active = '0;
  logic       [NUM_OUT-1:0][  NUM_PRIOS-1:0] preempt_mask = '0;
  logic       [     NQ-1:0]                  strict = '0;
  logic       [     NQ-1:0][  QUANTUM_W-1:0] quantum = '0;
  logic       [     NQ-1:0]                  queue_enable = '1;
  logic       [NUM_OUT-1:0]                  port_enable = '1;
  logic       [NUM_OUT-1:0][  NUM_PRIOS-1:0] pause = '0;
  logic       [     NQ-1:0]                  head_valid = '0;
  logic       [     NQ-1:0]                  more_frames = '0;
  logic       [     NQ-1:0][FRAME_LEN_W-1:0] head_len = '0;
  logic       [     NQ-1:0]                  head_lossless = '0;
  lub_chain_t                                chain_rd_data = '0;
  logic                                      flush_valid = 1'b0;
  logic       [   LQ_W-1:0]                  flush_queue = '0;
  logic                                      rd_ready = 1'b0;
  logic                                      rdata_valid = 1'b0;
  logic       [NUM_OUT-1:0]                  m_tready = '0;
  logic       [NUM_OUT-1:0]                  pm_tready = '0;

  always #1 clk = !clk;

  formal_preempt #(
      .NUM_OUT(NUM_OUT)
  ) u_harness (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .init_done_i     (init_done),
      .preempt_active_i(preempt_active),
      .preempt_mask_i  (preempt_mask),
      .strict_i        (strict),
      .quantum_i       (quantum),
      .queue_enable_i  (queue_enable),
      .port_enable_i   (port_enable),
      .pause_i         (pause),
      .head_valid_i    (head_valid),
      .more_frames_i   (more_frames),
      .head_len_i      (head_len),
      .head_lossless_i (head_lossless),
      .chain_rd_data_i (chain_rd_data),
      .flush_valid_i   (flush_valid),
      .flush_queue_i   (flush_queue),
      .rd_ready_i      (rd_ready),
      .rdata_valid_i   (rdata_valid),
      .m_tready_i      (m_tready),
      .pm_tready_i     (pm_tready)
  );

  // cycles of the reads in flight, oldest first
  int unsigned read_cycles[$];
  int unsigned cycle;

  // what the run went through
  int unsigned selections[NUM_STREAMS];
  int unsigned ends[NUM_STREAMS];
  int unsigned switches[NUM_STREAMS];
  int unsigned returns;
  int unsigned both_open_cycles;

  // pause, stall and disable spells, each with its own end cycle
  int unsigned pause_until[NUM_OUT][NUM_PRIOS];
  int unsigned stall_until[NUM_OUT][NUM_STREAMS];
  int unsigned disable_until[NUM_OUT];

  function automatic logic [FRAME_LEN_W-1:0] draw_len();
    int unsigned kind;
    kind = $urandom_range(99);
    if (kind < 70) begin
      return FRAME_LEN_W'($urandom_range(MIN_FRAME_BYTES, 3 * CELL_BYTES));
    end else if (kind < 97) begin
      return FRAME_LEN_W'($urandom_range(MIN_FRAME_BYTES, 1600));
    end
    return FRAME_LEN_W'($urandom_range(1600, MAX_FRAME_BYTES));
  endfunction

  // one cycle of stimulus, drawn from the state after the last edge
  task automatic drive();
    logic returning;
    logic accept;

    // preemption and strictness written at any time
    for (int p = 0; p < int'(NUM_OUT); p++) begin
      if ($urandom_range(99) < 2) begin
        preempt_active[p] = $urandom_range(99) < 75;
      end
      if ($urandom_range(99) < 3) begin
        preempt_mask[p] = NUM_PRIOS'($urandom());
      end
    end
    for (int q = 0; q < int'(NQ); q++) begin
      if ($urandom_range(999) < 3) begin
        strict[q] = $urandom_range(99) < 25;
      end
      if ($urandom_range(999) < 2) begin
        quantum[q] = QUANTUM_W'($urandom_range(0, 4096));
      end
      if ($urandom_range(999) < 5) begin
        queue_enable[q] = $urandom_range(99) < 90;
      end
    end

    // port enables, pauses and sink stalls in spells
    for (int p = 0; p < int'(NUM_OUT); p++) begin
      if (cycle >= disable_until[p] && $urandom_range(9999) < 8) begin
        disable_until[p] = cycle + $urandom_range(5, 200);
      end
      port_enable[p] = cycle >= disable_until[p];
      for (int c = 0; c < int'(NUM_PRIOS); c++) begin
        if (cycle >= pause_until[p][c] && $urandom_range(9999) < 10) begin
          pause_until[p][c] = cycle + $urandom_range(1, 300);
        end
        pause[p][c] = cycle < pause_until[p][c];
      end
      for (int s = 0; s < int'(NUM_STREAMS); s++) begin
        if (cycle >= stall_until[p][s] && $urandom_range(999) < ((s == 0) ? 5 : 15)) begin
          stall_until[p][s] = cycle + $urandom_range(1, (s == 0) ? 40 : 400);
        end
      end
      m_tready[p]  = cycle >= stall_until[p][0] && $urandom_range(99) < 90;
      pm_tready[p] = cycle >= stall_until[p][1] && $urandom_range(99) < 80;
    end

    // queue heads
    for (int q = 0; q < int'(NQ); q++) begin
      head_valid[q] = $urandom_range(99) < 85;
      more_frames[q] = $urandom_range(99) < 50;
      head_len[q] = draw_len();
      head_lossless[q] = $urandom_range(99) < 20;
    end
    chain_rd_data = lub_chain_t'({$urandom(), $urandom()});

    flush_valid = $urandom_range(999) < 4;
    flush_queue = LQ_W'($urandom_range(NQ - 1));

    // buffer reads return in order, one to three cycles after they are taken
    returning = (read_cycles.size() != 0) && (cycle - read_cycles[0] >= 1)
        && ((cycle - read_cycles[0] >= 3) || ($urandom_range(99) < 40));
    rdata_valid = returning;
    rd_ready = ($urandom_range(99) < 85) &&
        (read_cycles.size() - int'(returning) < int'(MAX_IN_FLIGHT));
    accept = u_harness.rd_valid && rd_ready;
    if (returning) begin
      void'(read_cycles.pop_front());
    end
    if (accept) begin
      read_cycles.push_back(cycle);
    end
  endtask

  function automatic void count();
    for (int p = 0; p < int'(NUM_OUT); p++) begin
      if (u_harness.sel_valid[p] && u_harness.sel_ready[p]) begin
        selections[u_harness.sel_stream[p]]++;
      end
      for (int s = 0; s < int'(NUM_STREAMS); s++) begin
        switches[s] += 32'(u_harness.switched[p][s]);
      end
      ends[STREAM_EXPRESS] += 32'(u_harness.m_tvalid[p] && m_tready[p] && u_harness.m_tlast[p]);
      ends[STREAM_PREEMPT] += 32'(u_harness.pm_tvalid[p] && pm_tready[p] && u_harness.pm_tlast[p]);
      both_open_cycles += 32'(u_harness.both_open[p]);
    end
    returns += 32'(u_harness.ret_valid);
  endfunction

  // sampled at the edge, once the stimulus of the cycle has settled
  always @(posedge clk) begin
    if (rst_n) begin
      count();
    end
  end

  initial begin
    cycle = 0;
    returns = 0;
    both_open_cycles = 0;
    for (int s = 0; s < int'(NUM_STREAMS); s++) begin
      selections[s] = 0;
      ends[s] = 0;
      switches[s] = 0;
    end
    for (int p = 0; p < int'(NUM_OUT); p++) begin
      disable_until[p] = 0;
      for (int c = 0; c < int'(NUM_PRIOS); c++) begin
        pause_until[p][c] = 0;
      end
      for (int s = 0; s < int'(NUM_STREAMS); s++) begin
        stall_until[p][s] = 0;
      end
    end
    for (int q = 0; q < int'(NQ); q++) begin
      quantum[q] = QUANTUM_W'($urandom_range(64, 4096));
      strict[q]  = $urandom_range(99) < 20;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      init_done = init_done || (cycle >= 5);
      drive();
      @(negedge clk);
    end
    $display("formal_preempt: %0d express and %0d preemptable selections", selections[0],
             selections[1]);
    $display("formal_preempt: %0d express and %0d preemptable frames ended, %0d returned", ends[0],
             ends[1], returns);
    $display("formal_preempt: %0d moves to the preemptable and %0d to the express stream",
             switches[0], switches[1]);
    $display("formal_preempt: frames open on both streams of a port in %0d cycles",
             both_open_cycles);
    if (selections[1] == 0 || ends[1] == 0 || switches[0] == 0 || switches[1] == 0
        || returns == 0 || both_open_cycles == 0) begin
      $error("the run missed a case it is meant to cover");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
