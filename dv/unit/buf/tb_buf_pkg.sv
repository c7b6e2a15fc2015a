package tb_buf_pkg;
  import lub_pkg::*;

  typedef bit [CELL_W-1:0] cell_t;

  // cycles from an accepted read to its data, with and without a wait for the bank
  localparam int FastRead = 3;
  localparam int SlowRead = FastRead + 1;

  typedef struct {
    int unsigned ptr;
    int unsigned tag;
    cell_t       data;
    cell_t       same_cycle_data;
    bit          same_cycle_write;
    int unsigned accepted;
    int          latency;
  } read_rec_t;

  typedef struct {
    bit          valid;
    int unsigned ptr;
    bit          lossless;
    int          latency;
  } read_req_t;

  class buf_bench #(
      int unsigned TAG_W = PORT_W
  );
    virtual tb_buf_if #(TAG_W) vif;

    // reference memory and reads in flight
    cell_t                     mem[int unsigned];
    int unsigned               reading[int unsigned];
    int unsigned               written               [       $];
    read_rec_t                 expected              [NUM_DIRS] [$];
    bit                        rd_pending            [NUM_DIRS];
    int                        pending_lat           [NUM_DIRS];
    int                        last_latency          [NUM_DIRS];

    int unsigned               errors;
    int unsigned               cycles;
    int unsigned               phase_cycles;

    // what the run went through
    int unsigned               reads;
    int unsigned               slow_reads;
    int unsigned               writes;
    int unsigned               refusals;
    int unsigned               rd_refusals;
    int unsigned               wr_stall              [NUM_DIRS];
    int unsigned               rd_stall              [NUM_DIRS];
    int unsigned               max_wr_stall;
    int unsigned               max_rd_stall;

    function new(virtual tb_buf_if #(TAG_W) vif);
      this.vif = vif;
      phase_cycles = 2000;
      void'($value$plusargs("PHASE_CYCLES=%d", phase_cycles));
    endfunction

    function void fail(string what);
      errors++;
      $error("cycle %0d: %s", cycles, what);
      if (errors >= 10) $fatal(1, "stopped after %0d failed checks", errors);
    endfunction

    function cell_t random_cell();
      cell_t value;
      for (int i = 0; i < CELL_W / 32; i++) value[32*i+:32] = $urandom;
      return value;
    endfunction

    function int unsigned make_ptr(int unsigned bank, int unsigned row);
      return bank * BANK_ROWS + row;
    endfunction

    // returned data against the reads in flight
    function void check_returns();
      read_rec_t rec;
      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        if (vif.rdata_valid[d]) begin
          if (expected[d].size() == 0) begin
            fail($sformatf("direction %0d returns data with no read in flight", d));
            continue;
          end
          rec = expected[d].pop_front();
          last_latency[d] = int'(cycles - rec.accepted);
          if (last_latency[d] < FastRead || last_latency[d] > SlowRead) begin
            fail($sformatf(
                 "direction %0d read of %0d returns after %0d cycles", d, rec.ptr, last_latency[d]
                 ));
          end
          if (rec.latency > 0 && last_latency[d] != rec.latency) begin
            fail($sformatf(
                 "direction %0d read of %0d returns after %0d cycles, expected %0d",
                 d,
                 rec.ptr,
                 last_latency[d],
                 rec.latency
                 ));
          end
          if (last_latency[d] == SlowRead) slow_reads++;
          if (int'(vif.rdata_tag[d]) != rec.tag) begin
            fail($sformatf("direction %0d tag %0d, expected %0d", d, vif.rdata_tag[d], rec.tag));
          end
          if (vif.rdata[d] != rec.data && !(rec.same_cycle_write && vif.rdata[d] == rec.same_cycle_data))
          begin
            fail($sformatf("direction %0d read of pointer %0d returns wrong data", d, rec.ptr));
          end
          reading[rec.ptr]--;
          if (reading[rec.ptr] == 0) reading.delete(rec.ptr);
        end
        if (expected[d].size() != 0 && cycles > expected[d][0].accepted + SlowRead) begin
          fail($sformatf("direction %0d read of %0d did not return", d, expected[d][0].ptr));
          void'(expected[d].pop_front());
        end
      end
    endfunction

    // one cycle: offers and reads, then writes where the buffer is ready
    task step(read_req_t rd[NUM_DIRS], bit offer[NUM_DIRS], int unsigned offer_ptr[NUM_DIRS],
              bit want_write[NUM_DIRS]);
      bit    write  [NUM_DIRS];
      cell_t data   [NUM_DIRS];
      read_rec_t rec;

      check_returns();
      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        if (!rd_pending[d]) begin
          vif.rd_valid[d] = rd[d].valid;
          if (rd[d].valid) begin
            vif.rd_ptr[d] = PTR_W'(rd[d].ptr);
            vif.rd_lossless[d] = rd[d].lossless;
            vif.rd_tag[d] = TAG_W'($urandom);
            pending_lat[d] = rd[d].latency;
            rd_pending[d] = 1'b1;
            reading[rd[d].ptr]++;
          end
        end
        vif.gnt_valid[d] = offer[d];
        vif.gnt_ptr[d]   = PTR_W'(offer_ptr[d]);
        vif.wr_valid[d]  = 1'b0;
      end
      #1;

      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        write[d] = want_write[d] && offer[d] && vif.wr_ready[d];
        data[d] = random_cell();
        vif.wr_valid[d] = write[d];
        vif.wr_ptr[d] = PTR_W'(offer_ptr[d]);
        vif.wr_data[d] = data[d];
        if (offer[d] && !vif.wr_ready[d]) begin
          refusals++;
          wr_stall[d]++;
          if (wr_stall[d] > max_wr_stall) max_wr_stall = wr_stall[d];
        end else begin
          wr_stall[d] = 0;
        end
      end

      // reads see writes accepted in earlier cycles, or either value for one in this cycle
      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        if (!vif.rd_ready[d]) begin
          rd_stall[d]++;
          if (rd_stall[d] > max_rd_stall) max_rd_stall = rd_stall[d];
        end else begin
          rd_stall[d] = 0;
        end
        if (!vif.rd_valid[d]) continue;
        if (!vif.rd_ready[d]) begin
          rd_refusals++;
          continue;
        end
        rec.ptr = int'(vif.rd_ptr[d]);
        rec.tag = int'(vif.rd_tag[d]);
        rec.data = mem[rec.ptr];
        rec.same_cycle_write = 1'b0;
        for (int w = 0; w < int'(NUM_DIRS); w++) begin
          if (write[w] && offer_ptr[w] == rec.ptr) begin
            rec.same_cycle_write = 1'b1;
            rec.same_cycle_data  = data[w];
          end
        end
        rec.accepted = cycles;
        rec.latency  = pending_lat[d];
        expected[d].push_back(rec);
        rd_pending[d] = 1'b0;
        reads++;
      end
      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        if (!write[d]) continue;
        mem[offer_ptr[d]] = data[d];
        written.push_back(offer_ptr[d]);
        if (written.size() > 4096) void'(written.pop_front());
        writes++;
      end

      @(negedge vif.clk_i);
      cycles++;
    endtask

    // a pointer in the given banks that no read in flight names
    function int unsigned pick_offer(int unsigned bank_lo, int unsigned bank_hi,
                                     int unsigned avoid);
      int unsigned ptr;
      for (int attempt = 0; attempt < 16; attempt++) begin
        ptr = make_ptr($urandom_range(bank_hi, bank_lo), $urandom_range(BANK_ROWS - 1));
        if (!reading.exists(ptr) && ptr != avoid) break;
      end
      return ptr;
    endfunction

    function int unsigned pick_read();
      int unsigned recent = written.size() < 16 ? written.size() : 16;
      if ($urandom_range(99) < 70) return written[written.size()-1-$urandom_range(recent-1)];
      return written[$urandom_range(written.size()-1)];
    endfunction

    task idle(int unsigned n);
      read_req_t   rd   [NUM_DIRS];
      bit          offer[NUM_DIRS];
      int unsigned ptr  [NUM_DIRS];
      bit          want [NUM_DIRS];
      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        rd[d].valid = 1'b0;
        offer[d] = 1'b0;
        ptr[d] = 0;
        want[d] = 1'b0;
      end
      repeat (n) step(rd, offer, ptr, want);
    endtask

    // writes a cell to each pointer, one direction at a time
    task fill(int unsigned ptrs[$]);
      read_req_t   rd   [NUM_DIRS];
      bit          offer[NUM_DIRS];
      int unsigned ptr  [NUM_DIRS];
      bit          want [NUM_DIRS];
      rd[0].valid = 1'b0;
      rd[1].valid = 1'b0;
      offer[1] = 1'b0;
      ptr[1] = 0;
      want = '{1'b1, 1'b0};
      foreach (ptrs[i]) begin
        offer[0] = 1'b1;
        ptr[0]   = ptrs[i];
        step(rd, offer, ptr, want);
      end
      idle(2);
    endtask

    // two reads of one bank: lossless first, ties alternate, the loser a cycle late
    task read_pair(int unsigned bank);
      read_req_t   rd         [NUM_DIRS];
      bit          offer      [NUM_DIRS];
      int unsigned ptr        [NUM_DIRS];
      bit          want       [NUM_DIRS];
      int          tie_winner;
      offer = '{1'b0, 1'b0};
      ptr   = '{0, 0};
      want  = '{1'b0, 1'b0};
      fill('{make_ptr(bank, 1), make_ptr(bank, 2)});

      rd[0] = '{1'b1, make_ptr(bank, 1), 1'b0, SlowRead};
      rd[1] = '{1'b1, make_ptr(bank, 2), 1'b1, FastRead};
      step(rd, offer, ptr, want);
      idle(4);
      rd[0] = '{1'b1, make_ptr(bank, 1), 1'b1, FastRead};
      rd[1] = '{1'b1, make_ptr(bank, 2), 1'b0, SlowRead};
      step(rd, offer, ptr, want);
      idle(4);

      rd[0] = '{1'b1, make_ptr(bank, 1), 1'b1, 0};
      rd[1] = '{1'b1, make_ptr(bank, 2), 1'b1, 0};
      step(rd, offer, ptr, want);
      idle(4);
      tie_winner = last_latency[0] == FastRead ? 0 : 1;
      rd[0].lossless = 1'b0;
      rd[1].lossless = 1'b0;
      step(rd, offer, ptr, want);
      idle(4);
      if (last_latency[tie_winner] != SlowRead || last_latency[1-tie_winner] != FastRead) begin
        fail("read ties did not alternate");
      end
    endtask

    // a write into a bank being read is held, displaces a later read, and is read back new
    task held_write(int unsigned bank);
      read_req_t   rd                         [NUM_DIRS];
      bit          offer                      [NUM_DIRS];
      int unsigned ptr                        [NUM_DIRS];
      bit          want                       [NUM_DIRS];
      int unsigned target = make_ptr(bank, 9);
      fill('{make_ptr(bank, 7), make_ptr(bank, 8)});

      rd[0] = '{1'b1, make_ptr(bank, 7), 1'b0, FastRead};
      rd[1].valid = 1'b0;
      offer = '{1'b0, 1'b0};
      ptr = '{0, 0};
      want = '{1'b0, 1'b0};
      step(rd, offer, ptr, want);

      rd[0].valid = 1'b0;
      rd[1] = '{1'b1, make_ptr(bank, 8), 1'b1, SlowRead};
      offer = '{1'b1, 1'b0};
      ptr = '{target, 0};
      want = '{1'b1, 1'b0};
      if (!vif.rd_ready[1]) fail("read refused with no retry pending");
      step(rd, offer, ptr, want);
      if (mem[target] != vif.wr_data[0]) fail("the write into a read bank was refused");

      rd[0] = '{1'b1, target, 1'b0, SlowRead};
      rd[1].valid = 1'b0;
      offer = '{1'b0, 1'b0};
      want = '{1'b0, 1'b0};
      step(rd, offer, ptr, want);
      idle(5);
    endtask

    // random traffic over a range of banks
    task random_phase(int unsigned length, int unsigned bank_lo, int unsigned bank_hi,
                      int unsigned write_pct, int unsigned read_pct, int unsigned lossless_pct);
      read_req_t   rd                     [NUM_DIRS];
      bit          offer                  [NUM_DIRS];
      int unsigned ptr                    [NUM_DIRS];
      bit          want                   [NUM_DIRS];
      int unsigned writes_before = writes;
      int unsigned reads_before = reads;
      repeat (length) begin
        for (int d = 0; d < int'(NUM_DIRS); d++) begin
          rd[d].valid = written.size() != 0 && $urandom_range(99) < read_pct;
          rd[d].ptr = rd[d].valid ? pick_read() : 0;
          rd[d].lossless = $urandom_range(99) < lossless_pct;
          rd[d].latency = 0;
          offer[d] = $urandom_range(99) < 95;
          want[d] = $urandom_range(99) < write_pct;
        end
        ptr[0] = pick_offer(bank_lo, bank_hi, ~0);
        ptr[1] = pick_offer(bank_lo, bank_hi, ptr[0]);
        step(rd, offer, ptr, want);
      end
      $display("buf: banks %0d to %0d, %0.2f writes and %0.2f reads per cycle", bank_lo, bank_hi,
               real'(writes - writes_before) / length, real'(reads - reads_before) / length);
      idle(4);
    endtask

    task run();
      vif.rst_ni = 1'b0;
      vif.gnt_valid = '0;
      vif.wr_valid = '0;
      vif.rd_valid = '0;
      repeat (3) @(negedge vif.clk_i);
      vif.rst_ni = 1'b1;
      idle(2);

      read_pair(5);
      held_write(7);
      random_phase(phase_cycles, 0, NUM_BANKS - 1, 85, 85, 30);
      random_phase(phase_cycles, 2, 3, 85, 85, 30);
      random_phase(phase_cycles, 3, 3, 85, 85, 30);
      random_phase(phase_cycles, 3, 3, 100, 100, 50);
      random_phase(phase_cycles, 0, NUM_BANKS - 1, 100, 100, 0);
      idle(6);
      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        if (expected[d].size() != 0) fail($sformatf("direction %0d reads still in flight", d));
      end

      $display("buf: %0d cycles, %0d writes, %0d reads (%0d after a retry), %0d read refusals",
               cycles, writes, reads, slow_reads, rd_refusals);
      $display("buf: %0d write refusals, longest %0d cycles, longest read refusal %0d cycles",
               refusals, max_wr_stall, max_rd_stall);
      if (max_wr_stall > 5 || max_rd_stall > 3) fail("a stall exceeds its bound");
      if (slow_reads == 0 || refusals == 0) fail("the run missed a case it is meant to cover");
    endtask
  endclass

endpackage
