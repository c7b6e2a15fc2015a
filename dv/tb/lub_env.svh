// a remap hold of an accepted commit; its fence is known once the commit has completed
class lub_hold;
  int log_key;
  int epoch;
  int old_queues[$];
  longint accept_cycle;
  longint fence_cycle;
  bit possible;
endclass

class lub_env;
  virtual lub_port_if port_vif[NumPorts];
  virtual lub_apb_if apb_vif;
  virtual lub_ctrl_if ctrl_vif;

  lub_model model;
  lub_coverage coverage;
  lub_scoreboard scoreboard;
  lub_ingress_driver driver[NumPorts];
  lub_egress_monitor monitor[NumPorts];
  lub_pause_driver pause;
  lub_apb_driver apb;

  bit mcast_en;
  bit shaper_en;
  bit hist_en;
  string test_name;

  // watchdog
  longint max_cycles;
  int stall_limit;
  bit stall_ok;
  longint last_progress;
  longint progress_mark;

  lub_flow plan[$];
  int epoch;
  lub_hold holds[$];
  int last_cross_time[NumPorts];

  function new(bit mcast_en, bit shaper_en, bit hist_en);
    this.mcast_en = mcast_en;
    this.shaper_en = shaper_en;
    this.hist_en = hist_en;
    max_cycles = 400000;
    stall_limit = 20000;
  endfunction

  function void build();
    model = new(mcast_en, shaper_en, hist_en);
    coverage = new();
    scoreboard = new(model, coverage);
    pause = new(scoreboard);
    apb = new(apb_vif);
    foreach (port_vif[p]) begin
      driver[p] = new(port_vif[p], p, scoreboard);
      monitor[p] = new(port_vif[p], p, scoreboard);
      pause.vif[p] = port_vif[p];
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
    apb.reg_write(addr, data);
    model.write_reg(addr, data);
  endtask

  // a write of some bytes: the model keeps the others
  task write_strobed(bit [15:0] addr, bit [31:0] data, bit [3:0] strobes);
    bit [31:0] old;
    bit [31:0] mask;
    bit [31:0] merged;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strobes[b]}};
    merged = data;
    if (model.predict_read(addr, old)) merged = (old & ~mask) | (data & mask);
    apb.reg_write(addr, data, strobes);
    model.write_reg(addr, merged);
  endtask

  task read(bit [15:0] addr, output bit [31:0] data);
    apb.reg_read(addr, data);
  endtask

  task read_check(bit [15:0] addr);
    bit [31:0] data;
    bit [31:0] expected;
    apb.reg_read(addr, data);
    if (model.predict_read(addr, expected) && data != expected) begin
      fail($sformatf("register %h reads %h, expected %h", addr, data, expected));
    end
  endtask

  task expect_reg(bit [15:0] addr, bit [31:0] expected, bit [31:0] mask = '1, string what = "");
    bit [31:0] data;
    apb.reg_read(addr, data);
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

  // ports with a PCP hold seen to have ended
  bit pcp_hold_ended[int];

  // remap holds: released once every frame fenced in their old queues has left
  function bit hold_released(int log_key);
    for (int i = holds.size() - 1; i >= 0; i--) begin
      if (holds[i].log_key != log_key) continue;
      if (holds[i].fence_cycle < 0) return 1'b0;
      if (scoreboard.pending_before(holds[i].old_queues, holds[i].fence_cycle) > 0) return 1'b0;
      model.hold_end[log_key&32'hF_FFFF][holds[i].epoch] = cycle_count;
      if (log_key[20]) pcp_hold_ended[log_key[19:16]] = 1'b1;
      holds.delete(i);
    end
    return 1'b1;
  endfunction

  // a frame of the old epoch that cannot have left an old queue keeps the hold
  function bit hold_certain(int log_key);
    foreach (holds[i]) begin
      if (holds[i].log_key == log_key && !holds[i].possible &&
          scoreboard.paused_in_queue(holds[i].old_queues, holds[i].accept_cycle)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // holds seen to have ended let the later frames of their keys be checked in full
  function void sweep_holds();
    int keys[$];
    foreach (holds[i]) if (!(holds[i].log_key inside {keys})) keys.push_back(holds[i].log_key);
    foreach (keys[i]) void'(hold_released(keys[i]));
  endfunction

  function void report_holds();
    foreach (model.log_keys[i]) begin
      int keys[$];
      blocking_keys(model.log_keys[i], keys);
      $display("staged key %h", model.log_keys[i]);
      foreach (holds[h]) begin
        if (!(holds[h].log_key inside {keys})) continue;
        $display("  hold of key %h", holds[h].log_key);
        $display("  hold accepted at %0d, fenced at %0d, old queues %p", holds[h].accept_cycle,
                 holds[h].fence_cycle, holds[h].old_queues);
        foreach (holds[h].old_queues[q]) scoreboard.report_queue(holds[h].old_queues[q]);
      end
      if (model.hold_end.exists(model.log_keys[i] & 32'hF_FFFF))
        $display("  holds seen ended %p", model.hold_end[model.log_keys[i]&32'hF_FFFF]);
    end
  endfunction

  // keys whose holds refuse a staged key: its own, for a flow entry every held PCP entry of its
  // port, and for a PCP entry every held flow entry of its port
  function void blocking_keys(int log_key, ref int keys[$]);
    keys.delete();
    keys.push_back(log_key);
    foreach (holds[i]) begin
      if (holds[i].log_key[20] != log_key[20] && holds[i].log_key[19:16] == log_key[19:16] &&
          !(holds[i].log_key inside {keys})) begin
        keys.push_back(holds[i].log_key);
      end
    end
  endfunction

  // a standing hold 32,768 or more epochs old refuses commits with BUSY: 1 when certain, 2 when
  // possible because its end is not yet seen
  function int aged_hold();
    int keys[$];
    int aged;
    foreach (holds[i]) begin
      if (((model.epoch - holds[i].epoch) & 32'hFFFF) >= 32'h8000 &&
          !(holds[i].log_key inside {keys})) begin
        keys.push_back(holds[i].log_key);
      end
    end
    aged = 0;
    foreach (keys[i]) begin
      if (hold_certain(keys[i])) aged = 1;
      else if (aged == 0 && !hold_released(keys[i])) aged = 2;
    end
    return aged;
  endfunction

  function void holds_completed();
    foreach (holds[i]) if (holds[i].fence_cycle < 0) holds[i].fence_cycle = cycle_count;
  endfunction

  // the holds that the staged entries would make
  function void staged_holds(ref lub_hold made[$]);
    lub_bank old_bank;
    lub_staged old_regs;
    lub_hold hold;
    made.delete();
    old_bank = model.bank[model.epoch&1];
    old_regs = model.regs[model.epoch&1];
    foreach (model.log_keys[i]) begin
      if (model.makes_hold(
              model.log_keys[i], old_bank, old_regs, model.bank[(model.epoch+1)&1], model.shadow
          )) begin
        hold = new();
        hold.log_key = model.log_keys[i];
        model.key_queues(old_bank, old_regs, model.log_keys[i], hold.old_queues);
        hold.fence_cycle = -1;
        made.push_back(hold);
      end
    end
    staged_multicast_holds(made);
  endfunction

  // holds that a multicast remap may make, which refuse a later commit only possibly
  function void staged_multicast_holds(ref lub_hold made[$]);
    lub_bank old_bank;
    lub_staged old_regs;
    lub_hold hold;
    old_bank = model.bank[model.epoch&1];
    old_regs = model.regs[model.epoch&1];
    foreach (model.log_keys[i]) begin
      if (model.multicast_hold(
              model.log_keys[i], old_bank, old_regs, model.bank[(model.epoch+1)&1], model.shadow
          )) begin
        hold = new();
        hold.log_key = model.log_keys[i];
        model.key_queues(old_bank, old_regs, model.log_keys[i], hold.old_queues);
        hold.fence_cycle = -1;
        hold.possible = 1'b1;
        made.push_back(hold);
      end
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
    int held;
    int aged;
    int keys[$];
    bit busy_possible;
    bit released[int];
    longint start;
    lub_hold made[$];
    busy_possible = model.commit_pending;
    expected = model.check_commit(ports, expected_over, expected_index);
    sweep_holds();
    foreach (model.log_keys[i]) begin
      blocking_keys(model.log_keys[i], keys);
      foreach (keys[k]) released[keys[k]] = hold_released(keys[k]);
    end
    start = cycle_count;
    scoreboard.open_window();
    apb.commit(ports, new_epoch, error, over, over_index);

    // the previous commit may have completed since the model last looked
    if (busy_possible && error != COMMIT_BUSY) begin
      model.commit_complete();
      holds_completed();
      expected = model.check_commit(ports, expected_over, expected_index);
    end

    if (expected != COMMIT_BUSY) begin
      aged = aged_hold();
      if (aged == 1 || (aged == 2 && error == COMMIT_BUSY)) expected = COMMIT_BUSY;
    end

    // HOLD_PENDING is certain while a fenced frame cannot have left, and possible until all have
    if (expected == COMMIT_OK) begin
      held = 0;
      foreach (model.log_keys[i]) begin
        blocking_keys(model.log_keys[i], keys);
        foreach (keys[k]) begin
          if (released.exists(keys[k]) && released[keys[k]]) continue;
          if (hold_certain(keys[k])) held = 1;
          else if (held == 0 && !hold_released(keys[k])) held = 2;
        end
      end
      // a held PCP entry of a staged flow's port may still refuse it after the hold is seen to
      // end, because what the scoreboard sees leave is only a bound on the fences
      if (held == 0 && error == COMMIT_HOLD_PENDING) begin
        foreach (model.log_keys[i]) begin
          if (model.log_keys[i][20]) continue;
          if (pcp_hold_ended.exists(model.log_keys[i][19:16])) held = 2;
        end
      end
      if (held == 1 || (held == 2 && error == COMMIT_HOLD_PENDING)) expected = COMMIT_HOLD_PENDING;
    end

    if (error == COMMIT_HOLD_PENDING && expected != COMMIT_HOLD_PENDING) report_holds();

    // a staging command still running refuses the commit, which only timing can show
    if (staging_ok && error == COMMIT_STAGING) expected = COMMIT_STAGING;
    if (error == COMMIT_OK && expected == COMMIT_OK) staged_holds(made);
    scoreboard.close_window(error == COMMIT_OK);
    foreach (made[i]) begin
      made[i].accept_cycle = start;
      made[i].epoch = model.epoch;
      holds.push_back(made[i]);
    end
    coverage.sample_commit(error);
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
      if (!busy && scoreboard.outstanding() == 0) break;
      cycles(16);
    end
    if (cycle_count - start >= limit) begin
      fail($sformatf(
           "drain: %0d frames still outstanding after %0d cycles", scoreboard.outstanding(), limit
           ));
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
                    expected_ports[p].rx_frames + scoreboard.resync_frames[p], "RX_FRAMES", p);
      check_counter(port_reg(p, PortRxBytes),
                    expected_ports[p].rx_bytes - scoreboard.oversize_excess[p],
                    expected_ports[p].rx_bytes + scoreboard.resync_bytes[p], "RX_BYTES", p);
      check_counter(port_reg(p, PortRxErrors), expected_ports[p].rx_errors,
                    expected_ports[p].rx_errors, "RX_ERRORS", p);
      check_counter(port_reg(p, PortRxDrops), expected_ports[p].rx_drops,
                    expected_ports[p].rx_drops + expected_ports[p].rx_drops_extra, "RX_DROPS", p);
      check_counter(port_reg(p, PortTxFrames), expected_ports[p].tx_frames,
                    expected_ports[p].tx_frames, "TX_FRAMES", p);
      check_counter(port_reg(p, PortTxBytes), expected_ports[p].tx_bytes,
                    expected_ports[p].tx_bytes, "TX_BYTES", p);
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

  task finish();
    coverage.report();
    $display("cycles %0d, register accesses %0d", cycle_count, apb.accesses);
    $display("residence stamps checked %0d, bounds checked %0d, frames delivered %0d",
             scoreboard.tuser_checked, scoreboard.bound_checked, scoreboard.delivered_frames);
    if (scoreboard.bound_unknown > 0)
      $display("bounds not known past the egress history: %0d", scoreboard.bound_unknown);
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", error_count);
    $finish;
  endtask
endclass
