// flow 0x0301 of RU port 0 loses its entry (queue 66) while older frames wait behind a pause, so
// it falls back to PCP 0 (queue 64); moving that fallback to queue 65 is refused until the hold of
// the removal has ended
class lub_test_recfg_pcp_over_flow_hold extends lub_test_more;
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
