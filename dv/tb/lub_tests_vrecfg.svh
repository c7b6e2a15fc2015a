// a long pause of one priority with frames of it selected does not hold back the others
class lub_test_pause_no_hol extends lub_test_more;
  function new(lub_env env);
    super.new(env);
  endfunction

  localparam int Latency = 400;

  bit feeding;

  // lossy frames of priorities 5 and 0 at the line rate of each feeding port
  task feed(bit [9:0] ports, ref int ids[int]);
    lub_frame frame;
    feeding = 1'b1;
    while (feeding) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (ports[p] && env.driver[p].frames.size() < 4) begin
          frame = make_frame(p, $urandom_range(64, 1518), 1'b1, $urandom_range(1) ? 5 : 0, 1'b0,
                             0);
          ids[frame.id] = 1;
          env.driver[p].put(frame);
        end
      end
      env.cycles(8);
    end
  endtask

  // bytes of the wanted frames that ended at ingress in a window, and of those first presented
  // on the egress port by the end of it plus a latency allowance
  function real window_ratio(int port, int wanted[int], longint from, longint to,
                             output longint offered, output longint delivered);
    longint presented[int];
    offered = 0;
    delivered = 0;
    for (int i = 0; i < seen_ids[port].size(); i++) begin
      presented[seen_ids[port][i]] = seen_cycles[port][i];
    end
    foreach (wanted[id]) begin
      if (!env.scoreboard.sent.exists(id)) continue;
      if (env.scoreboard.sent[id].last_cycle < from || env.scoreboard.sent[id].last_cycle >= to)
        continue;
      offered += env.scoreboard.sent[id].size;
      if (presented.exists(id) && presented[id] < to + Latency)
        delivered += env.scoreboard.sent[id].size;
    end
    return offered == 0 ? 0.0 : real'(delivered) / real'(offered);
  endfunction

  // lossless priority 6 builds a backlog while paused, is released until frames of it are
  // selected, and is paused again for a long window while priorities 5 and 0 run at line rate
  task phase(string name, int out_port, int lossless_port, bit [9:0] feeders, int sizes);
    lub_frame frame;
    int lossless_ids[int];
    int other_ids[int];
    longint from;
    longint to;
    longint offered;
    longint delivered;
    real ratio;
    env.stall_ok = 1'b1;
    env.pause.set_bit(out_port, 6, 1'b1);
    for (int i = 0; i < 40; i++) begin
      frame = make_frame(lossless_port, sizes + 16 * i, 1'b1, 6, 1'b0, 0);
      lossless_ids[frame.id] = 1;
      env.driver[lossless_port].put(frame);
    end
    env.wait_drivers_idle();
    env.cycles(200);

    fork
      feed(feeders, other_ids);
    join_none

    // the same measure while no frame of priority 6 has been selected
    env.cycles(500);
    from = cycle_count;
    env.cycles(2000);
    to = cycle_count;
    env.cycles(Latency);
    ratio = window_ratio(out_port, other_ids, from, to, offered, delivered);
    $display("METRIC pause_no_hol_%s_before_ratio=%0.4f", name, ratio);
    if (offered == 0 || ratio < 0.99) begin
      fail($sformatf("%s: priorities 5 and 0 got %0.4f of %0d offered bytes before any selection",
                     name, ratio, offered));
    end
    env.pause.set_bit(out_port, 6, 1'b0);
    env.cycles(out_port < NumRu ? 300 : 60);
    env.pause.set_bit(out_port, 6, 1'b1);
    $display("%s: priority 6 paused again at %0d with %0d of its %0d frames sent", name,
             cycle_count, count_seen(out_port, lossless_ids), lossless_ids.num());
    if (count_seen(out_port, lossless_ids) == lossless_ids.num())
      fail($sformatf("%s: every priority 6 frame left before the pause", name));

    // the window starts once the frames on the wire have ended
    env.cycles(600);
    from = cycle_count;
    env.cycles(6000);
    to = cycle_count;
    env.cycles(Latency);
    ratio = window_ratio(out_port, other_ids, from, to, offered, delivered);
    $display("METRIC pause_no_hol_%s_ratio=%0.4f", name, ratio);
    $display("%s: %0d of %0d offered bytes of priorities 5 and 0 sent while priority 6 was paused",
             name, delivered, offered);
    if (offered == 0) fail($sformatf("%s: no bytes offered in the window", name));
    else if (ratio < 0.99) begin
      fail($sformatf("%s: priorities 5 and 0 got %0.4f of their offered load while 6 was paused",
                     name, ratio));
    end

    // the pause lifts and priority 6 drains in order
    feeding = 1'b0;
    env.pause.set_bit(out_port, 6, 1'b0);
    env.stall_ok = 1'b0;
    env.drain();
    if (count_seen(out_port, lossless_ids) != lossless_ids.num()) begin
      fail($sformatf("%s: port %0d sent %0d of the %0d priority 6 frames", name, out_port,
                     count_seen(out_port, lossless_ids), lossless_ids.num()));
    end
    void'(order_errors(out_port, lossless_ids));
  endtask

  task body();
    // DU port 8 fed by RU ports 1 to 4, RU port 2 fed by DU port 8 at a quarter of its rate
    env.add_flow(make_flow(0, 1'b0, 0, 1'b1, 6, KIND_UNICAST, 70, 6));
    for (int p = 1; p <= 4; p++) begin
      env.add_flow(make_flow(p, 1'b0, 0, 1'b1, 5, KIND_UNICAST, 69, 5));
      env.add_flow(make_flow(p, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 64, 0));
    end
    env.add_flow(make_flow(9, 1'b0, 0, 1'b1, 6, KIND_UNICAST, 22, 6));
    env.add_flow(make_flow(8, 1'b0, 0, 1'b1, 5, KIND_UNICAST, 21, 5));
    env.add_flow(make_flow(8, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 16, 0));
    env.write(RegLosslessClasses, 32'h40);
    env.write(RegResv, 2048);
    env.write(queue_reg(70, QueueCfg), 32'h61);
    env.write(queue_reg(22, QueueCfg), 32'h61);
    env.apply_plan(env.plan);
    wait_carved();
    start_watch(10'h104);

    phase("du", 8, 0, 10'h01E, 600);
    env.driver[8].rate_percent = 25;
    phase("ru", 2, 9, 10'h100, 400);
    env.driver[8].rate_percent = 100;

    expect_no_lossless_drops();
    env.check_counters(10'h31F, env.queues_of(10'h104));
    env.check_empty(env.queues_of(10'h104));
  endtask
endclass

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
    // polled, because Verilator does not wake a wait whose condition calls a function
    while (!env.driver[0].idle()) env.cycles(1);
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
      fail($sformatf("port 8 sent %0d of the %0d frames of the flow", count_seen(8, ids),
                     ids.num()));
    void'(order_errors(8, ids));
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass
