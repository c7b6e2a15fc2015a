`include "lub_assert.svh"

module lub_adm_pipe
  import lub_pkg::*;
#(
    parameter int unsigned DIR = DIR_UL,
    parameter bit MCAST_EN = 1'b1,
    parameter int unsigned RU_PORTS = NUM_RU,
    parameter int unsigned DU_PORTS = NUM_DU,
    parameter int unsigned PRIOS = NUM_PRIOS,
    parameter int unsigned GROUPS = NUM_RGROUPS,
    parameter int unsigned CELLS = NUM_CELLS,
    localparam int unsigned PORTS = RU_PORTS + DU_PORTS,
    localparam int unsigned PRIO_BITS = $clog2(PRIOS),
    localparam int unsigned GROUP_BITS = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    localparam int unsigned PORT_BASE = (DIR == DIR_UL) ? 0 : RU_PORTS,
    localparam int unsigned NUM_IN = (DIR == DIR_UL) ? RU_PORTS : DU_PORTS,
    localparam int unsigned IN_W = (NUM_IN > 1) ? $clog2(NUM_IN) : 1,
    localparam int unsigned QUEUE_BASE = (DIR == DIR_UL) ? RU_PORTS * PRIOS : 0,
    localparam int unsigned NQ = ((DIR == DIR_UL) ? DU_PORTS : RU_PORTS) * PRIOS,
    localparam int unsigned LQ_W = $clog2(NQ),
    localparam int unsigned NPP = NUM_IN * PRIOS,
    localparam int unsigned COUNT_W = $clog2(CELLS) + 1,
    localparam int unsigned FREE_W = COUNT_W + 2
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // classified cells
    input  logic                                        in_valid_i,
    input  lub_cell_t                                   in_cell_i,
    input  lub_cls_res_t                                in_res_i,
    output logic                                        in_ready_o,
    // allocation and buffer write
    input  logic                                        alloc_valid_i,
    input  lub_ptr_t                                    alloc_ptr_i,
    output logic                                        alloc_take_o,
    output logic                                        wr_valid_o,
    output lub_ptr_t                                    wr_ptr_o,
    output logic           [   CELL_W-1:0]              wr_data_o,
    input  logic                                        wr_ready_i,
    // cell events
    output logic                                        ev_valid_o,
    output lub_cell_ev_t                                ev_o,
    // configuration, queues of this direction
    input  logic           [    PRIOS-1:0]              lossless_i,
    input  logic           [       NQ-1:0][ALPHA_W-1:0] alpha_i,
    input  logic           [          1:0][  PORTS-1:0] port_enable_i,
    input  logic           [       NQ-1:0]              queue_enable_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the uplink pipeline has no multicast
    input  lub_mc_groups_t [          1:0]              mc_groups_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [       NQ-1:0][ POOL_W-1:0] queue_pool_i,
    // budgets of the queues and port-priorities of this direction, without the charges of the
    // cycle before
    input  logic           [       NQ-1:0][COUNT_W-1:0] qmin_used_i,
    input  logic           [       NQ-1:0][COUNT_W-1:0] qmin_target_i,
    input  logic           [       NQ-1:0][COUNT_W-1:0] qmin_carve_i,
    input  logic           [       NQ-1:0]              qmin_ready_i,
    input  logic           [       NQ-1:0][COUNT_W-1:0] shared_used_i,
    input  logic           [   GROUPS-1:0][COUNT_W-1:0] resv_used_i,
    input  logic           [   GROUPS-1:0][COUNT_W-1:0] resv_target_i,
    input  logic           [   GROUPS-1:0][COUNT_W-1:0] resv_carve_i,
    input  logic           [   GROUPS-1:0]              resv_ready_i,
    input  logic           [NUM_POOLS-1:0][ FREE_W-1:0] pool_free_i,
    input  logic           [      NPP-1:0][COUNT_W-1:0] hr_used_i,
    input  logic           [      NPP-1:0][COUNT_W-1:0] hr_target_i,
    input  logic           [      NPP-1:0][COUNT_W-1:0] hr_carve_i,
    // copy budgets, downlink only
    input  lub_copy_room_t                              copy_room_i,
    // charges of both directions decided in the cycle before
    input  logic           [ NUM_DIRS-1:0]              flight_valid_i,
    input  lub_charge_t    [ NUM_DIRS-1:0]              flight_i,
    // charge decided earlier in the same cycle by the other direction
    input  logic                                        prior_valid_i,
    input  lub_charge_t                                 prior_charge_i,
    // charge decided in this cycle
    output logic                                        chg_valid_o,
    output lub_charge_t                                 chg_o,
    // copies taken, returned and refused
    output lub_copy_ev_t                                copy_o,
    // epoch bank of the latest frame of each ingress port
    output logic                                        lossless_drop_o
);

  localparam int unsigned OUT_W = $bits(lub_cell_ev_t) + CELL_W;

  localparam int unsigned NEED_W = COUNT_W + 1 + ALPHA_MAX;

  // shared cells < alpha x free cells, with alpha = 2^(code-6), is tested as
  // (shared + 1) x 2^(9-code) <= 8 x free, so that the shift stays off the free-cell path
  function automatic logic shared_fits(logic [NEED_W-1:0] need, logic [FREE_W-1:0] free);
    return ($signed(free) > 0) && (need <= NEED_W'({free, 3'b000}));
  endfunction

  // input cell
  lub_cell_hdr_t in_hdr;
  lub_dest_t in_dest;
  logic [IN_W-1:0] in_idx;
  logic in_bank;
  logic accept;

  assign in_hdr  = in_cell_i.hdr;
  assign in_dest = in_res_i.dest;
  assign in_idx  = IN_W'(in_hdr.port - lub_port_t'(PORT_BASE));
  assign in_bank = in_hdr.epoch[0];
  assign accept  = in_valid_i && in_ready_o;

  logic [NUM_IN-1:0] bank_ports_on;
  logic in_port_on;

  assign bank_ports_on = port_enable_i[in_bank][PORT_BASE+:NUM_IN];
  assign in_port_on = bank_ports_on[in_idx];

  // frame checks at the first cell
  logic [QUEUE_W-1:0] uc_offset;
  logic uc_in_range;
  logic [LQ_W-1:0] uc_lq;
  logic [NUM_RU-1:0] group_members;
  logic [NUM_RU-1:0] members;
  logic [LQ_W-1:0] mc_lq;
  logic mc_allowed;

  assign uc_offset = in_dest.dest - QUEUE_W'(QUEUE_BASE);
  assign uc_in_range = uc_offset < QUEUE_W'(NQ);
  assign uc_lq = uc_offset[LQ_W-1:0];

  if (MCAST_EN && (DIR == DIR_DL)) begin : g_mcast
    logic [NUM_RU-1:0] member_on;
    logic [PORT_W-1:0] lowest;

    assign group_members = mc_groups_i[in_bank][in_dest.dest[MC_GROUP_W-1:0]];

    // a member counts when its port is enabled under the frame's epoch
    assign member_on = port_enable_i[in_bank][NUM_RU-1:0];
    assign members = group_members & member_on;

    always_comb begin
      lowest = '0;
      for (int m = int'(NUM_RU) - 1; m >= 0; m--) begin
        if (members[m]) begin
          lowest = PORT_W'(m);
        end
      end
    end

    // the stored frame is charged once, to the queue of its lowest member at the entry's class
    assign mc_lq = LQ_W'({lowest, in_dest.cls});
    assign mc_allowed = 1'b1;
  end else begin : g_no_mcast
    assign group_members = '0;
    assign members = '0;
    assign mc_lq = '0;
    assign mc_allowed = 1'b0;
  end

  lub_drop_e first_drop;
  logic [LQ_W-1:0] first_lq;
  logic [NUM_RU-1:0] first_members;
  lub_acct_t first_acct;

  always_comb begin
    first_drop = DROP_NONE;
    first_lq = uc_lq;
    first_members = '0;
    if (!in_port_on) begin
      first_drop = DROP_DISABLED;
    end else begin
      unique case (in_dest.kind)
        DEST_UNICAST: begin
          if (!uc_in_range) begin
            first_drop = DROP_DEST;
          end else if (!queue_enable_i[uc_lq]) begin
            first_drop = DROP_DISABLED;
          end
        end
        DEST_MCAST: begin
          first_lq = mc_lq;
          first_members = members;
          if (!mc_allowed || (group_members == '0)) begin
            first_drop = DROP_DEST;
          end else if (members == '0) begin
            first_drop = DROP_DISABLED;
          end
        end
        default: first_drop = DROP_DEST;
      endcase
    end
  end

  always_comb begin
    first_acct.queue = QUEUE_W'(QUEUE_BASE) + QUEUE_W'(first_lq);
    first_acct.pool = queue_pool_i[first_lq];
    first_acct.rgroup = in_dest.rgroup;
    first_acct.in_port = in_hdr.port;
    first_acct.cls = in_dest.cls;
    first_acct.lossless = lossless_i[in_dest.cls[PRIO_BITS-1:0]];
    first_acct.mcast = mc_allowed && (in_dest.kind == DEST_MCAST);
  end

  // frame context per ingress port
  lub_acct_t [NUM_IN-1:0] frame_acct_q;
  logic [NUM_IN-1:0][LQ_W-1:0] frame_lq_q;
  logic [NUM_IN-1:0][NUM_RU-1:0] frame_members_q;
  lub_drop_e [NUM_IN-1:0] frame_drop_q;
  logic [NUM_IN-1:0][ALPHA_W-1:0] frame_alpha_q;
  logic [NUM_IN-1:0] budget_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_acct_q    <= '0;
      frame_lq_q      <= '0;
      frame_members_q <= '0;
      frame_drop_q    <= {NUM_IN{DROP_NONE}};
      frame_alpha_q   <= '0;
    end else if (accept && in_hdr.first) begin
      frame_acct_q[in_idx]    <= first_acct;
      frame_lq_q[in_idx]      <= first_lq;
      frame_members_q[in_idx] <= first_members;
      frame_drop_q[in_idx]    <= first_drop;
      frame_alpha_q[in_idx]   <= alpha_i[first_lq];
    end
  end

  // decision stage
  logic d_valid_q;
  lub_cell_hdr_t d_hdr_q;
  logic [CELL_W-1:0] d_data_q;
  lub_cls_res_t d_res_q;
  logic [IN_W-1:0] d_idx_q;
  lub_acct_t d_acct_q;
  logic [LQ_W-1:0] d_lq_q;
  logic [NUM_RU-1:0] d_members_q;
  lub_drop_e d_drop_q;
  logic [ALPHA_W-1:0] d_alpha_q;
  logic d_advance;
  logic out_full;

  assign d_advance  = d_valid_q && !out_full;
  assign in_ready_o = !d_valid_q || !out_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q   <= 1'b0;
      d_idx_q     <= '0;
      d_acct_q    <= '0;
      d_lq_q      <= '0;
      d_members_q <= '0;
      d_drop_q    <= DROP_NONE;
      d_alpha_q   <= '0;
    end else begin
      d_valid_q <= accept || (d_valid_q && !d_advance);
      if (accept) begin
        d_idx_q <= in_idx;
        if (in_hdr.first) begin
          d_acct_q    <= first_acct;
          d_lq_q      <= first_lq;
          d_members_q <= first_members;
          d_drop_q    <= first_drop;
          d_alpha_q   <= alpha_i[first_lq];
        end else begin
          d_acct_q    <= frame_acct_q[in_idx];
          d_lq_q      <= frame_lq_q[in_idx];
          d_members_q <= frame_members_q[in_idx];
          d_drop_q    <= frame_drop_q[in_idx];
          d_alpha_q   <= frame_alpha_q[in_idx];
        end
      end
    end
  end

  // cell contents, no reset
  always_ff @(posedge clk_i) begin
    if (accept) begin
      d_hdr_q  <= in_hdr;
      d_data_q <= in_cell_i.data;
      d_res_q  <= in_res_i;
    end
  end

  // charges of the cycle before that the counts do not hold yet; queues and port-priorities
  // belong to one direction, groups and pools to both
  logic [IN_W+PRIO_BITS-1:0] d_pp;
  logic [GROUP_BITS-1:0] d_group;
  logic [POOL_W-1:0] d_pool;
  logic flight_qmin;
  logic flight_shared;
  logic flight_hr;
  logic [1:0] flight_resv;

  assign d_pp = {d_idx_q, d_acct_q.cls[PRIO_BITS-1:0]};
  assign d_group = d_acct_q.rgroup[GROUP_BITS-1:0];
  assign d_pool = d_acct_q.pool;
  assign flight_qmin = flight_valid_i[DIR] && (flight_i[DIR].budget == BUDGET_QMIN) &&
      (flight_i[DIR].acct.queue == d_acct_q.queue);
  assign flight_shared = flight_valid_i[DIR] && (flight_i[DIR].budget == BUDGET_SHARED) &&
      (flight_i[DIR].acct.queue == d_acct_q.queue);
  assign flight_hr = flight_valid_i[DIR] && (flight_i[DIR].budget == BUDGET_HEADROOM) &&
      (flight_i[DIR].acct.in_port == d_acct_q.in_port) && (flight_i[DIR].acct.cls == d_acct_q.cls);

  always_comb begin
    flight_resv = '0;
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      flight_resv += 2'(flight_valid_i[d] && (flight_i[d].budget == BUDGET_RESV) &&
          (flight_i[d].acct.rgroup == d_acct_q.rgroup));
    end
  end

  // budget checks on the registered counts
  logic [COUNT_W-1:0] qmin_used;
  logic [COUNT_W-1:0] hr_used;
  logic [COUNT_W:0] resv_used;
  logic [COUNT_W:0] resv_next;
  logic [COUNT_W:0] shared_next;
  logic [FREE_W-1:0] free;
  logic [FREE_W-1:0] free_less;
  logic [ALPHA_W-1:0] need_shift;
  logic [NEED_W-1:0] shared_need;
  logic prior_resv;
  logic prior_shared;
  logic qmin_room;
  logic resv_room;
  logic shared_room;
  logic hr_room;
  lub_budget_e budget;

  assign qmin_used = qmin_used_i[d_lq_q] + COUNT_W'(flight_qmin);
  assign hr_used = hr_used_i[d_pp] + COUNT_W'(flight_hr);
  assign resv_used = {1'b0, resv_used_i[d_group]} + (COUNT_W + 1)'(flight_resv);
  assign resv_next = resv_used + 1'b1;
  assign free = pool_free_i[d_pool];
  assign free_less = free - 1'b1;
  assign need_shift = (d_alpha_q >= ALPHA_W'(ALPHA_MAX)) ? '0 : ALPHA_W'(ALPHA_MAX) - d_alpha_q;
  assign shared_next = {1'b0, shared_used_i[d_lq_q]} + (COUNT_W + 1)'(flight_shared) + 1'b1;
  assign shared_need = NEED_W'(shared_next) << need_shift;

  // the other direction's charge of this cycle is counted first
  assign prior_resv = prior_valid_i && (prior_charge_i.budget == BUDGET_RESV) &&
      (prior_charge_i.acct.rgroup == d_acct_q.rgroup);
  assign prior_shared = prior_valid_i && (prior_charge_i.budget == BUDGET_SHARED) &&
      (prior_charge_i.acct.pool == d_pool);

  always_comb begin
    qmin_room = qmin_ready_i[d_lq_q] && (qmin_used < qmin_target_i[d_lq_q]) &&
        (qmin_used < qmin_carve_i[d_lq_q]);

    if (prior_resv) begin
      resv_room = (resv_next < {1'b0, resv_target_i[d_group]}) &&
          (resv_next < {1'b0, resv_carve_i[d_group]});
    end else begin
      resv_room = (resv_used < {1'b0, resv_target_i[d_group]}) &&
          (resv_used < {1'b0, resv_carve_i[d_group]});
    end
    resv_room = resv_room && resv_ready_i[d_group] && d_acct_q.lossless;

    if (prior_shared) begin
      shared_room = shared_fits(shared_need, free_less);
    end else begin
      shared_room = shared_fits(shared_need, free);
    end
    shared_room = shared_room && !d_acct_q.lossless;

    hr_room = d_acct_q.lossless && (hr_used < hr_target_i[d_pp]) && (hr_used < hr_carve_i[d_pp]);

    if (qmin_room) begin
      budget = BUDGET_QMIN;
    end else if (resv_room) begin
      budget = BUDGET_RESV;
    end else if (shared_room) begin
      budget = BUDGET_SHARED;
    end else if (hr_room) begin
      budget = BUDGET_HEADROOM;
    end else begin
      budget = BUDGET_NONE;
    end
  end

  // copies decided per member at the first cell, then held per ingress port for the frame
  logic [NUM_IN-1:0][NUM_RU-1:0] copy_members_q;
  logic [NUM_IN-1:0][NUM_RU-1:0] copy_headroom_q;
  logic [NUM_IN-1:0] copy_taken_q;
  logic [NUM_RU-1:0] copy_accept;
  logic [NUM_RU-1:0] copy_headroom;
  logic [NUM_RU-1:0] cell_members;
  logic [NUM_RU-1:0] cell_headroom;
  logic d_decide;
  logic d_copy_none;

  always_comb begin
    for (int m = 0; m < int'(NUM_RU); m++) begin
      if (d_acct_q.lossless) begin
        copy_accept[m]   = d_members_q[m] && (copy_room_i.resv[m] || copy_room_i.headroom[m]);
        copy_headroom[m] = d_members_q[m] && !copy_room_i.resv[m] && copy_room_i.headroom[m];
      end else begin
        copy_accept[m]   = d_members_q[m] && copy_room_i.lossy[m];
        copy_headroom[m] = 1'b0;
      end
    end
  end

  assign cell_members  = d_hdr_q.first ? copy_accept : copy_members_q[d_idx_q];
  assign cell_headroom = d_hdr_q.first ? copy_headroom : copy_headroom_q[d_idx_q];

  // outcome of the cell
  logic d_dropped;
  logic d_bad;
  logic d_needs_budget;
  logic d_write;
  logic d_no_budget;
  logic d_abort;
  lub_drop_e d_reason;
  lub_cell_ev_t d_ev;

  assign d_dropped = (d_drop_q != DROP_NONE) || (!d_hdr_q.first && budget_drop_q[d_idx_q]);
  assign d_bad = d_hdr_q.last && (d_hdr_q.status != RX_OK);
  assign d_decide = d_hdr_q.first && !d_dropped && !d_bad && (d_members_q != '0);
  assign d_copy_none = d_decide && (copy_accept == '0);
  assign d_needs_budget = !d_dropped && !d_bad && !d_copy_none;
  assign d_write = d_needs_budget && (budget != BUDGET_NONE);
  assign d_no_budget = d_copy_none || (d_needs_budget && (budget == BUDGET_NONE));
  assign d_abort = d_hdr_q.last && !d_write;

  always_comb begin
    if (d_drop_q != DROP_NONE) begin
      d_reason = d_drop_q;
    end else if (d_dropped || d_no_budget) begin
      d_reason = DROP_BUDGET;
    end else begin
      d_reason = DROP_NONE;
    end
  end

  always_comb begin
    d_ev = '0;
    d_ev.abort = d_abort;
    d_ev.drop = d_abort ? d_reason : DROP_NONE;
    d_ev.hdr = d_hdr_q;
    d_ev.res = d_res_q;
    d_ev.charge.budget = d_write ? budget : BUDGET_NONE;
    d_ev.charge.acct = d_acct_q;
    d_ev.members = cell_members;
    d_ev.copy_headroom = cell_headroom;
  end

  // a cell without budget drops the rest of its frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_drop_q <= '0;
    end else if (d_advance) begin
      budget_drop_q[d_idx_q] <= !d_hdr_q.last && (d_no_budget ||
          (!d_hdr_q.first && budget_drop_q[d_idx_q]));
    end
  end

  assign chg_valid_o  = d_advance && d_write;
  assign chg_o.budget = budget;
  assign chg_o.acct   = d_acct_q;

  // copy budgets: taken with the first cell written, returned when the frame is dropped later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_taken_q <= '0;
    end else if (d_advance) begin
      if (d_hdr_q.first) begin
        copy_taken_q[d_idx_q] <= d_write && (copy_accept != '0) && !d_hdr_q.last;
      end else if (d_hdr_q.last) begin
        copy_taken_q[d_idx_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (d_advance && d_hdr_q.first) begin
      copy_members_q[d_idx_q]  <= copy_accept;
      copy_headroom_q[d_idx_q] <= copy_headroom;
    end
  end

  always_comb begin
    copy_o               = '0;
    copy_o.take          = d_advance && d_write && d_hdr_q.first && (copy_accept != '0);
    copy_o.take_members  = copy_accept;
    copy_o.take_headroom = copy_headroom;
    copy_o.ret           = d_advance && d_abort && !d_hdr_q.first && copy_taken_q[d_idx_q];
    copy_o.ret_members   = copy_members_q[d_idx_q];
    copy_o.ret_headroom  = copy_headroom_q[d_idx_q];
    copy_o.chg.lossless  = d_acct_q.lossless;
    copy_o.chg.in_port   = d_acct_q.in_port;
    copy_o.chg.cls       = d_acct_q.cls;
    copy_o.refused       = (d_advance && d_decide) ? (d_members_q & ~copy_accept) : '0;
  end

  // decided cells wait here for a pointer and the write port
  logic out_push;
  logic out_pop;
  logic out_empty;
  logic [OUT_W-1:0] out_data;
  lub_cell_ev_t head_ev;
  logic [CELL_W-1:0] head_data;
  logic head_take;

  assign out_push = d_advance && (d_write || d_abort);

  lub_fifo #(
      .DEPTH(2),
      .WIDTH(OUT_W)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (out_push),
      .push_data_i({d_ev, d_data_q}),
      .full_o     (out_full),
      .pop_i      (out_pop),
      .pop_data_o (out_data),
      .empty_o    (out_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // the full flag is all the stage needs of the occupancy
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign {head_ev, head_data} = out_data;
  assign head_take = !out_empty && !head_ev.abort && alloc_valid_i && wr_ready_i;
  assign out_pop = ev_valid_o;

  assign alloc_take_o = head_take;
  assign wr_valid_o = head_take;
  assign wr_ptr_o = alloc_ptr_i;
  assign wr_data_o = head_data;
  assign ev_valid_o = !out_empty && (head_ev.abort || head_take);

  always_comb begin
    ev_o = head_ev;
    ev_o.ptr = head_ev.abort ? '0 : alloc_ptr_i;
  end

  // a refused lossless copy raises the same interrupt as a dropped lossless frame
  assign lossless_drop_o = (ev_valid_o && ev_o.abort && (ev_o.drop == DROP_BUDGET) &&
      ev_o.charge.acct.lossless) || ((copy_o.refused != '0) && d_acct_q.lossless);

  // handshakes
  `LUB_ASSERT(InPortOfDirection, in_valid_i |-> 32'(in_hdr.port) - PORT_BASE < NUM_IN)
  `LUB_ASSERT(InHeldUntilReady, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_cell_i)
                                && $stable(in_res_i))
  `LUB_ASSERT(TakeOnlyWithGrant, alloc_take_o |-> alloc_valid_i && wr_ready_i)
  `LUB_ASSERT(WriteWithEvent, wr_valid_o == (ev_valid_o && !ev_o.abort))
  `LUB_ASSERT(AbortAtLastCell, ev_valid_o && ev_o.abort |-> ev_o.hdr.last)
  `LUB_ASSERT(WrittenCellCharged, wr_valid_o |-> ev_o.charge.budget != BUDGET_NONE)
  `LUB_ASSERT(AbortNotCharged, ev_valid_o && ev_o.abort |-> ev_o.charge.budget == BUDGET_NONE)

  // budgets by class
  `LUB_ASSERT(LosslessNeverShared,
              chg_valid_o && chg_o.acct.lossless |-> chg_o.budget != BUDGET_SHARED)
  `LUB_ASSERT(
      LossyNeverReserved,
      chg_valid_o && !chg_o.acct.lossless |-> chg_o.budget inside {BUDGET_QMIN, BUDGET_SHARED})
  `LUB_ASSERT(QueueOfDirection, chg_valid_o |-> 32'(chg_o.acct.queue) - QUEUE_BASE < NQ)

  // copies
  `LUB_ASSERT(CopiesOfMembers, (copy_accept & ~d_members_q) == '0)
  `LUB_ASSERT(HeadroomCopiesAccepted, (copy_headroom & ~copy_accept) == '0)
  `LUB_ASSERT(CopiesWithCell, copy_o.take |-> chg_valid_o)
  `LUB_ASSERT(CopiesReturnedOnce, copy_o.ret |-> !copy_o.take)
  if (!MCAST_EN || (DIR != DIR_DL)) begin : g_no_copies
    `LUB_ASSERT(NoCopies, !copy_o.take && (copy_o.refused == '0))
  end

`ifndef SYNTHESIS
  // cells of each port come as whole frames
  logic [NUM_IN-1:0] in_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= '0;
    end else if (accept) begin
      in_frame_q[in_idx] <= !in_hdr.last;
    end
  end

  `LUB_ASSERT(FirstCellStartsFrame, accept |-> in_hdr.first == !in_frame_q[in_idx])
`endif

endmodule
