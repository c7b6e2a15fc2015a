`include "lub_assert.svh"

module lub_qm_queues
  import lub_pkg::*;
#(
    parameter  int unsigned NQ   = NUM_UL_QUEUES,
    localparam int unsigned LQ_W = $clog2(NQ)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // enqueue of one frame with its descriptor, or of a linked segment
    input  logic                        enq_valid_i,
    input  logic       [LQ_W-1:0]       enq_queue_i,
    input  lub_frame_t                  enq_frame_i,
    input  logic                        enq_has_desc_i,
    input  lub_ptr_t                    enq_tail_i,
    input  lub_cnt_t                    enq_frames_i,
    // heads and pops
    output logic       [  NQ-1:0]       head_valid_o,
    output lub_frame_t [  NQ-1:0]       head_o,
    input  logic                        pop_valid_i,
    input  logic       [LQ_W-1:0]       pop_queue_i,
    // flush, spliced onto the discard list
    input  logic                        flush_i,
    input  logic       [LQ_W-1:0]       flush_queue_i,
    output logic                        splice_valid_o,
    output lub_ptr_t                    splice_head_o,
    output lub_ptr_t                    splice_tail_o,
    // head refill reads of the descriptor and frame-link memories
    output logic                        rd_valid_o,
    output lub_ptr_t                    rd_ptr_o,
    input  lub_desc_t                   desc_rd_i,
    input  lub_ptr_t                    link_rd_i,
    // frame-link write
    output logic                        link_wr_valid_o,
    output lub_ptr_t                    link_wr_ptr_o,
    output lub_ptr_t                    link_wr_next_o,
    // counts
    output logic       [  NQ-1:0][15:0] enq_frames_o,
    output logic       [  NQ-1:0][15:0] deq_frames_o,
    output logic       [  NQ-1:0][15:0] queue_frames_o
);

  // list state
  lub_cnt_t   [  NQ-1:0]       frames_q;
  lub_cnt_t   [  NQ-1:0]       frames_d;
  lub_ptr_t   [  NQ-1:0]       tail_q;
  lub_ptr_t   [  NQ-1:0]       tail_d;
  logic       [  NQ-1:0]       known_q;
  logic       [  NQ-1:0]       known_d;
  lub_ptr_t   [  NQ-1:0]       next_q;
  lub_ptr_t   [  NQ-1:0]       next_d;
  logic       [  NQ-1:0][15:0] enq_count_q;
  logic       [  NQ-1:0][15:0] enq_count_d;
  logic       [  NQ-1:0][15:0] deq_count_q;
  logic       [  NQ-1:0][15:0] deq_count_d;

  // head and look-ahead registers
  logic       [  NQ-1:0]       head_valid_q;
  logic       [  NQ-1:0]       head_valid_d;
  lub_frame_t [  NQ-1:0]       head_q;
  lub_frame_t [  NQ-1:0]       head_d;
  logic       [  NQ-1:0]       look_valid_q;
  logic       [  NQ-1:0]       look_valid_d;
  lub_frame_t [  NQ-1:0]       look_q;
  lub_frame_t [  NQ-1:0]       look_d;

  // refill in flight, one per cycle for all queues
  logic                        refill_valid_q;
  logic       [LQ_W-1:0]       refill_queue_q;
  lub_ptr_t                    refill_ptr_q;
  logic                        refill_last_q;

  // refill requests
  logic       [  NQ-1:0]       inflight;
  logic       [  NQ-1:0]       request;
  logic       [  NQ-1:0]       urgent;
  logic       [LQ_W-1:0]       urgent_idx;
  logic                        urgent_any;
  logic       [LQ_W-1:0]       normal_idx;
  logic                        normal_any;
  // the grant index selects the queue, so the one-hot grants are left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [  NQ-1:0]       urgent_gnt;
  logic       [  NQ-1:0]       normal_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        issue;
  logic       [LQ_W-1:0]       issue_queue;
  lub_ptr_t                    issue_ptr;
  logic                        issue_last;

  always_comb begin
    for (int q = 0; q < int'(NQ); q++) begin
      inflight[q] = refill_valid_q && (refill_queue_q == LQ_W'(q));
      request[q]  = known_q[q] && !look_valid_q[q] && !(head_valid_q[q] && inflight[q]);
      urgent[q]   = request[q] && !head_valid_q[q] && !inflight[q];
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

  assign issue       = urgent_any || normal_any;
  assign issue_queue = urgent_any ? urgent_idx : normal_idx;
  assign issue_ptr   = next_q[issue_queue];
  assign issue_last  = (issue_ptr == tail_q[issue_queue]);

  assign rd_valid_o  = issue;
  assign rd_ptr_o    = issue_ptr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_valid_q <= 1'b0;
    end else begin
      refill_valid_q <= issue && !(flush_i && (flush_queue_i == issue_queue));
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      refill_queue_q <= issue_queue;
      refill_ptr_q   <= issue_ptr;
      refill_last_q  <= issue_last;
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
    head_valid_d = head_valid_q;
    head_d       = head_q;
    look_valid_d = look_valid_q;
    look_d       = look_q;

    for (int q = 0; q < int'(NQ); q++) begin
      logic pop;
      logic flush;
      logic enq;
      logic issued;
      logic pending;
      logic none;
      logic bypass;
      logic add;

      pop     = pop_valid_i && (pop_queue_i == LQ_W'(q));
      flush   = flush_i && (flush_queue_i == LQ_W'(q));
      enq     = enq_valid_i && (enq_queue_i == LQ_W'(q));
      issued  = issue && (issue_queue == LQ_W'(q));
      pending = inflight[q] && !refill_last_q;
      none    = !known_q[q] && !pending;
      bypass  = enq && enq_has_desc_i && none && !inflight[q] && !look_valid_q[q];
      add     = inflight[q] || bypass;

      // heads: pop, then append the refill or the bypassed frame
      if (pop) begin
        head_d[q]       = look_q[q];
        head_valid_d[q] = look_valid_q[q];
        look_valid_d[q] = 1'b0;
      end
      if (add) begin
        if (!head_valid_d[q]) begin
          head_valid_d[q] = 1'b1;
          head_d[q]       = inflight[q] ? '{first: refill_ptr_q, desc: desc_rd_i} : enq_frame_i;
        end else begin
          look_valid_d[q] = 1'b1;
          look_d[q]       = inflight[q] ? '{first: refill_ptr_q, desc: desc_rd_i} : enq_frame_i;
        end
      end

      // next frame to fetch; a frame fetched while it is the tail has no link yet, so a frame
      // enqueued in that cycle becomes the next directly
      if (issued) begin
        known_d[q] = 1'b0;
      end
      if (pending) begin
        known_d[q] = 1'b1;
        next_d[q]  = link_rd_i;
      end
      if (enq && !bypass && (none || (issued && issue_last))) begin
        known_d[q] = 1'b1;
        next_d[q]  = enq_frame_i.first;
      end

      // tail and counts
      if (enq) begin
        tail_d[q]      = enq_tail_i;
        enq_count_d[q] = enq_count_q[q] + 16'(enq_frames_i);
        frames_d[q]    = frames_q[q] + enq_frames_i;
      end
      frames_d[q] = frames_d[q] - lub_cnt_t'(pop);
      if (pop) begin
        deq_count_d[q] = deq_count_q[q] + 16'd1;
      end

      // flush takes every frame present at the start of the cycle
      if (flush) begin
        frames_d[q]     = '0;
        known_d[q]      = 1'b0;
        head_valid_d[q] = 1'b0;
        look_valid_d[q] = 1'b0;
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
      head_valid_q <= '0;
      look_valid_q <= '0;
    end else begin
      frames_q     <= frames_d;
      known_q      <= known_d;
      enq_count_q  <= enq_count_d;
      deq_count_q  <= deq_count_d;
      head_valid_q <= head_valid_d;
      look_valid_q <= look_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    tail_q <= tail_d;
    next_q <= next_d;
    head_q <= head_d;
    look_q <= look_d;
  end

  // append behind the tail, also when the frame bypasses into the head registers, since a
  // flush splices the list from its oldest frame and needs every link
  assign link_wr_valid_o = enq_valid_i && (frames_q[enq_queue_i] != '0);
  assign link_wr_ptr_o   = tail_q[enq_queue_i];
  assign link_wr_next_o  = enq_frame_i.first;

  // splice: the oldest frame that stays, in list order
  logic splice_popped;

  assign splice_popped = pop_valid_i && (pop_queue_i == flush_queue_i);

  always_comb begin
    splice_head_o = next_q[flush_queue_i];
    if (inflight[flush_queue_i]) begin
      splice_head_o = refill_ptr_q;
    end
    if (look_valid_q[flush_queue_i]) begin
      splice_head_o = look_q[flush_queue_i].first;
    end
    if (head_valid_q[flush_queue_i] && !splice_popped) begin
      splice_head_o = head_q[flush_queue_i].first;
    end
  end

  assign splice_valid_o = flush_i && (frames_q[flush_queue_i] != lub_cnt_t'(splice_popped));
  assign splice_tail_o  = tail_q[flush_queue_i];

  // outputs
  assign head_valid_o   = head_valid_q;
  assign head_o         = head_q;
  assign enq_frames_o   = enq_count_q;
  assign deq_frames_o   = deq_count_q;

  always_comb begin
    for (int q = 0; q < int'(NQ); q++) begin
      queue_frames_o[q] = 16'(frames_q[q]);
    end
  end

  `LUB_ASSERT(PopHasHead, pop_valid_i |-> head_valid_q[pop_queue_i])
  `LUB_ASSERT(FlushNotWithEnqueue, !(flush_i && enq_valid_i))
  `LUB_ASSERT(LookBehindHead, (look_valid_q & ~head_valid_q) == '0)
  `LUB_ASSERT(
      RefillIntoRoom,
      refill_valid_q |-> !look_valid_q[refill_queue_q] || (pop_valid_i && (pop_queue_i == refill_queue_q)))
  `LUB_ASSERT(
      SpliceHasHead,
      splice_valid_o |-> (head_valid_q[flush_queue_i] && !splice_popped) || look_valid_q[flush_queue_i] || inflight[flush_queue_i] || known_q[flush_queue_i])
  `LUB_ASSERT(EmptyHasNoHead, (frames_q[pop_queue_i] == '0) |-> !head_valid_q[pop_queue_i])
  `LUB_ASSERT(EnqueueCountFits,
              enq_valid_i |-> (frames_q[enq_queue_i] + enq_frames_i >= frames_q[enq_queue_i]))
  `LUB_ASSERT(
      DescriptorWithOneFrame,
      enq_valid_i && enq_has_desc_i |-> (enq_frames_i == 1) && (enq_tail_i == enq_frame_i.first))

endmodule
