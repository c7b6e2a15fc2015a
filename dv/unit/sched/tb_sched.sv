module tb_sched
  import lub_pkg::*;
#(
    parameter bit SHAPER_EN  = 1'b1,
    parameter bit PREEMPT_EN = 1'b1
);

  localparam int unsigned MAX_CYCLES = 250000;
  localparam longint ONE = 64'sd1 << RATE_FRAC_W;

  // reference model of one port scheduler, in plain integers
  class sched_model;
    bit shaper_en;
    bit preempt_en;

    bit head_valid[NUM_PRIOS];
    int head_len[NUM_PRIOS];
    int frames[NUM_PRIOS];
    bit pause[NUM_PRIOS];
    bit queue_enable[NUM_PRIOS];
    bit port_enable;
    bit strict[NUM_PRIOS];
    int quantum[NUM_PRIOS];
    longint queue_rate[NUM_PRIOS];
    longint queue_burst[NUM_PRIOS];
    longint port_rate;
    longint port_burst;
    int overhead;
    bit lookahead[NUM_STREAMS];
    bit active;
    bit mask[NUM_PRIOS];
    bit busy[NUM_PRIOS][NUM_STREAMS];

    longint deficit[NUM_PRIOS];
    int last_served[NUM_STREAMS];
    int stream[NUM_PRIOS];
    bit taken_before[NUM_PRIOS];
    longint queue_tokens[NUM_PRIOS];
    longint port_tokens;
    bit port_charge;
    longint port_cost;

    bit backlogged[NUM_PRIOS];
    bit eligible[NUM_PRIOS];
    int strict_idx;
    int drr_idx[NUM_STREAMS];
    bit valid;
    int prio;
    bit is_strict;
    int sel_stream;

    function new(bit shaper_en, bit preempt_en);
      this.shaper_en  = shaper_en;
      this.preempt_en = preempt_en;
      reset();
    endfunction

    // the stream a queue is configured for
    function int wanted(int q);
      return (preempt_en && active && mask[q] && !strict[q]) ? 1 : 0;
    endfunction

    function void reset();
      foreach (deficit[q]) begin
        deficit[q] = 0;
        queue_tokens[q] = 0;
        stream[q] = 0;
        taken_before[q] = 0;
      end
      foreach (last_served[s]) last_served[s] = 0;
      port_tokens = 0;
      port_charge = 0;
      port_cost   = 0;
    endfunction

    // a queue holding frames takes part even while its head is not valid
    function void predict();
      foreach (eligible[q]) begin
        backlogged[q] = frames[q] != 0 || head_valid[q];
        eligible[q]   = backlogged[q] && !pause[q] && queue_enable[q] && port_enable;
        if (shaper_en && (queue_tokens[q] < 0 || port_tokens < 0)) eligible[q] = 0;
        // a queue waiting to change its stream is not eligible
        if (stream[q] != wanted(q)) eligible[q] = 0;
      end
      strict_idx = -1;
      for (int q = NUM_PRIOS - 1; q >= 0; q--) begin
        if (eligible[q] && strict[q]) begin
          strict_idx = q;
          break;
        end
      end
      // nothing else while the top strict queue waits for its head
      foreach (drr_idx[s]) begin
        drr_idx[s] = -1;
        for (int k = 0; k < NUM_PRIOS && strict_idx < 0; k++) begin
          int q = (last_served[s] + k) % NUM_PRIOS;
          if (eligible[q] && !strict[q] && deficit[q] > 0 && head_valid[q] && stream[q] == s) begin
            drr_idx[s] = q;
            break;
          end
        end
      end
      begin
        bit strict_go = strict_idx >= 0 && head_valid[strict_idx];
        bit express_go = drr_idx[0] >= 0 && lookahead[0];
        bit preempt_go = drr_idx[1] >= 0 && lookahead[1] && !express_go;
        valid = strict_go || express_go || preempt_go;
        is_strict = (strict_idx >= 0);
        sel_stream = preempt_go ? 1 : 0;
        prio = is_strict ? strict_idx : preempt_go ? drr_idx[1] : drr_idx[0];
      end
    endfunction

    function longint bucket(longint tokens, longint rate, longint burst, bit charge, longint cost);
      longint filled;
      if (rate == 0) return 0;
      filled = tokens + rate;
      if (filled > burst * ONE) filled = burst * ONE;
      if (charge) filled -= cost * ONE;
      return filled;
    endfunction

    // refills for backlogged queues only; idle and strict queues keep no deficit
    // each stream refills its own queues
    function void update(bit take);
      bit candidates[NUM_STREAMS] = '{default: 0};
      bit credit[NUM_STREAMS] = '{default: 0};
      foreach (eligible[q]) begin
        if (eligible[q] && !strict[q]) begin
          candidates[stream[q]] = 1;
          if (deficit[q] > 0) credit[stream[q]] = 1;
        end
      end
      foreach (deficit[q]) begin
        if (!backlogged[q] || strict[q]) begin
          deficit[q] = 0;
        end else if (take && !is_strict && prio == q) begin
          deficit[q] -= head_len[q];
        end else if (candidates[stream[q]] && !credit[stream[q]] && deficit[q] <= 0) begin
          deficit[q] += quantum[q];
        end
      end
      if (take && !is_strict) last_served[sel_stream] = prio;

      // The busy bits come from the read engine two cycles after the selection, so a queue
      // taken in the cycle before is taken as busy too.
      foreach (stream[q]) begin
        if (!busy[q][stream[q]] && !taken_before[q]) stream[q] = wanted(q);
        taken_before[q] = take && prio == q;
      end
      if (shaper_en) begin
        foreach (queue_tokens[q]) begin
          queue_tokens[q] = bucket(
              queue_tokens[q],
              queue_rate[q],
              queue_burst[q],
              take && prio == q,
              head_len[q] + overhead
          );
        end
        port_tokens = bucket(port_tokens, port_rate, port_burst, port_charge, port_cost);
        port_charge = take;
        if (take) port_cost = head_len[prio] + overhead;
      end
    endfunction
  endclass

  logic                                              clk;
  logic                                              rst_n;
  logic           [  NUM_PRIOS-1:0]                  head_valid;
  logic           [  NUM_PRIOS-1:0][FRAME_LEN_W-1:0] head_len;
  logic           [  NUM_PRIOS-1:0][           15:0] queue_frames;
  logic           [  NUM_PRIOS-1:0]                  pause;
  logic           [  NUM_PRIOS-1:0]                  queue_enable;
  logic                                              port_enable;
  lub_queue_cfg_t [  NUM_PRIOS-1:0]                  queue_cfg;
  lub_port_cfg_t                                     port_cfg;
  logic                                              sel_valid;
  logic           [     PRIO_W-1:0]                  sel_prio;
  logic                                              sel_strict;
  lub_stream_e                                       sel_stream;
  logic                                              sel_ready;
  logic           [NUM_STREAMS-1:0]                  lookahead_ok;
  logic           [  NUM_PRIOS-1:0][NUM_STREAMS-1:0] queue_busy;

  lub_sched #(
      .SHAPER_EN (SHAPER_EN),
      .PREEMPT_EN(PREEMPT_EN)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .head_valid_i  (head_valid),
      .head_len_i    (head_len),
      .queue_frames_i(queue_frames),
      .pause_i       (pause),
      .queue_enable_i(queue_enable),
      .port_enable_i (port_enable),
      .queue_cfg_i   (queue_cfg),
      .port_cfg_i    (port_cfg),
      .sel_valid_o   (sel_valid),
      .sel_prio_o    (sel_prio),
      .sel_strict_o  (sel_strict),
      .sel_stream_o  (sel_stream),
      .sel_ready_i   (sel_ready),
      .queue_busy_i  (queue_busy),
      .lookahead_ok_i(lookahead_ok)
  );

  sched_model model;

  // traffic settings of the running phase; a backlog of -1 never runs out
  int backlog[NUM_PRIOS];
  int gap[NUM_PRIOS];
  int min_len;
  int max_len;
  int ready_percent;
  int lookahead_percent;
  int pause_percent;
  int empty_percent;
  int gap_max;
  int arrival_rate;
  bit check_strict;
  int taken_prios[$];

  // frames selected and not yet ended per queue and stream, as the read engine holds them, and
  // the busy bits it reports two cycles after a selection
  int outstanding[NUM_PRIOS][NUM_STREAMS];
  logic [NUM_PRIOS-1:0][NUM_STREAMS-1:0] busy_next;
  int end_percent;
  bit preempt_stall;
  int stream_selections[NUM_STREAMS];
  int strict_selections;
  int stream_changes;
  int wait_cycles;

  // measurements
  longint served_bytes[NUM_PRIOS];
  longint wire_bytes[NUM_PRIOS];
  longint cycles;
  int errors;
  int selections;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    #(MAX_CYCLES * 10);
    $error("watchdog: the test did not finish in %0d cycles", MAX_CYCLES);
    $finish;
  end

  function automatic int draw_len();
    return $urandom_range(max_len, min_len);
  endfunction

  // model inputs from the signals of this cycle
  function automatic void load_model();
    foreach (model.head_valid[q]) begin
      model.head_valid[q] = head_valid[q];
      model.head_len[q] = int'(head_len[q]);
      model.frames[q] = int'(queue_frames[q]);
      model.pause[q] = pause[q];
      model.queue_enable[q] = queue_enable[q];
      model.strict[q] = queue_cfg[q].strict;
      model.quantum[q] = int'(queue_cfg[q].quantum);
      model.queue_rate[q] = longint'(queue_cfg[q].shaper_rate);
      model.queue_burst[q] = longint'(queue_cfg[q].shaper_burst);
    end
    model.port_enable = port_enable;
    model.port_rate = longint'(port_cfg.shaper_rate);
    model.port_burst = longint'(port_cfg.shaper_burst);
    model.overhead = int'(port_cfg.wire_overhead);
    model.active = port_cfg.preempt_active;
    foreach (model.lookahead[s]) model.lookahead[s] = lookahead_ok[s];
    foreach (model.mask[q]) begin
      model.mask[q] = port_cfg.preempt_mask[q];
      for (int s = 0; s < NUM_STREAMS; s++) model.busy[q][s] = queue_busy[q][s];
    end
  endfunction

  // one clock cycle: compare with the model, answer, advance
  task automatic step();
    bit take;
    int strict_top;

    #1;
    load_model();
    model.predict();
    if (sel_valid !== model.valid || (model.valid && (sel_prio !== PRIO_W'(model.prio)
        || sel_strict !== model.is_strict || int'(sel_stream) != model.sel_stream))) begin
      errors++;
      if (errors <= 10) begin
        $error("cycle %0d: selection %b/%0d/%b/%0d, model %b/%0d/%b/%0d", cycles, sel_valid,
               sel_prio, sel_strict, sel_stream, model.valid, model.prio, model.is_strict,
               model.sel_stream);
      end
    end

    // properties that need no model
    if (sel_valid && pause[sel_prio]) begin
      errors++;
      $error("cycle %0d: paused priority %0d selected", cycles, sel_prio);
    end
    // the highest backlogged strict queue or nothing, also while its head is briefly invalid
    if (check_strict) begin
      strict_top = -1;
      for (int q = 0; q < NUM_PRIOS; q++) begin
        if ((queue_frames[q] != 0 || head_valid[q]) && !pause[q] && queue_enable[q] && port_enable
            && queue_cfg[q].strict) begin
          strict_top = q;
        end
      end
      if (strict_top >= 0 && sel_valid && !(sel_strict && sel_prio == PRIO_W'(strict_top))) begin
        errors++;
        if (errors <= 10) begin
          $error("cycle %0d: priority %0d selected while strict priority %0d is backlogged",
                 cycles, sel_prio, strict_top);
        end
      end
      if (strict_top >= 0 && head_valid[strict_top] && !sel_valid) begin
        errors++;
        if (errors <= 10) begin
          $error("cycle %0d: strict priority %0d not selected", cycles, strict_top);
        end
      end
    end

    // stream rules, from the frames the engine holds
    for (int q = 0; q < NUM_PRIOS; q++) begin
      if (outstanding[q][0] != 0 && outstanding[q][1] != 0) begin
        errors++;
        $error("cycle %0d: queue %0d holds frames on both streams", cycles, q);
      end
    end
    if (sel_valid && sel_strict && sel_stream != STREAM_EXPRESS) begin
      errors++;
      $error("cycle %0d: strict priority %0d selected on the preemptable stream", cycles, sel_prio);
    end
    if (sel_valid && !PREEMPT_EN && sel_stream != STREAM_EXPRESS) begin
      errors++;
      $error("cycle %0d: preemptable selection in a build without preemption", cycles);
    end
    if (sel_valid && outstanding[sel_prio][1-int'(sel_stream)] != 0) begin
      errors++;
      $error("cycle %0d: priority %0d selected on stream %0d while it holds frames on the other",
             cycles, sel_prio, sel_stream);
    end
    for (int q = 0; q < NUM_PRIOS; q++) begin
      if (model.stream[q] != model.wanted(q) && model.backlogged[q]) wait_cycles++;
    end

    sel_ready = sel_valid && ($urandom_range(99) < ready_percent);
    take = sel_valid && sel_ready;
    #1;
    @(posedge clk);
    begin
      int prior_stream[NUM_PRIOS];
      foreach (prior_stream[q]) prior_stream[q] = model.stream[q];
      model.update(take);
      foreach (prior_stream[q]) if (prior_stream[q] != model.stream[q]) stream_changes++;
    end
    cycles++;

    // frames selected and ended in this cycle
    if (take) begin
      outstanding[sel_prio][int'(sel_stream)]++;
      stream_selections[int'(sel_stream)]++;
      if (sel_strict) strict_selections++;
    end
    for (int q = 0; q < NUM_PRIOS; q++) begin
      for (int st = 0; st < NUM_STREAMS; st++) begin
        if (outstanding[q][st] != 0 && !(st == 1 && preempt_stall) && $urandom_range(
                99
            ) < end_percent) begin
          outstanding[q][st]--;
        end
      end
    end

    if (take) begin
      selections++;
      taken_prios.push_back(int'(sel_prio));
      served_bytes[sel_prio] += longint'(head_len[sel_prio]);
      wire_bytes[sel_prio] += longint'(head_len[sel_prio]) + longint'(port_cfg.wire_overhead);
      if (backlog[sel_prio] > 0) backlog[sel_prio]--;
    end
    #1;

    // busy bits registered in the engine
    queue_busy = busy_next;
    for (int q = 0; q < NUM_PRIOS; q++) begin
      for (int st = 0; st < NUM_STREAMS; st++) busy_next[q][st] = (outstanding[q][st] != 0);
    end

    // heads, frame counts and controls for the next cycle; a head lags a pop by up to gap_max
    for (int q = 0; q < NUM_PRIOS; q++) begin
      if (take && sel_prio == PRIO_W'(q)) begin
        head_len[q] = FRAME_LEN_W'(draw_len());
        gap[q] = $urandom_range(gap_max);
      end else if (gap[q] > 0) begin
        gap[q]--;
      end
      if (backlog[q] >= 0 && backlog[q] < 60000 && $urandom_range(999) < arrival_rate) begin
        if (backlog[q] == 0) gap[q] = $urandom_range(gap_max);
        backlog[q]++;
      end
      if (backlog[q] < 0) begin
        queue_frames[q] = 16'($urandom_range(65535, 1));
      end else begin
        queue_frames[q] = 16'(backlog[q]);
      end
      head_valid[q] = (backlog[q] != 0) && (gap[q] == 0) && ($urandom_range(99) >= empty_percent);
      if ($urandom_range(999) < pause_percent) begin
        pause[q] = ~pause[q];
      end
    end
    lookahead_ok[0] = ($urandom_range(99) < lookahead_percent);
    lookahead_ok[1] = ($urandom_range(99) < lookahead_percent) && !preempt_stall;
  endtask

  task automatic clear_counts();
    foreach (served_bytes[q]) begin
      served_bytes[q] = 0;
      wire_bytes[q]   = 0;
    end
    cycles = 0;
    selections = 0;
    taken_prios.delete();
    stream_selections = '{default: 0};
    strict_selections = 0;
    stream_changes = 0;
    wait_cycles = 0;
  endtask

  // every queue backlogged for good, heads present unless dropped at random
  function automatic void set_traffic(int min_bytes, int max_bytes, int ready, int lookahead,
                                      int pause_rate, int empty);
    min_len = min_bytes;
    max_len = max_bytes;
    ready_percent = ready;
    lookahead_percent = lookahead;
    pause_percent = pause_rate;
    empty_percent = empty;
    gap_max = 0;
    arrival_rate = 0;
    foreach (backlog[q]) begin
      backlog[q]  = -1;
      gap[q]      = 0;
      head_len[q] = FRAME_LEN_W'(draw_len());
    end
    pause = '0;
  endfunction

  // head gaps after pops, finite backlogs and arrivals
  function automatic void set_backlog(int depth, int gaps, int arrivals);
    gap_max = gaps;
    arrival_rate = arrivals;
    foreach (backlog[q]) backlog[q] = depth;
  endfunction

  function automatic void check_share(string what, int q, real measured, real expected);
    real ratio = measured / expected;
    $display("%s queue %0d: measured %0.4f, expected %0.4f, ratio %0.4f", what, q, measured,
             expected, ratio);
    if (ratio < 0.98 || ratio > 1.02) begin
      errors++;
      $error("%s of queue %0d off by more than 2 %%", what, q);
    end
  endfunction

  // byte shares against the quanta, among the queues of a set
  function automatic void check_byte_shares(string what, int quanta[NUM_PRIOS],
                                            bit [NUM_PRIOS-1:0] set = '1);
    longint total = 0;
    longint quantum_sum = 0;
    foreach (quanta[q]) begin
      if (!set[q]) continue;
      total += served_bytes[q];
      quantum_sum += quanta[q];
    end
    for (int q = 0; q < NUM_PRIOS; q++) begin
      if (!set[q]) continue;
      check_share(what, q, real'(served_bytes[q]) / real'(total),
                  real'(quanta[q]) / real'(quantum_sum));
    end
  endfunction

  // preloaded behind pause, then released: higher strict queues first, round robin last
  task automatic strict_order_round(int round);
    int counts[NUM_PRIOS];
    int expected[$];
    int wrong;
    string order;

    set_traffic(64, 1518, $urandom_range(100, 50), $urandom_range(100, 50), 0, $urandom_range(40));
    set_backlog(0, $urandom_range(3), 0);
    for (int q = 0; q < NUM_PRIOS; q++) begin
      counts[q]  = queue_cfg[q].strict ? $urandom_range(8, 1) : 0;
      backlog[q] = queue_cfg[q].strict ? counts[q] : ((q < 4) ? -1 : 0);
    end
    pause = '1;
    clear_counts();
    repeat (50) step();
    if (selections != 0) begin
      errors++;
      $error("order round %0d: %0d selections while every priority was paused", round, selections);
    end

    pause = '0;
    clear_counts();
    repeat (400) step();
    for (int q = NUM_PRIOS - 1; q >= 0; q--) begin
      repeat (counts[q]) expected.push_back(q);
    end
    wrong = 0;
    order = "";
    foreach (expected[i]) begin
      if (i >= taken_prios.size()) begin
        wrong++;
      end else begin
        if (taken_prios[i] != expected[i]) wrong++;
        order = {order, $sformatf(" %0d", taken_prios[i])};
      end
    end
    if (wrong != 0 || taken_prios.size() <= expected.size()) begin
      errors++;
      $error("order round %0d: strict frames out of order:%s", round, order);
    end
  endtask

  task automatic report();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  endtask

  function automatic void stream_counts(string what);
    $display(
        "%s: %0d express and %0d preemptable selections (%0d strict) in %0d cycles, %0d stream changes, %0d queue-cycles waiting for a change",
        what, stream_selections[0], stream_selections[1], strict_selections, cycles,
        stream_changes, wait_cycles);
  endfunction

  // priorities 0 to 3 preemptable, 4 to 7 express, every queue backlogged
  task automatic preempt_shares(int quanta[NUM_PRIOS]);
    for (int q = 0; q < NUM_PRIOS; q++) begin
      queue_cfg[q].strict  = 1'b0;
      queue_cfg[q].quantum = QUANTUM_W'(quanta[q]);
    end
    port_cfg.preempt_active = 1'b1;
    port_cfg.preempt_mask = 8'h0f;
    end_percent = 20;
    set_traffic(64, 2000, 85, 60, 0, 0);
    repeat (200) step();
    clear_counts();
    repeat (40000) step();
    stream_counts("stream shares");
    if (PREEMPT_EN) begin
      check_byte_shares("express byte share", quanta, 8'hf0);
      check_byte_shares("preemptable byte share", quanta, 8'h0f);
      if (stream_selections[1] == 0) begin
        errors++;
        $error("no preemptable selection");
      end
    end else begin
      check_byte_shares("byte share", quanta);
      if (stream_selections[1] != 0) begin
        errors++;
        $error("preemptable selections in a build without preemption");
      end
    end

    // the same with head gaps and pause
    set_traffic(64, 2000, 85, 60, 10, 20);
    set_backlog(-1, 2, 0);
    clear_counts();
    repeat (5000) step();
    stream_counts("stream shares with gaps and pause");
  endtask

  // the preemptable sink stops: its frames never end and its look-ahead stays closed, and the
  // express queues keep their shares and their selections
  task automatic preempt_stall_phase(int quanta[NUM_PRIOS]);
    int express_before;
    for (int q = 0; q < NUM_PRIOS; q++) begin
      queue_cfg[q].strict  = 1'b0;
      queue_cfg[q].quantum = QUANTUM_W'(quanta[q]);
    end
    port_cfg.preempt_active = 1'b1;
    port_cfg.preempt_mask = 8'h55;
    end_percent = 20;
    set_traffic(64, 2000, 85, 70, 0, 0);
    repeat (500) step();
    clear_counts();
    repeat (10000) step();
    stream_counts("before the stall");
    express_before = stream_selections[0];

    preempt_stall  = 1'b1;
    repeat (200) step();
    clear_counts();
    repeat (20000) step();
    stream_counts("preemptable sink stalled");
    check_byte_shares("express byte share, preemptable sink stalled", quanta, 8'haa);
    if (PREEMPT_EN && stream_selections[1] != 0) begin
      errors++;
      $error("preemptable selections while its look-ahead is closed");
    end
    // express is served as often as before, since it never waited for the preemptable stream
    if (PREEMPT_EN && real'(stream_selections[0]) < 1.9 * real'(express_before)) begin
      errors++;
      $error("express selections fell while the preemptable sink was stalled");
    end
    preempt_stall = 1'b0;
    repeat (2000) step();
  endtask

  // masks, the active bit and strict bits changed at random while frames are held on either
  // stream; the model follows the rules and every selection is checked against it
  task automatic preempt_switch();
    for (int q = 0; q < NUM_PRIOS; q++) begin
      queue_cfg[q].quantum = QUANTUM_W'($urandom_range(4000, 64));
    end
    set_traffic(64, 1518, 80, 70, 10, 20);
    set_backlog(-1, 2, 0);
    clear_counts();
    for (int i = 0; i < 30000; i++) begin
      if (i % 97 == 0) begin
        port_cfg.preempt_mask = NUM_PRIOS'($urandom);
        port_cfg.preempt_active = ($urandom_range(3) != 0);
        end_percent = $urandom_range(30, 2);
      end
      if (i % 331 == 0) begin
        for (int q = 0; q < NUM_PRIOS; q++) queue_cfg[q].strict = ($urandom_range(4) == 0);
      end
      if (i % 1009 == 0) preempt_stall = ($urandom_range(3) == 0);
      if (i == 15000) set_backlog(2, 3, 40);
      step();
    end
    preempt_stall = 1'b0;
    stream_counts("stream changes");
    if (PREEMPT_EN && (stream_changes < 50 || wait_cycles == 0 || stream_selections[1] == 0)) begin
      errors++;
      $error("too few stream changes or waits to check the rule");
    end
    if (!PREEMPT_EN && (stream_changes != 0 || stream_selections[1] != 0)) begin
      errors++;
      $error("a queue left the express stream in a build without preemption");
    end
  endtask

  // every priority masked, the upper three strict: those stay on express and go first
  task automatic preempt_strict();
    for (int q = 0; q < NUM_PRIOS; q++) begin
      queue_cfg[q].strict  = (q >= 5);
      queue_cfg[q].quantum = QUANTUM_W'(1500 + 300 * q);
    end
    port_cfg.preempt_active = 1'b1;
    port_cfg.preempt_mask = '1;
    end_percent = 15;
    check_strict = 1'b1;
    set_traffic(64, 1518, 75, 70, 20, 20);
    set_backlog(-1, 2, 0);
    clear_counts();
    for (int i = 0; i < 20000; i++) begin
      if (i == 10000) set_backlog(2, 2, 40);
      step();
    end
    check_strict = 1'b0;
    stream_counts("strict on express");
    if (strict_selections == 0 || (PREEMPT_EN && stream_selections[1] == 0)) begin
      errors++;
      $error("no strict or no preemptable selection to check");
    end
  endtask

  initial begin
    int quanta[NUM_PRIOS];
    longint total;

    quanta = '{1500, 3000, 4500, 6000, 2000, 2500, 9000, 1024};

    model = new(SHAPER_EN, PREEMPT_EN);
    errors = 0;
    check_strict = 1'b0;
    rst_n = 1'b0;
    sel_ready = 1'b0;
    lookahead_ok = '1;
    queue_busy = '0;
    busy_next = '0;
    outstanding = '{default: '{default: 0}};
    end_percent = 100;
    preempt_stall = 1'b0;
    port_enable = 1'b1;
    queue_enable = '1;
    head_valid = '0;
    head_len = '0;
    queue_frames = '0;
    pause = '0;
    port_cfg = port_cfg_reset();
    for (int q = 0; q < NUM_PRIOS; q++) begin
      queue_cfg[q] = queue_cfg_reset();
    end
    set_traffic(64, 1518, 100, 100, 0, 0);
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    model.reset();

    if ($test$plusargs("PREEMPT_SHARES")) preempt_shares(quanta);
    if ($test$plusargs("PREEMPT_STALL")) preempt_stall_phase(quanta);
    if ($test$plusargs("PREEMPT_SWITCH")) preempt_switch();
    if ($test$plusargs("PREEMPT_STRICT")) preempt_strict();
    if ($test$plusargs(
            "PREEMPT_SHARES"
        ) || $test$plusargs(
            "PREEMPT_STALL"
        ) || $test$plusargs(
            "PREEMPT_SWITCH"
        ) || $test$plusargs(
            "PREEMPT_STRICT"
        )) begin
      report();
    end

    // strict priority with pause, disables and random quanta
    for (int q = 0; q < NUM_PRIOS; q++) begin
      queue_cfg[q].strict  = (q >= 5);
      queue_cfg[q].quantum = QUANTUM_W'($urandom_range(4000, 64));
    end
    set_traffic(64, 9216, 70, 60, 20, 30);
    set_backlog(-1, 2, 0);
    check_strict = 1'b1;
    clear_counts();
    for (int i = 0; i < 8000; i++) begin
      if (i % 500 == 0) begin
        queue_enable = NUM_PRIOS'($urandom) | 8'h81;
        port_enable  = (i % 1500 != 1000);
      end
      // queues that run empty and fill again
      if (i == 4000) set_backlog(2, 2, 40);
      step();
    end
    $display("strict phase: %0d selections in %0d cycles", selections, cycles);
    queue_enable = '1;
    port_enable  = 1'b1;

    // strict order after a paused preload
    for (int q = 0; q < NUM_PRIOS; q++) begin
      queue_cfg[q].strict  = (q >= 5);
      queue_cfg[q].quantum = QUANTUM_W'(quanta[q]);
    end
    for (int r = 0; r < 30; r++) begin
      strict_order_round(r);
    end
    check_strict = 1'b0;

    // deficit round robin shares against the quanta
    for (int q = 0; q < NUM_PRIOS; q++) begin
      queue_cfg[q].strict  = 1'b0;
      queue_cfg[q].quantum = QUANTUM_W'(quanta[q]);
    end
    set_traffic(64, 2000, 85, 90, 0, 0);
    repeat (200) step();
    clear_counts();
    repeat (25000) step();
    check_byte_shares("byte share", quanta);

    // the same shares with head gaps
    set_traffic(64, 2000, 85, 90, 0, 30);
    set_backlog(-1, 2, 0);
    repeat (200) step();
    clear_counts();
    repeat (25000) step();
    check_byte_shares("byte share with head gaps", quanta);

    // paused priorities under deficit round robin
    set_traffic(64, 1518, 80, 80, 60, 10);
    set_backlog(-1, 2, 0);
    clear_counts();
    repeat (3000) step();
    $display("pause phase: %0d selections in %0d cycles", selections, cycles);

    // queues that run empty and fill again under deficit round robin
    set_traffic(64, 1518, 90, 90, 20, 10);
    set_backlog(1, 2, 25);
    clear_counts();
    repeat (6000) step();
    $display("idle phase: %0d selections in %0d cycles", selections, cycles);

    if (SHAPER_EN) begin
      // queue shapers, one of them on a strict queue
      queue_cfg[2].shaper_rate = RATE_W'(2 * ONE + ONE / 4);
      queue_cfg[5].shaper_rate = RATE_W'(ONE + ONE / 3);
      queue_cfg[5].strict = 1'b1;
      queue_cfg[2].shaper_burst = BURST_W'(1200);
      queue_cfg[5].shaper_burst = BURST_W'(1200);
      set_traffic(64, 256, 90, 90, 0, 0);
      repeat (300) step();
      clear_counts();
      repeat (40000) step();
      check_share("queue shaper rate", 2, real'(wire_bytes[2]) / real'(cycles), 2.25);
      check_share("queue shaper rate", 5, real'(wire_bytes[5]) / real'(cycles),
                  real'(ONE + ONE / 3) / real'(ONE));

      // port shaper over all queues, with one queue shaper below it
      queue_cfg[5].shaper_rate = '0;
      queue_cfg[5].strict = 1'b0;
      port_cfg.shaper_rate = RATE_W'(7 * ONE + ONE / 2);
      port_cfg.wire_overhead = 8'd24;
      set_traffic(64, 512, 90, 90, 0, 0);
      repeat (300) step();
      clear_counts();
      repeat (20000) step();
      total = 0;
      foreach (wire_bytes[q]) total += wire_bytes[q];
      check_share("port shaper rate", 0, real'(total) / real'(cycles), 7.5);

      // buckets filled to their bursts while idle, then emptied by a backlog
      queue_cfg[2].shaper_burst = BURST_W'(900);
      port_cfg.shaper_burst = BURST_W'(1500);
      set_traffic(64, 300, 90, 90, 0, 0);
      for (int i = 0; i < 3000; i++) begin
        if (i % 1000 == 0) backlog = '{default: 0};
        if (i % 1000 == 600) backlog = '{default: -1};
        step();
      end

      // shapers switched off and on again, with pause and a small burst
      port_cfg.shaper_burst = BURST_W'(600);
      set_traffic(64, 1518, 70, 70, 30, 20);
      for (int i = 0; i < 3000; i++) begin
        if (i % 700 == 0) begin
          port_cfg.shaper_rate = (i % 1400 == 0) ? '0 : RATE_W'(3 * ONE);
        end
        step();
      end
    end

    report();
  end

endmodule
