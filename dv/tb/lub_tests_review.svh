// frame numbers in the order their first beats leave each port
class lub_test_review extends lub_test;
  int seen_ids[NumPorts][$];
  longint seen_cycles[NumPorts][$];

  function new(lub_env env);
    super.new(env);
  endfunction

  task watch_port(int port);
    int beat;
    int bytes_per_beat;
    bit [31:0] id;
    beat = 0;
    bytes_per_beat = port < NumRu ? 8 : 64;
    forever begin
      @(posedge env.ctrl_vif.clk);
      if (!env.ctrl_vif.rst_n) begin
        beat = 0;
        continue;
      end
      if (env.port_vif[port].m_tvalid && env.port_vif[port].m_tready) begin
        for (int i = 0; i < bytes_per_beat; i++) begin
          int position;
          position = beat * bytes_per_beat + i;
          if (position >= 8 && position < 12)
            id[8*(11-position)+:8] = env.port_vif[port].m_tdata[8*i+:8];
        end
        if (beat * bytes_per_beat + bytes_per_beat >= 12 && beat * bytes_per_beat < 12) begin
          seen_ids[port].push_back(id);
          seen_cycles[port].push_back(cycle_count);
        end
        beat = env.port_vif[port].m_tlast ? 0 : beat + 1;
      end
    end
  endtask

  task start_watch(bit [9:0] ports);
    for (int p = 0; p < NumPorts; p++) begin
      automatic int port = p;
      if (ports[p]) begin
        fork
          watch_port(port);
        join_none
      end
    end
  endtask

  // the ids among wanted must leave the port in increasing order
  function int order_errors(int port, int wanted[int]);
    int last;
    int errors;
    last   = -1;
    errors = 0;
    for (int i = 0; i < seen_ids[port].size(); i++) begin
      if (!wanted.exists(seen_ids[port][i])) continue;
      if (seen_ids[port][i] < last) begin
        errors++;
        if (errors <= 4) begin
          fail($sformatf(
               "port %0d sent frame %0d after the later frame %0d", port, seen_ids[port][i], last));
        end
      end else begin
        last = seen_ids[port][i];
      end
    end
    return errors;
  endfunction

  function int count_seen(int port, int wanted[int]);
    int count;
    count = 0;
    for (int i = 0; i < seen_ids[port].size(); i++) if (wanted.exists(seen_ids[port][i])) count++;
    return count;
  endfunction

  function longint cycle_seen(int port, int id);
    for (int i = 0; i < seen_ids[port].size(); i++)
    if (seen_ids[port][i] == id) return seen_cycles[port][i];
    return -1;
  endfunction
endclass

