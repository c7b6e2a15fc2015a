`include "lub_assert.svh"

module lub_recfg_holds
  import lub_pkg::*;
#(
    parameter bit MCAST_EN = 1'b1
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // commit check and its outcome
    input  logic                                            start_i,
    output logic                                            done_o,
    output logic                                            remap_full_o,
    output logic                                            hold_pending_o,
    input  logic                                            accept_i,
    input  logic                                            refuse_i,
    input  lub_epoch_t                                      accept_epoch_i,
    input  lub_epoch_t                                      epoch_i,
    output logic                                            aged_o,
    input  logic                                            drain_i,
    // staging log
    input  logic           [  STAGE_LOG_W:0]                log_count_i,
    output logic           [STAGE_LOG_W-1:0]                log_rd_idx_o,
    input  logic                                            log_rd_pcp_i,
    input  lub_flow_key_t                                   log_rd_key_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the reservation group plays no part in the order of a flow
    input  lub_dest_t                                       log_rd_old_i,
    input  lub_dest_t                                       log_rd_new_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                            log_rd_old_valid_i,
    input  logic                                            log_rd_new_valid_i,
    // group memberships in force and staged
    input  lub_mc_groups_t                                  groups_cur_i,
    input  lub_mc_groups_t                                  groups_new_i,
    // frame counts per queue
    input  logic           [ NUM_QUEUES-1:0][         15:0] enq_frames_i,
    input  logic           [ NUM_QUEUES-1:0][         15:0] out_frames_i,
    // holds, per direction
    output lub_hold_t      [   NUM_DIRS-1:0][NUM_HOLDS-1:0] hold_o,
    output logic           [   NUM_DIRS-1:0][NUM_HOLDS-1:0] hold_release_o,
    input  logic           [   NUM_DIRS-1:0][NUM_HOLDS-1:0] hold_parked_i,
    // queues disabled, or of a disabled port, and the holds that will append to them
    input  logic           [ NUM_QUEUES-1:0]                queue_off_i,
    output logic                                            off_wait_o
);

  localparam int unsigned LOCAL_QUEUES = NUM_DL_QUEUES;
  localparam int unsigned LOG_INDEX_W = STAGE_LOG_W + 1;
  localparam int unsigned FINISH_CYCLES = 4;

  typedef struct packed {
    lub_dest_kind_e kind;
    logic [QUEUE_W-1:0] dest;
    logic [PRIO_W-1:0] cls;
  } pcp_entry_t;

  typedef enum logic [2:0] {
    HOLD_FREE      = 3'd0,
    HOLD_STAGED    = 3'd1,
    HOLD_ACTIVE    = 3'd2,
    HOLD_FENCED    = 3'd3,
    HOLD_RELEASING = 3'd4,
    HOLD_CLEARING  = 3'd5
  } hold_state_e;

  typedef enum logic [1:0] {
    LOG_IDLE   = 2'd0,
    LOG_PCP    = 2'd1,
    LOG_FLOW   = 2'd2,
    LOG_FINISH = 2'd3
  } log_phase_e;

  function automatic pcp_entry_t pcp_entry(lub_dest_kind_e kind, logic [QUEUE_W-1:0] dest,
                                           logic [PRIO_W-1:0] cls);
    pcp_entry_t entry;
    entry.kind = kind;
    entry.dest = dest;
    entry.cls  = cls;
    return entry;
  endfunction

  function automatic logic [NUM_QUEUES-1:0] unicast_mask(logic [QUEUE_W-1:0] queue);
    return (queue < QUEUE_W'(NUM_QUEUES)) ? NUM_QUEUES'(1) << queue : '0;
  endfunction

  // a multicast copy goes to the queue of its class on each member port
  function automatic logic [NUM_QUEUES-1:0] member_mask(logic [NUM_RU-1:0] members,
                                                        logic [PRIO_W-1:0] cls);
    logic [NUM_QUEUES-1:0] mask;
    mask = '0;
    for (int m = 0; m < int'(NUM_RU); m++) begin
      mask[m*NUM_PRIOS+int'(cls)] = members[m];
    end
    return mask;
  endfunction

  function automatic logic [NUM_QUEUES-1:0] dest_mask(pcp_entry_t entry,
                                                      logic [NUM_RU-1:0] members);
    if (entry.kind == DEST_UNICAST) begin
      return unicast_mask(entry.dest);
    end else if (MCAST_EN && entry.kind == DEST_MCAST) begin
      return member_mask(members, entry.cls);
    end
    return '0;
  endfunction

  function automatic logic reaches(lub_dest_kind_e kind);
    return (kind == DEST_UNICAST) || (MCAST_EN && kind == DEST_MCAST);
  endfunction

  // a queue, or a group with its class
  function automatic logic same_dest(pcp_entry_t entry, pcp_entry_t other);
    return (entry.kind == other.kind) && (entry.dest == other.dest)
        && ((entry.kind != DEST_MCAST) || (entry.cls == other.cls));
  endfunction

  // every queue that a frame of the port can reach through its PCP table, taking a multicast
  // entry as all its class queues so that no group lookup is needed per priority
  function automatic logic [NUM_QUEUES-1:0] fallback_mask(pcp_entry_t [NUM_PRIOS-1:0] entries);
    logic [NUM_QUEUES-1:0] mask;
    mask = '0;
    for (int c = 0; c < int'(NUM_PRIOS); c++) begin
      mask = mask | dest_mask(entries[c], '1);
    end
    return mask;
  endfunction

  // the queues of the direction, indexed from its first queue
  function automatic logic [LOCAL_QUEUES-1:0] local_queues(logic [NUM_QUEUES-1:0] mask, logic dir);
    if (dir == 1'(DIR_DL)) begin
      return mask[NUM_DL_QUEUES-1:0];
    end
    return LOCAL_QUEUES'(mask[NUM_QUEUES-1:NUM_DL_QUEUES]);
  endfunction

  // committed PCP tables, and the one this commit would make
  pcp_entry_t [NUM_PORTS-1:0][NUM_PRIOS-1:0] pcp_cur_q;
  pcp_entry_t [NUM_PORTS-1:0][NUM_PRIOS-1:0] pcp_next_q;

  // log read sequence, during the check: the number of holds decides the outcome, and the holds
  // must be in place before the first frame of the new epoch can reach a queue manager
  log_phase_e phase_q;
  logic [LOG_INDEX_W-1:0] row_q;
  logic half_q;
  logic [2:0] finish_q;
  logic capture;
  logic last_row;
  logic done_q;

  assign last_row = (row_q == log_count_i - 1'b1);
  assign capture = (phase_q == LOG_PCP || phase_q == LOG_FLOW) && half_q;
  assign log_rd_idx_o = STAGE_LOG_W'(row_q);

  // each row is held for two cycles, so that a log read of zero or one cycle works
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= LOG_IDLE;
      row_q <= '0;
      half_q <= 1'b0;
      finish_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (phase_q)
        LOG_IDLE: begin
          if (start_i) begin
            phase_q <= (log_count_i == '0) ? LOG_FINISH : LOG_PCP;
            row_q <= '0;
            half_q <= 1'b0;
            finish_q <= 3'(FINISH_CYCLES);
          end
        end
        LOG_PCP, LOG_FLOW: begin
          half_q <= !half_q;
          if (half_q) begin
            row_q <= last_row ? '0 : row_q + 1'b1;
            if (last_row) begin
              phase_q <= (phase_q == LOG_PCP) ? LOG_FLOW : LOG_FINISH;
            end
          end
        end
        default: begin
          finish_q <= finish_q - 1'b1;
          if (finish_q == 3'd1) begin
            phase_q <= LOG_IDLE;
            done_q  <= 1'b1;
          end
        end
      endcase
    end
  end

  // captured row
  logic c_valid_q;
  logic c_flow_pass_q;
  logic c_pcp_q;
  lub_flow_key_t c_key_q;
  pcp_entry_t c_old_q;
  logic c_old_valid_q;
  pcp_entry_t c_new_q;
  logic c_new_valid_q;
  lub_port_t c_port;
  logic [PRIO_W-1:0] c_prio;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      c_flow_pass_q <= 1'b0;
      c_pcp_q <= 1'b0;
      c_key_q <= '0;
      c_old_q <= '0;
      c_old_valid_q <= 1'b0;
      c_new_q <= '0;
      c_new_valid_q <= 1'b0;
    end else begin
      c_valid_q <= capture;
      if (capture) begin
        c_flow_pass_q <= (phase_q == LOG_FLOW);
        c_pcp_q <= log_rd_pcp_i;
        c_key_q <= log_rd_key_i;
        c_old_q <= pcp_entry(log_rd_old_i.kind, log_rd_old_i.dest, log_rd_old_i.cls);
        c_old_valid_q <= log_rd_old_valid_i;
        c_new_q <= pcp_entry(log_rd_new_i.kind, log_rd_new_i.dest, log_rd_new_i.cls);
        c_new_valid_q <= log_rd_new_valid_i;
      end
    end
  end

  assign c_port = c_key_q[FLOW_KEY_W-1-:PORT_W];
  assign c_prio = c_key_q[PRIO_W-1:0];

  // PCP tables
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < int'(NUM_PORTS); p++) begin
        for (int c = 0; c < int'(NUM_PRIOS); c++) begin
          pcp_cur_q[p][c]  <= pcp_entry(DEST_DROP, '0, PRIO_W'(c));
          pcp_next_q[p][c] <= pcp_entry(DEST_DROP, '0, PRIO_W'(c));
        end
      end
    end else begin
      if (start_i) begin
        pcp_next_q <= pcp_cur_q;
      end else if (c_valid_q && !c_flow_pass_q && c_pcp_q && c_new_valid_q) begin
        pcp_next_q[c_port][c_prio] <= c_new_q;
      end
      if (accept_i) begin
        pcp_cur_q <= pcp_next_q;
      end
    end
  end

  // the row's port in the committed PCP tables and in the staged ones, taken in the cycle after
  // the capture; the captured row stays in place for one more cycle, when its holds are formed
  pcp_entry_t [NUM_PRIOS-1:0] port_pcp_cur;
  pcp_entry_t [NUM_PRIOS-1:0] port_pcp_next;
  logic p_valid_q;
  pcp_entry_t [NUM_PRIOS-1:0] port_pcp_cur_q;
  pcp_entry_t [NUM_PRIOS-1:0] port_pcp_next_q;

  always_comb begin
    port_pcp_cur  = '0;
    port_pcp_next = '0;
    for (int p = 0; p < int'(NUM_PORTS); p++) begin
      if (c_port == PORT_W'(p)) begin
        port_pcp_cur  = pcp_cur_q[p];
        port_pcp_next = pcp_next_q[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_valid_q       <= 1'b0;
      port_pcp_cur_q  <= '0;
      port_pcp_next_q <= '0;
    end else begin
      p_valid_q       <= c_valid_q;
      port_pcp_cur_q  <= port_pcp_cur;
      port_pcp_next_q <= port_pcp_next;
    end
  end

  // candidate holds of the row, one for each distinct destination of the port's staged PCP
  // entries when a flow entry is removed, and otherwise at most one, for its new destination
  logic removal;
  logic row_dir;
  logic row_relevant;
  logic [LOCAL_QUEUES-1:0] row_old;
  pcp_entry_t [NUM_PRIOS-1:0] cand_dest;
  logic [NUM_PRIOS-1:0][NUM_PRIOS-1:0] cand_set;
  logic [NUM_PRIOS-1:0][LOCAL_QUEUES-1:0] cand_new;
  logic [NUM_PRIOS-1:0] cand_need;

  assign removal = !c_pcp_q && !c_new_valid_q;

  always_comb begin
    logic [NUM_QUEUES-1:0] old_mask;
    if (c_old_valid_q) begin
      old_mask = dest_mask(c_old_q, groups_cur_i[MC_GROUP_W'(c_old_q.dest)]);
    end else if (c_pcp_q) begin
      old_mask = '0;
    end else begin
      old_mask = fallback_mask(port_pcp_cur_q);
    end

    // frames of a radio port go uplink, frames of a distributed-unit port downlink
    row_dir = port_is_du(c_port) ? 1'(DIR_DL) : 1'(DIR_UL);
    row_old = local_queues(old_mask, row_dir);
    row_relevant = p_valid_q && (c_flow_pass_q != c_pcp_q);

    for (int c = 0; c < int'(NUM_PRIOS); c++) begin
      pcp_entry_t entry;
      logic known;
      if (removal) begin
        entry = port_pcp_next_q[c];
        known = reaches(entry.kind);
        for (int o = 0; o < int'(NUM_PRIOS); o++) begin
          cand_set[c][o] = reaches(port_pcp_next_q[o].kind)
              && same_dest(port_pcp_next_q[o], entry);
          // the lowest PCP of a destination stands for it
          if (o < c && cand_set[c][o]) begin
            known = 1'b0;
          end
        end
      end else begin
        entry = c_new_q;
        known = (c == 0) && c_new_valid_q && reaches(entry.kind);
        cand_set[c] = '1;
      end
      cand_dest[c] = entry;
      cand_new[c] = known ? local_queues(dest_mask(entry, groups_new_i[MC_GROUP_W'(entry.dest)]),
                                         row_dir) : '0;
      // a hold is needed when old frames may wait in a queue that is not among the new queues
      cand_need[c] = row_relevant && (cand_new[c] != '0) && ((row_old & ~cand_new[c]) != '0);
    end
  end

  logic m_valid_q;
  logic m_dir_q;
  logic m_pcp_q;
  lub_flow_key_t m_key_q;
  logic [LOCAL_QUEUES-1:0] m_old_q;
  logic [NUM_PRIOS-1:0] m_need_q;
  pcp_entry_t [NUM_PRIOS-1:0] m_dest_q;
  logic [NUM_PRIOS-1:0][NUM_PRIOS-1:0] m_set_q;
  logic [NUM_PRIOS-1:0][LOCAL_QUEUES-1:0] m_new_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
      m_dir_q   <= 1'b0;
      m_pcp_q   <= 1'b0;
      m_key_q   <= '0;
      m_old_q   <= '0;
      m_need_q  <= '0;
      m_dest_q  <= '0;
      m_set_q   <= '0;
      m_new_q   <= '0;
    end else begin
      m_valid_q <= row_relevant;
      m_dir_q   <= row_dir;
      m_pcp_q   <= c_pcp_q;
      m_key_q   <= c_key_q;
      m_old_q   <= row_old;
      m_need_q  <= cand_need;
      m_dest_q  <= cand_dest;
      m_set_q   <= cand_set;
      m_new_q   <= cand_new;
    end
  end

  // hold table; a released hold stays valid until its side list is appended, so that no later
  // frame of the flow can reach the new queue ahead of it
  hold_state_e [NUM_DIRS-1:0][NUM_HOLDS-1:0] state_q;
  logic [NUM_DIRS-1:0][NUM_HOLDS-1:0] pcp_hold_q;
  lub_flow_key_t [NUM_DIRS-1:0][NUM_HOLDS-1:0] key_q;
  logic [NUM_DIRS-1:0][NUM_HOLDS-1:0][NUM_PRIOS-1:0] set_q;
  lub_epoch_t [NUM_DIRS-1:0][NUM_HOLDS-1:0] epoch_q;
  pcp_entry_t [NUM_DIRS-1:0][NUM_HOLDS-1:0] dest_q;
  logic [NUM_DIRS-1:0][NUM_HOLDS-1:0][LOCAL_QUEUES-1:0] mask_q;
  logic [NUM_DIRS-1:0][NUM_HOLDS-1:0][LOCAL_QUEUES-1:0] new_q;
  logic [NUM_DIRS-1:0][NUM_HOLDS-1:0][LOCAL_QUEUES-1:0][15:0] fence_q;
  logic [NUM_DIRS-1:0][NUM_HOLDS-1:0][LOCAL_QUEUES-1:0] passed;
  logic [NUM_DIRS-1:0][NUM_HOLDS-1:0][LOCAL_QUEUES-1:0] fence_load;
  logic drain_q;
  logic remap_full_q;
  logic hold_pending_q;
  logic key_taken;
  lub_port_t m_port;

  assign m_port = m_key_q[FLOW_KEY_W-1-:PORT_W];

  // a fence is passed when the frames that ended on the wire, were returned or were flushed reach
  // it, in serial order; a frame only selected may still wait behind a pause, and one only started
  // may still be overtaken on the wire by a frame of the other stream
  always_comb begin
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      for (int s = 0; s < int'(NUM_HOLDS); s++) begin
        for (int i = 0; i < int'(LOCAL_QUEUES); i++) begin
          int unsigned queue;
          queue = (d == int'(DIR_UL)) ? NUM_DL_QUEUES + i : i;
          if (queue < NUM_QUEUES) begin
            passed[d][s][i] = !epoch_before(out_frames_i[queue], fence_q[d][s][i]);
          end else begin
            passed[d][s][i] = 1'b1;
          end
        end
      end
    end
  end

  // old queues of the holds whose commit has just drained
  always_comb begin
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      for (int s = 0; s < int'(NUM_HOLDS); s++) begin
        fence_load[d][s] = (drain_q && state_q[d][s] == HOLD_ACTIVE) ? mask_q[d][s] : '0;
      end
    end
  end

  always_comb begin
    key_taken = 1'b0;
    for (int s = 0; s < int'(NUM_HOLDS); s++) begin
      if (!(state_q[m_dir_q][s] inside {HOLD_FREE, HOLD_STAGED})
          && pcp_hold_q[m_dir_q][s] == m_pcp_q && key_q[m_dir_q][s] == m_key_q) begin
        key_taken = 1'b1;
      end

      // a flow entry would take frames that still miss to a held PCP entry of its port, and the
      // hold cannot follow them into the flow table; a PCP entry would move the fallback of a
      // removed flow entry away from the queue its hold appends to
      if (!(state_q[m_dir_q][s] inside {HOLD_FREE, HOLD_STAGED})
          && (pcp_hold_q[m_dir_q][s] != m_pcp_q)
          && (key_q[m_dir_q][s][FLOW_KEY_W-1-:PORT_W] == m_port)) begin
        key_taken = 1'b1;
      end
    end
  end

  // the needed holds of a row take the free slots of their direction in order, all in one cycle;
  // the ranks of the free slots are taken a cycle ahead, which is safe because rows come every
  // other cycle and only a hold that ends makes a slot free in between
  logic [NUM_DIRS-1:0][NUM_HOLDS-1:0] free_q;
  logic [NUM_DIRS-1:0][NUM_HOLDS-1:0][HOLD_W:0] slot_rank_q;
  logic [NUM_DIRS-1:0][HOLD_W:0] free_count_q;
  logic [NUM_PRIOS-1:0][PRIO_W:0] cand_rank;
  logic [PRIO_W:0] need_count;
  logic [NUM_HOLDS-1:0][NUM_PRIOS-1:0] take;
  pcp_entry_t [NUM_HOLDS-1:0] take_dest;
  logic [NUM_HOLDS-1:0][NUM_PRIOS-1:0] take_set;
  logic [NUM_HOLDS-1:0][LOCAL_QUEUES-1:0] take_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '0;
      slot_rank_q <= '0;
      free_count_q <= '0;
    end else begin
      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        logic [HOLD_W:0] count;
        count = '0;
        for (int s = 0; s < int'(NUM_HOLDS); s++) begin
          free_q[d][s] <= (state_q[d][s] == HOLD_FREE);
          slot_rank_q[d][s] <= count;
          count = count + (HOLD_W + 1)'(state_q[d][s] == HOLD_FREE);
        end
        free_count_q[d] <= count;
      end
    end
  end

  always_comb begin
    need_count = '0;
    for (int c = 0; c < int'(NUM_PRIOS); c++) begin
      cand_rank[c] = need_count;
      need_count   = need_count + (PRIO_W + 1)'(m_need_q[c]);
    end
    for (int s = 0; s < int'(NUM_HOLDS); s++) begin
      take_dest[s] = '0;
      take_set[s]  = '0;
      take_new[s]  = '0;
      for (int c = 0; c < int'(NUM_PRIOS); c++) begin
        take[s][c] = free_q[m_dir_q][s] && m_need_q[c]
            && ((HOLD_W + 1)'(cand_rank[c]) == slot_rank_q[m_dir_q][s]);
        if (take[s][c]) begin
          take_dest[s] = m_dest_q[c];
          take_set[s]  = m_set_q[c];
          take_new[s]  = m_new_q[c];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
      remap_full_q <= 1'b0;
      hold_pending_q <= 1'b0;
      state_q <= '0;
      pcp_hold_q <= '0;
      key_q <= '0;
      set_q <= '0;
      epoch_q <= '0;
      dest_q <= '0;
      mask_q <= '0;
      new_q <= '0;
    end else begin
      drain_q <= drain_i;

      // any change to a key that still has a hold is refused, needed or not
      if (start_i) begin
        remap_full_q   <= 1'b0;
        hold_pending_q <= 1'b0;
      end else begin
        if (m_valid_q && key_taken) begin
          hold_pending_q <= 1'b1;
        end
        if ((HOLD_W + 1)'(need_count) > free_count_q[m_dir_q]) begin
          remap_full_q <= 1'b1;
        end
      end

      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        for (int s = 0; s < int'(NUM_HOLDS); s++) begin
          unique case (state_q[d][s])
            HOLD_FREE: begin
              if (m_dir_q == 1'(d) && take[s] != '0) begin
                state_q[d][s] <= HOLD_STAGED;
                pcp_hold_q[d][s] <= m_pcp_q;
                key_q[d][s] <= m_key_q;
                set_q[d][s] <= take_set[s];
                dest_q[d][s] <= take_dest[s];
                mask_q[d][s] <= m_old_q & ~take_new[s];
                new_q[d][s] <= take_new[s];
              end
            end
            HOLD_STAGED: begin
              if (refuse_i) begin
                state_q[d][s] <= HOLD_FREE;
              end else if (accept_i) begin
                state_q[d][s] <= HOLD_ACTIVE;
                epoch_q[d][s] <= accept_epoch_i;
              end
            end
            HOLD_ACTIVE: begin
              if (drain_q) begin
                state_q[d][s] <= HOLD_FENCED;
              end
            end
            HOLD_FENCED: begin
              if ((mask_q[d][s] & ~passed[d][s]) == '0) begin
                state_q[d][s] <= HOLD_RELEASING;
              end
            end
            HOLD_RELEASING: state_q[d][s] <= HOLD_CLEARING;
            default: begin
              if (!hold_parked_i[d][s]) begin
                state_q[d][s] <= HOLD_FREE;
              end
            end
          endcase

          // a later commit that adds members to the group of a standing hold parks their copies
          // on it too, so their queues join the new queues that the application waits on
          if (MCAST_EN && accept_i && hold_o[d][s].valid && dest_q[d][s].kind == DEST_MCAST) begin
            new_q[d][s] <= new_q[d][s] | local_queues(
                member_mask(groups_new_i[MC_GROUP_W'(dest_q[d][s].dest)], dest_q[d][s].cls), 1'(d));
          end
        end
      end
    end
  end

  // each hold keeps its own fences, taken once the old epoch of its commit has left ingress, so
  // that a later commit fencing the same queue cannot move them
  always_ff @(posedge clk_i) begin
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      for (int s = 0; s < int'(NUM_HOLDS); s++) begin
        for (int i = 0; i < int'(LOCAL_QUEUES); i++) begin
          int unsigned queue;
          queue = (d == int'(DIR_UL)) ? NUM_DL_QUEUES + i : i;
          if (fence_load[d][s][i] && queue < NUM_QUEUES) begin
            fence_q[d][s][i] <= enq_frames_i[queue];
          end
        end
      end
    end
  end

  always_comb begin
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      for (int s = 0; s < int'(NUM_HOLDS); s++) begin
        hold_o[d][s].valid = (state_q[d][s] != HOLD_FREE) && (state_q[d][s] != HOLD_STAGED);
        hold_o[d][s].pcp_hold = pcp_hold_q[d][s];
        hold_o[d][s].key = key_q[d][s];
        hold_o[d][s].pcp_set = set_q[d][s];
        hold_o[d][s].epoch = epoch_q[d][s];
        hold_o[d][s].new_mcast = (dest_q[d][s].kind == DEST_MCAST);
        hold_o[d][s].new_queue = hold_o[d][s].new_mcast ? '0 : dest_q[d][s].dest;
        hold_o[d][s].new_group = MC_GROUP_W'(dest_q[d][s].dest);
        hold_o[d][s].new_cls = dest_q[d][s].cls;
        hold_release_o[d][s] = (state_q[d][s] == HOLD_RELEASING);
      end
    end
  end

  // holds whose epoch a further commit would put more than half the serial range behind
  logic [NUM_DIRS-1:0][NUM_HOLDS-1:0] aged_q;
  logic aged_any_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aged_q <= '0;
      aged_any_q <= 1'b0;
    end else begin
      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        for (int s = 0; s < int'(NUM_HOLDS); s++) begin
          lub_epoch_t age;
          age = epoch_i - epoch_q[d][s];
          aged_q[d][s] <= hold_o[d][s].valid && age[EPOCH_W-1];
        end
      end
      aged_any_q <= (aged_q != '0);
    end
  end

  // a hold that appends to a disabled queue keeps the commit from its application, since its
  // frames are flushed only once they are appended
  logic [NUM_DIRS-1:0][LOCAL_QUEUES-1:0] local_off;
  logic off_wait_q;

  always_comb begin
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      local_off[d] = local_queues(queue_off_i, 1'(d));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      off_wait_q <= 1'b0;
    end else begin
      off_wait_q <= 1'b0;
      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        for (int s = 0; s < int'(NUM_HOLDS); s++) begin
          if (hold_o[d][s].valid && ((new_q[d][s] & local_off[d]) != '0)) begin
            off_wait_q <= 1'b1;
          end
        end
      end
    end
  end

  assign off_wait_o = off_wait_q;
  assign aged_o = aged_any_q;
  assign done_o = done_q;
  assign remap_full_o = remap_full_q;
  assign hold_pending_o = hold_pending_q;

  `LUB_ASSERT(StartWhileIdle, start_i |-> phase_q == LOG_IDLE)
  `LUB_ASSERT(OutcomeAfterCheck,
              accept_i || refuse_i |-> phase_q == LOG_IDLE && !c_valid_q && !p_valid_q && !m_valid_q)
  `LUB_ASSERT(CapturedRowHeld, c_valid_q |-> !capture)
  `LUB_ASSERT(AcceptOrRefuse, !(accept_i && refuse_i))
  `LUB_ASSERT(LogRowInRange, capture |-> row_q < log_count_i)
  `LUB_ASSERT(NeedsOnlyInCheck, m_need_q != '0 |-> m_valid_q)
  for (genvar s = 0; s < NUM_HOLDS; s++) begin : g_take_check
    `LUB_ASSERT(OneCandidatePerSlot, $onehot0(take[s]))
    `LUB_ASSERT(TakenSlotFree, take[s] != '0 |-> state_q[m_dir_q][s] == HOLD_FREE)
  end
  `LUB_ASSERT(RowsApart, m_valid_q |=> !m_valid_q)
  for (genvar c = 0; c < NUM_PRIOS; c++) begin : g_cand_check
    logic [NUM_HOLDS-1:0] slots;
    always_comb begin
      for (int s = 0; s < int'(NUM_HOLDS); s++) begin
        slots[s] = take[s][c];
      end
    end
    `LUB_ASSERT(OneSlotPerCandidate, $onehot0(slots))
  end
  `LUB_ASSERT(ManyOnlyForRemoval, m_need_q[NUM_PRIOS-1:1] != '0 |-> !m_pcp_q)
  for (genvar d = 0; d < NUM_DIRS; d++) begin : g_dir_check
    for (genvar s = 0; s < NUM_HOLDS; s++) begin : g_slot_check
      `LUB_ASSERT(ReleaseWhileValid, hold_release_o[d][s] |-> hold_o[d][s].valid)
      `LUB_ASSERT(HoldStableWhileValid,
                  hold_o[d][s].valid && $past(hold_o[d][s].valid) |-> $stable(hold_o[d][s]))
    end
  end

endmodule
