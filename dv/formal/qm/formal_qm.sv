module formal_qm
  import lub_pkg::*;
#(
    parameter int unsigned CELLS = 16,
    parameter int unsigned NUM_OUT = 1,
    parameter int unsigned QUEUE_BASE = NUM_DL_QUEUES,
    // queues in use, of NUM_OUT x 8
    parameter int unsigned QUEUES = 4,
    // frames the read engine holds at once, and returned frames outstanding
    parameter int unsigned SLOTS = 2,
    parameter int unsigned RETURNS = 4,
    // pops in a row, 0 for no limit, and the walker bounds that hold under that limit
    parameter int unsigned POP_RUN = 0,
    parameter int unsigned WALK_GAP = 9,
    parameter int unsigned DISCARD_BOUND = 48,
    // remap holds for one flow of port 0, which moves between queues at each commit
    parameter bit HOLD_EN = 1'b0,
    // a flow hold (0), a PCP hold (1), or a flow entry removed and added back in turn (2)
    parameter int unsigned HOLD_KIND = 0,
    // the epoch at reset; an odd one starts kind 2 with the entry removed
    parameter int unsigned EPOCH_START = 0,
    parameter int unsigned OLD_QUEUE = 0,
    parameter int unsigned NEW_QUEUE = 1,
    parameter int unsigned SPLIT_QUEUE = 2,
    localparam int unsigned HOLDS = (HOLD_KIND == 2) ? 2 : 1,
    localparam int unsigned NQ = NUM_OUT * NUM_PRIOS,
    localparam int unsigned LQ_W = $clog2(NQ),
    localparam int unsigned ADDR_W = $clog2(CELLS),
    localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic              clk_i,
    input logic              rst_ni,
    // cell events from admission
    input logic              ev_valid_i,
    input logic              ev_abort_i,
    input logic              ev_port_i,
    input logic [ADDR_W-1:0] ev_ptr_i,
    input logic              ev_first_i,
    input logic              ev_last_i,
    input logic [  LQ_W-1:0] ev_queue_i,
    // read engine
    input logic              pop_valid_i,
    input logic [  LQ_W-1:0] pop_queue_i,
    input logic              rel_valid_i,
    input logic [ADDR_W-1:0] rel_ptr_i,
    input logic              ret_valid_i,
    input logic [SLOT_W-1:0] ret_slot_i,
    input logic              chain_rd_valid_i,
    input logic [ADDR_W-1:0] chain_rd_ptr_i,
    // flush
    input logic              flush_valid_i,
    input logic [  LQ_W-1:0] flush_queue_i,
    // frames picked for the order checks
    input logic              track_i,
    input logic              flow_track_i,
    // remap hold: frames of the held flow, commit, release at the fences, end
    input logic              ev_flow_i,
    input logic              ev_hit_i,
    input logic [PRIO_W-1:0] ev_pcp_i,
    input logic              commit_i,
    input logic [ HOLDS-1:0] release_i,
    input logic [ HOLDS-1:0] end_i
);

  localparam logic [2:0] CELL_FREE = 3'd0;
  localparam logic [2:0] CELL_ASSEMBLING = 3'd1;
  localparam logic [2:0] CELL_QUEUED = 3'd2;
  localparam logic [2:0] CELL_SELECTED = 3'd3;
  localparam logic [2:0] CELL_RELEASED = 3'd4;
  localparam logic [2:0] CELL_DISCARDING = 3'd5;
  localparam logic [2:0] CELL_PARKED = 3'd6;
  localparam logic [FLOW_ID_W-1:0] FLOW_HELD = FLOW_ID_W'(1);

  // hold kinds
  localparam int unsigned KIND_PCP = 1;
  localparam int unsigned KIND_REMOVAL = 2;

  // the PCP of a PCP hold, and the PCP sets of the two holds of a removal
  localparam logic [PRIO_W-1:0] PCP_HELD = PRIO_W'(5);
  localparam logic [NUM_PRIOS-1:0] SET_LOW = NUM_PRIOS'(8'h0f);
  localparam logic [NUM_PRIOS-1:0] SET_HIGH = ~SET_LOW;

  localparam int unsigned GAP_W = $clog2(WALK_GAP + 1);

  // stimulus
  lub_cell_ev_t                                      ev;
  lub_release_t                                      rel;
  lub_frame_t                                        ret_frame;
  lub_hold_t    [  NUM_HOLDS-1:0]                    hold;
  logic         [  NUM_HOLDS-1:0]                    hold_release;

  // responses
  logic         [         NQ-1:0]                    head_valid;
  lub_frame_t   [         NQ-1:0]                    head;
  lub_chain_t                                        chain_rd_data;
  logic         [            1:0]                    free_valid;
  lub_ptr_t     [            1:0]                    free_ptr;
  logic         [            1:0]                    chg_valid;
  lub_charge_t  [            1:0]                    chg;
  logic                                              flush_ready;
  logic                                              walker_idle;
  logic         [  NUM_HOLDS-1:0]                    hold_parked;
  logic                                              init_done;
  logic                                              done_valid;
  lub_port_t                                         done_port;
  lub_epoch_t                                        done_epoch;
  lub_queue_t                                        done_queue;
  logic                                              done_drop;
  logic                                              done_lossless;
  logic         [FRAME_LEN_W-1:0]                    done_len;
  logic         [         NQ-1:0][             15:0] enq_frames;
  logic         [         NQ-1:0][             15:0] deq_frames;
  logic         [         NQ-1:0][             15:0] queue_frames;
  lub_cnt_t                                          cells_held;

  // shadow of every cell
  logic         [      CELLS-1:0][              2:0] state_q;
  logic         [      CELLS-1:0][              2:0] state_d;
  logic         [      CELLS-1:0][       ADDR_W-1:0] frame_q;
  logic         [      CELLS-1:0][       ADDR_W-1:0] frame_d;
  logic         [      CELLS-1:0][         LQ_W-1:0] queue_q;
  logic         [      CELLS-1:0][         LQ_W-1:0] queue_d;
  logic         [      CELLS-1:0][       SLOT_W-1:0] slot_q;
  logic         [      CELLS-1:0][       SLOT_W-1:0] slot_d;
  logic         [      CELLS-1:0]                    port_q;
  logic         [      CELLS-1:0]                    port_d;
  logic         [      CELLS-1:0]                    flow_q;
  logic         [      CELLS-1:0]                    flow_d;
  logic         [      CELLS-1:0]                    last_q;
  logic         [      CELLS-1:0]                    last_d;
  logic         [      CELLS-1:0]                    on_hold_q;
  logic         [      CELLS-1:0]                    on_hold_d;
  logic         [      CELLS-1:0]                    returned_q;
  logic         [      CELLS-1:0]                    returned_d;
  logic         [      CELLS-1:0][FRAME_CELLS_W-1:0] size_q;
  logic         [      CELLS-1:0][FRAME_CELLS_W-1:0] size_d;

  // open frame per ingress port
  logic         [            1:0]                    open_q;
  logic         [            1:0]                    open_d;
  logic         [            1:0][       ADDR_W-1:0] open_first_q;
  logic         [            1:0][       ADDR_W-1:0] open_first_d;
  logic         [            1:0][FRAME_CELLS_W-1:0] open_size_q;
  logic         [            1:0][FRAME_CELLS_W-1:0] open_size_d;
  logic         [            1:0]                    open_flow_q;
  lub_epoch_t   [            1:0]                    open_epoch_q;
  logic         [            1:0]                    open_hit_q;
  logic         [            1:0][       PRIO_W-1:0] open_pcp_q;

  // remap holds of the held flow; a frame of the flow goes to the queue of its epoch's parity
  logic                                              commit;
  logic         [      HOLDS-1:0]                    fence_release;
  logic         [      HOLDS-1:0]                    hold_end;
  lub_epoch_t                                        epoch_q;
  logic         [      HOLDS-1:0]                    hold_valid_q;
  logic         [      HOLDS-1:0]                    released_q;
  logic         [      HOLDS-1:0]                    appended_q;
  logic                                              drained_q;
  logic                                              old_end_q;
  logic                                              drain_fenced_q;
  logic                                              parked_last_q;
  logic                                              parked_hold_q;
  logic         [      CELLS-1:0]                    fenced_q;
  logic         [      CELLS-1:0]                    fenced_d;
  logic         [       LQ_W-1:0]                    hold_old_queue;
  logic         [      HOLDS-1:0][         LQ_W-1:0] hold_new_queue;
  logic         [         NQ-1:0]                    old_queues;
  logic                                              ev_flow;
  logic                                              ev_hit;
  logic         [     PRIO_W-1:0]                    ev_pcp;
  lub_epoch_t                                        ev_epoch;
  logic                                              ev_new;
  logic         [       LQ_W-1:0]                    ev_flow_queue;
  logic         [      HOLDS-1:0]                    append_seen;
  logic                                              drain_now;
  logic                                              park_hold;
  logic                                              park_now;
  logic         [            1:0]                    open_old;

  // frames held by the read engine
  logic         [      SLOTS-1:0]                    touched_q;
  logic         [      SLOTS-1:0]                    touched_d;
  logic         [      SLOTS-1:0][       ADDR_W-1:0] sel_first_q;
  logic         [      SLOTS-1:0][       ADDR_W-1:0] sel_first_d;
  logic         [      SLOTS-1:0][FRAME_CELLS_W-1:0] sel_cells_q;
  logic         [      SLOTS-1:0][FRAME_CELLS_W-1:0] sel_cells_d;
  logic         [      SLOTS-1:0]                    slot_busy;
  logic         [     SLOT_W-1:0]                    pop_slot;
  logic                                              slot_open;

  // derived views
  logic         [     ADDR_W-1:0]                    pop_first;
  logic         [      CELLS-1:0]                    discarding;
  logic         [            1:0][       ADDR_W-1:0] free_cell;
  logic         [            1:0]                    free_in_range;
  logic                                              cell_write;
  logic                                              frame_end;
  logic                                              flush;
  lub_cnt_t                                          held_count;
  logic         [            3:0]                    returns_out;
  logic                                              rel_selected;
  logic         [     SLOT_W-1:0]                    rel_slot;

  always_comb begin
    ev                   = '0;
    ev.abort             = ev_abort_i;
    ev.drop              = ev_abort_i ? DROP_BUDGET : DROP_NONE;
    ev.ptr               = lub_ptr_t'(ev_ptr_i);
    ev.hdr.port          = lub_port_t'(ev_port_i);
    ev.hdr.first         = ev_first_i;
    ev.hdr.last          = ev_last_i || ev_abort_i;
    ev.hdr.bytes         = 8'd128;
    ev.res.dest.kind     = DEST_UNICAST;
    ev.res.dest.dest     = lub_queue_t'(QUEUE_BASE) + lub_queue_t'(ev_queue_i);
    rel                  = '0;
    rel.ptr              = lub_ptr_t'(rel_ptr_i);
    ret_frame            = '0;
    ret_frame.first      = lub_ptr_t'(sel_first_q[ret_slot_i]);
    ret_frame.desc.cells = sel_cells_q[ret_slot_i];
    hold                 = '0;
    hold_release         = '0;
    if (HOLD_EN) begin
      ev.hdr.epoch      = ev_epoch;
      ev.hdr.flow_valid = 1'b1;
      ev.hdr.flow_id    = ev_flow ? FLOW_HELD : '0;
      ev.res.flow_hit   = 1'b1;
      if (HOLD_KIND == KIND_PCP) begin
        // every frame carries the flow identifier that equals the key of the PCP hold
        ev.hdr.flow_id  = FLOW_ID_W'(PCP_HELD);
        ev.hdr.pcp      = ev_pcp;
        ev.res.flow_hit = ev_hit;
      end
      if (HOLD_KIND == KIND_REMOVAL) begin
        ev.hdr.pcp      = ev_pcp;
        ev.res.flow_hit = ev_hit;
      end
      for (int h = 0; h < int'(HOLDS); h++) begin
        hold[h].valid     = hold_valid_q[h];
        hold[h].key       = flow_key(lub_port_t'(0), FLOW_HELD);
        hold[h].epoch     = epoch_q;
        hold[h].new_queue = lub_queue_t'(QUEUE_BASE) + lub_queue_t'(hold_new_queue[h]);
        hold[h].pcp_set   = '1;
        hold_release[h]   = fence_release[h];
      end
      if (HOLD_KIND == KIND_PCP) begin
        hold[0].pcp_hold = 1'b1;
        hold[0].key      = flow_key(lub_port_t'(0), FLOW_ID_W'(PCP_HELD));
      end
      // a removal gives one hold for each destination of the port's PCP entries
      if ((HOLD_KIND == KIND_REMOVAL) && epoch_q[0]) begin
        hold[0].pcp_set = SET_LOW;
        hold[HOLDS-1].pcp_set = SET_HIGH;
      end
    end
  end

  // the held flow, its epochs and its hold
  always_comb begin
    commit            = HOLD_EN && commit_i;
    fence_release     = HOLD_EN ? release_i : '0;
    hold_end          = HOLD_EN ? end_i : '0;
    hold_new_queue[0] = epoch_q[0] ? LQ_W'(NEW_QUEUE) : LQ_W'(OLD_QUEUE);
    hold_old_queue    = epoch_q[0] ? LQ_W'(OLD_QUEUE) : LQ_W'(NEW_QUEUE);
    ev_hit            = ev_first_i ? ev_hit_i : open_hit_q[ev_port_i];
    ev_pcp            = ev_first_i ? ev_pcp_i : open_pcp_q[ev_port_i];
    ev_flow           = HOLD_EN && !ev_port_i && (ev_first_i ? ev_flow_i : open_flow_q[0]);
    ev_epoch          = ev_first_i ? epoch_q : open_epoch_q[ev_port_i];
    ev_new            = !epoch_before(ev_epoch, epoch_q);
    ev_flow_queue     = ev_epoch[0] ? LQ_W'(NEW_QUEUE) : LQ_W'(OLD_QUEUE);
    for (int q = 0; q < int'(NQ); q++) begin
      old_queues[q] = (LQ_W'(q) == hold_old_queue);
    end

    // the held flow of a PCP hold is every frame of its port and PCP that misses the table
    if (HOLD_KIND == KIND_PCP) begin
      ev_flow = HOLD_EN && !ev_port_i && !ev_hit && (ev_pcp == PCP_HELD);
    end

    // the held flow misses the table in the odd epochs, where the high PCPs take the split queue
    if (HOLD_KIND == KIND_REMOVAL) begin
      hold_new_queue[HOLDS-1] = epoch_q[0] ? LQ_W'(SPLIT_QUEUE) : LQ_W'(OLD_QUEUE);
      if (ev_flow) begin
        ev_hit = !ev_epoch[0];
      end
      if (ev_epoch[0] && ev_pcp[PRIO_W-1]) begin
        ev_flow_queue = LQ_W'(SPLIT_QUEUE);
      end
      for (int q = 0; q < int'(NQ); q++) begin
        old_queues[q] = epoch_q[0] ? (q == int'(OLD_QUEUE))
            : ((q == int'(NEW_QUEUE)) || (q == int'(SPLIT_QUEUE)));
      end
    end

    for (int h = 0; h < int'(HOLDS); h++) begin
      append_seen[h] = HOLD_EN && u_qm.release_hold && (u_qm.release_idx == HOLD_W'(h));
    end
    for (int p = 0; p < 2; p++) begin
      open_old[p] = open_q[p] && epoch_before(open_epoch_q[p], epoch_q);
    end
    drain_now = (hold_valid_q != '0) && !drained_q && (open_old == '0) && !old_end_q;
    park_hold = (HOLD_KIND == KIND_REMOVAL) && epoch_q[0] && ev_pcp[PRIO_W-1];
    park_now  = frame_end && ev_flow && ev_new && hold_valid_q[park_hold]
        && !appended_q[park_hold] && !append_seen[park_hold];
  end

  lub_qm #(
      .NUM_OUT   (NUM_OUT),
      .QUEUE_BASE(QUEUE_BASE),
      .MCAST_EN  (1'b0),
      .CELLS     (CELLS)
  ) u_qm (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_o     (init_done),
      .ev_valid_i      (ev_valid_i),
      .ev_i            (ev),
      .head_valid_o    (head_valid),
      .head_o          (head),
      .pop_valid_i     (pop_valid_i),
      .pop_queue_i     (pop_queue_i),
      .chain_rd_valid_i(chain_rd_valid_i),
      .chain_rd_ptr_i  (lub_ptr_t'(chain_rd_ptr_i)),
      .chain_rd_data_o (chain_rd_data),
      .rel_valid_i     (rel_valid_i),
      .rel_i           (rel),
      .rel_members_i   ('0),
      .ret_valid_i     (ret_valid_i),
      .ret_frame_i     (ret_frame),
      .free_valid_o    (free_valid),
      .free_ptr_o      (free_ptr),
      .chg_valid_o     (chg_valid),
      .chg_o           (chg),
      .flush_valid_i   (flush_valid_i),
      .flush_queue_i   (flush_queue_i),
      .flush_ready_o   (flush_ready),
      .walker_idle_o   (walker_idle),
      .hold_i          (hold),
      .hold_release_i  (hold_release),
      .hold_parked_o   (hold_parked),
      .done_valid_o    (done_valid),
      .done_port_o     (done_port),
      .done_epoch_o    (done_epoch),
      .done_queue_o    (done_queue),
      .done_drop_o     (done_drop),
      .done_lossless_o (done_lossless),
      .done_len_o      (done_len),
      .enq_frames_o    (enq_frames),
      .deq_frames_o    (deq_frames),
      .queue_frames_o  (queue_frames),
      .cells_held_o    (cells_held)
  );

  // derived views
  always_comb begin
    cell_write = ev_valid_i && !ev_abort_i;
    frame_end  = cell_write && ev_last_i;
    flush      = flush_valid_i && flush_ready;
    pop_first  = head[pop_queue_i].first[ADDR_W-1:0];
    for (int f = 0; f < 2; f++) begin
      free_cell[f]     = free_ptr[f][ADDR_W-1:0];
      free_in_range[f] = (32'(free_ptr[f]) < CELLS);
    end
    held_count  = '0;
    returns_out = '0;
    slot_busy   = '0;
    for (int c = 0; c < int'(CELLS); c++) begin
      discarding[c] = (state_q[c] == CELL_DISCARDING);
      held_count    = held_count + lub_cnt_t'(state_q[c] != CELL_FREE);
      returns_out   = returns_out + 4'(discarding[c] && returned_q[c] && last_q[c]);
      if (state_q[c] == CELL_SELECTED) begin
        slot_busy[slot_q[c]] = 1'b1;
      end
    end
    pop_slot  = '0;
    slot_open = 1'b0;
    for (int s = int'(SLOTS) - 1; s >= 0; s--) begin
      if (!slot_busy[s]) begin
        pop_slot  = SLOT_W'(s);
        slot_open = 1'b1;
      end
    end
    rel_selected = (state_q[rel_ptr_i] == CELL_SELECTED);
    rel_slot     = slot_q[rel_ptr_i];
  end

  // shadow update: frees, releases, returns, pop, flush, then the cell event
  always_comb begin
    state_d      = state_q;
    frame_d      = frame_q;
    queue_d      = queue_q;
    slot_d       = slot_q;
    port_d       = port_q;
    flow_d       = flow_q;
    last_d       = last_q;
    on_hold_d    = on_hold_q;
    returned_d   = returned_q;
    open_d       = open_q;
    open_first_d = open_first_q;
    open_size_d  = open_size_q;
    size_d       = size_q;
    touched_d    = touched_q;
    sel_first_d  = sel_first_q;
    sel_cells_d  = sel_cells_q;

    for (int f = 0; f < 2; f++) begin
      if (free_valid[f] && free_in_range[f]) begin
        state_d[free_cell[f]] = CELL_FREE;
      end
    end

    if (rel_valid_i) begin
      state_d[rel_ptr_i]  = CELL_RELEASED;
      touched_d[rel_slot] = 1'b1;
    end

    for (int c = 0; c < int'(CELLS); c++) begin
      if (ret_valid_i && (state_q[c] == CELL_SELECTED) && (slot_q[c] == ret_slot_i)) begin
        state_d[c]    = CELL_DISCARDING;
        returned_d[c] = 1'b1;
      end
    end

    if (pop_valid_i) begin
      touched_d[pop_slot]   = 1'b0;
      sel_first_d[pop_slot] = pop_first;
      sel_cells_d[pop_slot] = head[pop_queue_i].desc.cells;
    end
    for (int c = 0; c < int'(CELLS); c++) begin
      logic popped;
      popped = pop_valid_i && (state_q[c] == CELL_QUEUED) && (frame_q[c] == pop_first);
      if (popped) begin
        state_d[c] = CELL_SELECTED;
        slot_d[c]  = pop_slot;
      end
      if (flush && !popped && (state_q[c] == CELL_QUEUED) && (queue_q[c] == flush_queue_i)) begin
        state_d[c]    = CELL_DISCARDING;
        returned_d[c] = 1'b0;
      end
    end

    if (cell_write) begin
      state_d[ev_ptr_i]      = CELL_ASSEMBLING;
      port_d[ev_ptr_i]       = ev_port_i;
      flow_d[ev_ptr_i]       = ev_flow;
      last_d[ev_ptr_i]       = ev_last_i;
      returned_d[ev_ptr_i]   = 1'b0;
      frame_d[ev_ptr_i]      = ev_first_i ? ev_ptr_i : open_first_q[ev_port_i];
      open_d[ev_port_i]      = !ev_last_i;
      open_size_d[ev_port_i] = ev_first_i ? FRAME_CELLS_W'(1) : open_size_q[ev_port_i] + 1'b1;
      if (ev_first_i) begin
        open_first_d[ev_port_i] = ev_ptr_i;
      end
      if (ev_last_i) begin
        size_d[frame_d[ev_ptr_i]] = open_size_d[ev_port_i];
      end
    end
    for (int c = 0; c < int'(CELLS); c++) begin
      for (int h = 0; h < int'(HOLDS); h++) begin
        if (append_seen[h] && (state_q[c] == CELL_PARKED)
            && ((HOLDS == 1) || (on_hold_q[c] == 1'(h)))) begin
          state_d[c] = CELL_QUEUED;
        end
      end
      if ((state_d[c] == CELL_ASSEMBLING) && (port_d[c] == ev_port_i)) begin
        if (frame_end) begin
          state_d[c]   = park_now ? CELL_PARKED : CELL_QUEUED;
          queue_d[c]   = ev_queue_i;
          on_hold_d[c] = park_hold;
        end
        if (ev_valid_i && ev_abort_i) begin
          state_d[c] = CELL_DISCARDING;
        end
      end
    end
    if (ev_valid_i && ev_abort_i) begin
      open_d[ev_port_i] = 1'b0;
    end
  end

  // cells of frames in the old queue at the drain point, until they leave it
  always_comb begin
    for (int c = 0; c < int'(CELLS); c++) begin
      fenced_d[c] = fenced_q[c];
      if (drain_now) begin
        fenced_d[c] = (state_q[c] == CELL_QUEUED) && ((HOLD_KIND == KIND_REMOVAL)
            ? old_queues[queue_q[c]] : (queue_q[c] == hold_old_queue));
      end
      fenced_d[c] &= (state_d[c] == CELL_QUEUED);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q        <= lub_epoch_t'(EPOCH_START);
      hold_valid_q   <= '0;
      released_q     <= '0;
      appended_q     <= '0;
      drained_q      <= 1'b0;
      old_end_q      <= 1'b0;
      fenced_q       <= '0;
      drain_fenced_q <= 1'b0;
      parked_last_q  <= 1'b0;
      parked_hold_q  <= 1'b0;
    end else begin
      old_end_q <= ev_valid_i && (ev_last_i || ev_abort_i) && !ev_new;
      parked_last_q <= park_now;
      parked_hold_q <= park_hold;
      fenced_q <= fenced_d;
      if (drain_now) begin
        drained_q      <= 1'b1;
        drain_fenced_q <= (fenced_d != '0);
      end
      released_q   <= released_q | fence_release;
      appended_q   <= appended_q | append_seen;
      hold_valid_q <= hold_valid_q & ~hold_end;
      if (commit) begin
        epoch_q      <= epoch_q + 1'b1;
        hold_valid_q <= '1;
        released_q   <= '0;
        appended_q   <= '0;
        drained_q    <= 1'b0;
        // a removal gives two holds, adding the entry back one
        if (HOLD_KIND == KIND_REMOVAL) begin
          hold_valid_q[HOLDS-1] <= !epoch_q[0];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cell_write && ev_first_i) begin
      open_flow_q[ev_port_i]  <= ev_flow;
      open_epoch_q[ev_port_i] <= ev_epoch;
      open_hit_q[ev_port_i]   <= ev_hit_i;
      open_pcp_q[ev_port_i]   <= ev_pcp_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= '0;
      returned_q <= '0;
      open_q     <= '0;
      touched_q  <= '0;
    end else begin
      state_q    <= state_d;
      returned_q <= returned_d;
      open_q     <= open_d;
      touched_q  <= touched_d;
    end
  end

  always_ff @(posedge clk_i) begin
    frame_q      <= frame_d;
    queue_q      <= queue_d;
    slot_q       <= slot_d;
    port_q       <= port_d;
    flow_q       <= flow_d;
    last_q       <= last_d;
    on_hold_q    <= on_hold_d;
    open_first_q <= open_first_d;
    open_size_q  <= open_size_d;
    size_q       <= size_d;
    sel_first_q  <= sel_first_d;
    sel_cells_q  <= sel_cells_d;
  end

  // two frames of one queue, in enqueue order
  logic              track_a_q;
  logic              track_b_q;
  logic [ADDR_W-1:0] track_a_first_q;
  logic [ADDR_W-1:0] track_b_first_q;
  logic [  LQ_W-1:0] track_queue_q;
  logic [ADDR_W-1:0] end_first;
  logic              a_queued;
  logic              b_at_head;

  assign end_first = ev_first_i ? ev_ptr_i : open_first_q[ev_port_i];
  assign a_queued = (state_q[track_a_first_q] == CELL_QUEUED)
      && (frame_q[track_a_first_q] == track_a_first_q);
  assign b_at_head = track_b_q && head_valid[track_queue_q]
      && (head[track_queue_q].first == lub_ptr_t'(track_b_first_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_a_q <= 1'b0;
      track_b_q <= 1'b0;
    end else if (track_a_q && !a_queued) begin
      track_a_q <= 1'b0;
      track_b_q <= 1'b0;
    end else if (frame_end && track_i && !track_a_q && !park_now) begin
      track_a_q <= 1'b1;
    end else if (frame_end && track_i && track_a_q && !track_b_q
        && (ev_queue_i == track_queue_q)) begin
      track_b_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_end && track_i && !track_a_q && !park_now) begin
      track_a_first_q <= end_first;
      track_queue_q   <= ev_queue_i;
    end
    if (frame_end && track_i && track_a_q && !track_b_q) begin
      track_b_first_q <= end_first;
    end
  end

  // two frames of the held flow, in arrival order
  logic                    flow_a_q;
  logic                    flow_b_q;
  logic       [ADDR_W-1:0] flow_a_first_q;
  logic       [ADDR_W-1:0] flow_b_first_q;
  logic       [  LQ_W-1:0] flow_b_queue_q;
  logic       [  LQ_W-1:0] flow_a_queue_q;
  lub_epoch_t              flow_a_epoch_q;
  lub_epoch_t              flow_b_epoch_q;
  logic                    flow_split;
  logic                    flow_a_waiting;
  logic                    flow_b_waiting;
  logic                    flow_b_at_head;

  assign flow_a_waiting = ((state_q[flow_a_first_q] == CELL_QUEUED)
      || (state_q[flow_a_first_q] == CELL_PARKED)) && (frame_q[flow_a_first_q] == flow_a_first_q);
  assign flow_b_waiting = ((state_q[flow_b_first_q] == CELL_QUEUED)
      || (state_q[flow_b_first_q] == CELL_PARKED)) && (frame_q[flow_b_first_q] == flow_b_first_q);
  assign flow_b_at_head = flow_b_q && flow_b_waiting && head_valid[flow_b_queue_q]
      && (head[flow_b_queue_q].first == lub_ptr_t'(flow_b_first_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flow_a_q <= 1'b0;
      flow_b_q <= 1'b0;
    end else if (flow_a_q && !flow_a_waiting) begin
      flow_a_q <= 1'b0;
      flow_b_q <= 1'b0;
    end else if (flow_b_q && !flow_b_waiting) begin
      flow_b_q <= 1'b0;
    end else if (frame_end && ev_flow && flow_track_i && !flow_a_q) begin
      flow_a_q <= 1'b1;
    end else if (frame_end && ev_flow && flow_track_i && !flow_b_q) begin
      flow_b_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_end && ev_flow && flow_track_i && !flow_a_q) begin
      flow_a_first_q <= end_first;
      flow_a_queue_q <= ev_queue_i;
      flow_a_epoch_q <= ev_epoch;
    end
    if (frame_end && ev_flow && flow_track_i && flow_a_q && !flow_b_q) begin
      flow_b_first_q <= end_first;
      flow_b_queue_q <= ev_queue_i;
      flow_b_epoch_q <= ev_epoch;
    end
  end

  // frames of one epoch that their PCPs send to two queues keep no order between them
  assign flow_split = (HOLD_KIND == KIND_REMOVAL) && (flow_a_epoch_q == flow_b_epoch_q)
      && (flow_a_queue_q != flow_b_queue_q);

  // cycles in a row without a walker free while cells wait for one
  logic [GAP_W-1:0] gap_q;
  logic             waiting;

  assign waiting = (discarding != '0) && !free_valid[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '0;
    end else if (!waiting) begin
      gap_q <= '0;
    end else if (gap_q != '1) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  // pops in a row
  logic [3:0] pop_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_run_q <= '0;
    end else if (!pop_valid_i) begin
      pop_run_q <= '0;
    end else if (pop_run_q != '1) begin
      pop_run_q <= pop_run_q + 1'b1;
    end
  end

  // flush handshake
  logic            flush_wait_q;
  logic [LQ_W-1:0] flush_wait_queue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_wait_q <= 1'b0;
    end else begin
      flush_wait_q <= flush_valid_i && !flush_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    flush_wait_queue_q <= flush_queue_i;
  end

  // environment, as the unit contract states it
  logic env_port;
  logic env_write;
  logic env_pop;
  logic env_rel;
  logic env_ret;
  logic env_flush;
  logic env_hold;

  assign env_port = !(cell_write && (ev_first_i == open_q[ev_port_i]));
  assign env_write = !cell_write || ((state_q[ev_ptr_i] == CELL_FREE) && (32'(ev_queue_i) < QUEUES));
  assign env_pop = !pop_valid_i || ((32'(pop_queue_i) < QUEUES) && head_valid[pop_queue_i] && slot_open
      && ((POP_RUN == 0) || (32'(pop_run_q) < POP_RUN)));
  assign env_rel = !rel_valid_i || rel_selected;
  assign env_ret = !ret_valid_i || (slot_busy[ret_slot_i] && !touched_q[ret_slot_i]
      && !(rel_valid_i && rel_selected && (rel_slot == ret_slot_i)) && (32'(returns_out) < RETURNS));
  assign env_flush = (!flush_valid_i || (32'(flush_queue_i) < QUEUES))
      && (!flush_wait_q || (flush_valid_i && (flush_queue_i == flush_wait_queue_q)));
  always_comb begin
    env_hold = (!commit || (hold_valid_q == '0))
        && (!(frame_end && ev_flow) || (ev_queue_i == ev_flow_queue));
    for (int h = 0; h < int'(HOLDS); h++) begin
      env_hold &= (!fence_release[h]
          || (hold_valid_q[h] && drained_q && !released_q[h] && (fenced_q == '0)))
          && (!hold_end[h] || (hold_valid_q[h] && appended_q[h] && !hold_parked[h]));
    end
  end

  // properties
  logic prop_free_released;
  logic prop_free_discarded;
  logic prop_frees_differ;
  logic prop_held;
  logic prop_heads;
  logic prop_order;
  logic prop_walk_gap;
  logic prop_link_write;
  logic prop_frame_read;
  logic prop_side;
  logic prop_side_count;
  logic prop_open;
  logic prop_flow_order;
  logic prop_park;
  logic prop_append;
  logic prop_hold_state;
  lub_cnt_t [HOLDS-1:0] parked_frames;
  lub_ptr_t [HOLDS-1:0] side_head;
  lub_ptr_t [HOLDS-1:0] side_tail;
  lub_cnt_t [HOLDS-1:0] side_frames;
  logic [CELLS-1:0] in_old_queue;

  always_comb begin
    prop_free_released = !free_valid[0]
        || (free_in_range[0] && (state_q[free_cell[0]] == CELL_RELEASED));
    prop_free_discarded = !free_valid[1]
        || (free_in_range[1] && (state_q[free_cell[1]] == CELL_DISCARDING));
    prop_frees_differ = !(&free_valid) || (free_ptr[0] != free_ptr[1]);
    prop_held = (cells_held == held_count);
    prop_heads = 1'b1;
    for (int q = 0; q < int'(NQ); q++) begin
      logic [ADDR_W-1:0] first;
      first = head[q].first[ADDR_W-1:0];
      if (head_valid[q]) begin
        prop_heads &= (32'(q) < QUEUES) && (32'(head[q].first) < CELLS)
            && (state_q[first] == CELL_QUEUED) && (queue_q[first] == LQ_W'(q))
            && (frame_q[first] == first) && (head[q].desc.cells == size_q[first]);
      end
    end
    prop_order = !(track_a_q && a_queued && b_at_head);
    prop_walk_gap = (32'(gap_q) < WALK_GAP);
    prop_link_write = (2'(u_qm.queue_link_wr) + 2'(u_qm.walk_link_wr) + 2'(u_qm.park_link_wr)) <= 2'd1;
    prop_frame_read = !(u_qm.queue_rd && u_qm.walk_rd);
    prop_side_count = 1'b1;
    prop_side = 1'b1;
    for (int h = 0; h < int'(HOLDS); h++) begin
      logic [ADDR_W-1:0] head_cell;
      logic [ADDR_W-1:0] tail_cell;
      side_head[h] = u_qm.u_holds.side_head_q[h];
      side_tail[h] = u_qm.u_holds.side_tail_q[h];
      side_frames[h] = u_qm.u_holds.side_frames_q[h];
      head_cell = side_head[h][ADDR_W-1:0];
      tail_cell = side_tail[h][ADDR_W-1:0];
      parked_frames[h] = '0;
      for (int c = 0; c < int'(CELLS); c++) begin
        parked_frames[h] += lub_cnt_t'((state_q[c] == CELL_PARKED) && (frame_q[c] == ADDR_W'(c))
            && ((HOLDS == 1) || (on_hold_q[c] == 1'(h))));
      end
      prop_side_count &= !HOLD_EN || (parked_frames[h] == side_frames[h]
          + lub_cnt_t'(u_qm.u_holds.park_frame && (u_qm.u_holds.park_idx == HOLD_W'(h))));
      prop_side &= !HOLD_EN || (side_frames[h] == '0)
          || ((32'(side_head[h]) < CELLS) && (32'(side_tail[h]) < CELLS)
          && (state_q[head_cell] == CELL_PARKED) && (frame_q[head_cell] == head_cell)
          && (state_q[tail_cell] == CELL_PARKED) && (frame_q[tail_cell] == tail_cell)
          && ((HOLDS == 1)
          || ((on_hold_q[head_cell] == 1'(h)) && (on_hold_q[tail_cell] == 1'(h)))));
    end
    prop_side &= prop_side_count;
    prop_open = 1'b1;
    for (int p = 0; p < 2; p++) begin
      if (open_q[p]) begin
        prop_open &= (state_q[open_first_q[p]] == CELL_ASSEMBLING)
            && (port_q[open_first_q[p]] == 1'(p))
            && (frame_q[open_first_q[p]] == open_first_q[p]);
      end
    end
    for (int c = 0; c < int'(CELLS); c++) begin
      if (state_q[c] == CELL_ASSEMBLING) begin
        prop_open &= open_q[port_q[c]] && (frame_q[c] == open_first_q[port_q[c]]);
      end
    end
    prop_flow_order = !(flow_a_q && flow_a_waiting && flow_b_at_head && !flow_split);
    // no frame of the held flow left in an old queue at an append
    prop_append = 1'b1;
    for (int c = 0; c < int'(CELLS); c++) begin
      in_old_queue[c] = (HOLD_KIND == KIND_REMOVAL) ? old_queues[queue_q[c]]
          : (queue_q[c] == hold_old_queue);
      for (int h = 0; h < int'(HOLDS); h++) begin
        prop_append &= !(HOLD_EN && append_seen[h] && (side_frames[h] != '0) && flow_q[c]
            && (state_q[c] == CELL_QUEUED) && in_old_queue[c]);
      end
    end
    prop_park = !HOLD_EN || ((u_qm.u_holds.park_q == parked_last_q) && (!u_qm.u_holds.park_q
        || (u_qm.u_holds.park_idx_q == HOLD_W'((HOLDS == 1) ? 1'b0 : parked_hold_q))));
    prop_hold_state = !HOLD_EN || ((u_qm.u_holds.pending_q[NUM_HOLDS-1:HOLDS] == '0)
        && (!u_qm.u_holds.append_q || u_qm.u_holds.pending_q[u_qm.u_holds.append_idx_q])
        && !(u_qm.u_holds.park_q && u_qm.u_holds.append_q));
    for (int h = 0; h < int'(HOLDS); h++) begin
      prop_hold_state &= !HOLD_EN
          || ((!hold_valid_q[h] || (u_qm.u_holds.released_q[h] == appended_q[h]))
          && (!appended_q[h] || released_q[h])
          && (!u_qm.u_holds.pending_q[h] || (hold_valid_q[h] && released_q[h] && !appended_q[h])));
    end
    // the second hold of a removal stands only in the odd epochs, and a frame of the epoch
    // before stays open only until the drain point, which the destinations of a removal rely on
    if (HOLD_KIND == KIND_REMOVAL) begin
      prop_hold_state &= !hold_valid_q[HOLDS-1] || epoch_q[0];
      for (int h = 0; h < int'(HOLDS); h++) begin
        prop_hold_state &= !released_q[h] || drained_q;
      end
      for (int p = 0; p < 2; p++) begin
        prop_hold_state &= !open_q[p] || (open_epoch_q[p] == epoch_q)
            || ((open_epoch_q[p] == lub_epoch_t'(epoch_q - 1'b1)) && !drained_q
            && (hold_valid_q != '0));
      end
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
      assume (env_port);
      assume (env_write);
      assume (env_pop);
      assume (env_rel);
      assume (env_ret);
      assume (env_flush);
      assume (env_hold);
`ifdef CHECK_RELEASE
      assert (prop_free_released);
`endif
`ifdef CHECK_OWNERSHIP
      assert (prop_free_discarded);
      assert (prop_frees_differ);
      assert (prop_held);
`endif
`ifdef CHECK_HELD
      // the frees as the other proofs show them
      assume (prop_free_released);
      assume (prop_free_discarded);
      assert (prop_held);
`endif
`ifdef CHECK_HEADS
      assert (prop_heads);
`endif
`ifdef CHECK_ORDER
      assert (prop_order);
`endif
`ifdef CHECK_WALK
      assert (prop_walk_gap);
`endif
`ifdef CHECK_MEMORY
      assert (prop_link_write);
      assert (prop_frame_read);
`endif
`ifdef CHECK_SIDE
      assert (prop_side);
`endif
`ifdef CHECK_FLOW
      assert (prop_append);
      assert (prop_flow_order);
`endif
`ifdef CHECK_SIDE_COUNT
      assume (prop_free_released);
      assume (prop_free_discarded);
      assert (prop_open);
      assert (prop_park);
      assert (prop_hold_state);
      assert (prop_side_count);
`endif
`ifdef CHECK_PARK
      assert (prop_park);
      assert (prop_hold_state);
`endif
`ifdef CHECK_HOLD_COVER
      cover (append_seen[0] && (side_frames[0] > 1));
      cover (fence_release[0] && drain_fenced_q);
      cover (flow_a_q && flow_b_q && (state_q[flow_a_first_q] == CELL_QUEUED)
          && (state_q[flow_b_first_q] == CELL_PARKED));
      cover (flow_b_at_head && (flow_b_queue_q == hold_new_queue[0]) && appended_q[0]
          && drain_fenced_q);
`endif
`ifdef CHECK_SPLIT_COVER
      cover ((side_frames[0] != '0) && (side_frames[HOLDS-1] != '0) && (epoch_q[0]));
      cover (append_seen[HOLDS-1] && (side_frames[HOLDS-1] != '0) && (epoch_q[0]));
`endif
`ifdef CHECK_RESTORE_COVER
      cover (fence_release[0] && drain_fenced_q && !epoch_q[0]);
      cover (append_seen[0] && (side_frames[0] != '0) && !epoch_q[0]);
`endif
`ifdef CHECK_COVER
      cover (free_valid[0]);
      cover (free_valid[1]);
      cover (flush && (u_qm.u_queues.frames_q[flush_queue_i] > 1));
      cover (ret_valid_i);
      cover (pop_valid_i && (head[pop_queue_i].desc.cells > 1));
      cover (track_a_q && !a_queued && b_at_head);
`endif
    end
  end
`else
  // the same properties, as concurrent assertions for simulation
  EnvFirstOpensFrame :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    ev_valid_i && !ev_abort_i |-> ev_first_i == !open_q[ev_port_i]);
  EnvWriteFreeCell :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    ev_valid_i && !ev_abort_i |-> state_q[ev_ptr_i] == CELL_FREE && 32'(ev_queue_i) < QUEUES);
  EnvPopHead :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    pop_valid_i |-> 32'(pop_queue_i) < QUEUES && head_valid[pop_queue_i] && slot_open
      && (POP_RUN == 0 || 32'(pop_run_q) < POP_RUN));
  EnvReleaseSelected :
  assume property (@(posedge clk_i) disable iff (!rst_ni) rel_valid_i |-> rel_selected);
  EnvReturnUnread :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    ret_valid_i |-> slot_busy[ret_slot_i] && !touched_q[ret_slot_i]
      && !(rel_valid_i && rel_selected && rel_slot == ret_slot_i) && 32'(returns_out) < RETURNS);
  EnvFlushQueue :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    flush_valid_i |-> 32'(flush_queue_i) < QUEUES);
  EnvFlushHeld :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    flush_valid_i && !flush_ready |=> flush_valid_i && $stable(
      flush_queue_i
  ));

  FreeReleasedOnly :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid[0] |-> free_in_range[0] && state_q[free_cell[0]] == CELL_RELEASED);
  FreeDiscardedOnly :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid[1] |-> free_in_range[1] && state_q[free_cell[1]] == CELL_DISCARDING);
  FreesDiffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    &free_valid |-> free_ptr[0] != free_ptr[1]);
  HeldIsShadowCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cells_held == held_count);

  for (genvar q = 0; q < NQ; q++) begin : g_head
    HeadIsQueuedFrame :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid[q] |-> 32'(q) < QUEUES && 32'(head[q].first) < CELLS
        && state_q[head[q].first[ADDR_W-1:0]] == CELL_QUEUED
        && queue_q[head[q].first[ADDR_W-1:0]] == LQ_W'(q)
        && frame_q[head[q].first[ADDR_W-1:0]] == head[q].first[ADDR_W-1:0]
        && head[q].desc.cells == size_q[head[q].first[ADDR_W-1:0]]);
  end

  EnqueueOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_a_q && a_queued |-> !b_at_head);

  // the walker yields the frame reads to head refills, so it progresses only when pops pause
  if (POP_RUN != 0) begin : g_progress
    WalkerGap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      discarding != '0 |-> ##[0:WALK_GAP-1] (free_valid[1] || discarding == '0));

    for (genvar c = 0; c < CELLS; c++) begin : g_discard
      DiscardFreed :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
          discarding[c]
      ) |-> ##[1:DISCARD_BOUND] !discarding[c]);
    end
  end

  EnvHold :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_hold);

  SideListIsParked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prop_side);
  ParkOfHeldFlow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prop_park);
  HoldReleaseState :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prop_hold_state);
  AppendAfterOldFrames :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prop_append);
  FlowOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prop_flow_order);

  OneLinkWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {u_qm.queue_link_wr, u_qm.walk_link_wr, u_qm.park_link_wr}
  ));
  OneFrameRead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(u_qm.queue_rd && u_qm.walk_rd));
`endif

endmodule
