module formal_preempt
  import lub_pkg::*;
#(
    parameter int unsigned NUM_OUT = NUM_DU,
    parameter int unsigned DATA_W = DU_DATA_W,
    parameter int unsigned QUEUE_BASE = NUM_DL_QUEUES,
    parameter int unsigned FIFO_CELLS = 8,
    // ports fed by a scheduler, the others idle, and queues of each port that hold frames
    parameter int unsigned SCHED_PORTS = NUM_OUT,
    parameter int unsigned QUEUES = NUM_PRIOS,
    // frames started and not ended that the shadow of a stream can hold
    parameter int unsigned OPEN_SLOTS = 16,
    localparam int unsigned NQ = NUM_OUT * NUM_PRIOS,
    localparam int unsigned LQ_W = $clog2(NQ)
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      init_done_i,
    // configuration of each port and queue
    input logic       [NUM_OUT-1:0]                  preempt_active_i,
    input logic       [NUM_OUT-1:0][  NUM_PRIOS-1:0] preempt_mask_i,
    input logic       [     NQ-1:0]                  strict_i,
    input logic       [     NQ-1:0][  QUANTUM_W-1:0] quantum_i,
    input logic       [     NQ-1:0]                  queue_enable_i,
    input logic       [NUM_OUT-1:0]                  port_enable_i,
    input logic       [NUM_OUT-1:0][  NUM_PRIOS-1:0] pause_i,
    // queue manager
    input logic       [     NQ-1:0]                  head_valid_i,
    input logic       [     NQ-1:0]                  more_frames_i,
    input logic       [     NQ-1:0][FRAME_LEN_W-1:0] head_len_i,
    input logic       [     NQ-1:0]                  head_lossless_i,
    input lub_chain_t                                chain_rd_data_i,
    input logic                                      flush_valid_i,
    input logic       [   LQ_W-1:0]                  flush_queue_i,
    // buffer
    input logic                                      rd_ready_i,
    input logic                                      rdata_valid_i,
    // MAC merge sublayer
    input logic       [NUM_OUT-1:0]                  m_tready_i,
    input logic       [NUM_OUT-1:0]                  pm_tready_i
);

  localparam int unsigned PORT_BASE = QUEUE_BASE / NUM_PRIOS;
  localparam int unsigned SLOT_W = $clog2(OPEN_SLOTS);
  localparam int unsigned OPEN_W = SLOT_W + 1;
  localparam int unsigned MAX_IN_FLIGHT = 3;
  localparam int unsigned OUT_W = (NUM_OUT > 1) ? $clog2(NUM_OUT) : 1;
  localparam int unsigned EXPRESS = int'(STREAM_EXPRESS);
  localparam int unsigned PREEMPT = int'(STREAM_PREEMPT);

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
  logic        [NUM_OUT-1:0]                  pm_tlast;
  logic        [NUM_OUT-1:0]                  pm_tvalid;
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

  for (genvar p = 0; p < SCHED_PORTS; p++) begin : g_sched
    lub_queue_cfg_t [NUM_PRIOS-1:0] queue_cfg;
    lub_port_cfg_t                  port_cfg;

    always_comb begin
      port_cfg = '0;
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

  /* verilator lint_off PINCONNECTEMPTY */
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
      .pop_valid_o     (),
      .pop_queue_o     (),
      .chain_rd_valid_o(),
      .chain_rd_ptr_o  (),
      .chain_rd_data_i (chain_rd_data_i),
      .rel_valid_o     (),
      .rel_o           (),
      .rel_members_o   (),
      .ret_valid_o     (ret_valid),
      .ret_frame_o     (ret_frame),
      .out_frames_o    (),
      .rd_valid_o      (rd_valid),
      .rd_ptr_o        (),
      .rd_lossless_o   (),
      .rd_tag_o        (rd_tag),
      .rd_ready_i      (rd_ready_i),
      .rdata_valid_i   (rdata_valid_i),
      .rdata_tag_i     (rdata_tag),
      .rdata_i         ('0),
      .pause_i         (pause_i),
      .port_enable_i   (port_enable_i),
      .flush_valid_i   (flush_valid_i),
      .flush_queue_i   (flush_queue_i),
      .m_tdata_o       (),
      .m_tkeep_o       (),
      .m_tlast_o       (m_tlast),
      .m_tuser_o       (),
      .m_tvalid_o      (m_tvalid),
      .m_tready_i      (m_tready_i),
      .pm_tdata_o      (),
      .pm_tkeep_o      (),
      .pm_tlast_o      (pm_tlast),
      .pm_tuser_o      (),
      .pm_tvalid_o     (pm_tvalid),
      .pm_tready_i     (pm_tready_i),
      .boundary_o      (),
      .open_o          (),
      .txf_valid_o     (),
      .txf_len_o       (),
      .txf_prio_o      (),
      .txf_cls_o       (),
      .txf_res_time_o  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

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

  // shadow of the selected and started frames of each port
  logic [NUM_OUT-1:0][  NUM_PRIOS-1:0] prop_one_stream;
  logic [NUM_OUT-1:0][  NUM_PRIOS-1:0] prop_start_order;
  logic [NUM_OUT-1:0]                  prop_configured;
  logic [NUM_OUT-1:0][  NUM_PRIOS-1:0] shadow_ok;
  logic [NUM_OUT-1:0][NUM_STREAMS-1:0] open_ok;
  logic [NUM_OUT-1:0][NUM_STREAMS-1:0] switched;
  logic [NUM_OUT-1:0]                  both_open;

  for (genvar p = 0; p < NUM_OUT; p++) begin : g_shadow
    logic [NUM_STREAMS-1:0]                start;
    logic [NUM_STREAMS-1:0][NUM_PRIOS-1:0] start_pick;
    logic [NUM_STREAMS-1:0]                wire_end;
    logic                                  take;
    logic [  NUM_PRIOS-1:0]                configured;
    logic [NUM_STREAMS-1:0][NUM_PRIOS-1:0] ended;
    logic [NUM_STREAMS-1:0][NUM_PRIOS-1:0] moved;
    logic [NUM_STREAMS-1:0]                open_here;

    assign start = u_tx.g_port[p].u_port.start;
    assign start_pick = u_tx.g_port[p].u_port.start_pick;
    assign wire_end[EXPRESS] = m_tvalid[p] && m_tready_i[p] && m_tlast[p];
    assign wire_end[PREEMPT] = pm_tvalid[p] && pm_tready_i[p] && pm_tlast[p];
    assign take = sel_valid[p] && sel_ready[p];

    always_comb begin
      for (int q = 0; q < NUM_PRIOS; q++) begin
        configured[q] = preempt_active_i[p] && preempt_mask_i[p][q] && !strict_i[p*NUM_PRIOS+q];
      end
    end

    assign prop_configured[p] = !take || (sel_stream[p] == lub_stream_e'(configured[sel_prio[p]]));
    assign both_open[p] = (open_here == '1);

    // frames started and not ended on each stream, in start order
    for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
      logic [OPEN_SLOTS-1:0][PRIO_W-1:0] prio_q;
      logic [    SLOT_W-1:0]             rd_q;
      logic [    SLOT_W-1:0]             wr_q;
      logic [    OPEN_W-1:0]             count_q;
      logic [    PRIO_W-1:0]             start_prio;
      logic                              start_one;

      always_comb begin
        start_prio = '0;
        for (int q = 0; q < NUM_PRIOS; q++) begin
          if (start_pick[s][q]) begin
            start_prio = PRIO_W'(q);
          end
        end
        start_one = (start_pick[s] != '0) && ((start_pick[s] & (start_pick[s] - 1'b1)) == '0);
        for (int q = 0; q < NUM_PRIOS; q++) begin
          ended[s][q] = wire_end[s] && (prio_q[rd_q] == PRIO_W'(q));
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rd_q    <= '0;
          wr_q    <= '0;
          count_q <= '0;
        end else begin
          if (start[s]) begin
            wr_q <= wr_q + 1'b1;
          end
          if (wire_end[s]) begin
            rd_q <= rd_q + 1'b1;
          end
          count_q <= count_q + OPEN_W'(start[s]) - OPEN_W'(wire_end[s]);
        end
      end

      always_ff @(posedge clk_i) begin
        if (start[s]) begin
          prio_q[wr_q] <= start_prio;
        end
      end

      assign open_here[s] = (count_q != '0);
      assign open_ok[p][s] = (!start[s] || (start_one && (32'(count_q) < OPEN_SLOTS)))
          && (!wire_end[s] || (count_q != '0));
      assign switched[p][s] = (moved[s] != '0);
    end

    for (genvar q = 0; q < NUM_PRIOS; q++) begin : g_queue
      // selected frames in queue order, two at most, with the stream of each
      logic [            1:0]             count_q;
      logic [            1:0]             count_kept;
      logic [            1:0]             count_popped;
      logic [            1:0]             count_d;
      logic [            1:0]             stream_q;
      logic [            1:0]             stream_kept;
      logic [            1:0]             stream_popped;
      logic [            1:0]             stream_d;
      logic                               returned;
      logic                               pushed;
      logic [NUM_STREAMS-1:0]             picked;
      logic [NUM_STREAMS-1:0][OPEN_W-1:0] open_q;
      logic [NUM_STREAMS-1:0]             open_any;
      logic [NUM_STREAMS-1:0]             busy;
      logic [NUM_STREAMS-1:0]             waited_q;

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
        count_kept  = count_q;
        stream_kept = stream_q;
        if (returned && (count_q != '0)) begin
          count_kept  = count_q - 1'b1;
          stream_kept = {1'b0, stream_q[1]};
        end
        count_popped  = count_kept;
        stream_popped = stream_kept;
        for (int s = 0; s < NUM_STREAMS; s++) begin
          if (picked[s] && (count_popped != '0)) begin
            count_popped  = count_popped - 1'b1;
            stream_popped = {1'b0, stream_popped[1]};
          end
        end
        count_d  = count_popped;
        stream_d = stream_popped;
        if (pushed && (count_popped != 2'd2)) begin
          stream_d[count_popped[0]] = (sel_stream[p] == STREAM_PREEMPT);
          count_d = count_popped + 1'b1;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          count_q  <= '0;
          stream_q <= '0;
          open_q   <= '0;
          waited_q <= '0;
        end else begin
          count_q  <= count_d;
          stream_q <= stream_d;
          for (int s = 0; s < NUM_STREAMS; s++) begin
            open_q[s] <= open_q[s] + OPEN_W'(picked[s]) - OPEN_W'(ended[s][q]);
            // a frame open on the stream that the queue is configured to leave, until the
            // queue starts on the other stream
            if (picked[1-s]) begin
              waited_q[s] <= 1'b0;
            end else if (open_any[s] && (configured[q] != s[0])) begin
              waited_q[s] <= 1'b1;
            end
          end
        end
      end

      always_comb begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          open_any[s] = (open_q[s] != '0);
          busy[s] = open_any[s] || ((count_q != '0) && (stream_q[0] == s[0]))
              || ((count_q == 2'd2) && (stream_q[1] == s[0]));
        end
      end

      for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_moved
        assign moved[s][q] = waited_q[s] && picked[1-s];
      end

      assign prop_one_stream[p][q] = (busy != '1);
      assign prop_start_order[p][q] =
          (!picked[EXPRESS] || ((count_kept != '0) && (stream_kept[0] == 1'b0)))
          && (!picked[PREEMPT] || ((count_kept != '0) && (stream_kept[0] == 1'b1)));
      assign shadow_ok[p][q] = (!returned || (count_q != '0))
          && (!pushed || (count_popped != 2'd2));
    end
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
`ifdef CHECK_STREAMS
      assert (&prop_one_stream);
      assert (&prop_start_order);
      assert (&prop_configured);
      assert (&shadow_ok);
      assert (&open_ok);
`endif
`ifdef CHECK_COVER
      cover (switched[0][EXPRESS]);
      cover (switched[0][PREEMPT]);
      cover (both_open[0]);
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

  for (genvar p = 0; p < NUM_OUT; p++) begin : g_check
    SelectedOnConfigured :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sel_valid[p] && sel_ready[p] |-> prop_configured[p]);
    for (genvar q = 0; q < NUM_PRIOS; q++) begin : g_queue
      OneStream :
      assert property (@(posedge clk_i) disable iff (!rst_ni) prop_one_stream[p][q]);
      StartsInQueueOrder :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_shadow[p].g_queue[q].picked != '0 |-> prop_start_order[p][q]);
      ShadowConsistent :
      assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_ok[p][q]);
    end
    for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
      OpenConsistent :
      assert property (@(posedge clk_i) disable iff (!rst_ni) open_ok[p][s]);
    end
  end
`endif

endmodule
