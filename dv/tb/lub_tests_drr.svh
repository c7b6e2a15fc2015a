// round-robin queues of one egress port, never paused, with their quanta
class lub_drr_port;
  int port;
  int queues[$];
  int quanta[$];
  int min_frames[$];
  real worst_weight;
  real worst_model;

  function new(int port, int queues[$], int quanta[$]);
    this.port   = port;
    this.queues = queues;
    this.quanta = quanta;
    foreach (queues[i]) min_frames.push_back(1 << 30);
    worst_weight = 0.0;
    worst_model  = 0.0;
  endfunction

  function int index_of(int queue);
    foreach (queues[i]) if (queues[i] == queue) return i;
    return -1;
  endfunction
endclass

// DU port 8 and RU port 3 kept oversubscribed with their round-robin queues backlogged, beside
// strict traffic and pauses of priorities 5 and 7, and the byte shares of each window of 200,000
// cycles compared with the weights and with the model serving the same frames
class lub_test_drr_long extends lub_test;
  localparam int Window = 200000;
  localparam int WarmUp = 20000;
  localparam real Tolerance = 0.02;
  localparam real OversubscribedRatio = 0.9;

  lub_drr_port uplink;
  lub_drr_port downlink;
  int windows;
  bit feeding;
  bit sampling;

  function new(lub_env env);
    super.new(env);
    uplink   = new(8, '{64, 65, 66, 67}, '{1536, 2560, 3584, 4608});
    downlink = new(3, '{24, 25}, '{2048, 3072});
  endfunction

  // uplink flows of every RU port and downlink flows of DU port 9, with frame weights that offer
  // each round-robin queue about twice the bytes its quantum gives it
  function void plan();
    int ul_prios  [7] = '{0, 1, 2, 3, 5, 6, 7};
    int ul_weights[7] = '{3, 5, 7, 9, 2, 1, 1};
    int dl_prios  [5] = '{0, 1, 5, 6, 7};
    int dl_weights[5] = '{8, 12, 2, 1, 1};
    for (int p = 0; p < NumRu; p++) begin
      foreach (ul_prios[i]) begin
        env.add_flow(make_flow(
                     p,
                     1'b0,
                     0,
                     1'b1,
                     ul_prios[i],
                     KIND_UNICAST,
                     64 + ul_prios[i],
                     ul_prios[i],
                     0,
                     ul_weights[i]
                     ));
      end
    end
    foreach (dl_prios[i]) begin
      env.add_flow(make_flow(
                   9,
                   1'b0,
                   0,
                   1'b1,
                   dl_prios[i],
                   KIND_UNICAST,
                   NumPrios * downlink.port + dl_prios[i],
                   dl_prios[i],
                   0,
                   dl_weights[i]
                   ));
    end
  endfunction

  // small alphas keep the backlogs and the drain short. The uplink queues get a larger one
  // because the frames of eight RU ports hold cells for as long as they take to arrive at 25G.
  task configure(lub_drr_port target, bit [3:0] alpha);
    for (int c = 0; c < NumPrios; c++) begin
      env.write(queue_reg(NumPrios * target.port + c, QueueCfg), {24'd0, alpha, 3'd0, c >= 6});
    end
    foreach (target.queues[i])
      env.write(queue_reg(target.queues[i], QueueQuantum), target.quanta[i]);
  endtask

  task feed(int port, int rate_percent);
    lub_frame_sequence frames;
    frames = new(port, 0);
    foreach (env.plan[i]) frames.add_flow(env.plan[i]);
    env.driver[port].rate_percent = rate_percent;
    while (feeding) begin
      while (env.driver[port].frames.size() < 4) env.driver[port].put(frames.next());
      env.cycles(64);
    end
  endtask

  task pauses(int port);
    lub_pause_sequence rounds;
    rounds = new();
    rounds.port = port;
    rounds.allowed = 8'hA0;
    rounds.rounds = 1;
    while (feeding) rounds.run(env.pause);
  endtask

  // QUEUE_FRAMES of every queue under test, sampled through the windows
  task sample_backlog();
    bit [31:0] value;
    lub_drr_port targets[2];
    targets = '{uplink, downlink};
    while (sampling) begin
      foreach (targets[t]) begin
        for (int i = 0; i < targets[t].queues.size(); i++) begin
          env.read(queue_reg(targets[t].queues[i], QueueFrames), value);
          if (int'(value[15:0]) < targets[t].min_frames[i]) targets[t].min_frames[i] = value[15:0];
        end
      end
      env.cycles(4096);
    end
  endtask

  virtual task configure_streams();
  endtask

  // a few frames in every queue under test
  task wait_backlog(lub_drr_port target);
    bit [31:0] value;
    foreach (target.queues[i]) begin
      int polls;
      polls = 0;
      do begin
        env.read(queue_reg(target.queues[i], QueueFrames), value);
        polls++;
      end while (value[15:0] < 4 && polls < 2000);
      if (value[15:0] < 4) begin
        fail($sformatf("queue %0d holds %0d frames after the preload", target.queues[i], value[15:0]
             ));
      end
    end
  endtask

  // shares of each window against the weights and against the model's order of the same frames
  function void evaluate(lub_drr_port target, longint first_start);
    int picks[$];
    int lengths[][$];
    int order[$];
    int sent_bytes[$];
    longint sent_cycle[$];
    longint quanta_total;
    lengths = new[target.queues.size()];
    quanta_total = 0;
    foreach (target.quanta[i]) quanta_total += target.quanta[i];
    foreach (env.scoreboard.sent_port[s]) begin
      int index;
      if (env.scoreboard.sent_port[s] != target.port) continue;
      index = target.index_of(env.scoreboard.sent_queue[s]);
      if (index < 0) continue;
      picks.push_back(index);
      sent_bytes.push_back(env.scoreboard.sent_bytes[s]);
      sent_cycle.push_back(env.scoreboard.sent_cycle[s]);
      lengths[index].push_back(env.scoreboard.sent_bytes[s]);
    end
    if (picks.size() == 0) begin
      fail($sformatf("port %0d sent no frame of its round-robin queues", target.port));
      return;
    end

    // the deficits are zero at the release, and the scan starts at the queue served first.
    // The paused priority 5 queue can be the last served and so move where the scan resumes after
    // a refill, which changes the order within a round but not what each queue sends in it, so the
    // order is only printed.
    env.model.drr_order(target.queues, lengths, picks[0], order);

    for (int w = 0; w < windows; w++) begin
      longint window_start;
      longint window_end;
      longint bytes[$];
      longint model_bytes[$];
      int heads[$];
      longint total;
      longint model_total;
      longint offered;
      longint carried;
      real carried_ratio;
      int first;
      int last;
      int mismatches;
      real worst;
      real model_worst;
      window_start = first_start + longint'(w) * Window;
      window_end = window_start + Window;
      first = -1;
      last = picks.size();
      foreach (sent_cycle[j]) begin
        if (first < 0 && sent_cycle[j] >= window_start) first = j;
        if (sent_cycle[j] >= window_end) begin
          last = j;
          break;
        end
      end
      if (first < 0 || last == picks.size()) begin
        fail($sformatf("port %0d sent no round-robin frame in or after window %0d", target.port, w
             ));
        continue;
      end
      if (last > order.size()) begin
        fail($sformatf(
             "the model served %0d frames of port %0d, window %0d needs %0d",
             order.size(),
             target.port,
             w,
             last
             ));
        continue;
      end
      foreach (target.queues[i]) begin
        bytes.push_back(0);
        model_bytes.push_back(0);
        heads.push_back(0);
      end
      mismatches = 0;
      for (int j = 0; j < last; j++) begin
        if (j >= first) begin
          bytes[picks[j]] += sent_bytes[j];
          model_bytes[order[j]] += lengths[order[j]][heads[order[j]]];
          if (picks[j] != order[j]) mismatches++;
        end
        heads[order[j]]++;
      end
      total = 0;
      model_total = 0;
      foreach (bytes[i]) begin
        total += bytes[i];
        model_total += model_bytes[i];
      end

      carried_ratio =
          env.scoreboard.window_ratio(target.port, window_start, window_end, offered, carried);

      worst = 0.0;
      model_worst = 0.0;
      foreach (bytes[i]) begin
        real share;
        real weight;
        real model_share;
        real error;
        real model_error;
        share = real'(bytes[i]) / real'(total);
        weight = real'(target.quanta[i]) / real'(quanta_total);
        model_share = real'(model_bytes[i]) / real'(model_total);
        error = (share - weight) / weight;
        model_error = (share - model_share) / model_share;
        $display("METRIC drr_long_port%0d_window%0d_share_q%0d=%0.5f", target.port, w,
                 target.queues[i], share);
        $display("METRIC drr_long_port%0d_window%0d_model_share_q%0d=%0.5f", target.port, w,
                 target.queues[i], model_share);
        if (error < 0.0) error = -error;
        if (model_error < 0.0) model_error = -model_error;
        if (error > worst) worst = error;
        if (model_error > model_worst) model_worst = model_error;
        if (error > Tolerance) begin
          fail($sformatf(
               "window %0d: queue %0d took %0.5f of the round-robin bytes of port %0d, its weight is %0.5f",
               w,
               target.queues[i],
               share,
               target.port,
               weight
               ));
        end
        if (model_error > Tolerance) begin
          fail($sformatf(
               "window %0d: queue %0d took %0.5f of the round-robin bytes of port %0d, the model gives it %0.5f",
               w,
               target.queues[i],
               share,
               target.port,
               model_share
               ));
        end
      end
      $display("METRIC drr_long_port%0d_window%0d_bytes=%0d", target.port, w, total);
      $display("METRIC drr_long_port%0d_window%0d_frames=%0d", target.port, w, last - first);
      $display("METRIC drr_long_port%0d_window%0d_reordered=%0d", target.port, w, mismatches);
      $display("METRIC drr_long_port%0d_window%0d_carried_ratio=%0.5f", target.port, w,
               carried_ratio);
      $display("METRIC drr_long_port%0d_window%0d_worst=%0.5f", target.port, w, worst);
      $display("METRIC drr_long_port%0d_window%0d_model_worst=%0.5f", target.port, w, model_worst);
      if (worst > target.worst_weight) target.worst_weight = worst;
      if (model_worst > target.worst_model) target.worst_model = model_worst;
      if (carried_ratio > OversubscribedRatio) begin
        fail($sformatf(
             "window %0d: port %0d carried %0.4f of the bytes offered to it, so it was not oversubscribed",
             w,
             target.port,
             carried_ratio
             ));
      end
    end
    foreach (target.queues[i]) begin
      $display("METRIC drr_long_queue%0d_min_frames=%0d", target.queues[i], target.min_frames[i]);
      if (target.min_frames[i] == 0) begin
        fail($sformatf("queue %0d read empty during the windows", target.queues[i]));
      end
    end
    $display("METRIC drr_long_port%0d_worst=%0.5f", target.port, target.worst_weight);
    $display("METRIC drr_long_port%0d_model_worst=%0.5f", target.port, target.worst_model);
  endfunction

  task body();
    longint release_cycle;
    longint first_start;
    if (!$value$plusargs("DRR_WINDOWS=%d", windows)) windows = 4;
    if (windows < 1) fail($sformatf("DRR_WINDOWS=%0d leaves nothing to measure", windows));
    env.max_cycles = 300000 + longint'(windows) * Window;
    plan();
    env.apply_plan(env.plan);
    configure(uplink, 4'd3);
    configure(downlink, 4'd2);
    configure_streams();

    // the DU egress takes beats at about its line rate, so that the RU ports oversubscribe it
    env.monitor[uplink.port].set_ready(50);
    env.scoreboard.log_rates = 1'b1;

    // every round-robin priority paused while the queues fill, so that each deficit is zero at
    // the release
    env.pause.set(uplink.port, 8'h3F);
    env.pause.set(downlink.port, 8'h3F);
    feeding = 1'b1;
    for (int p = 0; p < NumRu; p++) begin
      automatic int port = p;
      fork
        feed(port, 100);
      join_none
    end
    fork
      feed(9, 50);
    join_none
    wait_backlog(uplink);
    wait_backlog(downlink);
    env.pause.set(uplink.port, 8'h00);
    env.pause.set(downlink.port, 8'h00);
    release_cycle = cycle_count;
    fork
      pauses(uplink.port);
      pauses(downlink.port);
    join_none

    // whole windows after the warm-up
    env.cycles(WarmUp);
    first_start = cycle_count;
    sampling = 1'b1;
    fork
      sample_backlog();
    join_none
    env.cycles(longint'(windows) * Window);
    sampling = 1'b0;
    feeding  = 1'b0;
    $display("METRIC drr_long_release_cycle=%0d", release_cycle);
    $display("METRIC drr_long_first_window_cycle=%0d", first_start);
    env.cycles(1000);
    env.pause.set(uplink.port, 8'h00);
    env.pause.set(downlink.port, 8'h00);
    env.drain();

    // frames that admission may have dropped can still be queued behind the last sure one
    env.poll_reg(RegFreeCells, NumCells, 32'h7FFF, "FREE_CELLS after the traffic", 20000);
    env.drain();
    env.scoreboard.settle_dropped();

    evaluate(uplink, first_start);
    evaluate(downlink, first_start);
    env.check_counters(10'h3FF, env.queues_of(10'h108));
    env.check_empty(env.queues_of(10'h108));
  endtask
endclass

function automatic lub_test make_drr_test(string name, lub_env env);
  lub_test_drr_long drr_long;
  case (name)
    "drr_long": begin
      drr_long = new(env);
      return drr_long;
    end
    default: return null;
  endcase
endfunction
