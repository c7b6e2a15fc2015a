`include "lub_assert.svh"

module lub_qm_copies
  import lub_pkg::*;
#(
    parameter  int unsigned NQ      = NUM_DL_QUEUES,
    parameter  int unsigned SLOTS   = 1024,
    parameter  int unsigned STAMP_W = 16,
    localparam int unsigned NUM_OUT = NQ / NUM_PRIOS,
    localparam int unsigned LQ_W    = $clog2(NQ),
    localparam int unsigned OUT_W   = $clog2(NUM_OUT),
    localparam int unsigned SLOT_W  = $clog2(SLOTS)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // copies of the frame in the outcome stage, queued or parked
    input  logic                                   copy_valid_i,
    input  logic      [  NUM_OUT-1:0]              members_i,
    input  logic      [   PRIO_W-1:0]              cls_i,
    input  lub_ptr_t                               first_i,
    input  lub_copy_t                              chg_i,
    input  logic      [  NUM_OUT-1:0]              headroom_i,
    input  logic                                   park_i,
    input  logic      [   HOLD_W-1:0]              park_hold_i,
    output logic      [  NUM_OUT-1:0]              slot_avail_o,
    // hold release, and holds with parked copies
    input  logic                                   release_i,
    input  logic      [   HOLD_W-1:0]              release_hold_i,
    output logic      [NUM_HOLDS-1:0]              side_used_o,
    // copy lists towards the queue heads
    input  logic      [       NQ-1:0][STAMP_W-1:0] stamp_i,
    output logic      [       NQ-1:0]              avail_o,
    output logic      [       NQ-1:0]              known_o,
    output logic      [       NQ-1:0][ SLOT_W-1:0] next_slot_o,
    output lub_ptr_t  [       NQ-1:0]              next_first_o,
    output logic      [       NQ-1:0][STAMP_W-1:0] next_stamp_o,
    output logic      [       NQ-1:0]              enq_o,
    output lub_cnt_t  [       NQ-1:0]              enq_frames_o,
    output logic                                   enq_single_o,
    output logic      [       NQ-1:0][ SLOT_W-1:0] enq_slot_o,
    input  logic      [       NQ-1:0]              bypass_i,
    input  logic                                   take_i,
    input  logic      [     LQ_W-1:0]              take_queue_i,
    input  logic                                   pop_i,
    input  logic      [     LQ_W-1:0]              pop_queue_i,
    input  logic      [   SLOT_W-1:0]              pop_slot_i,
    // flush, the oldest copy of the queue and all behind it onto the port's discard list
    input  logic                                   flush_i,
    input  logic      [     LQ_W-1:0]              flush_queue_i,
    input  logic                                   splice_valid_i,
    input  logic      [   SLOT_W-1:0]              splice_slot_i,
    input  lub_ptr_t                               splice_first_i,
    // discard lists towards the walker
    output logic      [  NUM_OUT-1:0]              disc_ready_o,
    output lub_ptr_t  [  NUM_OUT-1:0]              disc_first_o,
    input  logic                                   disc_fetch_i,
    input  logic      [    OUT_W-1:0]              disc_port_i,
    output logic                                   disc_idle_o,
    // copy budgets returned as descriptors are freed
    output logic      [  NUM_OUT-1:0]              budget_valid_o,
    output lub_copy_t [  NUM_OUT-1:0]              budget_o
);

  localparam int unsigned COUNT_W = SLOT_W + 1;

  // a link word describes the copy behind the slot that indexes it; a parked copy takes the
  // mark of the copy before it, so that a released side list counts as enqueued at its release
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    lub_ptr_t           first;
    logic [STAMP_W-1:0] stamp;
    logic               inherit;
  } copy_t;

  typedef logic [COUNT_W-1:0] count_t;

  // copy lists of the queues
  count_t [       NQ-1:0]                          count_q;
  count_t [       NQ-1:0]                          count_d;
  logic   [       NQ-1:0][ SLOT_W-1:0]             tail_q;
  logic   [       NQ-1:0][ SLOT_W-1:0]             tail_d;
  logic   [       NQ-1:0]                          known_q;
  logic   [       NQ-1:0]                          known_d;
  copy_t  [       NQ-1:0]                          next_q;
  copy_t  [       NQ-1:0]                          next_d;
  logic                                            pend_valid_q;
  logic   [     LQ_W-1:0]                          pend_queue_q;

  // side lists of the holds, per port
  count_t [NUM_HOLDS-1:0][NUM_OUT-1:0]             side_count_q;
  copy_t  [NUM_HOLDS-1:0][NUM_OUT-1:0]             side_head_q;
  logic   [NUM_HOLDS-1:0][NUM_OUT-1:0][SLOT_W-1:0] side_tail_q;
  logic   [NUM_HOLDS-1:0][ PRIO_W-1:0]             side_cls_q;

  // discard lists of the ports
  logic   [  NUM_OUT-1:0]                          disc_known_q;
  logic   [  NUM_OUT-1:0]                          disc_known_d;
  copy_t  [  NUM_OUT-1:0]                          disc_next_q;
  copy_t  [  NUM_OUT-1:0]                          disc_next_d;
  logic   [  NUM_OUT-1:0][ SLOT_W-1:0]             disc_tail_q;
  logic   [  NUM_OUT-1:0][ SLOT_W-1:0]             disc_tail_d;
  logic   [  NUM_OUT-1:0]                          disc_pend_q;
  logic   [  NUM_OUT-1:0]                          disc_pend_d;

  // per-port memories and slot lists
  logic   [  NUM_OUT-1:0]                          mem_wr;
  logic   [  NUM_OUT-1:0][ SLOT_W-1:0]             mem_wr_slot;
  copy_t  [  NUM_OUT-1:0]                          mem_wr_data;
  logic   [  NUM_OUT-1:0]                          mem_rd;
  logic   [  NUM_OUT-1:0][ SLOT_W-1:0]             mem_rd_slot;
  copy_t  [  NUM_OUT-1:0]                          mem_rd_data;
  logic   [  NUM_OUT-1:0]                          slot_take;
  logic   [  NUM_OUT-1:0][ SLOT_W-1:0]             slot_new;
  logic   [  NUM_OUT-1:0]                          slot_put;
  logic   [  NUM_OUT-1:0][ SLOT_W-1:0]             slot_put_slot;
  copy_t  [  NUM_OUT-1:0]                          copy_new;

  // parked copies of one hold share a class, so a copy of another class goes to its queue
  logic                                            side_fits;
  logic                                            copy_park;
  logic                                            copy_enq;

  always_comb begin
    for (int h = 0; h < int'(NUM_HOLDS); h++) begin
      side_used_o[h] = 1'b0;
      for (int p = 0; p < int'(NUM_OUT); p++) begin
        side_used_o[h] |= (side_count_q[h][p] != '0);
      end
    end
  end

  assign side_fits = !side_used_o[park_hold_i] || (side_cls_q[park_hold_i] == cls_i);
  assign copy_park = copy_valid_i && park_i && side_fits;
  assign copy_enq  = copy_valid_i && !copy_park;

  always_comb begin
    for (int p = 0; p < int'(NUM_OUT); p++) begin
      slot_take[p] = copy_valid_i && members_i[p];
      copy_new[p] = '{
          slot: slot_new[p],
          first: first_i,
          stamp: stamp_i[LQ_W'(p*NUM_PRIOS)+LQ_W'(cls_i)],
          inherit: copy_park
      };
    end
  end

  // additions to the queue lists: the outcome's copies, or a released side list
  logic [NQ-1:0] adding;
  copy_t [NQ-1:0] add_head;
  logic [NQ-1:0][SLOT_W-1:0] add_tail;
  count_t [NQ-1:0] add_frames;

  always_comb begin
    for (int q = 0; q < int'(NQ); q++) begin
      logic [OUT_W-1:0] p;
      logic [PRIO_W-1:0] c;
      logic enq_one;
      logic rel_add;
      p = OUT_W'(q / NUM_PRIOS);
      c = PRIO_W'(q % NUM_PRIOS);
      enq_one = copy_enq && members_i[p] && (cls_i == c);
      rel_add = release_i && (side_count_q[release_hold_i][p] != '0)
          && (side_cls_q[release_hold_i] == c);
      adding[q] = enq_one || rel_add;
      add_head[q] = copy_new[p];
      if (!enq_one) begin
        add_head[q] = side_head_q[release_hold_i][p];
        add_head[q].stamp = stamp_i[q];
        add_head[q].inherit = 1'b0;
      end
      add_tail[q]   = enq_one ? slot_new[p] : side_tail_q[release_hold_i][p];
      add_frames[q] = enq_one ? count_t'(1) : side_count_q[release_hold_i][p];
      enq_slot_o[q] = slot_new[p];
    end
  end

  assign enq_o        = adding;
  assign enq_single_o = copy_enq;

  always_comb begin
    for (int q = 0; q < int'(NQ); q++) begin
      enq_frames_o[q] = lub_cnt_t'(add_frames[q]);
    end
  end

  // queue list update
  logic [NQ-1:0] pending;
  logic [NQ-1:0] none;
  logic          take_last;

  assign take_last = (next_q[take_queue_i].slot == tail_q[take_queue_i]);

  always_comb begin
    for (int q = 0; q < int'(NQ); q++) begin
      pending[q] = pend_valid_q && (pend_queue_q == LQ_W'(q));
      none[q]    = !known_q[q] && !pending[q];
    end
  end

  always_comb begin
    count_d = count_q;
    tail_d  = tail_q;
    known_d = known_q;
    next_d  = next_q;
    for (int q = 0; q < int'(NQ); q++) begin
      logic take;
      take = take_i && (take_queue_i == LQ_W'(q));

      if (take) begin
        known_d[q] = 1'b0;
      end
      if (pending[q]) begin
        known_d[q] = 1'b1;
        next_d[q]  = mem_rd_data[OUT_W'(q/NUM_PRIOS)];
        if (next_d[q].inherit) begin
          next_d[q].stamp   = next_q[q].stamp;
          next_d[q].inherit = 1'b0;
        end
      end
      if (adding[q] && !bypass_i[q] && (none[q] || (take && take_last))) begin
        known_d[q] = 1'b1;
        next_d[q]  = add_head[q];
      end

      if (adding[q]) begin
        tail_d[q]  = add_tail[q];
        count_d[q] = count_q[q] + add_frames[q];
      end
      if (pop_i && (pop_queue_i == LQ_W'(q))) begin
        count_d[q] = count_d[q] - count_t'(1);
      end
      if (flush_i && (flush_queue_i == LQ_W'(q))) begin
        count_d[q] = '0;
        known_d[q] = 1'b0;
      end
    end
  end

  assign avail_o = ~none;
  assign known_o = known_q;

  always_comb begin
    for (int q = 0; q < int'(NQ); q++) begin
      next_slot_o[q]  = next_q[q].slot;
      next_first_o[q] = next_q[q].first;
      next_stamp_o[q] = next_q[q].stamp;
    end
  end

  // discard lists, fed by flushes and fetched by the walker
  logic [  OUT_W-1:0] flush_port;
  logic [NUM_OUT-1:0] disc_none;
  logic [NUM_OUT-1:0] disc_fetch;
  logic [NUM_OUT-1:0] disc_append;
  logic [NUM_OUT-1:0] disc_fetch_last;

  assign flush_port = OUT_W'(flush_queue_i >> PRIO_W);

  always_comb begin
    disc_known_d = disc_known_q;
    disc_next_d  = disc_next_q;
    disc_tail_d  = disc_tail_q;
    for (int p = 0; p < int'(NUM_OUT); p++) begin
      disc_none[p]       = !disc_known_q[p] && !disc_pend_q[p];
      disc_fetch[p]      = disc_fetch_i && (disc_port_i == OUT_W'(p));
      disc_append[p]     = flush_i && splice_valid_i && (flush_port == OUT_W'(p));
      disc_fetch_last[p] = (disc_next_q[p].slot == disc_tail_q[p]);
      disc_pend_d[p]     = disc_fetch[p] && !disc_fetch_last[p];

      if (disc_fetch[p]) begin
        disc_known_d[p] = 1'b0;
      end
      if (disc_pend_q[p]) begin
        disc_known_d[p] = 1'b1;
        disc_next_d[p]  = mem_rd_data[p];
      end
      if (disc_append[p]) begin
        disc_tail_d[p] = tail_q[flush_queue_i];
        if (disc_none[p] || (disc_fetch[p] && disc_fetch_last[p])) begin
          disc_known_d[p] = 1'b1;
          disc_next_d[p]  = '{slot: splice_slot_i, first: splice_first_i, stamp: '0, inherit: 1'b0};
        end
      end
    end
  end

  // slots of popped copies and of fetched discards; a fetched slot waits out a pop to its port
  logic                           pop_free_q;
  logic [  OUT_W-1:0]             pop_free_port_q;
  logic [ SLOT_W-1:0]             pop_free_slot_q;
  logic [NUM_OUT-1:0]             wait_q;
  logic [NUM_OUT-1:0][SLOT_W-1:0] wait_slot_q;
  logic [NUM_OUT-1:0]             pop_free;

  always_comb begin
    for (int p = 0; p < int'(NUM_OUT); p++) begin
      pop_free[p]      = pop_free_q && (pop_free_port_q == OUT_W'(p));
      slot_put[p]      = pop_free[p] || wait_q[p];
      slot_put_slot[p] = pop_free[p] ? pop_free_slot_q : wait_slot_q[p];
      disc_ready_o[p]  = disc_known_q[p] && !wait_q[p];
      disc_first_o[p]  = disc_next_q[p].first;
    end
  end

  assign disc_idle_o = (disc_none == '1);

  // memory ports: one write and one read per port and cycle
  logic [OUT_W-1:0] take_port;

  assign take_port = OUT_W'(take_queue_i >> PRIO_W);

  always_comb begin
    for (int p = 0; p < int'(NUM_OUT); p++) begin
      logic [LQ_W-1:0] q_enq;
      logic [LQ_W-1:0] q_rel;
      q_enq          = LQ_W'(p * NUM_PRIOS) + LQ_W'(cls_i);
      q_rel          = LQ_W'(p * NUM_PRIOS) + LQ_W'(side_cls_q[release_hold_i]);
      mem_wr[p]      = 1'b0;
      mem_wr_slot[p] = tail_q[q_enq];
      mem_wr_data[p] = copy_new[p];
      if (copy_enq && members_i[p] && (count_q[q_enq] != '0)) begin
        mem_wr[p] = 1'b1;
      end
      if (copy_park && members_i[p] && (side_count_q[park_hold_i][p] != '0)) begin
        mem_wr[p]      = 1'b1;
        mem_wr_slot[p] = side_tail_q[park_hold_i][p];
      end
      if (release_i && (side_count_q[release_hold_i][p] != '0) && (count_q[q_rel] != '0)) begin
        mem_wr[p]      = 1'b1;
        mem_wr_slot[p] = tail_q[q_rel];
        mem_wr_data[p] = add_head[q_rel];
      end
      // the link is written also when the walker takes the last entry in this cycle, since that
      // slot is then freed, which keeps the walker's fetch off the write
      if (disc_append[p] && !disc_none[p]) begin
        mem_wr[p]      = 1'b1;
        mem_wr_slot[p] = disc_tail_q[p];
        mem_wr_data[p] = '{slot: splice_slot_i, first: splice_first_i, stamp: '0, inherit: 1'b0};
      end

      mem_rd[p]      = (take_i && (take_port == OUT_W'(p))) || disc_fetch[p];
      mem_rd_slot[p] = disc_fetch[p] ? disc_next_q[p].slot : next_q[take_queue_i].slot;
    end
  end

  // budget of each copy by descriptor, read back when the descriptor is freed
  logic [NUM_OUT-1:0] budget_rd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_rd_q <= '0;
    end else begin
      budget_rd_q <= slot_put;
    end
  end

  assign budget_valid_o = budget_rd_q;

  for (genvar p = 0; p < int'(NUM_OUT); p++) begin : g_port
    lub_copy_t budget_new;

    always_comb begin
      budget_new = chg_i;
      budget_new.headroom = headroom_i[p];
    end

    lub_ram_1r1w #(
        .DEPTH(SLOTS),
        .WIDTH($bits(lub_copy_t))
    ) u_budgets (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (slot_take[p]),
        .wr_addr_i(slot_new[p]),
        .wr_data_i(budget_new),
        .rd_en_i  (slot_put[p]),
        .rd_addr_i(slot_put_slot[p]),
        .rd_data_o(budget_o[p])
    );

    lub_ram_1r1w #(
        .DEPTH(SLOTS),
        .WIDTH($bits(copy_t))
    ) u_links (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (mem_wr[p]),
        .wr_addr_i(mem_wr_slot[p]),
        .wr_data_i(mem_wr_data[p]),
        .rd_en_i  (mem_rd[p]),
        .rd_addr_i(mem_rd_slot[p]),
        .rd_data_o(mem_rd_data[p])
    );

    lub_qm_slots #(
        .SLOTS(SLOTS)
    ) u_slots (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .take_i     (slot_take[p]),
        .take_slot_o(slot_new[p]),
        .avail_o    (slot_avail_o[p]),
        .put_i      (slot_put[p]),
        .put_slot_i (slot_put_slot[p])
    );
  end

  // registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      known_q      <= '0;
      pend_valid_q <= 1'b0;
      side_count_q <= '0;
      disc_known_q <= '0;
      disc_pend_q  <= '0;
      pop_free_q   <= 1'b0;
      wait_q       <= '0;
    end else begin
      count_q      <= count_d;
      known_q      <= known_d;
      pend_valid_q <= take_i && !take_last && !(flush_i && (flush_queue_i == take_queue_i));
      disc_known_q <= disc_known_d;
      disc_pend_q  <= disc_pend_d;
      pop_free_q   <= pop_i;
      for (int p = 0; p < int'(NUM_OUT); p++) begin
        if (disc_fetch[p]) begin
          wait_q[p] <= 1'b1;
        end else if (!pop_free[p]) begin
          wait_q[p] <= 1'b0;
        end
      end
      for (int h = 0; h < int'(NUM_HOLDS); h++) begin
        for (int p = 0; p < int'(NUM_OUT); p++) begin
          if (copy_park && (park_hold_i == HOLD_W'(h)) && members_i[p]) begin
            side_count_q[h][p] <= side_count_q[h][p] + count_t'(1);
          end
          if (release_i && (release_hold_i == HOLD_W'(h))) begin
            side_count_q[h][p] <= '0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    tail_q      <= tail_d;
    next_q      <= next_d;
    disc_next_q <= disc_next_d;
    disc_tail_q <= disc_tail_d;
    if (take_i) begin
      pend_queue_q <= take_queue_i;
    end
    if (pop_i) begin
      pop_free_port_q <= OUT_W'(pop_queue_i >> PRIO_W);
      pop_free_slot_q <= pop_slot_i;
    end
    for (int p = 0; p < int'(NUM_OUT); p++) begin
      if (disc_fetch[p]) begin
        wait_slot_q[p] <= disc_next_q[p].slot;
      end
    end
    for (int h = 0; h < int'(NUM_HOLDS); h++) begin
      if (copy_park && (park_hold_i == HOLD_W'(h)) && !side_used_o[h]) begin
        side_cls_q[h] <= cls_i;
      end
      for (int p = 0; p < int'(NUM_OUT); p++) begin
        if (copy_park && (park_hold_i == HOLD_W'(h)) && members_i[p]) begin
          side_tail_q[h][p] <= slot_new[p];
          if (side_count_q[h][p] == '0) begin
            side_head_q[h][p] <= copy_new[p];
          end
        end
      end
    end
  end

  `LUB_ASSERT(OneListWriter, $onehot0({copy_valid_i, release_i, flush_i}))
  `LUB_ASSERT(TakeOfKnown, take_i |-> known_q[take_queue_i])
  `LUB_ASSERT(TakeNotWithFetch, !(take_i && disc_fetch[take_port]))
  `LUB_ASSERT(FetchOfReady, disc_fetch_i |-> disc_ready_o[disc_port_i])
  `LUB_ASSERT(PopOfCopy, pop_i |-> (count_q[pop_queue_i] != '0))
  `LUB_ASSERT(CopiesHaveMembers, copy_valid_i |-> (members_i != '0))
  `LUB_ASSERT(CopiesOfDownlink, copy_valid_i |-> port_is_du(chg_i.in_port))
  `LUB_ASSERT(HeadroomOfMembers, copy_valid_i |-> (headroom_i & ~members_i) == '0)
  `LUB_ASSERT(BypassOfOne, (bypass_i & ~adding) == '0 && (bypass_i == '0 || copy_enq))
  `LUB_ASSERT(SpliceWithFlush, splice_valid_i |-> flush_i)
  `LUB_ASSERT(FlushedCopiesExist, flush_i && splice_valid_i |-> (count_q[flush_queue_i] != '0))

endmodule
