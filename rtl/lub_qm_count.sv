`include "lub_assert.svh"

module lub_qm_count
  import lub_pkg::*;
#(
    parameter  int unsigned CELLS    = NUM_CELLS,
    localparam int unsigned COPIES_W = $clog2(NUM_RU + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    output logic                        init_done_o,
    // cells read by the read engine
    input  logic                        rel_valid_i,
    // the last-cell flag serves the read engine only
    /* verilator lint_off UNUSEDSIGNAL */
    input  lub_release_t                rel_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [  NUM_RU-1:0] rel_members_i,
    // cells walked by the discard walker, counted when they belong to copies
    input  logic                        walk_valid_i,
    input  lub_ptr_t                    walk_ptr_i,
    input  logic         [COPIES_W-1:0] walk_copies_i,
    input  lub_charge_t                 walk_charge_i,
    output logic                        walk_room_o,
    output logic                        idle_o,
    // frees and charge returns of the read lane and of the walk lane
    output logic                        free_valid_o,
    output lub_ptr_t                    free_ptr_o,
    output lub_charge_t                 chg_o,
    output logic                        walk_free_valid_o,
    output lub_ptr_t                    walk_free_ptr_o,
    output lub_charge_t                 walk_chg_o
);

  localparam int unsigned ADDR_W = $clog2(CELLS);
  localparam int unsigned NUM_BANKS_USED = (CELLS > BANK_ROWS) ? CELLS / BANK_ROWS : 1;
  localparam int unsigned ROWS = CELLS / NUM_BANKS_USED;
  localparam int unsigned ROW_AW = $clog2(ROWS);
  localparam int unsigned WALK_DEPTH = 4;
  localparam int unsigned WALK_COUNT_W = $clog2(WALK_DEPTH + 1);

  typedef logic [COPIES_W-1:0] reads_t;

  typedef struct packed {
    lub_ptr_t    ptr;
    reads_t      copies;
    lub_charge_t charge;
  } count_req_t;

  function automatic reads_t member_count(logic [NUM_RU-1:0] members);
    reads_t total;
    total = '0;
    for (int m = 0; m < int'(NUM_RU); m++) begin
      total = total + reads_t'(members[m]);
    end
    return total;
  endfunction

  // clearing pass, every bank at once
  logic              init_q;
  logic [ROW_AW-1:0] init_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q     <= 1'b1;
      init_row_q <= '0;
    end else if (init_q) begin
      init_row_q <= init_row_q + ROW_AW'(1);
      if (32'(init_row_q) == ROWS - 1) begin
        init_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_q;

  // walked cells, one lane of their own; a cell with no copies is freed without a count
  count_req_t                    walk_push;
  count_req_t                    walk_head;
  logic                          walk_empty;
  logic                          walk_pop;
  logic       [WALK_COUNT_W-1:0] walk_count;

  /* verilator lint_off UNUSEDSIGNAL */
  // room is judged on the count
  logic                          walk_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign walk_push = '{ptr: walk_ptr_i, copies: walk_copies_i, charge: walk_charge_i};

  lub_fifo #(
      .DEPTH(WALK_DEPTH),
      .WIDTH($bits(count_req_t))
  ) u_walk_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (walk_valid_i),
      .push_data_i(walk_push),
      .full_o     (walk_full),
      .pop_i      (walk_pop),
      .pop_data_o (walk_head),
      .empty_o    (walk_empty),
      .count_o    (walk_count)
  );

  // three walked cells can be in flight towards the queue
  assign walk_room_o = (32'(walk_count) + 3 <= WALK_DEPTH);

  // stage 0: each lane reads its count
  logic       rel_counted;
  count_req_t rel_req;
  logic       walk_counted;

  assign walk_pop = !walk_empty;
  assign walk_counted = walk_head.copies != '0;
  assign rel_counted = rel_i.mcast;
  assign rel_req = '{
          ptr: rel_i.ptr,
          copies: member_count(rel_members_i),
          charge: '{budget: rel_i.budget, acct: rel_i.acct}
      };

  // stage 1: add the read, write back, free on the last copy
  logic       rel_valid_q;
  logic       rel_counted_q;
  count_req_t rel_q;
  logic       walk_valid_q;
  logic       walk_counted_q;
  count_req_t walk_q;
  reads_t     rel_stored;
  reads_t     walk_stored;
  reads_t     rel_prior;
  reads_t     walk_prior;
  reads_t     rel_reads;
  reads_t     walk_reads;
  logic       meet;
  logic       rel_done;
  logic       walk_done;
  logic       rel_write;
  logic       walk_write;
  reads_t     rel_value;
  reads_t     walk_value;

  // writes of the previous cycle, which the memory reads of this cycle missed
  logic       rel_last_q;
  lub_ptr_t   rel_last_ptr_q;
  reads_t     rel_last_value_q;
  logic       walk_last_q;
  lub_ptr_t   walk_last_ptr_q;
  reads_t     walk_last_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_q    <= 1'b0;
      rel_counted_q  <= 1'b0;
      walk_valid_q   <= 1'b0;
      walk_counted_q <= 1'b0;
      rel_last_q     <= 1'b0;
      walk_last_q    <= 1'b0;
    end else begin
      rel_valid_q    <= rel_valid_i;
      rel_counted_q  <= rel_valid_i && rel_counted;
      walk_valid_q   <= walk_pop;
      walk_counted_q <= walk_pop && walk_counted;
      rel_last_q     <= rel_write;
      walk_last_q    <= walk_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rel_valid_i) begin
      rel_q <= rel_req;
    end
    if (walk_pop) begin
      walk_q <= walk_head;
    end
    if (rel_write) begin
      rel_last_ptr_q   <= rel_q.ptr;
      rel_last_value_q <= rel_value;
    end
    if (walk_write) begin
      walk_last_ptr_q   <= walk_q.ptr;
      walk_last_value_q <= walk_value;
    end
  end

  always_comb begin
    rel_prior = rel_stored;
    if (rel_last_q && (rel_last_ptr_q == rel_q.ptr)) begin
      rel_prior = rel_last_value_q;
    end else if (walk_last_q && (walk_last_ptr_q == rel_q.ptr)) begin
      rel_prior = walk_last_value_q;
    end
    walk_prior = walk_stored;
    if (rel_last_q && (rel_last_ptr_q == walk_q.ptr)) begin
      walk_prior = rel_last_value_q;
    end else if (walk_last_q && (walk_last_ptr_q == walk_q.ptr)) begin
      walk_prior = walk_last_value_q;
    end
  end

  // both lanes on one cell in one cycle: the release lane counts both reads and alone writes
  assign meet = rel_counted_q && walk_counted_q && (rel_q.ptr == walk_q.ptr);
  assign rel_reads = rel_prior + reads_t'(1) + reads_t'(meet);
  assign walk_reads = walk_prior + reads_t'(1);
  assign rel_done = (rel_reads == rel_q.copies);
  assign walk_done = (walk_reads == walk_q.copies);
  assign rel_write = rel_counted_q;
  assign walk_write = walk_counted_q && !meet;
  assign rel_value = rel_done ? '0 : rel_reads;
  assign walk_value = walk_done ? '0 : walk_reads;

  // count memory, one bank per buffer bank so that the clearing pass is short
  reads_t [NUM_BANKS_USED-1:0] rel_bank_data;
  reads_t [NUM_BANKS_USED-1:0] walk_bank_data;
  logic   [        ROW_AW-1:0] rel_req_row;
  logic   [        ROW_AW-1:0] walk_req_row;

  assign rel_req_row  = rel_req.ptr[ROW_AW-1:0];
  assign walk_req_row = walk_head.ptr[ROW_AW-1:0];

  for (genvar b = 0; b < int'(NUM_BANKS_USED); b++) begin : g_bank
    logic rel_rd;
    logic walk_rd;
    logic rel_wr;
    logic walk_wr;

    if (NUM_BANKS_USED > 1) begin : g_select
      assign rel_rd  = rel_valid_i && rel_counted && (32'(rel_req.ptr[ADDR_W-1:ROW_AW]) == b);
      assign walk_rd = walk_pop && walk_counted && (32'(walk_head.ptr[ADDR_W-1:ROW_AW]) == b);
      assign rel_wr  = init_q || (rel_write && (32'(rel_q.ptr[ADDR_W-1:ROW_AW]) == b));
      assign walk_wr = !init_q && walk_write && (32'(walk_q.ptr[ADDR_W-1:ROW_AW]) == b);
    end else begin : g_whole
      assign rel_rd  = rel_valid_i && rel_counted;
      assign walk_rd = walk_pop && walk_counted;
      assign rel_wr  = init_q || rel_write;
      assign walk_wr = !init_q && walk_write;
    end

    lub_ram_2r2w #(
        .DEPTH(ROWS),
        .WIDTH(COPIES_W)
    ) u_reads (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .wr_a_en_i  (rel_wr),
        .wr_a_addr_i(init_q ? init_row_q : rel_q.ptr[ROW_AW-1:0]),
        .wr_a_data_i(init_q ? '0 : rel_value),
        .rd_a_en_i  (rel_rd),
        .rd_a_addr_i(rel_req_row),
        .rd_a_data_o(rel_bank_data[b]),
        .wr_b_en_i  (walk_wr),
        .wr_b_addr_i(walk_q.ptr[ROW_AW-1:0]),
        .wr_b_data_i(walk_value),
        .rd_b_en_i  (walk_rd),
        .rd_b_addr_i(walk_req_row),
        .rd_b_data_o(walk_bank_data[b])
    );
  end

  if (NUM_BANKS_USED > 1) begin : g_bank_mux
    assign rel_stored  = rel_bank_data[rel_q.ptr[ADDR_W-1:ROW_AW]];
    assign walk_stored = walk_bank_data[walk_q.ptr[ADDR_W-1:ROW_AW]];
  end else begin : g_bank_one
    assign rel_stored  = rel_bank_data[0];
    assign walk_stored = walk_bank_data[0];
  end

  // stage 2: frees and charge returns, one port per lane
  logic        rel_free_q;
  lub_ptr_t    rel_free_ptr_q;
  lub_charge_t rel_free_chg_q;
  logic        walk_free_q;
  logic        walk_busy_q;
  lub_ptr_t    walk_free_ptr_q;
  lub_charge_t walk_free_chg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_free_q  <= 1'b0;
      walk_free_q <= 1'b0;
      walk_busy_q <= 1'b0;
    end else begin
      rel_free_q  <= rel_valid_q && (!rel_counted_q || rel_done);
      walk_free_q <= walk_valid_q && (!walk_counted_q || (walk_done && !meet));
      walk_busy_q <= walk_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rel_valid_q) begin
      rel_free_ptr_q <= rel_q.ptr;
      rel_free_chg_q <= rel_q.charge;
    end
    if (walk_valid_q) begin
      walk_free_ptr_q <= walk_q.ptr;
      walk_free_chg_q <= walk_q.charge;
    end
  end

  assign free_valid_o      = rel_free_q;
  assign free_ptr_o        = rel_free_ptr_q;
  assign chg_o             = rel_free_chg_q;
  assign walk_free_valid_o = walk_free_q;
  assign walk_free_ptr_o   = walk_free_ptr_q;
  assign walk_chg_o        = walk_free_chg_q;
  assign idle_o            = walk_empty && !walk_valid_q && !walk_busy_q;

  `LUB_ASSERT(NoRequestBeforeInit, init_q |-> !rel_valid_i && !walk_valid_i)
  `LUB_ASSERT(WalkFits, walk_valid_i |-> (32'(walk_count) < WALK_DEPTH))
  `LUB_ASSERT(CountedHasCopies, rel_counted_q |-> (rel_q.copies != '0))
  `LUB_ASSERT(ReadsWithinCopies, rel_counted_q |-> (rel_reads <= rel_q.copies))
  `LUB_ASSERT(WalkReadsWithinCopies, walk_counted_q |-> (walk_reads <= walk_q.copies))
  `LUB_ASSERT(CopiesInRange, rel_counted_q |-> (32'(rel_q.copies) <= NUM_RU))
  `LUB_ASSERT(LanesAgreeOnCopies, meet |-> (rel_q.copies == walk_q.copies))
  `LUB_ASSERT(FreedOnce, !(rel_free_q && walk_free_q && (rel_free_ptr_q == walk_free_ptr_q)))
  `LUB_ASSERT(PtrInRange, rel_valid_i |-> (32'(rel_req.ptr) < CELLS))
  `LUB_ASSERT(WalkPtrInRange, walk_pop |-> (32'(walk_head.ptr) < CELLS))

endmodule