class lub_test_review_pcp_remap extends lub_test_review;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    lub_flow pcp_flow;
    lub_flow fallback_flow;
    lub_frame frame;
    int pcp_ids[int];
    int flow_ids[int];
    int error;
    pcp_flow = make_flow(0, 1'b0, 0, 1'b1, 6, KIND_UNICAST, 69, 6);
    fallback_flow = make_flow(0, 1'b1, 'h0555, 1'b1, 6, KIND_UNICAST, 70, 6);
    env.add_flow(pcp_flow);
    env.write(RegLosslessClasses, 32'h40);
    env.write(RegResv, 2048);
    for (int q = 68; q <= 70; q++) env.write(queue_reg(q, QueueCfg), 32'h61);
    env.apply_plan(env.plan);
    env.poll_reg(RegResvPending, 0, 32'hFFFF, "RESV_PENDING");
    start_watch(10'h100);

    // a backlog in queue 69, then its PCP entry moved to queue 70 under traffic
    env.stall_ok = 1'b1;
    env.pause.set_bit(8, 5, 1'b1);
    for (int i = 0; i < 30; i++) begin
      frame = flow_frame(pcp_flow, 128 + 37 * i);
      pcp_ids[frame.id] = 1;
      env.driver[0].put(frame);
    end
    env.cycles(600);
    env.stage_pcp(0, 6, KIND_UNICAST, 70, 6, 0, error);
    env.commit(10'h001, error, COMMIT_OK);
    for (int i = 0; i < 20; i++) begin
      frame = flow_frame(pcp_flow, 200 + 41 * i);
      pcp_ids[frame.id] = 1;
      env.driver[0].put(frame);
    end
    env.wait_applied(env.epoch);
    env.cycles(2000);
    env.pause.set_bit(8, 5, 1'b0);
    env.stall_ok = 1'b0;
    env.drain();
    if (count_seen(8, pcp_ids) != pcp_ids.num())
      fail($sformatf(
           "port 8 sent %0d of the %0d PCP 6 frames", count_seen(8, pcp_ids), pcp_ids.num()));
    void'(order_errors(8, pcp_ids));

    // a flow on the PCP fallback gets its first flow entry, to another queue
    env.stall_ok = 1'b1;
    env.pause.set_bit(8, 6, 1'b1);
    for (int i = 0; i < 30; i++) begin
      frame = flow_frame(fallback_flow, 150 + 29 * i);
      flow_ids[frame.id] = 1;
      env.driver[0].put(frame);
    end
    env.cycles(600);
    env.stage_flow(0, 'h0555, KIND_UNICAST, 68, 6, 0, error);
    env.commit(10'h001, error, COMMIT_OK);
    for (int i = 0; i < 20; i++) begin
      frame = flow_frame(fallback_flow, 180 + 31 * i);
      flow_ids[frame.id] = 1;
      env.driver[0].put(frame);
    end
    env.wait_applied(env.epoch);
    env.cycles(2000);
    env.pause.set_bit(8, 6, 1'b0);
    env.stall_ok = 1'b0;
    env.drain();
    if (count_seen(8, flow_ids) != flow_ids.num())
      fail($sformatf(
           "port 8 sent %0d of the %0d frames of flow 0555", count_seen(8, flow_ids), flow_ids.num()
           ));
    void'(order_errors(8, flow_ids));
    expect_no_lossless_drops();
    env.check_counters(10'h101, env.queues_of(10'h100));
    env.check_empty(env.queues_of(10'h100));
  endtask
endclass

class lub_test_review_pause_after_select extends lub_test_review;
  lub_flow lossy;
  lub_flow lossless;

  function new(lub_env env);
    super.new(env);
  endfunction

  // bytes of the frame on the wire of RU port 0 not yet taken by the MAC
  function int wire_bytes_left(int size);
    return env.monitor[0].express.presented ? size - env.monitor[0].express.data.size() : 0;
  endfunction

  // a 9,216-byte lossy frame on the wire of RU port 0, a lossless frame enqueued behind it
  task select_behind_wire(output lub_frame big, output lub_frame strict);
    big = flow_frame(lossy, 9216);
    strict = flow_frame(lossless, 512);
    env.driver[8].put(big);
    while (!(env.monitor[0].express.presented && env.monitor[0].express.data.size() >= 64))
      @(posedge env.ctrl_vif.clk);
    env.driver[8].put(strict);
    wait (env.scoreboard.sent.exists(strict.id));

    // the budget from the last beat in to the scheduler's selection is 28 cycles
    while (cycle_count < strict.last_cycle + 40) @(posedge env.ctrl_vif.clk);
  endtask

  // the lossless frame has left its queue for sending, as far as the registers tell
  task report_selection(string when);
    bit [31:0] frames;
    longint unsigned taken;
    env.read(queue_reg(6, QueueFrames), frames);
    env.apb.read_counter(queue_reg(6, QueueDeqFrames), taken);
    $display("%s: QUEUE_FRAMES[6] %0d, DEQ_FRAMES[6] %0d", when, frames[15:0], taken);
  endtask

  task body();
    lub_frame big;
    lub_frame strict;
    int error;
    int left;
    longint released;
    longint started;
    lossy = make_flow(8, 1'b0, 0, 1'b1, 1, KIND_UNICAST, 1, 1);
    lossless = make_flow(8, 1'b0, 0, 1'b1, 6, KIND_UNICAST, 6, 6);
    env.add_flow(lossy);
    env.add_flow(lossless);
    env.write(RegLosslessClasses, 32'h40);
    env.write(RegResv, 1024);
    env.write(queue_reg(6, QueueCfg), 32'h61);
    env.apply_plan(env.plan);
    env.poll_reg(RegPartPending, 0, 32'h1, "PART_PENDING before traffic", 1000);
    start_watch(10'h001);

    // paused after selection and long before its start: it waits, then starts once the pause clears
    env.stall_ok = 1'b1;
    select_behind_wire(big, strict);
    env.pause.set_bit(0, 6, 1'b1);
    left = wire_bytes_left(9216);
    $display("priority 6 paused %0d cycles after the lossless frame's last beat, %0d bytes of the lossy frame left",
             cycle_count - strict.last_cycle, left);
    if (left < 4096) fail($sformatf("only %0d bytes of the lossy frame were left at the pause", left));
    if (cycle_seen(0, strict.id) >= 0) fail("the lossless frame started before the pause");
    report_selection("at the pause");
    env.cycles(3000);
    if (cycle_seen(0, big.id) < 0) fail("the lossy frame did not end during the pause");
    if (cycle_seen(0, strict.id) >= 0) begin
      fail($sformatf(
           "the selected lossless frame started at %0d while priority 6 was paused",
           cycle_seen(
               0, strict.id
           )
           ));
    end
    report_selection("after 3,000 paused cycles");
    released = cycle_count;
    env.pause.set_bit(0, 6, 1'b0);
    env.stall_ok = 1'b0;
    env.drain();
    started = cycle_seen(0, strict.id);
    if (started < 0) fail("the selected lossless frame never started after the pause cleared");
    else if (started < released)
      fail("the selected lossless frame started before the pause cleared");

    // port disabled by a commit accepted long before the start: the frame is returned unsent
    env.write(RegPortEnable, 10'h3FE);
    env.stall_ok = 1'b1;
    select_behind_wire(big, strict);
    env.commit(10'h001, error, COMMIT_OK);
    left = wire_bytes_left(9216);
    $display("commit accepted by %0d cycles after the lossless frame's last beat, %0d bytes of the lossy frame left",
             cycle_count - strict.last_cycle, left);
    if (left < 1024)
      fail($sformatf("only %0d bytes of the lossy frame were left at the commit", left));
    if (cycle_seen(0, strict.id) >= 0) fail("the lossless frame started before the commit");
    env.wait_applied(env.epoch);
    for (int q = 0; q < NumPrios; q++) env.scoreboard.flush_queue(q);
    env.cycles(500);
    if (cycle_seen(0, big.id) < 0) fail("the lossy frame on the wire was not finished");
    if (cycle_seen(0, strict.id) >= 0) fail("the selected frame started on the disabled port");
    for (int q = 0; q < NumPrios; q++)
      env.expect_reg(queue_reg(q, QueueDepth), 0, 32'h7FFF, $sformatf("QUEUE_DEPTH[%0d]", q));
    env.expect_reg(RegFreeCells, NumCells, 32'h7FFF, "FREE_CELLS");
    env.stall_ok = 1'b0;
    env.drain();
    env.check_empty();

    // enabled again: new frames leave, the returned frame never does
    env.write(RegPortEnable, 10'h3FF);
    env.commit_and_wait(10'h001);
    for (int i = 0; i < 4; i++) begin
      env.driver[8].put(flow_frame(lossy, 300 + 100 * i));
      env.driver[8].put(flow_frame(lossless, 200 + 50 * i));
    end
    env.drain();
    env.cycles(1000);
    if (cycle_seen(0, strict.id) >= 0) fail("the returned frame was sent after the port was enabled");
    if (seen_ids[0].size() != 11)
      fail($sformatf("port 0 sent %0d frames, expected 11", seen_ids[0].size()));
    env.check_counters(10'h101, env.queues_of(10'h001));
    env.check_empty();
  endtask
endclass

class lub_test_review_mcast_drain extends lub_test_review;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    lub_flow both;
    lub_flow single;
    lub_frame frame;
    int both_ids[int];
    int error;
    bit applied;
    longint released;
    both   = make_flow(8, 1'b1, 'h0905, 1'b1, 1, KIND_MULTICAST, 5, 1);
    single = make_flow(8, 1'b1, 'h0906, 1'b1, 1, KIND_MULTICAST, 6, 1);
    env.add_flow(both);
    env.add_flow(single);
    env.write(RegMcGroup + 16'(4 * 5), 8'h03);
    env.write(RegMcGroup + 16'(4 * 6), 8'h01);
    env.apply_plan(env.plan);
    start_watch(10'h003);

    // copies wait behind paused ports 0 and 1
    env.stall_ok = 1'b1;
    env.pause.set(0, 8'hFF);
    env.pause.set(1, 8'hFF);
    for (int i = 0; i < 16; i++) begin
      frame = flow_frame(both, 64 + 113 * i);
      both_ids[frame.id] = 1;
      env.driver[8].put(frame);
      env.driver[8].put(flow_frame(single, 96 + 87 * i));
    end
    env.wait_drivers_idle();
    env.cycles(500);

    // drain port 0 while port 1 still holds its copies
    env.write(RegPortEnable, 10'h3FE);
    env.commit(10'h001, error, COMMIT_OK);
    applied  = 1'b0;
    released = 0;
    fork
      begin
        env.wait_applied(env.epoch);
        applied = 1'b1;
      end
      begin
        env.cycles(4000);
        released = cycle_count;
        env.pause.set(1, 8'h00);
      end
    join
    if (released > 0 && !applied) $display("the drain of port 0 applied after port 1 resumed");
    for (int q = 0; q < NumPrios; q++) env.scoreboard.flush_queue(q);
    env.pause.set(0, 8'h00);
    env.stall_ok = 1'b0;
    env.drain();
    if (count_seen(1, both_ids) != both_ids.num()) begin
      fail($sformatf(
           "port 1 sent %0d of its %0d multicast copies", count_seen(1, both_ids), both_ids.num()));
    end
    void'(order_errors(1, both_ids));
    env.check_counters(10'h102, env.queues_of(10'h002));
    env.check_empty();
  endtask
endclass

class lub_test_review_reset_cut_frame extends lub_test_review;
  function new(lub_env env);
    super.new(env);
  endfunction

  // the rest of a cut frame, driven on the port as the MAC would send it
  task send_tail(lub_frame tail);
    foreach (tail.keeps[b]) begin
      env.port_vif[0].s_tvalid <= 1'b1;
      env.port_vif[0].s_tdata  <= env.driver[0].beat_data(tail, b);
      env.port_vif[0].s_tkeep  <= tail.keeps[b];
      env.port_vif[0].s_tlast  <= b == tail.keeps.size() - 1;
      env.port_vif[0].s_tuser  <= 1'b0;
      do @(posedge env.ctrl_vif.clk); while (!env.port_vif[0].s_tready);
      if (b == 0) begin
        tail.first_cycle = cycle_count;
        env.scoreboard.frame_started(tail);
      end
    end
    tail.last_cycle = cycle_count;
    env.port_vif[0].s_tvalid <= 1'b0;
    env.port_vif[0].s_tlast  <= 1'b0;
    env.scoreboard.frame_ended(tail);
  endtask

  task body();
    lub_flow flow;
    lub_frame big;
    lub_frame tail;
    longint beats_before;
    int accepted;
    flow = make_flow(0, 1'b0, 0, 1'b1, 2, KIND_UNICAST, 66, 2);
    env.add_flow(flow);
    env.apply_plan(env.plan);
    start_watch(10'h100);

    // a core reset in the middle of a 9,216-byte frame on RU port 0
    beats_before = env.driver[0].beats_sent;
    big = flow_frame(flow, 9216);
    env.driver[0].put(big);
    while (env.driver[0].beats_sent - beats_before < 500) @(posedge env.ctrl_vif.clk);
    env.ctrl_vif.rst_n <= 1'b0;
    @(posedge env.ctrl_vif.clk);
    env.scoreboard.core_reset();
    env.cycles(2);
    accepted = env.driver[0].beats_sent - beats_before;
    // the driver's own short frame waits until the tail is sent
    env.driver[0].next_start = 64'h7FFF_FFFF_FFFF;
    env.cycles(20);
    env.ctrl_vif.rst_n <= 1'b1;
    env.after_core_reset();
    env.apply_plan(env.plan);

    // the remaining beats with tlast, then the usual traffic
    tail = new();
    tail.port = 0;
    tail.bytes_per_beat = 8;
    tail.id = next_frame_id();
    tail.tuser = 1'b0;
    for (int i = accepted * 8; i < big.data.size(); i++) tail.data.push_back(big.data[i]);
    for (int b = accepted; b < big.keeps.size(); b++) begin
      tail.keeps.push_back(big.keeps[b]);
      tail.idle_after.push_back(0);
    end
    tail.size = tail.data.size();
    $display("core reset after %0d of %0d beats, tail of %0d bytes", accepted, big.keeps.size(),
             tail.size);
    send_tail(tail);
    env.driver[0].next_start = 0;
    for (int i = 0; i < 12; i++) env.driver[0].put(flow_frame(flow, 64 + 211 * i));
    env.drain();
    if (cycle_seen(8, big.id) >= 0) fail("port 8 sent the frame cut by the core reset");
    if (seen_ids[8].size() != 12)
      fail($sformatf("port 8 sent %0d frames after the reset, expected 12", seen_ids[8].size()));
    // the short frame after the tail is a runt
    env.expect_reg(port_reg(0, PortRxErrors), 2, '1, "RX_ERRORS (tail and short frame)");
    env.check_counters(10'h101, env.queues_of(10'h100));
    env.check_empty();
  endtask
endclass

class lub_test_review_partition_change extends lub_test_review;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    lub_flow grown;
    lub_flow shrunk;
    bit [31:0] value;
    int error;
    grown  = make_flow(0, 1'b0, 0, 1'b1, 7, KIND_UNICAST, 71, 7, 0);
    shrunk = make_flow(2, 1'b0, 0, 1'b1, 7, KIND_UNICAST, 79, 7, 1);
    env.add_flow(grown);
    env.add_flow(shrunk);
    for (int p = 1; p < NumRu; p += 2)
      env.add_flow(make_flow(p, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 64 + 8 * (p % 4 == 1), 0));
    env.add_flow(make_flow(8, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 0, 0));
    env.add_flow(make_flow(9, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 8, 0));
    env.write(RegLosslessClasses, 32'h80);
    env.write(RegPoolSize, 4096);
    env.write(RegResv, 512);
    env.write(RegResv + 4, 512);
    env.write(queue_reg(71, QueueCfg), 32'h61);
    env.write(queue_reg(79, QueueCfg), 32'h61);
    foreach (env.plan[i]) begin
      if (env.plan[i].cls == 0) env.write(queue_reg(env.plan[i].dest, QueueCfg), 32'h90);
    end
    env.apply_plan(env.plan);
    env.poll_reg(RegResvPending, 0, 32'hFFFF, "RESV_PENDING");

    // lossy frames fill the shared space, lossless ones fill part of group 1
    env.stall_ok = 1'b1;
    env.pause.set(0, 8'h01);
    env.pause.set(1, 8'h01);
    env.pause.set(8, 8'h01);
    env.pause.set(9, 8'h81);
    for (int p = 1; p < NumRu; p += 2) begin
      for (int i = 0; i < 10; i++) env.driver[p].put(flow_frame(env.plan[2+p/2], 9216));
    end
    for (int i = 0; i < 30; i++) begin
      env.driver[8].put(flow_frame(env.plan[6], 9216));
      env.driver[9].put(flow_frame(env.plan[7], 9216));
    end
    for (int i = 0; i < 20; i++) env.driver[2].put(flow_frame(shrunk, 1518));
    for (int i = 0; i < 60; i++) env.driver[0].put(flow_frame(grown, 256 + 16 * i));
    env.cycles(9000);
    env.read(RegPoolUsed, value);
    $display("pool 0 cells in use before the change: %0d", value[14:0]);
    env.expect_reg(pp_reg(8 * 2 + 7, PpCells), env.model.pp_cells[8*2+7], 32'h7FFF,
                   "PP_CELLS of port 2 class 7");

    // group 0 grows, group 1 shrinks below its occupancy
    env.write(RegResv, 1536);
    env.write(RegResv + 4, 100);
    env.commit(10'h001, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    env.expect_reg(RegResvPending, 32'h3, 32'hFFFF, "RESV_PENDING after the change");
    for (int i = 0; i < 60; i++) env.driver[0].put(flow_frame(grown, 300 + 16 * i));
    env.cycles(1000);
    env.pause.set(0, 8'h00);
    env.pause.set(1, 8'h00);
    env.pause.set(8, 8'h00);
    env.pause.set(9, 8'h00);
    env.stall_ok = 1'b0;
    env.drain();
    env.poll_reg(RegResvPending, 0, 32'hFFFF, "RESV_PENDING after the drain", 2000);
    expect_no_lossless_drops();
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass
