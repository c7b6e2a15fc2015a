module formal_qm_mcast
  import lub_pkg::*;
#(
    parameter int unsigned CELLS = 16,
    parameter int unsigned COPY_SLOTS = 2,
    // cycles from the last read or count of a multicast cell to its free
    parameter int unsigned FREE_BOUND = 7,
    localparam int unsigned NUM_OUT = NUM_RU,
    localparam int unsigned NQ = NUM_OUT * NUM_PRIOS,
    localparam int unsigned ADDR_W = $clog2(CELLS)
) (
    input logic              clk_i,
    input logic              rst_ni,
    // cell events from admission; a local queue is {member port, class}
    input logic              ev_valid_i,
    input logic              ev_port_i,
    input logic [ADDR_W-1:0] ev_ptr_i,
    input logic              ev_first_i,
    input logic              ev_last_i,
    input logic [       1:0] ev_queue_i,
    input logic              ev_mcast_i,
    input logic [       1:0] ev_members_i,
    input logic              ev_cls_i,
    // read engine
    input logic              pop_valid_i,
    input logic [       1:0] pop_queue_i,
    input logic              rel_valid_i,
    input logic [ADDR_W-1:0] rel_ptr_i,
    input logic              rel_port_i,
    // flush
    input logic              flush_valid_i,
    input logic [       1:0] flush_queue_i
);

  localparam logic [2:0] CELL_FREE = 3'd0;
  localparam logic [2:0] CELL_ASSEMBLING = 3'd1;
  localparam logic [2:0] CELL_QUEUED = 3'd2;
  localparam logic [2:0] CELL_SELECTED = 3'd3;
  localparam logic [2:0] CELL_RELEASED = 3'd4;
  localparam logic [2:0] CELL_DISCARDING = 3'd5;
  localparam logic [2:0] CELL_COPIED = 3'd6;
  localparam logic [2:0] CELL_COUNTED = 3'd7;

  // stimulus
  lub_cell_ev_t                                ev;
  lub_release_t                                rel;
  logic         [     NUM_RU-1:0]              rel_members;
  lub_hold_t    [  NUM_HOLDS-1:0]              hold;
  logic                                        ev_mcast;
  logic         [            1:0]              ev_members;
  logic                                        ev_cls;

  // responses
  logic                                        init_done;
  logic         [         NQ-1:0]              head_valid;
  lub_frame_t   [         NQ-1:0]              head;
  lub_chain_t                                  chain_rd_data;
  logic         [            1:0]              free_valid;
  lub_ptr_t     [            1:0]              free_ptr;
  logic         [            1:0]              chg_valid;
  lub_charge_t  [            1:0]              chg;
  logic                                        flush_ready;
  logic                                        walker_idle;
  logic         [  NUM_HOLDS-1:0]              hold_parked;
  logic                                        done_valid;
  lub_port_t                                   done_port;
  lub_epoch_t                                  done_epoch;
  lub_queue_t                                  done_queue;
  logic                                        done_queue_valid;
  logic                                        done_drop;
  logic                                        done_lossless;
  logic         [FRAME_LEN_W-1:0]              done_len;
  logic         [         NQ-1:0][       15:0] enq_frames;
  logic         [         NQ-1:0][       15:0] deq_frames;
  logic         [         NQ-1:0][       15:0] queue_frames;
  lub_cnt_t                                    cells_held;
  logic         [     NUM_RU-1:0]              copy_rel_valid;
  lub_copy_t    [     NUM_RU-1:0]              copy_rel;

  // shadow of every cell; copies of member ports 0 and 1, queued, being read or being walked
  logic         [      CELLS-1:0][        2:0] state_q;
  logic         [      CELLS-1:0][        2:0] state_d;
  logic         [      CELLS-1:0][ADDR_W-1:0] frame_q;
  logic         [      CELLS-1:0][ADDR_W-1:0] frame_d;
  logic         [      CELLS-1:0][        1:0] queue_q;
  logic         [      CELLS-1:0][        1:0] queue_d;
  logic         [      CELLS-1:0]              port_q;
  logic         [      CELLS-1:0]              port_d;
  logic         [      CELLS-1:0][        1:0] members_q;
  logic         [      CELLS-1:0][        1:0] members_d;
  logic         [      CELLS-1:0][        1:0] queued_q;
  logic         [      CELLS-1:0][        1:0] queued_d;
  logic         [      CELLS-1:0][        1:0] reading_q;
  logic         [      CELLS-1:0][        1:0] reading_d;
  logic         [      CELLS-1:0][        1:0] walking_q;
  logic         [      CELLS-1:0][        1:0] walking_d;
  logic         [      CELLS-1:0][        2:0] age_q;
  // member ports whose copy of the cell was read, and whose copy was flushed
  logic         [      CELLS-1:0][        1:0] copies_read_q;
  logic         [      CELLS-1:0][        1:0] copies_flushed_q;

  // open frame per ingress port
  logic         [            1:0]              open_q;
  logic         [            1:0]              open_d;
  logic         [            1:0][ADDR_W-1:0] open_first_q;
  logic         [            1:0][ADDR_W-1:0] open_first_d;
  logic         [            1:0]              open_mcast_q;
  logic         [            1:0][        1:0] open_members_q;
  logic         [            1:0]              open_cls_q;

  // derived views
  logic         [     ADDR_W-1:0]              pop_first;
  logic                                        pop_copy;
  logic         [            1:0][ADDR_W-1:0] free_cell;
  logic         [            1:0]              free_in_range;
  logic                                        cell_write;
  logic                                        frame_end;
  logic                                        flush;
  logic                                        count_valid;
  logic         [     ADDR_W-1:0]              count_cell;
  logic         [     NUM_RU-1:0]              linked;
  lub_cnt_t                                    held_count;
  logic         [            4:0]              queued_count;
  logic         [            4:0]              flight_count;
  logic         [            4:0]              copy_count;
  logic         [            4:0]              group_sum;

  function automatic logic [5:0] design_queue(logic [1:0] local_queue);
    return {2'b00, local_queue[1], 2'b00, local_queue[0]};
  endfunction

  always_comb begin
    ev_mcast   = ev_first_i ? ev_mcast_i : open_mcast_q[ev_port_i];
    ev_members = ev_first_i ? ev_members_i : open_members_q[ev_port_i];
    ev_cls     = ev_first_i ? ev_cls_i : open_cls_q[ev_port_i];
    ev                   = '0;
    ev.ptr               = lub_ptr_t'(ev_ptr_i);
    ev.hdr.port          = lub_port_t'(NUM_RU) + lub_port_t'(ev_port_i);
    ev.hdr.first         = ev_first_i;
    ev.hdr.last          = ev_last_i;
    ev.hdr.bytes         = 8'd128;
    ev.res.dest.kind     = ev_mcast ? DEST_MCAST : DEST_UNICAST;
    ev.res.dest.dest     = ev_mcast ? '0 : lub_queue_t'(design_queue(ev_queue_i));
    ev.res.dest.cls      = PRIO_W'(ev_cls);
    ev.charge.acct.mcast = ev_mcast;
    ev.charge.acct.cls   = PRIO_W'(ev_cls);
    ev.charge.acct.in_port = ev.hdr.port;
    ev.members           = ev_mcast ? NUM_RU'(ev_members) : '0;
    rel                  = '0;
    rel.ptr              = lub_ptr_t'(rel_ptr_i);
    rel.mcast            = (state_q[rel_ptr_i] == CELL_COPIED);
    rel_members          = rel.mcast ? NUM_RU'(members_q[rel_ptr_i]) : '0;
    hold                 = '0;
  end

  lub_qm #(
      .NUM_OUT   (NUM_OUT),
      .QUEUE_BASE(0),
      .MCAST_EN  (1'b1),
      .CELLS     (CELLS),
      .COPY_SLOTS(COPY_SLOTS)
  ) u_qm (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (init_done),
      .ev_valid_i        (ev_valid_i),
      .ev_i              (ev),
      .head_valid_o      (head_valid),
      .head_o            (head),
      .pop_valid_i       (pop_valid_i),
      .pop_queue_i       (design_queue(pop_queue_i)),
      .chain_rd_valid_i  (1'b0),
      .chain_rd_ptr_i    ('0),
      .chain_rd_data_o   (chain_rd_data),
      .rel_valid_i       (rel_valid_i),
      .rel_i             (rel),
      .rel_members_i     (rel_members),
      .ret_valid_i       (1'b0),
      .ret_frame_i       ('0),
      .free_valid_o      (free_valid),
      .free_ptr_o        (free_ptr),
      .chg_valid_o       (chg_valid),
      .chg_o             (chg),
      .flush_valid_i     (flush_valid_i),
      .flush_queue_i     (design_queue(flush_queue_i)),
      .flush_ready_o     (flush_ready),
      .walker_idle_o     (walker_idle),
      .hold_i            (hold),
      .hold_release_i    ('0),
      .hold_parked_o     (hold_parked),
      .done_valid_o      (done_valid),
      .done_port_o       (done_port),
      .done_epoch_o      (done_epoch),
      .done_queue_o      (done_queue),
      .done_queue_valid_o(done_queue_valid),
      .done_drop_o       (done_drop),
      .done_lossless_o   (done_lossless),
      .done_len_o        (done_len),
      .enq_frames_o      (enq_frames),
      .deq_frames_o      (deq_frames),
      .queue_frames_o    (queue_frames),
      .cells_held_o      (cells_held),
      .copy_rel_valid_o  (copy_rel_valid),
      .copy_rel_o        (copy_rel)
  );

  // derived views; the walker's counts and the links of a frame are read inside the unit
  always_comb begin
    cell_write  = ev_valid_i;
    frame_end   = ev_valid_i && ev_last_i;
    flush       = flush_valid_i && flush_ready;
    count_valid = u_qm.cnt_valid;
    count_cell  = u_qm.cnt_ptr[ADDR_W-1:0];
    linked      = u_qm.linked;
    pop_first = head[design_queue(pop_queue_i)].first[ADDR_W-1:0];
    pop_copy  = head[design_queue(pop_queue_i)].desc.mcast;
    for (int f = 0; f < 2; f++) begin
      free_cell[f]     = free_ptr[f][ADDR_W-1:0];
      free_in_range[f] = (32'(free_ptr[f]) < CELLS);
    end
    held_count   = '0;
    queued_count = '0;
    flight_count = '0;
    copy_count   = '0;
    group_sum    = '0;
    for (int c = 0; c < int'(CELLS); c++) begin
      logic in_queue;
      logic in_flight;
      logic in_copy;
      in_queue     = (state_q[c] == CELL_ASSEMBLING) || (state_q[c] == CELL_QUEUED);
      in_flight    = (state_q[c] == CELL_SELECTED) || (state_q[c] == CELL_RELEASED)
          || (state_q[c] == CELL_DISCARDING);
      in_copy      = (state_q[c] == CELL_COPIED) || (state_q[c] == CELL_COUNTED);
      held_count   = held_count + lub_cnt_t'(state_q[c] != CELL_FREE);
      queued_count = queued_count + 5'(in_queue);
      flight_count = flight_count + 5'(in_flight);
      copy_count   = copy_count + 5'(in_copy);
      // the sum of the three counts, taken cell by cell
      group_sum    = group_sum + 5'(in_queue) + 5'(in_flight) + 5'(in_copy);
    end
  end

  // shadow update: frees, releases, walker counts, pop, flush, then the cell event
  always_comb begin
    state_d      = state_q;
    frame_d      = frame_q;
    queue_d      = queue_q;
    port_d       = port_q;
    members_d    = members_q;
    queued_d     = queued_q;
    reading_d    = reading_q;
    walking_d    = walking_q;
    open_d       = open_q;
    open_first_d = open_first_q;

    for (int f = 0; f < 2; f++) begin
      if (free_valid[f] && free_in_range[f]) begin
        state_d[free_cell[f]] = CELL_FREE;
      end
    end

    if (rel_valid_i) begin
      if (state_q[rel_ptr_i] == CELL_COPIED) begin
        reading_d[rel_ptr_i][rel_port_i] = 1'b0;
      end else begin
        state_d[rel_ptr_i] = CELL_RELEASED;
      end
    end

    if (count_valid && (walking_q[count_cell] != '0)) begin
      walking_d[count_cell] = walking_q[count_cell] - 2'd1;
    end

    for (int c = 0; c < int'(CELLS); c++) begin
      logic popped;
      popped = pop_valid_i && (frame_q[c] == pop_first) && !pop_copy && (state_q[c] == CELL_QUEUED);
      if (popped) begin
        state_d[c] = CELL_SELECTED;
      end
      if (flush && !popped && (state_q[c] == CELL_QUEUED) && (queue_q[c] == flush_queue_i)) begin
        state_d[c] = CELL_DISCARDING;
      end
    end
    for (int c = 0; c < int'(CELLS); c++) begin
      for (int p = 0; p < 2; p++) begin
        logic taken;
        taken = pop_valid_i && pop_copy && (pop_queue_i == {1'(p), queue_q[c][0]})
            && (state_q[c] == CELL_COPIED) && (frame_q[c] == pop_first) && queued_q[c][p];
        if (taken) begin
          queued_d[c][p]  = 1'b0;
          reading_d[c][p] = 1'b1;
        end
        if (flush && !taken && (state_q[c] == CELL_COPIED) && queued_q[c][p]
            && (flush_queue_i == {1'(p), queue_q[c][0]})) begin
          queued_d[c][p]  = 1'b0;
          walking_d[c]    = walking_d[c] + 2'd1;
        end
      end
    end

    if (cell_write) begin
      state_d[ev_ptr_i]  = CELL_ASSEMBLING;
      port_d[ev_ptr_i]   = ev_port_i;
      frame_d[ev_ptr_i]  = ev_first_i ? ev_ptr_i : open_first_q[ev_port_i];
      open_d[ev_port_i]  = !ev_last_i;
      if (ev_first_i) begin
        open_first_d[ev_port_i] = ev_ptr_i;
      end
    end
    for (int c = 0; c < int'(CELLS); c++) begin
      if (frame_end && (state_d[c] == CELL_ASSEMBLING) && (port_d[c] == ev_port_i)) begin
        if (!ev_mcast) begin
          state_d[c] = CELL_QUEUED;
          queue_d[c] = ev_queue_i;
        end else if (linked[1:0] == '0) begin
          state_d[c] = CELL_DISCARDING;
        end else begin
          state_d[c]   = CELL_COPIED;
          queue_d[c]   = {1'b0, ev_cls};
          members_d[c] = linked[1:0];
          queued_d[c]  = linked[1:0];
          reading_d[c] = '0;
          walking_d[c] = '0;
        end
      end
    end
    for (int c = 0; c < int'(CELLS); c++) begin
      if ((state_d[c] == CELL_COPIED) && (queued_d[c] == '0) && (reading_d[c] == '0)
          && (walking_d[c] == '0)) begin
        state_d[c] = CELL_COUNTED;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      open_q  <= '0;
    end else begin
      state_q <= state_d;
      open_q  <= open_d;
    end
  end

  always_ff @(posedge clk_i) begin
    frame_q      <= frame_d;
    queue_q      <= queue_d;
    port_q       <= port_d;
    members_q    <= members_d;
    queued_q     <= queued_d;
    reading_q    <= reading_d;
    walking_q    <= walking_d;
    open_first_q <= open_first_d;
    if (ev_valid_i && ev_first_i) begin
      open_mcast_q[ev_port_i]   <= ev_mcast_i;
      open_members_q[ev_port_i] <= ev_members_i;
      open_cls_q[ev_port_i]     <= ev_cls_i;
    end
    for (int c = 0; c < int'(CELLS); c++) begin
      for (int p = 0; p < 2; p++) begin
        if (cell_write && (ev_ptr_i == ADDR_W'(c))) begin
          copies_read_q[c][p]    <= 1'b0;
          copies_flushed_q[c][p] <= 1'b0;
        end else begin
          if (rel_valid_i && (rel_ptr_i == ADDR_W'(c)) && (state_q[c] == CELL_COPIED)
              && (rel_port_i == 1'(p))) begin
            copies_read_q[c][p] <= 1'b1;
          end
          if (queued_q[c][p] && !queued_d[c][p] && !reading_d[c][p]) begin
            copies_flushed_q[c][p] <= 1'b1;
          end
        end
      end
      if (state_q[c] != CELL_COUNTED) begin
        age_q[c] <= '0;
      end else if (age_q[c] != '1) begin
        age_q[c] <= age_q[c] + 3'd1;
      end
    end
  end

  // flush handshake
  logic       flush_wait_q;
  logic [1:0] flush_wait_queue_q;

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
  logic env_flush;
  logic env_init;

  assign env_port = !cell_write || (ev_first_i == !open_q[ev_port_i]);
  assign env_write = !cell_write || (state_q[ev_ptr_i] == CELL_FREE);
  assign env_pop = !pop_valid_i || head_valid[design_queue(pop_queue_i)];
  assign env_rel = !rel_valid_i || (state_q[rel_ptr_i] == CELL_SELECTED)
      || ((state_q[rel_ptr_i] == CELL_COPIED) && reading_q[rel_ptr_i][rel_port_i]);
  assign env_flush = !flush_wait_q || (flush_valid_i && (flush_queue_i == flush_wait_queue_q));
  // counts are kept only after their clearing pass
  assign env_init = init_done || (!rel_valid_i && !flush_valid_i
      && !(frame_end && ev_mcast && (linked[1:0] == '0)));

  // properties
  logic prop_free_read;
  logic prop_free_walk;
  logic prop_frees_differ;
  logic prop_held;
  logic prop_sum;
  logic prop_heads;
  logic prop_count;
  logic prop_freed_in_time;
  logic prop_read_flush_free;

  always_comb begin
    prop_free_read = !free_valid[0] || (free_in_range[0]
        && ((state_q[free_cell[0]] == CELL_RELEASED) || (state_q[free_cell[0]] == CELL_COUNTED)));
    prop_free_walk = !free_valid[1] || (free_in_range[1]
        && ((state_q[free_cell[1]] == CELL_DISCARDING) || (state_q[free_cell[1]] == CELL_COUNTED)));
    prop_frees_differ = !(&free_valid) || (free_ptr[0] != free_ptr[1]);
    prop_held = (cells_held == held_count);
    prop_sum = (cells_held == lub_cnt_t'(group_sum));
    prop_heads = 1'b1;
    for (int q = 0; q < int'(NQ); q++) begin
      if ((q != int'(design_queue(2'(0)))) && (q != int'(design_queue(2'(1))))
          && (q != int'(design_queue(2'(2)))) && (q != int'(design_queue(2'(3))))) begin
        prop_heads &= !head_valid[q];
      end
    end
    for (int l = 0; l < 4; l++) begin
      logic [ADDR_W-1:0] first;
      first = head[design_queue(2'(l))].first[ADDR_W-1:0];
      if (head_valid[design_queue(2'(l))]) begin
        prop_heads &= (32'(head[design_queue(2'(l))].first) < CELLS) && (frame_q[first] == first);
        if (head[design_queue(2'(l))].desc.mcast) begin
          prop_heads &= (state_q[first] == CELL_COPIED) && queued_q[first][l/2]
              && (queue_q[first][0] == 1'(l));
        end else begin
          prop_heads &= (state_q[first] == CELL_QUEUED) && (queue_q[first] == 2'(l));
        end
      end
    end
    prop_count = !count_valid || ((32'(u_qm.cnt_ptr) < CELLS) && (state_q[count_cell] == CELL_COPIED)
        && (walking_q[count_cell] != '0));
    prop_read_flush_free = 1'b0;
    for (int f = 0; f < 2; f++) begin
      prop_read_flush_free |= free_valid[f] && (state_q[free_cell[f]] == CELL_COUNTED)
          && (copies_read_q[free_cell[f]] != '0) && (copies_flushed_q[free_cell[f]] != '0);
    end
    prop_freed_in_time = 1'b1;
    for (int c = 0; c < int'(CELLS); c++) begin
      prop_freed_in_time &= (32'(age_q[c]) < FREE_BOUND);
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
      assume (env_flush);
      assume (env_init);
`ifdef CHECK_LISTS
      assert (prop_free_read);
      assert (prop_free_walk);
      assert (prop_frees_differ);
      assert (prop_count);
`endif
`ifdef CHECK_LAST
      assert (prop_free_read);
      assert (prop_free_walk);
      assert (prop_freed_in_time);
`endif
`ifdef CHECK_COVER
      // a cell freed after both its copies were read, and one freed after a read and a flush
      cover (free_valid[0] && (state_q[free_cell[0]] == CELL_COUNTED)
          && (copies_read_q[free_cell[0]] == 2'b11));
      cover (prop_read_flush_free);
      cover (prop_sum && (copy_count != '0) && (flight_count != '0) && (queued_count != '0));
`endif
`ifdef CHECK_SUM
      // the frees as the bounded proofs show them
      assume (prop_free_read);
      assume (prop_free_walk);
      assume (prop_frees_differ);
      assert (prop_held);
      assert (prop_sum);
`endif
`ifdef CHECK_HEADS
      assert (prop_heads);
`endif
    end
  end
`else
  // the same properties, as concurrent assertions for simulation
  EnvFirstOpensFrame :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    ev_valid_i |-> ev_first_i == !open_q[ev_port_i]);
  EnvWriteFreeCell :
  assume property (@(posedge clk_i) disable iff (!rst_ni) ev_valid_i |-> state_q[ev_ptr_i] == CELL_FREE);
  EnvPopHead :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    pop_valid_i |-> head_valid[design_queue(pop_queue_i)]);
  EnvReleaseRead :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    rel_valid_i |-> state_q[rel_ptr_i] == CELL_SELECTED
      || (state_q[rel_ptr_i] == CELL_COPIED && reading_q[rel_ptr_i][rel_port_i]));
  EnvFlushHeld :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    flush_valid_i && !flush_ready |=> flush_valid_i && $stable(
      flush_queue_i
  ));
  EnvAfterInit :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    !init_done |-> !rel_valid_i && !flush_valid_i && !(frame_end && ev_mcast && linked[1:0] == '0));

  FreeReadOnly :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid[0] |-> free_in_range[0]
      && (state_q[free_cell[0]] == CELL_RELEASED || state_q[free_cell[0]] == CELL_COUNTED));
  FreeWalkOnly :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid[1] |-> free_in_range[1]
      && (state_q[free_cell[1]] == CELL_DISCARDING || state_q[free_cell[1]] == CELL_COUNTED));
  FreesDiffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &free_valid |-> free_ptr[0] != free_ptr[1]);
  HeldIsShadowCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cells_held == held_count);
  CellsAddUp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cells_held == lub_cnt_t'(group_sum));
  HeadsOnOneList :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prop_heads);
  CountOfWalkedCopy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_valid |-> 32'(u_qm.cnt_ptr) < CELLS && state_q[count_cell] == CELL_COPIED
      && walking_q[count_cell] != '0);

  for (genvar c = 0; c < CELLS; c++) begin : g_last
    FreedOnLastRead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q[c] == CELL_COUNTED |-> ##[0:FREE_BOUND-1] state_q[c] != CELL_COUNTED);
  end
`endif

endmodule
