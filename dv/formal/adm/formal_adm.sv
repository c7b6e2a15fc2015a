module formal_adm
  import lub_pkg::*;
#(
    // cells held at once, half for each direction
    parameter int unsigned SLOTS = 8,
    // quiet cycles after which every counter has taken every charge and release
    parameter int unsigned QUIET = 4,
    parameter int unsigned LIMIT_W = 2,
    localparam int unsigned NUM_REL = 2 * NUM_DIRS,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned HALF = SLOTS / 2
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    // one cell per direction, from any port of the direction
    input logic [   NUM_DIRS-1:0]               in_valid_i,
    input logic [   NUM_DIRS-1:0][  PORT_W-1:0] in_port_i,
    input logic [   NUM_DIRS-1:0]               in_last_i,
    input logic [   NUM_DIRS-1:0]               in_bad_i,
    input logic [   NUM_DIRS-1:0][  PRIO_W-1:0] in_cls_i,
    input logic [   NUM_DIRS-1:0][ QUEUE_W-1:0] in_queue_i,
    input logic [   NUM_DIRS-1:0][RGROUP_W-1:0] in_group_i,
    input logic [   NUM_DIRS-1:0]               alloc_valid_i,
    input logic [   NUM_DIRS-1:0]               wr_ready_i,
    // releases of held cells
    input logic [    NUM_REL-1:0]               rel_valid_i,
    input logic [    NUM_REL-1:0][  SLOT_W-1:0] rel_slot_i,
    // configuration
    input logic [  NUM_PRIOS-1:0]               lossless_i,
    input logic [ NUM_QUEUES-1:0][ ALPHA_W-1:0] alpha_i,
    // partition, small budgets so that every limit is reached
    input logic [ NUM_QUEUES-1:0][ LIMIT_W-1:0] queue_min_i,
    input logic [ NUM_QUEUES-1:0][  POOL_W-1:0] queue_pool_i,
    input logic [NUM_RGROUPS-1:0][ LIMIT_W-1:0] resv_i,
    input logic [NUM_RGROUPS-1:0][  POOL_W-1:0] resv_pool_i,
    input logic [     NUM_PP-1:0][ LIMIT_W-1:0] headroom_i,
    input logic [  NUM_POOLS-1:0][ LIMIT_W+1:0] pool_size_i,
    // port-priority and queue whose counters the proofs compare, any of them
    input logic [       PP_W-1:0]               watch_pp_i,
    input logic [    QUEUE_W-1:0]               watch_queue_i
);

  // stimulus
  lub_cell_t      [   NUM_DIRS-1:0]                in_cell;
  lub_cls_res_t   [   NUM_DIRS-1:0]                in_res;
  lub_ptr_t       [   NUM_DIRS-1:0]                alloc_ptr;
  lub_charge_t    [    NUM_REL-1:0]                rel_charge;
  lub_queue_cfg_t [ NUM_QUEUES-1:0]                queue_cfg;
  lub_pp_cfg_t    [     NUM_PP-1:0]                pp_cfg;
  lub_partition_t                                  part;

  // responses
  logic           [   NUM_DIRS-1:0]                in_ready;
  logic           [   NUM_DIRS-1:0]                alloc_take;
  logic           [   NUM_DIRS-1:0]                wr_valid;
  lub_ptr_t       [   NUM_DIRS-1:0]                wr_ptr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [   NUM_DIRS-1:0][   CELL_W-1:0] wr_data;
  logic                                            part_pending;
  logic           [ NUM_QUEUES-1:0]                queue_min_pending;
  logic           [NUM_RGROUPS-1:0]                resv_pending;
  logic           [  NUM_PORTS-1:0][NUM_PRIOS-1:0] xoff;
  lub_cnt_t       [  NUM_POOLS-1:0]                pool_used;
  logic                                            lossless_drop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [   NUM_DIRS-1:0]                ev_valid;
  lub_cell_ev_t   [   NUM_DIRS-1:0]                ev;
  lub_cnt_t       [ NUM_QUEUES-1:0]                queue_cells;
  lub_cnt_t                                        headroom_used;
  lub_cnt_t       [     NUM_PP-1:0]                pp_cells;
  lub_cnt_t       [     NUM_PP-1:0]                pp_headroom;
  lub_cnt_t                                        charged_cells;

  // open frame per ingress port, and the cell a port waits to hand over
  logic           [  NUM_PORTS-1:0]                open_q;
  logic           [   NUM_DIRS-1:0]                stall_q;
  lub_cell_hdr_t  [   NUM_DIRS-1:0]                stall_hdr_q;
  lub_cls_res_t   [   NUM_DIRS-1:0]                stall_res_q;
  logic           [  NUM_PRIOS-1:0]                lossless_q;
  logic           [       PP_W-1:0]                watch_pp_q;
  logic           [    QUEUE_W-1:0]                watch_queue_q;
  lub_partition_t                                  part_q;
  logic                                            started_q;

  // shadow of every held cell and its charge
  logic           [      SLOTS-1:0]                held_q;
  logic           [      SLOTS-1:0]                held_d;
  lub_charge_t    [      SLOTS-1:0]                charge_q;
  lub_charge_t    [      SLOTS-1:0]                charge_d;

  always_comb begin
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      logic [PORT_W-1:0] port;
      port = (d == int'(DIR_UL)) ? PORT_W'(in_port_i[d] % NUM_RU)
                                 : PORT_W'(NUM_RU + (in_port_i[d] % NUM_DU));
      in_cell[d] = '0;
      in_cell[d].hdr.port = port;
      in_cell[d].hdr.first = !open_q[port];
      in_cell[d].hdr.last = in_last_i[d];
      in_cell[d].hdr.bytes = 8'd128;
      in_cell[d].hdr.status = (in_last_i[d] && in_bad_i[d]) ? RX_BAD_USER : RX_OK;
      in_res[d] = '0;
      in_res[d].dest.kind = DEST_UNICAST;
      in_res[d].dest.dest = in_queue_i[d];
      in_res[d].dest.cls = in_cls_i[d];
      in_res[d].dest.rgroup = in_group_i[d];
    end
    for (int q = 0; q < int'(NUM_QUEUES); q++) begin
      queue_cfg[q]       = queue_cfg_reset();
      queue_cfg[q].alpha = alpha_i[q];
    end
    pp_cfg = {NUM_PP{pp_cfg_reset()}};
    part   = '0;
    for (int q = 0; q < int'(NUM_QUEUES); q++) begin
      part.queue_min[q]  = lub_cnt_t'(queue_min_i[q]);
      part.queue_pool[q] = queue_pool_i[q];
    end
    for (int g = 0; g < int'(NUM_RGROUPS); g++) begin
      part.resv[g]      = lub_cnt_t'(resv_i[g]);
      part.resv_pool[g] = resv_pool_i[g];
    end
    for (int p = 0; p < int'(NUM_PP); p++) begin
      part.headroom[p] = lub_cnt_t'(headroom_i[p]);
    end
    for (int k = 0; k < int'(NUM_POOLS); k++) begin
      part.pool_size[k] = lub_cnt_t'(pool_size_i[k]);
    end
  end

  // lowest free slot of each direction's half
  logic [NUM_DIRS-1:0] slot_free;

  always_comb begin
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      slot_free[d] = 1'b0;
      alloc_ptr[d] = '0;
      for (int s = int'(HALF) - 1; s >= 0; s--) begin
        if (!held_q[d*HALF+s]) begin
          slot_free[d] = 1'b1;
          alloc_ptr[d] = lub_ptr_t'(d * HALF + s);
        end
      end
    end
    for (int r = 0; r < int'(NUM_REL); r++) begin
      rel_charge[r] = charge_q[rel_slot_i[r]];
    end
  end

  lub_adm #(
      .MCAST_EN(1'b1)
  ) u_adm (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .in_valid_i         (in_valid_i),
      .in_cell_i          (in_cell),
      .in_res_i           (in_res),
      .in_ready_o         (in_ready),
      .alloc_valid_i      (alloc_valid_i),
      .alloc_ptr_i        (alloc_ptr),
      .alloc_take_o       (alloc_take),
      .wr_valid_o         (wr_valid),
      .wr_ptr_o           (wr_ptr),
      .wr_data_o          (wr_data),
      .wr_ready_i         (wr_ready_i),
      .ev_valid_o         (ev_valid),
      .ev_o               (ev),
      .rel_valid_i        (rel_valid_i),
      .rel_charge_i       (rel_charge),
      .lossless_i         (lossless_i),
      .queue_cfg_i        (queue_cfg),
      .pp_cfg_i           (pp_cfg),
      .epoch_bank_i       (1'b0),
      .port_enable_i      ('1),
      .queue_enable_i     ('1),
      .mc_groups_i        ('0),
      .copy_cfg_i         ({NUM_RU{copy_cfg_reset()}}),
      .copy_rel_valid_i   ('0),
      .copy_rel_i         ('0),
      .part_target_i      (part),
      .part_load_i        (1'b0),
      .part_pending_o     (part_pending),
      .queue_min_pending_o(queue_min_pending),
      .resv_pending_o     (resv_pending),
      .xoff_o             (xoff),
      .queue_cells_o      (queue_cells),
      .pool_used_o        (pool_used),
      .headroom_used_o    (headroom_used),
      .pp_cells_o         (pp_cells),
      .pp_headroom_o      (pp_headroom),
      .charged_cells_o    (charged_cells),
      /* verilator lint_off PINCONNECTEMPTY */
      .mc_cells_o         (),
      .copy_status_o      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .lossless_drop_o    (lossless_drop)
  );

  // shadow update: releases, then written cells
  always_comb begin
    held_d   = held_q;
    charge_d = charge_q;
    for (int r = 0; r < int'(NUM_REL); r++) begin
      if (rel_valid_i[r]) begin
        held_d[rel_slot_i[r]] = 1'b0;
      end
    end
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      if (ev_valid[d] && !ev[d].abort) begin
        held_d[wr_ptr[d][SLOT_W-1:0]]   = 1'b1;
        charge_d[wr_ptr[d][SLOT_W-1:0]] = ev[d].charge;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q    <= '0;
      open_q    <= '0;
      stall_q   <= '0;
      started_q <= 1'b0;
    end else begin
      held_q    <= held_d;
      stall_q   <= in_valid_i & ~in_ready;
      started_q <= 1'b1;
      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        if (in_valid_i[d] && in_ready[d]) begin
          open_q[in_cell[d].hdr.port] <= !in_last_i[d];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    charge_q      <= charge_d;
    stall_hdr_q   <= {in_cell[1].hdr, in_cell[0].hdr};
    stall_res_q   <= in_res;
    lossless_q    <= lossless_i;
    watch_pp_q    <= watch_pp_i;
    watch_queue_q <= watch_queue_i;
    part_q        <= part;
  end

  // shadow counts
  lub_cnt_t [NUM_PP-1:0] shadow_pp;
  lub_cnt_t [NUM_PP-1:0] shadow_headroom;
  lub_cnt_t [NUM_QUEUES-1:0] shadow_queue;
  lub_cnt_t shadow_headroom_total;
  lub_cnt_t shadow_held;

  always_comb begin
    shadow_pp = '0;
    shadow_headroom = '0;
    shadow_queue = '0;
    shadow_headroom_total = '0;
    shadow_held = '0;
    for (int s = 0; s < int'(SLOTS); s++) begin
      logic [PP_W-1:0] pp;
      pp = PP_W'({charge_q[s].acct.in_port, charge_q[s].acct.cls});
      if (held_q[s]) begin
        shadow_held += 1'b1;
        shadow_queue[charge_q[s].acct.queue] += 1'b1;
        if (charge_q[s].acct.lossless) begin
          shadow_pp[pp] += 1'b1;
        end
        if (charge_q[s].budget == BUDGET_HEADROOM) begin
          shadow_headroom[pp] += 1'b1;
          shadow_headroom_total += 1'b1;
        end
      end
    end
  end

  // the same counts for the watched port-priority and queue
  lub_cnt_t watch_pp_cells;
  lub_cnt_t watch_pp_headroom;
  lub_cnt_t watch_queue_cells;
  logic watch_in_range;

  always_comb begin
    watch_pp_cells = '0;
    watch_pp_headroom = '0;
    watch_queue_cells = '0;
    for (int s = 0; s < int'(SLOTS); s++) begin
      if (held_q[s] && (PP_W'({charge_q[s].acct.in_port, charge_q[s].acct.cls}) == watch_pp_i)) begin
        watch_pp_cells += lub_cnt_t'(charge_q[s].acct.lossless);
        watch_pp_headroom += lub_cnt_t'(charge_q[s].budget == BUDGET_HEADROOM);
      end
      if (held_q[s] && (charge_q[s].acct.queue == watch_queue_i)) begin
        watch_queue_cells += 1'b1;
      end
    end
    watch_in_range = (32'(watch_pp_i) < NUM_PP) && (32'(watch_queue_i) < NUM_QUEUES);
  end

  // the partition's limits
  int unsigned share_limit;

  always_comb begin
    share_limit = 0;
    for (int q = 0; q < int'(NUM_QUEUES); q++) begin
      share_limit += 32'(queue_min_i[q]);
    end
    for (int g = 0; g < int'(NUM_RGROUPS); g++) begin
      share_limit += 32'(resv_i[g]);
    end
  end

  // cycles in a row without cells, releases or a blocked write
  logic [2:0] quiet_q;
  logic quiet_now;

  assign quiet_now = (in_valid_i == '0) && (rel_valid_i == '0) && (&alloc_valid_i) && (&wr_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (!quiet_now) begin
      quiet_q <= '0;
    end else if (quiet_q != '1) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // environment, as the unit contract states it
  logic env_held;
  logic env_alloc;
  logic env_release;
  logic env_config;

  always_comb begin
    env_held  = 1'b1;
    env_alloc = 1'b1;
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      if (stall_q[d]) begin
        env_held &= in_valid_i[d] && (in_cell[d].hdr == stall_hdr_q[d])
            && (in_res[d] == stall_res_q[d]);
      end
      env_held &= !in_valid_i[d] || (d == int'(DIR_UL) ?
          (32'(in_queue_i[d]) - NUM_DL_QUEUES < NUM_UL_QUEUES) : (32'(in_queue_i[d]) < NUM_DL_QUEUES));
      env_alloc &= !alloc_valid_i[d] || slot_free[d];
    end
    env_release = 1'b1;
    for (int r = 0; r < int'(NUM_REL); r++) begin
      env_release &= !rel_valid_i[r] || held_q[rel_slot_i[r]];
      for (int o = 0; o < r; o++) begin
        env_release &= !(rel_valid_i[r] && rel_valid_i[o] && (rel_slot_i[r] == rel_slot_i[o]));
      end
    end
    env_config = !started_q || ((lossless_i == lossless_q) && (part == part_q)
        && (watch_pp_i == watch_pp_q) && (watch_queue_i == watch_queue_q));
  end

  // properties, on the watched port-priority and queue, which can be any of them
  logic prop_lossless_budget;
  logic prop_headroom_limit;
  logic prop_share;
  logic prop_charged;
  logic prop_returned;

  always_comb begin
    prop_lossless_budget = 1'b1;
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      if (ev_valid[d] && !ev[d].abort && ev[d].charge.acct.lossless) begin
        prop_lossless_budget &= ev[d].charge.budget inside {BUDGET_QMIN, BUDGET_RESV, BUDGET_HEADROOM};
      end
    end
    prop_headroom_limit = pp_headroom[watch_pp_i] <= lub_cnt_t'(headroom_i[watch_pp_i]);
    prop_share = 32'(pp_cells[watch_pp_i]) <= share_limit + 32'(headroom_i[watch_pp_i]);
    prop_charged = (charged_cells == shadow_held);
    prop_returned = (headroom_used == shadow_headroom_total)
        && (pp_cells[watch_pp_i] == watch_pp_cells)
        && (pp_headroom[watch_pp_i] == watch_pp_headroom)
        && (queue_cells[watch_queue_i] == watch_queue_cells);
  end

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started);
    if (rst_ni) begin
      assume (env_held);
      assume (env_alloc);
      assume (env_release);
      assume (env_config);
      assume (watch_in_range);
`ifdef CHECK_BUDGETS
      assert (prop_lossless_budget);
      assert (prop_headroom_limit);
      assert (prop_share);
      assert (prop_charged);
`endif
`ifdef CHECK_RETURN
      if (32'(quiet_q) >= QUIET) begin
        assert (prop_returned);
      end
`endif
`ifdef CHECK_COVER
      cover ((32'(quiet_q) >= QUIET) && (headroom_used > 1));
      cover ((32'(quiet_q) >= QUIET) && (watch_pp_cells > 1) && (shadow_held > 2));
      cover (rel_valid_i != '0 && rel_charge[0].budget == BUDGET_HEADROOM);
`endif
    end
  end
`else
  EnvHeldUntilReady :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_held);
  EnvAllocFreeSlot :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_alloc);
  EnvReleaseHeld :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_release);
  EnvLosslessStable :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_config);

  for (genvar d = 0; d < NUM_DIRS; d++) begin : g_dir
    LosslessNotShared :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ev_valid[d] && !ev[d].abort && ev[d].charge.acct.lossless
        |-> ev[d].charge.budget inside {BUDGET_QMIN, BUDGET_RESV, BUDGET_HEADROOM});
  end

  for (genvar p = 0; p < NUM_PP; p++) begin : g_pp
    HeadroomWithinLimit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pp_headroom[p] <= lub_cnt_t'(headroom_i[p]));
    LosslessWithinShare :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(pp_cells[p]) <= share_limit + 32'(headroom_i[p]));
    LosslessReturned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(quiet_q) >= QUIET |-> pp_cells[p] == shadow_pp[p]);
    HeadroomReturned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(quiet_q) >= QUIET |-> pp_headroom[p] == shadow_headroom[p]);
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    QueueReturned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(quiet_q) >= QUIET |-> queue_cells[q] == shadow_queue[q]);
  end

  ChargedIsHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) charged_cells == shadow_held);
  HeadroomTotalReturned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(quiet_q) >= QUIET |-> headroom_used == shadow_headroom_total);
`endif

endmodule
