`include "lub_assert.svh"

module lub_csr_regs
  import lub_pkg::*;
  import lub_csr_pkg::*;
#(
    parameter bit MCAST_EN   = 1'b1,
    parameter bit SHAPER_EN  = 1'b1,
    parameter bit HIST_EN    = 1'b1,
    parameter bit PREEMPT_EN = 1'b1,
    parameter bit GATE_EN    = 1'b1
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              init_done_i,
    input  logic            [        TS_W-1:0]                now_i,
    output logic                                              irq_o,
    // access from the bridge
    input  logic                                              acc_valid_i,
    input  logic                                              acc_write_i,
    input  logic            [  APB_ADDR_W-1:0]                acc_addr_i,
    input  logic            [  APB_DATA_W-1:0]                acc_wdata_i,
    input  logic            [APB_DATA_W/8-1:0]                acc_strb_i,
    output logic                                              rsp_valid_o,
    output logic            [  APB_DATA_W-1:0]                rsp_rdata_o,
    output logic                                              rsp_err_o,
    // configuration registers
    output csr_reg_e                                          cfg_reg_o,
    output logic            [     INDEX_W-1:0]                cfg_index_o,
    output logic                                              cfg_wr_valid_o,
    output logic            [  APB_DATA_W-1:0]                cfg_wr_data_o,
    output logic            [APB_DATA_W/8-1:0]                cfg_wr_strb_o,
    input  logic            [  APB_DATA_W-1:0]                cfg_rd_word_i,
    output logic            [            15:0]                flow_ethertype_o,
    output logic            [   NUM_PRIOS-1:0]                lossless_o,
    output logic            [            15:0]                hist_width_o,
    // counters and histogram
    output logic                                              cnt_req_valid_o,
    output csr_bank_e                                         cnt_req_bank_o,
    output logic            [     ENTRY_W-1:0]                cnt_req_entry_o,
    input  logic                                              cnt_rsp_valid_i,
    input  logic            [   COUNTER_W-1:0]                cnt_rsp_data_i,
    output logic                                              hist_req_valid_o,
    output logic                                              hist_req_clear_o,
    input  logic                                              hist_rsp_valid_i,
    input  logic            [  APB_DATA_W-1:0]                hist_rsp_data_i,
    // gate window
    output lub_gate_req_t                                     gate_req_o,
    input  logic                                              gate_rsp_valid_i,
    input  logic            [  APB_DATA_W-1:0]                gate_rsp_rdata_i,
    input  logic                                              gate_rsp_err_i,
    input  logic            [             3:0]                gate_event_i,
    // staging
    output logic                                              stage_valid_o,
    output lub_stage_req_t                                    stage_req_o,
    input  logic                                              stage_busy_i,
    input  logic                                              stage_done_i,
    input  lub_stage_err_e                                    stage_err_i,
    input  logic            [   STAGE_LOG_W:0]                log_count_i,
    // commit
    output logic                                              commit_valid_o,
    output lub_commit_req_t                                   commit_req_o,
    input  logic                                              commit_checking_i,
    input  logic                                              commit_busy_i,
    input  lub_commit_err_e                                   commit_err_i,
    input  lub_over_e                                         commit_over_i,
    input  logic            [             6:0]                commit_over_idx_i,
    input  lub_epoch_t                                        epoch_i,
    input  lub_epoch_t                                        commit_epoch_i,
    input  lub_epoch_t                                        applied_epoch_i,
    input  logic                                              commit_error_event_i,
    input  logic                                              applied_event_i,
    input  logic            [   NUM_PORTS-1:0][         15:0] cross_time_i,
    // status
    input  lub_cnt_t                                          free_cells_i,
    input  lub_cnt_t                                          charged_cells_i,
    input  lub_cnt_t        [  NUM_QUEUES-1:0]                queue_cells_i,
    input  logic            [  NUM_QUEUES-1:0][         15:0] queue_frames_i,
    input  lub_cnt_t        [   NUM_POOLS-1:0]                pool_used_i,
    input  lub_cnt_t                                          headroom_used_i,
    input  lub_cnt_t        [      NUM_PP-1:0]                pp_cells_i,
    input  lub_cnt_t        [      NUM_PP-1:0]                pp_headroom_i,
    input  logic                                              part_pending_i,
    input  logic            [  NUM_QUEUES-1:0]                queue_min_pending_i,
    input  logic            [ NUM_RGROUPS-1:0]                resv_pending_i,
    input  logic            [   NUM_PORTS-1:0][NUM_PRIOS-1:0] xoff_i,
    input  lub_cnt_t                                          mc_cells_i,
    input  lub_copies_t                                       copy_status_i,
    input  logic                                              lossless_drop_i
);

  typedef enum logic [2:0] {
    ACC_IDLE  = 3'd0,
    ACC_CHECK = 3'd1,
    ACC_READ  = 3'd2,
    ACC_COUNT = 3'd3,
    ACC_HIST  = 3'd4,
    ACC_GATE  = 3'd5
  } acc_state_e;

  acc_state_e state_q, state_d;
  csr_target_t target_q;
  logic write_q;
  logic [APB_DATA_W-1:0] wdata_q;
  logic [APB_DATA_W/8-1:0] strb_q;
  logic rsp_valid_q, rsp_valid_d;
  logic [APB_DATA_W-1:0] rsp_rdata_q, rsp_rdata_d;
  logic rsp_err_q, rsp_err_d;
  logic [APB_DATA_W-1:0] local_word_q;
  logic [APB_DATA_W-1:0] local_word;
  logic [APB_DATA_W-1:0] latch_q;
  lub_gate_req_t gate_req_q;
  logic gate_issue;

  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic irq_q;
  logic [15:0] flow_ethertype_q;
  logic [NUM_PRIOS-1:0] lossless_q;
  logic [15:0] hist_width_q;
  logic [FLOW_KEY_W-1:0] stage_key_q;
  logic [APB_DATA_W-1:0] stage_dest_q;
  logic stage_pending_q;
  lub_stage_err_e stage_err_q;
  logic stage_valid_q;
  lub_stage_req_t stage_req_q;
  logic commit_valid_q;
  lub_commit_req_t commit_req_q;
  lub_cnt_t [NUM_POOLS-1:0] pool_watermark_q;
  lub_cnt_t [NUM_QUEUES-1:0] queue_watermark_q;
  logic [NUM_RU-1:0][31:0] copy_drops_q;

  logic stage_busy;
  logic checking;
  csr_access_e target_access;
  logic feature_off;
  logic write_staged;
  logic write_stage_cmd;
  logic write_commit;
  logic refused;
  logic do_write;
  logic is_local;
  logic [APB_DATA_W-1:0] new_word;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_events;

  localparam logic [APB_DATA_W-1:0] STAGE_DEST_MASK = 32'h80F7_7F03;
  // the gate interrupts read zero in a build without the gates, as the gate registers do
  localparam logic [IRQ_W-1:0] IRQ_MASK = GATE_EN ? '1 : IRQ_W'((1 << IRQ_GATE) - 1);

  assign stage_busy = stage_pending_q || stage_busy_i;
  assign checking = commit_checking_i || commit_valid_q;

  // access checks
  assign target_access = access (target_q.reg_id);

  always_comb begin
    unique case (feature(
        target_q.reg_id, target_q.bank
    ))
      FEATURE_MCAST: feature_off = !MCAST_EN;
      FEATURE_SHAPER: feature_off = !SHAPER_EN;
      FEATURE_HIST: feature_off = !HIST_EN;
      FEATURE_PREEMPT: feature_off = !PREEMPT_EN;
      FEATURE_GATE: feature_off = !GATE_EN;
      default: feature_off = 1'b0;
    endcase
  end

  assign write_staged = write_q && staged(target_q.reg_id);
  assign write_stage_cmd = write_q && (target_q.reg_id == REG_STAGE_CMD);
  assign write_commit = write_q && (target_q.reg_id == REG_COMMIT);
  assign refused = !init_done_i || (target_q.reg_id == REG_NONE)
      || (write_q && target_access == ACCESS_RO) || ((write_staged || write_commit) && checking)
      || (write_stage_cmd && stage_busy);
  assign do_write = (state_q == ACC_CHECK) && write_q && !refused && !feature_off;
  assign is_local = !(target_q.reg_id inside {REG_PORT_CFG, REG_PORT_SHAPER_RATE,
                                              REG_PORT_SHAPER_BURST, REG_PREEMPT, REG_QUEUE_CFG,
                                              REG_QUEUE_QUANTUM, REG_QUEUE_SHAPER_RATE,
                                              REG_QUEUE_SHAPER_BURST, REG_QUEUE_MIN,
                                              REG_PP_HEADROOM, REG_PP_THRESH, REG_POOL_SIZE,
                                              REG_HEADROOM_REGION, REG_RESV, REG_PORT_ENABLE,
                                              REG_QUEUE_ENABLE, REG_MC_GROUP, REG_COPY_RESV,
                                              REG_COPY_HEADROOM, REG_COPY_LOSSY});

  // access sequence
  always_comb begin
    state_d = state_q;
    rsp_valid_d = 1'b0;
    rsp_rdata_d = '0;
    rsp_err_d = 1'b0;
    cnt_req_valid_o = 1'b0;
    hist_req_valid_o = 1'b0;
    hist_req_clear_o = write_q;
    gate_issue = 1'b0;

    unique case (state_q)
      ACC_IDLE: begin
        if (acc_valid_i) begin
          state_d = ACC_CHECK;
        end
      end

      ACC_CHECK: begin
        if (refused) begin
          state_d = ACC_IDLE;
          rsp_valid_d = 1'b1;
          rsp_err_d = 1'b1;
        end else if (feature_off) begin
          state_d = ACC_IDLE;
          rsp_valid_d = 1'b1;
        end else if (target_q.reg_id == REG_HIST_BIN) begin
          state_d = ACC_HIST;
          hist_req_valid_o = 1'b1;
        end else if (target_q.reg_id == REG_GATE) begin
          state_d = ACC_GATE;
          gate_issue = 1'b1;
        end else if (write_q) begin
          state_d = ACC_IDLE;
          rsp_valid_d = 1'b1;
        end else if (target_q.reg_id == REG_COUNTER && !target_q.high) begin
          state_d = ACC_COUNT;
          cnt_req_valid_o = 1'b1;
        end else begin
          state_d = ACC_READ;
        end
      end

      ACC_READ: begin
        state_d = ACC_IDLE;
        rsp_valid_d = 1'b1;
        rsp_rdata_d = is_local ? local_word_q : cfg_rd_word_i;
      end

      ACC_COUNT: begin
        if (cnt_rsp_valid_i) begin
          state_d = ACC_IDLE;
          rsp_valid_d = 1'b1;
          rsp_rdata_d = cnt_rsp_data_i[APB_DATA_W-1:0];
        end
      end

      ACC_HIST: begin
        if (hist_rsp_valid_i) begin
          state_d = ACC_IDLE;
          rsp_valid_d = 1'b1;
          rsp_rdata_d = write_q ? '0 : hist_rsp_data_i;
        end
      end

      ACC_GATE: begin
        if (gate_rsp_valid_i) begin
          state_d = ACC_IDLE;
          rsp_valid_d = 1'b1;
          rsp_rdata_d = write_q ? '0 : gate_rsp_rdata_i;
          rsp_err_d = gate_rsp_err_i;
        end
      end

      default: state_d = ACC_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ACC_IDLE;
      target_q <= '0;
      write_q <= 1'b0;
      wdata_q <= '0;
      strb_q <= '0;
      rsp_valid_q <= 1'b0;
      rsp_rdata_q <= '0;
      rsp_err_q <= 1'b0;
      local_word_q <= '0;
      latch_q <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == ACC_IDLE && acc_valid_i) begin
        target_q <= decode(acc_addr_i);
        write_q  <= acc_write_i;
        wdata_q  <= acc_wdata_i;
        strb_q   <= acc_strb_i;
      end
      rsp_valid_q <= rsp_valid_d;
      rsp_rdata_q <= rsp_rdata_d;
      rsp_err_q <= rsp_err_d;
      local_word_q <= local_word;
      if (state_q == ACC_COUNT && cnt_rsp_valid_i) begin
        latch_q <= cnt_rsp_data_i[COUNTER_W-1:APB_DATA_W];
      end
    end
  end

  assign cnt_req_bank_o = target_q.bank;
  assign cnt_req_entry_o = target_q.entry;
  assign cfg_reg_o = target_q.reg_id;
  assign cfg_index_o = target_q.index;
  assign cfg_wr_valid_o = do_write && !is_local;
  assign cfg_wr_data_o = wdata_q;
  assign cfg_wr_strb_o = strb_q;

  // local read words, each array selected so that no index passes its end
  logic [15:0] sel_cross_time;
  logic [NUM_PRIOS-1:0] sel_xoff;
  lub_cnt_t sel_queue_cells;
  logic [15:0] sel_queue_frames;
  lub_cnt_t sel_queue_watermark;
  lub_cnt_t sel_pp_cells;
  lub_cnt_t sel_pp_headroom;
  logic [COPY_W-1:0] sel_copy_used;
  logic [COPY_W-1:0] sel_copy_headroom;
  logic [COPY_W-1:0] sel_copy_lossy;
  logic [31:0] sel_copy_drops;
  logic [PP_COPY_W-1:0] sel_pp_copies;
  logic [PP_COPY_W-1:0] sel_pp_copy_headroom;

  always_comb begin
    sel_cross_time = '0;
    sel_xoff = '0;
    sel_queue_cells = '0;
    sel_queue_frames = '0;
    sel_queue_watermark = '0;
    sel_pp_cells = '0;
    sel_pp_headroom = '0;
    sel_copy_used = '0;
    sel_copy_headroom = '0;
    sel_copy_lossy = '0;
    sel_copy_drops = '0;
    sel_pp_copies = '0;
    sel_pp_copy_headroom = '0;
    for (int p = 0; p < int'(NUM_RU); p++) begin
      if (target_q.index == INDEX_W'(p)) begin
        sel_copy_used = copy_status_i.used[p];
        sel_copy_headroom = copy_status_i.headroom[p];
        sel_copy_lossy = copy_status_i.lossy[p];
        sel_copy_drops = copy_drops_q[p];
      end
    end
    for (int i = 0; i < int'(NUM_DL_PP); i++) begin
      if (target_q.index == INDEX_W'(NUM_RU * NUM_PRIOS + i)) begin
        sel_pp_copies = copy_status_i.pp_copies[i];
        sel_pp_copy_headroom = copy_status_i.pp_headroom[i];
      end
    end
    for (int p = 0; p < int'(NUM_PORTS); p++) begin
      if (target_q.index == INDEX_W'(p)) begin
        sel_cross_time = cross_time_i[p];
        sel_xoff = xoff_i[p];
      end
    end
    for (int q = 0; q < int'(NUM_QUEUES); q++) begin
      if (target_q.index == INDEX_W'(q)) begin
        sel_queue_cells = queue_cells_i[q];
        sel_queue_frames = queue_frames_i[q];
        sel_queue_watermark = queue_watermark_q[q];
      end
    end
    for (int i = 0; i < int'(NUM_PP); i++) begin
      if (target_q.index == INDEX_W'(i)) begin
        sel_pp_cells = pp_cells_i[i];
        sel_pp_headroom = pp_headroom_i[i];
      end
    end
  end

  function automatic logic [31:0] cells(lub_cnt_t value);
    return 32'(value);
  endfunction

  always_comb begin
    logic [POOL_W-1:0] pool;
    pool = POOL_W'(target_q.index);
    unique case (target_q.reg_id)
      REG_ID: local_word = ID_VALUE;
      REG_VERSION: local_word = VERSION_VALUE;
      REG_BUILD: local_word = {27'h0, GATE_EN, PREEMPT_EN, HIST_EN, SHAPER_EN, MCAST_EN};
      REG_STATUS: local_word = {28'h0, part_pending_i, commit_busy_i, stage_busy, init_done_i};
      REG_FREE_CELLS: local_word = cells(free_cells_i);
      REG_CHARGED_CELLS: local_word = cells(charged_cells_i);
      REG_CYCLE: local_word = 32'(now_i);
      REG_IRQ_STATUS: local_word = 32'(irq_status_q);
      REG_IRQ_ENABLE: local_word = 32'(irq_enable_q);
      REG_FLOW_ETHERTYPE: local_word = 32'(flow_ethertype_q);
      REG_LOSSLESS_CLASSES: local_word = 32'(lossless_q);
      REG_HIST_BIN_WIDTH: local_word = 32'(hist_width_q);
      REG_STAGE_KEY: local_word = 32'(stage_key_q);
      REG_STAGE_DEST: local_word = stage_dest_q;
      REG_STAGE_STATUS: local_word = {18'h0, log_count_i, stage_err_q, 3'b000, stage_busy};
      REG_COMMIT_STATUS:
      local_word = {
        commit_busy_i, checking, commit_over_idx_i, commit_over_i, commit_err_i, commit_epoch_i
      };
      REG_EPOCH: local_word = 32'(epoch_i);
      REG_APPLIED_EPOCH: local_word = 32'(applied_epoch_i);
      REG_CROSS_TIME: local_word = 32'(sel_cross_time);
      REG_POOL_USED: local_word = cells(pool_used_i[pool]);
      REG_HEADROOM_USED: local_word = cells(headroom_used_i);
      REG_PART_PENDING: local_word = 32'(part_pending_i);
      REG_RESV_PENDING: local_word = 32'(resv_pending_i);
      REG_QMIN_PENDING: begin
        if (target_q.index == '0) begin
          local_word = queue_min_pending_i[31:0];
        end else if (target_q.index == INDEX_W'(1)) begin
          local_word = queue_min_pending_i[63:32];
        end else begin
          local_word = 32'(queue_min_pending_i[NUM_QUEUES-1:64]);
        end
      end
      REG_POOL_WATERMARK: local_word = cells(pool_watermark_q[pool]);
      REG_PORT_XOFF: local_word = 32'(sel_xoff);
      REG_QUEUE_DEPTH: local_word = cells(sel_queue_cells);
      REG_QUEUE_FRAMES: local_word = 32'(sel_queue_frames);
      REG_QUEUE_WATERMARK: local_word = cells(sel_queue_watermark);
      REG_PP_CELLS: local_word = {1'b0, sel_pp_headroom, 1'b0, sel_pp_cells};
      REG_MC_CELLS: local_word = cells(mc_cells_i);
      REG_COPY_USED: local_word = {5'h0, sel_copy_headroom, 5'h0, sel_copy_used};
      REG_COPY_LOSSY_USED: local_word = 32'(sel_copy_lossy);
      REG_COPY_DROPS: local_word = sel_copy_drops;
      REG_PP_COPIES: local_word = {2'b00, sel_pp_copy_headroom, 2'b00, sel_pp_copies};
      REG_COUNTER: local_word = latch_q;
      default: local_word = '0;
    endcase
  end

  // local writes
  function automatic logic [APB_DATA_W-1:0] local_old(
      csr_reg_e reg_id, logic [15:0] ethertype, logic [NUM_PRIOS-1:0] classes, logic [15:0] width,
      logic [IRQ_W-1:0] enable, logic [FLOW_KEY_W-1:0] key, logic [APB_DATA_W-1:0] dest);
    unique case (reg_id)
      REG_FLOW_ETHERTYPE: return 32'(ethertype);
      REG_LOSSLESS_CLASSES: return 32'(classes);
      REG_HIST_BIN_WIDTH: return 32'(width);
      REG_IRQ_ENABLE: return 32'(enable);
      REG_STAGE_KEY: return 32'(key);
      REG_STAGE_DEST: return dest;
      default: return '0;
    endcase
  endfunction

  assign new_word = merge(
      local_old(
          target_q.reg_id,
          flow_ethertype_q,
          lossless_q,
          hist_width_q,
          irq_enable_q,
          stage_key_q,
          stage_dest_q
      ),
      wdata_q,
      strb_q
  );
  assign irq_clear = (do_write && target_q.reg_id == REG_IRQ_STATUS && strb_q[0])
                     ? wdata_q[IRQ_W-1:0] : '0;

  always_comb begin
    irq_events = '0;
    irq_events[IRQ_LOSSLESS_DROP] = lossless_drop_i;
    irq_events[IRQ_STAGE_ERROR] = stage_done_i && (stage_err_i != STAGE_OK);
    irq_events[IRQ_COMMIT_ERROR] = commit_error_event_i;
    irq_events[IRQ_COMMIT_APPLIED] = applied_event_i;
    irq_events[IRQ_GATE+:4] = gate_event_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
      flow_ethertype_q <= FLOW_ETHERTYPE_RESET;
      lossless_q <= '0;
      hist_width_q <= HIST_EN ? 16'(HIST_WIDTH_RESET) : '0;
      stage_key_q <= '0;
      stage_dest_q <= '0;
    end else begin
      // an event in the cycle of its clear wins
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_events;
      irq_q <= |(irq_status_q & irq_enable_q);
      if (do_write) begin
        unique case (target_q.reg_id)
          REG_IRQ_ENABLE: irq_enable_q <= new_word[IRQ_W-1:0] & IRQ_MASK;
          REG_FLOW_ETHERTYPE: flow_ethertype_q <= new_word[15:0];
          REG_LOSSLESS_CLASSES: lossless_q <= new_word[NUM_PRIOS-1:0];
          REG_HIST_BIN_WIDTH: hist_width_q <= new_word[15:0];
          REG_STAGE_KEY: stage_key_q <= new_word[FLOW_KEY_W-1:0];
          REG_STAGE_DEST: stage_dest_q <= new_word & STAGE_DEST_MASK;
          default: ;
        endcase
      end
    end
  end

  // staging and commit commands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_pending_q <= 1'b0;
      stage_err_q <= STAGE_OK;
      stage_valid_q <= 1'b0;
      stage_req_q <= '0;
      commit_valid_q <= 1'b0;
      commit_req_q <= '0;
    end else begin
      stage_valid_q  <= 1'b0;
      commit_valid_q <= 1'b0;
      if (do_write && target_q.reg_id == REG_STAGE_CMD && wdata_q[1:0] != 2'(STAGE_CMD_NONE)) begin
        stage_valid_q <= 1'b1;
        stage_req_q.cmd <= lub_stage_cmd_e'(wdata_q[1:0]);
        stage_req_q.key <= stage_key_q;
        stage_req_q.remove <= stage_dest_q[31];
        stage_req_q.dest.kind <= lub_dest_kind_e'(stage_dest_q[1:0]);
        stage_req_q.dest.dest <= stage_dest_q[14:8];
        stage_req_q.dest.cls <= stage_dest_q[18:16];
        stage_req_q.dest.rgroup <= stage_dest_q[23:20];
      end
      if (stage_valid_q) begin
        stage_pending_q <= 1'b1;
      end else if (stage_done_i) begin
        stage_pending_q <= 1'b0;
      end
      if (stage_done_i) begin
        stage_err_q <= stage_err_i;
      end
      if (do_write && target_q.reg_id == REG_COMMIT) begin
        commit_valid_q <= 1'b1;
        commit_req_q.ports <= wdata_q[NUM_PORTS-1:0];
      end
    end
  end

  // watermarks, a write restarts from the present value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_watermark_q  <= '0;
      queue_watermark_q <= '0;
    end else begin
      for (int k = 0; k < int'(NUM_POOLS); k++) begin
        if ((do_write && target_q.reg_id == REG_POOL_WATERMARK && target_q.index == INDEX_W'(k))
            || pool_used_i[k] > pool_watermark_q[k]) begin
          pool_watermark_q[k] <= pool_used_i[k];
        end
      end
      for (int q = 0; q < int'(NUM_QUEUES); q++) begin
        if ((do_write && target_q.reg_id == REG_QUEUE_WATERMARK && target_q.index == INDEX_W'(q))
            || queue_cells_i[q] > queue_watermark_q[q]) begin
          queue_watermark_q[q] <= queue_cells_i[q];
        end
      end
    end
  end

  // refused copies, saturating; a refusal in the cycle of the clear counts after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_drops_q <= '0;
    end else begin
      for (int p = 0; p < int'(NUM_RU); p++) begin
        logic clear;
        clear = do_write && (target_q.reg_id == REG_COPY_DROPS) && (target_q.index == INDEX_W'(p));
        if (clear) begin
          copy_drops_q[p] <= 32'(copy_status_i.refused[p]);
        end else if (copy_status_i.refused[p] && (copy_drops_q[p] != '1)) begin
          copy_drops_q[p] <= copy_drops_q[p] + 32'd1;
        end
      end
    end
  end

  // gate window, one request held until its response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_req_q <= '0;
    end else begin
      gate_req_q.valid <= gate_issue;
      if (gate_issue) begin
        gate_req_q.write <= write_q;
        gate_req_q.addr  <= target_q.window;
        gate_req_q.wdata <= wdata_q;
        gate_req_q.strb  <= strb_q;
      end
    end
  end

  assign gate_req_o  = gate_req_q;
  assign rsp_valid_o = rsp_valid_q;
  assign rsp_rdata_o = rsp_rdata_q;
  assign rsp_err_o = rsp_err_q;
  assign irq_o = irq_q;
  assign flow_ethertype_o = flow_ethertype_q;
  assign lossless_o = lossless_q;
  assign hist_width_o = hist_width_q;
  assign stage_valid_o = stage_valid_q;
  assign stage_req_o = stage_req_q;
  assign commit_valid_o = commit_valid_q;
  assign commit_req_o = commit_req_q;

  `LUB_ASSERT(AccessOnlyWhenIdle, acc_valid_i |-> state_q == ACC_IDLE)
  `LUB_ASSERT(GateResponseAwaited, gate_rsp_valid_i |-> (state_q == ACC_GATE) && !gate_req_q.valid)
  if (!GATE_EN) begin : g_no_gate_check
    `LUB_ASSERT(NoGateRequest, !gate_req_q.valid)
  end
  `LUB_ASSERT(StageNotWhileBusy, stage_valid_q |-> !stage_pending_q)
  `LUB_ASSERT(StageDoneAfterRequest, stage_done_i |-> stage_pending_q)
  `LUB_ASSERT(CommitNotWhileChecking, commit_valid_q |-> !commit_checking_i)
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_watermark_check
    `LUB_ASSERT(WatermarkAtLeastDepth, queue_watermark_q[q] >= $past(queue_cells_i[q]))
  end

endmodule
