module formal_adm
  import lub_pkg::*;
#(
    // sizes of the unit
    parameter bit MCAST_EN = 1'b1,
    parameter int unsigned RU_PORTS = NUM_RU,
    parameter int unsigned DU_PORTS = NUM_DU,
    parameter int unsigned PRIOS = NUM_PRIOS,
    parameter int unsigned GROUPS = NUM_RGROUPS,
    parameter int unsigned CELLS = NUM_CELLS,
    // cells held at once, half for each direction
    parameter int unsigned SLOTS = 8,
    // quiet cycles after which every counter has taken every charge and release
    parameter int unsigned QUIET = 4,
    parameter int unsigned LIMIT_W = 2,
    localparam int unsigned PORTS = RU_PORTS + DU_PORTS,
    localparam int unsigned QUEUES = PORTS * PRIOS,
    localparam int unsigned PORT_PRIOS = PORTS * PRIOS,
    localparam int unsigned DL_QUEUES = RU_PORTS * PRIOS,
    localparam int unsigned PORT_BITS = $clog2(PORTS),
    localparam int unsigned PRIO_BITS = $clog2(PRIOS),
    localparam int unsigned PP_BITS = PORT_BITS + PRIO_BITS,
    localparam int unsigned QUEUE_BITS = $clog2(QUEUES),
    localparam int unsigned GROUP_BITS = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    localparam int unsigned COUNT_W = $clog2(CELLS) + 1,
    localparam int unsigned NUM_REL = 2 * NUM_DIRS,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned HALF = SLOTS / 2
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    // one cell per direction, from any port of the direction
    input logic [  NUM_DIRS-1:0]               in_valid_i,
    input logic [  NUM_DIRS-1:0][  PORT_W-1:0] in_port_i,
    input logic [  NUM_DIRS-1:0]               in_last_i,
    input logic [  NUM_DIRS-1:0]               in_bad_i,
    input logic [  NUM_DIRS-1:0][  PRIO_W-1:0] in_cls_i,
    input logic [  NUM_DIRS-1:0][ QUEUE_W-1:0] in_queue_i,
    input logic [  NUM_DIRS-1:0][RGROUP_W-1:0] in_group_i,
    input logic [  NUM_DIRS-1:0]               alloc_valid_i,
    input logic [  NUM_DIRS-1:0]               wr_ready_i,
    // releases of held cells
    input logic [   NUM_REL-1:0]               rel_valid_i,
    input logic [   NUM_REL-1:0][  SLOT_W-1:0] rel_slot_i,
    // configuration
    input logic [     PRIOS-1:0]               lossless_i,
    input logic [    QUEUES-1:0][ ALPHA_W-1:0] alpha_i,
    // partition, small budgets so that every limit is reached
    input logic [    QUEUES-1:0][ LIMIT_W-1:0] queue_min_i,
    input logic [    QUEUES-1:0][  POOL_W-1:0] queue_pool_i,
    input logic [    GROUPS-1:0][ LIMIT_W-1:0] resv_i,
    input logic [    GROUPS-1:0][  POOL_W-1:0] resv_pool_i,
    input logic [PORT_PRIOS-1:0][ LIMIT_W-1:0] headroom_i,
    input logic [ NUM_POOLS-1:0][ LIMIT_W+1:0] pool_size_i,
    // port-priority, queue and group whose counters the proofs compare, any of them
    input logic [   PP_BITS-1:0]               watch_pp_i,
    input logic [   QUEUE_W-1:0]               watch_queue_i,
    input logic [  RGROUP_W-1:0]               watch_group_i
);

  typedef logic [COUNT_W-1:0] count_t;

  // stimulus
  lub_cell_t      [  NUM_DIRS-1:0]              in_cell;
  lub_cls_res_t   [  NUM_DIRS-1:0]              in_res;
  lub_ptr_t       [  NUM_DIRS-1:0]              alloc_ptr;
  lub_charge_t    [   NUM_REL-1:0]              rel_charge;
  lub_queue_cfg_t [    QUEUES-1:0]              queue_cfg;
  lub_pp_cfg_t    [PORT_PRIOS-1:0]              pp_cfg;
  lub_partition_t                               part;

  // responses
  logic           [  NUM_DIRS-1:0]              in_ready;
  logic           [  NUM_DIRS-1:0]              alloc_take;
  logic           [  NUM_DIRS-1:0]              wr_valid;
  lub_ptr_t       [  NUM_DIRS-1:0]              wr_ptr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [  NUM_DIRS-1:0][ CELL_W-1:0] wr_data;
  logic                                         part_pending;
  logic           [    QUEUES-1:0]              queue_min_pending;
  logic           [    GROUPS-1:0]              resv_pending;
  logic           [     PORTS-1:0][  PRIOS-1:0] xoff;
  logic           [ NUM_POOLS-1:0][COUNT_W-1:0] pool_used;
  logic                                         lossless_drop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [  NUM_DIRS-1:0]              ev_valid;
  lub_cell_ev_t   [  NUM_DIRS-1:0]              ev;
  logic           [    QUEUES-1:0][COUNT_W-1:0] queue_cells;
  logic           [   COUNT_W-1:0]              headroom_used;
  logic           [PORT_PRIOS-1:0][COUNT_W-1:0] pp_cells;
  logic           [PORT_PRIOS-1:0][COUNT_W-1:0] pp_headroom;
  logic           [   COUNT_W-1:0]              charged_cells;

  // open frame per ingress port, and the cell a port waits to hand over
  logic           [     PORTS-1:0]              open_q;
  logic           [  NUM_DIRS-1:0]              stall_q;
  lub_cell_hdr_t  [  NUM_DIRS-1:0]              stall_hdr_q;
  lub_cls_res_t   [  NUM_DIRS-1:0]              stall_res_q;
  logic           [     PRIOS-1:0]              lossless_q;
  logic           [   PP_BITS-1:0]              watch_pp_q;
  logic           [   QUEUE_W-1:0]              watch_queue_q;
  logic           [  RGROUP_W-1:0]              watch_group_q;
  lub_partition_t                               part_q;
  logic                                         started_q;

  // shadow of every held cell and its charge
  logic           [     SLOTS-1:0]              held_q;
  logic           [     SLOTS-1:0]              held_d;
  lub_charge_t    [     SLOTS-1:0]              charge_q;
  lub_charge_t    [     SLOTS-1:0]              charge_d;

  always_comb begin
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      logic [PORT_W-1:0] port;
      port = (d == int'(DIR_UL)) ? PORT_W'(in_port_i[d] % RU_PORTS)
                                 : PORT_W'(RU_PORTS + (in_port_i[d] % DU_PORTS));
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
    for (int q = 0; q < int'(QUEUES); q++) begin
      queue_cfg[q]       = queue_cfg_reset();
      queue_cfg[q].alpha = alpha_i[q];
    end
    pp_cfg = {PORT_PRIOS{pp_cfg_reset()}};
    part   = '0;
    for (int q = 0; q < int'(QUEUES); q++) begin
      part.queue_min[q]  = lub_cnt_t'(queue_min_i[q]);
      part.queue_pool[q] = queue_pool_i[q];
    end
    for (int g = 0; g < int'(GROUPS); g++) begin
      part.resv[g]      = lub_cnt_t'(resv_i[g]);
      part.resv_pool[g] = resv_pool_i[g];
    end
    for (int p = 0; p < int'(PORT_PRIOS); p++) begin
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
      .MCAST_EN(MCAST_EN),
      .RU_PORTS(RU_PORTS),
      .DU_PORTS(DU_PORTS),
      .PRIOS   (PRIOS),
      .GROUPS  (GROUPS),
      .CELLS   (CELLS)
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
    watch_group_q <= watch_group_i;
    part_q        <= part;
  end

  // shadow counts
  count_t [PORT_PRIOS-1:0] shadow_pp;
  count_t [PORT_PRIOS-1:0] shadow_headroom;
  count_t [QUEUES-1:0] shadow_queue;
  count_t shadow_headroom_total;
  count_t shadow_held;

  function automatic logic [PP_BITS-1:0] pp_of(lub_charge_t charge);
    return {charge.acct.in_port[PORT_BITS-1:0], charge.acct.cls[PRIO_BITS-1:0]};
  endfunction

  always_comb begin
    shadow_pp = '0;
    shadow_headroom = '0;
    shadow_queue = '0;
    shadow_headroom_total = '0;
    shadow_held = '0;
    for (int s = 0; s < int'(SLOTS); s++) begin
      if (held_q[s]) begin
        shadow_held += 1'b1;
        shadow_queue[charge_q[s].acct.queue] += 1'b1;
        if (charge_q[s].acct.lossless) begin
          shadow_pp[pp_of(charge_q[s])] += 1'b1;
        end
        if (charge_q[s].budget == BUDGET_HEADROOM) begin
          shadow_headroom[pp_of(charge_q[s])] += 1'b1;
          shadow_headroom_total += 1'b1;
        end
      end
    end
  end

  // the same counts for the watched port-priority and queue
  count_t watch_pp_cells;
  count_t watch_pp_headroom;
  count_t watch_queue_cells;
  logic   watch_in_range;

  always_comb begin
    watch_pp_cells = '0;
    watch_pp_headroom = '0;
    watch_queue_cells = '0;
    for (int s = 0; s < int'(SLOTS); s++) begin
      if (held_q[s] && (pp_of(charge_q[s]) == watch_pp_i)) begin
        watch_pp_cells += count_t'(charge_q[s].acct.lossless);
        watch_pp_headroom += count_t'(charge_q[s].budget == BUDGET_HEADROOM);
      end
      if (held_q[s] && (charge_q[s].acct.queue == watch_queue_i)) begin
        watch_queue_cells += 1'b1;
      end
    end
    watch_in_range = (32'(watch_pp_i) < PORT_PRIOS) && (32'(watch_queue_i) < QUEUES)
        && (32'(watch_group_i) < GROUPS);
  end

  // the partition's limits
  int unsigned share_limit;

  always_comb begin
    share_limit = 0;
    for (int q = 0; q < int'(QUEUES); q++) begin
      share_limit += 32'(queue_min_i[q]);
    end
    for (int g = 0; g < int'(GROUPS); g++) begin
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

  // charges inside the unit, in a pipeline's output of two entries or released and not yet counted
  localparam int unsigned EV_W = $bits(lub_cell_ev_t);
  localparam int unsigned OUT_W = EV_W + CELL_W;

  typedef struct packed {
    logic valid;
    lub_charge_t charge;
  } pending_t;

  pending_t [NUM_DIRS-1:0][1:0] waiting;
  pending_t [NUM_REL-1:0] releasing;
  logic [NUM_DIRS-1:0][1:0] waiting_fifo_count;
  logic [NUM_DIRS-1:0] waiting_fifo_ptrs;

  function automatic pending_t fifo_entry(logic [OUT_W-1:0] word, logic valid);
    lub_cell_ev_t entry;
    pending_t pending;
    entry = word[OUT_W-1-:EV_W];
    pending.valid = valid && !entry.abort;
    pending.charge = entry.charge;
    return pending;
  endfunction

  always_comb begin
    waiting[DIR_UL][0] = fifo_entry(
      u_adm.u_pipe_ul.u_out.mem_q[u_adm.u_pipe_ul.u_out.rd_ptr_q],
      u_adm.u_pipe_ul.u_out.count_q >= 2'd1
    );
    waiting[DIR_UL][1] = fifo_entry(
      u_adm.u_pipe_ul.u_out.mem_q[!u_adm.u_pipe_ul.u_out.rd_ptr_q],
      u_adm.u_pipe_ul.u_out.count_q == 2'd2
    );
    waiting[DIR_DL][0] = fifo_entry(
      u_adm.u_pipe_dl.u_out.mem_q[u_adm.u_pipe_dl.u_out.rd_ptr_q],
      u_adm.u_pipe_dl.u_out.count_q >= 2'd1
    );
    waiting[DIR_DL][1] = fifo_entry(
      u_adm.u_pipe_dl.u_out.mem_q[!u_adm.u_pipe_dl.u_out.rd_ptr_q],
      u_adm.u_pipe_dl.u_out.count_q == 2'd2
    );
    waiting_fifo_count[DIR_UL] = u_adm.u_pipe_ul.u_out.count_q;
    waiting_fifo_count[DIR_DL] = u_adm.u_pipe_dl.u_out.count_q;
    waiting_fifo_ptrs[DIR_UL] = u_adm.u_pipe_ul.u_out.wr_ptr_q ==
        (u_adm.u_pipe_ul.u_out.rd_ptr_q ^ u_adm.u_pipe_ul.u_out.count_q[0]);
    waiting_fifo_ptrs[DIR_DL] = u_adm.u_pipe_dl.u_out.wr_ptr_q ==
        (u_adm.u_pipe_dl.u_out.rd_ptr_q ^ u_adm.u_pipe_dl.u_out.count_q[0]);
    for (int r = 0; r < int'(NUM_REL); r++) begin
      releasing[r].valid  = u_adm.rel_valid_q[r];
      releasing[r].charge = u_adm.rel_q[r];
    end
  end

  // a recorded charge that admission can give a cell of direction d
  function automatic logic charge_fits(lub_charge_t charge, int d);
    logic fits;
    fits = (32'(charge.acct.cls) < PRIOS) && (32'(charge.acct.rgroup) < GROUPS) && !charge.acct.mcast;
    if (d == int'(DIR_UL)) begin
      fits &= (32'(charge.acct.queue) - DL_QUEUES < QUEUES - DL_QUEUES);
      fits &= 32'(charge.acct.in_port) < RU_PORTS;
    end else begin
      fits &= 32'(charge.acct.queue) < DL_QUEUES;
      fits &= 32'(charge.acct.in_port) - RU_PORTS < DU_PORTS;
    end
    if (charge.acct.lossless) begin
      fits &= charge.budget inside {BUDGET_QMIN, BUDGET_RESV, BUDGET_HEADROOM};
    end else begin
      fits &= charge.budget inside {BUDGET_QMIN, BUDGET_SHARED};
    end
    return fits;
  endfunction

  function automatic logic charge_of_dir(lub_charge_t charge);
    return 32'(charge.acct.in_port) >= RU_PORTS;
  endfunction

  // charges of the held cells and inside the unit, by budget
  count_t [QUEUES-1:0] all_qmin;
  count_t [GROUPS-1:0] all_resv;
  count_t [PORT_PRIOS-1:0] all_pp;
  count_t [PORT_PRIOS-1:0] all_headroom;
  count_t [QUEUES-1:0] all_queue;
  count_t all_headroom_total;
  logic inv_charges;

  always_comb begin
    all_qmin = '0;
    all_resv = '0;
    all_pp = '0;
    all_headroom = '0;
    all_queue = '0;
    all_headroom_total = '0;
    inv_charges = 1'b1;
    for (int n = 0; n < int'(SLOTS + 2 * NUM_DIRS + NUM_REL); n++) begin
      pending_t item;
      if (n < int'(SLOTS)) begin
        item.valid  = held_q[n];
        item.charge = charge_q[n];
      end else if (n < int'(SLOTS + 2 * NUM_DIRS)) begin
        item = waiting[(n-SLOTS)/2][(n-SLOTS)%2];
      end else begin
        item = releasing[n-SLOTS-2*NUM_DIRS];
      end
      if (item.valid) begin
        inv_charges &= charge_fits(item.charge, int'(charge_of_dir(item.charge)));
        if (item.charge.budget == BUDGET_QMIN) begin
          all_qmin[item.charge.acct.queue[QUEUE_BITS-1:0]] += 1'b1;
        end
        if (item.charge.budget == BUDGET_RESV) begin
          all_resv[item.charge.acct.rgroup[GROUP_BITS-1:0]] += 1'b1;
        end
        if (item.charge.acct.lossless) begin
          all_pp[pp_of(item.charge)] += 1'b1;
        end
        if (item.charge.budget == BUDGET_HEADROOM) begin
          all_headroom[pp_of(item.charge)] += 1'b1;
          all_headroom_total += 1'b1;
        end
        all_queue[item.charge.acct.queue[QUEUE_BITS-1:0]] += 1'b1;
      end
    end
  end

  // pipeline state behind the charges
  logic inv_pipes;

  always_comb begin
    inv_pipes = 1'b1;
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      inv_pipes &= (waiting_fifo_count[d] <= 2'd2) && waiting_fifo_ptrs[d];
      if (u_adm.chg_valid_q[d]) begin
        inv_pipes &= (waiting_fifo_count[d] != '0) && charge_fits(u_adm.chg_q[d], d);
      end
    end
    inv_pipes &= !u_adm.chg_valid_q[DIR_UL] || (u_adm.chg_q[DIR_UL] ==
        waiting[DIR_UL][waiting_fifo_count[DIR_UL] == 2'd2].charge);
    inv_pipes &= !u_adm.chg_valid_q[DIR_DL] || (u_adm.chg_q[DIR_DL] ==
        waiting[DIR_DL][waiting_fifo_count[DIR_DL] == 2'd2].charge);
    inv_pipes &= !u_adm.chg_valid_q[DIR_UL] ||
        waiting[DIR_UL][waiting_fifo_count[DIR_UL] == 2'd2].valid;
    inv_pipes &= !u_adm.chg_valid_q[DIR_DL] ||
        waiting[DIR_DL][waiting_fifo_count[DIR_DL] == 2'd2].valid;
    if (u_adm.u_pipe_ul.d_valid_q) begin
      inv_pipes &= (32'(u_adm.u_pipe_ul.d_acct_q.queue) == DL_QUEUES + 32'(u_adm.u_pipe_ul.d_lq_q))
          && (32'(u_adm.u_pipe_ul.d_acct_q.in_port) == 32'(u_adm.u_pipe_ul.d_idx_q))
          && (32'(u_adm.u_pipe_ul.d_acct_q.cls) < PRIOS)
          && (32'(u_adm.u_pipe_ul.d_acct_q.rgroup) < GROUPS) && !u_adm.u_pipe_ul.d_acct_q.mcast;
    end
    if (u_adm.u_pipe_dl.d_valid_q) begin
      inv_pipes &= (32'(u_adm.u_pipe_dl.d_acct_q.queue) == 32'(u_adm.u_pipe_dl.d_lq_q))
          && (32'(u_adm.u_pipe_dl.d_acct_q.in_port) == RU_PORTS + 32'(u_adm.u_pipe_dl.d_idx_q))
          && (32'(u_adm.u_pipe_dl.d_acct_q.cls) < PRIOS)
          && (32'(u_adm.u_pipe_dl.d_acct_q.rgroup) < GROUPS) && !u_adm.u_pipe_dl.d_acct_q.mcast;
    end
    for (int i = 0; i < int'(RU_PORTS); i++) begin
      if (open_q[i]) begin
        inv_pipes &= (32'(u_adm.u_pipe_ul.frame_acct_q[i].queue) ==
            DL_QUEUES + 32'(u_adm.u_pipe_ul.frame_lq_q[i]))
            && (32'(u_adm.u_pipe_ul.frame_acct_q[i].in_port) == i)
            && (32'(u_adm.u_pipe_ul.frame_acct_q[i].cls) < PRIOS)
            && (32'(u_adm.u_pipe_ul.frame_acct_q[i].rgroup) < GROUPS)
            && !u_adm.u_pipe_ul.frame_acct_q[i].mcast;
      end
    end
    for (int i = 0; i < int'(DU_PORTS); i++) begin
      if (open_q[RU_PORTS+i]) begin
        inv_pipes &= (32'(u_adm.u_pipe_dl.frame_acct_q[i].queue) ==
            32'(u_adm.u_pipe_dl.frame_lq_q[i]))
            && (32'(u_adm.u_pipe_dl.frame_acct_q[i].in_port) == RU_PORTS + i)
            && (32'(u_adm.u_pipe_dl.frame_acct_q[i].cls) < PRIOS)
            && (32'(u_adm.u_pipe_dl.frame_acct_q[i].rgroup) < GROUPS)
            && !u_adm.u_pipe_dl.frame_acct_q[i].mcast;
      end
    end
  end

  // counters against the charges, and budgets within their limits
  logic inv_counts;
  logic inv_budgets;
  logic watch_budgets;

  // the budgets of the watched queue, group and port-priority, which can be any of them
  assign watch_budgets = (u_adm.qmin_used[watch_queue_i] <= count_t'(queue_min_i[watch_queue_i]))
      && (u_adm.resv_used[watch_group_i] <= count_t'(resv_i[watch_group_i]))
      && (pp_headroom[watch_pp_i] <= count_t'(headroom_i[watch_pp_i]));

  always_comb begin
    inv_counts  = 1'b1;
    inv_budgets = 1'b1;
    for (int q = 0; q < int'(QUEUES); q++) begin
      inv_counts &= u_adm.qmin_used[q] == all_qmin[q];
      inv_budgets &= u_adm.qmin_used[q] <= count_t'(queue_min_i[q]);
    end
    for (int g = 0; g < int'(GROUPS); g++) begin
      inv_counts &= u_adm.resv_used[g] == all_resv[g];
      inv_budgets &= u_adm.resv_used[g] <= count_t'(resv_i[g]);
    end
    for (int p = 0; p < int'(PORT_PRIOS); p++) begin
      inv_counts &= (pp_cells[p] == all_pp[p]) && (pp_headroom[p] == all_headroom[p]);
      inv_budgets &= pp_headroom[p] <= count_t'(headroom_i[p]);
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
          (32'(in_queue_i[d]) - DL_QUEUES < QUEUES - DL_QUEUES) : (32'(in_queue_i[d]) < DL_QUEUES));
      env_held &= !in_valid_i[d] || ((32'(in_cls_i[d]) < PRIOS) && (32'(in_group_i[d]) < GROUPS));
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
        && (watch_pp_i == watch_pp_q) && (watch_queue_i == watch_queue_q)
        && (watch_group_i == watch_group_q));
  end

  // properties, on the watched port-priority and queue, which can be any of them
  logic prop_lossless_budget;
  logic prop_headroom_limit;
  logic prop_share;
  logic prop_charged;
  logic prop_returned;
  logic prop_every_share;
  logic prop_every_headroom;
  logic prop_groups;

  always_comb begin
    prop_lossless_budget = 1'b1;
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      if (ev_valid[d] && !ev[d].abort && ev[d].charge.acct.lossless) begin
        prop_lossless_budget &= ev[d].charge.budget inside {BUDGET_QMIN, BUDGET_RESV, BUDGET_HEADROOM};
      end
    end
    prop_headroom_limit = pp_headroom[watch_pp_i] <= count_t'(headroom_i[watch_pp_i]);
    prop_share = 32'(pp_cells[watch_pp_i]) <= share_limit + 32'(headroom_i[watch_pp_i]);
    prop_charged = (charged_cells == shadow_held);
    prop_returned = (headroom_used == shadow_headroom_total)
        && (pp_cells[watch_pp_i] == watch_pp_cells)
        && (pp_headroom[watch_pp_i] == watch_pp_headroom)
        && (queue_cells[watch_queue_i] == watch_queue_cells);
    prop_every_share = 1'b1;
    prop_every_headroom = 1'b1;
    for (int p = 0; p < int'(PORT_PRIOS); p++) begin
      prop_every_share &= 32'(pp_cells[p]) <= share_limit + 32'(headroom_i[p]);
      prop_every_headroom &= pp_headroom[p] <= count_t'(headroom_i[p]);
    end
    prop_groups = 1'b1;
    for (int g = 0; g < int'(GROUPS); g++) begin
      prop_groups &= u_adm.resv_used[g] <= count_t'(resv_i[g]);
    end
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
`ifdef CHECK_CHARGES
      assert (inv_charges);
      assert (inv_pipes);
`endif
`ifdef CHECK_COUNTS
      assume (inv_charges);
      assume (inv_pipes);
`ifdef COUNT_QMIN
      assert (u_adm.qmin_used[watch_queue_i] == all_qmin[watch_queue_i]);
`endif
`ifdef COUNT_RESV
      assert (u_adm.resv_used[watch_group_i] == all_resv[watch_group_i]);
`endif
`ifdef COUNT_PP
      assert (pp_cells[watch_pp_i] == all_pp[watch_pp_i]);
`endif
`ifdef COUNT_HEADROOM
      assert (pp_headroom[watch_pp_i] == all_headroom[watch_pp_i]);
`endif
`ifdef COUNT_QUEUE
      assert (queue_cells[watch_queue_i] == all_queue[watch_queue_i]);
`endif
`ifdef COUNT_TOTAL
      assert (headroom_used == all_headroom_total);
`endif
`ifdef COUNT_WRITTEN
      assert (charged_cells == shadow_held);
`endif
`endif
`ifdef CHECK_LIMITS
      assume (inv_charges);
      assume (inv_pipes);
      assume (inv_counts);
      assert (watch_budgets);
`endif
`ifdef CHECK_LOSSLESS
      assume (inv_charges);
      assume (inv_pipes);
      assume (inv_counts);
      assume (inv_budgets);
      assert (prop_every_share);
      assert (prop_every_headroom);
      assert (prop_groups);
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
`ifdef CHECK_SMALL_COVER
      cover ((headroom_i[watch_pp_i] == 2'd3) && (pp_headroom[watch_pp_i] == 3));
      cover ((resv_i[watch_group_i] == 2'd3) && (u_adm.resv_used[watch_group_i] == 3));
      cover ((32'(pp_cells[watch_pp_i]) == share_limit + 32'(headroom_i[watch_pp_i]))
             && (pp_cells[watch_pp_i] == 3));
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

  for (genvar p = 0; p < PORT_PRIOS; p++) begin : g_pp
    HeadroomWithinLimit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pp_headroom[p] <= count_t'(headroom_i[p]));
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

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    QueueReturned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(quiet_q) >= QUIET |-> queue_cells[q] == shadow_queue[q]);
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    GroupWithinReservation :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_adm.resv_used[g] <= count_t'(resv_i[g]));
  end

  ChargesRecorded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_charges);
  PipelinesConsistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_pipes);
  CountersMatchCharges :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_counts);
  QueuesMatchCharges :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (queue_cells == all_queue) && (headroom_used == all_headroom_total));
  BudgetsWithinLimits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_budgets);

  ChargedIsHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) charged_cells == shadow_held);
  HeadroomTotalReturned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(quiet_q) >= QUIET |-> headroom_used == shadow_headroom_total);
`endif

endmodule
