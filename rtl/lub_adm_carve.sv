`include "lub_assert.svh"

module lub_adm_carve
  import lub_pkg::*;
#(
    parameter int unsigned QUEUES = NUM_QUEUES,
    parameter int unsigned PORT_PRIOS = NUM_PP,
    parameter int unsigned GROUPS = NUM_RGROUPS,
    parameter int unsigned CELLS = NUM_CELLS,
    localparam int unsigned COUNT_W = $clog2(CELLS) + 1,
    localparam int unsigned FREE_W = COUNT_W + 2
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // partition applied by a commit
    input  lub_partition_t                               part_target_i,
    input  logic                                         part_load_i,
    // occupancy of every carved budget
    input  logic           [    QUEUES-1:0][COUNT_W-1:0] qmin_used_i,
    input  logic           [    GROUPS-1:0][COUNT_W-1:0] resv_used_i,
    input  logic           [PORT_PRIOS-1:0][COUNT_W-1:0] hr_used_i,
    input  logic           [ NUM_POOLS-1:0][COUNT_W-1:0] shared_used_i,
    // budgets for admission
    output logic           [    QUEUES-1:0][COUNT_W-1:0] qmin_target_o,
    output logic           [    QUEUES-1:0][COUNT_W-1:0] qmin_carve_o,
    output logic           [    QUEUES-1:0]              qmin_ready_o,
    output logic           [    QUEUES-1:0][ POOL_W-1:0] queue_pool_o,
    output logic           [    QUEUES-1:0][ POOL_W-1:0] qmin_carve_pool_o,
    output logic           [    GROUPS-1:0][COUNT_W-1:0] resv_target_o,
    output logic           [    GROUPS-1:0][COUNT_W-1:0] resv_carve_o,
    output logic           [    GROUPS-1:0]              resv_ready_o,
    output logic           [    GROUPS-1:0][ POOL_W-1:0] resv_carve_pool_o,
    output logic           [PORT_PRIOS-1:0][COUNT_W-1:0] hr_target_o,
    output logic           [PORT_PRIOS-1:0][COUNT_W-1:0] hr_carve_o,
    output logic           [ NUM_POOLS-1:0][ FREE_W-1:0] pool_free_o,
    output logic           [ NUM_POOLS-1:0][COUNT_W-1:0] carve_sum_o,
    // carve status
    output logic                                         part_pending_o,
    output logic           [    QUEUES-1:0]              queue_min_pending_o,
    output logic           [    GROUPS-1:0]              resv_pending_o
);

  typedef logic [COUNT_W-1:0] count_t;

  // partition in the unit's sizes
  typedef struct packed {
    count_t [QUEUES-1:0] queue_min;
    logic [QUEUES-1:0][POOL_W-1:0] queue_pool;
    count_t [GROUPS-1:0] resv;
    logic [GROUPS-1:0][POOL_W-1:0] resv_pool;
    count_t [PORT_PRIOS-1:0] headroom;
    count_t [NUM_POOLS-1:0] pool_size;
    count_t headroom_region;
  } part_t;

  function automatic part_t narrow(lub_partition_t full);
    part_t part;
    for (int q = 0; q < int'(QUEUES); q++) begin
      part.queue_min[q]  = COUNT_W'(full.queue_min[q]);
      part.queue_pool[q] = full.queue_pool[q];
    end
    for (int g = 0; g < int'(GROUPS); g++) begin
      part.resv[g]      = COUNT_W'(full.resv[g]);
      part.resv_pool[g] = full.resv_pool[g];
    end
    for (int p = 0; p < int'(PORT_PRIOS); p++) begin
      part.headroom[p] = COUNT_W'(full.headroom[p]);
    end
    for (int k = 0; k < int'(NUM_POOLS); k++) begin
      part.pool_size[k] = COUNT_W'(full.pool_size[k]);
    end
    part.headroom_region = COUNT_W'(full.headroom_region);
    return part;
  endfunction

  // the whole buffer is pool 0 shared space after reset
  function automatic part_t part_reset();
    part_t part;
    part = narrow(partition_reset());
    part.pool_size[0] = COUNT_W'(CELLS);
    return part;
  endfunction

  localparam part_t PART_RESET = part_reset();
  localparam int unsigned ITEM_W = 7;

  // both directions may charge shared space in each of the two cycles of a step
  localparam int unsigned GROW_MARGIN = 2 * NUM_DIRS;

  typedef enum logic [2:0] {
    CARVE_QUEUE,
    CARVE_GROUP,
    CARVE_HEADROOM,
    CARVE_POOL,
    CARVE_REGION
  } carve_phase_e;

  function automatic count_t [NUM_POOLS-1:0] carve_sum_reset();
    count_t [NUM_POOLS-1:0] sum;
    sum = '0;
    for (int q = 0; q < int'(QUEUES); q++) begin
      sum[PART_RESET.queue_pool[q]] += PART_RESET.queue_min[q];
    end
    for (int g = 0; g < int'(GROUPS); g++) begin
      sum[PART_RESET.resv_pool[g]] += PART_RESET.resv[g];
    end
    return sum;
  endfunction

  function automatic count_t headroom_sum_reset();
    count_t sum;
    sum = '0;
    for (int p = 0; p < int'(PORT_PRIOS); p++) begin
      sum += PART_RESET.headroom[p];
    end
    return sum;
  endfunction

  function automatic count_t unassigned_reset();
    int unsigned used;
    used = 32'(PART_RESET.headroom_region);
    for (int k = 0; k < int'(NUM_POOLS); k++) begin
      used += 32'(PART_RESET.pool_size[k]);
    end
    return COUNT_W'(CELLS - used);
  endfunction

  function automatic count_t min_cnt(count_t a, count_t b);
    return (a < b) ? a : b;
  endfunction

  localparam count_t [NUM_POOLS-1:0] CARVE_SUM_RESET = carve_sum_reset();
  localparam count_t HEADROOM_SUM_RESET = headroom_sum_reset();
  localparam count_t UNASSIGNED_RESET = unassigned_reset();

  part_t target;

  assign target = narrow(part_target_i);

  // targets and carves
  count_t [QUEUES-1:0] qmin_target_q;
  count_t [QUEUES-1:0] qmin_carve_q;
  logic [QUEUES-1:0][POOL_W-1:0] qpool_target_q;
  logic [QUEUES-1:0][POOL_W-1:0] qpool_carve_q;
  count_t [GROUPS-1:0] resv_target_q;
  count_t [GROUPS-1:0] resv_carve_q;
  logic [GROUPS-1:0][POOL_W-1:0] rpool_target_q;
  logic [GROUPS-1:0][POOL_W-1:0] rpool_carve_q;
  count_t [PORT_PRIOS-1:0] hr_target_q;
  count_t [PORT_PRIOS-1:0] hr_carve_q;
  count_t [NUM_POOLS-1:0] pool_target_q;
  count_t [NUM_POOLS-1:0] pool_carve_q;
  count_t [NUM_POOLS-1:0] pool_eff_q;
  count_t region_target_q;
  count_t region_carve_q;
  count_t region_eff_q;

  // running sums of the carves
  count_t [NUM_POOLS-1:0] carve_sum_q;
  count_t hr_sum_q;
  count_t unassigned_q;

  // walk over the items, two cycles per item
  carve_phase_e phase_q;
  logic [ITEM_W-1:0] item_q;
  logic apply_q;

  // step latched in the first cycle
  logic step_valid_q;
  logic step_switch_q;
  logic [POOL_W-1:0] step_pool_q;
  count_t step_target_q;
  count_t step_carve_q;
  count_t step_room_q;
  logic signed [COUNT_W:0] step_gap_q;
  logic signed [COUNT_W:0] step_excess_q;

  // shared space of each pool
  logic [NUM_POOLS-1:0][FREE_W-1:0] pool_free;
  count_t [NUM_POOLS-1:0] pool_room;
  count_t region_room;

  always_comb begin
    for (int k = 0; k < int'(NUM_POOLS); k++) begin
      pool_free[k] = FREE_W'(pool_eff_q[k]) - FREE_W'(carve_sum_q[k]) - FREE_W'(shared_used_i[k]);
      pool_room[k] = ($signed(pool_free[k]) > $signed(FREE_W'(GROW_MARGIN))) ?
          COUNT_W'(pool_free[k] - FREE_W'(GROW_MARGIN)) : '0;
    end
    region_room = (region_eff_q > hr_sum_q) ? region_eff_q - hr_sum_q : '0;
  end

  // item under the walk
  logic [RGROUP_W-1:0] group_idx;
  logic [POOL_W-1:0] pool_idx;
  count_t item_target;
  count_t item_carve;
  count_t item_used;
  count_t item_room;
  logic [POOL_W-1:0] item_pool;
  logic item_moving;

  assign group_idx = item_q[RGROUP_W-1:0];
  assign pool_idx  = item_q[POOL_W-1:0];

  // the walk index reaches past the queue and port-priority arrays, so their reads are guarded
  logic [POOL_W-1:0] queue_pool_target;
  logic [POOL_W-1:0] queue_pool_carve;
  count_t queue_target;
  count_t queue_carve;
  count_t queue_used;
  count_t pp_target;
  count_t pp_carve;
  count_t pp_used;

  always_comb begin
    queue_pool_target = '0;
    queue_pool_carve = '0;
    queue_target = '0;
    queue_carve = '0;
    queue_used = '0;
    if (32'(item_q) < QUEUES) begin
      queue_pool_target = qpool_target_q[QUEUE_W'(item_q)];
      queue_pool_carve = qpool_carve_q[QUEUE_W'(item_q)];
      queue_target = qmin_target_q[QUEUE_W'(item_q)];
      queue_carve = qmin_carve_q[QUEUE_W'(item_q)];
      queue_used = qmin_used_i[QUEUE_W'(item_q)];
    end
    pp_target = '0;
    pp_carve  = '0;
    pp_used   = '0;
    if (32'(item_q) < PORT_PRIOS) begin
      pp_target = hr_target_q[PP_W'(item_q)];
      pp_carve  = hr_carve_q[PP_W'(item_q)];
      pp_used   = hr_used_i[PP_W'(item_q)];
    end
  end

  always_comb begin
    item_target = '0;
    item_carve  = '0;
    item_used   = '0;
    item_room   = '0;
    item_pool   = '0;
    item_moving = 1'b0;
    unique case (phase_q)
      CARVE_QUEUE: begin
        item_moving = queue_pool_target != queue_pool_carve;
        item_pool   = queue_pool_carve;
        item_target = item_moving ? '0 : queue_target;
        item_carve  = queue_carve;
        item_used   = queue_used;
        item_room   = pool_room[item_pool];
      end
      CARVE_GROUP: begin
        item_moving = rpool_target_q[group_idx] != rpool_carve_q[group_idx];
        item_pool   = rpool_carve_q[group_idx];
        item_target = item_moving ? '0 : resv_target_q[group_idx];
        item_carve  = resv_carve_q[group_idx];
        item_used   = resv_used_i[group_idx];
        item_room   = pool_room[item_pool];
      end
      CARVE_HEADROOM: begin
        item_target = pp_target;
        item_carve  = pp_carve;
        item_used   = pp_used;
        item_room   = region_room;
      end
      CARVE_POOL: begin
        item_pool   = pool_idx;
        item_target = pool_target_q[pool_idx];
        item_carve  = pool_carve_q[pool_idx];
        item_used   = carve_sum_q[pool_idx] + shared_used_i[pool_idx];
        item_room   = unassigned_q;
      end
      CARVE_REGION: begin
        item_target = region_target_q;
        item_carve  = region_carve_q;
        item_used   = hr_sum_q;
        item_room   = unassigned_q;
      end
      default: ;
    endcase
  end

  // walk order
  logic [ITEM_W-1:0] phase_last;
  carve_phase_e phase_next;

  always_comb begin
    phase_last = '0;
    phase_next = CARVE_QUEUE;
    unique case (phase_q)
      CARVE_QUEUE: begin
        phase_last = ITEM_W'(QUEUES - 1);
        phase_next = CARVE_GROUP;
      end
      CARVE_GROUP: begin
        phase_last = ITEM_W'(GROUPS - 1);
        phase_next = CARVE_HEADROOM;
      end
      CARVE_HEADROOM: begin
        phase_last = ITEM_W'(PORT_PRIOS - 1);
        phase_next = CARVE_POOL;
      end
      CARVE_POOL: begin
        phase_last = ITEM_W'(NUM_POOLS - 1);
        phase_next = CARVE_REGION;
      end
      default: begin
        phase_last = '0;
        phase_next = CARVE_QUEUE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= CARVE_QUEUE;
      item_q  <= '0;
      apply_q <= 1'b0;
    end else begin
      apply_q <= !apply_q;
      if (apply_q) begin
        if (item_q == phase_last) begin
          phase_q <= phase_next;
          item_q  <= '0;
        end else begin
          item_q <= item_q + 1'b1;
        end
      end
    end
  end

  // first cycle of a step: read the item
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q  <= 1'b0;
      step_switch_q <= 1'b0;
      step_pool_q   <= '0;
      step_target_q <= '0;
      step_carve_q  <= '0;
      step_room_q   <= '0;
      step_gap_q    <= '0;
      step_excess_q <= '0;
    end else if (!apply_q) begin
      step_valid_q  <= !part_load_i;
      step_switch_q <= item_moving && (item_carve == '0);
      step_pool_q   <= item_pool;
      step_target_q <= item_target;
      step_carve_q  <= item_carve;
      step_room_q   <= item_room;
      step_gap_q    <= $signed({1'b0, item_target}) - $signed({1'b0, item_carve});
      step_excess_q <= $signed({1'b0, item_used}) - $signed({1'b0, item_carve});
    end
  end

  // second cycle: move the carve, cancelled by a load in either cycle
  logic   apply;
  count_t delta;
  count_t carve_new;

  assign apply = apply_q && step_valid_q && !part_load_i;

  always_comb begin
    if (step_gap_q < 0) begin
      // shrink to the target, or to the cells still charged if more
      delta = COUNT_W'((step_gap_q > step_excess_q) ? step_gap_q : step_excess_q);
    end else if (step_gap_q > $signed({1'b0, step_room_q})) begin
      delta = step_room_q;
    end else begin
      delta = COUNT_W'(step_gap_q);
    end

    // a shrink is a negative delta in two's complement
    carve_new = step_carve_q + delta;
  end

  // targets, carves and sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qmin_target_q   <= PART_RESET.queue_min;
      qmin_carve_q    <= PART_RESET.queue_min;
      qpool_target_q  <= PART_RESET.queue_pool;
      qpool_carve_q   <= PART_RESET.queue_pool;
      resv_target_q   <= PART_RESET.resv;
      resv_carve_q    <= PART_RESET.resv;
      rpool_target_q  <= PART_RESET.resv_pool;
      rpool_carve_q   <= PART_RESET.resv_pool;
      hr_target_q     <= PART_RESET.headroom;
      hr_carve_q      <= PART_RESET.headroom;
      pool_target_q   <= PART_RESET.pool_size;
      pool_carve_q    <= PART_RESET.pool_size;
      pool_eff_q      <= PART_RESET.pool_size;
      region_target_q <= PART_RESET.headroom_region;
      region_carve_q  <= PART_RESET.headroom_region;
      region_eff_q    <= PART_RESET.headroom_region;
      carve_sum_q     <= CARVE_SUM_RESET;
      hr_sum_q        <= HEADROOM_SUM_RESET;
      unassigned_q    <= UNASSIGNED_RESET;
    end else if (part_load_i) begin
      qmin_target_q   <= target.queue_min;
      qpool_target_q  <= target.queue_pool;
      resv_target_q   <= target.resv;
      rpool_target_q  <= target.resv_pool;
      hr_target_q     <= target.headroom;
      pool_target_q   <= target.pool_size;
      region_target_q <= target.headroom_region;
      region_eff_q    <= min_cnt(target.headroom_region, region_carve_q);
      for (int k = 0; k < int'(NUM_POOLS); k++) begin
        pool_eff_q[k] <= min_cnt(target.pool_size[k], pool_carve_q[k]);
      end

      // nothing carved, so the item moves to its new pool at once
      for (int q = 0; q < int'(QUEUES); q++) begin
        if (qmin_carve_q[q] == '0) begin
          qpool_carve_q[q] <= target.queue_pool[q];
        end
      end
      for (int g = 0; g < int'(GROUPS); g++) begin
        if (resv_carve_q[g] == '0) begin
          rpool_carve_q[g] <= target.resv_pool[g];
        end
      end
    end else if (apply) begin
      unique case (phase_q)
        CARVE_QUEUE: begin
          qmin_carve_q[item_q] <= carve_new;
          carve_sum_q[step_pool_q] <= carve_sum_q[step_pool_q] + delta;
          if (step_switch_q) begin
            qpool_carve_q[item_q] <= queue_pool_target;
          end
        end
        CARVE_GROUP: begin
          resv_carve_q[group_idx]  <= carve_new;
          carve_sum_q[step_pool_q] <= carve_sum_q[step_pool_q] + delta;
          if (step_switch_q) begin
            rpool_carve_q[group_idx] <= rpool_target_q[group_idx];
          end
        end
        CARVE_HEADROOM: begin
          hr_carve_q[item_q] <= carve_new;
          hr_sum_q <= hr_sum_q + delta;
        end
        CARVE_POOL: begin
          pool_carve_q[pool_idx] <= carve_new;
          pool_eff_q[pool_idx] <= (step_gap_q > 0) ? carve_new : step_target_q;
          unassigned_q <= unassigned_q - delta;
        end
        CARVE_REGION: begin
          region_carve_q <= carve_new;
          region_eff_q   <= (step_gap_q > 0) ? carve_new : step_target_q;
          unassigned_q   <= unassigned_q - delta;
        end
        default: ;
      endcase
    end
  end

  // pending changes
  logic [PORT_PRIOS-1:0] hr_pending;
  logic [ NUM_POOLS-1:0] pool_pending;

  always_comb begin
    for (int q = 0; q < int'(QUEUES); q++) begin
      queue_min_pending_o[q] = (qmin_carve_q[q] != qmin_target_q[q]) ||
          (qpool_carve_q[q] != qpool_target_q[q]);
    end
    for (int g = 0; g < int'(GROUPS); g++) begin
      resv_pending_o[g] = (resv_carve_q[g] != resv_target_q[g]) ||
          (rpool_carve_q[g] != rpool_target_q[g]);
    end
    for (int p = 0; p < int'(PORT_PRIOS); p++) begin
      hr_pending[p] = hr_carve_q[p] != hr_target_q[p];
    end
    for (int k = 0; k < int'(NUM_POOLS); k++) begin
      pool_pending[k] = pool_carve_q[k] != pool_target_q[k];
    end
  end

  assign part_pending_o = (|queue_min_pending_o) || (|resv_pending_o) || (|hr_pending) ||
      (|pool_pending) || (region_carve_q != region_target_q);

  // outputs
  always_comb begin
    for (int q = 0; q < int'(QUEUES); q++) begin
      qmin_ready_o[q] = qpool_carve_q[q] == qpool_target_q[q];
    end
    for (int g = 0; g < int'(GROUPS); g++) begin
      resv_ready_o[g] = rpool_carve_q[g] == rpool_target_q[g];
    end
  end

  assign qmin_target_o = qmin_target_q;
  assign qmin_carve_o = qmin_carve_q;
  assign queue_pool_o = qpool_target_q;
  assign qmin_carve_pool_o = qpool_carve_q;
  assign resv_target_o = resv_target_q;
  assign resv_carve_o = resv_carve_q;
  assign resv_carve_pool_o = rpool_carve_q;
  assign hr_target_o = hr_target_q;
  assign hr_carve_o = hr_carve_q;
  assign pool_free_o = pool_free;
  assign carve_sum_o = carve_sum_q;

  // invariants of the carves, which change pool only with nothing charged
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue_check
    `LUB_ASSERT(MinimumWithinCarve, qmin_used_i[q] <= qmin_carve_q[q])
    `LUB_ASSERT(
        MinimumMovesEmpty,
        !$stable(qpool_carve_q[q]) |-> (qmin_used_i[q] == '0) && ($past(qmin_used_i[q]) == '0))
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_group_check
    `LUB_ASSERT(ReservationWithinCarve, resv_used_i[g] <= resv_carve_q[g])
    `LUB_ASSERT(
        ReservationMovesEmpty,
        !$stable(rpool_carve_q[g]) |-> (resv_used_i[g] == '0) && ($past(resv_used_i[g]) == '0))
  end

  for (genvar p = 0; p < PORT_PRIOS; p++) begin : g_headroom_check
    `LUB_ASSERT(HeadroomWithinCarve, hr_used_i[p] <= hr_carve_q[p])
  end

  for (genvar k = 0; k < NUM_POOLS; k++) begin : g_pool_check
    `LUB_ASSERT(PoolCoversCarves,
                32'(carve_sum_q[k]) + 32'(shared_used_i[k]) <= 32'(pool_carve_q[k]))
    `LUB_ASSERT(PoolEffective, pool_eff_q[k] == min_cnt(pool_target_q[k], pool_carve_q[k]))
  end

  `LUB_ASSERT(RegionCoversHeadroom, hr_sum_q <= region_carve_q)
  `LUB_ASSERT(RegionEffective, region_eff_q == min_cnt(region_target_q, region_carve_q))

