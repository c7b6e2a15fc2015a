// frames of one flow sent with chosen PCPs, and the checks of where they left
class lub_test_vholds extends lub_test_more;
  function new(lub_env env);
    super.new(env);
  endfunction

  int ids[int];

  // frames of a flow, one every gap cycles, with the PCPs of the list in turn; the load keeps
  // the driver busy, so the wait is for the last of these frames to end
  task send_flow(int port, int flow_id, int count, int pcps[$], int gap, ref int group[int]);
    lub_frame frame;
    for (int i = 0; i < count; i++) begin
      frame = make_frame(port, $urandom_range(600, 64), 1'b1, pcps[i%pcps.size()], 1'b1, flow_id);
      ids[frame.id] = 1;
      group[frame.id] = 1;
      env.driver[port].put(frame);
      env.cycles(gap);
    end
    while (!env.scoreboard.sent.exists(frame.id)) env.cycles(16);
  endtask

  // the load stays below the line rate of the egress ports it shares
  function void load_rates(int ru_percent, int du_percent);
    for (int p = 0; p < NumPorts; p++) begin
      env.driver[p].rate_percent = p < NumRu ? ru_percent : du_percent;
    end
  endfunction

  function bit [79:0] queue_mask(int queues[$]);
    bit [79:0] mask;
    mask = env.queues_of(10'h300);
    foreach (queues[i]) mask[queues[i]] = 1'b1;
    return mask;
  endfunction

  // the frames of a group whose PCP is in a set
  function void with_pcps(int group[int], bit [7:0] pcps, ref int subset[int]);
    subset.delete();
    foreach (group[id]) if (pcps[env.scoreboard.sent[id].pcp]) subset[id] = 1;
  endfunction

  function void join_groups(int first[int], int second[int], ref int both[int]);
    both = first;
    foreach (second[id]) both[id] = 1;
  endfunction

  task check_parked(bit [9:0] ports, int group[int], string when);
    for (int p = 0; p < NumPorts; p++) begin
      if (ports[p] && count_seen(p, group) != 0) begin
        fail($sformatf("port %0d sent %0d frames of the flow %s", p, count_seen(p, group), when));
      end
    end
  endtask

  // A port sends the frames that a hold appended at its line rate, and the model takes the hold
  // as ended only some time after the design does, so the count waits while the port still sends.
  task check_sent(int port, int group[int], string what);
    longint beats;
    while (count_seen(port, group) != group.num()) begin
      beats = env.monitor[port].beats_seen;
      env.cycles(500);
      if (env.monitor[port].beats_seen == beats) break;
    end
    if (count_seen(port, group) != group.num()) begin
      fail($sformatf(
           "port %0d sent %0d of the %0d %s", port, count_seen(port, group), group.num(), what));
    end
  endtask

  // the older frames leave the port ahead of the later ones, each part in arrival order
  task check_after(int port, int older[int], int later[int], string what);
    int both[int];
    join_groups(older, later, both);
    if (order_errors(port, both) != 0) $display("order of %s on port %0d broken", what, port);
  endtask

  // the drained port's queues and copies read zero after the wait
  task check_drained(int port);
    for (int q = NumPrios * port; q < NumPrios * (port + 1); q++) begin
      env.expect_reg(queue_reg(q, QueueDepth), 0, 32'h7FFF, $sformatf("QUEUE_DEPTH[%0d]", q));
      env.expect_reg(queue_reg(q, QueueFrames), 0, 32'hFFFF, $sformatf("QUEUE_FRAMES[%0d]", q));
    end
    if (port < NumRu)
      env.expect_reg(copy_reg(port, CopyUsed), 0, 32'h07FF_07FF, $sformatf("COPY_USED[%0d]", port));
  endtask

  // APPLIED_EPOCH stays short of an epoch for a number of cycles
  task expect_not_applied(int wait_epoch, int length, string why);
    bit [31:0] value;
    longint start;
    start = cycle_count;
    while (cycle_count - start < length) begin
      env.apb.reg_read(RegAppliedEpoch, value);
      if (epoch_at_or_past(value[15:0], 16'(wait_epoch))) begin
        fail($sformatf(
             "epoch %0d was applied %0d cycles after its commit, %s",
             wait_epoch,
             cycle_count - start,
             why
             ));
        return;
      end
      env.cycles(100);
    end
  endtask
endclass

// one commit removes the entry of flow 0x0301 of RU port 0 (queue 66, paused) and moves PCP 3
// of the port from queue 65 to queue 67, so the flow's frames find the new PCP entry and wait on
// the hold of the removal for queue 67; class 3 is lossless
class lub_test_hold_removal_staged_pcp extends lub_test_vholds;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    int older[int];
    int later[int];
    int pcps[$];
    int error;
    bit [31:0] value;
    pcps = '{3};
    env.write(RegLosslessClasses, 32'h08);
    env.write(RegResv + 4, 2048);
    for (int q = 65; q < 68; q++) env.write(queue_reg(q, QueueCfg), 32'h61);
    env.add_flow(make_flow(0, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 64, 0));
    env.add_flow(make_flow(0, 1'b0, 0, 1'b1, 3, KIND_UNICAST, 65, 3, 1));
    for (int p = 1; p < NumRu; p++) begin
      env.add_flow(make_flow(p, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 64 + 8 * (p % 2), 0));
    end
    for (int d = 8; d < NumPorts; d++) begin
      env.add_flow(make_flow(d, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 8 * (d - 6) + 1, 1));
    end
    env.apply_plan(env.plan);
    env.stage_flow(0, 'h0301, KIND_UNICAST, 66, 3, 1, error);
    env.commit_and_wait(10'h001);
    wait_carved();
    start_watch(10'h300);
    load_rates(70, 20);
    fork
      load(10'h3FF, SIZES_SMALL);
    join_none
    env.cycles(600);

    // older frames of the flow wait in queue 66 behind a pause
    env.stall_ok = 1'b1;
    env.pause.set(8, 8'h04);
    send_flow(0, 'h0301, 12, pcps, 50, older);
    env.cycles(200);

    // the removal and the new fallback in one commit: three holds, all accepted
    env.stage_flow(0, 'h0301, KIND_UNICAST, 66, 3, 1, error, 1'b1);
    env.stage_pcp(0, 3, KIND_UNICAST, 67, 3, 1, error);
    env.commit(10'h001, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    $display("flow entry removed and PCP 3 moved at %0d, epoch %0d", cycle_count, env.epoch);
    send_flow(0, 'h0301, 12, pcps, 50, later);
    env.cycles(1000);
    check_parked(10'h300, later, "after the removal while older ones waited");

    // the hold ends once queue 66 has sent its older frames
    env.pause.set(8, 8'h00);
    while (!env.hold_released({4'd0, 16'h0301})) env.cycles(64);
    $display("hold of the removal seen ended at %0d", cycle_count);
    env.stall_ok = 1'b0;
    loading = 1'b0;
    env.drain();
    check_sent(8, older, "older frames");
    check_sent(8, later, "later frames");
    check_parked(10'h200, ids, "on the wrong DU port");
    check_after(8, older, later, "the flow");
    expect_no_lossless_drops();
    env.apb.reg_read(RegIrqStatus, value);
    if (value[0]) fail("IRQ_STATUS.LOSSLESS_DROP is set");
    env.check_counters(10'h3FF, queue_mask('{17, 25}));
    env.check_empty(queue_mask('{17, 25}));
  endtask
endclass

// flows lose their entries while the PCP entries of their ports name several destinations: three
// queues of RU port 0, then a queue and a group of DU port 8; at last the holds needed exceed the
// free holds, and the commit is refused with REMAP_FULL until the standing holds end
class lub_test_hold_removal_split extends lub_test_vholds;
  function new(lub_env env);
    super.new(env);
  endfunction

  // uplink: PCPs 0 to 2 to queue 67, 3 to 5 to queue 69, 6 and 7 to queue 75
  task three_queues();
    int older [int];
    int later [int];
    int part  [int];
    int pcps  [$];
    int error;
    pcps = '{0, 1, 2, 3, 4, 5, 6, 7};
    env.pause.set(8, 8'h04);
    send_flow(0, 'h0311, 8, pcps, 30, older);
    env.cycles(200);
    env.stage_flow(0, 'h0311, KIND_UNICAST, 66, 2, 0, error, 1'b1);
    env.commit(10'h001, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    $display("flow 0x0311 removed at %0d, epoch %0d", cycle_count, env.epoch);
    send_flow(0, 'h0311, 16, pcps, 30, later);
    env.cycles(800);
    check_parked(10'h300, later, "to three queues while older ones waited in queue 66");
    env.pause.set(8, 8'h00);
    while (!env.hold_released({4'd0, 16'h0311})) env.cycles(64);
    check_sent(8, older, "older frames of flow 0x0311");
    with_pcps(later, 8'h3F, part);
    check_sent(8, part, "later frames of flow 0x0311 on port 8");
    with_pcps(later, 8'h07, part);
    check_after(8, older, part, "PCPs 0 to 2");
    with_pcps(later, 8'h38, part);
    check_after(8, older, part, "PCPs 3 to 5");
    with_pcps(later, 8'hC0, part);
    check_sent(9, part, "later frames of flow 0x0311 on port 9");
    void'(order_errors(9, part));
  endtask

  // downlink: PCPs 0 to 3 to queue 11, 4 to 7 to group 5 (RU ports 1 and 3, class 5)
  task queue_and_group();
    int older [int];
    int later [int];
    int part  [int];
    int pcps  [$];
    int error;
    pcps = '{0, 1, 2, 3, 4, 5, 6, 7};
    env.pause.set(1, 8'h04);
    send_flow(8, 'h0A21, 8, pcps, 40, older);
    env.cycles(200);
    env.stage_flow(8, 'h0A21, KIND_UNICAST, 10, 2, 0, error, 1'b1);
    env.commit(10'h100, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    $display("flow 0x0A21 removed at %0d, epoch %0d", cycle_count, env.epoch);
    send_flow(8, 'h0A21, 16, pcps, 40, later);
    env.cycles(800);
    check_parked(10'h00A, later, "to a queue and a group while older ones waited in queue 10");
    env.pause.set(1, 8'h00);
    while (!env.hold_released({4'd8, 16'h0A21})) env.cycles(64);
    check_sent(1, older, "older frames of flow 0x0A21");
    check_sent(1, later, "later frames and copies of flow 0x0A21 on port 1");
    with_pcps(later, 8'h0F, part);
    check_after(1, older, part, "PCPs 0 to 3");
    with_pcps(later, 8'hF0, part);
    check_after(1, older, part, "PCPs 4 to 7");
    check_sent(3, part, "copies of flow 0x0A21 on port 3");
    void'(order_errors(3, part));
  endtask

  // 14 remaps of RU port 1 stand behind a pause, and a removal that needs three more is refused
  task remap_full();
    int older[int];
    lub_frame frame;
    int error;
    int epoch_before;
    bit [31:0] status;
    env.pause.set(8, 8'h04);
    for (int f = 0; f < 14; f++) begin
      frame = make_frame(1, 64 + 8 * f, 1'b1, 0, 1'b1, 'h0400 + f);
      ids[frame.id] = 1;
      older[frame.id] = 1;
      env.driver[1].put(frame);
    end
    while (!env.scoreboard.sent.exists(frame.id)) env.cycles(16);
    env.cycles(300);
    for (int f = 0; f < 14; f++) env.stage_flow(1, 'h0400 + f, KIND_UNICAST, 67, 3, 0, error);
    env.commit(10'h002, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    $display("14 flows of port 1 moved at %0d, epoch %0d", cycle_count, env.epoch);
    env.cycles(200);

    epoch_before = env.epoch;
    env.stage_flow(0, 'h0312, KIND_UNICAST, 70, 6, 0, error, 1'b1);
    env.commit(10'h001, error, COMMIT_REMAP_FULL);
    env.expect_reg(RegEpoch, epoch_before, 32'hFFFF, "EPOCH after a REMAP_FULL refusal");
    env.apb.reg_read(RegStageStatus, status);
    if (status[13:8] != 1)
      fail($sformatf("LOG_COUNT reads %0d after REMAP_FULL, expected 1", status[13:8]));

    // the same staged removal is accepted once the 14 holds have ended
    env.pause.set(8, 8'h00);
    for (int f = 0; f < 14; f++) begin
      while (!env.hold_released({4'd1, 16'(16'h0400 + f)})) env.cycles(64);
    end
    env.commit(10'h001, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    $display("flow 0x0312 removed at %0d, epoch %0d", cycle_count, env.epoch);
    check_sent(8, older, "frames of the 14 flows");
  endtask

  task body();
    int error;
    for (int c = 0; c < NumPrios; c++) begin
      int queue;
      queue = c < 3 ? 67 : c < 6 ? 69 : 75;
      env.add_flow(make_flow(0, 1'b0, 0, 1'b1, c, KIND_UNICAST, queue, c));
      if (c < 4) env.add_flow(make_flow(8, 1'b0, 0, 1'b1, c, KIND_UNICAST, 11, 3));
      else env.add_flow(make_flow(8, 1'b0, 0, 1'b1, c, KIND_MULTICAST, 5, 5));
    end
    for (int p = 1; p < NumRu; p++) begin
      env.add_flow(make_flow(p, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 64 + 8 * (p % 2), 0));
    end
    env.add_flow(make_flow(9, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 33, 1));
    env.write(RegMcGroup + 16'(4 * 5), 8'h0A);
    env.apply_plan(env.plan);
    env.stage_flow(0, 'h0311, KIND_UNICAST, 66, 2, 0, error);
    env.stage_flow(0, 'h0312, KIND_UNICAST, 70, 6, 0, error);
    for (int f = 0; f < 14; f++) env.stage_flow(1, 'h0400 + f, KIND_UNICAST, 66, 2, 0, error);
    env.commit_and_wait(10'h003);
    env.stage_flow(8, 'h0A21, KIND_UNICAST, 10, 2, 0, error);
    env.commit_and_wait(10'h100);
    start_watch(10'h30A);
    load_rates(70, 15);
    fork
      load(10'h3FF, SIZES_SMALL);
    join_none
    env.cycles(600);

    env.stall_ok = 1'b1;
    three_queues();
    queue_and_group();
    $display("standing holds from %0d", cycle_count);
    remap_full();
    env.stall_ok = 1'b0;
    loading = 1'b0;
    env.drain();
    env.check_counters(10'h3FF, queue_mask('{10, 11, 13, 29, 33}));
    env.check_empty(queue_mask('{10, 11, 13, 29, 33}));
  endtask
endclass

// flow 0x0A31 of DU port 8 moves from queue 18 (RU port 2, paused) to queue 11 of RU port 1, and
// port 1 is drained while the hold stands; then flow 0x0A32 moves from queue 18 to group 6 (RU
// ports 1 and 3) and port 1 is drained again
class lub_test_drain_with_standing_hold extends lub_test_vholds;
  function new(lub_env env);
    super.new(env);
  endfunction

  task drain_case(int flow_id, kind_e kind, int dest, int cls);
    int older[int];
    int later[int];
    int pcps[$];
    int error;
    int drain_epoch;
    pcps = '{2};
    env.pause.set(2, 8'h04);
    send_flow(8, flow_id, 6, pcps, 40, older);
    env.cycles(200);
    env.stage_flow(8, flow_id, kind, dest, cls, 0, error);
    env.commit(10'h100, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    $display("flow %h moved at %0d, epoch %0d", flow_id, cycle_count, env.epoch);
    send_flow(8, flow_id, 6, pcps, 40, later);
    env.cycles(500);
    check_parked(10'h00A, later, "while older ones waited in queue 18");

    // the drain of port 1 waits for the hold, whose new queue it disables
    env.write(RegPortEnable, 10'h3FD);
    env.commit(10'h002, error, COMMIT_OK);
    drain_epoch = env.epoch;
    $display("port 1 drained at %0d, epoch %0d", cycle_count, drain_epoch);
    expect_not_applied(drain_epoch, 2000, "while a hold on its queue stood");

    // the hold ends, its frames reach port 1's queue and are flushed, and the commit is applied
    env.pause.set(2, 8'h00);
    env.wait_applied(drain_epoch);
    $display("drain applied by %0d", cycle_count);
    for (int q = 8; q < 16; q++) env.scoreboard.flush_queue(q);
    check_sent(2, older, "older frames");
    check_parked(10'h002, later, "to the drained port");
    check_drained(1);

    // with the load stopped and the other queues empty, every cell is free
    loading = 1'b0;
    env.drain();
    check_drained(1);
    if (kind == KIND_MULTICAST) begin
      check_sent(3, later, "copies to the group");
      void'(order_errors(3, later));
    end
    env.check_empty(queue_mask('{3, 17, 18, 28, 32, 40, 48, 56}));
    env.expect_reg(RegMcCells, 0, 32'h7FFF, "MC_CELLS after the drain");
    env.write(RegPortEnable, 10'h3FF);
    env.commit_and_wait(10'h002);
  endtask

  task body();
    env.add_flow(make_flow(8, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 17, 1));
    env.add_flow(make_flow(8, 1'b0, 0, 1'b1, 1, KIND_UNICAST, 3, 1));
    for (int c = 0; c < 4; c++) begin
      env.add_flow(make_flow(9, 1'b0, 0, 1'b1, c, KIND_UNICAST, 8 * (c + 4), 0));
    end
    for (int p = 0; p < NumRu; p++) begin
      if (p != 1) env.add_flow(make_flow(p, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 64 + 8 * (p % 2), 0));
    end
    env.add_flow(make_flow(8, 1'b1, 'h0A31, 1'b1, 2, KIND_UNICAST, 18, 2));
    env.add_flow(make_flow(8, 1'b1, 'h0A32, 1'b1, 2, KIND_UNICAST, 18, 2));
    env.write(RegMcGroup + 16'(4 * 6), 8'h0A);
    env.apply_plan(env.plan);

    // the load leaves out the two flows
    void'(env.plan.pop_back());
    void'(env.plan.pop_back());
    start_watch(10'h00E);
    env.stall_ok = 1'b1;
    load_rates(70, 40);
    fork
      load(10'h3FD, SIZES_SMALL);
    join_none
    env.cycles(600);
    drain_case('h0A31, KIND_UNICAST, 11, 3);
    fork
      load(10'h3FD, SIZES_SMALL);
    join_none
    env.cycles(600);
    drain_case('h0A32, KIND_MULTICAST, 6, 4);
    env.stall_ok = 1'b0;
    env.check_counters(10'h3FF, queue_mask('{3, 17, 18, 28, 32, 40, 48, 56}));
  endtask
endclass

// RU port 0 holds the last copies of multicast frames while RU ports 1 to 7 send a backlog at
// line rate, and port 0 is drained: MC_CELLS must fall to zero within 2 cycles per cell walked
// plus 100 cycles after the flush, plus one cycle per frame selected on another port
class lub_test_mcast_drain_return extends lub_test_vholds;
  function new(lub_env env);
    super.new(env);
  endfunction

  lub_flow group_flow;

  // frames whose copies on port 1 have been sent and whose copies on paused port 0 wait; returns
  // their cells
  task park_copies(int count, output int cells);
    lub_frame frame;
    int copies[int];
    cells = 0;
    for (int i = 0; i < count; i++) begin
      frame = flow_frame(group_flow, $urandom_range(1200, 64));
      copies[frame.id] = 1;
      cells += cells_of(frame.size);
      env.driver[8].put(frame);
    end
    env.wait_drivers_idle();
    while (count_seen(1, copies) < copies.num()) env.cycles(64);
    env.cycles(200);
    env.expect_reg(RegMcCells, cells, 32'h7FFF, "MC_CELLS before the drain");
  endtask

  // drain port 0, with the pauses of the other ports released at the commit, and bound the time
  // from the acceptance to the last read of MC_CELLS that still shows cells
  task drain_and_measure(int cells, string what);
    int error;
    int selected;
    int bound;
    longint accepted;
    longint last_stored;
    longint returned;
    longint started;
    bit [31:0] value;
    env.write(RegPortEnable, 10'h3FE);
    for (int p = 1; p < NumRu; p++) env.pause.set(p, 8'h00);
    started = cycle_count;
    env.commit(10'h001, error, COMMIT_OK);
    accepted = cycle_count;
    last_stored = accepted;
    do begin
      longint read_start;
      read_start = cycle_count;
      env.apb.reg_read(RegMcCells, value);
      if (value[14:0] != 0) last_stored = read_start;
    end while (value[14:0] != 0 && cycle_count - accepted < 20000);
    returned = cycle_count;
    if (value[14:0] != 0) fail("MC_CELLS never fell to zero after the drain");

    // frames selected on the other ports from the commit to the return, and one more on each
    selected = NumRu - 1;
    for (int p = 1; p < NumRu; p++) begin
      foreach (seen_cycles[p][i]) begin
        if (seen_cycles[p][i] >= started && seen_cycles[p][i] <= returned) selected++;
      end
    end
    bound = 2 * cells + 100 + selected;
    $display("METRIC mcast_drain_%s_cells=%0d", what, cells);
    $display("METRIC mcast_drain_%s_bound=%0d", what, bound);
    $display("METRIC mcast_drain_%s_seen=%0d", what, last_stored - accepted);
    if (last_stored - accepted > bound) begin
      fail($sformatf(
           "MC_CELLS still read nonzero %0d cycles after the drain of %0d cells was accepted, bound %0d",
           last_stored - accepted,
           cells,
           bound
           ));
    end
    env.wait_applied(env.epoch);
    for (int q = 0; q < NumPrios; q++) env.scoreboard.flush_queue(q);
    check_drained(0);
  endtask

  task body();
    lub_frame frame;
    int cells;
    group_flow = make_flow(8, 1'b1, 'h0A41, 1'b1, 1, KIND_MULTICAST, 7, 1);
    env.add_flow(group_flow);
    for (int c = 0; c < 4; c++) begin
      env.add_flow(make_flow(8, 1'b0, 0, 1'b1, c, KIND_UNICAST, 8 * (c + 1), 0));
    end
    for (int c = 0; c < 3; c++) begin
      env.add_flow(make_flow(9, 1'b0, 0, 1'b1, c, KIND_UNICAST, 8 * (c + 5), 0));
    end
    env.write(RegMcGroup + 16'(4 * 7), 8'h03);
    env.apply_plan(env.plan);
    start_watch(10'h0FF);
    env.stall_ok = 1'b1;
    env.pause.set(0, 8'hFF);
    park_copies(32, cells);

    // a backlog of short frames on each of RU ports 1 to 7, sent during the drain
    for (int p = 1; p < NumRu; p++) env.pause.set(p, 8'hFF);
    for (int i = 0; i < 64; i++) begin
      for (int p = 1; p < NumRu; p++) begin
        frame = make_frame(p < 5 ? 8 : 9, $urandom_range(200, 64), 1'b1, p < 5 ? p - 1 : p - 5,
                           1'b0, 0);
        env.driver[p<5?8 : 9].put(frame);
      end
    end
    env.wait_drivers_idle();
    env.cycles(300);
    drain_and_measure(cells, "loaded");

    // again with the other ports idle, where the bound has no walker waits
    env.drain();
    env.write(RegPortEnable, 10'h3FF);
    env.commit_and_wait(10'h001);
    park_copies(32, cells);
    drain_and_measure(cells, "idle");
    env.stall_ok = 1'b0;
    env.drain();
    env.check_empty(queue_mask('{9, 8, 16, 24, 32, 40, 48, 56}));
    env.check_counters(10'h3FF, queue_mask('{9, 8, 16, 24, 32, 40, 48, 56}));
  endtask
endclass

function automatic lub_test make_vholds_test(string name, lub_env env);
  lub_test_hold_removal_staged_pcp hold_removal_staged_pcp;
  lub_test_hold_removal_split hold_removal_split;
  lub_test_drain_with_standing_hold drain_with_standing_hold;
  lub_test_mcast_drain_return mcast_drain_return;
  case (name)
    "hold_removal_staged_pcp": begin
      hold_removal_staged_pcp = new(env);
      return hold_removal_staged_pcp;
    end
    "hold_removal_split": begin
      hold_removal_split = new(env);
      return hold_removal_split;
    end
    "drain_with_standing_hold": begin
      drain_with_standing_hold = new(env);
      return drain_with_standing_hold;
    end
    "mcast_drain_return": begin
      mcast_drain_return = new(env);
      return mcast_drain_return;
    end
    default: return null;
  endcase
endfunction
