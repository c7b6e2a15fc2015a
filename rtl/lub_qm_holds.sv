`include "lub_assert.svh"

module lub_qm_holds
  import lub_pkg::*;
#(
    parameter int unsigned NQ = NUM_UL_QUEUES,
    parameter int unsigned QUEUE_BASE = NUM_DL_QUEUES,
    localparam int unsigned LQ_W = $clog2(NQ)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  lub_hold_t  [NUM_HOLDS-1:0] hold_i,
    input  logic       [NUM_HOLDS-1:0] hold_release_i,
    output logic       [NUM_HOLDS-1:0] hold_parked_o,
    // match of a frame at its last cell
    input  lub_port_t                  match_port_i,
    input  logic       [   PRIO_W-1:0] match_pcp_i,
    input  logic       [FLOW_ID_W-1:0] match_flow_id_i,
    input  logic                       match_flow_valid_i,
    input  logic                       match_flow_hit_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the reservation group plays no part in the order of a flow
    input  lub_dest_t                  match_dest_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lub_epoch_t                 match_epoch_i,
    output logic       [NUM_HOLDS-1:0] match_o,
    // parking in the enqueue cycle, decided in the cycle before
    input  logic                       park_check_i,
    input  logic       [NUM_HOLDS-1:0] park_match_i,
    input  logic                       park_copy_i,
    input  lub_ptr_t                   park_ptr_i,
    output logic                       park_o,
    output logic       [   HOLD_W-1:0] park_idx_o,
    output logic                       link_wr_valid_o,
    output lub_ptr_t                   link_wr_ptr_o,
    output lub_ptr_t                   link_wr_next_o,
    // side list appended to its new queue, in a cycle in which no outcome writes a frame link
    input  logic                       link_free_next_i,
    output logic                       append_valid_o,
    output logic       [     LQ_W-1:0] append_queue_o,
    output lub_ptr_t                   append_head_o,
    output lub_ptr_t                   append_tail_o,
    output lub_cnt_t                   append_frames_o,
    // release, also of parked copies kept elsewhere
    output logic                       release_o,
    output logic       [   HOLD_W-1:0] release_idx_o,
    input  logic       [NUM_HOLDS-1:0] copy_parked_i,
    output logic                       busy_o
);

  // side lists
  lub_ptr_t   [NUM_HOLDS-1:0] side_head_q;
  lub_ptr_t   [NUM_HOLDS-1:0] side_tail_q;
  lub_cnt_t   [NUM_HOLDS-1:0] side_frames_q;
  logic       [NUM_HOLDS-1:0] pending_q;
  logic       [NUM_HOLDS-1:0] released_q;
  lub_queue_t [NUM_HOLDS-1:0] new_queue_q;

  // match
  logic       [NUM_HOLDS-1:0] hold_valid;
  logic       [NUM_HOLDS-1:0] side_used;

  always_comb begin
    for (int h = 0; h < int'(NUM_HOLDS); h++) begin
      hold_valid[h] = hold_i[h].valid;
      side_used[h]  = (side_frames_q[h] != '0);
    end
  end

  logic [NUM_HOLDS-1:0] flow_match;
  logic [NUM_HOLDS-1:0] pcp_match;

  // a flow hold also takes the frames of its flow that miss the table, as after the removal of
  // its entry, when they are bound for its new destination, a queue or a group and class; the
  // PCP set is selected beside the key compare, clear of the epoch compare that sets the pace
  always_comb begin
    for (int h = 0; h < int'(NUM_HOLDS); h++) begin
      logic current;
      logic key_hit;
      logic set_hit;
      logic to_queue;
      logic to_group;
      logic dest_hit;
      logic pcp_hit;
      current = hold_i[h].valid && !epoch_before(match_epoch_i, hold_i[h].epoch);
      key_hit = match_flow_valid_i && (flow_key(match_port_i, match_flow_id_i) == hold_i[h].key);
      set_hit = hold_i[h].pcp_set[match_pcp_i];
      to_queue = !hold_i[h].new_mcast && (match_dest_i.kind == DEST_UNICAST)
          && (match_dest_i.dest == hold_i[h].new_queue);
      to_group = hold_i[h].new_mcast && (match_dest_i.kind == DEST_MCAST)
          && (MC_GROUP_W'(match_dest_i.dest) == hold_i[h].new_group)
          && (match_dest_i.cls == hold_i[h].new_cls);
      dest_hit = match_flow_hit_i || to_queue || to_group;
      pcp_hit = !match_flow_hit_i
          && (match_port_i == hold_i[h].key[FLOW_KEY_W-1-:PORT_W])
          && (match_pcp_i == hold_i[h].key[PRIO_W-1:0]);
      flow_match[h] = current && !hold_i[h].pcp_hold && key_hit && set_hit && dest_hit;
      pcp_match[h] = current && hold_i[h].pcp_hold && pcp_hit;
    end
  end

  // the order of a flow that misses the table follows its flow hold, not that of its PCP
  assign match_o = (flow_match != '0) ? flow_match : pcp_match;

  // release state of the next cycle
  logic [NUM_HOLDS-1:0] released_d;
  logic [   HOLD_W-1:0] append_idx;
  logic                 append;

  always_comb begin
    released_d = released_q;
    for (int h = 0; h < int'(NUM_HOLDS); h++) begin
      if (!hold_valid[h]) begin
        released_d[h] = 1'b0;
      end
    end
    if (append) begin
      released_d[append_idx] = 1'b1;
    end
  end

  // park on the lowest matching hold not yet released, decided a cycle ahead against the
  // release state of the enqueue cycle so that the enqueue starts from a register
  logic [NUM_HOLDS-1:0] park_hit;
  logic [   HOLD_W-1:0] park_idx_d;
  logic                 park_q;
  logic [   HOLD_W-1:0] park_idx_q;

  assign park_hit = park_match_i & ~released_d;

  always_comb begin
    park_idx_d = '0;
    for (int h = int'(NUM_HOLDS) - 1; h >= 0; h--) begin
      if (park_hit[h]) begin
        park_idx_d = HOLD_W'(h);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_q     <= 1'b0;
      park_idx_q <= '0;
    end else begin
      park_q     <= park_check_i && (park_hit != '0);
      park_idx_q <= park_idx_d;
    end
  end

  logic [HOLD_W-1:0] park_idx;

  assign park_o   = park_q;
  assign park_idx = park_idx_q;

  // a parked copy waits on the copy side lists, not on this one
  logic park_frame;

  assign park_frame      = park_o && !park_copy_i;
  assign park_idx_o      = park_idx;
  assign link_wr_valid_o = park_frame && side_used[park_idx];
  assign link_wr_ptr_o   = side_tail_q[park_idx];
  assign link_wr_next_o  = park_ptr_i;

  // one release per cycle in which no outcome writes a frame link, chosen a cycle ahead so that
  // the enqueue of the side list starts from registers
  logic [NUM_HOLDS-1:0] pending_d;
  logic [   HOLD_W-1:0] append_idx_d;
  logic                 append_q;
  logic [   HOLD_W-1:0] append_idx_q;

  always_comb begin
    pending_d = pending_q | hold_release_i;
    if (append) begin
      pending_d[append_idx] = 1'b0;
    end
  end

  // lowest pending hold, each bit checked against all below it at once
  always_comb begin
    append_idx_d = '0;
    for (int h = 0; h < int'(NUM_HOLDS); h++) begin
      if (pending_d[h] && ((pending_d & ((NUM_HOLDS'(1) << h) - 1'b1)) == '0)) begin
        append_idx_d |= HOLD_W'(h);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      append_q     <= 1'b0;
      append_idx_q <= '0;
    end else begin
      append_q     <= link_free_next_i && (pending_d != '0);
      append_idx_q <= append_idx_d;
    end
  end

  assign append          = append_q;
  assign append_idx      = append_idx_q;

  assign append_valid_o  = append && side_used[append_idx];
  assign append_queue_o  = LQ_W'(new_queue_q[append_idx] - lub_queue_t'(QUEUE_BASE));
  assign append_head_o   = side_head_q[append_idx];
  assign append_tail_o   = side_tail_q[append_idx];
  assign append_frames_o = side_frames_q[append_idx];
  assign release_o       = append;
  assign release_idx_o   = append_idx;
  assign busy_o          = (pending_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_frames_q <= '0;
      pending_q     <= '0;
      released_q    <= '0;
    end else begin
      released_q <= released_d;
      pending_q  <= pending_d;
      if (park_frame) begin
        side_frames_q[park_idx] <= side_frames_q[park_idx] + lub_cnt_t'(1);
      end
      if (append) begin
        side_frames_q[append_idx] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < int'(NUM_HOLDS); h++) begin
      if (hold_release_i[h]) begin
        new_queue_q[h] <= hold_i[h].new_queue;
      end
    end
    if (park_frame) begin
      side_tail_q[park_idx] <= park_ptr_i;
      if (!side_used[park_idx]) begin
        side_head_q[park_idx] <= park_ptr_i;
      end
    end
  end

  assign hold_parked_o = pending_q | side_used | copy_parked_i;

  `LUB_ASSERT(ParkAndAppendApart, !(park_o && append))
  `LUB_ASSERT(ReleaseOfHeldFlow, (hold_release_i & ~hold_valid) == '0)
  `LUB_ASSERT(
      NewQueueInRange,
      append_valid_o |-> (lub_queue_t'(new_queue_q[append_idx] - lub_queue_t'(QUEUE_BASE)) < lub_queue_t'(NQ)))

endmodule
