package tb_alloc_pkg;

  // free cells as the writers and the queue managers see them
  class alloc_model #(
      int unsigned CELLS = 16384,
      int unsigned BANKS = 16
  );
    localparam int unsigned ROWS = CELLS / BANKS;

    bit          is_free    [CELLS];
    int unsigned bank_free  [BANKS];
    int unsigned count;
    int unsigned held       [BANKS] [$];
    int unsigned held_total;

    function new();
      foreach (is_free[p]) is_free[p] = 1'b1;
      foreach (bank_free[b]) bank_free[b] = ROWS;
      count = CELLS;
      held_total = 0;
    endfunction

    function int unsigned bank_of(int unsigned ptr);
      return ptr / ROWS;
    endfunction

    function bit take(int unsigned ptr);
      if (ptr >= CELLS || !is_free[ptr]) return 1'b0;
      is_free[ptr] = 1'b0;
      bank_free[bank_of(ptr)]--;
      count--;
      held[bank_of(ptr)].push_back(ptr);
      held_total++;
      return 1'b1;
    endfunction

    // the pointer leaves the held set when it is chosen for a free
    function int unsigned unhold(int unsigned bank, int unsigned index);
      int unsigned ptr = held[bank][index];
      held[bank][index] = held[bank][held[bank].size()-1];
      void'(held[bank].pop_back());
      held_total--;
      return ptr;
    endfunction

    function void release_ptr(int unsigned ptr);
      is_free[ptr] = 1'b1;
      bank_free[bank_of(ptr)]++;
      count++;
    endfunction

    function int unsigned banks_with_free();
      int unsigned n = 0;
      foreach (bank_free[b]) if (bank_free[b] != 0) n++;
      return n;
    endfunction
  endclass

  class alloc_bench #(
      int unsigned CELLS = 16384,
      int unsigned BANKS = 16,
      int unsigned NUM_FREE = 4,
      int unsigned FREE_PER_BANK = 4
  );
    localparam int unsigned ROWS = CELLS / BANKS;
    localparam int unsigned P_W = $clog2(CELLS);

    virtual tb_alloc_if #(CELLS, BANKS, NUM_FREE) vif;
    alloc_model #(CELLS, BANKS) model;

    int unsigned errors;
    int unsigned cycles;
    int unsigned phase_cycles;
    bit check_bubble;
    bit [BANKS-1:0] read_banks_last;
    bit [BANKS-1:0] held_last;
    int unsigned free_last[BANKS];

    // what the run went through
    int unsigned grants;
    int unsigned pair_grants;
    int unsigned busy_grants;
    int unsigned same_bank_pairs;
    int unsigned single_bank_cycles;
    int unsigned empty_cycles;
    int unsigned frees;

    function new(virtual tb_alloc_if #(CELLS, BANKS, NUM_FREE) vif);
      this.vif = vif;
      model = new();
      foreach (free_last[b]) free_last[b] = ROWS;
      phase_cycles = 3000;
      void'($value$plusargs("PHASE_CYCLES=%d", phase_cycles));
    endfunction

    function void fail(string what);
      errors++;
      $error("cycle %0d: %s", cycles, what);
      if (errors >= 10) $fatal(1, "stopped after %0d failed checks", errors);
    endfunction

    function longint unsigned key(int unsigned bank);
      bit [BANKS-1:0] busy = read_banks_last | held_last;
      return {31'b0, !busy[bank], free_last[bank]};
    endfunction

    // outputs of the current cycle against the model
    function void check();
      int unsigned offers = 0;
      int unsigned needed;
      int unsigned offer_bank [2];
      for (int d = 0; d < 2; d++) begin
        offer_bank[d] = model.bank_of(int'(vif.gnt_ptr[d]));
        if (vif.gnt_valid[d]) begin
          offers++;
          if (!model.is_free[vif.gnt_ptr[d]]) begin
            fail($sformatf("stream %0d is offered pointer %0d, which is not free", d, vif.gnt_ptr[d]
                 ));
          end
        end
      end
      if (32'(vif.free_count) != model.count) begin
        fail($sformatf("free count %0d, model %0d", vif.free_count, model.count));
      end
      if (&vif.gnt_valid && vif.gnt_ptr[0] == vif.gnt_ptr[1]) begin
        fail($sformatf("pointer %0d offered to both streams", vif.gnt_ptr[0]));
      end
      if (!check_bubble) return;

      needed = model.count < 2 ? model.count : 2;
      if (needed == 2 && model.banks_with_free() == 1 && offers == 1) begin
        // a single bank sustains one grant per cycle once its cache is spent
        single_bank_cycles++;
        needed = 1;
      end
      if (offers < needed) begin
        fail($sformatf("grant bubble: %0d offers with %0d free cells", offers, model.count));
      end
      if (model.count == 0) empty_cycles++;

      // steering: idle banks first, then the most free cells
      for (int d = 0; d < 2; d++) begin
        if (!vif.gnt_valid[d]) continue;
        for (int b = 0; b < int'(BANKS); b++) begin
          if (model.bank_free[b] == 0) continue;
          if (b == offer_bank[0] && vif.gnt_valid[0]) continue;
          if (b == offer_bank[1] && vif.gnt_valid[1]) continue;
          if (key(b) > key(offer_bank[d])) begin
            fail($sformatf(
                 "stream %0d offered bank %0d while bank %0d ranks higher", d, offer_bank[d], b));
          end
        end
      end
      if (&vif.gnt_valid && offer_bank[0] == offer_bank[1] && model.banks_with_free() > 1) begin
        fail("both offers in one bank while other banks have free cells");
      end
    endfunction

    // one cycle: check, drive the takes, frees and reads, and follow in the model
    task step(bit [1:0] want, int unsigned free_ptrs[$], bit [BANKS-1:0] read_banks);
      bit [1:0] take;
      bit [BANKS-1:0] busy;
      bit [BANKS-1:0] held_next;
      int unsigned bank[2];
      int unsigned counts_now[BANKS];

      check();
      busy = read_banks_last | held_last;
      take = want & vif.gnt_valid;
      held_next = '0;
      counts_now = model.bank_free;
      for (int d = 0; d < 2; d++) begin
        bank[d] = model.bank_of(int'(vif.gnt_ptr[d]));
        if (take[d]) begin
          void'(model.take(int'(vif.gnt_ptr[d])));
          grants++;
          if (busy[bank[d]]) begin
            held_next[bank[d]] = 1'b1;
            busy_grants++;
          end
        end
      end
      if (&take) begin
        pair_grants++;
        if (bank[0] == bank[1]) begin
          held_next[bank[0]] = 1'b1;
          same_bank_pairs++;
        end
      end

      if (free_ptrs.size() > NUM_FREE) fail("testbench asked for too many frees");
      vif.free_valid = '0;
      vif.free_ptr   = '0;
      foreach (free_ptrs[i]) begin
        vif.free_valid[i] = 1'b1;
        vif.free_ptr[i]   = P_W'(free_ptrs[i]);
        model.release_ptr(free_ptrs[i]);
        frees++;
      end
      vif.gnt_take = take;
      vif.read_banks = read_banks;

      free_last = counts_now;
      read_banks_last = read_banks;
      held_last = held_next;
      @(negedge vif.clk_i);
      cycles++;
    endtask

    function int unsigned random_held_bank();
      int unsigned pick = $urandom_range(model.held_total - 1);
      for (int b = 0; b < int'(BANKS); b++) begin
        if (pick < model.held[b].size()) return b;
        pick -= model.held[b].size();
      end
      return 0;
    endfunction

    // up to n held pointers, from one bank or from any, at most per_bank_limit in one bank
    function void choose_frees(int unsigned n, int only_bank, int unsigned per_bank_limit,
                               ref int unsigned ptrs[$]);
      int unsigned per_bank[BANKS];
      ptrs.delete();
      for (int attempt = 0; attempt < int'(2 * n) && ptrs.size() < n; attempt++) begin
        int unsigned bank;
        if (model.held_total == 0) break;
        bank = only_bank >= 0 ? only_bank : random_held_bank();
        if (model.held[bank].size() == 0 || per_bank[bank] >= per_bank_limit) continue;
        per_bank[bank]++;
        ptrs.push_back(model.unhold(bank, $urandom_range(model.held[bank].size() - 1)));
      end
    endfunction

    function bit [BANKS-1:0] random_reads(int unsigned density_pct);
      bit [BANKS-1:0] reads = '0;
      for (int b = 0; b < int'(BANKS); b++) reads[b] = $urandom_range(99) < density_pct;
      return reads;
    endfunction

    task idle(int unsigned n);
      int unsigned none[$];
      repeat (n) step(2'b00, none, '0);
    endtask

    task drain_all();
      int unsigned none[$];
      int unsigned limit = CELLS;
      while (model.count != 0 && limit != 0) begin
        step(2'b11, none, '0);
        limit--;
      end
      if (model.count != 0) fail("the buffer did not drain");
    endtask

    function void expect_offers(int unsigned n, int bank);
      int unsigned offers = 0;
      for (int d = 0; d < 2; d++) begin
        if (!vif.gnt_valid[d]) continue;
        offers++;
        if (bank >= 0 && model.bank_of(int'(vif.gnt_ptr[d])) != bank) begin
          fail($sformatf(
               "offer in bank %0d, expected bank %0d", model.bank_of(int'(vif.gnt_ptr[d])), bank));
        end
      end
      if (offers != n) fail($sformatf("%0d offers, expected %0d", offers, n));
    endfunction

    // the last two free cells lie in one bank, and both streams take them together
    task last_two_in_one_bank(int unsigned bank);
      int unsigned ptrs[$];
      int unsigned none[$];
      drain_all();
      choose_frees(2, bank, NUM_FREE, ptrs);
      step(2'b00, ptrs, '0);
      expect_offers(2, bank);
      step(2'b11, none, '0);
      expect_offers(0, -1);
      if (model.count != 0) fail("the last two cells were not both granted");
    endtask

    // the free cells lie only in a bank that is read in every cycle
    task only_in_read_bank(int unsigned bank);
      int unsigned ptrs[$];
      int unsigned none[$];
      bit [BANKS-1:0] reads;
      drain_all();
      choose_frees(3, bank, NUM_FREE, ptrs);
      step(2'b00, ptrs, BANKS'(1) << bank);
      for (int i = 0; i < 4 && model.count != 0; i++) begin
        reads = random_reads(30) | (BANKS'(1) << bank);
        expect_offers(model.count < 2 ? model.count : 2, bank);
        step(i == 0 ? 2'b01 : 2'b10, none, reads);
      end
      if (model.count != 0) fail("cells in a read bank were not granted");
    endtask

    // both streams take the last two cells in the cycle that another cell is freed
    task last_two_with_free(int unsigned first_bank, int unsigned second_bank,
                            int unsigned free_bank, bit read_free_bank);
      int unsigned ptrs[$];
      int unsigned freed[$];
      int unsigned none[$];
      bit [BANKS-1:0] reads;
      drain_all();
      choose_frees(1, first_bank, NUM_FREE, ptrs);
      choose_frees(1, second_bank, NUM_FREE, freed);
      ptrs.push_back(freed[0]);
      step(2'b00, ptrs, '0);
      choose_frees(1, free_bank, NUM_FREE, freed);
      reads = read_free_bank ? BANKS'(1) << free_bank : '0;
      expect_offers(2, -1);
      step(2'b11, freed, reads);
      expect_offers(1, free_bank);
      for (int d = 0; d < 2; d++) begin
        if (vif.gnt_valid[d] && vif.gnt_ptr[d] != P_W'(freed[0])) begin
          fail($sformatf("the freed pointer %0d is not the one offered", freed[0]));
        end
      end
      step(2'b11, none, reads);
      if (model.count != 0) fail("the freed cell was not granted");
    endtask

    // random traffic: takes, frees of random held cells and random read banks
    task random_phase(int unsigned length, int unsigned take_pct, int unsigned free_max,
                      int unsigned target, int unsigned read_pct, int only_bank);
      int unsigned ptrs[$];
      bit [1:0] want;
      int unsigned n;
      repeat (length) begin
        want = {$urandom_range(99) < take_pct, $urandom_range(99) < take_pct};
        if (model.count < target) n = $urandom_range(free_max);
        else n = $urandom_range(99) < 10 ? 1 : 0;
        choose_frees(n, only_bank, FREE_PER_BANK, ptrs);
        step(want, ptrs, random_reads(read_pct));
      end
    endtask

    task run();
      vif.rst_ni = 1'b0;
      vif.gnt_take = '0;
      vif.read_banks = '0;
      vif.free_valid = '0;
      vif.free_ptr = '0;
      repeat (3) @(negedge vif.clk_i);
      vif.rst_ni = 1'b1;
      idle(2);
      check_bubble = 1'b1;

      random_phase(phase_cycles / 2, 50, NUM_FREE, CELLS, 12, -1);
      last_two_in_one_bank(BANKS - 1);
      last_two_in_one_bank(0);
      only_in_read_bank(1);
      last_two_with_free(2 % BANKS, 3 % BANKS, 2 % BANKS, 1'b0);
      last_two_with_free(1, 1, 0, 1'b1);
      last_two_with_free(0, 0, 0, 1'b1);

      random_phase(phase_cycles, 90, 3, 8, 15, -1);
      random_phase(phase_cycles, 90, 2, 6, 30, int'($urandom_range(BANKS - 1)));
      random_phase(phase_cycles, 70, NUM_FREE, CELLS / 2, 12, -1);
      random_phase(phase_cycles, 95, 2, CELLS / 4, 50, -1);
      random_phase(phase_cycles, 90, 3, 8, 90, -1);
      drain_all();
      random_phase(phase_cycles, 30, NUM_FREE, CELLS, 12, -1);
      idle(4);

      $display(
          "alloc: %0d cycles, %0d grants (%0d in pairs, %0d into busy banks, %0d pairs in one bank)",
          cycles, grants, pair_grants, busy_grants, same_bank_pairs);
      $display("alloc: %0d frees, %0d empty cycles, %0d single-bank cycles with one offer", frees,
               empty_cycles, single_bank_cycles);
      if (busy_grants == 0 || same_bank_pairs == 0 || empty_cycles == 0) begin
        fail("the run missed a case it is meant to cover");
      end
    endtask
  endclass

endpackage
