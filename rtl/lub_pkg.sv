package lub_pkg;

  // ports
  localparam int unsigned NUM_RU = 8;
  localparam int unsigned NUM_DU = 2;
  localparam int unsigned NUM_PORTS = NUM_RU + NUM_DU;
  localparam int unsigned PORT_W = 4;
  localparam int unsigned RU_DATA_W = 64;
  localparam int unsigned DU_DATA_W = 512;
  localparam int unsigned NUM_PRIOS = 8;
  localparam int unsigned PRIO_W = 3;

  // directions
  localparam int unsigned NUM_DIRS = 2;
  localparam int unsigned NUM_STREAMS = 2;
  localparam int unsigned DIR_UL = 0;
  localparam int unsigned DIR_DL = 1;

  // cells and buffer
  localparam int unsigned CELL_BYTES = 128;
  localparam int unsigned CELL_W = CELL_BYTES * 8;
  localparam int unsigned CELL_BYTE_W = 8;
  localparam int unsigned NUM_CELLS = 16384;
  localparam int unsigned NUM_BANKS = 16;
  localparam int unsigned BANK_ROWS = 1024;
  localparam int unsigned BANK_W = 4;
  localparam int unsigned ROW_W = 10;
  localparam int unsigned PTR_W = BANK_W + ROW_W;
  localparam int unsigned CNT_W = PTR_W + 1;

  // frames
  localparam int unsigned MIN_FRAME_BYTES = 64;
  localparam int unsigned MAX_FRAME_BYTES = 9216;
  localparam int unsigned FRAME_LEN_W = 14;
  localparam int unsigned MAX_FRAME_CELLS = MAX_FRAME_BYTES / CELL_BYTES;
  localparam int unsigned FRAME_CELLS_W = 7;
  localparam int unsigned TS_W = 32;
  localparam int unsigned RES_TIME_W = 16;
  localparam int unsigned EPOCH_W = 16;

  // queues, groups, pools
  localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_PRIOS;
  localparam int unsigned QUEUE_W = 7;
  localparam int unsigned NUM_DL_QUEUES = NUM_RU * NUM_PRIOS;
  localparam int unsigned NUM_UL_QUEUES = NUM_DU * NUM_PRIOS;
  localparam int unsigned NUM_MC_GROUPS = 64;
  localparam int unsigned MC_GROUP_W = 6;
  localparam int unsigned NUM_RGROUPS = 16;
  localparam int unsigned RGROUP_W = 4;
  localparam int unsigned NUM_POOLS = 4;
  localparam int unsigned POOL_W = 2;
  localparam int unsigned NUM_PP = NUM_PORTS * NUM_PRIOS;
  localparam int unsigned PP_W = 7;
  localparam int unsigned ALPHA_W = 4;
  localparam int unsigned ALPHA_MAX = 9;

  // multicast copies
  localparam int unsigned COPY_DESCS = 1024;
  localparam int unsigned COPY_W = 11;
  localparam int unsigned PP_COPY_W = 14;
  localparam int unsigned NUM_DL_PP = NUM_DU * NUM_PRIOS;

  // classification
  localparam int unsigned FLOW_ID_W = 16;
  localparam int unsigned FLOW_KEY_W = PORT_W + FLOW_ID_W;
  localparam int unsigned FLOW_ENTRIES = 1024;
  localparam int unsigned FLOW_BUCKETS = 256;
  localparam int unsigned FLOW_WAYS = 4;
  localparam int unsigned BUCKET_W = 8;
  localparam int unsigned WAY_W = 2;
  localparam int unsigned FLOW_CAM = 16;
  localparam int unsigned CAM_W = 4;
  localparam int unsigned STAGE_LOG = 32;
  localparam int unsigned STAGE_LOG_W = 5;
  localparam int unsigned FLOW_OFFSET_W = 6;
  localparam logic [15:0] VLAN_TPID = 16'h8100;
  localparam logic [15:0] FLOW_ETHERTYPE_RESET = 16'hAEFE;
  localparam int unsigned FLOW_OFFSET_RESET = 4;

  // reconfiguration
  localparam int unsigned NUM_HOLDS = 16;
  localparam int unsigned HOLD_W = 4;
  localparam int unsigned CROSS_LIMIT = 1300;

  // shapers, scheduling, histogram
  localparam int unsigned QUANTUM_W = 16;
  localparam int unsigned RATE_W = 24;
  localparam int unsigned RATE_FRAC_W = 16;
  localparam int unsigned BURST_W = 20;
  localparam int unsigned WIRE_OVERHEAD_RESET = 20;
  localparam int unsigned HIST_BINS = 16;
  localparam int unsigned COUNTER_W = 64;

  // time-aware gates
  localparam int unsigned TOD_W = 64;
  localparam int unsigned GATE_ENTRIES = 32;
  localparam int unsigned GATE_ENTRY_W = 5;
  localparam int unsigned GATE_LEN_W = 6;
  localparam int unsigned GATE_NS_W = 32;
  localparam int unsigned GATE_BYTES_W = 16;
  localparam int unsigned GATE_RATE_W = 16;
  localparam int unsigned GATE_RATE_FRAC_W = 12;
  localparam int unsigned GATE_HOLD_BYTES_W = 14;
  localparam int unsigned GATE_MIN_NS = 64;
  localparam int unsigned GATE_STEP_NS = 64;
  localparam int unsigned GATE_WORK_NS = 4096;
  localparam int unsigned GATE_MARGIN_NS = 32;
  localparam int unsigned GATE_WINDOW_W = 13;
  localparam int unsigned GATE_RUN_W = 18;
  localparam logic [GATE_RATE_W-1:0] GATE_RATE_RU_RESET = 16'h3200;
  localparam logic [GATE_RATE_W-1:0] GATE_RATE_DU_RESET = 16'hC800;

  // register interface
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned INIT_CYCLES = 1024;

  typedef logic [PTR_W-1:0] lub_ptr_t;
  typedef logic [CNT_W-1:0] lub_cnt_t;
  typedef logic [EPOCH_W-1:0] lub_epoch_t;
  typedef logic [PORT_W-1:0] lub_port_t;

  // transmit streams of an egress port
  typedef enum logic {
    STREAM_EXPRESS = 1'b0,
    STREAM_PREEMPT = 1'b1
  } lub_stream_e;
  typedef logic [QUEUE_W-1:0] lub_queue_t;
  typedef logic [FLOW_KEY_W-1:0] lub_flow_key_t;

  typedef enum logic [1:0] {
    DEST_UNICAST = 2'd0,
    DEST_MCAST   = 2'd1,
    DEST_DROP    = 2'd2
  } lub_dest_kind_e;

  typedef enum logic [2:0] {
    RX_OK       = 3'd0,
    RX_BAD_USER = 3'd1,
    RX_BAD_KEEP = 3'd2,
    RX_RUNT     = 3'd3,
    RX_OVERSIZE = 3'd4,
    RX_RESYNC   = 3'd5
  } lub_rx_status_e;

  typedef enum logic [2:0] {
    BUDGET_NONE     = 3'd0,
    BUDGET_QMIN     = 3'd1,
    BUDGET_RESV     = 3'd2,
    BUDGET_SHARED   = 3'd3,
    BUDGET_HEADROOM = 3'd4
  } lub_budget_e;

  typedef enum logic [1:0] {
    DROP_NONE     = 2'd0,
    DROP_BUDGET   = 2'd1,
    DROP_DEST     = 2'd2,
    DROP_DISABLED = 2'd3
  } lub_drop_e;

  typedef enum logic [3:0] {
    STAGE_OK         = 4'd0,
    STAGE_ERR_FULL   = 4'd1,
    STAGE_ERR_LOG    = 4'd2,
    STAGE_ERR_BUSY   = 4'd3,
    STAGE_ERR_ARG    = 4'd4,
    STAGE_ERR_ABSENT = 4'd5
  } lub_stage_err_e;

  typedef enum logic [3:0] {
    COMMIT_OK          = 4'd0,
    COMMIT_ERR_BUSY    = 4'd1,
    COMMIT_ERR_UNNAMED = 4'd2,
    COMMIT_ERR_OVER    = 4'd3,
    COMMIT_ERR_REMAP   = 4'd4,
    COMMIT_ERR_HOLD    = 4'd5,
    COMMIT_ERR_ABORT   = 4'd6,
    COMMIT_ERR_STAGING = 4'd7
  } lub_commit_err_e;

  typedef enum logic [2:0] {
    OVER_NONE     = 3'd0,
    OVER_POOL     = 3'd1,
    OVER_HEADROOM = 3'd2,
    OVER_BUFFER   = 3'd3
  } lub_over_e;

  typedef enum logic [1:0] {
    STAGE_CMD_NONE  = 2'd0,
    STAGE_CMD_FLOW  = 2'd1,
    STAGE_CMD_PCP   = 2'd2,
    STAGE_CMD_ABORT = 2'd3
  } lub_stage_cmd_e;

  // destination of a flow or pcp entry
  typedef struct packed {
    lub_dest_kind_e kind;
    logic [QUEUE_W-1:0] dest;
    logic [PRIO_W-1:0] cls;
    logic [RGROUP_W-1:0] rgroup;
  } lub_dest_t;

  typedef struct packed {
    logic valid;
    lub_flow_key_t key;
    lub_dest_t dest;
  } lub_flow_entry_t;

  typedef struct packed {
    lub_dest_t dest;
    logic flow_hit;
  } lub_cls_res_t;

  // cell header, travels with every cell from lub_rx to the enqueue
  typedef struct packed {
    lub_port_t port;
    logic first;
    logic last;
    logic [CELL_BYTE_W-1:0] bytes;
    lub_epoch_t epoch;
    logic vlan;
    logic [PRIO_W-1:0] pcp;
    logic flow_valid;
    logic [FLOW_ID_W-1:0] flow_id;
    lub_rx_status_e status;
    logic [FRAME_LEN_W-1:0] frame_len;
    logic [TS_W-1:0] ts;
  } lub_cell_hdr_t;

  typedef struct packed {
    lub_cell_hdr_t hdr;
    logic [CELL_W-1:0] data;
  } lub_cell_t;

  // accounting identity of a frame, the same for all its cells
  typedef struct packed {
    lub_queue_t queue;
    logic [POOL_W-1:0] pool;
    logic [RGROUP_W-1:0] rgroup;
    lub_port_t in_port;
    logic [PRIO_W-1:0] cls;
    logic lossless;
    logic mcast;
  } lub_acct_t;

  typedef struct packed {
    lub_budget_e budget;
    lub_acct_t   acct;
  } lub_charge_t;

  // admitted or aborted cell, admission to queue manager
  typedef struct packed {
    logic abort;
    lub_drop_e drop;
    lub_ptr_t ptr;
    lub_cell_hdr_t hdr;
    lub_cls_res_t res;
    lub_charge_t charge;
    logic [NUM_RU-1:0] members;
    logic [NUM_RU-1:0] copy_headroom;
  } lub_cell_ev_t;

  // budget of one multicast copy, held from its first cell until its descriptor is freed
  typedef struct packed {
    logic headroom;
    logic lossless;
    lub_port_t in_port;
    logic [PRIO_W-1:0] cls;
  } lub_copy_t;

  // copy budgets with room for one more copy on each RU port
  typedef struct packed {
    logic [NUM_RU-1:0] resv;
    logic [NUM_RU-1:0] headroom;
    logic [NUM_RU-1:0] lossy;
  } lub_copy_room_t;

  // copies of a frame taken at its first cell, returned by its drop, or refused
  typedef struct packed {
    logic take;
    logic [NUM_RU-1:0] take_members;
    logic [NUM_RU-1:0] take_headroom;
    logic ret;
    logic [NUM_RU-1:0] ret_members;
    logic [NUM_RU-1:0] ret_headroom;
    lub_copy_t chg;
    logic [NUM_RU-1:0] refused;
  } lub_copy_ev_t;

  // copies held per RU port and lossless copies per DU port-priority
  typedef struct packed {
    logic [NUM_RU-1:0][COPY_W-1:0] used;
    logic [NUM_RU-1:0][COPY_W-1:0] headroom;
    logic [NUM_RU-1:0][COPY_W-1:0] lossy;
    logic [NUM_DL_PP-1:0][PP_COPY_W-1:0] pp_copies;
    logic [NUM_DL_PP-1:0][PP_COPY_W-1:0] pp_headroom;
    logic [NUM_RU-1:0] refused;
  } lub_copies_t;

  // copy budgets of an RU port, plain registers
  typedef struct packed {
    logic [COPY_W-1:0] resv;
    logic [COPY_W-1:0] headroom;
    logic [COPY_W-1:0] lossy;
  } lub_copy_cfg_t;

  // frame descriptor, indexed by the first cell
  typedef struct packed {
    logic [FRAME_LEN_W-1:0] len;
    logic [FRAME_CELLS_W-1:0] cells;
    lub_acct_t acct;
    lub_flow_key_t key;
    logic flow_hit;
    lub_epoch_t epoch;
    lub_budget_e last_budget;
    logic [TS_W-1:0] ts;
    logic [PRIO_W-1:0] pcp;
    logic mcast;
    logic [NUM_RU-1:0] members;
  } lub_desc_t;

  // head of a queue as offered to the scheduler and read engine
  typedef struct packed {
    lub_ptr_t  first;
    lub_desc_t desc;
  } lub_frame_t;

  // chain memory word
  typedef struct packed {
    lub_ptr_t next;
    lub_budget_e budget;
  } lub_chain_t;

  // cell read reported back for release
  typedef struct packed {
    lub_ptr_t ptr;
    lub_budget_e budget;
    lub_acct_t acct;
    logic mcast;
    logic last;
  } lub_release_t;

  // per-port configuration, plain registers
  typedef struct packed {
    logic [FLOW_OFFSET_W-1:0] flow_offset;
    logic [PRIO_W-1:0] default_prio;
    logic [7:0] wire_overhead;
    logic [RATE_W-1:0] shaper_rate;
    logic [BURST_W-1:0] shaper_burst;
    logic preempt_active;
    logic [NUM_PRIOS-1:0] preempt_mask;
  } lub_port_cfg_t;

  // per-queue configuration, plain registers
  typedef struct packed {
    logic strict;
    logic [ALPHA_W-1:0] alpha;
    logic [QUANTUM_W-1:0] quantum;
    logic [RATE_W-1:0] shaper_rate;
    logic [BURST_W-1:0] shaper_burst;
  } lub_queue_cfg_t;

  // per ingress port-priority thresholds, plain registers
  typedef struct packed {
    lub_cnt_t xoff;
    lub_cnt_t xon;
  } lub_pp_cfg_t;

  // partition, staged and applied by commit
  typedef struct packed {
    lub_cnt_t [NUM_QUEUES-1:0] queue_min;
    logic [NUM_QUEUES-1:0][POOL_W-1:0] queue_pool;
    lub_cnt_t [NUM_RGROUPS-1:0] resv;
    logic [NUM_RGROUPS-1:0][POOL_W-1:0] resv_pool;
    lub_cnt_t [NUM_PP-1:0] headroom;
    lub_cnt_t [NUM_POOLS-1:0] pool_size;
    lub_cnt_t headroom_region;
  } lub_partition_t;

  // staging request from registers to classification
  typedef struct packed {
    lub_stage_cmd_e cmd;
    lub_flow_key_t key;
    logic remove;
    lub_dest_t dest;
  } lub_stage_req_t;

  // commit request from registers to reconfiguration
  typedef struct packed {logic [NUM_PORTS-1:0] ports;} lub_commit_req_t;

  // remap hold, one side list each; its new destination is a queue or a group and class, and a
  // flow hold takes only the frames whose PCP is in its set
  typedef struct packed {
    logic valid;
    logic pcp_hold;
    lub_flow_key_t key;
    logic [NUM_PRIOS-1:0] pcp_set;
    lub_epoch_t epoch;
    logic new_mcast;
    lub_queue_t new_queue;
    logic [MC_GROUP_W-1:0] new_group;
    logic [PRIO_W-1:0] new_cls;
  } lub_hold_t;

  // multicast group memberships
  typedef logic [NUM_MC_GROUPS-1:0][NUM_RU-1:0] lub_mc_groups_t;

  // gate control list operations; the fourth code sets gate states
  typedef enum logic [1:0] {
    GATE_OP_SET     = 2'd0,
    GATE_OP_HOLD    = 2'd1,
    GATE_OP_RELEASE = 2'd2
  } lub_gate_op_e;

  typedef enum logic [3:0] {
    GATE_CHG_NONE             = 4'd0,
    GATE_CHG_PENDING          = 4'd1,
    GATE_CHG_DONE             = 4'd2,
    GATE_CHG_REFUSED_PENDING  = 4'd3,
    GATE_CHG_REFUSED_LENGTH   = 4'd4,
    GATE_CHG_REFUSED_INTERVAL = 4'd5,
    GATE_CHG_REFUSED_CYCLE    = 4'd6,
    GATE_CHG_REFUSED_DISABLED = 4'd7
  } lub_gate_status_e;

  // access to the gate register window, one at a time
  typedef struct packed {
    logic valid;
    logic write;
    logic [GATE_WINDOW_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
    logic [APB_DATA_W/8-1:0] strb;
  } lub_gate_req_t;

  // gate state of one egress port as its transmit unit checks it
  typedef struct packed {
    logic check;
    logic active;
    logic [NUM_PRIOS-1:0] open;
    logic [NUM_PRIOS-1:0][GATE_BYTES_W-1:0] room;
    logic [NUM_PRIOS-1:0] relief;
    logic [NUM_PRIOS-1:0][GATE_BYTES_W-1:0] relief_room;
    logic [NUM_PRIOS-1:0][GATE_BYTES_W-1:0] until_open;
    logic [NUM_PRIOS-1:0][GATE_BYTES_W-1:0] longest;
    logic [GATE_HOLD_BYTES_W-1:0] hold_bytes;
  } lub_gate_view_t;

  // one entry of a gate control list
  typedef struct packed {
    lub_gate_op_e op;
    logic [NUM_PRIOS-1:0] gates;
    logic [GATE_NS_W-1:0] interval;
  } lub_gate_entry_t;

  // what the pass keeps of one entry: per gate the bytes its state lasts after the entry ends,
  // whether hold is set where that open run ends, and the open run after the release ending that
  // hold; and the time from the entry's end to the start of the next set-and-hold entry
  typedef struct packed {
    logic [NUM_PRIOS-1:0][GATE_RUN_W-1:0] run;
    logic [NUM_PRIOS-1:0] close_hold;
    logic [NUM_PRIOS-1:0][GATE_RUN_W-1:0] relief_run;
    logic [GATE_NS_W-1:0] to_rise;
  } lub_gate_result_t;

  // what the pass keeps of a whole list
  typedef struct packed {
    logic [NUM_PRIOS-1:0][GATE_RUN_W-1:0] longest;
    logic [NUM_PRIOS-1:0][GATE_RUN_W-1:0] start_run;
    logic [GATE_NS_W-1:0] first_rise;
    logic [NUM_PRIOS-1:0] short_gates;
  } lub_gate_summary_t;

  function automatic lub_gate_view_t gate_view_open();
    lub_gate_view_t view;
    view = '0;
    view.open = '1;
    view.room = '1;
    view.until_open = '1;
    view.longest = '1;
    return view;
  endfunction

  // reset values of the configuration
  localparam logic [ALPHA_W-1:0] ALPHA_ONE = 4'd6;
  localparam int unsigned QUANTUM_RESET = 2048;
  localparam int unsigned BURST_RESET = 16384;
  localparam int unsigned XOFF_RESET = 512;
  localparam int unsigned XON_RESET = 256;
  localparam int unsigned COPY_RESV_RESET = 512;
  localparam int unsigned COPY_HEADROOM_RESET = 256;
  localparam int unsigned COPY_LOSSY_RESET = 256;

  function automatic lub_port_cfg_t port_cfg_reset();
    lub_port_cfg_t cfg;
    cfg = '0;
    cfg.flow_offset = FLOW_OFFSET_W'(FLOW_OFFSET_RESET);
    cfg.wire_overhead = 8'(WIRE_OVERHEAD_RESET);
    cfg.shaper_burst = BURST_W'(BURST_RESET);
    return cfg;
  endfunction

  function automatic lub_queue_cfg_t queue_cfg_reset();
    lub_queue_cfg_t cfg;
    cfg = '0;
    cfg.alpha = ALPHA_ONE;
    cfg.quantum = QUANTUM_W'(QUANTUM_RESET);
    cfg.shaper_burst = BURST_W'(BURST_RESET);
    return cfg;
  endfunction

  function automatic lub_copy_cfg_t copy_cfg_reset();
    lub_copy_cfg_t cfg;
    cfg.resv = COPY_W'(COPY_RESV_RESET);
    cfg.headroom = COPY_W'(COPY_HEADROOM_RESET);
    cfg.lossy = COPY_W'(COPY_LOSSY_RESET);
    return cfg;
  endfunction

  function automatic lub_pp_cfg_t pp_cfg_reset();
    lub_pp_cfg_t cfg;
    cfg.xoff = CNT_W'(XOFF_RESET);
    cfg.xon  = CNT_W'(XON_RESET);
    return cfg;
  endfunction

  // the whole buffer is pool 0 shared space after reset
  function automatic lub_partition_t partition_reset();
    lub_partition_t part;
    part = '0;
    part.pool_size[0] = CNT_W'(NUM_CELLS);
    return part;
  endfunction

  function automatic lub_dest_t pcp_entry_reset(logic [PRIO_W-1:0] pcp);
    lub_dest_t dest;
    dest = '0;
    dest.kind = DEST_DROP;
    dest.cls = pcp;
    return dest;
  endfunction

  function automatic logic [BUCKET_W-1:0] flow_hash(lub_flow_key_t key);
    return key[7:0] ^ key[15:8] ^ {key[19:16], key[19:16]};
  endfunction

  function automatic lub_flow_key_t flow_key(lub_port_t port, logic [FLOW_ID_W-1:0] flow_id);
    return {port, flow_id};
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // each helper reads only its own field of the argument
  function automatic lub_port_t queue_port(lub_queue_t queue);
    return lub_port_t'(queue >> PRIO_W);
  endfunction

  function automatic logic [PRIO_W-1:0] queue_prio(lub_queue_t queue);
    return queue[PRIO_W-1:0];
  endfunction

  function automatic logic port_is_du(lub_port_t port);
    return port >= lub_port_t'(NUM_RU);
  endfunction

  // serial-number order of epochs
  function automatic logic epoch_before(lub_epoch_t a, lub_epoch_t b);
    lub_epoch_t diff;
    diff = b - a;
    return (diff != '0) && !diff[EPOCH_W-1];
  endfunction

  function automatic logic [BANK_W-1:0] ptr_bank(lub_ptr_t ptr);
    return ptr[PTR_W-1:ROW_W];
  endfunction

  function automatic logic [ROW_W-1:0] ptr_row(lub_ptr_t ptr);
    return ptr[ROW_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
