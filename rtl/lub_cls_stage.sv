`include "lub_assert.svh"

module lub_cls_stage
  import lub_pkg::*;
#(
    localparam int unsigned TABLE_BANKS = 2
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  logic                                                            epoch_bank_i,
    output logic                                                            init_done_o,
    // commands
    input  logic                                                            stage_valid_i,
    input  lub_stage_req_t                                                  stage_req_i,
    output logic                                                            stage_busy_o,
    output logic                                                            stage_done_o,
    output lub_stage_err_e                                                  stage_err_o,
    output logic            [  STAGE_LOG_W:0]                               log_count_o,
    output logic            [  NUM_PORTS-1:0]                               staged_ports_o,
    // log read
    input  logic            [STAGE_LOG_W-1:0]                               log_rd_idx_i,
    output logic                                                            log_rd_pcp_o,
    output lub_flow_key_t                                                   log_rd_key_o,
    output lub_dest_t                                                       log_rd_old_o,
    output logic                                                            log_rd_old_valid_o,
    output lub_dest_t                                                       log_rd_new_o,
    output logic                                                            log_rd_new_valid_o,
    // replay after a commit
    input  logic                                                            commit_pending_i,
    input  logic                                                            replay_i,
    output logic                                                            replay_done_o,
    // bucket memories, read data one cycle after the grant
    output logic                                                            rd_req_o,
    output logic                                                            rd_bank_o,
    output logic            [   BUCKET_W-1:0]                               rd_bucket_o,
    input  logic                                                            rd_gnt_i,
    input  lub_flow_entry_t [  FLOW_WAYS-1:0]                               rd_data_i,
    output logic            [TABLE_BANKS-1:0]                               wr_en_o,
    output logic            [   BUCKET_W-1:0]                               wr_bucket_o,
    output lub_flow_entry_t [  FLOW_WAYS-1:0]                               wr_data_o,
    // overflow cam and pcp tables
    output lub_flow_entry_t [TABLE_BANKS-1:0][ FLOW_CAM-1:0]                cam_o,
    output lub_dest_t       [TABLE_BANKS-1:0][NUM_PORTS-1:0][NUM_PRIOS-1:0] pcp_o,
    output logic                                                            table_wr_o,
    output logic                                                            table_wr_bank_o
);

  typedef enum logic [3:0] {
    ST_INIT        = 4'd0,
    ST_IDLE        = 4'd1,
    ST_CHECK       = 4'd2,
    ST_READ        = 4'd3,
    ST_MATCH       = 4'd4,
    ST_DECIDE      = 4'd5,
    ST_PCP         = 4'd6,
    ST_COPY        = 4'd7,
    ST_COPY_TABLES = 4'd8
  } stage_state_e;

  typedef struct packed {
    logic pcp;
    lub_flow_key_t key;
    logic old_valid;
    lub_dest_t old_dest;
    logic new_valid;
    lub_dest_t new_dest;
  } log_row_t;

  localparam int unsigned PCP_KEY_W = FLOW_ID_W - PRIO_W;

  stage_state_e state_q, state_d;
  logic [BUCKET_W-1:0] init_idx_q;
  logic init_done_q;

  lub_stage_req_t req_q;
  logic bank_q;
  logic replay_pending_q;
  logic copy_replay_q;
  logic [STAGE_LOG_W:0] copy_idx_q;
  logic copy_wr_q;
  logic [BUCKET_W-1:0] copy_bucket_q;
  logic done_q;
  lub_stage_err_e err_q;
  logic replay_done_q;

  log_row_t [STAGE_LOG-1:0] log_q;
  logic [STAGE_LOG_W:0] log_count_q;
  logic [NUM_PORTS-1:0] staged_ports_q;
  logic log_hit_q;
  logic [STAGE_LOG_W-1:0] log_hit_idx_q;
  logic cam_hit_q;
  logic [CAM_W-1:0] cam_hit_idx_q;
  logic cam_free_q;
  logic [CAM_W-1:0] cam_free_idx_q;
  lub_flow_entry_t [FLOW_WAYS-1:0] bucket_q;

  lub_flow_entry_t [TABLE_BANKS-1:0][FLOW_CAM-1:0] cam_q;
  lub_dest_t [TABLE_BANKS-1:0][NUM_PORTS-1:0][NUM_PRIOS-1:0] pcp_q;

  lub_port_t req_port;
  logic [PRIO_W-1:0] req_pcp;
  logic arg_error;
  logic dest_error;
  logic busy_refused;
  logic log_hit;
  logic [STAGE_LOG_W-1:0] log_hit_idx;
  logic cam_hit;
  logic [CAM_W-1:0] cam_hit_idx;
  logic cam_free;
  logic [CAM_W-1:0] cam_free_idx;
  logic log_full;

  logic [FLOW_WAYS-1:0] way_hit;
  logic [FLOW_WAYS-1:0] way_free;
  logic [WAY_W-1:0] way_idx;
  logic to_way;
  logic to_cam;
  logic [CAM_W-1:0] cam_idx;
  lub_stage_err_e flow_err;
  logic old_valid;
  lub_dest_t old_dest;
  lub_flow_entry_t new_entry;
  lub_flow_entry_t [FLOW_WAYS-1:0] bucket_new;
  lub_dest_t old_pcp;
  logic [NUM_PORTS-1:0] port_bit;
  lub_stage_err_e pcp_err;

  logic copy_pcp;
  lub_flow_key_t copy_key;
  logic copy_more;
  logic copy_read;
  logic copy_step;

  logic finish;
  lub_stage_err_e finish_err;
  logic log_wr;
  log_row_t log_wr_row;
  logic cam_wr;
  logic pcp_wr;
  logic tables_copy;
  logic log_clear;

  assign req_port = req_q.key[FLOW_KEY_W-1-:PORT_W];
  assign req_pcp  = req_q.key[PRIO_W-1:0];
  assign log_full = (log_count_q == (STAGE_LOG_W + 1)'(STAGE_LOG));

  // argument check
  // a queue past 79, a group past 63 or an unknown kind is refused
  always_comb begin
    unique case (req_q.dest.kind)
      DEST_UNICAST: dest_error = (32'(req_q.dest.dest) >= NUM_QUEUES);
      DEST_MCAST: dest_error = (32'(req_q.dest.dest) >= NUM_MC_GROUPS);
      DEST_DROP: dest_error = 1'b0;
      default: dest_error = 1'b1;
    endcase
  end

  always_comb begin
    unique case (req_q.cmd)
      STAGE_CMD_FLOW: arg_error = (32'(req_port) >= NUM_PORTS) || (!req_q.remove && dest_error);
      STAGE_CMD_PCP: begin
        arg_error = (32'(req_port) >= NUM_PORTS) || (req_q.key[PRIO_W+:PCP_KEY_W] != '0)
            || req_q.remove || dest_error;
      end
      STAGE_CMD_ABORT: arg_error = 1'b0;
      default: arg_error = 1'b1;
    endcase
  end

  // a commit taken with the request moves the epoch under it, and a replay about to start would
  // overwrite the change, so both refuse the command as a pending commit does
  assign busy_refused = commit_pending_i || (bank_q == epoch_bank_i) || replay_pending_q;

  // log and cam search, registered for the later states
  always_comb begin
    log_hit = 1'b0;
    log_hit_idx = '0;
    for (int r = STAGE_LOG - 1; r >= 0; r--) begin
      if ((r < 32'(log_count_q)) && (log_q[r].key == req_q.key)
          && (log_q[r].pcp == (req_q.cmd == STAGE_CMD_PCP))) begin
        log_hit = 1'b1;
        log_hit_idx = STAGE_LOG_W'(r);
      end
    end
    cam_hit = 1'b0;
    cam_hit_idx = '0;
    cam_free = 1'b0;
    cam_free_idx = '0;
    for (int i = FLOW_CAM - 1; i >= 0; i--) begin
      if (cam_q[bank_q][i].valid && (cam_q[bank_q][i].key == req_q.key)) begin
        cam_hit = 1'b1;
        cam_hit_idx = CAM_W'(i);
      end
      if (!cam_q[bank_q][i].valid) begin
        cam_free = 1'b1;
        cam_free_idx = CAM_W'(i);
      end
    end
  end

  // flow placement: matching way, matching cam entry, free way, free cam entry
  always_comb begin
    way_idx = '0;
    for (int w = FLOW_WAYS - 1; w >= 0; w--) begin
      way_hit[w]  = bucket_q[w].valid && (bucket_q[w].key == req_q.key);
      way_free[w] = !bucket_q[w].valid;
    end
    for (int w = FLOW_WAYS - 1; w >= 0; w--) begin
      if (way_free[w]) begin
        way_idx = WAY_W'(w);
      end
    end
    for (int w = FLOW_WAYS - 1; w >= 0; w--) begin
      if (way_hit[w]) begin
        way_idx = WAY_W'(w);
      end
    end

    to_way = 1'b0;
    to_cam = 1'b0;
    cam_idx = cam_free_idx_q;
    old_valid = 1'b0;
    old_dest = '0;
    flow_err = STAGE_OK;
    if (way_hit != '0) begin
      to_way = 1'b1;
      old_valid = 1'b1;
      old_dest = bucket_q[way_idx].dest;
    end else if (cam_hit_q) begin
      to_cam = 1'b1;
      cam_idx = cam_hit_idx_q;
      old_valid = 1'b1;
      old_dest = cam_q[bank_q][cam_hit_idx_q].dest;
    end else if (req_q.remove) begin
      flow_err = STAGE_ERR_ABSENT;
    end else if (way_free != '0) begin
      to_way = 1'b1;
    end else if (cam_free_q) begin
      to_cam = 1'b1;
    end else begin
      flow_err = STAGE_ERR_FULL;
    end
    if (flow_err == STAGE_OK && !log_hit_q && log_full) begin
      flow_err = STAGE_ERR_LOG;
    end
    if (flow_err != STAGE_OK) begin
      to_way = 1'b0;
      to_cam = 1'b0;
    end

    new_entry.valid = !req_q.remove;
    new_entry.key = req_q.key;
    new_entry.dest = req_q.remove ? '0 : req_q.dest;
    bucket_new = bucket_q;
    bucket_new[way_idx] = new_entry;
  end

  // per-port entries by compare, so that an out-of-range port reads no undefined entry
  always_comb begin
    port_bit = '0;
    old_pcp  = pcp_q[bank_q][0][req_pcp];
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_bit[p] = (req_port == PORT_W'(p));
      if (port_bit[p]) begin
        old_pcp = pcp_q[bank_q][p][req_pcp];
      end
    end
  end

  assign pcp_err   = (!log_hit_q && log_full) ? STAGE_ERR_LOG : STAGE_OK;

  // replay and abort both copy each logged bucket from the bank in use into the other bank, since
  // the banks differ only in logged buckets this also restores the old contents on an abort
  assign copy_pcp  = log_q[copy_idx_q[STAGE_LOG_W-1:0]].pcp;
  assign copy_key  = log_q[copy_idx_q[STAGE_LOG_W-1:0]].key;
  assign copy_more = (copy_idx_q < log_count_q);
  assign copy_read = (state_q == ST_COPY) && copy_more && !copy_pcp;
  assign copy_step = (state_q == ST_COPY) && copy_more && (copy_pcp || rd_gnt_i);

  always_comb begin
    rd_req_o = 1'b0;
    rd_bank_o = bank_q;
    rd_bucket_o = flow_hash(req_q.key);
    if (state_q == ST_READ) begin
      rd_req_o = 1'b1;
    end else if (copy_read) begin
      rd_req_o = 1'b1;
      rd_bank_o = !bank_q;
      rd_bucket_o = flow_hash(copy_key);
    end
  end

  // next state and command outcome
  always_comb begin
    state_d = state_q;
    finish = 1'b0;
    finish_err = STAGE_OK;
    log_wr = 1'b0;
    cam_wr = 1'b0;
    pcp_wr = 1'b0;
    tables_copy = 1'b0;
    log_clear = 1'b0;
    log_wr_row.pcp = (req_q.cmd == STAGE_CMD_PCP);
    log_wr_row.key = req_q.key;
    log_wr_row.old_valid = old_valid;
    log_wr_row.old_dest = old_dest;
    log_wr_row.new_valid = new_entry.valid;
    log_wr_row.new_dest = new_entry.dest;
    wr_en_o = '0;
    wr_bucket_o = flow_hash(req_q.key);
    wr_data_o = bucket_new;

    unique case (state_q)
      ST_INIT: begin
        wr_en_o = '1;
        wr_bucket_o = init_idx_q;
        wr_data_o = '0;
        if (init_idx_q == BUCKET_W'(FLOW_BUCKETS - 1)) begin
          state_d = ST_IDLE;
        end
      end
      ST_IDLE: begin
        if (stage_valid_i) begin
          state_d = ST_CHECK;
        end else if (replay_pending_q) begin
          state_d = ST_COPY;
        end
      end
      ST_CHECK: begin
        if (busy_refused) begin
          finish = 1'b1;
          finish_err = STAGE_ERR_BUSY;
          state_d = ST_IDLE;
        end else if (arg_error) begin
          finish = 1'b1;
          finish_err = STAGE_ERR_ARG;
          state_d = ST_IDLE;
        end else if (req_q.cmd == STAGE_CMD_ABORT) begin
          state_d = ST_COPY;
        end else if (req_q.cmd == STAGE_CMD_PCP) begin
          state_d = ST_PCP;
        end else begin
          state_d = ST_READ;
        end
      end
      ST_READ: begin
        if (rd_gnt_i) begin
          state_d = ST_MATCH;
        end
      end
      ST_MATCH: begin
        state_d = ST_DECIDE;
      end
      ST_DECIDE: begin
        finish = 1'b1;
        finish_err = flow_err;
        state_d = ST_IDLE;
        if (flow_err == STAGE_OK) begin
          log_wr = 1'b1;
          cam_wr = to_cam;
          wr_en_o[bank_q] = to_way;
        end
      end
      ST_PCP: begin
        finish = 1'b1;
        finish_err = pcp_err;
        state_d = ST_IDLE;
        log_wr_row.old_valid = 1'b1;
        log_wr_row.old_dest = old_pcp;
        log_wr_row.new_valid = 1'b1;
        log_wr_row.new_dest = req_q.dest;
        if (pcp_err == STAGE_OK) begin
          log_wr = 1'b1;
          pcp_wr = 1'b1;
        end
      end
      ST_COPY: begin
        wr_en_o[bank_q] = copy_wr_q;
        wr_bucket_o = copy_bucket_q;
        wr_data_o = rd_data_i;
        if (!copy_more && !copy_wr_q) begin
          state_d = ST_COPY_TABLES;
        end
      end
      // the cam and pcp tables are copied whole
      ST_COPY_TABLES: begin
        tables_copy = 1'b1;
        log_clear = 1'b1;
        finish = !copy_replay_q;
        state_d = ST_IDLE;
      end
      default: state_d = ST_IDLE;
    endcase
  end

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_INIT;
      init_idx_q <= '0;
      init_done_q <= 1'b0;
      req_q <= '0;
      bank_q <= 1'b0;
      replay_pending_q <= 1'b0;
      copy_replay_q <= 1'b0;
      copy_idx_q <= '0;
      copy_wr_q <= 1'b0;
      copy_bucket_q <= '0;
      done_q <= 1'b0;
      err_q <= STAGE_OK;
      replay_done_q <= 1'b0;
      log_hit_q <= 1'b0;
      log_hit_idx_q <= '0;
      cam_hit_q <= 1'b0;
      cam_hit_idx_q <= '0;
      cam_free_q <= 1'b0;
      cam_free_idx_q <= '0;
    end else begin
      state_q <= state_d;
      done_q <= finish;
      replay_done_q <= (state_q == ST_COPY_TABLES) && copy_replay_q;
      if (finish) begin
        err_q <= finish_err;
      end

      if (state_q == ST_INIT) begin
        init_idx_q  <= init_idx_q + 1'b1;
        init_done_q <= (state_d == ST_IDLE);
      end

      if (replay_i) begin
        replay_pending_q <= 1'b1;
      end

      if (state_q == ST_IDLE) begin
        bank_q <= !epoch_bank_i;
        copy_idx_q <= '0;
        if (stage_valid_i) begin
          req_q <= stage_req_i;
          copy_replay_q <= 1'b0;
        end else if (replay_pending_q) begin
          replay_pending_q <= replay_i;
          copy_replay_q <= 1'b1;
        end
      end

      if (state_q == ST_CHECK) begin
        log_hit_q <= log_hit;
        log_hit_idx_q <= log_hit_idx;
        cam_hit_q <= cam_hit;
        cam_hit_idx_q <= cam_hit_idx;
        cam_free_q <= cam_free;
        cam_free_idx_q <= cam_free_idx;
      end

      if (copy_step) begin
        copy_idx_q <= copy_idx_q + 1'b1;
      end
      copy_wr_q <= copy_read && rd_gnt_i;
      if (copy_read) begin
        copy_bucket_q <= flow_hash(copy_key);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_MATCH) begin
      bucket_q <= rd_data_i;
    end
  end

  // staging log
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_q <= '0;
      log_count_q <= '0;
      staged_ports_q <= '0;
    end else if (log_clear) begin
      log_count_q <= '0;
      staged_ports_q <= '0;
    end else if (log_wr) begin
      if (log_hit_q) begin
        log_q[log_hit_idx_q].new_valid <= log_wr_row.new_valid;
        log_q[log_hit_idx_q].new_dest  <= log_wr_row.new_dest;
      end else begin
        log_q[log_count_q[STAGE_LOG_W-1:0]] <= log_wr_row;
        log_count_q <= log_count_q + 1'b1;
        staged_ports_q <= staged_ports_q | port_bit;
      end
    end
  end

  // overflow cam and pcp tables, two banks each
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cam_q <= '0;
      for (int b = 0; b < TABLE_BANKS; b++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          for (int c = 0; c < NUM_PRIOS; c++) begin
            pcp_q[b][p][c] <= pcp_entry_reset(PRIO_W'(c));
          end
        end
      end
    end else if (tables_copy) begin
      cam_q[bank_q] <= cam_q[!bank_q];
      pcp_q[bank_q] <= pcp_q[!bank_q];
    end else begin
      if (cam_wr) begin
        cam_q[bank_q][cam_idx] <= new_entry;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (pcp_wr && port_bit[p]) begin
          pcp_q[bank_q][p][req_pcp] <= req_q.dest;
        end
      end
    end
  end

  // outputs
  assign init_done_o = init_done_q;
  assign stage_busy_o = (state_q != ST_IDLE) || replay_pending_q;
  assign stage_done_o = done_q;
  assign stage_err_o = err_q;
  assign replay_done_o = replay_done_q;
  assign log_count_o = log_count_q;
  assign staged_ports_o = staged_ports_q;
  assign cam_o = cam_q;
  assign pcp_o = pcp_q;
  assign table_wr_o = cam_wr || pcp_wr || tables_copy;
  assign table_wr_bank_o = bank_q;

  // log read, combinational
  assign log_rd_pcp_o = log_q[log_rd_idx_i].pcp;
  assign log_rd_key_o = log_q[log_rd_idx_i].key;
  assign log_rd_old_o = log_q[log_rd_idx_i].old_dest;
  assign log_rd_old_valid_o = log_q[log_rd_idx_i].old_valid;
  assign log_rd_new_o = log_q[log_rd_idx_i].new_dest;
  assign log_rd_new_valid_o = log_q[log_rd_idx_i].new_valid;

  `LUB_ASSERT_KNOWN(StageValidKnown, stage_valid_i)
  `LUB_ASSERT_KNOWN(ReplayKnown, replay_i)
  `LUB_ASSERT_KNOWN(StageReqKnown, stage_valid_i ? stage_req_i : '0)
  `LUB_ASSERT(StageOnlyWhenIdle, stage_valid_i |-> !stage_busy_o)
  `LUB_ASSERT(ReplayNotTwice, replay_i |-> !replay_pending_q && !(stage_busy_o && copy_replay_q))
  `LUB_ASSERT(BankIsShadow,
              !(state_q inside {ST_INIT, ST_IDLE, ST_CHECK}) |-> bank_q == !epoch_bank_i)
  `LUB_ASSERT(LogCountInRange, 32'(log_count_q) <= STAGE_LOG)
  `LUB_ASSERT(DonePulse, stage_done_o |=> !stage_done_o)
  `LUB_ASSERT(ReadOnlyWhenAsked, rd_gnt_i |-> rd_req_o)
  `LUB_ASSERT(KeyPlacedOnce, state_q == ST_DECIDE |-> $onehot0({way_hit, cam_hit_q}))
  `LUB_ASSERT(CopyWriteInCopy, copy_wr_q |-> state_q == ST_COPY)

endmodule
