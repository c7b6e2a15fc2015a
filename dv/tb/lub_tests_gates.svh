// time-aware gates; every test runs the MACs at line rate, so that the wire time of a frame is its
// length plus overhead at the port's rate
class lub_test_gate extends lub_test_preempt;
  bit [31:0] unused_data;

  function new(lub_env env);
    super.new(env);
    env.max_cycles = 600000;
  endfunction

  function longint now();
    return env.tod.at(cycle_count);
  endfunction

  function longint wire_ns(int port, int bytes);
    return port < NumRu ? bytes * 8 / 25 : bytes * 2 / 25;
  endfunction

  task wait_tod(longint t);
    longint at;
    at = env.tod.first_at(t, cycle_count, cycle_count + 40_000_000);
    if (at > cycle_count) env.cycles(int'(at - cycle_count));
  endtask

  // RU port p reaches priority c of DU port 8 + p % 2 by PCP, DU port 8 reaches RU ports 0 to 3
  // and DU port 9 RU ports 4 to 7 by flow identifier 0x0A00 + 8 P + c, and a DU frame without
  // one reaches RU port 0 or 4. Class c takes reservation group c.
  function void gate_plan();
    for (int p = 0; p < NumRu; p++) begin
      for (int c = 0; c < NumPrios; c++) begin
        env.add_flow(make_flow(p, 1'b0, 0, 1'b1, c, KIND_UNICAST, 64 + 8 * (p % 2) + c, c, c));
      end
    end
    for (int d = NumRu; d < NumPorts; d++) begin
      for (int c = 0; c < NumPrios; c++) begin
        env.add_flow(make_flow(d, 1'b0, 0, 1'b1, c, KIND_UNICAST, 8 * 4 * (d - NumRu) + c, c, c));
        for (int r = 4 * (d - NumRu); r < 4 * (d - NumRu) + 4; r++) begin
          env.add_flow(make_flow(d, 1'b1, 'h0A00 + 8 * r + c, 1'b1, c, KIND_UNICAST, 8 * r + c, c,
                                 c));
        end
      end
    end
  endfunction

  function lub_frame frame_to(int egress, int prio, int size, int ingress = -1);
    if (egress >= NumRu) begin
      if (ingress < 0) ingress = egress - NumRu;
      return make_frame(ingress, size, 1'b1, prio, 1'b0, 0);
    end
    if (ingress < 0) ingress = egress < 4 ? NumRu : NumRu + 1;
    return make_frame(ingress, size, 1'b1, prio, 1'b1, 'h0A00 + 8 * egress + prio);
  endfunction

  function void send_to(int egress, int prio, int size, int ingress = -1);
    lub_frame frame;
    frame = frame_to(egress, prio, size, ingress);
    env.driver[frame.port].put(frame);
  endfunction

  function int ingress_of(int egress);
    return egress >= NumRu ? egress - NumRu : (egress < 4 ? NumRu : NumRu + 1);
  endfunction

  // ns from the put of a frame on an idle ingress port to its last beat in
  function longint ingress_ns(int egress, int size);
    if (egress < NumRu) return size * 10 / 256 + 40;
    return (size + WireOverhead) * 8 / 25 + 40;
  endfunction

  // random frames of the given priorities to an egress port
  function void random_to(int egress, bit [7:0] prios, int count, int low = 64, int high = 9216);
    for (int i = 0; i < count; i++) begin
      int prio;
      do prio = $urandom_range(7); while (!prios[prio]);
      send_to(egress, prio, $urandom_range(3) == 0 ? high : $urandom_range(high, low));
    end
  endfunction

  // lossless classes get 1,024 cells of reservation each
  task setup(bit [7:0] lossless = 8'h00);
    gate_plan();
    if (lossless != 0) begin
      env.write(RegLosslessClasses, lossless);
      for (int c = 0; c < NumPrios; c++) if (lossless[c]) env.write(RegResv + 16'(4 * c), 1024);
    end
    env.apply_plan(env.plan);
    if (lossless != 0) env.poll_reg(RegPartPending, 0, 32'h1, "PART_PENDING before traffic", 1000);
    set_mac(10'h3FF, MAC_PREEMPT, 0, 1'b1);
  endtask

  task list(int port, longint base, longint cycle_time, bit [7:0] gates[$], int ops[$],
            longint intervals[$], int expected = GATE_CODE_PENDING);
    int code;
    env.gate_list(port, base, cycle_time, gates, ops, intervals);
    env.gate_change(port, code, expected);
  endtask

  // a list that starts soon after its lead
  task start_list(int port, longint cycle_time, bit [7:0] gates[$], int ops[$],
                  longint intervals[$]);
    list(port, now() + 16000, cycle_time, gates, ops, intervals);
  endtask

  // the pending change or restart of a port has taken effect
  task wait_change(int port, int limit = 200000);
    longint start;
    start = cycle_count;
    do begin
      env.cycles(32);
      env.model.gate[port].settle(cycle_count);
    end while ((env.model.gate[port].pending || env.model.gate[port].step_pending) &&
               cycle_count - start < limit);
    if (env.model.gate[port].pending || env.model.gate[port].step_pending) begin
      fail($sformatf("port %0d: the change to tod %0d never took effect in the model", port,
                     env.model.gate[port].change_time));
    end
    env.cycles(16);
    env.gate_read(port, GateChangeStatus, unused_data);
    env.gate_read(port, GateOperState, unused_data);
  endtask

  // the first cycle start of the operating list at or after a time
  function longint next_cycle_start(int port, longint after);
    lub_gate_segment segment;
    longint cycles;
    segment = env.model.gate[port].segments[$];
    if (segment.kind != GSEG_LIST) return after;
    if (after <= segment.start) return segment.start;
    cycles = (after - segment.start + segment.list.cycle_time - 1) / segment.list.cycle_time;
    return segment.start + cycles * segment.list.cycle_time;
  endfunction

  task make_strict(int port, int prio);
    env.write(queue_reg(8 * port + prio, QueueCfg), 32'h61);
  endtask

  task close_test(bit [9:0] ports, bit drops_allowed = 1'b0);
    env.drain();
    if (!drops_allowed) expect_no_admission_drops();
    env.check_counters(10'h3FF, '1);
    env.check_empty();
    for (int p = 0; p < NumPorts; p++) if (ports[p]) env.gate_read_all(p);
  endtask
endclass

// one port, a two-entry list and traffic
class lub_test_gate_smoke extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    setup();
    env.gate_read_all(8);
    env.gate_enable(8, 8'hFF);
    start_list(8, 6000, '{8'h0F, 8'hF0}, '{GateOpSet, GateOpSet}, '{3000, 3000});
    env.gate_read_all(8);
    env.traffic(10'h055, 30, 0);
    wait_change(8);
    env.gate_read_all(8);
    env.traffic(10'h055, 30, 0);
    close_test(10'h100);
    env.expect_reg(gate_reg(8, GateEvents), 1, 1, "GATE_EVENTS.CHANGED");
  endtask
endclass

// the throughput test with every gate enabled and open
class lub_test_throughput_gates_open extends lub_test_throughput;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    int code;
    for (int p = 0; p < NumPorts; p++) begin
      env.gate_enable(p, 8'hFF);
      env.gate_list(p, env.tod.at(cycle_count) + 8000, 10000, '{8'hFF, 8'hFF},
                    '{GateOpSet, GateOpSet}, '{5000, 5000});
      env.gate_change(p, code, GATE_CODE_PENDING);
    end
    env.cycles(8000);
    for (int p = 0; p < NumPorts; p++) env.model.gate[p].settle(cycle_count);
    for (int p = 0; p < NumPorts; p++) env.expect_reg(gate_reg(p, GateOperState), 'h100, 'h100, "RUNNING");
    super.body();
  endtask
endclass

// a control-plane window on every port under full load, priority 7 strict and lossless
class lub_test_gate_windows_full_load extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    longint worst[NumPorts];
    longint total[NumPorts];
    int count[NumPorts];
    longint first_delay[NumPorts][longint];
    int frames;
    setup(8'h80);
    for (int p = 0; p < NumPorts; p++) begin
      make_strict(p, 7);
      env.driver[p].rate_percent = 85;
      env.driver[p].honor_xoff = 1'b1;
      env.gate_enable(p, 8'hFF);
      if (p < NumRu) start_list(p, 20000, '{8'h80, 8'h7F}, '{GateOpSet, GateOpSet}, '{4000, 16000});
      else start_list(p, 10000, '{8'h80, 8'h7F}, '{GateOpSet, GateOpSet}, '{2000, 8000});
    end
    for (int p = 0; p < NumPorts; p++) wait_change(p);
    frames = $value$plusargs("GATE_FRAMES=%d", frames) ? frames : 160;
    env.traffic(10'h3FF, frames, frames * 4);
    close_test(10'h3FF, 1'b1);

    // from the start of each window to the first beat of the first control frame that waited
    // for it
    foreach (worst[p]) begin
      worst[p] = 0;
      total[p] = 0;
      count[p] = 0;
    end
    foreach (env.scoreboard.gates.frames[i]) begin
      lub_gate_frame record;
      lub_gate_segment segment;
      longint t;
      longint start;
      record = env.scoreboard.gates.frames[i];
      if (record.queue % NumPrios != 7) continue;
      segment = env.model.gate[record.port].segment_at(record.present_cycle);
      if (segment.kind != GSEG_LIST) continue;
      t = env.tod.at(record.present_cycle);
      start = t - (t - segment.start) % segment.list.cycle_time;
      if (env.tod.at(record.in_cycle) >= start) continue;
      if (!first_delay[record.port].exists(start) || t - start < first_delay[record.port][start])
        first_delay[record.port][start] = t - start;
    end
    foreach (first_delay[p]) begin
      foreach (first_delay[p][start]) begin
        count[p]++;
        total[p] += first_delay[p][start];
        if (first_delay[p][start] > worst[p]) worst[p] = first_delay[p][start];
      end
    end
    foreach (worst[p]) begin
      $display("METRIC gate_window_first_beat_port%0d_worst_ns=%0d", p, worst[p]);
      $display("METRIC gate_window_first_beat_port%0d_mean_ns=%0d", p,
               count[p] > 0 ? total[p] / count[p] : 0);
      $display("METRIC gate_window_first_beat_port%0d_windows=%0d", p, count[p]);
    end
    $display("METRIC residence_worst_margin=%0d", env.scoreboard.bound_worst_margin);
    if (env.scoreboard.bound_checked == 0) fail("no control frame had its residence checked");
  endtask
endclass

// 9,216-byte frames at the last moment before a pending change that closes their gate, a base
// time in the past, and a backward step, on a 25G and a 100G port
class lub_test_gate_review_g1 extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  task last_moment(int port);
    start_list(port, 10000, '{8'hFE, 8'hFF}, '{GateOpSet, GateOpSet}, '{4000, 6000});
    wait_change(port);
    for (int k = 0; k < 6; k++) begin
      longint base;
      longint change;
      base = next_cycle_start(port, now() + 14000);
      list(port, base, 10000, '{8'hFE, 8'hFF}, '{GateOpSet, GateOpSet}, '{4000, 6000});
      change = env.model.gate[port].change_time;
      wait_tod(change - wire_ns(port, 9236) - ingress_ns(port, 9216) - 600 + 250 * k);
      send_to(port, 0, 9216);
      send_to(port, 5, 256);
      wait_change(port);
    end
  endtask

  // the reviewed case: an open old list, then gates 0 to 6 open for 100 ns and gate 7 alone for
  // 20 us, with the frame arriving just before the change, or right after a CONFIG_CHANGE with
  // a past base time
  task control_window(int port, bit past);
    for (int k = 0; k < 4; k++) begin
      longint change;
      start_list(port, 1000, '{8'hFF}, '{GateOpSet}, '{1000});
      wait_change(port);
      env.cycles(2000);
      if (past) begin
        list(port, now() - 5_000_000 - 777 * k, 20100, '{8'h7F, 8'h80}, '{GateOpSet, GateOpSet},
             '{100, 20000});
        send_to(port, 0, 9216);
      end else begin
        list(port, now() + 14000, 20100, '{8'h7F, 8'h80}, '{GateOpSet, GateOpSet}, '{100, 20000});
        change = env.model.gate[port].change_time;
        wait_tod(change - wire_ns(port, 9236) - ingress_ns(port, 9216) - 300 +
                 k * wire_ns(port, 9236) / 3);
        send_to(port, 0, 9216);
      end
      wait_change(port);
      env.cycles(1000);
    end
    start_list(port, 1000, '{8'hFF}, '{GateOpSet}, '{1000});
    wait_change(port);
  endtask

  // a backward step in an open entry, with 9,216-byte frames that just fit it
  task step_in_entry(int port);
    list(port, now() - 3_000_000, 6000, '{8'hFF, 8'h80}, '{GateOpSet, GateOpSet}, '{3000, 3000});
    wait_change(port);
    for (int i = 0; i < 6; i++) send_to(port, 0, 9216);
    env.cycles(4000);
    wait_tod(next_cycle_start(port, now()) + 1500);
    env.tod_step(-2000);
    wait_change(0);
    wait_change(8);
    env.cycles(8000);
  endtask

  task body();
    setup();
    foreach (env.driver[p]) env.driver[p].rate_percent = 100;
    env.gate_enable(0, 8'hFF);
    env.gate_enable(8, 8'hFF);
    last_moment(0);
    last_moment(8);
    control_window(0, 1'b0);
    control_window(8, 1'b0);
    control_window(0, 1'b1);
    control_window(8, 1'b1);
    step_in_entry(0);
    step_in_entry(8);

    // a base time far in the past
    list(0, now() - 123_456_789, 7000, '{8'h0F, 8'hF0}, '{GateOpSet, GateOpSet}, '{3500, 3500});
    list(8, now() - 987_654_321, 7000, '{8'h0F, 8'hF0}, '{GateOpSet, GateOpSet}, '{3500, 3500});
    wait_change(0);
    wait_change(8);
    random_to(0, 8'hFF, 20);
    random_to(8, 8'hFF, 40);
    env.cycles(4000);

    // a backward step under traffic restarts both lists
    env.tod_step(-25000);
    env.gate_read(0, GateOperState, unused_data);
    random_to(0, 8'hFF, 10);
    random_to(8, 8'hFF, 20);
    wait_change(0);
    wait_change(8);
    close_test(10'h101);
  endtask
endclass

// lossless queue 67 with a frame too long for its gate, a list change under it, and RATE lowered
// while it waits
class lub_test_gate_review_g2 extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    setup(8'h08);
    make_strict(8, 3);
    env.gate_enable(8, 8'hFF);

    // gate 3 open for 500 ns (6,250 bytes): a 9,216-byte frame is too long for it
    start_list(8, 2000, '{8'h08, 8'hF7}, '{GateOpSet, GateOpSet}, '{500, 1500});
    wait_change(8);
    send_to(8, 3, 9216);
    send_to(8, 3, 1000);
    send_to(8, 0, 9216);
    env.cycles(3000);

    // a list with a longer window, changed while a too-long frame waits behind a pause
    env.pause.set_bit(8, 3, 1'b1);
    send_to(8, 3, 9216);
    env.cycles(2000);
    start_list(8, 2000, '{8'h08, 8'hF7}, '{GateOpSet, GateOpSet}, '{1000, 1000});
    wait_change(8);
    env.pause.set_bit(8, 3, 1'b0);
    env.cycles(3000);

    // RATE lowered under a waiting frame: it leaves as an overrun
    env.pause.set_bit(8, 3, 1'b1);
    send_to(8, 3, 9216);
    send_to(8, 3, 9216);
    env.cycles(2000);
    env.write(gate_reg(8, GateRate), 'h6000);
    env.cycles(600);
    env.pause.set_bit(8, 3, 1'b0);
    env.cycles(6000);
    env.write(gate_reg(8, GateRate), 'hC800);
    random_to(8, 8'h09, 20);
    close_test(10'h100);
    env.expect_reg(gate_reg(8, GateEvents), 8, 8, "GATE_EVENTS.OVERRUN");
  endtask
endclass

// a preemptable 9,216-byte frame before a set-and-hold window, with the gate reopening at the
// release and without, and express bursts near the close of preemptable frames
class lub_test_gate_review_g3 extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  task sweep(int port, bit reopen);
    longint cycle_time;
    cycle_time = 8000;
    if (reopen) begin
      start_list(port, cycle_time, '{8'hFF, 8'hFD, 8'hFF}, '{GateOpSet, GateOpHold, GateOpRelease},
                 '{3000, 1000, 4000});
    end else begin
      start_list(port, cycle_time, '{8'hFF, 8'hFD, 8'hFD, 8'hFF},
                 '{GateOpSet, GateOpHold, GateOpRelease, GateOpSet}, '{3000, 1000, 1000, 3000});
    end
    wait_change(port);
    for (int k = 0; k < 8; k++) begin
      longint hold_start;
      hold_start = next_cycle_start(port, now() + 2 * cycle_time) + 3000;
      wait_tod(hold_start - wire_ns(port, 9236) - ingress_ns(port, 9216) - 200 + 150 * k);
      send_to(port, 1, 9216);

      // express frames that meet the preemptable frame near its close
      if (k % 2 == 1) begin
        env.cycles(int'(ingress_ns(port, 9216) * 2 / 5) + 200);
        for (int i = 0; i < 4; i++) send_to(port, 5, 64 + 300 * i);
      end
    end
    env.cycles(8000);
  endtask

  task body();
    setup();
    set_mac(10'h3FF, MAC_PREEMPT, 1, 1'b1);
    for (int p = 0; p < NumPorts; p++) set_preempt(p, 8'h02);
    foreach (env.driver[p]) env.driver[p].rate_percent = 100;
    foreach (env.monitor[p]) env.monitor[p].add_frag_size = 1;
    for (int p = 0; p < NumPorts; p++) begin
      if (p != 0 && p != 8) continue;
      env.gate_enable(p, 8'hFF);
      env.write(gate_reg(p, GateHoldAdvance), 500);
      env.write(gate_reg(p, GateHoldBytes), 512);
      env.write(gate_reg(p, GateAllowance), 384);
    end
    sweep(8, 1'b1);
    sweep(8, 1'b0);
    sweep(0, 1'b1);
    sweep(0, 1'b0);
    close_test(10'h101);
    expect_preemptable_frames(10'h101, 1'b0);
  endtask
endclass

// HOLD_ADVANCE 150 ns ahead of a set-and-hold entry behind an 800 ns set-and-release entry and a
// 100 ns set entry, with a cycle time that cuts the last entry under one clock, on every port
class lub_test_gate_review_g4 extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    setup();
    for (int p = 0; p < NumPorts; p++) set_preempt(p, 8'h7F);
    for (int p = 0; p < NumPorts; p++) begin
      env.driver[p].rate_percent = 60;
      env.gate_enable(p, 8'hFF);
      env.write(gate_reg(p, GateHoldAdvance), 150);
      env.write(gate_reg(p, GateAllowance), 256);
      start_list(p, 1902, '{8'hFF, 8'h7F, 8'h80, 8'h7F},
                 '{GateOpRelease, GateOpSet, GateOpHold, GateOpSet}, '{800, 100, 1000, 500});
    end
    for (int p = 0; p < NumPorts; p++) wait_change(p);
    env.traffic(10'h3FF, 30, 60);
    close_test(10'h3FF, 1'b1);
    for (int p = 0; p < NumPorts; p++) begin
      if (env.scoreboard.gates.edge_cycle[p].size() < 3)
        fail($sformatf("port %0d: hold never rose", p));
    end
  endtask
endclass

// a lossless strict priority 6 waits for its gate at 1,000 ns into the cycle, and a 9,216-byte
// priority 0 frame, open all the time, must not start just before it
class lub_test_gate_review_g5 extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    setup(8'h40);
    make_strict(0, 6);
    env.gate_enable(0, 8'hFF);
    start_list(0, 5000, '{8'hBF, 8'hFF}, '{GateOpSet, GateOpSet}, '{1000, 4000});
    wait_change(0);
    for (int k = 0; k < 10; k++) begin
      longint start;
      start = next_cycle_start(0, now() + 3 * 5000);
      wait_tod(start + 300 - ingress_ns(0, 512));
      send_to(0, 6, 512, NumRu);
      wait_tod(start + 900 - 80 * (k % 5) - ingress_ns(0, 9216) + 40 * k);
      send_to(0, 0, 9216, NumRu + 1);
    end
    close_test(10'h001);
    if (env.scoreboard.bound_checked < 10)
      fail($sformatf("%0d lossless frames had their residence checked, expected 10",
                     env.scoreboard.bound_checked));
  endtask
endclass

// a change to a base time in the future: RW* registers refused while pending, then the lists
// swap
class lub_test_gate_change_future extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    longint base;
    setup();
    foreach (env.driver[p]) env.driver[p].rate_percent = 70;
    for (int port = 0; port < NumPorts; port += 8) begin
      env.gate_enable(port, 8'h3C);
      env.gate_read_all(port);
      start_list(port, 4000, '{8'h0F, 8'hF0}, '{GateOpSet, GateOpSet}, '{2000, 2000});
      wait_change(port);
      base = now() + 60000 + 1234;
      list(port, base, 3000, '{8'h55, 8'hAA, 8'hFF}, '{GateOpSet, GateOpSet, GateOpSet},
           '{1000, 1000, 1000});
      if (env.model.gate[port].change_time != base)
        fail($sformatf("port %0d: change time %0d, base %0d", port,
                       env.model.gate[port].change_time, base));
      env.gate_write(port, GateAdminCycle, 5000);
      env.gate_write(port, GateEntryBase, 8'h01);
      env.gate_write(port, GateHoldAdvance, 40);
      env.gate_read_all(port);
      random_to(port, 8'hFF, 30);
      wait_change(port);
      env.gate_read_all(port);
    end
    close_test(10'h101);
  endtask
endclass

// base times in the past: the change time is the first cycle start after the lead
class lub_test_gate_change_past extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    setup();
    foreach (env.driver[p]) env.driver[p].rate_percent = 70;
    for (int i = 0; i < 3; i++) begin
      for (int port = 1; port < NumPorts; port += 8) begin
        env.gate_enable(port, 8'hFF);
        list(port, now() - 1000 - 7_777_777 * i, 3000 + 1111 * i, '{8'h33, 8'hCC},
             '{GateOpSet, GateOpSet}, '{1500, 1500 + 1111 * i});
        env.gate_read_all(port);
        random_to(port, 8'hFF, 12);
      end
      wait_change(1);
      wait_change(9);
    end
    close_test(10'h202);
  endtask
endclass

// each refusal of CONFIG_CHANGE in its order, its event and interrupt
class lub_test_gate_change_refused extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    int code;
    bit [31:0] data;
    setup();
    env.write(RegIrqEnable, 32'hF0);
    env.gate_list(2, now() + 50000, 1000, '{8'hFF, 8'h00}, '{GateOpSet, GateOpSet}, '{500, 500});
    env.gate_change(2, code, GATE_CODE_REFUSED_DISABLED);
    env.gate_enable(2, 8'hFF);
    env.gate_write(2, GateAdminLength, 0);
    env.gate_change(2, code, GATE_CODE_REFUSED_LENGTH);
    env.gate_write(2, GateAdminLength, 33);
    env.gate_change(2, code, GATE_CODE_REFUSED_LENGTH);
    env.gate_write(2, GateAdminLength, 2);
    env.gate_write(2, GateEntryBase + 12, 63);
    env.gate_change(2, code, GATE_CODE_REFUSED_INTERVAL);
    env.gate_write(2, GateEntryBase + 12, 64);
    env.gate_write(2, GateEntryBase + 20, 1);
    env.gate_write(2, GateAdminCycle, 63);
    env.gate_change(2, code, GATE_CODE_REFUSED_CYCLE);
    env.gate_read_all(2);
    env.poll_reg(RegIrqStatus, 32'h20, 32'h20, "IRQ_STATUS.GATE_REFUSED", 8);
    if (env.apb_vif.irq !== 1'b1) fail("irq_o low with GATE_REFUSED enabled");
    env.write_strobed(RegIrqStatus, 32'h20, 4'h1);
    env.gate_write(2, GateEvents, 2);
    env.gate_read(2, GateEvents, data);

    // every check passes: pending, and a second request is refused while it waits
    env.gate_write(2, GateAdminCycle, 1000);
    env.gate_change(2, code, GATE_CODE_PENDING);
    env.gate_write(2, GateAdminCycle, 2000);
    env.gate_write(2, GateEntryBase, 8'h0F);
    env.gate_change(2, code, GATE_CODE_REFUSED_PENDING);
    env.gate_read_all(2);
    wait_change(2);
    env.gate_read_all(2);

    // a step restart pending refuses a change too
    env.tod_step(-5000);
    env.gate_write(2, GateAdminLength, 1);
    env.gate_change(2, code, GATE_CODE_REFUSED_PENDING);
    env.gate_read_all(2);
    wait_change(2);
    random_to(2, 8'hFF, 10);
    close_test(10'h004);
    env.expect_reg(RegIrqStatus, 32'h70, 32'h70, "IRQ_STATUS gate events");
  endtask
endclass

// backward steps under traffic, with a list running, with a change pending and without a list
class lub_test_gate_step_back extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    setup();
    foreach (env.driver[p]) env.driver[p].rate_percent = 70;
    env.gate_enable(3, 8'hFF);
    env.gate_enable(9, 8'hFF);
    env.gate_enable(5, 8'h0F);
    list(3, now() - 10_000_000, 5000, '{8'h0F, 8'hF0}, '{GateOpSet, GateOpSet}, '{2500, 2500});
    list(9, now() - 10_000_000, 3000, '{8'hF0, 8'h0F}, '{GateOpSet, GateOpSet}, '{1000, 2000});
    wait_change(3);
    wait_change(9);
    random_to(3, 8'hFF, 20);
    random_to(9, 8'hFF, 40);
    random_to(5, 8'h0F, 10);
    env.cycles(3000);
    env.tod_step(-1_000_000);
    env.gate_read_all(3);
    env.gate_read_all(5);
    wait_change(3);
    wait_change(9);

    // a step while a change is pending gives it a new change time
    list(3, now() - 10_000_500, 4000, '{8'h3C, 8'hC3}, '{GateOpSet, GateOpSet}, '{2000, 2000});
    env.tod_step(-300_000);
    env.gate_read_all(3);
    random_to(3, 8'hFF, 10);
    wait_change(3);

    // a small step back, less than a cycle
    env.tod_step(-3);
    random_to(9, 8'hFF, 20);
    wait_change(9);

    // a step back past the base time: the gates keep their states until the base comes again
    env.stall_ok = 1'b1;
    list(9, now() + 16000, 3000, '{8'hF0, 8'h0F}, '{GateOpSet, GateOpSet}, '{1000, 2000});
    wait_change(9);
    env.tod_step(-30000);
    random_to(9, 8'hFF, 20);
    env.gate_read_all(9);
    wait_change(9);
    env.stall_ok = 1'b0;
    close_test(10'h228);
  endtask
endclass

// forward moves: under the step size they are ordinary, past it they restart the list
class lub_test_gate_step_forward extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    setup();
    foreach (env.driver[p]) env.driver[p].rate_percent = 70;
    env.gate_enable(4, 8'hFF);
    env.gate_enable(8, 8'hFF);
    start_list(4, 4000, '{8'h0F, 8'hF0}, '{GateOpSet, GateOpSet}, '{2000, 2000});
    start_list(8, 3000, '{8'hAA, 8'h55}, '{GateOpSet, GateOpSet}, '{1500, 1500});
    wait_change(4);
    wait_change(8);
    random_to(4, 8'hFF, 20);
    random_to(8, 8'hFF, 40);
    env.tod_step(40);
    env.cycles(1000);
    env.gate_read(4, GateOperState, unused_data);
    env.tod_step(100);
    env.gate_read(4, GateOperState, unused_data);
    wait_change(4);
    wait_change(8);

    // sized, since Verilator keeps an unsized literal above 2**31 - 1 at 32 bits and reads it
    // as a negative int
    env.tod_step(64'd3_000_000_000);
    random_to(8, 8'hFF, 20);
    wait_change(4);
    wait_change(8);

    // a servo that runs the clock 50 ppm fast and then slow
    env.tod_rate(50_000);
    random_to(4, 8'hFF, 10);
    env.cycles(4000);
    env.tod_rate(-50_000);
    random_to(8, 8'hFF, 10);
    close_test(10'h110);
  endtask
endclass

// a cycle time shorter than the list (cut entries) and longer than it (last entry extended)
class lub_test_gate_cycle_overrun_underrun extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    setup();
    foreach (env.driver[p]) env.driver[p].rate_percent = 70;
    env.gate_enable(1, 8'hFF);
    env.gate_enable(9, 8'hFF);
    start_list(1, 5000, '{8'h0F, 8'hF0, 8'h3C, 8'hC3}, '{GateOpSet, GateOpSet, GateOpSet, GateOpSet},
               '{2000, 2500, 1000, 1000});
    start_list(9, 4000, '{8'h0F, 8'hF0}, '{GateOpSet, GateOpSet}, '{1000, 1000});
    wait_change(1);
    wait_change(9);
    env.gate_read_all(1);
    env.gate_read_all(9);
    random_to(1, 8'hFF, 30);
    random_to(9, 8'hFF, 60);
    env.cycles(20000);
    start_list(1, 4501, '{8'hF0, 8'h0F, 8'hFF}, '{GateOpSet, GateOpSet, GateOpSet},
               '{4000, 500, 2000});
    start_list(9, 2001, '{8'hFF, 8'h0F}, '{GateOpSet, GateOpSet}, '{64, 64});
    wait_change(1);
    wait_change(9);
    random_to(1, 8'hFF, 30);
    random_to(9, 8'hFF, 60);
    close_test(10'h202);
  endtask
endclass

// gates whose longest open run is too short: frames start as overruns, counted, never dropped
class lub_test_gate_too_long extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    setup();
    foreach (env.driver[p]) env.driver[p].rate_percent = 70;
    env.gate_enable(2, 8'hFF);
    env.gate_enable(8, 8'hFF);
    start_list(2, 4000, '{8'h01, 8'hFE}, '{GateOpSet, GateOpSet}, '{1000, 3000});
    start_list(8, 2000, '{8'h01, 8'hFE}, '{GateOpSet, GateOpSet}, '{300, 1700});
    wait_change(2);
    wait_change(8);
    env.gate_read_all(2);
    env.gate_read_all(8);
    for (int i = 0; i < 6; i++) begin
      send_to(2, 0, 9216);
      send_to(2, 0, 2000);
      send_to(8, 0, 9216);
      send_to(8, 0, 4000);
      send_to(8, 1, 9216);
    end
    env.cycles(20000);
    env.write(gate_reg(8, GateAllowance), 1000);
    random_to(8, 8'h03, 20);
    close_test(10'h104);
  endtask
endclass

// RATE lowered until frames are too long, RATE 0 taken as 1 B/4096 ns, then restored
class lub_test_gate_rate_too_long extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    setup();
    foreach (env.driver[p]) env.driver[p].rate_percent = 70;
    env.gate_enable(9, 8'hFF);
    start_list(9, 4000, '{8'h0F, 8'hF0}, '{GateOpSet, GateOpSet}, '{2000, 2000});
    wait_change(9);
    random_to(9, 8'hFF, 30);
    env.cycles(5000);
    env.write(gate_reg(9, GateRate), 'h2000);
    random_to(9, 8'hFF, 30);
    env.cycles(10000);
    env.write(gate_reg(9, GateRate), 0);
    random_to(9, 8'hFF, 10, 64, 512);
    env.cycles(10000);
    env.gate_read_all(9);
    env.write(gate_reg(9, GateRate), 'hC800);
    random_to(9, 8'hFF, 30);
    close_test(10'h200);
  endtask
endclass

// pauses beside gates: a paused queue whose gate opens, and a pause released while its gate is
// closed
class lub_test_gate_pause extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    setup();
    foreach (env.driver[p]) env.driver[p].rate_percent = 70;
    env.gate_enable(8, 8'hFF);
    env.gate_enable(0, 8'hFF);
    start_list(8, 4000, '{8'h0F, 8'hF0}, '{GateOpSet, GateOpSet}, '{2000, 2000});
    start_list(0, 6000, '{8'h0F, 8'hF0}, '{GateOpSet, GateOpSet}, '{3000, 3000});
    wait_change(8);
    wait_change(0);
    env.pause.set(8, 8'h05);
    env.pause.set(0, 8'h50);
    random_to(8, 8'hFF, 40);
    random_to(0, 8'hFF, 20);
    env.cycles(6000);
    env.pause.set(8, 8'h00);
    env.cycles(3000);
    env.pause.set(0, 8'h00);
    random_to(8, 8'hFF, 20);
    random_to(0, 8'hFF, 10);
    close_test(10'h101);
  endtask
endclass

// hold on both streams with ACTIVE set, HOLD_BYTES, and ACTIVE cleared under a running list
class lub_test_gate_preempt_hold extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    setup();
    set_preempt(8, 8'h0F);
    set_preempt(1, 8'h0F);
    foreach (env.driver[p]) env.driver[p].rate_percent = 80;
    for (int p = 1; p < NumPorts; p += 7) begin
      env.gate_enable(p, 8'hFF);
      env.write(gate_reg(p, GateHoldAdvance), 300);
      env.write(gate_reg(p, GateHoldBytes), 256);
      env.write(gate_reg(p, GateAllowance), 256);
      start_list(p, 6000, '{8'hFF, 8'hF0, 8'hFF, 8'hF0, 8'hFF},
                 '{GateOpSet, GateOpHold, GateOpRelease, GateOpHold, GateOpRelease},
                 '{2000, 1000, 1500, 500, 1000});
    end
    wait_change(1);
    wait_change(8);
    random_to(1, 8'hFF, 40);
    random_to(8, 8'hFF, 80);
    env.cycles(30000);
    set_preempt(8, 8'h0F, 1'b0);
    random_to(8, 8'hFF, 20);
    env.cycles(10000);
    set_preempt(8, 8'h0F, 1'b1);
    env.write(gate_reg(8, GateHoldAdvance), 1200);
    random_to(8, 8'hFF, 20);
    close_test(10'h102);
    expect_preemptable_frames(10'h102, 1'b0);
  endtask
endclass

// a flow moved between priorities whose gates differ, under a running list
class lub_test_gate_remap extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    bit accepted;
    setup();
    foreach (env.driver[p]) env.driver[p].rate_percent = 70;
    env.gate_enable(2, 8'hFF);
    start_list(2, 4000, '{8'h0F, 8'hF0}, '{GateOpSet, GateOpSet}, '{2000, 2000});
    wait_change(2);
    for (int i = 0; i < 40; i++) send_to(2, 1, $urandom_range(9216, 64));
    env.cycles(2000);
    env.remap(NumRu, 'h0A00 + 8 * 2 + 1, 8 * 2 + 6, 6, accepted);
    if (!accepted) fail("remap refused");
    for (int i = 0; i < 40; i++) send_to(2, 1, $urandom_range(9216, 64));
    env.cycles(8000);
    env.remap(NumRu, 'h0A00 + 8 * 2 + 1, 8 * 2 + 1, 1, accepted);
    for (int i = 0; i < 20; i++) send_to(2, 1, $urandom_range(9216, 64));
    close_test(10'h004);
  endtask
endclass

// a port drained by a commit while frames wait for closed gates
class lub_test_gate_drain extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    int error;
    setup();
    env.gate_enable(8, 8'hFF);
    start_list(8, 20000, '{8'h01, 8'hFE}, '{GateOpSet, GateOpSet}, '{1000, 19000});
    wait_change(8);
    for (int i = 0; i < 8; i++) send_to(8, 0, 9216, 2 * (i % 4));
    env.cycles(6000);
    env.write(RegPortEnable, 10'h2FF);
    env.commit(10'h100, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    for (int q = 64; q < 72; q++) env.scoreboard.flush_queue(q);
    env.wait_drivers_idle();
    env.cycles(2000);
    for (int q = 64; q < 72; q++) env.scoreboard.flush_queue(q);
    env.expect_reg(queue_reg(64, QueueDepth), 0, '1, "QUEUE_DEPTH of queue 64 after the drain");
    env.write(RegPortEnable, 10'h3FF);
    env.commit_and_wait(10'h100);
    random_to(8, 8'hFF, 20);
    close_test(10'h100);
  endtask
endclass

// ENABLE cleared under a running list and with a change pending, then set again
class lub_test_gate_enable_toggle extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    setup();
    foreach (env.driver[p]) env.driver[p].rate_percent = 70;
    env.gate_enable(6, 8'h0F);
    random_to(6, 8'hFF, 10);
    env.cycles(4000);
    start_list(6, 4000, '{8'h0F, 8'hF0}, '{GateOpSet, GateOpSet}, '{2000, 2000});
    wait_change(6);
    random_to(6, 8'hFF, 10);
    env.cycles(3000);
    env.gate_enable(6, 8'hFF, 1'b0);
    env.gate_read_all(6);
    random_to(6, 8'hFF, 10);
    env.cycles(3000);
    env.gate_enable(6, 8'hF0);
    env.gate_read_all(6);
    start_list(6, 3000, '{8'h3C, 8'hC3}, '{GateOpSet, GateOpSet}, '{1500, 1500});
    env.gate_enable(6, 8'hF0, 1'b0);
    env.gate_read_all(6);
    env.gate_enable(6, 8'hFF);
    start_list(6, 3000, '{8'h3C, 8'hC3}, '{GateOpSet, GateOpSet}, '{1500, 1500});
    wait_change(6);
    random_to(6, 8'hFF, 10);
    close_test(10'h040);
  endtask
endclass

// a core reset under running lists clears every gate register and drives hold low
class lub_test_gate_reset_core extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] data;
    bit error;
    bit aborted;
    setup();
    set_preempt(8, 8'h0F);
    env.gate_enable(8, 8'hFF);
    env.gate_enable(0, 8'hFF);
    env.write(gate_reg(8, GateHoldAdvance), 200);
    start_list(8, 3000, '{8'hF0, 8'hFF}, '{GateOpHold, GateOpRelease}, '{1000, 2000});
    start_list(0, 3000, '{8'h0F, 8'hF0}, '{GateOpSet, GateOpSet}, '{1500, 1500});
    wait_change(8);
    wait_change(0);
    random_to(8, 8'hFF, 40);
    env.cycles(3000);

    env.ctrl_vif.rst_n <= 1'b0;
    @(posedge env.ctrl_vif.clk);
    env.scoreboard.core_reset();
    env.flush_drivers();
    env.cycles(12);
    env.ctrl_vif.rst_n <= 1'b1;
    env.epoch = 0;
    @(posedge env.apb_vif.pclk);
    env.apb.transfer(1'b1, gate_reg(8, GateCtrl), 32'h1, 4'hF, data, error, aborted);
    if (!error) fail("a gate write before INIT_DONE completed without PSLVERR");
    env.wait_init();
    if (env.port_vif[8].hold !== 1'b0) fail("hold of port 8 high after the core reset");
    env.gate_read_all(8);
    env.gate_read_all(0);
    env.wait_drivers_idle();
    env.apply_plan(env.plan);
    env.gate_enable(8, 8'hFF);
    start_list(8, 3000, '{8'h0F, 8'hF0}, '{GateOpSet, GateOpSet}, '{1500, 1500});
    wait_change(8);
    random_to(8, 8'hFF, 20);
    close_test(10'h101);
  endtask
endclass

// a register reset alone leaves the lists running, and an access in its first cycle works
class lub_test_gate_reset_reg extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] data;
    bit error;
    bit aborted;
    bit [31:0] expected;
    bit [31:0] mask;
    setup();
    env.gate_enable(9, 8'hFF);
    start_list(9, 4000, '{8'h0F, 8'hF0}, '{GateOpSet, GateOpSet}, '{2000, 2000});
    wait_change(9);
    random_to(9, 8'hFF, 40);
    env.cycles(2000);
    env.apb_vif.presetn <= 1'b0;
    repeat (4) @(posedge env.apb_vif.pclk);
    env.apb.transfer(1'b0, gate_reg(9, GateOperCycle), 0, 4'h0, data, error, aborted, 1'b1);
    void'(env.model.gate[9].predict(GateOperCycle, cycle_count, cycle_count, expected, mask));
    if (aborted || error || data != expected) begin
      fail($sformatf("OPER_CYCLE of port 9 in the first cycle after the register reset: %h error %0d, expected %h",
                     data, error, expected));
    end
    env.gate_read_all(9);
    random_to(9, 8'hFF, 20);
    close_test(10'h200);
  endtask
endclass

function automatic lub_test make_gate_test(string name, lub_env env);
  lub_test_gate_smoke gate_smoke;
  lub_test_throughput_gates_open throughput_gates_open;
  lub_test_gate_windows_full_load gate_windows_full_load;
  lub_test_gate_review_g1 gate_review_g1;
  lub_test_gate_review_g2 gate_review_g2;
  lub_test_gate_review_g3 gate_review_g3;
  lub_test_gate_review_g4 gate_review_g4;
  lub_test_gate_review_g5 gate_review_g5;
  lub_test_gate_change_future gate_change_future;
  lub_test_gate_change_past gate_change_past;
  lub_test_gate_change_refused gate_change_refused;
  lub_test_gate_step_back gate_step_back;
  lub_test_gate_step_forward gate_step_forward;
  lub_test_gate_cycle_overrun_underrun gate_cycle_overrun_underrun;
  lub_test_gate_too_long gate_too_long;
  lub_test_gate_rate_too_long gate_rate_too_long;
  lub_test_gate_pause gate_pause;
  lub_test_gate_preempt_hold gate_preempt_hold;
  lub_test_gate_remap gate_remap;
  lub_test_gate_drain gate_drain;
  lub_test_gate_enable_toggle gate_enable_toggle;
  lub_test_gate_reset_core gate_reset_core;
  lub_test_gate_reset_reg gate_reset_reg;
  case (name)
    "gate_smoke": begin
      gate_smoke = new(env);
      return gate_smoke;
    end
    "throughput_gates_open": begin
      throughput_gates_open = new(env);
      return throughput_gates_open;
    end
    "gate_windows_full_load": begin
      gate_windows_full_load = new(env);
      return gate_windows_full_load;
    end
    "gate_review_g1": begin
      gate_review_g1 = new(env);
      return gate_review_g1;
    end
    "gate_review_g2": begin
      gate_review_g2 = new(env);
      return gate_review_g2;
    end
    "gate_review_g3": begin
      gate_review_g3 = new(env);
      return gate_review_g3;
    end
    "gate_review_g4": begin
      gate_review_g4 = new(env);
      return gate_review_g4;
    end
    "gate_review_g5": begin
      gate_review_g5 = new(env);
      return gate_review_g5;
    end
    "gate_change_future": begin
      gate_change_future = new(env);
      return gate_change_future;
    end
    "gate_change_past": begin
      gate_change_past = new(env);
      return gate_change_past;
    end
    "gate_change_refused": begin
      gate_change_refused = new(env);
      return gate_change_refused;
    end
    "gate_step_back": begin
      gate_step_back = new(env);
      return gate_step_back;
    end
    "gate_step_forward": begin
      gate_step_forward = new(env);
      return gate_step_forward;
    end
    "gate_cycle_overrun_underrun": begin
      gate_cycle_overrun_underrun = new(env);
      return gate_cycle_overrun_underrun;
    end
    "gate_too_long": begin
      gate_too_long = new(env);
      return gate_too_long;
    end
    "gate_rate_too_long": begin
      gate_rate_too_long = new(env);
      return gate_rate_too_long;
    end
    "gate_pause": begin
      gate_pause = new(env);
      return gate_pause;
    end
    "gate_preempt_hold": begin
      gate_preempt_hold = new(env);
      return gate_preempt_hold;
    end
    "gate_remap": begin
      gate_remap = new(env);
      return gate_remap;
    end
    "gate_drain": begin
      gate_drain = new(env);
      return gate_drain;
    end
    "gate_enable_toggle": begin
      gate_enable_toggle = new(env);
      return gate_enable_toggle;
    end
    "gate_reset_core": begin
      gate_reset_core = new(env);
      return gate_reset_core;
    end
    "gate_reset_reg": begin
      gate_reset_reg = new(env);
      return gate_reset_reg;
    end
    default: return null;
  endcase
endfunction
