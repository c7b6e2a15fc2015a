// a PCP entry that moves the fallback of a flow whose removal hold still stands
class lub_test_recfg_pcp_over_flow_hold extends lub_test_more;
  function new(lub_env env);
    super.new(env);
  endfunction

  lub_flow flow;
  int ids[int];

  task send_flow(int count, int size);
    lub_frame frame;
    for (int i = 0; i < count; i++) begin
      frame = flow_frame(flow, size + 24 * i);
      ids[frame.id] = 1;
      env.driver[0].put(frame);
    end
  endtask

  task body();
    lub_flow fallback;
    int error;
    int key;
    flow = make_flow(0, 1'b1, 'h0301, 1'b1, 0, KIND_UNICAST, 66, 2);
    fallback = make_flow(0, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 64, 0);
    env.add_flow(flow);
    env.add_flow(fallback);
    for (int p = 1; p < 4; p++) env.add_flow(make_flow(p, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 72, 0));
    env.apply_plan(env.plan);
    start_watch(10'h100);
    fork
      load(10'h00E, SIZES_SMALL);
    join_none

    // a backlog of the flow behind paused priority 2, then its entry removed: the hold stands
    env.stall_ok = 1'b1;
    env.pause.set_bit(8, 2, 1'b1);
    send_flow(8, 200);
    wait (env.driver[0].idle());
    env.cycles(200);
    env.stage_flow(0, 'h0301, KIND_UNICAST, 66, 2, 0, error, 1'b1);
    env.commit(10'h001, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    send_flow(6, 300);
    env.cycles(1000);

    // the fallback of the flow moves to queue 65 while the removal hold stands
    env.stage_pcp(0, 0, KIND_UNICAST, 65, 1, 0, error);
    env.commit(10'h001, error);
    if (env.last_expected != COMMIT_HOLD_PENDING)
      fail($sformatf("the model expected error %0d, not HOLD_PENDING", env.last_expected));
    if (error == COMMIT_OK) env.wait_applied(env.epoch);
    send_flow(4, 400);
    env.cycles(1000);

    // the pause lifts, the hold ends, and the same commit is accepted
    env.pause.set_bit(8, 2, 1'b0);
    key = {4'd0, 16'h0301};
    while (!env.hold_released(key)) env.cycles(64);
    if (env.model.log_size() > 0) begin
      env.commit(10'h001, error, COMMIT_OK);
      if (error == COMMIT_OK) env.wait_applied(env.epoch);
    end
    send_flow(6, 500);
    loading = 1'b0;
    env.stall_ok = 1'b0;
    env.drain();
    if (count_seen(8, ids) != ids.num())
      fail($sformatf("port 8 sent %0d of the %0d frames of the flow", count_seen(8, ids), ids.num()));
    void'(order_errors(8, ids));
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass
