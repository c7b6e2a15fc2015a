// helpers of the tests of both egress streams
class lub_test_preempt extends lub_test_more;
  function new(lub_env env);
    super.new(env);
    env.check_txp = 1'b1;
  endfunction

  task set_preempt(int port, bit [7:0] mask, bit active = 1'b1);
    env.write(preempt_reg(port, PreemptCfg), {23'd0, active, mask});
  endtask

  function void set_mac(bit [9:0] ports, mac_mode_e mode, int add_frag_size = 0,
                        bit line_rate = 1'b1);
    for (int p = 0; p < NumPorts; p++) begin
      if (!ports[p]) continue;
      env.monitor[p].mode = mode;
      env.monitor[p].add_frag_size = add_frag_size;
      env.monitor[p].line_rate = line_rate;
    end
  endfunction

  // a frame of the port's preemptable stream is open with at least the given bytes taken
  task wait_preempt_bytes(int port, int bytes, int id = -1, int limit = 20000);
    longint start;
    start = cycle_count;
    while (cycle_count - start < limit) begin
      lub_stream_sink sink;
      sink = env.monitor[port].preempt;
      if (sink.data.size() >= bytes && sink.data.size() >= 12 &&
          (id < 0 || {sink.data[8], sink.data[9], sink.data[10], sink.data[11]} == id))
        return;
      env.cycles(1);
    end
    fail($sformatf("no frame%s open on the preemptable stream of port %0d with %0d bytes taken within %0d cycles",
                   id < 0 ? "" : $sformatf(" %0d", id), port, bytes, limit));
  endtask

  // both streams of one of the ports are in the middle of a frame
  task wait_both_busy(bit [9:0] ports, output int port, input int limit = 20000);
    longint start;
    start = cycle_count;
    port  = -1;
    while (cycle_count - start < limit) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (ports[p] && env.monitor[p].express.beats > 0 && env.monitor[p].preempt.beats > 0) begin
          port = p;
          return;
        end
      end
      env.cycles(1);
    end
    fail($sformatf("no port of %h had both streams busy within %0d cycles", ports, limit));
  endtask

  function void expect_preemptable_frames(bit [9:0] ports, bit preempted = 1'b1);
    for (int p = 0; p < NumPorts; p++) begin
      if (!ports[p]) continue;
      $display("METRIC preempt_port%0d_frames=%0d", p, env.monitor[p].preempt.frames_seen);
      $display("METRIC preempt_port%0d_preemptions=%0d", p, env.monitor[p].preemptions);
      if (env.monitor[p].preempt.frames_seen == 0)
        fail($sformatf("port %0d sent no frame on its preemptable stream", p));
      if (preempted && env.monitor[p].preemptions == 0)
        fail($sformatf("the MAC of port %0d never preempted a frame", p));
    end
  endfunction

  // frames of a flow: ids in the order they were put
  function lub_frame put_frame(lub_flow flow, int size);
    lub_frame frame;
    frame = flow_frame(flow, size);
    env.driver[flow.port].put(frame);
    return frame;
  endfunction

  // lossless class 7 in strict queue 71 of DU port 8, lossy priorities 0 to 3 beside it, from
  // the RU ports
  task plan_lossless_uplink();
    for (int p = 0; p < NumRu; p++) begin
      for (int c = 0; c < 4; c++) begin
        env.add_flow(make_flow(p, 1'b0, 0, 1'b1, c, KIND_UNICAST, 64 + c, c, 0, 3));
      end
      env.add_flow(make_flow(p, 1'b0, 0, 1'b1, 7, KIND_UNICAST, 71, 7, 0, 1));
    end
    env.write(RegLosslessClasses, 32'h80);
    env.write(RegResv, 2048);
    env.write(queue_reg(71, QueueCfg), 32'h61);
    env.apply_plan(env.plan);
    wait_carved();
  endtask

  // lossless frames of strict queue 71 among preemptable lossy frames on DU port 8, with the
  // residence bound and MAC time; the mask of priority 7 is set under load
  task lossless_under_load(int rounds = 40);
    int checked;
    checked = env.scoreboard.bound_checked;
    set_preempt(8, 8'h0F);
    for (int i = 0; i < rounds; i++) begin
      for (int p = 0; p < 4; p++) begin
        void'(put_frame(env.plan[5*p+(i+p)%4], i % 5 == 0 ? 9216 : $urandom_range(64, 4000)));
      end
      if (i % 2 == 0) void'(put_frame(env.plan[5*(4+i%4)+4], $urandom_range(64, 600)));
      if (i == rounds / 2) set_preempt(8, 8'hFF);
      env.cycles(300);
    end
    env.drain();
    $display("METRIC preempt_bound_checked=%0d", env.scoreboard.bound_checked - checked);
    $display("METRIC preempt_bound_worst_margin=%0d", env.scoreboard.bound_worst_margin);
    if (env.scoreboard.bound_checked - checked < rounds / 4) begin
      fail($sformatf("only %0d lossless frames were checked against the residence bound",
                     env.scoreboard.bound_checked - checked));
    end
    expect_no_lossless_drops();
  endtask

  function void report_macs();
    foreach (env.monitor[p]) env.monitor[p].report();
    $display("METRIC stream_checked=%0d", env.scoreboard.stream_checked);
  endfunction
endclass

// flow 0x0100 of RU port 0 is remapped from preemptable queue 65 to preemptable queue 66 of
// DU port 8 while express traffic stalls its last old frame; a PREEMPT write then moves queue 66
// to express. The new frames must wait for the old frame to end on the wire.
class lub_test_pre_remap_stall extends lub_test_preempt;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    lub_flow flow;
    lub_flow express[3];
    lub_frame old_frames[$];
    lub_frame new_frames[$];
    int error;
    flow = make_flow(0, 1'b1, 'h0100, 1'b1, 1, KIND_UNICAST, 65, 1);
    env.add_flow(flow);
    for (int p = 1; p < 4; p++) begin
      express[p-1] = make_flow(p, 1'b0, 0, 1'b1, 6, KIND_UNICAST, 70, 6);
      env.add_flow(express[p-1]);
    end
    env.apply_plan(env.plan);
    set_preempt(8, 8'h06);
    set_mac(10'h100, MAC_PREEMPT, 0, 1'b1);

    // express load of three RU ports throughout
    fork
      load(10'h00E);
    join_none
    for (int i = 0; i < 6; i++) old_frames.push_back(put_frame(flow, i == 5 ? 9216 : 1518));
    wait_preempt_bytes(8, 1024, old_frames[$].id, 40000);

    // The MAC holds the preemptable tready low until an express frame preempts the last old
    // frame, and then keeps the wire with express traffic until the new frames have had time to
    // reach the port. Without the hold the old frame often ended before the next express frame
    // of the random load arrived, or before the new frames reached the port.
    env.monitor[8].preempt_ready_percent = 0;
    begin
      longint start;
      start = cycle_count;
      while (!(env.monitor[8].sending == WIRE_EXPRESS && env.monitor[8].preempt_open &&
               env.monitor[8].preempt.identified) && cycle_count - start < 20000) begin
        env.cycles(1);
      end
      if (env.monitor[8].sending != WIRE_EXPRESS || !env.monitor[8].preempt_open)
        fail("the last old frame of the flow was never preempted by express traffic");
      $display("METRIC pre_remap_stall_preempted_at=%0d bytes=%0d", cycle_count,
               env.monitor[8].preempt.data.size());
    end
    env.monitor[8].resume_hold = 1'b1;
    env.monitor[8].preempt_ready_percent = 100;
    env.stage_flow(0, 'h0100, KIND_UNICAST, 66, 2, 0, error);
    env.commit(10'h001, error, COMMIT_OK);
    set_preempt(8, 8'h02);
    for (int i = 0; i < 6; i++) new_frames.push_back(put_frame(flow, 64 + 200 * i));
    env.wait_applied(env.epoch);
    env.check_cross(0);
    while (!env.driver[0].idle()) env.cycles(16);
    env.cycles(2000);
    if (env.scoreboard.end_of.exists(old_frames[$].id))
      fail("the last old frame of the flow ended while the MAC held it");
    env.monitor[8].resume_hold = 1'b0;
    loading = 1'b0;
    env.wait_drivers_idle();
    env.drain();
    begin
      longint old_end;
      longint new_start;
      old_end   = env.scoreboard.end_of.exists(old_frames[$].id) ? env.scoreboard.end_of[old_frames[$].id] : -1;
      new_start = env.scoreboard.start_of.exists(new_frames[0].id) ? env.scoreboard.start_of[new_frames[0].id] : -1;
      $display("METRIC pre_remap_stall_old_end=%0d new_start=%0d", old_end, new_start);
      if (old_end < 0 || new_start < 0) fail("the last old or the first new frame of the flow was not sent");
      else if (new_start <= old_end)
        fail($sformatf("frame %0d of the remapped flow started at %0d, before frame %0d ended at %0d",
                       new_frames[0].id, new_start, old_frames[$].id, old_end));
    end
    expect_preemptable_frames(10'h100);
    report_macs();
    env.check_counters(10'h3FF, env.queues_of(10'h100));
    env.check_empty(env.queues_of(10'h100));
  endtask
endclass

// the MAC of RU port 0 takes the last beat of a preemptable frame F1 of queue 2 early while
// an express frame of queue 5 arrives; queue 2 is then moved to express, and its next frame F2
// must not pass F1
class lub_test_pre_early_last extends lub_test_preempt;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    lub_flow first;
    lub_flow other;
    first = make_flow(8, 1'b0, 0, 1'b1, 2, KIND_UNICAST, 2, 2);
    other = make_flow(9, 1'b0, 0, 1'b1, 5, KIND_UNICAST, 5, 5);
    env.add_flow(first);
    env.add_flow(other);
    env.apply_plan(env.plan);
    set_mac(10'h001, MAC_EARLY_LAST, 0, 1'b1);
    for (int i = 0; i < 8; i++) begin
      lub_frame f1;
      lub_frame f2;
      set_preempt(0, 8'h04);
      f1 = put_frame(first, 9216 - 1000 * i);
      wait_preempt_bytes(0, 128 * (i + 1), f1.id, 5000);
      void'(put_frame(other, 1518));

      // the write comes soon after the express frame, later, or after F1's last beat was taken
      if (i % 3 == 1) begin
        longint start;
        start = cycle_count;
        while (env.monitor[0].preempt_open && cycle_count - start < 5000) env.cycles(1);
      end else begin
        env.cycles(i % 3 == 0 ? 4 : 200);
      end
      set_preempt(0, 8'h00);
      f2 = put_frame(first, 64 + 100 * i);
      env.drain(40000);
      if (!env.scoreboard.end_of.exists(f1.id) || !env.scoreboard.start_of.exists(f2.id)) begin
        fail($sformatf("round %0d: frame %0d or %0d was not sent", i, f1.id, f2.id));
      end else if (env.scoreboard.start_of[f2.id] <= env.scoreboard.end_of[f1.id]) begin
        fail($sformatf("round %0d: F2 (frame %0d) started at %0d, before F1 (frame %0d) ended at %0d",
                       i, f2.id, env.scoreboard.start_of[f2.id], f1.id, env.scoreboard.end_of[f1.id]));
      end
    end
    $display("METRIC pre_early_last_count=%0d", env.monitor[0].early_lasts);
    if (env.monitor[0].early_lasts == 0) fail("the MAC never took a last beat early");
    expect_preemptable_frames(10'h001, 1'b0);
    report_macs();
    env.check_counters(10'h301, env.queues_of(10'h001));
    env.check_empty(env.queues_of(10'h001));
  endtask
endclass

// PREEMPT sets the mask bit of strict queue 71's priority under load, with the residence
// check; then a pause of lossless preemptable priority 1 on DU port 8 must not hold back
// lossless preemptable priority 2
class lub_test_pre_strict_pause extends lub_test_preempt;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    longint earlier;
    longint during;
    longint offered;
    int count;
    plan_lossless_uplink();
    set_mac(10'h100, MAC_PREEMPT, 0, 1'b1);
    lossless_under_load();

    // lossless priority 1 paused, lossless priority 2 flows beside it on the preemptable stream
    env.stall_ok = 1'b1;
    env.write(RegLosslessClasses, 32'h86);
    set_preempt(8, 8'h06);
    env.pause.set(8, 8'h02);
    env.cycles(50);
    earlier = env.scoreboard.queue_frames[66];
    count = 0;
    for (int i = 0; i < 30; i++) begin
      for (int p = 0; p < 4; p++) begin
        void'(put_frame(env.plan[5*p+1], $urandom_range(64, 3000)));
        void'(put_frame(env.plan[5*p+2], $urandom_range(64, 3000)));
        count++;
      end
      env.cycles(200);
    end
    env.wait_drivers_idle();
    env.cycles(2000);
    during = env.scoreboard.queue_frames[66] - earlier;
    offered = count;
    $display("METRIC pre_pause_other_sent=%0d of %0d", during, offered);
    if (during * 10 < offered * 9) begin
      fail($sformatf("queue 66 sent %0d of its %0d frames while priority 1 was paused", during,
                     offered));
    end
    if (env.scoreboard.queue_frames[65] == 0) $display("queue 65 has sent nothing so far");
    env.pause.set(8, 8'h00);
    env.stall_ok = 1'b0;
    env.drain();
    expect_preemptable_frames(10'h100);
    report_macs();
    env.check_counters(10'h3FF, env.queues_of(10'h100));
    env.check_empty(env.queues_of(10'h100));
  endtask
endclass

// the MAC without preemption, or with addFragSize 3, and the residence bound with MAC time
class lub_test_pre_mac_modes extends lub_test_preempt;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    string mode;
    int fragment;
    if (!$value$plusargs("MAC_MODE=%s", mode)) mode = "preempt";
    if (!$value$plusargs("ADD_FRAG=%d", fragment)) fragment = 0;
    plan_lossless_uplink();
    set_mac(10'h100, mode == "none" ? MAC_NO_PREEMPT : MAC_PREEMPT, fragment, 1'b1);
    lossless_under_load(60);
    $display("METRIC pre_mac_express_held=%0d", env.monitor[8].express_hold);
    if (mode == "none") begin
      if (env.monitor[8].preemptions != 0) fail("the MAC preempted in its mode without preemption");
      if (env.monitor[8].express_hold == 0) fail("no express beat waited for a preemptable frame");
      expect_preemptable_frames(10'h100, 1'b0);
    end else begin
      expect_preemptable_frames(10'h100);
    end
    report_macs();
    env.check_counters(10'h3FF, env.queues_of(10'h100));
    env.check_empty(env.queues_of(10'h100));
  endtask
endclass

// a commit names RU port 0 while a 9,216-byte preemptable frame there is preempted by a
// 9,216-byte express frame under express load; then port 0 is drained
class lub_test_pre_commit_25g extends lub_test_preempt;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    lub_flow preemptable;
    lub_flow express;
    lub_frame long_frame;
    int error;
    longint start;
    preemptable = make_flow(8, 1'b0, 0, 1'b1, 1, KIND_UNICAST, 1, 1);
    express = make_flow(9, 1'b0, 0, 1'b1, 6, KIND_UNICAST, 6, 6);
    env.add_flow(preemptable);
    env.add_flow(express);
    env.add_flow(make_flow(0, 1'b0, 0, 1'b1, 3, KIND_UNICAST, 67, 3));
    env.apply_plan(env.plan);
    set_preempt(0, 8'h02);
    set_mac(10'h001, MAC_PREEMPT, 0, 1'b1);
    env.stall_ok = 1'b1;

    long_frame = put_frame(preemptable, 9216);
    wait_preempt_bytes(0, 512, long_frame.id);
    for (int i = 0; i < 5; i++) void'(put_frame(express, 9216));
    start = cycle_count;
    while (!(env.monitor[0].preemptions > 0 && env.monitor[0].preempt_open &&
             env.monitor[0].express.beats > 0) && cycle_count - start < 5000) begin
      env.cycles(1);
    end
    if (env.monitor[0].preemptions == 0) fail("the long preemptable frame was never preempted");

    // the commit names port 0 with an entry of its ingress
    env.stage_pcp(0, 3, KIND_UNICAST, 68, 4, 0, error);
    env.commit(10'h001, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    env.check_cross(0);
    $display("METRIC pre_commit_25g_cross=%0d", env.last_cross_time[0]);

    // drain of port 0 with frames queued behind the open ones
    for (int i = 0; i < 3; i++) begin
      void'(put_frame(preemptable, 9216));
      void'(put_frame(express, 9216));
    end
    env.cycles(200);
    env.write(RegPortEnable, 10'h3FE);
    env.commit(10'h001, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    start = cycle_count;
    while (!env.monitor[0].idle() && cycle_count - start < 5000) env.cycles(1);
    for (int q = 0; q < NumPrios; q++) env.scoreboard.flush_queue(q);
    env.read_cross_times();
    $display("METRIC pre_commit_25g_drain_cross=%0d", env.last_cross_time[0]);
    if (env.last_cross_time[0] > 1300)
      fail($sformatf("port 0 crossed %0d cycles after the drain commit", env.last_cross_time[0]));
    if (env.monitor[0].express.aborted + env.monitor[0].preempt.aborted != 0)
      fail("the drain cut a frame on port 0");
    env.wait_drivers_idle();
    env.cycles(1000);
    for (int q = 0; q < NumPrios; q++) env.scoreboard.flush_queue(q);
    env.stall_ok = 1'b0;
    env.drain();
    env.check_empty(env.queues_of(10'h001));
    expect_preemptable_frames(10'h001);
    report_macs();
    env.write(RegPortEnable, 10'h3FF);
    env.commit_and_wait(10'h001);
    env.check_counters(10'h301, env.queues_of(10'h001));
  endtask
endclass

// both streams of every port under random traffic at line rate, with the 100G ports carrying
// their offered load over the window
class lub_test_pre_throughput extends lub_test_throughput;
  function new(lub_env env);
    super.new(env);
    env.check_txp = 1'b1;
  endfunction

  // every RU port gets downlink priorities r and r + 1, of which r is preemptable
  task body();
    for (int p = 0; p < NumPorts; p++) begin
      env.write(preempt_reg(p, PreemptCfg), p < NumRu ? 32'h100 | (1 << p) : 32'h10F);
    end
    super.body();
    for (int p = 0; p < NumPorts; p++) begin
      $display("METRIC preempt_port%0d_frames=%0d", p, env.monitor[p].preempt.frames_seen);
      if (env.monitor[p].preempt.frames_seen == 0)
        fail($sformatf("port %0d sent no frame on its preemptable stream", p));
      env.monitor[p].report();
    end
  endtask
endclass

// byte-deficit shares within each stream: the four round-robin queues of DU port 8 on its
// preemptable stream, beside strict express queues, and the two of RU port 3 on its express
// stream, beside preemptable priority 5. A MAC serves express first, so a backlogged express
// round robin would leave nothing to measure on the preemptable stream of the same port.
class lub_test_pre_drr_shares extends lub_test_drr_long;
  function new(lub_env env);
    super.new(env);
    env.check_txp = 1'b1;
  endfunction

  task configure_streams();
    env.write(preempt_reg(8, PreemptCfg), 32'h1FF);
    env.write(preempt_reg(3, PreemptCfg), 32'h120);
  endtask

  task body();
    super.body();
    $display("METRIC preempt_port8_frames=%0d", env.monitor[8].preempt.frames_seen);
    if (env.monitor[8].preempt.frames_seen == 0)
      fail("port 8 sent no frame on its preemptable stream");
  endtask
endclass

// a core reset alone with both streams busy, a write in its first register cycle after it, and
// the PREEMPT registers back at zero
class lub_test_pre_reset_core extends lub_test_preempt;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] data;
    bit error;
    bit aborted;
    int port;
    env.default_plan(1'b0);
    env.apply_plan(env.plan);
    for (int p = 0; p < NumPorts; p++) set_preempt(p, 8'h0F);
    set_mac(10'h3FF, MAC_PREEMPT, 0, 1'b1);
    env.traffic(10'h3FF, 16, 60);
    wait_both_busy(10'h3FF, port);
    $display("both streams of port %0d busy at the reset", port);

    env.ctrl_vif.rst_n <= 1'b0;
    @(posedge env.ctrl_vif.clk);
    env.scoreboard.core_reset();
    env.flush_drivers();
    env.cycles(12);
    env.ctrl_vif.rst_n <= 1'b1;
    env.epoch = 0;
    @(posedge env.apb_vif.pclk);
    env.apb.transfer(1'b1, preempt_reg(3, PreemptCfg), 32'h1FF, 4'hF, data, error, aborted);
    if (aborted) fail("the write after the core reset was abandoned");
    if (!error) fail("a write before INIT_DONE completed without PSLVERR");
    env.wait_init();
    for (int p = 0; p < NumPorts; p++) begin
      env.read_check(preempt_reg(p, PreemptCfg));
      env.expect_reg(preempt_reg(p, PreemptTxFrames), 0, '1, "TXP_FRAMES after the core reset");
      env.expect_reg(preempt_reg(p, PreemptTxBytes), 0, '1, "TXP_BYTES after the core reset");
    end

    env.wait_drivers_idle();
    env.apply_plan(env.plan);
    for (int p = 0; p < NumPorts; p++) set_preempt(p, 8'h3C);
    env.traffic(10'h3FF, 8, 30);
    env.drain();
    expect_no_admission_drops();
    report_macs();
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

// a register reset alone with both streams busy, and a read of PREEMPT in the first cycle after
// it: configuration, counters and traffic are untouched
class lub_test_pre_reset_reg extends lub_test_preempt;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] data;
    bit error;
    bit aborted;
    int port;
    env.default_plan(1'b0);
    env.apply_plan(env.plan);
    for (int p = 0; p < NumPorts; p++) set_preempt(p, 8'(8'h0F << (p % 4)));
    set_mac(10'h3FF, MAC_PREEMPT, 1, 1'b1);
    env.traffic(10'h3FF, 16, 60);
    wait_both_busy(10'h3FF, port);
    $display("both streams of port %0d busy at the reset", port);

    env.apb_vif.presetn <= 1'b0;
    repeat (4) @(posedge env.apb_vif.pclk);
    env.apb.transfer(1'b0, preempt_reg(port, PreemptCfg), 0, 4'h0, data, error, aborted, 1'b1);
    begin
      bit [31:0] expected;
      void'(env.model.predict_read(preempt_reg(port, PreemptCfg), expected));
      if (aborted || error || data != expected) begin
        fail($sformatf("read of PREEMPT[%0d] in the first cycle after the register reset: %h error %0d, expected %h",
                       port, data, error, expected));
      end
    end
    for (int p = 0; p < NumPorts; p++) env.read_check(preempt_reg(p, PreemptCfg));
    env.drain();
    expect_no_admission_drops();
    report_macs();
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

// a drain of DU port 8 with frames open on both of its streams
class lub_test_pre_drain extends lub_test_preempt;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    int error;
    int port;
    longint start;
    for (int p = 0; p < NumRu; p++) begin
      env.add_flow(make_flow(p, 1'b0, 0, 1'b1, 1, KIND_UNICAST, 65, 1));
      env.add_flow(make_flow(p, 1'b0, 0, 1'b1, 6, KIND_UNICAST, 70, 6));
      env.add_flow(make_flow(p, 1'b0, 0, 1'b1, 2, KIND_UNICAST, 74, 2));
    end
    env.apply_plan(env.plan);
    set_preempt(8, 8'h02);
    set_mac(10'h300, MAC_PREEMPT, 0, 1'b1);
    env.stall_ok = 1'b1;
    env.traffic(10'h0FF, 30, 0, SIZES_LARGE);
    wait_both_busy(10'h100, port);

    env.write(RegPortEnable, 10'h2FF);
    env.commit(10'h100, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    env.coverage.sample_event(EVENT_DRAIN);
    start = cycle_count;
    while (!env.monitor[8].idle() && cycle_count - start < 5000) env.cycles(1);
    if (!env.monitor[8].idle()) fail("port 8 still had a frame open 5,000 cycles after the drain was applied");
    for (int q = 64; q < 72; q++) env.scoreboard.flush_queue(q);
    if (env.monitor[8].express.aborted + env.monitor[8].preempt.aborted != 0)
      fail("the drain cut a frame on port 8");
    env.wait_drivers_idle();
    env.cycles(2000);
    for (int q = 64; q < 72; q++) env.scoreboard.flush_queue(q);
    env.stall_ok = 1'b0;
    env.drain();
    env.check_empty();
    expect_preemptable_frames(10'h100, 1'b0);
    report_macs();
    env.write(RegPortEnable, 10'h3FF);
    env.commit_and_wait(10'h100);
    env.traffic(10'h0FF, 3, 0);
    env.drain();
    env.check_counters(10'h3FF, env.queues_of(10'h300));
    env.check_empty();
  endtask
endclass

// the PREEMPT registers of every port: reset value, fields, reserved bits and byte strobes, the
// counters at zero, and frames on the configured streams; in a build without preemption every
// one reads zero and every frame is express
class lub_test_pre_registers extends lub_test_preempt;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    env.default_plan(1'b0);
    env.apply_plan(env.plan);
    for (int p = 0; p < NumPorts; p++) begin
      env.read_check(preempt_reg(p, PreemptCfg));
      env.expect_reg(preempt_reg(p, PreemptTxFrames), 0, '1, "TXP_FRAMES");
      env.expect_reg(preempt_reg(p, PreemptTxFrames + 4), 0, '1, "TXP_FRAMES high word");
      env.expect_reg(preempt_reg(p, PreemptTxBytes), 0, '1, "TXP_BYTES");
    end
    for (int p = 0; p < NumPorts; p++) begin
      env.write(preempt_reg(p, PreemptCfg), 32'hFFFF_FE00 | 32'(p * 37));
      env.read_check(preempt_reg(p, PreemptCfg));
    end
    env.write_strobed(preempt_reg(4, PreemptCfg), 32'h0000_01A5, 4'h2);
    env.read_check(preempt_reg(4, PreemptCfg));
    env.write_strobed(preempt_reg(4, PreemptCfg), 32'h0000_00C3, 4'h1);
    env.read_check(preempt_reg(4, PreemptCfg));
    for (int p = 0; p < NumPorts; p++) set_preempt(p, 8'(8'h55 << (p % 2)));
    env.traffic(10'h3FF, 10, 30);
    env.drain();
    expect_no_admission_drops();
    report_macs();
    env.check_counters(10'h3FF, '1);
    env.check_empty();
    if (!env.preempt_en) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (env.monitor[p].preempt.frames_seen != 0)
          fail($sformatf("port %0d sent preemptable frames in a build without preemption", p));
      end
    end else begin
      expect_preemptable_frames(10'h300, 1'b0);
    end
  endtask
endclass

function automatic lub_test make_preempt_test(string name, lub_env env);
  lub_test_pre_remap_stall pre_remap_stall;
  lub_test_pre_early_last pre_early_last;
  lub_test_pre_strict_pause pre_strict_pause;
  lub_test_pre_mac_modes pre_mac_modes;
  lub_test_pre_commit_25g pre_commit_25g;
  lub_test_pre_throughput pre_throughput;
  lub_test_pre_drr_shares pre_drr_shares;
  lub_test_pre_reset_core pre_reset_core;
  lub_test_pre_reset_reg pre_reset_reg;
  lub_test_pre_drain pre_drain;
  lub_test_pre_registers pre_registers;
  case (name)
    "pre_remap_stall": begin
      pre_remap_stall = new(env);
      return pre_remap_stall;
    end
    "pre_early_last": begin
      pre_early_last = new(env);
      return pre_early_last;
    end
    "pre_strict_pause": begin
      pre_strict_pause = new(env);
      return pre_strict_pause;
    end
    "pre_mac_modes": begin
      pre_mac_modes = new(env);
      return pre_mac_modes;
    end
    "pre_commit_25g": begin
      pre_commit_25g = new(env);
      return pre_commit_25g;
    end
    "pre_throughput": begin
      pre_throughput = new(env);
      return pre_throughput;
    end
    "pre_drr_shares": begin
      pre_drr_shares = new(env);
      return pre_drr_shares;
    end
    "pre_reset_core": begin
      pre_reset_core = new(env);
      return pre_reset_core;
    end
    "pre_reset_reg": begin
      pre_reset_reg = new(env);
      return pre_reset_reg;
    end
    "pre_drain": begin
      pre_drain = new(env);
      return pre_drain;
    end
    "pre_registers": begin
      pre_registers = new(env);
      return pre_registers;
    end
    default: return null;
  endcase
endfunction
