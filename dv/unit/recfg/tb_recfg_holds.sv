module tb_recfg_holds;
  import lub_pkg::*;

  localparam int unsigned MAX_CYCLES = 20000;
  localparam int unsigned CHECK_TIMEOUT = 200;
  localparam int unsigned RELEASE_CYCLES = 6;

  typedef struct {
    bit pcp;
    lub_flow_key_t key;
    bit old_valid;
    lub_dest_t old_dest;
    bit new_valid;
    lub_dest_t new_dest;
  } row_t;

  // a hold as the test expects it: its key, new queue or group and class, and a fence per old
  // queue
  typedef struct {
    bit pcp;
    lub_flow_key_t key;
    bit new_mcast;
    int new_queue;
    int new_group;
    int new_cls;
    int fence[int];
    bit released;
  } hold_t;

  logic clk;
  logic rst_n;
  logic start;
  logic done;
  logic remap_full;
  logic hold_pending;
  logic accept;
  logic refuse;
  lub_epoch_t accept_epoch;
  logic drain;
  logic [STAGE_LOG_W:0] log_count;
  logic [STAGE_LOG_W-1:0] log_rd_idx;
  logic log_rd_pcp;
  lub_flow_key_t log_rd_key;
  lub_dest_t log_rd_old;
  lub_dest_t log_rd_new;
  logic log_rd_old_valid;
  logic log_rd_new_valid;
  lub_mc_groups_t groups;
  logic [NUM_QUEUES-1:0][15:0] enq_frames;
  logic [NUM_QUEUES-1:0][15:0] out_frames;
  lub_hold_t [NUM_DIRS-1:0][NUM_HOLDS-1:0] hold;
  logic [NUM_DIRS-1:0][NUM_HOLDS-1:0] hold_release;
  logic [NUM_DIRS-1:0][NUM_HOLDS-1:0] hold_parked;
  logic aged;

  row_t log_rows[$];
  hold_t expected[$];
  lub_epoch_t epoch;
  lub_epoch_t hold_epoch;
  int errors;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  lub_recfg_holds u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .start_i           (start),
      .done_o            (done),
      .remap_full_o      (remap_full),
      .hold_pending_o    (hold_pending),
      .accept_i          (accept),
      .refuse_i          (refuse),
      .accept_epoch_i    (accept_epoch),
      .epoch_i           (epoch),
      .aged_o            (aged),
      .drain_i           (drain),
      .log_count_i       (log_count),
      .log_rd_idx_o      (log_rd_idx),
      .log_rd_pcp_i      (log_rd_pcp),
      .log_rd_key_i      (log_rd_key),
      .log_rd_old_i      (log_rd_old),
      .log_rd_new_i      (log_rd_new),
      .log_rd_old_valid_i(log_rd_old_valid),
      .log_rd_new_valid_i(log_rd_new_valid),
      .groups_cur_i      (groups),
      .groups_new_i      (groups),
      .enq_frames_i      (enq_frames),
      .out_frames_i      (out_frames),
      .hold_o            (hold),
      .hold_release_o    (hold_release),
      .hold_parked_i     (hold_parked)
  );

  // staging log
  always_comb begin
    log_rd_pcp = 1'b0;
    log_rd_key = '0;
    log_rd_old = '0;
    log_rd_new = '0;
    log_rd_old_valid = 1'b0;
    log_rd_new_valid = 1'b0;
    if (int'(log_rd_idx) < log_rows.size()) begin
      log_rd_pcp = log_rows[log_rd_idx].pcp;
      log_rd_key = log_rows[log_rd_idx].key;
      log_rd_old = log_rows[log_rd_idx].old_dest;
      log_rd_new = log_rows[log_rd_idx].new_dest;
      log_rd_old_valid = log_rows[log_rd_idx].old_valid;
      log_rd_new_valid = log_rows[log_rd_idx].new_valid;
    end
  end

  assign log_count = (STAGE_LOG_W + 1)'(log_rows.size());

  // cycle watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

  function automatic void fail(string text);
    errors++;
    $error("%0d: %s", cycle, text);
  endfunction

  function automatic lub_dest_t unicast(int queue);
    lub_dest_t dest;
    dest = '0;
    dest.kind = DEST_UNICAST;
    dest.dest = QUEUE_W'(queue);
    return dest;
  endfunction

  function automatic lub_dest_t group_dest(int group, int cls);
    lub_dest_t dest;
    dest = '0;
    dest.kind = DEST_MCAST;
    dest.dest = QUEUE_W'(group);
    dest.cls = PRIO_W'(cls);
    return dest;
  endfunction

  function automatic lub_dest_t drop_dest();
    lub_dest_t dest;
    dest = '0;
    dest.kind = DEST_DROP;
    return dest;
  endfunction

  function automatic lub_flow_key_t key_of(int port, int id);
    return {PORT_W'(port), 16'(id)};
  endfunction

  function automatic int dir_of(lub_flow_key_t key);
    return port_is_du(key[FLOW_KEY_W-1-:PORT_W]) ? int'(DIR_DL) : int'(DIR_UL);
  endfunction

  function automatic void add_row(bit pcp, lub_flow_key_t key, int old_queue, int new_queue);
    row_t row;
    row.pcp = pcp;
    row.key = key;
    row.old_valid = old_queue >= 0;
    row.old_dest = row.old_valid ? unicast(old_queue) : '0;
    row.new_valid = 1'b1;
    row.new_dest = unicast(new_queue);
    log_rows.push_back(row);
  endfunction

  // a row with any old and new destination; a removal has no new one
  function automatic void add_dest_row(bit pcp, lub_flow_key_t key, bit old_valid,
                                       lub_dest_t old_dest, bit new_valid, lub_dest_t new_dest);
    row_t row;
    row.pcp = pcp;
    row.key = key;
    row.old_valid = old_valid;
    row.old_dest = old_dest;
    row.new_valid = new_valid;
    row.new_dest = new_dest;
    log_rows.push_back(row);
  endfunction

  function automatic void expect_hold(bit pcp, lub_flow_key_t key, int new_queue, int old_queues[$]);
    hold_t entry;
    entry.pcp = pcp;
    entry.key = key;
    entry.new_mcast = 1'b0;
    entry.new_queue = new_queue;
    entry.new_group = 0;
    entry.new_cls = 0;
    foreach (old_queues[i]) entry.fence[old_queues[i]] = -1;
    entry.released = 1'b0;
    expected.push_back(entry);
  endfunction

  function automatic void expect_group_hold(bit pcp, lub_flow_key_t key, int group, int cls,
                                            int old_queues[$]);
    expect_hold(pcp, key, 0, old_queues);
    expected[$].new_mcast = 1'b1;
    expected[$].new_group = group;
    expected[$].new_cls = cls;
  endfunction

  function automatic int holds_standing();
    int count;
    count = 0;
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      for (int s = 0; s < int'(NUM_HOLDS); s++) count += int'(hold[d][s].valid);
    end
    return count;
  endfunction

  function automatic bit fences_passed(hold_t entry);
    foreach (entry.fence[queue]) begin
      if (entry.fence[queue] < 0) return 1'b0;
      if (16'(out_frames[queue] - 16'(entry.fence[queue])) >= 16'h8000) return 1'b0;
    end
    return 1'b1;
  endfunction

  // the check of a commit, then its acceptance or refusal
  task automatic commit(input bit expect_pending, output bit accepted);
    int waited;
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    waited = 0;
    while (!done && waited < CHECK_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (!done) fail("the hold check did not finish");
    @(negedge clk);
    if (remap_full) fail("REMAP_FULL with free holds");
    if (hold_pending != expect_pending) begin
      fail($sformatf("HOLD_PENDING is %0d, expected %0d", hold_pending, expect_pending));
    end
    accepted = !hold_pending && !remap_full;
    if (accepted) begin
      accept = 1'b1;
      epoch = epoch + 1'b1;
      accept_epoch = epoch;
    end else begin
      refuse = 1'b1;
    end
    @(negedge clk);
    accept = 1'b0;
    refuse = 1'b0;
    log_rows.delete();
  endtask

  // the old epoch has left ingress: the test takes its own fences from the counts it drives
  task automatic drain_epoch();
    @(negedge clk);
    foreach (expected[h]) begin
      foreach (expected[h].fence[queue]) begin
        if (expected[h].fence[queue] < 0) expected[h].fence[queue] = enq_frames[queue];
      end
    end
    drain = 1'b1;
    @(negedge clk);
    drain = 1'b0;
  endtask

  task automatic set_enq(int queue, int count);
    @(negedge clk);
    enq_frames[queue] = 16'(count);
  endtask

  task automatic set_out(int queue, int count);
    @(negedge clk);
    out_frames[queue] = 16'(count);
  endtask

  task automatic settle();
    repeat (RELEASE_CYCLES + 4) @(negedge clk);
  endtask

  function automatic int released_count();
    int count;
    count = 0;
    foreach (expected[h]) if (expected[h].released) count++;
    return count;
  endfunction

  // every release must be of an expected hold whose own fences have all passed, within a few
  // cycles of the passing
  int late[int];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        for (int s = 0; s < int'(NUM_HOLDS); s++) begin
          if (hold_release[d][s]) begin
            int found;
            found = -1;
            foreach (expected[h]) begin
              if (!expected[h].released && expected[h].key == hold[d][s].key &&
                  expected[h].pcp == hold[d][s].pcp_hold && dir_of(expected[h].key) == d) begin
                found = h;
              end
            end
            if (found < 0) begin
              fail($sformatf("release of unexpected hold %h in slot %0d", hold[d][s].key, s));
            end else begin
              if (!fences_passed(expected[found])) begin
                fail($sformatf("hold %h released before its old queues passed their fences",
                               expected[found].key));
              end
              if (hold[d][s].new_mcast != expected[found].new_mcast) begin
                fail($sformatf("hold %h released to a %s, expected a %s", expected[found].key,
                               hold[d][s].new_mcast ? "group" : "queue",
                               expected[found].new_mcast ? "group" : "queue"));
              end else if (!expected[found].new_mcast &&
                           int'(hold[d][s].new_queue) != expected[found].new_queue) begin
                fail($sformatf("hold %h released to queue %0d, expected %0d", expected[found].key,
                               hold[d][s].new_queue, expected[found].new_queue));
              end else if (expected[found].new_mcast &&
                           (int'(hold[d][s].new_group) != expected[found].new_group ||
                            int'(hold[d][s].new_cls) != expected[found].new_cls)) begin
                fail($sformatf("hold %h released to group %0d class %0d, expected %0d class %0d",
                               expected[found].key, hold[d][s].new_group, hold[d][s].new_cls,
                               expected[found].new_group, expected[found].new_cls));
              end
              expected[found].released = 1'b1;
            end
          end
        end
      end
      foreach (expected[h]) begin
        if (!expected[h].released && fences_passed(expected[h])) begin
          late[h] = late.exists(h) ? late[h] + 1 : 1;
          if (late[h] == RELEASE_CYCLES + 1) begin
            fail($sformatf("hold %h not released %0d cycles after its fences passed",
                           expected[h].key, RELEASE_CYCLES));
          end
        end
      end
    end
  end

  initial begin
    bit accepted;
    int two_queues[$];
    errors = 0;
    cycle = 0;
    epoch = '0;
    rst_n = 1'b0;
    start = 1'b0;
    accept = 1'b0;
    refuse = 1'b0;
    accept_epoch = '0;
    drain = 1'b0;
    groups = '0;
    enq_frames = '0;
    out_frames = '0;
    hold_parked = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // two commits fence one old queue; the first hold ends at its own fence, not the second's
    add_row(1'b0, key_of(8, 'h0101), 3, 5);
    expect_hold(1'b0, key_of(8, 'h0101), 5, '{3});
    commit(1'b0, accepted);
    set_enq(3, 10);
    drain_epoch();
    set_enq(3, 25);
    add_row(1'b0, key_of(9, 'h0202), 3, 6);
    expect_hold(1'b0, key_of(9, 'h0202), 6, '{3});
    commit(1'b0, accepted);
    drain_epoch();
    set_enq(3, 31);
    set_out(3, 9);
    settle();
    if (released_count() != 0) fail("a hold ended before its fence");

    // a key whose hold stands is refused
    add_row(1'b0, key_of(8, 'h0101), 5, 7);
    commit(1'b1, accepted);
    set_out(3, 10);
    settle();
    if (!expected[0].released) fail("the first hold did not end at its own fence");
    if (expected[1].released) fail("the second hold ended before its fence");

    // once the hold has ended, the key is remapped again
    add_row(1'b0, key_of(8, 'h0101), 5, 7);
    expect_hold(1'b0, key_of(8, 'h0101), 7, '{5});
    commit(1'b0, accepted);
    drain_epoch();
    settle();
    if (!expected[2].released) fail("a hold on an empty old queue did not end");
    set_out(3, 24);
    settle();
    if (expected[1].released) fail("the second hold ended before its fence");
    set_out(3, 25);
    settle();
    if (!expected[1].released) fail("the second hold did not end at its fence");

    // an uplink PCP hold and a flow hold with two old queues from the PCP fallback, with
    // counts that wrap
    add_row(1'b1, key_of(2, 0), -1, 64);
    add_row(1'b1, key_of(2, 1), -1, 65);
    commit(1'b0, accepted);
    drain_epoch();
    set_enq(64, 'hFFFE);
    set_out(64, 'hFFF0);
    set_enq(65, 'hFFF8);
    set_out(65, 'hFFF8);
    add_row(1'b0, key_of(2, 'h0303), -1, 70);
    add_row(1'b1, key_of(2, 1), 65, 66);
    two_queues = '{64, 65};
    expect_hold(1'b0, key_of(2, 'h0303), 70, two_queues);
    expect_hold(1'b1, key_of(2, 1), 66, '{65});
    commit(1'b0, accepted);
    set_enq(64, 'h0003);
    set_enq(65, 'h0002);
    drain_epoch();
    set_enq(64, 'h0010);
    set_out(65, 'h0001);
    set_out(64, 'hFFFF);
    settle();
    if (released_count() != 3) fail("an uplink hold ended before its fence");
    set_out(64, 'h0003);
    settle();
    if (released_count() != 3) fail("a hold ended with one of its two old queues short");
    set_out(65, 'h0002);
    settle();
    if (released_count() != 5) fail("the uplink holds did not end at their fences");

    // a flow entry is refused while a PCP entry of its port has a hold, and a hold 32,768
    // epochs old refuses further commits
    add_row(1'b1, key_of(3, 2), 66, 67);
    expect_hold(1'b1, key_of(3, 2), 67, '{66});
    commit(1'b0, accepted);
    hold_epoch = epoch;
    set_enq(66, 4);
    drain_epoch();
    add_row(1'b0, key_of(3, 'h0404), -1, 68);
    commit(1'b1, accepted);
    add_row(1'b0, key_of(4, 'h0404), -1, 68);
    commit(1'b0, accepted);
    @(negedge clk);
    epoch = hold_epoch + 16'h7FFF;
    repeat (4) @(negedge clk);
    if (aged) fail("a hold 32,767 epochs old refused further commits");
    epoch = hold_epoch + 16'h8000;
    repeat (4) @(negedge clk);
    if (!aged) fail("a hold 32,768 epochs old did not refuse further commits");
    set_out(66, 4);
    settle();
    if (released_count() != 6) fail("the PCP hold did not end at its fence");
    if (aged) fail("an ended hold still refuses commits");
    add_row(1'b0, key_of(3, 'h0404), -1, 68);
    expect_hold(1'b0, key_of(3, 'h0404), 68, '{67});
    commit(1'b0, accepted);
    set_enq(67, 3);
    drain_epoch();

    // a PCP entry is refused while a flow entry of its port has a hold, and a PCP entry of
    // another port is not
    add_row(1'b1, key_of(3, 5), 72, 73);
    commit(1'b1, accepted);
    add_row(1'b1, key_of(4, 5), 70, 71);
    expect_hold(1'b1, key_of(4, 5), 71, '{70});
    commit(1'b0, accepted);
    drain_epoch();
    settle();
    if (released_count() != 7) fail("the flow hold ended before its fence");
    add_row(1'b1, key_of(3, 5), 72, 73);
    commit(1'b1, accepted);
    set_out(67, 3);
    settle();
    if (released_count() != 8) fail("the flow hold did not end at its fence");
    add_row(1'b1, key_of(3, 5), 72, 73);
    expect_hold(1'b1, key_of(3, 5), 73, '{72});
    commit(1'b0, accepted);
    drain_epoch();

    settle();
    if (released_count() != 9) fail("the PCP hold of an empty old queue did not end");

    // multicast destinations: a flow moved from a queue to a group, one moved from a group to a
    // queue, and one moved to a group that reaches its old queue, which needs no hold
    groups[3] = NUM_RU'(8'b0000_0111);
    groups[4] = NUM_RU'(8'b0000_0101);
    add_dest_row(1'b1, key_of(9, 0), 1'b1, drop_dest(), 1'b1, group_dest(3, 5));
    add_dest_row(1'b1, key_of(8, 0), 1'b1, drop_dest(), 1'b1, unicast(6));
    add_dest_row(1'b1, key_of(8, 1), 1'b1, drop_dest(), 1'b1, unicast(7));
    add_dest_row(1'b0, key_of(8, 'h0501), 1'b1, unicast(10), 1'b1, group_dest(3, 5));
    add_dest_row(1'b0, key_of(8, 'h0502), 1'b1, group_dest(4, 1), 1'b1, unicast(17));
    add_dest_row(1'b0, key_of(8, 'h0503), 1'b1, unicast(13), 1'b1, group_dest(3, 5));
    expect_group_hold(1'b0, key_of(8, 'h0501), 3, 5, '{10});
    expect_hold(1'b0, key_of(8, 'h0502), 17, '{1});
    commit(1'b0, accepted);
    if (holds_standing() != 2) fail($sformatf("%0d holds for two multicast remaps", holds_standing()));
    set_enq(10, 5);
    set_enq(1, 2);
    drain_epoch();
    set_out(10, 5);
    settle();
    if (released_count() != 10) fail("the hold to a group did not end at its fence alone");
    set_out(1, 2);
    settle();
    if (released_count() != 11) fail("the hold from a group did not end at its fence");

    // removed entries: the PCP fallback of port 9 is one group, that of port 8 two queues
    add_dest_row(1'b0, key_of(9, 'h0601), 1'b1, unicast(2), 1'b0, drop_dest());
    add_dest_row(1'b0, key_of(8, 'h0504), 1'b1, unicast(2), 1'b0, drop_dest());
    expect_group_hold(1'b0, key_of(9, 'h0601), 3, 5, '{2});
    commit(1'b0, accepted);
    if (holds_standing() != 1) fail($sformatf("%0d holds for two removals", holds_standing()));
    set_enq(2, 3);
    drain_epoch();
    set_out(2, 3);
    settle();
    if (released_count() != 12) fail("the hold of a removal to a group did not end at its fence");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
