module tb_formal_qm #(
    parameter int unsigned CYCLES    = 20000,
    parameter int unsigned POP_RUN   = 0,
    parameter bit          HOLD_EN   = 1'b0,
    parameter int unsigned HOLD_KIND = 0
);
  import lub_pkg::*;

  localparam int unsigned CELLS = 16;
  localparam int unsigned QUEUES = 4;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned RETURNS = 4;
  localparam int unsigned LQ_W = 3;
  localparam int unsigned ADDR_W = 4;
  localparam logic [2:0] CELL_FREE = 3'd0;
  localparam logic [2:0] CELL_QUEUED = 3'd2;
  localparam logic [2:0] CELL_SELECTED = 3'd3;
  localparam logic [2:0] CELL_PARKED = 3'd6;
  localparam int unsigned OLD_QUEUE = 0;
  localparam int unsigned NEW_QUEUE = 1;
  localparam int unsigned SPLIT_QUEUE = 2;
  localparam int unsigned KIND_PCP = 1;
  localparam int unsigned KIND_REMOVAL = 2;
  localparam int unsigned HOLDS = (HOLD_KIND == KIND_REMOVAL) ? 2 : 1;
  localparam logic [PRIO_W-1:0] PCP_HELD = PRIO_W'(5);

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              ev_valid = 1'b0;
  logic              ev_abort = 1'b0;
  logic              ev_port = 1'b0;
  logic [ADDR_W-1:0] ev_ptr = '0;
  logic              ev_first = 1'b0;
  logic              ev_last = 1'b0;
  logic [  LQ_W-1:0] ev_queue = '0;
  logic              pop_valid = 1'b0;
  logic [  LQ_W-1:0] pop_queue = '0;
  logic              rel_valid = 1'b0;
  logic [ADDR_W-1:0] rel_ptr = '0;
  logic              ret_valid = 1'b0;
  logic              ret_slot = 1'b0;
  logic              chain_rd_valid = 1'b0;
  logic [ADDR_W-1:0] chain_rd_ptr = '0;
  logic              flush_valid = 1'b0;
  logic [  LQ_W-1:0] flush_queue = '0;
  logic              track = 1'b0;
  logic              flow_track = 1'b0;
  logic              ev_flow = 1'b0;
  logic              ev_hit = 1'b0;
  logic [PRIO_W-1:0] ev_pcp = '0;
  logic              commit = 1'b0;
  logic [ HOLDS-1:0] release_hold = '0;
  logic [ HOLDS-1:0] end_hold = '0;

  always #1 clk = !clk;

  formal_qm #(
      .CELLS(CELLS),
      .QUEUES(QUEUES),
      .SLOTS(SLOTS),
      .RETURNS(RETURNS),
      .POP_RUN(POP_RUN),
      .HOLD_EN(HOLD_EN),
      .HOLD_KIND(HOLD_KIND)
  ) u_harness (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ev_valid_i      (ev_valid),
      .ev_abort_i      (ev_abort),
      .ev_port_i       (ev_port),
      .ev_ptr_i        (ev_ptr),
      .ev_first_i      (ev_first),
      .ev_last_i       (ev_last),
      .ev_queue_i      (ev_queue),
      .pop_valid_i     (pop_valid),
      .pop_queue_i     (pop_queue),
      .rel_valid_i     (rel_valid),
      .rel_ptr_i       (rel_ptr),
      .ret_valid_i     (ret_valid),
      .ret_slot_i      (ret_slot),
      .chain_rd_valid_i(chain_rd_valid),
      .chain_rd_ptr_i  (chain_rd_ptr),
      .flush_valid_i   (flush_valid),
      .flush_queue_i   (flush_queue),
      .track_i         (track),
      .flow_track_i    (flow_track),
      .ev_flow_i       (ev_flow),
      .ev_hit_i        (ev_hit),
      .ev_pcp_i        (ev_pcp),
      .commit_i        (commit),
      .release_i       (release_hold),
      .end_i           (end_hold)
  );

  // what the run went through
  int unsigned frames;
  int unsigned aborts;
  int unsigned pops;
  int unsigned returns;
  int unsigned flushes;
  int unsigned walked;
  int unsigned released;
  int unsigned ordered;
  int unsigned full_cycles;
  int unsigned commits;
  int unsigned appends;
  int unsigned held_pairs;
  int unsigned split_parks;

  function automatic int pick_cell(logic [2:0] state);
    int count;
    int choice;
    count = 0;
    for (int c = 0; c < int'(CELLS); c++) begin
      count += int'(u_harness.state_q[c] == state);
    end
    if (count == 0) begin
      return -1;
    end
    choice = $urandom_range(count - 1);
    for (int c = 0; c < int'(CELLS); c++) begin
      if (u_harness.state_q[c] == state) begin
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
    logic rel_slot;
    logic pop_draw;
    logic ret_draw;
    logic held;
    logic flow_hit;
    logic [PRIO_W-1:0] flow_pcp;
    lub_epoch_t flow_epoch;

    ev_valid = 1'b0;
    ev_abort = 1'b0;
    ev_port  = 1'($urandom_range(1));
    ev_first = !u_harness.open_q[ev_port];
    ev_last  = 1'b0;
    ev_queue = LQ_W'($urandom_range(QUEUES - 1));
    ev_flow  = $urandom_range(99) < 50;
    ev_hit   = 1'($urandom_range(1));
    ev_pcp   = PRIO_W'($urandom_range(NUM_PRIOS - 1));
    // frames that miss the table take the held PCP half of the time
    if (HOLD_KIND == KIND_PCP && !ev_hit && $urandom_range(1)) begin
      ev_pcp = PCP_HELD;
    end
    // a frame of the held flow goes to the queue of its epoch
    flow_hit = ev_first ? ev_hit : u_harness.open_hit_q[ev_port];
    flow_pcp = ev_first ? ev_pcp : u_harness.open_pcp_q[ev_port];
    flow_epoch = ev_first ? u_harness.epoch_q : u_harness.open_epoch_q[ev_port];
    held = ev_first ? (ev_flow && !ev_port) : u_harness.open_flow_q[ev_port];
    if (HOLD_KIND == KIND_PCP) begin
      held = !ev_port && !flow_hit && (flow_pcp == PCP_HELD);
    end
    if (HOLD_EN && held) begin
      ev_queue = flow_epoch[0] ? LQ_W'(NEW_QUEUE) : LQ_W'(OLD_QUEUE);
      if (HOLD_KIND == KIND_REMOVAL && flow_epoch[0] && flow_pcp[PRIO_W-1]) begin
        ev_queue = LQ_W'(SPLIT_QUEUE);
      end
    end
    if ($urandom_range(99) < load) begin
      pick = pick_cell(CELL_FREE);
      if ($urandom_range(99) < 4) begin
        ev_valid = 1'b1;
        ev_abort = 1'b1;
      end else if (pick >= 0) begin
        ev_valid = 1'b1;
        ev_ptr   = ADDR_W'(pick);
        ev_last  = $urandom_range(99) < 35;
      end
    end

    pop_valid = 1'b0;
    queue = $urandom_range(QUEUES - 1);
    pop_draw = $urandom_range(99) < 60;
    if (pop_draw && u_harness.head_valid[queue] && u_harness.slot_open
        && (POP_RUN == 0 || 32'(u_harness.pop_run_q) < POP_RUN)) begin
      pop_valid = 1'b1;
      pop_queue = LQ_W'(queue);
    end

    rel_valid = 1'b0;
    pick = pick_cell(CELL_SELECTED);
    if ($urandom_range(99) < 45 && pick >= 0) begin
      rel_valid = 1'b1;
      rel_ptr   = ADDR_W'(pick);
    end
    rel_slot  = u_harness.slot_q[rel_ptr];

    ret_valid = 1'b0;
    ret_slot  = 1'($urandom_range(SLOTS - 1));
    ret_draw  = $urandom_range(99) < 8;
    if (ret_draw && u_harness.slot_busy[ret_slot] && !u_harness.touched_q[ret_slot]
        && (32'(u_harness.returns_out) < RETURNS) && !(rel_valid && rel_slot == ret_slot)) begin
      ret_valid = 1'b1;
    end

    if (!u_harness.flush_wait_q) begin
      flush_valid = $urandom_range(99) < 3;
      flush_queue = LQ_W'($urandom_range(QUEUES - 1));
    end

    chain_rd_valid = 1'($urandom_range(1));
    chain_rd_ptr = ADDR_W'($urandom_range(CELLS - 1));
    track = $urandom_range(99) < 30;
    flow_track = $urandom_range(99) < 30;

    commit = 1'b0;
    release_hold = '0;
    end_hold = '0;
    if (HOLD_EN) begin
      commit = (u_harness.hold_valid_q == '0) && ($urandom_range(99) < 2);
      for (int h = 0; h < int'(HOLDS); h++) begin
        release_hold[h] = u_harness.hold_valid_q[h] && u_harness.drained_q
            && !u_harness.released_q[h] && (u_harness.fenced_q == '0) && ($urandom_range(99) < 20);
        end_hold[h] = u_harness.hold_valid_q[h] && u_harness.appended_q[h]
            && !u_harness.hold_parked[h] && ($urandom_range(99) < 30);
      end
    end
  endtask

  // counts of the cycle just driven
  function automatic void count();
    frames += int'(ev_valid && !ev_abort && ev_last);
    aborts += int'(ev_valid && ev_abort && u_harness.open_q[ev_port]);
    pops += int'(pop_valid);
    returns += int'(ret_valid);
    flushes += int'(flush_valid && u_harness.flush_ready
        && (u_harness.u_qm.u_queues.frames_q[flush_queue] != '0));
    walked += int'(u_harness.free_valid[1]);
    released += int'(u_harness.free_valid[0]);
    ordered += int'(u_harness.track_a_q && u_harness.track_b_q && !u_harness.a_queued);
    full_cycles += int'(u_harness.held_count == CELLS);
    commits += int'(commit);
    for (int h = 0; h < int'(HOLDS); h++) begin
      appends += int'(u_harness.append_seen[h] && (u_harness.side_frames[h] != '0));
    end
    split_parks += int'((HOLDS > 1) && (u_harness.side_frames[0] != '0)
        && (u_harness.side_frames[HOLDS-1] != '0));
    held_pairs += int'(u_harness.flow_a_q && u_harness.flow_b_q
        && (u_harness.state_q[u_harness.flow_a_first_q] == CELL_QUEUED)
        && (u_harness.state_q[u_harness.flow_b_first_q] == CELL_PARKED));
  endfunction

  initial begin
    int unsigned load;
    frames = 0;
    aborts = 0;
    pops = 0;
    returns = 0;
    flushes = 0;
    walked = 0;
    released = 0;
    ordered = 0;
    full_cycles = 0;
    commits = 0;
    appends = 0;
    held_pairs = 0;
    split_parks = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      // phases of light and heavy load
      load = ((cycle / 500) % 3 == 0) ? 30 : 90;
      drive(load);
      count();
      @(negedge clk);
    end
    ev_valid = 1'b0;
    pop_valid = 1'b0;
    rel_valid = 1'b0;
    ret_valid = 1'b0;
    flush_valid = 1'b0;
    commit = 1'b0;
    release_hold = '0;
    end_hold = '0;
    repeat (20) @(negedge clk);
    $display("formal_qm: %0d frames, %0d aborts, %0d pops, %0d returns, %0d flushes", frames,
             aborts, pops, returns, flushes);
    $display("formal_qm: %0d cells walked, %0d released, %0d ordered pairs, %0d full cycles",
             walked, released, ordered, full_cycles);
    if (HOLD_EN) begin
      $display("formal_qm: %0d commits, %0d side lists appended, %0d held pairs", commits, appends,
               held_pairs);
    end
    if (HOLDS > 1) begin
      $display("formal_qm: %0d cycles with frames parked on both holds of a removal", split_parks);
    end
    if (frames == 0 || aborts == 0 || pops == 0 || returns == 0 || flushes == 0 || ordered == 0
        || full_cycles == 0 || (HOLD_EN && (commits == 0 || appends == 0 || held_pairs == 0))
        || (HOLDS > 1 && split_parks == 0)) begin
      $error("the run missed a case it is meant to cover");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
