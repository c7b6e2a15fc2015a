`include "lub_assert.svh"

module lub_recfg
  import lub_pkg::*;
#(
    parameter bit MCAST_EN = 1'b1
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // commit requests and status
    input  logic                                             commit_valid_i,
    input  lub_commit_req_t                                  commit_req_i,
    output logic                                             commit_checking_o,
    output logic                                             commit_busy_o,
    output lub_commit_err_e                                  commit_err_o,
    output lub_over_e                                        commit_over_o,
    output logic            [            6:0]                commit_over_idx_o,
    output lub_epoch_t                                       epoch_o,
    output lub_epoch_t                                       commit_epoch_o,
    output lub_epoch_t                                       applied_epoch_o,
    output logic                                             commit_error_event_o,
    output logic                                             applied_event_o,
    output logic            [  NUM_PORTS-1:0][         15:0] cross_time_o,
    // frames in flight
    input  logic            [  NUM_PORTS-1:0]                sof_i,
    input  lub_epoch_t      [  NUM_PORTS-1:0]                sof_epoch_i,
    input  logic            [   NUM_DIRS-1:0]                done_valid_i,
    input  lub_port_t       [   NUM_DIRS-1:0]                done_port_i,
    input  lub_epoch_t      [   NUM_DIRS-1:0]                done_epoch_i,
    input  logic            [  NUM_PORTS-1:0]                boundary_i,
    input  logic            [  NUM_PORTS-1:0]                egress_open_i,
    // classification staging
    output logic                                             commit_pending_o,
    input  logic                                             stage_busy_i,
    input  logic            [  NUM_PORTS-1:0]                staged_ports_i,
    input  logic            [  STAGE_LOG_W:0]                log_count_i,
    output logic            [STAGE_LOG_W-1:0]                log_rd_idx_o,
    input  logic                                             log_rd_pcp_i,
    input  lub_flow_key_t                                    log_rd_key_i,
    input  lub_dest_t                                        log_rd_old_i,
    input  logic                                             log_rd_old_valid_i,
    input  lub_dest_t                                        log_rd_new_i,
    input  logic                                             log_rd_new_valid_i,
    output logic                                             replay_o,
    input  logic                                             replay_done_i,
    // staged state from registers, applied state to the units
    input  lub_partition_t                                   part_shadow_i,
    output lub_partition_t                                   part_target_o,
    output logic                                             part_load_o,
    input  logic            [  NUM_PORTS-1:0]                port_enable_shadow_i,
    input  logic            [ NUM_QUEUES-1:0]                queue_enable_shadow_i,
    input  lub_mc_groups_t                                   mc_groups_shadow_i,
    output logic            [            1:0][NUM_PORTS-1:0] port_enable_o,
    output logic            [ NUM_QUEUES-1:0]                queue_enable_o,
    output lub_mc_groups_t  [            1:0]                mc_groups_o,
    // flushes and remap holds, per direction
    output logic            [   NUM_DIRS-1:0]                flush_valid_o,
    output lub_queue_t      [   NUM_DIRS-1:0]                flush_queue_o,
    input  logic            [   NUM_DIRS-1:0]                flush_ready_i,
    input  logic            [   NUM_DIRS-1:0]                walker_idle_i,
    input  logic            [ NUM_QUEUES-1:0][         15:0] enq_frames_i,
    input  logic            [ NUM_QUEUES-1:0][         15:0] deq_frames_i,
    // selections, and the frames that left them by an end on the wire or a return
    input  logic            [   NUM_DIRS-1:0]                pop_valid_i,
    input  lub_queue_t      [   NUM_DIRS-1:0]                pop_queue_i,
    input  logic            [ NUM_QUEUES-1:0][          1:0] out_events_i,
    output lub_hold_t       [   NUM_DIRS-1:0][NUM_HOLDS-1:0] hold_o,
    output logic            [   NUM_DIRS-1:0][NUM_HOLDS-1:0] hold_release_o,
    input  logic            [   NUM_DIRS-1:0][NUM_HOLDS-1:0] hold_parked_i
);

  localparam int unsigned FLIGHT_W = 16;
  localparam logic [15:0] CROSS_NONE = 16'hFFFF;
  localparam logic [15:0] CROSS_MAX = 16'hFFFE;
  // A queue has frames on one stream at a time. Between selection and end such a frame is in the
  // queue's selected-frame FIFO or holds a cell issued to the egress FIFO of the stream or on its
  // wire, which bounds them at 11 on a DU port. The count is sized for twice that, to cover the
  // events that come late and any register that a stream adds ahead of its wire.
  localparam int unsigned SELECTED_FRAMES = 2;
  localparam int unsigned EGRESS_CELLS = 8;
  localparam int unsigned OPEN_MAX = SELECTED_FRAMES + EGRESS_CELLS + 1;
  localparam int unsigned SELECTED_W = $clog2(2 * OPEN_MAX + 1);
  localparam int unsigned SELECTED_MAX = (1 << SELECTED_W) - 1;

  // frames between first beat and outcome, per ingress port and epoch parity
  logic [NUM_PORTS-1:0][1:0][FLIGHT_W-1:0] flight_q;
  logic [NUM_PORTS-1:0] old_zero;
  logic all_old_zero;

  // commit state
  logic checking_q;
  logic start_q;
  logic [NUM_PORTS-1:0] ports_q;
  logic part_done_q;
  logic holds_done_q;
  logic busy_q;
  logic drained_q;
  logic replay_q;
  logic replay_wait_q;
  logic complete_q;
  logic applied_q;
  lub_epoch_t epoch_q;
  lub_epoch_t commit_epoch_q;
  lub_epoch_t applied_epoch_q;
  lub_commit_err_e err_q;
  lub_over_e over_q;
  logic [6:0] over_idx_q;
  logic error_event_q;
  logic applied_event_q;
  logic [NUM_PORTS-1:0] named_q;
  logic [NUM_PORTS-1:0] crossed_q;
  logic [NUM_PORTS-1:0] egress_seen_q;
  logic [NUM_PORTS-1:0][15:0] cross_time_q;
  logic [15:0] timer_q;

  // state in force
  logic [1:0][NUM_PORTS-1:0] port_enable_q;
  logic [NUM_QUEUES-1:0] queue_enable_q;
  lub_mc_groups_t [1:0] mc_groups_q;
  lub_partition_t part_target_q;
  logic part_load_q;

  logic part_done;
  lub_over_e part_over;
  logic [6:0] part_over_idx;
  logic holds_done;
  logic remap_full;
  logic hold_pending;
  logic hold_aged;
  logic flush_quiet;
  logic [NUM_QUEUES-1:0] queue_off;
  logic off_wait;
  lub_commit_err_e early_err;
  logic decide;
  lub_commit_err_e late_err;
  logic accept;
  logic refuse;
  logic drain;
  logic [NUM_PORTS-1:0] crossing;
  logic applied;
  logic other_bank;
  logic cur_bank;

  // frames of each queue that have left it for good: the dequeue count counts a frame at
  // selection, so the frames selected and neither ended on the wire nor returned are taken off
  logic [NUM_DIRS-1:0] pop_valid_q;
  lub_queue_t [NUM_DIRS-1:0] pop_queue_q;
  logic [NUM_QUEUES-1:0] popped;
  logic [NUM_QUEUES-1:0][15:0] deq_frames_q;
  logic [NUM_QUEUES-1:0][SELECTED_W-1:0] selected_q;
  logic [NUM_QUEUES-1:0][15:0] out_frames_q;

  always_comb begin
    popped = '0;
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      for (int q = 0; q < int'(NUM_QUEUES); q++) begin
        if (pop_valid_q[d] && pop_queue_q[d] == lub_queue_t'(q)) begin
          popped[q] = 1'b1;
        end
      end
    end
  end

  // the dequeue count is delayed with the selections, so that a frame is never counted out
  // before it is counted as selected
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_valid_q  <= '0;
      pop_queue_q  <= '0;
      deq_frames_q <= '0;
      selected_q   <= '0;
      out_frames_q <= '0;
    end else begin
      pop_valid_q  <= pop_valid_i;
      pop_queue_q  <= pop_queue_i;
      deq_frames_q <= deq_frames_i;
      for (int q = 0; q < int'(NUM_QUEUES); q++) begin
        selected_q[q]   <= selected_q[q] + SELECTED_W'(popped[q]) - SELECTED_W'(out_events_i[q]);
        out_frames_q[q] <= deq_frames_q[q] - 16'(selected_q[q]);
      end
    end
  end

  assign cur_bank   = epoch_q[0];
  assign other_bank = !epoch_q[0];

  // in-flight counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      for (int p = 0; p < int'(NUM_PORTS); p++) begin
        for (int b = 0; b < 2; b++) begin
          logic [FLIGHT_W-1:0] ended;
          ended = '0;
          for (int d = 0; d < int'(NUM_DIRS); d++) begin
            if (done_valid_i[d] && done_port_i[d] == lub_port_t'(p) && done_epoch_i[d][0] == 1'(b))
            begin
              ended = ended + 1'b1;
            end
          end
          flight_q[p][b] <= flight_q[p][b] + FLIGHT_W'(sof_i[p] && sof_epoch_i[p][0] == 1'(b))
                            - ended;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < int'(NUM_PORTS); p++) begin
      old_zero[p] = (flight_q[p][other_bank] == '0);
    end
  end

  assign all_old_zero = &old_zero;

  // checks
  always_comb begin
    if (busy_q || hold_aged) begin
      early_err = COMMIT_ERR_BUSY;
    end else if (stage_busy_i) begin
      early_err = COMMIT_ERR_STAGING;
    end else if ((staged_ports_i & ~commit_req_i.ports) != '0) begin
      early_err = COMMIT_ERR_UNNAMED;
    end else begin
      early_err = COMMIT_OK;
    end
  end

  assign decide = checking_q && part_done_q && holds_done_q;

  always_comb begin
    if (part_over != OVER_NONE) begin
      late_err = COMMIT_ERR_OVER;
    end else if (remap_full) begin
      late_err = COMMIT_ERR_REMAP;
    end else if (hold_pending) begin
      late_err = COMMIT_ERR_HOLD;
    end else begin
      late_err = COMMIT_OK;
    end
  end

  assign accept = decide && (late_err == COMMIT_OK);
  assign refuse = decide && (late_err != COMMIT_OK);

  // queues that are flushed, as disabled or of a disabled port
  always_comb begin
    for (int q = 0; q < int'(NUM_QUEUES); q++) begin
      queue_off[q] = !queue_enable_q[q] || !port_enable_q[cur_bank][q/NUM_PRIOS];
    end
  end

  lub_recfg_check u_check (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (start_q),
      .part_i    (part_shadow_i),
      .done_o    (part_done),
      .over_o    (part_over),
      .over_idx_o(part_over_idx)
  );

  lub_recfg_holds #(
      .MCAST_EN(MCAST_EN)
  ) u_holds (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start_q),
      .done_o            (holds_done),
      .remap_full_o      (remap_full),
      .hold_pending_o    (hold_pending),
      .accept_i          (accept),
      .refuse_i          (refuse),
      .accept_epoch_i    (epoch_q + 1'b1),
      .epoch_i           (epoch_q),
      .aged_o            (hold_aged),
      .drain_i           (drain),
      .log_count_i       (log_count_i),
      .log_rd_idx_o      (log_rd_idx_o),
      .log_rd_pcp_i      (log_rd_pcp_i),
      .log_rd_key_i      (log_rd_key_i),
      .log_rd_old_i      (log_rd_old_i),
      .log_rd_new_i      (log_rd_new_i),
      .log_rd_old_valid_i(log_rd_old_valid_i),
      .log_rd_new_valid_i(log_rd_new_valid_i),
      .groups_cur_i      (mc_groups_q[cur_bank]),
      .groups_new_i      (mc_groups_shadow_i),
      .enq_frames_i      (enq_frames_i),
      .out_frames_i      (out_frames_q),
      .hold_o            (hold_o),
      .hold_release_o    (hold_release_o),
      .hold_parked_i     (hold_parked_i),
      .queue_off_i       (queue_off),
      .off_wait_o        (off_wait)
  );

  lub_recfg_flush u_flush (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .queue_enable_i(queue_enable_q),
      .port_enable_i (port_enable_q[cur_bank]),
      .enq_frames_i  (enq_frames_i),
      .deq_frames_i  (deq_frames_i),
      .flush_valid_o (flush_valid_o),
      .flush_queue_o (flush_queue_o),
      .flush_ready_i (flush_ready_i),
      .walker_idle_i (walker_idle_i),
      .egress_open_i (egress_open_i),
      .hold_wait_i   (off_wait),
      .quiet_o       (flush_quiet)
  );

  // commit request and outcome
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checking_q <= 1'b0;
      start_q <= 1'b0;
      ports_q <= '0;
      part_done_q <= 1'b0;
      holds_done_q <= 1'b0;
      err_q <= COMMIT_OK;
      over_q <= OVER_NONE;
      over_idx_q <= '0;
      error_event_q <= 1'b0;
      epoch_q <= '0;
      commit_epoch_q <= '0;
    end else begin
      start_q <= 1'b0;
      error_event_q <= 1'b0;
      if (commit_valid_i && !checking_q) begin
        if (early_err != COMMIT_OK) begin
          err_q <= early_err;
          over_q <= OVER_NONE;
          over_idx_q <= '0;
          error_event_q <= 1'b1;
        end else begin
          checking_q <= 1'b1;
          start_q <= 1'b1;
          ports_q <= commit_req_i.ports;
          part_done_q <= 1'b0;
          holds_done_q <= 1'b0;
        end
      end
      if (part_done) begin
        part_done_q <= 1'b1;
      end
      if (holds_done) begin
        holds_done_q <= 1'b1;
      end
      if (decide) begin
        checking_q <= 1'b0;
        err_q <= late_err;
        over_q <= part_over;
        over_idx_q <= part_over_idx;
        error_event_q <= refuse;
      end
      if (accept) begin
        epoch_q <= epoch_q + 1'b1;
        commit_epoch_q <= epoch_q + 1'b1;
      end
    end
  end

  // completion and application
  assign drain = busy_q && !drained_q && all_old_zero;
  // the egress side has crossed at its first express frame boundary after the acceptance, and the
  // preemptable stream counts as crossed at once
  assign crossing = busy_q ? (named_q & ~crossed_q & old_zero & (egress_seen_q | boundary_i)) : '0;
  assign applied = busy_q && !applied_q && drained_q && ((named_q & ~(crossed_q | crossing)) == '0)
                   && flush_quiet;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      drained_q <= 1'b0;
      replay_q <= 1'b0;
      replay_wait_q <= 1'b0;
      complete_q <= 1'b0;
      applied_q <= 1'b0;
      applied_epoch_q <= '0;
      applied_event_q <= 1'b0;
      named_q <= '0;
      crossed_q <= '0;
      egress_seen_q <= '0;
      cross_time_q <= {NUM_PORTS{CROSS_NONE}};
      timer_q <= '0;
    end else begin
      replay_q <= 1'b0;
      applied_event_q <= 1'b0;
      if (timer_q != CROSS_MAX) begin
        timer_q <= timer_q + 1'b1;
      end

      if (accept) begin
        busy_q <= 1'b1;
        drained_q <= 1'b0;
        replay_wait_q <= 1'b0;
        complete_q <= 1'b0;
        applied_q <= 1'b0;
        named_q <= ports_q;
        crossed_q <= '0;
        egress_seen_q <= '0;
        cross_time_q <= {NUM_PORTS{CROSS_NONE}};
        timer_q <= 16'd1;
      end else if (busy_q) begin
        egress_seen_q <= egress_seen_q | boundary_i;
        if (drain) begin
          drained_q <= 1'b1;
          replay_q <= 1'b1;
          replay_wait_q <= 1'b1;
        end
        if (replay_wait_q && replay_done_i) begin
          replay_wait_q <= 1'b0;
          complete_q <= 1'b1;
        end
        for (int p = 0; p < int'(NUM_PORTS); p++) begin
          if (crossing[p]) begin
            crossed_q[p] <= 1'b1;
            cross_time_q[p] <= timer_q;
          end
        end
        if (applied) begin
          applied_q <= 1'b1;
          applied_epoch_q <= commit_epoch_q;
          applied_event_q <= 1'b1;
        end
        if (complete_q && applied_q) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // state in force, the old bank follows the new one once the old epoch is gone
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_enable_q <= '1;
      queue_enable_q <= '1;
      mc_groups_q <= '0;
      part_target_q <= partition_reset();
      part_load_q <= 1'b0;
    end else begin
      part_load_q <= accept;
      if (accept) begin
        port_enable_q[other_bank] <= port_enable_shadow_i;
        queue_enable_q <= queue_enable_shadow_i;
        part_target_q <= part_shadow_i;
        if (MCAST_EN) begin
          mc_groups_q[other_bank] <= mc_groups_shadow_i;
        end
      end else if (busy_q && replay_wait_q && replay_done_i) begin
        port_enable_q[other_bank] <= port_enable_q[cur_bank];
        if (MCAST_EN) begin
          mc_groups_q[other_bank] <= mc_groups_q[cur_bank];
        end
      end
    end
  end

  assign commit_checking_o = checking_q;
  assign commit_busy_o = busy_q;
  assign commit_err_o = err_q;
  assign commit_over_o = over_q;
  assign commit_over_idx_o = over_idx_q;
  assign epoch_o = epoch_q;
  assign commit_epoch_o = commit_epoch_q;
  assign applied_epoch_o = applied_epoch_q;
  assign commit_error_event_o = error_event_q;
  assign applied_event_o = applied_event_q;
  assign cross_time_o = cross_time_q;
  assign commit_pending_o = checking_q || (busy_q && !complete_q);
  assign replay_o = replay_q;
  assign part_target_o = part_target_q;
  assign part_load_o = part_load_q;
  assign port_enable_o = port_enable_q;
  assign queue_enable_o = queue_enable_q;
  assign mc_groups_o = mc_groups_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_flight_check
    for (genvar b = 0; b < 2; b++) begin : g_parity
      logic started;
      logic [1:0] ended;
      assign started = sof_i[p] && sof_epoch_i[p][0] == 1'(b);
      always_comb begin
        ended = '0;
        for (int d = 0; d < int'(NUM_DIRS); d++) begin
          ended += 2'(done_valid_i[d] && done_port_i[d] == lub_port_t'(p) && done_epoch_i[d][0] == 1'(b));
        end
      end
      `LUB_ASSERT(FlightNoUnderflow, 17'(flight_q[p][b]) + 17'(started) >= 17'(ended))
    end
  end
  `LUB_ASSERT(CommitNotWhileChecking, commit_valid_i |-> !checking_q)
  `LUB_ASSERT(ReplayAfterDrain, replay_q |-> drained_q)
  `LUB_ASSERT(PendingWhileReplaying, replay_wait_q |-> commit_pending_o)
  `LUB_ASSERT(NoOverlap, accept |-> !busy_q)
  `LUB_ASSERT(AppliedEpochNotAhead, !epoch_before(epoch_q, applied_epoch_q))
  `LUB_ASSERT(AppliedWithNoOpenFrame, applied |-> (egress_open_i & ~port_enable_q[cur_bank]) == '0)

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_selected_check
    `LUB_ASSERT(LeaveAfterSelection, 32'(out_events_i[q]) <= 32'(selected_q[q]))
    `LUB_ASSERT(SelectedNoWrap,
                32'(selected_q[q]) + 32'(popped[q]) - 32'(out_events_i[q]) <= SELECTED_MAX)
    `LUB_ASSERT(SelectedWithinBound, 32'(selected_q[q]) <= 2 * OPEN_MAX)
  end

endmodule
