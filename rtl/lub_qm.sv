`include "lub_assert.svh"

module lub_qm
  import lub_pkg::*;
#(
    parameter int unsigned NUM_OUT = NUM_DU,
    parameter int unsigned QUEUE_BASE = NUM_DL_QUEUES,
    parameter bit MCAST_EN = 1'b0,
    parameter int unsigned CELLS = NUM_CELLS,
    parameter int unsigned COPY_SLOTS = 1024,
    localparam int unsigned NQ = NUM_OUT * NUM_PRIOS,
    localparam int unsigned LQ_W = $clog2(NQ)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    output logic                                 init_done_o,
    // cell events from admission
    input  logic                                 ev_valid_i,
    // the cell size and the tag flag are not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lub_cell_ev_t                         ev_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // queue heads
    output logic         [         NQ-1:0]       head_valid_o,
    output lub_frame_t   [         NQ-1:0]       head_o,
    input  logic                                 pop_valid_i,
    input  logic         [       LQ_W-1:0]       pop_queue_i,
    // chain reads for the read engine, data one cycle later
    input  logic                                 chain_rd_valid_i,
    input  lub_ptr_t                             chain_rd_ptr_i,
    output lub_chain_t                           chain_rd_data_o,
    // cells read, and selected frames returned unsent
    input  logic                                 rel_valid_i,
    // the last-cell flag serves the read engine only
    /* verilator lint_off UNUSEDSIGNAL */
    input  lub_release_t                         rel_i,
    // copy mask of the frame whose cell was read, read only with multicast copies
    input  logic         [     NUM_RU-1:0]       rel_members_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 ret_valid_i,
    input  lub_frame_t                           ret_frame_i,
    // frees and charge returns, read path and walker
    output logic         [            1:0]       free_valid_o,
    output lub_ptr_t     [            1:0]       free_ptr_o,
    output logic         [            1:0]       chg_valid_o,
    output lub_charge_t  [            1:0]       chg_o,
    // flush
    input  logic                                 flush_valid_i,
    input  logic         [       LQ_W-1:0]       flush_queue_i,
    output logic                                 flush_ready_o,
    output logic                                 walker_idle_o,
    // remap holds
    input  lub_hold_t    [  NUM_HOLDS-1:0]       hold_i,
    input  logic         [  NUM_HOLDS-1:0]       hold_release_i,
    output logic         [  NUM_HOLDS-1:0]       hold_parked_o,
    // frame outcomes, enqueued or dropped
    output logic                                 done_valid_o,
    output lub_port_t                            done_port_o,
    output lub_epoch_t                           done_epoch_o,
    output lub_queue_t                           done_queue_o,
    output logic                                 done_queue_valid_o,
    output logic                                 done_drop_o,
    output logic                                 done_lossless_o,
    output logic         [FRAME_LEN_W-1:0]       done_len_o,
    // fences and status
    output logic         [         NQ-1:0][15:0] enq_frames_o,
    output logic         [         NQ-1:0][15:0] deq_frames_o,
    output logic         [         NQ-1:0][15:0] queue_frames_o,
    output lub_cnt_t                             cells_held_o,
    // copy budgets returned as copy descriptors are freed
    output logic         [     NUM_RU-1:0]       copy_rel_valid_o,
    output lub_copy_t    [     NUM_RU-1:0]       copy_rel_o
);

  // ingress ports of this direction
  localparam bit DOWNLINK = (NUM_OUT == NUM_RU);
  localparam int unsigned NUM_IN = DOWNLINK ? NUM_DU : NUM_RU;
  localparam int unsigned IN_BASE = DOWNLINK ? NUM_RU : 0;
  localparam int unsigned IN_W = $clog2(NUM_IN);
  localparam int unsigned ADDR_W = $clog2(CELLS);
  localparam int unsigned RET_DEPTH = 4 * NUM_OUT;
  localparam bit COPIES = MCAST_EN && DOWNLINK;
  localparam int unsigned SLOT_W = $clog2(COPY_SLOTS);
  localparam int unsigned STAMP_W = 16;
  localparam int unsigned COPIES_W = $clog2(NUM_RU + 1);

  typedef struct packed {
    lub_ptr_t                 first;
    lub_ptr_t                 prev;
    lub_budget_e              prev_budget;
    logic [FRAME_CELLS_W-1:0] cells;
    lub_acct_t                acct;
    logic [NUM_RU-1:0]        members;
  } assembly_t;

  typedef enum logic [2:0] {
    OUTCOME_NONE    = 3'd0,
    OUTCOME_ENQUEUE = 3'd1,
    OUTCOME_COPY    = 3'd2,
    OUTCOME_DISCARD = 3'd3,
    OUTCOME_DROP    = 3'd4
  } outcome_e;

  // frame assembly per ingress port
  logic      [NUM_IN-1:0] open_q;
  assembly_t [NUM_IN-1:0] assembly_q;
  assembly_t              assembly;
  assembly_t              assembly_next;
  logic                   open;
  logic                   open_next;
  logic      [  IN_W-1:0] in_idx;
  logic                   cell_write;
  logic                   frame_end;
  logic                   abort_cells;

  assign in_idx      = IN_W'(ev_i.hdr.port - lub_port_t'(IN_BASE));
  assign assembly    = assembly_q[in_idx];
  assign open        = open_q[in_idx];
  assign cell_write  = ev_valid_i && !ev_i.abort;
  assign frame_end   = cell_write && ev_i.hdr.last;
  assign abort_cells = ev_valid_i && ev_i.abort && open;

  // copies go to the members that have a free copy slot; the others count as read already
  logic              mcast_end;
  logic [NUM_RU-1:0] slot_avail;
  logic [NUM_RU-1:0] linked;

  assign mcast_end = frame_end && (ev_i.res.dest.kind == DEST_MCAST);
  assign linked    = COPIES ? (ev_i.members & slot_avail) : '0;

  always_comb begin
    assembly_next = assembly;
    open_next     = open;
    if (cell_write) begin
      if (ev_i.hdr.first) begin
        assembly_next.first   = ev_i.ptr;
        assembly_next.cells   = FRAME_CELLS_W'(1);
        assembly_next.acct    = ev_i.charge.acct;
        assembly_next.members = ev_i.members;
      end else begin
        assembly_next.cells = assembly.cells + FRAME_CELLS_W'(1);
      end
      assembly_next.prev        = ev_i.ptr;
      assembly_next.prev_budget = ev_i.charge.budget;
      open_next                 = !ev_i.hdr.last;
    end
    if (ev_i.abort) begin
      open_next = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else if (ev_valid_i) begin
      open_q[in_idx] <= open_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ev_valid_i) begin
      assembly_q[in_idx] <= assembly_next;
    end
  end

  // chain memory, one copy for the read engine and one for the walker
  logic       chain_wr;
  lub_chain_t chain_wr_data;
  logic       walk_chain_rd;
  lub_ptr_t   walk_chain_ptr;
  lub_chain_t walk_chain_data;

  assign chain_wr      = cell_write && !ev_i.hdr.first;
  assign chain_wr_data = '{next: ev_i.ptr, budget: assembly.prev_budget};

  lub_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH($bits(lub_chain_t))
  ) u_chain_read (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (chain_wr),
      .wr_addr_i(assembly.prev[ADDR_W-1:0]),
      .wr_data_i(chain_wr_data),
      .rd_en_i  (chain_rd_valid_i),
      .rd_addr_i(chain_rd_ptr_i[ADDR_W-1:0]),
      .rd_data_o(chain_rd_data_o)
  );

  lub_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH($bits(lub_chain_t))
  ) u_chain_walk (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (chain_wr),
      .wr_addr_i(assembly.prev[ADDR_W-1:0]),
      .wr_data_i(chain_wr_data),
      .rd_en_i  (walk_chain_rd),
      .rd_addr_i(walk_chain_ptr[ADDR_W-1:0]),
      .rd_data_o(walk_chain_data)
  );

  // descriptor, written with the last cell or the abort
  logic      desc_wr;
  lub_ptr_t  desc_wr_ptr;
  lub_desc_t desc_new;
  lub_desc_t desc_rd_data;

  assign desc_wr     = frame_end || abort_cells;
  assign desc_wr_ptr = (cell_write && ev_i.hdr.first) ? ev_i.ptr : assembly.first;

  always_comb begin
    desc_new             = '0;
    desc_new.len         = ev_i.hdr.frame_len;
    desc_new.cells       = assembly_next.cells;
    desc_new.acct        = assembly_next.acct;
    desc_new.key         = flow_key(ev_i.hdr.port, ev_i.hdr.flow_id);
    desc_new.flow_hit    = ev_i.res.flow_hit;
    desc_new.epoch       = ev_i.hdr.epoch;
    desc_new.last_budget = assembly_next.prev_budget;
    desc_new.ts          = ev_i.hdr.ts;
    desc_new.pcp         = ev_i.hdr.pcp;
    desc_new.members     = assembly_next.members;
    if (mcast_end) begin
      desc_new.mcast   = (linked != '0);
      desc_new.members = linked;
    end
    if (ev_i.abort && !open) begin
      desc_new.acct = ev_i.charge.acct;
    end
  end

  // descriptor and frame-link reads, head refills before the walker
  logic     queue_rd;
  lub_ptr_t queue_rd_ptr;
  logic     walk_rd;
  lub_ptr_t walk_rd_ptr;
  logic     frame_rd;
  lub_ptr_t frame_rd_ptr;

  assign frame_rd     = queue_rd || walk_rd;
  assign frame_rd_ptr = queue_rd ? queue_rd_ptr : walk_rd_ptr;

  lub_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH($bits(lub_desc_t))
  ) u_desc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (desc_wr),
      .wr_addr_i(desc_wr_ptr[ADDR_W-1:0]),
      .wr_data_i(desc_new),
      .rd_en_i  (frame_rd),
      .rd_addr_i(frame_rd_ptr[ADDR_W-1:0]),
      .rd_data_o(desc_rd_data)
  );

  // frame links, written at enqueue, park, discard and splice
  logic     queue_link_wr;
  lub_ptr_t queue_link_ptr;
  lub_ptr_t queue_link_next;
  logic     walk_link_wr;
  lub_ptr_t walk_link_ptr;
  lub_ptr_t walk_link_next;
  logic     park_link_wr;
  lub_ptr_t park_link_ptr;
  lub_ptr_t park_link_next;
  logic     link_wr;
  lub_ptr_t link_wr_ptr;
  lub_ptr_t link_wr_next;
  lub_ptr_t link_rd_data;

  always_comb begin
    link_wr      = queue_link_wr || walk_link_wr || park_link_wr;
    link_wr_ptr  = walk_link_ptr;
    link_wr_next = walk_link_next;
    if (queue_link_wr) begin
      link_wr_ptr  = queue_link_ptr;
      link_wr_next = queue_link_next;
    end
    if (park_link_wr) begin
      link_wr_ptr  = park_link_ptr;
      link_wr_next = park_link_next;
    end
  end

  lub_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(PTR_W)
  ) u_link (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (link_wr),
      .wr_addr_i(link_wr_ptr[ADDR_W-1:0]),
      .wr_data_i(link_wr_next),
      .rd_en_i  (frame_rd),
      .rd_addr_i(frame_rd_ptr[ADDR_W-1:0]),
      .rd_data_o(link_rd_data)
  );

  // remap holds, matched at the last cell
  logic       [NUM_HOLDS-1:0] hold_match;
  logic                       park;
  logic                       link_free;
  logic                       holds_busy;
  logic                       append;
  logic       [     LQ_W-1:0] append_queue;
  lub_ptr_t                   append_head;
  lub_ptr_t                   append_tail;
  lub_cnt_t                   append_frames;

  // outcome stage, the cycle after the last cell or the abort
  outcome_e                   outcome_q;
  outcome_e                   outcome_d;
  logic       [     LQ_W-1:0] out_queue_q;
  lub_frame_t                 out_frame_q;
  lub_port_t                  out_port_q;
  lub_queue_t                 out_dest_q;
  logic                       out_counted_q;
  logic       [   NUM_RU-1:0] out_members_q;
  logic       [   NUM_RU-1:0] out_headroom_q;
  logic       [   PRIO_W-1:0] out_cls_q;

  // outcomes counted in a queue
  logic                       budget_drop;
  logic                       counted;

  // a bad frame counts only at its ingress port, even when its earlier cells ran out of budget
  assign budget_drop = ev_valid_i && ev_i.abort && (ev_i.drop == DROP_BUDGET)
      && (ev_i.res.dest.kind == DEST_UNICAST) && (ev_i.hdr.status == RX_OK);
  assign counted = (frame_end && (ev_i.res.dest.kind == DEST_UNICAST))
      || (mcast_end && (linked != '0)) || budget_drop;

  always_comb begin
    outcome_d = OUTCOME_NONE;
    if (frame_end && (ev_i.res.dest.kind == DEST_UNICAST)) begin
      outcome_d = OUTCOME_ENQUEUE;
    end else if (mcast_end && (linked != '0)) begin
      outcome_d = OUTCOME_COPY;
    end else if (frame_end) begin
      // a multicast frame without a copy is discarded whole and reported as a drop
      outcome_d = OUTCOME_DISCARD;
    end else if (abort_cells) begin
      outcome_d = OUTCOME_DISCARD;
    end else if (ev_valid_i && ev_i.abort) begin
      outcome_d = OUTCOME_DROP;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outcome_q <= OUTCOME_NONE;
    end else begin
      outcome_q <= outcome_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (outcome_d != OUTCOME_NONE) begin
      out_queue_q       <= LQ_W'(ev_i.res.dest.dest - lub_queue_t'(QUEUE_BASE));
      out_frame_q.first <= desc_wr_ptr;
      out_frame_q.desc  <= desc_new;
      out_port_q        <= ev_i.hdr.port;
      out_dest_q        <= mcast_end ? assembly_next.acct.queue : ev_i.res.dest.dest;
      out_counted_q     <= counted;
      out_members_q     <= linked;
      out_headroom_q    <= ev_i.copy_headroom & linked;
      out_cls_q         <= ev_i.res.dest.cls;
    end
  end

  assign done_valid_o       = (outcome_q != OUTCOME_NONE);
  assign done_port_o        = out_port_q;
  assign done_epoch_o       = out_frame_q.desc.epoch;
  assign done_queue_o       = out_dest_q;
  assign done_queue_valid_o = out_counted_q;
  assign done_drop_o        = (outcome_q != OUTCOME_ENQUEUE) && (outcome_q != OUTCOME_COPY);
  assign link_free          = (outcome_q == OUTCOME_NONE) || (outcome_q == OUTCOME_DROP);
  assign done_lossless_o    = out_frame_q.desc.acct.lossless;
  assign done_len_o         = out_frame_q.desc.len;

  logic                 release_hold;
  logic [   HOLD_W-1:0] release_idx;
  logic [   HOLD_W-1:0] park_idx;
  logic [NUM_HOLDS-1:0] copy_parked;

  lub_qm_holds #(
      .NQ        (NQ),
      .QUEUE_BASE(QUEUE_BASE)
  ) u_holds (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .hold_i            (hold_i),
      .hold_release_i    (hold_release_i),
      .hold_parked_o     (hold_parked_o),
      .match_port_i      (ev_i.hdr.port),
      .match_pcp_i       (ev_i.hdr.pcp),
      .match_flow_id_i   (ev_i.hdr.flow_id),
      .match_flow_valid_i(ev_i.hdr.flow_valid),
      .match_flow_hit_i  (ev_i.res.flow_hit),
      .match_dest_i      (ev_i.res.dest),
      .match_epoch_i     (ev_i.hdr.epoch),
      .match_o           (hold_match),
      .park_check_i      ((outcome_d == OUTCOME_ENQUEUE) || (outcome_d == OUTCOME_COPY)),
      .park_match_i      (hold_match),
      .park_copy_i       (outcome_q == OUTCOME_COPY),
      .park_ptr_i        (out_frame_q.first),
      .park_o            (park),
      .park_idx_o        (park_idx),
      .link_wr_valid_o   (park_link_wr),
      .link_wr_ptr_o     (park_link_ptr),
      .link_wr_next_o    (park_link_next),
      .link_free_next_i  ((outcome_d == OUTCOME_NONE) || (outcome_d == OUTCOME_DROP)),
      .append_valid_o    (append),
      .append_queue_o    (append_queue),
      .append_head_o     (append_head),
      .append_tail_o     (append_tail),
      .append_frames_o   (append_frames),
      .release_o         (release_hold),
      .release_idx_o     (release_idx),
      .copy_parked_i     (copy_parked),
      .busy_o            (holds_busy)
  );

  // enqueue of the outcome, or of a released side list
  logic                  enq;
  logic       [LQ_W-1:0] enq_queue;
  lub_frame_t            enq_frame;
  logic                  enq_has_desc;
  lub_ptr_t              enq_tail;
  lub_cnt_t              enq_frames;

  always_comb begin
    enq          = append;
    enq_queue    = append_queue;
    enq_frame    = out_frame_q;
    enq_has_desc = 1'b0;
    enq_tail     = append_tail;
    enq_frames   = append_frames;
    if (append) begin
      enq_frame.first = append_head;
    end
    if ((outcome_q == OUTCOME_ENQUEUE) && !park) begin
      enq          = 1'b1;
      enq_queue    = out_queue_q;
      enq_has_desc = 1'b1;
      enq_tail     = out_frame_q.first;
      enq_frames   = lub_cnt_t'(1);
    end
  end

  // a flush waits for a cycle in which nothing else writes a frame link or a copy link
  logic flush;

  assign flush_ready_o = link_free && !holds_busy;
  assign flush         = flush_valid_i && flush_ready_o;

  // copy lists between the queues and the copy memories
  logic     [            NQ-1:0]              copy_avail;
  logic     [            NQ-1:0]              copy_known;
  logic     [            NQ-1:0][ SLOT_W-1:0] copy_slot;
  lub_ptr_t [            NQ-1:0]              copy_first;
  logic     [            NQ-1:0][STAMP_W-1:0] copy_stamp;
  logic     [            NQ-1:0]              copy_enq;
  lub_cnt_t [            NQ-1:0]              copy_enq_frames;
  logic                                       copy_enq_single;
  logic     [            NQ-1:0][ SLOT_W-1:0] copy_enq_slot;
  logic     [            NQ-1:0]              copy_bypass;
  logic                                       copy_take;
  logic     [          LQ_W-1:0]              copy_take_queue;
  logic                                       copy_pop;
  logic     [        SLOT_W-1:0]              copy_pop_slot;
  logic                                       copy_splice_valid;
  logic     [        SLOT_W-1:0]              copy_splice_slot;
  lub_ptr_t                                   copy_splice_first;
  logic     [            NQ-1:0][STAMP_W-1:0] stamp;

  // flushed copies towards the walker
  logic     [        NUM_RU-1:0]              disc_ready;
  lub_ptr_t [        NUM_RU-1:0]              disc_first;
  logic                                       disc_fetch;
  logic     [$clog2(NUM_RU)-1:0]              disc_port;
  logic                                       disc_idle;

  // queues
  logic                                       splice_valid;
  lub_ptr_t                                   splice_head;
  lub_ptr_t                                   splice_tail;

  lub_qm_queues #(
      .NQ     (NQ),
      .COPIES (COPIES),
      .SLOTS  (COPY_SLOTS),
      .STAMP_W(STAMP_W)
  ) u_queues (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enq_valid_i        (enq),
      .enq_queue_i        (enq_queue),
      .enq_frame_i        (enq_frame),
      .enq_has_desc_i     (enq_has_desc),
      .enq_tail_i         (enq_tail),
      .enq_frames_i       (enq_frames),
      .copy_avail_i       (copy_avail),
      .copy_known_i       (copy_known),
      .copy_slot_i        (copy_slot),
      .copy_first_i       (copy_first),
      .copy_stamp_i       (copy_stamp),
      .copy_enq_i         (copy_enq),
      .copy_enq_frames_i  (copy_enq_frames),
      .copy_enq_single_i  (copy_enq_single),
      .copy_enq_slot_i    (copy_enq_slot),
      .copy_frame_i       (out_frame_q),
      .copy_bypass_o      (copy_bypass),
      .copy_take_o        (copy_take),
      .copy_take_queue_o  (copy_take_queue),
      .copy_pop_o         (copy_pop),
      .copy_pop_slot_o    (copy_pop_slot),
      .copy_splice_valid_o(copy_splice_valid),
      .copy_splice_slot_o (copy_splice_slot),
      .copy_splice_first_o(copy_splice_first),
      .stamp_o            (stamp),
      .head_valid_o       (head_valid_o),
      .head_o             (head_o),
      .pop_valid_i        (pop_valid_i),
      .pop_queue_i        (pop_queue_i),
      .flush_i            (flush),
      .flush_queue_i      (flush_queue_i),
      .splice_valid_o     (splice_valid),
      .splice_head_o      (splice_head),
      .splice_tail_o      (splice_tail),
      .rd_valid_o         (queue_rd),
      .rd_ptr_o           (queue_rd_ptr),
      .desc_rd_i          (desc_rd_data),
      .link_rd_i          (link_rd_data),
      .link_wr_valid_o    (queue_link_wr),
      .link_wr_ptr_o      (queue_link_ptr),
      .link_wr_next_o     (queue_link_next),
      .enq_frames_o       (enq_frames_o),
      .deq_frames_o       (deq_frames_o),
      .queue_frames_o     (queue_frames_o)
  );

  // copy memories of the egress ports
  lub_copy_t out_copy_chg;

  always_comb begin
    out_copy_chg          = '0;
    out_copy_chg.lossless = out_frame_q.desc.acct.lossless;
    out_copy_chg.in_port  = out_frame_q.desc.acct.in_port;
    out_copy_chg.cls      = out_frame_q.desc.acct.cls;
  end

  if (COPIES) begin : g_copies
    lub_qm_copies #(
        .NQ     (NQ),
        .SLOTS  (COPY_SLOTS),
        .STAMP_W(STAMP_W)
    ) u_copies (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .copy_valid_i  (outcome_q == OUTCOME_COPY),
        .members_i     (out_members_q),
        .cls_i         (out_cls_q),
        .first_i       (out_frame_q.first),
        .chg_i         (out_copy_chg),
        .headroom_i    (out_headroom_q),
        .park_i        (park),
        .park_hold_i   (park_idx),
        .slot_avail_o  (slot_avail),
        .release_i     (release_hold),
        .release_hold_i(release_idx),
        .side_used_o   (copy_parked),
        .stamp_i       (stamp),
        .avail_o       (copy_avail),
        .known_o       (copy_known),
        .next_slot_o   (copy_slot),
        .next_first_o  (copy_first),
        .next_stamp_o  (copy_stamp),
        .enq_o         (copy_enq),
        .enq_frames_o  (copy_enq_frames),
        .enq_single_o  (copy_enq_single),
        .enq_slot_o    (copy_enq_slot),
        .bypass_i      (copy_bypass),
        .take_i        (copy_take),
        .take_queue_i  (copy_take_queue),
        .pop_i         (copy_pop),
        .pop_queue_i   (pop_queue_i),
        .pop_slot_i    (copy_pop_slot),
        .flush_i       (flush),
        .flush_queue_i (flush_queue_i),
        .splice_valid_i(copy_splice_valid),
        .splice_slot_i (copy_splice_slot),
        .splice_first_i(copy_splice_first),
        .disc_ready_o  (disc_ready),
        .disc_first_o  (disc_first),
        .disc_fetch_i  (disc_fetch),
        .disc_port_i   (disc_port),
        .disc_idle_o   (disc_idle),
        .budget_valid_o(copy_rel_valid_o),
        .budget_o      (copy_rel_o)
    );
  end else begin : g_no_copies
    // the copy outputs of the queues stay unread, since they are constant here
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_copy;
    assign unused_copy = ^{copy_bypass, copy_take, copy_take_queue, copy_pop, copy_pop_slot,
        copy_splice_valid, copy_splice_slot, copy_splice_first, stamp, disc_fetch, disc_port,
        park_idx, release_hold, release_idx, out_members_q, out_headroom_q, out_cls_q,
        out_copy_chg};
    /* verilator lint_on UNUSEDSIGNAL */

    assign slot_avail = '0;
    assign copy_parked = '0;
    assign copy_avail = '0;
    assign copy_known = '0;
    assign copy_slot = '0;
    assign copy_first = '0;
    assign copy_stamp = '0;
    assign copy_enq = '0;
    assign copy_enq_frames = '0;
    assign copy_enq_single = 1'b0;
    assign copy_enq_slot = '0;
    assign disc_ready = '0;
    assign disc_first = '0;
    assign disc_idle = 1'b1;
    assign copy_rel_valid_o = '0;
    assign copy_rel_o = '0;
  end

  // discard walker
  logic                       walk_idle;
  logic                       walk_free;
  lub_ptr_t                   walk_free_ptr;
  /* verilator lint_off UNUSEDSIGNAL */
  // the walker returns a charge with each free
  logic                       walk_chg_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  lub_charge_t                walk_chg;
  logic                       cnt_valid;
  lub_ptr_t                   cnt_ptr;
  logic        [COPIES_W-1:0] cnt_copies;
  lub_charge_t                cnt_chg;
  logic                       cnt_room;
  logic                       cnt_idle;

  lub_qm_walker #(
      .RET_DEPTH (RET_DEPTH),
      .COPY_PORTS(NUM_RU)
  ) u_walker (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .discard_valid_i (outcome_q == OUTCOME_DISCARD),
      .discard_ptr_i   (out_frame_q.first),
      .splice_valid_i  (splice_valid),
      .splice_head_i   (splice_head),
      .splice_tail_i   (splice_tail),
      .ret_valid_i     (ret_valid_i),
      .ret_frame_i     (ret_frame_i),
      .rd_busy_i       (queue_rd),
      .rd_valid_o      (walk_rd),
      .rd_ptr_o        (walk_rd_ptr),
      .desc_rd_i       (desc_rd_data),
      .link_rd_i       (link_rd_data),
      .link_wr_valid_o (walk_link_wr),
      .link_wr_ptr_o   (walk_link_ptr),
      .link_wr_next_o  (walk_link_next),
      .disc_ready_i    (disc_ready),
      .disc_first_i    (disc_first),
      .disc_fetch_o    (disc_fetch),
      .disc_port_o     (disc_port),
      .chain_rd_valid_o(walk_chain_rd),
      .chain_rd_ptr_o  (walk_chain_ptr),
      .chain_rd_i      (walk_chain_data),
      .free_valid_o    (walk_free),
      .free_ptr_o      (walk_free_ptr),
      .chg_valid_o     (walk_chg_valid),
      .chg_o           (walk_chg),
      .cnt_valid_o     (cnt_valid),
      .cnt_ptr_o       (cnt_ptr),
      .cnt_copies_o    (cnt_copies),
      .cnt_chg_o       (cnt_chg),
      .cnt_room_i      (cnt_room),
      .idle_o          (walk_idle)
  );

  assign walker_idle_o = walk_idle && disc_idle && cnt_idle;

  // release of cells read and walked; with copies, through the read counts, where walked cells
  // have a lane of their own
  logic init_done;

  if (COPIES) begin : g_counted
    lub_qm_count #(
        .CELLS(CELLS)
    ) u_count (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .init_done_o      (init_done),
        .rel_valid_i      (rel_valid_i),
        .rel_i            (rel_i),
        .rel_members_i    (rel_members_i),
        .walk_valid_i     (cnt_valid || walk_free),
        .walk_ptr_i       (cnt_ptr),
        .walk_copies_i    (cnt_valid ? cnt_copies : '0),
        .walk_charge_i    (cnt_chg),
        .walk_room_o      (cnt_room),
        .idle_o           (cnt_idle),
        .free_valid_o     (free_valid_o[0]),
        .free_ptr_o       (free_ptr_o[0]),
        .chg_o            (chg_o[0]),
        .walk_free_valid_o(free_valid_o[1]),
        .walk_free_ptr_o  (free_ptr_o[1]),
        .walk_chg_o       (chg_o[1])
    );

    assign chg_valid_o[0] = free_valid_o[0];
    assign chg_valid_o[1] = free_valid_o[1];

    `LUB_ASSERT(WalkerFreesOrCounts, !(cnt_valid && walk_free))
    `LUB_ASSERT(WalkerPointsOnce, walk_free |-> (walk_free_ptr == cnt_ptr) && (walk_chg == cnt_chg))
  end else begin : g_direct
    logic        rel_valid_q;
    lub_ptr_t    rel_ptr_q;
    lub_charge_t rel_charge_q;
    logic        init_done_q;

    // no walked copy reaches the counts here
    /* verilator lint_off UNUSEDSIGNAL */
    logic        unused_cnt;
    assign unused_cnt      = ^{cnt_valid, cnt_ptr, cnt_copies, cnt_chg};

    assign free_valid_o[1] = walk_free;
    assign free_ptr_o[1]   = walk_free_ptr;
    assign chg_valid_o[1]  = walk_free;
    assign chg_o[1]        = walk_chg;
    /* verilator lint_on UNUSEDSIGNAL */

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rel_valid_q <= 1'b0;
        init_done_q <= 1'b0;
      end else begin
        rel_valid_q <= rel_valid_i;
        init_done_q <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rel_valid_i) begin
        rel_ptr_q    <= rel_i.ptr;
        rel_charge_q <= '{budget: rel_i.budget, acct: rel_i.acct};
      end
    end

    assign free_valid_o[0] = rel_valid_q;
    assign free_ptr_o[0]   = rel_ptr_q;
    assign chg_valid_o[0]  = rel_valid_q;
    assign chg_o[0]        = rel_charge_q;
    assign cnt_room        = 1'b1;
    assign cnt_idle        = 1'b1;
    assign init_done       = init_done_q;

    `LUB_ASSERT(UnicastRelease, rel_valid_i |-> !rel_i.mcast)
  end

  assign init_done_o = init_done;

  // cells held
  lub_cnt_t cells_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cells_held_q <= '0;
    end else begin
      cells_held_q <= cells_held_q + lub_cnt_t'(cell_write) - lub_cnt_t'(free_valid_o[0])
          - lub_cnt_t'(free_valid_o[1]);
    end
  end

  assign cells_held_o = cells_held_q;

  `LUB_ASSERT(
      EventPortInRange,
      ev_valid_i |-> (lub_port_t'(ev_i.hdr.port - lub_port_t'(IN_BASE)) < lub_port_t'(NUM_IN)))
  `LUB_ASSERT(CellPtrInRange, cell_write |-> (32'(ev_i.ptr) < CELLS))
  `LUB_ASSERT(FirstCellOpensFrame, cell_write |-> (ev_i.hdr.first == !open))
  `LUB_ASSERT(
      UnicastQueueInRange,
      frame_end && (ev_i.res.dest.kind != DEST_MCAST) |-> (ev_i.res.dest.kind == DEST_UNICAST) && (lub_queue_t'(ev_i.res.dest.dest - lub_queue_t'(QUEUE_BASE)) < lub_queue_t'(NQ)))
  `LUB_ASSERT(
      CountedQueueInRange,
      done_valid_o && done_queue_valid_o |-> (lub_queue_t'(done_queue_o - lub_queue_t'(QUEUE_BASE)) < lub_queue_t'(NQ)))
  `LUB_ASSERT(ChainReadInRange, chain_rd_valid_i |-> (32'(chain_rd_ptr_i) < CELLS))
  `LUB_ASSERT(ChainWriteInRange, chain_wr |-> (32'(assembly.prev) < CELLS))
  `LUB_ASSERT(WalkReadInRange, walk_chain_rd |-> (32'(walk_chain_ptr) < CELLS))
  `LUB_ASSERT(FrameReadInRange, frame_rd |-> (32'(frame_rd_ptr) < CELLS))
  `LUB_ASSERT(LinkWriteInRange, link_wr |-> (32'(link_wr_ptr) < CELLS))
  `LUB_ASSERT(DescWriteInRange, desc_wr |-> (32'(desc_wr_ptr) < CELLS))
  `LUB_ASSERT(OneFrameRead, !(queue_rd && walk_rd))
  `LUB_ASSERT(OneLinkWrite, $onehot0({queue_link_wr, walk_link_wr, park_link_wr}))
  `LUB_ASSERT(OneEnqueue, !(append && (outcome_q == OUTCOME_ENQUEUE)))
  `LUB_ASSERT(ParkForNewQueue,
              park && (outcome_q == OUTCOME_ENQUEUE) |-> out_dest_q == hold_i[park_idx].new_queue)
  `LUB_ASSERT(ReleaseApart,
              release_hold |-> (outcome_q == OUTCOME_NONE) || (outcome_q == OUTCOME_DROP))
  `LUB_ASSERT(FreedApart, !(free_valid_o[0] && free_valid_o[1] && (free_ptr_o[0] == free_ptr_o[1])))
  `LUB_ASSERT(CopiesOfMembers, mcast_end |-> ((linked & ~ev_i.members) == '0))

  if (!MCAST_EN) begin : g_unicast_only
    `LUB_ASSERT(NoMulticast, !(frame_end && (ev_i.res.dest.kind == DEST_MCAST)))
  end
  `LUB_ASSERT(HeldInRange, 32'(cells_held_q) <= CELLS)
  `LUB_ASSERT(FlushQueueStable, flush_valid_i && !flush_ready_o |=> flush_valid_i && $stable
                                (flush_queue_i))

endmodule
