`include "lub_assert.svh"

module lub_qm_queues
  import lub_pkg::*;
#(
    parameter  int unsigned NQ      = NUM_UL_QUEUES,
    parameter  bit          COPIES  = 1'b0,
    parameter  int unsigned SLOTS   = 1024,
    parameter  int unsigned STAMP_W = 16,
    localparam int unsigned LQ_W    = $clog2(NQ),
    localparam int unsigned SLOT_W  = $clog2(SLOTS)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // enqueue of one frame with its descriptor, or of a linked segment
    input  logic                                 enq_valid_i,
    input  logic       [  LQ_W-1:0]              enq_queue_i,
    input  lub_frame_t                           enq_frame_i,
    input  logic                                 enq_has_desc_i,
    input  lub_ptr_t                             enq_tail_i,
    input  lub_cnt_t                             enq_frames_i,
    // copy lists: the next copy of each, and copies added
    input  logic       [    NQ-1:0]              copy_avail_i,
    input  logic       [    NQ-1:0]              copy_known_i,
    input  logic       [    NQ-1:0][ SLOT_W-1:0] copy_slot_i,
    input  lub_ptr_t   [    NQ-1:0]              copy_first_i,
    input  logic       [    NQ-1:0][STAMP_W-1:0] copy_stamp_i,
    input  logic       [    NQ-1:0]              copy_enq_i,
    input  lub_cnt_t   [    NQ-1:0]              copy_enq_frames_i,
    input  logic                                 copy_enq_single_i,
    input  logic       [    NQ-1:0][ SLOT_W-1:0] copy_enq_slot_i,
    input  lub_frame_t                           copy_frame_i,
    output logic       [    NQ-1:0]              copy_bypass_o,
    output logic                                 copy_take_o,
    output logic       [  LQ_W-1:0]              copy_take_queue_o,
    output logic                                 copy_pop_o,
    output logic       [SLOT_W-1:0]              copy_pop_slot_o,
    output logic                                 copy_splice_valid_o,
    output logic       [SLOT_W-1:0]              copy_splice_slot_o,
    output lub_ptr_t                             copy_splice_first_o,
    // unicast frames enqueued per queue, the order mark of a new copy
    output logic       [    NQ-1:0][STAMP_W-1:0] stamp_o,
    // heads and pops
    output logic       [    NQ-1:0]              head_valid_o,
    output lub_frame_t [    NQ-1:0]              head_o,
    input  logic                                 pop_valid_i,
    input  logic       [  LQ_W-1:0]              pop_queue_i,
    // flush, spliced onto the discard list
    input  logic                                 flush_i,
    input  logic       [  LQ_W-1:0]              flush_queue_i,
    output logic                                 splice_valid_o,
    output lub_ptr_t                             splice_head_o,
    output lub_ptr_t                             splice_tail_o,
    // head refill reads of the descriptor and frame-link memories
    output logic                                 rd_valid_o,
    output lub_ptr_t                             rd_ptr_o,
    input  lub_desc_t                            desc_rd_i,
    input  lub_ptr_t                             link_rd_i,
    // frame-link write
    output logic                                 link_wr_valid_o,
    output lub_ptr_t                             link_wr_ptr_o,
    output lub_ptr_t                             link_wr_next_o,
    // counts
    output logic       [    NQ-1:0][       15:0] enq_frames_o,
    output logic       [    NQ-1:0][       15:0] deq_frames_o,
    output logic       [    NQ-1:0][       15:0] queue_frames_o
);

  // copy inputs, constant without multicast
  logic [NQ-1:0] copy_avail;
  logic [NQ-1:0] copy_known;
  logic [NQ-1:0] copy_enq;

  assign copy_avail = COPIES ? copy_avail_i : '0;
  assign copy_known = COPIES ? copy_known_i : '0;
  assign copy_enq   = COPIES ? copy_enq_i : '0;

  // a unicast frame numbered below a copy's mark was enqueued before that copy
  function automatic logic stamp_before(logic [STAMP_W-1:0] a, logic [STAMP_W-1:0] b);
    logic [STAMP_W-1:0] diff;
    diff = b - a;
    return (diff != '0) && !diff[STAMP_W-1];
  endfunction

  // list state
  lub_cnt_t   [    NQ-1:0]              frames_q;
  lub_cnt_t   [    NQ-1:0]              frames_d;
  lub_ptr_t   [    NQ-1:0]              tail_q;
  lub_ptr_t   [    NQ-1:0]              tail_d;
  logic       [    NQ-1:0]              known_q;
  logic       [    NQ-1:0]              known_d;
  lub_ptr_t   [    NQ-1:0]              next_q;
  lub_ptr_t   [    NQ-1:0]              next_d;
  logic       [    NQ-1:0][       15:0] enq_count_q;
  logic       [    NQ-1:0][       15:0] enq_count_d;
  logic       [    NQ-1:0][       15:0] deq_count_q;
  logic       [    NQ-1:0][       15:0] deq_count_d;
  lub_cnt_t   [    NQ-1:0]              unicast_q;
  lub_cnt_t   [    NQ-1:0]              unicast_d;
  logic       [    NQ-1:0][STAMP_W-1:0] listed_q;
  logic       [    NQ-1:0][STAMP_W-1:0] listed_d;
  logic       [    NQ-1:0][STAMP_W-1:0] taken_q;
  logic       [    NQ-1:0][STAMP_W-1:0] taken_d;

  // head and look-ahead registers, with the copy slot of a copy
  logic       [    NQ-1:0]              head_valid_q;
  logic       [    NQ-1:0]              head_valid_d;
  lub_frame_t [    NQ-1:0]              head_q;
  lub_frame_t [    NQ-1:0]              head_d;
  logic       [    NQ-1:0][ SLOT_W-1:0] head_slot_q;
  logic       [    NQ-1:0][ SLOT_W-1:0] head_slot_d;
  logic       [    NQ-1:0]              look_valid_q;
  logic       [    NQ-1:0]              look_valid_d;
  lub_frame_t [    NQ-1:0]              look_q;
  lub_frame_t [    NQ-1:0]              look_d;
  logic       [    NQ-1:0][ SLOT_W-1:0] look_slot_q;
  logic       [    NQ-1:0][ SLOT_W-1:0] look_slot_d;

  // refill in flight, one per cycle for all queues, with its queue kept one-hot
  logic       [    NQ-1:0]              inflight_q;
  logic       [    NQ-1:0]              pending_q;
  lub_ptr_t                             refill_ptr_q;
  logic                                 refill_copy_q;
  logic       [SLOT_W-1:0]              refill_slot_q;

  // refill requests, the older of the two list heads first
  logic       [    NQ-1:0]              inflight;
  logic       [    NQ-1:0]              pending;
  logic       [    NQ-1:0]              listed;
  logic       [    NQ-1:0]              copy_first;
  logic       [    NQ-1:0]              unicast_first;
  logic       [    NQ-1:0]              request;
  logic       [    NQ-1:0]              urgent;
  logic       [  LQ_W-1:0]              urgent_idx;
  logic                                 urgent_any;
  logic       [  LQ_W-1:0]              normal_idx;
  logic                                 normal_any;
  logic       [    NQ-1:0]              urgent_gnt;
  logic       [    NQ-1:0]              normal_gnt;
  logic       [    NQ-1:0]              issue_gnt;
  logic                                 issue;
  logic       [  LQ_W-1:0]              issue_queue;
  logic                                 issue_copy;
  lub_ptr_t                             issue_ptr;

  // a queue asks with a known next frame or copy; the mark comparison that picks the list runs
  // beside the arbiters to keep it off their path, and a grant to a queue whose older list head
  // is still being read issues nothing
  always_comb begin
    for (int q = 0; q < int'(NQ); q++) begin
      logic room;
      inflight[q] = inflight_q[q];
      pending[q] = pending_q[q];
      listed[q] = known_q[q] || pending[q];
      room = !look_valid_q[q] && !(head_valid_q[q] && inflight[q]);
      request[q] = room && (known_q[q] || copy_known[q]);
      urgent[q] = request[q] && !head_valid_q[q] && !inflight[q];
    end
  end

  // while the next copy is read, the mark of the copy before it stands in as a lower bound,
  // since marks never decrease along a copy list
  always_comb begin
    for (int q = 0; q < int'(NQ); q++) begin
      logic unicast_older;
      unicast_older = stamp_before(taken_q[q], copy_stamp_i[q]);
      copy_first[q] = copy_known[q] && (!listed[q] || !unicast_older);
      unicast_first[q] = known_q[q] && (!copy_avail[q] || unicast_older);
    end
  end

  // empty heads first
  lub_rr_arb #(
      .N(NQ)
  ) u_urgent_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (urgent),
      .advance_i  (urgent_any),
      .gnt_o      (urgent_gnt),
      .gnt_idx_o  (urgent_idx),
      .gnt_valid_o(urgent_any)
  );

  lub_rr_arb #(
      .N(NQ)
  ) u_normal_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (request),
      .advance_i  (normal_any && !urgent_any),
      .gnt_o      (normal_gnt),
      .gnt_idx_o  (normal_idx),
      .gnt_valid_o(normal_any)
  );

  assign issue_queue = urgent_any ? urgent_idx : normal_idx;
  assign issue             = (urgent_any || normal_any)
      && (copy_first[issue_queue] || unicast_first[issue_queue]);
  assign issue_copy = copy_first[issue_queue];
  assign issue_ptr = issue_copy ? copy_first_i[issue_queue] : next_q[issue_queue];

  assign rd_valid_o = issue;
  assign rd_ptr_o = issue_ptr;
  assign copy_take_o = issue && issue_copy;
  assign copy_take_queue_o = issue_queue;

  assign issue_gnt = urgent_any ? urgent_gnt : normal_gnt;

  // per queue, the grant alone tells whether the queue issues and from which list, which keeps
  // the index of the grant off the queue state
  logic [NQ-1:0] issue_any;
  logic [NQ-1:0] issue_unicast;

  always_comb begin
    for (int q = 0; q < int'(NQ); q++) begin
      issue_any[q]     = issue_gnt[q] && (copy_first[q] || unicast_first[q]);
      issue_unicast[q] = issue_gnt[q] && unicast_first[q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      pending_q  <= '0;
    end else begin
      for (int q = 0; q < int'(NQ); q++) begin
        inflight_q[q] <= issue_any[q] && !(flush_i && (flush_queue_i == LQ_W'(q)));
        pending_q[q]  <= issue_unicast[q] && !(flush_i && (flush_queue_i == LQ_W'(q)))
            && (next_q[q] != tail_q[q]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      refill_ptr_q  <= issue_ptr;
      refill_copy_q <= issue_copy;
      refill_slot_q <= copy_slot_i[issue_queue];
    end
  end

  // a frame or a copy enqueued into a queue with nothing else to fetch goes straight to the
  // head registers
  logic [NQ-1:0] clear;
  logic [NQ-1:0] bypass;

  always_comb begin
    for (int q = 0; q < int'(NQ); q++) begin
      logic enq;
      enq = enq_valid_i && (enq_queue_i == LQ_W'(q));
      clear[q] = !listed[q] && !copy_avail[q] && !inflight[q] && !look_valid_q[q];
      bypass[q] = enq && enq_has_desc_i && clear[q] && !copy_enq[q];
      copy_bypass_o[q] = copy_enq[q] && copy_enq_single_i && clear[q] && !enq;
    end
  end

  // per-queue update
  always_comb begin
    frames_d     = frames_q;
    tail_d       = tail_q;
    known_d      = known_q;
    next_d       = next_q;
    enq_count_d  = enq_count_q;
    deq_count_d  = deq_count_q;
    unicast_d    = unicast_q;
    listed_d     = listed_q;
    taken_d      = taken_q;
    head_valid_d = head_valid_q;
    head_d       = head_q;
    head_slot_d  = head_slot_q;
    look_valid_d = look_valid_q;
    look_d       = look_q;
    look_slot_d  = look_slot_q;

    for (int q = 0; q < int'(NQ); q++) begin
      logic pop;
      logic flush;
      logic enq;
      logic issued;
      logic none;
      logic add;
      lub_frame_t add_frame;
      logic [SLOT_W-1:0] add_slot;
      lub_cnt_t enq_add;
      lub_cnt_t copy_add;

      pop       = pop_valid_i && (pop_queue_i == LQ_W'(q));
      flush     = flush_i && (flush_queue_i == LQ_W'(q));
      enq       = enq_valid_i && (enq_queue_i == LQ_W'(q));
      issued    = issue_unicast[q];
      none      = !listed[q];
      add       = inflight[q] || bypass[q] || copy_bypass_o[q];
      add_frame = copy_frame_i;
      add_slot  = copy_enq_slot_i[q];
      if (inflight[q]) begin
        add_frame = '{first: refill_ptr_q, desc: desc_rd_i};
        add_slot  = refill_slot_q;
      end else if (bypass[q]) begin
        add_frame = enq_frame_i;
      end

      // heads: pop, then append the refill or the bypassed frame
      if (pop) begin
        head_d[q]       = look_q[q];
        head_slot_d[q]  = look_slot_q[q];
        head_valid_d[q] = look_valid_q[q];
        look_valid_d[q] = 1'b0;
      end
      if (add) begin
        if (!head_valid_d[q]) begin
          head_valid_d[q] = 1'b1;
          head_d[q]       = add_frame;
          head_slot_d[q]  = add_slot;
        end else begin
          look_valid_d[q] = 1'b1;
          look_d[q]       = add_frame;
          look_slot_d[q]  = add_slot;
        end
      end

      // next unicast frame to fetch; a frame fetched while it is the tail has no link yet, so
      // a frame enqueued in that cycle becomes the next directly
      if (issued) begin
        known_d[q] = 1'b0;
      end
      if (pending[q]) begin
        known_d[q] = 1'b1;
        next_d[q]  = link_rd_i;
      end
      if (enq && !bypass[q] && (none || (issued && (next_q[q] == tail_q[q])))) begin
        known_d[q] = 1'b1;
        next_d[q]  = enq_frame_i.first;
      end
      if (issued || bypass[q]) begin
        taken_d[q] = taken_q[q] + STAMP_W'(1);
      end

      // tail and counts, each count one sum of all its terms
      enq_add  = enq ? enq_frames_i : '0;
      copy_add = copy_enq[q] ? copy_enq_frames_i[q] : '0;
      if (enq) begin
        tail_d[q] = enq_tail_i;
      end
      enq_count_d[q] = enq_count_q[q] + 16'(enq_add) + 16'(copy_add);
      frames_d[q] = frames_q[q] + enq_add + copy_add - lub_cnt_t'(pop);
      unicast_d[q] = unicast_q[q] + enq_add - lub_cnt_t'(pop && !head_q[q].desc.mcast);
      listed_d[q] = listed_q[q] + STAMP_W'(enq_add);
      if (pop) begin
        deq_count_d[q] = deq_count_q[q] + 16'd1;
      end

      // flush takes every frame present at the start of the cycle
      if (flush) begin
        frames_d[q]     = '0;
        unicast_d[q]    = '0;
        known_d[q]      = 1'b0;
        head_valid_d[q] = 1'b0;
        look_valid_d[q] = 1'b0;
        taken_d[q]      = listed_q[q];
        deq_count_d[q]  = deq_count_q[q] + 16'(frames_q[q]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frames_q     <= '0;
      known_q      <= '0;
      enq_count_q  <= '0;
      deq_count_q  <= '0;
      unicast_q    <= '0;
      listed_q     <= '0;
      taken_q      <= '0;
      head_valid_q <= '0;
      look_valid_q <= '0;
    end else begin
      frames_q     <= frames_d;
      known_q      <= known_d;
      enq_count_q  <= enq_count_d;
      deq_count_q  <= deq_count_d;
      unicast_q    <= unicast_d;
      listed_q     <= listed_d;
      taken_q      <= taken_d;
      head_valid_q <= head_valid_d;
      look_valid_q <= look_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    tail_q      <= tail_d;
    next_q      <= next_d;
    head_q      <= head_d;
    head_slot_q <= head_slot_d;
    look_q      <= look_d;
    look_slot_q <= look_slot_d;
  end

  // append behind the tail, also when the frame bypasses into the head registers, since a
  // flush splices the list from its oldest frame and needs every link
  assign link_wr_valid_o = enq_valid_i && (unicast_q[enq_queue_i] != '0);
  assign link_wr_ptr_o   = tail_q[enq_queue_i];
  assign link_wr_next_o  = enq_frame_i.first;

  // splice: the oldest frame and the oldest copy that stay, each with the rest of its list
  logic       flush_popped;
  lub_frame_t flush_head;
  lub_frame_t flush_look;
  logic       head_stays;
  logic       look_stays;
  logic       head_unicast;
  logic       look_unicast;
  logic       fly_unicast;
  logic       head_copy;
  logic       look_copy;
  logic       fly_copy;

  assign flush_popped = pop_valid_i && (pop_queue_i == flush_queue_i);
  assign flush_head   = head_q[flush_queue_i];
  assign flush_look   = look_q[flush_queue_i];
  assign head_stays   = head_valid_q[flush_queue_i] && !flush_popped;
  assign look_stays   = look_valid_q[flush_queue_i];
  assign head_unicast = head_stays && !flush_head.desc.mcast;
  assign look_unicast = look_stays && !flush_look.desc.mcast;
  assign fly_unicast  = inflight[flush_queue_i] && !refill_copy_q;
  assign head_copy    = head_stays && flush_head.desc.mcast;
  assign look_copy    = look_stays && flush_look.desc.mcast;
  assign fly_copy     = inflight[flush_queue_i] && refill_copy_q;

  always_comb begin
    splice_head_o = next_q[flush_queue_i];
    if (fly_unicast) begin
      splice_head_o = refill_ptr_q;
    end
    if (look_unicast) begin
      splice_head_o = flush_look.first;
    end
    if (head_unicast) begin
      splice_head_o = flush_head.first;
    end
  end

  assign splice_valid_o = flush_i && (head_unicast || look_unicast || fly_unicast
      || known_q[flush_queue_i]);
  assign splice_tail_o = tail_q[flush_queue_i];

  always_comb begin
    copy_splice_slot_o  = copy_slot_i[flush_queue_i];
    copy_splice_first_o = copy_first_i[flush_queue_i];
    if (fly_copy) begin
      copy_splice_slot_o  = refill_slot_q;
      copy_splice_first_o = refill_ptr_q;
    end
    if (look_copy) begin
      copy_splice_slot_o  = look_slot_q[flush_queue_i];
      copy_splice_first_o = flush_look.first;
    end
    if (head_copy) begin
      copy_splice_slot_o  = head_slot_q[flush_queue_i];
      copy_splice_first_o = flush_head.first;
    end
  end

  assign copy_splice_valid_o = flush_i && (head_copy || look_copy || fly_copy
      || copy_known[flush_queue_i]);

  // pops of copies give their slot back
  assign copy_pop_o = pop_valid_i && head_q[pop_queue_i].desc.mcast;
  assign copy_pop_slot_o = head_slot_q[pop_queue_i];

  // outputs
  assign head_valid_o = head_valid_q;
  assign head_o = head_q;
  assign enq_frames_o = enq_count_q;
  assign deq_frames_o = deq_count_q;
  assign stamp_o = listed_q;

  always_comb begin
    for (int q = 0; q < int'(NQ); q++) begin
      queue_frames_o[q] = 16'(frames_q[q]);
    end
  end

  `LUB_ASSERT(PopHasHead, pop_valid_i |-> head_valid_q[pop_queue_i])
  `LUB_ASSERT(FlushNotWithEnqueue, !(flush_i && (enq_valid_i || (copy_enq != '0))))
  `LUB_ASSERT(LookBehindHead, (look_valid_q & ~head_valid_q) == '0)
  `LUB_ASSERT(IssueGrantMatchesQueue, issue |-> issue_gnt == (NQ'(1) << issue_queue))
  `LUB_ASSERT(IssueOfGrant, issue_any == (issue ? issue_gnt : '0))
  `LUB_ASSERT(UnicastIssueOfGrant, issue_unicast == ((issue && !issue_copy) ? issue_gnt : '0))
  `LUB_ASSERT(OneRefillInFlight, $onehot0(inflight_q))
  `LUB_ASSERT(PendingIsInFlight, (pending_q & ~inflight_q) == '0)
  `LUB_ASSERT(RefillIntoRoom,
              (inflight_q & look_valid_q & ~(NQ'(pop_valid_i) << pop_queue_i)) == '0)
  `LUB_ASSERT(
      SpliceMatchesCount,
      flush_i |-> splice_valid_o == (unicast_q[flush_queue_i] != lub_cnt_t'(flush_popped && !flush_head.desc.mcast)))
  `LUB_ASSERT(EmptyHasNoHead, (frames_q[pop_queue_i] == '0) |-> !head_valid_q[pop_queue_i])
  `LUB_ASSERT(UnicastWithinFrames, (unicast_q[pop_queue_i] <= frames_q[pop_queue_i]))
  `LUB_ASSERT(EnqueueCountFits,
              enq_valid_i |-> (frames_q[enq_queue_i] + enq_frames_i >= frames_q[enq_queue_i]))
  `LUB_ASSERT(
      DescriptorWithOneFrame,
      enq_valid_i && enq_has_desc_i |-> (enq_frames_i == 1) && (enq_tail_i == enq_frame_i.first))
  `LUB_ASSERT(CopyOnlyWithCopies, COPIES || !(copy_pop_o || copy_take_o))
  `LUB_ASSERT(OneOfTwoFirst, (copy_first & unicast_first) == '0)

endmodule
