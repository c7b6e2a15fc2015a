`include "lub_assert.svh"

module lub_buf_sched
  import lub_pkg::*;
#(
    parameter int unsigned TAG_W = PORT_W,
    parameter int unsigned WR_STALL_MAX = 5,
    parameter int unsigned RD_STALL_MAX = 3
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // allocator offers, so that readiness is known before a pointer is taken
    input  logic     [ NUM_DIRS-1:0]             gnt_valid_i,
    input  lub_ptr_t [ NUM_DIRS-1:0]             gnt_ptr_i,
    // writes
    input  logic     [ NUM_DIRS-1:0]             wr_valid_i,
    input  lub_ptr_t [ NUM_DIRS-1:0]             wr_ptr_i,
    output logic     [ NUM_DIRS-1:0]             wr_ready_o,
    output logic     [ NUM_DIRS-1:0]             wr_hold_o,
    // reads
    input  logic     [ NUM_DIRS-1:0]             rd_valid_i,
    input  lub_ptr_t [ NUM_DIRS-1:0]             rd_ptr_i,
    input  logic     [ NUM_DIRS-1:0]             rd_lossless_i,
    input  logic     [ NUM_DIRS-1:0][ TAG_W-1:0] rd_tag_i,
    output logic     [ NUM_DIRS-1:0]             rd_ready_o,
    output logic     [NUM_BANKS-1:0]             read_banks_o,
    // bank accesses in this cycle
    output logic     [NUM_BANKS-1:0]             bank_en_o,
    output logic     [NUM_BANKS-1:0]             bank_we_o,
    output logic     [NUM_BANKS-1:0][ ROW_W-1:0] bank_row_o,
    output logic     [NUM_BANKS-1:0]             bank_from_hold_o,
    output logic     [NUM_BANKS-1:0]             bank_dir_o,
    // read returns
    output logic     [ NUM_DIRS-1:0]             ret_valid_o,
    output logic     [ NUM_DIRS-1:0][BANK_W-1:0] ret_bank_o,
    output logic     [ NUM_DIRS-1:0][ TAG_W-1:0] ret_tag_o
);

  typedef logic [BANK_W-1:0] bank_t;

  // reads in their bank this cycle, retries for the next, writes held into this cycle
  logic     [ NUM_DIRS-1:0]            slot_valid_q;
  lub_ptr_t [ NUM_DIRS-1:0]            slot_ptr_q;
  logic     [ NUM_DIRS-1:0][TAG_W-1:0] slot_tag_q;
  logic     [ NUM_DIRS-1:0]            retry_valid_q;
  lub_ptr_t [ NUM_DIRS-1:0]            retry_ptr_q;
  logic     [ NUM_DIRS-1:0][TAG_W-1:0] retry_tag_q;
  logic     [ NUM_DIRS-1:0]            held_valid_q;
  lub_ptr_t [ NUM_DIRS-1:0]            held_ptr_q;
  logic     [ NUM_DIRS-1:0]            ret_valid_q;
  bank_t    [ NUM_DIRS-1:0]            ret_bank_q;
  logic     [ NUM_DIRS-1:0][TAG_W-1:0] ret_tag_q;
  logic                                write_lead_q;
  logic                                read_lead_q;
  logic                                guard_q;
  logic                                guard_last_q;

  logic     [NUM_BANKS-1:0]            busy_now;
  logic     [NUM_BANKS-1:0]            retry_banks;
  logic     [NUM_BANKS-1:0]            hold_banks;
  logic     [ NUM_DIRS-1:0]            rd_take;
  bank_t    [ NUM_DIRS-1:0]            rd_bank;
  logic                                read_pair;
  bank_t    [ NUM_DIRS-1:0]            offer_bank;
  logic     [ NUM_DIRS-1:0]            holdable;
  logic     [ NUM_DIRS-1:0]            ready_alone;
  logic                                shared;
  logic                                trail;
  bank_t    [ NUM_DIRS-1:0]            wr_bank;
  logic                                lead_now;
  logic     [ NUM_DIRS-1:0]            wr_now;
  logic     [ NUM_DIRS-1:0]            wr_hold;
  logic                                pair_winner;
  logic                                pair_tie;
  logic     [ NUM_DIRS-1:0]            rd_go;
  logic     [ NUM_DIRS-1:0]            rd_defer;
  logic     [ NUM_DIRS-1:0]            slot_valid_d;
  lub_ptr_t [ NUM_DIRS-1:0]            slot_ptr_d;
  logic     [ NUM_DIRS-1:0][TAG_W-1:0] slot_tag_d;
  logic     [ NUM_DIRS-1:0]            refused;
  logic                                contest_lost;

  // banks taken in this cycle and reserved for the next
  always_comb begin
    busy_now = '0;
    retry_banks = '0;
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      busy_now[ptr_bank(slot_ptr_q[d])] |= slot_valid_q[d];
      busy_now[ptr_bank(held_ptr_q[d])] |= held_valid_q[d];
      retry_banks[ptr_bank(retry_ptr_q[d])] |= retry_valid_q[d];
    end
  end

  // new reads are refused while a retry of their direction waits, and after a refused write
  always_comb begin
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      rd_ready_o[d] = !retry_valid_q[d] && !guard_q;
      rd_take[d] = rd_valid_i[d] && rd_ready_o[d];
      rd_bank[d] = ptr_bank(rd_ptr_i[d]);
    end
    read_pair = &rd_take && (rd_bank[0] == rd_bank[1]);
  end

  // write readiness from the offers, so it does not depend on either write
  always_comb begin
    trail = !write_lead_q;
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      offer_bank[d] = ptr_bank(gnt_ptr_i[d]);
      holdable[d] = !retry_banks[offer_bank[d]] && !(read_pair && rd_bank[0] == offer_bank[d]);
      ready_alone[d] = !busy_now[offer_bank[d]] || holdable[d];
    end
    shared = gnt_valid_i[write_lead_q] && (offer_bank[0] == offer_bank[1]);
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      if (d[0] == trail && shared) begin
        wr_ready_o[d] = !busy_now[offer_bank[d]] && holdable[d];
      end else begin
        wr_ready_o[d] = ready_alone[d];
      end
      refused[d] = gnt_valid_i[d] && !wr_ready_o[d];
    end
    contest_lost = refused[trail] && shared && ready_alone[trail];
  end

  // writes go to an idle bank now and are held otherwise, the lead first on a shared bank
  always_comb begin
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      wr_bank[d] = ptr_bank(wr_ptr_i[d]);
    end
    lead_now   = wr_valid_i[write_lead_q] && !busy_now[wr_bank[write_lead_q]];
    hold_banks = '0;
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      if (d[0] == write_lead_q) begin
        wr_now[d] = lead_now;
      end else begin
        wr_now[d] = wr_valid_i[d] && !busy_now[wr_bank[d]] && !(lead_now && wr_bank[0] == wr_bank[1]);
      end
      wr_hold[d] = wr_valid_i[d] && !wr_now[d];
      hold_banks[wr_bank[d]] |= wr_hold[d];
    end
  end

  // reads for the next cycle: retries, then new reads, lossless first on a shared bank
  always_comb begin
    pair_tie = rd_lossless_i[0] == rd_lossless_i[1];
    pair_winner = pair_tie ? read_lead_q : rd_lossless_i[1];
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      rd_go[d] = rd_take[d] && !retry_banks[rd_bank[d]] && !hold_banks[rd_bank[d]]
                 && !(read_pair && pair_winner != d[0]);
      rd_defer[d] = rd_take[d] && !rd_go[d];
      slot_valid_d[d] = retry_valid_q[d] || rd_go[d];
      slot_ptr_d[d] = retry_valid_q[d] ? retry_ptr_q[d] : rd_ptr_i[d];
      slot_tag_d[d] = retry_valid_q[d] ? retry_tag_q[d] : rd_tag_i[d];
    end
    read_banks_o = '0;
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      read_banks_o[ptr_bank(slot_ptr_d[d])] |= slot_valid_d[d];
    end
  end

  // bank ports
  always_comb begin
    bank_en_o = '0;
    bank_we_o = '0;
    bank_row_o = '0;
    bank_from_hold_o = '0;
    bank_dir_o = '0;
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      if (slot_valid_q[d]) begin
        bank_en_o[ptr_bank(slot_ptr_q[d])]  = 1'b1;
        bank_row_o[ptr_bank(slot_ptr_q[d])] = ptr_row(slot_ptr_q[d]);
      end
      if (held_valid_q[d]) begin
        bank_en_o[ptr_bank(held_ptr_q[d])] = 1'b1;
        bank_we_o[ptr_bank(held_ptr_q[d])] = 1'b1;
        bank_row_o[ptr_bank(held_ptr_q[d])] = ptr_row(held_ptr_q[d]);
        bank_from_hold_o[ptr_bank(held_ptr_q[d])] = 1'b1;
        bank_dir_o[ptr_bank(held_ptr_q[d])] = d[0];
      end
      if (wr_now[d]) begin
        bank_en_o[wr_bank[d]]  = 1'b1;
        bank_we_o[wr_bank[d]]  = 1'b1;
        bank_row_o[wr_bank[d]] = ptr_row(wr_ptr_i[d]);
        bank_dir_o[wr_bank[d]] = d[0];
      end
    end
  end

  assign wr_hold_o = wr_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_ptr_q <= '0;
      slot_tag_q <= '0;
      retry_valid_q <= '0;
      retry_ptr_q <= '0;
      retry_tag_q <= '0;
      held_valid_q <= '0;
      held_ptr_q <= '0;
      ret_valid_q <= '0;
      ret_bank_q <= '0;
      ret_tag_q <= '0;
      write_lead_q <= 1'b0;
      read_lead_q <= 1'b0;
      guard_q <= 1'b0;
      guard_last_q <= 1'b0;
    end else begin
      slot_valid_q <= slot_valid_d;
      slot_ptr_q <= slot_ptr_d;
      slot_tag_q <= slot_tag_d;
      retry_valid_q <= rd_defer;
      retry_ptr_q <= rd_ptr_i;
      retry_tag_q <= rd_tag_i;
      held_valid_q <= wr_hold;
      held_ptr_q <= wr_ptr_i;
      ret_valid_q <= slot_valid_q;
      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        ret_bank_q[d] <= ptr_bank(slot_ptr_q[d]);
      end
      ret_tag_q <= slot_tag_q;
      if (contest_lost) begin
        write_lead_q <= trail;
      end
      if (read_pair && pair_tie && !hold_banks[rd_bank[0]]) begin
        read_lead_q <= !read_lead_q;
      end
      // at most two guard cycles in a row, then reads get one
      guard_q <= (|refused) && !(guard_q && guard_last_q);
      guard_last_q <= guard_q;
    end
  end

  assign ret_valid_o = ret_valid_q;
  assign ret_bank_o  = ret_bank_q;
  assign ret_tag_o   = ret_tag_q;

`ifndef SYNTHESIS
  logic [ NUM_DIRS-1:0][7:0] wr_stall_q;
  logic [ NUM_DIRS-1:0][7:0] rd_stall_q;
  logic [NUM_BANKS-1:0][2:0] bank_users;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_stall_q <= '0;
      rd_stall_q <= '0;
    end else begin
      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        wr_stall_q[d] <= refused[d] ? wr_stall_q[d] + 8'd1 : 8'd0;
        rd_stall_q[d] <= rd_ready_o[d] ? 8'd0 : rd_stall_q[d] + 8'd1;
      end
    end
  end

  always_comb begin
    bank_users = '0;
    for (int d = 0; d < int'(NUM_DIRS); d++) begin
      bank_users[ptr_bank(slot_ptr_q[d])] += 3'(slot_valid_q[d]);
      bank_users[ptr_bank(held_ptr_q[d])] += 3'(held_valid_q[d]);
      bank_users[wr_bank[d]] += 3'(wr_now[d]);
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    `LUB_ASSERT(OneAccessPerBank, bank_users[b] <= 3'd1)
  end
  for (genvar d = 0; d < NUM_DIRS; d++) begin : g_dir_check
    `LUB_ASSERT(WriteIsOffer, wr_valid_i[d] |-> gnt_valid_i[d] && wr_ptr_i[d] == gnt_ptr_i[d])
    `LUB_ASSERT(WriteOnlyWhenReady, wr_valid_i[d] |-> wr_ready_o[d])
    `LUB_ASSERT(RefusedOnlyWhenCrowded,
                refused[d] |-> busy_now[offer_bank[d]] || (d[0] == trail && shared))
    `LUB_ASSERT(WriteStallBounded, refused[d] |-> wr_stall_q[d] < 8'(WR_STALL_MAX))
    `LUB_ASSERT(ReadStallBounded, !rd_ready_o[d] |-> rd_stall_q[d] < 8'(RD_STALL_MAX))
    `LUB_ASSERT(RetryNotHeldOff, retry_valid_q[d] |-> !hold_banks[ptr_bank(retry_ptr_q[d])])
    `LUB_ASSERT(ReadValidStable,
                rd_valid_i[d] && !rd_ready_o[d] |=> rd_valid_i[d] && $stable(rd_ptr_i[d]))
  end
  `LUB_ASSERT(DeferredReadsApart, &rd_defer |-> rd_bank[0] != rd_bank[1])
  `LUB_ASSERT(HeldWritesApart, &wr_hold |-> wr_bank[0] != wr_bank[1])
  `LUB_ASSERT(GuardAtMostTwo, !(guard_q && guard_last_q && $past(guard_last_q)))
`endif

endmodule
