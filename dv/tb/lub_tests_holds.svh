// flow 0x0301 of RU port 0 loses its entry (queue 66) while older frames wait behind a pause, so
// it falls back to PCP 0 (queue 64); moving that fallback to queue 65 is refused until the hold of
// the removal has ended
class lub_test_recfg_pcp_fallback_held extends lub_test_more;
  function new(lub_env env);
    super.new(env);
  endfunction

  lub_flow flow;
  int ids[int];

  task send_flow(int count, int first_size, ref int group[int]);
    lub_frame frame;
    for (int i = 0; i < count; i++) begin
      frame = flow_frame(flow, first_size + 24 * i);
      ids[frame.id] = 1;
      group[frame.id] = 1;
      env.driver[0].put(frame);
      env.cycles(60);
    end
    while (!env.driver[0].idle()) env.cycles(16);
  endtask

  task check_parked(int group[int], string when);
    if (count_seen(8, group) != 0) begin
      fail($sformatf("port 8 sent %0d frames of the flow %s", count_seen(8, group), when));
    end
  endtask

  task body();
    int older[int];
    int removed[int];
    int moved[int];
    int error;
    int epoch_before;
    flow = make_flow(0, 1'b1, 'h0301, 1'b1, 0, KIND_UNICAST, 66, 2);
    env.add_flow(flow);
    env.add_flow(make_flow(0, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 64, 0));
    for (int p = 1; p < 3; p++) env.add_flow(make_flow(p, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 64, 0));
    for (int p = 3; p < 6; p++) env.add_flow(make_flow(p, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 72, 0));
    env.apply_plan(env.plan);
    start_watch(10'h100);
    fork
      load(10'h03E);
    join_none
    env.cycles(2000);

    // older frames of the flow wait in queue 66 behind a pause
    env.stall_ok = 1'b1;
    env.pause.set(8, 8'h04);
    send_flow(8, 200, older);
    env.cycles(200);

    // the entry is removed, so later frames miss and wait on the hold for queue 64
    env.stage_flow(0, 'h0301, KIND_UNICAST, 66, 2, 0, error, 1'b1);
    env.commit(10'h001, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    $display("flow entry removed at %0d, epoch %0d", cycle_count, env.epoch);
    send_flow(6, 300, removed);
    env.cycles(500);
    check_parked(removed, "after the removal while older ones waited");

    // moving the fallback while the hold stands is refused, and nothing is applied
    epoch_before = env.epoch;
    env.stage_pcp(0, 0, KIND_UNICAST, 65, 1, 0, error);
    env.commit(10'h001, error, COMMIT_HOLD_PENDING);
    env.expect_reg(RegEpoch, epoch_before, 32'hFFFF, "EPOCH after a HOLD_PENDING refusal");
    env.expect_reg(RegAppliedEpoch, epoch_before, 32'hFFFF,
                   "APPLIED_EPOCH after a HOLD_PENDING refusal");
    send_flow(4, 400, removed);
    env.cycles(500);
    check_parked(removed, "after the refused fallback move");

    // the hold ends once queue 66 has sent its older frames, and the staged move is accepted
    // while the flow's frames wait in queue 64 behind another pause
    env.pause.set(8, 8'h01);
    env.cycles(2000);
    if (count_seen(8, older) != older.num()) begin
      fail($sformatf("port 8 sent %0d of the %0d older frames", count_seen(8, older), older.num()));
    end
    while (!env.hold_released({4'd0, 16'h0301})) env.cycles(64);
    $display("hold of the removal seen ended at %0d", cycle_count);
    env.commit(10'h001, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    $display("fallback moved at %0d, epoch %0d", cycle_count, env.epoch);
    send_flow(6, 500, moved);
    env.cycles(500);
    check_parked(moved, "after the fallback move while older ones waited in queue 64");
    env.pause.set(8, 8'h00);
    env.cycles(3000);
    env.stall_ok = 1'b0;
    loading = 1'b0;
    env.drain();
    if (count_seen(8, ids) != ids.num()) begin
      fail($sformatf("port 8 sent %0d of the %0d frames of the flow", count_seen(8, ids), ids.num()));
    end
    void'(order_errors(8, ids));
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

// flow 0x0A01 of DU port 8 moves from queue 2 (RU port 0) to group 3 (RU ports 0 to 2, class 5)
// while older frames wait behind a pause on port 0, then from the group to queue 10 (RU port 1)
// while older copies wait behind a pause on port 1
class lub_test_remap_unicast_group extends lub_test_more;
  function new(lub_env env);
    super.new(env);
  endfunction

  lub_flow flow;
  int ids[int];

  task send_flow(int count, int first_size, ref int group[int]);
    lub_frame frame;
    for (int i = 0; i < count; i++) begin
      frame = flow_frame(flow, first_size + 40 * i);
      ids[frame.id] = 1;
      group[frame.id] = 1;
      env.driver[8].put(frame);
      env.cycles(80);
    end
    while (!env.driver[8].idle()) env.cycles(16);
  endtask

  task check_parked(int group[int], string when);
    for (int p = 0; p < 3; p++) begin
      if (count_seen(p, group) != 0) begin
        fail($sformatf("port %0d sent %0d frames of the flow %s", p, count_seen(p, group), when));
      end
    end
  endtask

  task check_sent(int port, int group[int], string what);
    if (count_seen(port, group) != group.num()) begin
      fail($sformatf("port %0d sent %0d of the %0d %s", port, count_seen(port, group), group.num(),
                     what));
    end
  endtask

  task body();
    int older[int];
    int to_group[int];
    int copies[int];
    int to_queue[int];
    int error;
    flow = make_flow(8, 1'b1, 'h0A01, 1'b1, 2, KIND_UNICAST, 2, 2);
    env.add_flow(flow);
    for (int c = 0; c < 5; c++) begin
      env.add_flow(make_flow(9, 1'b0, 0, 1'b1, c, KIND_UNICAST, 24 + 8 * c, 0));
    end
    for (int p = 1; p < NumRu; p++) begin
      env.add_flow(make_flow(p, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 64 + 8 * (p % 2), 0));
    end
    env.write(RegMcGroup + 16'(4 * 3), 8'h07);
    env.apply_plan(env.plan);
    start_watch(10'h007);
    fork
      load(10'h2FE);
    join_none
    env.cycles(2000);

    // to the group while older frames wait in queue 2
    env.stall_ok = 1'b1;
    env.pause.set(0, 8'h04);
    send_flow(8, 200, older);
    env.cycles(200);
    env.stage_flow(8, 'h0A01, KIND_MULTICAST, 3, 5, 0, error);
    env.commit(10'h100, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    $display("flow moved to group 3 at %0d, epoch %0d", cycle_count, env.epoch);
    send_flow(8, 300, to_group);
    env.cycles(1000);
    check_parked(to_group, "to the group while older ones waited in queue 2");
    env.pause.set(0, 8'h00);
    while (!env.hold_released({4'd8, 16'h0A01})) env.cycles(64);
    env.cycles(3000);
    check_sent(0, older, "older frames");
    for (int p = 0; p < 3; p++) check_sent(p, to_group, "frames sent to the group");
    void'(order_errors(0, ids));

    // back to a queue while older copies wait in queue 13
    env.pause.set(1, 8'h20);
    send_flow(8, 400, copies);
    env.cycles(200);
    env.stage_flow(8, 'h0A01, KIND_UNICAST, 10, 2, 0, error);
    env.commit(10'h100, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    $display("flow moved to queue 10 at %0d, epoch %0d", cycle_count, env.epoch);
    send_flow(8, 500, to_queue);
    env.cycles(1000);
    check_parked(to_queue, "to queue 10 while older copies waited in queue 13");
    env.pause.set(1, 8'h00);
    env.cycles(3000);
    env.stall_ok = 1'b0;
    loading = 1'b0;
    env.drain();
    check_sent(1, copies, "copies");
    check_sent(1, to_queue, "frames sent to queue 10");
    for (int p = 0; p < 3; p++) void'(order_errors(p, ids));
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

// flow 0x0A02 of DU port 8 loses its entry (queue 2, RU port 0) while older frames wait behind a
// pause on port 0, so it falls back to PCP 2 of its port, which sends it to group 3 (RU ports 0
// to 2, class 5)
class lub_test_remap_removal_group extends lub_test_remap_unicast_group;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    int older[int];
    int removed[int];
    int error;
    flow = make_flow(8, 1'b1, 'h0A02, 1'b1, 2, KIND_UNICAST, 2, 2);
    env.add_flow(flow);
    env.add_flow(make_flow(8, 1'b0, 0, 1'b1, 2, KIND_MULTICAST, 3, 5));
    for (int c = 0; c < 5; c++) begin
      env.add_flow(make_flow(9, 1'b0, 0, 1'b1, c, KIND_UNICAST, 24 + 8 * c, 0));
    end
    for (int p = 1; p < NumRu; p++) begin
      env.add_flow(make_flow(p, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 64 + 8 * (p % 2), 0));
    end
    env.write(RegMcGroup + 16'(4 * 3), 8'h07);
    env.apply_plan(env.plan);
    start_watch(10'h007);
    fork
      load(10'h2FE);
    join_none
    env.cycles(2000);

    env.stall_ok = 1'b1;
    env.pause.set(0, 8'h04);
    send_flow(8, 200, older);
    env.cycles(200);
    env.stage_flow(8, 'h0A02, KIND_UNICAST, 2, 2, 0, error, 1'b1);
    env.commit(10'h100, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    $display("flow entry removed at %0d, epoch %0d", cycle_count, env.epoch);
    send_flow(8, 300, removed);
    env.cycles(1000);
    check_parked(removed, "to the group while older ones waited in queue 2");
    env.pause.set(0, 8'h00);
    env.cycles(3000);
    env.stall_ok = 1'b0;
    loading = 1'b0;
    env.drain();
    check_sent(0, older, "older frames");
    for (int p = 0; p < 3; p++) check_sent(p, removed, "frames sent to the group");
    for (int p = 0; p < 3; p++) void'(order_errors(p, ids));
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass
