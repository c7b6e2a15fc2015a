interface tb_cls_if
  import lub_pkg::*;
(
    input logic clk
);

  logic                             rst_n;
  logic                             init_done;
  lub_epoch_t                       epoch;
  logic           [   NUM_DIRS-1:0] in_valid;
  lub_cell_t      [   NUM_DIRS-1:0] in_cell;
  logic           [   NUM_DIRS-1:0] in_ready;
  logic           [   NUM_DIRS-1:0] out_valid;
  lub_cell_t      [   NUM_DIRS-1:0] out_cell;
  lub_cls_res_t   [   NUM_DIRS-1:0] out_res;
  logic           [   NUM_DIRS-1:0] out_ready;
  logic                             stage_valid;
  lub_stage_req_t                   stage_req;
  logic                             stage_busy;
  logic                             stage_done;
  lub_stage_err_e                   stage_err;
  logic           [  STAGE_LOG_W:0] log_count;
  logic           [  NUM_PORTS-1:0] staged_ports;
  logic           [STAGE_LOG_W-1:0] log_rd_idx;
  logic                             log_rd_pcp;
  lub_flow_key_t                    log_rd_key;
  lub_dest_t                        log_rd_old;
  logic                             log_rd_old_valid;
  lub_dest_t                        log_rd_new;
  logic                             log_rd_new_valid;
  logic                             commit_pending;
  logic                             replay;
  logic                             replay_done;

endinterface
