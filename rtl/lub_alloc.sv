`include "lub_assert.svh"

module lub_alloc
  import lub_pkg::*;
#(
    parameter int unsigned CELLS = NUM_CELLS,
    parameter int unsigned BANKS = NUM_BANKS,
    parameter int unsigned NUM_FREE = 2 * NUM_DIRS,
    parameter int unsigned NUM_GNT = NUM_DIRS,
    parameter int unsigned CACHE_DEPTH = 8,
    parameter int unsigned STORE_DEPTH = 16,
    localparam int unsigned P_W = $clog2(CELLS),
    localparam int unsigned C_W = P_W + 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // grants, one pointer stream per direction
    output logic [ NUM_GNT-1:0]          gnt_valid_o,
    output logic [ NUM_GNT-1:0][P_W-1:0] gnt_ptr_o,
    input  logic [ NUM_GNT-1:0]          gnt_take_i,
    // banks the buffer reads next cycle
    input  logic [   BANKS-1:0]          read_banks_i,
    // frees
    input  logic [NUM_FREE-1:0]          free_valid_i,
    input  logic [NUM_FREE-1:0][P_W-1:0] free_ptr_i,
    output logic [     C_W-1:0]          free_count_o
);

  localparam int unsigned ROWS = CELLS / BANKS;
  localparam int unsigned ROW_BITS = $clog2(ROWS);
  localparam int unsigned BANK_BITS = $clog2(BANKS);
  localparam int unsigned ROWS_W = $clog2(ROWS + 1);
  localparam int unsigned FILL_W = $clog2(STORE_DEPTH + 1);
  localparam int unsigned NFREE_W = $clog2(NUM_FREE + 1);

  if (NUM_GNT != 2) begin : g_bad_grants
    $error("the bank choice serves exactly two grant streams");
  end
  if (BANKS < 2 || (1 << BANK_BITS) != BANKS || ROWS * BANKS != CELLS) begin : g_bad_banks
    $error("BANKS must be a power of two of at least 2 that divides CELLS");
  end

  typedef logic [BANK_BITS-1:0] bank_t;
  typedef logic [ROW_BITS-1:0] row_t;

  // per-bank state
  logic  [   BANKS-1:0][  FILL_W-1:0] fill;
  row_t  [   BANKS-1:0]               head_row;
  row_t  [   BANKS-1:0]               next_row;
  logic  [   BANKS-1:0][  ROWS_W-1:0] free_cells;
  logic  [   BANKS-1:0]               pop_head;
  logic  [   BANKS-1:0]               pop_next;
  logic  [   BANKS-1:0][NUM_FREE-1:0] bank_free_valid;
  row_t  [NUM_FREE-1:0]               free_row;

  // bank choice
  logic  [   BANKS-1:0][   BANKS-1:0] above_q;
  logic  [   BANKS-1:0]               read_banks_q;
  logic  [   BANKS-1:0]               held_banks_q;
  logic  [   BANKS-1:0]               busy;
  logic  [   BANKS-1:0]               avail;
  logic  [   BANKS-1:0]               first;
  logic  [   BANKS-1:0]               second;
  logic                               has_first;
  logic                               has_second;
  logic                               first_has_two;
  bank_t                              first_bank;
  bank_t                              second_bank;
  row_t                               first_row;
  row_t                               first_next_row;
  row_t                               second_row;

  // grant streams
  logic                               lead_q;
  logic                               lead_take;
  logic                               trail_take;
  logic  [ NUM_GNT-1:0]               take;
  logic  [     C_W-1:0]               free_count_q;
  logic  [     C_W-1:0]               count_base;
  logic  [     C_W-1:0]               next_count;
  logic  [ NFREE_W-1:0]               free_total;

  // frees by bank
  always_comb begin
    for (int i = 0; i < int'(NUM_FREE); i++) begin
      free_row[i] = free_ptr_i[i][ROW_BITS-1:0];
    end
    for (int b = 0; b < int'(BANKS); b++) begin
      for (int i = 0; i < int'(NUM_FREE); i++) begin
        bank_free_valid[b][i] = free_valid_i[i] && (free_ptr_i[i][P_W-1:ROW_BITS] == bank_t'(b));
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    lub_alloc_bank #(
        .ROWS       (ROWS),
        .CACHE_DEPTH(CACHE_DEPTH),
        .STORE_DEPTH(STORE_DEPTH),
        .NUM_FREE   (NUM_FREE)
    ) u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .fill_o      (fill[b]),
        .head_row_o  (head_row[b]),
        .next_row_o  (next_row[b]),
        .pop_head_i  (pop_head[b]),
        .pop_next_i  (pop_next[b]),
        .free_valid_i(bank_free_valid[b]),
        .free_row_i  (free_row),
        .free_cells_o(free_cells[b])
    );
  end

  // bank order by free cells, one cycle old, ties to the lower index
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else begin
      for (int i = 0; i < int'(BANKS); i++) begin
        for (int j = 0; j < int'(BANKS); j++) begin
          above_q[i][j] <= (free_cells[i] > free_cells[j]) || (free_cells[i] == free_cells[j] && i < j);
        end
      end
    end
  end

  // best and second-best bank, idle banks before busy ones
  always_comb begin
    busy = read_banks_q | held_banks_q;
    for (int i = 0; i < int'(BANKS); i++) begin
      avail[i] = fill[i] != '0;
    end
    for (int i = 0; i < int'(BANKS); i++) begin
      first[i] = avail[i];
      for (int j = 0; j < int'(BANKS); j++) begin
        if (j != i) begin
          first[i] &= !avail[j] || (!busy[i] && busy[j]) || (busy[i] == busy[j] && above_q[i][j]);
        end
      end
    end
    for (int i = 0; i < int'(BANKS); i++) begin
      second[i] = avail[i] && !first[i];
      for (int j = 0; j < int'(BANKS); j++) begin
        if (j != i) begin
          second[i] &= !avail[j] || first[j] || (!busy[i] && busy[j])
                       || (busy[i] == busy[j] && above_q[i][j]);
        end
      end
    end
  end

  always_comb begin
    first_bank = '0;
    second_bank = '0;
    first_row = '0;
    first_next_row = '0;
    second_row = '0;
    first_has_two = 1'b0;
    for (int b = 0; b < int'(BANKS); b++) begin
      if (first[b]) begin
        first_bank |= bank_t'(b);
        first_row |= head_row[b];
        first_next_row |= next_row[b];
        first_has_two |= fill[b] >= FILL_W'(2);
      end
      if (second[b]) begin
        second_bank |= bank_t'(b);
        second_row |= head_row[b];
      end
    end
    has_first  = first != '0;
    has_second = second != '0;
  end

  // the lead stream gets the best bank, the other the second or the next row of the same bank
  always_comb begin
    for (int d = 0; d < int'(NUM_GNT); d++) begin
      if (lead_q == d[0]) begin
        gnt_valid_o[d] = has_first;
        gnt_ptr_o[d]   = {first_bank, first_row};
      end else begin
        gnt_valid_o[d] = has_second || first_has_two;
        gnt_ptr_o[d]   = has_second ? {second_bank, second_row} : {first_bank, first_next_row};
      end
    end
  end

  assign lead_take = gnt_take_i[lead_q];
  assign trail_take = gnt_take_i[!lead_q];
  assign take = gnt_take_i & gnt_valid_o;

  always_comb begin
    for (int b = 0; b < int'(BANKS); b++) begin
      pop_head[b] = (lead_take && first[b]) || (trail_take && second[b]);
      pop_next[b] = trail_take && !has_second && first[b];
    end
  end

  // a grant into a busy bank, or two into one bank, is held by the buffer for a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_banks_q <= '0;
      held_banks_q <= '0;
      lead_q <= 1'b0;
    end else begin
      read_banks_q <= read_banks_i;
      held_banks_q <= (busy & (pop_head | pop_next)) | (pop_head & pop_next);
      lead_q <= !lead_q;
    end
  end

  // free count
  always_comb begin
    free_total = '0;
    for (int i = 0; i < int'(NUM_FREE); i++) begin
      free_total = free_total + NFREE_W'(free_valid_i[i]);
    end
  end

  always_comb begin
    count_base = free_count_q + C_W'(free_total);
    case (take)
      2'b00:   next_count = count_base;
      2'b11:   next_count = count_base - C_W'(2);
      default: next_count = count_base - C_W'(1);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= C_W'(CELLS);
    end else begin
      free_count_q <= next_count;
    end
  end

  assign free_count_o = free_count_q;

`ifndef SYNTHESIS
  function automatic int unsigned bank_cells_sum(logic [BANKS-1:0][ROWS_W-1:0] cells);
    int unsigned sum = 0;
    for (int b = 0; b < int'(BANKS); b++) begin
      sum += 32'(cells[b]);
    end
    return sum;
  endfunction
`endif

  `LUB_ASSERT(TakeNeedsGrant, (gnt_take_i & ~gnt_valid_o) == '0)
  `LUB_ASSERT(GrantsDiffer, (&gnt_valid_o) |-> gnt_ptr_o[0] != gnt_ptr_o[1])
  `LUB_ASSERT(FreeCountIsBankSum, 32'(free_count_q) == bank_cells_sum(free_cells))
  `LUB_ASSERT(FreeCountInRange,
              32'(free_count_q) + 32'(free_total) <= CELLS + 32'(take[0]) + 32'(take[1]))
  `LUB_ASSERT(BusyFirstOnlyWhenForced, has_first && busy[first_bank] |-> (avail & ~busy) == '0)
  `LUB_ASSERT(BusySecondOnlyWhenForced, has_second && busy[second_bank] |-> $countones
                                        (avail & ~busy) <= 1)
  `LUB_ASSERT(SameBankOnlyWhenAlone, first_has_two && !has_second |-> $countones(avail) == 1)
  `LUB_ASSERT_KNOWN(GrantValidKnown, gnt_valid_o)
  `LUB_ASSERT_KNOWN(FreeCountKnown, free_count_o)

endmodule
