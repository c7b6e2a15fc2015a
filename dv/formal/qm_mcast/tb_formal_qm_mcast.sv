module tb_formal_qm_mcast #(
    parameter int unsigned CYCLES     = 20000,
    parameter int unsigned COPY_SLOTS = 2
);
  import lub_pkg::*;

  localparam int unsigned CELLS = 16;
  localparam int unsigned ADDR_W = 4;
  localparam logic [2:0] CELL_FREE = 3'd0;
  localparam logic [2:0] CELL_SELECTED = 3'd3;
  localparam logic [2:0] CELL_COPIED = 3'd6;
  localparam logic [2:0] CELL_COUNTED = 3'd7;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              ev_valid = 1'b0;
  logic              ev_port = 1'b0;
  logic [ADDR_W-1:0] ev_ptr = '0;
  logic              ev_first = 1'b0;
  logic              ev_last = 1'b0;
  logic [       1:0] ev_queue = '0;
  logic              ev_mcast = 1'b0;
  logic [       1:0] ev_members = '0;
  logic              ev_cls = 1'b0;
  logic              pop_valid = 1'b0;
  logic [       1:0] pop_queue = '0;
  logic              rel_valid = 1'b0;
  logic [ADDR_W-1:0] rel_ptr = '0;
  logic              rel_port = 1'b0;
  logic              flush_valid = 1'b0;
  logic [       1:0] flush_queue = '0;

  always #1 clk = !clk;

  formal_qm_mcast #(
      .CELLS     (CELLS),
      .COPY_SLOTS(COPY_SLOTS)
  ) u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .ev_valid_i   (ev_valid),
      .ev_port_i    (ev_port),
      .ev_ptr_i     (ev_ptr),
      .ev_first_i   (ev_first),
      .ev_last_i    (ev_last),
      .ev_queue_i   (ev_queue),
      .ev_mcast_i   (ev_mcast),
      .ev_members_i (ev_members),
      .ev_cls_i     (ev_cls),
      .pop_valid_i  (pop_valid),
      .pop_queue_i  (pop_queue),
      .rel_valid_i  (rel_valid),
      .rel_ptr_i    (rel_ptr),
      .rel_port_i   (rel_port),
      .flush_valid_i(flush_valid),
      .flush_queue_i(flush_queue)
  );

  // what the run went through
  int unsigned frames;
  int unsigned copies;
  int unsigned pops;
  int unsigned copy_reads;
  int unsigned flushes;
  int unsigned counted_read;
  int unsigned counted_walk;
  int unsigned full_cycles;

  // a random cell whose shadow matches, -1 when there is none
  function automatic int pick_cell(logic [2:0] state, int port);
    int count;
    int choice;
    logic [CELLS-1:0] fits;
    count = 0;
    for (int c = 0; c < int'(CELLS); c++) begin
      fits[c] = (u_harness.state_q[c] == state) && (port < 0 || u_harness.reading_q[c][port]);
      count += int'(fits[c]);
    end
    if (count == 0) begin
      return -1;
    end
    choice = $urandom_range(count - 1);
    for (int c = 0; c < int'(CELLS); c++) begin
      if (fits[c]) begin
        if (choice == 0) begin
          return c;
        end
        choice--;
      end
    end
    return -1;
  endfunction

  // one cycle of stimulus, drawn from the state after the last edge
  task automatic drive(int unsigned load);
    int pick;
    int queue;

    ev_valid   = 1'b0;
    ev_port    = 1'($urandom_range(1));
    ev_first   = !u_harness.open_q[ev_port];
    ev_last    = 1'b0;
    ev_queue   = 2'($urandom_range(3));
    ev_mcast   = $urandom_range(99) < 50;
    ev_members = 2'($urandom_range(3));
    ev_cls     = 1'($urandom_range(1));
    if ($urandom_range(99) < load) begin
      pick = pick_cell(CELL_FREE, -1);
      if (pick >= 0) begin
        ev_valid = 1'b1;
        ev_ptr   = ADDR_W'(pick);
        // frames end when cells run short, so that open frames never hold the whole buffer
        ev_last  = ($urandom_range(99) < 40) || (CELLS - u_harness.held_count <= 3);
      end
    end

    pop_valid = 1'b0;
    queue = $urandom_range(3);
    if ($urandom_range(99) < 50 && u_harness.head_valid[u_harness.design_queue(2'(queue))]) begin
      pop_valid = 1'b1;
      pop_queue = 2'(queue);
    end

    rel_valid = 1'b0;
    rel_port  = 1'($urandom_range(1));
    if ($urandom_range(99) < 50) begin
      pick = pick_cell(CELL_COPIED, int'(rel_port));
      if (pick < 0 || $urandom_range(1) == 0) begin
        pick = pick_cell(CELL_SELECTED, -1);
      end
      if (pick >= 0) begin
        rel_valid = 1'b1;
        rel_ptr   = ADDR_W'(pick);
      end
    end

    if (!u_harness.flush_wait_q) begin
      flush_valid = $urandom_range(99) < 3;
      flush_queue = 2'($urandom_range(3));
    end
  endtask

  // counts of the cycle just driven
  function automatic void count();
    frames += int'(ev_valid && ev_last);
    copies += int'(ev_valid && ev_last && u_harness.ev_mcast && (u_harness.linked[1:0] != '0));
    pops += int'(pop_valid);
    copy_reads += int'(rel_valid && (u_harness.state_q[rel_ptr] == CELL_COPIED));
    flushes += int'(flush_valid && u_harness.flush_ready
        && u_harness.head_valid[u_harness.design_queue(flush_queue)]);
    counted_read += int'(u_harness.free_valid[0]
        && (u_harness.state_q[u_harness.free_cell[0]] == CELL_COUNTED));
    counted_walk += int'(u_harness.free_valid[1]
        && (u_harness.state_q[u_harness.free_cell[1]] == CELL_COUNTED));
    full_cycles += int'(u_harness.held_count == CELLS);
  endfunction

  initial begin
    int unsigned load;
    frames = 0;
    copies = 0;
    pops = 0;
    copy_reads = 0;
    flushes = 0;
    counted_read = 0;
    counted_walk = 0;
    full_cycles = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (!u_harness.init_done) @(negedge clk);
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      // phases of light and heavy load
      load = ((cycle / 500) % 3 == 0) ? 30 : 90;
      drive(load);
      #0;
      count();
      @(negedge clk);
    end
    ev_valid = 1'b0;
    pop_valid = 1'b0;
    rel_valid = 1'b0;
    flush_valid = 1'b0;
    repeat (20) @(negedge clk);
    $display("formal_qm_mcast: %0d frames, %0d with copies, %0d pops, %0d copy reads, %0d flushes",
             frames, copies, pops, copy_reads, flushes);
    $display("formal_qm_mcast: %0d cells freed on a read, %0d on a walker count, %0d full cycles",
             counted_read, counted_walk, full_cycles);
    if (frames == 0 || copies == 0 || pops == 0 || copy_reads == 0 || flushes == 0
        || counted_read == 0 || counted_walk == 0 || full_cycles == 0) begin
      $error("the run missed a case it is meant to cover");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
