module tb_adm;
  import lub_pkg::*;
  import adm_tb_pkg::*;

  logic clk = 1'b0;

  always #5 clk = !clk;

  adm_if vif (.clk(clk));

  lub_adm #(
      .MCAST_EN(1'b1)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (vif.rst_n),
      .in_valid_i         (vif.in_valid),
      .in_cell_i          (vif.in_cell),
      .in_res_i           (vif.in_res),
      .in_ready_o         (vif.in_ready),
      .alloc_valid_i      (vif.alloc_valid),
      .alloc_ptr_i        (vif.alloc_ptr),
      .alloc_take_o       (vif.alloc_take),
      .wr_valid_o         (vif.wr_valid),
      .wr_ptr_o           (vif.wr_ptr),
      .wr_data_o          (vif.wr_data),
      .wr_ready_i         (vif.wr_ready),
      .ev_valid_o         (vif.ev_valid),
      .ev_o               (vif.ev),
      .rel_valid_i        (vif.rel_valid),
      .rel_charge_i       (vif.rel_charge),
      .lossless_i         (vif.lossless),
      .queue_cfg_i        (vif.queue_cfg),
      .pp_cfg_i           (vif.pp_cfg),
      .epoch_bank_i       (vif.epoch_bank),
      .port_enable_i      (vif.port_enable),
      .queue_enable_i     (vif.queue_enable),
      .mc_groups_i        (vif.mc_groups),
      .copy_cfg_i         (vif.copy_cfg),
      .copy_rel_valid_i   (vif.copy_rel_valid),
      .copy_rel_i         (vif.copy_rel),
      .part_target_i      (vif.part_target),
      .part_load_i        (vif.part_load),
      .part_pending_o     (vif.part_pending),
      .queue_min_pending_o(vif.queue_min_pending),
      .resv_pending_o     (vif.resv_pending),
      .xoff_o             (vif.xoff),
      .queue_cells_o      (vif.queue_cells),
      .pool_used_o        (vif.pool_used),
      .headroom_used_o    (vif.headroom_used),
      .pp_cells_o         (vif.pp_cells),
      .pp_headroom_o      (vif.pp_headroom),
      .charged_cells_o    (vif.charged_cells),
      .mc_cells_o         (vif.mc_cells),
      .copy_status_o      (vif.copy_status),
      .lossless_drop_o    (vif.lossless_drop)
  );

  adm_env env;

  // port 3 is off in bank 0 and port 0 in bank 1; queue 70 is off
  function automatic void set_config(adm_model model);
    model.lossless = 8'h80;
    for (int q = 0; q < int'(NUM_QUEUES); q++) begin
      model.alpha[q] = int'(ALPHA_ONE);
      model.queue_enable[q] = (q != 70);
    end
    model.alpha[65] = 0;
    model.alpha[66] = int'(ALPHA_MAX);
    model.alpha[5]  = int'(ALPHA_MAX);
    for (int p = 0; p < int'(NUM_PORTS); p++) begin
      model.port_enable[0][p] = (p != 3);
      model.port_enable[1][p] = (p != 0);
    end
    for (int p = 0; p < int'(NUM_PP); p++) begin
      model.xoff_level[p] = int'(XOFF_RESET);
      model.xon_level[p]  = int'(XON_RESET);
    end
    model.xoff_level[7] = 10;
    model.xon_level[7]  = 5;
    for (int b = 0; b < 2; b++) begin
      for (int g = 0; g < int'(NUM_MC_GROUPS); g++) begin
        model.mc_groups[b][g] = '0;
      end
      model.mc_groups[b][3] = 8'b0000_1000;
    end
    model.mc_groups[0][1] = 8'b0000_0110;
    model.mc_groups[1][1] = 8'b0000_0101;
  endfunction

  // pools 0 and 1, minimum 4 cells per queue, two lossless groups, headroom on two port-priorities
  function automatic lub_partition_t base_partition();
    lub_partition_t part;
    part = '0;
    // 4024 puts the alpha 1/64 limit of the pressure test exactly on a whole cell
    part.pool_size[0] = CNT_W'(4024);
    part.pool_size[1] = CNT_W'(2000);
    part.headroom_region = CNT_W'(1000);
    for (int q = 0; q < int'(NUM_QUEUES); q++) begin
      part.queue_min[q] = CNT_W'(4);
    end
    part.resv[1] = CNT_W'(16);
    part.resv_pool[1] = 2'd1;
    part.resv[2] = CNT_W'(16);
    part.resv_pool[2] = 2'd1;
    part.headroom[7] = CNT_W'(20);
    part.headroom[71] = CNT_W'(20);
    return part;
  endfunction

  task automatic mixed_traffic();
    // uplink
    repeat (3) env.add(0, $urandom_range(6, 1), env.dest(DEST_UNICAST, 66, 1));
    repeat (3) env.add(1, $urandom_range(6, 1), env.dest(DEST_UNICAST, 72, 0));
    repeat (2) env.add(2, 5, env.dest(DEST_UNICAST, 79, 7, 1));
    env.add(3, 2, env.dest(DEST_UNICAST, 67, 2), 0);
    env.add(3, 3, env.dest(DEST_UNICAST, 67, 2), 1);
    env.add(4, 2, env.dest(DEST_DROP, 64, 0));
    env.add(5, 1, env.dest(DEST_UNICAST, 10, 0));
    env.add(5, 2, env.dest(DEST_UNICAST, 70, 0));
    env.add(6, 3, env.dest(DEST_UNICAST, 68, 0), 0, RX_RUNT);
    env.add(7, 2, env.dest(DEST_MCAST, 1, 0));
    // downlink
    repeat (2) env.add(8, $urandom_range(6, 1), env.dest(DEST_UNICAST, 5, 3));
    env.add(8, 3, env.dest(DEST_MCAST, 1, 2), 0);
    env.add(8, 1, env.dest(DEST_MCAST, 2, 2), 0);
    env.add(8, 2, env.dest(DEST_MCAST, 3, 2), 0);
    env.add(8, 4, env.dest(DEST_MCAST, 1, 2), 1);
    env.add(8, 2, env.dest(DEST_UNICAST, 70, 0));
    repeat (2) env.add(9, 5, env.dest(DEST_UNICAST, 7, 7, 2));
    env.settle("mixed");
    env.check_status("mixed");
    env.release_all();
    env.check_status("mixed release");
  endtask

  // one queue with alpha 1/64 against the pool's free shared cells
  task automatic lossy_pressure();
    repeat (10) env.add(1, 7, env.dest(DEST_UNICAST, 65, 0));
    env.settle("pressure");
    env.check_status("pressure");
    if (env.model.partial_drops == 0) begin
      env.fail("pressure: no frame was dropped after its first cell");
    end

    // a frame that ran out keeps dropping after the budget comes back
    env.hold_port  = 1;
    env.hold_after = 2;
    env.add(1, 6, env.dest(DEST_UNICAST, 65, 0));
    env.settle("pressure hold");
    env.release_all();
    env.hold_port = -1;
    env.settle("pressure resume");
    env.check_status("pressure resume");
  endtask

  // port 0 class 7: minimum, reservation, headroom, then a drop
  task automatic xoff_hysteresis();
    lub_dest_t lossless_dest;
    int drops_before;
    lossless_dest = env.dest(DEST_UNICAST, 71, 7, 1);
    drops_before  = env.model.lossless_drops;
    env.xoff_at_last.delete();
    env.add(0, 6, lossless_dest);
    env.settle("xoff below");
    env.add(0, 6, lossless_dest);
    env.settle("xoff threshold");
    if (env.xoff_at_last.size() != 2 || env.xoff_at_last[0] || !env.xoff_at_last[1]) begin
      env.fail("xoff did not rise inside the frame that crossed the threshold");
    end
    env.check_status("xoff threshold");
    env.add(0, 10, lossless_dest);
    env.add(0, 25, lossless_dest);
    env.settle("headroom");
    env.check_status("headroom");
    if (env.model.lossless_drops != drops_before + 1 || env.lossless_pulses != 1) begin
      env.fail($sformatf("expected one lossless drop, saw %0d pulses", env.lossless_pulses));
    end

    // headroom back, occupancy still over the threshold
    env.release_where(0, 7, BUDGET_HEADROOM, 1000);
    env.check_status("headroom released");

    // a frame under the bank that disables port 0 forces xoff low
    env.add(0, 2, lossless_dest, 1);
    env.settle("port off");
    env.check_status("port off");
    env.add(0, 1, env.dest(DEST_DROP, 71, 7), 0);
    env.settle("port on");
    env.check_status("port on");

    // between xon and xoff the state holds
    env.release_where(0, 7, BUDGET_NONE, env.model.pp_cells[7] - 7);
    env.check_status("hysteresis");
    env.release_where(0, 7, BUDGET_NONE, 3);
    env.check_status("xon");
    env.release_all();
  endtask

  // a minimum shrunk under its occupancy keeps its carve until the cells leave
  task automatic shrink_minimum();
    lub_partition_t part;
    env.add(1, 4, env.dest(DEST_UNICAST, 66, 0));
    env.settle("shrink fill");
    part = base_partition();
    part.queue_min[66] = CNT_W'(1);
    env.load(part);
    env.steps(4 * int'(NUM_QUEUES + NUM_RGROUPS + NUM_PP + NUM_POOLS + 1));
    if (!vif.part_pending || !vif.queue_min_pending[66]) begin
      env.fail("shrink: carve not held by the cells charged to it");
    end
    env.add(1, 1, env.dest(DEST_UNICAST, 66, 0));
    env.settle("shrink admit");
    env.check_status("shrink");
    env.release_all();
    env.wait_carved("shrink");
    if (vif.queue_min_pending[66]) begin
      env.fail("shrink: minimum still pending");
    end
  endtask

  // both directions race for the last cells of a small pool and of a small reservation
  task automatic shared_contention();
    lub_partition_t part;
    part = base_partition();
    part.pool_size[2] = CNT_W'(19);
    part.queue_pool[66] = 2'd2;
    part.queue_pool[5] = 2'd2;
    part.resv[3] = CNT_W'(9);
    part.resv_pool[3] = 2'd1;
    part.headroom[23] = CNT_W'(20);
    part.headroom[79] = CNT_W'(20);
    env.load(part);
    env.wait_carved("contention partition");
    env.always_ready = 1;
    env.idle_percent = 0;
    repeat (6) env.add(0, 4, env.dest(DEST_UNICAST, 66, 1));
    repeat (6) env.add(8, 4, env.dest(DEST_UNICAST, 5, 3));
    env.settle("shared contention");
    repeat (3) env.add(2, 4, env.dest(DEST_UNICAST, 79, 7, 3));
    repeat (3) env.add(9, 4, env.dest(DEST_UNICAST, 7, 7, 3));
    env.settle("reservation contention");
    env.check_status("contention");
    if (env.model.pool_shared[2] != 11 || env.model.resv_used[3] != 9) begin
      env.fail("contention: the last shared or reserved cells were not split exactly");
    end
    env.always_ready = 0;
    env.idle_percent = 20;
    env.release_all();
  endtask

  // minimum, reservation and shared cells in pools 0 and 1, headroom in none
  task automatic pool_usage();
    lub_partition_t part;
    part = base_partition();
    part.queue_pool[67] = 2'd1;
    part.queue_pool[15] = 2'd1;
    part.resv[3] = CNT_W'(10);
    part.resv_pool[3] = 2'd0;
    env.load(part);
    env.wait_carved("pool usage partition");
    env.add(1, 10, env.dest(DEST_UNICAST, 67, 3));
    env.add(2, 7, env.dest(DEST_UNICAST, 66, 0));
    env.add(4, 9, env.dest(DEST_UNICAST, 79, 7, 1));
    env.add(8, 18, env.dest(DEST_UNICAST, 15, 7, 3));
    env.add(9, 5, env.dest(DEST_UNICAST, 6, 2));
    env.settle("pool usage");
    env.check_status("pool usage");
    for (int k = 0; k < 2; k++) begin
      for (int b = int'(BUDGET_QMIN); b <= int'(BUDGET_SHARED); b++) begin
        if (env.model.pool_part(k, lub_budget_e'(b)) == 0) begin
          env.fail($sformatf("pool usage: nothing of budget %0d in pool %0d", b, k));
        end
      end
    end
    if (env.model.headroom_used == 0) begin
      env.fail("pool usage: no cell in headroom");
    end

    // a charged minimum and reservation keep their cells in the old pool
    part.queue_pool[67] = 2'd0;
    part.resv_pool[3]   = 2'd1;
    env.load(part);
    env.steps(4 * int'(NUM_QUEUES + NUM_RGROUPS + NUM_PP + NUM_POOLS + 1));
    if (!vif.queue_min_pending[67] || !vif.resv_pending[3]) begin
      env.fail("pool usage: a charged carve left its pool");
    end
    env.check_status("pool move held");
    env.release_all();
    env.wait_carved("pool move");
    env.check_status("pool move released");

    // new cells follow the moved carves
    env.add(1, 6, env.dest(DEST_UNICAST, 67, 3));
    env.add(8, 6, env.dest(DEST_UNICAST, 15, 7, 3));
    env.settle("pool moved");
    env.check_status("pool moved");
    if (env.model.qmin_used[67] == 0 || env.model.qmin_held_pool[67] != 0) begin
      env.fail("pool usage: moved minimum not charged in its new pool");
    end
    if (env.model.resv_used[3] == 0 || env.model.resv_held_pool[3] != 1) begin
      env.fail("pool usage: moved reservation not charged in its new pool");
    end
    env.release_all();
    env.check_status("pool usage release");
  endtask

  // copy reservation, copy headroom with its XOFF hysteresis, lossy threshold, refusals,
  // copies returned by a frame dropped after its first cell, and the 1,024 descriptors of a port
  task automatic copy_budgets();
    lub_dest_t lossless_dest;
    lub_dest_t lossy_dest;
    int pulses_before;
    int events_before;
    int drops_before;
    for (int b = 0; b < 2; b++) begin
      env.model.mc_groups[b][4] = 8'b0000_0110;
      env.model.mc_groups[b][5] = 8'b0100_0000;
      env.model.mc_groups[b][6] = 8'b0000_0010;
    end
    env.model.copy_resv[1] = 3;
    env.model.copy_headroom[1] = 2;
    env.model.copy_lossy[1] = 2;
    env.model.copy_resv[2] = 1;
    env.model.copy_headroom[2] = 0;
    env.model.copy_lossy[2] = 5;
    env.model.xoff_level[79] = 1000;
    env.model.xon_level[79] = 3;
    env.configure();
    env.steps(2);

    // lossless copies: reservation, then headroom, then refused; the last frame has no copy
    lossless_dest = env.dest(DEST_MCAST, 4, 7, 1);
    pulses_before = env.lossless_pulses;
    events_before = env.model.copy_refusal_events;
    drops_before  = env.model.lossless_drops;
    repeat (6) env.add(9, 1, lossless_dest);
    env.settle("lossless copies");
    env.check_status("lossless copies");
    if (env.model.copies_used(
            1
        ) != 5 || env.model.copy_headroom_used[1] != 2 || env.model.copies_used(
            2
        ) != 1 || env.model.copy_refused[2] != 5 || env.model.lossless_drops != drops_before + 1 ||
            !env.model.copy_xoff[79]) begin
      env.fail("lossless copies: budgets not reached as planned");
    end
    if (env.lossless_pulses - pulses_before !=
        env.model.copy_refusal_events - events_before + env.model.lossless_drops - drops_before) begin
      env.fail($sformatf(
               "lossless copies: %0d lossless drop pulses", env.lossless_pulses - pulses_before));
    end

    // headroom back with four lossless copies still held, then below the XON threshold
    env.release_copies(1, 1'b1, 2);
    env.check_status("copy headroom returned");
    if (!env.model.copy_xoff[79]) begin
      env.fail("copy headroom returned: copy state cleared above the XON threshold");
    end
    env.release_copies(-1, 1'b0, 1);
    env.check_status("copies below xon");
    if (env.model.copy_xoff[79]) begin
      env.fail("copies below xon: copy state still set");
    end

    // lossy copies to the threshold, and copies returned by a bad frame
    lossy_dest = env.dest(DEST_MCAST, 6, 0);
    repeat (3) env.add(8, 1, lossy_dest);
    env.add(8, 3, env.dest(DEST_MCAST, 4, 0), 0, RX_RUNT);
    env.settle("lossy copies");
    env.check_status("lossy copies");
    if (env.model.copy_lossy_used[1] != 2 || env.model.copy_refused[1] < 2) begin
      env.fail("lossy copies: threshold not reached as planned");
    end

    // lossy copies at their threshold leave the lossless budgets alone
    env.add(9, 1, env.dest(DEST_MCAST, 6, 7, 1));
    env.settle("lossless over lossy");
    env.check_status("lossless over lossy");
    if (env.model.copy_lossy_used[1] != 2 || env.model.frame_copies[9] != 8'b0000_0010) begin
      env.fail("lossless over lossy: the lossless copy was refused");
    end
    env.release_all();
    env.check_status("copies returned");

    // a port never holds more than its descriptors
    env.model.copy_headroom[6] = 0;
    env.model.copy_lossy[6] = int'(COPY_DESCS);
    env.configure();
    env.steps(2);
    env.always_ready = 1;
    env.idle_percent = 0;
    repeat (COPY_DESCS + 6) env.add(8, 1, env.dest(DEST_MCAST, 5, 0));
    env.settle("descriptors full");
    env.check_status("descriptors full");
    if (env.model.copies_used(6) != int'(COPY_DESCS) || env.model.copy_refused[6] != 6) begin
      env.fail($sformatf("descriptors full: %0d copies held", env.model.copies_used(6)));
    end
    env.always_ready = 0;
    env.idle_percent = 20;
    env.release_all();
    env.check_status("copy budgets end");
    env.model.copy_headroom[6] = int'(COPY_HEADROOM_RESET);
    env.model.copy_lossy[6] = int'(COPY_LOSSY_RESET);
    env.configure();
    env.steps(2);
  endtask

  // room for about a thousand lossless cells of port-priorities 71 and 79 in group 1
  function automatic lub_partition_t copy_partition();
    lub_partition_t part;
    part = base_partition();
    part.resv[1] = CNT_W'(1100);
    return part;
  endfunction

  // the copy reservation raised while lossy copies hold the descriptors: the lossless copies
  // that the free descriptors cannot take beside the unused copy headroom go to copy headroom,
  // and XOFF is raised before the first refusal
  task automatic copy_resv_raise();
    lub_dest_t lossless_dest;
    int refused_before;
    int without_xoff_before;
    env.load(copy_partition());
    env.wait_carved("copy reservation partition");
    env.model.copy_resv[6] = 100;
    env.model.copy_headroom[6] = 100;
    env.model.copy_lossy[6] = 824;
    env.model.xoff_level[79] = 1000;
    env.model.xon_level[79] = 3;
    env.configure();
    env.steps(2);
    env.always_ready = 1;
    env.idle_percent = 0;

    // lossy flood to the threshold, and 50 lossless copies in the reservation
    lossless_dest = env.dest(DEST_MCAST, 5, 7, 1);
    refused_before = env.model.copy_refused[6];
    repeat (830) env.add(8, 1, env.dest(DEST_MCAST, 5, 0));
    env.settle("lossy flood");
    repeat (50) env.add(9, 1, lossless_dest);
    env.settle("reservation in use");
    env.check_status("reservation in use");
    if (env.model.copy_lossy_used[6] != 824 || env.model.copy_resv_used[6] != 50 ||
        env.model.copy_refused[6] != refused_before + 6) begin
      env.fail("reservation in use: budgets not reached as planned");
    end

    // lossy threshold lowered, then the reservation raised, with no copy returned
    env.model.copy_lossy[6] = 324;
    env.configure();
    env.steps(2);
    env.model.copy_resv[6] = 600;
    env.configure();
    env.steps(2);
    refused_before = env.model.copy_refused[6];
    without_xoff_before = env.model.refused_without_xoff;
    repeat (160) env.add(9, 1, lossless_dest);
    env.settle("reservation raised");
    env.check_status("reservation raised");
    if (env.model.copy_resv_used[6] != 100 || env.model.copy_headroom_used[6] != 100 ||
        env.model.copies_used(
            6
        ) != int'(COPY_DESCS) || env.model.copy_refused[6] != refused_before + 10 ||
            !env.model.copy_xoff[79]) begin
      env.fail($sformatf(
               "reservation raised: %0d copies in the reservation, %0d in headroom, %0d refused",
               env.model.copy_resv_used[6],
               env.model.copy_headroom_used[6],
               env.model.copy_refused[6] - refused_before
               ));
    end
    if (env.model.refused_without_xoff != without_xoff_before) begin
      env.fail("reservation raised: a lossless copy was refused before XOFF");
    end

    env.always_ready = 0;
    env.idle_percent = 20;
    env.release_all();
    env.check_status("reservation raised end");
    env.model.copy_resv[6] = int'(COPY_RESV_RESET);
    env.model.copy_headroom[6] = int'(COPY_HEADROOM_RESET);
    env.model.copy_lossy[6] = int'(COPY_LOSSY_RESET);
    env.configure();
    env.steps(2);
  endtask

  // reset copy budgets and thresholds: the copy state follows the XOFF threshold of the copies,
  // and copies from both DU ports onto one port reach copy headroom and XOFF before a refusal
  task automatic copy_reset_budgets();
    lub_dest_t pair_dest;
    int refused_before;
    int without_xoff_before;
    for (int b = 0; b < 2; b++) begin
      env.model.mc_groups[b][7] = 8'b0011_0000;
      env.model.mc_groups[b][8] = 8'b0001_0000;
    end
    env.model.xoff_level[71] = int'(XOFF_RESET);
    env.model.xon_level[71]  = int'(XON_RESET);
    env.model.xoff_level[79] = int'(XOFF_RESET);
    env.model.xon_level[79]  = int'(XON_RESET);
    env.configure();
    env.steps(2);
    env.load(copy_partition());
    env.wait_carved("reset budgets partition");
    env.always_ready = 1;
    env.idle_percent = 0;

    // two copies a frame on ports 4 and 5, all in their reservations, up to the threshold
    pair_dest = env.dest(DEST_MCAST, 7, 7, 1);
    repeat (255) env.add(9, 1, pair_dest);
    env.settle("copies below threshold");
    env.check_status("copies below threshold");
    if (env.model.copy_xoff[79]) begin
      env.fail("copies below threshold: copy state set");
    end
    env.add(9, 1, pair_dest);
    env.settle("copies at threshold");
    env.check_status("copies at threshold");
    if (!env.model.copy_xoff[79] || env.model.pp_copy_headroom[79] != 0 ||
        env.model.pp_copies[79] != int'(XOFF_RESET)) begin
      env.fail("copies at threshold: copy state not set by the threshold alone");
    end

    // hysteresis down to the XON threshold
    env.release_copies(4, 1'b0, 128);
    env.release_copies(5, 1'b0, 128);
    env.check_status("copies at xon");
    if (!env.model.copy_xoff[79]) begin
      env.fail("copies at xon: copy state cleared at the XON threshold");
    end
    env.release_copies(4, 1'b0, 1);
    env.check_status("copies below xon");
    if (env.model.copy_xoff[79]) begin
      env.fail("copies below xon: copy state still set");
    end
    env.always_ready = 0;
    env.idle_percent = 20;
    env.release_all();

    // a paused member fed by both DU ports below their cell thresholds
    env.always_ready = 1;
    env.idle_percent = 0;
    refused_before = env.model.copy_refused[4];
    without_xoff_before = env.model.refused_without_xoff;
    repeat (511) begin
      env.add(8, 1, env.dest(DEST_MCAST, 8, 7, 1));
      env.add(9, 1, env.dest(DEST_MCAST, 8, 7, 1));
    end
    env.settle("both DU ports");
    env.check_status("both DU ports");
    if (env.model.copy_resv_used[4] != int'(COPY_RESV_RESET) ||
        env.model.copy_headroom_used[4] != int'(COPY_HEADROOM_RESET) ||
        env.model.copy_refused[4] != refused_before + 254 ||
        env.model.pp_cells[71] >= int'(XOFF_RESET) || env.model.pp_cells[79] >= int'(XOFF_RESET)) begin
      env.fail($sformatf(
               "both DU ports: %0d copies in the reservation, %0d in headroom, %0d refused",
               env.model.copy_resv_used[4],
               env.model.copy_headroom_used[4],
               env.model.copy_refused[4] - refused_before
               ));
    end
    if (env.model.refused_without_xoff != without_xoff_before) begin
      env.fail("both DU ports: a lossless copy was refused before XOFF");
    end
    env.always_ready = 0;
    env.idle_percent = 20;
    env.release_all();
    env.check_status("reset budgets end");
    env.load(base_partition());
    env.wait_carved("base partition again");
  endtask

  // model of the lossless-drop pulse queue
  localparam int DROP_PENDING_MAX = 65_535;
  localparam int DROP_FLOOD_CYCLES = 70_000;

  int drop_pending;
  int drop_clipped;
  bit drop_mismatch;

  task automatic drop_step();
    bit pulse;
    int next;
    env.step();
    pulse = drop_pending != 0;
    if (vif.lossless_drop !== pulse) begin
      env.fail($sformatf(
               "lossless drop output %0b with %0d drops pending", vif.lossless_drop, drop_pending));
      drop_mismatch = 1;
    end
    next = drop_pending + env.cycle_lossless_drops - int'(pulse);
    if (next > DROP_PENDING_MAX) begin
      drop_clipped += next - DROP_PENDING_MAX;
      next = DROP_PENDING_MAX;
    end
    drop_pending = next;
  endtask

  // one-cell lossless frames without budget into both directions in every cycle, past the
  // limit of the pending drops, then the pulses drained
  task automatic drop_pulses();
    lub_dest_t ul_dest;
    lub_dest_t dl_dest;
    int waited;
    int expected_pulses;
    int pulses;
    drop_pending = 0;
    drop_clipped = 0;
    drop_mismatch = 0;
    env.always_ready = 1;
    env.idle_percent = 0;

    // the reset partition carves no minimum, reservation or headroom
    waited = 0;
    while (vif.part_pending && waited < 5000) begin
      drop_step();
      waited++;
    end
    if (vif.part_pending) begin
      env.fail("drop pulses: partition still pending");
      return;
    end

    // flood
    ul_dest = env.dest(DEST_UNICAST, 71, 7);
    dl_dest = env.dest(DEST_UNICAST, 7, 7);
    repeat (DROP_FLOOD_CYCLES) begin
      env.add(0, 1, ul_dest);
      env.add(8, 1, dl_dest);
      drop_step();
      if (drop_mismatch) return;
      if (vif.in_valid !== '1 || vif.in_ready !== '1) begin
        env.fail("drop flood: a cell was not taken in its cycle");
        return;
      end
    end
    waited = 0;
    while (env.busy() && waited < 100) begin
      drop_step();
      if (drop_mismatch) return;
      waited++;
    end
    if (env.busy()) begin
      env.fail("drop flood: cells still in the pipelines");
      return;
    end
    if (env.model.lossless_drops != 2 * DROP_FLOOD_CYCLES) begin
      env.fail($sformatf("drop flood: %0d lossless drops in the model", env.model.lossless_drops));
    end
    if (drop_clipped == 0) begin
      env.fail("drop flood: the pending drops never reached their limit");
    end

    // drain
    expected_pulses = drop_pending;
    pulses = 0;
    repeat (expected_pulses + 16) begin
      drop_step();
      if (drop_mismatch) return;
      pulses += int'(vif.lossless_drop);
    end
    $display("lossless drop pulses after the flood: %0d, expected %0d, %0d drops over the limit",
             pulses, expected_pulses, drop_clipped);
    if (pulses != expected_pulses) begin
      env.fail($sformatf("drop drain: %0d pulses, expected %0d", pulses, expected_pulses));
    end
    env.always_ready = 0;
    env.idle_percent = 20;
  endtask

  initial begin
    env = new(vif);
    set_config(env.model);
    env.configure();
    vif.rst_n = 1'b0;
    vif.in_valid = '0;
    vif.in_cell = '0;
    vif.in_res = '0;
    vif.alloc_valid = '0;
    vif.alloc_ptr = '0;
    vif.wr_ready = '0;
    vif.rel_valid = '0;
    vif.rel_charge = '0;
    vif.copy_rel_valid = '0;
    vif.copy_rel = '0;
    vif.part_target = partition_reset();
    vif.part_load = 1'b0;
    repeat (4) @(negedge clk);
    vif.rst_n = 1'b1;

    if ($test$plusargs("DROP_PULSES")) begin
      drop_pulses();
    end else begin
      env.load(base_partition());
      env.wait_carved("base partition");
      mixed_traffic();
      lossy_pressure();
      xoff_hysteresis();
      shrink_minimum();
      shared_contention();
      pool_usage();
      copy_budgets();
      copy_resv_raise();
      copy_reset_budgets();
    end

    env.settle("end");
    env.check_status("end");
    if (env.model.charged != 0 || vif.charged_cells != '0) begin
      env.fail("cells left charged at the end");
    end
    if (!$test$plusargs("DROP_PULSES")) begin
      env.report();
    end
    if (env.errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", env.errors);
    end
    $finish;
  end

  initial begin
    #2_000_000;
    $error("timeout");
    $finish;
  end

endmodule
