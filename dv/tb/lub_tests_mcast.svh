class lub_test_mcast extends lub_test_more;
  function new(lub_env env);
    super.new(env);
  endfunction

  // frames of the flow under test, and the paced sender that puts them
  int flow_ids[int];
  int sending;

  // lossy background: both DU ports spread over the chosen RU ports, every RU port up to a DU port
  function void background(bit [7:0] ru_ports = 8'hFF);
    int targets[$];
    for (int p = 0; p < NumRu; p++) if (ru_ports[p]) targets.push_back(p);
    for (int d = NumRu; d < NumPorts; d++) begin
      foreach (targets[i]) begin
        int cls;
        cls = (i + d) % 2;
        env.add_flow(make_flow(d, 1'b1, 'h0800 + 16 * (d - NumRu) + i, 1'b1, 0, KIND_UNICAST,
                               NumPrios * targets[i] + cls, cls));
      end
    end
    for (int p = 0; p < NumRu; p++) begin
      for (int c = 0; c < 2; c++) begin
        env.add_flow(make_flow(p, 1'b0, 0, 1'b1, c, KIND_UNICAST, 64 + 8 * (p % 2) + c, c));
      end
    end
  endfunction

  // lossless classes in strict queues on every RU port, with a reservation for group 1
  task lossless_setup(bit [7:0] classes);
    env.write(RegLosslessClasses, classes);
    env.write(RegResv + 4, 2048);
    for (int p = 0; p < NumRu; p++) begin
      for (int c = 0; c < NumPrios; c++) begin
        if (classes[c]) env.write(queue_reg(NumPrios * p + c, QueueCfg), 32'h61);
      end
    end
  endtask

  // entries outside the plan, so that the background load never picks their frames
  task apply_own(lub_flow flows[$]);
    env.apply_plan(env.plan);
    env.apply_plan(flows);
    wait_carved();
  endtask

  task send_paced(lub_flow flow, int count, int gap, int min_size = 128, int max_size = 640,
                  lub_flow companion = null);
    lub_frame frame;
    sending++;
    for (int i = 0; i < count; i++) begin
      frame = flow_frame(flow, $urandom_range(max_size, min_size));
      flow_ids[frame.id] = 1;
      env.driver[flow.port].put(frame);
      if (companion != null)
        env.driver[companion.port].put(flow_frame(companion, $urandom_range(max_size, min_size)));
      env.cycles(gap);
    end
    sending--;
  endtask

  // frames of the flow that began after a cycle and have started on a port
  function int sent_after(int port, longint from);
    int count;
    count = 0;
    foreach (flow_ids[id]) begin
      if (env.scoreboard.sent.exists(id) && env.scoreboard.sent[id].first_cycle > from &&
          cycle_seen(port, id) >= 0) begin
        count++;
      end
    end
    return count;
  endfunction

  task wait_hold(int key);
    longint start;
    start = cycle_count;
    while (!env.hold_released(key) && cycle_count - start < 40000) env.cycles(64);
  endtask

  // a backlog of the flow behind a paused priority of some ports, then its entry changed while
  // the flow keeps sending; no newer frame may leave a paused port before the pause is released
  task remap_under_load(lub_flow flow, bit [7:0] paused, int prio, kind_e kind, int dest, int cls,
                        bit remove, string change);
    int error;
    longint accepted;
    env.stall_ok = 1'b1;
    for (int p = 0; p < NumRu; p++) if (paused[p]) env.pause.set_bit(p, prio, 1'b1);
    send_paced(flow, 12, 300);
    env.cycles(300);
    fork
      send_paced(flow, 24, 300);
    join_none
    env.cycles(600);
    wait_hold({4'(flow.port), 16'(flow.flow_id)});
    env.stage_flow(flow.port, flow.flow_id, kind, dest, cls, 1, error, remove);
    env.commit(10'(1 << flow.port), error, COMMIT_OK);
    accepted = cycle_count;
    if (error == COMMIT_OK) env.wait_applied(env.epoch);
    wait (sending == 0);
    env.cycles(1500);
    for (int p = 0; p < NumRu; p++) begin
      if (paused[p] && sent_after(p, accepted) > 0) begin
        fail($sformatf(
             "port %0d sent %0d frames of the flow that began after %s while older ones waited behind the pause",
             p,
             sent_after(
                 p, accepted
             ),
             change
             ));
      end
    end
    for (int p = 0; p < NumRu; p++) if (paused[p]) env.pause.set_bit(p, prio, 1'b0);
    env.stall_ok = 1'b0;
  endtask

  // load stopped, every frame accounted for, order on each member port seen from the wire too
  task close_load(bit [7:0] ports);
    loading = 1'b0;
    env.drain(400000);
    for (int p = 0; p < NumRu; p++) if (ports[p]) void'(order_errors(p, flow_ids));
    $display("multicast copies checked for flow order: %0d", env.scoreboard.multicast_flow_checked);
    if (env.scoreboard.multicast_flow_checked == 0) fail("no multicast copy was checked for order");
    expect_no_lossless_drops();
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask

  // background load at the given percentage of line rate on the DU ports
  task start_load(int du_percent = 90);
    env.driver[8].rate_percent = du_percent;
    env.driver[9].rate_percent = du_percent;
    fork
      load(10'h3FF);
    join_none
    env.coverage.sample_event(EVENT_REMAP_UNDER_LOAD);
    env.cycles(2000);
  endtask
endclass

// a unicast flow moved to a multicast group whose class puts it in another queue of its old port
class lub_test_mcast_remap_to_group extends lub_test_mcast;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    lub_flow flow;
    lub_flow own[$];
    flow = make_flow(8, 1'b1, 'h0A10, 1'b1, 3, KIND_UNICAST, 3, 3, 1);
    own.push_back(flow);
    background();
    lossless_setup(8'h28);
    env.write(RegMcGroup + 16'(4 * 7), 8'h07);
    apply_own(own);
    start_watch(10'h0FF);
    start_load();
    send_paced(flow, 8, 300);
    remap_under_load(flow, 8'h01, 3, KIND_MULTICAST, 7, 5, 1'b0, "the move to group 7");
    env.cycles(3000);
    send_paced(flow, 8, 300);
    close_load(8'h07);
  endtask
endclass

// a multicast flow moved to one queue on one of its member ports
class lub_test_mcast_remap_to_unicast extends lub_test_mcast;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    lub_flow flow;
    lub_flow own[$];
    flow = make_flow(8, 1'b1, 'h0A20, 1'b1, 3, KIND_MULTICAST, 7, 3, 1);
    own.push_back(flow);
    background();
    lossless_setup(8'h28);
    env.write(RegMcGroup + 16'(4 * 7), 8'h07);
    apply_own(own);
    start_watch(10'h0FF);
    start_load();
    send_paced(flow, 8, 300);
    remap_under_load(flow, 8'h02, 3, KIND_UNICAST, 13, 5, 1'b0, "the move to queue 13");
    env.cycles(3000);
    send_paced(flow, 8, 300);
    close_load(8'h07);
  endtask
endclass

// a multicast flow moved to a group that shares members, first with a change of class, then
// with the same class
class lub_test_mcast_remap_overlap extends lub_test_mcast;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    lub_flow flow;
    lub_flow own[$];
    flow = make_flow(8, 1'b1, 'h0A30, 1'b1, 3, KIND_MULTICAST, 7, 3, 1);
    own.push_back(flow);
    background();
    lossless_setup(8'h28);
    env.write(RegMcGroup + 16'(4 * 7), 8'h07);
    env.write(RegMcGroup + 16'(4 * 8), 8'h0E);
    env.write(RegMcGroup + 16'(4 * 9), 8'h1C);
    apply_own(own);
    start_watch(10'h0FF);
    start_load();
    send_paced(flow, 8, 300);
    remap_under_load(flow, 8'h06, 3, KIND_MULTICAST, 8, 5, 1'b0, "the move to group 8");
    env.cycles(3000);
    remap_under_load(flow, 8'h0C, 5, KIND_MULTICAST, 9, 5, 1'b0, "the move to group 9");
    env.cycles(3000);
    send_paced(flow, 8, 300);
    close_load(8'h1F);
  endtask
endclass

// a flow entry removed while its PCP fallback sends the flow to a group
class lub_test_mcast_remap_removed_fallback extends lub_test_mcast;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    lub_flow flow;
    lub_flow fallback;
    lub_flow own[$];
    flow = make_flow(8, 1'b1, 'h0A40, 1'b1, 4, KIND_UNICAST, 2, 2, 1);
    fallback = make_flow(8, 1'b0, 0, 1'b1, 4, KIND_MULTICAST, 7, 6, 1);
    own.push_back(fallback);
    own.push_back(flow);
    background();
    lossless_setup(8'h44);
    env.write(RegMcGroup + 16'(4 * 7), 8'h07);
    apply_own(own);
    start_watch(10'h0FF);
    start_load();
    send_paced(flow, 8, 300, 128, 640, fallback);
    remap_under_load(flow, 8'h01, 2, KIND_UNICAST, 2, 2, 1'b1, "the removal of its entry");
    env.cycles(3000);
    send_paced(flow, 8, 300, 128, 640, fallback);
    close_load(8'h07);
  endtask
endclass

// a lossless frame copied to all eight RU ports, each copy within its residence bound
class lub_test_mcast_residence_8 extends lub_test_mcast;
  function new(lub_env env);
    super.new(env);
  endfunction

  // residence of each copy of one frame on an idle port, against the bound with nothing ahead
  function void copy_spread(int id, ref int worst, ref int spread);
    int low;
    int high;
    low  = 1 << 30;
    high = -1;
    for (int p = 0; p < NumRu; p++) begin
      for (int i = 0; i < env.scoreboard.history[p].size(); i++) begin
        lub_egress_record record;
        int residence;
        record = env.scoreboard.history[p][i];
        if (record.id != id) continue;
        residence = record.present_cycle - record.in_cycle;
        if (residence < low) low = residence;
        if (residence > high) high = residence;
      end
    end
    if (high < 0) return;
    if (high > worst) worst = high;
    if (high - low > spread) spread = high - low;
  endfunction

  task body();
    lub_flow flow;
    lub_flow own[$];
    lub_frame frame;
    int sizes[$] = '{64, 65, 127, 128, 129, 256, 777, 1518, 4000, 9215, 9216};
    int checked;
    int worst;
    int spread;
    flow = make_flow(8, 1'b1, 'h0B00, 1'b1, 6, KIND_MULTICAST, 10, 6, 1);
    own.push_back(flow);
    background();
    lossless_setup(8'h40);
    env.write(RegMcGroup + 16'(4 * 10), 8'hFF);
    apply_own(own);

    // every egress idle
    checked = env.scoreboard.bound_checked;
    worst = 0;
    spread = 0;
    for (int round = 0; round < 2; round++) begin
      foreach (sizes[i]) begin
        frame = flow_frame(flow, sizes[i]);
        env.driver[8].put(frame);
        env.drain(20000);
        copy_spread(frame.id, worst, spread);
      end
    end
    $display("METRIC mcast_residence_8_idle_worst=%0d", worst);
    $display("METRIC mcast_residence_8_copy_spread=%0d", spread);
    $display("METRIC mcast_residence_8_idle_margin=%0d", env.scoreboard.bound_worst_margin);
    if (env.scoreboard.bound_checked - checked != 2 * NumRu * sizes.size()) begin
      fail($sformatf(
           "%0d copies were checked against the bound on idle ports, expected %0d",
           env.scoreboard.bound_checked - checked,
           2 * NumRu * sizes.size()
           ));
    end

    // the same frames among lossy traffic on every port
    checked = env.scoreboard.bound_checked;
    start_load(100);
    for (int i = 0; i < 40; i++) begin
      env.driver[8].put(flow_frame(flow, i % 8 == 7 ? 9216 : $urandom_range(1518, 64)));
      env.cycles(700);
    end
    loading = 1'b0;
    env.drain(400000);
    $display("METRIC mcast_residence_8_worst_margin=%0d", env.scoreboard.bound_worst_margin);
    if (env.scoreboard.bound_checked - checked != 40 * NumRu) begin
      fail($sformatf(
           "%0d copies were checked against the bound under load, expected %0d",
           env.scoreboard.bound_checked - checked,
           40 * NumRu
           ));
    end
    expect_no_lossless_drops();
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

// an RU port drained while it holds multicast copies and the other RU ports send at line rate
class lub_test_mcast_drain_loaded extends lub_test_mcast;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    bit [7:0] groups[4] = '{8'h22, 8'hA4, 8'h69, 8'h20};
    lub_flow flows[$];
    lub_flow own[$];
    bit [31:0] value;
    int error;
    int queued;
    longint accepted;
    longint applied;
    longint emptied;
    env.max_cycles = 1000000;
    foreach (groups[g]) begin
      env.write(RegMcGroup + 16'(4 * (11 + g)), groups[g]);
      flows.push_back(make_flow(8 + g % 2, 1'b1, 'h0C00 + g, 1'b1, 2, KIND_MULTICAST, 11 + g, 2));
    end
    flows.push_back(make_flow(8, 1'b1, 'h0C08, 1'b1, 6, KIND_MULTICAST, 13, 6, 1));
    flows.push_back(make_flow(9, 1'b1, 'h0C09, 1'b1, 1, KIND_UNICAST, 41, 1));
    foreach (flows[i]) own.push_back(flows[i]);
    background(8'hDF);
    lossless_setup(8'h40);
    apply_own(own);
    start_watch(10'h0FF);

    // copies pile up behind the paused port while the others send at line rate
    env.stall_ok = 1'b1;
    env.pause.set(5, 8'hFF);
    start_load(100);
    for (int i = 0; i < 160; i++) begin
      lub_flow flow;
      flow = flows[i%flows.size()];
      env.driver[flow.port].put(flow_frame(flow, $urandom_range(1518, 64)));
      env.cycles(60);
    end
    queued = 0;
    for (int q = 40; q < 48; q++) begin
      env.read(queue_reg(q, QueueDepth), value);
      queued += value[14:0];
    end
    $display("cells queued on port 5 before the drain: %0d", queued);
    if (queued == 0) fail("nothing was queued on port 5 before the drain");

    // drain under load, timed from the end of the commit call to the applied epoch
    env.write(RegPortEnable, 10'h3DF);
    env.commit(10'h020, error, COMMIT_OK);
    accepted = cycle_count;
    applied  = -1;
    emptied  = -1;
    while (cycle_count - accepted < 400000 && (applied < 0 || emptied < 0)) begin
      if (applied < 0) begin
        env.read(RegAppliedEpoch, value);
        if (epoch_at_or_past(value[15:0], 16'(env.epoch))) applied = cycle_count;
      end
      if (emptied < 0) begin
        int depth;
        depth = 0;
        for (int q = 40; q < 48; q++) begin
          env.read(queue_reg(q, QueueDepth), value);
          depth += value[14:0];
        end
        if (depth == 0) emptied = cycle_count;
      end
    end
    if (applied < 0) fail("the drain of port 5 was not applied within 400,000 cycles");
    if (emptied < 0) fail("the queues of port 5 did not empty within 400,000 cycles");
    env.wait_applied(env.epoch);
    env.coverage.sample_event(EVENT_DRAIN);
    for (int q = 40; q < 48; q++) env.scoreboard.flush_queue(q);
    env.read_cross_times();
    $display("METRIC mcast_drain_cross_time=%0d", env.last_cross_time[5]);
    $display("METRIC mcast_drain_depth_zero_cycles=%0d", emptied - accepted);
    $display("METRIC mcast_drain_return_cycles=%0d", applied - accepted);
    if (env.last_cross_time[5] > 1300)
      fail($sformatf("port 5 crossed after %0d cycles", env.last_cross_time[5]));

    // no multicast frame is charged to the drained port, so its queues read zero after the wait
    for (int q = 40; q < 48; q++) begin
      if (env.model.queue_cells[q] != 0)
        fail($sformatf("the model still charges %0d cells to queue %0d", env.model.queue_cells[q], q));
      env.expect_reg(queue_reg(q, QueueDepth), 0, 32'h7FFF, $sformatf("QUEUE_DEPTH[%0d]", q));
    end
    env.expect_reg(port_reg(5, PortXoff), 0, 32'hFF, "PORT_XOFF");

    // more copies while the port is disabled, then the load stops
    for (int i = 0; i < 30; i++) begin
      lub_flow flow;
      flow = flows[i%flows.size()];
      env.driver[flow.port].put(flow_frame(flow, $urandom_range(1518, 64)));
      env.cycles(80);
    end
    loading = 1'b0;
    env.pause.set(5, 8'h00);
    env.wait_drivers_idle();
    env.cycles(2000);
    for (int q = 40; q < 48; q++) env.scoreboard.flush_queue(q);
    env.stall_ok = 1'b0;
    env.drain(400000);
    env.check_empty();

    // enabled again, the port carries its copies
    env.write(RegPortEnable, 10'h3FF);
    env.commit_and_wait(10'h020);
    for (int i = 0; i < 12; i++) begin
      lub_flow flow;
      flow = flows[i%flows.size()];
      env.driver[flow.port].put(flow_frame(flow, $urandom_range(1518, 64)));
    end
    env.drain();
    if (seen_ids[5].size() == 0) fail("port 5 sent nothing after it was enabled again");
    expect_no_lossless_drops();
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

function automatic lub_test make_mcast_test(string name, lub_env env);
  lub_test_mcast_remap_to_group remap_to_group;
  lub_test_mcast_remap_to_unicast remap_to_unicast;
  lub_test_mcast_remap_overlap remap_overlap;
  lub_test_mcast_remap_removed_fallback remap_removed_fallback;
  lub_test_mcast_residence_8 residence_8;
  lub_test_mcast_drain_loaded drain_loaded;
  case (name)
    "mcast_remap_to_group": begin
      remap_to_group = new(env);
      return remap_to_group;
    end
    "mcast_remap_to_unicast": begin
      remap_to_unicast = new(env);
      return remap_to_unicast;
    end
    "mcast_remap_overlap": begin
      remap_overlap = new(env);
      return remap_overlap;
    end
    "mcast_remap_removed_fallback": begin
      remap_removed_fallback = new(env);
      return remap_removed_fallback;
    end
    "mcast_residence_8": begin
      residence_8 = new(env);
      return residence_8;
    end
    "mcast_drain_loaded": begin
      drain_loaded = new(env);
      return drain_loaded;
    end
    default: return null;
  endcase
endfunction
