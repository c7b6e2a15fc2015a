package lub_csr_pkg;

  import lub_pkg::*;

  localparam logic [31:0] ID_VALUE = 32'h4C55_4254;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0001;
  localparam int unsigned HIST_WIDTH_RESET = 4;
  localparam int unsigned HIST_ENTRIES = NUM_PRIOS * HIST_BINS;
  localparam int unsigned ENTRY_W = 8;
  localparam int unsigned HIST_INDEX_W = $clog2(HIST_ENTRIES);
  localparam int unsigned INDEX_W = 7;
  localparam int unsigned IRQ_W = 8;

  // interrupt sources
  localparam int unsigned IRQ_LOSSLESS_DROP = 0;
  localparam int unsigned IRQ_STAGE_ERROR = 1;
  localparam int unsigned IRQ_COMMIT_ERROR = 2;
  localparam int unsigned IRQ_COMMIT_APPLIED = 3;
  // changed, refused, step and overrun of the gates, in the order of their events
  localparam int unsigned IRQ_GATE = 4;

  // register block bases
  localparam logic [15:0] PORT_BASE = 16'h1000;
  localparam logic [15:0] PREEMPT_BASE = 16'h1800;
  localparam logic [15:0] QUEUE_BASE = 16'h2000;
  localparam logic [15:0] PP_BASE = 16'h4000;
  localparam logic [15:0] HIST_BASE = 16'h5000;
  localparam logic [15:0] GATE_BASE = 16'h6000;
  localparam int unsigned GATE_BLOCK_BYTES = 'h200;

  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_VERSION,
    REG_BUILD,
    REG_STATUS,
    REG_FREE_CELLS,
    REG_CHARGED_CELLS,
    REG_CYCLE,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_FLOW_ETHERTYPE,
    REG_LOSSLESS_CLASSES,
    REG_HIST_BIN_WIDTH,
    REG_STAGE_KEY,
    REG_STAGE_DEST,
    REG_STAGE_CMD,
    REG_STAGE_STATUS,
    REG_COMMIT,
    REG_COMMIT_STATUS,
    REG_EPOCH,
    REG_APPLIED_EPOCH,
    REG_PORT_ENABLE,
    REG_QUEUE_ENABLE,
    REG_CROSS_TIME,
    REG_POOL_SIZE,
    REG_HEADROOM_REGION,
    REG_RESV,
    REG_POOL_USED,
    REG_HEADROOM_USED,
    REG_PART_PENDING,
    REG_RESV_PENDING,
    REG_QMIN_PENDING,
    REG_POOL_WATERMARK,
    REG_MC_GROUP,
    REG_PORT_CFG,
    REG_PORT_SHAPER_RATE,
    REG_PORT_SHAPER_BURST,
    REG_PORT_XOFF,
    REG_PREEMPT,
    REG_QUEUE_CFG,
    REG_QUEUE_QUANTUM,
    REG_QUEUE_SHAPER_RATE,
    REG_QUEUE_SHAPER_BURST,
    REG_QUEUE_MIN,
    REG_QUEUE_DEPTH,
    REG_QUEUE_FRAMES,
    REG_QUEUE_WATERMARK,
    REG_PP_HEADROOM,
    REG_PP_THRESH,
    REG_PP_CELLS,
    REG_MC_CELLS,
    REG_COPY_RESV,
    REG_COPY_HEADROOM,
    REG_COPY_LOSSY,
    REG_COPY_USED,
    REG_COPY_LOSSY_USED,
    REG_COPY_DROPS,
    REG_PP_COPIES,
    REG_COUNTER,
    REG_HIST_BIN,
    REG_GATE
  } csr_reg_e;

  // counter memories
  typedef enum logic [2:0] {
    BANK_PORT_FRAMES  = 3'd0,
    BANK_PORT_BYTES   = 3'd1,
    BANK_QUEUE_DROPS  = 3'd2,
    BANK_QUEUE_BYTES  = 3'd3,
    BANK_QUEUE_FRAMES = 3'd4,
    BANK_HIST         = 3'd5,
    BANK_PREEMPT      = 3'd6
  } csr_bank_e;

  localparam int unsigned COUNT_BANKS = 7;

  typedef enum logic [1:0] {
    ACCESS_RO  = 2'd0,
    ACCESS_RW  = 2'd1,
    ACCESS_WO  = 2'd2,
    ACCESS_W1C = 2'd3
  } csr_access_e;

  typedef enum logic [2:0] {
    FEATURE_NONE    = 3'd0,
    FEATURE_MCAST   = 3'd1,
    FEATURE_SHAPER  = 3'd2,
    FEATURE_HIST    = 3'd3,
    FEATURE_PREEMPT = 3'd4,
    FEATURE_GATE    = 3'd5
  } csr_feature_e;

  typedef struct packed {
    csr_reg_e reg_id;
    logic [INDEX_W-1:0] index;
    csr_bank_e bank;
    logic [ENTRY_W-1:0] entry;
    logic high;
    logic [GATE_WINDOW_W-1:0] window;
  } csr_target_t;

  function automatic csr_target_t target(csr_reg_e reg_id, logic [INDEX_W-1:0] index);
    csr_target_t t;
    t = '0;
    t.reg_id = reg_id;
    t.index = index;
    return t;
  endfunction

  function automatic csr_target_t counter(csr_bank_e bank, logic [ENTRY_W-1:0] entry, logic high);
    csr_target_t t;
    t = '0;
    t.reg_id = (bank == BANK_HIST) ? REG_HIST_BIN : REG_COUNTER;
    t.bank = bank;
    t.entry = entry;
    t.high = high;
    return t;
  endfunction

  // a register of the gate window, decoded by the gate unit
  function automatic csr_target_t gate(logic [GATE_WINDOW_W-1:0] window);
    csr_target_t t;
    t = '0;
    t.reg_id = REG_GATE;
    t.window = window;
    return t;
  endfunction

  function automatic csr_target_t decode_global(logic [7:0] offset);
    unique case (offset)
      8'h00:   return target(REG_ID, '0);
      8'h04:   return target(REG_VERSION, '0);
      8'h08:   return target(REG_BUILD, '0);
      8'h0C:   return target(REG_STATUS, '0);
      8'h10:   return target(REG_FREE_CELLS, '0);
      8'h14:   return target(REG_CHARGED_CELLS, '0);
      8'h18:   return target(REG_CYCLE, '0);
      8'h1C:   return target(REG_MC_CELLS, '0);
      8'h20:   return target(REG_IRQ_STATUS, '0);
      8'h24:   return target(REG_IRQ_ENABLE, '0);
      8'h30:   return target(REG_FLOW_ETHERTYPE, '0);
      8'h34:   return target(REG_LOSSLESS_CLASSES, '0);
      8'h38:   return target(REG_HIST_BIN_WIDTH, '0);
      default: return target(REG_NONE, '0);
    endcase
  endfunction

  function automatic csr_target_t decode_commit(logic [7:0] offset);
    logic [5:0] word;
    word = offset[7:2];
    if (word >= 6'd16 && word < 6'(16 + NUM_PORTS)) begin
      return target(REG_CROSS_TIME, INDEX_W'(word - 6'd16));
    end
    unique case (offset)
      8'h00:   return target(REG_STAGE_KEY, '0);
      8'h04:   return target(REG_STAGE_DEST, '0);
      8'h08:   return target(REG_STAGE_CMD, '0);
      8'h0C:   return target(REG_STAGE_STATUS, '0);
      8'h10:   return target(REG_COMMIT, '0);
      8'h14:   return target(REG_COMMIT_STATUS, '0);
      8'h18:   return target(REG_EPOCH, '0);
      8'h1C:   return target(REG_APPLIED_EPOCH, '0);
      8'h20:   return target(REG_PORT_ENABLE, '0);
      8'h24:   return target(REG_QUEUE_ENABLE, '0);
      8'h28:   return target(REG_QUEUE_ENABLE, 1);
      8'h2C:   return target(REG_QUEUE_ENABLE, 2);
      default: return target(REG_NONE, '0);
    endcase
  endfunction

  function automatic csr_target_t decode_partition(logic [7:0] offset);
    logic [5:0] word;
    word = offset[7:2];
    if (word < 6'(NUM_POOLS)) begin
      return target(REG_POOL_SIZE, INDEX_W'(word));
    end else if (offset == 8'h10) begin
      return target(REG_HEADROOM_REGION, '0);
    end else if (word >= 6'd16 && word < 6'(16 + NUM_RGROUPS)) begin
      return target(REG_RESV, INDEX_W'(word - 6'd16));
    end else if (word >= 6'd32 && word < 6'(32 + NUM_POOLS)) begin
      return target(REG_POOL_USED, INDEX_W'(word - 6'd32));
    end else if (offset == 8'h90) begin
      return target(REG_HEADROOM_USED, '0);
    end else if (offset == 8'h94) begin
      return target(REG_PART_PENDING, '0);
    end else if (offset == 8'h98) begin
      return target(REG_RESV_PENDING, '0);
    end else if (word >= 6'd40 && word < 6'd43) begin
      return target(REG_QMIN_PENDING, INDEX_W'(word - 6'd40));
    end else if (word >= 6'd48 && word < 6'(48 + NUM_POOLS)) begin
      return target(REG_POOL_WATERMARK, INDEX_W'(word - 6'd48));
    end
    return target(REG_NONE, '0);
  endfunction

  function automatic csr_target_t decode_copies(logic [5:0] word);
    logic [INDEX_W-1:0] port;
    port = INDEX_W'(word[5:3]);
    unique case (word[2:0])
      3'd0: return target(REG_COPY_RESV, port);
      3'd1: return target(REG_COPY_HEADROOM, port);
      3'd2: return target(REG_COPY_LOSSY, port);
      3'd3: return target(REG_COPY_USED, port);
      3'd4: return target(REG_COPY_LOSSY_USED, port);
      3'd5: return target(REG_COPY_DROPS, port);
      default: return target(REG_NONE, '0);
    endcase
  endfunction

  function automatic csr_target_t decode_port(logic [PORT_W-1:0] port, logic [3:0] word);
    logic [ENTRY_W-1:0] frames;
    logic [ENTRY_W-1:0] bytes;
    frames = ENTRY_W'({port, 2'b00});
    bytes  = ENTRY_W'({port, 1'b0});
    unique case (word)
      4'd0: return target(REG_PORT_CFG, INDEX_W'(port));
      4'd1: return target(REG_PORT_SHAPER_RATE, INDEX_W'(port));
      4'd2: return target(REG_PORT_SHAPER_BURST, INDEX_W'(port));
      4'd3: return target(REG_PORT_XOFF, INDEX_W'(port));
      4'd4, 4'd5: return counter(BANK_PORT_FRAMES, frames, word[0]);
      4'd6, 4'd7: return counter(BANK_PORT_BYTES, bytes, word[0]);
      4'd8, 4'd9: return counter(BANK_PORT_FRAMES, frames + ENTRY_W'(1), word[0]);
      4'd10, 4'd11: return counter(BANK_PORT_FRAMES, frames + ENTRY_W'(2), word[0]);
      4'd12, 4'd13: return counter(BANK_PORT_FRAMES, frames + ENTRY_W'(3), word[0]);
      default: return counter(BANK_PORT_BYTES, bytes + ENTRY_W'(1), word[0]);
    endcase
  endfunction

  // preemptable stream counters, frames at 2 p and bytes at 2 p + 1
  function automatic csr_target_t decode_preempt(logic [PORT_W-1:0] port, logic [2:0] word);
    logic [ENTRY_W-1:0] frames;
    frames = ENTRY_W'({port, 1'b0});
    unique case (word)
      3'd0: return target(REG_PREEMPT, INDEX_W'(port));
      3'd2, 3'd3: return counter(BANK_PREEMPT, frames, word[0]);
      3'd4, 3'd5: return counter(BANK_PREEMPT, frames + ENTRY_W'(1), word[0]);
      default: return target(REG_NONE, '0);
    endcase
  endfunction

  function automatic csr_target_t decode_queue(lub_queue_t queue, logic [3:0] word);
    unique case (word)
      4'd0: return target(REG_QUEUE_CFG, queue);
      4'd1: return target(REG_QUEUE_QUANTUM, queue);
      4'd2: return target(REG_QUEUE_SHAPER_RATE, queue);
      4'd3: return target(REG_QUEUE_SHAPER_BURST, queue);
      4'd4: return target(REG_QUEUE_MIN, queue);
      4'd5: return target(REG_QUEUE_DEPTH, queue);
      4'd6: return target(REG_QUEUE_FRAMES, queue);
      4'd7: return target(REG_QUEUE_WATERMARK, queue);
      4'd8, 4'd9: return counter(BANK_QUEUE_FRAMES, ENTRY_W'(queue), word[0]);
      4'd10, 4'd11:
      return counter(BANK_QUEUE_FRAMES, ENTRY_W'(NUM_QUEUES) + ENTRY_W'(queue), word[0]);
      4'd12, 4'd13: return counter(BANK_QUEUE_DROPS, ENTRY_W'(queue), word[0]);
      default: return counter(BANK_QUEUE_BYTES, ENTRY_W'(queue), word[0]);
    endcase
  endfunction

  function automatic csr_target_t decode_pp(logic [PP_W-1:0] pp, logic [1:0] word);
    unique case (word)
      2'd0: return target(REG_PP_HEADROOM, pp);
      2'd1: return target(REG_PP_THRESH, pp);
      2'd2: return target(REG_PP_CELLS, pp);
      default: return target(REG_PP_COPIES, pp);
    endcase
  endfunction

  function automatic csr_target_t decode(logic [APB_ADDR_W-1:0] addr);
    logic [APB_ADDR_W-1:0] port_offset;
    logic [APB_ADDR_W-1:0] preempt_offset;
    logic [APB_ADDR_W-1:0] queue_offset;
    logic [APB_ADDR_W-1:0] pp_offset;
    logic [APB_ADDR_W-1:0] gate_offset;
    port_offset = addr - PORT_BASE;
    preempt_offset = addr - PREEMPT_BASE;
    queue_offset = addr - QUEUE_BASE;
    pp_offset = addr - PP_BASE;
    gate_offset = addr - GATE_BASE;
    if (addr[1:0] != 2'b00) begin
      return target(REG_NONE, '0);
    end else if (addr[15:8] == 8'h00) begin
      return decode_global(addr[7:0]);
    end else if (addr[15:8] == 8'h01) begin
      return decode_commit(addr[7:0]);
    end else if (addr[15:8] == 8'h02) begin
      return decode_partition(addr[7:0]);
    end else if (addr[15:8] == 8'h03) begin
      return target(REG_MC_GROUP, INDEX_W'(addr[7:2]));
    end else if (addr[15:8] == 8'h04) begin
      return decode_copies(addr[7:2]);
    end else if (addr >= PORT_BASE && port_offset < APB_ADDR_W'(64 * NUM_PORTS)) begin
      return decode_port(PORT_W'(port_offset[APB_ADDR_W-1:6]), addr[5:2]);
    end else if (addr >= PREEMPT_BASE && preempt_offset < APB_ADDR_W'(32 * NUM_PORTS)) begin
      return decode_preempt(PORT_W'(preempt_offset[APB_ADDR_W-1:5]), addr[4:2]);
    end else if (addr >= QUEUE_BASE && queue_offset < APB_ADDR_W'(64 * NUM_QUEUES)) begin
      return decode_queue(QUEUE_W'(queue_offset[APB_ADDR_W-1:6]), addr[5:2]);
    end else if (addr >= PP_BASE && pp_offset < APB_ADDR_W'(16 * NUM_PP)) begin
      return decode_pp(PP_W'(pp_offset[APB_ADDR_W-1:4]), addr[3:2]);
    end else if (addr >= HIST_BASE && addr < HIST_BASE + APB_ADDR_W'(4 * HIST_ENTRIES)) begin
      return counter(BANK_HIST, ENTRY_W'(addr[8:2]), 1'b0);
    end else if (addr >= GATE_BASE && gate_offset < APB_ADDR_W'(GATE_BLOCK_BYTES * NUM_PORTS)) begin
      return gate(GATE_WINDOW_W'(gate_offset));
    end
    return target(REG_NONE, '0);
  endfunction

  function automatic csr_access_e access (csr_reg_e reg_id);
    unique case (reg_id)
      REG_IRQ_STATUS: return ACCESS_W1C;
      REG_STAGE_CMD, REG_COMMIT: return ACCESS_WO;
      REG_IRQ_ENABLE, REG_FLOW_ETHERTYPE, REG_LOSSLESS_CLASSES, REG_HIST_BIN_WIDTH, REG_STAGE_KEY,
      REG_STAGE_DEST, REG_PORT_ENABLE, REG_QUEUE_ENABLE, REG_POOL_SIZE, REG_HEADROOM_REGION,
      REG_RESV, REG_POOL_WATERMARK, REG_MC_GROUP, REG_PORT_CFG, REG_PORT_SHAPER_RATE, REG_PREEMPT,
      REG_PORT_SHAPER_BURST, REG_QUEUE_CFG, REG_QUEUE_QUANTUM, REG_QUEUE_SHAPER_RATE,
      REG_QUEUE_SHAPER_BURST, REG_QUEUE_MIN, REG_QUEUE_WATERMARK, REG_PP_HEADROOM, REG_PP_THRESH,
      REG_COPY_RESV, REG_COPY_HEADROOM, REG_COPY_LOSSY, REG_COPY_DROPS, REG_HIST_BIN, REG_GATE:
      return ACCESS_RW;
      default: return ACCESS_RO;
    endcase
  endfunction

  function automatic logic staged(csr_reg_e reg_id);
    return reg_id inside {REG_PORT_ENABLE, REG_QUEUE_ENABLE, REG_POOL_SIZE, REG_HEADROOM_REGION,
                          REG_RESV, REG_MC_GROUP, REG_QUEUE_MIN, REG_PP_HEADROOM};
  endfunction

  function automatic csr_feature_e feature(csr_reg_e reg_id, csr_bank_e bank);
    if (reg_id == REG_COUNTER && bank == BANK_PREEMPT) begin
      return FEATURE_PREEMPT;
    end
    unique case (reg_id)
      REG_MC_GROUP, REG_MC_CELLS, REG_COPY_RESV, REG_COPY_HEADROOM, REG_COPY_LOSSY, REG_COPY_USED,
      REG_COPY_LOSSY_USED, REG_COPY_DROPS, REG_PP_COPIES:
      return FEATURE_MCAST;
      REG_PORT_SHAPER_RATE, REG_PORT_SHAPER_BURST, REG_QUEUE_SHAPER_RATE, REG_QUEUE_SHAPER_BURST:
      return FEATURE_SHAPER;
      REG_HIST_BIN_WIDTH, REG_HIST_BIN: return FEATURE_HIST;
      REG_PREEMPT: return FEATURE_PREEMPT;
      REG_GATE: return FEATURE_GATE;
      default: return FEATURE_NONE;
    endcase
  endfunction

  // byte lanes of a register write
  function automatic logic [APB_DATA_W-1:0] merge(
      logic [APB_DATA_W-1:0] old, logic [APB_DATA_W-1:0] data, logic [APB_DATA_W/8-1:0] strb);
    logic [APB_DATA_W-1:0] result;
    for (int i = 0; i < APB_DATA_W / 8; i++) begin
      result[8*i+:8] = strb[i] ? data[8*i+:8] : old[8*i+:8];
    end
    return result;
  endfunction

endpackage
