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
  // the flow keeps sending, and no newer frame may leave a paused port before the release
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

  // copy registers of an RU port against the model, at a moment when no copy is on its way
  task expect_copies(int port, string when);
    int held;
    int headroom;
    held = env.model.copies_held(port);
    headroom = env.model.copies_used[port][COPY_HEADROOM];
    env.expect_reg(copy_reg(port, CopyUsed), {5'd0, 11'(headroom), 5'd0, 11'(held)}, 32'h07FF_07FF,
                   $sformatf("%s COPY_USED[%0d]", when, port));
    env.expect_reg(copy_reg(port, CopyLossyUsed), env.model.copies_used[port][COPY_LOSSY], 32'h7FF,
                   $sformatf("%s COPY_LOSSY_USED[%0d]", when, port));
  endtask

  // COPY_DROPS within the copies the model refuses for certain and those it may refuse
  task check_copy_drops(int port, string when);
    bit [31:0] value;
    env.read(copy_reg(port, CopyDrops), value);
    if (value < env.model.copy_drops[port] ||
        value > env.model.copy_drops[port] + env.model.copy_drops_maybe[port]) begin
      fail($sformatf("%s COPY_DROPS[%0d] reads %0d, expected %0d to %0d", when, port, value,
                     env.model.copy_drops[port],
                     env.model.copy_drops[port] + env.model.copy_drops_maybe[port]));
    end
  endtask

  // no beat on a port for a while, so that no copy the model may not expect is still coming
  task wait_port_quiet(int port, int quiet = 2000);
    longint beats;
    do begin
      beats = env.monitor[port].beats_seen;
      env.cycles(quiet);
    end while (env.monitor[port].beats_seen != beats);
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
  task start_load(int du_percent = 90, bit [9:0] ports = 10'h3FF);
    env.driver[8].rate_percent = du_percent;
    env.driver[9].rate_percent = du_percent;
    fork
      load(ports);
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

// lossless copies held on a paused member port raise XOFF of their DU port-priority through the
// copy headroom, and none is refused
class lub_test_mcast_lossless_paused_member extends lub_test_mcast;
  longint rise_cycle;
  longint fall_cycle;

  function new(lub_env env);
    super.new(env);
  endfunction

  task watch_xoff(int port, int prio);
    bit last;
    last = 1'b0;
    forever begin
      @(posedge env.ctrl_vif.clk);
      if (env.port_vif[port].xoff[prio] && !last) begin
        if (rise_cycle == 0) rise_cycle = cycle_count;
        env.coverage.sample_event(EVENT_XOFF_SET);
      end
      if (!env.port_vif[port].xoff[prio] && last) begin
        fall_cycle = cycle_count;
        env.coverage.sample_event(EVENT_XOFF_CLEAR);
      end
      last = env.port_vif[port].xoff[prio];
    end
  endtask

  task body();
    lub_flow flow;
    lub_flow lossy;
    lub_flow own[$];
    int index;
    bit [31:0] value;
    int left;
    index = 8 * NumPrios + 6;
    flow  = make_flow(8, 1'b1, 'h0D00, 1'b1, 6, KIND_MULTICAST, 20, 6, 1);
    lossy = make_flow(8, 1'b1, 'h0D01, 1'b1, 2, KIND_MULTICAST, 20, 2);
    own.push_back(flow);
    own.push_back(lossy);
    background();
    lossless_setup(8'h40);
    env.write(RegMcGroup + 16'(4 * 20), 8'h07);

    // the cell state stays clear, so XOFF can come only from the copy headroom of port 1
    env.write(pp_reg(index, PpThresh), {16'd16, 16'd4000});
    env.write(copy_reg(1, CopyResv), 32);
    env.write(copy_reg(1, CopyHeadroom), 64);
    env.write(copy_reg(1, CopyLossy), 512);
    env.read_check(copy_reg(1, CopyResv));
    env.read_check(copy_reg(1, CopyHeadroom));
    env.read_check(copy_reg(1, CopyLossy));
    apply_own(own);
    start_watch(10'h0FF);
    rise_cycle = 0;
    fall_cycle = 0;
    fork
      watch_xoff(8, 6);
    join_none

    // lossless copies pile up on paused port 1 while the partner honours XOFF
    env.driver[8].honor_xoff = 1'b1;
    env.stall_ok = 1'b1;
    start_load(90, 10'h2FF);
    env.pause.set_bit(1, 6, 1'b1);
    for (int i = 0; i < 150; i++) begin
      lub_frame frame;
      frame = flow_frame(i % 5 == 4 ? lossy : flow, $urandom_range(256, 64));
      if (i % 5 != 4) flow_ids[frame.id] = 1;
      env.driver[8].put(frame);
    end
    env.cycles(6000);
    left = env.driver[8].frames.size();
    $display("lossless copies held on port 1: %0d, %0d of them in copy headroom, %0d frames waiting at the partner",
             env.model.copies_held(1), env.model.copies_used[1][COPY_HEADROOM], left);
    if (rise_cycle == 0) fail("XOFF of DU port 8 class 6 never rose");
    if (left == 0) fail("the partner sent every frame, so the copy headroom never stopped it");
    if (env.model.pp_copies_headroom[index] == 0) fail("the model never charged a copy to copy headroom");
    env.expect_reg(port_reg(8, PortXoff), 8'h40, 32'h40, "PORT_XOFF of port 8");
    expect_copies(1, "while paused");
    env.expect_reg(pp_reg(index, PpCopies),
                   {2'd0, 14'(env.model.pp_copies_headroom[index]), 2'd0, 14'(env.model.pp_copies[index])},
                   32'h3FFF_3FFF, "PP_COPIES while paused");
    for (int p = 0; p < NumRu; p++) env.expect_reg(copy_reg(p, CopyDrops), 0, '1, "COPY_DROPS");
    env.read(RegIrqStatus, value);
    if (value[0]) fail("IRQ_STATUS.LOSSLESS_DROP is set while the port is paused");

    // released, the copies leave and XOFF falls
    env.pause.set_bit(1, 6, 1'b0);
    env.stall_ok = 1'b0;
    loading = 1'b0;
    env.drain(400000);
    env.model.settle_copies();
    if (fall_cycle <= rise_cycle) fail("XOFF never fell after the pause was released");
    if (env.port_vif[8].xoff != 0) fail("XOFF of port 8 still set after the drain");
    for (int p = 0; p < NumRu; p++) begin
      env.expect_reg(copy_reg(p, CopyUsed), 0, '1, "COPY_USED after the drain");
      env.expect_reg(copy_reg(p, CopyDrops), 0, '1, "COPY_DROPS after the drain");
    end
    env.expect_reg(pp_reg(index, PpCopies), 0, '1, "PP_COPIES after the drain");
    env.read(RegIrqStatus, value);
    if (value[0]) fail("IRQ_STATUS.LOSSLESS_DROP is set");
    for (int p = 0; p < 3; p++) begin
      if (count_seen(p, flow_ids) != flow_ids.num())
        fail($sformatf("port %0d sent %0d of %0d lossless frames", p, count_seen(p, flow_ids),
                       flow_ids.num()));
    end
    expect_no_lossless_drops();
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

// a lossy member whose queue is full of copies refuses further copies, while the other members
// receive every frame and the cells are kept until the last copy is read
class lub_test_mcast_lossy_slow_member extends lub_test_mcast;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    lub_flow flow;
    lub_flow own[$];
    lub_frame frame;
    int first_ids[int];
    int sizes[$];
    int cells;
    int seen;
    bit [31:0] value;
    flow = make_flow(8, 1'b1, 'h0D10, 1'b1, 2, KIND_MULTICAST, 21, 2);
    own.push_back(flow);
    env.write(RegMcGroup + 16'(4 * 21), 8'h0F);
    env.write(copy_reg(3, CopyLossy), 16);
    apply_own(own);
    start_watch(10'h0FF);

    // paused port 3 takes 16 copies and refuses the rest
    env.stall_ok = 1'b1;
    env.pause.set_bit(3, 2, 1'b1);
    for (int i = 0; i < 60; i++) begin
      frame = flow_frame(flow, $urandom_range(512, 64));
      flow_ids[frame.id] = 1;
      if (i < 16) begin
        first_ids[frame.id] = 1;
        sizes.push_back(frame.size);
      end
      env.driver[8].put(frame);
    end
    env.wait_drivers_idle();
    env.cycles(4000);
    for (int p = 0; p < 3; p++) begin
      if (count_seen(p, flow_ids) != flow_ids.num())
        fail($sformatf("port %0d sent %0d of %0d frames while port 3 was paused", p,
                       count_seen(p, flow_ids), flow_ids.num()));
    end
    cells = 0;
    foreach (sizes[i]) cells += cells_of(sizes[i]);
    env.expect_reg(copy_reg(3, CopyLossyUsed), 16, 32'h7FF, "COPY_LOSSY_USED[3] while paused");
    env.expect_reg(copy_reg(3, CopyUsed), 16, 32'h07FF_07FF, "COPY_USED[3] while paused");
    env.expect_reg(copy_reg(3, CopyDrops), 44, '1, "COPY_DROPS[3] while paused");
    check_copy_drops(3, "while paused");
    for (int p = 0; p < 3; p++) env.expect_reg(copy_reg(p, CopyDrops), 0, '1, "COPY_DROPS");
    env.expect_reg(RegMcCells, cells, 32'h7FFF, "MC_CELLS while port 3 holds 16 copies");
    env.expect_reg(RegFreeCells, NumCells - cells, 32'h7FFF, "FREE_CELLS while port 3 holds 16 copies");
    env.expect_reg(queue_reg(NumPrios * 0 + 2, QueueDepth), 0, 32'h7FFF, "QUEUE_DEPTH[2]");
    env.pause.set_bit(3, 2, 1'b0);
    env.stall_ok = 1'b0;
    env.drain();
    wait_port_quiet(3);
    env.model.settle_copies();
    if (count_seen(3, flow_ids) != 16 || count_seen(3, first_ids) != 16)
      fail($sformatf("port 3 sent %0d copies, %0d of them of the first 16 frames",
                     count_seen(3, flow_ids), count_seen(3, first_ids)));
    env.expect_reg(RegMcCells, 0, 32'h7FFF, "MC_CELLS after the last read");
    env.check_empty();

    // slow port 3 counts what it does not take as refused
    env.write(copy_reg(3, CopyDrops), 0);
    flow_ids.delete();
    env.monitor[3].set_ready(3);
    env.coverage.sample_event(EVENT_BACKPRESSURE);
    for (int i = 0; i < 80; i++) begin
      frame = flow_frame(flow, $urandom_range(512, 64));
      flow_ids[frame.id] = 1;
      env.driver[8].put(frame);
    end
    env.wait_drivers_idle();
    env.cycles(6000);
    for (int p = 0; p < 3; p++) begin
      if (count_seen(p, flow_ids) != flow_ids.num())
        fail($sformatf("port %0d sent %0d of %0d frames beside the slow port 3", p,
                       count_seen(p, flow_ids), flow_ids.num()));
    end
    env.monitor[3].set_ready(100);
    env.drain();
    wait_port_quiet(3);
    env.model.settle_copies();
    seen = count_seen(3, flow_ids);
    $display("METRIC mcast_slow_member_copies=%0d", seen);
    if (seen >= flow_ids.num()) fail("the slow port refused no copy");
    env.expect_reg(copy_reg(3, CopyDrops), flow_ids.num() - seen, '1, "COPY_DROPS[3] of the slow port");
    check_copy_drops(3, "after the slow port");
    env.read(RegIrqStatus, value);
    if (value[0]) fail("IRQ_STATUS.LOSSLESS_DROP is set by lossy copies");
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

// paused members let multicast frames fill the buffer until admission drops them
class lub_test_mcast_buffer_exhaust extends lub_test_mcast;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    lub_flow own[$];
    bit [31:0] free;
    bit [31:0] charged;
    env.max_cycles = 1000000;

    // four groups of two ports, each charged to the queue of its lower port with the largest alpha
    for (int g = 0; g < 4; g++) begin
      env.write(RegMcGroup + 16'(4 * (22 + g)), 8'(3 << (2 * g)));
      env.write(queue_reg(NumPrios * 2 * g + 3, QueueCfg), 32'h90);
      own.push_back(make_flow(8 + g / 2, 1'b1, 'h0D20 + g, 1'b1, 3, KIND_MULTICAST, 22 + g, 3));
    end
    apply_own(own);

    // every member paused, both DU ports at line rate
    env.stall_ok = 1'b1;
    for (int p = 0; p < NumRu; p++) env.pause.set_bit(p, 3, 1'b1);
    for (int i = 0; i < 80; i++) begin
      foreach (own[f]) begin
        env.driver[own[f].port].put(flow_frame(own[f], i % 4 == 3 ? $urandom_range(9216, 1518) : 9216));
      end
    end
    env.wait_drivers_idle();
    env.cycles(1000);
    env.read(RegFreeCells, free);
    env.read(RegChargedCells, charged);
    $display("METRIC mcast_exhaust_free_cells=%0d", free[14:0]);
    if (free[14:0] >= 1024) fail($sformatf("the buffer kept %0d free cells", free[14:0]));
    env.expect_reg(RegMcCells, charged, 32'h7FFF, "MC_CELLS of a buffer full of multicast frames");
    for (int g = 0; g < 4; g++) begin
      env.expect_reg(queue_reg(NumPrios * 2 * g + 3, QueueDepth), 0, 32'h7FFF,
                     $sformatf("QUEUE_DEPTH[%0d]", NumPrios * 2 * g + 3));
    end
    for (int p = 0; p < NumRu; p++) check_copy_drops(p, "with the buffer full");

    // released, every admitted copy leaves
    for (int p = 0; p < NumRu; p++) env.pause.set_bit(p, 3, 1'b0);
    env.stall_ok = 1'b0;
    env.drain(400000);
    env.scoreboard.settle_dropped();
    env.model.settle_copies();
    begin
      port_counts_t ports[NumPorts];
      queue_counts_t queues[NumQueues];
      env.scoreboard.final_check(ports, queues, 1'b1);
    end
    $display("METRIC mcast_exhaust_admission_drops=%0d", env.scoreboard.admission_drops);
    if (env.scoreboard.admission_drops == 0) fail("no multicast frame was dropped by admission");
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
  lub_test_mcast_lossless_paused_member lossless_paused_member;
  lub_test_mcast_lossy_slow_member lossy_slow_member;
  lub_test_mcast_buffer_exhaust buffer_exhaust;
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
    "mcast_lossless_paused_member": begin
      lossless_paused_member = new(env);
      return lossless_paused_member;
    end
    "mcast_lossy_slow_member": begin
      lossy_slow_member = new(env);
      return lossy_slow_member;
    end
    "mcast_buffer_exhaust": begin
      buffer_exhaust = new(env);
      return buffer_exhaust;
    end
    default: return null;
  endcase
endfunction
