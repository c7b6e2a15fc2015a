// flow 0x0321 of RU port 0 has no entry, and its PCP entries send PCPs 0 to 2 to queue 67, 3 to
// 5 to queue 69 and 6 and 7 to queue 75; one staging log adds and removes its entry while its
// frames arrive and older ones wait in queue 67 behind a pause, so the commit gives one hold for
// each of the three destinations
class lub_test_hold_staged_removal extends lub_test_vholds;
  function new(lub_env env);
    super.new(env);
  endfunction

  localparam int FlowId = 'h0321;
  localparam int PausedQueue = 67;

  int older[int];
  int window[int];
  int later[int];
  bit window_sent;

  task send_window();
    int pcps[$];
    pcps = '{0, 1, 2, 3, 4, 5, 6, 7};
    send_flow(0, FlowId, 24, pcps, 30, window);
    window_sent = 1'b1;
  endtask

  // every frame of a later group leaves a port after every older frame that left it
  task check_behind(int port, int first[int], int second[int], string what);
    int last_first;
    int first_second;
    last_first   = -1;
    first_second = -1;
    for (int i = 0; i < seen_ids[port].size(); i++) begin
      if (first.exists(seen_ids[port][i])) last_first = i;
      if (second.exists(seen_ids[port][i]) && first_second < 0) first_second = i;
    end
    if (first_second >= 0 && first_second < last_first) begin
      fail($sformatf(
           "port %0d sent frame %0d of %s before older frame %0d",
           port,
           seen_ids[port][first_second],
           what,
           seen_ids[port][last_first]
           ));
    end
  endtask

  // the PCPs whose frames the model parks behind the paused queue
  function bit [7:0] parked_pcps();
    bit [7:0] pcps;
    pcps = '0;
    foreach (env.model.holds[h]) begin
      if (env.model.holds[h].log_key == FlowId && PausedQueue inside {env.model.holds[h].old_queues})
        pcps |= env.model.holds[h].pcps;
    end
    return pcps;
  endfunction

  task report_model_holds();
    foreach (env.model.holds[h]) begin
      if (env.model.holds[h].log_key != FlowId) continue;
      $display("model hold of flow %h: PCPs %b, old queues %p, new queues %p", FlowId,
               env.model.holds[h].pcps, env.model.holds[h].old_queues,
               env.model.holds[h].new_queues);
    end
  endtask

  task body();
    int parked[int];
    int part[int];
    int pcps[$];
    int error;
    int epoch_before;
    bit [7:0] held_pcps;
    pcps = '{0, 1, 2, 3, 4, 5, 6, 7};
    for (int c = 0; c < NumPrios; c++) begin
      int queue;
      queue = c < 3 ? PausedQueue : c < 6 ? 69 : 75;
      env.add_flow(make_flow(0, 1'b0, 0, 1'b1, c, KIND_UNICAST, queue, c));
    end
    for (int p = 1; p < NumRu; p++) begin
      env.add_flow(make_flow(p, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 64 + 8 * (p % 2), 0));
    end
    for (int d = NumRu; d < NumPorts; d++) begin
      env.add_flow(make_flow(d, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 8 * (d - 6) + 1, 1));
    end
    env.apply_plan(env.plan);
    start_watch(10'h300);
    load_rates(70, 15);
    fork
      load(10'h3FF, SIZES_SMALL);
    join_none
    env.cycles(600);

    // older frames of the flow wait in queue 67 behind a pause
    env.stall_ok = 1'b1;
    env.pause.set(8, 8'h08);
    send_flow(0, FlowId, 16, pcps, 30, older);
    env.cycles(200);

    // the entry is staged and removed again while frames of the flow keep arriving
    window_sent = 1'b0;
    fork
      send_window();
    join_none
    env.cycles(100);
    env.stage_flow(0, FlowId, KIND_UNICAST, 66, 2, 0, error);
    env.stage_flow(0, FlowId, KIND_UNICAST, 66, 2, 0, error, 1'b1);
    env.commit(10'h001, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    $display("flow entry staged and removed in epoch %0d, applied at %0d", env.epoch, cycle_count);
    report_model_holds();
    held_pcps = parked_pcps();
    if (held_pcps != 8'hFF) begin
      fail($sformatf(
           "the model parks the PCPs %b of the flow behind queue %0d, expected all",
           held_pcps,
           PausedQueue
           ));
    end
    while (!window_sent) env.cycles(16);
    send_flow(0, FlowId, 16, pcps, 30, later);
    env.cycles(800);
    with_pcps(later, held_pcps, parked);
    check_parked(10'h300, parked, "while older ones waited in queue 67");

    // a PCP entry of the port is refused while the holds of the removal stand
    epoch_before = env.epoch;
    env.stage_pcp(0, 7, KIND_UNICAST, 75, 7, 0, error);
    env.commit(10'h001, error, COMMIT_HOLD_PENDING);
    env.expect_reg(RegEpoch, epoch_before, 32'hFFFF, "EPOCH after a HOLD_PENDING refusal");
    env.abort_staging(error);

    // the holds end once queue 67 has sent its older frames
    env.pause.set(8, 8'h00);
    while (!env.hold_released({4'd0, 16'(FlowId)})) env.cycles(64);
    $display("holds of the removal seen ended at %0d", cycle_count);
    env.stall_ok = 1'b0;
    loading = 1'b0;
    env.drain();
    with_pcps(older, 8'h3F, part);
    check_sent(8, part, "older frames on port 8");
    with_pcps(older, 8'hC0, part);
    check_sent(9, part, "older frames on port 9");
    with_pcps(window, 8'h3F, part);
    check_sent(8, part, "frames sent during the commit on port 8");
    with_pcps(window, 8'hC0, part);
    check_sent(9, part, "frames sent during the commit on port 9");
    with_pcps(later, 8'h3F, part);
    check_sent(8, part, "later frames on port 8");
    with_pcps(later, 8'hC0, part);
    check_sent(9, part, "later frames on port 9");
    with_pcps(later, 8'h3F, part);
    check_behind(8, older, part, "PCPs 0 to 5");
    with_pcps(later, 8'hC0, part);
    check_behind(9, older, part, "PCPs 6 and 7");
    env.check_counters(10'h3FF, queue_mask('{17, 25}));
    env.check_empty(queue_mask('{17, 25}));
  endtask
endclass

// lossless frames of class 6 copied to all eight RU ports while every RU port sends lossless
// frames of 64 to 300 bytes at 95 % of line rate to strict queues of the DU ports, so that copy
// reads meet uplink reads of a lossless frame; the ports do not show in which bank a cell lands,
// so the reads cannot be aimed at the copies' bank, and each copy's residence is compared with
// that of the same size and port with the uplink idle
class lub_test_mcast_residence_uplink extends lub_test_mcast;
  function new(lub_env env);
    super.new(env);
  endfunction

  localparam int Rounds = 2;
  localparam int ShortRounds = 20;
  localparam int ShortSizes = 8;

  int sizes[$] = '{64, 65, 127, 128, 129, 256, 777, 1518, 4000, 9215, 9216};
  int idle_low[int][NumRu];
  int idle_high[int][NumRu];

  function lub_egress_record copy_record(int port, int id);
    for (int i = 0; i < env.scoreboard.history[port].size(); i++) begin
      if (env.scoreboard.history[port][i].id == id) return env.scoreboard.history[port][i];
    end
    return null;
  endfunction

  // cycles from a frame's first beat in to the end of its copies on idle RU ports
  function int copy_time(int size);
    return (size + 20) * 32 / 1000 + (size + 20) * 128 / 1000 + 2;
  endfunction

  // residence of every copy of the frames of each size with the uplink idle
  task idle_baseline(lub_flow flow);
    for (int round = 0; round < 2; round++) begin
      foreach (sizes[i]) begin
        lub_frame frame;
        frame = flow_frame(flow, sizes[i]);
        env.driver[8].put(frame);
        env.drain(20000);
        for (int p = 0; p < NumRu; p++) begin
          lub_egress_record record;
          int residence;
          record = copy_record(p, frame.id);
          if (record == null) begin
            fail($sformatf("port %0d sent no copy of frame %0d", p, frame.id));
            continue;
          end
          residence = record.present_cycle - record.in_cycle;
          if (round == 0 || residence < idle_low[i][p]) idle_low[i][p] = residence;
          if (round == 0 || residence > idle_high[i][p]) idle_high[i][p] = residence;
        end
      end
    end
  endtask

  // cells the DU ports read for uplink frames that started in a window
  function longint uplink_cells(longint from, longint to);
    longint cells;
    cells = 0;
    for (int d = NumRu; d < NumPorts; d++) begin
      foreach (seen_ids[d][i]) begin
        if (seen_cycles[d][i] < from || seen_cycles[d][i] >= to) continue;
        cells += cells_of(env.scoreboard.sent[seen_ids[d][i]].size);
      end
    end
    return cells;
  endfunction

  task body();
    lub_flow flow;
    lub_flow own[$];
    int ids[$];
    int size_index[$];
    int delayed;
    int frames_delayed;
    int unchecked;
    int worst_extra;
    int worst_margin;
    int jitter;
    int idle_worst;
    int loaded_worst;
    longint total_extra;
    longint from;
    longint to;
    longint cells;
    flow = make_flow(8, 1'b1, 'h0B10, 1'b1, 6, KIND_MULTICAST, 10, 6, 1);
    own.push_back(flow);
    for (int p = 0; p < NumRu; p++) begin
      env.add_flow(make_flow(p, 1'b0, 0, 1'b1, 6, KIND_UNICAST, p < 4 ? 70 : 78, 6, 1));
    end
    lossless_setup(8'h40);
    env.write(queue_reg(70, QueueCfg), 32'h61);
    env.write(queue_reg(78, QueueCfg), 32'h61);
    env.write(RegMcGroup + 16'(4 * 10), 8'hFF);
    apply_own(own);
    start_watch(10'h300);

    // every copy alone in the buffer
    idle_baseline(flow);
    jitter = 0;
    idle_worst = 0;
    foreach (sizes[i]) begin
      for (int p = 0; p < NumRu; p++) begin
        if (idle_high[i][p] - idle_low[i][p] > jitter) jitter = idle_high[i][p] - idle_low[i][p];
        if (idle_high[i][p] > idle_worst) idle_worst = idle_high[i][p];
      end
    end

    // the same sizes among lossless uplink frames on every RU port, each frame after the copies
    // of the one before have ended, and then more rounds of the sizes up to 1,518 bytes, since
    // only the first read of a copy shows in its residence
    for (int p = 0; p < NumRu; p++) env.driver[p].rate_percent = 95;
    fork
      load(10'h0FF, SIZES_SMALL);
    join_none
    env.cycles(2000);
    from = cycle_count;
    for (int round = 0; round < Rounds + ShortRounds; round++) begin
      foreach (sizes[i]) begin
        lub_frame frame;
        if (round >= Rounds && i >= ShortSizes) continue;
        frame = flow_frame(flow, sizes[i]);
        ids.push_back(frame.id);
        size_index.push_back(i);
        env.driver[8].put(frame);
        env.cycles(copy_time(sizes[i]) + 60);
      end
    end
    to = cycle_count;
    loading = 1'b0;
    env.drain(400000);
    cells = uplink_cells(from, to);

    // each copy against its bound and against the same size and port with the uplink idle
    delayed = 0;
    frames_delayed = 0;
    unchecked = 0;
    worst_extra = 0;
    total_extra = 0;
    worst_margin = 1 << 30;
    loaded_worst = 0;
    foreach (ids[f]) begin
      int delayed_before;
      delayed_before = delayed;
      for (int p = 0; p < NumRu; p++) begin
        lub_egress_record record;
        int residence;
        int extra;
        record = copy_record(p, ids[f]);
        if (record == null) begin
          fail($sformatf("port %0d sent no copy of frame %0d", p, ids[f]));
          continue;
        end
        residence = record.present_cycle - record.in_cycle;
        if (residence > loaded_worst) loaded_worst = residence;
        if (record.bound < 0) unchecked++;
        else if (record.bound - residence < worst_margin) worst_margin = record.bound - residence;
        extra = residence - idle_high[size_index[f]][p];
        if (extra > 0) begin
          delayed++;
          total_extra += extra;
          if (extra > worst_extra) worst_extra = extra;
        end
      end
      if (delayed > delayed_before) frames_delayed++;
    end
    $display("METRIC mcast_residence_uplink_copies=%0d", ids.size() * NumRu);
    $display("METRIC mcast_residence_uplink_reads_per_kcycle=%0d", cells * 1000 / (to - from));
    $display("METRIC mcast_residence_uplink_idle_jitter=%0d", jitter);
    $display("METRIC mcast_residence_uplink_idle_worst=%0d", idle_worst);
    $display("METRIC mcast_residence_uplink_loaded_worst=%0d", loaded_worst);
    $display("METRIC mcast_residence_uplink_frames_delayed=%0d", frames_delayed);
    $display("METRIC mcast_residence_uplink_delayed=%0d", delayed);
    $display("METRIC mcast_residence_uplink_extra_total=%0d", total_extra);
    $display("METRIC mcast_residence_uplink_extra_worst=%0d", worst_extra);
    $display("METRIC mcast_residence_uplink_worst_margin=%0d", worst_margin);
    if (unchecked != 0) fail($sformatf("%0d copies were not checked against a bound", unchecked));
    expect_no_lossless_drops();
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

function automatic lub_test make_vcases_test(string name, lub_env env);
  lub_test_hold_staged_removal hold_staged_removal;
  lub_test_mcast_residence_uplink mcast_residence_uplink;
  case (name)
    "hold_staged_removal": begin
      hold_staged_removal = new(env);
      return hold_staged_removal;
    end
    "mcast_residence_uplink": begin
      mcast_residence_uplink = new(env);
      return mcast_residence_uplink;
    end
    default: return null;
  endcase
endfunction
