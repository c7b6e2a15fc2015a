package tb_qm_pkg;
  import lub_pkg::*;

  typedef enum int {
    CELL_FREE,
    CELL_LIVE,
    CELL_DISCARD,
    CELL_READ,
    CELL_COUNTED
  } cell_state_e;

  typedef struct {
    lub_port_t              port;
    lub_epoch_t             epoch;
    lub_queue_t             queue;
    logic                   queue_valid;
    logic                   drop;
    logic                   lossless;
    logic [FRAME_LEN_W-1:0] len;
  } done_t;

  class qm_cfg;
    int unsigned nq;
    int unsigned queue_base;
    int unsigned in_base;
    int unsigned num_in;
    int unsigned cells;
    int unsigned cycles;
    bit          mcast;
    int unsigned copy_slots;
  endclass

  // a frame of the reference model, with the cells it was given
  class qm_frame;
    int                               port;
    int                               queue;
    int                               planned;
    int                               abort_at;
    lub_ptr_t                         cells      [$];
    lub_budget_e                      budgets    [$];
    lub_acct_t                        acct;
    lub_epoch_t                       epoch;
    logic           [       TS_W-1:0] ts;
    logic           [     PRIO_W-1:0] pcp;
    logic           [  FLOW_ID_W-1:0] flow_id;
    logic                             flow_valid;
    logic                             flow_hit;
    logic           [FRAME_LEN_W-1:0] len;
    logic           [  NUM_HOLDS-1:0] matched;
    // reason and status of a dropped frame, drawn when it is dropped unless a script gives them
    bit                               reason_set;
    lub_drop_e                        drop;
    lub_rx_status_e                   status;
    int                               named;
    // multicast: members admitted at the first cell, members that got a copy, class
    bit                               mcast;
    logic           [     NUM_RU-1:0] admitted;
    logic           [     NUM_RU-1:0] members;
    logic           [     NUM_RU-1:0] headroom;
    int                               cls;

    function lub_desc_t desc();
      lub_desc_t d;
      d             = '0;
      d.len         = len;
      d.cells       = FRAME_CELLS_W'(cells.size());
      d.acct        = acct;
      d.key         = flow_key(lub_port_t'(port), flow_id);
      d.flow_hit    = flow_hit;
      d.epoch       = epoch;
      d.last_budget = budgets[budgets.size()-1];
      d.ts          = ts;
      d.pcp         = pcp;
      d.mcast       = mcast && (members != '0);
      d.members     = d.mcast ? members : '0;
      return d;
    endfunction

    // budget that the copy on port p returns when its descriptor is freed
    function lub_copy_t budget(int p);
      lub_copy_t b;
      b.headroom = headroom[p];
      b.lossless = acct.lossless;
      b.in_port  = acct.in_port;
      b.cls      = acct.cls;
      return b;
    endfunction

    function int copies();
      int total;
      total = 0;
      for (int p = 0; p < int'(NUM_RU); p++) total += int'(members[p]);
      return total;
    endfunction
  endclass

  // a popped frame or copy walked by the stand-in read engine
  class qm_reader;
    qm_frame  frame;
    int       idx;
    lub_ptr_t cursor;
    bit       waiting;
  endclass

  class qm_env;
    virtual tb_qm_if bus;
    qm_cfg           cfg;
    int              errors;
    int              cycle;

    // allocator and cell states; a multicast cell counts the copies that still need it
    lub_ptr_t        free_list      [            $];
    cell_state_e     state          [           ];
    lub_charge_t     charge         [           ];
    int              remaining      [           ];
    bit              walked         [           ];
    int              held;

    // ingress
    qm_frame         building       [    NUM_PORTS];
    qm_frame         script         [            $];
    qm_frame         enq_next;
    bit              disc_next;
    done_t           done_expect    [            $];
    bit              traffic_on;
    int              fixed_queue;
    int              fixed_cells;
    int              started;
    int              start_limit;
    int              stats[string];

    // queues, unicast frames and copies in one list each, in enqueue order
    qm_frame         queues         [NUM_DL_QUEUES] [$];
    int unsigned     enq_count      [NUM_DL_QUEUES];
    int unsigned     deq_count      [NUM_DL_QUEUES];
    int              no_head        [NUM_DL_QUEUES];

    // copy slots per port: queued or parked copies, recent pops, flushed copies not yet walked
    int              slot_used      [       NUM_RU];
    int              flushed_slots  [       NUM_RU];
    int              pop_cycles     [       NUM_RU] [$];
    int              walker_busy_at;
    bit              exact_slots;

    // copy budgets of the copies that have left their queue, not yet returned
    lub_copy_t       budget_due     [       NUM_RU] [$];

    // read engine, returns and flush
    qm_reader        readers        [            $];
    qm_reader        wait_reader;
    lub_ptr_t        due_ptr        [            $];
    int              due_cycle      [            $];
    qm_frame         to_return      [            $];
    int              last_return;
    bit              flush_active;
    int              flush_queue;
    int              flush_cycle;
    int              force_pop;
    bit              force_return;

    // remap holds, their side lists and their parked copies
    lub_hold_t       holds          [    NUM_HOLDS];
    bit              released       [    NUM_HOLDS];
    bit              pending        [    NUM_HOLDS];
    bit              pending_next   [    NUM_HOLDS];
    bit              dropped        [    NUM_HOLDS];
    int              idle_since     [    NUM_HOLDS];
    qm_frame         side           [    NUM_HOLDS] [$];
    qm_frame         cside          [    NUM_HOLDS] [$];
    int              ccls           [    NUM_HOLDS];
    int              hold_rate;

    // rates in percent per cycle
    int              ev_rate;
    int              abort_rate;
    int              pop_rate;
    int              flush_rate;
    int              ret_rate;
    int              max_cells;
    int              pop_only;
    int              mcast_rate;

    function new(virtual tb_qm_if bus, qm_cfg cfg);
      this.bus = bus;
      this.cfg = cfg;
      state = new[cfg.cells];
      charge = new[cfg.cells];
      remaining = new[cfg.cells];
      walked = new[cfg.cells];
      for (int i = 0; i < int'(cfg.cells); i++) begin
        state[i] = CELL_FREE;
        remaining[i] = 0;
        walked[i] = 1'b0;
        free_list.push_back(lub_ptr_t'(i));
      end
      for (int q = 0; q < int'(NUM_DL_QUEUES); q++) begin
        enq_count[q] = 0;
        deq_count[q] = 0;
        no_head[q]   = 0;
      end
      for (int p = 0; p < int'(NUM_RU); p++) begin
        slot_used[p] = 0;
        flushed_slots[p] = 0;
      end
      for (int h = 0; h < int'(NUM_HOLDS); h++) begin
        holds[h] = '0;
        released[h] = 1'b0;
        pending[h] = 1'b0;
        pending_next[h] = 1'b0;
        dropped[h] = 1'b0;
        idle_since[h] = 0;
        ccls[h] = 0;
      end
      fixed_queue = -1;
      start_limit = -1;
      pop_only = -1;
      force_pop = -1;
      last_return = 0;
    endfunction

    function void fail(string text);
      errors++;
      $error("cycle %0d: %s", cycle, text);
    endfunction

    function bit chance(int percent);
      return $urandom_range(99) < percent;
    endfunction

    // busy queues, shared by unicast frames and copies in the multicast build
    function int rand_queue();
      if (fixed_queue >= 0) return fixed_queue;
      if (chance(60)) begin
        if (cfg.mcast) return int'($urandom_range(cfg.nq / NUM_PRIOS - 1)) * NUM_PRIOS + rand_cls();
        return $urandom_range(2);
      end
      return $urandom_range(cfg.nq - 1);
    endfunction

    function int rand_cls();
      return chance(70) ? $urandom_range(2) : $urandom_range(NUM_PRIOS - 1);
    endfunction

    // idle values, with random payloads where valid is low
    function void drive_idle();
      lub_cell_ev_t ev;
      lub_release_t rel;
      lub_frame_t   ret;
      ev                 = random_ev();
      rel                = lub_release_t'({$urandom, $urandom});
      ret                = random_frame();
      bus.ev_valid       = 1'b0;
      bus.ev             = ev;
      bus.pop_valid      = 1'b0;
      bus.pop_queue      = '0;
      bus.chain_rd_valid = 1'b0;
      bus.chain_rd_ptr   = lub_ptr_t'($urandom);
      bus.rel_valid      = 1'b0;
      bus.rel            = rel;
      bus.rel_members    = NUM_RU'($urandom);
      bus.ret_valid      = 1'b0;
      bus.ret_frame      = ret;
      for (int h = 0; h < int'(NUM_HOLDS); h++) bus.hold[h] = holds[h];
      bus.hold_release = '0;
      if (!flush_active) begin
        bus.flush_valid = 1'b0;
        bus.flush_queue = '0;
      end
    endfunction

    function lub_cell_ev_t random_ev();
      logic [$bits(lub_cell_ev_t)+31:0] bits;
      bits = '0;
      for (int i = 0; i < ($bits(lub_cell_ev_t) + 31) / 32; i++) begin
        bits = (bits << 32) | ($bits(bits))'($urandom);
      end
      return lub_cell_ev_t'(bits[$bits(lub_cell_ev_t)-1:0]);
    endfunction

    function lub_frame_t random_frame();
      logic [$bits(lub_frame_t)+31:0] bits;
      bits = '0;
      for (int i = 0; i < ($bits(lub_frame_t) + 31) / 32; i++) begin
        bits = (bits << 32) | ($bits(bits))'($urandom);
      end
      return lub_frame_t'(bits[$bits(lub_frame_t)-1:0]);
    endfunction

    task reset();
      flush_active = 1'b0;
      drive_idle();
      bus.rst_n = 1'b0;
      repeat (4) @(negedge bus.clk);
      bus.rst_n = 1'b1;
      for (int i = 0; i < 4096 && !bus.init_done; i++) begin
        @(negedge bus.clk);
      end
      if (!bus.init_done) fail("no init_done");
    endtask

    // one cycle: check what the design shows, then drive this cycle's inputs
    task step();
      @(negedge bus.clk);
      cycle++;
      check_outputs();
      drive_idle();
      act();
    endtask

    function void check_outputs();
      if (bus.cells_held != lub_cnt_t'(held)) begin
        fail($sformatf("cells_held %0d, model %0d", bus.cells_held, held));
      end
      for (int q = 0; q < int'(cfg.nq); q++) begin
        if (bus.queue_frames[q] != 16'(queues[q].size())) begin
          fail($sformatf(
               "queue %0d holds %0d frames, model %0d", q, bus.queue_frames[q], queues[q].size()));
        end
        if (bus.enq_frames[q] != 16'(enq_count[q])) fail($sformatf("enq_frames of queue %0d", q));
        if (bus.deq_frames[q] != 16'(deq_count[q])) fail($sformatf("deq_frames of queue %0d", q));
        if (bus.head_valid[q]) begin
          no_head[q] = 0;
          if (queues[q].size() == 0) begin
            fail($sformatf("queue %0d shows a head but is empty", q));
          end else if (bus.head[q].first != queues[q][0].cells[0]) begin
            fail($sformatf(
                 "queue %0d head %0d, model %0d", q, bus.head[q].first, queues[q][0].cells[0]));
          end else if (bus.head[q].desc != queues[q][0].desc()) begin
            fail($sformatf(
                 "queue %0d head descriptor %h, model %h", q, bus.head[q].desc, queues[q][0].desc()
                 ));
          end
        end else if (queues[q].size() != 0) begin
          no_head[q]++;
          if (no_head[q] == 16) fail($sformatf("queue %0d has frames and no head", q));
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (bus.chg_valid[k] != bus.free_valid[k]) fail($sformatf("charge %0d without free", k));
        if (bus.free_valid[k]) check_free(k, bus.free_ptr[k], bus.chg[k]);
      end
      if (due_cycle.size() != 0 && due_cycle[0] < cycle - 6) begin
        fail($sformatf("cell %0d read and not freed", due_ptr[0]));
        void'(due_ptr.pop_front());
        void'(due_cycle.pop_front());
      end
      check_done();
      check_budgets();
      for (int h = 0; h < int'(NUM_HOLDS); h++) begin
        bit parked;
        parked = pending[h] || pending_next[h] || side[h].size() != 0 || cside[h].size() != 0;
        if (bus.hold_parked[h] != parked) begin
          fail($sformatf("hold %0d parked %0b, model %0b", h, bus.hold_parked[h], parked));
        end
      end
      // slots of recent pops and of walked copies come back a few cycles late
      if (!bus.walker_idle) walker_busy_at = cycle;
      for (int p = 0; p < int'(NUM_RU); p++) begin
        while (pop_cycles[p].size() != 0 && pop_cycles[p][0] < cycle - 8) begin
          void'(pop_cycles[p].pop_front());
        end
        if (cycle - walker_busy_at > 16) flushed_slots[p] = 0;
      end
    endfunction

    // every copy returns its budget once, on its own port, after it has left its queue
    function void check_budgets();
      for (int p = 0; p < int'(NUM_RU); p++) begin
        int found;
        if (!bus.copy_rel_valid[p]) continue;
        found = -1;
        foreach (budget_due[p][i]) begin
          if (found < 0 && budget_due[p][i] == bus.copy_rel[p]) found = i;
        end
        if (found < 0) begin
          fail($sformatf(
               "port %0d returned copy budget %h of no copy that has left", p, bus.copy_rel[p]));
        end else begin
          budget_due[p].delete(found);
          stats["copy budgets returned"]++;
        end
      end
    endfunction

    function void budget_left(qm_frame f, int q);
      budget_due[q/NUM_PRIOS].push_back(f.budget(q / NUM_PRIOS));
    endfunction

    // port 1 also frees the cells whose last copy the walker counted
    function void check_free(int k, lub_ptr_t ptr, lub_charge_t chg);
      if (int'(ptr) >= int'(cfg.cells)) begin
        fail($sformatf("free of pointer %0d out of range", ptr));
        return;
      end
      if (k == 0) begin
        if (state[ptr] != CELL_READ && state[ptr] != CELL_COUNTED) begin
          fail($sformatf("release path freed %0d in state %s", ptr, state[ptr].name()));
        end
        foreach (due_ptr[i]) begin
          if (due_ptr[i] == ptr) begin
            due_ptr.delete(i);
            due_cycle.delete(i);
            break;
          end
        end
      end else if (state[ptr] != CELL_DISCARD && !(state[ptr] == CELL_COUNTED && walked[ptr])) begin
        fail($sformatf("walker freed %0d in state %s", ptr, state[ptr].name()));
      end
      if (chg != charge[ptr]) begin
        fail($sformatf("charge of %0d is %h, recorded %h", ptr, chg, charge[ptr]));
      end
      if (state[ptr] == CELL_COUNTED) begin
        stats["cells freed after the last copy"]++;
      end else begin
        stats[k==0?"cells freed after reads" : "cells freed by the walker"]++;
      end
      state[ptr] = CELL_FREE;
      free_list.push_back(ptr);
      held--;
    endfunction

    function void check_done();
      if (done_expect.size() == 0) begin
        if (bus.done_valid) fail("frame outcome without a frame");
        return;
      end
      if (!bus.done_valid) begin
        fail("frame outcome missing");
      end else begin
        done_t expected;
        expected = done_expect[0];
        if (bus.done_port != expected.port || bus.done_epoch != expected.epoch
            || bus.done_queue != expected.queue || bus.done_queue_valid != expected.queue_valid
            || bus.done_drop != expected.drop || bus.done_lossless != expected.lossless
            || bus.done_len != expected.len) begin
          fail($sformatf(
               "outcome port %0d epoch %0d queue %0d counted %0b drop %0b, model %0d %0d %0d %0b %0b",
               bus.done_port,
               bus.done_epoch,
               bus.done_queue,
               bus.done_queue_valid,
               bus.done_drop,
               expected.port,
               expected.epoch,
               expected.queue,
               expected.queue_valid,
               expected.drop
               ));
        end
      end
      void'(done_expect.pop_front());
    endfunction

    function int first_hold(logic [NUM_HOLDS-1:0] holds_hit);
      for (int h = 0; h < int'(NUM_HOLDS); h++) begin
        if (holds_hit[h]) return h;
      end
      return -1;
    endfunction

    function void push_queue(int q, qm_frame f);
      queues[q].push_back(f);
      enq_count[q]++;
    endfunction

    function void push_copies(qm_frame f, int cls);
      for (int p = 0; p < int'(NUM_RU); p++) begin
        if (f.members[p]) push_queue(p * NUM_PRIOS + cls, f);
      end
    endfunction

    function void act();
      bit outcome;
      bit busy;
      int h;
      busy = 1'b0;
      for (int i = 0; i < int'(NUM_HOLDS); i++) begin
        pending[i] |= pending_next[i];
        pending_next[i] = 1'b0;
        if (dropped[i]) released[i] = 1'b0;
        dropped[i] = 1'b0;
        busy |= pending[i];
      end
      outcome = (enq_next != null) || disc_next;
      if (bus.flush_ready != !(outcome || busy)) begin
        fail($sformatf(
             "flush_ready %0b with an outcome %0b and releases %0b", bus.flush_ready, outcome, busy
             ));
      end
      disc_next = 1'b0;
      if (enq_next != null) begin
        logic [NUM_HOLDS-1:0] hit;
        qm_frame f;
        f = enq_next;
        for (int i = 0; i < int'(NUM_HOLDS); i++) hit[i] = f.matched[i] && !released[i];
        h = first_hold(hit);
        if (f.mcast) begin
          // copies of one hold share a class, so a copy of another class is queued at once
          if (h >= 0 && (cside[h].size() == 0 || ccls[h] == f.cls)) begin
            if (cside[h].size() == 0) ccls[h] = f.cls;
            cside[h].push_back(f);
            stats["multicast frames parked"]++;
          end else begin
            push_copies(f, f.cls);
          end
        end else if (h >= 0) begin
          side[h].push_back(f);
          stats["frames parked"]++;
        end else begin
          push_queue(f.queue, f);
        end
        enq_next = null;
      end
      h = -1;
      for (int i = 0; i < int'(NUM_HOLDS) && h < 0; i++) begin
        if (pending[i]) h = i;
      end
      if (!outcome && h >= 0) begin
        int q;
        q = int'(holds[h].new_queue) - int'(cfg.queue_base);
        stats["side lists appended"]++;
        while (cside[h].size() != 0) push_copies(cside[h].pop_front(), ccls[h]);
        while (side[h].size() != 0) push_queue(q, side[h].pop_front());
        pending[h]  = 1'b0;
        released[h] = 1'b1;
      end
      read_engine();
      pop();
      flush();
      give_back();
      change_holds();
      ingress();
    endfunction

    // start, release and end remap holds
    function void change_holds();
      int h;
      h = $urandom_range(NUM_HOLDS - 1);
      if (!holds[h].valid) begin
        if (traffic_on && chance(
                hold_rate
            ) && cycle - idle_since[h] > 2 && side[h].size() == 0 && cside[h].size() == 0 &&
                !pending[h] && !pending_next[h]) begin
          lub_hold_t hold;
          int port;
          port = int'(cfg.in_base) + $urandom_range(cfg.num_in - 1);
          hold = '0;
          hold.valid = 1'b1;
          hold.pcp_hold = chance(30);
          hold.key = flow_key(lub_port_t'(port), FLOW_ID_W'($urandom_range(3)));
          // the hold of a removal takes only some PCPs of its flow
          hold.pcp_set = chance(50) ? '1 : NUM_PRIOS'($urandom);
          hold.epoch = lub_epoch_t'($urandom_range(1));
          hold.new_queue = lub_queue_t'(int'(cfg.queue_base) + rand_queue());
          holds[h] = hold;
          stats["holds"]++;
        end
      end else if (released[h]) begin
        if (chance(20) || !traffic_on) begin
          holds[h].valid = 1'b0;
          dropped[h] = 1'b1;
          idle_since[h] = cycle;
        end
      end else if (!pending[h] && !pending_next[h] && (chance(5) || !traffic_on)) begin
        bus.hold_release[h] = 1'b1;
        pending_next[h] = 1'b1;
      end
      for (int i = 0; i < int'(NUM_HOLDS); i++) bus.hold[i] = holds[i];
    endfunction

    // a flow hold takes its flow's frames, and those that miss the table only when bound for its
    // new queue; a PCP hold takes frames that miss the table and match no flow hold
    function logic [NUM_HOLDS-1:0] hold_match(qm_frame f);
      logic [NUM_HOLDS-1:0] flow_hit;
      logic [NUM_HOLDS-1:0] pcp_hit;
      for (int h = 0; h < int'(NUM_HOLDS); h++) begin
        lub_hold_t hold;
        bit current;
        bit to_new_queue;
        hold = holds[h];
        current = hold.valid && !epoch_before(f.epoch, hold.epoch);
        to_new_queue = !f.mcast && (int'(hold.new_queue) == int'(cfg.queue_base) + f.queue);
        flow_hit[h] = current && !hold.pcp_hold && f.flow_valid &&
            hold.key == {lub_port_t'(f.port), f.flow_id} && hold.pcp_set[f.pcp] &&
            (f.flow_hit || to_new_queue);
        pcp_hit[h] = current && hold.pcp_hold && !f.flow_hit &&
            hold.key[19:16] == lub_port_t'(f.port) && hold.key[2:0] == f.pcp;
        if (current && !hold.pcp_hold && f.flow_valid && hold.key == {lub_port_t'(f.port), f.flow_id}
            && !hold.pcp_set[f.pcp] && (f.flow_hit || to_new_queue)) begin
          stats["frames outside the PCP set of their flow hold"]++;
        end
      end
      return (flow_hit != '0) ? flow_hit : pcp_hit;
    endfunction

    function void follow_hold(qm_frame f);
      for (int h = 0; h < int'(NUM_HOLDS); h++) begin
        lub_hold_t hold;
        bit taken;
        hold = holds[h];
        if (!hold.valid || released[h] || epoch_before(f.epoch, hold.epoch)) continue;
        if (hold.pcp_hold) begin
          taken = !f.flow_hit && hold.key[19:16] == lub_port_t'(f.port) && hold.key[2:0] == f.pcp;
        end else begin
          taken = f.flow_hit && f.flow_valid && hold.key == {lub_port_t'(f.port), f.flow_id} &&
              hold.pcp_set[f.pcp];
        end
        if (taken) begin
          f.queue = int'(hold.new_queue) - int'(cfg.queue_base);
          return;
        end
      end
    endfunction

    function void expect_free(lub_ptr_t ptr);
      due_ptr.push_back(ptr);
      due_cycle.push_back(cycle);
    endfunction

    function void release_cell(qm_reader r, lub_budget_e budget);
      lub_release_t rel;
      rel.ptr = r.cursor;
      rel.budget = budget;
      rel.acct = r.frame.acct;
      rel.mcast = r.frame.mcast;
      rel.last = (r.idx == r.frame.cells.size() - 1);
      bus.rel_valid = 1'b1;
      bus.rel = rel;
      if (r.frame.mcast) bus.rel_members = r.frame.members;
      if (state[r.cursor] != CELL_LIVE) begin
        fail($sformatf("read of cell %0d in state %s", r.cursor, state[r.cursor].name()));
      end
      if (!r.frame.mcast) begin
        state[r.cursor] = CELL_READ;
        expect_free(r.cursor);
      end else begin
        remaining[r.cursor]--;
        if (remaining[r.cursor] == 0) begin
          state[r.cursor] = CELL_COUNTED;
          // a cell also counted by the walker is freed when the walker gets to it
          if (!walked[r.cursor]) expect_free(r.cursor);
        end
      end
    endfunction

    // walks each popped frame by chain reads and reports every cell read, readers in random order
    function void read_engine();
      qm_reader got;
      int picks[$];
      got = null;
      if (wait_reader != null) begin
        qm_reader r;
        lub_ptr_t expected_next;
        r = wait_reader;
        wait_reader = null;
        expected_next = r.frame.cells[r.idx+1];
        if (bus.chain_rd_data.next != expected_next || bus.chain_rd_data.budget != r.frame.budgets[r.idx])
        begin
          fail($sformatf(
               "chain of %0d gives %0d/%0d, model %0d/%0d",
               r.cursor,
               bus.chain_rd_data.next,
               bus.chain_rd_data.budget,
               expected_next,
               r.frame.budgets[r.idx]
               ));
        end
        release_cell(r, bus.chain_rd_data.budget);
        r.cursor = bus.chain_rd_data.next;
        r.idx++;
        r.waiting = 1'b0;
        got = r;
      end else begin
        foreach (readers[i]) begin
          if (readers[i].idx == readers[i].frame.cells.size() - 1) picks.push_back(i);
        end
        if (picks.size() != 0 && chance(70)) begin
          int i;
          i = picks[$urandom_range(picks.size()-1)];
          release_cell(readers[i], readers[i].frame.desc().last_budget);
          readers.delete(i);
        end
      end
      if (chance(80)) begin
        picks.delete();
        foreach (readers[i]) begin
          qm_reader r;
          r = readers[i];
          if (r != got && !r.waiting && r.idx < r.frame.cells.size() - 1) picks.push_back(i);
        end
        if (picks.size() != 0) begin
          qm_reader r;
          r = readers[picks[$urandom_range(picks.size()-1)]];
          bus.chain_rd_valid = 1'b1;
          bus.chain_rd_ptr = r.cursor;
          r.waiting = 1'b1;
          wait_reader = r;
        end
      end
    endfunction

    function void pop();
      int ready[$];
      int q;
      int limit;
      qm_frame f;
      bit ret;
      limit = cfg.mcast ? 8 : 4;
      if (force_pop >= 0) begin
        if (!bus.head_valid[force_pop] || readers.size() >= limit) return;
        q = force_pop;
        force_pop = -1;
        ret = force_return;
      end else begin
        if (readers.size() >= limit || !chance(pop_rate)) return;
        for (int i = 0; i < int'(cfg.nq); i++) begin
          if (bus.head_valid[i] && (pop_only < 0 || pop_only == i)) ready.push_back(i);
        end
        if (ready.size() == 0) return;
        q   = ready[$urandom_range(ready.size()-1)];
        ret = chance(ret_rate) && to_return.size() == 0 && cycle - last_return > 16;
      end
      bus.pop_valid = 1'b1;
      bus.pop_queue = 6'(q);
      f = queues[q].pop_front();
      deq_count[q]++;
      stats[f.mcast?"copies popped" : "frames popped"]++;
      if (f.mcast) begin
        slot_used[q/NUM_PRIOS]--;
        pop_cycles[q/NUM_PRIOS].push_back(cycle);
        budget_left(f, q);
      end
      if (ret) begin
        to_return.push_back(f);
        last_return = cycle;
      end else begin
        qm_reader r;
        r = new();
        r.frame = f;
        r.idx = 0;
        r.cursor = bus.head[q].first;
        r.waiting = 1'b0;
        readers.push_back(r);
      end
    endfunction

    function void discard(qm_frame f);
      foreach (f.cells[i]) begin
        if (state[f.cells[i]] != CELL_LIVE) begin
          fail($sformatf("discard of cell %0d in state %s", f.cells[i], state[f.cells[i]].name()));
        end
        state[f.cells[i]] = CELL_DISCARD;
      end
    endfunction

    // a copy that is flushed or returned counts as one read of each of its cells
    function void discard_copy(qm_frame f);
      foreach (f.cells[i]) begin
        lub_ptr_t c;
        c = f.cells[i];
        if (state[c] != CELL_LIVE || remaining[c] == 0) begin
          fail($sformatf("copy discard of cell %0d in state %s", c, state[c].name()));
        end
        walked[c] = 1'b1;
        remaining[c]--;
        if (remaining[c] == 0) state[c] = CELL_COUNTED;
      end
    endfunction

    function void flush();
      if (!flush_active && chance(flush_rate)) begin
        flush_active = 1'b1;
        flush_queue  = rand_queue();
      end
      if (!flush_active) return;
      bus.flush_valid = 1'b1;
      bus.flush_queue = 6'(flush_queue);
      if (bus.flush_ready) begin
        stats["flushes"]++;
        while (queues[flush_queue].size() != 0) begin
          qm_frame f;
          f = queues[flush_queue].pop_front();
          if (f.mcast) begin
            discard_copy(f);
            budget_left(f, flush_queue);
            slot_used[flush_queue/NUM_PRIOS]--;
            flushed_slots[flush_queue/NUM_PRIOS]++;
            stats["copies flushed"]++;
          end else begin
            discard(f);
            stats["frames flushed"]++;
          end
          deq_count[flush_queue]++;
        end
        flush_active = 1'b0;
        flush_cycle  = cycle;
      end
    endfunction

    function void give_back();
      qm_frame f;
      if (to_return.size() == 0 || !chance(50)) return;
      f = to_return.pop_front();
      bus.ret_valid = 1'b1;
      bus.ret_frame = '{first: f.cells[0], desc: f.desc()};
      if (f.mcast) begin
        discard_copy(f);
        stats["copies returned"]++;
      end else begin
        discard(f);
        stats["frames returned"]++;
      end
    endfunction

    function void ingress();
      int ports[$];
      int port;
      qm_frame f;
      if (!chance(ev_rate)) return;
      for (int i = 0; i < int'(cfg.num_in); i++) begin
        int p;
        p = int'(cfg.in_base) + i;
        if (building[p] != null || (traffic_on && (start_limit < 0 || started < start_limit))
            || (script.size() != 0 && script[0].port == p)) begin
          ports.push_back(p);
        end
      end
      if (ports.size() == 0) return;
      port = ports[$urandom_range(ports.size()-1)];
      if (building[port] == null) begin
        if (script.size() != 0 && script[0].port == port) begin
          building[port] = script.pop_front();
        end else begin
          building[port] = new_frame(port);
        end
      end
      f = building[port];
      if (f.abort_at == f.cells.size() || free_list.size() == 0) begin
        send_abort(f);
      end else begin
        send_cell(f);
      end
    endfunction

    // copy slots a port may still give to a new frame, counted high
    function int slots_taken(int p);
      int total;
      total = slot_used[p] + pop_cycles[p].size() + flushed_slots[p];
      foreach (building[i]) begin
        if (building[i] != null && building[i].mcast && building[i].admitted[p]) total++;
      end
      return total;
    endfunction

    function qm_frame make_frame(int port);
      qm_frame f;
      f = new();
      f.port = port;
      f.queue = rand_queue();
      f.planned = fixed_cells > 0 ? fixed_cells : $urandom_range(max_cells, 1);
      f.abort_at = chance(abort_rate) ? $urandom_range(f.planned - 1) : -1;
      f.acct = lub_acct_t'($urandom);
      f.epoch = lub_epoch_t'($urandom_range(1));
      f.ts = $urandom;
      f.pcp = PRIO_W'($urandom);
      f.flow_id = FLOW_ID_W'($urandom_range(3));
      f.flow_hit = 1'($urandom);
      f.flow_valid = f.flow_hit || 1'($urandom);
      f.len = FRAME_LEN_W'(f.planned * CELL_BYTES - $urandom_range(CELL_BYTES - 1));
      f.mcast = 1'b0;
      f.admitted = '0;
      f.members = '0;
      f.headroom = '0;
      f.cls = rand_cls();
      f.reason_set = 1'b0;
      f.named = -1;
      return f;
    endfunction

    // a multicast frame takes members of a random count among ports with copy slots to spare
    function qm_frame new_frame(int port);
      qm_frame f;
      f = make_frame(port);
      started++;
      if (cfg.mcast && chance(mcast_rate)) begin
        int room [$];
        int want;
        for (int p = 0; p < int'(NUM_RU); p++) begin
          if (slots_taken(p) < int'(cfg.copy_slots)) room.push_back(p);
        end
        room.shuffle();
        want = $urandom_range(NUM_RU, 1);
        for (int i = 0; i < want && i < room.size(); i++) f.admitted[room[i]] = 1'b1;
        f.mcast = (f.admitted != '0);
        copy_identity(f);
      end
      return f;
    endfunction

    // a copy is charged to its downlink ingress port-priority, some to copy headroom, and the
    // frame to a queue of the direction
    function void copy_identity(qm_frame f);
      f.acct.queue = lub_queue_t'(cfg.queue_base + $urandom_range(cfg.nq - 1));
      f.acct.in_port = lub_port_t'(f.port);
      f.acct.cls = PRIO_W'(f.cls);
      f.acct.mcast = 1'b1;
      f.headroom = f.admitted & NUM_RU'($urandom);
    endfunction

    function lub_rx_status_e bad_status();
      return lub_rx_status_e'($urandom_range(RX_OVERSIZE, RX_BAD_USER));
    endfunction

    // a queue of the other direction
    function int foreign_queue();
      int q;
      q = $urandom_range(NUM_QUEUES - cfg.nq - 1);
      if (q >= int'(cfg.queue_base)) q += cfg.nq;
      return q;
    endfunction

    // classification drops a frame at its first cell, and a budget drop may come at any cell.
    // a bad frame whose cells all found a budget carries no reason
    function void drop_reason(qm_frame f);
      int pick;
      pick = $urandom_range((f.cells.size() != 0) ? 1 : 3);
      f.status = chance(20) ? bad_status() : RX_OK;
      unique case (pick)
        0: f.drop = DROP_BUDGET;
        1: begin
          f.drop   = DROP_NONE;
          f.status = bad_status();
        end
        2: f.drop = DROP_DEST;
        default: f.drop = DROP_DISABLED;
      endcase
      if (f.drop == DROP_DEST && chance(50)) f.named = foreign_queue();
    endfunction

    function void send_abort(qm_frame f);
      lub_cell_ev_t ev;
      done_t done;
      if (!f.reason_set) drop_reason(f);
      ev = random_ev();
      ev.abort = 1'b1;
      ev.drop = f.drop;
      ev.hdr.port = lub_port_t'(f.port);
      ev.hdr.last = 1'b1;
      ev.hdr.epoch = f.epoch;
      ev.hdr.status = f.status;
      ev.hdr.frame_len = f.len;
      ev.res.dest.kind = f.mcast ? DEST_MCAST : DEST_UNICAST;
      if (f.drop == DROP_DEST && chance(30)) ev.res.dest.kind = DEST_DROP;
      ev.res.dest.dest = lub_queue_t'((f.named >= 0) ? f.named : cfg.queue_base + f.queue);
      ev.charge.acct = f.acct;
      bus.ev_valid = 1'b1;
      bus.ev = ev;
      discard(f);
      stats[f.cells.size()!=0?"frames aborted with cells" : "frames dropped"]++;
      disc_next = (f.cells.size() != 0);
      done.port = lub_port_t'(f.port);
      done.epoch = f.epoch;
      done.queue = ev.res.dest.dest;
      done.queue_valid = (ev.res.dest.kind == DEST_UNICAST) && (f.drop == DROP_BUDGET)
          && (f.status == RX_OK);
      done.drop = 1'b1;
      done.lossless = f.acct.lossless;
      done.len = f.len;
      done_expect.push_back(done);
      building[f.port] = null;
      stats[$sformatf("frames dropped with reason %s", f.drop.name())]++;
    endfunction

    // members without a free copy slot get no copy; without exact counts the ingress avoids them
    function void end_multicast(qm_frame f, ref done_t done);
      logic [NUM_RU-1:0] linked;
      string key;
      linked = f.admitted;
      for (int p = 0; p < int'(NUM_RU); p++) begin
        if (linked[p] && exact_slots && slot_used[p] >= int'(cfg.copy_slots)) begin
          linked[p] = 1'b0;
          stats["copies without a slot"]++;
        end
        if (linked[p]) slot_used[p]++;
      end
      f.members = linked;
      done.queue = f.acct.queue;
      done.queue_valid = (linked != '0);
      done.drop = (linked == '0);
      if (linked == '0) begin
        discard(f);
        disc_next = 1'b1;
        stats["multicast frames without a copy"]++;
        return;
      end
      foreach (f.cells[i]) begin
        remaining[f.cells[i]] = f.copies();
        walked[f.cells[i]] = 1'b0;
      end
      f.matched = hold_match(f);
      enq_next  = f;
      stats["multicast frames"]++;
      key = $sformatf("multicast frames with %0d copies", f.copies());
      stats[key]++;
    endfunction

    function void send_cell(qm_frame f);
      lub_cell_ev_t ev;
      int pick;
      lub_ptr_t ptr;
      lub_budget_e budget;
      bit last;
      pick = $urandom_range(free_list.size() - 1);
      ptr  = free_list[pick];
      free_list.delete(pick);
      if (state[ptr] != CELL_FREE) fail($sformatf("allocated cell %0d is not free", ptr));
      budget = lub_budget_e'($urandom_range(4, 1));
      last = (f.cells.size() == f.planned - 1);
      ev = random_ev();
      ev.abort = 1'b0;
      ev.ptr = ptr;
      ev.hdr.port = lub_port_t'(f.port);
      ev.hdr.first = (f.cells.size() == 0);
      ev.hdr.last = last;
      ev.hdr.epoch = f.epoch;
      ev.hdr.pcp = f.pcp;
      ev.hdr.flow_id = f.flow_id;
      ev.hdr.flow_valid = f.flow_valid;
      ev.hdr.status = RX_OK;
      if (last) begin
        ev.hdr.frame_len = f.len;
        ev.hdr.ts = f.ts;
      end
      // the committed tables send a frame that a hold takes to the hold's new queue
      if (last && !f.mcast) follow_hold(f);
      ev.res.dest.kind = f.mcast ? DEST_MCAST : DEST_UNICAST;
      if (f.mcast) begin
        ev.res.dest.dest = lub_queue_t'($urandom_range(NUM_MC_GROUPS - 1));
      end else begin
        ev.res.dest.dest = lub_queue_t'(cfg.queue_base + f.queue);
      end
      ev.res.dest.cls = PRIO_W'(f.cls);
      ev.res.flow_hit = f.flow_hit;
      ev.charge.budget = budget;
      ev.charge.acct = f.acct;
      ev.members = f.admitted;
      ev.copy_headroom = f.headroom;
      bus.ev_valid = 1'b1;
      bus.ev = ev;
      state[ptr] = CELL_LIVE;
      charge[ptr] = '{budget: budget, acct: f.acct};
      held++;
      f.cells.push_back(ptr);
      f.budgets.push_back(budget);
      if (last) begin
        done_t done;
        done.port = lub_port_t'(f.port);
        done.epoch = f.epoch;
        done.queue = ev.res.dest.dest;
        done.queue_valid = 1'b1;
        done.drop = 1'b0;
        done.lossless = f.acct.lossless;
        done.len = f.len;
        building[f.port] = null;
        if (f.mcast) begin
          end_multicast(f, done);
        end else begin
          f.matched = hold_match(f);
          enq_next  = f;
          stats["frames enqueued"]++;
        end
        done_expect.push_back(done);
      end
    endfunction

    function void set_rates(int ev, int aborts, int pop, int flush, int ret, int cells);
      ev_rate = ev;
      abort_rate = aborts;
      pop_rate = pop;
      flush_rate = flush;
      ret_rate = ret;
      max_cells = cells;
    endfunction

    function bit quiet();
      foreach (building[p]) begin
        if (building[p] != null) return 1'b0;
      end
      for (int q = 0; q < int'(cfg.nq); q++) begin
        if (queues[q].size() != 0) return 1'b0;
      end
      for (int h = 0; h < int'(NUM_HOLDS); h++) begin
        if (holds[h].valid || pending[h] || pending_next[h] || side[h].size() != 0
            || cside[h].size() != 0) begin
          return 1'b0;
        end
      end
      return enq_next == null && readers.size() == 0 && to_return.size() == 0 && !flush_active
          && script.size() == 0 && held == 0 && bus.cells_held == '0 && bus.walker_idle;
    endfunction

    // stop new frames and empty everything, by pops and flushes
    task drain(int flush_pct);
      int limit;
      traffic_on = 1'b0;
      set_rates(60, abort_rate, 90, flush_pct, 0, max_cells);
      limit = cycle + 40 * int'(cfg.cells) + 2000;
      while (!quiet() && cycle < limit) step();
      if (!quiet()) fail("the design did not drain");
    endtask

    // frames of one size into the fixed queue, from every ingress port
    task fill(int frames, int cells);
      int target;
      target = started + frames;
      start_limit = target;
      fixed_cells = cells;
      traffic_on = 1'b1;
      set_rates(100, 0, 0, 0, 0, cells);
      while (started < target) step();
      traffic_on  = 1'b0;
      start_limit = -1;
      while (queues[fixed_queue].size() != frames) step();
      set_rates(0, 0, 0, 0, 0, cells);
      repeat (4) step();
    endtask

    // the same queue popped as fast as its head allows
    task pop_rate_check();
      int frames;
      int start;
      int popped;
      frames = int'(cfg.cells) / 2;
      if (frames > 200) frames = 200;
      fixed_queue = 1;
      fill(frames, 1);
      pop_only = fixed_queue;
      set_rates(0, 0, 100, 0, 0, 1);
      start = cycle;
      while (queues[fixed_queue].size() != 0 && cycle < start + 8 * frames) step();
      popped = frames - queues[fixed_queue].size();
      $display("pop rate: %0d frames of one queue in %0d cycles", popped, cycle - start);
      if (popped != frames || cycle - start > 2 * frames + 4) begin
        fail($sformatf("popped %0d of %0d frames in %0d cycles", popped, frames, cycle - start));
      end
      pop_only = -1;
      fixed_queue = -1;
      fixed_cells = 0;
    endtask

    // one flush of a long queue, then the cycles until the walker has freed it
    task walker_rate_check();
      int frames;
      int start;
      int cells;
      frames = (int'(cfg.cells) - 8) / 4;
      if (frames > 250) frames = 250;
      cells = frames * 4;
      fixed_queue = 2;
      fill(frames, 4);
      flush_queue  = fixed_queue;
      flush_active = 1'b1;
      while (flush_active) step();
      start = flush_cycle;
      while ((held != 0 || !bus.walker_idle) && cycle < start + 4 * cells + 100) step();
      $display("walker rate: %0d cells freed in %0d cycles", cells, cycle - start);
      if (held != 0 || (cycle - start) * 100 > cells * 115 + 2000) begin
        fail($sformatf("walker freed %0d cells in %0d cycles", cells - held, cycle - start));
      end
      fixed_queue = -1;
      fixed_cells = 0;
    endtask

    function qm_frame dropped_frame(int queue, int cells, int abort_at, lub_drop_e drop,
                                    lub_rx_status_e status);
      qm_frame f;
      f = make_frame(int'(cfg.in_base));
      f.queue = queue;
      f.planned = cells;
      f.abort_at = abort_at;
      f.reason_set = 1'b1;
      f.drop = drop;
      f.status = status;
      return f;
    endfunction

    // frames of each drop reason on the first ingress port, of which only the good frames
    // without a budget count in their queue
    task drop_reasons();
      qm_frame frames[$];
      int limit;
      traffic_on = 1'b0;
      set_rates(100, 0, 0, 0, 0, 2);
      frames.push_back(dropped_frame(0, 2, 0, DROP_DISABLED, RX_OK));
      frames.push_back(dropped_frame(1, 2, 0, DROP_DEST, RX_OK));
      frames[$].named = foreign_queue();
      frames.push_back(dropped_frame(2, 2, 0, DROP_DISABLED, RX_RUNT));
      frames.push_back(dropped_frame(0, 3, 2, DROP_NONE, RX_RUNT));
      frames.push_back(dropped_frame(1, 3, 1, DROP_BUDGET, RX_BAD_USER));
      frames.push_back(dropped_frame(2, 3, 0, DROP_BUDGET, RX_OK));
      frames.push_back(dropped_frame(0, 3, 2, DROP_BUDGET, RX_OK));
      foreach (frames[i]) script.push_back(frames[i]);
      limit = cycle + 200;
      while ((script.size() != 0 || building[cfg.in_base] != null) && cycle < limit) step();
      if (cycle >= limit) fail("the dropped frames were not sent");
      drain(0);
      stats["drop reason cases"]++;
    endtask

    // directed cases of a build, after the random traffic
    virtual task directed();
    endtask

    task run();
      reset();
      $display("reset done at cycle %0d", cycle);
      traffic_on = 1'b1;
      hold_rate  = 10;
      mcast_rate = cfg.mcast ? 40 : 0;
      set_rates(70, 15, 40, 2, 10, cfg.cells > 1024 ? 12 : 6);
      repeat (cfg.cycles / 2) step();
      set_rates(90, 5, 20, 1, 5, cfg.cells > 1024 ? 72 : 8);
      repeat (cfg.cycles / 2) step();
      drain(2);
      $display("random traffic done at cycle %0d", cycle);
      mcast_rate = 0;
      pop_rate_check();
      drain(0);
      walker_rate_check();
      drain(0);
      drop_reasons();
      directed();
      // copy budgets come back a cycle after their descriptors
      repeat (8) step();
      final_checks();
      foreach (stats[name]) $display("%s: %0d", name, stats[name]);
      if (errors == 0) begin
        $display("TEST PASSED");
      end else begin
        $display("TEST FAILED with %0d errors", errors);
      end
    endtask

    function void final_checks();
      if (free_list.size() != int'(cfg.cells)) begin
        fail($sformatf("%0d of %0d cells free at the end", free_list.size(), cfg.cells));
      end
      if (bus.cells_held != '0) fail("cells held at the end");
      if (done_expect.size() != 0) fail("frame outcomes missing at the end");
      if (!bus.walker_idle) fail("walker busy at the end");
      for (int p = 0; p < int'(NUM_RU); p++) begin
        if (slot_used[p] != 0) fail($sformatf("port %0d holds %0d copy slots", p, slot_used[p]));
        if (budget_due[p].size() != 0) begin
          fail($sformatf("port %0d never returned %0d copy budgets", p, budget_due[p].size()));
        end
      end
    endfunction
  endclass

endpackage
