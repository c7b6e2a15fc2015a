`include "lub_assert.svh"

module lub_recfg_check
  import lub_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 start_i,
    input  lub_partition_t       part_i,
    output logic                 done_o,
    output lub_over_e            over_o,
    output logic           [6:0] over_idx_o
);

  localparam int unsigned ITEMS = NUM_QUEUES + NUM_RGROUPS;
  localparam int unsigned ITEM_W = $clog2(ITEMS + 1);
  localparam int unsigned SUM_W = CNT_W + ITEM_W;

  logic active_q;
  logic [ITEM_W-1:0] item_q;
  logic s1_valid_q;
  logic s1_last_q;
  lub_cnt_t s1_cells_q;
  logic [POOL_W-1:0] s1_pool_q;
  lub_cnt_t s1_headroom_q;
  logic s2_last_q;
  logic [NUM_POOLS-1:0][SUM_W-1:0] pool_sum_q;
  logic [SUM_W-1:0] headroom_sum_q;
  logic done_q;
  lub_over_e over_q;
  logic [6:0] over_idx_q;
  logic item_is_queue;
  logic [QUEUE_W-1:0] queue;
  logic [PP_W-1:0] pp;
  logic [RGROUP_W-1:0] group;
  logic [SUM_W-1:0] buffer_sum;
  lub_over_e over;
  lub_cnt_t item_cells;
  logic [POOL_W-1:0] item_pool;
  lub_cnt_t item_headroom;
  logic [6:0] over_idx;

  // one queue with its port-priority, or one group, a cycle
  assign item_is_queue = item_q < ITEM_W'(NUM_QUEUES);
  assign queue = QUEUE_W'(item_q);
  assign pp = PP_W'(item_q);
  assign group = RGROUP_W'(item_q - ITEM_W'(NUM_QUEUES));

  always_comb begin
    item_cells = '0;
    item_pool = '0;
    item_headroom = '0;
    for (int q = 0; q < int'(NUM_QUEUES); q++) begin
      if (item_is_queue && queue == QUEUE_W'(q)) begin
        item_cells = part_i.queue_min[q];
        item_pool  = part_i.queue_pool[q];
      end
    end
    for (int i = 0; i < int'(NUM_PP); i++) begin
      if (item_is_queue && pp == PP_W'(i)) begin
        item_headroom = part_i.headroom[i];
      end
    end
    if (!item_is_queue) begin
      item_cells = part_i.resv[group];
      item_pool  = part_i.resv_pool[group];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      item_q <= '0;
      s1_valid_q <= 1'b0;
      s1_last_q <= 1'b0;
      s1_cells_q <= '0;
      s1_pool_q <= '0;
      s1_headroom_q <= '0;
    end else begin
      if (start_i) begin
        active_q <= 1'b1;
        item_q   <= '0;
      end else if (active_q) begin
        item_q <= item_q + 1'b1;
        if (item_q == ITEM_W'(ITEMS - 1)) begin
          active_q <= 1'b0;
        end
      end
      s1_valid_q <= active_q;
      s1_last_q <= active_q && (item_q == ITEM_W'(ITEMS - 1));
      s1_cells_q <= item_cells;
      s1_pool_q <= item_pool;
      s1_headroom_q <= item_headroom;
    end
  end

  // carved amounts per pool and in the headroom region
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_sum_q <= '0;
      headroom_sum_q <= '0;
      s2_last_q <= 1'b0;
    end else begin
      if (start_i) begin
        pool_sum_q <= '0;
        headroom_sum_q <= '0;
      end else if (s1_valid_q) begin
        pool_sum_q[s1_pool_q] <= pool_sum_q[s1_pool_q] + SUM_W'(s1_cells_q);
        headroom_sum_q <= headroom_sum_q + SUM_W'(s1_headroom_q);
      end
      s2_last_q <= s1_last_q;
    end
  end

  // the first pool that does not fit, then the headroom region, then the buffer
  always_comb begin
    buffer_sum = SUM_W'(part_i.headroom_region);
    for (int k = 0; k < int'(NUM_POOLS); k++) begin
      buffer_sum = buffer_sum + SUM_W'(part_i.pool_size[k]);
    end
    over = OVER_NONE;
    over_idx = '0;
    for (int k = int'(NUM_POOLS) - 1; k >= 0; k--) begin
      if (pool_sum_q[k] > SUM_W'(part_i.pool_size[k])) begin
        over = OVER_POOL;
        over_idx = 7'(k);
      end
    end
    if (over == OVER_NONE) begin
      if (headroom_sum_q > SUM_W'(part_i.headroom_region)) begin
        over = OVER_HEADROOM;
      end else if (buffer_sum > SUM_W'(NUM_CELLS)) begin
        over = OVER_BUFFER;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      over_q <= OVER_NONE;
      over_idx_q <= '0;
    end else begin
      done_q <= s2_last_q;
      if (s2_last_q) begin
        over_q <= over;
        over_idx_q <= over_idx;
      end
    end
  end

  assign done_o = done_q;
  assign over_o = over_q;
  assign over_idx_o = over_idx_q;

  `LUB_ASSERT(NoStartWhileActive, start_i |-> !active_q && !s1_valid_q && !s2_last_q)
  `LUB_ASSERT(DoneOnePulse, done_q |=> !done_q)

endmodule
