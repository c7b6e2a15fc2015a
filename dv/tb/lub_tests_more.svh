class lub_test_more extends lub_test_review;
  function new(lub_env env);
    super.new(env);
  endfunction

  // last ingress beat of a frame the drivers sent
  function longint ended(int id);
    return env.scoreboard.sent.exists(id) ? env.scoreboard.sent[id].last_cycle : -1;
  endfunction

  // frames of one queue must leave in the order their last beats came in, except those whose
  // last beats came within slack cycles of each other, whose enqueue order is not visible
  function int arrival_order_errors(int port, int wanted[int], int slack);
    longint latest;
    int latest_id;
    int errors;
    latest = -1;
    errors = 0;
    for (int i = 0; i < seen_ids[port].size(); i++) begin
      longint last;
      if (!wanted.exists(seen_ids[port][i])) continue;
      last = ended(seen_ids[port][i]);
      if (last + slack < latest) begin
        errors++;
        if (errors <= 4) begin
          fail($sformatf(
               "port %0d sent frame %0d (in at %0d) after frame %0d (in at %0d)",
               port,
               seen_ids[port][i],
               last,
               latest_id,
               latest
               ));
        end
      end
      if (last > latest) begin
        latest = last;
        latest_id = seen_ids[port][i];
      end
    end
    return errors;
  endfunction

  // keeps every ingress driver of the mask at line rate with frames of the plan
  bit loading;

  task load(bit [9:0] ports, size_mode_e size_mode = SIZES_ANY);
    lub_frame_sequence frames[NumPorts];
    for (int p = 0; p < NumPorts; p++) begin
      frames[p] = new(p, 1);
      frames[p].size_mode = size_mode;
      foreach (env.plan[i]) frames[p].add_flow(env.plan[i]);
    end
    loading = 1'b1;
    while (loading) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (ports[p] && frames[p].flows.size() > 0 && env.driver[p].frames.size() < 4) begin
          env.driver[p].put(frames[p].next());
        end
      end
      env.cycles(16);
    end
  endtask

  // traffic waits until the partition is carved, so that the model is sure of every budget
  task wait_carved();
    env.poll_reg(RegPartPending, 0, 32'h1, "PART_PENDING before traffic", 1000);
    $display("partition carved at %0d", cycle_count);
  endtask

  task expect_irq(bit [3:0] expected, string what);
    env.expect_reg(RegIrqStatus, expected, 32'hF, what);
  endtask
endclass

// HOLD_PENDING for a flow and a PCP key, STAGING, and the accesses refused while CHECKING is set
class lub_test_recfg_refusals extends lub_test_more;
  function new(lub_env env);
    super.new(env);
  endfunction

  // a staging command and a commit written back to back, as fast as the register port allows
  task stage_then_commit(int command, int port, int flow, int queue, bit [9:0] mask,
                         ref int refused);
    int error;
    int expected;
    bit [31:0] status;
    int epoch_before;
    epoch_before = env.epoch;
    if (command != 3) begin
      env.model.stage_key = {4'(port), 16'(flow)};
      env.model.stage_dest = {16'd0, 1'b0, 7'(queue), 6'd0, 2'(KIND_UNICAST)};
      env.apb.reg_write(RegStageKey, env.model.stage_key);
      env.apb.reg_write(RegStageDest, env.model.stage_dest);
    end
    expected = env.model.stage(command);
    env.apb.reg_write(RegStageCmd, command);
    env.commit(mask, error, -1, 1'b1);
    env.apb.poll_stage(status);
    if (status[7:4] != expected)
      fail($sformatf("staging command %0d returned %0d, expected %0d", command, status[7:4], expected
           ));
    if (error == COMMIT_STAGING && status[13:8] != env.model.log_size())
      fail($sformatf("LOG_COUNT %0d, expected %0d", status[13:8], env.model.log_size()));
    if (error == COMMIT_STAGING) begin
      refused++;
      env.expect_reg(RegEpoch, epoch_before, 32'hFFFF, "EPOCH after a STAGING refusal");
    end else if (error == COMMIT_OK) begin
      env.wait_applied(env.epoch);
    end
    $display("staging command %0d then commit: commit error %0d", command, error);
  endtask

  task body();
    lub_flow flow;
    lub_flow pcp;
    lub_flow other;
    int error;
    int refused;
    int epoch_before;
    int over;
    int over_index;
    bit [31:0] status;
    flow  = make_flow(1, 1'b1, 'h0123, 1'b0, 0, KIND_UNICAST, 64, 2);
    pcp   = make_flow(2, 1'b0, 0, 1'b1, 3, KIND_UNICAST, 67, 3);
    other = make_flow(1, 1'b1, 'h0124, 1'b0, 0, KIND_UNICAST, 70, 2);
    env.add_flow(flow);
    env.add_flow(pcp);
    env.add_flow(other);
    for (int p = 3; p < NumRu; p++) env.add_flow(make_flow(p, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 72, 0));
    env.apply_plan(env.plan);
    env.write(RegIrqEnable, 32'h0);

    // a backlog of both keys behind paused priorities 0 and 3 of DU port 8
    env.stall_ok = 1'b1;
    env.pause.set(8, 8'h09);
    for (int i = 0; i < 10; i++) begin
      env.driver[1].put(flow_frame(flow, 100 + 50 * i));
      env.driver[2].put(flow_frame(pcp, 120 + 40 * i));
    end
    env.wait_drivers_idle();
    env.cycles(200);

    // both keys move to other queues of the port: two holds
    env.stage_flow(1, 'h0123, KIND_UNICAST, 65, 2, 0, error);
    env.stage_pcp(2, 3, KIND_UNICAST, 68, 3, 0, error);
    env.commit(10'h006, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    for (int i = 0; i < 5; i++) begin
      env.driver[1].put(flow_frame(flow, 300 + 10 * i));
      env.driver[2].put(flow_frame(pcp, 310 + 10 * i));
    end
    env.wait_drivers_idle();
    env.cycles(200);
    env.write(RegIrqStatus, 32'hF);

    // either key staged again while its hold stands
    epoch_before = env.epoch;
    env.stage_flow(1, 'h0123, KIND_UNICAST, 66, 2, 0, error);
    env.commit(10'h002, error, COMMIT_HOLD_PENDING);
    env.expect_reg(RegEpoch, epoch_before, 32'hFFFF, "EPOCH after HOLD_PENDING");
    env.expect_reg(RegStageStatus, 32'h100, 32'h3F00, "LOG_COUNT after HOLD_PENDING");
    expect_irq(4'h4, "IRQ_STATUS after HOLD_PENDING");
    env.abort_staging(error);
    env.stage_pcp(2, 3, KIND_UNICAST, 69, 3, 0, error);
    env.commit(10'h004, error, COMMIT_HOLD_PENDING);
    env.abort_staging(error);

    // a key without a hold commits beside them
    env.stage_flow(1, 'h0124, KIND_UNICAST, 71, 2, 0, error);
    env.commit(10'h002, error, COMMIT_OK);
    env.wait_applied(env.epoch);

    // the pause clears, the fenced frames leave, and the keys move again
    env.pause.set(8, 8'h00);
    env.stall_ok = 1'b0;
    env.drain();
    env.stage_flow(1, 'h0123, KIND_UNICAST, 66, 2, 0, error);
    env.stage_pcp(2, 3, KIND_UNICAST, 69, 3, 0, error);
    env.commit(10'h006, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    for (int i = 0; i < 5; i++) begin
      env.driver[1].put(flow_frame(flow, 500 + 10 * i));
      env.driver[2].put(flow_frame(pcp, 510 + 10 * i));
    end
    env.drain();

    // a second COMMIT and a staged register written while CHECKING is set
    env.scoreboard.open_window();
    error = env.model.check_commit(10'h001, over, over_index);
    env.apb.reg_write(RegCommit, 32'h001);
    env.apb.reg_write(RegPortEnable, 32'h3F0, 4'hF, 1'b1);
    if (!env.apb.last_error) fail("a PORT_ENABLE write while CHECKING is set got no PSLVERR");
    env.apb.reg_write(RegResv + 16'(4 * 2), 32'h10, 4'hF, 1'b1);
    if (!env.apb.last_error) fail("a RESV write while CHECKING is set got no PSLVERR");
    env.apb.reg_write(RegCommit, 32'h3FF, 4'hF, 1'b1);
    if (!env.apb.last_error) fail("a second COMMIT while CHECKING is set got no PSLVERR");
    do env.read(RegCommitStatus, status); while (status[30]);
    if (status[19:16] != 0) fail($sformatf("the commit returned error %0d", status[19:16]));
    env.scoreboard.close_window(status[19:16] == 0);
    if (status[15:0] != env.model.epoch)
      fail($sformatf("the commit returned epoch %0d, expected %0d", status[15:0], env.model.epoch));
    env.epoch = status[15:0];
    env.wait_applied(env.epoch);
    env.read_check(RegPortEnable);
    env.read_check(RegResv + 16'(4 * 2));
    env.read_cross_times();
    if (env.last_cross_time[9] != 16'hFFFF)
      fail("port 9 crossed, so the refused second COMMIT named it");

    // STAGING: an abort of a full log, and a staging command, each followed at once by a commit,
    // with uplink lookups running; every entry goes to the fallback queue, so no hold is made
    fork
      load(10'h0F8, SIZES_SMALL);
    join_none
    refused = 0;
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < LogDepth; i++) begin
        env.stage_flow(3, 'h3000 + 'h40 * round + i, KIND_UNICAST, 72, 0, 0, error);
      end
      stage_then_commit(3, 0, 0, 0, 10'h008, refused);
      for (int i = 0; i < LogDepth - 1; i++) begin
        env.stage_flow(3, 'h3020 + 'h40 * round + i, KIND_UNICAST, 72, 0, 0, error);
      end
      stage_then_commit(1, 3, 'h3020 + 'h40 * round + 31, 72, 10'h008, refused);
      if (env.model.log_size() > 0) env.commit_and_wait(10'h008);
    end
    loading = 1'b0;
    $display("METRIC staging_refusals=%0d", refused);
    if (refused == 0) fail("no commit was refused with STAGING");
    env.drain();
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

// QUEUE_WATERMARK, POOL_WATERMARK, QMIN_PENDING, RESV_PENDING and PART_PENDING
class lub_test_pending_watermark extends lub_test_more;
  function new(lub_env env);
    super.new(env);
  endfunction

  // cells charged to a pool, from the model
  function int pool_used(int pool);
    lub_staged staged;
    int used;
    staged = env.model.active_regs();
    used = env.model.pool_shared_used[pool];
    for (int q = 0; q < NumQueues; q++)
      if (staged.queue_pool[q] == pool) used += env.model.queue_min_used[q];
    for (int g = 0; g < NumGroups; g++)
      if (staged.resv_pool[g] == pool) used += env.model.group_used[g];
    return used;
  endfunction

  task expect_levels(int queue, int queue_mark, int pool_mark, string when);
    env.expect_reg(queue_reg(queue, QueueDepth), env.model.queue_cells[queue], 32'h7FFF,
                   {"QUEUE_DEPTH ", when});
    env.expect_reg(queue_reg(queue, QueueWatermark), queue_mark, 32'h7FFF,
                   {"QUEUE_WATERMARK ", when});
    env.expect_reg(RegPoolUsed, pool_used(0), 32'h7FFF, {"POOL_USED[0] ", when});
    env.expect_reg(RegPoolWatermark, pool_mark, 32'h7FFF, {"POOL_WATERMARK[0] ", when});
  endtask

  task body();
    lub_flow first;
    lub_flow second;
    lub_flow third;
    int error;
    int peak;
    bit [31:0] value;
    bit [31:0] peak_value;
    first  = make_flow(8, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 0, 0);
    second = make_flow(9, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 8, 0);
    third  = make_flow(8, 1'b0, 0, 1'b1, 2, KIND_UNICAST, 16, 0);
    env.add_flow(first);
    env.add_flow(second);
    env.add_flow(third);
    env.write(RegPoolSize, 4096);
    env.write(queue_reg(0, QueueCfg), 32'h90);
    env.write(queue_reg(8, QueueCfg), 32'h90);
    env.apply_plan(env.plan);
    start_watch(10'h007);
    expect_levels(0, 0, 0, "after reset");

    // watermarks follow the peak, and a write of any strobes clears them
    env.stall_ok = 1'b1;
    env.pause.set(0, 8'h01);
    for (int i = 0; i < 10; i++) env.driver[8].put(flow_frame(first, 1000));
    env.wait_drivers_idle();
    env.cycles(200);
    peak = env.model.queue_cells[0];
    if (peak != 80) fail($sformatf("the model charged %0d cells, expected 80", peak));
    expect_levels(0, peak, peak, "with ten frames queued");
    env.pause.set(0, 8'h00);
    env.drain();
    expect_levels(0, peak, peak, "after the drain");
    env.apb.reg_write(queue_reg(0, QueueWatermark), 32'h0000_1234, 4'h0);
    env.apb.reg_write(RegPoolWatermark, 32'hFFFF_FFFF, 4'h0);
    expect_levels(0, 0, 0, "after the clear");
    env.pause.set(0, 8'h01);
    for (int i = 0; i < 5; i++) env.driver[8].put(flow_frame(first, 256));
    env.wait_drivers_idle();
    env.cycles(200);
    expect_levels(0, 10, 10, "with five frames queued");
    env.pause.set(0, 8'h00);
    env.drain();
    env.apb.reg_write(queue_reg(0, QueueWatermark), 0);
    env.apb.reg_write(RegPoolWatermark, 0);

    // pool 0 filled by two paused queues, then a minimum and a reservation grow
    env.pause.set(0, 8'h01);
    env.pause.set(1, 8'h01);
    for (int i = 0; i < 36; i++) begin
      env.driver[8].put(flow_frame(first, 9216));
      env.driver[9].put(flow_frame(second, 9216));
    end
    env.wait_drivers_idle();
    env.cycles(300);
    env.read(RegPoolUsed, value);
    $display("pool 0 holds %0d cells before the growth", value[14:0]);
    if (value[14:0] < 3500) fail($sformatf("pool 0 holds only %0d cells", value[14:0]));
    // cells of a frame that finds no budget are returned, so the peak may pass the level by the
    // cells of the two frames then arriving
    env.read(RegPoolWatermark, peak_value);
    if (peak_value[14:0] < value[14:0] || peak_value[14:0] > value[14:0] + 2 * 72) begin
      fail($sformatf("POOL_WATERMARK[0] reads %0d with %0d cells in use", peak_value[14:0], value[14:0]));
    end
    env.expect_reg(RegPartPending, 0, 32'h1, "PART_PENDING before the change");
    // the reservation grows past the 596 cells that can be free, whatever the order of the carves
    env.write(queue_reg(16, QueueMin), 500);
    env.write(RegResv + 16'(4 * 2), 600);
    env.commit(10'h001, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    env.expect_reg(queue_reg(16, QueueMin), 500, 32'h3_7FFF, "QUEUE_MIN[16]");
    env.expect_reg(RegQminPending, 32'h0001_0000, '1, "QMIN_PENDING[0] while the pool is full");
    env.expect_reg(RegQminPending + 4, 0, '1, "QMIN_PENDING[1]");
    env.expect_reg(RegQminPending + 8, 0, '1, "QMIN_PENDING[2]");
    env.expect_reg(RegResvPending, 32'h4, 32'hFFFF, "RESV_PENDING while the pool is full");
    env.expect_reg(RegPartPending, 1, 32'h1, "PART_PENDING while the pool is full");
    env.expect_reg(RegStatus, 32'h9, 32'h9, "STATUS.PART_PENDING while the pool is full");
    env.pause.set(0, 8'h00);
    env.pause.set(1, 8'h00);
    env.drain();
    env.scoreboard.settle_dropped();
    env.poll_reg(RegQminPending, 0, '1, "QMIN_PENDING[0] after the drain", 400);
    env.poll_reg(RegResvPending, 0, 32'hFFFF, "RESV_PENDING after the drain", 400);
    env.poll_reg(RegPartPending, 0, 32'h1, "PART_PENDING after the drain", 400);
    env.expect_reg(RegStatus, 32'h1, 32'h9, "STATUS after the drain");

    // a minimum shrinks below the cells charged to it
    env.apb.reg_write(RegPoolWatermark, 0);
    env.pause.set(2, 8'h01);
    for (int i = 0; i < 30; i++) env.driver[8].put(flow_frame(third, 1280));
    env.wait_drivers_idle();
    env.cycles(200);
    expect_levels(16, 300, 300, "with queue 16 filled to 300 cells");
    env.write(queue_reg(16, QueueMin), 100);
    env.commit(10'h001, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    env.expect_reg(RegQminPending, 32'h0001_0000, '1, "QMIN_PENDING[0] after the shrink");
    env.expect_reg(RegPartPending, 1, 32'h1, "PART_PENDING after the shrink");
    env.pause.set(2, 8'h00);
    env.stall_ok = 1'b0;
    env.drain();
    env.poll_reg(RegQminPending, 0, '1, "QMIN_PENDING[0] after the shrink and drain", 400);
    env.poll_reg(RegPartPending, 0, 32'h1, "PART_PENDING after the shrink and drain", 400);
    env.check_counters(10'h307, env.queues_of(10'h007));
    env.check_empty();
  endtask
endclass

// PSTRB, PPROT, PSLVERR of unmapped and read-only addresses, and reads of write-only ones
class lub_test_apb_access extends lub_test_more;
  function new(lub_env env);
    super.new(env);
  endfunction

  task expect_error(bit write, bit [15:0] addr, string what);
    bit [31:0] data;
    bit error;
    bit aborted;
    env.apb.transfer(write, addr, 32'hFFFF_FFFF, 4'hF, data, error, aborted);
    if (!error) fail($sformatf("%s %s of %h completed without PSLVERR", what, write ? "write" : "read", addr));
    if (!write && data != 0) fail($sformatf("%s read of %h returned %h, expected 0", what, addr, data));
  endtask

  task body();
    bit [15:0] unmapped[$];
    bit [15:0] read_only[$];
    bit [31:0] values_before[$];
    bit [31:0] data;
    bit error;
    bit aborted;
    int stage_error;
    int epoch_before;

    // partial writes of read-write and staged registers
    env.write_strobed(port_reg(3, PortCfg), 32'hFFFF_FF3F, 4'b0001);
    env.expect_reg(port_reg(3, PortCfg), 32'h0014_003F, '1, "PORT_CFG[3] after byte 0");
    env.write_strobed(port_reg(3, PortCfg), 32'h0055_0200, 4'b0110);
    env.expect_reg(port_reg(3, PortCfg), 32'h0055_023F, '1, "PORT_CFG[3] after bytes 1 and 2");
    env.write_strobed(queue_reg(10, QueueQuantum), 32'h1234_5678, 4'b0010);
    env.expect_reg(queue_reg(10, QueueQuantum), 32'h5600, '1, "QUEUE_QUANTUM[10] after byte 1");
    env.write_strobed(queue_reg(10, QueueQuantum), 32'hFFFF_FFFF, 4'b1100);
    env.expect_reg(queue_reg(10, QueueQuantum), 32'h5600, '1, "QUEUE_QUANTUM[10] after bytes 2 and 3");
    env.write_strobed(pp_reg(5, PpThresh), 32'h0ABC_0FFF, 4'b1100);
    env.expect_reg(pp_reg(5, PpThresh), 32'h0ABC_0200, '1, "PP_THRESH[5] after the upper half");
    env.write_strobed(queue_reg(12, QueueCfg), 32'hFFFF_FFF1, 4'b0001);
    env.expect_reg(queue_reg(12, QueueCfg), 32'h91, '1, "QUEUE_CFG[12] with alpha code 15");
    env.write_strobed(RegResv + 16'(4 * 3), 32'h0003_1234, 4'b0100);
    env.expect_reg(RegResv + 16'(4 * 3), 32'h0003_0000, '1, "RESV[3] after byte 2");
    env.write_strobed(RegResv + 16'(4 * 3), 32'hFFFF_0150, 4'b0011);
    env.expect_reg(RegResv + 16'(4 * 3), 32'h0003_0150, '1, "RESV[3] after bytes 0 and 1");
    env.write_strobed(RegPortEnable, 32'h0, 4'b0010);
    env.expect_reg(RegPortEnable, 32'h0FF, '1, "PORT_ENABLE after byte 1");
    env.write_strobed(RegIrqEnable, 32'hF, 4'b1110);
    env.expect_reg(RegIrqEnable, 0, '1, "IRQ_ENABLE after bytes 1 to 3");
    env.write_strobed(RegFlowEthertype, 32'h1234, 4'b0000);
    env.expect_reg(RegFlowEthertype, 32'hAEFE, '1, "FLOW_ETHERTYPE after no strobe");
    env.write_strobed(RegHistBinWidth, 32'h0000_0208, 4'b0001);
    env.read_check(RegHistBinWidth);
    env.read_check(port_reg(3, PortCfg));
    env.read_check(queue_reg(12, QueueCfg));
    env.write(RegResv + 16'(4 * 3), 0);
    env.write(RegPortEnable, 32'h3FF);
    env.write(port_reg(3, PortCfg), 32'h0014_0004);

    // PPROT is ignored
    env.apb.transfer(1'b1, RegIrqEnable, 32'h5, 4'hF, data, error, aborted, 1'b0, 3'b111);
    if (error) fail("a write with PPROT 7 answered PSLVERR");
    env.model.write_reg(RegIrqEnable, 32'h5);
    env.apb.transfer(1'b0, RegIrqEnable, 0, 4'h0, data, error, aborted, 1'b0, 3'b101);
    if (error || data != 32'h5) fail($sformatf("a read with PPROT 5 returned %h, error %0d", data, error));
    env.write(RegIrqEnable, 0);

    // IRQ_STATUS clears only through the strobe of byte 0
    env.stage_flow(12, 'h0001, KIND_UNICAST, 64, 0, 0, stage_error);
    env.stage_pcp(0, 1, KIND_UNICAST, 65, 1, 0, stage_error);
    env.commit(10'h002, stage_error, COMMIT_UNNAMED_PORT);
    env.abort_staging(stage_error);
    env.commit_and_wait(10'h001);
    expect_irq(4'hE, "IRQ_STATUS after the three events");
    env.apb.reg_write(RegIrqStatus, 32'hFFFF_FFFF, 4'b1110);
    expect_irq(4'hE, "IRQ_STATUS after a write without byte 0");
    env.apb.reg_write(RegIrqStatus, 32'h0000_0002, 4'b0001);
    expect_irq(4'hC, "IRQ_STATUS after clearing STAGE_ERROR");
    env.apb.reg_write(RegIrqStatus, 32'hFFFF_FFFF, 4'b0001);
    expect_irq(4'h0, "IRQ_STATUS after clearing all");

    // command registers act whatever their strobes
    env.model.stage_key = {4'd0, 13'd0, 3'd2};
    env.model.stage_dest = {13'd0, 3'd2, 1'b0, 7'd66, 6'd0, 2'(KIND_UNICAST)};
    env.apb.reg_write(RegStageKey, env.model.stage_key);
    env.apb.reg_write(RegStageDest, env.model.stage_dest);
    if (env.model.stage(2) != STAGE_OK) fail("the model refused the PCP entry");
    env.apb.reg_write(RegStageCmd, 32'h2, 4'h0);
    env.apb.poll_stage(data);
    if (data[7:4] != 0 || data[13:8] != 1) begin
      fail($sformatf(
           "STAGE_CMD written without strobes: STAGE_STATUS %h, expected error 0 and LOG_COUNT 1", data
           ));
    end
    epoch_before = env.epoch;
    env.scoreboard.open_window();
    env.apb.reg_write(RegCommit, 32'h001, 4'h0);
    do env.read(RegCommitStatus, data); while (data[30]);
    env.scoreboard.close_window(data[19:16] == 0);
    if (data[19:16] != 0 || data[15:0] != 16'(epoch_before + 1)) begin
      fail($sformatf("COMMIT written without strobes: COMMIT_STATUS %h, expected epoch %0d", data,
                     epoch_before + 1));
    end
    env.epoch = data[15:0];
    env.wait_applied(env.epoch);

    // write-only registers read as zero without error
    env.apb.transfer(1'b0, RegStageCmd, 0, 4'h0, data, error, aborted);
    if (error || data != 0) fail($sformatf("STAGE_CMD read %h, error %0d", data, error));
    env.apb.transfer(1'b0, RegCommit, 0, 4'h0, data, error, aborted);
    if (error || data != 0) fail($sformatf("COMMIT read %h, error %0d", data, error));

    // unmapped addresses, read and written
    unmapped = '{
        16'h0048, 16'h0028, 16'h002C, 16'h003C, 16'h0040, 16'h00FC, 16'h0130, 16'h013C,
        16'h0168, 16'h01FC, 16'h0214, 16'h023C, 16'h029C, 16'h02AC, 16'h02BC, 16'h02D0,
        16'h02FC, 16'h0418, 16'h0FFC, 16'h1280, 16'h1FFC, 16'h3400, 16'h3FFC, 16'h04FC,
        16'h0500, 16'h4500, 16'h4FFC, 16'h5200, 16'h8000, 16'hFFFC
    };
    foreach (unmapped[i]) begin
      expect_error(1'b0, unmapped[i], "unmapped");
      expect_error(1'b1, unmapped[i], "unmapped");
    end

    // read-only registers refuse writes and keep their values
    read_only = '{
        RegId, RegVersion, RegBuild, RegStatus, RegFreeCells, RegChargedCells, RegStageStatus,
        RegCommitStatus, RegEpoch, RegAppliedEpoch, RegCrossTime, RegCrossTime + 16'h24,
        RegPoolUsed + 16'h8, RegHeadroomUsed, RegPartPending, RegResvPending, RegQminPending + 16'h4,
        port_reg(4, PortXoff), port_reg(0, PortRxFrames), port_reg(0, PortRxFrames) + 16'h4,
        port_reg(9, PortTxBytes) + 16'h4, queue_reg(3, QueueDepth), queue_reg(79, QueueFrames),
        queue_reg(5, QueueEnqFrames), queue_reg(5, QueueDropFrames) + 16'h4, pp_reg(7, PpCells)
    };
    foreach (read_only[i]) begin
      env.read(read_only[i], data);
      values_before.push_back(data);
    end
    foreach (read_only[i]) expect_error(1'b1, read_only[i], "read-only");
    expect_error(1'b1, RegCycle, "read-only");
    foreach (read_only[i]) env.expect_reg(read_only[i], values_before[i], '1, "read-only register");

    // nothing written above reached a neighbouring register
    env.read_check(RegIrqEnable);
    env.read_check(RegFlowEthertype);
    env.read_check(RegLosslessClasses);
    env.read_check(RegHistBinWidth);
    env.read_check(RegPortEnable);
    env.read_check(RegResv + 16'(4 * 15));
    env.read_check(RegMcGroup + 16'(4 * 63));
    env.read_check(port_reg(9, PortShaperBurst));
    env.read_check(queue_reg(79, QueueShaperBurst));
    env.read_check(pp_reg(79, PpThresh));
    expect_irq(4'h8, "IRQ_STATUS after the commit written without strobes");

    // traffic still runs
    env.add_flow(make_flow(8, 1'b0, 0, 1'b1, 2, KIND_UNICAST, 2, 2));
    env.add_flow(make_flow(0, 1'b0, 0, 1'b1, 2, KIND_UNICAST, 66, 2));
    env.apply_plan(env.plan);
    env.traffic(10'h101, 20, 20);
    close(10'h3FF, 10'h3FF);
  endtask
endclass

// histogram bins cleared by a write of any value and strobes, bin 15 for long times, width 0 as 1
class lub_test_histogram_clear extends lub_test_more;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] value;
    for (int c = 0; c < NumPrios; c++) begin
      env.add_flow(make_flow(8, 1'b0, 0, 1'b1, c, KIND_UNICAST, 8 * (c % 4) + c, c));
      env.add_flow(make_flow(1, 1'b0, 0, 1'b1, c, KIND_UNICAST, 64 + c, c));
    end
    env.apply_plan(env.plan);
    env.traffic(10'h102, 40, 60);
    env.drain();
    env.check_histogram();

    // one bin cleared without strobes, one class cleared with all strobes
    env.apb.reg_write(RegHistBase + 16'(2 * 'h40 + 4 * 3), 32'h0000_1234, 4'h0);
    env.scoreboard.histogram[2][3] = 0;
    for (int b = 0; b < 16; b++) begin
      env.apb.reg_write(RegHistBase + 16'(5 * 'h40 + 4 * b), 32'hFFFF_FFFF);
      env.scoreboard.histogram[5][b] = 0;
    end
    env.check_histogram();

    // width 0 counts as 1, so every time lands in bin 15
    env.write(RegHistBinWidth, 0);
    env.read_check(RegHistBinWidth);
    env.traffic(10'h102, 20, 30);
    env.drain();
    env.check_histogram();

    // wide bins, and times past the last bin from a paused priority
    env.write(RegHistBinWidth, 100);
    env.stall_ok = 1'b1;
    env.pause.set(0, 8'h10);
    for (int i = 0; i < 6; i++) env.driver[8].put(flow_frame(env.plan[8], 200 + 100 * i));
    env.traffic(10'h100, 0, 20);
    env.cycles(4000);
    env.pause.set(0, 8'h00);
    env.stall_ok = 1'b0;
    env.drain();
    env.check_histogram();
    env.read(RegHistBase + 16'(4 * 'h40 + 4 * 15), value);
    if (value < 6) fail($sformatf("bin 15 of class 4 counts %0d frames, expected at least 6", value));
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

// both DU ports at line rate into multicast groups that cover every RU port
class lub_test_mcast_flood extends lub_test_more;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    bit [7:0] members[6] = '{8'hFF, 8'h0F, 8'hF0, 8'h55, 8'h81, 8'h02};
    longint copies;
    foreach (members[g]) begin
      env.write(RegMcGroup + 16'(4 * g), members[g]);
      for (int d = 8; d < NumPorts; d++) begin
        env.add_flow(make_flow(d, 1'b1, 'h0900 + 16 * d + g, 1'b1, g % 8, KIND_MULTICAST, g, g % 4,
                               0, 3));
      end
    end
    env.add_flow(make_flow(8, 1'b0, 0, 1'b1, 5, KIND_UNICAST, 8 * 3 + 5, 5));
    env.add_flow(make_flow(9, 1'b0, 0, 1'b1, 5, KIND_UNICAST, 8 * 6 + 5, 5));
    env.add_flow(make_flow(2, 1'b0, 0, 1'b1, 1, KIND_UNICAST, 65, 1));
    env.apply_plan(env.plan);

    // copies refused only at 1,024 copies, so that the flood keeps every copy
    for (int p = 0; p < NumRu; p++) begin
      env.write(copy_reg(p, CopyResv), 1024);
      env.write(copy_reg(p, CopyHeadroom), 0);
      env.write(copy_reg(p, CopyLossy), 1024);
    end
    start_watch(10'h0FF);
    env.traffic(10'h304, 30, 400);
    env.drain(400000);
    copies = 0;
    for (int p = 0; p < NumRu; p++) begin
      $display("RU port %0d sent %0d frames", p, seen_ids[p].size());
      copies += seen_ids[p].size();
      if (seen_ids[p].size() == 0) fail($sformatf("RU port %0d sent nothing", p));
    end
    $display("METRIC mcast_flood_copies=%0d", copies);
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

// frames of eight RU ports meeting in one queue leave in the order their last beats came in
class lub_test_ingress_order extends lub_test_more;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    lub_frame_sequence frames;
    int lossless_ids[int];
    int lossy_ids[int];
    lub_frame frame;
    for (int p = 0; p < NumRu; p++) begin
      env.add_flow(make_flow(p, 1'b0, 0, 1'b1, 5, KIND_UNICAST, 69, 5));
      env.add_flow(make_flow(p, 1'b0, 0, 1'b1, 1, KIND_UNICAST, 65, 1));
    end
    env.write(RegLosslessClasses, 32'h20);
    env.write(RegResv, 4096);
    env.write(queue_reg(69, QueueCfg), 32'h61);
    env.write(queue_reg(65, QueueCfg), 32'h90);
    env.apply_plan(env.plan);
    wait_carved();
    start_watch(10'h100);

    // lossless frames gathered behind a pause, then released
    env.stall_ok = 1'b1;
    env.pause.set(8, 8'h20);
    for (int p = 0; p < NumRu; p++) begin
      for (int i = 0; i < 25; i++) begin
        frame = flow_frame(env.plan[2*p], 64 + $urandom_range(1454));
        lossless_ids[frame.id] = 1;
        env.driver[p].put(frame);
      end
    end
    env.wait_drivers_idle();
    env.cycles(200);
    env.pause.set(8, 8'h00);
    env.stall_ok = 1'b0;
    env.drain();
    if (count_seen(8, lossless_ids) != lossless_ids.num())
      fail($sformatf("port 8 sent %0d of %0d lossless frames", count_seen(8, lossless_ids),
                     lossless_ids.num()));
    $display("lossless frames out of arrival order: %0d",
             arrival_order_errors(8, lossless_ids, 40));

    // lossy frames of all eight ports at line rate into one queue of a 100G port
    for (int p = 0; p < NumRu; p++) begin
      for (int i = 0; i < 60; i++) begin
        frame = flow_frame(env.plan[2*p+1], 64 + $urandom_range(1454));
        lossy_ids[frame.id] = 1;
        env.driver[p].put(frame);
      end
    end
    env.drain();
    $display("lossy frames sent %0d of %0d, out of arrival order: %0d", count_seen(8, lossy_ids),
             lossy_ids.num(), arrival_order_errors(8, lossy_ids, 40));
    expect_no_lossless_drops();
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

// a flow moved to a queue of another egress port while its old port holds a backlog
class lub_test_remap_port_move extends lub_test_more;
  function new(lub_env env);
    super.new(env);
  endfunction

  // the frames of the flow left the old port first, and none started on the new port before
  // the last one on the old port, within the look-ahead and the start path
  task check_move(lub_flow flow, int old_port, int new_port, int ids[int], int slack);
    int last_old_arrival;
    int first_new_arrival;
    longint last_old_start;
    longint first_new_start;
    int on_old;
    int on_new;
    last_old_arrival = -1;
    first_new_arrival = 1 << 30;
    last_old_start = -1;
    first_new_start = -1;
    on_old = 0;
    on_new = 0;
    for (int i = 0; i < seen_ids[old_port].size(); i++) begin
      if (!ids.exists(seen_ids[old_port][i])) continue;
      on_old++;
      last_old_start = seen_cycles[old_port][i];
      if (env.model.frames[seen_ids[old_port][i]].arrival > last_old_arrival)
        last_old_arrival = env.model.frames[seen_ids[old_port][i]].arrival;
    end
    for (int i = 0; i < seen_ids[new_port].size(); i++) begin
      if (!ids.exists(seen_ids[new_port][i])) continue;
      on_new++;
      if (first_new_start < 0) first_new_start = seen_cycles[new_port][i];
      if (env.model.frames[seen_ids[new_port][i]].arrival < first_new_arrival)
        first_new_arrival = env.model.frames[seen_ids[new_port][i]].arrival;
    end
    $display("%s: %0d frames on port %0d, the last at %0d, %0d on port %0d, the first at %0d",
             flow.describe(), on_old, old_port, last_old_start, on_new, new_port, first_new_start);
    if (on_old == 0 || on_new == 0) fail($sformatf("%s did not use both ports", flow.describe()));
    if (last_old_arrival > first_new_arrival)
      fail($sformatf(
           "%s: a frame that arrived after one sent on port %0d was sent on port %0d",
           flow.describe(),
           new_port,
           old_port
           ));
    if (first_new_start >= 0 && last_old_start >= 0 && first_new_start + slack < last_old_start)
      fail($sformatf(
           "%s: port %0d started a moved frame at %0d, before port %0d started the last old one at %0d",
           flow.describe(),
           new_port,
           first_new_start,
           old_port,
           last_old_start
           ));
  endtask

  int up_ids[int];
  int down_ids[int];

  // frames of a flow put to its port one at a time, so that they arrive over the whole remap
  task send_paced(lub_flow flow, int count, int first_size, int step, int gap, bit up);
    lub_frame frame;
    for (int i = 0; i < count; i++) begin
      frame = flow_frame(flow, first_size + step * i);
      if (up) up_ids[frame.id] = 1;
      else down_ids[frame.id] = 1;
      env.driver[flow.port].put(frame);
      env.cycles(gap);
    end
  endtask

  task body();
    lub_flow up;
    lub_flow down;
    bit accepted;
    up   = make_flow(0, 1'b1, 'h0101, 1'b0, 0, KIND_UNICAST, 64, 0);
    down = make_flow(9, 1'b1, 'h0A01, 1'b0, 0, KIND_UNICAST, 2, 2);
    env.add_flow(up);
    env.add_flow(down);
    for (int p = 1; p < NumRu; p++) env.add_flow(make_flow(p, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 64, 0));
    env.add_flow(make_flow(8, 1'b0, 0, 1'b1, 2, KIND_UNICAST, 2, 2));
    for (int q = 64; q < 80; q++) env.write(queue_reg(q, QueueCfg), 32'h90);
    for (int q = 0; q < 16; q++) env.write(queue_reg(q, QueueCfg), 32'h90);
    env.apply_plan(env.plan);
    start_watch(10'h303);

    // backlogs on DU port 8 and RU port 0 from other ports, the two flows among them
    for (int p = 1; p < NumRu; p++) begin
      for (int i = 0; i < 40; i++) env.driver[p].put(flow_frame(env.plan[1+p], 1518));
    end
    for (int i = 0; i < 24; i++) env.driver[8].put(flow_frame(env.plan[9], 1518));
    fork
      send_paced(up, 60, 200, 13, 80, 1'b1);
      send_paced(down, 60, 300, 11, 100, 1'b0);
    join_none
    env.cycles(2500);

    // both flows move to the same priority of another port
    env.stall_ok = 1'b1;
    env.remap(0, 'h0101, 72, 0, accepted);
    if (!accepted) fail("the uplink move was refused");
    env.remap(9, 'h0A01, 10, 2, accepted);
    if (!accepted) fail("the downlink move was refused");
    env.cycles(4000);
    env.stall_ok = 1'b0;
    env.drain();
    check_move(up, 8, 9, up_ids, 64);
    check_move(down, 0, 1, down_ids, 64);
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

// random stage-and-commit operations with every port loaded at line rate
class lub_test_recfg_random extends lub_test_more;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    int operations;
    int committed;
    int refused;
    int error;
    int worst_cross;
    longint start;
    lub_flow flows[$];
    int staged;
    bit [9:0] mask;
    bit [31:0] value;
    int preempt_percent;
    int preempt_writes;
    if (!$value$plusargs("RECFG_OPS=%d", operations)) operations = 1000;

    // with RECFG_PREEMPT, that percentage of the operations are PREEMPT writes of a random port
    if (!$value$plusargs("RECFG_PREEMPT=%d", preempt_percent)) preempt_percent = 0;
    preempt_writes = 0;
    if (preempt_percent > 0) begin
      env.check_txp = 1'b1;
      foreach (env.monitor[p]) env.monitor[p].add_frag_size = $urandom_range(3);
    end
    env.max_cycles = 400000 + longint'(operations) * 6000;
    env.default_plan(1'b0);
    env.write(RegLosslessClasses, 32'h80);
    env.write(RegResv, 2048);
    for (int q = 7; q < NumQueues; q += 8) env.write(queue_reg(q, QueueCfg), 32'h61);
    env.apply_plan(env.plan);
    wait_carved();
    foreach (env.plan[i]) flows.push_back(env.plan[i]);
    fork
      load(10'h3FF);
    join_none
    env.cycles(3000);

    // each operation stages one to three entries of the plan to other queues of their egress
    // ports, names their ingress ports and maybe more, commits and waits
    start = cycle_count;
    committed = 0;
    refused = 0;
    worst_cross = 0;
    while (committed < operations) begin
      if (preempt_percent > 0 && $urandom_range(99) < preempt_percent) begin
        int port;
        port = $urandom_range(NumPorts - 1);
        env.write(preempt_reg(port, PreemptCfg),
                  {23'd0, $urandom_range(3) != 0, 8'($urandom_range(255))});
        preempt_writes++;
        env.cycles($urandom_range(200));
        continue;
      end
      staged = 0;
      mask = 10'($urandom_range(1023)) & 10'($urandom_range(1023));
      for (int tries = 0; tries < 8 && staged < 1 + $urandom_range(2); tries++) begin
        lub_flow flow;
        int key;
        int prio;
        int queue;
        flow = flows[$urandom_range(flows.size() - 1)];
        key = flow.ecpri ? {4'(flow.port), 16'(flow.flow_id)} : (32'h100000 | {4'(flow.port), 13'd0, 3'(flow.pcp)});
        if (key inside {env.model.log_keys}) continue;

        // a key whose own hold, or for a PCP entry a flow hold of its port, may stand is staged
        // one time in four
        if ((!env.hold_released(key) ||
             (!flow.ecpri && env.model.flow_hold_stands(flow.port, cycle_count))) &&
            $urandom_range(3) != 0)
          continue;
        prio = $urandom_range(NumPrios - 1);
        queue = (env.model.active_bank(env.model.epoch).flows.exists(key[19:0]) && flow.ecpri) ?
            env.model.active_bank(env.model.epoch).flows[key[19:0]].dest :
            env.model.active_bank(env.model.epoch).pcp[flow.port][flow.pcp].dest;
        queue = (queue / NumPrios) * NumPrios + prio;
        if (flow.ecpri) env.stage_flow(flow.port, flow.flow_id, KIND_UNICAST, queue, prio, 0, error);
        else env.stage_pcp(flow.port, flow.pcp, KIND_UNICAST, queue, prio, 0, error);
        if (error == STAGE_OK) begin
          staged++;
          mask[flow.port] = 1'b1;
        end
      end
      if (staged == 0) begin
        env.cycles(256);
        continue;
      end
      env.commit(mask, error);
      if (error == COMMIT_OK) begin
        committed++;
        env.wait_applied(env.epoch);
        env.read_cross_times();
        for (int p = 0; p < NumPorts; p++) begin
          if (mask[p] && env.last_cross_time[p] > worst_cross) worst_cross = env.last_cross_time[p];
          if (mask[p] && env.last_cross_time[p] > 1300)
            fail($sformatf("port %0d crossed %0d cycles after commit %0d", p, env.last_cross_time[p],
                           env.epoch));
        end
      end else begin
        refused++;
        env.abort_staging(error);
      end
      if (committed % 50 == 0 && error == COMMIT_OK)
        $display("%0d operations committed, %0d refused, cycle %0d", committed, refused, cycle_count);
    end
    $display("METRIC recfg_random_committed=%0d", committed);
    $display("METRIC recfg_random_refused=%0d", refused);
    $display("METRIC recfg_random_cycles=%0d", cycle_count - start);
    $display("METRIC recfg_random_worst_cross=%0d", worst_cross);
    $display("METRIC recfg_random_preempt_writes=%0d", preempt_writes);
    loading = 1'b0;
    env.drain(400000);
    expect_no_lossless_drops();
    env.read(RegIrqStatus, value);
    if (value[0]) fail("IRQ_STATUS.LOSSLESS_DROP is set");
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

// a hold whose old queue has already sent everything it fenced ends without further traffic there
class lub_test_remap_idle_old_queue extends lub_test_more;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    lub_flow flow;
    lub_flow other;
    lub_frame frame;
    int moved[int];
    bit accepted;
    flow  = make_flow(0, 1'b1, 'h0201, 1'b0, 0, KIND_UNICAST, 66, 2);
    other = make_flow(1, 1'b0, 0, 1'b1, 2, KIND_UNICAST, 66, 2);
    env.add_flow(flow);
    env.add_flow(other);
    env.apply_plan(env.plan);
    start_watch(10'h100);

    // the old queue empties before the commit, then the flow moves to another queue of the port
    for (int i = 0; i < 6; i++) env.driver[0].put(flow_frame(flow, 200 + 40 * i));
    env.drain();
    env.remap(0, 'h0201, 67, 3, accepted);
    if (!accepted) fail("the move was refused");
    for (int i = 0; i < 6; i++) begin
      frame = flow_frame(flow, 300 + 40 * i);
      moved[frame.id] = 1;
      env.driver[0].put(frame);
    end
    env.wait_drivers_idle();
    env.stall_ok = 1'b1;
    env.cycles(3000);
    if (count_seen(8, moved) != moved.num()) begin
      fail($sformatf(
           "port 8 sent %0d of the %0d frames of the moved flow within 3,000 cycles, with its old queue empty",
           count_seen(8, moved),
           moved.num()
           ));
    end

    // a frame of another flow through the old queue
    env.driver[1].put(flow_frame(other, 500));
    env.stall_ok = 1'b0;
    env.drain();
    $display("frames of the moved flow sent after the old queue carried one more frame: %0d of %0d",
             count_seen(8, moved), moved.num());
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

// a flow keeps its order when its entry is removed and when it gets an entry again
class lub_test_remap_flow_removal extends lub_test_more;
  function new(lub_env env);
    super.new(env);
  endfunction

  lub_flow flow;
  lub_flow fallback;
  int ids[int];
  int moved[int];

  // a backlog of the flow behind a paused priority of port 8
  task send_backlog(int paused_prio);
    lub_frame frame;
    ids.delete();
    moved.delete();
    env.stall_ok = 1'b1;
    env.pause.set(8, 8'(1 << paused_prio));
    for (int i = 0; i < 8; i++) begin
      frame = flow_frame(flow, 200 + 40 * i);
      ids[frame.id] = 1;
      env.driver[0].put(frame);
    end
    env.wait_drivers_idle();
    env.cycles(200);
  endtask

  // frames of the new epoch, with frames of the fallback key between them
  task send_moved(string change);
    lub_frame frame;
    for (int i = 0; i < 6; i++) begin
      frame = flow_frame(flow, 300 + 40 * i);
      ids[frame.id] = 1;
      moved[frame.id] = 1;
      env.driver[0].put(frame);
      env.driver[0].put(flow_frame(fallback, 250 + 20 * i));
    end
    env.wait_drivers_idle();
    env.cycles(3000);
    if (count_seen(8, moved) != 0) begin
      fail($sformatf(
           "port 8 sent %0d frames of the flow after %s while older ones waited in a paused queue",
           count_seen(8, moved),
           change
           ));
    end
    env.pause.set(8, 8'h00);
    env.stall_ok = 1'b0;
    env.drain();
    if (count_seen(8, ids) != ids.num()) begin
      fail($sformatf("port 8 sent %0d of the %0d frames of the flow after %s", count_seen(8, ids),
                     ids.num(), change));
    end
    void'(order_errors(8, ids));
  endtask

  task body();
    int error;
    flow     = make_flow(0, 1'b1, 'h0301, 1'b1, 0, KIND_UNICAST, 66, 2);
    fallback = make_flow(0, 1'b0, 0, 1'b1, 0, KIND_UNICAST, 64, 0);
    env.add_flow(flow);
    env.add_flow(fallback);
    env.apply_plan(env.plan);
    start_watch(10'h100);

    // the entry is removed, so frames of the new epoch miss and go to the fallback queue 64
    send_backlog(2);
    env.stage_flow(0, 'h0301, KIND_UNICAST, 66, 2, 0, error, 1'b1);
    env.commit(10'h001, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    send_moved("the removal of its entry");

    // the flow gets its entry again while its frames wait in the fallback queue
    while (!env.hold_released({4'd0, 16'h0301})) env.cycles(64);
    send_backlog(0);
    env.stage_flow(0, 'h0301, KIND_UNICAST, 66, 2, 0, error);
    env.commit(10'h001, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    send_moved("its first entry");
    env.check_counters(10'h3FF, '1);
    env.check_empty();
  endtask
endclass

// flow X of RU port 0 moves from queue 69 (round robin) to queue 70 (strict) of DU port 8
class lub_test_recfg_order extends lub_test_more;
  function new(lub_env env);
    super.new(env);
  endfunction

  lub_flow flow;
  int older[int];
  int newer[int];

  function lub_frame send_one(int size, ref int ids[int]);
    lub_frame frame;
    frame = flow_frame(flow, size);
    ids[frame.id] = 1;
    env.driver[0].put(frame);
    return frame;
  endfunction

  task queue_setup();
    env.write(queue_reg(69, QueueCfg), 32'h60);
    env.write(queue_reg(70, QueueCfg), 32'h61);
  endtask

  // no newer frame of the flow has left
  task check_parked(string when);
    if (count_seen(8, newer) != 0) begin
      fail($sformatf("port 8 sent a newer frame of the flow %s, ahead of an older one", when));
    end
  endtask

  task finish();
    int all[int];
    int later;
    later = 0;
    env.pause.set_bit(8, 5, 1'b0);
    env.stall_ok = 1'b0;
    env.drain();
    foreach (older[id]) all[id] = 1;
    foreach (newer[id]) all[id] = 1;
    if (count_seen(8, all) != all.num()) begin
      fail($sformatf("port 8 sent %0d of the %0d frames of the flow", count_seen(8, all), all.num()));
    end
    foreach (older[id]) begin
      foreach (newer[n]) begin
        if (cycle_seen(8, n) >= 0 && cycle_seen(8, n) < cycle_seen(8, id)) later++;
      end
    end
    if (later != 0) fail($sformatf("%0d newer frames of the flow left before an older one", later));
    void'(order_errors(8, all));
  endtask
endclass

// a frame selected but not yet started still fences its old queue
class lub_test_recfg_fence_at_start extends lub_test_recfg_order;
  function new(lub_env env);
    super.new(env);
  endfunction

  // the pause rises a chosen number of cycles after the frame's last beat in; it catches the
  // frame between its selection and its start when QUEUE_FRAMES is 0 and the wire stays quiet
  task try_pause(int delay, output bit caught);
    lub_frame frame;
    bit [31:0] frames;
    int ids[int];
    frame = send_one(256, ids);
    wait (env.scoreboard.sent.exists(frame.id));
    while (cycle_count < frame.last_cycle + delay) @(posedge env.ctrl_vif.clk);
    env.pause.set_bit(8, 5, 1'b1);
    env.cycles(400);
    env.read(queue_reg(69, QueueFrames), frames);
    caught = (frames[15:0] == 0) && (cycle_seen(8, frame.id) < 0);
    if (caught) begin
      older[frame.id] = 1;
    end else begin
      env.pause.set_bit(8, 5, 1'b0);
      env.cycles(400);
    end
  endtask

  task body();
    int error;
    bit caught;
    flow = make_flow(0, 1'b1, 'h0001, 1'b1, 5, KIND_UNICAST, 69, 5);
    env.add_flow(flow);
    queue_setup();
    env.apply_plan(env.plan);
    start_watch(10'h100);

    env.stall_ok = 1'b1;
    caught = 1'b0;
    for (int delay = 0; delay < 64 && !caught; delay++) try_pause(delay, caught);
    if (!caught) begin
      fail("no pause caught a frame of the flow between its selection and its start");
      return;
    end
    $display("frame of the flow held between selection and start at %0d", cycle_count);

    env.stage_flow(0, 'h0001, KIND_UNICAST, 70, 5, 0, error);
    env.commit(10'h001, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    void'(send_one(256, newer));
    env.wait_drivers_idle();
    env.cycles(2000);
    check_parked("while the older one was selected and paused");
    finish();
    env.check_counters(10'h101, env.queues_of(10'h100));
    env.check_empty(env.queues_of(10'h100));
  endtask
endclass

// a flow entry staged while the PCP entry its frames missed to still has a hold
class lub_test_recfg_flow_over_pcp_hold extends lub_test_recfg_order;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    lub_flow pcp;
    int error;
    flow = make_flow(0, 1'b1, 'h0001, 1'b1, 5, KIND_UNICAST, 69, 5);
    pcp  = make_flow(0, 1'b0, 0, 1'b1, 5, KIND_UNICAST, 69, 5);
    env.add_flow(pcp);
    queue_setup();
    env.apply_plan(env.plan);
    start_watch(10'h100);

    // the flow has no entry, so its frames take PCP 5
    env.stall_ok = 1'b1;
    env.pause.set_bit(8, 5, 1'b1);
    void'(send_one(256, older));
    env.wait_drivers_idle();
    env.cycles(200);
    env.stage_pcp(0, 5, KIND_UNICAST, 70, 5, 0, error);
    env.commit(10'h001, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    env.cycles(500);

    // the hold on PCP 5 stands, so a flow entry of the port is refused
    env.stage_flow(0, 'h0001, KIND_UNICAST, 70, 5, 0, error);
    env.commit(10'h001, error, COMMIT_HOLD_PENDING);
    if (error == COMMIT_OK) env.wait_applied(env.epoch);
    env.cycles(500);
    void'(send_one(256, newer));
    env.wait_drivers_idle();
    env.cycles(2000);
    check_parked("after the flow entry was staged");
    finish();

    // once the hold has ended the same entry is accepted
    while (!env.hold_released({1'b1, 4'd0, 16'd5})) env.cycles(64);
    env.commit(10'h001, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    older.delete();
    newer.delete();
    env.stall_ok = 1'b1;
    void'(send_one(300, newer));
    finish();
    env.check_counters(10'h101, env.queues_of(10'h100));
    env.check_empty(env.queues_of(10'h100));
  endtask
endclass

// a hold that stands while the epoch runs half its range ahead
class lub_test_recfg_epoch_wrap extends lub_test_recfg_order;
  function new(lub_env env);
    super.new(env);
  endfunction

  task body();
    int error;
    int commits;
    int refused;
    int hold_epoch;
    flow = make_flow(0, 1'b1, 'h0001, 1'b1, 5, KIND_UNICAST, 69, 5);
    env.add_flow(flow);
    queue_setup();
    env.apply_plan(env.plan);
    start_watch(10'h100);
    if (!$value$plusargs("WRAP_COMMITS=%d", commits)) commits = 32769;
    env.max_cycles = 400000 + longint'(commits) * 400;

    env.stall_ok = 1'b1;
    env.pause.set_bit(8, 5, 1'b1);
    void'(send_one(256, older));
    env.wait_drivers_idle();
    env.cycles(200);
    env.stage_flow(0, 'h0001, KIND_UNICAST, 70, 5, 0, error);
    env.commit(10'h001, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    hold_epoch = env.epoch;

    // commits with nothing staged; once the epoch is 32,768 past the hold they are refused with
    // BUSY
    refused = 0;
    for (int i = 0; i < commits; i++) begin
      env.commit(10'h001, error);
      if (error == COMMIT_OK) begin
        env.wait_applied(env.epoch);
      end else begin
        refused++;
      end
    end
    $display("%0d commits, %0d refused, epoch %0d, hold epoch %0d", commits, refused, env.epoch,
             hold_epoch);
    if (commits > 32768 && ((env.epoch - hold_epoch) & 32'hFFFF) != 32768) begin
      fail($sformatf("the epoch ran %0d ahead of a standing hold", (env.epoch - hold_epoch) & 32'hFFFF
           ));
    end
    void'(send_one(256, newer));
    env.wait_drivers_idle();
    env.cycles(2000);
    check_parked("after the epoch ran ahead of the hold");
    finish();

    // once the hold has ended commits are accepted again
    env.commit(10'h001, error, COMMIT_OK);
    env.wait_applied(env.epoch);
    env.check_counters(10'h101, env.queues_of(10'h100));
    env.check_empty(env.queues_of(10'h100));
  endtask
endclass
