module tb_recfg;
  import lub_pkg::*;

  localparam int unsigned MAX_CYCLES = 20000;
  localparam int unsigned CHECK_TIMEOUT = 400;
  localparam int unsigned APPLY_TIMEOUT = 100;
  localparam int unsigned RELEASE_CYCLES = 4;
  localparam int unsigned WALK_CYCLES = 24;
  localparam int unsigned REPLAY_CYCLES = 3;
  localparam int unsigned STALL_CYCLES = 300;
  localparam int unsigned HELD_QUEUE = 3;
  localparam int unsigned NEW_QUEUE = 5;
  localparam int unsigned HELD_FRAMES = 14;
  localparam int unsigned POPPED_FRAMES = 12;
  localparam lub_flow_key_t HELD_KEY = {PORT_W'(8), 16'h0101};

  typedef struct {
    lub_flow_key_t key;
    lub_dest_t old_dest;
    lub_dest_t new_dest;
  } row_t;

  logic clk;
  logic rst_n;
  logic commit_valid;
  lub_commit_req_t commit_req;
  logic commit_checking;
  logic commit_busy;
  lub_commit_err_e commit_err;
  lub_over_e commit_over;
  logic [6:0] commit_over_idx;
  lub_epoch_t epoch;
  lub_epoch_t commit_epoch;
  lub_epoch_t applied_epoch;
  logic commit_error_event;
  logic applied_event;
  logic [NUM_PORTS-1:0][15:0] cross_time;
  logic [NUM_PORTS-1:0] sof;
  lub_epoch_t [NUM_PORTS-1:0] sof_epoch;
  logic [NUM_DIRS-1:0] done_valid;
  lub_port_t [NUM_DIRS-1:0] done_port;
  lub_epoch_t [NUM_DIRS-1:0] done_epoch;
  logic [NUM_PORTS-1:0] boundary;
  logic [NUM_PORTS-1:0] egress_open;
  logic commit_pending;
  logic stage_busy;
  logic [NUM_PORTS-1:0] staged_ports;
  logic [STAGE_LOG_W:0] log_count;
  logic [STAGE_LOG_W-1:0] log_rd_idx;
  logic log_rd_pcp;
  lub_flow_key_t log_rd_key;
  lub_dest_t log_rd_old;
  logic log_rd_old_valid;
  lub_dest_t log_rd_new;
  logic log_rd_new_valid;
  logic replay;
  logic replay_done;
  lub_partition_t part_shadow;
  lub_partition_t part_target;
  logic part_load;
  logic [NUM_PORTS-1:0] port_enable_shadow;
  logic [NUM_QUEUES-1:0] queue_enable_shadow;
  lub_mc_groups_t mc_groups_shadow;
  logic [1:0][NUM_PORTS-1:0] port_enable;
  logic [NUM_QUEUES-1:0] queue_enable;
  lub_mc_groups_t [1:0] mc_groups;
  logic [NUM_DIRS-1:0] flush_valid;
  lub_queue_t [NUM_DIRS-1:0] flush_queue;
  logic [NUM_DIRS-1:0] flush_ready;
  logic [NUM_DIRS-1:0] walker_idle;
  logic [NUM_QUEUES-1:0][15:0] enq_frames;
  logic [NUM_QUEUES-1:0][15:0] deq_frames;
  logic [NUM_DIRS-1:0] pop_valid;
  lub_queue_t [NUM_DIRS-1:0] pop_queue;
  logic [NUM_QUEUES-1:0][1:0] out_events;
  lub_hold_t [NUM_DIRS-1:0][NUM_HOLDS-1:0] hold;
  logic [NUM_DIRS-1:0][NUM_HOLDS-1:0] hold_release;
  logic [NUM_DIRS-1:0][NUM_HOLDS-1:0] hold_parked;

  row_t log_rows[$];
  int errors;
  longint cycle;

  // the test's own view: enables in force, frames out of each queue for good, walker activity
  logic [NUM_PORTS-1:0] port_on;
  logic [NUM_QUEUES-1:0] queue_on;
  int left[NUM_QUEUES];
  int walk[NUM_DIRS];
  int replay_wait;
  bit ready_q;
  lub_epoch_t last_commit;
  lub_epoch_t seen_commit;

  // the fence of the one hold under test
  bit fence_armed;
  int fence;
  bit released;
  int late;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  lub_recfg u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .commit_valid_i       (commit_valid),
      .commit_req_i         (commit_req),
      .commit_checking_o    (commit_checking),
      .commit_busy_o        (commit_busy),
      .commit_err_o         (commit_err),
      .commit_over_o        (commit_over),
      .commit_over_idx_o    (commit_over_idx),
      .epoch_o              (epoch),
      .commit_epoch_o       (commit_epoch),
      .applied_epoch_o      (applied_epoch),
      .commit_error_event_o (commit_error_event),
      .applied_event_o      (applied_event),
      .cross_time_o         (cross_time),
      .sof_i                (sof),
      .sof_epoch_i          (sof_epoch),
      .done_valid_i         (done_valid),
      .done_port_i          (done_port),
      .done_epoch_i         (done_epoch),
      .boundary_i           (boundary),
      .egress_open_i        (egress_open),
      .commit_pending_o     (commit_pending),
      .stage_busy_i         (stage_busy),
      .staged_ports_i       (staged_ports),
      .log_count_i          (log_count),
      .log_rd_idx_o         (log_rd_idx),
      .log_rd_pcp_i         (log_rd_pcp),
      .log_rd_key_i         (log_rd_key),
      .log_rd_old_i         (log_rd_old),
      .log_rd_old_valid_i   (log_rd_old_valid),
      .log_rd_new_i         (log_rd_new),
      .log_rd_new_valid_i   (log_rd_new_valid),
      .replay_o             (replay),
      .replay_done_i        (replay_done),
      .part_shadow_i        (part_shadow),
      .part_target_o        (part_target),
      .part_load_o          (part_load),
      .port_enable_shadow_i (port_enable_shadow),
      .queue_enable_shadow_i(queue_enable_shadow),
      .mc_groups_shadow_i   (mc_groups_shadow),
      .port_enable_o        (port_enable),
      .queue_enable_o       (queue_enable),
      .mc_groups_o          (mc_groups),
      .flush_valid_o        (flush_valid),
      .flush_queue_o        (flush_queue),
      .flush_ready_i        (flush_ready),
      .walker_idle_i        (walker_idle),
      .enq_frames_i         (enq_frames),
      .deq_frames_i         (deq_frames),
      .pop_valid_i          (pop_valid),
      .pop_queue_i          (pop_queue),
      .out_events_i         (out_events),
      .hold_o               (hold),
      .hold_release_o       (hold_release),
      .hold_parked_i        (hold_parked)
  );

  // staging log, flow remaps only
  always_comb begin
    log_rd_pcp = 1'b0;
    log_rd_key = '0;
    log_rd_old = '0;
    log_rd_new = '0;
    log_rd_old_valid = 1'b0;
    log_rd_new_valid = 1'b0;
    if (int'(log_rd_idx) < log_rows.size()) begin
      log_rd_key = log_rows[log_rd_idx].key;
      log_rd_old = log_rows[log_rd_idx].old_dest;
      log_rd_new = log_rows[log_rd_idx].new_dest;
      log_rd_old_valid = 1'b1;
      log_rd_new_valid = 1'b1;
    end
  end

  assign log_count = (STAGE_LOG_W + 1)'(log_rows.size());

  for (genvar d = 0; d < NUM_DIRS; d++) begin : g_walker
    assign walker_idle[d] = (walk[d] == 0);
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

  function automatic void fail(string text);
    errors++;
    $error("%0d: %s", cycle, text);
  endfunction

  function automatic lub_dest_t unicast(int queue);
    lub_dest_t dest;
    dest = '0;
    dest.kind = DEST_UNICAST;
    dest.dest = QUEUE_W'(queue);
    return dest;
  endfunction

  function automatic int queue_dir(int queue);
    return (queue >= int'(NUM_DL_QUEUES)) ? int'(DIR_UL) : int'(DIR_DL);
  endfunction

  function automatic int holds_standing();
    int count;
    count = 0;
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      for (int s = 0; s < int'(NUM_HOLDS); s++) count += int'(hold[d][s].valid);
    end
    return count;
  endfunction

  // the application may come only once every flushed queue is empty, the walker is idle and no
  // disabled port has a frame open on its egress
  function automatic bit apply_ready();
    for (int q = 0; q < int'(NUM_QUEUES); q++) begin
      if ((!queue_on[q] || !port_on[q/NUM_PRIOS]) && enq_frames[q] != deq_frames[q]) return 1'b0;
    end
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      if (walk[d] != 0) return 1'b0;
    end
    return (egress_open & ~port_on) == '0;
  endfunction

  // queue manager and classifier: the dequeue count follows a pop by a cycle, a flush takes every
  // frame left in the queue, and the walker is busy for a while after it
  always @(posedge clk) begin
    if (!rst_n) begin
      deq_frames <= '0;
      for (int d = 0; d < int'(NUM_DIRS); d++) walk[d] <= 0;
      replay_done <= 1'b0;
      replay_wait = 0;
    end else begin
      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        if (pop_valid[d]) begin
          deq_frames[pop_queue[d]] <= deq_frames[pop_queue[d]] + 16'd1;
        end
        if (flush_valid[d] && flush_ready[d]) begin
          int queue;
          queue = int'(flush_queue[d]);
          if (queue_dir(queue) != d) begin
            fail($sformatf("flush of queue %0d in direction %0d", queue, d));
          end
          if (queue_on[queue] && port_on[queue/NUM_PRIOS]) begin
            fail($sformatf("flush of enabled queue %0d", queue));
          end
          left[queue] += int'(16'(enq_frames[queue] - deq_frames[queue]));
          deq_frames[queue] <= enq_frames[queue];
          walk[d] <= WALK_CYCLES;
        end else if (walk[d] != 0) begin
          walk[d] <= walk[d] - 1;
        end
      end
      replay_done <= 1'b0;
      if (replay) replay_wait = REPLAY_CYCLES;
      else if (replay_wait > 0) begin
        replay_wait--;
        if (replay_wait == 0) replay_done <= 1'b1;
      end
    end
  end

  // the enables of a commit come into force at its acceptance; an application is checked against
  // the state of the cycle before it
  always @(posedge clk) begin
    if (rst_n) begin
      if (applied_epoch != seen_commit && applied_epoch == last_commit && !ready_q) begin
        fail($sformatf("epoch %0d applied while a flush or an open frame remained", applied_epoch));
      end
      seen_commit = applied_epoch;
      if (commit_epoch != last_commit) begin
        port_on = port_enable_shadow;
        queue_on = queue_enable_shadow;
        last_commit = commit_epoch;
      end
      ready_q = apply_ready();
    end
  end

  // the hold under test must be released within a few cycles of the last frame counted by its
  // fence leaving for good, and never before
  always @(posedge clk) begin
    if (rst_n && fence_armed) begin
      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        for (int s = 0; s < int'(NUM_HOLDS); s++) begin
          if (hold_release[d][s]) begin
            if (hold[d][s].key != HELD_KEY || int'(hold[d][s].new_queue) != NEW_QUEUE) begin
              fail($sformatf("release of unexpected hold %h", hold[d][s].key));
            end else begin
              if (released) fail("the hold was released twice");
              if (left[HELD_QUEUE] < fence) begin
                fail($sformatf("hold released with %0d frames out", left[HELD_QUEUE]));
              end
              released = 1'b1;
            end
          end
        end
      end
      if (!released && left[HELD_QUEUE] >= fence) begin
        late++;
        if (late == RELEASE_CYCLES + 1) begin
          fail($sformatf("hold not released %0d cycles after its fence passed", RELEASE_CYCLES));
        end
      end
    end
  end

  task automatic commit(input logic [NUM_PORTS-1:0] ports);
    int waited;
    waited = 0;
    while (commit_busy && waited < CHECK_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (commit_busy) fail("the previous commit did not complete");
    @(negedge clk);
    commit_valid = 1'b1;
    commit_req.ports = ports;
    @(negedge clk);
    commit_valid = 1'b0;
    waited = 0;
    while (commit_checking && waited < CHECK_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (commit_checking) fail("the commit check did not finish");
    if (commit_err != COMMIT_OK) fail($sformatf("commit refused with %s", commit_err.name()));
    @(negedge clk);
    log_rows.delete();
  endtask

  task automatic wait_applied(int timeout);
    int waited;
    waited = 0;
    while (applied_epoch != commit_epoch && waited < timeout) begin
      @(negedge clk);
      waited++;
    end
    if (applied_epoch != commit_epoch) begin
      fail($sformatf("epoch %0d not applied within %0d cycles", commit_epoch, timeout));
    end
  endtask

  task automatic expect_not_applied(int cycles, string reason);
    repeat (cycles) @(negedge clk);
    if (applied_epoch == commit_epoch) begin
      fail($sformatf("epoch %0d applied %s", commit_epoch, reason));
    end
  endtask

  task automatic pop_frame(int queue);
    @(negedge clk);
    pop_valid[queue_dir(queue)] = 1'b1;
    pop_queue[queue_dir(queue)] = lub_queue_t'(queue);
    @(negedge clk);
    pop_valid = '0;
  endtask

  // frames that ended on the wire or were returned, up to two in a cycle
  task automatic frames_out(int queue, int count);
    @(negedge clk);
    out_events[queue] = 2'(count);
    left[queue] += count;
    @(negedge clk);
    out_events[queue] = '0;
  endtask

  task automatic expect_held(string reason);
    repeat (RELEASE_CYCLES + 4) @(negedge clk);
    if (released) fail($sformatf("the hold ended %s", reason));
  endtask

  // a port disabled by a commit keeps the application back while it has a frame open, in the
  // same phase as the flush of its queues
  task automatic open_wait_case();
    // port 3 has five frames in queue 25 and a frame open on its egress
    enq_frames[25] = 16'd5;
    egress_open[3] = 1'b1;
    port_enable_shadow[3] = 1'b0;
    commit(NUM_PORTS'(1) << 3);
    expect_not_applied(WALK_CYCLES + 20, "with the disabled port's frame open");
    if (walk[DIR_DL] != 0 || deq_frames[25] != enq_frames[25]) fail("queue 25 was not flushed");
    expect_not_applied(STALL_CYCLES, "with the disabled port's frame open");
    egress_open[3] = 1'b0;
    wait_applied(APPLY_TIMEOUT);

    // only an open frame, no flush
    egress_open[6] = 1'b1;
    port_enable_shadow[6] = 1'b0;
    commit(NUM_PORTS'(1) << 6);
    expect_not_applied(STALL_CYCLES, "with the disabled port's frame open");
    egress_open[6] = 1'b0;
    wait_applied(APPLY_TIMEOUT);

    // the open frames of enabled ports, and of a port the commit enables, hold nothing back
    egress_open[4] = 1'b1;
    egress_open[9] = 1'b1;
    port_enable_shadow[3] = 1'b1;
    commit(NUM_PORTS'(1) << 3);
    egress_open[3] = 1'b1;
    wait_applied(APPLY_TIMEOUT);

    // the open wait and a flush that ends later: the application follows the later of the two
    enq_frames[60] = 16'd9;
    egress_open[7] = 1'b1;
    port_enable_shadow[7] = 1'b0;
    commit(NUM_PORTS'(1) << 7);
    egress_open[7] = 1'b0;
    wait_applied(APPLY_TIMEOUT);
    if (deq_frames[60] != enq_frames[60]) fail("queue 60 was not flushed");
    egress_open = '0;
  endtask

  // a remap fence that passes only once every frame it counts has ended on the wire, been
  // returned or been flushed, with more frames selected and not ended than the old count held
  task automatic fence_end_case();
    lub_dest_t old_dest;
    lub_dest_t new_dest;
    enq_frames[HELD_QUEUE] = 16'(HELD_FRAMES);
    @(negedge clk);
    old_dest = unicast(HELD_QUEUE);
    new_dest = unicast(NEW_QUEUE);
    log_rows.push_back('{HELD_KEY, old_dest, new_dest});
    commit(NUM_PORTS'(0));
    fence = HELD_FRAMES;
    fence_armed = 1'b1;
    repeat (8) @(negedge clk);
    if (holds_standing() != 1) fail($sformatf("%0d holds after one remap", holds_standing()));

    // selected, none ended
    for (int f = 0; f < int'(POPPED_FRAMES); f++) pop_frame(HELD_QUEUE);
    expect_held("with every frame selected and none ended");

    // ten of them out, two in one cycle
    for (int f = 0; f < 8; f++) begin
      frames_out(HELD_QUEUE, 1);
      repeat (f % 3) @(negedge clk);
    end
    frames_out(HELD_QUEUE, 2);
    expect_held("with two frames selected and not ended");

    // a later commit disables the old queue, whose two frames never selected are flushed
    queue_enable_shadow[HELD_QUEUE] = 1'b0;
    commit(NUM_PORTS'(0));
    wait_applied(APPLY_TIMEOUT);
    if (deq_frames[HELD_QUEUE] != enq_frames[HELD_QUEUE]) fail("the old queue was not flushed");
    expect_held("with two frames flushed and two not ended");

    // one returned, and the last held open by the sink
    frames_out(HELD_QUEUE, 1);
    expect_held("with the last frame started and not ended");
    repeat (STALL_CYCLES) @(negedge clk);
    if (released) fail("the hold ended while the last frame was still on the wire");
    frames_out(HELD_QUEUE, 1);
    repeat (RELEASE_CYCLES + 2) @(negedge clk);
    if (!released) fail("the hold did not end when the last frame ended");
    repeat (8) @(negedge clk);
    if (holds_standing() != 0) fail("the hold still stands after its release");
  endtask

  initial begin
    string name;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    commit_valid = 1'b0;
    commit_req = '0;
    sof = '0;
    sof_epoch = '0;
    done_valid = '0;
    done_port = '0;
    done_epoch = '0;
    boundary = '1;
    egress_open = '0;
    stage_busy = 1'b0;
    staged_ports = '0;
    part_shadow = partition_reset();
    port_enable_shadow = '1;
    queue_enable_shadow = '1;
    mc_groups_shadow = '0;
    flush_ready = '1;
    enq_frames = '0;
    pop_valid = '0;
    pop_queue = '0;
    out_events = '0;
    hold_parked = '0;
    port_on = '1;
    foreach (left[q]) left[q] = 0;
    queue_on = '1;
    ready_q = 1'b1;
    last_commit = '0;
    seen_commit = '0;
    fence_armed = 1'b0;
    fence = 0;
    released = 1'b0;
    late = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if (!$value$plusargs("CASE=%s", name)) name = "";
    case (name)
      "open_wait": open_wait_case();
      "fence_end": fence_end_case();
      default: fail($sformatf("unknown case '%s'", name));
    endcase
    repeat (8) @(negedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
