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
    bit [NUM_PRIOS-1:0] pcp_set;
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
  logic [NUM_QUEUES-1:0] queue_off;
  logic off_wait;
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
      .hold_parked_i     (hold_parked),
      .queue_off_i       (queue_off),
      .off_wait_o        (off_wait)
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
    entry.pcp_set = '1;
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

  // a hold of a removed flow entry, for the PCPs whose staged entries name its destination
  function automatic void expect_removal_hold(lub_flow_key_t key, lub_dest_t dest,
                                              bit [NUM_PRIOS-1:0] pcp_set, int old_queues[$]);
    if (dest.kind == DEST_MCAST) begin
      expect_group_hold(1'b0, key, int'(dest.dest), int'(dest.cls), old_queues);
    end else begin
      expect_hold(1'b0, key, int'(dest.dest), old_queues);
    end
    expected[$].pcp_set = pcp_set;
  endfunction

  function automatic bit same_dest(hold_t entry, lub_hold_t seen);
    if (seen.new_mcast != entry.new_mcast) return 1'b0;
    if (entry.new_mcast) begin
      return int'(seen.new_group) == entry.new_group && int'(seen.new_cls) == entry.new_cls;
    end
    return int'(seen.new_queue) == entry.new_queue;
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
  task automatic commit(input bit expect_pending, output bit accepted, input bit expect_full = 0);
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
    if (remap_full != expect_full) begin
      fail($sformatf("REMAP_FULL is %0d, expected %0d", remap_full, expect_full));
    end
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
                  expected[h].pcp == hold[d][s].pcp_hold && dir_of(expected[h].key) == d &&
                  same_dest(expected[h], hold[d][s])) begin
                found = h;
              end
            end
            if (found < 0) begin
              fail($sformatf("release of unexpected hold %h to %s %0d class %0d in slot %0d",
                             hold[d][s].key, hold[d][s].new_mcast ? "group" : "queue",
                             hold[d][s].new_mcast ? int'(hold[d][s].new_group) :
                             int'(hold[d][s].new_queue), hold[d][s].new_cls, s));
            end else begin
              if (!fences_passed(expected[found])) begin
                fail($sformatf("hold %h released before its old queues passed their fences",
                               expected[found].key));
              end
              if (!expected[found].pcp && hold[d][s].pcp_set != expected[found].pcp_set) begin
                fail($sformatf("hold %h released with PCP set %b, expected %b",
                               expected[found].key, hold[d][s].pcp_set,
                               expected[found].pcp_set));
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

  // holds of removed flow entries, one for each destination of the port's staged PCP entries,
  // and the wait of a commit on holds that append to a disabled queue
  task automatic removal_cases();
    bit accepted;
    int base;

    // PCP entries of RU port 5: PCPs 0 and 1 to queue 70, 2 to 71, 3 to 72, the rest drop
    add_dest_row(1'b1, key_of(5, 0), 1'b1, drop_dest(), 1'b1, unicast(70));
    add_dest_row(1'b1, key_of(5, 1), 1'b1, drop_dest(), 1'b1, unicast(70));
    add_dest_row(1'b1, key_of(5, 2), 1'b1, drop_dest(), 1'b1, unicast(71));
    add_dest_row(1'b1, key_of(5, 3), 1'b1, drop_dest(), 1'b1, unicast(72));
    commit(1'b0, accepted);
    drain_epoch();
    settle();

    // one removal, three destinations, three holds
    base = released_count();
    add_dest_row(1'b0, key_of(5, 'h0701), 1'b1, unicast(74), 1'b0, drop_dest());
    expect_removal_hold(key_of(5, 'h0701), unicast(70), 8'b0000_0011, '{74});
    expect_removal_hold(key_of(5, 'h0701), unicast(71), 8'b0000_0100, '{74});
    expect_removal_hold(key_of(5, 'h0701), unicast(72), 8'b0000_1000, '{74});
    commit(1'b0, accepted);
    if (holds_standing() != 3) fail($sformatf("%0d holds for a removal to three queues",
                                               holds_standing()));
    set_enq(74, 6);
    drain_epoch();

    // a disabled new queue keeps the commit waiting, a disabled old queue does not
    queue_off[74] = 1'b1;
    repeat (3) @(negedge clk);
    if (off_wait) fail("a hold waits for its disabled old queue");
    queue_off[71] = 1'b1;
    repeat (3) @(negedge clk);
    if (!off_wait) fail("a hold with a disabled new queue does not keep the commit waiting");
    set_out(74, 5);
    settle();
    if (released_count() != base) fail("a hold of a removal ended before its fence");
    if (!off_wait) fail("a standing hold with a disabled new queue stopped the wait");
    set_out(74, 6);
    settle();
    if (released_count() != base + 3) fail("the holds of a removal did not end at their fence");
    if (off_wait) fail("the wait outlasted the hold with a disabled new queue");
    queue_off = '0;

    // a destination among the old queues gives no hold; a PCP entry staged in the same commit
    // is the one the removed flow's frames will find, and gives its own hold
    base = released_count();
    add_dest_row(1'b1, key_of(5, 1), 1'b1, unicast(70), 1'b1, unicast(75));
    add_dest_row(1'b0, key_of(5, 'h0702), 1'b1, unicast(71), 1'b0, drop_dest());
    expect_hold(1'b1, key_of(5, 1), 75, '{70});
    expect_removal_hold(key_of(5, 'h0702), unicast(70), 8'b0000_0001, '{71});
    expect_removal_hold(key_of(5, 'h0702), unicast(75), 8'b0000_0010, '{71});
    expect_removal_hold(key_of(5, 'h0702), unicast(72), 8'b0000_1000, '{71});
    commit(1'b0, accepted);
    if (holds_standing() != 4) fail($sformatf("%0d holds for a removal and a PCP entry",
                                               holds_standing()));
    set_enq(71, 2);
    drain_epoch();
    set_out(71, 2);
    settle();
    if (released_count() != base + 4) fail("the holds of a removal did not end at their fence");

    // each hold of a removal counts against the holds of its direction: 12 remaps and a removal
    // to four destinations fit, one more remap does not
    for (int extra = 1; extra >= 0; extra--) begin
      for (int f = 0; f < 12 + extra; f++) begin
        add_dest_row(1'b0, key_of(6, 'h0900 + f), 1'b1, unicast(76), 1'b1, unicast(77));
      end
      add_dest_row(1'b0, key_of(5, 'h0703), 1'b1, unicast(79), 1'b0, drop_dest());
      if (extra == 0) begin
        base = released_count();
        for (int f = 0; f < 12; f++) expect_hold(1'b0, key_of(6, 'h0900 + f), 77, '{76});
        expect_removal_hold(key_of(5, 'h0703), unicast(70), 8'b0000_0001, '{79});
        expect_removal_hold(key_of(5, 'h0703), unicast(75), 8'b0000_0010, '{79});
        expect_removal_hold(key_of(5, 'h0703), unicast(71), 8'b0000_0100, '{79});
        expect_removal_hold(key_of(5, 'h0703), unicast(72), 8'b0000_1000, '{79});
      end
      commit(1'b0, accepted, extra == 1);
      if (holds_standing() != (extra == 1 ? 0 : 16)) begin
        fail($sformatf("%0d holds after a commit that %s", holds_standing(),
                       extra == 1 ? "needs 17" : "needs 16"));
      end
    end
    drain_epoch();
    settle();
    if (released_count() != base + 16) fail("the holds of a full commit did not end");
    settle();

    // downlink: the removal's destinations are two groups with a class and a queue, and a group
    // whose queues include the old queue gives no hold
    base = released_count();
    groups[5] = NUM_RU'(8'b0010_0001);
    add_dest_row(1'b1, key_of(9, 1), 1'b1, drop_dest(), 1'b1, group_dest(4, 2));
    add_dest_row(1'b1, key_of(9, 2), 1'b1, drop_dest(), 1'b1, group_dest(3, 5));
    add_dest_row(1'b1, key_of(9, 3), 1'b1, drop_dest(), 1'b1, unicast(20));
    add_dest_row(1'b1, key_of(9, 4), 1'b1, drop_dest(), 1'b1, group_dest(5, 5));
    add_dest_row(1'b1, key_of(9, 5), 1'b1, drop_dest(), 1'b1, group_dest(3, 6));
    commit(1'b0, accepted);
    drain_epoch();
    add_dest_row(1'b0, key_of(9, 'h0901), 1'b1, unicast(2), 1'b0, drop_dest());
    expect_removal_hold(key_of(9, 'h0901), group_dest(3, 5), 8'b0000_0101, '{2});
    expect_removal_hold(key_of(9, 'h0901), unicast(20), 8'b0000_1000, '{2});
    expect_removal_hold(key_of(9, 'h0901), group_dest(5, 5), 8'b0001_0000, '{2});
    expect_removal_hold(key_of(9, 'h0901), group_dest(3, 6), 8'b0010_0000, '{2});
    commit(1'b0, accepted);
    if (holds_standing() != 4) fail($sformatf("%0d holds for a removal to groups",
                                               holds_standing()));
    set_enq(2, 9);
    drain_epoch();

    // the queues of a group hold are those of its class on the member ports as staged
    queue_off[5*8+5] = 1'b1;
    repeat (3) @(negedge clk);
    if (!off_wait) fail("a group hold with a disabled member queue does not keep the commit waiting");
    queue_off = '0;
    queue_off[1*8+4] = 1'b1;
    repeat (3) @(negedge clk);
    if (off_wait) fail("a group hold waits for a queue of another class");
    queue_off = '0;

    // a later commit adds port 6 to group 3, whose copies then wait on the hold for it too
    queue_off[6*8+5] = 1'b1;
    repeat (3) @(negedge clk);
    if (off_wait) fail("a group hold waits for a queue of a port outside its group");
    groups[3] = NUM_RU'(8'b0100_0111);
    commit(1'b0, accepted);
    repeat (3) @(negedge clk);
    if (!off_wait) fail("a group hold does not wait for a member added by a later commit");
    set_out(2, 9);
    settle();
    if (released_count() != base + 4) fail("the holds of a removal to groups did not end");
    queue_off = '0;
  endtask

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
    queue_off = '0;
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

    // removed entries: the PCP fallback of port 9 is one group, that of port 8 two queues, which
    // give a hold each
    add_dest_row(1'b0, key_of(9, 'h0601), 1'b1, unicast(2), 1'b0, drop_dest());
    add_dest_row(1'b0, key_of(8, 'h0504), 1'b1, unicast(2), 1'b0, drop_dest());
    expect_removal_hold(key_of(9, 'h0601), group_dest(3, 5), 8'b0000_0001, '{2});
    expect_removal_hold(key_of(8, 'h0504), unicast(6), 8'b0000_0001, '{2});
    expect_removal_hold(key_of(8, 'h0504), unicast(7), 8'b0000_0010, '{2});
    commit(1'b0, accepted);
    if (holds_standing() != 3) fail($sformatf("%0d holds for two removals", holds_standing()));
    set_enq(2, 3);
    drain_epoch();
    set_out(2, 3);
    settle();
    if (released_count() != 14) fail("the holds of the removals did not end at their fence");

    removal_cases();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
