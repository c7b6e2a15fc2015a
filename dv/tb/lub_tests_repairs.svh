// helpers of the reset and register tests below
class lub_test_repair extends lub_test_more;
  localparam int Offsets = 48;

  function new(lub_env env);
    super.new(env);
  endfunction

  // the register clock edge at which the slave samples the setup phase of the next access
  task wait_setup();
    do @(posedge env.apb_vif.pclk); while (!(env.apb_vif.psel && !env.apb_vif.penable));
  endtask

  // a core reset asserted between two core edges, offset core cycles after the setup phase
  task core_reset_after_setup(int offset);
    wait_setup();
    repeat (offset) @(posedge env.ctrl_vif.clk);
    @(negedge env.ctrl_vif.clk);
    env.ctrl_vif.rst_n <= 1'b0;
    @(posedge env.ctrl_vif.clk);
    env.scoreboard.core_reset();
    env.cycles(8);
    env.ctrl_vif.rst_n <= 1'b1;
  endtask

  task reg_reset_after_setup(int offset);
    wait_setup();
    repeat (offset) @(posedge env.ctrl_vif.clk);
    @(negedge env.ctrl_vif.clk);
    env.apb_vif.presetn <= 1'b0;
    repeat (4) @(posedge env.apb_vif.pclk);
    env.apb_vif.presetn <= 1'b1;
  endtask

  // every configuration register whose value the model predicts
  function void model_registers(ref bit [15:0] addrs[$]);
    addrs = '{
        RegIrqEnable, RegFlowEthertype, RegLosslessClasses, RegHistBinWidth, RegStageKey,
        RegStageDest, RegPortEnable, RegQueueEnable0, RegQueueEnable0 + 16'h4,
        RegQueueEnable0 + 16'h8, RegHeadroomRegion
    };
    for (int k = 0; k < NumPools; k++) addrs.push_back(RegPoolSize + 16'(4 * k));
    for (int g = 0; g < NumGroups; g++) addrs.push_back(RegResv + 16'(4 * g));
    for (int g = 0; g < NumMcGroups; g++) addrs.push_back(RegMcGroup + 16'(4 * g));
    for (int p = 0; p < NumRu; p++) begin
      addrs.push_back(copy_reg(p, CopyResv));
      addrs.push_back(copy_reg(p, CopyHeadroom));
      addrs.push_back(copy_reg(p, CopyLossy));
    end
    for (int p = 0; p < NumPorts; p++) begin
      addrs.push_back(port_reg(p, PortCfg));
      addrs.push_back(port_reg(p, PortShaperRate));
      addrs.push_back(port_reg(p, PortShaperBurst));
      addrs.push_back(preempt_reg(p, PreemptCfg));
    end
    for (int q = 0; q < NumQueues; q++) begin
      addrs.push_back(queue_reg(q, QueueCfg));
      addrs.push_back(queue_reg(q, QueueQuantum));
      addrs.push_back(queue_reg(q, QueueShaperRate));
      addrs.push_back(queue_reg(q, QueueShaperBurst));
      addrs.push_back(queue_reg(q, QueueMin));
    end
    for (int i = 0; i < NumPortPrios; i++) begin
      addrs.push_back(pp_reg(i, PpHeadroom));
      addrs.push_back(pp_reg(i, PpThresh));
    end
  endfunction
endclass

// reads of ID and STATUS cut by a core reset at each core cycle of the first 48 after their setup
// phase, with the register clock at 100 MHz
class lub_test_repair_apb_core_reset extends lub_test_repair;
  function new(lub_env env);
    super.new(env);
    env.apb_vif.slow_clock = 1'b1;
    env.max_cycles = 1_000_000;
  endfunction

  task body();
    bit [15:0] addrs[2];
    bit [31:0] data;
    bit error;
    bit aborted;
    int refused;
    int carried;
    addrs = '{RegId, RegStatus};
    refused = 0;
    carried = 0;
    foreach (addrs[a]) begin
      for (int offset = 0; offset < Offsets; offset++) begin
        bit good;
        fork
          env.apb.transfer(1'b0, addrs[a], 0, 4'h0, data, error, aborted);
          core_reset_after_setup(offset);
        join
        if (aborted) fail($sformatf("the read of %h cut by a core reset was abandoned", addrs[a]));

        // OKAY with the register's value or PSLVERR with zero, and nothing in between
        if (error) good = data == 0;
        else if (addrs[a] == RegId) good = data == 32'h4C55_4254;
        else good = data[0] && data[31:4] == 0;
        if (error) refused++;
        else carried++;
        if (!good) begin
          fail($sformatf("read of %h with the core reset %0d core cycles after its setup phase: PRDATA %h, PSLVERR %0d",
                         addrs[a], offset, data, error));
        end
        env.after_core_reset();
      end
    end
    $display("METRIC reads_refused=%0d", refused);
    $display("METRIC reads_carried=%0d", carried);
    if (refused == 0 || carried == 0) fail("the sweep never placed the reset on both sides of the read");
    env.read_check(RegId);
    env.expect_reg(RegStatus, 1, 32'hF, "STATUS after the sweep");
    env.drain();
    env.check_empty();
  endtask
endclass

// a register reset at each core cycle of the first 48 after the setup phase of a write, under
// traffic; the register written keeps its old value or takes the new one, and nothing else moves
class lub_test_repair_apb_reg_reset extends lub_test_repair;
  function new(lub_env env);
    super.new(env);
    env.max_cycles = 1_000_000;
  endfunction

  // registers whose values the traffic of the default plan does not depend on: a threshold of a
  // lossy port-priority, a quantum, and a queue shaper rate far above the line rate
  function void target(int kind, int offset, output bit [15:0] addr, output bit [31:0] old_value,
                       output bit [31:0] new_value);
    case (kind)
      0: begin
        addr = pp_reg(offset, PpThresh);
        old_value = 32'h25A5_1A5A;
        new_value = 32'h5A5A_65A5;
      end
      1: begin
        addr = queue_reg(offset, QueueQuantum);
        old_value = 32'h0000_A5A5;
        new_value = 32'h0000_5A5A;
      end
      default: begin
        addr = queue_reg(offset, QueueShaperRate);
        old_value = 32'h005A_A5A5;
        new_value = 32'h00A5_5A5A;
      end
    endcase
  endfunction

  task body();
    bit [15:0] touched[$];
    bit [15:0] addrs[$];
    bit [15:0] addr;
    bit [31:0] old_value;
    bit [31:0] new_value;
    bit [31:0] data;
    bit error;
    bit aborted;
    int kinds;
    int kept;
    int written;
    env.default_plan(1'b0);
    env.apply_plan(env.plan);
    env.driver[8].rate_percent = 50;
    env.driver[9].rate_percent = 50;
    fork
      load(10'h3FF);
    join_none
    env.cycles(2000);

    kinds = env.shaper_en ? 3 : 2;
    kept = 0;
    written = 0;
    for (int kind = 0; kind < kinds; kind++) begin
      for (int offset = 0; offset < Offsets; offset++) begin
        target(kind, offset, addr, old_value, new_value);
        env.write(addr, old_value);
        fork
          env.apb.transfer(1'b1, addr, new_value, 4'hF, data, error, aborted);
          reg_reset_after_setup(offset);
        join
        env.apb.reg_read(addr, data);
        if (data == old_value) kept++;
        else if (data == new_value) written++;
        else begin
          fail($sformatf("register %h reads %h after a register reset %0d core cycles into its write of %h over %h",
                         addr, data, offset, new_value, old_value));
        end
        env.model.write_reg(addr, data);
        touched.push_back(addr);
      end
    end
    $display("METRIC writes_kept_old=%0d", kept);
    $display("METRIC writes_carried=%0d", written);
    if (kept == 0 || written == 0) fail("the sweep never placed the reset on both sides of the write");
    loading = 1'b0;

    // the registers written keep what was read after each reset, and every other is untouched
    foreach (touched[i]) env.read_check(touched[i]);
    model_registers(addrs);
    foreach (addrs[i]) env.read_check(addrs[i]);
    for (int p = 0; p < NumPorts; p++) env.gate_read_all(p);
    env.drain();
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

// DROP_FRAMES counts only unicast frames dropped for lack of a budget, in the queue they were
// charged to; drops at classification, frames of a disabled port and bad frames count only in
// RX_DROPS
class lub_test_repair_drop_frames extends lub_test;
  function new(lub_env env);
    super.new(env);
  endfunction

  function bit [79:0] queue_set(int queues[$]);
    bit [79:0] mask;
    mask = '0;
    foreach (queues[i]) mask[queues[i]] = 1'b1;
    return mask;
  endfunction

  task body();
    fault_e faults[$] = '{
        FAULT_TUSER,
        FAULT_RUNT,
        FAULT_OVERSIZE,
        FAULT_KEEP_ZERO,
        FAULT_KEEP_HOLE,
        FAULT_KEEP_SHORT
    };
    int error;
    port_counts_t ports[NumPorts];
    queue_counts_t queues[NumQueues];

    // PCP 0 of DU port 8 to a disabled queue, PCP 1 to a queue of the other direction
    env.stage_pcp(8, 0, KIND_UNICAST, 0, 0, 0, error);
    env.stage_pcp(8, 1, KIND_UNICAST, 70, 1, 0, error);
    env.write(RegQueueEnable0, 32'hFFFF_FFFE);
    env.commit_and_wait(10'h100);
    env.driver[8].put(make_frame(8, 200, 1'b0, 0, 1'b0, 0));
    env.driver[8].put(make_frame(8, 300, 1'b1, 1, 1'b0, 0));
    env.drain();
    env.check_counters(10'h100, queue_set('{0, 70}));

    // frames of disabled ingress ports, whose entries name queues that are enabled
    env.stage_pcp(3, 2, KIND_UNICAST, 66, 2, 0, error);
    env.stage_pcp(9, 2, KIND_UNICAST, 10, 2, 0, error);
    env.commit_and_wait(10'h208);
    env.write(RegPortEnable, 32'h1F7);
    env.commit_and_wait(10'h208);
    for (int i = 0; i < 3; i++) begin
      env.driver[3].put(make_frame(3, 100 + 400 * i, 1'b1, 2, 1'b0, 0));
      env.driver[9].put(make_frame(9, 100 + 400 * i, 1'b1, 2, 1'b0, 0));
    end
    env.drain();
    env.check_counters(10'h208, queue_set('{66, 10}));

    // bad frames to a queue that takes good ones
    env.stage_pcp(8, 2, KIND_UNICAST, 2, 2, 0, error);
    env.commit_and_wait(10'h100);
    foreach (faults[i]) begin
      int size;
      size = faults[i] == FAULT_RUNT ? 40 : faults[i] == FAULT_OVERSIZE ? 9300 : 600;
      env.driver[8].put(make_frame(8, size, 1'b1, 2, 1'b0, 0, faults[i]));
    end
    env.driver[8].put(make_frame(8, 500, 1'b1, 2, 1'b0, 0));
    env.drain();
    env.check_counters(10'h101, queue_set('{2}));

    // frames past the shared space of that queue while its priority is paused
    env.write(queue_reg(2, QueueCfg), 32'h00);
    env.stall_ok = 1'b1;
    env.pause.set_bit(0, 2, 1'b1);
    for (int i = 0; i < 6; i++) env.driver[8].put(make_frame(8, 9216, 1'b1, 2, 1'b0, 0));
    env.wait_drivers_idle();
    env.cycles(500);
    env.pause.set_bit(0, 2, 1'b0);
    env.drain();
    env.scoreboard.final_check(ports, queues, 1'b1);
    if (env.scoreboard.admission_drops == 0) fail("no frame was dropped for lack of a budget");
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

// RX_BYTES of the fragment discarded after a core reset: frames presented while the ports
// initialize, one past 9,216 bytes on each port kind, and the tail of a frame cut by the reset
class lub_test_repair_fragment_bytes extends lub_test_review;
  localparam int CutPort = 2;

  function new(lub_env env);
    super.new(env);
  endfunction

  // the rest of a cut frame, driven on the port as the MAC would send it
  task send_tail(lub_frame tail);
    virtual lub_port_if vif;
    vif = env.port_vif[tail.port];
    foreach (tail.keeps[b]) begin
      vif.s_tvalid <= 1'b1;
      vif.s_tdata  <= env.driver[tail.port].beat_data(tail, b);
      vif.s_tkeep  <= tail.keeps[b];
      vif.s_tlast  <= b == tail.keeps.size() - 1;
      vif.s_tuser  <= 1'b0;
      do @(posedge env.ctrl_vif.clk); while (!vif.s_tready);
      if (b == 0) begin
        tail.first_cycle = cycle_count;
        env.scoreboard.frame_started(tail);
      end
    end
    tail.last_cycle = cycle_count;
    vif.s_tvalid <= 1'b0;
    vif.s_tlast  <= 1'b0;
    env.scoreboard.frame_ended(tail);
  endtask

  task body();
    lub_frame cut;
    lub_frame tail;
    longint beats_before;
    int accepted;
    env.default_plan(1'b0);
    env.apply_plan(env.plan);

    // fragments waiting at the ports when they leave the reset
    env.driver[0].resync_size = 160;
    env.driver[8].resync_size = 200;
    env.driver[1].resync_size = 9400;
    env.driver[9].resync_size = 9600;

    // a frame of 40 beats cut by the reset after 20
    beats_before = env.driver[CutPort].beats_sent;
    cut = make_frame(CutPort, 320, 1'b1, 0, 1'b0, 0);
    env.driver[CutPort].put(cut);
    while (env.driver[CutPort].beats_sent - beats_before < 20) @(posedge env.ctrl_vif.clk);
    env.ctrl_vif.rst_n <= 1'b0;
    @(posedge env.ctrl_vif.clk);
    env.scoreboard.core_reset();
    env.cycles(2);
    accepted = env.driver[CutPort].beats_sent - beats_before;

    // the driver's own short frame waits until the tail is sent
    env.driver[CutPort].next_start = 64'h7FFF_FFFF_FFFF;
    env.cycles(8);
    env.ctrl_vif.rst_n <= 1'b1;
    env.after_core_reset();
    tail = new();
    tail.port = CutPort;
    tail.bytes_per_beat = 8;
    tail.id = next_frame_id();
    tail.tuser = 1'b0;
    for (int i = accepted * 8; i < cut.data.size(); i++) tail.data.push_back(cut.data[i]);
    for (int b = accepted; b < cut.keeps.size(); b++) begin
      tail.keeps.push_back(cut.keeps[b]);
      tail.idle_after.push_back(0);
    end
    tail.size = tail.data.size();
    $display("core reset after %0d of %0d beats, tail of %0d bytes", accepted, cut.keeps.size(),
             tail.size);
    send_tail(tail);
    env.driver[CutPort].next_start = 0;
    env.wait_drivers_idle();
    env.cycles(200);
    env.check_counters(10'h307, '0);

    // frames pass after the fragments
    env.driver[0].resync_size = 16;
    env.driver[1].resync_size = 16;
    env.driver[8].resync_size = 64;
    env.driver[9].resync_size = 64;
    env.apply_plan(env.plan);
    env.traffic(10'h307, 6, 12);
    close(10'h3FF, 10'h3FF);
  endtask
endclass

// GATE_CTRL.ENABLE cleared while a change is pending cancels it with CODE REFUSED_DISABLED and
// without GATE_EVENTS.REFUSED, also after a refused second request
class lub_test_repair_gate_disable_code extends lub_test_gate;
  function new(lub_env env);
    super.new(env);
  endfunction

  // a change 50 ms ahead of the time of day, pending on the port
  task pend(int port);
    bit [31:0] data;
    env.gate_write(port, GateCtrl, 32'h0000_FF01);
    env.gate_list(port, now() + 50_000_000, 100_000, '{8'h0F, 8'hF0}, '{GateOpSet, GateOpSet},
                  '{50_000, 50_000});
    env.gate_write(port, GateConfigChange, 1);
    env.gate_read(port, GateChangeStatus, data);
    $display("port %0d CHANGE_STATUS %h with the change pending", port, data);
  endtask

  task cancel(int port);
    bit [31:0] data;
    env.gate_write(port, GateCtrl, 32'h0000_FF00);
    env.cycles(10);
    env.gate_read(port, GateChangeStatus, data);
    $display("port %0d CHANGE_STATUS %h after ENABLE was cleared", port, data);
    env.gate_read(port, GateEvents, data);
    env.expect_reg(RegIrqStatus, 0, 32'h20, "IRQ_STATUS.GATE_REFUSED after the cancel");
  endtask

  task body();
    bit [31:0] data;
    pend(3);
    cancel(3);

    // a second request refused with REFUSED_PENDING before the cancel
    pend(9);
    env.gate_write(9, GateConfigChange, 1);
    env.gate_read(9, GateChangeStatus, data);
    env.gate_read(9, GateEvents, data);
    env.gate_write(9, GateEvents, 32'hF);
    env.apb.reg_write(RegIrqStatus, 32'h20);
    cancel(9);
    env.cycles(5000);
    env.gate_read_all(3);
    env.gate_read_all(9);
  endtask
endclass

// every writable register written with all ones and all zeros reads back its fields as the
// register map gives them; STAGE_CMD, COMMIT and CONFIG_CHANGE start an action and are not written
class lub_test_repair_stage_dest_mask extends lub_test;
  int checked;

  function new(lub_env env);
    super.new(env);
    env.max_cycles = 2_000_000;
  endfunction

  task expect_value(bit [15:0] addr, bit [31:0] expected, string what);
    bit [31:0] data;
    bit error;
    bit aborted;
    env.apb.transfer(1'b0, addr, 0, 4'h0, data, error, aborted);
    checked++;
    if (error || data != expected) begin
      fail($sformatf("register %h reads %h with PSLVERR %0d after %s, expected %h", addr, data,
                     error, what, expected));
    end
  endtask

  // ones and zeros give the fields; a register that a write clears reads zero after both
  task sweep(bit [15:0] addr, bit [31:0] ones, bit clears = 1'b0);
    bit [31:0] old_value;
    env.apb.reg_read(addr, old_value);
    env.write(addr, 32'hFFFF_FFFF);
    expect_value(addr, clears ? 32'd0 : ones, "a write of all ones");
    env.write(addr, 32'h0000_0000);
    expect_value(addr, 32'd0, "a write of all zeros");
    if (!clears) env.write(addr, old_value);
  endtask

  task body();
    env.write(RegStageDest, 32'h0008_0000);
    expect_value(RegStageDest, 32'h0000_0000, "a write of the reserved bit 19");

    // global, staging and partition registers
    sweep(RegIrqStatus, 0, 1'b1);
    sweep(RegIrqEnable, 32'h0000_00FF);
    sweep(RegFlowEthertype, 32'h0000_FFFF);
    sweep(RegLosslessClasses, 32'h0000_00FF);
    sweep(RegHistBinWidth, 32'h0000_FFFF);
    sweep(RegStageKey, 32'h000F_FFFF);
    sweep(RegStageDest, 32'h80F7_7F03);
    sweep(RegPortEnable, 32'h0000_03FF);
    sweep(RegQueueEnable0, 32'hFFFF_FFFF);
    sweep(RegQueueEnable0 + 16'h4, 32'hFFFF_FFFF);
    sweep(RegQueueEnable0 + 16'h8, 32'h0000_FFFF);
    for (int k = 0; k < NumPools; k++) sweep(RegPoolSize + 16'(4 * k), 32'h0000_7FFF);
    sweep(RegHeadroomRegion, 32'h0000_7FFF);
    for (int g = 0; g < NumGroups; g++) sweep(RegResv + 16'(4 * g), 32'h0003_7FFF);
    for (int k = 0; k < NumPools; k++) sweep(RegPoolWatermark + 16'(4 * k), 0, 1'b1);
    for (int g = 0; g < NumMcGroups; g++) sweep(RegMcGroup + 16'(4 * g), 32'h0000_00FF);

    // copy, port, preemption, queue and port-priority blocks
    for (int p = 0; p < NumRu; p++) begin
      sweep(copy_reg(p, CopyResv), 32'h0000_07FF);
      sweep(copy_reg(p, CopyHeadroom), 32'h0000_07FF);
      sweep(copy_reg(p, CopyLossy), 32'h0000_07FF);
      sweep(copy_reg(p, CopyDrops), 0, 1'b1);
    end
    for (int p = 0; p < NumPorts; p++) begin
      sweep(port_reg(p, PortCfg), 32'h00FF_073F);
      sweep(port_reg(p, PortShaperRate), 32'h00FF_FFFF);
      sweep(port_reg(p, PortShaperBurst), 32'h000F_FFFF);
      sweep(preempt_reg(p, PreemptCfg), 32'h0000_01FF);
    end

    // an alpha code above 9 is stored as 9
    for (int q = 0; q < NumQueues; q++) begin
      sweep(queue_reg(q, QueueCfg), 32'h0000_0091);
      sweep(queue_reg(q, QueueQuantum), 32'h0000_FFFF);
      sweep(queue_reg(q, QueueShaperRate), 32'h00FF_FFFF);
      sweep(queue_reg(q, QueueShaperBurst), 32'h000F_FFFF);
      sweep(queue_reg(q, QueueMin), 32'h0003_7FFF);
      sweep(queue_reg(q, QueueWatermark), 0, 1'b1);
    end

    // A zero XOFF threshold raises XOFF at once, so the classes are lossless meanwhile.
    env.write(RegLosslessClasses, 32'hFF);
    for (int i = 0; i < NumPortPrios; i++) begin
      sweep(pp_reg(i, PpHeadroom), 32'h0000_7FFF);
      sweep(pp_reg(i, PpThresh), 32'h7FFF_7FFF);
    end
    env.cycles(100);
    env.write(RegLosslessClasses, 32'h00);
    for (int c = 0; c < NumPrios; c++) begin
      for (int b = 0; b < 16; b++) sweep(RegHistBase + 16'(c * 'h40 + 4 * b), 0, 1'b1);
    end

    // gate registers
    for (int p = 0; p < NumPorts; p++) begin
      sweep(gate_reg(p, GateCtrl), 32'h0000_FF01);
      sweep(gate_reg(p, GateAdminBaseLo), 32'hFFFF_FFFF);
      sweep(gate_reg(p, GateAdminBaseHi), 32'hFFFF_FFFF);
      sweep(gate_reg(p, GateAdminCycle), 32'hFFFF_FFFF);
      sweep(gate_reg(p, GateAdminLength), 32'h0000_003F);
      sweep(gate_reg(p, GateHoldAdvance), 32'hFFFF_FFFF);
      sweep(gate_reg(p, GateHoldBytes), 32'h0000_3FFF);
      sweep(gate_reg(p, GateRate), 32'h0000_FFFF);
      sweep(gate_reg(p, GateAllowance), 32'h0000_FFFF);
      sweep(gate_reg(p, GateOverruns), 0, 1'b1);
      sweep(gate_reg(p, GateEvents), 0, 1'b1);
      for (int i = 0; i < GateEntries; i++) begin
        sweep(gate_reg(p, GateEntryBase + 9'(8 * i)), 32'h0000_03FF);
        sweep(gate_reg(p, GateEntryBase + 9'(8 * i + 4)), 32'hFFFF_FFFF);
      end
    end
    $display("METRIC registers_checked=%0d", checked);
    for (int p = 0; p < NumPorts; p++) env.gate_read_all(p);
  endtask
endclass

// GATE_CTRL.ENABLE cleared while hold is high: hold falls within 4 cycles of the write
class lub_test_repair_hold_disable extends lub_test_gate;
  localparam int Port = 5;

  bit hold_seen[$];
  longint hold_cycle[$];
  bit watching;

  function new(lub_env env);
    super.new(env);
  endfunction

  task watch_hold();
    while (watching) begin
      @(posedge env.ctrl_vif.clk);
      hold_seen.push_back(env.port_vif[Port].hold);
      hold_cycle.push_back(cycle_count);
    end
  endtask

  task body();
    int code;
    int waited;
    longint issued;
    longint done;
    longint fell;
    bit [31:0] data;
    env.write(preempt_reg(Port, PreemptCfg), 32'h1FF);
    env.gate_write(Port, GateCtrl, 32'h0000_FF01);
    env.gate_list(Port, 0, 34_000, '{8'hFF, 8'h80, 8'hFF}, '{GateOpSet, GateOpHold, GateOpRelease},
                  '{2_000, 30_000, 2_000});
    env.gate_change(Port, code, GATE_CODE_PENDING);
    wait_change(Port);
    waited = 0;
    while (env.port_vif[Port].hold !== 1'b1 && waited < 40_000) begin
      env.cycles(1);
      waited++;
    end
    if (env.port_vif[Port].hold !== 1'b1) begin
      fail($sformatf("hold of port %0d never rose under the set-and-hold entry", Port));
      return;
    end
    env.cycles(200);

    // hold is sampled at every core edge from the write on
    watching = 1'b1;
    fork
      watch_hold();
    join_none
    issued = cycle_count;
    env.gate_write(Port, GateCtrl, 32'h0000_FF00);
    done = cycle_count;
    env.cycles(2000);
    watching = 1'b0;
    env.cycles(1);
    fell = -1;
    foreach (hold_seen[i]) begin
      if (!hold_seen[i] && fell < 0) fell = hold_cycle[i];
      if (hold_seen[i] && fell >= 0) begin
        fail($sformatf("hold of port %0d high again at cycle %0d after it fell at %0d", Port,
                       hold_cycle[i], fell));
        break;
      end
    end
    $display("GATE_CTRL written from cycle %0d to %0d, hold low from cycle %0d", issued, done, fell);
    if (fell < 0) fail($sformatf("hold of port %0d stayed high after ENABLE was cleared", Port));
    else if (fell > done + 4) begin
      fail($sformatf("hold of port %0d fell at cycle %0d, more than 4 cycles after the write ended at %0d",
                     Port, fell, done));
    end
    env.gate_read(Port, GateOperState, data);
    env.gate_read_all(Port);
  endtask
endclass

function automatic lub_test make_repair_test(string name, lub_env env);
  lub_test_repair_apb_core_reset repair_apb_core_reset;
  lub_test_repair_apb_reg_reset repair_apb_reg_reset;
  lub_test_repair_drop_frames repair_drop_frames;
  lub_test_repair_fragment_bytes repair_fragment_bytes;
  lub_test_repair_gate_disable_code repair_gate_disable_code;
  lub_test_repair_stage_dest_mask repair_stage_dest_mask;
  lub_test_repair_hold_disable repair_hold_disable;
  case (name)
    "repair_apb_core_reset": begin
      repair_apb_core_reset = new(env);
      return repair_apb_core_reset;
    end
    "repair_apb_reg_reset": begin
      repair_apb_reg_reset = new(env);
      return repair_apb_reg_reset;
    end
    "repair_drop_frames": begin
      repair_drop_frames = new(env);
      return repair_drop_frames;
    end
    "repair_fragment_bytes": begin
      repair_fragment_bytes = new(env);
      return repair_fragment_bytes;
    end
    "repair_gate_disable_code": begin
      repair_gate_disable_code = new(env);
      return repair_gate_disable_code;
    end
    "repair_stage_dest_mask": begin
      repair_stage_dest_mask = new(env);
      return repair_stage_dest_mask;
    end
    "repair_hold_disable": begin
      repair_hold_disable = new(env);
      return repair_hold_disable;
    end
    default: return null;
  endcase
endfunction
