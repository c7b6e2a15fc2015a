class lub_test;
  lub_env env;

  function new(lub_env env);
    this.env = env;
  endfunction

  virtual task body();
  endtask

  task run();
    env.start();
    env.power_on();
    body();
    env.finish();
  endtask

  // a few frames of the sizes that matter, on one flow
  task send_sizes(lub_flow flow, int sizes[$]);
    foreach (sizes[i]) begin
      env.driver[flow.port].put(
          make_frame(
          flow.port, sizes[i], flow.has_vlan || !flow.ecpri, flow.pcp, flow.ecpri, flow.flow_id));
    end
  endtask

  function lub_frame flow_frame(lub_flow flow, int size, fault_e fault = FAULT_NONE);
    return make_frame(flow.port, size, flow.has_vlan || !flow.ecpri, flow.pcp, flow.ecpri,
                      flow.flow_id, fault);
  endfunction

  task expect_no_admission_drops();
    port_counts_t  ports [ NumPorts];
    queue_counts_t queues[NumQueues];
    env.scoreboard.final_check(ports, queues, 1'b1);
    if (env.scoreboard.admission_drops != 0) begin
      fail($sformatf(
           "%0d frames were dropped by admission, expected none", env.scoreboard.admission_drops));
    end
  endtask

  task expect_no_lossless_drops();
    port_counts_t  ports [ NumPorts];
    queue_counts_t queues[NumQueues];
    env.scoreboard.final_check(ports, queues, 1'b1);
    if (env.scoreboard.lossless_drops != 0) begin
      fail($sformatf("%0d lossless frames were dropped", env.scoreboard.lossless_drops));
    end
  endtask

  // drain, then counters and an empty buffer
  task close(bit [9:0] ports, bit [9:0] egress_ports);
    env.drain();
    env.check_counters(ports, env.queues_of(egress_ports));
    env.check_empty(env.queues_of(egress_ports));
    env.check_histogram();
  endtask
endclass

class lub_test_smoke_ul extends lub_test;
  int sizes[$] = '{64, 129, 1518, 9216, 65, 128, 256, 777};
  lub_flow pcp_flow;
  lub_flow ecpri_flow;

  function new(lub_env env);
    super.new(env);
  endfunction

  task setup();
    pcp_flow   = make_flow(0, 1'b0, 0, 1'b1, 3, KIND_UNICAST, 67, 3);
    ecpri_flow = make_flow(0, 1'b1, 'h0123, 1'b1, 0, KIND_UNICAST, 77, 5);
    env.add_flow(pcp_flow);
    env.add_flow(ecpri_flow);
  endtask

  task traffic();
    send_sizes(pcp_flow, sizes);
    send_sizes(ecpri_flow, sizes);
  endtask

  task body();
    setup();
    env.apply_plan(env.plan);
    traffic();
    close(10'h301, 10'h300);
  endtask
endclass

class lub_test_smoke_dl extends lub_test;
  int sizes[$] = '{64, 129, 1518, 9216, 65, 128, 256, 777};
  lub_flow pcp_flow;
  lub_flow ecpri_flow;

  function new(lub_env env);
    super.new(env);
  endfunction

  task setup();
    pcp_flow   = make_flow(8, 1'b0, 0, 1'b1, 1, KIND_UNICAST, 41, 1);
    ecpri_flow = make_flow(8, 1'b1, 'h0801, 1'b0, 0, KIND_UNICAST, 20, 4);
    env.add_flow(pcp_flow);
    env.add_flow(ecpri_flow);
  endtask

  task traffic();
    send_sizes(pcp_flow, sizes);
    send_sizes(ecpri_flow, sizes);
  endtask

  task body();
    setup();
    env.apply_plan(env.plan);
    traffic();
    close(10'h124, 10'h024);
  endtask
endclass

// both smoke directions in one run
class lub_test_smoke extends lub_test;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    lub_test_smoke_ul uplink;
    lub_test_smoke_dl downlink;
    uplink   = new(env);
    downlink = new(env);
    uplink.setup();
    downlink.setup();
    env.apply_plan(env.plan);
    uplink.traffic();
    downlink.traffic();
    close(10'h325, 10'h324);
  endtask
endclass

class lub_test_all_ports extends lub_test;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    env.default_plan(1'b1);
    env.configure_multicast();
    env.apply_plan(env.plan);
    env.traffic(10'h3FF, 24, 80);
    env.drain();
    expect_no_admission_drops();
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

class lub_test_bad_frames extends lub_test;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    int good_sizes[$] = '{64, 65, 127, 128, 129, 1518, 9215, 9216};
    fault_e faults[$] = '{
        FAULT_TUSER,
        FAULT_RUNT,
        FAULT_OVERSIZE,
        FAULT_KEEP_ZERO,
        FAULT_KEEP_HOLE,
        FAULT_KEEP_SHORT
    };
    int ports[2] = '{0, 8};
    lub_flow flow;
    env.default_plan(1'b0);
    env.apply_plan(env.plan);

    // each fault between good frames of every size class
    foreach (ports[i]) begin
      flow = make_flow(ports[i], 1'b0, 0, 1'b1, 2, KIND_UNICAST, 0, 2);
      foreach (good_sizes[s]) begin
        fault_e fault;
        int size;
        fault = faults[s%faults.size()];
        size  = fault == FAULT_RUNT ? 20 + 5 * s : fault == FAULT_OVERSIZE ? 9217 + 60 * s : 64 + 97 * s;
        env.driver[ports[i]].put(flow_frame(flow, size, fault));
        env.driver[ports[i]].put(flow_frame(flow, good_sizes[s]));
      end
      env.driver[ports[i]].put(flow_frame(flow, 63, FAULT_RUNT));
      env.driver[ports[i]].put(flow_frame(flow, 9217, FAULT_OVERSIZE));
      env.driver[ports[i]].put(flow_frame(flow, 64));
    end

    // random faults and idle beats against egress backpressure
    foreach (env.monitor[p]) env.monitor[p].set_ready(60);
    env.coverage.sample_event(EVENT_BACKPRESSURE);
    env.traffic(10'h202, 30, 60, SIZES_ANY, 30, 20);
    env.drain();
    env.check_counters(10'h303, '1);
    env.check_empty();
  endtask
endclass

class lub_test_sched_strict_drr extends lub_test;
  int quanta[4] = '{256, 512, 768, 1024};

  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    int prios[6] = '{0, 1, 2, 3, 6, 7};
    longint start;
    longint stop;
    longint bytes[4];
    longint total;
    real share;
    real target;
    int strict_seen;
    int order_errors;
    lub_frame_sequence frames;
    int model_queues[$];
    int lengths[][$];
    longint model_served[$];
    longint model_total;
    real model_share;

    for (int p = 0; p < NumRu; p++) begin
      foreach (prios[i]) begin
        env.add_flow(make_flow(p, 1'b0, 0, 1'b1, prios[i], KIND_UNICAST, 64 + prios[i], prios[i]));
      end
    end
    env.apply_plan(env.plan);
    env.write(queue_reg(70, QueueCfg), 32'h61);
    env.write(queue_reg(71, QueueCfg), 32'h61);
    foreach (quanta[i]) env.write(queue_reg(64 + i, QueueQuantum), quanta[i]);
    env.scoreboard.log_rates = 1'b1;

    // preload with the port paused, bytes in proportion to the quanta
    env.stall_ok = 1'b1;
    env.pause.set(8, 8'hFF);
    for (int p = 0; p < NumRu; p++) begin
      for (int c = 0; c < 4; c++) begin
        frames = new(p, 22 * (c + 1));
        frames.size_mode = SIZES_SMALL;
        frames.add_flow(env.plan[p*6+c]);
        frames.start(env.driver[p]);
      end
    end
    for (int i = 0; i < 6; i++) env.driver[0].put(flow_frame(env.plan[5], 64 + 50 * i));
    for (int i = 0; i < 6; i++) env.driver[1].put(flow_frame(env.plan[6+4], 64 + 70 * i));
    env.wait_drivers_idle();
    env.cycles(300);
    if (env.scoreboard.delivered_bytes[8] != 0)
      fail("port 8 sent frames while every priority was paused");

    // release and measure
    start = cycle_count;
    env.pause.set(8, 8'h00);
    env.stall_ok = 1'b0;
    env.drain();

    // strict queues first, highest priority first
    strict_seen  = 0;
    order_errors = 0;
    foreach (env.scoreboard.sent_port[i]) begin
      if (env.scoreboard.sent_port[i] != 8) continue;
      if (strict_seen < 6 && env.scoreboard.sent_queue[i] != 71) order_errors++;
      if (strict_seen >= 6 && strict_seen < 12 && env.scoreboard.sent_queue[i] != 70)
        order_errors++;
      strict_seen++;
      if (strict_seen == 12) break;
    end
    if (order_errors != 0) begin
      string order;
      int shown;
      order = "";
      shown = 0;
      foreach (env.scoreboard.sent_port[i]) begin
        if (env.scoreboard.sent_port[i] != 8 || shown == 24) continue;
        order = {
          order, $sformatf(" %0d@%0d", env.scoreboard.sent_queue[i], env.scoreboard.sent_cycle[i])
        };
        shown++;
      end
      fail($sformatf("%0d of the first 12 frames were not strict in order:%s", order_errors, order
           ));
    end

    // shares while every round-robin queue is backlogged
    stop = cycle_count;
    for (int q = 0; q < 4; q++) begin
      longint last;
      last = 0;
      foreach (env.scoreboard.sent_queue[i]) begin
        if (env.scoreboard.sent_queue[i] == 64 + q) last = env.scoreboard.sent_cycle[i];
      end
      if (last < stop) stop = last;
    end
    total = 0;
    foreach (bytes[q]) bytes[q] = 0;
    foreach (env.scoreboard.sent_queue[i]) begin
      int q;
      q = env.scoreboard.sent_queue[i] - 64;
      if (q >= 0 && q < 4 && env.scoreboard.sent_cycle[i] >= start && env.scoreboard.sent_cycle[i] < stop) begin
        bytes[q] += env.scoreboard.sent_bytes[i];
        total += env.scoreboard.sent_bytes[i];
      end
    end
    // the same backlog served by the model
    lengths = new[4];
    for (int q = 0; q < 4; q++) begin
      model_queues.push_back(64 + q);
      foreach (env.scoreboard.sent_queue[i]) begin
        if (env.scoreboard.sent_queue[i] == 64 + q)
          lengths[q].push_back(env.scoreboard.sent_bytes[i]);
      end
    end
    env.model.drr_serve(model_queues, lengths, model_served);
    model_total = 0;
    foreach (model_served[q]) model_total += model_served[q];
    $display("METRIC drr_window_cycles=%0d", stop - start);
    $display("METRIC drr_window_bytes=%0d", total);
    foreach (bytes[q]) begin
      share  = total == 0 ? 0.0 : real'(bytes[q]) / real'(total);
      target = real'(quanta[q]) / 2560.0;
      $display("METRIC drr_share_q%0d=%0.4f", 64 + q, share);
      $display("METRIC drr_share_error_q%0d=%0.4f", 64 + q, (share - target) / target);
      model_share = real'(model_served[q]) / real'(model_total);
      $display("METRIC drr_model_share_q%0d=%0.4f", 64 + q, model_share);
      if (share < model_share * 0.98 || share > model_share * 1.02) begin
        fail($sformatf(
             "queue %0d took %0.4f of the bytes, the model gives it %0.4f",
             64 + q,
             share,
             model_share
             ));
      end
      if (share < target * 0.98 || share > target * 1.02) begin
        fail($sformatf(
             "queue %0d took %0.4f of the bytes, its weight is %0.4f", 64 + q, share, target));
      end
    end
    if (total < 200000) fail($sformatf("the round-robin window held only %0d bytes", total));
    env.check_counters(10'h1FF, env.queues_of(10'h100));
    env.check_empty(env.queues_of(10'h100));
  endtask
endclass

class lub_test_pause_mid_frame extends lub_test;
  function new(lub_env env);
    super.new(env);
  endfunction

  // pause priority 5 while a frame of it is on the wire of the egress port
  task pause_case(int in_port, int other_port, int out_port, int big, int other);
    longint paused_at;
    int late;
    int others;
    int start_index;
    bit [7:0] pcp;
    for (int i = 0; i < 8; i++) env.driver[in_port].put(flow_frame(env.plan[big], 9216));
    for (int i = 0; i < 16; i++) env.driver[other_port].put(flow_frame(env.plan[other], 2000));
    start_index = env.scoreboard.sent_port.size();

    // wait for a priority 5 frame in the middle of the wire
    forever begin
      @(posedge env.ctrl_vif.clk);
      if (env.monitor[out_port].express.data.size() > 2000) begin
        pcp = env.monitor[out_port].express.data[14];
        if (pcp[7:5] == 5) break;
      end
    end
    env.pause.set_bit(out_port, 5, 1'b1);
    env.coverage.sample_event(EVENT_PAUSE_MID_FRAME);
    paused_at = cycle_count;
    env.stall_ok = 1'b1;
    env.cycles(4000);

    // the frame on the wire finished, no later one of that priority started
    late   = 0;
    others = 0;
    for (int i = start_index; i < env.scoreboard.sent_port.size(); i++) begin
      if (env.scoreboard.sent_port[i] != out_port || env.scoreboard.sent_cycle[i] <= paused_at + 2)
        continue;
      if (env.scoreboard.sent_queue[i] % 8 == 5) late++;
      else others++;
    end
    if (late > 0)
      fail($sformatf("port %0d started %0d frames of paused priority 5", out_port, late));
    if (others == 0)
      fail($sformatf("port %0d sent nothing of other priorities during the pause", out_port));
    if (env.monitor[out_port].express.aborted != 0) fail("a frame was cut by the pause");
    env.coverage.sample_event(EVENT_PAUSE_HELD_FRAME);
    env.pause.set_bit(out_port, 5, 1'b0);
    env.stall_ok = 1'b0;
    env.drain();
  endtask

  task body();
    lub_pause_sequence pauses;
    env.add_flow(make_flow(0, 1'b0, 0, 1'b1, 5, KIND_UNICAST, 69, 5));
    env.add_flow(make_flow(2, 1'b0, 0, 1'b1, 2, KIND_UNICAST, 66, 2));
    env.add_flow(make_flow(8, 1'b0, 0, 1'b1, 5, KIND_UNICAST, 29, 5));
    env.add_flow(make_flow(9, 1'b0, 0, 1'b1, 2, KIND_UNICAST, 26, 2));
    for (int p = 1; p < NumRu; p += 2) begin
      for (int c = 0; c < 8; c += 3)
      env.add_flow(make_flow(p, 1'b0, 0, 1'b1, c, KIND_UNICAST, 72 + c, c));
    end
    env.apply_plan(env.plan);
    env.scoreboard.log_rates = 1'b1;
    pause_case(0, 2, 8, 0, 1);
    pause_case(8, 9, 3, 2, 3);

    // random pauses against random traffic
    env.traffic(10'h0AA, 30, 0);
    pauses = new();
    pauses.port = 9;
    pauses.allowed = 8'h49;
    pauses.rounds = 12;
    env.stall_ok = 1'b1;
    pauses.run(env.pause);
    env.stall_ok = 1'b0;
    close(10'h3AF, 10'h308);
  endtask
endclass

class lub_test_xoff_headroom extends lub_test;
  longint rise_cycle;
  longint fall_cycle;

  function new(lub_env env);
    super.new(env);
  endfunction

  task watch_xoff(int port, int prio);
    bit last;
    last = 1'b0;
    forever begin
      @(posedge env.ctrl_vif.clk);
      if (env.port_vif[port].xoff[prio] && !last) begin
        rise_cycle = cycle_count;
        env.coverage.sample_event(EVENT_XOFF_SET);
      end
      if (!env.port_vif[port].xoff[prio] && last) begin
        fall_cycle = cycle_count;
        env.coverage.sample_event(EVENT_XOFF_CLEAR);
      end
      last = env.port_vif[port].xoff[prio];
    end
  endtask

  task body();
    lub_flow flow;
    lub_frame first;
    int index;
    int cells;
    int headroom;
    longint earliest;
    index = 8 * 1 + 4;
    flow  = make_flow(1, 1'b0, 0, 1'b1, 4, KIND_UNICAST, 68, 4, 2);
    env.add_flow(flow);
    env.add_flow(make_flow(3, 1'b0, 0, 1'b1, 1, KIND_UNICAST, 65, 1));

    // lossless class 4 with a reservation of 64 cells and 200 of headroom
    env.write(RegLosslessClasses, 32'h10);
    env.write(RegPoolSize, 16128);
    env.write(RegHeadroomRegion, 256);
    env.write(RegResv + 16'(4 * 2), 64);
    env.write(pp_reg(index, PpHeadroom), 200);
    env.write(pp_reg(index, PpThresh), {16'd16, 16'd48});
    env.write(queue_reg(68, QueueCfg), 32'h61);
    env.apply_plan(env.plan);
    env.poll_reg(RegPartPending, 0, 32'h1, "PART_PENDING");

    fork
      watch_xoff(1, 4);
    join_none
    rise_cycle = 0;
    fall_cycle = 0;
    env.driver[1].honor_xoff = 1'b1;
    env.stall_ok = 1'b1;
    env.pause.set_bit(8, 4, 1'b1);
    first = flow_frame(flow, 9216);
    env.driver[1].put(first);
    for (int i = 0; i < 5; i++) env.driver[1].put(flow_frame(flow, 9216));

    // XOFF in the middle of the first frame, the rest of it in headroom
    env.cycles(3000);
    earliest = first.first_cycle + 48 * CellBytes / 8 - 1;
    if (rise_cycle == 0) fail("XOFF never rose");
    else if (rise_cycle < earliest || rise_cycle > earliest + 64) begin
      fail($sformatf(
           "XOFF rose at %0d, expected between %0d and %0d", rise_cycle, earliest, earliest + 64));
    end
    if (env.driver[1].frames_sent != 1)
      fail($sformatf("the partner sent %0d frames under XOFF", env.driver[1].frames_sent));
    cells = env.model.pp_cells[index];
    headroom = env.model.pp_headroom_used[index];
    $display("METRIC xoff_rise_after_first_beat=%0d", rise_cycle - first.first_cycle);
    $display("model: %0d cells of port-priority %0d, %0d in headroom", cells, index, headroom);
    if (headroom == 0) fail("the frame in flight took no headroom in the model");
    env.expect_reg(pp_reg(index, PpCells), {1'b0, 15'(headroom), 1'b0, 15'(cells)}, '1, "PP_CELLS");
    env.expect_reg(RegHeadroomUsed, headroom, 32'h7FFF, "HEADROOM_USED");
    env.expect_reg(port_reg(1, PortXoff), 8'h10, 32'hFF, "PORT_XOFF");
    env.expect_reg(queue_reg(68, QueueDepth), cells, 32'h7FFF, "QUEUE_DEPTH");
    env.expect_reg(RegPoolUsed, env.model.group_used[2], 32'h7FFF, "POOL_USED");
    env.coverage.sample_event(EVENT_HEADROOM_USED);

    // drain: XON, then the partner resumes beside lossy traffic
    env.traffic(10'h008, 10, 0);
    env.pause.set_bit(8, 4, 1'b0);
    env.stall_ok = 1'b0;
    env.drain();
    if (fall_cycle <= rise_cycle) fail("XOFF never fell after the drain");
    if (env.port_vif[1].xoff != 0) fail("XOFF still set after the drain");
    expect_no_lossless_drops();
    env.expect_reg(pp_reg(index, PpCells), 0, '1, "PP_CELLS");
    env.check_counters(10'h10A, env.queues_of(10'h100));
    env.check_empty(env.queues_of(10'h100));
  endtask
endclass

class lub_test_reset_core_mid_traffic extends lub_test;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] data;
    longint delivered_before;
    env.default_plan(1'b0);
    env.apply_plan(env.plan);
    for (int p = 0; p < NumPorts; p += 3) env.monitor[p].set_ready(70);
    env.coverage.sample_event(EVENT_BACKPRESSURE);
    env.traffic(10'h3FF, 12, 40, SIZES_ANY, 5, 10);
    env.cycles(3000);
    delivered_before = env.scoreboard.delivered_frames;
    if (delivered_before == 0) fail("no frame was delivered before the reset");

    // core reset alone, registers answer PSLVERR meanwhile
    env.ctrl_vif.rst_n <= 1'b0;
    @(posedge env.ctrl_vif.clk);
    env.coverage.sample_event(EVENT_CORE_RESET_TRAFFIC);
    env.scoreboard.core_reset();
    env.flush_drivers();
    env.apb.reg_read(RegId, data, 1'b1);
    if (!env.apb.last_error) fail("a register read during core reset completed without PSLVERR");
    env.cycles(20);
    env.ctrl_vif.rst_n <= 1'b1;
    env.after_core_reset();
    env.expect_reg(RegEpoch, 0, 32'hFFFF, "EPOCH");
    env.expect_reg(RegFreeCells, NumCells, 32'h7FFF, "FREE_CELLS");

    // the configuration is gone, so it is loaded again
    env.apply_plan(env.plan);
    env.traffic(10'h3FF, 10, 30, SIZES_ANY, 5, 10);
    env.drain();
    expect_no_admission_drops();
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

class lub_test_reset_reg_mid_access extends lub_test;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] data;
    bit [31:0] rdata;
    bit error;
    bit aborted;
    env.default_plan(1'b0);
    env.apply_plan(env.plan);
    env.write(RegIrqEnable, 32'h5);
    env.write(queue_reg(10, QueueQuantum), 3000);
    env.write(port_reg(2, PortCfg), 32'h0014_0306);
    env.write(RegLosslessClasses, 32'h00);
    env.traffic(10'h3FF, 12, 40);
    env.cycles(1500);

    // reset the register domain in the middle of a write
    fork
      env.apb.transfer(1'b1, queue_reg(11, QueueQuantum), 1234, 4'hF, rdata, error, aborted);
      begin
        repeat (2) @(posedge env.apb_vif.pclk);
        env.reg_reset(4);
      end
    join
    env.coverage.sample_event(EVENT_REG_RESET_ACCESS);
    if (!aborted) $display("the write completed before the register reset");
    env.apb.reg_read(queue_reg(11, QueueQuantum), data);
    if (data != 2048 && data != 1234)
      fail($sformatf("QUEUE_QUANTUM[11] reads %0d after the reset", data));
    env.write(queue_reg(11, QueueQuantum), 1234);

    // again in the middle of a read
    fork
      env.apb.transfer(1'b0, port_reg(0, PortRxFrames), 0, 4'h0, rdata, error, aborted);
      begin
        repeat (3) @(posedge env.apb_vif.pclk);
        env.reg_reset(3);
      end
    join

    // configuration untouched
    env.read_check(RegIrqEnable);
    env.read_check(queue_reg(10, QueueQuantum));
    env.read_check(queue_reg(11, QueueQuantum));
    env.read_check(port_reg(2, PortCfg));
    env.read_check(RegPortEnable);
    env.read_check(RegFlowEthertype);
    env.expect_reg(RegStatus, 1, 32'h1, "STATUS.INIT_DONE");
    env.drain();
    expect_no_admission_drops();
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

class lub_test_access_after_reset extends lub_test;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] data;
    bit error;
    bit aborted;
    bit write_error;
    env.default_plan(1'b0);
    env.apply_plan(env.plan);

    // register reset: a read and a write in the first cycle after it
    env.apb_vif.presetn <= 1'b0;
    repeat (4) @(posedge env.apb_vif.pclk);
    env.apb.transfer(1'b0, RegId, 0, 4'h0, data, error, aborted, 1'b1);
    env.coverage.sample_event(EVENT_ACCESS_AFTER_REG_RESET);
    if (aborted || error || data != 32'h4C55_4254) begin
      fail($sformatf(
           "read of ID in the first cycle after the register reset: %h error %0d", data, error));
    end
    env.apb_vif.presetn <= 1'b0;
    repeat (4) @(posedge env.apb_vif.pclk);
    env.apb.transfer(1'b1, RegIrqEnable, 32'h9, 4'hF, data, error, aborted, 1'b1);
    if (aborted || error) fail("write in the first cycle after the register reset failed");
    else env.model.write_reg(RegIrqEnable, 32'h9);
    env.read_check(RegIrqEnable);

    // frames in the first cycle after the register reset pass as usual
    env.traffic(10'h3FF, 3, 6);
    env.apb_vif.presetn <= 1'b0;
    repeat (4) @(posedge env.apb_vif.pclk);
    env.apb_vif.presetn <= 1'b1;
    env.drain();

    // core reset: a write in the first register cycle after it
    env.ctrl_vif.rst_n <= 1'b0;
    @(posedge env.ctrl_vif.clk);
    env.scoreboard.core_reset();
    env.flush_drivers();
    env.cycles(12);
    env.ctrl_vif.rst_n <= 1'b1;
    env.epoch = 0;
    @(posedge env.apb_vif.pclk);
    env.apb.transfer(1'b1, RegIrqEnable, 32'hA, 4'hF, data, write_error, aborted);
    env.coverage.sample_event(EVENT_ACCESS_AFTER_CORE_RESET);
    env.coverage.sample_event(EVENT_FRAME_AFTER_RESET);
    if (aborted) fail("the write after the core reset was abandoned");
    if (!write_error) fail("a write before INIT_DONE completed without PSLVERR");

    // the first access once initialized is carried out
    env.wait_init();
    env.read_check(RegIrqEnable);
    env.write(RegIrqEnable, 32'hA);
    env.read_check(RegIrqEnable);

    // the frames presented at once are discarded, later ones pass
    env.wait_drivers_idle();
    env.apply_plan(env.plan);
    env.traffic(10'h3FF, 4, 8);
    env.drain();
    expect_no_admission_drops();
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

class lub_test_throughput extends lub_test;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    longint offered;
    longint sent;
    real ratio;
    real lowest;
    longint window_start;
    int window;
    int ru_frames;
    int du_frames;
    window = 100000;
    if (!$value$plusargs("WINDOW=%d", window)) window = 100000;
    for (int p = 0; p < NumRu; p++) begin
      for (int c = 0; c < NumPrios; c++) begin
        env.add_flow(make_flow(p, 1'b0, 0, 1'b1, c, KIND_UNICAST, 64 + 8 * (p % 2) + c, c));
      end
    end
    for (int d = 8; d < NumPorts; d++) begin
      for (int k = 0; k < 16; k++) begin
        env.add_flow(
            make_flow(
            d, 1'b1, 'h0800 + k, k % 2, k % 8, KIND_UNICAST, 8 * (k % 8) + (k + d) % 8, (k + d) % 8
            ));
      end
    end
    env.apply_plan(env.plan);
    env.scoreboard.log_rates = 1'b1;

    // enough frames at line rate to cover the warm-up and the window
    ru_frames = (window + 8000) * 7.8125 / 2377 + 8;
    du_frames = (window + 8000) * 31.25 / 2377 + 8;
    env.traffic(10'h3FF, ru_frames, du_frames);
    window_start = cycle_count + 5000;
    env.cycles(5000 + window);

    lowest = 1.0;
    for (int p = 0; p < NumPorts; p++) begin
      ratio = env.scoreboard.window_ratio(p, window_start, window_start + window, offered, sent);
      $display("METRIC throughput_port%0d=%0.5f", p, ratio);
      $display("METRIC offered_bytes_port%0d=%0d", p, offered);
      if (p >= NumRu && ratio < lowest) lowest = ratio;
      if (offered == 0) fail($sformatf("port %0d was offered nothing in the window", p));
    end
    $display("METRIC throughput_du_min=%0.5f", lowest);
    if (lowest < 0.995) fail($sformatf("100G egress carried %0.4f of the offered load", lowest));
    env.drain();
    expect_no_admission_drops();
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

class lub_test_residence extends lub_test;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    lub_flow lossy_dl;
    lub_flow lossless_dl;
    lub_flow lossless_ul;
    int checked_before;
    lossy_dl = make_flow(8, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 16, 0);
    lossless_dl = make_flow(8, 1'b0, 0, 1'b1, 6, KIND_UNICAST, 22, 6, 1);
    lossless_ul = make_flow(1, 1'b0, 0, 1'b1, 7, KIND_UNICAST, 71, 7, 1);
    env.add_flow(lossy_dl);
    env.add_flow(lossless_dl);
    env.add_flow(lossless_ul);
    for (int p = 0; p < NumRu; p++)
      env.add_flow(make_flow(p, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 64, 0));
    env.write(RegLosslessClasses, 32'hC0);
    env.write(RegResv + 16'(4 * 1), 1024);
    env.write(queue_reg(22, QueueCfg), 32'h61);
    env.write(queue_reg(71, QueueCfg), 32'h61);
    env.write(queue_reg(64, QueueCfg), 32'h00);
    env.apply_plan(env.plan);
    env.poll_reg(RegPartPending, 0, 32'h1, "PART_PENDING before traffic", 1000);

    // a lossy 9216-byte frame just ahead of a lossless one on an idle RU port
    env.driver[8].rate_percent = 400;
    for (int gap = 0; gap < 48; gap += 3) begin
      env.driver[8].put(flow_frame(lossy_dl, 9216));
      env.wait_drivers_idle();
      env.cycles(gap);
      env.driver[8].put(flow_frame(lossless_dl, 64 + 40 * gap));
      env.drain(20000);
    end
    env.driver[8].rate_percent = 100;
    checked_before = env.scoreboard.bound_checked;
    if (checked_before < 16) begin
      fail($sformatf("only %0d lossless frames were checked against the bound", checked_before));
    end
    $display("METRIC residence_idle_port_worst_margin=%0d", env.scoreboard.bound_worst_margin);

    // a 100G port full of 64-byte lossy frames
    for (int p = 0; p < NumRu; p++) begin
      for (int i = 0; i < 160; i++) begin
        if (p == 1 && i % 10 == 5) env.driver[p].put(flow_frame(lossless_ul, 64 + 23 * i));
        else env.driver[p].put(flow_frame(env.plan[3+p], 64));
      end
    end
    env.drain();
    if (env.scoreboard.bound_checked - checked_before < 12)
      fail("too few lossless frames checked behind the lossy flood");
    $display("METRIC residence_worst_margin=%0d", env.scoreboard.bound_worst_margin);
    expect_no_lossless_drops();
    env.check_counters(10'h3FF, env.queues_of(10'h104));
    env.check_empty(env.queues_of(10'h104));
  endtask
endclass

class lub_test_recfg_basic extends lub_test;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    int error;
    bit accepted;
    lub_flow target;
    bit [9:0] mask;
    lub_recfg_sequence random_remaps;
    env.default_plan(1'b0);
    env.write(RegLosslessClasses, 32'h80);
    env.write(RegResv, 2048);
    for (int q = 7; q < NumQueues; q += 8) env.write(queue_reg(q, QueueCfg), 32'h61);
    env.apply_plan(env.plan);
    env.poll_reg(RegPartPending, 0, 32'h1, "PART_PENDING before traffic", 1000);
    target = env.plan[8];
    target.weight = 12;

    // remaps of one flow under load, order kept within the egress port
    env.traffic(10'h3FF, 30, 100);
    env.coverage.sample_event(EVENT_REMAP_UNDER_LOAD);
    for (int i = 0; i < 6; i++) begin
      env.remap(0, target.flow_id, 64 + (i * 3 + 1) % 8, (i * 3 + 1) % 8, accepted);
    end

    // random remaps of the planned uplink flows
    random_remaps = new();
    random_remaps.rounds = 16;
    foreach (env.plan[i]) begin
      if (env.plan[i].ecpri && env.plan[i].port < NumRu) random_remaps.flows.push_back(env.plan[i]);
    end
    random_remaps.run(env);
    $display("METRIC random_remaps_committed=%0d", random_remaps.commits);
    env.drain();

    // BUSY: a commit while frames of the old epoch are still arriving
    env.driver[2].put(flow_frame(env.plan[2*12], 9216));
    env.cycles(200);
    env.stage_pcp(0, 0, KIND_UNICAST, 64, 0, 0, error);
    env.commit(10'h001, error, COMMIT_OK);
    env.commit(10'h001, error, COMMIT_BUSY);
    env.stage_pcp(0, 1, KIND_UNICAST, 65, 1, 0, error);
    if (error != STAGE_BUSY) fail($sformatf("stage during a pending commit returned %0d", error));
    env.wait_applied(env.epoch);

    // UNNAMED_PORT, then abort
    env.stage_pcp(3, 2, KIND_UNICAST, 74, 2, 0, error);
    env.commit(10'h004, error, COMMIT_UNNAMED_PORT);
    env.abort_staging(error);

    // OVERCOMMIT of the buffer, a pool and the headroom region
    env.write(RegHeadroomRegion, 8);
    env.commit(10'h001, error, COMMIT_OVERCOMMIT);
    env.write(RegHeadroomRegion, 0);
    env.write(RegPoolSize, 16000);
    env.write(RegPoolSize + 4, 384);
    env.write(RegResv + 16'(4 * 3), 32'h0001_0000 | 400);
    env.commit(10'h001, error, COMMIT_OVERCOMMIT);
    env.write(RegResv + 16'(4 * 3), 0);
    env.write(RegPoolSize + 4, 0);
    env.write(RegPoolSize, 16384);
    env.write(pp_reg(5, PpHeadroom), 10);
    env.commit(10'h001, error, COMMIT_OVERCOMMIT);
    env.write(pp_reg(5, PpHeadroom), 0);
    env.commit_and_wait(10'h001);

    // REMAP_FULL: seventeen flows moved in one commit
    mask = '0;
    for (int i = 0; i < 17; i++) begin
      lub_flow flow;
      lub_bank active;
      int current;
      flow = random_remaps.flows[i];
      active = env.model.active_bank(env.model.epoch);
      current = active.flows[{4'(flow.port), 16'(flow.flow_id)}].dest;
      env.stage_flow(flow.port, flow.flow_id, KIND_UNICAST, (current / 8) * 8 + (current + 1) % 8,
                     flow.cls, 0, error);
      mask[flow.port] = 1'b1;
    end
    env.commit(mask, error, COMMIT_REMAP_FULL);
    env.abort_staging(error);

    // under load again, then the crossing bound
    env.traffic(10'h3FF, 8, 24);
    for (int i = 0; i < 4; i++) begin
      env.remap(2 * i + 1, env.plan[(2*i+1)*12+8].flow_id, 64 + 8 * ((2 * i + 1) % 2) + i, i,
                accepted);
    end
    env.drain();
    expect_no_lossless_drops();
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

class lub_test_shaper extends lub_test;
  function new(lub_env env);
    super.new(env);
  endfunction

  // wire bytes a queue or port sent with its first beat in a window
  function longint wire_bytes(int port, int queue, longint from, longint to);
    longint total;
    total = 0;
    foreach (env.scoreboard.sent_port[i]) begin
      if (env.scoreboard.sent_port[i] != port || env.scoreboard.sent_cycle[i] < from ||
          env.scoreboard.sent_cycle[i] >= to) begin
        continue;
      end
      if (queue < 0 || env.scoreboard.sent_queue[i] == queue)
        total += env.scoreboard.sent_bytes[i] + 20;
    end
    return total;
  endfunction

  task check_rate(string what, longint sent, real rate, int window);
    real expected;
    expected = rate * window;
    $display("METRIC shaper_%s_ratio=%0.4f", what, sent / expected);
    if (sent < expected * 0.98 || sent > expected * 1.02) begin
      fail(
          $sformatf(
          "%s sent %0d wire bytes in %0d cycles, its rate gives %0.0f", what, sent, window, expected
          ));
    end
  endtask

  task body();
    longint start;
    int window;
    window = 16000;
    for (int p = 0; p < NumRu; p++) begin
      for (int c = 0; c < 3; c++) begin
        env.add_flow(make_flow(p, 1'b0, 0, 1'b1, c, KIND_UNICAST, 64 + 8 * (p % 2) + c, c));
      end
    end
    env.apply_plan(env.plan);

    // 5 bytes a cycle on queue 65, 10 bytes a cycle on port 9 over two queues
    env.write(queue_reg(65, QueueShaperRate), 5 << 16);
    env.write(queue_reg(65, QueueShaperBurst), 2048);
    env.write(port_reg(9, PortShaperRate), 10 << 16);
    env.write(port_reg(9, PortShaperBurst), 4096);
    env.read_check(queue_reg(65, QueueShaperRate));
    env.read_check(port_reg(9, PortShaperBurst));
    env.scoreboard.log_rates = 1'b1;

    // backlog behind a pause, then release
    env.stall_ok = 1'b1;
    env.pause.set(8, 8'hFF);
    env.pause.set(9, 8'hFF);
    for (int p = 0; p < NumRu; p++) begin
      for (int i = 0; i < 260; i++) begin
        int c;
        c = p % 2 == 0 ? 1 : 1 + i % 2;
        env.driver[p].put(make_frame(p, $urandom_range(64, 300), 1'b1, c, 1'b0, 0));
      end
      for (int i = 0; i < 20; i++) env.driver[p].put(make_frame(p, 200, 1'b1, 0, 1'b0, 0));
    end
    env.wait_drivers_idle();
    env.cycles(300);
    start = cycle_count;
    env.pause.set(8, 8'h00);
    env.pause.set(9, 8'h00);
    env.cycles(window + 1000);
    check_rate("queue65", wire_bytes(8, 65, start + 1000, start + 1000 + window), 5.0, window);
    check_rate("port9", wire_bytes(9, -1, start + 1000, start + 1000 + window), 10.0, window);

    // rate zero turns the shapers off again
    env.write(queue_reg(65, QueueShaperRate), 0);
    env.write(port_reg(9, PortShaperRate), 0);
    env.stall_ok = 1'b0;
    close(10'h3FF, 10'h300);
  endtask
endclass

class lub_test_stage_errors extends lub_test;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    int error;
    int staged;
    env.default_plan(1'b0);
    env.apply_plan(env.plan);

    // ARG and ABSENT, each predicted by the model, and the interrupt they raise
    env.write(RegIrqStatus, 32'hF);
    env.expect_reg(RegIrqStatus, 0, 32'hF, "IRQ_STATUS");
    env.stage_flow(12, 'h0100, KIND_UNICAST, 64, 0, 0, error);
    env.expect_reg(RegIrqStatus, 32'h2, 32'hF, "IRQ_STATUS after a stage error");
    if (env.apb_vif.irq) fail("irq_o high with every interrupt disabled");
    env.write(RegIrqEnable, 32'h2);
    env.cycles(8);
    if (!env.apb_vif.irq) fail("irq_o low with STAGE_ERROR set and enabled");
    env.write(RegIrqStatus, 32'h2);
    env.cycles(8);
    if (env.apb_vif.irq) fail("irq_o high after STAGE_ERROR was cleared");
    env.write(RegIrqEnable, 32'h0);
    env.stage_flow(0, 'h0100, KIND_MULTICAST, 70, 0, 0, error);
    env.stage_flow(0, 'h7777, KIND_UNICAST, 64, 0, 0, error, 1'b1);
    env.stage_flow(0, 'h0100, KIND_UNICAST, 90, 0, 0, error);

    // one bucket filled, then the CAM, then FULL
    staged = 0;
    do begin
      env.stage_flow(0, staged * 'h0101, KIND_DROP, 0, 0, 0, error);
      staged++;
    end while (error == STAGE_OK && staged < 40);
    if (error != STAGE_FULL) fail($sformatf("a full bucket and CAM returned error %0d", error));

    // the log fills at 32 entries
    staged = 0;
    do begin
      env.stage_flow(0, 'h1000 + staged, KIND_DROP, 0, 0, 0, error);
      staged++;
    end while (error == STAGE_OK && staged < 40);
    if (error != STAGE_LOG_FULL) fail($sformatf("a full staging log returned error %0d", error));

    // abort empties the log, and the same keys stage again
    env.abort_staging(error);
    env.expect_reg(RegStageStatus, 0, 32'h3F00, "STAGE_STATUS.LOG_COUNT");

    // a refused commit and an applied one set their interrupt bits
    env.write(RegIrqStatus, 32'hF);
    env.stage_flow(3, 'h0100, KIND_UNICAST, 64, 0, 0, error);
    env.commit(10'h001, error, COMMIT_UNNAMED_PORT);
    env.expect_reg(RegIrqStatus, 32'h4, 32'hC, "IRQ_STATUS after a refused commit");
    env.abort_staging(error);
    for (int i = 0; i < 4; i++) env.stage_flow(0, i * 'h0101, KIND_UNICAST, 64 + i, i, 0, error);
    env.commit_and_wait(10'h001);
    env.expect_reg(RegIrqStatus, 32'hC, 32'hC, "IRQ_STATUS after an applied commit");
    for (int i = 0; i < 4; i++) begin
      env.driver[0].put(make_frame(0, 100 + 50 * i, 1'b1, 0, 1'b1, i * 'h0101));
    end
    close(10'h101, 10'h100);
  endtask
endclass

class lub_test_drain_port extends lub_test;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    int error;
    bit [31:0] value;
    int queued;
    for (int c = 0; c < NumPrios; c++) begin
      env.add_flow(make_flow(8, 1'b0, 0, 1'b1, c, KIND_UNICAST, 24 + c, c));
      env.add_flow(make_flow(9, 1'b0, 0, 1'b1, c, KIND_UNICAST, 40 + c, c));
    end
    env.add_flow(make_flow(8, 1'b1, 'h0905, 1'b1, 1, KIND_MULTICAST, 5, 1));
    env.add_flow(make_flow(3, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 64, 0));
    env.write(RegMcGroup + 16'(4 * 5), 8'h18);
    env.apply_plan(env.plan);

    // frames pile up behind a paused port
    env.stall_ok = 1'b1;
    env.pause.set(3, 8'hFF);
    env.traffic(10'h100, 0, 40);
    env.wait_drivers_idle();
    env.cycles(2000);
    queued = 0;
    for (int q = 24; q < 32; q++) begin
      env.apb.reg_read(queue_reg(q, QueueDepth), value);
      queued += value[14:0];
    end
    if (queued == 0) fail("nothing was queued on port 3 before the drain");
    $display("cells queued on port 3 before the drain: %0d", queued);

    // drain: disable, commit, wait
    env.write(RegPortEnable, 10'h3F7);
    env.commit(10'h008, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    env.coverage.sample_event(EVENT_DRAIN);
    for (int q = 24; q < 32; q++) env.scoreboard.flush_queue(q);
    env.read_cross_times();
    $display("METRIC drain_cross_time=%0d", env.last_cross_time[3]);
    if (env.last_cross_time[3] > 1300)
      fail($sformatf("port 3 crossed after %0d cycles", env.last_cross_time[3]));
    env.cycles(500);
    env.check_empty();
    env.expect_reg(port_reg(3, PortXoff), 0, 32'hFF, "PORT_XOFF");

    // frames to and from the disabled port
    env.pause.set(3, 8'h00);
    env.traffic(10'h108, 3, 6);
    env.wait_drivers_idle();
    env.cycles(1000);
    for (int q = 24; q < 32; q++) env.scoreboard.flush_queue(q);
    env.stall_ok = 1'b0;
    env.drain();
    env.check_empty();

    // enabled again, the port carries traffic
    env.write(RegPortEnable, 10'h3FF);
    env.commit_and_wait(10'h008);
    env.traffic(10'h300, 0, 10);
    env.drain();
    env.check_counters(10'h338, env.queues_of(10'h138));
    env.check_empty(env.queues_of(10'h138));
  endtask
endclass

`include "lub_tests_review.svh"
`include "lub_tests_more.svh"
`include "lub_tests_mcast.svh"
`include "lub_tests_mcast_drain.svh"
`include "lub_tests_vrecfg.svh"
`include "lub_tests_holds.svh"
`include "lub_tests_vholds.svh"
`include "lub_tests_cov.svh"
`include "lub_tests_vcases.svh"
`include "lub_tests_drr.svh"
`include "lub_tests_preempt.svh"
`include "lub_tests_gates.svh"
`include "lub_tests_repairs.svh"

function automatic lub_test make_test(string name, lub_env env);
  lub_test_review_pcp_remap review_pcp_remap;
  lub_test_review_pause_after_select review_pause_after_select;
  lub_test_review_mcast_drain review_mcast_drain;
  lub_test_mcast_drain_depth mcast_drain_depth;
  lub_test_mcast_drain_applied mcast_drain_applied;
  lub_test_review_reset_cut_frame review_reset_cut_frame;
  lub_test_review_partition_change review_partition_change;
  lub_test_recfg_refusals recfg_refusals;
  lub_test_pending_watermark pending_watermark;
  lub_test_apb_access apb_access;
  lub_test_histogram_clear histogram_clear;
  lub_test_mcast_flood mcast_flood;
  lub_test_ingress_order ingress_order;
  lub_test_remap_port_move remap_port_move;
  lub_test_recfg_random recfg_random;
  lub_test_remap_idle_old_queue remap_idle_old_queue;
  lub_test_remap_flow_removal remap_flow_removal;
  lub_test_recfg_fence_at_start recfg_fence_at_start;
  lub_test_recfg_flow_over_pcp_hold recfg_flow_over_pcp_hold;
  lub_test_recfg_epoch_wrap recfg_epoch_wrap;
  lub_test_pause_no_hol pause_no_hol;
  lub_test_recfg_pcp_over_flow_hold recfg_pcp_over_flow_hold;
  lub_test_recfg_pcp_fallback_held recfg_pcp_fallback_held;
  lub_test_remap_unicast_group remap_unicast_group;
  lub_test_remap_removal_group remap_removal_group;
  lub_test_smoke_ul smoke_ul;
  lub_test_smoke_dl smoke_dl;
  lub_test_smoke smoke;
  lub_test_all_ports all_ports;
  lub_test_bad_frames bad_frames;
  lub_test_sched_strict_drr sched_strict_drr;
  lub_test_pause_mid_frame pause_mid_frame;
  lub_test_xoff_headroom xoff_headroom;
  lub_test_reset_core_mid_traffic reset_core_mid_traffic;
  lub_test_reset_reg_mid_access reset_reg_mid_access;
  lub_test_access_after_reset access_after_reset;
  lub_test_throughput throughput;
  lub_test_residence residence;
  lub_test_recfg_basic recfg_basic;
  lub_test_drain_port drain_port;
  lub_test_stage_errors stage_errors;
  lub_test_shaper shaper;
  case (name)
    "smoke_ul": begin
      smoke_ul = new(env);
      return smoke_ul;
    end
    "smoke_dl": begin
      smoke_dl = new(env);
      return smoke_dl;
    end
    "smoke": begin
      smoke = new(env);
      return smoke;
    end
    "all_ports": begin
      all_ports = new(env);
      return all_ports;
    end
    "bad_frames": begin
      bad_frames = new(env);
      return bad_frames;
    end
    "sched_strict_drr": begin
      sched_strict_drr = new(env);
      return sched_strict_drr;
    end
    "pause_mid_frame": begin
      pause_mid_frame = new(env);
      return pause_mid_frame;
    end
    "xoff_headroom": begin
      xoff_headroom = new(env);
      return xoff_headroom;
    end
    "reset_core_mid_traffic": begin
      reset_core_mid_traffic = new(env);
      return reset_core_mid_traffic;
    end
    "reset_reg_mid_access": begin
      reset_reg_mid_access = new(env);
      return reset_reg_mid_access;
    end
    "access_after_reset": begin
      access_after_reset = new(env);
      return access_after_reset;
    end
    "throughput": begin
      throughput = new(env);
      return throughput;
    end
    "residence": begin
      residence = new(env);
      return residence;
    end
    "recfg_basic": begin
      recfg_basic = new(env);
      return recfg_basic;
    end
    "shaper": begin
      shaper = new(env);
      return shaper;
    end
    "stage_errors": begin
      stage_errors = new(env);
      return stage_errors;
    end
    "drain_port": begin
      drain_port = new(env);
      return drain_port;
    end
    "review_pcp_remap": begin
      review_pcp_remap = new(env);
      return review_pcp_remap;
    end
    "review_pause_after_select": begin
      review_pause_after_select = new(env);
      return review_pause_after_select;
    end
    "review_mcast_drain": begin
      review_mcast_drain = new(env);
      return review_mcast_drain;
    end
    "mcast_drain_depth": begin
      mcast_drain_depth = new(env);
      return mcast_drain_depth;
    end
    "mcast_drain_applied": begin
      mcast_drain_applied = new(env);
      return mcast_drain_applied;
    end
    "review_reset_cut_frame": begin
      review_reset_cut_frame = new(env);
      return review_reset_cut_frame;
    end
    "review_partition_change": begin
      review_partition_change = new(env);
      return review_partition_change;
    end
    "recfg_refusals": begin
      recfg_refusals = new(env);
      return recfg_refusals;
    end
    "pending_watermark": begin
      pending_watermark = new(env);
      return pending_watermark;
    end
    "apb_access": begin
      apb_access = new(env);
      return apb_access;
    end
    "histogram_clear": begin
      histogram_clear = new(env);
      return histogram_clear;
    end
    "mcast_flood": begin
      mcast_flood = new(env);
      return mcast_flood;
    end
    "ingress_order": begin
      ingress_order = new(env);
      return ingress_order;
    end
    "remap_port_move": begin
      remap_port_move = new(env);
      return remap_port_move;
    end
    "recfg_random": begin
      recfg_random = new(env);
      return recfg_random;
    end
    "remap_idle_old_queue": begin
      remap_idle_old_queue = new(env);
      return remap_idle_old_queue;
    end
    "remap_flow_removal": begin
      remap_flow_removal = new(env);
      return remap_flow_removal;
    end
    "recfg_fence_at_start": begin
      recfg_fence_at_start = new(env);
      return recfg_fence_at_start;
    end
    "recfg_flow_over_pcp_hold": begin
      recfg_flow_over_pcp_hold = new(env);
      return recfg_flow_over_pcp_hold;
    end
    "recfg_epoch_wrap": begin
      recfg_epoch_wrap = new(env);
      return recfg_epoch_wrap;
    end
    "mcast_remap_to_group", "mcast_remap_to_unicast", "mcast_remap_overlap",
        "mcast_remap_removed_fallback", "mcast_residence_8", "mcast_drain_loaded",
        "mcast_lossless_paused_member", "mcast_lossy_slow_member", "mcast_buffer_exhaust":
    return make_mcast_test(name, env);
    "cov_classify", "cov_csr", "cov_abort_load": return make_cov_test(name, env);
    "pause_no_hol": begin
      pause_no_hol = new(env);
      return pause_no_hol;
    end
    "recfg_pcp_over_flow_hold": begin
      recfg_pcp_over_flow_hold = new(env);
      return recfg_pcp_over_flow_hold;
    end
    "recfg_pcp_fallback_held": begin
      recfg_pcp_fallback_held = new(env);
      return recfg_pcp_fallback_held;
    end
    "remap_unicast_group": begin
      remap_unicast_group = new(env);
      return remap_unicast_group;
    end
    "remap_removal_group": begin
      remap_removal_group = new(env);
      return remap_removal_group;
    end
    "hold_removal_staged_pcp", "hold_removal_split", "drain_with_standing_hold",
        "mcast_drain_return":
    return make_vholds_test(name, env);
    "hold_staged_removal", "mcast_residence_uplink": return make_vcases_test(name, env);
    "drr_long": return make_drr_test(name, env);
    "repair_apb_core_reset", "repair_apb_reg_reset", "repair_drop_frames", "repair_fragment_bytes",
        "repair_gate_disable_code", "repair_stage_dest_mask", "repair_hold_disable":
    return make_repair_test(name, env);
    "pre_remap_stall", "pre_early_last", "pre_strict_pause", "pre_mac_modes", "pre_commit_25g",
        "pre_throughput", "pre_drr_shares", "pre_reset_core", "pre_reset_reg", "pre_drain",
        "pre_registers":
    return make_preempt_test(name, env);
    default: return make_gate_test(name, env);
  endcase
endfunction
