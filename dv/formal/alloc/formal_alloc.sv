module formal_alloc #(
    parameter int unsigned CELLS = 16,
    parameter int unsigned BANKS = 4,
    parameter int unsigned CACHE_DEPTH = 5,
    parameter int unsigned STORE_DEPTH = 8,
    localparam int unsigned NUM_FREE = 4,
    localparam int unsigned P_W = $clog2(CELLS),
    localparam int unsigned C_W = P_W + 1,
    localparam int unsigned ROW_BITS = $clog2(CELLS / BANKS)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic [         1:0]          gnt_take_i,
    input logic [   BANKS-1:0]          read_banks_i,
    input logic [NUM_FREE-1:0]          free_valid_i,
    input logic [NUM_FREE-1:0][P_W-1:0] free_ptr_i
);

  logic [    1:0]          gnt_valid;
  logic [    1:0][P_W-1:0] gnt_ptr;
  logic [C_W-1:0]          free_count;

  lub_alloc #(
      .CELLS      (CELLS),
      .BANKS      (BANKS),
      .NUM_FREE   (NUM_FREE),
      .NUM_GNT    (2),
      .CACHE_DEPTH(CACHE_DEPTH),
      .STORE_DEPTH(STORE_DEPTH)
  ) u_alloc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .gnt_valid_o (gnt_valid),
      .gnt_ptr_o   (gnt_ptr),
      .gnt_take_i  (gnt_take_i),
      .read_banks_i(read_banks_i),
      .free_valid_i(free_valid_i),
      .free_ptr_i  (free_ptr_i),
      .free_count_o(free_count)
  );

  // free set
  logic [CELLS-1:0] free_q;
  logic [CELLS-1:0] free_d;
  logic [  C_W-1:0] shadow_count;

  always_comb begin
    free_d = free_q;
    for (int d = 0; d < 2; d++) begin
      if (gnt_take_i[d]) begin
        free_d[gnt_ptr[d]] = 1'b0;
      end
    end
    for (int i = 0; i < int'(NUM_FREE); i++) begin
      if (free_valid_i[i]) begin
        free_d[free_ptr_i[i]] = 1'b1;
      end
    end
    shadow_count = '0;
    for (int c = 0; c < int'(CELLS); c++) begin
      shadow_count = shadow_count + C_W'(free_q[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      free_q <= free_d;
    end
  end

  // cycles since reset
  logic [      1:0] start_q;
  logic             started_up;
  logic [BANKS-1:0] bank_has_free;
  logic             banks_free;

  assign started_up = (start_q == 2'd3);

  always_comb begin
    for (int b = 0; b < int'(BANKS); b++) begin
      bank_has_free[b] = (free_q[b*(CELLS/BANKS)+:(CELLS/BANKS)] != '0);
    end
    // free cells in two banks or more
    banks_free = (bank_has_free & (bank_has_free - 1'b1)) != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else if (!started_up) begin
      start_q <= start_q + 1'b1;
    end
  end

  // environment
  logic env_take;
  logic env_free;

  always_comb begin
    env_take = (gnt_take_i & ~gnt_valid) == '0;
    env_free = 1'b1;
    for (int i = 0; i < int'(NUM_FREE); i++) begin
      if (free_valid_i[i]) begin
        env_free &= !free_q[free_ptr_i[i]];
        for (int j = i + 1; j < int'(NUM_FREE); j++) begin
          env_free &= !free_valid_i[j] || (free_ptr_i[j] != free_ptr_i[i]);
        end
      end
    end
  end

  // properties
  logic prop_grant_free;
  logic prop_grants_differ;
  logic prop_count;
  logic prop_first_offers;
  logic prop_no_bubble;
  logic prop_two_offers;

  always_comb begin
    prop_grant_free = 1'b1;
    for (int d = 0; d < 2; d++) begin
      prop_grant_free &= !gnt_valid[d] || free_q[gnt_ptr[d]];
    end
    prop_grants_differ = !(&gnt_valid) || (gnt_ptr[0] != gnt_ptr[1]);
    prop_count = (free_count == shadow_count);
    prop_first_offers = (start_q != 2'd2) || (&gnt_valid);
    prop_no_bubble = !started_up || (free_count == '0) || (gnt_valid != '0);
    prop_two_offers = !started_up || !banks_free || (&gnt_valid);
  end

`ifdef FORMAL
  // proof helpers: the cached rows, the ring rows, the refill in flight and the rows never handed
  // out are free and distinct, and as many as the free cells of the bank
  localparam int unsigned ROWS = CELLS / BANKS;
  localparam int unsigned SLOT_W = $clog2(STORE_DEPTH);

  logic [BANKS-1:0] inv_rows;
  logic [BANKS-1:0] inv_counts;
  logic [BANKS-1:0] inv_fed;
  logic             inv_total;

  for (genvar b = 0; b < BANKS; b++) begin : g_inv
    logic [STORE_DEPTH-1:0]               cached;
    logic [STORE_DEPTH-1:0][ROW_BITS-1:0] cached_row;
    logic [       ROWS-1:0]               ringed;
    logic [       ROWS-1:0][ROW_BITS-1:0] ringed_row;
    logic [   ROW_BITS-1:0]               refill_row;
    logic [       ROWS-1:0]               bank_free;
    logic [   ROW_BITS+1:0]               bank_count;

    always_comb begin
      for (int k = 0; k < int'(STORE_DEPTH); k++) begin
        cached[k] = ({1'b0, SLOT_W'(SLOT_W'(k) - u_alloc.g_bank[b].u_bank.head_q)}
            < (SLOT_W + 1)'(u_alloc.g_bank[b].u_bank.fill_q));
        cached_row[k] = u_alloc.g_bank[b].u_bank.store_q[k];
      end
      for (int k = 0; k < int'(ROWS); k++) begin
        ringed[k] = ({1'b0, ROW_BITS'(ROW_BITS'(k) - u_alloc.g_bank[b].u_bank.ring_head_q)}
            < (ROW_BITS + 1)'(u_alloc.g_bank[b].u_bank.ring_fill_q));
        ringed_row[k] = u_alloc.g_bank[b].u_bank.u_ring.g_flops.mem_q[k];
      end
      refill_row = u_alloc.g_bank[b].u_bank.refill_from_ring_q
          ? u_alloc.g_bank[b].u_bank.u_ring.g_flops.rd_data_q : u_alloc.g_bank[b].u_bank.refill_row_q;
      bank_free = free_q[b*ROWS+:ROWS];
      bank_count = '0;
      for (int r = 0; r < int'(ROWS); r++) begin
        bank_count = bank_count + (ROW_BITS + 2)'(bank_free[r]);
      end

      inv_rows[b] = 1'b1;
      for (int k = 0; k < int'(STORE_DEPTH); k++) begin
        if (cached[k]) begin
          inv_rows[b] &= bank_free[cached_row[k]];
          inv_rows[b] &= ({1'b0, cached_row[k]} < u_alloc.g_bank[b].u_bank.watermark_q);
          for (int j = k + 1; j < int'(STORE_DEPTH); j++) begin
            inv_rows[b] &= !cached[j] || (cached_row[j] != cached_row[k]);
          end
          for (int j = 0; j < int'(ROWS); j++) begin
            inv_rows[b] &= !ringed[j] || (ringed_row[j] != cached_row[k]);
          end
          inv_rows[b] &= !u_alloc.g_bank[b].u_bank.refill_q || (refill_row != cached_row[k]);
        end
      end
      for (int k = 0; k < int'(ROWS); k++) begin
        if (ringed[k]) begin
          inv_rows[b] &= bank_free[ringed_row[k]];
          inv_rows[b] &= ({1'b0, ringed_row[k]} < u_alloc.g_bank[b].u_bank.watermark_q);
          for (int j = k + 1; j < int'(ROWS); j++) begin
            inv_rows[b] &= !ringed[j] || (ringed_row[j] != ringed_row[k]);
          end
          inv_rows[b] &= !u_alloc.g_bank[b].u_bank.refill_q || (refill_row != ringed_row[k]);
        end
      end
      if (u_alloc.g_bank[b].u_bank.refill_q) begin
        inv_rows[b] &= bank_free[refill_row];
        inv_rows[b] &= ({1'b0, refill_row} < u_alloc.g_bank[b].u_bank.watermark_q);
      end
      for (int r = 0; r < int'(ROWS); r++) begin
        inv_rows[b] &= (32'(r) < 32'(u_alloc.g_bank[b].u_bank.watermark_q)) || bank_free[r];
      end

      inv_counts[b] = (32'(u_alloc.g_bank[b].u_bank.fill_q) <= STORE_DEPTH)
          && (32'(u_alloc.g_bank[b].u_bank.ring_fill_q) <= ROWS)
          && (32'(u_alloc.g_bank[b].u_bank.watermark_q) <= ROWS)
          && (u_alloc.g_bank[b].u_bank.free_cells_q == (ROW_BITS + 1)'(bank_count))
          && (32'(u_alloc.g_bank[b].u_bank.free_cells_q) == 32'(u_alloc.g_bank[b].u_bank.fill_q)
              + 32'(u_alloc.g_bank[b].u_bank.ring_fill_q) + ROWS
              - 32'(u_alloc.g_bank[b].u_bank.watermark_q) + 32'(u_alloc.g_bank[b].u_bank.refill_q));

      // a bank with rows outside its cache refills while two grants could empty the cache, so
      // its cache is empty only when the bank is
      inv_fed[b] = 1'b1;
      if (start_q == 2'd0) begin
        inv_fed[b] &= (u_alloc.g_bank[b].u_bank.watermark_q == '0)
            && (u_alloc.g_bank[b].u_bank.fill_q == '0) && !u_alloc.g_bank[b].u_bank.refill_q
            && (u_alloc.g_bank[b].u_bank.ring_fill_q == '0);
      end
      if (start_q == 2'd1) begin
        inv_fed[b] &= (32'(u_alloc.g_bank[b].u_bank.watermark_q) == 1)
            && (u_alloc.g_bank[b].u_bank.fill_q == '0) && u_alloc.g_bank[b].u_bank.refill_q
            && !u_alloc.g_bank[b].u_bank.refill_from_ring_q
            && (u_alloc.g_bank[b].u_bank.ring_fill_q == '0);
      end
      if (start_q != 2'd0) begin
        inv_fed[b] &= (32'(u_alloc.g_bank[b].u_bank.fill_q) > 2)
            || (32'(u_alloc.g_bank[b].u_bank.free_cells_q) == 32'(u_alloc.g_bank[b].u_bank.fill_q))
            || u_alloc.g_bank[b].u_bank.refill_q;
      end
      if (start_q[1]) begin
        inv_fed[b] &= (u_alloc.g_bank[b].u_bank.fill_q != '0)
            || (u_alloc.g_bank[b].u_bank.free_cells_q == '0);
      end
    end
  end

  always_comb begin
    logic [C_W-1:0] sum;
    sum = '0;
    for (int b = 0; b < int'(BANKS); b++) begin
      sum = sum + C_W'(u_alloc.free_cells[b]);
    end
    inv_total = (free_count == sum) && (started_up || (free_q == '1));
  end

  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started);
    if (rst_ni) begin
      assume (env_take);
      assume (env_free);
`ifdef CHECK_INVARIANTS
      assert (&inv_rows);
      assert (&inv_counts);
      assert (&inv_fed);
      assert (inv_total);
`endif
`ifdef CHECK_OWNERSHIP
      assert (prop_grant_free);
      assert (prop_grants_differ);
      assert (prop_count);
`endif
`ifdef CHECK_START
      assert (prop_first_offers);
`endif
`ifdef CHECK_PROGRESS
      assert (prop_no_bubble);
      assert (prop_two_offers);
`endif
`ifdef CHECK_COVER
      cover (&gnt_take_i);
      cover (free_count == '0);
      cover (started_up && (free_valid_i == '1));
      cover (u_alloc.g_bank[0].u_bank.ring_fill_q != '0);
`endif
    end
  end
`else
  // the same properties, as concurrent assertions for simulation
  EnvTakeOffered :
  assume property (@(posedge clk_i) disable iff (!rst_ni) (gnt_take_i & ~gnt_valid) == '0);
  EnvFreeHeld :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_free);

  for (genvar d = 0; d < 2; d++) begin : g_grant
    GrantIsFree :
    assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_valid[d] |-> free_q[gnt_ptr[d]]);
  end
  GrantsDiffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &gnt_valid |-> gnt_ptr[0] != gnt_ptr[1]);
  CountIsShadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_count == shadow_count);
  FirstOffers :
  assert property (@(posedge clk_i) $rose(rst_ni) |-> ##2 &gnt_valid);
  NoBubble :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    started_up && free_count != '0 |-> gnt_valid != '0);
  TwoOffers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_up && banks_free |-> &gnt_valid);
`endif

endmodule
