`include "lub_assert.svh"

module lub_tx_port
  import lub_pkg::*;
#(
    parameter int unsigned DATA_W = DU_DATA_W,
    parameter int unsigned FIFO_CELLS = 8,
    parameter int unsigned LOOKAHEAD_BEATS = 8,
    localparam int unsigned KEEP_W = DATA_W / 8
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          init_done_i,
    input  logic        [       TS_W-1:0] now_i,
    // selections
    input  logic                          push_i,
    input  logic                          push_strict_i,
    input  logic        [     PRIO_W-1:0] push_prio_i,
    input  lub_frame_t                    push_frame_i,
    output logic                          room_strict_o,
    output logic                          room_other_o,
    output logic                          lookahead_ok_o,
    // port controls
    input  logic        [  NUM_PRIOS-1:0] pause_i,
    input  logic                          port_enable_i,
    input  logic                          flush_i,
    input  logic        [     PRIO_W-1:0] flush_prio_i,
    // next cell read of this port
    output logic                          req_valid_o,
    output logic                          req_lossless_o,
    output lub_ptr_t                      req_ptr_o,
    output logic                          req_last_o,
    output lub_acct_t                     req_acct_o,
    output logic                          req_mcast_o,
    output logic        [     NUM_RU-1:0] req_members_o,
    output lub_budget_e                   req_last_budget_o,
    input  logic                          grant_i,
    input  logic                          chain_valid_i,
    input  lub_ptr_t                      chain_next_i,
    // frames returned unsent
    output logic                          ret_req_o,
    output lub_frame_t                    ret_frame_o,
    input  logic                          ret_grant_i,
    output logic        [     PRIO_W-1:0] ret_prio_o,
    // frame started
    output logic                          start_o,
    output logic        [     PRIO_W-1:0] start_prio_o,
    // read data
    input  logic                          cell_valid_i,
    input  logic        [     CELL_W-1:0] cell_data_i,
    // egress stream and events
    output logic        [     DATA_W-1:0] m_tdata_o,
    output logic        [     KEEP_W-1:0] m_tkeep_o,
    output logic                          m_tlast_o,
    output logic        [ RES_TIME_W-1:0] m_tuser_o,
    output logic                          m_tvalid_o,
    input  logic                          m_tready_i,
    output logic                          boundary_o,
    output logic                          txf_valid_o,
    output logic        [FRAME_LEN_W-1:0] txf_len_o,
    output logic        [     PRIO_W-1:0] txf_prio_o,
    output logic        [     PRIO_W-1:0] txf_cls_o,
    output logic        [ RES_TIME_W-1:0] txf_res_time_o
);

  localparam int unsigned KEEP_IDX_W = $clog2(KEEP_W);
  localparam int unsigned CELL_IDX_W = $clog2(CELL_BYTES);
  // beats of selected and unsent frames, at most (4 + FIFO_CELLS + 2) frames of 9,216 bytes
  localparam int unsigned PEND_W = 16;

  typedef logic [PEND_W-1:0] pend_t;

  logic                            strict_valid;
  lub_frame_t                      strict_frame;
  logic        [       PRIO_W-1:0] strict_prio;
  logic                            strict_marked;
  logic                            strict_full;
  logic                            strict_pop;
  logic                            other_valid;
  lub_frame_t                      other_frame;
  logic        [       PRIO_W-1:0] other_prio;
  logic                            other_marked;
  logic                            other_full;
  logic                            other_pop;
  logic                            strict_go;
  logic                            other_go;
  logic                            strict_back;
  logic                            other_back;
  lub_frame_t                      start_frame;
  logic        [       PRIO_W-1:0] start_prio;
  logic        [FRAME_CELLS_W-1:0] start_cells;
  logic                            start_ok;
  logic                            start;
  logic                            next_ok;
  logic                            egress_full;
  logic                            beat;
  pend_t                           pend_q;
  pend_t                           pend_base;
  pend_t                           ret_beats;

  // frame being read
  logic                            active_q;
  logic                            wait_q;
  lub_ptr_t                        ptr_q;
  logic        [FRAME_CELLS_W-1:0] left_q;
  logic        [  FRAME_LEN_W-1:0] len_q;
  logic        [         TS_W-1:0] ts_q;
  logic        [       PRIO_W-1:0] prio_q;
  lub_acct_t                       acct_q;
  logic                            mcast_q;
  logic        [       NUM_RU-1:0] members_q;
  lub_budget_e                     last_budget_q;
  logic        [  CELL_BYTE_W-1:0] last_bytes_q;

  function automatic logic [FRAME_CELLS_W-1:0] frame_cells(logic [FRAME_LEN_W-1:0] len);
    return FRAME_CELLS_W'((len + FRAME_LEN_W'(CELL_BYTES - 1)) >> CELL_IDX_W);
  endfunction

  function automatic logic [CELL_BYTE_W-1:0] last_cell_bytes(logic [FRAME_LEN_W-1:0] len);
    return CELL_BYTE_W'((len - 1'b1) & FRAME_LEN_W'(CELL_BYTES - 1)) + 1'b1;
  endfunction

  function automatic pend_t frame_beats(logic [FRAME_LEN_W-1:0] len);
    return (pend_t'(len) + pend_t'(KEEP_W - 1)) >> KEEP_IDX_W;
  endfunction

  // selected frames, strict priority and other
  lub_tx_selq u_strict (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (push_i && push_strict_i),
      .push_frame_i (push_frame_i),
      .push_prio_i  (push_prio_i),
      .full_o       (strict_full),
      .mark_i       (flush_i),
      .mark_prio_i  (flush_prio_i),
      .head_valid_o (strict_valid),
      .head_frame_o (strict_frame),
      .head_prio_o  (strict_prio),
      .head_marked_o(strict_marked),
      .pop_i        (strict_pop)
  );

  lub_tx_selq u_other (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (push_i && !push_strict_i),
      .push_frame_i (push_frame_i),
      .push_prio_i  (push_prio_i),
      .full_o       (other_full),
      .mark_i       (flush_i),
      .mark_prio_i  (flush_prio_i),
      .head_valid_o (other_valid),
      .head_frame_o (other_frame),
      .head_prio_o  (other_prio),
      .head_marked_o(other_marked),
      .pop_i        (other_pop)
  );

  assign room_strict_o = !strict_full;
  assign room_other_o = !other_full;

  // start and return checks, strict frames first
  assign strict_go = strict_valid && !strict_marked && port_enable_i && !pause_i[strict_prio];
  assign other_go = other_valid && !other_marked && port_enable_i && !pause_i[other_prio];
  assign strict_back = strict_valid && (strict_marked || !port_enable_i);
  assign other_back = other_valid && (other_marked || !port_enable_i);

  assign start_frame = strict_go ? strict_frame : other_frame;
  assign start_prio = strict_go ? strict_prio : other_prio;
  assign start_cells = frame_cells(start_frame.desc.len);
  assign start_ok = !active_q && (strict_go || other_go);
  assign next_ok = active_q && !wait_q;

  assign ret_req_o = strict_back || other_back;
  assign ret_frame_o = strict_back ? strict_frame : other_frame;
  assign ret_prio_o = strict_back ? strict_prio : other_prio;

  assign start = grant_i && !active_q;
  assign start_o = start;
  assign start_prio_o = start_prio;
  assign strict_pop = (start && strict_go) || (ret_grant_i && strict_back);
  assign other_pop = (start && !strict_go) || (ret_grant_i && !strict_back);

  // cell read request
  assign req_valid_o = !egress_full && (next_ok || start_ok);
  assign req_lossless_o = active_q ? acct_q.lossless : start_frame.desc.acct.lossless;
  assign req_ptr_o = active_q ? ptr_q : start_frame.first;
  assign req_last_o = active_q ? (left_q == FRAME_CELLS_W'(1)) : (start_cells == FRAME_CELLS_W'(1));
  assign req_acct_o = active_q ? acct_q : start_frame.desc.acct;
  assign req_mcast_o = active_q ? mcast_q : start_frame.desc.mcast;
  assign req_members_o = active_q ? members_q : start_frame.desc.members;
  assign req_last_budget_o = active_q ? last_budget_q : start_frame.desc.last_budget;

  // cursor
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      wait_q        <= 1'b0;
      ptr_q         <= '0;
      left_q        <= '0;
      len_q         <= '0;
      ts_q          <= '0;
      prio_q        <= '0;
      acct_q        <= '0;
      mcast_q       <= 1'b0;
      members_q     <= '0;
      last_budget_q <= BUDGET_NONE;
      last_bytes_q  <= '0;
    end else begin
      if (start) begin
        active_q      <= !req_last_o;
        wait_q        <= !req_last_o;
        left_q        <= start_cells - 1'b1;
        len_q         <= start_frame.desc.len;
        ts_q          <= start_frame.desc.ts;
        prio_q        <= start_prio;
        acct_q        <= start_frame.desc.acct;
        mcast_q       <= start_frame.desc.mcast;
        members_q     <= start_frame.desc.members;
        last_budget_q <= start_frame.desc.last_budget;
        last_bytes_q  <= last_cell_bytes(start_frame.desc.len);
      end else if (grant_i) begin
        active_q <= !req_last_o;
        wait_q   <= !req_last_o;
        left_q   <= left_q - 1'b1;
      end
      if (chain_valid_i) begin
        ptr_q  <= chain_next_i;
        wait_q <= 1'b0;
      end
    end
  end

  // beats still to send from selected and started frames
  assign ret_beats = ret_grant_i ? frame_beats(ret_frame_o.desc.len) : '0;
  assign pend_base = pend_q - ret_beats - pend_t'(beat);

  // a pushed frame is added in bytes to the count scaled to bytes, so that its rounding to beats
  // and the sum form one adder behind the selection
  logic [PEND_W+KEEP_IDX_W-1:0] pend_pushed;

  assign pend_pushed = {pend_base, KEEP_IDX_W'(0)} + (PEND_W + KEEP_IDX_W)'(push_frame_i.desc.len)
      + (PEND_W + KEEP_IDX_W)'(KEEP_W - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else if (push_i) begin
      pend_q <= pend_t'(pend_pushed >> KEEP_IDX_W);
    end else begin
      pend_q <= pend_base;
    end
  end

  assign lookahead_ok_o = (pend_q < pend_t'(LOOKAHEAD_BEATS));

  lub_tx_egress #(
      .DATA_W    (DATA_W),
      .FIFO_CELLS(FIFO_CELLS)
  ) u_egress (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_done_i(init_done_i),
      .now_i(now_i),
      .issue_i(grant_i),
      .issue_first_i(!active_q),
      .issue_last_i(req_last_o),
      .issue_bytes_i(req_last_o ? (active_q ? last_bytes_q : last_cell_bytes(
          start_frame.desc.len
      )) : CELL_BYTE_W'(CELL_BYTES)),
      .issue_len_i(active_q ? len_q : start_frame.desc.len),
      .issue_ts_i(active_q ? ts_q : start_frame.desc.ts),
      .issue_prio_i(active_q ? prio_q : start_prio),
      .issue_cls_i(active_q ? acct_q.cls : start_frame.desc.acct.cls),
      .full_o(egress_full),
      .cell_valid_i(cell_valid_i),
      .cell_data_i(cell_data_i),
      .m_tdata_o(m_tdata_o),
      .m_tkeep_o(m_tkeep_o),
      .m_tlast_o(m_tlast_o),
      .m_tuser_o(m_tuser_o),
      .m_tvalid_o(m_tvalid_o),
      .m_tready_i(m_tready_i),
      .beat_o(beat),
      .boundary_o(boundary_o),
      .txf_valid_o(txf_valid_o),
      .txf_len_o(txf_len_o),
      .txf_prio_o(txf_prio_o),
      .txf_cls_o(txf_cls_o),
      .txf_res_time_o(txf_res_time_o)
  );

  `LUB_ASSERT(GrantOnRequest, grant_i |-> req_valid_o)
  `LUB_ASSERT(ChainWhileWaiting, chain_valid_i |-> active_q && wait_q)
  `LUB_ASSERT(NoGrantWhileWaiting, grant_i |-> !wait_q)
  `LUB_ASSERT(ReturnOnRequest, ret_grant_i |-> ret_req_o)
  `LUB_ASSERT(StartAndReturnApart, start && ret_grant_i |-> (strict_go != strict_back))
  `LUB_ASSERT(
      LengthInRange,
      push_i |-> (push_frame_i.desc.len != '0) && (32'(push_frame_i.desc.len) <= MAX_FRAME_BYTES))
  `LUB_ASSERT(CellsMatchLength, push_i |-> (push_frame_i.desc.cells == frame_cells(
                                push_frame_i.desc.len)))
  `LUB_ASSERT(PendingNoWrap, pend_q < (pend_t'(1) << (PEND_W - 1)))

endmodule
