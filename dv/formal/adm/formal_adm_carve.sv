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
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  lub_partition_t                               part_target_i,
    input  logic                                         part_load_i,
    input  logic           [    QUEUES-1:0][COUNT_W-1:0] qmin_used_i,
    input  logic           [    GROUPS-1:0][COUNT_W-1:0] resv_used_i,
    input  logic           [PORT_PRIOS-1:0][COUNT_W-1:0] hr_used_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [ NUM_POOLS-1:0][COUNT_W-1:0] shared_used_i,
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
    output logic                                         part_pending_o,
    output logic           [    QUEUES-1:0]              queue_min_pending_o,
    output logic           [    GROUPS-1:0]              resv_pending_o
);

  // the target partition is carved from the start and never changes
  always_comb begin
    carve_sum_o = '0;
    for (int q = 0; q < int'(QUEUES); q++) begin
      qmin_target_o[q]     = COUNT_W'(part_target_i.queue_min[q]);
      qmin_carve_o[q]      = COUNT_W'(part_target_i.queue_min[q]);
      qmin_ready_o[q]      = 1'b1;
      queue_pool_o[q]      = part_target_i.queue_pool[q];
      qmin_carve_pool_o[q] = part_target_i.queue_pool[q];
      carve_sum_o[part_target_i.queue_pool[q]] += COUNT_W'(part_target_i.queue_min[q]);
    end
    for (int g = 0; g < int'(GROUPS); g++) begin
      resv_target_o[g]     = COUNT_W'(part_target_i.resv[g]);
      resv_carve_o[g]      = COUNT_W'(part_target_i.resv[g]);
      resv_ready_o[g]      = 1'b1;
      resv_carve_pool_o[g] = part_target_i.resv_pool[g];
      carve_sum_o[part_target_i.resv_pool[g]] += COUNT_W'(part_target_i.resv[g]);
    end
    for (int p = 0; p < int'(PORT_PRIOS); p++) begin
      hr_target_o[p] = COUNT_W'(part_target_i.headroom[p]);
      hr_carve_o[p]  = COUNT_W'(part_target_i.headroom[p]);
    end
    for (int k = 0; k < int'(NUM_POOLS); k++) begin
      pool_free_o[k] = FREE_W'(part_target_i.pool_size[k]) - FREE_W'(shared_used_i[k]);
    end
  end

  assign part_pending_o      = 1'b0;
  assign queue_min_pending_o = '0;
  assign resv_pending_o      = '0;

endmodule