`ifndef SYNTHESIS
  // the running sums against a full recount
  int unsigned carve_recount  [NUM_POOLS];
  int unsigned hr_recount;
  int unsigned buffer_recount;

  always_comb begin
    for (int k = 0; k < int'(NUM_POOLS); k++) begin
      carve_recount[k] = 0;
    end
    for (int q = 0; q < int'(QUEUES); q++) begin
      carve_recount[qpool_carve_q[q]] += 32'(qmin_carve_q[q]);
    end
    for (int g = 0; g < int'(GROUPS); g++) begin
      carve_recount[rpool_carve_q[g]] += 32'(resv_carve_q[g]);
    end
    hr_recount = 0;
    for (int p = 0; p < int'(PORT_PRIOS); p++) begin
      hr_recount += 32'(hr_carve_q[p]);
    end
    buffer_recount = 32'(region_carve_q) + 32'(unassigned_q);
    for (int k = 0; k < int'(NUM_POOLS); k++) begin
      buffer_recount += 32'(pool_carve_q[k]);
    end
  end

  for (genvar k = 0; k < NUM_POOLS; k++) begin : g_sum_check
    `LUB_ASSERT(CarveSumExact, carve_recount[k] == 32'(carve_sum_q[k]))
  end

  `LUB_ASSERT(HeadroomSumExact, hr_recount == 32'(hr_sum_q))
  `LUB_ASSERT(BufferExact, buffer_recount == CELLS)
`endif

endmodule
