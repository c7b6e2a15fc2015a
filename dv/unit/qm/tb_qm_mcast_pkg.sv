package tb_qm_mcast_pkg;
  import lub_pkg::*;
  import tb_qm_pkg::*;

  class qm_mcast_env extends qm_env;

    function new(virtual tb_qm_if bus, qm_cfg cfg);
      super.new(bus, cfg);
    endfunction

    // a frame for the script, multicast when it has members, otherwise to the given queue
    function qm_frame script_frame(logic [NUM_RU-1:0] members, int cls, int cells, int dest = 0);
      qm_frame f;
      f = make_frame(int'(cfg.in_base) + $urandom_range(cfg.num_in - 1));
      f.planned = cells;
      f.abort_at = -1;
      f.len = FRAME_LEN_W'(cells * CELL_BYTES - $urandom_range(CELL_BYTES - 1));
      f.mcast = (members != '0);
      f.admitted = members;
      f.cls = cls;
      f.queue = dest;
      if (f.mcast) copy_identity(f);
      return f;
    endfunction

    function logic [NUM_RU-1:0] some_members(int count);
      int ports[$];
      logic [NUM_RU-1:0] members;
      for (int p = 0; p < int'(NUM_RU); p++) ports.push_back(p);
      ports.shuffle();
      members = '0;
      for (int i = 0; i < count; i++) members[ports[i]] = 1'b1;
      return members;
    endfunction

    function int other_port(int port);
      return (port + 1 + $urandom_range(NUM_RU - 2)) % NUM_RU;
    endfunction

    // scripted frames only, no random pops, flushes or returns
    function void scripted_only();
      traffic_on = 1'b0;
      set_rates(100, 0, 0, 0, 0, 1);
    endfunction

    task send(qm_frame f);
      int limit;
      script.push_back(f);
      limit = cycle + 400;
      while ((script.size() != 0 || building[f.port] == f || enq_next != null) && cycle < limit) begin
        step();
      end
      step();
      if (cycle >= limit) fail("a scripted frame was not sent");
    endtask

    // frames of one cell from both ingress ports, ending in consecutive cycles
    task send_pair(qm_frame first, qm_frame second);
      int limit;
      first.port  = int'(cfg.in_base);
      second.port = int'(cfg.in_base) + 1;
      script.push_back(first);
      script.push_back(second);
      limit = cycle + 400;
      while ((script.size() != 0 || building[first.port] != null || building[second.port] != null
              || enq_next != null) && cycle < limit) begin
        step();
      end
      step();
      if (cycle >= limit) fail("scripted frames were not sent");
    endtask

    task wait_head(int q);
      int limit;
      limit = cycle + 50;
      while (!bus.head_valid[q] && cycle < limit) step();
      if (!bus.head_valid[q]) fail($sformatf("queue %0d shows no head", q));
    endtask

    task pop_now(int q, bit give_back_unread);
      int limit;
      wait_head(q);
      force_pop = q;
      force_return = give_back_unread;
      limit = cycle + 50;
      while (force_pop >= 0 && cycle < limit) step();
      if (force_pop >= 0) fail($sformatf("queue %0d was not popped", q));
      force_pop = -1;
    endtask

    task flush_now(int q);
      flush_queue  = q;
      flush_active = 1'b1;
      while (flush_active) step();
    endtask

    // reads, returns and walks run out
    task settle();
      int limit;
      limit = cycle + 4000;
      while ((readers.size() != 0 || to_return.size() != 0 || !bus.walker_idle
              || due_ptr.size() != 0) && cycle < limit) begin
        step();
      end
      repeat (24) step();
      if (cycle >= limit) fail("reads and walks did not finish");
    endtask

    function void expect_cells(qm_frame f, cell_state_e expected, int copies_left, string what);
      foreach (f.cells[i]) begin
        lub_ptr_t c;
        c = f.cells[i];
        if (state[c] != expected || (expected == CELL_LIVE && remaining[c] != copies_left)) begin
          fail($sformatf(
               "%s: cell %0d in state %s with %0d copies left",
               what,
               c,
               state[c].name(),
               remaining[c]
               ));
        end
      end
    endfunction

    // copies to every member count, each followed by a unicast frame into one of its queues
    task member_sweep();
      scripted_only();
      for (int k = 1; k <= int'(NUM_RU); k++) begin
        logic [NUM_RU-1:0] members;
        int cls;
        int port;
        members = some_members(k);
        cls = rand_cls();
        send(script_frame(members, cls, $urandom_range(3, 1)));
        do port = $urandom_range(NUM_RU - 1); while (!members[port]);
        send(script_frame('0, 0, $urandom_range(2, 1), port * NUM_PRIOS + cls));
      end
      drain(0);
      stats["member sweeps"]++;
    endtask

    // a flush of one member's queue returns no cell while another member's copy is queued
    task flush_with_other_copy();
      int a;
      int b;
      int cls;
      qm_frame f;
      scripted_only();
      a   = $urandom_range(NUM_RU - 1);
      b   = other_port(a);
      cls = rand_cls();
      send(script_frame('0, 0, 2, a * NUM_PRIOS + cls));
      f = script_frame((NUM_RU'(1) << a) | (NUM_RU'(1) << b), cls, 3);
      send(f);
      wait_head(b * NUM_PRIOS + cls);
      flush_now(a * NUM_PRIOS + cls);
      settle();
      expect_cells(f, CELL_LIVE, 1, "after the flush of one copy");
      pop_now(b * NUM_PRIOS + cls, 1'b0);
      settle();
      expect_cells(f, CELL_FREE, 0, "after the read of the other copy");
      stats["flushes with another copy queued"]++;
    endtask

    // a group whose only member's queue is flushed
    task flush_only_member();
      int a;
      int cls;
      qm_frame f;
      scripted_only();
      a   = $urandom_range(NUM_RU - 1);
      cls = rand_cls();
      f   = script_frame(NUM_RU'(1) << a, cls, 2);
      send(f);
      wait_head(a * NUM_PRIOS + cls);
      flush_now(a * NUM_PRIOS + cls);
      settle();
      expect_cells(f, CELL_FREE, 0, "after the flush of the only copy");
      stats["flushes of an only copy"]++;
    endtask

    // a copy returned unsent, before and after the other copy is read
    task returned_copies();
      scripted_only();
      for (int order = 0; order < 2; order++) begin
        int a;
        int b;
        int cls;
        qm_frame f;
        a   = $urandom_range(NUM_RU - 1);
        b   = other_port(a);
        cls = rand_cls();
        f   = script_frame((NUM_RU'(1) << a) | (NUM_RU'(1) << b), cls, 3);
        send(f);
        pop_now(a * NUM_PRIOS + cls, order == 0);
        settle();
        expect_cells(f, CELL_LIVE, 1, "after one copy");
        pop_now(b * NUM_PRIOS + cls, order != 0);
        settle();
        expect_cells(f, CELL_FREE, 0, "after both copies");
      end
      stats["returned copy cases"]++;
    endtask

    // copies alone, then copies and unicast frames alternating, popped from one queue
    task copy_pop_rate();
      int frames;
      int q;
      scripted_only();
      frames = int'(cfg.cells) / 2 - 2;
      if (frames > 200) frames = 200;
      if (frames > int'(cfg.copy_slots)) frames = int'(cfg.copy_slots);
      q = NUM_PRIOS + 1;
      for (int mixed = 0; mixed < 2; mixed++) begin
        int start;
        int popped;
        for (int i = 0; i < frames; i++) begin
          if (mixed != 0 && i % 2 == 1) begin
            send(script_frame('0, 0, 1, q));
          end else begin
            send(script_frame(NUM_RU'(2), 1, 1));
          end
        end
        pop_only = q;
        set_rates(100, 0, 100, 0, 0, 1);
        start = cycle;
        while (queues[q].size() != 0 && cycle < start + 8 * frames) step();
        popped = frames - queues[q].size();
        $display("pop rate, %s: %0d frames of one queue in %0d cycles",
                 mixed != 0 ? "copies and unicast frames" : "copies", popped, cycle - start);
        if (popped != frames || cycle - start > 2 * frames + 4) begin
          fail($sformatf("popped %0d of %0d frames in %0d cycles", popped, frames, cycle - start));
        end
        pop_only = -1;
        set_rates(100, 0, 0, 0, 0, 1);
        settle();
      end
    endtask

    // flushed copies whose other copies were read: every cell is freed by the walked count
    task copy_walker_rate();
      int frames;
      int cls;
      int start;
      int cells;
      qm_frame sent[$];
      scripted_only();
      frames = (int'(cfg.cells) - 8) / 4;
      if (frames > 100) frames = 100;
      if (frames > int'(cfg.copy_slots)) frames = int'(cfg.copy_slots);
      cells = frames * 4;
      cls   = 2;
      for (int i = 0; i < frames; i++) begin
        qm_frame f;
        f = script_frame(NUM_RU'(3), cls, 4);
        send(f);
        sent.push_back(f);
      end
      for (int i = 0; i < frames; i++) pop_now(NUM_PRIOS + cls, 1'b0);
      settle();
      foreach (sent[i]) expect_cells(sent[i], CELL_LIVE, 1, "before the flush");
      flush_now(cls);
      start = flush_cycle;
      while ((held != 0 || !bus.walker_idle) && cycle < start + 8 * cells + 200) step();
      $display("walker rate, copies: %0d cells counted and freed in %0d cycles", cells,
               cycle - start);
      if (held != 0 || (cycle - start) > 2 * cells + 100) begin
        fail($sformatf("walker freed %0d copy cells in %0d cycles", cells - held, cycle - start));
      end
    endtask

    // a port without free copy slots gets no copy, and a frame with no copy is dropped whole; the
    // last slot goes to the first of two frames that end in consecutive cycles
    task slot_exhaustion();
      int slots;
      int e;
      int f;
      qm_frame last;
      qm_frame both;
      qm_frame only;
      scripted_only();
      slots = int'(cfg.copy_slots);
      if (slots + 8 > int'(cfg.cells)) begin
        $display("copy slot exhaustion: needs more cells than copy slots, covered by another test");
        return;
      end
      repeat (24) step();
      exact_slots = 1'b1;
      e = $urandom_range(NUM_RU - 1);
      f = other_port(e);
      for (int i = 0; i < slots - 1; i++) send(script_frame(NUM_RU'(1) << e, 0, 1));
      last = script_frame(NUM_RU'(1) << e, 3, 1);
      both = script_frame((NUM_RU'(1) << e) | (NUM_RU'(1) << f), 3, 1);
      send_pair(last, both);
      if (slot_used[e] != slots) fail("copy slots not all taken");
      only = script_frame(NUM_RU'(1) << e, 3, 2);
      send(only);
      if (last.members != (NUM_RU'(1) << e)) fail("the last copy slot was not used");
      if (both.members != (NUM_RU'(1) << f)) fail("the port without slots got a copy");
      if (only.members != '0) fail("a frame without a slot for its only member was kept");
      exact_slots = 1'b0;
      drain(0);
      stats["copy slot exhaustion cases"]++;
    endtask

    virtual task directed();
      if (!cfg.mcast) return;
      traffic_on = 1'b0;
      hold_rate  = 0;
      mcast_rate = 0;
      member_sweep();
      flush_with_other_copy();
      flush_only_member();
      returned_copies();
      copy_pop_rate();
      copy_walker_rate();
      slot_exhaustion();
      drain(0);
      $display("multicast cases done at cycle %0d", cycle);
    endtask
  endclass

endpackage
