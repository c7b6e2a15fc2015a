`include "lub_assert.svh"

module lub_rx
  import lub_pkg::*;
#(
    parameter  int unsigned DATA_W = RU_DATA_W,
    parameter  lub_port_t   PORT   = '0,
    localparam int unsigned KEEP_W = DATA_W / 8
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             init_done_i,
    input  logic           [       TS_W-1:0] now_i,
    input  lub_epoch_t                       epoch_i,
    input  logic           [           15:0] flow_ethertype_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the flow offset and default priority are read here
    input  lub_port_cfg_t                    port_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // ingress stream
    input  logic           [     DATA_W-1:0] s_tdata_i,
    input  logic           [     KEEP_W-1:0] s_tkeep_i,
    input  logic                             s_tlast_i,
    input  logic                             s_tuser_i,
    input  logic                             s_tvalid_i,
    output logic                             s_tready_o,
    // cells
    output logic                             cell_valid_o,
    output lub_cell_t                        cell_o,
    input  logic                             cell_ready_i,
    // frame events
    output logic                             sof_o,
    output lub_epoch_t                       sof_epoch_o,
    output logic                             eof_o,
    output lub_rx_status_e                   eof_status_o,
    output logic           [FRAME_LEN_W-1:0] eof_len_o
);

  localparam int unsigned SLOTS = CELL_W / DATA_W;
  localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned KEEP_CNT_W = $clog2(KEEP_W + 1);
  localparam int unsigned KEEP_LEVELS = $clog2(KEEP_W);
  localparam int unsigned LEN_W = FRAME_LEN_W + 1;
  localparam int unsigned ETYPE_PLAIN = 12;
  localparam int unsigned ETYPE_TAGGED = 16;
  localparam int unsigned BYTE_IDX_W = $clog2(CELL_BYTES);

  typedef enum logic [1:0] {
    RX_RESYNC_WAIT = 2'd0,
    RX_IDLE        = 2'd1,
    RX_FRAME       = 2'd2,
    RX_DISCARD     = 2'd3
  } rx_state_e;

  rx_state_e state_q, state_d;
  logic [CELL_W-1:0] data_q;
  logic [SLOT_W-1:0] slot_q, slot_d;
  logic [LEN_W-1:0] len_q, len_d;
  logic first_cell_q, first_cell_d;
  logic keep_error_q, keep_error_d;
  lub_epoch_t epoch_q, epoch_d;
  logic vlan_q, vlan_d;
  logic [PRIO_W-1:0] pcp_q, pcp_d;
  logic flow_valid_q, flow_valid_d;
  logic [FLOW_ID_W-1:0] flow_id_q, flow_id_d;
  logic out_valid_q;
  lub_cell_t out_cell_q, out_cell_d;
  logic load_out;

  logic beat;
  logic [KEEP_CNT_W-1:0] keep_count;
  logic keep_ok;
  logic [LEN_W-1:0] len_next;
  logic over_limit;
  logic [CELL_W-1:0] cell_data;
  logic cell_full;
  logic close_cell;
  logic close_frame;
  logic [CELL_BYTE_W-1:0] cell_bytes;
  lub_rx_status_e status;

  // beat accounting
  assign s_tready_o = init_done_i && (!out_valid_q || cell_ready_i);
  assign beat = s_tvalid_i && s_tready_o;

  // byte count as a tree of pairwise sums, so that its depth grows with the log of the width
  logic [KEEP_LEVELS:0][KEEP_W-1:0][KEEP_CNT_W-1:0] keep_sums;

  always_comb begin
    keep_sums = '0;
    for (int i = 0; i < int'(KEEP_W); i++) begin
      keep_sums[0][i] = KEEP_CNT_W'(s_tkeep_i[i]);
    end
    for (int l = 1; l <= int'(KEEP_LEVELS); l++) begin
      for (int i = 0; i < int'(KEEP_W >> l); i++) begin
        keep_sums[l][i] = keep_sums[l-1][2*i] + keep_sums[l-1][2*i+1];
      end
    end
  end

  assign keep_count = keep_sums[KEEP_LEVELS][0];

  // contiguous from byte 0, full on every beat but the last; no kept byte follows a gap
  assign keep_ok = (s_tkeep_i != '0) && ((s_tkeep_i[KEEP_W-1:1] & ~s_tkeep_i[KEEP_W-2:0]) == '0)
                   && (s_tlast_i || (s_tkeep_i == '1));
  assign len_next = len_q + LEN_W'(keep_count);

  // the room left is formed from the register beside the byte count, so that the limit test
  // waits for the count alone
  logic [LEN_W-1:0] len_room;

  assign len_room   = LEN_W'(MAX_FRAME_BYTES) - len_q;
  assign over_limit = (len_q > LEN_W'(MAX_FRAME_BYTES)) || (LEN_W'(keep_count) > len_room);

  // cell assembly
  always_comb begin
    cell_data = data_q;
    cell_data[slot_q*DATA_W+:DATA_W] = s_tdata_i;
  end

  assign cell_full = (32'(slot_q) == SLOTS - 1);
  assign cell_bytes = over_limit ? CELL_BYTE_W'(32'(slot_q) * KEEP_W)
                                 : CELL_BYTE_W'(32'(slot_q) * KEEP_W + 32'(keep_count));

  // header fields, taken from the first cell as it closes
  logic [15:0] outer_type;
  logic vlan_tag;
  logic [15:0] inner_type;
  logic [7:0] id_high;
  logic [7:0] id_low;
  logic [BYTE_IDX_W-1:0] id_pos;
  logic id_present;

  // the identifier ends by byte 82, so a byte index of the first cell is enough
  function automatic logic [7:0] byte_at(logic [CELL_W-1:0] data, logic [BYTE_IDX_W-1:0] pos);
    return data[8*pos+:8];
  endfunction

  assign outer_type = {byte_at(cell_data, BYTE_IDX_W'(12)), byte_at(cell_data, BYTE_IDX_W'(13))};
  assign vlan_tag = (outer_type == VLAN_TPID);
  assign inner_type = vlan_tag ? {byte_at(
      cell_data, BYTE_IDX_W'(16)
  ), byte_at(
      cell_data, BYTE_IDX_W'(17)
  )} : outer_type;
  assign id_pos = (vlan_tag ? BYTE_IDX_W'(ETYPE_TAGGED) : BYTE_IDX_W'(ETYPE_PLAIN)) + BYTE_IDX_W'(2)
      + BYTE_IDX_W'(port_cfg_i.flow_offset);
  assign id_high = byte_at(cell_data, id_pos);
  assign id_low = byte_at(cell_data, id_pos + 1'b1);
  assign id_present = (len_next >= LEN_W'(id_pos) + LEN_W'(2));

  // frame state
  always_comb begin
    state_d = state_q;
    slot_d = slot_q;
    len_d = len_q;
    first_cell_d = first_cell_q;
    keep_error_d = keep_error_q;
    epoch_d = epoch_q;
    vlan_d = vlan_q;
    pcp_d = pcp_q;
    flow_valid_d = flow_valid_q;
    flow_id_d = flow_id_q;
    close_cell = 1'b0;
    close_frame = 1'b0;
    status = RX_OK;
    sof_o = 1'b0;
    eof_o = 1'b0;
    eof_status_o = RX_OK;
    eof_len_o = FRAME_LEN_W'(len_next);

    unique case (state_q)
      RX_RESYNC_WAIT: begin
        // the fragment counts its bytes up to the limit, like an oversize frame
        if (beat) begin
          len_d = over_limit ? LEN_W'(MAX_FRAME_BYTES) : len_next;
          if (s_tlast_i) begin
            state_d = RX_IDLE;
            len_d = '0;
            eof_o = 1'b1;
            eof_status_o = RX_RESYNC;
            eof_len_o = over_limit ? FRAME_LEN_W'(MAX_FRAME_BYTES) : FRAME_LEN_W'(len_next);
          end
        end
      end

      RX_DISCARD: begin
        if (beat && s_tlast_i) begin
          state_d = RX_IDLE;
        end
      end

      RX_IDLE, RX_FRAME: begin
        if (beat) begin
          if (state_q == RX_IDLE) begin
            sof_o   = 1'b1;
            epoch_d = epoch_i;
          end
          state_d = RX_FRAME;

          if (over_limit) begin
            // cut at the first beat past the limit, the rest is dropped up to tlast
            close_cell = 1'b1;
            close_frame = 1'b1;
            status = RX_OVERSIZE;
            state_d = s_tlast_i ? RX_IDLE : RX_DISCARD;
            len_d = '0;
            keep_error_d = 1'b0;
            eof_o = 1'b1;
            eof_status_o = RX_OVERSIZE;
            eof_len_o = FRAME_LEN_W'(MAX_FRAME_BYTES);
          end else begin
            len_d = len_next;
            if (!keep_ok) begin
              keep_error_d = 1'b1;
            end
            if (s_tlast_i) begin
              close_cell  = 1'b1;
              close_frame = 1'b1;
              if (keep_error_q || !keep_ok) begin
                status = RX_BAD_KEEP;
              end else if (s_tuser_i) begin
                status = RX_BAD_USER;
              end else if (len_next < LEN_W'(MIN_FRAME_BYTES)) begin
                status = RX_RUNT;
              end
              state_d = RX_IDLE;
              len_d = '0;
              keep_error_d = 1'b0;
              eof_o = 1'b1;
              eof_status_o = status;
            end else if (cell_full) begin
              close_cell = 1'b1;
            end
          end

          slot_d = close_cell ? '0 : slot_q + 1'b1;

          if (close_cell && first_cell_q) begin
            vlan_d = vlan_tag;
            pcp_d = vlan_tag ? byte_at(cell_data, BYTE_IDX_W'(14)) [7:5] : port_cfg_i.default_prio;
            flow_valid_d = (inner_type == flow_ethertype_i) && id_present;
            flow_id_d = {id_high, id_low};
          end
          if (close_cell) begin
            first_cell_d = close_frame;
          end
        end
      end

      default: state_d = RX_RESYNC_WAIT;
    endcase
  end

  assign sof_epoch_o = epoch_i;

  // cell out
  assign load_out = close_cell;

  always_comb begin
    out_cell_d = out_cell_q;
    out_cell_d.data = cell_data;
    out_cell_d.hdr.port = PORT;
    out_cell_d.hdr.first = first_cell_q;
    out_cell_d.hdr.last = close_frame;
    out_cell_d.hdr.bytes = cell_bytes;
    out_cell_d.hdr.epoch = (state_q == RX_IDLE) ? epoch_i : epoch_q;
    out_cell_d.hdr.vlan = vlan_d;
    out_cell_d.hdr.pcp = pcp_d;
    out_cell_d.hdr.flow_valid = flow_valid_d;
    out_cell_d.hdr.flow_id = flow_id_d;
    out_cell_d.hdr.status = status;
    out_cell_d.hdr.frame_len = over_limit ? FRAME_LEN_W'(MAX_FRAME_BYTES) : FRAME_LEN_W'(len_next);
    out_cell_d.hdr.ts = now_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RX_RESYNC_WAIT;
      slot_q <= '0;
      len_q <= '0;
      first_cell_q <= 1'b1;
      keep_error_q <= 1'b0;
      epoch_q <= '0;
      vlan_q <= 1'b0;
      pcp_q <= '0;
      flow_valid_q <= 1'b0;
      flow_id_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      slot_q <= slot_d;
      len_q <= len_d;
      first_cell_q <= first_cell_d;
      keep_error_q <= keep_error_d;
      epoch_q <= epoch_d;
      vlan_q <= vlan_d;
      pcp_q <= pcp_d;
      flow_valid_q <= flow_valid_d;
      flow_id_q <= flow_id_d;
      if (load_out) begin
        out_valid_q <= 1'b1;
      end else if (cell_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // datapath registers need no reset
  // a beat is taken only while the output is free, so the output loads on every beat and only
  // its valid flag waits for the close, which keeps the byte count off the load enable
  always_ff @(posedge clk_i) begin
    if (beat) begin
      data_q     <= cell_data;
      out_cell_q <= out_cell_d;
    end
  end

  assign cell_valid_o = out_valid_q;
  assign cell_o = out_cell_q;

  `LUB_ASSERT(CellHeldUntilTaken, out_valid_q && !cell_ready_i |=> out_valid_q && $stable
                                  (out_cell_q))
  `LUB_ASSERT(NoLoadOverPending, load_out |-> !out_valid_q || cell_ready_i)
  `LUB_ASSERT(ReadyOnlyAfterInit, s_tready_o |-> init_done_i)
  `LUB_ASSERT(CellBytesInRange, cell_valid_o |-> 32'(cell_o.hdr.bytes) <= CELL_BYTES)
  `LUB_ASSERT(GoodCellNotEmpty,
              cell_valid_o && cell_o.hdr.status == RX_OK |-> cell_o.hdr.bytes != '0)
  `LUB_ASSERT(
      GoodFrameLength,
      cell_valid_o && cell_o.hdr.last && cell_o.hdr.status == RX_OK |-> 32'(cell_o.hdr.frame_len) >= MIN_FRAME_BYTES && 32'(cell_o.hdr.frame_len) <= MAX_FRAME_BYTES)
  `LUB_ASSERT(LengthWithinLimit, len_q <= LEN_W'(MAX_FRAME_BYTES))
  `LUB_ASSERT(EndLengthWithinLimit, eof_o |-> 32'(eof_len_o) <= MAX_FRAME_BYTES)
  `LUB_ASSERT_KNOWN(ReadyKnown, s_tready_o)

endmodule
