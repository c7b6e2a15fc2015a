module formal_gate
  import lub_pkg::*;
#(
    parameter int unsigned NUM_OUT = NUM_DU,
    parameter int unsigned DATA_W = DU_DATA_W,
    parameter int unsigned QUEUE_BASE = NUM_DL_QUEUES,
    parameter int unsigned FIFO_CELLS = 8,
    // ports fed by a scheduler, the others idle, and queues of each port that hold frames
    parameter int unsigned SCHED_PORTS = NUM_OUT,
    parameter int unsigned QUEUES = NUM_PRIOS,
    // cycles an overrun pulse may follow its start
    parameter int unsigned OVERRUN_LAG = 2,
    // bytes ahead counted exactly from tkeep, or as whole beats, the upper bound that the rule
    // allows, which makes the fit a stronger property
    parameter bit BYTE_AHEAD = 1'b1,
    // a second unit with every gate open, for the proof that a clear check changes nothing
    parameter bit TWIN = 1'b0,
    localparam int unsigned NQ = NUM_OUT * NUM_PRIOS,
    localparam int unsigned LQ_W = $clog2(NQ),
    localparam int unsigned KEEP_W = DATA_W / 8
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          init_done_i,
    // configuration of each port and queue
    input logic           [NUM_OUT-1:0]                  preempt_active_i,
    input logic           [NUM_OUT-1:0][  NUM_PRIOS-1:0] preempt_mask_i,
    input logic           [     NQ-1:0]                  strict_i,
    input logic           [     NQ-1:0][  QUANTUM_W-1:0] quantum_i,
    input logic           [     NQ-1:0]                  queue_enable_i,
    input logic           [NUM_OUT-1:0]                  port_enable_i,
    input logic           [NUM_OUT-1:0][  NUM_PRIOS-1:0] pause_i,
    input logic           [NUM_OUT-1:0][            7:0] wire_overhead_i,
    // next gate view of each port, registered here as the gate unit registers it
    input lub_gate_view_t [NUM_OUT-1:0]                  view_i,
    // queue manager
    input logic           [     NQ-1:0]                  head_valid_i,
    input logic           [     NQ-1:0]                  more_frames_i,
    input logic           [     NQ-1:0][FRAME_LEN_W-1:0] head_len_i,
    input logic           [     NQ-1:0]                  head_lossless_i,
    input lub_chain_t                                    chain_rd_data_i,
    input logic                                          flush_valid_i,
    input logic           [   LQ_W-1:0]                  flush_queue_i,
    // buffer
    input logic                                          rd_ready_i,
    input logic                                          rdata_valid_i,
    // MAC merge sublayer
    input logic           [NUM_OUT-1:0]                  m_tready_i,
    input logic           [NUM_OUT-1:0]                  pm_tready_i
);

  localparam int unsigned PORT_BASE = QUEUE_BASE / NUM_PRIOS;
  localparam int unsigned MAX_IN_FLIGHT = 3;
  localparam int unsigned OUT_W = (NUM_OUT > 1) ? $clog2(NUM_OUT) : 1;
  localparam int unsigned EXPRESS = int'(STREAM_EXPRESS);
  localparam int unsigned PREEMPT = int'(STREAM_PREEMPT);
  localparam int unsigned BYTES_W = 20;
  localparam int unsigned TALLY_W = 16;

  typedef logic [BYTES_W-1:0] bytes_t;
  typedef logic [TALLY_W-1:0] tally_t;

  // gate views as the gate unit drives them, open until its first update; the gates of idle
  // ports and unused queues stay open
  lub_gate_view_t [NUM_OUT-1:0] view_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < int'(NUM_OUT); p++) begin
        view_q[p] <= gate_view_open();
      end
    end else begin
      for (int p = 0; p < int'(NUM_OUT); p++) begin
        view_q[p] <= gate_view_open();
        if (p < int'(SCHED_PORTS)) begin
          view_q[p].check <= view_i[p].check;
          view_q[p].active <= view_i[p].active;
          view_q[p].hold_bytes <= view_i[p].hold_bytes;
          for (int q = 0; q < int'(QUEUES); q++) begin
            view_q[p].open[q] <= view_i[p].open[q];
            view_q[p].room[q] <= view_i[p].room[q];
            view_q[p].relief[q] <= view_i[p].relief[q];
            view_q[p].relief_room[q] <= view_i[p].relief_room[q];
            view_q[p].until_open[q] <= view_i[p].until_open[q];
            view_q[p].longest[q] <= view_i[p].longest[q];
          end
        end
      end
    end
  end

  // the view and overhead of the cycle before, from which the check of a start is formed
  lub_gate_view_t [NUM_OUT-1:0]      view_prev_q;
  logic           [NUM_OUT-1:0][7:0] overhead_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < int'(NUM_OUT); p++) begin
        view_prev_q[p] <= gate_view_open();
      end
      overhead_prev_q <= '0;
    end else begin
      view_prev_q     <= view_q;
      overhead_prev_q <= wire_overhead_i;
    end
  end

  // queue heads
  lub_frame_t [NQ-1:0] head;
  logic [NQ-1:0] head_valid;
  logic [NQ-1:0][15:0] queue_frames;

  always_comb begin
    for (int q = 0; q < int'(NQ); q++) begin
      head_valid[q] = head_valid_i[q] && (q / NUM_PRIOS < SCHED_PORTS) && (q % NUM_PRIOS < QUEUES);
      head[q] = '0;
      head[q].desc.len = head_len_i[q];
      head[q].desc.cells =
          FRAME_CELLS_W'((head_len_i[q] + FRAME_LEN_W'(CELL_BYTES - 1)) >> $clog2(CELL_BYTES));
      head[q].desc.acct.queue = lub_queue_t'(QUEUE_BASE + q);
      head[q].desc.acct.lossless = head_lossless_i[q];
      queue_frames[q] = 16'(more_frames_i[q] && head_valid[q]);
    end
  end

  // schedulers and egress
  logic        [NUM_OUT-1:0]                  sel_valid;
  logic        [NUM_OUT-1:0][     PRIO_W-1:0] sel_prio;
  logic        [NUM_OUT-1:0]                  sel_strict;
  lub_stream_e [NUM_OUT-1:0]                  sel_stream;
  logic        [NUM_OUT-1:0]                  sel_ready;
  logic        [NUM_OUT-1:0][NUM_STREAMS-1:0] lookahead_ok;
  logic        [     NQ-1:0]                  room;
  logic        [     NQ-1:0][NUM_STREAMS-1:0] queue_busy;
  logic        [NUM_OUT-1:0]                  m_tlast;
  logic        [NUM_OUT-1:0]                  m_tvalid;
  logic        [NUM_OUT-1:0][     KEEP_W-1:0] m_tkeep;
  logic        [NUM_OUT-1:0]                  pm_tlast;
  logic        [NUM_OUT-1:0]                  pm_tvalid;
  logic        [NUM_OUT-1:0][     KEEP_W-1:0] pm_tkeep;
  logic        [NUM_OUT-1:0]                  overrun;
  logic                                       ret_valid;
  lub_frame_t                                 ret_frame;
  logic                                       rd_valid;
  lub_port_t                                  rd_tag;
  lub_port_t                                  rdata_tag;

  // pause states registered on entry for the scheduler, as the top registers them; the transmit
  // unit takes them as they come and registers them itself
  logic [NUM_OUT-1:0][NUM_PRIOS-1:0] pause_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pause_q <= '0;
    end else begin
      pause_q <= pause_i;
    end
  end

  // the scheduler sees pause alone, so that it also selects queues whose gate is closed
  for (genvar p = 0; p < SCHED_PORTS; p++) begin : g_sched
    lub_queue_cfg_t [NUM_PRIOS-1:0] queue_cfg;
    lub_port_cfg_t                  port_cfg;

    always_comb begin
      port_cfg = '0;
      port_cfg.wire_overhead = wire_overhead_i[p];
      port_cfg.preempt_active = preempt_active_i[p];
      port_cfg.preempt_mask = preempt_mask_i[p];
      for (int q = 0; q < NUM_PRIOS; q++) begin
        queue_cfg[q] = '0;
        queue_cfg[q].strict = strict_i[p*NUM_PRIOS+q];
        queue_cfg[q].quantum = quantum_i[p*NUM_PRIOS+q];
      end
    end

    lub_sched #(
        .SHAPER_EN (1'b0),
        .PREEMPT_EN(1'b1)
    ) u_sched (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .head_valid_i  (head_valid[p*NUM_PRIOS+:NUM_PRIOS] & room[p*NUM_PRIOS+:NUM_PRIOS]),
        .head_len_i    (head_len_i[p*NUM_PRIOS+:NUM_PRIOS]),
        .queue_frames_i(queue_frames[p*NUM_PRIOS+:NUM_PRIOS]),
        .pause_i       (pause_q[p]),
        .queue_enable_i(queue_enable_i[p*NUM_PRIOS+:NUM_PRIOS]),
        .port_enable_i (port_enable_i[p]),
        .queue_cfg_i   (queue_cfg),
        .port_cfg_i    (port_cfg),
        .queue_busy_i  (queue_busy[p*NUM_PRIOS+:NUM_PRIOS]),
        .lookahead_ok_i(lookahead_ok[p]),
        .sel_valid_o   (sel_valid[p]),
        .sel_prio_o    (sel_prio[p]),
        .sel_strict_o  (sel_strict[p]),
        .sel_stream_o  (sel_stream[p]),
        .sel_ready_i   (sel_ready[p])
    );
  end

  for (genvar p = SCHED_PORTS; p < NUM_OUT; p++) begin : g_idle
    assign sel_valid[p]  = 1'b0;
    assign sel_prio[p]   = '0;
    assign sel_strict[p] = 1'b0;
    assign sel_stream[p] = STREAM_EXPRESS;
  end

  // outputs of the unit that only the twin compares
  logic a_pop_valid;
  logic [LQ_W-1:0] a_pop_queue;
  logic a_chain_rd_valid;
  lub_ptr_t a_chain_rd_ptr;
  logic a_rel_valid;
  lub_release_t a_rel;
  logic [NUM_RU-1:0] a_rel_members;
  logic [NQ-1:0][1:0] a_out_frames;
  lub_ptr_t a_rd_ptr;
  logic a_rd_lossless;
  logic [NUM_OUT-1:0][DATA_W-1:0] a_m_tdata;
  logic [NUM_OUT-1:0][RES_TIME_W-1:0] a_m_tuser;
  logic [NUM_OUT-1:0][DATA_W-1:0] a_pm_tdata;
  logic [NUM_OUT-1:0][RES_TIME_W-1:0] a_pm_tuser;
  logic [NUM_OUT-1:0] a_boundary;
  logic [NUM_OUT-1:0] a_open;
  logic [NUM_OUT-1:0][NUM_STREAMS-1:0] a_txf_valid;
  logic [NUM_OUT-1:0][NUM_STREAMS-1:0][FRAME_LEN_W-1:0] a_txf_len;
  logic [NUM_OUT-1:0][NUM_STREAMS-1:0][PRIO_W-1:0] a_txf_prio;
  logic [NUM_OUT-1:0][NUM_STREAMS-1:0][PRIO_W-1:0] a_txf_cls;
  logic [NUM_OUT-1:0][NUM_STREAMS-1:0][RES_TIME_W-1:0] a_txf_res_time;

  lub_tx #(
      .NUM_OUT   (NUM_OUT),
      .DATA_W    (DATA_W),
      .QUEUE_BASE(QUEUE_BASE),
      .FIFO_CELLS(FIFO_CELLS),
      .PREEMPT_EN(1'b1)
  ) u_tx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_i),
      .now_i           ('0),
      .sel_valid_i     (sel_valid),
      .sel_prio_i      (sel_prio),
      .sel_strict_i    (sel_strict),
      .sel_stream_i    (sel_stream),
      .sel_ready_o     (sel_ready),
      .lookahead_ok_o  (lookahead_ok),
      .room_o          (room),
      .queue_busy_o    (queue_busy),
      .head_i          (head),
      .pop_valid_o     (a_pop_valid),
      .pop_queue_o     (a_pop_queue),
      .chain_rd_valid_o(a_chain_rd_valid),
      .chain_rd_ptr_o  (a_chain_rd_ptr),
      .chain_rd_data_i (chain_rd_data_i),
      .rel_valid_o     (a_rel_valid),
      .rel_o           (a_rel),
      .rel_members_o   (a_rel_members),
      .ret_valid_o     (ret_valid),
      .ret_frame_o     (ret_frame),
      .out_frames_o    (a_out_frames),
      .rd_valid_o      (rd_valid),
      .rd_ptr_o        (a_rd_ptr),
      .rd_lossless_o   (a_rd_lossless),
      .rd_tag_o        (rd_tag),
      .rd_ready_i      (rd_ready_i),
      .rdata_valid_i   (rdata_valid_i),
      .rdata_tag_i     (rdata_tag),
      .rdata_i         ('0),
      .pause_i         (pause_i),
      .port_enable_i   (port_enable_i),
      .flush_valid_i   (flush_valid_i),
      .flush_queue_i   (flush_queue_i),
      .gate_i          (view_q),
      .wire_overhead_i (wire_overhead_i),
      .gate_overrun_o  (overrun),
      .m_tdata_o       (a_m_tdata),
      .m_tkeep_o       (m_tkeep),
      .m_tlast_o       (m_tlast),
      .m_tuser_o       (a_m_tuser),
      .m_tvalid_o      (m_tvalid),
      .m_tready_i      (m_tready_i),
      .pm_tdata_o      (a_pm_tdata),
      .pm_tkeep_o      (pm_tkeep),
      .pm_tlast_o      (pm_tlast),
      .pm_tuser_o      (a_pm_tuser),
      .pm_tvalid_o     (pm_tvalid),
      .pm_tready_i     (pm_tready_i),
      .boundary_o      (a_boundary),
      .open_o          (a_open),
      .txf_valid_o     (a_txf_valid),
      .txf_len_o       (a_txf_len),
      .txf_prio_o      (a_txf_prio),
      .txf_cls_o       (a_txf_cls),
      .txf_res_time_o  (a_txf_res_time)
  );

  // With TWIN, a second unit sees every gate open with the check clear, the first unit a view
  // with the check clear and free other fields, and both must drive the same outputs.
  logic prop_twin;
  logic env_twin;

  always_comb begin
    env_twin = 1'b1;
    for (int p = 0; p < int'(NUM_OUT); p++) begin
      env_twin &= !TWIN || !view_i[p].check;
    end
  end

  if (TWIN) begin : g_twin
    lub_gate_view_t [NUM_OUT-1:0] twin_view;
    logic [NUM_OUT-1:0] b_sel_ready;
    logic [NUM_OUT-1:0][NUM_STREAMS-1:0] b_lookahead_ok;
    logic [NQ-1:0] b_room;
    logic [NQ-1:0][NUM_STREAMS-1:0] b_queue_busy;
    logic b_pop_valid;
    logic [LQ_W-1:0] b_pop_queue;
    logic b_chain_rd_valid;
    lub_ptr_t b_chain_rd_ptr;
    logic b_rel_valid;
    lub_release_t b_rel;
    logic [NUM_RU-1:0] b_rel_members;
    logic b_ret_valid;
    lub_frame_t b_ret_frame;
    logic [NQ-1:0][1:0] b_out_frames;
    logic b_rd_valid;
    lub_ptr_t b_rd_ptr;
    logic b_rd_lossless;
    lub_port_t b_rd_tag;
    logic [NUM_OUT-1:0] b_gate_overrun;
    logic [NUM_OUT-1:0][DATA_W-1:0] b_m_tdata;
    logic [NUM_OUT-1:0][KEEP_W-1:0] b_m_tkeep;
    logic [NUM_OUT-1:0] b_m_tlast;
    logic [NUM_OUT-1:0][RES_TIME_W-1:0] b_m_tuser;
    logic [NUM_OUT-1:0] b_m_tvalid;
    logic [NUM_OUT-1:0][DATA_W-1:0] b_pm_tdata;
    logic [NUM_OUT-1:0][KEEP_W-1:0] b_pm_tkeep;
    logic [NUM_OUT-1:0] b_pm_tlast;
    logic [NUM_OUT-1:0][RES_TIME_W-1:0] b_pm_tuser;
    logic [NUM_OUT-1:0] b_pm_tvalid;
    logic [NUM_OUT-1:0] b_boundary;
    logic [NUM_OUT-1:0] b_open;
    logic [NUM_OUT-1:0][NUM_STREAMS-1:0] b_txf_valid;
    logic [NUM_OUT-1:0][NUM_STREAMS-1:0][FRAME_LEN_W-1:0] b_txf_len;
    logic [NUM_OUT-1:0][NUM_STREAMS-1:0][PRIO_W-1:0] b_txf_prio;
    logic [NUM_OUT-1:0][NUM_STREAMS-1:0][PRIO_W-1:0] b_txf_cls;
    logic [NUM_OUT-1:0][NUM_STREAMS-1:0][RES_TIME_W-1:0] b_txf_res_time;

    always_comb begin
      for (int p = 0; p < int'(NUM_OUT); p++) begin
        twin_view[p] = gate_view_open();
      end
    end

    lub_tx #(
        .NUM_OUT   (NUM_OUT),
        .DATA_W    (DATA_W),
        .QUEUE_BASE(QUEUE_BASE),
        .FIFO_CELLS(FIFO_CELLS),
        .PREEMPT_EN(1'b1)
    ) u_twin (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .init_done_i     (init_done_i),
        .now_i           ('0),
        .sel_valid_i     (sel_valid),
        .sel_prio_i      (sel_prio),
        .sel_strict_i    (sel_strict),
        .sel_stream_i    (sel_stream),
        .sel_ready_o     (b_sel_ready),
        .lookahead_ok_o  (b_lookahead_ok),
        .room_o          (b_room),
        .queue_busy_o    (b_queue_busy),
        .head_i          (head),
        .pop_valid_o     (b_pop_valid),
        .pop_queue_o     (b_pop_queue),
        .chain_rd_valid_o(b_chain_rd_valid),
        .chain_rd_ptr_o  (b_chain_rd_ptr),
        .chain_rd_data_i (chain_rd_data_i),
        .rel_valid_o     (b_rel_valid),
        .rel_o           (b_rel),
        .rel_members_o   (b_rel_members),
        .ret_valid_o     (b_ret_valid),
        .ret_frame_o     (b_ret_frame),
        .out_frames_o    (b_out_frames),
        .rd_valid_o      (b_rd_valid),
        .rd_ptr_o        (b_rd_ptr),
        .rd_lossless_o   (b_rd_lossless),
        .rd_tag_o        (b_rd_tag),
        .rd_ready_i      (rd_ready_i),
        .rdata_valid_i   (rdata_valid_i),
        .rdata_tag_i     (rdata_tag),
        .rdata_i         ('0),
        .pause_i         (pause_i),
        .port_enable_i   (port_enable_i),
        .flush_valid_i   (flush_valid_i),
        .flush_queue_i   (flush_queue_i),
        .gate_i          (twin_view),
        .wire_overhead_i (wire_overhead_i),
        .gate_overrun_o  (b_gate_overrun),
        .m_tdata_o       (b_m_tdata),
        .m_tkeep_o       (b_m_tkeep),
        .m_tlast_o       (b_m_tlast),
        .m_tuser_o       (b_m_tuser),
        .m_tvalid_o      (b_m_tvalid),
        .m_tready_i      (m_tready_i),
        .pm_tdata_o      (b_pm_tdata),
        .pm_tkeep_o      (b_pm_tkeep),
        .pm_tlast_o      (b_pm_tlast),
        .pm_tuser_o      (b_pm_tuser),
        .pm_tvalid_o     (b_pm_tvalid),
        .pm_tready_i     (pm_tready_i),
        .boundary_o      (b_boundary),
        .open_o          (b_open),
        .txf_valid_o     (b_txf_valid),
        .txf_len_o       (b_txf_len),
        .txf_prio_o      (b_txf_prio),
        .txf_cls_o       (b_txf_cls),
        .txf_res_time_o  (b_txf_res_time)
    );

    // data is compared only where its valid is set, since registers without reset may differ
    always_comb begin
      prop_twin = (sel_ready == b_sel_ready) && (lookahead_ok == b_lookahead_ok)
          && (room == b_room) && (queue_busy == b_queue_busy) && (a_pop_valid == b_pop_valid)
          && (!a_pop_valid || (a_pop_queue == b_pop_queue))
          && (a_chain_rd_valid == b_chain_rd_valid)
          && (!a_chain_rd_valid || (a_chain_rd_ptr == b_chain_rd_ptr))
          && (a_rel_valid == b_rel_valid)
          && (!a_rel_valid || ((a_rel == b_rel) && (a_rel_members == b_rel_members)))
          && (ret_valid == b_ret_valid) && (!ret_valid || (ret_frame == b_ret_frame))
          && (a_out_frames == b_out_frames) && (rd_valid == b_rd_valid)
          && (!rd_valid || ((a_rd_ptr == b_rd_ptr) && (a_rd_lossless == b_rd_lossless)
          && (rd_tag == b_rd_tag))) && (overrun == b_gate_overrun)
          && (m_tvalid == b_m_tvalid) && (pm_tvalid == b_pm_tvalid)
          && (a_boundary == b_boundary) && (a_open == b_open)
          && (a_txf_valid == b_txf_valid);
      for (int p = 0; p < int'(NUM_OUT); p++) begin
        if (m_tvalid[p]) begin
          prop_twin &= (a_m_tdata[p] == b_m_tdata[p]) && (m_tkeep[p] == b_m_tkeep[p])
              && (m_tlast[p] == b_m_tlast[p]) && (a_m_tuser[p] == b_m_tuser[p]);
        end
        if (pm_tvalid[p]) begin
          prop_twin &= (a_pm_tdata[p] == b_pm_tdata[p]) && (pm_tkeep[p] == b_pm_tkeep[p])
              && (pm_tlast[p] == b_pm_tlast[p]) && (a_pm_tuser[p] == b_pm_tuser[p]);
        end
        for (int s = 0; s < int'(NUM_STREAMS); s++) begin
          if (a_txf_valid[p][s]) begin
            prop_twin &= (a_txf_len[p][s] == b_txf_len[p][s])
                && (a_txf_prio[p][s] == b_txf_prio[p][s]) && (a_txf_cls[p][s] == b_txf_cls[p][s])
                && (a_txf_res_time[p][s] == b_txf_res_time[p][s]);
          end
        end
      end
    end
  end else begin : g_no_twin
    assign prop_twin = 1'b1;
  end

  // buffer reads in flight, returned in order with the port of the oldest
  logic                                rd_accept;
  logic [              2:0]            in_flight_q;
  logic [              2:0]            in_flight_d;
  logic [MAX_IN_FLIGHT-1:0][OUT_W-1:0] flight_port_q;

  assign rd_accept   = rd_valid && rd_ready_i;
  assign in_flight_d = in_flight_q + 3'(rd_accept) - 3'(rdata_valid_i);
  assign rdata_tag   = lub_port_t'(PORT_BASE + 32'(flight_port_q[0]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q   <= '0;
      flight_port_q <= '0;
    end else begin
      in_flight_q <= in_flight_d;
      if (rdata_valid_i) begin
        flight_port_q <= flight_port_q >> OUT_W;
      end
      for (int i = 0; i < int'(MAX_IN_FLIGHT); i++) begin
        if (rd_accept && (32'(in_flight_q) - 32'(rdata_valid_i) == i)) begin
          flight_port_q[i] <= OUT_W'(rd_tag - lub_port_t'(PORT_BASE));
        end
      end
    end
  end

  // init done stays set
  logic init_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_seen_q <= 1'b0;
    end else if (init_done_i) begin
      init_seen_q <= 1'b1;
    end
  end

  // environment
  logic env_init;
  logic env_heads;
  logic env_reads;

  always_comb begin
    env_init  = !init_seen_q || init_done_i;
    env_heads = 1'b1;
    for (int q = 0; q < int'(NQ); q++) begin
      env_heads &= (32'(head_len_i[q]) >= MIN_FRAME_BYTES)
          && (32'(head_len_i[q]) <= MAX_FRAME_BYTES);
    end
    env_reads = (!rdata_valid_i || (in_flight_q != '0)) && (32'(in_flight_d) <= MAX_IN_FLIGHT);
  end

  function automatic bytes_t keep_bytes(logic [KEEP_W-1:0] keep);
    logic [$clog2(KEEP_W+1)-1:0] count;
    count = '0;
    for (int i = 0; i < int'(KEEP_W); i++) begin
      count = count + keep[i];
    end
    return bytes_t'(count);
  endfunction

  function automatic bytes_t whole_beats(bytes_t bytes);
    return ((bytes + bytes_t'(KEEP_W - 1)) >> $clog2(KEEP_W)) << $clog2(KEEP_W);
  endfunction

  // gate rules of each start: the gate open in the start cycle, and the frame fitting the view of
  // the cycle before with the bytes ahead at the start
  logic [NUM_OUT-1:0][NUM_STREAMS-1:0]                prop_closed;
  logic [NUM_OUT-1:0][NUM_STREAMS-1:0]                prop_fits;
  logic [NUM_OUT-1:0][NUM_STREAMS-1:0]                picks_one;
  logic [NUM_OUT-1:0]                                 prop_wait;
  logic [NUM_OUT-1:0]                                 prop_no_stray;
  logic [NUM_OUT-1:0]                                 prop_pulsed;
  logic [NUM_OUT-1:0][  NUM_PRIOS-1:0]                shadow_ok;
  logic [NUM_OUT-1:0][NUM_STREAMS-1:0]                bytes_ok;
  // cases for the cover run and the simulation test
  logic [NUM_OUT-1:0]                                 seen_start;
  logic [NUM_OUT-1:0]                                 seen_gated;
  logic [NUM_OUT-1:0]                                 seen_overrun;
  logic [NUM_OUT-1:0]                                 seen_relief;
  logic [NUM_OUT-1:0]                                 seen_fit_behind;
  logic [NUM_OUT-1:0]                                 seen_closed_wait;
  logic [NUM_OUT-1:0]                                 seen_below_strict;

  for (genvar p = 0; p < NUM_OUT; p++) begin : g_shadow
    logic           [NUM_STREAMS-1:0]                start;
    logic           [NUM_STREAMS-1:0][NUM_PRIOS-1:0] start_pick;
    logic           [NUM_STREAMS-1:0]                beat;
    logic           [NUM_STREAMS-1:0][ KEEP_W-1:0]   keep;
    logic                                            take;
    lub_gate_view_t                                  view;
    lub_gate_view_t                                  prior;
    bytes_t                                          overhead;
    logic           [NUM_STREAMS-1:0]                must;
    logic           [NUM_STREAMS-1:0]                relieved;
    logic           [NUM_STREAMS-1:0]                behind;
    logic           [  NUM_PRIOS-1:0]                waiting;
    bytes_t         [NUM_STREAMS-1:0]                ahead;
    bytes_t         [  NUM_PRIOS-1:0]                front_len;
    logic           [  NUM_PRIOS-1:0]                front_strict;
    logic           [  NUM_PRIOS-1:0]                held_back;
    tally_t                                          must_now;
    tally_t                                          must_q;
    tally_t                                          pulses_q;
    tally_t                                          must_total;
    tally_t                                          pulses_total;
    tally_t         [ OVERRUN_LAG:0]                 must_hist_q;

    assign start = u_tx.g_port[p].u_port.start;
    assign start_pick = u_tx.g_port[p].u_port.start_pick;
    assign beat[EXPRESS] = m_tvalid[p] && m_tready_i[p];
    assign beat[PREEMPT] = pm_tvalid[p] && pm_tready_i[p];
    assign keep[EXPRESS] = m_tkeep[p];
    assign keep[PREEMPT] = pm_tkeep[p];
    assign take = sel_valid[p] && sel_ready[p];
    assign view = view_q[p];
    assign prior = view_prev_q[p];
    assign overhead = bytes_t'(overhead_prev_q[p]);

    // bytes of the frames started on each stream and not yet taken by the MAC; a beat taken in
    // the start cycle counts as sent
    for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
      bytes_t pend_q;
      bytes_t started;
      bytes_t sent;

      always_comb begin
        started = '0;
        for (int q = 0; q < NUM_PRIOS; q++) begin
          if (start[s] && start_pick[s][q]) begin
            started = started | front_len[q];
          end
        end
        sent = '0;
        if (BYTE_AHEAD) begin
          if (beat[s]) begin
            sent = keep_bytes(keep[s]);
          end
        end else begin
          started = whole_beats(started);
          if (beat[s]) begin
            sent = bytes_t'(KEEP_W);
          end
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          pend_q <= '0;
        end else begin
          pend_q <= pend_q + started - sent;
        end
      end

      assign ahead[s] = pend_q - sent;
      assign bytes_ok[p][s] = (sent <= pend_q);
    end

    for (genvar q = 0; q < NUM_PRIOS; q++) begin : g_queue
      // selected frames in queue order, two at most, with the length and strictness of each
      logic   [            1:0]                  count_q;
      logic   [            1:0]                  count_kept;
      logic   [            1:0]                  count_popped;
      logic   [            1:0]                  count_d;
      logic   [            1:0][FRAME_LEN_W-1:0] len_q;
      logic   [            1:0][FRAME_LEN_W-1:0] len_kept;
      logic   [            1:0][FRAME_LEN_W-1:0] len_d;
      logic   [            1:0]                  strict_q;
      logic   [            1:0]                  strict_kept;
      logic   [            1:0]                  strict_d;
      logic                                      returned;
      logic                                      pushed;
      logic   [NUM_STREAMS-1:0]                  picked;

      assign returned = ret_valid
          && (32'(ret_frame.desc.acct.queue) == QUEUE_BASE + p * NUM_PRIOS + q);
      assign pushed = take && (sel_prio[p] == PRIO_W'(q));

      always_comb begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          picked[s] = start[s] && start_pick[s][q];
        end
      end

      // a return reports a pop of the cycle before, so it goes first
      always_comb begin
        count_kept = count_q;
        len_kept   = len_q;
        strict_kept = strict_q;
        if (returned && (count_q != '0)) begin
          count_kept  = count_q - 1'b1;
          len_kept[0] = len_q[1];
          strict_kept[0] = strict_q[1];
        end
        count_popped = count_kept;
        len_d = len_kept;
        strict_d = strict_kept;
        if ((picked != '0) && (count_kept != '0)) begin
          count_popped = count_kept - 1'b1;
          len_d[0] = len_kept[1];
          strict_d[0] = strict_kept[1];
        end
        count_d = count_popped;
        if (pushed && (count_popped != 2'd2)) begin
          len_d[count_popped[0]] = head_len_i[p*NUM_PRIOS+q];
          strict_d[count_popped[0]] = sel_strict[p];
          count_d = count_popped + 1'b1;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          count_q  <= '0;
          len_q    <= '0;
          strict_q <= '0;
        end else begin
          count_q  <= count_d;
          len_q    <= len_d;
          strict_q <= strict_d;
        end
      end

      assign front_len[q] = bytes_t'(len_kept[0]);
      assign front_strict[q] = (count_kept != '0) && strict_kept[0];

      assign shadow_ok[p][q] = (!returned || (count_q != '0))
          && ((picked == '0) || (count_kept != '0)) && (picked != '1)
          && (!pushed || (count_popped != 2'd2));

      assign waiting[q] = view.check && !view.open[q] && (count_q != '0);
    end

    // the rules of the gate check for the frame that starts on each stream
    for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_rule
      logic [PRIO_W-1:0] idx;
      bytes_t            need;
      logic              plain;
      logic              fits;
      logic              too_long;
      logic              idle;
      logic              allowed;

      always_comb begin
        idx = '0;
        for (int q = 0; q < NUM_PRIOS; q++) begin
          if (start_pick[s][q]) begin
            idx = PRIO_W'(q);
          end
        end
        need = front_len[idx] + overhead;
        plain = prior.open[idx] && (need + ahead[s] <= bytes_t'(prior.room[idx]));
        fits = plain;
        if ((s == PREEMPT) && prior.active && prior.open[idx] && prior.relief[idx]
            && (ahead[s] + bytes_t'(prior.hold_bytes) <= bytes_t'(prior.room[idx]))
            && (need <= bytes_t'(prior.relief_room[idx]) + bytes_t'(prior.hold_bytes))) begin
          fits = 1'b1;
        end
        too_long = need > bytes_t'(prior.longest[idx]);
        idle = (ahead[s] == '0);
        allowed = fits || (too_long && view.open[idx] && idle);
      end

      assign picks_one[p][s] = !start[s]
          || ((start_pick[s] != '0) && ((start_pick[s] & (start_pick[s] - 1'b1)) == '0));
      assign prop_closed[p][s] = !start[s] || !view.check || view.open[idx];
      assign prop_fits[p][s] = !start[s] || !view.check || allowed;
      assign must[s] = start[s] && view.check && !fits;
      assign relieved[s] = start[s] && view.check && fits && !plain;
      assign behind[s] = start[s] && view.check && fits && !idle;
    end

    // strict heads that are not paused and that their gate keeps from starting on the express
    // stream
    always_comb begin
      for (int w = 0; w < NUM_PRIOS; w++) begin
        bytes_t need;
        logic   fits;
        logic   too_long;
        need = front_len[w] + overhead;
        fits = prior.open[w] && (need + ahead[EXPRESS] <= bytes_t'(prior.room[w]));
        too_long = need > bytes_t'(prior.longest[w]);
        held_back[w] = view.check && front_strict[w] && !pause_q[p][w]
            && (!view.open[w] || !(fits || (too_long && prior.open[w] && (ahead[EXPRESS] == '0))));
      end
    end

    // a frame that starts on the express stream below a held-back strict head ends before that
    // head's gate opens
    always_comb begin
      logic [PRIO_W-1:0] idx;
      bytes_t need;
      idx = g_rule[EXPRESS].idx;
      need = g_rule[EXPRESS].need;
      prop_wait[p] = 1'b1;
      seen_below_strict[p] = 1'b0;
      for (int w = 0; w < NUM_PRIOS; w++) begin
        if (start[EXPRESS] && view.check && held_back[w] && (PRIO_W'(w) != idx)
            && (!front_strict[idx] || (PRIO_W'(w) > idx))) begin
          seen_below_strict[p] = 1'b1;
          if (need + ahead[EXPRESS] > bytes_t'(prior.until_open[w])) begin
            prop_wait[p] = 1'b0;
          end
        end
      end
    end

    // one overrun pulse for each start that did not fit, within OVERRUN_LAG cycles
    always_comb begin
      must_now = '0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        must_now = must_now + tally_t'(must[s]);
      end
      must_total   = must_q + must_now;
      pulses_total = pulses_q + tally_t'(overrun[p]);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        must_q      <= '0;
        pulses_q    <= '0;
        must_hist_q <= '0;
      end else begin
        must_q   <= must_total;
        pulses_q <= pulses_total;
        must_hist_q <= {must_hist_q[OVERRUN_LAG-1:0], must_total};
      end
    end

    assign prop_no_stray[p] = (pulses_total <= must_total);
    assign prop_pulsed[p] = (pulses_total >= must_hist_q[OVERRUN_LAG-1]);

    assign seen_start[p] = (start != '0);
    assign seen_gated[p] = view.check && (start != '0);
    assign seen_overrun[p] = (must != '0);
    assign seen_relief[p] = (relieved != '0);
    assign seen_fit_behind[p] = (behind != '0);
    assign seen_closed_wait[p] = (waiting != '0) && (start != '0);
  end

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started);
    if (rst_ni) begin
      assume (env_init);
      assume (env_heads);
      assume (env_reads);
      assume (env_twin);
`ifdef CHECK_CLOSED
      assert (&prop_closed);
      assert (&shadow_ok);
      assert (&picks_one);
`endif
`ifdef CHECK_FITS
      assert (&prop_fits);
      assert (&bytes_ok);
`endif
`ifdef CHECK_WAIT
      assert (&prop_wait);
`endif
`ifdef CHECK_TWIN
      assert (prop_twin);
`endif
`ifdef CHECK_OVERRUN
      assert (&prop_no_stray);
      assert (&prop_pulsed);
`endif
`ifdef CHECK_COVER
      cover (seen_overrun[0]);
      cover (seen_relief[0]);
      cover (seen_fit_behind[0]);
      cover (seen_closed_wait[0]);
      cover (overrun[0]);
      cover (seen_below_strict[0]);
`endif
    end
  end
`else
  // the same properties, as concurrent assertions for simulation
  EnvInitHeld :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_init);
  EnvHeadsInRange :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_heads);
  EnvReadsInFlight :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_reads);
  EnvTwinClear :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_twin);
  ClearCheckChangesNothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prop_twin);

  for (genvar p = 0; p < NUM_OUT; p++) begin : g_check
    StrictWaitRule :
    assert property (@(posedge clk_i) disable iff (!rst_ni) prop_wait[p]);
    NoOverrunPulseUnowed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) prop_no_stray[p]);
    OverrunPulsed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) prop_pulsed[p]);
    for (genvar q = 0; q < NUM_PRIOS; q++) begin : g_queue
      ShadowConsistent :
      assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_ok[p][q]);
    end
    for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
      StartPicksOne :
      assert property (@(posedge clk_i) disable iff (!rst_ni) picks_one[p][s]);
      NoStartOnClosedGate :
      assert property (@(posedge clk_i) disable iff (!rst_ni) prop_closed[p][s]);
      StartFitsOrOverruns :
      assert property (@(posedge clk_i) disable iff (!rst_ni) prop_fits[p][s]);
      BytesConsistent :
      assert property (@(posedge clk_i) disable iff (!rst_ni) bytes_ok[p][s]);
    end
  end
`endif

endmodule
