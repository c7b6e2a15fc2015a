class lub_env;
  // cycles without a beat after which a port is taken to have sent all it holds
  localparam int DrainQuiet = 1024;

  virtual lub_port_if port_vif[NumPorts];
  virtual lub_apb_if apb_vif;
  virtual lub_ctrl_if ctrl_vif;

  lub_model model;
  lub_tod_model tod;
  lub_coverage coverage;
  lub_scoreboard scoreboard;
  lub_ingress_driver driver[NumPorts];
  lub_mac_merge monitor[NumPorts];
  lub_pause_driver pause;
  lub_apb_driver apb;

  bit mcast_en;
  bit shaper_en;
  bit hist_en;
  bit preempt_en;
  bit gate_en;
  string test_name;
  int mix;

  // the preemption counters are read by the tests that use the preemptable streams
  bit check_txp;

  // watchdog
  longint max_cycles;
  int stall_limit;
  bit stall_ok;
  longint last_progress;
  longint progress_mark;

  lub_flow plan[$];
  int epoch;
  int hold_refusals_expected;
  int hold_refusals_seen;
  int last_cross_time[NumPorts];
  int last_expected;

  // GATE_OVERRUNS is read at the end once a test has used the gates
  bit gates_used;

  function new(bit mcast_en, bit shaper_en, bit hist_en, bit preempt_en = 1'b1,
               bit gate_en = 1'b1);
    this.mcast_en = mcast_en;
    this.shaper_en = shaper_en;
    this.hist_en = hist_en;
    this.preempt_en = preempt_en;
    this.gate_en = gate_en;
    max_cycles = 400000;
    stall_limit = 20000;
  endfunction

  function void build();
    lub_stream_sink spare;
    longint tod_start;
    string state;
    if (!$value$plusargs("TOD_START=%d", tod_start)) tod_start = 64'd1_700_000_000_000_000_000;

    // The time of day and the gates are made without drawing on the caller's random state, so
    // that every test keeps the frames it had before them.
    state = process::self().get_randstate();
    tod = new(tod_start);
    bench_tod = tod;
    process::self().set_randstate(state);
    model = new(mcast_en, shaper_en, hist_en, preempt_en, gate_en, tod);
    coverage = new();
    scoreboard = new(model, coverage);
    pause = new(scoreboard);
    apb = new(apb_vif);
    if (!$value$plusargs("MIX=%d", mix)) mix = 0;
    if (mix < 0) $fatal(1, "MIX=%0d: the frame mix is a number from 0", mix);
    foreach (port_vif[p]) begin
      driver[p] = new(port_vif[p], p, scoreboard);
      monitor[p] = new(port_vif[p], p, scoreboard);
      pause.vif[p] = port_vif[p];

      // Unused objects made here draw on the random state of the test, so that MIX gives another
      // frame mix under the same seed. MIX=2 draws what the stream sinks drew before they kept
      // the caller's state.
      repeat (mix) spare = new(p, STREAM_EXPRESS, scoreboard);
    end
  endfunction

  task start();
    foreach (driver[p]) begin
      automatic int port = p;
      fork
        driver[port].run();
        monitor[port].run();
      join_none
    end
    fork
      watchdog();
      watch_xoff();
    join_none
  endtask

  // a time step of tod, and a rate of the model clock in parts per billion; both start two
  // cycles on and the gate model sees the step in that cycle
  task tod_step(longint delta_ns);
    longint at;
    longint advance;
    at = cycle_count + 2;
    tod.step(at, delta_ns);
    advance = tod.at(at) - tod.at(at - 1);
    if (advance < 0 || advance > GateStepNs) begin
      foreach (model.gate[p]) begin
        if (model.gate[p].enable) coverage.sample_gate_step(p, delta_ns > 0, model.gate[p].pending);
        model.gate[p].step(at);
      end
    end
    $display("%0d: tod stepped by %0d ns to %0d", at, delta_ns, tod.at(at));
    while (cycle_count <= at) @(posedge ctrl_vif.clk);
  endtask

  task tod_rate(int ppb);
    tod.set_rate(cycle_count + 2, ppb);
  endtask

  function longint progress();
    longint total;
    total = apb.accesses;
    foreach (driver[p]) total += driver[p].beats_sent + monitor[p].beats_seen;
    return total;
  endfunction

  function bit work_pending();
    if (apb.busy) return 1'b1;
    foreach (driver[p]) if (!driver[p].idle()) return 1'b1;
    return scoreboard.outstanding() > 0;
  endfunction

  task watchdog();
    forever begin
      repeat (256) @(posedge ctrl_vif.clk);
      if (progress() != progress_mark) begin
        progress_mark = progress();
        last_progress = cycle_count;
      end
      if (cycle_count > max_cycles) begin
        $fatal(1, "watchdog: test %s passed its limit of %0d cycles", test_name, max_cycles);
      end
      if (!stall_ok && cycle_count - last_progress > stall_limit && work_pending()) begin
        $fatal(1, "watchdog: no progress for %0d cycles with %0d frames outstanding", stall_limit,
               scoreboard.outstanding());
      end
    end
  endtask

  // only a lossless class may ask the partner to pause
  task watch_xoff();
    bit [NumPorts-1:0] reported;
    reported = '0;
    forever begin
      @(posedge ctrl_vif.clk);
      if (!ctrl_vif.rst_n) continue;
      foreach (port_vif[p]) begin
        if (!reported[p] && (port_vif[p].xoff & ~model.lossless_classes) != 0) begin
          fail($sformatf("port %0d XOFF %h names a lossy class", p, port_vif[p].xoff));
          reported[p] = 1'b1;
        end
      end
    end
  endtask

  task cycles(int count);
    repeat (count) @(posedge ctrl_vif.clk);
  endtask

  // resets
  // both resets are asserted by their interfaces at the start
  task power_on();
    cycles(8);
    ctrl_vif.rst_n  <= 1'b1;
    apb_vif.presetn <= 1'b1;
    scoreboard.core_reset();
    after_core_reset();
  endtask

  task core_reset(int hold = 8);
    ctrl_vif.rst_n <= 1'b0;
    @(posedge ctrl_vif.clk);
    scoreboard.core_reset();
    cycles(hold);
    ctrl_vif.rst_n <= 1'b1;
    after_core_reset();
  endtask

  task after_core_reset();
    epoch = 0;
    wait_init();
  endtask

  task wait_init();
    bit [31:0] status;
    int polls;
    polls = 0;
    do begin
      apb.reg_read(RegStatus, status, 1'b1);
      polls++;
    end while (!(status[0] && !apb.last_error) && polls < 1000);
    if (!status[0]) fail("STATUS.INIT_DONE never set");
    else if (ctrl_vif.rst_n) ctrl_vif.init_done = 1'b1;
  endtask

  // frames queued at the drivers are never sent
  function void flush_drivers();
    foreach (driver[p]) driver[p].frames.delete();
  endfunction

  task wait_drivers_idle();
    bit busy;
    do begin
      cycles(16);
      busy = 1'b0;
      foreach (driver[p]) if (!driver[p].idle()) busy = 1'b1;
    end while (busy);
  endtask

  task reg_reset(int hold = 4);
    apb_vif.presetn <= 1'b0;
    repeat (hold) @(posedge apb_vif.pclk);
    apb_vif.presetn <= 1'b1;
  endtask

  // register calls checked against the model
  task write(bit [15:0] addr, bit [31:0] data);
    longint start;
    if (addr >= RegGateBase && addr < RegGateBase + 16'(NumPorts * 'h200)) begin
      gate_write((addr - RegGateBase) / 'h200, 9'(addr - RegGateBase), data);
      return;
    end
    start = cycle_count;
    scoreboard.write_started();
    apb.reg_write(addr, data);
    model.write_reg(addr, data);
    model.log_streams(start, cycle_count);
    gate_settings(addr, start);
    scoreboard.write_ended();
  endtask

  // the settings of the gates that live in other registers
  function void gate_settings(bit [15:0] addr, longint start);
    int port;
    string state;
    state = process::self().get_randstate();
    if (addr >= RegPreemptBase && addr < RegPreemptBase + 16'(NumPorts * 'h20) &&
        addr[4:0] == PreemptCfg) begin
      port = (addr - RegPreemptBase) / 'h20;
      model.gate[port].set_active(model.preempt_active[port], start, cycle_count);
    end
    if (addr >= RegPortBase && addr < RegPortBase + 16'(NumPorts * 'h40) && addr[5:0] == PortCfg) begin
      port = (addr - RegPortBase) / 'h40;
      model.gate[port].set_overhead(model.wire_overhead[port], start, cycle_count);
    end
    process::self().set_randstate(state);
  endfunction

  // gate registers: PSLVERR against the model, and a change waits until its time is known
  task gate_write(int port, bit [8:0] offset, bit [31:0] data);
    longint start;
    bit error;
    gates_used = 1'b1;
    start = cycle_count;
    apb.reg_write(gate_reg(port, offset), data, 4'hF, 1'b1);
    error = model.gate[port].write(offset, data, start, cycle_count);
    if (apb.last_error != error) begin
      fail($sformatf("gate register %h of port %0d written %h: PSLVERR %0d, expected %0d", offset,
                     port, data, apb.last_error, error));
    end
  endtask

  task gate_read(int port, bit [8:0] offset, output bit [31:0] data);
    longint start;
    bit [31:0] expected;
    bit [31:0] mask;
    start = cycle_count;
    apb.reg_read(gate_reg(port, offset), data, 1'b1);
    void'(model.gate[port].predict(offset, start, cycle_count, expected, mask));
    if (apb.last_error != !model.gate[port].mapped(offset) && gate_en) begin
      fail($sformatf("gate register %h of port %0d read: PSLVERR %0d", offset, port, apb.last_error));
    end
    if ((data & mask) != (expected & mask)) begin
      fail($sformatf("gate register %h of port %0d reads %h, expected %h (bits %h)", offset, port,
                     data, expected, mask));
    end
  endtask

  task gate_enable(int port, bit [7:0] admin_gates = 8'hFF, bit enable = 1'b1);
    gate_write(port, GateCtrl, {16'd0, admin_gates, 7'd0, enable});
  endtask

  // the administrative list of a port
  task gate_list(int port, longint base, longint cycle_time, bit [7:0] gates[$], int ops[$],
                 longint intervals[$], int length = -1);
    gate_write(port, GateAdminBaseLo, base[31:0]);
    gate_write(port, GateAdminBaseHi, base[63:32]);
    gate_write(port, GateAdminCycle, cycle_time);
    gate_write(port, GateAdminLength, length >= 0 ? length : gates.size());
    foreach (gates[i]) begin
      gate_write(port, GateEntryBase + 9'(8 * i), {22'd0, 2'(ops[i]), gates[i]});
      gate_write(port, GateEntryBase + 9'(8 * i + 4), intervals[i]);
    end
  endtask

  // every readable gate register of a port against the model
  task gate_read_all(int port);
    bit [31:0] data;
    for (int offset = 0; offset <= GateEvents; offset += 4) gate_read(port, 9'(offset), data);
    for (int i = 0; i < 4; i++) begin
      gate_read(port, GateEntryBase + 9'(8 * i), data);
      gate_read(port, GateEntryBase + 9'(8 * i + 4), data);
    end
  endtask

  // CONFIG_CHANGE, then CHANGE_STATUS until the change time is known; returns the code
  task gate_change(int port, output int code, input int expected = -1);
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    int polls;
    lub_gate_list list;
    int ops[$];
    list = model.gate[port].admin;
    for (int i = 0; i < list.length && i < GateEntries; i++) ops.push_back(list.op[i]);
    if (list.length > 0 && list.length <= GateEntries) begin
      coverage.sample_gate_list(port, ops, list.start_of(list.length - 1) >= list.cycle_time,
                                list.op_of(list.last_entry()) == GateOpHold);
    end
    gate_write(port, GateConfigChange, 1);
    code = model.gate[port].code;
    if (expected >= 0 && code != expected) begin
      fail($sformatf("port %0d change: the model gives code %0d, the test expects %0d", port, code,
                     expected));
    end
    if (!gate_en) return;
    polls = 0;
    do begin
      gate_read(port, GateChangeStatus, status);
      polls++;
    end while (status[4] && !status[5] && polls < 200);
    if (status[3:0] != 4'(code) && !(code == GATE_CODE_PENDING && status[3:0] == GATE_CODE_DONE)) begin
      fail($sformatf("port %0d CHANGE_STATUS code %0d, expected %0d", port, status[3:0], code));
    end
    if (code == GATE_CODE_PENDING) begin
      if (!status[5] && status[4]) fail($sformatf("port %0d TIME_KNOWN never set", port));
      apb.reg_read(gate_reg(port, GateChangeTimeLo), low);
      apb.reg_read(gate_reg(port, GateChangeTimeHi), high);
      begin
        string wrong;
        wrong = model.gate[port].learn_change_time({high, low});
        if (wrong != "") fail($sformatf("port %0d %s", port, wrong));
      end
      coverage.sample_gate_change(port, code, model.gate[port].change_time != list.base);
      $display("%0d: port %0d change accepted at tod %0d for tod %0d (base %0d, cycle %0d)",
               cycle_count, port, tod.at(cycle_count), model.gate[port].change_time, list.base,
               list.cycle_time);
    end else begin
      coverage.sample_gate_change(port, code, -1);
      $display("%0d: port %0d change refused with code %0d", cycle_count, port, code);
    end
  endtask

  // a write of some bytes: the model keeps the others
  task write_strobed(bit [15:0] addr, bit [31:0] data, bit [3:0] strobes);
    bit [31:0] old;
    bit [31:0] mask;
    bit [31:0] merged;
    longint start;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strobes[b]}};
    merged = data;
    if (model.predict_read(addr, old)) merged = (old & ~mask) | (data & mask);
    start = cycle_count;
    scoreboard.write_started();
    apb.reg_write(addr, data, strobes);
    model.write_reg(addr, merged);
    model.log_streams(start, cycle_count);
    gate_settings(addr, start);
    scoreboard.write_ended();
  endtask

  task read(bit [15:0] addr, output bit [31:0] data);
    apb.reg_read(addr, data);
    model.carve_read(addr, data);
  endtask

  task read_check(bit [15:0] addr);
    bit [31:0] data;
    bit [31:0] expected;
    apb.reg_read(addr, data);
    model.carve_read(addr, data);
    if (model.predict_read(addr, expected) && data != expected) begin
      fail($sformatf("register %h reads %h, expected %h", addr, data, expected));
    end
  endtask

  task expect_reg(bit [15:0] addr, bit [31:0] expected, bit [31:0] mask = '1, string what = "");
    bit [31:0] data;
    apb.reg_read(addr, data);
    model.carve_read(addr, data);
    if ((data & mask) != (expected & mask)) begin
      fail($sformatf(
           "%s register %h reads %h, expected %h", what, addr, data & mask, expected & mask));
    end
  endtask

  task poll_reg(bit [15:0] addr, bit [31:0] expected, bit [31:0] mask, string what,
                int limit = 100);
    bit [31:0] data;
    int polls;
    polls = 0;
    do begin
      apb.reg_read(addr, data);
      model.carve_read(addr, data);
      polls++;
    end while ((data & mask) != (expected & mask) && polls < limit);
    if ((data & mask) != (expected & mask)) begin
      fail($sformatf(
           "%s register %h stayed at %h, expected %h", what, addr, data & mask, expected & mask));
    end
  endtask

  task stage(int command, int port, int key, kind_e kind, int dest, int cls, int group, bit remove,
             output int error);
    int expected;
    bit [19:0] stage_key;
    stage_key = command == 2 ? {4'(port), 13'd0, 3'(key)} : {4'(port), 16'(key)};
    model.stage_key = stage_key;
    model.stage_dest = {remove, 7'd0, 4'(group), 1'b0, 3'(cls), 1'b0, 7'(dest), 6'd0, 2'(kind)};
    expected = model.stage(command);
    apb.stage_entry(command, stage_key, kind, dest, cls, group, remove, error);
    if (apb.last_log_count != model.log_size()) begin
      fail($sformatf(
           "LOG_COUNT reads %0d after staging key %h, expected %0d",
           apb.last_log_count,
           stage_key,
           model.log_size()
           ));
    end
    coverage.sample_stage(error);
    if (error != expected) begin
      fail($sformatf(
           "stage %0d of key %h returned error %0d, expected %0d",
           command,
           stage_key,
           error,
           expected
           ));
    end
  endtask

  task stage_flow(int port, int flow, kind_e kind, int dest, int cls, int group = 0,
                  output int error, input bit remove = 1'b0);
    stage(1, port, flow, kind, dest, cls, group, remove, error);
  endtask

  task stage_pcp(int port, int pcp, kind_e kind, int dest, int cls, int group, output int error);
    stage(2, port, pcp, kind, dest, cls, group, 1'b0, error);
  endtask

  task abort_staging(output int error);
    int expected;
    expected = model.stage(3);
    apb.abort_staging(error);
    if (error != expected)
      fail($sformatf("abort returned error %0d, expected %0d", error, expected));
  endtask

  // every hold of a key has surely ended
  function bit hold_released(int log_key);
    return model.key_released(log_key, cycle_count);
  endfunction

  function void holds_completed();
    model.fence_holds(cycle_count);
  endfunction

  // a frame surely fenced and still waiting behind a pause of its priority has not started
  function bit surely_waiting(int waiting[$]);
    foreach (waiting[i]) begin
      lub_model_frame frame;
      frame = model.frames[waiting[i]];
      foreach (frame.outcomes[0].queues[j]) begin
        int queue;
        queue = frame.outcomes[0].queues[j];
        if (!frame.sent_queues.exists(queue) &&
            scoreboard.paused_throughout(queue / NumPrios, queue % NumPrios, frame.last_cycle,
                                         cycle_count)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // a commit over holds that may stand: refused when a fenced frame surely waits behind a pause,
  // otherwise either outcome now, judged once the surely fenced frames have left
  function int hold_outcome(int possible, int waiting[$], int refusal, int error);
    if (!possible) return COMMIT_OK;
    if (surely_waiting(waiting)) begin
      if (refusal == COMMIT_HOLD_PENDING) hold_refusals_expected++;
      return refusal;
    end
    if (error != refusal && error != COMMIT_OK) return COMMIT_OK;
    model.await_judgement(error, waiting, cycle_count);
    return error;
  endfunction

  // a hold surely stands while a frame it surely fences waits in an enabled old queue whose
  // priority has been paused since the frame arrived; returns that frame, or -1
  function int hold_surely_stands(lub_model_hold hold, output int queue);
    foreach (hold.certain[id]) begin
      lub_model_frame frame;
      frame = model.frames[id];
      foreach (frame.outcomes[0].queues[j]) begin
        queue = frame.outcomes[0].queues[j];
        if (!(queue inside {hold.old_queues}) || model.queue_disabled[queue] ||
            frame.sent_queues.exists(queue) || frame.flushed.exists(queue))
          continue;
        if (scoreboard.paused_throughout(queue / NumPrios, queue % NumPrios, frame.last_cycle,
                                         cycle_count))
          return id;
      end
    end
    return -1;
  endfunction

  // REMAP_FULL when the staged remaps need more holds than their direction has free: surely when
  // the holds that surely stand leave too few, and either outcome while others may stand
  function int holds_free(int error);
    for (int up = 0; up < 2; up++) begin
      lub_model_hold standing[$];
      int needed;
      int sure;
      int queue;
      needed = model.holds_needed(up);
      if (needed == 0) continue;
      model.standing_holds(up, cycle_count, standing);
      sure = 0;
      foreach (standing[h]) if (hold_surely_stands(standing[h], queue) >= 0) sure++;
      if (needed + sure > MaxHolds) return COMMIT_REMAP_FULL;
      if (needed + standing.size() > MaxHolds && error == COMMIT_REMAP_FULL) return error;
    end
    return COMMIT_OK;
  endfunction

  // a disabling commit is applied only once the holds with a disabled new queue have ended
  function void check_bound_holds(int wait_epoch);
    lub_model_hold bound[$];
    if (wait_epoch != model.disable_epoch) return;
    model.bound_holds(cycle_count, bound);
    foreach (bound[h]) begin
      int id;
      int queue;
      id = hold_surely_stands(bound[h], queue);
      if (id < 0) continue;
      fail($sformatf(
           "epoch %0d was applied while the hold of key %h on queues %p stood: frame %0d waits in queue %0d",
           wait_epoch, bound[h].log_key, bound[h].new_queues, id, queue));
      return;
    end
  endfunction

  function void report_holds();
    foreach (model.holds[h]) begin
      $display("hold of key %h, epoch %0d, accepted at %0d, fenced at %0d, old queues %p",
               model.holds[h].log_key, model.holds[h].epoch, model.holds[h].accept_cycle,
               model.holds[h].fence_cycle, model.holds[h].old_queues);
      $display("  %0d fenced frames to leave (%0d surely fenced), last left at %0d",
               model.holds[h].fenced.num(), model.holds[h].certain.num(), model.holds[h].last_left);
      foreach (model.holds[h].old_queues[q]) scoreboard.report_queue(model.holds[h].old_queues[q]);
    end
  endfunction

  // commit: returns the error; on success the epoch is in this.epoch
  task commit(bit [9:0] ports, output int error, input int expect_error = -1,
              input bit staging_ok = 1'b0);
    int expected;
    int over;
    int over_index;
    int expected_over;
    int expected_index;
    int new_epoch;
    int waiting[$];
    bit busy_possible;
    longint start;
    busy_possible = model.commit_pending;
    model.sweep_holds(cycle_count);
    start = cycle_count;
    scoreboard.open_window();
    apb.commit(ports, new_epoch, error, over, over_index);

    // the previous commit may have completed since the model last looked
    if (busy_possible && error != COMMIT_BUSY) begin
      model.commit_complete();
      holds_completed();
    end
    expected = model.check_commit(ports, expected_over, expected_index);
    if (expected == COMMIT_OK) expected = holds_free(error);
    if (expected != COMMIT_BUSY &&
        hold_outcome(model.aged_holds(start, waiting), waiting, COMMIT_BUSY, error) == COMMIT_BUSY)
      expected = COMMIT_BUSY;

    // HOLD_PENDING while a hold that refuses a staged entry may stand
    if (expected == COMMIT_OK) begin
      expected = hold_outcome(model.holds_pending(start, waiting), waiting, COMMIT_HOLD_PENDING,
                              error);
    end
    if (error == COMMIT_HOLD_PENDING) hold_refusals_seen++;
    if (error == COMMIT_HOLD_PENDING && expected != COMMIT_HOLD_PENDING) report_holds();

    // a staging command still running refuses the commit, which only timing can show
    if (staging_ok && error == COMMIT_STAGING) expected = COMMIT_STAGING;
    scoreboard.close_window(error == COMMIT_OK);
    coverage.sample_commit(error);
    last_expected = expected;
    if (expect_error >= 0 && error != expect_error) begin
      fail($sformatf(
           "commit of ports %h returned error %0d, the test expects %0d", ports, error, expect_error
           ));
    end else if (error != expected) begin
      fail($sformatf("commit of ports %h returned error %0d, expected %0d", ports, error, expected
           ));
    end else if (error == COMMIT_OVERCOMMIT &&
                 (over != expected_over || (over == 1 && over_index != expected_index))) begin
      fail($sformatf(
           "commit OVER %0d index %0d, expected %0d index %0d",
           over,
           over_index,
           expected_over,
           expected_index
           ));
    end
    if (error == COMMIT_OK) begin
      if (new_epoch != model.epoch) begin
        fail($sformatf("commit returned epoch %0d, expected %0d", new_epoch, model.epoch));
      end
      epoch = new_epoch;
    end
  endtask

  task wait_applied(int wait_epoch);
    int polls;
    bit done;
    apb.wait_applied(wait_epoch, polls);
    apb.wait_commit_done(done);
    if (done) holds_completed();
    check_bound_holds(wait_epoch);

    // a commit that never completes is reported once, not again at every later stage
    model.commit_complete();
  endtask

  task commit_and_wait(bit [9:0] ports);
    int error;
    commit(ports, error);
    if (error == COMMIT_OK) wait_applied(epoch);
  endtask

  task check_cross(int port);
    bit [31:0] value;
    apb.reg_read(RegCrossTime + 16'(4 * port), value);
    last_cross_time[port] = value[15:0];
    $display("METRIC cross_time_port%0d=%0d", port, value[15:0]);
    if (value[15:0] > 1300) begin
      fail($sformatf("port %0d crossed %0d cycles after the commit", port, value[15:0]));
    end
  endtask

  // one flow to another queue: stage, commit, wait; returns whether the commit was accepted
  task remap(int port, int flow, int queue, int cls, output bit accepted);
    int error;
    int key;
    longint start;
    key = {4'(port), 16'(flow)};

    // a hold of the last remap lasts until its old queues have sent what they held then
    start = cycle_count;
    while (!hold_released(key) && cycle_count - start < 20000) cycles(64);
    stage_flow(port, flow, KIND_UNICAST, queue, cls, 0, error);
    commit(10'(1 << port), error);
    accepted = error == COMMIT_OK;
    if (accepted) begin
      wait_applied(epoch);
      check_cross(port);
    end
  endtask

  // configuration
  function void add_flow(lub_flow flow);
    plan.push_back(flow);
  endfunction

  task apply_plan(lub_flow flows[$]);
    bit [9:0] ports;
    int error;
    int staged;
    ports  = '0;
    staged = 0;
    foreach (flows[i]) begin
      if (flows[i].ecpri) begin
        stage_flow(flows[i].port, flows[i].flow_id, flows[i].kind, flows[i].dest, flows[i].cls,
                   flows[i].group, error);
      end else begin
        stage_pcp(flows[i].port, flows[i].pcp, flows[i].kind, flows[i].dest, flows[i].cls,
                  flows[i].group, error);
      end
      ports[flows[i].port] = 1'b1;
      staged++;
      if (staged == LogDepth || i == flows.size() - 1) begin
        commit_and_wait(ports);
        ports  = '0;
        staged = 0;
      end
    end
  endtask

  // the standard plan: every port reaches queues of the other direction
  function void default_plan(bit with_multicast = 1'b0);
    for (int p = 0; p < NumRu; p++) begin
      for (int c = 0; c < NumPrios; c++) begin
        add_flow(make_flow(p, 1'b0, 0, 1'b1, c, KIND_UNICAST, 64 + 8 * (p % 2) + c, c));
      end
      for (int j = 0; j < 4; j++) begin
        add_flow(make_flow(
                 p,
                 1'b1,
                 'h0100 + p * 16 + j,
                 1'b1,
                 j,
                 KIND_UNICAST,
                 64 + 8 * ((p + j) % 2) + (p + 3 * j) % 8,
                 (p + 3 * j) % 8
                 ));
      end
    end
    for (int d = 8; d < NumPorts; d++) begin
      for (int c = 0; c < NumPrios; c++) begin
        add_flow(make_flow(d, 1'b0, 0, 1'b1, c, KIND_UNICAST, 8 * ((c + 4 * (d - 8)) % 8) + c, c));
      end
      for (int k = 0; k < 16; k++) begin
        add_flow(make_flow(
                 d,
                 1'b1,
                 'h0800 + k,
                 k % 2,
                 k % 8,
                 KIND_UNICAST,
                 8 * (k % 8) + (k * 3 + d) % 8,
                 (k * 3 + d) % 8
                 ));
      end
      if (with_multicast) begin
        for (int g = 0; g < 4; g++) begin
          add_flow(make_flow(d, 1'b1, 'h0900 + g, 1'b1, 2, KIND_MULTICAST, g, 2));
        end
      end
    end
  endfunction

  task configure_multicast();
    bit [7:0] members[4] = '{8'h0F, 8'hF0, 8'hFF, 8'h11};
    foreach (members[g]) write(RegMcGroup + 16'(4 * g), members[g]);
  endtask

  function void flows_of(int port, ref lub_flow flows[$]);
    flows.delete();
    foreach (plan[i]) if (plan[i].port == port) flows.push_back(plan[i]);
  endfunction

  // random traffic over the plan on the given ports
  function void traffic(bit [9:0] ports, int ru_count, int du_count,
                        size_mode_e size_mode = SIZES_ANY, int fault_percent = 0,
                        int idle_percent = 0);
    lub_frame_sequence frames;
    for (int p = 0; p < NumPorts; p++) begin
      if (!ports[p]) continue;
      frames = new(p, p < NumRu ? ru_count : du_count);
      frames.size_mode = size_mode;
      frames.fault_percent = fault_percent;
      frames.idle_percent = idle_percent;
      foreach (plan[i]) frames.add_flow(plan[i]);
      if (frames.flows.size() > 0) frames.start(driver[p]);
    end
  endfunction

  // wait until every frame sent has left or is accounted for
  task drain(int limit = 200000);
    longint start;
    start = cycle_count;
    while (cycle_count - start < limit) begin
      bit busy;
      busy = 1'b0;
      foreach (driver[p]) if (!driver[p].idle() || !monitor[p].idle()) busy = 1'b1;

      // Wait for the copies that the model takes as possibly refused, and the frames possibly
      // dropped, while their port still sends. A port idles for a cycle or two between frames,
      // and a drain that ended in such a gap read the counters with copies still queued.
      if (!busy && scoreboard.outstanding() == 0 && scoreboard.may_still_leave(DrainQuiet) == 0)
        break;
      cycles(16);
    end
    if (cycle_count - start >= limit) begin
      fail($sformatf("drain: %0d frames outstanding and %0d copies that may leave after %0d cycles",
                     scoreboard.outstanding(), scoreboard.may_still_leave(DrainQuiet), limit));
      scoreboard.report_outstanding();
    end
    cycles(200);
  endtask

  // counters against the model
  task check_counters(bit [9:0] ports = 10'h3FF, bit [79:0] queues = '1);
    port_counts_t  expected_ports [ NumPorts];
    queue_counts_t expected_queues[NumQueues];
    scoreboard.final_check(expected_ports, expected_queues);
    $display("frames dropped by admission %0d, lossless %0d", scoreboard.admission_drops,
             scoreboard.lossless_drops);
    foreach (expected_ports[p]) begin
      if (!ports[p]) continue;
      check_counter(port_reg(p, PortRxFrames), expected_ports[p].rx_frames,
                    expected_ports[p].rx_frames, "RX_FRAMES", p);

      // the count of a frame with a tkeep fault may stop at the fault
      check_counter(port_reg(p, PortRxBytes),
                    expected_ports[p].rx_bytes - scoreboard.keep_fault_bytes[p],
                    expected_ports[p].rx_bytes, "RX_BYTES", p);
      check_counter(port_reg(p, PortRxErrors), expected_ports[p].rx_errors,
                    expected_ports[p].rx_errors, "RX_ERRORS", p);
      check_counter(port_reg(p, PortRxDrops), expected_ports[p].rx_drops,
                    expected_ports[p].rx_drops + expected_ports[p].rx_drops_extra, "RX_DROPS", p);
      check_counter(port_reg(p, PortTxFrames), expected_ports[p].tx_frames,
                    expected_ports[p].tx_frames, "TX_FRAMES", p);
      check_counter(port_reg(p, PortTxBytes), expected_ports[p].tx_bytes,
                    expected_ports[p].tx_bytes, "TX_BYTES", p);
      if (!check_txp) continue;
      check_counter(preempt_reg(p, PreemptTxFrames), expected_ports[p].txp_frames,
                    expected_ports[p].txp_frames, "TXP_FRAMES", p);
      check_counter(preempt_reg(p, PreemptTxBytes), expected_ports[p].txp_bytes,
                    expected_ports[p].txp_bytes, "TXP_BYTES", p);
    end
    foreach (expected_queues[q]) begin
      if (!queues[q]) continue;
      check_counter(queue_reg(q, QueueEnqFrames),
                    expected_queues[q].enq_frames - expected_queues[q].either_frames,
                    expected_queues[q].enq_frames + expected_queues[q].either_frames, "ENQ_FRAMES", q);
      check_counter(queue_reg(q, QueueDeqFrames),
                    expected_queues[q].deq_frames - expected_queues[q].either_frames,
                    expected_queues[q].deq_frames + expected_queues[q].either_frames, "DEQ_FRAMES", q);
      check_counter(queue_reg(q, QueueDropFrames), expected_queues[q].drop_frames,
                    expected_queues[q].drop_frames + expected_queues[q].drop_frames_extra,
                    "DROP_FRAMES", q);
      check_counter(queue_reg(q, QueueEnqBytes),
                    expected_queues[q].enq_bytes - expected_queues[q].either_bytes,
                    expected_queues[q].enq_bytes + expected_queues[q].either_bytes, "ENQ_BYTES", q);
    end
  endtask

  task check_counter(bit [15:0] addr, longint low, longint high, string name, int index);
    longint unsigned value;
    apb.read_counter(addr, value);

    // a counter is unsigned, so a range that reaches below zero starts at zero
    if (low < 0) low = 0;
    if (value < low || value > high) begin
      if (low == high) fail($sformatf("%s[%0d] reads %0d, expected %0d", name, index, value, low));
      else fail($sformatf("%s[%0d] reads %0d, expected %0d to %0d", name, index, value, low, high));
    end
  endtask

  // residence-time histogram against the stamps of the frames sent
  task check_histogram();
    bit [31:0] value;
    for (int c = 0; c < NumPrios; c++) begin
      for (int b = 0; b < 16; b++) begin
        apb.reg_read(RegHistBase + 16'(c * 'h40 + 4 * b), value);
        if (value != (hist_en ? 32'(scoreboard.histogram[c][b]) : 32'd0)) begin
          fail($sformatf(
               "histogram bin %0d of class %0d reads %0d, expected %0d",
               b,
               c,
               value,
               hist_en ? scoreboard.histogram[c][b] : 0
               ));
        end
      end
    end
  endtask

  // buffer empty: every cell free and nothing charged
  task check_empty(bit [79:0] queues = '1);
    expect_reg(RegFreeCells, NumCells, 32'h7FFF, "FREE_CELLS");
    expect_reg(RegChargedCells, 0, 32'h7FFF, "CHARGED_CELLS");
    for (int q = 0; q < NumQueues; q++) begin
      if (queues[q]) begin
        expect_reg(queue_reg(q, QueueDepth), 0, 32'h7FFF, $sformatf("QUEUE_DEPTH[%0d]", q));
        expect_reg(queue_reg(q, QueueFrames), 0, 32'hFFFF, $sformatf("QUEUE_FRAMES[%0d]", q));
      end
    end
  endtask

  function bit [79:0] queues_of(bit [9:0] ports);
    bit [79:0] mask;
    mask = '0;
    for (int q = 0; q < NumQueues; q++) mask[q] = ports[q/NumPrios];
    return mask;
  endfunction

  task read_cross_times();
    bit [31:0] value;
    for (int p = 0; p < NumPorts; p++) begin
      apb.reg_read(RegCrossTime + 16'(4 * p), value);
      last_cross_time[p] = value[15:0];
    end
  endtask

  // GATE_OVERRUNS of every port, then the gate checks of the run
  task gate_finish();
    longint seen[NumPorts];
    bit [31:0] value;
    foreach (seen[p]) seen[p] = 0;
    if (gates_used) begin
      for (int p = 0; p < NumPorts; p++) begin
        apb.reg_read(gate_reg(p, GateOverruns), value);
        seen[p] = value;
      end
    end
    foreach (model.gate[p]) model.gate[p].settle(cycle_count);
    scoreboard.gates.final_check(seen, gates_used && gate_en);
  endtask

  task finish();
    gate_finish();
    coverage.report();
    $display("METRIC uncertain_frames=%0d", model.uncertain_frames);
    begin
      string late;
      late = model.judge(-1, cycle_count);
      if (late != "") fail(late);
    end
    $display("METRIC hold_uncertain=%0d", model.hold_uncertain);
    $display("METRIC hold_stood=%0d", model.hold_stood);
    $display("METRIC hold_pending_expected=%0d", hold_refusals_expected);
    $display("METRIC hold_pending_seen=%0d", hold_refusals_seen);
    $display("cycles %0d, register accesses %0d", cycle_count, apb.accesses);
    $display("residence stamps checked %0d, bounds checked %0d, frames delivered %0d",
             scoreboard.tuser_checked, scoreboard.bound_checked, scoreboard.delivered_frames);
    foreach (monitor[p]) monitor[p].report();
    scoreboard.write_ended();
    $display("copy checks of frames %0d", scoreboard.copies_checked);
    if (scoreboard.stream_checked > 0)
      $display("streams checked %0d", scoreboard.stream_checked);
    if (scoreboard.bound_unknown > 0)
      $display("bounds not known past the egress history: %0d", scoreboard.bound_unknown);
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", error_count);
    $finish;
  endtask
endclass
