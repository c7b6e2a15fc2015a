module tb_formal_gate #(
    parameter int unsigned CYCLES = 20000,
    // views with the check clear, compared with a second unit that sees every gate open
    parameter bit TWIN = 1'b0
);
  import lub_pkg::*;

  localparam int unsigned NUM_OUT = NUM_DU;
  localparam int unsigned NQ = NUM_OUT * NUM_PRIOS;
  localparam int unsigned LQ_W = $clog2(NQ);
  localparam int unsigned MAX_IN_FLIGHT = 3;
  // bytes a DU port sends in one core cycle, and the margin and allowance taken off the views
  localparam int unsigned CYCLE_BYTES = 31;
  localparam int unsigned MARGIN_BYTES = 400;
  localparam int unsigned ROOM_MAX = 65535;

  logic                                          clk = 1'b0;
  logic                                          rst_n = 1'b0;
  logic                                          init_done = 1'b0;
  logic           [NUM_OUT-1:0]                  preempt_active = '0;
  logic           [NUM_OUT-1:0][  NUM_PRIOS-1:0] preempt_mask = '0;
  logic           [     NQ-1:0]                  strict = '0;
  logic           [     NQ-1:0][  QUANTUM_W-1:0] quantum = '0;
  logic           [     NQ-1:0]                  queue_enable = '1;
  logic           [NUM_OUT-1:0]                  port_enable = '1;
  logic           [NUM_OUT-1:0][  NUM_PRIOS-1:0] pause = '0;
  logic           [NUM_OUT-1:0][            7:0] wire_overhead = '0;
  lub_gate_view_t [NUM_OUT-1:0]                  view = '0;
  logic           [     NQ-1:0]                  head_valid = '0;
  logic           [     NQ-1:0]                  more_frames = '0;
  logic           [     NQ-1:0][FRAME_LEN_W-1:0] head_len = '0;
  logic           [     NQ-1:0]                  head_lossless = '0;
  lub_chain_t                                    chain_rd_data = '0;
  logic                                          flush_valid = 1'b0;
  logic           [   LQ_W-1:0]                  flush_queue = '0;
  logic                                          rd_ready = 1'b0;
  logic                                          rdata_valid = 1'b0;
  logic           [NUM_OUT-1:0]                  m_tready = '0;
  logic           [NUM_OUT-1:0]                  pm_tready = '0;

  always #1 clk = !clk;

  formal_gate #(
      .NUM_OUT(NUM_OUT),
      .TWIN   (TWIN)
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
      .wire_overhead_i (wire_overhead),
      .view_i          (view),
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
  int unsigned starts;
  int unsigned gated_starts;
  int unsigned overruns;
  int unsigned pulses;
  int unsigned relief_starts;
  int unsigned behind_starts;
  int unsigned closed_waits;
  int unsigned below_strict;

  // spells of pause, stall and disable, each with its own end cycle
  int unsigned pause_until[NUM_OUT][NUM_PRIOS];
  int unsigned stall_until[NUM_OUT][NUM_STREAMS];
  int unsigned disable_until[NUM_OUT];
  int unsigned list_until[NUM_OUT];
  int unsigned check_until[NUM_OUT];

  // a list of each port as the view shows it: open and closed runs of each gate, in bytes
  int run_bytes[NUM_OUT][NUM_PRIOS];
  int left_bytes[NUM_OUT][NUM_PRIOS];
  bit gate_open[NUM_OUT][NUM_PRIOS];
  bit under_hold[NUM_OUT][NUM_PRIOS];
  int relief_bytes[NUM_OUT][NUM_PRIOS];
  bit check_on[NUM_OUT];

  function automatic logic [FRAME_LEN_W-1:0] draw_len();
    int unsigned kind;
    kind = $urandom_range(99);
    if (kind < 60) begin
      return FRAME_LEN_W'($urandom_range(MIN_FRAME_BYTES, 3 * CELL_BYTES));
    end else if (kind < 95) begin
      return FRAME_LEN_W'($urandom_range(MIN_FRAME_BYTES, 1600));
    end
    return FRAME_LEN_W'($urandom_range(1600, MAX_FRAME_BYTES));
  endfunction

  function automatic logic [GATE_BYTES_W-1:0] floor_bytes(int value);
    if (value <= 0) begin
      return '0;
    end else if (value >= int'(ROOM_MAX)) begin
      return GATE_BYTES_W'(ROOM_MAX);
    end
    return GATE_BYTES_W'(value);
  endfunction

  // a new list: open runs from short to endless, and the hold state at each close
  task automatic new_list(int p);
    int unsigned kind;
    view[p].hold_bytes = GATE_HOLD_BYTES_W'($urandom_range(0, 400));
    for (int g = 0; g < int'(NUM_PRIOS); g++) begin
      kind = $urandom_range(99);
      if (kind < 30) begin
        run_bytes[p][g] = $urandom_range(500, 3000);
      end else if (kind < 80) begin
        run_bytes[p][g] = $urandom_range(3000, 20000);
      end else begin
        run_bytes[p][g] = 0;
      end
      gate_open[p][g] = $urandom_range(99) < 60;
      left_bytes[p][g] = gate_open[p][g] ? $urandom_range(1, run_bytes[p][g] + 1)
          : $urandom_range(100, 3000);
      under_hold[p][g] = $urandom_range(99) < 70;
      relief_bytes[p][g] = $urandom_range(0, 12000);
    end
  endtask

  // one cycle of the gate views
  task automatic drive_views();
    int margin;
    for (int p = 0; p < int'(NUM_OUT); p++) begin
      if (cycle >= list_until[p]) begin
        list_until[p] = cycle + $urandom_range(500, 5000);
        new_list(p);
      end
      if (cycle >= check_until[p]) begin
        check_until[p] = cycle + $urandom_range(200, 4000);
        check_on[p] = $urandom_range(99) < 85;
      end
      margin = int'(MARGIN_BYTES) + int'($urandom_range(0, 20));
      view[p].check = check_on[p] && !TWIN;
      view[p].active = preempt_active[p];
      for (int g = 0; g < int'(NUM_PRIOS); g++) begin
        if (run_bytes[p][g] == 0) begin
          gate_open[p][g] = 1'b1;
          view[p].open[g] = 1'b1;
          view[p].room[g] = GATE_BYTES_W'(ROOM_MAX);
          view[p].until_open[g] = GATE_BYTES_W'(ROOM_MAX);
          view[p].longest[g] = GATE_BYTES_W'(ROOM_MAX);
          view[p].relief[g] = 1'b0;
          view[p].relief_room[g] = '0;
          continue;
        end
        left_bytes[p][g] -= int'(CYCLE_BYTES);
        if (left_bytes[p][g] <= 0) begin
          gate_open[p][g] = !gate_open[p][g];
          left_bytes[p][g] = gate_open[p][g] ? run_bytes[p][g] : $urandom_range(100, 3000);
        end
        view[p].open[g] = gate_open[p][g];
        view[p].longest[g] = floor_bytes(run_bytes[p][g] - margin);
        if (gate_open[p][g]) begin
          view[p].room[g] = floor_bytes(left_bytes[p][g] - margin);
          view[p].until_open[g] = view[p].room[g];
          view[p].relief[g] = under_hold[p][g];
          view[p].relief_room[g] = under_hold[p][g] ? floor_bytes(relief_bytes[p][g]) : '0;
        end else begin
          view[p].room[g] = '0;
          view[p].until_open[g] = floor_bytes(left_bytes[p][g] - margin);
          view[p].relief[g] = 1'b0;
          view[p].relief_room[g] = '0;
        end
      end
    end
  endtask

  // one cycle of stimulus, drawn from the state after the last edge
  task automatic drive();
    logic returning;
    logic accept;

    // preemption and strictness written at any time
    for (int p = 0; p < int'(NUM_OUT); p++) begin
      if ($urandom_range(999) < 5) begin
        preempt_active[p] = $urandom_range(99) < 90;
      end
      if ($urandom_range(999) < 5) begin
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
      if (cycle >= disable_until[p] && $urandom_range(9999) < 4) begin
        disable_until[p] = cycle + $urandom_range(5, 200);
      end
      port_enable[p] = cycle >= disable_until[p];
      for (int c = 0; c < int'(NUM_PRIOS); c++) begin
        if (cycle >= pause_until[p][c] && $urandom_range(9999) < 5) begin
          pause_until[p][c] = cycle + $urandom_range(1, 300);
        end
        pause[p][c] = cycle < pause_until[p][c];
      end
      for (int s = 0; s < int'(NUM_STREAMS); s++) begin
        if (cycle >= stall_until[p][s] && $urandom_range(999) < ((s == 0) ? 3 : 8)) begin
          stall_until[p][s] = cycle + $urandom_range(1, (s == 0) ? 40 : 200);
        end
      end
      m_tready[p]  = cycle >= stall_until[p][0] && $urandom_range(99) < 90;
      pm_tready[p] = cycle >= stall_until[p][1] && $urandom_range(99) < 80;
    end

    drive_views();

    // queue heads
    for (int q = 0; q < int'(NQ); q++) begin
      head_valid[q] = $urandom_range(99) < 85;
      more_frames[q] = $urandom_range(99) < 50;
      head_len[q] = draw_len();
      head_lossless[q] = $urandom_range(99) < 20;
    end
    chain_rd_data = lub_chain_t'({$urandom(), $urandom()});

    flush_valid = $urandom_range(999) < 2;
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
      starts += 32'(u_harness.seen_start[p]);
      gated_starts += 32'(u_harness.seen_gated[p]);
      overruns += 32'(u_harness.seen_overrun[p]);
      pulses += 32'(u_harness.overrun[p]);
      relief_starts += 32'(u_harness.seen_relief[p]);
      behind_starts += 32'(u_harness.seen_fit_behind[p]);
      closed_waits += 32'(u_harness.seen_closed_wait[p]);
      below_strict += 32'(u_harness.seen_below_strict[p]);
    end
  endfunction

  // sampled at the edge, once the stimulus of the cycle has settled
  always @(posedge clk) begin
    if (rst_n) begin
      count();
    end
  end

  initial begin
    cycle = 0;
    starts = 0;
    gated_starts = 0;
    overruns = 0;
    pulses = 0;
    relief_starts = 0;
    behind_starts = 0;
    closed_waits = 0;
    below_strict = 0;
    for (int p = 0; p < int'(NUM_OUT); p++) begin
      disable_until[p] = 0;
      list_until[p] = 0;
      check_until[p] = 0;
      wire_overhead[p] = 8'($urandom_range(0, 40));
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
    $display("formal_gate: %0d frames started under the gate check, %0d behind a started frame",
             gated_starts, behind_starts);
    $display("formal_gate: %0d started under relief, %0d overran with %0d pulses", relief_starts,
             overruns, pulses);
    $display("formal_gate: %0d starts while a queue waited at a closed gate", closed_waits);
    $display("formal_gate: %0d express starts below a strict head held by its gate", below_strict);
    if (TWIN) begin
      $display("formal_gate: %0d frames started with the check clear", starts);
    end
    if (TWIN ? (starts == 0) : (gated_starts == 0 || behind_starts == 0 || relief_starts == 0
        || overruns == 0 || closed_waits == 0 || below_strict == 0)) begin
      $error("the run missed a case it is meant to cover");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
