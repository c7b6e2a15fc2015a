interface tb_qm_if;
  import lub_pkg::*;

  localparam int unsigned MAX_NQ = NUM_DL_QUEUES;
  localparam int unsigned MAX_LQ_W = $clog2(MAX_NQ);

  logic                                 clk;
  logic                                 rst_n;
  logic                                 init_done;

  // stimulus
  logic                                 ev_valid;
  lub_cell_ev_t                         ev;
  logic                                 pop_valid;
  logic         [   MAX_LQ_W-1:0]       pop_queue;
  logic                                 chain_rd_valid;
  lub_ptr_t                             chain_rd_ptr;
  logic                                 rel_valid;
  lub_release_t                         rel;
  logic         [     NUM_RU-1:0]       rel_members;
  logic                                 ret_valid;
  lub_frame_t                           ret_frame;
  logic                                 flush_valid;
  logic         [   MAX_LQ_W-1:0]       flush_queue;
  lub_hold_t    [  NUM_HOLDS-1:0]       hold;
  logic         [  NUM_HOLDS-1:0]       hold_release;

  // responses
  logic         [     MAX_NQ-1:0]       head_valid;
  lub_frame_t   [     MAX_NQ-1:0]       head;
  lub_chain_t                           chain_rd_data;
  logic         [            1:0]       free_valid;
  lub_ptr_t     [            1:0]       free_ptr;
  logic         [            1:0]       chg_valid;
  lub_charge_t  [            1:0]       chg;
  logic                                 flush_ready;
  logic                                 walker_idle;
  logic         [  NUM_HOLDS-1:0]       hold_parked;
  logic                                 done_valid;
  lub_port_t                            done_port;
  lub_epoch_t                           done_epoch;
  lub_queue_t                           done_queue;
  logic                                 done_queue_valid;
  logic                                 done_drop;
  logic                                 done_lossless;
  logic         [FRAME_LEN_W-1:0]       done_len;
  logic         [     MAX_NQ-1:0][15:0] enq_frames;
  logic         [     MAX_NQ-1:0][15:0] deq_frames;
  logic         [     MAX_NQ-1:0][15:0] queue_frames;
  lub_cnt_t                             cells_held;
  logic         [     NUM_RU-1:0]       copy_rel_valid;
  lub_copy_t    [     NUM_RU-1:0]       copy_rel;

endinterface
