`include "lub_assert.svh"

module lub_tx_egress
  import lub_pkg::*;
#(
    parameter int unsigned DATA_W = DU_DATA_W,
    parameter int unsigned FIFO_CELLS = 8,
    localparam int unsigned KEEP_W = DATA_W / 8
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   init_done_i,
    input  logic [       TS_W-1:0] now_i,
    // cell reads issued for this port, in order
    input  logic                   issue_i,
    input  logic                   issue_first_i,
    input  logic                   issue_last_i,
    input  logic [CELL_BYTE_W-1:0] issue_bytes_i,
    input  logic [FRAME_LEN_W-1:0] issue_len_i,
    input  logic [       TS_W-1:0] issue_ts_i,
    input  logic [     PRIO_W-1:0] issue_prio_i,
    input  logic [     PRIO_W-1:0] issue_cls_i,
    output logic                   full_o,
    // read data of those cells
    input  logic                   cell_valid_i,
    input  logic [     CELL_W-1:0] cell_data_i,
    // egress stream
    output logic [     DATA_W-1:0] m_tdata_o,
    output logic [     KEEP_W-1:0] m_tkeep_o,
    output logic                   m_tlast_o,
    output logic [ RES_TIME_W-1:0] m_tuser_o,
    output logic                   m_tvalid_o,
    input  logic                   m_tready_i,
    // events
    output logic                   beat_o,
    output logic                   end_o,
    output logic [     PRIO_W-1:0] end_prio_o,
    output logic                   boundary_o,
    output logic                   txf_valid_o,
    output logic [FRAME_LEN_W-1:0] txf_len_o,
    output logic [     PRIO_W-1:0] txf_prio_o,
    output logic [     PRIO_W-1:0] txf_cls_o,
    output logic [ RES_TIME_W-1:0] txf_res_time_o
);

  localparam int unsigned BEATS = CELL_W / DATA_W;
  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned KEEP_IDX_W = $clog2(KEEP_W);
  localparam int unsigned SLOT_W = (FIFO_CELLS > 1) ? $clog2(FIFO_CELLS) : 1;
  localparam int unsigned COUNT_W = $clog2(FIFO_CELLS + 1);
  // a cell lasts two beats on a wide port, less than the gap to the next cell of a new frame
  localparam bit LEAD_CELL = (BEATS <= 2);
  localparam int unsigned HIGH_W = TS_W - RES_TIME_W;

  typedef struct packed {
    logic first;
    logic last;
    logic [CELL_BYTE_W-1:0] bytes;
    logic [FRAME_LEN_W-1:0] len;
    logic [PRIO_W-1:0] prio;
    logic [PRIO_W-1:0] cls;
  } cell_info_t;

  cell_info_t                   issue_info;
  cell_info_t                   head_info;
  logic                         cur_first_q;
  logic                         cur_last_q;
  logic       [FRAME_LEN_W-1:0] cur_len_q;
  logic       [     PRIO_W-1:0] cur_prio_q;
  logic       [     PRIO_W-1:0] cur_cls_q;
  logic                         info_empty;
  logic       [    COUNT_W-1:0] info_count;
  logic       [     SLOT_W-1:0] wr_slot_q;
  logic       [     SLOT_W-1:0] rd_slot_q;
  logic       [    COUNT_W-1:0] stored_q;
  logic       [     CELL_W-1:0] cur_data;
  logic                         load;
  logic                         cur_valid_q;
  logic       [     BEAT_W-1:0] beat_q;
  logic       [     BEAT_W-1:0] last_beat_q;
  logic       [     KEEP_W-1:0] last_keep_q;
  logic       [ RES_TIME_W-1:0] res_time_q;
  logic       [     BEAT_W-1:0] head_last_beat;
  logic       [     KEEP_W-1:0] head_last_keep;
  logic       [ KEEP_IDX_W-1:0] head_last_fill;
  logic       [ RES_TIME_W-1:0] head_res_time;
  logic       [       TS_W-1:0] stamp_q        [FIFO_CELLS];
  logic       [     SLOT_W-1:0] stamp_wr_q;
  logic       [ FIFO_CELLS-1:0] head_pick_q;
  logic       [ FIFO_CELLS-1:0] next_pick_q;
  logic       [       TS_W-1:0] head_stamp;
  logic       [       TS_W-1:0] next_stamp;
  logic       [ RES_TIME_W-1:0] head_ahead_q;
  logic       [ RES_TIME_W-1:0] next_ahead_q;
  logic                         loaded_q;
  logic                         held;
  logic                         waiting;
  logic                         on_last_beat;
  logic                         accept;
  logic                         cell_done;
  logic                         frame_start;
  logic                         mid_frame_q;

  function automatic logic [SLOT_W-1:0] next_slot(logic [SLOT_W-1:0] slot);
    return (32'(slot) == FIFO_CELLS - 1) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [FIFO_CELLS-1:0] rotate(logic [FIFO_CELLS-1:0] pick);
    return (pick << 1) | (pick >> (FIFO_CELLS - 1));
  endfunction

  // residence in the next cycle, saturated, with the low and high halves subtracted apart
  function automatic logic [RES_TIME_W-1:0] residence_ahead(logic [TS_W-1:0] now,
                                                            logic [TS_W-1:0] ts);
    logic [RES_TIME_W+1:0] low;
    logic [    HIGH_W-1:0] high;
    logic                  in_range;
    low  = {2'b00, now[RES_TIME_W-1:0]} - {2'b00, ts[RES_TIME_W-1:0]} + (RES_TIME_W + 2)'(2);
    high = now[TS_W-1:RES_TIME_W] - ts[TS_W-1:RES_TIME_W];
    case (low[RES_TIME_W+1:RES_TIME_W])
      2'b00:   in_range = (high == '0);
      2'b01:   in_range = (high == '1);
      default: in_range = (high == HIGH_W'(1));
    endcase
    return in_range ? low[RES_TIME_W-1:0] : '1;
  endfunction

  // one entry per cell read issued and not yet unpacked, so a full list stops the reads
  assign issue_info = '{
          first: issue_first_i,
          last: issue_last_i,
          bytes: issue_bytes_i,
          len: issue_len_i,
          prio: issue_prio_i,
          cls: issue_cls_i
      };

  lub_fifo #(
      .DEPTH(FIFO_CELLS),
      .WIDTH($bits(cell_info_t))
  ) u_info (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (issue_i),
      .push_data_i(issue_info),
      .full_o     (full_o),
      .pop_i      (load),
      .pop_data_o (head_info),
      .empty_o    (info_empty),
      .count_o    (info_count)
  );

  // cell storage
  lub_ram_1r1w #(
      .DEPTH(FIFO_CELLS),
      .WIDTH(CELL_W)
  ) u_cells (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (cell_valid_i),
      .wr_addr_i(wr_slot_q),
      .wr_data_i(cell_data_i),
      .rd_en_i  (load),
      .rd_addr_i(rd_slot_q),
      .rd_data_o(cur_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_slot_q <= '0;
      rd_slot_q <= '0;
      stored_q  <= '0;
    end else begin
      if (cell_valid_i) begin
        wr_slot_q <= next_slot(wr_slot_q);
      end
      if (load) begin
        rd_slot_q <= next_slot(rd_slot_q);
      end
      stored_q <= stored_q + COUNT_W'(cell_valid_i) - COUNT_W'(load);
    end
  end

  // beat layout of the next cell
  assign head_last_beat = BEAT_W'((head_info.bytes - 1'b1) >> KEEP_IDX_W);

  assign head_last_fill = KEEP_IDX_W'(head_info.bytes - 1'b1);

  always_comb begin
    for (int i = 0; i < KEEP_W; i++) begin
      head_last_keep[i] = (i <= int'(head_last_fill));
    end
  end

  // timestamps of the issued cells
  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      stamp_q[stamp_wr_q] <= issue_ts_i;
    end
  end

  // The stamps are picked by one-hot registers of their own, because the cell slot already
  // fans out over the whole cell width.
  always_comb begin
    head_stamp = '0;
    next_stamp = '0;
    for (int i = 0; i < int'(FIFO_CELLS); i++) begin
      head_stamp |= stamp_q[i] & {TS_W{head_pick_q[i]}};
      next_stamp |= stamp_q[i] & {TS_W{next_pick_q[i]}};
    end
  end

  // The residence of the head and of the entry behind it is taken a cycle before their load.
  // A cell arrives at least a cycle after its issue, so both stamps are written by then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_wr_q   <= '0;
      head_pick_q  <= FIFO_CELLS'(1);
      next_pick_q  <= rotate(FIFO_CELLS'(1));
      head_ahead_q <= '0;
      next_ahead_q <= '0;
      loaded_q     <= 1'b0;
    end else begin
      if (issue_i) begin
        stamp_wr_q <= next_slot(stamp_wr_q);
      end
      if (load) begin
        head_pick_q <= next_pick_q;
        next_pick_q <= rotate(next_pick_q);
      end
      head_ahead_q <= residence_ahead(now_i, head_stamp);
      next_ahead_q <= residence_ahead(now_i, next_stamp);
      loaded_q     <= load;
    end
  end

  // counted from the cycle after the load, and on while the first beat waits
  assign head_res_time = loaded_q ? next_ahead_q : head_ahead_q;

  // unpacking
  assign on_last_beat = (beat_q == last_beat_q);
  assign accept = m_tvalid_o && m_tready_i;
  assign cell_done = accept && on_last_beat;
  assign load = (!cur_valid_q || cell_done) && (stored_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      beat_q      <= '0;
      last_beat_q <= '0;
      last_keep_q <= '0;
      res_time_q  <= '0;
      cur_first_q <= 1'b0;
      cur_last_q  <= 1'b0;
      cur_len_q   <= '0;
      cur_prio_q  <= '0;
      cur_cls_q   <= '0;
    end else if (load) begin
      cur_valid_q <= 1'b1;
      beat_q      <= '0;
      last_beat_q <= head_last_beat;
      last_keep_q <= head_last_keep;
      res_time_q  <= head_res_time;
      cur_first_q <= head_info.first;
      cur_last_q  <= head_info.last;
      cur_len_q   <= head_info.len;
      cur_prio_q  <= head_info.prio;
      cur_cls_q   <= head_info.cls;
    end else if (cell_done) begin
      cur_valid_q <= 1'b0;
    end else if (accept) begin
      beat_q <= beat_q + 1'b1;
    end else if (waiting && (res_time_q != '1)) begin
      res_time_q <= res_time_q + 1'b1;
    end
  end

  // a frame of several cells goes out once its second cell is stored as well
  assign held = LEAD_CELL && cur_first_q && !cur_last_q && (stored_q == '0);
  assign waiting = cur_valid_q && frame_start && !m_tvalid_o;

  assign m_tvalid_o = cur_valid_q && init_done_i && !held;
  assign m_tdata_o = cur_data[beat_q*DATA_W+:DATA_W];
  assign m_tkeep_o = on_last_beat ? last_keep_q : '1;
  assign m_tlast_o = cur_last_q && on_last_beat;
  assign frame_start = cur_first_q && (beat_q == '0);
  assign m_tuser_o = frame_start ? res_time_q : '0;
  assign beat_o = accept;
  assign end_o = accept && m_tlast_o;
  assign end_prio_o = cur_prio_q;

  // wire boundary and frame events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_frame_q    <= 1'b0;
      txf_valid_o    <= 1'b0;
      txf_len_o      <= '0;
      txf_prio_o     <= '0;
      txf_cls_o      <= '0;
      txf_res_time_o <= '0;
    end else begin
      if (accept) begin
        mid_frame_q <= !m_tlast_o;
      end
      txf_valid_o <= accept && frame_start;
      if (accept && frame_start) begin
        txf_len_o      <= cur_len_q;
        txf_prio_o     <= cur_prio_q;
        txf_cls_o      <= cur_cls_q;
        txf_res_time_o <= res_time_q;
      end
    end
  end

  assign boundary_o = !mid_frame_q;

  `LUB_ASSERT(CellHasSlot, cell_valid_i |-> (32'(stored_q) < FIFO_CELLS))
  `LUB_ASSERT(StoredWithinIssued, stored_q <= info_count)
  `LUB_ASSERT(CellAfterIssue, cell_valid_i |-> stored_q < info_count)
  `LUB_ASSERT(HeadPickFollowsSlot, head_pick_q == (FIFO_CELLS'(1) << rd_slot_q))
  `LUB_ASSERT(NextPickBehindHead, next_pick_q == rotate(head_pick_q))
  `LUB_ASSERT(LoadHasInfo, load |-> !info_empty)
  `LUB_ASSERT(CellBytesInRange,
              issue_i |-> (issue_bytes_i != '0) && (32'(issue_bytes_i) <= CELL_BYTES))
  `LUB_ASSERT(FullCellUnlessLast, issue_i && !issue_last_i |-> (32'(issue_bytes_i) == CELL_BYTES))
  `LUB_ASSERT(BeatHeld, m_tvalid_o && !m_tready_i |=> m_tvalid_o && $stable
                        ({m_tdata_o, m_tkeep_o, m_tlast_o, m_tuser_o}))
  `LUB_ASSERT(FrameStartsAtBoundary, accept && frame_start |-> !mid_frame_q)
  `LUB_ASSERT(FrameContinuesInside, accept && !frame_start && (beat_q == '0) |-> mid_frame_q)
  `LUB_ASSERT_KNOWN(ValidKnown, m_tvalid_o)

endmodule
