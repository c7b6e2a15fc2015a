module tb_tx
  import lub_pkg::*;
#(
    parameter int unsigned NUM_OUT = NUM_DU,
    parameter int unsigned DATA_W = DU_DATA_W,
    parameter int unsigned QUEUE_BASE = NUM_DL_QUEUES,
    parameter int unsigned FIFO_CELLS = 8,
    parameter bit PREEMPT_EN = 1'b1
);

  localparam int unsigned NQ = NUM_OUT * NUM_PRIOS;
  localparam int unsigned LQ_W = $clog2(NQ);
  localparam int unsigned KEEP_W = DATA_W / 8;
  localparam int unsigned PORT_BASE = QUEUE_BASE / NUM_PRIOS;
  localparam int unsigned RUN_CYCLES = 8000;
  localparam int unsigned LINE_RATE_CYCLES = 6000;
  localparam int unsigned MAX_CYCLES = 60000;
  // selection to first beat on an idle port, plus one grant lost to each other port, plus the
  // second cell that a wide port waits for
  localparam int unsigned IDLE_LATENCY_LIMIT = 8 + NUM_OUT - 1 + ((DATA_W == DU_DATA_W) ? 2 : 0);
  // bits a port's link takes per core cycle, 25 or 100 Gb/s at 400 MHz
  // look-ahead threshold, the select-to-first-beat latency in beats
  localparam int LOOKAHEAD_BEATS = 8;
  localparam int LINE_BITS = (DATA_W == RU_DATA_W) ? 63 : 250;
  localparam int unsigned PAUSED_PRIO = 6;
  localparam int unsigned PAUSE_CYCLES = 4000;
  localparam real PAUSED_LINE_SHARE = 0.95;
  // selection to first beat, and one cycle for each other copy selected ahead
  localparam int unsigned COPY_LIMIT = 8 + NUM_OUT - 1;
  localparam int unsigned COPY_ROUNDS = 40;
  localparam int unsigned STALL_CYCLES = 4000;
  localparam real STALL_LINE_SHARE = 0.95;

  class frame_c;
    int id;
    int data_id;
    int key;
    int queue;
    int port;
    int prio;
    int stream;
    int len;
    lub_frame_t head;
    lub_ptr_t ptrs[$];
    lub_budget_e budgets[$];
    int pop_cycle;
    bit popped;
    bit started;
    bit returned;
    bit done;
    bit must_return;
    bit disabled_since_pop;
    bit idle_at_pop;
    int first_beat_cycle;

    function byte data_byte(int i);
      return byte'(data_id * 37 + i * 11 + (i >> 8));
    endfunction
  endclass

  // a cell read accepted by the buffer model
  class read_c;
    lub_ptr_t ptr;
    int port;
    int due;
    logic [CELL_W-1:0] data;
  endclass

  logic                                                         clk;
  logic                                                         rst_n;
  logic                                                         init_done;
  logic         [   TS_W-1:0]                                   now;
  logic         [NUM_OUT-1:0]                                   sel_valid;
  logic         [NUM_OUT-1:0][     PRIO_W-1:0]                  sel_prio;
  logic         [NUM_OUT-1:0]                                   sel_strict;
  lub_stream_e  [NUM_OUT-1:0]                                   sel_stream;
  logic         [NUM_OUT-1:0]                                   sel_ready;
  logic         [NUM_OUT-1:0][NUM_STREAMS-1:0]                  lookahead_ok;
  logic         [     NQ-1:0]                                   room;
  logic         [     NQ-1:0][NUM_STREAMS-1:0]                  queue_busy;
  logic         [     NQ-1:0][            1:0]                  out_frames;
  logic         [NUM_OUT-1:0]                                   open;
  lub_frame_t   [     NQ-1:0]                                   head;
  logic                                                         pop_valid;
  logic         [   LQ_W-1:0]                                   pop_queue;
  logic                                                         chain_rd_valid;
  lub_ptr_t                                                     chain_rd_ptr;
  lub_chain_t                                                   chain_rd_data;
  logic                                                         rel_valid;
  lub_release_t                                                 rel;
  logic         [ NUM_RU-1:0]                                   rel_members;
  logic                                                         ret_valid;
  lub_frame_t                                                   ret_frame;
  logic                                                         rd_valid;
  lub_ptr_t                                                     rd_ptr;
  logic                                                         rd_lossless;
  lub_port_t                                                    rd_tag;
  logic                                                         rd_ready;
  logic                                                         rdata_valid;
  lub_port_t                                                    rdata_tag;
  logic         [ CELL_W-1:0]                                   rdata;
  logic         [NUM_OUT-1:0][  NUM_PRIOS-1:0]                  pause_in;
  logic         [NUM_OUT-1:0][  NUM_PRIOS-1:0]                  pause;
  logic         [NUM_OUT-1:0]                                   port_enable;
  logic                                                         flush_valid;
  logic         [   LQ_W-1:0]                                   flush_queue;
  logic         [NUM_OUT-1:0]                                   gate_overrun;
  logic         [NUM_OUT-1:0][     DATA_W-1:0]                  m_tdata;
  logic         [NUM_OUT-1:0][     KEEP_W-1:0]                  m_tkeep;
  logic         [NUM_OUT-1:0]                                   m_tlast;
  logic         [NUM_OUT-1:0][ RES_TIME_W-1:0]                  m_tuser;
  logic         [NUM_OUT-1:0]                                   m_tvalid;
  logic         [NUM_OUT-1:0]                                   m_tready;
  logic         [NUM_OUT-1:0][     DATA_W-1:0]                  pm_tdata;
  logic         [NUM_OUT-1:0][     KEEP_W-1:0]                  pm_tkeep;
  logic         [NUM_OUT-1:0]                                   pm_tlast;
  logic         [NUM_OUT-1:0][ RES_TIME_W-1:0]                  pm_tuser;
  logic         [NUM_OUT-1:0]                                   pm_tvalid;
  logic         [NUM_OUT-1:0]                                   pm_tready;
  logic         [NUM_OUT-1:0]                                   boundary;
  logic         [NUM_OUT-1:0][NUM_STREAMS-1:0]                  txf_valid;
  logic         [NUM_OUT-1:0][NUM_STREAMS-1:0][FRAME_LEN_W-1:0] txf_len;
  logic         [NUM_OUT-1:0][NUM_STREAMS-1:0][     PRIO_W-1:0] txf_prio;
  logic         [NUM_OUT-1:0][NUM_STREAMS-1:0][     PRIO_W-1:0] txf_cls;
  logic         [NUM_OUT-1:0][NUM_STREAMS-1:0][ RES_TIME_W-1:0] txf_res_time;

  lub_tx #(
      .NUM_OUT   (NUM_OUT),
      .DATA_W    (DATA_W),
      .QUEUE_BASE(QUEUE_BASE),
      .FIFO_CELLS(FIFO_CELLS),
      .PREEMPT_EN(PREEMPT_EN)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .init_done_i     (init_done),
      .now_i           (now),
      .sel_valid_i     (sel_valid),
      .sel_prio_i      (sel_prio),
      .sel_strict_i    (sel_strict),
      .sel_stream_i    (sel_stream),
      .sel_ready_o     (sel_ready),
      .lookahead_ok_o  (lookahead_ok),
      .room_o          (room),
      .queue_busy_o    (queue_busy),
      .head_i          (head),
      .pop_valid_o     (pop_valid),
      .pop_queue_o     (pop_queue),
      .chain_rd_valid_o(chain_rd_valid),
      .chain_rd_ptr_o  (chain_rd_ptr),
      .chain_rd_data_i (chain_rd_data),
      .rel_valid_o     (rel_valid),
      .rel_o           (rel),
      .rel_members_o   (rel_members),
      .ret_valid_o     (ret_valid),
      .ret_frame_o     (ret_frame),
      .out_frames_o    (out_frames),
      .rd_valid_o      (rd_valid),
      .rd_ptr_o        (rd_ptr),
      .rd_lossless_o   (rd_lossless),
      .rd_tag_o        (rd_tag),
      .rd_ready_i      (rd_ready),
      .rdata_valid_i   (rdata_valid),
      .rdata_tag_i     (rdata_tag),
      .rdata_i         (rdata),
      .pause_i         (pause_in),
      .port_enable_i   (port_enable),
      .flush_valid_i   (flush_valid),
      .flush_queue_i   (flush_queue),
      .gate_i          ({NUM_OUT{gate_view_open()}}),
      .wire_overhead_i ({NUM_OUT{8'(WIRE_OVERHEAD_RESET)}}),
      .gate_overrun_o  (gate_overrun),
      .m_tdata_o       (m_tdata),
      .m_tkeep_o       (m_tkeep),
      .m_tlast_o       (m_tlast),
      .m_tuser_o       (m_tuser),
      .m_tvalid_o      (m_tvalid),
      .m_tready_i      (m_tready),
      .pm_tdata_o      (pm_tdata),
      .pm_tkeep_o      (pm_tkeep),
      .pm_tlast_o      (pm_tlast),
      .pm_tuser_o      (pm_tuser),
      .pm_tvalid_o     (pm_tvalid),
      .pm_tready_i     (pm_tready),
      .boundary_o      (boundary),
      .open_o          (open),
      .txf_valid_o     (txf_valid),
      .txf_len_o       (txf_len),
      .txf_prio_o      (txf_prio),
      .txf_cls_o       (txf_cls),
      .txf_res_time_o  (txf_res_time)
  );

  // queue manager and buffer models
  frame_c queues[NQ][$];
  frame_c by_first[int];
  frame_c cell_frame[int];
  frame_c copy_of[int];
  int reads_left[int];
  int cell_index[int];
  logic [CELL_W-1:0] cells[int];
  lub_ptr_t free_ptrs[$];
  read_c reads[$];
  read_c released[$];
  frame_c on_wire[NUM_OUT][NUM_STREAMS][$];
  frame_c txf_expect[NUM_OUT][NUM_STREAMS][$];
  int unsent[NUM_OUT];
  int beat_index[NUM_OUT][NUM_STREAMS];
  bit mid_frame[NUM_OUT][NUM_STREAMS];
  logic [NUM_OUT-1:0] enable_before;
  logic [NUM_OUT-1:0][NUM_PRIOS-1:0] pause_before;
  bit strict_queue[NUM_PRIOS];
  bit held_read;
  int last_due;
  int chain_pending;
  lub_ptr_t chain_ptr;
  int flushed_queue;
  int flushed_cycle;
  bit flush_wanted;
  int enable_at[NUM_OUT];
  int pending_beats[NUM_OUT][NUM_STREAMS];
  int start_now;
  int last_started[NQ];
  bit below_before[NUM_OUT][NUM_STREAMS];
  int pending_before[NUM_OUT][NUM_STREAMS];
  bit selected_before[NUM_OUT][NUM_STREAMS];
  bit sink_stop[NUM_OUT][NUM_STREAMS];
  bit pause_fixed;
  bit read_always;
  int port_beats[NUM_OUT][NUM_STREAMS];

  // the scheduler's side of the stream rule: the configured and current stream of each queue
  bit preempt_mask[NQ];
  int cur_stream[NQ];
  bit taken_before[NQ];
  logic [NQ-1:0][NUM_STREAMS-1:0] busy_seen;
  // frames of each queue selected and neither ended on the wire nor returned, per stream
  int held_frames[NQ][NUM_STREAMS];
  int out_frames_sum[NQ];
  int ended_or_returned[NQ];
  int last_first_beat[NQ];
  int stream_changes;
  int switch_waits;
  int stream_frames[NUM_STREAMS];
  bit open_seen;

  // run state and results
  int cycle;
  int errors;
  int next_id;
  int enqueue_percent;
  bit generate_traffic;
  bit disturb;
  bit line_rate;
  int sink_credit[NUM_OUT][NUM_STREAMS];
  int gaps;
  int preempt_gaps;
  int frames_sent;
  int sent_by_queue[NQ];
  int frames_returned;
  int frames_flushed;
  int cells_released;
  int idle_lossless_max;
  int idle_lossy_max;
  int idle_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    #(MAX_CYCLES * 10);
    $error("watchdog: the test did not finish in %0d cycles", MAX_CYCLES);
    $finish;
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, text);
  endfunction

  function automatic int draw_len();
    int pick = $urandom_range(99);
    if (pick < 65) return $urandom_range(256, 64);
    if (pick < 95) return $urandom_range(1600, 257);
    return $urandom_range(MAX_FRAME_BYTES, 1601);
  endfunction

  // a new frame, stored in cells and linked at the tail of a queue
  function automatic void enqueue(int queue, int len = 0);
    frame_c frame = new();
    int ncells;
    frame.id = next_id++;
    frame.data_id = frame.id;
    frame.first_beat_cycle = -1;
    frame.queue = queue;
    frame.port = queue / NUM_PRIOS;
    frame.prio = queue % NUM_PRIOS;
    frame.len = (len != 0) ? len : draw_len();
    ncells = (frame.len + CELL_BYTES - 1) / CELL_BYTES;
    if (free_ptrs.size() < ncells) return;
    for (int c = 0; c < ncells; c++) begin
      lub_ptr_t ptr = free_ptrs.pop_front();
      logic [CELL_W-1:0] data;
      for (int b = 0; b < CELL_BYTES; b++) begin
        data[8*b+:8] = frame.data_byte(c * CELL_BYTES + b);
      end
      cells[int'(ptr)] = data;
      cell_frame[int'(ptr)] = frame;
      cell_index[int'(ptr)] = c;
      frame.ptrs.push_back(ptr);
      frame.budgets.push_back(lub_budget_e'($urandom_range(4, 1)));
    end
    frame.head = '0;
    frame.head.first = frame.ptrs[0];
    frame.head.desc.len = FRAME_LEN_W'(frame.len);
    frame.head.desc.cells = FRAME_CELLS_W'(ncells);
    frame.head.desc.acct.queue = lub_queue_t'(QUEUE_BASE + queue);
    frame.head.desc.acct.in_port = lub_port_t'($urandom_range(9));
    frame.head.desc.acct.cls = PRIO_W'($urandom_range(7));
    frame.head.desc.acct.lossless = strict_queue[frame.prio];
    frame.head.desc.acct.pool = POOL_W'($urandom_range(3));
    frame.head.desc.last_budget = frame.budgets[ncells-1];
    frame.head.desc.mcast = ($urandom_range(9) == 0);
    frame.head.desc.members = NUM_RU'($urandom);
    frame.head.desc.ts = ($urandom_range(49) == 0) ? now - 70000 : now - $urandom_range(40);
    frame.key = int'(frame.ptrs[0]);
    by_first[frame.key] = frame;
    queues[queue].push_back(frame);
  endfunction

  // a lossless frame stored once and queued as a copy on every port, as the queue manager
  // links the copies of a multicast frame in one cycle
  function automatic void enqueue_copies(int prio, int len);
    frame_c base;
    enqueue(prio, len);
    base = queues[prio][$];
    base.head.desc.mcast = 1'b1;
    base.head.desc.members = NUM_RU'((1 << NUM_OUT) - 1);
    base.head.desc.ts = now;
    foreach (base.ptrs[c]) reads_left[int'(base.ptrs[c])] = NUM_OUT;
    for (int p = 1; p < NUM_OUT; p++) begin
      frame_c copy = new();
      copy.id = next_id++;
      copy.data_id = base.data_id;
      copy.first_beat_cycle = -1;
      copy.queue = p * NUM_PRIOS + prio;
      copy.port = p;
      copy.prio = prio;
      copy.len = base.len;
      copy.ptrs = base.ptrs;
      copy.budgets = base.budgets;
      copy.head = base.head;
      copy.key = int'(base.ptrs[0]) + (p + 1) * int'(NUM_CELLS);
      foreach (copy.ptrs[c]) copy_of[int'(copy.ptrs[c])*NUM_OUT+p] = copy;
      by_first[copy.key] = copy;
      queues[copy.queue].push_back(copy);
    end
  endfunction

  function automatic int beats(int len);
    return (len + KEEP_W - 1) / KEEP_W;
  endfunction

  function automatic void free_frame(frame_c frame);
    foreach (frame.ptrs[c]) begin
      cell_frame.delete(int'(frame.ptrs[c]));
      free_ptrs.push_back(frame.ptrs[c]);
    end
  endfunction

  // the stream a queue is configured for; strict queues stay on express
  function automatic int wanted_stream(int queue);
    return (PREEMPT_EN && preempt_mask[queue] && !strict_queue[queue%NUM_PRIOS]) ? 1 : 0;
  endfunction

  // what a scheduler would offer: strict first, others only with the look-ahead of their stream
  // and only on the stream they are configured for, and only queues with room, as if a full
  // queue's head were not ready
  function automatic void select();
    for (int p = 0; p < NUM_OUT; p++) begin
      int strict_pick = -1;
      int others[$];
      sel_valid[p]  = 1'b0;
      sel_prio[p]   = '0;
      sel_strict[p] = 1'b0;
      sel_stream[p] = STREAM_EXPRESS;
      if (!port_enable[p]) continue;
      for (int prio = 0; prio < NUM_PRIOS; prio++) begin
        int queue = p * NUM_PRIOS + prio;
        if (queues[queue].size() == 0 || pause[p][prio]) continue;
        if (cur_stream[queue] != wanted_stream(queue)) continue;
        if (strict_queue[prio]) strict_pick = prio;
        else if (room[queue] && lookahead_ok[p][cur_stream[queue]]) others.push_back(prio);
      end
      if (strict_pick >= 0) begin
        sel_valid[p]  = room[p*NUM_PRIOS+strict_pick];
        sel_prio[p]   = PRIO_W'(strict_pick);
        sel_strict[p] = 1'b1;
      end else if (others.size() != 0) begin
        sel_valid[p]  = 1'b1;
        sel_prio[p]   = PRIO_W'(others[$urandom_range(others.size()-1)]);
        sel_stream[p] = lub_stream_e'(cur_stream[p*NUM_PRIOS+int'(sel_prio[p])]);
      end
    end
  endfunction

  // A queue takes its configured stream once the engine reports none of its frames busy on its
  // current one; the busy bits lag a selection by two cycles, so the queue taken in the cycle
  // before also waits.
  function automatic void change_streams(bit pop_seen, int pop_queue);
    for (int q = 0; q < int'(NQ); q++) begin
      int wanted = wanted_stream(q);
      if (cur_stream[q] != wanted && !busy_seen[q][cur_stream[q]] && !taken_before[q]) begin
        cur_stream[q] = wanted;
        stream_changes++;
      end else if (cur_stream[q] != wanted) begin
        switch_waits++;
      end
      taken_before[q] = pop_seen && pop_queue == q;
    end
  endfunction

  // the stream rule from the frames themselves, the busy bits against them, and the ends of
  // frames against the counts the engine reports
  function automatic void check_rule();
    for (int q = 0; q < int'(NQ); q++) begin
      if (held_frames[q][0] != 0 && held_frames[q][1] != 0)
        fail($sformatf("queue %0d has frames selected or open on both streams", q));
      for (int st = 0; st < NUM_STREAMS; st++) begin
        if (queue_busy[q][st] && (!PREEMPT_EN && st == 1))
          fail($sformatf("queue %0d busy on the preemptable stream without preemption", q));
      end
      out_frames_sum[q] += int'(out_frames[q]);
    end
    for (int p = 0; p < NUM_OUT; p++) begin
      if (!PREEMPT_EN && (pm_tvalid[p] || lookahead_ok[p][1]))
        fail($sformatf("port %0d preemptable stream active without preemption", p));
      if (open[p]) open_seen = 1'b1;
    end
  endfunction

  // reads presented, cells released and frames returned
  function automatic void check_engine();
    if (rd_valid && !held_read) begin
      frame_c frame;
      int read_key;
      if (!cell_frame.exists(int'(rd_ptr))) begin
        fail($sformatf("read of cell %0d that holds no frame", rd_ptr));
      end else begin
        frame = cell_frame[int'(rd_ptr)];
        read_key = int'(rd_ptr) * NUM_OUT + int'(rd_tag) - int'(PORT_BASE);
        if (copy_of.exists(read_key)) frame = copy_of[read_key];
        if (32'(rd_tag) != PORT_BASE + frame.port) fail("read tag is not the frame's port");
        if (rd_lossless !== frame.head.desc.acct.lossless) fail("read lossless flag differs");
        if (cell_index[int'(rd_ptr)] == 0 && !frame.started) begin
          if (!frame.popped || frame.returned)
            fail($sformatf("frame %0d started unselected", frame.id));
          if (frame.must_return) fail($sformatf("frame %0d of a flushed queue started", frame.id));
          if (frame.disabled_since_pop)
            fail($sformatf("frame %0d started after its port was disabled", frame.id));
          if (!enable_before[frame.port])
            fail($sformatf("frame %0d started on a disabled port", frame.id));
          if (pause_before[frame.port][frame.prio])
            fail($sformatf("frame %0d started while paused", frame.id));
          if (frame.id < last_started[frame.queue])
            fail($sformatf("frame %0d started after a later frame of its queue", frame.id));
          last_started[frame.queue] = frame.id;
          frame.started = 1'b1;
          on_wire[frame.port][frame.stream].push_back(frame);
        end
      end
    end
    held_read = rd_valid && !rd_ready;

    if (rel_valid) begin
      read_c read;
      if (released.size() == 0) begin
        fail("release without an accepted read");
      end else begin
        read = released.pop_front();
        if (rel.ptr != read.ptr)
          fail($sformatf("release of cell %0d, expected %0d", rel.ptr, read.ptr));
        if (cell_frame.exists(int'(read.ptr))) begin
          frame_c frame = cell_frame[int'(read.ptr)];
          int index = cell_index[int'(read.ptr)];
          if (rel.budget != frame.budgets[index]) fail("release budget differs");
          if (rel.acct != frame.head.desc.acct) fail("release accounting differs");
          if (rel.mcast != frame.head.desc.mcast) fail("release multicast flag differs");
          if (rel_members != frame.head.desc.members) fail("release members differ");
          if (rel.last != (index == frame.ptrs.size() - 1)) fail("release last flag differs");
          if (reads_left.exists(int'(read.ptr))) reads_left[int'(read.ptr)]--;
          if (!reads_left.exists(int'(read.ptr)) || reads_left[int'(read.ptr)] == 0) begin
            reads_left.delete(int'(read.ptr));
            cell_frame.delete(int'(read.ptr));
            free_ptrs.push_back(read.ptr);
          end
        end else begin
          fail($sformatf("release of cell %0d that holds no frame", read.ptr));
        end
        cells_released++;
      end
    end

    if (ret_valid) begin
      frame_c frame;
      if (!by_first.exists(int'(ret_frame.first))) begin
        fail("return of an unknown frame");
      end else begin
        frame = by_first[int'(ret_frame.first)];
        if (ret_frame != frame.head) fail("returned frame differs from the selected one");
        if (!frame.popped || frame.started || frame.returned)
          fail($sformatf("frame %0d returned wrongly", frame.id));
        if (!frame.must_return && !frame.disabled_since_pop)
          fail($sformatf("frame %0d returned without cause", frame.id));
        frame.returned = 1'b1;
        unsent[frame.port]--;
        held_frames[frame.queue][frame.stream]--;
        ended_or_returned[frame.queue]++;
        pending_beats[frame.port][frame.stream] -= beats(frame.len);
        frames_returned++;
        by_first.delete(int'(ret_frame.first));
        free_frame(frame);
      end
    end
  endfunction

  // beats still to send, less those of selected frames of a paused priority, as they stood in
  // the cycle before, and no look-ahead right after a selection or a pause cleared
  function automatic void check_lookahead();
    int pending[NUM_OUT][NUM_STREAMS];
    for (int p = 0; p < NUM_OUT; p++) pending[p] = pending_beats[p];
    foreach (by_first[key]) begin
      frame_c frame = by_first[key];
      if (frame.popped && !frame.started && !frame.returned && pause[frame.port][frame.prio])
        pending[frame.port][frame.stream] -= beats(frame.len);
    end
    for (int p = 0; p < NUM_OUT; p++) begin
      for (int st = 0; st < (PREEMPT_EN ? NUM_STREAMS : 1); st++) begin
        bit expect_ok = below_before[p][st] && !selected_before[p][st]
            && ((pause_before[p] & ~pause[p]) == '0);
        if (lookahead_ok[p][st] !== expect_ok) begin
          fail($sformatf(
               "port %0d stream %0d look-ahead %b with %0d beats to send the cycle before",
               p,
               st,
               lookahead_ok[p][st],
               pending_before[p][st]
               ));
        end
        below_before[p][st]   = (pending[p][st] < LOOKAHEAD_BEATS);
        pending_before[p][st] = pending[p][st];
      end
    end
  endfunction

  // egress streams against the frames in start order
  function automatic void check_streams();
    for (int p = 0; p < NUM_OUT; p++) begin
      if (boundary[p] !== !mid_frame[p][0]) fail($sformatf("port %0d boundary flag wrong", p));
      for (int st = 0; st < NUM_STREAMS; st++) begin
        frame_c frame;
        bit valid = st ? pm_tvalid[p] : m_tvalid[p];
        bit ready = st ? pm_tready[p] : m_tready[p];
        logic [RES_TIME_W-1:0] user = st ? pm_tuser[p] : m_tuser[p];
        if (txf_valid[p][st]) begin
          if (txf_expect[p][st].size() == 0) begin
            fail($sformatf("port %0d stream %0d frame event without a frame", p, st));
          end else begin
            frame = txf_expect[p][st].pop_front();
            if (txf_len[p][st] != FRAME_LEN_W'(frame.len) || txf_prio[p][st] != PRIO_W'(frame.prio)
                || txf_cls[p][st] != frame.head.desc.acct.cls) begin
              fail($sformatf("port %0d stream %0d frame event fields differ", p, st));
            end
            if (txf_res_time[p][st] != residence(frame))
              fail($sformatf("port %0d stream %0d event residence differs", p, st));
          end
        end
        if (!valid) continue;
        if (!init_done) fail("egress valid before the initialization");
        if (on_wire[p][st].size() == 0) begin
          fail($sformatf("port %0d stream %0d sends a beat of no started frame", p, st));
          continue;
        end
        frame = on_wire[p][st][0];
        if (beat_index[p][st] == 0) begin
          if (frame.first_beat_cycle < 0) frame.first_beat_cycle = cycle;
          if (user != residence(frame)) begin
            fail($sformatf(
                 "port %0d stream %0d frame %0d tuser %0d, expected %0d",
                 p,
                 st,
                 frame.id,
                 user,
                 residence(
                     frame
                 )
                 ));
          end
        end else if (user != '0) begin
          fail($sformatf("port %0d stream %0d tuser set after the first beat", p, st));
        end
        if (ready) begin
          port_beats[p][st]++;
          check_beat(p, st, frame);
        end
      end
    end
  endfunction

  function automatic logic [RES_TIME_W-1:0] residence(frame_c frame);
    logic [TS_W-1:0] elapsed = TS_W'(start_now + frame.first_beat_cycle) - frame.head.desc.ts;
    return (elapsed > TS_W'(65535)) ? '1 : RES_TIME_W'(elapsed);
  endfunction

  function automatic void check_beat(int p, int st, frame_c frame);
    int base = beat_index[p][st] * KEEP_W;
    int bytes = frame.len - base;
    bit last = (bytes <= KEEP_W);
    logic [KEEP_W-1:0] keep = st ? pm_tkeep[p] : m_tkeep[p];
    logic [DATA_W-1:0] data = st ? pm_tdata[p] : m_tdata[p];
    bit tlast = st ? pm_tlast[p] : m_tlast[p];
    for (int b = 0; b < KEEP_W; b++) begin
      bit expect_keep = (b < bytes);
      if (keep[b] !== expect_keep) begin
        fail($sformatf(
             "port %0d stream %0d frame %0d beat %0d keep wrong", p, st, frame.id, beat_index[p][st]
             ));
        break;
      end
      if (expect_keep && data[8*b+:8] !== frame.data_byte(base + b)) begin
        fail($sformatf("port %0d stream %0d frame %0d byte %0d wrong", p, st, frame.id, base + b));
        break;
      end
    end
    if (tlast !== last)
      fail($sformatf("port %0d stream %0d frame %0d tlast wrong", p, st, frame.id));
    if (beat_index[p][st] == 0) begin
      txf_expect[p][st].push_back(frame);
      if (frame.id < last_first_beat[frame.queue])
        fail($sformatf("frame %0d reached the wire after a later frame of its queue", frame.id));
      last_first_beat[frame.queue] = frame.id;
      if (st == 1 && strict_queue[frame.prio])
        fail($sformatf("strict frame %0d on the preemptable stream", frame.id));
    end
    pending_beats[p][st]--;
    mid_frame[p][st] = !last;
    if (last) begin
      void'(on_wire[p][st].pop_front());
      beat_index[p][st] = 0;
      frame.done = 1'b1;
      unsent[p]--;
      held_frames[frame.queue][st]--;
      ended_or_returned[frame.queue]++;
      stream_frames[st]++;
      frames_sent++;
      sent_by_queue[frame.queue]++;
      by_first.delete(frame.key);
      if (frame.idle_at_pop) begin
        int latency = frame.first_beat_cycle - frame.pop_cycle;
        idle_count++;
        if (frame.head.desc.acct.lossless && latency > idle_lossless_max)
          idle_lossless_max = latency;
        if (!frame.head.desc.acct.lossless && latency > idle_lossy_max) idle_lossy_max = latency;
        if (frame.head.desc.acct.lossless && latency > int'(IDLE_LATENCY_LIMIT)) begin
          fail($sformatf(
               "lossless frame %0d took %0d cycles from selection to first beat on an idle port",
               frame.id,
               latency
               ));
        end
      end
    end else begin
      beat_index[p][st]++;
    end
  endfunction

  // One clock cycle. The task is kept in a class because Verilator inlines a task of the module
  // at every call, and the calls of run would copy it dozens of times.
  class cycle_c;
    static task automatic step();
      read_c due_read;
      bit pop_seen;
      int pop_seen_queue;
      bit chain_seen;
      lub_ptr_t chain_seen_ptr;
      bit read_taken;
      lub_ptr_t read_ptr;
      int read_port;
      logic [NUM_OUT-1:0] sel_seen_valid;
      logic [NUM_OUT-1:0][PRIO_W-1:0] sel_seen_prio;
      lub_stream_e [NUM_OUT-1:0] sel_seen_stream;

      #1;
      now = TS_W'(start_now + cycle);
      rdata_valid = 1'b0;
      if (reads.size() != 0 && reads[0].due == cycle) begin
        due_read = reads.pop_front();
        rdata_valid = 1'b1;
        rdata_tag = lub_port_t'(PORT_BASE + due_read.port);
        rdata = due_read.data;
      end
      chain_rd_data = '0;
      if (chain_pending >= 0) begin
        if (cell_frame.exists(int'(chain_ptr))) begin
          frame_c frame = cell_frame[int'(chain_ptr)];
          int index = cell_index[int'(chain_ptr)];
          chain_rd_data.budget = frame.budgets[index];
          if (index + 1 < frame.ptrs.size()) chain_rd_data.next = frame.ptrs[index+1];
        end else begin
          fail("chain read of a free cell");
        end
      end
      for (int q = 0; q < int'(NQ); q++) begin
        head[q] = (queues[q].size() != 0) ? queues[q][0].head : '0;
      end
      rd_ready = held_read || read_always || ($urandom_range(99) < 85);
      for (int p = 0; p < NUM_OUT; p++) begin
        // At line rate the two streams share the link, and the preemptable stream is held while an
        // express beat is offered, as the MAC merge sublayer does.
        bit link_ready = 1'b0;
        if (line_rate) begin
          sink_credit[p][0] += LINE_BITS;
          link_ready = (sink_credit[p][0] >= int'(DATA_W));
        end
        for (int st = 0; st < NUM_STREAMS; st++) begin
          bit valid = st ? pm_tvalid[p] : m_tvalid[p];
          bit ready;
          if (line_rate) begin
            ready = link_ready && (st == 0 || !m_tvalid[p]);
            if (valid && ready) sink_credit[p][0] -= DATA_W;
          end else begin
            ready = ($urandom_range(99) < 80);
          end
          if (sink_stop[p][st]) ready = 1'b0;
          if (st == 0) m_tready[p] = ready;
          else pm_tready[p] = ready;
          if (line_rate && mid_frame[p][st] && !valid) begin
            if (st == 0) gaps++;
            else preempt_gaps++;
          end
        end
        if (line_rate && !m_tvalid[p] && !pm_tvalid[p] && sink_credit[p][0] > int'(DATA_W))
          sink_credit[p][0] = DATA_W;
      end

      #1;
      select();

      // a flush often hits the queue being selected in the same cycle
      if (flush_wanted) begin
        int p = $urandom_range(NUM_OUT - 1);
        flush_wanted = 1'b0;
        flush_valid  = 1'b1;
        flush_queue  = LQ_W'($urandom_range(NQ - 1));
        if (sel_valid[p] && $urandom_range(1) == 0)
          flush_queue = LQ_W'(p * NUM_PRIOS + int'(sel_prio[p]));
      end

      #1;
      check_engine();
      check_lookahead();
      check_streams();
      check_rule();
      busy_seen = queue_busy;
      pop_seen = pop_valid;
      pop_seen_queue = int'(pop_queue);
      chain_seen = chain_rd_valid;
      chain_seen_ptr = chain_rd_ptr;
      read_taken = rd_valid && rd_ready;
      read_ptr = rd_ptr;
      read_port = int'(rd_tag) - int'(PORT_BASE);
      sel_seen_valid = sel_valid;
      sel_seen_prio = sel_prio;
      sel_seen_stream = sel_stream;

      @(posedge clk);
      cycle++;
      change_streams(pop_seen, pop_seen_queue);

      // queue manager: pop, then flush, then new frames
      selected_before = '{default: '{default: 0}};
      if (pop_seen) begin
        int queue = pop_seen_queue;
        selected_before[pop_seen_queue/NUM_PRIOS][int'(sel_seen_stream[queue/NUM_PRIOS])] = 1'b1;
        if (!sel_seen_valid[queue/NUM_PRIOS] || sel_seen_prio[queue/NUM_PRIOS] != PRIO_W'(queue % NUM_PRIOS)) begin
          fail("pop of a queue that was not selected");
        end
        if (queues[queue].size() == 0) begin
          fail("pop of an empty queue");
        end else begin
          frame_c frame = queues[queue].pop_front();
          frame.popped = 1'b1;
          frame.pop_cycle = cycle - 1;
          frame.stream = int'(sel_seen_stream[queue/NUM_PRIOS]);
          frame.idle_at_pop = (unsent[frame.port] == 0);
          unsent[frame.port]++;
          held_frames[queue][frame.stream]++;
          pending_beats[frame.port][frame.stream] += beats(frame.len);
        end
      end
      if (flush_valid) begin
        int queue = int'(flush_queue);
        while (queues[queue].size() != 0) begin
          frame_c frame = queues[queue].pop_front();
          by_first.delete(frame.key);
          free_frame(frame);
          frames_flushed++;
        end
        flushed_queue = queue;
        flushed_cycle = cycle - 1;
      end
      if (generate_traffic && $urandom_range(999) < enqueue_percent) begin
        enqueue($urandom_range(NQ - 1));
      end

      // buffer: accepted reads return in order two or three cycles later
      chain_pending = chain_seen ? 1 : -1;
      chain_ptr = chain_seen_ptr;
      if (read_taken) begin
        read_c read = new();
        read_c report = new();
        read.ptr  = read_ptr;
        read.port = read_port;
        read.data = cells[int'(read_ptr)];
        read.due  = cycle + 1 + $urandom_range(1);
        if (read.due <= last_due) read.due = last_due + 1;
        last_due = read.due;
        reads.push_back(read);
        report.ptr = read_ptr;
        released.push_back(report);
      end
      enable_before = port_enable;
      pause_before  = pause;
      // pause states registered on entry, as the top registers them for its schedulers
      pause         = pause_in;
      note_disabled();
      #1;
    endtask
  endclass

  // flush marks every selected frame of the queue that has not started by the next cycle
  task automatic mark_flushed();
    if (flushed_queue < 0) return;
    foreach (by_first[key]) begin
      frame_c frame = by_first[key];
      if (frame.queue == flushed_queue && frame.popped && frame.pop_cycle <= flushed_cycle
          && !frame.started && !frame.returned) begin
        frame.must_return = 1'b1;
      end
    end
    flushed_queue = -1;
  endtask

  task automatic note_disabled();
    for (int p = 0; p < NUM_OUT; p++) begin
      if (port_enable[p]) continue;
      foreach (by_first[key]) begin
        frame_c frame = by_first[key];
        if (frame.port == p && frame.popped && !frame.started) frame.disabled_since_pop = 1'b1;
      end
    end
  endtask

  // disables a port that holds a selected lower-class frame not yet started
  function automatic void disable_waiting();
    foreach (by_first[key]) begin
      frame_c frame = by_first[key];
      if (frame.popped && !frame.started && !frame.returned && !strict_queue[frame.prio]) begin
        port_enable[frame.port] = 1'b0;
        enable_at[frame.port]   = cycle + 40;
        return;
      end
    end
  endfunction

  task automatic run(int cycles);
    for (int i = 0; i < cycles; i++) begin
      flush_valid  = 1'b0;
      flush_wanted = disturb && ($urandom_range(149) == 0);
      if (!pause_fixed && $urandom_range(99) < 2) begin
        int p = $urandom_range(NUM_OUT - 1);
        int prio = $urandom_range(NUM_PRIOS - 1);
        pause_in[p][prio] = disturb ? !pause_in[p][prio] : 1'b0;
      end
      if (disturb && $urandom_range(299) == 0) disable_waiting();
      for (int p = 0; p < NUM_OUT; p++) begin
        if (disturb && port_enable[p] && $urandom_range(999) == 0) begin
          port_enable[p] = 1'b0;
          enable_at[p]   = cycle + 40;
        end else if (!disturb || (cycle >= enable_at[p] && $urandom_range(99) == 0)) begin
          port_enable[p] = 1'b1;
        end
      end
      cycle_c::step();
      if (flush_valid) begin
        step_mark();
      end
    end
  endtask

  // the frames left unstarted one cycle after the flush must come back
  task automatic step_mark();
    flush_valid = 1'b0;
    cycle_c::step();
    mark_flushed();
  endtask

  task automatic drain();
    generate_traffic = 1'b0;
    disturb = 1'b0;
    pause_in = '0;
    while (outstanding() != 0 && cycle < int'(MAX_CYCLES) - 100) run(1);
    run(20);
  endtask

  // frames of a paused strict priority selected on port 0 while priorities 5 and 0 of the port
  // stay backlogged: the port must carry them at line rate until the pause lifts
  task automatic paused_priority();
    int  waiting;
    int  beats_before;
    int  sent_before  [NUM_PRIOS];
    real ratio;
    generate_traffic = 1'b0;
    disturb = 1'b0;
    line_rate = 1'b1;
    pause_in = '0;
    pause_fixed = 1'b1;

    sink_stop[0][0] = 1'b1;
    for (int i = 0; i < 24; i++) enqueue(PAUSED_PRIO, $urandom_range(512, 64));
    run(200);
    pause_in[0][PAUSED_PRIO] = 1'b1;
    run(1);
    waiting = 0;
    foreach (by_first[key]) begin
      frame_c frame = by_first[key];
      if (frame.queue == PAUSED_PRIO && frame.popped && !frame.started) waiting++;
    end
    $display("frames of priority %0d selected and waiting at the pause: %0d", PAUSED_PRIO, waiting);
    if (waiting == 0) fail("no selected frame waits at the pause");
    sink_stop[0][0] = 1'b0;

    // let the frames started before the pause leave, then measure
    for (int i = 0; i < 400; i++) begin
      keep_backlogged();
      run(1);
    end
    beats_before = port_beats[0][0];
    foreach (sent_before[prio]) sent_before[prio] = sent_count(prio);
    for (int i = 0; i < int'(PAUSE_CYCLES); i++) begin
      keep_backlogged();
      run(1);
    end
    ratio = real'(port_beats[0][0] - beats_before) * real'(DATA_W) / (real'(PAUSE_CYCLES) * LINE_BITS);
    $display(
        "port 0 while priority %0d is paused: %0.1f %% of line rate, %0d and %0d frames of priorities 5 and 0",
        PAUSED_PRIO, 100.0 * ratio, sent_count(5) - sent_before[5], sent_count(0) - sent_before[0]);
    if (ratio < PAUSED_LINE_SHARE) fail("port 0 fell below line rate behind the paused priority");
    if (sent_count(5) == sent_before[5] || sent_count(0) == sent_before[0])
      fail("a priority that was not paused did not leave");
    if (sent_count(PAUSED_PRIO) != sent_before[PAUSED_PRIO])
      fail("a frame of the paused priority left");

    // the pause lifts and the paused queue drains in its order
    pause_in[0][PAUSED_PRIO] = 1'b0;
    pause_fixed = 1'b0;
    drain();
    if (sent_count(PAUSED_PRIO) != 24) fail("the paused queue did not drain");
    line_rate = 1'b0;
    if (gaps != 0) fail("egress stalled inside a frame at line rate");
  endtask

  // copies of one lossless frame offered on every idle port in one cycle, the buffer taking
  // every read at once
  task automatic copies();
    int worst;
    int spread_worst;
    generate_traffic = 1'b0;
    disturb = 1'b0;
    line_rate = 1'b1;
    pause_in = '0;
    pause_fixed = 1'b1;
    read_always = 1'b1;
    worst = 0;
    spread_worst = 0;
    for (int round = 0; round < int'(COPY_ROUNDS); round++) begin
      frame_c copy_list[$];
      int offered;
      int first;
      int last;
      run($urandom_range(8));
      enqueue_copies(PAUSED_PRIO, (round % 4 == 0) ? 64 : $urandom_range(1600, 64));
      for (int p = 0; p < NUM_OUT; p++) copy_list.push_back(queues[p*NUM_PRIOS+PAUSED_PRIO][0]);
      offered = cycle;
      while (outstanding() != 0) run(1);
      first = copy_list[0].first_beat_cycle;
      last  = first;
      foreach (copy_list[i]) begin
        int latency = copy_list[i].first_beat_cycle - offered;
        if (copy_list[i].first_beat_cycle < first) first = copy_list[i].first_beat_cycle;
        if (copy_list[i].first_beat_cycle > last) last = copy_list[i].first_beat_cycle;
        if (latency > worst) worst = latency;
        if (copy_list[i].first_beat_cycle < 0 || latency > int'(COPY_LIMIT)) begin
          fail($sformatf(
               "copy %0d on port %0d of %0d bytes took %0d cycles to its first beat",
               copy_list[i].id,
               copy_list[i].port,
               copy_list[i].len,
               latency
               ));
        end
      end
      if (last - first > spread_worst) spread_worst = last - first;
    end
    $display(
        "copies to %0d ports: first beat at most %0d cycles after the offer, limit %0d, spread at most %0d cycles",
        NUM_OUT, worst, COPY_LIMIT, spread_worst);
    read_always = 1'b0;
    pause_fixed = 1'b0;
    line_rate   = 1'b0;
    if (gaps != 0) fail("egress stalled inside a frame at line rate");
  endtask

  function automatic void keep_backlogged();
    if (queues[5].size() < 3) enqueue(5);
    if (queues[0].size() < 3) enqueue(0);
  endfunction

  function automatic int sent_count(int queue);
    return sent_by_queue[queue];
  endfunction

  function automatic int outstanding();
    int count = 0;
    for (int p = 0; p < NUM_OUT; p++) count += unsent[p];
    for (int q = 0; q < int'(NQ); q++) count += queues[q].size();
    return count;
  endfunction

  // random masks on every port, changed while frames are held, with random sinks, pause,
  // flushes and disabled ports, then both streams at line rate
  task automatic preempt_random();
    generate_traffic = 1'b1;
    disturb = 1'b1;
    for (int i = 0; i < int'(RUN_CYCLES) / 250; i++) begin
      foreach (preempt_mask[q]) preempt_mask[q] = ($urandom_range(1) == 0);
      run(250);
    end
    drain();

    enqueue_percent = (NUM_OUT * LINE_BITS * 1000 * 9) / (8 * 652 * 10);
    disturb = 1'b0;
    line_rate = 1'b1;
    generate_traffic = 1'b1;
    foreach (preempt_mask[q]) preempt_mask[q] = (q % NUM_PRIOS < 4);
    run(LINE_RATE_CYCLES);
    drain();
    line_rate = 1'b0;
    $display("cycles with a gap inside a frame at line rate: %0d express, %0d preemptable", gaps,
             preempt_gaps);
    if (gaps != 0) fail("express egress stalled inside a frame at line rate");
    if (frames_returned == 0) fail("no frame was returned");
    if (PREEMPT_EN && (stream_frames[1] == 0 || stream_changes == 0 || switch_waits == 0))
      fail("no preemptable frame, stream change or wait for a change");
  endtask

  function automatic void keep_express();
    if (queues[5].size() < 3) enqueue(5);
    if (queues[4].size() < 3) enqueue(4);
  endfunction

  // the preemptable sink of port 0 stops with frames started and selected on it, and express
  // frames of the same port keep the line busy
  task automatic preempt_stall();
    int  beats_before;
    int  express_before;
    real ratio;
    generate_traffic = 1'b0;
    disturb = 1'b0;
    line_rate = 1'b1;
    pause_in = '0;
    pause_fixed = 1'b1;
    for (int q = 0; q < NUM_PRIOS; q++) preempt_mask[q] = (q < 4);

    sink_stop[0][1] = 1'b1;
    for (int i = 0; i < 24; i++) enqueue(1, $urandom_range(1600, 64));
    run(300);
    $display("port 0 preemptable stream: %0d frames selected or started and held", unsent[0]);
    if (PREEMPT_EN && unsent[0] == 0) fail("no frame waits on the stalled preemptable stream");

    for (int i = 0; i < 200; i++) begin
      keep_express();
      run(1);
    end
    beats_before   = port_beats[0][0];
    express_before = sent_count(5) + sent_count(4);
    for (int i = 0; i < int'(STALL_CYCLES); i++) begin
      keep_express();
      run(1);
    end
    ratio = real'(port_beats[0][0] - beats_before) * real'(DATA_W) / (real'(STALL_CYCLES) * LINE_BITS);
    $display(
        "port 0 express while its preemptable sink is stalled: %0.1f %% of line rate, %0d frames",
        100.0 * ratio, sent_count(5) + sent_count(4) - express_before);
    if (ratio < STALL_LINE_SHARE) fail("express fell below line rate behind the stalled stream");
    if (PREEMPT_EN && port_beats[0][1] != 0) fail("the stalled preemptable stream sent a beat");

    sink_stop[0][1] = 1'b0;
    pause_fixed = 1'b0;
    drain();
    if (sent_count(1) != 24) fail("the preemptable queue did not drain");
    line_rate = 1'b0;
    if (gaps != 0) fail("express egress stalled inside a frame at line rate");
  endtask

  task automatic finish();
    generate_traffic = 1'b0;
    disturb = 1'b0;
    run(4);
    if (outstanding() != 0) fail($sformatf("%0d frames never left", outstanding()));
    for (int q = 0; q < int'(NQ); q++) begin
      if (out_frames_sum[q] != ended_or_returned[q])
        fail($sformatf(
             "queue %0d: %0d frames counted out, %0d ended or returned",
             q,
             out_frames_sum[q],
             ended_or_returned[q]
             ));
    end
    if (open != '0) fail("a port reports an open frame after the drain");
    if (!open_seen) fail("no port ever reported an open frame");
    $display(
        "frames sent %0d on express and %0d on preemptable, %0d stream changes, %0d queue-cycles waiting for one",
        stream_frames[0], stream_frames[1], stream_changes, switch_waits);
    if (reads.size() != 0 || released.size() != 0) fail("reads left over");
    if (free_ptrs.size() != int'(NUM_CELLS))
      fail($sformatf("%0d cells not released", int'(NUM_CELLS) - free_ptrs.size()));
    $display("frames sent %0d, returned %0d, flushed in queue %0d, cells released %0d",
             frames_sent, frames_returned, frames_flushed, cells_released);
    $display(
        "selection to first beat on an idle port: lossless at most %0d, lossy at most %0d cycles (%0d frames)",
        idle_lossless_max, idle_lossy_max, idle_count);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    next_id = 0;
    start_now = int'($urandom);
    last_due = 0;
    chain_pending = -1;
    held_read = 1'b0;
    flushed_queue = -1;
    idle_lossless_max = 0;
    idle_lossy_max = 0;
    idle_count = 0;
    gaps = 0;
    disturb = 1'b0;
    line_rate = 1'b0;
    for (int c = 0; c < int'(NUM_CELLS); c++) free_ptrs.push_back(lub_ptr_t'(c));
    free_ptrs.shuffle();
    foreach (last_started[q]) last_started[q] = -1;
    foreach (sent_by_queue[q]) sent_by_queue[q] = 0;
    pause_fixed = 1'b0;
    read_always = 1'b0;
    selected_before = '{default: '{default: 0}};
    for (int p = 0; p < NUM_OUT; p++) begin
      for (int st = 0; st < NUM_STREAMS; st++) begin
        below_before[p][st] = 1'b0;
        pending_before[p][st] = 0;
        sink_stop[p][st] = 1'b0;
        port_beats[p][st] = 0;
        beat_index[p][st] = 0;
        mid_frame[p][st] = 1'b0;
        sink_credit[p][st] = 0;
        pending_beats[p][st] = 0;
      end
      unsent[p] = 0;
      enable_at[p] = 0;
    end
    for (int q = 0; q < int'(NQ); q++) begin
      preempt_mask[q] = 1'b0;
      cur_stream[q] = 0;
      taken_before[q] = 1'b0;
      held_frames[q] = '{default: 0};
      out_frames_sum[q] = 0;
      ended_or_returned[q] = 0;
      last_first_beat[q] = -1;
    end
    busy_seen = '0;
    stream_changes = 0;
    switch_waits = 0;
    stream_frames = '{default: 0};
    open_seen = 1'b0;
    preempt_gaps = 0;
    flush_wanted = 1'b0;
    foreach (strict_queue[prio]) strict_queue[prio] = (prio >= 6);
    enqueue_percent = (NUM_OUT * KEEP_W * 1000 * 12) / (700 * 10);

    rst_n = 1'b0;
    init_done = 1'b0;
    now = '0;
    sel_valid = '0;
    sel_prio = '0;
    sel_strict = '0;
    sel_stream = '{default: STREAM_EXPRESS};
    head = '0;
    chain_rd_data = '0;
    rd_ready = 1'b0;
    rdata_valid = 1'b0;
    rdata_tag = '0;
    rdata = '0;
    pause_in = '0;
    pause = '0;
    port_enable = '1;
    enable_before = '1;
    pause_before = '0;
    flush_valid = 1'b0;
    flush_queue = '0;
    m_tready = '0;
    pm_tready = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    generate_traffic = 1'b0;
    run(20);
    init_done = 1'b1;

    if ($test$plusargs("PAUSED_PRIORITY")) begin
      paused_priority();
      finish();
    end
    if ($test$plusargs("COPIES")) begin
      copies();
      finish();
    end
    if ($test$plusargs("PREEMPT_RANDOM")) begin
      preempt_random();
      finish();
    end
    if ($test$plusargs("PREEMPT_STALL")) begin
      preempt_stall();
      finish();
    end

    // random sinks, pause, flushes and disabled ports
    generate_traffic = 1'b1;
    disturb = 1'b1;
    run(RUN_CYCLES);
    drain();

    // sinks at line rate and offered load just below it: no gap inside a frame
    enqueue_percent = (NUM_OUT * LINE_BITS * 1000 * 9) / (8 * 652 * 10);
    disturb = 1'b0;
    line_rate = 1'b1;
    generate_traffic = 1'b1;
    run(LINE_RATE_CYCLES);
    drain();
    line_rate = 1'b0;
    $display("cycles with a gap inside a frame at line rate: %0d", gaps);
    if (gaps != 0) fail("egress stalled inside a frame at line rate");

    if (frames_returned == 0) fail("no frame was returned");
    finish();
  end

endmodule
