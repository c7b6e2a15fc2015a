`include "lub_assert.svh"

module lub_adm
  import lub_pkg::*;
#(
    parameter bit MCAST_EN = 1'b1,
    parameter int unsigned RU_PORTS = NUM_RU,
    parameter int unsigned DU_PORTS = NUM_DU,
    parameter int unsigned PRIOS = NUM_PRIOS,
    parameter int unsigned GROUPS = NUM_RGROUPS,
    parameter int unsigned CELLS = NUM_CELLS,
    localparam int unsigned PORTS = RU_PORTS + DU_PORTS,
    localparam int unsigned QUEUES = PORTS * PRIOS,
    localparam int unsigned PORT_PRIOS = PORTS * PRIOS,
    localparam int unsigned COUNT_W = $clog2(CELLS) + 1,
    localparam int unsigned NUM_REL = 2 * NUM_DIRS
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // classified cells, one stream per direction
    input  logic           [  NUM_DIRS-1:0]              in_valid_i,
    input  lub_cell_t      [  NUM_DIRS-1:0]              in_cell_i,
    input  lub_cls_res_t   [  NUM_DIRS-1:0]              in_res_i,
    output logic           [  NUM_DIRS-1:0]              in_ready_o,
    // allocation
    input  logic           [  NUM_DIRS-1:0]              alloc_valid_i,
    input  lub_ptr_t       [  NUM_DIRS-1:0]              alloc_ptr_i,
    output logic           [  NUM_DIRS-1:0]              alloc_take_o,
    // buffer write
    output logic           [  NUM_DIRS-1:0]              wr_valid_o,
    output lub_ptr_t       [  NUM_DIRS-1:0]              wr_ptr_o,
    output logic           [  NUM_DIRS-1:0][ CELL_W-1:0] wr_data_o,
    input  logic           [  NUM_DIRS-1:0]              wr_ready_i,
    // cell events to the queue managers
    output logic           [  NUM_DIRS-1:0]              ev_valid_o,
    output lub_cell_ev_t   [  NUM_DIRS-1:0]              ev_o,
    // charge release, read engine and walker of each direction
    input  logic           [   NUM_REL-1:0]              rel_valid_i,
    input  lub_charge_t    [   NUM_REL-1:0]              rel_charge_i,
    // configuration
    input  logic           [     PRIOS-1:0]              lossless_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // admission reads only the alpha of each queue
    input  lub_queue_cfg_t [    QUEUES-1:0]              queue_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lub_pp_cfg_t    [PORT_PRIOS-1:0]              pp_cfg_i,
    input  logic                                         epoch_bank_i,
    input  logic           [           1:0][  PORTS-1:0] port_enable_i,
    input  logic           [    QUEUES-1:0]              queue_enable_i,
    input  lub_mc_groups_t [           1:0]              mc_groups_i,
    // copy budgets, and copy descriptors freed by the downlink queue manager
    input  lub_copy_cfg_t  [    NUM_RU-1:0]              copy_cfg_i,
    input  logic           [    NUM_RU-1:0]              copy_rel_valid_i,
    input  lub_copy_t      [    NUM_RU-1:0]              copy_rel_i,
    // partition
    input  lub_partition_t                               part_target_i,
    input  logic                                         part_load_i,
    output logic                                         part_pending_o,
    output logic           [    QUEUES-1:0]              queue_min_pending_o,
    output logic           [    GROUPS-1:0]              resv_pending_o,
    // flow control and status
    output logic           [     PORTS-1:0][  PRIOS-1:0] xoff_o,
    output logic           [    QUEUES-1:0][COUNT_W-1:0] queue_cells_o,
    output logic           [ NUM_POOLS-1:0][COUNT_W-1:0] pool_used_o,
    output logic           [   COUNT_W-1:0]              headroom_used_o,
    output logic           [PORT_PRIOS-1:0][COUNT_W-1:0] pp_cells_o,
    output logic           [PORT_PRIOS-1:0][COUNT_W-1:0] pp_headroom_o,
    output logic           [   COUNT_W-1:0]              charged_cells_o,
    output logic           [   COUNT_W-1:0]              mc_cells_o,
    output lub_copies_t                                  copy_status_o,
    output logic                                         lossless_drop_o
);

  localparam int unsigned FREE_W = COUNT_W + 2;
  localparam int unsigned UL_PP_BASE = 0;
  localparam int unsigned DL_PP_BASE = RU_PORTS * PRIOS;
  localparam int unsigned UL_PP = RU_PORTS * PRIOS;
  localparam int unsigned DL_PP = DU_PORTS * PRIOS;
  localparam int unsigned UL_QUEUE_BASE = RU_PORTS * PRIOS;
  localparam int unsigned DL_QUEUE_BASE = 0;
  localparam int unsigned UL_QUEUES = DU_PORTS * PRIOS;
  localparam int unsigned DL_QUEUES = RU_PORTS * PRIOS;
  localparam int unsigned PORT_BITS = $clog2(PORTS);
  localparam int unsigned PRIO_BITS = $clog2(PRIOS);
  localparam int unsigned QUEUE_BITS = $clog2(QUEUES);
  localparam int unsigned GROUP_BITS = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned PP_BITS = PORT_BITS + PRIO_BITS;

  // the copy budgets and the multicast groups keep the package's ports and classes
  if (MCAST_EN && ((RU_PORTS != NUM_RU) || (DU_PORTS != NUM_DU) || (PRIOS != NUM_PRIOS)))
  begin : g_bad_mcast
    $error("multicast needs the package's ports and classes");
  end
  if ((PRIOS < 2) || (PRIOS > NUM_PRIOS) || ((1 << PRIO_BITS) != PRIOS)) begin : g_bad_prios
    $error("PRIOS must be a power of two from 2 to NUM_PRIOS");
  end
  if ((PORTS > NUM_PORTS) || (GROUPS > NUM_RGROUPS) || (CELLS > NUM_CELLS)) begin : g_bad_sizes
    $error("ports, groups and cells must not exceed the package's");
  end

  typedef logic [COUNT_W-1:0] count_t;

  // releases, registered before they reach the counters
  logic [NUM_REL-1:0] rel_valid_q;
  lub_charge_t [NUM_REL-1:0] rel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_q <= '0;
      rel_q <= '0;
    end else begin
      rel_valid_q <= rel_valid_i;
      rel_q <= rel_charge_i;
    end
  end

  // budgets
  count_t [QUEUES-1:0] qmin_used;
  count_t [GROUPS-1:0] resv_used;
  count_t [NUM_POOLS-1:0] pool_shared;
  count_t [PORT_PRIOS-1:0] pp_cells;
  count_t [PORT_PRIOS-1:0] pp_headroom;
  count_t [QUEUES-1:0] qmin_base;
  count_t [QUEUES-1:0] shared_base;
  count_t [GROUPS-1:0] resv_base;
  count_t [PORT_PRIOS-1:0] hr_base;
  count_t [QUEUES-1:0] qmin_target;
  count_t [QUEUES-1:0] qmin_carve;
  logic [QUEUES-1:0] qmin_ready;
  logic [QUEUES-1:0][POOL_W-1:0] queue_pool;
  logic [QUEUES-1:0][POOL_W-1:0] qmin_pool;
  count_t [GROUPS-1:0] resv_target;
  count_t [GROUPS-1:0] resv_carve;
  logic [GROUPS-1:0] resv_ready;
  logic [GROUPS-1:0][POOL_W-1:0] resv_pool;
  count_t [PORT_PRIOS-1:0] hr_target;
  count_t [PORT_PRIOS-1:0] hr_carve;
  logic [NUM_POOLS-1:0][FREE_W-1:0] pool_free;
  count_t [NUM_POOLS-1:0] carve_sum;
  logic [QUEUES-1:0][ALPHA_W-1:0] alpha;

  always_comb begin
    for (int q = 0; q < int'(QUEUES); q++) begin
      alpha[q] = queue_cfg_i[q].alpha;
    end
  end

  // admission pipelines, uplink decided first within a cycle; the budgets are compared on the
  // counts without the charges of the cycle before, which the pipelines add themselves
  logic [NUM_DIRS-1:0] chg_valid;
  lub_charge_t [NUM_DIRS-1:0] chg;
  logic [NUM_DIRS-1:0] dir_lossless_drop;
  logic [NUM_DIRS-1:0] chg_valid_q;
  lub_charge_t [NUM_DIRS-1:0] chg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chg_valid_q <= '0;
      chg_q       <= '0;
    end else begin
      chg_valid_q <= chg_valid;
      chg_q       <= chg;
    end
  end

  // copy budgets of the downlink
  lub_copy_room_t copy_room;
  lub_copy_ev_t   copy_ev;

  lub_adm_pipe #(
      .DIR     (DIR_UL),
      .MCAST_EN(MCAST_EN),
      .RU_PORTS(RU_PORTS),
      .DU_PORTS(DU_PORTS),
      .PRIOS   (PRIOS),
      .GROUPS  (GROUPS),
      .CELLS   (CELLS)
  ) u_pipe_ul (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (in_valid_i[DIR_UL]),
      .in_cell_i      (in_cell_i[DIR_UL]),
      .in_res_i       (in_res_i[DIR_UL]),
      .in_ready_o     (in_ready_o[DIR_UL]),
      .alloc_valid_i  (alloc_valid_i[DIR_UL]),
      .alloc_ptr_i    (alloc_ptr_i[DIR_UL]),
      .alloc_take_o   (alloc_take_o[DIR_UL]),
      .wr_valid_o     (wr_valid_o[DIR_UL]),
      .wr_ptr_o       (wr_ptr_o[DIR_UL]),
      .wr_data_o      (wr_data_o[DIR_UL]),
      .wr_ready_i     (wr_ready_i[DIR_UL]),
      .ev_valid_o     (ev_valid_o[DIR_UL]),
      .ev_o           (ev_o[DIR_UL]),
      .lossless_i     (lossless_i),
      .alpha_i        (alpha[UL_QUEUE_BASE+:UL_QUEUES]),
      .port_enable_i  (port_enable_i),
      .queue_enable_i (queue_enable_i[UL_QUEUE_BASE+:UL_QUEUES]),
      .mc_groups_i    (mc_groups_i),
      .queue_pool_i   (queue_pool[UL_QUEUE_BASE+:UL_QUEUES]),
      .qmin_used_i    (qmin_base[UL_QUEUE_BASE+:UL_QUEUES]),
      .qmin_target_i  (qmin_target[UL_QUEUE_BASE+:UL_QUEUES]),
      .qmin_carve_i   (qmin_carve[UL_QUEUE_BASE+:UL_QUEUES]),
      .qmin_ready_i   (qmin_ready[UL_QUEUE_BASE+:UL_QUEUES]),
      .shared_used_i  (shared_base[UL_QUEUE_BASE+:UL_QUEUES]),
      .resv_used_i    (resv_base),
      .resv_target_i  (resv_target),
      .resv_carve_i   (resv_carve),
      .resv_ready_i   (resv_ready),
      .pool_free_i    (pool_free),
      .hr_used_i      (hr_base[UL_PP_BASE+:UL_PP]),
      .hr_target_i    (hr_target[UL_PP_BASE+:UL_PP]),
      .hr_carve_i     (hr_carve[UL_PP_BASE+:UL_PP]),
      .copy_room_i    ('0),
      .flight_valid_i (chg_valid_q),
      .flight_i       (chg_q),
      .prior_valid_i  (1'b0),
      .prior_charge_i ('0),
      .chg_valid_o    (chg_valid[DIR_UL]),
      .chg_o          (chg[DIR_UL]),
      /* verilator lint_off PINCONNECTEMPTY */
      // the uplink has no copies
      .copy_o         (),
      /* verilator lint_on PINCONNECTEMPTY */
      .lossless_drop_o(dir_lossless_drop[DIR_UL])
  );

  lub_adm_pipe #(
      .DIR     (DIR_DL),
      .MCAST_EN(MCAST_EN),
      .RU_PORTS(RU_PORTS),
      .DU_PORTS(DU_PORTS),
      .PRIOS   (PRIOS),
      .GROUPS  (GROUPS),
      .CELLS   (CELLS)
  ) u_pipe_dl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (in_valid_i[DIR_DL]),
      .in_cell_i      (in_cell_i[DIR_DL]),
      .in_res_i       (in_res_i[DIR_DL]),
      .in_ready_o     (in_ready_o[DIR_DL]),
      .alloc_valid_i  (alloc_valid_i[DIR_DL]),
      .alloc_ptr_i    (alloc_ptr_i[DIR_DL]),
      .alloc_take_o   (alloc_take_o[DIR_DL]),
      .wr_valid_o     (wr_valid_o[DIR_DL]),
      .wr_ptr_o       (wr_ptr_o[DIR_DL]),
      .wr_data_o      (wr_data_o[DIR_DL]),
      .wr_ready_i     (wr_ready_i[DIR_DL]),
      .ev_valid_o     (ev_valid_o[DIR_DL]),
      .ev_o           (ev_o[DIR_DL]),
      .lossless_i     (lossless_i),
      .alpha_i        (alpha[DL_QUEUE_BASE+:DL_QUEUES]),
      .port_enable_i  (port_enable_i),
      .queue_enable_i (queue_enable_i[DL_QUEUE_BASE+:DL_QUEUES]),
      .mc_groups_i    (mc_groups_i),
      .queue_pool_i   (queue_pool[DL_QUEUE_BASE+:DL_QUEUES]),
      .qmin_used_i    (qmin_base[DL_QUEUE_BASE+:DL_QUEUES]),
      .qmin_target_i  (qmin_target[DL_QUEUE_BASE+:DL_QUEUES]),
      .qmin_carve_i   (qmin_carve[DL_QUEUE_BASE+:DL_QUEUES]),
      .qmin_ready_i   (qmin_ready[DL_QUEUE_BASE+:DL_QUEUES]),
      .shared_used_i  (shared_base[DL_QUEUE_BASE+:DL_QUEUES]),
      .resv_used_i    (resv_base),
      .resv_target_i  (resv_target),
      .resv_carve_i   (resv_carve),
      .resv_ready_i   (resv_ready),
      .pool_free_i    (pool_free),
      .hr_used_i      (hr_base[DL_PP_BASE+:DL_PP]),
      .hr_target_i    (hr_target[DL_PP_BASE+:DL_PP]),
      .hr_carve_i     (hr_carve[DL_PP_BASE+:DL_PP]),
      .copy_room_i    (copy_room),
      .flight_valid_i (chg_valid_q),
      .flight_i       (chg_q),
      .prior_valid_i  (chg_valid[DIR_UL]),
      .prior_charge_i (chg[DIR_UL]),
      .chg_valid_o    (chg_valid[DIR_DL]),
      .chg_o          (chg[DIR_DL]),
      .copy_o         (copy_ev),
      .lossless_drop_o(dir_lossless_drop[DIR_DL])
  );

  // counter updates by budget, a cycle after the decision
  logic [NUM_DIRS-1:0] inc_qmin;
  logic [NUM_DIRS-1:0] inc_shared;
  logic [NUM_DIRS-1:0] inc_resv;
  logic [NUM_DIRS-1:0] inc_headroom;
  logic [NUM_DIRS-1:0] inc_lossless;
  logic [NUM_DIRS-1:0] inc_written_q;
  logic [NUM_DIRS-1:0][QUEUE_BITS-1:0] inc_queue;
  logic [NUM_DIRS-1:0][GROUP_BITS-1:0] inc_group;
  logic [NUM_DIRS-1:0][POOL_W-1:0] inc_pool;
  logic [NUM_DIRS-1:0][PP_BITS-1:0] inc_pp;
  logic [NUM_REL-1:0] dec_qmin;
  logic [NUM_REL-1:0] dec_shared;
  logic [NUM_REL-1:0] dec_resv;
  logic [NUM_REL-1:0] dec_headroom;
  logic [NUM_REL-1:0] dec_lossless;
  logic [NUM_REL-1:0][QUEUE_BITS-1:0] dec_queue;
  logic [NUM_REL-1:0][GROUP_BITS-1:0] dec_group;
  logic [NUM_REL-1:0][POOL_W-1:0] dec_pool;
  logic [NUM_REL-1:0][PP_BITS-1:0] dec_pp;

  always_comb begin
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      inc_qmin[d] = chg_valid_q[d] && (chg_q[d].budget == BUDGET_QMIN);
      inc_shared[d] = chg_valid_q[d] && (chg_q[d].budget == BUDGET_SHARED);
      inc_resv[d] = chg_valid_q[d] && (chg_q[d].budget == BUDGET_RESV);
      inc_headroom[d] = chg_valid_q[d] && (chg_q[d].budget == BUDGET_HEADROOM);
      inc_lossless[d] = chg_valid_q[d] && chg_q[d].acct.lossless;
      inc_queue[d] = QUEUE_BITS'(chg_q[d].acct.queue);
      inc_group[d] = GROUP_BITS'(chg_q[d].acct.rgroup);
      inc_pool[d] = chg_q[d].acct.pool;
      inc_pp[d] = {chg_q[d].acct.in_port[PORT_BITS-1:0], chg_q[d].acct.cls[PRIO_BITS-1:0]};
    end
    for (int r = 0; r < int'(NUM_REL); r++) begin
      dec_qmin[r] = rel_valid_q[r] && (rel_q[r].budget == BUDGET_QMIN);
      dec_shared[r] = rel_valid_q[r] && (rel_q[r].budget == BUDGET_SHARED);
      dec_resv[r] = rel_valid_q[r] && (rel_q[r].budget == BUDGET_RESV);
      dec_headroom[r] = rel_valid_q[r] && (rel_q[r].budget == BUDGET_HEADROOM);
      dec_lossless[r] = rel_valid_q[r] && rel_q[r].acct.lossless;
      dec_queue[r] = QUEUE_BITS'(rel_q[r].acct.queue);
      dec_group[r] = GROUP_BITS'(rel_q[r].acct.rgroup);
      dec_pool[r] = rel_q[r].acct.pool;
      dec_pp[r] = {rel_q[r].acct.in_port[PORT_BITS-1:0], rel_q[r].acct.cls[PRIO_BITS-1:0]};
    end
  end

  lub_adm_count #(
      .N    (QUEUES),
      .CELLS(CELLS)
  ) u_qmin (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_valid_i(inc_qmin),
      .inc_idx_i  (inc_queue),
      .dec_valid_i(dec_qmin),
      .dec_idx_i  (dec_queue),
      .count_o    (qmin_used),
      .base_o     (qmin_base)
  );

  lub_adm_count #(
      .N    (QUEUES),
      .CELLS(CELLS)
  ) u_shared (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_valid_i(inc_shared),
      .inc_idx_i  (inc_queue),
      .dec_valid_i(dec_shared),
      .dec_idx_i  (dec_queue),
      /* verilator lint_off PINCONNECTEMPTY */
      // admission reads only the base of the shared counts
      .count_o    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .base_o     (shared_base)
  );

  // cells of multicast frames count apart from the queues
  logic [NUM_DIRS-1:0] inc_unicast;
  logic [NUM_DIRS-1:0] inc_mcast;
  logic [ NUM_REL-1:0] dec_unicast;
  logic [ NUM_REL-1:0] dec_mcast;

  always_comb begin
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      inc_unicast[d] = chg_valid_q[d] && !chg_q[d].acct.mcast;
      inc_mcast[d]   = chg_valid_q[d] && chg_q[d].acct.mcast;
    end
    for (int r = 0; r < int'(NUM_REL); r++) begin
      dec_unicast[r] = rel_valid_q[r] && !rel_q[r].acct.mcast;
      dec_mcast[r]   = rel_valid_q[r] && rel_q[r].acct.mcast;
    end
  end

  lub_adm_count #(
      .N    (QUEUES),
      .CELLS(CELLS)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_valid_i(inc_unicast),
      .inc_idx_i  (inc_queue),
      .dec_valid_i(dec_unicast),
      .dec_idx_i  (dec_queue),
      .count_o    (queue_cells_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .base_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  lub_adm_count #(
      .N    (1),
      .CELLS(CELLS)
  ) u_mcast (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_valid_i(inc_mcast),
      .inc_idx_i  ('0),
      .dec_valid_i(dec_mcast),
      .dec_idx_i  ('0),
      .count_o    (mc_cells_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .base_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  lub_adm_count #(
      .N    (GROUPS),
      .CELLS(CELLS)
  ) u_resv (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_valid_i(inc_resv),
      .inc_idx_i  (inc_group),
      .dec_valid_i(dec_resv),
      .dec_idx_i  (dec_group),
      .count_o    (resv_used),
      .base_o     (resv_base)
  );

  lub_adm_count #(
      .N    (NUM_POOLS),
      .CELLS(CELLS)
  ) u_pool (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_valid_i(inc_shared),
      .inc_idx_i  (inc_pool),
      .dec_valid_i(dec_shared),
      .dec_idx_i  (dec_pool),
      .count_o    (pool_shared),
      /* verilator lint_off PINCONNECTEMPTY */
      .base_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  lub_adm_count #(
      .N    (PORT_PRIOS),
      .CELLS(CELLS)
  ) u_pp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_valid_i(inc_lossless),
      .inc_idx_i  (inc_pp),
      .dec_valid_i(dec_lossless),
      .dec_idx_i  (dec_pp),
      .count_o    (pp_cells),
      /* verilator lint_off PINCONNECTEMPTY */
      .base_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  lub_adm_count #(
      .N    (PORT_PRIOS),
      .CELLS(CELLS)
  ) u_pp_headroom (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_valid_i(inc_headroom),
      .inc_idx_i  (inc_pp),
      .dec_valid_i(dec_headroom),
      .dec_idx_i  (dec_pp),
      .count_o    (pp_headroom),
      .base_o     (hr_base)
  );

  lub_adm_count #(
      .N    (1),
      .CELLS(CELLS)
  ) u_headroom (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_valid_i(inc_headroom),
      .inc_idx_i  ('0),
      .dec_valid_i(dec_headroom),
      .dec_idx_i  ('0),
      .count_o    (headroom_used_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .base_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // written cells count with the write and leave with the release input, not its register,
  // so that the count follows the cells held in the buffer cycle for cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_written_q <= '0;
    end else begin
      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        inc_written_q[d] <= ev_valid_o[d] && !ev_o[d].abort;
      end
    end
  end

  lub_adm_count #(
      .N    (1),
      .CELLS(CELLS)
  ) u_charged (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_valid_i(inc_written_q),
      .inc_idx_i  ('0),
      .dec_valid_i(rel_valid_i),
      .dec_idx_i  ('0),
      .count_o    (charged_cells_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .base_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // pool occupancy, a cycle after the budgets; minimums and reservations count in
  // their carve pool, which moves only when nothing is charged to them
  logic [NUM_DIRS-1:0] inc_qmin_q;
  logic [NUM_DIRS-1:0] inc_resv_q;
  logic [NUM_DIRS-1:0] inc_shared_q;
  logic [NUM_DIRS-1:0][QUEUE_BITS-1:0] inc_queue_q;
  logic [NUM_DIRS-1:0][GROUP_BITS-1:0] inc_group_q;
  logic [NUM_DIRS-1:0][POOL_W-1:0] inc_pool_q;
  logic [NUM_DIRS-1:0] used_inc;
  logic [NUM_DIRS-1:0][POOL_W-1:0] used_inc_pool;
  logic [NUM_REL-1:0] used_dec_d;
  logic [NUM_REL-1:0][POOL_W-1:0] used_dec_pool_d;
  logic [NUM_REL-1:0] used_dec_q;
  logic [NUM_REL-1:0][POOL_W-1:0] used_dec_pool_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_qmin_q      <= '0;
      inc_resv_q      <= '0;
      inc_shared_q    <= '0;
      inc_queue_q     <= '0;
      inc_group_q     <= '0;
      inc_pool_q      <= '0;
      used_dec_q      <= '0;
      used_dec_pool_q <= '0;
    end else begin
      inc_qmin_q      <= inc_qmin;
      inc_resv_q      <= inc_resv;
      inc_shared_q    <= inc_shared;
      inc_queue_q     <= inc_queue;
      inc_group_q     <= inc_group;
      inc_pool_q      <= inc_pool;
      used_dec_q      <= used_dec_d;
      used_dec_pool_q <= used_dec_pool_d;
    end
  end

  // releases take their pool while the budgets still hold them
  always_comb begin
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      used_inc[d] = inc_qmin_q[d] || inc_resv_q[d] || inc_shared_q[d];
      if (inc_qmin_q[d]) begin
        used_inc_pool[d] = (32'(inc_queue_q[d]) < QUEUES) ? qmin_pool[inc_queue_q[d]] : '0;
      end else if (inc_resv_q[d]) begin
        used_inc_pool[d] = resv_pool[inc_group_q[d]];
      end else begin
        used_inc_pool[d] = inc_pool_q[d];
      end
    end
    for (int r = 0; r < int'(NUM_REL); r++) begin
      used_dec_d[r] = dec_qmin[r] || dec_resv[r] || dec_shared[r];
      if (dec_qmin[r]) begin
        used_dec_pool_d[r] = (32'(dec_queue[r]) < QUEUES) ? qmin_pool[dec_queue[r]] : '0;
      end else if (dec_resv[r]) begin
        used_dec_pool_d[r] = resv_pool[dec_group[r]];
      end else begin
        used_dec_pool_d[r] = dec_pool[r];
      end
    end
  end

  lub_adm_count #(
      .N    (NUM_POOLS),
      .CELLS(CELLS)
  ) u_pool_used (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_valid_i(used_inc),
      .inc_idx_i  (used_inc_pool),
      .dec_valid_i(used_dec_q),
      .dec_idx_i  (used_dec_pool_q),
      .count_o    (pool_used_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .base_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // partition
  lub_adm_carve #(
      .QUEUES    (QUEUES),
      .PORT_PRIOS(PORT_PRIOS),
      .GROUPS    (GROUPS),
      .CELLS     (CELLS)
  ) u_carve (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .part_target_i      (part_target_i),
      .part_load_i        (part_load_i),
      .qmin_used_i        (qmin_used),
      .resv_used_i        (resv_used),
      .hr_used_i          (pp_headroom),
      .shared_used_i      (pool_shared),
      .qmin_target_o      (qmin_target),
      .qmin_carve_o       (qmin_carve),
      .qmin_ready_o       (qmin_ready),
      .queue_pool_o       (queue_pool),
      .qmin_carve_pool_o  (qmin_pool),
      .resv_target_o      (resv_target),
      .resv_carve_o       (resv_carve),
      .resv_ready_o       (resv_ready),
      .resv_carve_pool_o  (resv_pool),
      .hr_target_o        (hr_target),
      .hr_carve_o         (hr_carve),
      .pool_free_o        (pool_free),
      .carve_sum_o        (carve_sum),
      .part_pending_o     (part_pending_o),
      .queue_min_pending_o(queue_min_pending_o),
      .resv_pending_o     (resv_pending_o)
  );

  // a port disabled by the current epoch stops asking for pause at once
  logic [PORTS-1:0] port_on;

  assign port_on = port_enable_i[epoch_bank_i];

  logic [PORTS-1:0][PRIOS-1:0] cell_xoff;

  lub_adm_xoff #(
      .PORTS(PORTS),
      .PRIOS(PRIOS),
      .CELLS(CELLS)
  ) u_xoff (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pp_cells_i   (pp_cells),
      .pp_headroom_i(pp_headroom),
      .pp_cfg_i     (pp_cfg_i),
      .lossless_i   (lossless_i),
      .port_on_i    (port_on),
      .xoff_o       (cell_xoff)
  );

  // copy budgets and the copy state of the DU port-priorities
  logic [DU_PORTS-1:0][PRIOS-1:0] copy_xoff;

  if (MCAST_EN) begin : g_copies
    lub_adm_copies u_copies (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .copy_cfg_i (copy_cfg_i),
        .pp_cfg_i   (pp_cfg_i[DL_PP_BASE+:DL_PP]),
        .port_on_i  (port_on[RU_PORTS+:DU_PORTS]),
        .copy_i     (copy_ev),
        .rel_valid_i(copy_rel_valid_i),
        .rel_i      (copy_rel_i),
        .room_o     (copy_room),
        .status_o   (copy_status_o),
        .xoff_o     (copy_xoff)
    );
  end else begin : g_no_copies
    /* verilator lint_off UNUSEDSIGNAL */
    // no copy is taken or released without multicast
    logic unused_copy;
    assign unused_copy = ^{copy_cfg_i, copy_rel_valid_i, copy_rel_i, copy_ev};
    /* verilator lint_on UNUSEDSIGNAL */
    assign copy_room = '0;
    assign copy_status_o = '0;
    assign copy_xoff = '0;
  end

  always_comb begin
    xoff_o = cell_xoff;
    for (int d = 0; d < int'(DU_PORTS); d++) begin
      xoff_o[RU_PORTS+d] = cell_xoff[RU_PORTS+d] | copy_xoff[d];
    end
  end

  // both directions can drop in one cycle, so the pulses queue up
  localparam int unsigned DROP_PENDING_W = 16;
  logic [DROP_PENDING_W-1:0] drop_pending_q;
  logic [  DROP_PENDING_W:0] drop_pending_sum;

  assign drop_pending_sum = {1'b0, drop_pending_q} +
      (DROP_PENDING_W + 1)'(dir_lossless_drop[DIR_UL]) +
      (DROP_PENDING_W + 1)'(dir_lossless_drop[DIR_DL]) - (DROP_PENDING_W + 1)'(lossless_drop_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_pending_q <= '0;
    end else if (drop_pending_sum[DROP_PENDING_W]) begin
      drop_pending_q <= '1;
    end else begin
      drop_pending_q <= drop_pending_sum[DROP_PENDING_W-1:0];
    end
  end

  assign lossless_drop_o = drop_pending_q != '0;

  assign pp_cells_o = pp_cells;
  assign pp_headroom_o = pp_headroom;

  // releases return recorded charges
  for (genvar r = 0; r < NUM_REL; r++) begin : g_rel_check
    `LUB_ASSERT(ReleaseHasBudget, rel_valid_i[r] |-> rel_charge_i[r].budget != BUDGET_NONE)
    `LUB_ASSERT(ReleaseQueueExists, rel_valid_i[r] |-> 32'(rel_charge_i[r].acct.queue) < QUEUES)
    `LUB_ASSERT(ReleasePortExists, rel_valid_i[r] |-> 32'(rel_charge_i[r].acct.in_port) < PORTS)
  end

`ifndef SYNTHESIS
  // totals over every budget
  int unsigned reserved_total;
  int unsigned budget_total;
  int unsigned queue_total;

  always_comb begin
    reserved_total = 0;
    budget_total = 32'(headroom_used_o);
    queue_total = 0;
    for (int k = 0; k < int'(NUM_POOLS); k++) begin
      reserved_total += 32'(carve_sum[k]);
      budget_total += 32'(pool_shared[k]);
    end
    for (int g = 0; g < int'(GROUPS); g++) begin
      budget_total += 32'(resv_used[g]);
    end
    for (int q = 0; q < int'(QUEUES); q++) begin
      budget_total += 32'(qmin_used[q]);
      queue_total += 32'(queue_cells_o[q]);
    end
  end

  // lossless occupancy stays within the reservations and the port-priority's headroom
  for (genvar p = 0; p < PORT_PRIOS; p++) begin : g_pp_check
    `LUB_ASSERT(LosslessWithinReservation, 32'(pp_cells[p]) <= reserved_total + 32'(hr_carve[p]))
    `LUB_ASSERT(HeadroomIsLossless, pp_headroom[p] <= pp_cells[p])
  end

  // pool occupancy against a recount of the budgets a cycle earlier
  logic [NUM_POOLS-1:0][31:0] pool_recount;

  always_comb begin
    for (int k = 0; k < int'(NUM_POOLS); k++) begin
      pool_recount[k] = 32'(pool_shared[k]);
    end
    for (int q = 0; q < int'(QUEUES); q++) begin
      pool_recount[qmin_pool[q]] += 32'(qmin_used[q]);
    end
    for (int g = 0; g < int'(GROUPS); g++) begin
      pool_recount[resv_pool[g]] += 32'(resv_used[g]);
    end
  end

  for (genvar k = 0; k < NUM_POOLS; k++) begin : g_pool_check
    `LUB_ASSERT(PoolUsedExact, 32'(pool_used_o[k]) == $past(pool_recount[k]))
  end

  `LUB_ASSERT(QueuesMatchBudgets, queue_total + 32'(mc_cells_o) == budget_total)
  `LUB_ASSERT(WrittenWithinCharged, 32'(charged_cells_o) <= budget_total)
`endif

endmodule
