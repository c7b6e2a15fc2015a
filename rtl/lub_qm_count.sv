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
    // cells of copies walked by the discard walker
    input  logic                        walk_valid_i,
    input  lub_ptr_t                    walk_ptr_i,
    input  logic         [COPIES_W-1:0] walk_copies_i,
    input  lub_charge_t                 walk_charge_i,
    output logic                        walk_room_o,
    output logic                        idle_o,
    // frees and charge returns
    output logic                        free_valid_o,
    output lub_ptr_t                    free_ptr_o,
    output lub_charge_t                 chg_o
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

  // copies walked wait for cycles without a read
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

  // stage 0: pick the request and read its count
  logic       req_valid;
  logic       req_counted;
  logic       req_walk;
  count_req_t req;

  assign walk_pop    = !rel_valid_i && !walk_empty;
  assign req_valid   = rel_valid_i || walk_pop;
  assign req_walk    = walk_pop;
  assign req_counted = rel_valid_i ? rel_i.mcast : walk_pop;

  always_comb begin
    req = walk_head;
    if (rel_valid_i) begin
      req = '{
          ptr: rel_i.ptr,
          copies: member_count(rel_members_i),
          charge: '{budget: rel_i.budget, acct: rel_i.acct}
      };
    end
  end

  // stage 1: add the read, write back, free on the last copy
  logic       upd_valid_q;
  logic       upd_counted_q;
  logic       upd_walk_q;
  count_req_t upd_q;
  reads_t     stored;
  reads_t     prior;
  reads_t     reads;
  logic       upd_done;
  logic       upd_write;
  reads_t     upd_value;

  // write of the previous cycle, which the memory read of this request missed
  logic       last_wr_q;
  lub_ptr_t   last_ptr_q;
  reads_t     last_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q   <= 1'b0;
      upd_counted_q <= 1'b0;
      upd_walk_q    <= 1'b0;
      last_wr_q     <= 1'b0;
    end else begin
      upd_valid_q   <= req_valid;
      upd_counted_q <= req_valid && req_counted;
      upd_walk_q    <= req_walk;
      last_wr_q     <= upd_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid) begin
      upd_q <= req;
    end
    if (upd_write) begin
      last_ptr_q   <= upd_q.ptr;
      last_value_q <= upd_value;
    end
  end

  assign prior     = (last_wr_q && (last_ptr_q == upd_q.ptr)) ? last_value_q : stored;
  assign reads     = prior + reads_t'(1);
  assign upd_done  = (reads == upd_q.copies);
  assign upd_write = upd_counted_q;
  assign upd_value = upd_done ? '0 : reads;

  // count memory, one bank per buffer bank so that the clearing pass is short
  reads_t [NUM_BANKS_USED-1:0] bank_data;
  logic   [        ROW_AW-1:0] req_row;
  logic   [        ROW_AW-1:0] upd_row;

  assign req_row = req.ptr[ROW_AW-1:0];
  assign upd_row = upd_q.ptr[ROW_AW-1:0];

  for (genvar b = 0; b < int'(NUM_BANKS_USED); b++) begin : g_bank
    logic rd_en;
    logic wr_en;

    if (NUM_BANKS_USED > 1) begin : g_select
      assign rd_en = req_valid && req_counted && (32'(req.ptr[ADDR_W-1:ROW_AW]) == b);
      assign wr_en = init_q || (upd_write && (32'(upd_q.ptr[ADDR_W-1:ROW_AW]) == b));
    end else begin : g_whole
      assign rd_en = req_valid && req_counted;
      assign wr_en = init_q || upd_write;
    end

    lub_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH(COPIES_W)
    ) u_reads (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (wr_en),
        .wr_addr_i(init_q ? init_row_q : upd_row),
        .wr_data_i(init_q ? '0 : upd_value),
        .rd_en_i  (rd_en),
        .rd_addr_i(req_row),
        .rd_data_o(bank_data[b])
    );
  end

  if (NUM_BANKS_USED > 1) begin : g_bank_mux
    assign stored = bank_data[upd_q.ptr[ADDR_W-1:ROW_AW]];
  end else begin : g_bank_one
    assign stored = bank_data[0];
  end

  // stage 2: free and charge return
  logic        free_valid_q;
  logic        free_walk_q;
  lub_ptr_t    free_ptr_q;
  lub_charge_t free_chg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      free_walk_q  <= 1'b0;
    end else begin
      free_valid_q <= upd_valid_q && (!upd_counted_q || upd_done);
      free_walk_q  <= upd_valid_q && upd_walk_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (upd_valid_q) begin
      free_ptr_q <= upd_q.ptr;
      free_chg_q <= upd_q.charge;
    end
  end

  assign free_valid_o = free_valid_q;
  assign free_ptr_o   = free_ptr_q;
  assign chg_o        = free_chg_q;
  assign idle_o       = walk_empty && !(upd_valid_q && upd_walk_q) && !free_walk_q;

  `LUB_ASSERT(NoRequestBeforeInit, init_q |-> !rel_valid_i && !walk_valid_i)
  `LUB_ASSERT(WalkFits, walk_valid_i |-> (32'(walk_count) < WALK_DEPTH))
  `LUB_ASSERT(CountedHasCopies, upd_counted_q |-> (upd_q.copies != '0))
  `LUB_ASSERT(ReadsWithinCopies, upd_counted_q |-> (prior < upd_q.copies))
  `LUB_ASSERT(CopiesInRange, upd_counted_q |-> (32'(upd_q.copies) <= NUM_RU))
  `LUB_ASSERT(PtrInRange, req_valid |-> (32'(req.ptr) < CELLS))

endmodule
