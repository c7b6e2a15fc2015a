interface adm_if
  import lub_pkg::*;
(
    input logic clk
);

  logic                                            rst_n;
  logic           [   NUM_DIRS-1:0]                in_valid;
  lub_cell_t      [   NUM_DIRS-1:0]                in_cell;
  lub_cls_res_t   [   NUM_DIRS-1:0]                in_res;
  logic           [   NUM_DIRS-1:0]                in_ready;
  logic           [   NUM_DIRS-1:0]                alloc_valid;
  lub_ptr_t       [   NUM_DIRS-1:0]                alloc_ptr;
  logic           [   NUM_DIRS-1:0]                alloc_take;
  logic           [   NUM_DIRS-1:0]                wr_valid;
  lub_ptr_t       [   NUM_DIRS-1:0]                wr_ptr;
  logic           [   NUM_DIRS-1:0][   CELL_W-1:0] wr_data;
  logic           [   NUM_DIRS-1:0]                wr_ready;
  logic           [   NUM_DIRS-1:0]                ev_valid;
  lub_cell_ev_t   [   NUM_DIRS-1:0]                ev;
  logic           [ 2*NUM_DIRS-1:0]                rel_valid;
  lub_charge_t    [ 2*NUM_DIRS-1:0]                rel_charge;
  logic           [  NUM_PRIOS-1:0]                lossless;
  lub_queue_cfg_t [ NUM_QUEUES-1:0]                queue_cfg;
  lub_pp_cfg_t    [     NUM_PP-1:0]                pp_cfg;
  logic                                            epoch_bank;
  logic           [            1:0][NUM_PORTS-1:0] port_enable;
  logic           [ NUM_QUEUES-1:0]                queue_enable;
  lub_mc_groups_t [            1:0]                mc_groups;
  lub_partition_t                                  part_target;
  logic                                            part_load;
  logic                                            part_pending;
  logic           [ NUM_QUEUES-1:0]                queue_min_pending;
  logic           [NUM_RGROUPS-1:0]                resv_pending;
  logic           [  NUM_PORTS-1:0][NUM_PRIOS-1:0] xoff;
  lub_cnt_t       [ NUM_QUEUES-1:0]                queue_cells;
  lub_cnt_t       [  NUM_POOLS-1:0]                pool_used;
  lub_cnt_t                                        headroom_used;
  lub_cnt_t       [     NUM_PP-1:0]                pp_cells;
  lub_cnt_t       [     NUM_PP-1:0]                pp_headroom;
  lub_cnt_t                                        charged_cells;
  logic                                            lossless_drop;
  lub_copy_cfg_t  [     NUM_RU-1:0]                copy_cfg;
  logic           [     NUM_RU-1:0]                copy_rel_valid;
  lub_copy_t      [     NUM_RU-1:0]                copy_rel;
  lub_cnt_t                                        mc_cells;
  lub_copies_t                                     copy_status;

endinterface
