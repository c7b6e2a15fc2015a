// copies waiting on paused ports 0 and 1, then port 0 drained: the queues of port 0 read empty
// and its copies are returned while port 1 still holds the cells
class lub_test_mcast_drain_depth extends lub_test_review;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    lub_flow both;
    lub_frame frame;
    int ids[int];
    int cells;
    int error;
    both = make_flow(8, 1'b1, 'h0905, 1'b1, 1, KIND_MULTICAST, 5, 1);
    env.add_flow(both);
    env.write(RegMcGroup + 16'(4 * 5), 8'h03);
    env.apply_plan(env.plan);
    start_watch(10'h003);

    env.stall_ok = 1'b1;
    env.pause.set(0, 8'hFF);
    env.pause.set(1, 8'hFF);
    cells = 0;
    for (int i = 0; i < 16; i++) begin
      frame = flow_frame(both, 64 + 113 * i);
      ids[frame.id] = 1;
      cells += (64 + 113 * i + 127) / 128;
      env.driver[8].put(frame);
    end
    env.wait_drivers_idle();
    env.cycles(500);

    // one copy per frame on each member, cells counted once and in no queue
    for (int p = 0; p < 2; p++) begin
      env.expect_reg(copy_reg(p, CopyUsed), 16, 32'h07FF_07FF, $sformatf("COPY_USED[%0d]", p));
      env.expect_reg(copy_reg(p, CopyLossyUsed), 16, 32'h7FF, $sformatf("COPY_LOSSY_USED[%0d]", p));
      env.expect_reg(queue_reg(8 * p + 1, QueueDepth), 0, 32'h7FFF, "QUEUE_DEPTH");
      env.expect_reg(queue_reg(8 * p + 1, QueueFrames), 16, 32'hFFFF, "QUEUE_FRAMES");
    end
    env.expect_reg(RegMcCells, cells, 32'h7FFF, "MC_CELLS");

    // drain port 0 while port 1 stays paused
    env.write(RegPortEnable, 10'h3FE);
    env.commit(10'h001, error, COMMIT_OK);
    env.cycles(3000);
    for (int q = 0; q < NumPrios; q++) begin
      env.expect_reg(queue_reg(q, QueueDepth), 0, 32'h7FFF, $sformatf("QUEUE_DEPTH[%0d]", q));
      env.expect_reg(queue_reg(q, QueueFrames), 0, 32'hFFFF, $sformatf("QUEUE_FRAMES[%0d]", q));
    end
    env.expect_reg(copy_reg(0, CopyUsed), 0, 32'h07FF_07FF, "COPY_USED[0] after the drain");
    env.expect_reg(copy_reg(1, CopyUsed), 16, 32'h07FF_07FF, "COPY_USED[1] after the drain");
    env.expect_reg(queue_reg(9, QueueFrames), 16, 32'hFFFF, "QUEUE_FRAMES[9] after the drain");
    env.expect_reg(RegMcCells, cells, 32'h7FFF, "MC_CELLS after the drain");

    // port 1 sends its copies, and everything comes back
    for (int q = 0; q < NumPrios; q++) env.scoreboard.flush_queue(q);
    env.pause.set(1, 8'h00);
    env.wait_applied(env.epoch);
    env.pause.set(0, 8'h00);
    env.stall_ok = 1'b0;
    env.drain();
    if (count_seen(1, ids) != ids.num()) begin
      fail($sformatf("port 1 sent %0d of its %0d copies", count_seen(1, ids), ids.num()));
    end
    for (int p = 0; p < NumRu; p++) begin
      env.expect_reg(copy_reg(p, CopyUsed), 0, 32'h07FF_07FF, $sformatf(
                     "COPY_USED[%0d] at the end", p));
    end
    env.expect_reg(RegMcCells, 0, 32'h7FFF, "MC_CELLS at the end");
    env.check_counters(10'h102, env.queues_of(10'h002));
    env.check_empty();
  endtask
endclass

// a drained member's copies are flushed and counted while another member still holds the cells:
// the commit is applied without waiting for those cells
class lub_test_mcast_drain_applied extends lub_test_review;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    lub_flow both;
    lub_frame frame;
    int ids[int];
    int error;
    both = make_flow(8, 1'b1, 'h0907, 1'b1, 1, KIND_MULTICAST, 7, 1);
    env.add_flow(both);
    env.write(RegMcGroup + 16'(4 * 7), 8'h03);
    env.apply_plan(env.plan);
    start_watch(10'h003);

    // 16 frames of 10 cells with copies on ports 0 and 1, both paused
    env.stall_ok = 1'b1;
    env.pause.set(0, 8'hFF);
    env.pause.set(1, 8'hFF);
    for (int i = 0; i < 16; i++) begin
      frame = flow_frame(both, 1200 + 5 * i);
      ids[frame.id] = 1;
      env.driver[8].put(frame);
    end
    env.wait_drivers_idle();
    env.cycles(500);
    env.expect_reg(RegMcCells, 160, 32'h7FFF, "MC_CELLS before the drain");
    env.expect_reg(RegFreeCells, NumCells - 160, 32'h7FFF, "FREE_CELLS before the drain");

    // port 0 drained and the commit applied while port 1 stays paused
    env.write(RegPortEnable, 10'h3FE);
    env.commit(10'h001, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    for (int q = 0; q < NumPrios; q++) begin
      env.expect_reg(queue_reg(q, QueueDepth), 0, 32'h7FFF, $sformatf("QUEUE_DEPTH[%0d]", q));
      env.expect_reg(queue_reg(q, QueueFrames), 0, 32'hFFFF, $sformatf("QUEUE_FRAMES[%0d]", q));
    end
    env.expect_reg(copy_reg(0, CopyUsed), 0, 32'h07FF_07FF, "COPY_USED[0] when applied");
    env.expect_reg(copy_reg(1, CopyUsed), 16, 32'h07FF_07FF, "COPY_USED[1] when applied");
    env.expect_reg(queue_reg(9, QueueFrames), 16, 32'hFFFF, "QUEUE_FRAMES[9] when applied");
    env.expect_reg(RegMcCells, 160, 32'h7FFF, "MC_CELLS when applied");
    env.expect_reg(RegFreeCells, NumCells - 160, 32'h7FFF, "FREE_CELLS when applied");

    // port 1 sends its copies, and the cells come back
    for (int q = 0; q < NumPrios; q++) env.scoreboard.flush_queue(q);
    env.pause.set(1, 8'h00);
    env.pause.set(0, 8'h00);
    env.stall_ok = 1'b0;
    env.drain();
    if (count_seen(1, ids) != ids.num()) begin
      fail($sformatf("port 1 sent %0d of its %0d copies", count_seen(1, ids), ids.num()));
    end
    env.expect_reg(copy_reg(1, CopyUsed), 0, 32'h07FF_07FF, "COPY_USED[1] at the end");
    env.expect_reg(RegMcCells, 0, 32'h7FFF, "MC_CELLS at the end");
    env.expect_reg(RegFreeCells, NumCells, 32'h7FFF, "FREE_CELLS at the end");
    env.check_counters(10'h102, env.queues_of(10'h002));
    env.check_empty();
  endtask
endclass
