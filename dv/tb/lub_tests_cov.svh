// untagged frames without a flow identifier, and frames dropped at classification for each reason
class lub_test_cov_classify extends lub_test;
  bit [2:0] default_prio[NumPorts];
  lub_flow flows[$];
  int frame_kinds[4];

  function new(lub_env env);
    super.new(env);
  endfunction

  function void entry(int port, bit ecpri, int key, kind_e kind, int dest, int cls);
    lub_flow flow;
    flow = make_flow(port, ecpri, ecpri ? key : 0, 1'b1, ecpri ? 0 : key, kind, dest, cls);
    flows.push_back(flow);
    env.add_flow(flow);
  endfunction

  // whether the entries of this test drop a frame, under the reset parsing registers
  function bit dropped(lub_frame frame);
    int pcp;
    pcp = frame.has_vlan ? frame.pcp : default_prio[frame.port];
    foreach (flows[i]) begin
      if (flows[i].port == frame.port && frame.ecpri && flows[i].ecpri &&
          flows[i].flow_id == frame.flow_id) begin
        return drops_entry(flows[i]);
      end
    end
    foreach (flows[i]) begin
      if (flows[i].port == frame.port && !flows[i].ecpri && flows[i].pcp == pcp) begin
        return drops_entry(flows[i]);
      end
    end
    return 1'b1;
  endfunction

  function bit drops_entry(lub_flow flow);
    if (flow.kind == KIND_DROP) return 1'b1;
    if (flow.kind == KIND_MULTICAST) return !env.mcast_en || flow.dest != 1;
    if ((flow.port < NumRu) != (flow.dest >= 64)) return 1'b1;
    return flow.dest inside {21, 70};
  endfunction

  // a frame of one of the four header kinds, with a flow identifier from the table or a miss
  function lub_frame random_frame(int port, int identifiers[$], int max_size = 700);
    bit has_vlan;
    bit ecpri;
    int flow_id;
    int kind;
    kind = $urandom_range(3);
    frame_kinds[kind]++;
    has_vlan = kind[0];
    ecpri = kind[1];
    flow_id = $urandom_range(3) == 0 ? $urandom_range(16'hFFFF) :
        identifiers[$urandom_range(identifiers.size()-1)];
    return make_frame(
        port, $urandom_range(64, max_size), has_vlan, $urandom_range(7), ecpri, flow_id
    );
  endfunction

  task configure();
    default_prio = '{5, 0, 0, 2, 0, 0, 0, 0, 3, 7};
    for (int p = 0; p < NumPorts; p++) begin
      env.write(port_reg(p, PortCfg), {8'd0, 8'd20, 5'd0, default_prio[p], 2'd0, 6'd4});
    end

    // RU port 0: its default PCP, a drop entry, a downlink queue and a disabled queue
    entry(0, 1'b0, 5, KIND_UNICAST, 69, 5);
    entry(0, 1'b0, 0, KIND_UNICAST, 64, 0);
    entry(0, 1'b0, 1, KIND_DROP, 0, 1);
    entry(0, 1'b0, 2, KIND_UNICAST, 10, 2);
    entry(0, 1'b0, 3, KIND_UNICAST, 70, 3);
    entry(0, 1'b1, 'h0200, KIND_UNICAST, 66, 2);
    entry(0, 1'b1, 'h0201, KIND_DROP, 0, 2);
    entry(0, 1'b1, 'h0202, KIND_UNICAST, 33, 1);
    entry(3, 1'b0, 2, KIND_UNICAST, 75, 2);
    entry(3, 1'b0, 7, KIND_UNICAST, 79, 7);

    // DU port 8: an uplink queue, a disabled queue, an empty group and a group of two ports
    entry(8, 1'b0, 3, KIND_UNICAST, 19, 3);
    entry(8, 1'b0, 0, KIND_UNICAST, 0, 0);
    entry(8, 1'b0, 1, KIND_DROP, 0, 1);
    entry(8, 1'b0, 2, KIND_UNICAST, 72, 2);
    entry(8, 1'b0, 5, KIND_UNICAST, 21, 5);
    entry(8, 1'b0, 6, KIND_MULTICAST, 7, 6);
    entry(8, 1'b0, 4, KIND_MULTICAST, 1, 4);
    entry(8, 1'b1, 'h0800, KIND_UNICAST, 44, 4);
    entry(8, 1'b1, 'h0801, KIND_DROP, 0, 4);
    entry(8, 1'b1, 'h0802, KIND_UNICAST, 78, 4);
    entry(8, 1'b1, 'h1000, KIND_UNICAST, 5, 5);
    entry(9, 1'b0, 7, KIND_UNICAST, 63, 7);
    entry(9, 1'b1, 'h0900, KIND_UNICAST, 28, 4);
    env.write(RegMcGroup + 16'(4 * 1), 8'h06);
    env.write(RegMcGroup + 16'(4 * 7), 0);
    env.write(RegQueueEnable0, 32'hFFDF_FFFF);
    env.write(RegQueueEnable0 + 16'h8, 32'h0000_FFBF);
    env.apply_plan(env.plan);
  endtask

  task body();
    int identifiers[NumPorts][$];
    int counts[NumPorts];
    longint unsigned drops[NumPorts];
    int expected[NumPorts];
    bit [9:0] ports;
    ports = 10'h309;
    identifiers[0] = '{'h0200, 'h0201, 'h0202};
    identifiers[3] = '{'h0300};
    identifiers[8] = '{'h0800, 'h0801, 'h0802};
    identifiers[9] = '{'h0900};
    configure();

    // every header kind under the reset parsing registers
    counts = '{40, 0, 0, 16, 0, 0, 0, 0, 48, 16};
    for (int p = 0; p < NumPorts; p++) begin
      expected[p] = 0;
      repeat (counts[p]) begin
        lub_frame frame;
        frame = random_frame(p, identifiers[p]);
        if (dropped(frame)) expected[p]++;
        env.driver[p].put(frame);
      end
    end
    env.drain();
    for (int p = 0; p < NumPorts; p++) begin
      if (!ports[p]) continue;
      env.apb.read_counter(port_reg(p, PortRxDrops), drops[p]);
      $display("port %0d: RX_DROPS %0d after the first phase, %0d expected", p, drops[p],
               expected[p]);
      if (drops[p] != expected[p]) begin
        fail($sformatf("RX_DROPS[%0d] reads %0d, the entries drop %0d", p, drops[p], expected[p]));
      end
    end

    // the flow EtherType of the plain frames, then flow offsets past the end of short frames
    env.write(RegFlowEthertype, 32'h0800);
    env.write(port_reg(0, PortCfg), {8'd0, 8'd20, 5'd0, default_prio[0], 2'd0, 6'd60});
    env.write(port_reg(8, PortCfg), {8'd0, 8'd20, 5'd0, default_prio[8], 2'd0, 6'd0});
    for (int i = 0; i < 30; i++) begin
      env.driver[0].put(random_frame(0, identifiers[0], i % 2 == 0 ? 77 : 200));
      env.driver[8].put(random_frame(8, identifiers[8]));
    end
    env.drain();

    // a new default PCP for untagged frames
    env.write(RegFlowEthertype, 32'hAEFE);
    default_prio[0] = 3'd1;
    default_prio[8] = 3'd6;
    env.write(port_reg(0, PortCfg), {8'd0, 8'd20, 5'd0, default_prio[0], 2'd0, 6'd4});
    env.write(port_reg(8, PortCfg), {8'd0, 8'd20, 5'd0, default_prio[8], 2'd0, 6'd4});
    for (int i = 0; i < 16; i++) begin
      env.driver[0].put(random_frame(0, identifiers[0]));
      env.driver[8].put(random_frame(8, identifiers[8]));
    end
    env.drain();

    // a disabled port drops its frames of the new epoch
    env.write(RegPortEnable, 10'h3F7);
    env.commit_and_wait(10'h008);
    for (int i = 0; i < 10; i++) env.driver[3].put(random_frame(3, identifiers[3]));
    $display("frames by header kind (untagged plain, tagged plain, untagged flow, tagged flow): %p",
             frame_kinds);
    close(ports, 10'h3FF);
    expect_drops();
  endtask

  // each reason of a drop at classification was seen
  function void expect_drops();
    int seen[int];
    drop_e reasons[$];
    foreach (env.model.frames[id]) begin
      if (env.model.frames[id].verdict == VERDICT_DROP) seen[env.model.frames[id].drop]++;
    end
    foreach (seen[reason]) begin
      drop_e named;
      named = drop_e'(reason);
      $display("frames dropped for %s: %0d", named.name(), seen[reason]);
    end
    reasons = '{
        DROP_ENTRY,
        DROP_DIRECTION,
        DROP_QUEUE_DISABLED,
        DROP_PORT_DISABLED,
        DROP_NO_MEMBER
    };
    foreach (reasons[i]) begin
      if (!seen.exists(int'(reasons[i]))) begin
        fail($sformatf("no frame was dropped for %s", reasons[i].name()));
      end
    end
  endfunction
endclass

// register writes with partial strobes, the lean build's feature registers, and accesses while
// the core is in reset or initializing
class lub_test_cov_csr extends lub_test_more;
  function new(lub_env env);
    super.new(env);
  endfunction

  // one read-write register of every kind, with a random index where there are several
  function void writable(ref bit [15:0] addrs[$]);
    addrs = '{
        RegIrqEnable,
        RegFlowEthertype,
        RegLosslessClasses,
        RegHistBinWidth,
        RegStageKey,
        RegStageDest,
        RegPortEnable,
        RegQueueEnable0,
        RegQueueEnable0 + 16'h4,
        RegQueueEnable0 + 16'h8,
        RegPoolSize + 16'(4 * $urandom_range(3)),
        RegHeadroomRegion,
        RegResv + 16'(4 * $urandom_range(15)),
        RegMcGroup + 16'(4 * $urandom_range(63)),
        copy_reg($urandom_range(7), CopyResv),
        copy_reg($urandom_range(7), CopyHeadroom),
        copy_reg($urandom_range(7), CopyLossy),
        port_reg($urandom_range(9), PortCfg),
        port_reg($urandom_range(9), PortShaperRate),
        port_reg($urandom_range(9), PortShaperBurst),
        queue_reg($urandom_range(79), QueueCfg),
        queue_reg($urandom_range(79), QueueQuantum),
        queue_reg($urandom_range(79), QueueShaperRate),
        queue_reg($urandom_range(79), QueueShaperBurst),
        queue_reg($urandom_range(79), QueueMin),
        pp_reg($urandom_range(79), PpHeadroom),
        pp_reg($urandom_range(79), PpThresh)
    };
  endfunction

  task partial_writes();
    bit [15:0] addrs[$];
    bit [3:0] strobes;
    for (int round = 0; round < 4; round++) begin
      writable(addrs);
      foreach (addrs[i]) begin
        strobes = round == 0 ? 4'hF : 4'($urandom_range(15));
        env.write_strobed(addrs[i], $urandom(), strobes);
        env.read_check(addrs[i]);
      end
    end
  endtask

  // watermarks, bins and COPY_DROPS are cleared whatever the strobes
  task clears(int queue, int cls);
    bit [31:0] data;
    bit [3:0] strobes;
    int bin;
    strobes = 4'($urandom_range(15));
    env.apb.reg_read(RegPoolWatermark, data);
    if (data == 0) fail("POOL_WATERMARK[0] reads 0 after traffic");
    env.apb.reg_write(RegPoolWatermark, $urandom(), strobes);
    env.expect_reg(RegPoolWatermark, 0, '1, "POOL_WATERMARK[0] after a write");
    env.apb.reg_read(queue_reg(queue, QueueWatermark), data);
    if (data == 0) fail($sformatf("QUEUE_WATERMARK[%0d] reads 0 after traffic", queue));
    env.apb.reg_write(queue_reg(queue, QueueWatermark), $urandom(), 4'h0);
    env.expect_reg(queue_reg(queue, QueueWatermark), 0, '1, "QUEUE_WATERMARK after a write");
    for (bin = 0; bin < 16; bin++) if (env.scoreboard.histogram[cls][bin] != 0) break;
    if (bin == 16) bin = 0;
    env.apb.reg_write(RegHistBase + 16'(cls * 'h40 + 4 * bin), $urandom(), 4'h0);
    env.scoreboard.histogram[cls][bin] = 0;
    env.expect_reg(RegHistBase + 16'(cls * 'h40 + 4 * bin), 0, '1, "histogram bin after a write");
    for (int p = 0; p < NumRu; p++) begin
      env.apb.reg_write(copy_reg(p, CopyDrops), $urandom(), 4'($urandom_range(15)));
      env.expect_reg(copy_reg(p, CopyDrops), 0, '1, "COPY_DROPS after a write");
    end
  endtask

  // registers of a removed feature read zero, and writes to them pass without error
  task removed_features();
    bit [15:0] addrs[$];
    bit [31:0] data;
    bit error;
    bit aborted;
    addrs = '{RegMcCells, RegHistBinWidth};
    for (int g = 0; g < NumMcGroups; g += 9) addrs.push_back(RegMcGroup + 16'(4 * g));
    for (int p = 0; p < NumRu; p++) begin
      for (int offset = 0; offset < 'h18; offset += 4) addrs.push_back(copy_reg(p, 5'(offset)));
    end
    for (int p = 0; p < NumPorts; p++) begin
      addrs.push_back(port_reg(p, PortShaperRate));
      addrs.push_back(port_reg(p, PortShaperBurst));
    end
    for (int q = 0; q < NumQueues; q += 7) begin
      addrs.push_back(queue_reg(q, QueueShaperRate));
      addrs.push_back(queue_reg(q, QueueShaperBurst));
    end
    for (int i = 64; i < NumPortPrios; i += 3) addrs.push_back(pp_reg(i, PpCopies));
    for (int c = 0; c < NumPrios; c++) addrs.push_back(RegHistBase + 16'(c * 'h40 + 4 * (c * 2)));
    foreach (addrs[i]) begin
      bit writable_register;
      bit copy_count;
      copy_count = addrs[i] >= RegCopyBase && addrs[i] < RegCopyBase + 16'(NumRu * 'h20) &&
          addrs[i][4:0] inside {CopyUsed, CopyLossyUsed};
      writable_register = addrs[i] != RegMcCells && !copy_count &&
          !(addrs[i] >= RegPortPrioBase && addrs[i] < RegHistBase);
      if (writable_register) begin
        env.apb.transfer(1'b1, addrs[i], $urandom(), 4'($urandom_range(1, 15)), data, error,
                         aborted);
        if (error) fail($sformatf("a write to the removed register %h answered PSLVERR", addrs[i]));
      end
      env.apb.transfer(1'b0, addrs[i], 0, 4'h0, data, error, aborted);
      if (error || data != 0) begin
        fail($sformatf("the removed register %h reads %h with error %0d", addrs[i], data, error));
      end
    end
  endtask

  // an access that must complete with PSLVERR and no effect
  task refused(bit write, bit [15:0] addr, string when);
    bit [31:0] data;
    bit error;
    bit aborted;
    env.apb.transfer(write, addr, $urandom(), 4'hF, data, error, aborted);
    if (aborted)
      fail($sformatf("%s: the %s of %h was abandoned", when, write ? "write" : "read", addr));
    else if (!error) begin
      fail($sformatf(
           "%s: the %s of %h completed without PSLVERR", when, write ? "write" : "read", addr));
    end
  endtask

  task core_down();
    bit [15:0] addrs[$];
    bit [31:0] data;
    bit error;
    bit aborted;
    longint released;
    int refusals;
    addrs = '{
        RegId,
        RegStatus,
        RegIrqEnable,
        RegLosslessClasses,
        RegStageKey,
        RegStageCmd,
        RegCommit,
        RegPortEnable,
        RegPoolWatermark,
        port_reg(2, PortCfg),
        port_reg(2, PortRxFrames),
        queue_reg(9, QueueQuantum),
        queue_reg(9, QueueWatermark),
        copy_reg(4, CopyResv),
        pp_reg(17, PpThresh),
        RegHistBase + 16'h44
    };
    env.write(RegIrqEnable, 32'h3);
    env.write(queue_reg(9, QueueQuantum), 32'd5000);

    // held in reset, every access is refused
    env.ctrl_vif.rst_n <= 1'b0;
    @(posedge env.ctrl_vif.clk);
    env.scoreboard.core_reset();
    foreach (addrs[i]) begin
      refused(1'b1, addrs[i], "in core reset");
      refused(1'b0, addrs[i], "in core reset");
    end

    // initializing, accesses are refused until STATUS.INIT_DONE reads 1
    env.ctrl_vif.rst_n <= 1'b1;
    released = cycle_count;
    refusals = 0;
    do begin
      env.apb.transfer(1'b1, RegIrqEnable, 32'hC, 4'hF, data, error, aborted);
      if (!error) env.model.write_reg(RegIrqEnable, 32'hC);
      env.apb.transfer(1'b0, addrs[$urandom_range(addrs.size()-1)], 0, 4'h0, data, error, aborted);
      env.apb.transfer(1'b0, RegStatus, 0, 4'h0, data, error, aborted);
      if (error) refusals++;
    end while (error && cycle_count - released < 5000);
    $display("METRIC init_cycles=%0d", cycle_count - released);
    if (refusals == 0) fail("no access was refused after the core reset");
    if (!data[0]) fail($sformatf("STATUS reads %h without PSLVERR before INIT_DONE", data));
    env.wait_init();
    foreach (addrs[i]) env.read_check(addrs[i]);

    // a core reset that comes while an access is under way
    for (int round = 0; round < 4; round++) begin
      int offset;
      offset = round == 0 ? 0 : $urandom_range(1, 12);
      env.write(port_reg(1, PortCfg), 32'h0014_0104 + round);
      fork
        begin
          env.apb.transfer(1'b1, port_reg(1, PortCfg), 32'h0014_0300, 4'hF, data, error, aborted);
        end
        begin
          repeat (offset) @(posedge env.apb_vif.pclk);
          env.ctrl_vif.rst_n <= 1'b0;
          @(posedge env.ctrl_vif.clk);
          env.scoreboard.core_reset();
        end
      join
      if (aborted)
        fail($sformatf("the write cut by a core reset %0d cycles in was abandoned", offset));
      env.cycles($urandom_range(2, 40));
      env.ctrl_vif.rst_n <= 1'b1;
      env.after_core_reset();
      env.read_check(port_reg(1, PortCfg));
      env.read_check(RegIrqEnable);
    end
  endtask

  task body();
    lub_flow uplink;
    lub_flow downlink;
    partial_writes();
    if (!env.mcast_en && !env.shaper_en && !env.hist_en) removed_features();

    // traffic raises the watermarks and bins, which writes then clear
    env.core_reset();
    uplink   = make_flow(2, 1'b0, 0, 1'b1, 3, KIND_UNICAST, 75, 3);
    downlink = make_flow(9, 1'b0, 0, 1'b1, 1, KIND_UNICAST, 17, 1);
    env.add_flow(uplink);
    env.add_flow(downlink);
    env.apply_plan(env.plan);
    repeat (10) begin
      env.driver[2].put(flow_frame(uplink, $urandom_range(64, 3000)));
      env.driver[9].put(flow_frame(downlink, $urandom_range(64, 3000)));
    end
    env.drain();
    clears(75, 3);
    core_down();

    // traffic passes after the resets
    env.apply_plan(env.plan);
    repeat (10) begin
      env.driver[2].put(flow_frame(uplink, $urandom_range(64, 3000)));
      env.driver[9].put(flow_frame(downlink, $urandom_range(64, 3000)));
    end
    close(10'h204, 10'h204);
  endtask
endclass

// staging aborts and a staged commit, whose replay shares the lookup read ports, while every RU
// port sends 64-byte frames at line rate
class lub_test_cov_abort_load extends lub_test_more;
  bit feeding;
  lub_flow extra[$];
  longint stalls[NumPorts];

  function new(lub_env env);
    super.new(env);
  endfunction

  // line-rate frames of the plan and of the flows committed since
  task feed();
    lub_frame_sequence frames[NumPorts];
    int known;
    known   = 0;
    feeding = 1'b1;
    while (feeding) begin
      if (known != extra.size()) begin
        for (int p = 0; p < NumPorts; p++) frames[p] = null;
        known = extra.size();
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (frames[p] == null) begin
          frames[p] = new(p, 1);
          frames[p].size_mode = p < NumRu ? SIZES_FIXED : SIZES_ANY;
          foreach (env.plan[i]) frames[p].add_flow(env.plan[i]);
          foreach (extra[i]) frames[p].add_flow(extra[i]);
        end
        if (env.driver[p].frames.size() < 4) env.driver[p].put(frames[p].next());
      end
      env.cycles(4);
    end
  endtask

  task start_load();
    fork
      feed();
    join_none
    env.cycles(200);
  endtask

  // ingress is held back only by a full cell FIFO, which line-rate traffic never fills
  task watch_ready();
    forever begin
      @(posedge env.ctrl_vif.clk);
      if (!feeding) continue;
      foreach (env.port_vif[p]) begin
        if (env.port_vif[p].s_tvalid && !env.port_vif[p].s_tready) stalls[p]++;
      end
    end
  endtask

  // a random uplink or downlink key and a destination of its direction
  function void random_key(output int port, output bit flow, output int key, output int dest,
                           output int cls);
    port = $urandom_range(9);
    flow = $urandom_range(3) != 0;
    key  = flow ? $urandom_range(16'hFFFF) : $urandom_range(7);
    cls  = $urandom_range(7);
    dest = port < NumRu ? 64 + 8 * $urandom_range(1) + cls : 8 * $urandom_range(7) + cls;
    if (flow && $urandom_range(1)) begin
      lub_flow planned;
      planned = env.plan[$urandom_range(env.plan.size()-1)];
      port = planned.port;
      key = planned.ecpri ? planned.flow_id : planned.pcp;
      flow = planned.ecpri;
      dest = port < NumRu ? 64 + 8 * $urandom_range(1) + cls : 8 * $urandom_range(7) + cls;
    end
  endfunction

  task stage_random(int count);
    int port;
    bit flow;
    int key;
    int dest;
    int cls;
    int error;
    repeat (count) begin
      random_key(port, flow, key, dest, cls);
      if (flow) env.stage_flow(port, key, KIND_UNICAST, dest, cls, 0, error);
      else env.stage_pcp(port, key, KIND_UNICAST, dest, cls, 0, error);
    end
  endtask

  // an abort of the whole log, timed from the write of STAGE_CMD to BUSY read clear
  task abort_timed(string name);
    int error;
    int logged;
    longint start;
    logged = env.model.log_size();
    start  = cycle_count;
    env.abort_staging(error);
    $display("abort of %0d logged entries", logged);
    $display("METRIC abort_cycles_%s=%0d", name, cycle_count - start);
  endtask

  task body();
    int error;
    bit [9:0] ports;
    lub_flow committed[$];
    env.default_plan(1'b0);
    env.write(RegLosslessClasses, 32'h80);
    env.write(RegResv, 2048);
    for (int q = 7; q < NumQueues; q += 8) env.write(queue_reg(q, QueueCfg), 32'h61);
    env.apply_plan(env.plan);
    wait_carved();

    // the same abort without traffic, for comparison
    stage_random(LogDepth);
    abort_timed("idle");
    for (int p = NumRu; p < NumPorts; p++) env.driver[p].rate_percent = 50;
    fork
      watch_ready();
    join_none

    // an abort of a full log staged before the load, followed by a commit of nothing, so that
    // later frames look up the bank the abort restored
    stage_random(LogDepth);
    start_load();
    abort_timed("loaded");
    env.cycles($urandom_range(50, 200));
    env.commit_and_wait(10'h3FF);
    env.cycles(300);
    feeding = 1'b0;
    env.wait_drivers_idle();

    // staged entries committed under load, whose log the completion replays into the old bank,
    // then a commit of nothing, so that later frames look up the replayed bank
    ports = '0;
    committed.delete();
    for (int i = 0; i < 16; i++) begin
      int port;
      int flow_id;
      int cls;
      port = i % NumRu;
      flow_id = 'h4000 + 'h101 * i;
      cls = $urandom_range(7);
      env.stage_flow(port, flow_id, KIND_UNICAST, 64 + 8 * (port % 2) + cls, cls, 0, error);
      committed.push_back(
          make_flow(port, 1'b1, flow_id, 1'b0, cls, KIND_UNICAST, 64 + 8 * (port % 2) + cls, cls));
      ports[port] = 1'b1;
    end
    start_load();
    env.commit_and_wait(ports);
    extra = committed;
    env.cycles(300);
    env.commit_and_wait(10'h3FF);
    env.cycles(300);
    feeding = 1'b0;
    env.cycles(16);
    foreach (stalls[p]) begin
      $display("METRIC ingress_stall_cycles_port%0d=%0d", p, stalls[p]);
      if (stalls[p] != 0) fail($sformatf("port %0d held tready low for %0d cycles", p, stalls[p]));
    end
    if (env.scoreboard.bound_checked < 20) begin
      fail($sformatf(
           "only %0d lossless frames were checked against the bound", env.scoreboard.bound_checked
           ));
    end
    $display("METRIC residence_worst_margin=%0d", env.scoreboard.bound_worst_margin);
    env.drain();
    expect_no_lossless_drops();
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

function automatic lub_test make_cov_test(string name, lub_env env);
  lub_test_cov_classify classify;
  lub_test_cov_csr csr;
  lub_test_cov_abort_load abort_load;
  case (name)
    "cov_classify": begin
      classify = new(env);
      return classify;
    end
    "cov_csr": begin
      csr = new(env);
      return csr;
    end
    "cov_abort_load": begin
      abort_load = new(env);
      return abort_load;
    end
    default: return null;
  endcase
endfunction
