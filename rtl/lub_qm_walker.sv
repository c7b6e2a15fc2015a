`include "lub_assert.svh"

module lub_qm_walker
  import lub_pkg::*;
#(
    parameter  int unsigned RET_DEPTH  = 8,
    parameter  int unsigned COPY_PORTS = NUM_RU,
    localparam int unsigned PORT_IDX_W = $clog2(COPY_PORTS),
    localparam int unsigned COPIES_W   = $clog2(NUM_RU + 1)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // aborted frames with written cells
    input  logic                         discard_valid_i,
    input  lub_ptr_t                     discard_ptr_i,
    // flushed queues
    input  logic                         splice_valid_i,
    input  lub_ptr_t                     splice_head_i,
    input  lub_ptr_t                     splice_tail_i,
    // selected frames returned unsent
    input  logic                         ret_valid_i,
    input  lub_frame_t                   ret_frame_i,
    // descriptor and frame-link reads, left to the head refills first
    input  logic                         rd_busy_i,
    output logic                         rd_valid_o,
    output lub_ptr_t                     rd_ptr_o,
    // a walk needs only the cell count, the last budget, the accounting and the copy mask
    /* verilator lint_off UNUSEDSIGNAL */
    input  lub_desc_t                    desc_rd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lub_ptr_t                     link_rd_i,
    output logic                         link_wr_valid_o,
    output lub_ptr_t                     link_wr_ptr_o,
    output lub_ptr_t                     link_wr_next_o,
    // flushed copies, one discard list per port
    input  logic        [COPY_PORTS-1:0] disc_ready_i,
    input  lub_ptr_t    [COPY_PORTS-1:0] disc_first_i,
    output logic                         disc_fetch_o,
    output logic        [PORT_IDX_W-1:0] disc_port_o,
    // own chain-memory copy
    output logic                         chain_rd_valid_o,
    output lub_ptr_t                     chain_rd_ptr_o,
    input  lub_chain_t                   chain_rd_i,
    // cell frees and charge returns
    output logic                         free_valid_o,
    output lub_ptr_t                     free_ptr_o,
    output logic                         chg_valid_o,
    output lub_charge_t                  chg_o,
    // reads counted for cells of copies
    output logic                         cnt_valid_o,
    output lub_ptr_t                     cnt_ptr_o,
    output logic        [  COPIES_W-1:0] cnt_copies_o,
    output lub_charge_t                  cnt_chg_o,
    input  logic                         cnt_room_i,
    output logic                         idle_o
);

  localparam int unsigned NUM_SLOTS = 2;

  typedef logic [COPIES_W-1:0] copies_t;

  // a copy counts one read of each cell, another frame frees its cells
  typedef struct packed {
    lub_ptr_t                 first;
    logic [FRAME_CELLS_W-1:0] cells;
    lub_budget_e              last_budget;
    lub_acct_t                acct;
    logic                     copy;
    copies_t                  copies;
  } walk_frame_t;

  typedef struct packed {
    lub_ptr_t                 ptr;
    logic [FRAME_CELLS_W-1:0] remaining;
    lub_budget_e              last_budget;
    lub_acct_t                acct;
    logic                     copy;
    copies_t                  copies;
  } walk_slot_t;

  typedef struct packed {
    logic        slot;
    lub_ptr_t    ptr;
    logic        chained;
    lub_budget_e last_budget;
    lub_acct_t   acct;
    logic        copy;
    copies_t     copies;
  } walk_cell_t;

  function automatic copies_t member_count(logic [NUM_RU-1:0] members);
    copies_t total;
    total = '0;
    for (int m = 0; m < int'(NUM_RU); m++) begin
      total = total + copies_t'(members[m]);
    end
    return total;
  endfunction

  // discard list, linked through the frame-link memory
  logic                        known_q;
  logic                        known_d;
  lub_ptr_t                    next_q;
  lub_ptr_t                    next_d;
  lub_ptr_t                    tail_q;
  lub_ptr_t                    tail_d;

  // frame fetch in flight
  logic                        fetch_valid_q;
  logic                        fetch_copy_q;
  logic                        fetch_slot_q;
  lub_ptr_t                    fetch_ptr_q;
  logic                        fetch_last_q;

  // walk slots, two frames interleaved on the chain loop
  logic        [NUM_SLOTS-1:0] slot_valid_q;
  logic        [NUM_SLOTS-1:0] slot_valid_d;
  logic        [NUM_SLOTS-1:0] slot_busy_q;
  logic        [NUM_SLOTS-1:0] slot_busy_d;
  logic        [NUM_SLOTS-1:0] slot_reserved_q;
  logic        [NUM_SLOTS-1:0] slot_reserved_d;
  walk_slot_t  [NUM_SLOTS-1:0] slot_q;
  walk_slot_t  [NUM_SLOTS-1:0] slot_d;
  logic                        turn_q;

  // cell in the chain read, then the free
  logic                        cell_valid_q;
  walk_cell_t                  cell_q;
  logic                        free_valid_q;
  logic                        free_copy_q;
  copies_t                     free_copies_q;
  lub_ptr_t                    free_ptr_q;
  lub_charge_t                 free_chg_q;

  // returned frames
  localparam int unsigned RET_COUNT_W = $clog2(RET_DEPTH + 1);

  walk_frame_t                   ret_push;
  walk_frame_t                   ret_head;
  logic                          ret_full;
  logic                          ret_empty;
  logic                          ret_pop;
  logic        [RET_COUNT_W-1:0] ret_count;

  assign ret_push = '{
          first: ret_frame_i.first,
          cells: ret_frame_i.desc.cells,
          last_budget: ret_frame_i.desc.last_budget,
          acct: ret_frame_i.desc.acct,
          copy: ret_frame_i.desc.mcast,
          copies: member_count(ret_frame_i.desc.members)
      };

  lub_fifo #(
      .DEPTH(RET_DEPTH),
      .WIDTH($bits(walk_frame_t))
  ) u_ret_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (ret_valid_i),
      .push_data_i(ret_push),
      .full_o     (ret_full),
      .pop_i      (ret_pop),
      .pop_data_o (ret_head),
      .empty_o    (ret_empty),
      .count_o    (ret_count)
  );

  // walk one cell of a ready slot; a cell of a copy waits for room in the count queue
  logic       [NUM_SLOTS-1:0] slot_ready;
  logic       [NUM_SLOTS-1:0] slot_copy;
  logic                       walk;
  logic                       walk_slot;
  walk_slot_t                 walk_entry;
  logic                       walk_chained;

  always_comb begin
    for (int s = 0; s < int'(NUM_SLOTS); s++) begin
      slot_copy[s] = slot_q[s].copy;
    end
  end

  assign slot_ready       = slot_valid_q & ~slot_busy_q & (~slot_copy | {NUM_SLOTS{cnt_room_i}});
  assign walk             = (slot_ready != '0);
  assign walk_slot        = slot_ready[turn_q] ? turn_q : !turn_q;
  assign walk_entry       = slot_q[walk_slot];
  assign walk_chained     = (walk_entry.remaining != FRAME_CELLS_W'(1));

  assign chain_rd_valid_o = walk && walk_chained;
  assign chain_rd_ptr_o   = walk_entry.ptr;

  // slot loading: returned frames first, then the discard list, then flushed copies
  logic [NUM_SLOTS-1:0] slot_open;
  logic [NUM_SLOTS-1:0] slot_ending;
  logic                 ret_slot;
  logic                 fetch_slot;
  logic                 fetch;
  logic                 fetch_frame;
  logic                 fetch_copy;
  logic                 fetch_open;
  logic                 pending;
  logic                 none;

  // a slot walking its last cell takes the next frame in the same cycle
  always_comb begin
    for (int s = 0; s < int'(NUM_SLOTS); s++) begin
      slot_ending[s] = walk && !walk_chained && (walk_slot == 1'(s));
    end
  end

  assign slot_open  = (~slot_valid_q & ~slot_reserved_q) | slot_ending;
  assign ret_pop    = !ret_empty && (slot_open != '0);
  assign ret_slot   = !slot_open[0];
  assign fetch_open = ret_pop ? (slot_open == '1) : (slot_open != '0);
  assign fetch_slot = ret_pop ? 1'b1 : !slot_open[0];

  // copy lists of the ports in turn
  logic                  disc_any;
  // the grant index selects the list, so the one-hot grant is left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COPY_PORTS-1:0] disc_gnt;
  /* verilator lint_on UNUSEDSIGNAL */

  lub_rr_arb #(
      .N(COPY_PORTS)
  ) u_disc_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (disc_ready_i),
      .advance_i  (fetch_copy),
      .gnt_o      (disc_gnt),
      .gnt_idx_o  (disc_port_o),
      .gnt_valid_o(disc_any)
  );

  assign fetch        = (known_q || disc_any) && fetch_open && !rd_busy_i;
  assign fetch_frame  = fetch && known_q;
  assign fetch_copy   = fetch && !known_q;

  assign disc_fetch_o = fetch_copy;
  assign rd_valid_o   = fetch;
  assign rd_ptr_o     = known_q ? next_q : disc_first_i[disc_port_o];

  assign pending      = fetch_valid_q && !fetch_copy_q && !fetch_last_q;
  assign none         = !known_q && !pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
    end else begin
      fetch_valid_q <= fetch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch) begin
      fetch_slot_q <= fetch_slot;
      fetch_copy_q <= fetch_copy;
      fetch_ptr_q  <= rd_ptr_o;
      fetch_last_q <= (next_q == tail_q);
    end
  end

  // discard list appends
  logic     append;
  lub_ptr_t append_head;
  lub_ptr_t append_tail;

  assign append          = discard_valid_i || splice_valid_i;
  assign append_head     = discard_valid_i ? discard_ptr_i : splice_head_i;
  assign append_tail     = discard_valid_i ? discard_ptr_i : splice_tail_i;

  assign link_wr_valid_o = append && !none;
  assign link_wr_ptr_o   = tail_q;
  assign link_wr_next_o  = append_head;

  always_comb begin
    known_d = known_q;
    next_d  = next_q;
    tail_d  = tail_q;
    if (fetch_frame) begin
      known_d = 1'b0;
    end
    if (pending) begin
      known_d = 1'b1;
      next_d  = link_rd_i;
    end
    if (append) begin
      tail_d = append_tail;
      if (none || (fetch_frame && (next_q == tail_q))) begin
        known_d = 1'b1;
        next_d  = append_head;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= 1'b0;
    end else begin
      known_q <= known_d;
    end
  end

  always_ff @(posedge clk_i) begin
    next_q <= next_d;
    tail_q <= tail_d;
  end

  always_comb begin
    slot_valid_d    = slot_valid_q;
    slot_busy_d     = slot_busy_q;
    slot_reserved_d = slot_reserved_q;
    slot_d          = slot_q;

    // the chain word of the last walked cell gives the next pointer
    if (cell_valid_q && cell_q.chained) begin
      slot_busy_d[cell_q.slot] = 1'b0;
      slot_d[cell_q.slot].ptr  = chain_rd_i.next;
    end

    if (walk) begin
      if (walk_chained) begin
        slot_busy_d[walk_slot]      = 1'b1;
        slot_d[walk_slot].remaining = walk_entry.remaining - FRAME_CELLS_W'(1);
      end else begin
        slot_valid_d[walk_slot] = 1'b0;
      end
    end

    if (ret_pop) begin
      slot_valid_d[ret_slot] = 1'b1;
      slot_busy_d[ret_slot] = 1'b0;
      slot_d[ret_slot] = '{
          ptr: ret_head.first,
          remaining: ret_head.cells,
          last_budget: ret_head.last_budget,
          acct: ret_head.acct,
          copy: ret_head.copy,
          copies: ret_head.copies
      };
    end

    if (fetch) begin
      slot_reserved_d[fetch_slot] = 1'b1;
    end
    if (fetch_valid_q) begin
      slot_reserved_d[fetch_slot_q] = 1'b0;
      slot_valid_d[fetch_slot_q] = 1'b1;
      slot_busy_d[fetch_slot_q] = 1'b0;
      slot_d[fetch_slot_q] = '{
          ptr: fetch_ptr_q,
          remaining: desc_rd_i.cells,
          last_budget: desc_rd_i.last_budget,
          acct: desc_rd_i.acct,
          copy: fetch_copy_q,
          copies: member_count(desc_rd_i.members)
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q    <= '0;
      slot_busy_q     <= '0;
      slot_reserved_q <= '0;
      turn_q          <= 1'b0;
      cell_valid_q    <= 1'b0;
      free_valid_q    <= 1'b0;
    end else begin
      slot_valid_q    <= slot_valid_d;
      slot_busy_q     <= slot_busy_d;
      slot_reserved_q <= slot_reserved_d;
      turn_q          <= walk ? !walk_slot : turn_q;
      cell_valid_q    <= walk;
      free_valid_q    <= cell_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    slot_q <= slot_d;
    if (walk) begin
      cell_q <= '{
          slot: walk_slot,
          ptr: walk_entry.ptr,
          chained: walk_chained,
          last_budget: walk_entry.last_budget,
          acct: walk_entry.acct,
          copy: walk_entry.copy,
          copies: walk_entry.copies
      };
    end
    if (cell_valid_q) begin
      free_copy_q       <= cell_q.copy;
      free_copies_q     <= cell_q.copies;
      free_ptr_q        <= cell_q.ptr;
      free_chg_q.budget <= cell_q.chained ? chain_rd_i.budget : cell_q.last_budget;
      free_chg_q.acct   <= cell_q.acct;
    end
  end

  assign free_valid_o = free_valid_q && !free_copy_q;
  assign free_ptr_o = free_ptr_q;
  assign chg_valid_o = free_valid_o;
  assign chg_o = free_chg_q;

  assign cnt_valid_o = free_valid_q && free_copy_q;
  assign cnt_ptr_o = free_ptr_q;
  assign cnt_copies_o = free_copies_q;
  assign cnt_chg_o = free_chg_q;

  assign idle_o = none && !fetch_valid_q && (slot_valid_q == '0) && ret_empty && !cell_valid_q
      && !free_valid_q;

  `LUB_ASSERT(ReturnFits, ret_valid_i |-> !ret_full)
  `LUB_ASSERT(OneAppend, !(discard_valid_i && splice_valid_i))
  `LUB_ASSERT(ReadWhenFree, !(rd_valid_o && rd_busy_i))
  `LUB_ASSERT(SlotHasCells, walk |-> (walk_entry.remaining != '0))
  `LUB_ASSERT(FetchIntoOpenSlot, fetch |-> slot_open[fetch_slot])
  `LUB_ASSERT(ReturnIntoOpenSlot, ret_pop |-> slot_open[ret_slot])
  `LUB_ASSERT(ReturnDepthKnown, 32'(ret_count) <= RET_DEPTH)
  `LUB_ASSERT(CopyFetchOfReady, disc_fetch_o |-> disc_ready_i[disc_port_o])
  `LUB_ASSERT(CopyHasCopies, walk && walk_entry.copy |-> (walk_entry.copies != '0))

endmodule
