`include "lub_assert.svh"

module lub_alloc_bank #(
    parameter int unsigned ROWS = 1024,
    parameter int unsigned CACHE_DEPTH = 8,
    parameter int unsigned STORE_DEPTH = 16,
    parameter int unsigned NUM_FREE = 4,
    localparam int unsigned ROW_W = $clog2(ROWS),
    localparam int unsigned ROWS_W = $clog2(ROWS + 1),
    localparam int unsigned SLOT_W = $clog2(STORE_DEPTH),
    localparam int unsigned FILL_W = $clog2(STORE_DEPTH + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // cached rows offered for grants
    output logic [  FILL_W-1:0]            fill_o,
    output logic [   ROW_W-1:0]            head_row_o,
    output logic [   ROW_W-1:0]            next_row_o,
    input  logic                           pop_head_i,
    input  logic                           pop_next_i,
    // freed rows of this bank
    input  logic [NUM_FREE-1:0]            free_valid_i,
    input  logic [NUM_FREE-1:0][ROW_W-1:0] free_row_i,
    output logic [  ROWS_W-1:0]            free_cells_o
);

  localparam int unsigned SUM_W = FILL_W + $clog2(NUM_FREE + 4);
  localparam int unsigned NFREE_W = $clog2(NUM_FREE + 1);

  // with fewer than five cached rows, two grants a cycle can empty the cache while the ring holds rows
  if (CACHE_DEPTH < 5 || CACHE_DEPTH >= STORE_DEPTH) begin : g_bad_depth
    $error("CACHE_DEPTH must be at least 5 and below STORE_DEPTH");
  end
  if ((1 << SLOT_W) != STORE_DEPTH || (1 << ROW_W) != ROWS) begin : g_bad_size
    $error("STORE_DEPTH and ROWS must be powers of two");
  end

  // cache and staging, a ring of rows
  logic [   ROW_W-1:0]             store_q            [STORE_DEPTH];
  logic [  SLOT_W-1:0]             head_q;
  logic [  FILL_W-1:0]             fill_q;

  // free rows kept in the link memory, and rows never handed out
  logic [   ROW_W-1:0]             ring_head_q;
  logic [  ROWS_W-1:0]             ring_fill_q;
  logic [  ROWS_W-1:0]             watermark_q;
  logic                            refill_q;
  logic                            refill_from_ring_q;
  logic [   ROW_W-1:0]             refill_row_q;
  logic [  ROWS_W-1:0]             free_cells_q;

  logic [         1:0]             pops;
  logic [ NFREE_W-1:0]             free_total;
  logic [   SUM_W-1:0]             expected;
  logic [   SUM_W-1:0]             fill_base;
  logic [   SUM_W-1:0]             next_fill;
  logic [  ROWS_W-1:0]             cells_base;
  logic [  ROWS_W-1:0]             next_cells;
  logic                            spill;
  logic [  SLOT_W-1:0]             tail;
  logic [  SLOT_W-1:0]             push_base;
  logic [NUM_FREE-1:0][SLOT_W-1:0] free_slot;
  logic                            ring_nonempty;
  logic                            unused_left;
  logic                            refill;
  logic                            take_ring;
  logic [   ROW_W-1:0]             ring_tail;
  logic [   ROW_W-1:0]             ring_row;
  logic [   ROW_W-1:0]             refill_row;

  // spill and refill go by the registered fill alone, as the grant takes arrive late
  always_comb begin
    pops = 2'(pop_head_i) + 2'(pop_next_i);
    free_total = '0;
    for (int i = 0; i < int'(NUM_FREE); i++) begin
      free_total = free_total + NFREE_W'(free_valid_i[i]);
    end
    spill = fill_q > FILL_W'(CACHE_DEPTH);
    expected = SUM_W'(fill_q) + SUM_W'(free_total) + SUM_W'(refill_q);
    fill_base = expected - SUM_W'(spill);
    cells_base = free_cells_q + ROWS_W'(free_total);

    // the late takes only pick among sums formed early
    case (pops)
      2'd0: begin
        next_fill  = fill_base;
        next_cells = cells_base;
      end
      2'd1: begin
        next_fill  = fill_base - SUM_W'(1);
        next_cells = cells_base - ROWS_W'(1);
      end
      default: begin
        next_fill  = fill_base - SUM_W'(2);
        next_cells = cells_base - ROWS_W'(2);
      end
    endcase

    tail = head_q + SLOT_W'(fill_q);
    push_base = tail - SLOT_W'(spill);
    for (int i = 0; i < int'(NUM_FREE); i++) begin
      free_slot[i] = push_base + SLOT_W'(refill_q);
      for (int j = 0; j < i; j++) begin
        free_slot[i] = free_slot[i] + SLOT_W'(free_valid_i[j]);
      end
    end
  end

  // refill from the ring first, then from the watermark
  assign ring_nonempty = ring_fill_q != '0;
  assign unused_left = watermark_q != ROWS_W'(ROWS);
  assign refill = !spill && (ring_nonempty || unused_left) && (expected < SUM_W'(CACHE_DEPTH));
  assign take_ring = refill && ring_nonempty;
  assign ring_tail = ring_head_q + ROW_W'(ring_fill_q);
  assign refill_row = refill_from_ring_q ? ring_row : refill_row_q;

  // the ring head is read every cycle, so a row taken now arrives next cycle
  lub_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W)
  ) u_ring (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (spill),
      .wr_addr_i(ring_tail),
      .wr_data_i(store_q[tail-1'b1]),
      .rd_en_i  (ring_nonempty),
      .rd_addr_i(ring_head_q),
      .rd_data_o(ring_row)
  );

  // store entries, where a take of the second row alone moves the first row up into its place
  always_ff @(posedge clk_i) begin
    if (pop_next_i && !pop_head_i) begin
      store_q[head_q+1'b1] <= store_q[head_q];
    end
    if (refill_q) begin
      store_q[push_base] <= refill_row;
    end
    for (int i = 0; i < int'(NUM_FREE); i++) begin
      if (free_valid_i[i]) begin
        store_q[free_slot[i]] <= free_row_i[i];
      end
    end
  end

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      fill_q <= '0;
      ring_head_q <= '0;
      ring_fill_q <= '0;
      watermark_q <= '0;
      refill_q <= 1'b0;
      refill_from_ring_q <= 1'b0;
      refill_row_q <= '0;
      free_cells_q <= ROWS_W'(ROWS);
    end else begin
      head_q <= head_q + SLOT_W'(pops);
      fill_q <= FILL_W'(next_fill);
      ring_head_q <= ring_head_q + ROW_W'(take_ring);
      ring_fill_q <= ring_fill_q + ROWS_W'(spill) - ROWS_W'(take_ring);
      watermark_q <= watermark_q + ROWS_W'(refill && !ring_nonempty);
      refill_q <= refill;
      refill_from_ring_q <= ring_nonempty;
      refill_row_q <= watermark_q[ROW_W-1:0];
      free_cells_q <= next_cells;
    end
  end

  assign fill_o = fill_q;
  assign head_row_o = store_q[head_q];
  assign next_row_o = store_q[head_q+1'b1];
  assign free_cells_o = free_cells_q;

  `LUB_ASSERT(PopHeadNeedsRow, pop_head_i |-> fill_q != '0)
  `LUB_ASSERT(PopNextNeedsTwoRows, pop_next_i |-> fill_q >= FILL_W'(2))
  `LUB_ASSERT(StoreKeepsEveryFree, next_fill <= SUM_W'(STORE_DEPTH))
  `LUB_ASSERT(RingKeepsEverySpill, spill |-> ring_fill_q < ROWS_W'(ROWS))
  `LUB_ASSERT(
      CellsAccounted,
      32'(free_cells_q) == 32'(fill_q) + 32'(ring_fill_q) + ROWS - 32'(watermark_q) + 32'(refill_q))
  `LUB_ASSERT(CacheFedWhileFree,
              (free_cells_q != '0) && (watermark_q > ROWS_W'(1)) |-> fill_q != '0)
  `LUB_ASSERT(FreeCellsInRange, 32'(free_cells_q) + 32'(free_total) <= ROWS + 32'(pops))

  for (genvar i = 0; i < NUM_FREE; i++) begin : g_free_check
    `LUB_ASSERT(FreedRowWasHandedOut, free_valid_i[i] |-> 32'(free_row_i[i]) < 32'(watermark_q))
  end

endmodule
