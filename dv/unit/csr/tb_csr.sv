`timescale 1ns / 1ps

module tb_csr #(
    parameter bit PREEMPT_EN = 1'b1
);

  import lub_pkg::*;
  import tb_csr_pkg::*;

  localparam int unsigned MAX_CYCLES = 600000;
  localparam realtime CLK_HALF = 1.25;
  localparam realtime PCLK_HALF = 3.55;
  localparam int unsigned UNIT_INIT_CYCLES = 200;

  // register offsets used by name
  localparam bit [15:0] ID = 16'h0000;
  localparam bit [15:0] STATUS = 16'h000C;
  localparam bit [15:0] CYCLE = 16'h0018;
  localparam bit [15:0] IRQ_STATUS = 16'h0020;
  localparam bit [15:0] IRQ_ENABLE = 16'h0024;
  localparam bit [15:0] FLOW_ETHERTYPE = 16'h0030;
  localparam bit [15:0] HIST_BIN_WIDTH = 16'h0038;
  localparam bit [15:0] STAGE_KEY = 16'h0100;
  localparam bit [15:0] STAGE_DEST = 16'h0104;
  localparam bit [15:0] STAGE_CMD = 16'h0108;
  localparam bit [15:0] STAGE_STATUS = 16'h010C;
  localparam bit [15:0] COMMIT = 16'h0110;
  localparam bit [15:0] COMMIT_STATUS = 16'h0114;
  localparam bit [15:0] EPOCH = 16'h0118;
  localparam bit [15:0] APPLIED_EPOCH = 16'h011C;
  localparam bit [15:0] PORT_ENABLE = 16'h0120;
  localparam bit [15:0] CROSS_TIME = 16'h0140;
  localparam bit [15:0] POOL_SIZE = 16'h0200;
  localparam bit [15:0] HEADROOM_REGION = 16'h0210;
  localparam bit [15:0] RESV = 16'h0240;
  localparam bit [15:0] POOL_WATERMARK = 16'h02C0;
  localparam bit [15:0] PORT_BLOCK = 16'h1000;
  localparam bit [15:0] PREEMPT_BLOCK = 16'h1800;
  localparam bit [15:0] QUEUE_BLOCK = 16'h2000;
  localparam bit [15:0] PP_BLOCK = 16'h4000;
  localparam bit [15:0] HIST_BLOCK = 16'h5000;

  // error codes of the register map
  localparam int ERR_OK = 0;
  localparam int ERR_BUSY = 1;
  localparam int ERR_UNNAMED = 2;
  localparam int ERR_OVER = 3;
  localparam int ERR_REMAP = 4;
  localparam int ERR_HOLD = 5;
  localparam int ERR_STAGING = 7;
  localparam int OVER_POOL_CODE = 1;
  localparam int OVER_HEADROOM_CODE = 2;
  localparam int OVER_BUFFER_CODE = 3;
  localparam int STAGE_BUSY_CODE = 3;

  logic clk;
  logic pclk;
  logic rst_n;
  logic core_rst_n;

  tb_csr_apb_if apb (.pclk(pclk));

  // core-side signals between the units
  logic [3:0] unit_init_done;
  lub_gate_req_t gate_req;
  logic gate_rsp_valid;
  logic init_done;
  logic [TS_W-1:0] now;
  logic irq;
  logic [15:0] flow_ethertype;
  logic [NUM_PRIOS-1:0] lossless;
  lub_port_cfg_t [NUM_PORTS-1:0] port_cfg;
  lub_queue_cfg_t [NUM_QUEUES-1:0] queue_cfg;
  lub_pp_cfg_t [NUM_PP-1:0] pp_cfg;
  lub_partition_t part_shadow;
  logic [NUM_PORTS-1:0] port_enable_shadow;
  logic [NUM_QUEUES-1:0] queue_enable_shadow;
  lub_mc_groups_t mc_groups_shadow;
  lub_copy_cfg_t [NUM_RU-1:0] copy_cfg;
  logic stage_valid;
  lub_stage_req_t stage_req;
  logic stage_busy;
  logic stage_done;
  lub_stage_err_e stage_err;
  logic [STAGE_LOG_W:0] log_count;
  logic [NUM_PORTS-1:0] staged_ports;
  logic [STAGE_LOG_W-1:0] log_rd_idx;
  logic log_rd_pcp;
  lub_flow_key_t log_rd_key;
  lub_dest_t log_rd_old;
  logic log_rd_old_valid;
  lub_dest_t log_rd_new;
  logic log_rd_new_valid;
  logic commit_pending;
  logic replay;
  logic replay_done;
  logic commit_valid;
  lub_commit_req_t commit_req;
  logic commit_checking;
  logic commit_busy;
  lub_commit_err_e commit_err;
  lub_over_e commit_over;
  logic [6:0] commit_over_idx;
  lub_epoch_t epoch;
  lub_epoch_t commit_epoch;
  lub_epoch_t applied_epoch;
  logic commit_error_event;
  logic applied_event;
  logic [NUM_PORTS-1:0][15:0] cross_time;
  lub_partition_t part_target;
  logic part_load;
  logic [1:0][NUM_PORTS-1:0] port_enable;
  logic [NUM_QUEUES-1:0] queue_enable;
  lub_mc_groups_t [1:0] mc_groups;
  logic [NUM_DIRS-1:0] flush_valid;
  lub_queue_t [NUM_DIRS-1:0] flush_queue;
  lub_hold_t [NUM_DIRS-1:0][NUM_HOLDS-1:0] hold;
  logic [NUM_DIRS-1:0][NUM_HOLDS-1:0] hold_release;

  // stimulus owned by the main sequence
  lub_cnt_t free_cells;
  lub_cnt_t [NUM_QUEUES-1:0] queue_cells;
  lub_cnt_t [NUM_POOLS-1:0] pool_used;
  logic [NUM_PORTS-1:0] boundary;
  logic lossless_drop;

  // stimulus owned by the traffic process
  logic [NUM_PORTS-1:0] rx_eof;
  lub_rx_status_e [NUM_PORTS-1:0] rx_status;
  logic [NUM_PORTS-1:0][FRAME_LEN_W-1:0] rx_len;
  logic [NUM_DIRS-1:0] done_valid;
  lub_port_t [NUM_DIRS-1:0] done_port;
  lub_epoch_t [NUM_DIRS-1:0] done_epoch;
  lub_queue_t [NUM_DIRS-1:0] done_queue;
  logic [NUM_DIRS-1:0] done_drop;
  logic [NUM_DIRS-1:0][FRAME_LEN_W-1:0] done_len;
  logic [NUM_PORTS-1:0][NUM_STREAMS-1:0] txf_valid;
  logic [NUM_PORTS-1:0][NUM_STREAMS-1:0][FRAME_LEN_W-1:0] txf_len;
  logic [NUM_PORTS-1:0][NUM_STREAMS-1:0][PRIO_W-1:0] txf_cls;
  logic [NUM_PORTS-1:0][NUM_STREAMS-1:0][RES_TIME_W-1:0] txf_res_time;
  logic [NUM_QUEUES-1:0][15:0] enq_frames;
  logic [NUM_QUEUES-1:0][15:0] deq_frames;
  logic [NUM_PORTS-1:0] sof;
  lub_epoch_t [NUM_PORTS-1:0] sof_epoch;

  // clocks, asynchronous to each other
  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = !clk;
  end

  // +PCLK_RATIO=n runs the register clock at n core periods, its edges kept off the core edges
  int unsigned pclk_ratio;
  realtime pclk_half;

  initial begin
    pclk = 1'b0;
    if ($value$plusargs("PCLK_RATIO=%d", pclk_ratio) && pclk_ratio > 0) begin
      pclk_half = CLK_HALF * pclk_ratio;
      #(real'($urandom_range(115, 10)) / 100.0);
    end else begin
      pclk_half = PCLK_HALF;
      #(real'($urandom_range(700, 0)) / 100.0);
    end
    forever #(pclk_half) pclk = !pclk;
  end

  lub_reset_sync u_core_reset (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(core_rst_n)
  );

  lub_csr #(
      .PREEMPT_EN(PREEMPT_EN)
  ) dut (
      .pclk_i               (pclk),
      .presetn_i            (apb.presetn),
      .psel_i               (apb.psel),
      .penable_i            (apb.penable),
      .pwrite_i             (apb.pwrite),
      .paddr_i              (apb.paddr),
      .pwdata_i             (apb.pwdata),
      .pstrb_i              (apb.pstrb),
      .pprot_i              (apb.pprot),
      .pready_o             (apb.pready),
      .prdata_o             (apb.prdata),
      .pslverr_o            (apb.pslverr),
      .clk_i                (clk),
      .rst_ni               (core_rst_n),
      .unit_init_done_i     (unit_init_done),
      .init_done_o          (init_done),
      .now_o                (now),
      .irq_o                (irq),
      .flow_ethertype_o     (flow_ethertype),
      .lossless_o           (lossless),
      .port_cfg_o           (port_cfg),
      .queue_cfg_o          (queue_cfg),
      .pp_cfg_o             (pp_cfg),
      .part_shadow_o        (part_shadow),
      .port_enable_shadow_o (port_enable_shadow),
      .queue_enable_shadow_o(queue_enable_shadow),
      .mc_groups_shadow_o   (mc_groups_shadow),
      .copy_cfg_o           (copy_cfg),
      .gate_req_o           (gate_req),
      .gate_rsp_valid_i     (gate_rsp_valid),
      .gate_rsp_rdata_i     ('0),
      .gate_rsp_err_i       (1'b0),
      .gate_event_i         ('0),
      .stage_valid_o        (stage_valid),
      .stage_req_o          (stage_req),
      .stage_busy_i         (stage_busy),
      .stage_done_i         (stage_done),
      .stage_err_i          (stage_err),
      .log_count_i          (log_count),
      .commit_valid_o       (commit_valid),
      .commit_req_o         (commit_req),
      .commit_checking_i    (commit_checking),
      .commit_busy_i        (commit_busy),
      .commit_err_i         (commit_err),
      .commit_over_i        (commit_over),
      .commit_over_idx_i    (commit_over_idx),
      .epoch_i              (epoch),
      .commit_epoch_i       (commit_epoch),
      .applied_epoch_i      (applied_epoch),
      .commit_error_event_i (commit_error_event),
      .applied_event_i      (applied_event),
      .cross_time_i         (cross_time),
      .free_cells_i         (free_cells),
      .charged_cells_i      ('0),
      .queue_cells_i        (queue_cells),
      .queue_frames_i       ('0),
      .pool_used_i          (pool_used),
      .headroom_used_i      ('0),
      .pp_cells_i           ('0),
      .pp_headroom_i        ('0),
      .part_pending_i       (1'b0),
      .queue_min_pending_i  ('0),
      .resv_pending_i       ('0),
      .xoff_i               ('0),
      .mc_cells_i           ('0),
      .copy_status_i        ('0),
      .rx_eof_i             (rx_eof),
      .rx_status_i          (rx_status),
      .rx_len_i             (rx_len),
      .done_valid_i         (done_valid),
      .done_port_i          (done_port),
      .done_queue_i         (done_queue),
      .done_queue_valid_i   ({NUM_DIRS{1'b1}}),
      .done_drop_i          (done_drop),
      .done_lossless_i      ('0),
      .done_len_i           (done_len),
      .lossless_drop_i      (lossless_drop),
      .txf_valid_i          (txf_valid),
      .txf_len_i            (txf_len),
      .txf_prio_i           ('0),
      .txf_cls_i            (txf_cls),
      .txf_res_time_i       (txf_res_time),
      .enq_frames_i         (enq_frames),
      .deq_frames_i         (deq_frames)
  );

  lub_recfg u_recfg (
      .clk_i                (clk),
      .rst_ni               (core_rst_n),
      .commit_valid_i       (commit_valid),
      .commit_req_i         (commit_req),
      .commit_checking_o    (commit_checking),
      .commit_busy_o        (commit_busy),
      .commit_err_o         (commit_err),
      .commit_over_o        (commit_over),
      .commit_over_idx_o    (commit_over_idx),
      .epoch_o              (epoch),
      .commit_epoch_o       (commit_epoch),
      .applied_epoch_o      (applied_epoch),
      .commit_error_event_o (commit_error_event),
      .applied_event_o      (applied_event),
      .cross_time_o         (cross_time),
      .sof_i                (sof),
      .sof_epoch_i          (sof_epoch),
      .done_valid_i         (done_valid),
      .done_port_i          (done_port),
      .done_epoch_i         (done_epoch),
      .boundary_i           (boundary),
      .egress_open_i        ('0),
      .commit_pending_o     (commit_pending),
      .stage_busy_i         (stage_busy),
      .staged_ports_i       (staged_ports),
      .log_count_i          (log_count),
      .log_rd_idx_o         (log_rd_idx),
      .log_rd_pcp_i         (log_rd_pcp),
      .log_rd_key_i         (log_rd_key),
      .log_rd_old_i         (log_rd_old),
      .log_rd_old_valid_i   (log_rd_old_valid),
      .log_rd_new_i         (log_rd_new),
      .log_rd_new_valid_i   (log_rd_new_valid),
      .replay_o             (replay),
      .replay_done_i        (replay_done),
      .part_shadow_i        (part_shadow),
      .part_target_o        (part_target),
      .part_load_o          (part_load),
      .port_enable_shadow_i (port_enable_shadow),
      .queue_enable_shadow_i(queue_enable_shadow),
      .mc_groups_shadow_i   (mc_groups_shadow),
      .port_enable_o        (port_enable),
      .queue_enable_o       (queue_enable),
      .mc_groups_o          (mc_groups),
      .flush_valid_o        (flush_valid),
      .flush_queue_o        (flush_queue),
      .flush_ready_i        (2'b11),
      .walker_idle_i        (2'b11),
      .enq_frames_i         (enq_frames),
      .deq_frames_i         (deq_frames),
      .pop_valid_i          ('0),
      .pop_queue_i          ('0),
      .out_events_i         ('0),
      .hold_o               (hold),
      .hold_release_o       (hold_release),
      .hold_parked_i        ('0)
  );

  // the gate window answers every access a cycle later
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      gate_rsp_valid <= 1'b0;
    end else begin
      gate_rsp_valid <= gate_req.valid;
    end
  end

  // other units finish their initialization a while after reset

  bit unit_init_allow;
  int unsigned since_reset;

  initial begin
    unit_init_done = '0;
    since_reset = 0;
    forever begin
      @(posedge clk or negedge core_rst_n);
      if (!core_rst_n) begin
        since_reset = 0;
        unit_init_done <= '0;
      end else begin
        if (since_reset < UNIT_INIT_CYCLES) since_reset++;
        unit_init_done <= (unit_init_allow && since_reset == UNIT_INIT_CYCLES) ? '1 : '0;
      end
    end
  end

  // classification stand-in: staging, log, replay, refusal while a commit is pending

  typedef struct {
    bit valid;
    lub_flow_key_t key;
    lub_dest_t dest;
  } tb_flow_t;

  typedef struct {
    bit pcp;
    lub_flow_key_t key;
    lub_dest_t old_dest;
    bit old_valid;
    lub_dest_t new_dest;
    bit new_valid;
  } tb_log_row_t;

  localparam int unsigned TB_FLOWS = 64;

  tb_flow_t cur_flows[TB_FLOWS];
  tb_flow_t shadow_flows[TB_FLOWS];
  lub_dest_t cur_pcp[NUM_PORTS][NUM_PRIOS];
  lub_dest_t shadow_pcp[NUM_PORTS][NUM_PRIOS];
  tb_log_row_t log_rows[STAGE_LOG];
  int log_n;
  bit [NUM_PORTS-1:0] staged_mask;
  int unsigned stage_latency;
  lub_stage_err_e stage_force_err;
  int unsigned stage_requests;
  lub_stage_req_t last_stage_req;

  function automatic int find_row(bit pcp, lub_flow_key_t key);
    for (int i = 0; i < log_n; i++) begin
      if (log_rows[i].pcp == pcp && log_rows[i].key == key) return i;
    end
    return -1;
  endfunction

  function automatic lub_stage_err_e stage_apply(lub_stage_req_t req, bit pending);
    int row;
    int slot;
    int free_slot;
    lub_port_t port;
    port = req.key[19:16];
    if (stage_force_err != STAGE_OK) return stage_force_err;
    if (pending) return STAGE_ERR_BUSY;
    if (req.cmd == STAGE_CMD_ABORT) begin
      shadow_flows = cur_flows;
      shadow_pcp = cur_pcp;
      log_n = 0;
      staged_mask = '0;
      return STAGE_OK;
    end
    if (port >= NUM_PORTS) return STAGE_ERR_ARG;
    row = find_row(req.cmd == STAGE_CMD_PCP, req.key);
    if (row < 0 && log_n == STAGE_LOG) return STAGE_ERR_LOG;
    if (req.cmd == STAGE_CMD_PCP) begin
      if (req.key[15:3] != '0) return STAGE_ERR_ARG;
      if (row < 0) begin
        row = log_n++;
        log_rows[row].pcp = 1'b1;
        log_rows[row].key = req.key;
        log_rows[row].old_dest = shadow_pcp[port][req.key[2:0]];
        log_rows[row].old_valid = 1'b1;
      end
      log_rows[row].new_dest = req.dest;
      log_rows[row].new_valid = 1'b1;
      shadow_pcp[port][req.key[2:0]] = req.dest;
    end else begin
      slot = -1;
      free_slot = -1;
      for (int i = 0; i < TB_FLOWS; i++) begin
        if (shadow_flows[i].valid && shadow_flows[i].key == req.key) slot = i;
        if (!shadow_flows[i].valid && free_slot < 0) free_slot = i;
      end
      if (req.remove && slot < 0) return STAGE_ERR_ABSENT;
      if (!req.remove && slot < 0 && free_slot < 0) return STAGE_ERR_FULL;
      if (row < 0) begin
        row = log_n++;
        log_rows[row].pcp = 1'b0;
        log_rows[row].key = req.key;
        log_rows[row].old_valid = (slot >= 0);
        log_rows[row].old_dest = (slot >= 0) ? shadow_flows[slot].dest : '0;
      end
      log_rows[row].new_valid = !req.remove;
      log_rows[row].new_dest  = req.remove ? '0 : req.dest;
      if (req.remove) begin
        shadow_flows[slot].valid = 1'b0;
      end else begin
        if (slot < 0) slot = free_slot;
        shadow_flows[slot].valid = 1'b1;
        shadow_flows[slot].key   = req.key;
        shadow_flows[slot].dest  = req.dest;
      end
    end
    staged_mask[port] = 1'b1;
    return STAGE_OK;
  endfunction

  initial begin
    lub_stage_req_t held;
    int unsigned wait_cycles;
    int unsigned replay_wait;
    stage_busy = 1'b0;
    stage_done = 1'b0;
    stage_err = STAGE_OK;
    log_count = '0;
    staged_ports = '0;
    replay_done = 1'b0;
    log_rd_pcp = 1'b0;
    log_rd_key = '0;
    log_rd_old = '0;
    log_rd_old_valid = 1'b0;
    log_rd_new = '0;
    log_rd_new_valid = 1'b0;
    stage_requests = 0;
    forever begin
      @(posedge clk or negedge core_rst_n);
      if (!core_rst_n) begin
        for (int i = 0; i < TB_FLOWS; i++) cur_flows[i].valid = 1'b0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          for (int c = 0; c < NUM_PRIOS; c++) cur_pcp[p][c] = pcp_entry_reset(PRIO_W'(c));
        end
        shadow_flows = cur_flows;
        shadow_pcp = cur_pcp;
        log_n = 0;
        staged_mask = '0;
        wait_cycles = 0;
        replay_wait = 0;
        stage_busy <= 1'b0;
        stage_done <= 1'b0;
        replay_done <= 1'b0;
        log_count <= '0;
        staged_ports <= '0;
      end else begin
        stage_done <= 1'b0;
        replay_done <= 1'b0;
        log_rd_pcp <= log_rows[log_rd_idx].pcp;
        log_rd_key <= log_rows[log_rd_idx].key;
        log_rd_old <= log_rows[log_rd_idx].old_dest;
        log_rd_old_valid <= log_rows[log_rd_idx].old_valid;
        log_rd_new <= log_rows[log_rd_idx].new_dest;
        log_rd_new_valid <= log_rows[log_rd_idx].new_valid;
        if (stage_valid) begin
          held = stage_req;
          last_stage_req = stage_req;
          stage_requests++;
          wait_cycles = stage_latency;
          stage_busy <= 1'b1;
        end else if (stage_busy) begin
          if (wait_cycles > 0) begin
            wait_cycles--;
          end else begin
            stage_err  <= stage_apply(held, commit_pending);
            stage_done <= 1'b1;
            stage_busy <= 1'b0;
          end
        end
        if (replay) begin
          replay_wait = 4;
        end else if (replay_wait > 0) begin
          replay_wait--;
          if (replay_wait == 0) begin
            cur_flows = shadow_flows;
            cur_pcp = shadow_pcp;
            log_n = 0;
            staged_mask = '0;
            replay_done <= 1'b1;
          end
        end
        log_count <= (STAGE_LOG_W + 1)'(log_n);
        staged_ports <= staged_mask;
      end
    end
  end

  // traffic and queue-manager stand-in, with the reference counts

  typedef enum int {
    CMD_NONE,
    CMD_SOF,
    CMD_DONE,
    CMD_ENQ,
    CMD_DEQ,
    CMD_TXF
  } tb_cmd_e;

  bit traffic_on;
  bit bytes_only;
  int unsigned hist_width;
  tb_cmd_e cmd_kind;
  int cmd_a;
  int cmd_b;
  int cmd_c;
  int unsigned cmd_seq;
  int unsigned cmd_ack;
  int unsigned flushes;
  int unsigned in_flight[NUM_PORTS];
  int unsigned in_flight_total;

  longint unsigned m_rx_frames[NUM_PORTS];
  longint unsigned m_rx_bytes[NUM_PORTS];
  longint unsigned m_rx_errors[NUM_PORTS];
  longint unsigned m_rx_drops[NUM_PORTS];
  longint unsigned m_tx_frames[NUM_PORTS];
  longint unsigned m_tx_bytes[NUM_PORTS];
  longint unsigned m_txp_frames[NUM_PORTS];
  longint unsigned m_txp_bytes[NUM_PORTS];
  longint unsigned m_enq[NUM_QUEUES];
  longint unsigned m_deq[NUM_QUEUES];
  longint unsigned m_drops[NUM_QUEUES];
  longint unsigned m_enq_bytes[NUM_QUEUES];
  longint unsigned m_hist[NUM_PRIOS*HIST_BINS];

  function automatic void model_clear();
    foreach (m_rx_frames[p]) begin
      m_rx_frames[p]  = 0;
      m_rx_bytes[p]   = 0;
      m_rx_errors[p]  = 0;
      m_rx_drops[p]   = 0;
      m_tx_frames[p]  = 0;
      m_tx_bytes[p]   = 0;
      m_txp_frames[p] = 0;
      m_txp_bytes[p]  = 0;
    end
    foreach (m_enq[q]) begin
      m_enq[q] = 0;
      m_deq[q] = 0;
      m_drops[q] = 0;
      m_enq_bytes[q] = 0;
    end
    foreach (m_hist[e]) m_hist[e] = 0;
  endfunction

  // a frame sent on a stream, which a build without preemption does not see on the other
  function automatic void model_txf(int port, int stream, int len, int cls, int res, int width);
    int bin;
    if (stream == int'(STREAM_PREEMPT) && !PREEMPT_EN) return;
    if (stream == int'(STREAM_PREEMPT)) begin
      m_txp_frames[port]++;
      m_txp_bytes[port] += longint'(len);
    end else begin
      m_tx_frames[port]++;
      m_tx_bytes[port] += longint'(len);
    end
    bin = res / width;
    if (bin > 15) bin = 15;
    m_hist[cls*HIST_BINS+bin]++;
  endfunction

  function automatic void model_done(int port, int queue, bit drop, int len);
    if (drop) begin
      m_rx_drops[port]++;
      m_drops[queue]++;
    end else begin
      m_enq_bytes[queue] += longint'(len);
    end
  endfunction

  initial begin
    int unsigned width;
    model_clear();
    flushes = 0;
    cmd_ack = 0;
    rx_eof  = '0;
    for (int p = 0; p < NUM_PORTS; p++) rx_status[p] = RX_OK;
    rx_len = '0;
    done_valid = '0;
    done_port = '0;
    done_epoch = '0;
    done_queue = '0;
    done_drop = '0;
    done_len = '0;
    txf_valid = '0;
    txf_len = '0;
    txf_cls = '0;
    txf_res_time = '0;
    enq_frames = '0;
    deq_frames = '0;
    sof = '0;
    sof_epoch = '0;
    foreach (in_flight[p]) in_flight[p] = 0;
    in_flight_total = 0;
    forever begin
      @(posedge clk or negedge core_rst_n);
      if (!core_rst_n) begin
        model_clear();
        foreach (in_flight[p]) in_flight[p] = 0;
        in_flight_total = 0;
        rx_eof <= '0;
        done_valid <= '0;
        txf_valid <= '0;
        sof <= '0;
        enq_frames <= '0;
        deq_frames <= '0;
      end else begin
        logic [NUM_PORTS-1:0] eof_next;
        logic [NUM_DIRS-1:0] done_next;
        logic [NUM_PORTS-1:0][NUM_STREAMS-1:0] txf_next;
        logic [NUM_PORTS-1:0] sof_next;
        logic [NUM_QUEUES-1:0][15:0] enq_next;
        logic [NUM_QUEUES-1:0][15:0] deq_next;
        eof_next = '0;
        done_next = '0;
        txf_next = '0;
        sof_next = '0;
        enq_next = enq_frames;
        deq_next = deq_frames;
        width = (hist_width == 0) ? 1 : hist_width;

        // directed events
        if (cmd_seq != cmd_ack) begin
          unique case (cmd_kind)
            CMD_SOF: begin
              sof_next[cmd_a] = 1'b1;
              sof_epoch[cmd_a] <= epoch;
            end
            CMD_DONE: begin
              int d;
              d = (cmd_a >= NUM_RU) ? DIR_DL : DIR_UL;
              done_next[d] = 1'b1;
              done_port[d]  <= lub_port_t'(cmd_a);
              done_epoch[d] <= lub_epoch_t'(cmd_b);
              done_queue[d] <= lub_queue_t'(cmd_c);
              done_drop[d]  <= 1'b0;
              done_len[d]   <= FRAME_LEN_W'(100);
              model_done(cmd_a, cmd_c, 1'b0, 100);
            end
            CMD_ENQ: begin
              m_enq[cmd_a] += longint'(16'(16'(cmd_b) - enq_next[cmd_a]));
              enq_next[cmd_a] = 16'(cmd_b);
            end
            CMD_DEQ: begin
              m_deq[cmd_a] += longint'(16'(16'(cmd_b) - deq_next[cmd_a]));
              deq_next[cmd_a] = 16'(cmd_b);
            end
            CMD_TXF: begin
              // every stream of every port in one cycle, all in one bin
              txf_next = '1;
              for (int p = 0; p < NUM_PORTS; p++) begin
                for (int st = 0; st < NUM_STREAMS; st++) begin
                  txf_len[p][st] <= FRAME_LEN_W'(cmd_c);
                  txf_cls[p][st] <= PRIO_W'(cmd_a);
                  txf_res_time[p][st] <= RES_TIME_W'(cmd_b);
                  model_txf(p, st, cmd_c, cmd_a, cmd_b, width);
                end
              end
            end
            default: ;
          endcase
          cmd_ack = cmd_seq;
        end

        // random traffic
        if (traffic_on) begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (bytes_only || $urandom_range(2, 0) == 0) begin
              int len;
              lub_rx_status_e status;
              len = bytes_only ? 16383 : $urandom_range(16383, 1);
              status = RX_OK;
              if (!bytes_only && $urandom_range(4, 0) == 0) begin
                status = lub_rx_status_e'($urandom_range(5, 1));
              end
              eof_next[p] = 1'b1;
              rx_status[p] <= status;
              rx_len[p] <= FRAME_LEN_W'(len);
              m_rx_frames[p]++;
              m_rx_bytes[p] += longint'(len);
              if (status != RX_OK) m_rx_errors[p]++;
            end
            for (int st = 0; st < NUM_STREAMS; st++) begin
              if (!txf_next[p][st] && (bytes_only || $urandom_range(2, 0) == 0)) begin
                int len;
                int cls;
                int res;
                len = bytes_only ? 16383 : $urandom_range(16383, 1);
                cls = $urandom_range(7, 0);
                res = ($urandom_range(7, 0) == 0) ? $urandom_range(65535, 0) :
                    $urandom_range(width * 18, 0);
                if (res > 65535) res = 65535;
                txf_next[p][st] = 1'b1;
                txf_len[p][st] <= FRAME_LEN_W'(len);
                txf_cls[p][st] <= PRIO_W'(cls);
                txf_res_time[p][st] <= RES_TIME_W'(res);
                model_txf(p, st, len, cls, res, width);
              end
            end
            if (!bytes_only && !sof_next[p] && $urandom_range(3, 0) == 0) begin
              sof_next[p] = 1'b1;
              sof_epoch[p] <= epoch;
              in_flight[p]++;
            end
          end
          if (!bytes_only) begin
            for (int q = 0; q < NUM_QUEUES; q++) begin
              if ($urandom_range(3, 0) == 0) begin
                int add_enq;
                int add_deq;
                add_enq = $urandom_range(200, 0);
                add_deq = $urandom_range(200, 0);
                enq_next[q] = enq_next[q] + 16'(add_enq);
                deq_next[q] = deq_next[q] + 16'(add_deq);
                m_enq[q] += longint'(add_enq);
                m_deq[q] += longint'(add_deq);
              end
            end
          end
        end

        // outcomes of the frames started above, also after the traffic stops
        for (int d = 0; d < NUM_DIRS; d++) begin
          int port;
          port = (d == DIR_UL) ? $urandom_range(7, 0) : $urandom_range(9, 8);
          if (!done_next[d] && in_flight[port] > 0 && $urandom_range(1, 0) == 0) begin
            int queue;
            int len;
            bit drop;
            queue = (d == DIR_UL) ? $urandom_range(79, 64) : $urandom_range(63, 0);
            len = $urandom_range(16383, 1);
            drop = ($urandom_range(2, 0) == 0);
            done_next[d] = 1'b1;
            done_port[d]  <= lub_port_t'(port);
            done_queue[d] <= lub_queue_t'(queue);
            done_drop[d]  <= drop;
            done_len[d]   <= FRAME_LEN_W'(len);
            done_epoch[d] <= epoch;
            model_done(port, queue, drop, len);
            in_flight[port]--;
          end
        end
        in_flight_total = 0;
        foreach (in_flight[p]) in_flight_total += in_flight[p];

        // a flush empties the queue at once
        for (int d = 0; d < NUM_DIRS; d++) begin
          if (flush_valid[d]) begin
            m_deq[flush_queue[d]] += longint'(16'(enq_next[flush_queue[d]] - deq_next[flush_queue[d]]));
            deq_next[flush_queue[d]] = enq_next[flush_queue[d]];
            flushes++;
          end
        end

        rx_eof <= eof_next;
        done_valid <= done_next;
        txf_valid <= txf_next;
        sof <= sof_next;
        enq_frames <= enq_next;
        deq_frames <= deq_next;
      end
    end
  end

  // hold releases and the watchdog
  int unsigned releases;
  lub_hold_t   released_hold;

  initial begin
    releases = 0;
    forever begin
      @(posedge clk);
      for (int d = 0; d < NUM_DIRS; d++) begin
        for (int s = 0; s < NUM_HOLDS; s++) begin
          if (core_rst_n && hold_release[d][s]) begin
            releases++;
            released_hold = hold[d][s];
          end
        end
      end
    end
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $error("watchdog: the test did not finish in %0d core cycles", MAX_CYCLES);
    $finish;
  end

  // test sequence

  tb_reg_map map;
  tb_apb_master bus;
  bit [31:0] model[int];
  int errors;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // accesses of the core against those issued
  // the access before the last also counts, since one abandoned by a register-domain reset can
  // reach the core after software has issued the next
  typedef struct packed {
    logic write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [3:0] strb;
  } tb_access_t;

  tb_access_t issued[2];
  int unsigned issued_count;

  function automatic bit same_access(tb_access_t a, tb_access_t b);
    return a.write == b.write && a.addr == b.addr && a.strb == b.strb
        && (!a.write || a.wdata == b.wdata);
  endfunction

  initial begin
    issued_count = 0;
    forever begin
      @(posedge pclk);
      if (apb.psel && !apb.penable) begin
        issued[1] = issued[0];
        issued[0] = '{apb.pwrite, apb.paddr, apb.pwrite ? apb.pwdata : 32'h0, apb.pstrb};
        issued_count++;
      end
    end
  end

  initial begin
    forever begin
      tb_access_t carried;
      bit known;
      string what;
      @(posedge clk);
      if (core_rst_n && dut.acc_valid) begin
        carried = '{dut.acc_write, dut.acc_addr, dut.acc_wdata, dut.acc_strb};
        known   = issued_count > 0 && same_access(carried, issued[0]);
        known |= issued_count > 1 && same_access(carried, issued[1]);
        what = $sformatf("0x%04h, data 0x%08h, strobes 0x%h", carried.addr, carried.wdata,
                         carried.strb);
        if (carried.write) what = {"the core carried out a write of ", what, ", not issued"};
        else what = {"the core carried out a read of ", what, ", not issued"};
        check(known, what);
      end
    end
  end

  task automatic core_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic quiesce();
    traffic_on = 1'b0;
    wait (in_flight_total == 0);
    core_cycles(8);
  endtask

  task automatic command(tb_cmd_e kind, int a, int b = 0, int c = 0);
    @(posedge clk);
    cmd_kind = kind;
    cmd_a = a;
    cmd_b = b;
    cmd_c = c;
    cmd_seq++;
    wait (cmd_ack == cmd_seq);
  endtask

  task automatic rd(bit [15:0] addr, output bit [31:0] data, output bit err);
    bus.read(addr, data, err);
  endtask

  task automatic expect_rd(bit [15:0] addr, bit [31:0] expected, string what);
    bit [31:0] data;
    bit err;
    bus.read(addr, data, err);
    check(!err && data == expected, $sformatf(
          "%s: read 0x%04h gave 0x%08h err %0d, expected 0x%08h", what, addr, data, err, expected));
  endtask

  task automatic expect_err(bit write, bit [15:0] addr, string what);
    bit [31:0] data;
    bit err;
    if (write) bus.write(addr, 32'($urandom), err);
    else bus.read(addr, data, err);
    check(err && (write || data == 0), $sformatf(
          "%s: %s 0x%04h not refused", what, write ? "write" : "read", addr));
  endtask

  // a write that the register map accepts, kept in the model
  task automatic wr(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit err;
    bus.write(addr, data, err, strb);
    check(!err, $sformatf("write 0x%04h refused", addr));
    if (!err && map.mapped(addr)) begin
      tb_reg_t r;
      r = map.regs[map.index[int'(addr)]];
      if (r.access == ACC_RW) model[int'(addr)] = map.written(r, model[int'(addr)], data, strb);
    end
  endtask

  task automatic read_counter(bit [15:0] addr, output longint unsigned value);
    bit [31:0] low;
    bit [31:0] high;
    bit err_low;
    bit err_high;
    bus.read(addr, low, err_low);
    bus.read(addr + 16'h4, high, err_high);
    check(!err_low && !err_high, $sformatf("counter 0x%04h refused", addr));
    value = {high, low};
  endtask

  task automatic expect_counter(bit [15:0] addr, longint unsigned expected, string what);
    longint unsigned value;
    read_counter(addr, value);
    check(value == expected, $sformatf(
          "%s at 0x%04h: read %0d, expected %0d", what, addr, value, expected));
  endtask

  function automatic void model_reset();
    model.delete();
    foreach (map.regs[i]) model[int'(map.regs[i].addr)] = map.regs[i].reset;
  endfunction

  task automatic wait_ready();
    bit [31:0] data;
    bit err;
    for (int i = 0; i < 200; i++) begin
      bus.read(STATUS, data, err);
      if (!err) break;
    end
    check(!err && data[0], "core never became ready");
  endtask


  task automatic power_up();
    bit [31:0] data;
    bit err;
    // both resets fall after time zero, so that every simulator sees the edge
    rst_n = 1'b1;
    apb.presetn = 1'b1;
    unit_init_allow = 1'b0;
    bus.idle();
    #1;
    rst_n = 1'b0;
    apb.presetn = 1'b0;
    repeat (4) @(posedge pclk);
    apb.presetn <= 1'b1;
    repeat (4) @(posedge pclk);

    // core held in reset
    expect_err(1'b0, ID, "core in reset");
    expect_err(1'b1, FLOW_ETHERTYPE, "core in reset");

    // core out of reset, other units still initializing
    @(posedge clk);
    rst_n <= 1'b1;
    core_cycles(20);
    expect_err(1'b0, ID, "core initializing");
    expect_err(1'b1, FLOW_ETHERTYPE, "core initializing");
    check(!init_done, "init_done before the units finished");

    unit_init_allow = 1'b1;
    wait_ready();
    check(init_done, "init_done low after the pass");
    model_reset();
    expect_rd(FLOW_ETHERTYPE, 32'hAEFE, "write during initialization took effect");
  endtask

  task automatic test_reset_values();
    foreach (map.regs[i]) begin
      if (map.regs[i].fixed) begin
        expect_rd(map.regs[i].addr, (map.regs[i].access == ACC_WO) ? 0 : map.regs[i].reset,
                  "reset value");
      end
    end
  endtask

  task automatic test_refusals();
    bit [15:0] holes[] = '{
        16'h0048,
        16'h0028,
        16'h003C,
        16'h0040,
        16'h00FC,
        16'h0130,
        16'h013C,
        16'h0168,
        16'h0214,
        16'h023C,
        16'h029C,
        16'h02AC,
        16'h02D0,
        16'h0418,
        16'h0FFC,
        16'h1280,
        16'h17FC,
        16'h1804,
        16'h1818,
        16'h181C,
        16'h193C,
        16'h1940,
        16'h1FFC,
        16'h3400,
        16'h3FFC,
        16'h04FC,
        16'h0500,
        16'h4500,
        16'h4FFC,
        16'h5200,
        16'hFFFC,
        16'h0001,
        16'h0102,
        16'h2003
    };
    bit [15:0] read_only[] = '{
        16'h0000,
        16'h000C,
        16'h0010,
        16'h0018,
        16'h010C,
        16'h0114,
        16'h0118,
        16'h011C,
        16'h0140,
        16'h0280,
        16'h02A0,
        16'h100C,
        16'h1010,
        16'h1014,
        16'h1808,
        16'h180C,
        16'h1810,
        16'h1934,
        16'h2014,
        16'h2020,
        16'h203C,
        16'h4008
    };
    bit [31:0] data;
    bit err;
    int tried;
    foreach (holes[i]) begin
      expect_err(1'b0, holes[i], "unmapped");
      expect_err(1'b1, holes[i], "unmapped");
    end
    tried = 0;
    while (tried < 60) begin
      bit [15:0] addr;
      addr = 16'($urandom) & 16'hFFFC;
      // the gate window is decoded by the gate unit, which the bench stands in for
      if (map.mapped(addr) || (addr >= 16'h6000 && addr < 16'h7400)) continue;
      expect_err($urandom_range(1, 0), addr, "random unmapped");
      tried++;
    end
    foreach (read_only[i]) begin
      expect_err(1'b1, read_only[i], "read-only");
    end
    expect_rd(ID, 32'h4C55_4254, "ID after a refused write");
    expect_rd(EPOCH, 0, "EPOCH after a refused write");
    rd(STAGE_CMD, data, err);
    check(!err && data == 0, "STAGE_CMD read");
    rd(COMMIT, data, err);
    check(!err && data == 0, "COMMIT read");
  endtask

  task automatic test_irq();
    bit err;
    expect_rd(IRQ_STATUS, 0, "IRQ_STATUS idle");
    @(posedge clk);
    lossless_drop <= 1'b1;
    @(posedge clk);
    lossless_drop <= 1'b0;
    core_cycles(4);
    expect_rd(IRQ_STATUS, 1, "lossless drop sets bit 0");
    check(!irq, "interrupt without enable");
    wr(IRQ_ENABLE, 32'hF);
    core_cycles(4);
    check(irq, "interrupt not raised");
    bus.write(IRQ_STATUS, 32'h1, err, 4'h0);
    expect_rd(IRQ_STATUS, 1, "clear without strobe");
    bus.write(IRQ_STATUS, 32'hE, err);
    expect_rd(IRQ_STATUS, 1, "clear of other bits");
    bus.write(IRQ_STATUS, 32'h1, err);
    expect_rd(IRQ_STATUS, 0, "W1C");
    core_cycles(4);
    check(!irq, "interrupt not lowered");

    // an event in the cycle of the clear keeps the bit; the register file checks an access in
    // the cycle after it arrives, which is when the clear lands
    fork
      bus.write(IRQ_STATUS, 32'h1, err);
      begin
        @(posedge clk iff dut.acc_valid);
        lossless_drop <= 1'b1;
        @(posedge clk);
        lossless_drop <= 1'b0;
      end
    join
    expect_rd(IRQ_STATUS, 1, "event during clear");
    bus.write(IRQ_STATUS, 32'hF, err);
    wr(IRQ_ENABLE, 32'h0);
  endtask

  task automatic check_all_counters(string what);
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit [15:0] base;
      base = 16'(PORT_BLOCK + 16'h40 * p);
      expect_counter(base + 16'h10, m_rx_frames[p], {what, " RX_FRAMES"});
      expect_counter(base + 16'h18, m_rx_bytes[p], {what, " RX_BYTES"});
      expect_counter(base + 16'h20, m_rx_errors[p], {what, " RX_ERRORS"});
      expect_counter(base + 16'h28, m_rx_drops[p], {what, " RX_DROPS"});
      expect_counter(base + 16'h30, m_tx_frames[p], {what, " TX_FRAMES"});
      expect_counter(base + 16'h38, m_tx_bytes[p], {what, " TX_BYTES"});
      base = 16'(PREEMPT_BLOCK + 16'h20 * p);
      expect_counter(base + 16'h08, m_txp_frames[p], {what, " TXP_FRAMES"});
      expect_counter(base + 16'h10, m_txp_bytes[p], {what, " TXP_BYTES"});
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      bit [15:0] base;
      base = 16'(QUEUE_BLOCK + 16'h40 * q);
      expect_counter(base + 16'h20, m_enq[q], {what, " ENQ_FRAMES"});
      expect_counter(base + 16'h28, m_deq[q], {what, " DEQ_FRAMES"});
      expect_counter(base + 16'h30, m_drops[q], {what, " DROP_FRAMES"});
      expect_counter(base + 16'h38, m_enq_bytes[q], {what, " ENQ_BYTES"});
    end
  endtask

  task automatic test_counters();
    longint unsigned low_bound;
    longint unsigned high_bound;
    longint unsigned value;
    bit [31:0] high;
    bit [31:0] low;
    bit err;

    traffic_on = 1'b1;
    core_cycles(3000);
    quiesce();
    check_all_counters("after traffic");

    // reads under traffic give a value between the counts before and after the read
    traffic_on = 1'b1;
    for (int i = 0; i < 15; i++) begin
      bit [15:0] addr;
      int p;
      int q;
      p = $urandom_range(NUM_PORTS - 1, 0);
      q = $urandom_range(NUM_QUEUES - 1, 0);
      unique case (i % 5)
        0: begin
          addr = 16'(PORT_BLOCK + 16'h40 * p + 16'h18);
          low_bound = m_rx_bytes[p];
          read_counter(addr, value);
          high_bound = m_rx_bytes[p];
        end
        1: begin
          addr = 16'(PORT_BLOCK + 16'h40 * p + 16'h30);
          low_bound = m_tx_frames[p];
          read_counter(addr, value);
          high_bound = m_tx_frames[p];
        end
        4: begin
          addr = 16'(PREEMPT_BLOCK + 16'h20 * p + 16'h10);
          low_bound = m_txp_bytes[p];
          read_counter(addr, value);
          high_bound = m_txp_bytes[p];
        end
        2: begin
          addr = 16'(QUEUE_BLOCK + 16'h40 * q + 16'h20);
          low_bound = m_enq[q];
          read_counter(addr, value);
          high_bound = m_enq[q];
        end
        default: begin
          addr = 16'(QUEUE_BLOCK + 16'h40 * q + 16'h38);
          low_bound = m_enq_bytes[q];
          read_counter(addr, value);
          high_bound = m_enq_bytes[q];
        end
      endcase
      check(value >= low_bound && value <= high_bound, $sformatf(
            "counter 0x%04h under traffic read %0d outside %0d to %0d",
            addr,
            value,
            low_bound,
            high_bound
            ));
    end
    quiesce();

    // the high word comes from the latch of the last low-word read
    rd(16'(QUEUE_BLOCK + 16'h20), low, err);
    rd(16'(QUEUE_BLOCK + 16'h40 + 16'h28), low, err);
    rd(16'(QUEUE_BLOCK + 16'h24), high, err);
    check(!err && high == 32'(m_deq[1] >> 32), "high word not from the last low read");
    check(low == 32'(m_deq[1]), "low word of DEQ_FRAMES");
  endtask

  // byte counters past 2^32, so that the high word and its latch carry information
  task automatic test_counter_high_words();
    longint unsigned value_a;
    bit [31:0] low_b;
    bit [31:0] high;
    bit err;
    bytes_only = 1'b1;
    traffic_on = 1'b1;
    core_cycles(270000);
    quiesce();
    bytes_only = 1'b0;
    check(m_rx_bytes[0] > 64'hFFFF_FFFF, "byte count did not pass 32 bits");
    expect_counter(16'(PORT_BLOCK + 16'h18), m_rx_bytes[0], "RX_BYTES past 32 bits");
    expect_counter(16'(PORT_BLOCK + 16'h40 * 9 + 16'h38), m_tx_bytes[9], "TX_BYTES past 32 bits");
    check(!PREEMPT_EN || m_txp_bytes[4] > 64'hFFFF_FFFF,
          "preemptable byte count did not pass 32 bits");
    expect_counter(16'(PREEMPT_BLOCK + 16'h20 * 4 + 16'h10), m_txp_bytes[4],
                   "TXP_BYTES past 32 bits");

    // two low reads and then a high read: the latch holds the second counter
    read_counter(16'(PORT_BLOCK + 16'h38), value_a);
    rd(16'(PORT_BLOCK + 16'h40 * 3 + 16'h10), low_b, err);
    rd(16'(PORT_BLOCK + 16'h3C), high, err);
    check(high == 32'(m_rx_frames[3] >> 32) && high != 32'(m_tx_bytes[0] >> 32),
          "high word after a low read of another counter");
    check(value_a == m_tx_bytes[0], "TX_BYTES of port 0");
  endtask

  task automatic test_histogram(int width);
    longint unsigned base[NUM_PRIOS*HIST_BINS];
    hist_width = width;
    wr(HIST_BIN_WIDTH, 32'(width));
    core_cycles(4);
    for (int e = 0; e < NUM_PRIOS * HIST_BINS; e++) begin
      wr(16'(HIST_BLOCK + 4 * e), 32'($urandom));
      base[e] = m_hist[e];
    end
    traffic_on = 1'b1;
    core_cycles(1500);
    quiesce();
    for (int e = 0; e < NUM_PRIOS * HIST_BINS; e++) begin
      expect_rd(16'(HIST_BLOCK + 4 * e), 32'(m_hist[e] - base[e]), $sformatf(
                "bin %0d width %0d", e, width));
    end
  endtask

  task automatic test_watermarks();
    @(posedge clk);
    queue_cells[5] <= 15'd300;
    pool_used[2]   <= 15'd900;
    @(posedge clk);
    queue_cells[5] <= 15'd20;
    pool_used[2]   <= 15'd40;
    core_cycles(4);
    expect_rd(16'(QUEUE_BLOCK + 16'h40 * 5 + 16'h1C), 300, "queue watermark");
    expect_rd(16'(POOL_WATERMARK + 8), 900, "pool watermark");
    wr(16'(QUEUE_BLOCK + 16'h40 * 5 + 16'h1C), 0);
    wr(16'(POOL_WATERMARK + 8), 0);
    expect_rd(16'(QUEUE_BLOCK + 16'h40 * 5 + 16'h1C), 20, "queue watermark after clear");
    expect_rd(16'(POOL_WATERMARK + 8), 40, "pool watermark after clear");
    @(posedge clk);
    queue_cells[5] <= '0;
    pool_used[2]   <= '0;
    core_cycles(2);
    wr(16'(QUEUE_BLOCK + 16'h40 * 5 + 16'h1C), 0);
    wr(16'(POOL_WATERMARK + 8), 0);
  endtask


  task automatic stage(int cmd, bit [19:0] key, bit [31:0] dest, output int error);
    bit [31:0] data;
    bit err;
    if (cmd != 3) begin
      wr(STAGE_KEY, 32'(key));
      wr(STAGE_DEST, dest);
    end
    wr(STAGE_CMD, 32'(cmd));
    do rd(STAGE_STATUS, data, err); while (data[0]);
    error = int'(data[7:4]);
  endtask

  task automatic commit(bit [9:0] ports, output int error, output int over, output int index,
                        output int returned);
    bit [31:0] data;
    bit err;
    wr(COMMIT, 32'(ports));
    do rd(COMMIT_STATUS, data, err); while (data[30]);
    returned = int'(data[15:0]);
    error = int'(data[19:16]);
    over = int'(data[22:20]);
    index = int'(data[29:23]);
  endtask

  task automatic wait_applied(int expected);
    bit [31:0] data;
    bit err;
    int polls;
    polls = 0;
    do begin
      rd(APPLIED_EPOCH, data, err);
      polls++;
    end while (data[15:0] != 16'(expected) && polls < 400);
    check(data[15:0] == 16'(expected), $sformatf("APPLIED_EPOCH %0d never reached", expected));
  endtask

  task automatic expect_commit(bit [9:0] ports, int error, string what, int over = 0,
                               int index = 0);
    int got_error;
    int got_over;
    int got_index;
    int returned;
    commit(ports, got_error, got_over, got_index, returned);
    check(got_error == error && (error != ERR_OVER || (got_over == over && got_index == index)),
          $sformatf(
          "%s: commit gave error %0d over %0d index %0d, expected %0d %0d %0d",
          what,
          got_error,
          got_over,
          got_index,
          error,
          over,
          index
          ));
  endtask

  task automatic test_commits();
    int unsigned flushes_before;
    bit [31:0] data;
    bit err;
    int error;
    int over;
    int index;
    int returned;
    int e;

    // back-to-back empty commits up to epoch 6
    for (int i = 1; i <= 6; i++) begin
      commit(10'h000, error, over, index, returned);
      check(error == ERR_OK && returned == i, $sformatf(
            "commit %0d returned %0d error %0d", i, returned, error));
      wait_applied(i);
    end

    // stage flow 0x0123 queue 5, commit ports 0x200 returns epoch 7, wait 7
    stage(1, 20'h9_0123, 32'h0000_0500, error);
    check(error == 0, "staging of flow 0x0123 refused");
    check(
        last_stage_req.cmd == STAGE_CMD_FLOW && last_stage_req.key == 20'h9_0123
          && last_stage_req.dest.kind == DEST_UNICAST && last_stage_req.dest.dest == 7'd5
          && !last_stage_req.remove,
        "stage request fields");
    expect_rd(STAGE_STATUS, 32'h0000_0100, "STAGE_STATUS after one entry");
    commit(10'h200, error, over, index, returned);
    check(error == ERR_OK && returned == 7, $sformatf(
          "commit returned %0d error %0d", returned, error));
    wait_applied(7);
    expect_rd(EPOCH, 7, "EPOCH after the commit");
    expect_rd(STAGE_STATUS, 0, "log empty after the replay");
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd(16'(CROSS_TIME + 4 * p), data, err);
      check((p == 9) ? data < 32'h100 : data == 32'hFFFF, $sformatf("CROSS_TIME[%0d] 0x%0h", p, data
            ));
    end
    rd(IRQ_STATUS, data, err);
    check(data[3], "COMMIT_APPLIED interrupt");
    bus.write(IRQ_STATUS, 32'hF, err);

    // a second commit while the first is checking is refused on the bus
    wr(COMMIT, 32'h0);
    bus.write(COMMIT, 32'h0, err);
    check(err, "COMMIT write while checking");
    bus.write(POOL_SIZE, 32'h100, err);
    check(err, "staged write while checking");
    do rd(COMMIT_STATUS, data, err); while (data[30]);
    check(data[19:16] == ERR_OK && data[15:0] == 8, "first of two commits");
    wait_applied(8);

    // a frame of the old epoch keeps the commit busy
    command(CMD_SOF, 9);
    e = int'(epoch);
    commit(10'h200, error, over, index, returned);
    check(error == ERR_OK && returned == e + 1, "commit with a frame in flight");
    core_cycles(300);
    rd(COMMIT_STATUS, data, err);
    check(data[31], "commit not busy with a frame in flight");
    expect_commit(10'h000, ERR_BUSY, "second commit while busy");
    stage(3, 0, 0, error);
    check(error == STAGE_BUSY_CODE, $sformatf("abort during a commit gave %0d", error));
    stage(1, 20'h9_0777, 32'h0000_0600, error);
    check(error == STAGE_BUSY_CODE, "staging during a commit");
    rd(16'(CROSS_TIME + 4 * 9), data, err);
    check(data == 32'hFFFF, "crossed with a frame in flight");
    command(CMD_DONE, 9, e, 3);
    wait_applied(e + 1);
    rd(16'(CROSS_TIME + 4 * 9), data, err);
    check(data >= 300 && data < 32'hFFFF, $sformatf("CROSS_TIME[9] %0d after a held frame", data));
    rd(IRQ_STATUS, data, err);
    check(data[1] && data[2], "stage and commit error interrupts");
    bus.write(IRQ_STATUS, 32'hF, err);

    // crossing waits for the egress boundary
    @(posedge clk);
    boundary[4] <= 1'b0;
    e = int'(epoch);
    commit(10'h010, error, over, index, returned);
    core_cycles(200);
    rd(16'(CROSS_TIME + 4 * 4), data, err);
    check(data == 32'hFFFF, "crossed inside a frame on the wire");
    @(posedge clk);
    boundary[4] <= 1'b1;
    wait_applied(e + 1);

    // drain of port 1: its queues are flushed and stay flushed
    command(CMD_ENQ, 8, int'(deq_frames[8]) + 3);
    flushes_before = flushes;
    wr(PORT_ENABLE, 32'h3FD);
    e = int'(epoch);
    commit(10'h002, error, over, index, returned);
    wait_applied(e + 1);
    check(flushes > flushes_before && enq_frames[8] == deq_frames[8],
          "queue 8 of the drained port not flushed");
    check(port_enable[epoch[0]] == 10'h3FD && port_enable[!epoch[0]] == 10'h3FD,
          "port enable banks after completion");
    command(CMD_ENQ, 9, int'(enq_frames[9]) + 2);
    core_cycles(20);
    check(enq_frames[9] == deq_frames[9], "queue 9 of the drained port not kept flushed");
    wr(PORT_ENABLE, 32'h3FF);
    commit(10'h002, error, over, index, returned);
    wait_applied(e + 2);
  endtask

  function automatic bit ul_hold_stands(lub_flow_key_t key);
    for (int s = 0; s < int'(NUM_HOLDS); s++) begin
      if (hold[DIR_UL][s].valid && !hold[DIR_UL][s].pcp_hold && hold[DIR_UL][s].key == key) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic test_commit_errors();
    int unsigned releases_before;
    bit [31:0] data;
    bit err;
    int error;
    int over;
    int index;
    int returned;
    int e;

    // UNNAMED_PORT
    stage(1, 20'h3_0042, 32'h0000_4200, error);
    expect_commit(10'h001, ERR_UNNAMED, "port 3 staged, not named");

    // STAGING, and a second command while the first runs
    stage_latency = 400;
    wr(STAGE_KEY, 32'h3_0043);
    wr(STAGE_CMD, 32'h1);
    bus.write(STAGE_CMD, 32'h1, err);
    check(err, "STAGE_CMD write while a command runs");
    expect_commit(10'h008, ERR_STAGING, "commit while staging");
    do rd(STAGE_STATUS, data, err); while (data[0]);
    check(data[7:4] == 0 && data[13:8] == 2, "staging after the refused commit");
    stage_latency = 2;

    // OVERCOMMIT, each kind
    wr(16'(QUEUE_BLOCK + 16'h10), 32'h0000_00C8);
    wr(POOL_SIZE, 32'd100);
    expect_commit(10'h008, ERR_OVER, "pool 0", OVER_POOL_CODE, 0);
    wr(POOL_SIZE, 32'd16000);
    wr(16'(RESV + 4 * 5), 32'h0002_0032);
    wr(16'(POOL_SIZE + 8), 32'd10);
    wr(16'(RESV + 4 * 6), 32'h0003_0014);
    expect_commit(10'h008, ERR_OVER, "pools 2 and 3", OVER_POOL_CODE, 2);
    wr(16'(RESV + 4 * 6), 32'h0);
    wr(16'(POOL_SIZE + 8), 32'd50);
    wr(16'(PP_BLOCK + 16'h10 * 7), 32'd10);
    wr(HEADROOM_REGION, 32'd5);
    expect_commit(10'h008, ERR_OVER, "headroom", OVER_HEADROOM_CODE, 0);
    wr(HEADROOM_REGION, 32'd10);
    wr(16'(POOL_SIZE + 4), 32'd400);
    expect_commit(10'h008, ERR_OVER, "buffer", OVER_BUFFER_CODE, 0);
    wr(16'(POOL_SIZE + 4), 32'd0);
    e = int'(epoch);
    commit(10'h008, error, over, index, returned);
    check(error == ERR_OK && returned == e + 1, "partition that fits");
    wait_applied(e + 1);
    check(
        part_target.pool_size[0] == 16000 && part_target.resv[5] == 50
          && part_target.resv_pool[5] == 2 && part_target.headroom[7] == 10,
        "partition in force after the commit");

    // PCP table of port 0 to queue 64, then 17 remapped flows need 17 holds
    for (int c = 0; c < NUM_PRIOS; c++) stage(2, 20'(c), 32'h0000_4000, error);
    e = int'(epoch);
    commit(10'h001, error, over, index, returned);
    check(error == ERR_OK, "PCP entries of port 0");
    wait_applied(e + 1);
    for (int f = 1; f <= 17; f++) stage(1, 20'(f), 32'h0000_4100, error);
    expect_commit(10'h001, ERR_REMAP, "17 holds");
    stage(3, 0, 0, error);
    check(error == 0, "abort after the refusal");

    // one remapped flow with old frames queued keeps its hold
    command(CMD_ENQ, 64, int'(deq_frames[64]) + 5);
    stage(1, 20'h0_0001, 32'h0000_4100, error);
    e = int'(epoch);
    commit(10'h001, error, over, index, returned);
    check(error == ERR_OK, "remap of flow 1");
    check(
        hold[DIR_UL][0].valid && hold[DIR_UL][0].key == 20'h0_0001 && !hold[DIR_UL][0].pcp_hold
          && hold[DIR_UL][0].new_queue == 7'd65 && hold[DIR_UL][0].epoch == 16'(e + 1),
        "hold of flow 1");
    wait_applied(e + 1);
    core_cycles(50);
    check(hold[DIR_UL][0].valid && releases == 0, "hold released before its fence");
    stage(1, 20'h0_0001, 32'h0000_4200, error);
    expect_commit(10'h001, ERR_HOLD, "flow 1 remapped again");

    // the old queue passes its fence and the hold goes
    command(CMD_DEQ, 64, int'(enq_frames[64]));
    core_cycles(10);
    check(releases == 1 && released_hold.key == 20'h0_0001 && !hold[DIR_UL][0].valid,
          "hold of flow 1 not released");
    e = int'(epoch);
    commit(10'h001, error, over, index, returned);
    check(error == ERR_OK, "flow 1 remapped after the release");
    wait_applied(e + 1);

    // a commit that disables the new queue of a standing hold is applied once the hold has ended,
    // and one that disables only its old queue is not held back
    command(CMD_ENQ, 64, int'(deq_frames[64]) + 4);
    stage(1, 20'h0_0002, 32'h0000_4100, error);
    e = int'(epoch);
    commit(10'h001, error, over, index, returned);
    check(error == ERR_OK, "remap of flow 2");
    wait_applied(e + 1);
    releases_before = releases;
    wr(16'h012C, 32'h0000_FFFD);
    commit(10'h001, error, over, index, returned);
    check(error == ERR_OK, "queue 65 disabled");
    core_cycles(200);
    rd(APPLIED_EPOCH, data, err);
    check(data[15:0] == 16'(e + 1) && ul_hold_stands(20'h0_0002),
          "applied while a hold with the disabled queue among its new queues stands");
    command(CMD_DEQ, 64, int'(enq_frames[64]));
    wait_applied(e + 2);
    check(releases > releases_before && !ul_hold_stands(20'h0_0002),
          "applied before the hold of flow 2 ended");
    wr(16'h012C, 32'h0000_FFFF);
    command(CMD_ENQ, 64, int'(deq_frames[64]) + 2);
    stage(1, 20'h0_0003, 32'h0000_4100, error);
    commit(10'h001, error, over, index, returned);
    check(error == ERR_OK, "remap of flow 3");
    wait_applied(e + 3);
    wr(16'h012C, 32'h0000_FFFB);
    commit(10'h001, error, over, index, returned);
    check(error == ERR_OK, "queue 66 disabled");
    wait_applied(e + 4);
    check(ul_hold_stands(20'h0_0003), "the hold of flow 3 ended before its fence");
    command(CMD_DEQ, 64, int'(enq_frames[64]));
    core_cycles(20);
    check(!ul_hold_stands(20'h0_0003), "the hold of flow 3 did not end");
    wr(16'h012C, 32'h0000_FFFF);
    commit(10'h001, error, over, index, returned);
    wait_applied(e + 5);
  endtask


  task automatic test_apb_reset();
    bit [31:0] data;
    bit err;
    bit abandoned;
    bit [31:0] low_bound;
    bit [31:0] high_bound;
    bit [31:0] old_value;
    bit [31:0] new_value;

    for (int offset = 0; offset < 14; offset++) begin
      old_value = model[int'(FLOW_ETHERTYPE)];
      new_value = 32'(16'($urandom));
      rd(CYCLE, low_bound, err);
      fork
        bus.transfer(1'b1, FLOW_ETHERTYPE, new_value, 4'hF, 1'b0, data, err, abandoned);
        begin
          repeat (offset + 1) @(posedge pclk);
          #(real'($urandom_range(600, 50)) / 100.0);
          apb.presetn = 1'b0;
          repeat ($urandom_range(2, 1)) @(posedge pclk);
        end
      join

      // an access in the first cycle after the reset ends
      apb.presetn <= 1'b1;
      bus.transfer(1'b0, ID, 0, 0, 1'b1, data, err, abandoned);
      check(
          !err && !abandoned && data == 32'h4C55_4254, $sformatf(
          "first access after a register reset at offset %0d gave 0x%08h err %0d", offset, data, err
          ));
      rd(FLOW_ETHERTYPE, data, err);
      check(!err && (data == old_value || data == new_value), $sformatf(
            "abandoned write left 0x%08h", data));
      model[int'(FLOW_ETHERTYPE)] = data;
      rd(CYCLE, high_bound, err);
      check(high_bound > low_bound, "core time base stopped by a register reset");
    end
  endtask

  task automatic test_rw();
    bit [31:0] data;
    bit err;
    foreach (map.regs[i]) begin
      tb_reg_t r;
      bit [31:0] value;
      bit [3:0] strb;
      r = map.regs[i];
      if (r.access != ACC_RW) continue;
      value = $urandom;
      strb  = ($urandom_range(3, 0) == 0) ? 4'($urandom) : 4'hF;
      wr(r.addr, value, strb);
      expect_rd(r.addr, model[int'(r.addr)], "read after write");
    end

    // a sample of the configuration outputs against the model
    check(flow_ethertype == 16'(model[int'(FLOW_ETHERTYPE)]), "flow_ethertype_o");
    data = model[int'(QUEUE_BLOCK+16'h40*17+16'h4)];
    check(queue_cfg[17].quantum == 16'(data), "queue_cfg_o quantum");
    data = model[int'(QUEUE_BLOCK+16'h40*17)];
    check(queue_cfg[17].strict == data[0] && queue_cfg[17].alpha == data[7:4], "queue_cfg_o");
    data = model[int'(PORT_BLOCK+16'h40*6)];
    check(
        port_cfg[6].flow_offset == data[5:0] && port_cfg[6].default_prio == data[10:8]
          && port_cfg[6].wire_overhead == data[23:16],
        "port_cfg_o");
    data = model[int'(PP_BLOCK+16'h10*33+16'h4)];
    check(pp_cfg[33].xoff == data[14:0] && pp_cfg[33].xon == data[30:16], "pp_cfg_o");
    data = model[int'(QUEUE_BLOCK+16'h40*70+16'h10)];
    check(part_shadow.queue_min[70] == data[14:0] && part_shadow.queue_pool[70] == data[17:16],
          "part_shadow_o queue minimum");
    data = model[int'(16'h0300+4*45)];
    check(mc_groups_shadow[45] == data[7:0], "mc_groups_shadow_o");
    check(
        copy_cfg[5].resv == 11'(model[int'(16'h04A0)]) &&
          copy_cfg[5].headroom == 11'(model[int'(16'h04A4)]) &&
          copy_cfg[5].lossy == 11'(model[int'(16'h04A8)]),
        "copy_cfg_o");
    check(
        queue_enable_shadow == {model[int'(16'h012C)][15:0], model[int'(16'h0128)],
                                  model[int'(16'h0124)]},
        "queue_enable_shadow_o");
    for (int p = 0; p < NUM_PORTS; p++) begin
      data = model[int'(PREEMPT_BLOCK+16'h20*p)];
      check(port_cfg[p].preempt_mask == data[7:0] && port_cfg[p].preempt_active == data[8],
            $sformatf("port_cfg_o preemption of port %0d", p));
    end
  endtask

  // the PREEMPT fields, their strobes and outputs, and frames of both streams in one cycle
  task automatic test_preempt();
    bit [15:0] addr;
    bit [31:0] data;
    bit [31:0] expected;
    bit err;
    int bin_width;
    int entry;
    longint unsigned bin_before;

    addr = 16'(PREEMPT_BLOCK + 16'h20 * 3);
    wr(addr, 32'hFFFF_FFFF);
    expect_rd(addr, PREEMPT_EN ? 32'h1FF : 0, "PREEMPT after a write of ones");
    check(
        port_cfg[3].preempt_mask == (PREEMPT_EN ? 8'hFF : 8'h00)
            && port_cfg[3].preempt_active == PREEMPT_EN,
        "port_cfg_o after a write of ones");
    wr(addr, 32'h0, 4'h1);
    expect_rd(addr, PREEMPT_EN ? 32'h100 : 0, "MASK cleared alone");
    check(port_cfg[3].preempt_mask == '0 && port_cfg[3].preempt_active == PREEMPT_EN,
          "port_cfg_o after MASK cleared alone");
    wr(addr, 32'h0000_00A5, 4'h2);
    expect_rd(addr, 0, "ACTIVE cleared alone");
    wr(addr, 32'h0000_0024);
    expect_rd(addr, PREEMPT_EN ? 32'h24 : 0, "MASK without ACTIVE");
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p == 3) continue;
      expect_rd(16'(PREEMPT_BLOCK + 16'h20 * p), model[int'(PREEMPT_BLOCK+16'h20*p)],
                "PREEMPT of another port");
    end
    wr(addr, 32'h0);

    // the counters are read-only, and their high words follow the shared latch
    bus.write(16'(addr + 16'h08), 32'h1, err);
    check(err, "write to TXP_FRAMES");
    bus.write(16'(addr + 16'h14), 32'h1, err);
    check(err, "write to the high word of TXP_BYTES");

    // twenty frame events in one cycle, all in one histogram bin
    bin_width = (hist_width == 0) ? 1 : hist_width;
    entry = 5 * HIST_BINS + 3;
    rd(16'(HIST_BLOCK + 4 * entry), data, err);
    bin_before = m_hist[entry];
    command(CMD_TXF, 5, 3 * bin_width, 777);
    core_cycles(8);
    expected = data + 32'(m_hist[entry] - bin_before);
    check(m_hist[entry] - bin_before == (PREEMPT_EN ? 2 : 1) * NUM_PORTS,
          "frame events of one cycle in the model");
    expect_rd(16'(HIST_BLOCK + 4 * entry), expected, "bin after frames on both streams");
    check_all_counters("after frames on both streams");
  endtask

  task automatic test_core_reset();
    bit [31:0] data;
    bit err;
    bit abandoned;
    for (int offset = 0; offset < 4; offset++) begin
      wr(FLOW_ETHERTYPE, 32'h1234);
      fork
        bus.transfer(1'b0, 16'(QUEUE_BLOCK + 16'h20), 0, 0, 1'b0, data, err, abandoned);
        begin
          repeat (offset + 1) @(posedge pclk);
          #(real'($urandom_range(600, 50)) / 100.0);
          rst_n = 1'b0;
          core_cycles(10);
          @(posedge clk);
          rst_n <= 1'b1;
        end
      join
      check(!abandoned, "access during a core reset did not complete");

      // an access right after the core reset ends is refused while the core initializes
      @(posedge pclk);
      bus.transfer(1'b0, ID, 0, 0, 1'b1, data, err, abandoned);
      check(err && data == 0, "access right after a core reset");
      wait_ready();
      model_reset();
      expect_rd(FLOW_ETHERTYPE, 32'hAEFE, "FLOW_ETHERTYPE after a core reset");
      expect_rd(EPOCH, 0, "EPOCH after a core reset");
      expect_rd(16'(PORT_BLOCK + 16'h18), 0, "RX_BYTES after a core reset");
    end
    test_reset_values();
  endtask

  // writable registers and the word a write of ones leaves
  typedef struct {
    string name;
    bit [15:0] base;
    int count;
    bit [15:0] stride;
    bit [31:0] ones;
  } tb_fields_t;

  // alpha code 15 is stored as 9
  localparam bit [31:0] ALPHA_CAPPED = 32'h0000_0091;

  task automatic test_write_masks();
    tb_fields_t fields[$];
    int checked;
    fields = '{
        '{"IRQ_ENABLE", 16'h0024, 1, 0, 32'h0000_00FF},
        '{"FLOW_ETHERTYPE", 16'h0030, 1, 0, 32'h0000_FFFF},
        '{"LOSSLESS_CLASSES", 16'h0034, 1, 0, 32'h0000_00FF},
        '{"HIST_BIN_WIDTH", 16'h0038, 1, 0, 32'h0000_FFFF},
        '{"STAGE_KEY", 16'h0100, 1, 0, 32'h000F_FFFF},
        '{"STAGE_DEST", 16'h0104, 1, 0, 32'h80F7_7F03},
        '{"PORT_ENABLE", 16'h0120, 1, 0, 32'h0000_03FF},
        '{"QUEUE_ENABLE0", 16'h0124, 1, 0, 32'hFFFF_FFFF},
        '{"QUEUE_ENABLE1", 16'h0128, 1, 0, 32'hFFFF_FFFF},
        '{"QUEUE_ENABLE2", 16'h012C, 1, 0, 32'h0000_FFFF},
        '{"POOL_SIZE", 16'h0200, 4, 16'h4, 32'h0000_7FFF},
        '{"HEADROOM_REGION", 16'h0210, 1, 0, 32'h0000_7FFF},
        '{"RESV", 16'h0240, 16, 16'h4, 32'h0003_7FFF},
        '{"POOL_WATERMARK", 16'h02C0, 4, 16'h4, 32'h0},
        '{"MC_GROUP", 16'h0300, 64, 16'h4, 32'h0000_00FF},
        '{"COPY_RESV", 16'h0400, 8, 16'h20, 32'h0000_07FF},
        '{"COPY_HEADROOM", 16'h0404, 8, 16'h20, 32'h0000_07FF},
        '{"COPY_LOSSY", 16'h0408, 8, 16'h20, 32'h0000_07FF},
        '{"COPY_DROPS", 16'h0414, 8, 16'h20, 32'h0},
        '{"PORT_CFG", 16'h1000, 10, 16'h40, 32'h00FF_073F},
        '{"PORT_SHAPER_RATE", 16'h1004, 10, 16'h40, 32'h00FF_FFFF},
        '{"PORT_SHAPER_BURST", 16'h1008, 10, 16'h40, 32'h000F_FFFF},
        '{"PREEMPT", 16'h1800, 10, 16'h20, PREEMPT_EN ? 32'h0000_01FF : 32'h0},
        '{"QUEUE_CFG", 16'h2000, 80, 16'h40, ALPHA_CAPPED},
        '{"QUEUE_QUANTUM", 16'h2004, 80, 16'h40, 32'h0000_FFFF},
        '{"QUEUE_SHAPER_RATE", 16'h2008, 80, 16'h40, 32'h00FF_FFFF},
        '{"QUEUE_SHAPER_BURST", 16'h200C, 80, 16'h40, 32'h000F_FFFF},
        '{"QUEUE_MIN", 16'h2010, 80, 16'h40, 32'h0003_7FFF},
        '{"QUEUE_WATERMARK", 16'h201C, 80, 16'h40, 32'h0},
        '{"PP_HEADROOM", 16'h4000, 80, 16'h10, 32'h0000_7FFF},
        '{"PP_THRESH", 16'h4004, 80, 16'h10, 32'h7FFF_7FFF},
        '{"HIST_BIN", 16'h5000, 128, 16'h4, 32'h0}
    };

    // watermarks, copy drops and bins are cleared by the write, as nothing counts here
    checked = 0;
    foreach (fields[f]) begin
      for (int i = 0; i < fields[f].count; i++) begin
        bit [15:0] addr;
        string what;
        addr = 16'(fields[f].base + fields[f].stride * i);
        what = (fields[f].count > 1) ? $sformatf("%s[%0d]", fields[f].name, i) : fields[f].name;
        wr(addr, 32'hFFFF_FFFF);
        expect_rd(addr, fields[f].ones, {what, " after a write of ones"});
        wr(addr, 32'h0);
        expect_rd(addr, 32'h0, {what, " after a write of zeros"});
        checked++;
      end
    end
    $display("%0d registers written with ones and zeros", checked);
  endtask

  // reset sweeps, one core cycle a step
  localparam int unsigned SWEEP_CYCLES = 48;

  task automatic test_core_reset_sweep();
    bit [15:0] addrs[] = '{ID, STATUS};
    bit [31:0] values[] = '{32'h4C55_4254, 32'h0000_0001};
    string what;
    check(pclk_ratio == 4, "the sweep needs +PCLK_RATIO=4");
    foreach (addrs[a]) begin
      int answered;
      int refused;
      answered = 0;
      refused  = 0;
      for (int offset = 0; offset < SWEEP_CYCLES; offset++) begin
        bit [31:0] data;
        bit err;
        bit abandoned;
        @(posedge pclk);
        fork
          bus.transfer(1'b0, addrs[a], 0, 0, 1'b1, data, err, abandoned);
          begin
            repeat (offset) @(posedge clk);
            #(CLK_HALF);
            rst_n = 1'b0;
            core_cycles(4);
            @(posedge clk);
            rst_n <= 1'b1;
          end
        join
        what = $sformatf("read of 0x%04h with a core reset %0d core cycles after its setup",
                         addrs[a], offset);
        check(!abandoned && ((!err && data == values[a]) || (err && data == 0)), $sformatf(
              "%s gave 0x%08h err %0d", what, data, err));
        if (err) refused++;
        else answered++;
        wait_ready();
      end
      what = $sformatf("%0d answered and %0d refused", answered, refused);
      $display("reads of 0x%04h under a core reset: %s", addrs[a], what);
      check(answered > 0 && refused > 0, {"the sweep did not span the read, ", what});
    end
    model_reset();
    test_reset_values();
  endtask

  task automatic test_reg_reset_sweep();
    int kept;
    int taken;
    string what;
    check(pclk_ratio == 4, "the sweep needs +PCLK_RATIO=4");
    kept  = 0;
    taken = 0;
    for (int offset = 0; offset < SWEEP_CYCLES; offset++) begin
      bit [31:0] data;
      bit err;
      bit abandoned;
      bit [31:0] old_value;
      bit [31:0] new_value;
      old_value = model[int'(FLOW_ETHERTYPE)];
      new_value = {16'h0, 16'(old_value) ^ 16'($urandom_range(16'hFFFF, 1))};

      // a cleared request must not pass for the access before the write
      expect_rd(FLOW_ETHERTYPE, old_value, "FLOW_ETHERTYPE before the write");
      @(posedge pclk);
      fork
        bus.transfer(1'b1, FLOW_ETHERTYPE, new_value, 4'hF, 1'b1, data, err, abandoned);
        begin
          repeat (offset) @(posedge clk);
          #(CLK_HALF);
          apb.presetn = 1'b0;
          repeat (2) @(posedge pclk);
        end
      join
      apb.presetn <= 1'b1;
      repeat (2) @(posedge pclk);

      rd(FLOW_ETHERTYPE, data, err);
      what =
          $sformatf("write with a register-domain reset %0d core cycles after its setup", offset);
      check(!err && (data == old_value || data == new_value), $sformatf(
            "%s left 0x%08h err %0d", what, data, err));
      if (data == new_value) taken++;
      else kept++;
      model[int'(FLOW_ETHERTYPE)] = data;
    end
    what = $sformatf("%0d kept and %0d taken", kept, taken);
    $display("writes under a register-domain reset: %s", what);
    check(kept > 0 && taken > 0, {"the sweep did not span the write, ", what});
    expect_rd(ID, 32'h4C55_4254, "ID after the sweep");
  endtask

  string test_name;

  initial begin
    errors = 0;
    map = new();
    map.build(PREEMPT_EN);
    bus = new(apb);
    traffic_on = 1'b0;
    bytes_only = 1'b0;
    hist_width = 4;
    cmd_seq = 0;
    cmd_kind = CMD_NONE;
    cmd_a = 0;
    cmd_b = 0;
    cmd_c = 0;
    stage_latency = 2;
    stage_force_err = STAGE_OK;
    free_cells = 15'd16384;
    queue_cells = '0;
    pool_used = '0;
    boundary = '1;
    lossless_drop = 1'b0;

    power_up();
    if ($value$plusargs("TEST=%s", test_name)) begin
      case (test_name)
        "write_masks": test_write_masks();
        "core_reset_sweep": test_core_reset_sweep();
        "reg_reset_sweep": test_reg_reset_sweep();
        default: check(1'b0, {"unknown test ", test_name});
      endcase
    end else begin
      test_reset_values();
      test_refusals();
      test_irq();
      test_watermarks();
      test_counters();
      if ($test$plusargs("long")) test_counter_high_words();
      test_histogram(37);
      test_histogram(0);
      test_preempt();
      stage_force_err = STAGE_ERR_FULL;
      begin
        int error;
        stage(1, 20'h9_0001, 32'h0000_0500, error);
        check(error == int'(STAGE_ERR_FULL), "forced stage error not reported");
      end
      stage_force_err = STAGE_OK;
      test_commits();
      test_commit_errors();
      test_apb_reset();
      test_rw();
      test_core_reset();
    end

    $display("%0d register transfers, %0d core cycles", bus.transfers, now);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d checks failed", errors);
    end
    $finish;
  end

endmodule
