package lub_model_pkg;

  localparam int NumPorts = 10;
  localparam int NumRu = 8;
  localparam int NumQueues = 80;
  localparam int NumPrios = 8;
  localparam int NumGroups = 16;
  localparam int NumPools = 4;
  localparam int NumPortPrios = 80;
  localparam int NumMcGroups = 64;
  localparam int NumCells = 16384;
  localparam int CellBytes = 128;
  localparam int MinFrame = 64;
  localparam int MaxFrame = 9216;
  localparam int LogDepth = 32;
  localparam int CamDepth = 16;
  localparam int Ways = 4;
  localparam int MaxHolds = 16;
  localparam int ResidenceBase = 40;
  localparam int WireOverhead = 20;

  typedef enum int {
    KIND_UNICAST   = 0,
    KIND_MULTICAST = 1,
    KIND_DROP      = 2
  } kind_e;

  typedef enum int {
    FRAME_OK,
    FRAME_TKEEP,
    FRAME_TUSER,
    FRAME_RUNT,
    FRAME_OVERSIZE,
    FRAME_RESYNC
  } frame_status_e;

  typedef enum int {
    DROP_NONE,
    DROP_BAD,
    DROP_ENTRY,
    DROP_DIRECTION,
    DROP_QUEUE_DISABLED,
    DROP_PORT_DISABLED,
    DROP_NO_MEMBER,
    DROP_ADMISSION
  } drop_e;

  typedef enum int {
    VERDICT_ADMIT,
    VERDICT_MAYBE,
    VERDICT_DROP
  } verdict_e;

  typedef enum int {
    BUDGET_MIN,
    BUDGET_RESV,
    BUDGET_SHARED,
    BUDGET_HEADROOM
  } budget_e;

  typedef enum int {
    STAGE_OK       = 0,
    STAGE_FULL     = 1,
    STAGE_LOG_FULL = 2,
    STAGE_BUSY     = 3,
    STAGE_ARG      = 4,
    STAGE_ABSENT   = 5
  } stage_error_e;

  typedef enum int {
    COMMIT_OK           = 0,
    COMMIT_BUSY         = 1,
    COMMIT_UNNAMED_PORT = 2,
    COMMIT_OVERCOMMIT   = 3,
    COMMIT_REMAP_FULL   = 4,
    COMMIT_HOLD_PENDING = 5,
    COMMIT_STAGING      = 7
  } commit_error_e;

  // register offsets
  localparam bit [15:0] RegId = 16'h0000;
  localparam bit [15:0] RegVersion = 16'h0004;
  localparam bit [15:0] RegBuild = 16'h0008;
  localparam bit [15:0] RegStatus = 16'h000C;
  localparam bit [15:0] RegFreeCells = 16'h0010;
  localparam bit [15:0] RegChargedCells = 16'h0014;
  localparam bit [15:0] RegCycle = 16'h0018;
  localparam bit [15:0] RegIrqStatus = 16'h0020;
  localparam bit [15:0] RegIrqEnable = 16'h0024;
  localparam bit [15:0] RegFlowEthertype = 16'h0030;
  localparam bit [15:0] RegLosslessClasses = 16'h0034;
  localparam bit [15:0] RegHistBinWidth = 16'h0038;
  localparam bit [15:0] RegStageKey = 16'h0100;
  localparam bit [15:0] RegStageDest = 16'h0104;
  localparam bit [15:0] RegStageCmd = 16'h0108;
  localparam bit [15:0] RegStageStatus = 16'h010C;
  localparam bit [15:0] RegCommit = 16'h0110;
  localparam bit [15:0] RegCommitStatus = 16'h0114;
  localparam bit [15:0] RegEpoch = 16'h0118;
  localparam bit [15:0] RegAppliedEpoch = 16'h011C;
  localparam bit [15:0] RegPortEnable = 16'h0120;
  localparam bit [15:0] RegQueueEnable0 = 16'h0124;
  localparam bit [15:0] RegCrossTime = 16'h0140;
  localparam bit [15:0] RegPoolSize = 16'h0200;
  localparam bit [15:0] RegHeadroomRegion = 16'h0210;
  localparam bit [15:0] RegResv = 16'h0240;
  localparam bit [15:0] RegPoolUsed = 16'h0280;
  localparam bit [15:0] RegHeadroomUsed = 16'h0290;
  localparam bit [15:0] RegPartPending = 16'h0294;
  localparam bit [15:0] RegResvPending = 16'h0298;
  localparam bit [15:0] RegQminPending = 16'h02A0;
  localparam bit [15:0] RegPoolWatermark = 16'h02C0;
  localparam bit [15:0] RegMcGroup = 16'h0300;
  localparam bit [15:0] RegPortBase = 16'h1000;
  localparam bit [15:0] RegQueueBase = 16'h2000;
  localparam bit [15:0] RegPortPrioBase = 16'h4000;
  localparam bit [15:0] RegHistBase = 16'h5000;

  // port block
  localparam bit [5:0] PortCfg = 6'h00;
  localparam bit [5:0] PortShaperRate = 6'h04;
  localparam bit [5:0] PortShaperBurst = 6'h08;
  localparam bit [5:0] PortXoff = 6'h0C;
  localparam bit [5:0] PortRxFrames = 6'h10;
  localparam bit [5:0] PortRxBytes = 6'h18;
  localparam bit [5:0] PortRxErrors = 6'h20;
  localparam bit [5:0] PortRxDrops = 6'h28;
  localparam bit [5:0] PortTxFrames = 6'h30;
  localparam bit [5:0] PortTxBytes = 6'h38;

  // queue block
  localparam bit [5:0] QueueCfg = 6'h00;
  localparam bit [5:0] QueueQuantum = 6'h04;
  localparam bit [5:0] QueueShaperRate = 6'h08;
  localparam bit [5:0] QueueShaperBurst = 6'h0C;
  localparam bit [5:0] QueueMin = 6'h10;
  localparam bit [5:0] QueueDepth = 6'h14;
  localparam bit [5:0] QueueFrames = 6'h18;
  localparam bit [5:0] QueueWatermark = 6'h1C;
  localparam bit [5:0] QueueEnqFrames = 6'h20;
  localparam bit [5:0] QueueDeqFrames = 6'h28;
  localparam bit [5:0] QueueDropFrames = 6'h30;
  localparam bit [5:0] QueueEnqBytes = 6'h38;

  // port-priority block
  localparam bit [3:0] PpHeadroom = 4'h0;
  localparam bit [3:0] PpThresh = 4'h4;
  localparam bit [3:0] PpCells = 4'h8;

  function automatic bit [15:0] port_reg(int port, bit [5:0] offset);
    return RegPortBase + 16'(port * 'h40) + 16'(offset);
  endfunction

  // preemption block
  localparam bit [15:0] RegPreemptBase = 16'h1800;
  localparam bit [4:0] PreemptCfg = 5'h00;
  localparam bit [4:0] PreemptTxFrames = 5'h08;
  localparam bit [4:0] PreemptTxBytes = 5'h10;
  localparam int NumStreams = 2;

  typedef enum int {
    STREAM_EXPRESS = 0,
    STREAM_PREEMPT = 1
  } stream_e;

  function automatic bit [15:0] preempt_reg(int port, bit [4:0] offset);
    return RegPreemptBase + 16'(port * 'h20) + 16'(offset);
  endfunction

  function automatic bit [15:0] queue_reg(int queue, bit [5:0] offset);
    return RegQueueBase + 16'(queue * 'h40) + 16'(offset);
  endfunction

  // multicast copy registers, 32 bytes per RU port
  localparam bit [15:0] RegMcCells = 16'h001C;
  localparam bit [15:0] RegCopyBase = 16'h0400;
  localparam bit [4:0] CopyResv = 5'h00;
  localparam bit [4:0] CopyHeadroom = 5'h04;
  localparam bit [4:0] CopyLossy = 5'h08;
  localparam bit [4:0] CopyUsed = 5'h0C;
  localparam bit [4:0] CopyLossyUsed = 5'h10;
  localparam bit [4:0] CopyDrops = 5'h14;
  localparam bit [3:0] PpCopies = 4'hC;
  localparam int CopyDescriptors = 1024;

  typedef enum int {
    COPY_RESV,
    COPY_HEADROOM,
    COPY_LOSSY
  } copy_budget_e;

  function automatic bit [15:0] copy_reg(int port, bit [4:0] offset);
    return RegCopyBase + 16'(port * 'h20) + 16'(offset);
  endfunction

  function automatic bit [15:0] pp_reg(int index, bit [3:0] offset);
    return RegPortPrioBase + 16'(index * 'h10) + 16'(offset);
  endfunction

  function automatic bit is_ru(int port);
    return port < NumRu;
  endfunction

  // wire time in units of 1/125 cycle per byte: 16 for 25G, 4 for 100G
  function automatic int port_time(int port, int length);
    int scale;
    scale = is_ru(port) ? 16 : 4;
    return ((length + WireOverhead) * scale + 124) / 125;
  endfunction

  function automatic int cells_of(int length);
    return (length + CellBytes - 1) / CellBytes;
  endfunction

  function automatic bit [7:0] bucket_of(bit [19:0] key);
    return key[7:0] ^ key[15:8] ^ {key[19:16], key[19:16]};
  endfunction

  function automatic bit epoch_at_or_past(bit [15:0] value, bit [15:0] target);
    bit [15:0] difference;
    difference = value - target;
    return difference[15] == 1'b0;
  endfunction

  typedef struct {
    kind_e kind;
    int dest;
    int cls;
    int group;
  } entry_t;

  class lub_bank;
    entry_t flows[int];
    bit in_cam[int];
    int bucket_used[256];
    int cam_used;
    entry_t pcp[NumPorts][NumPrios];

    function new();
      reset();
    endfunction

    function void reset();
      flows.delete();
      in_cam.delete();
      foreach (bucket_used[b]) bucket_used[b] = 0;
      cam_used = 0;
      foreach (pcp[p, c]) begin
        pcp[p][c].kind  = KIND_DROP;
        pcp[p][c].dest  = 0;
        pcp[p][c].cls   = c;
        pcp[p][c].group = 0;
      end
    endfunction

    function lub_bank copy();
      lub_bank other;
      other = new();
      other.flows = flows;
      other.in_cam = in_cam;
      other.bucket_used = bucket_used;
      other.cam_used = cam_used;
      other.pcp = pcp;
      return other;
    endfunction
  endclass

  // staged registers, one set per epoch bank plus the shadow
  class lub_staged;
    bit [9:0] port_enable;
    bit queue_enable[NumQueues];
    int pool_size[NumPools];
    int headroom_region;
    int resv[NumGroups];
    int resv_pool[NumGroups];
    int queue_min[NumQueues];
    int queue_pool[NumQueues];
    int pp_headroom[NumPortPrios];
    bit [7:0] mc_group[NumMcGroups];

    function new();
      reset();
    endfunction

    function void reset();
      port_enable = 10'h3FF;
      foreach (queue_enable[q]) queue_enable[q] = 1'b1;
      foreach (pool_size[k]) pool_size[k] = (k == 0) ? NumCells : 0;
      headroom_region = 0;
      foreach (resv[g]) begin
        resv[g] = 0;
        resv_pool[g] = 0;
      end
      foreach (queue_min[q]) begin
        queue_min[q]  = 0;
        queue_pool[q] = 0;
      end
      foreach (pp_headroom[i]) pp_headroom[i] = 0;
      foreach (mc_group[g]) mc_group[g] = '0;
    endfunction

    function lub_staged copy();
      lub_staged other;
      other = new();
      other.port_enable = port_enable;
      other.queue_enable = queue_enable;
      other.pool_size = pool_size;
      other.headroom_region = headroom_region;
      other.resv = resv;
      other.resv_pool = resv_pool;
      other.queue_min = queue_min;
      other.queue_pool = queue_pool;
      other.pp_headroom = pp_headroom;
      other.mc_group = mc_group;
      return other;
    endfunction
  endclass

  // one classification of a frame under one epoch
  class lub_outcome;
    int epoch;
    drop_e drop;
    bit flow_hit;
    bit [19:0] key;
    bit flow_valid;
    bit [19:0] flow_key;
    entry_t entry;
    int queues[$];
    int charge_queue;
    bit lossless;
  endclass

  class lub_model_frame;
    int id;
    int port;
    int arrival;
    int length;
    frame_status_e status;
    bit has_vlan;
    int pcp;
    bit flow_valid;
    int flow_id;
    longint first_cycle;
    longint last_cycle;
    lub_outcome outcomes[$];
    verdict_e verdict;
    drop_e drop;
    int cells;
    budget_e charges[$];
    bit charged;
    bit released;
    bit open_band;
    int copies_left;
    int delivered_copies;
    bit flushed[int];
    bit sent_queues[int];
    stream_e sent_stream[int];
    int reset_era;

    // multicast copies held against the copy budgets by queue, and those that may have been refused
    copy_budget_e copy_budget[int];
    bit copy_maybe[int];

    // the classification of a frame of the commit window that its first copy showed
    lub_outcome taken;
  endclass

  // a remap hold of an accepted commit and the frames its fences may count; the hold of a
  // removal takes only the frames of the PCPs in its set
  class lub_model_hold;
    int log_key;
    int epoch;
    bit [7:0] pcps;
    int old_queues[$];
    int new_queues[$];
    longint accept_cycle;
    longint fence_cycle;
    bit fenced[int];
    bit certain[int];
    longint last_left;
  endclass

  // a commit that met a hold which may have stood: once every surely fenced frame it waited
  // for has left, the hold surely stood at the checks if one of them left after the deadline
  class lub_hold_judgement;
    int error;
    longint deadline;
    bit waiting[int];
    bit stood;
  endclass

  `include "lub_tod_model.svh"
  `include "lub_gate_model.svh"

  class lub_model;
    bit mcast_en;
    bit shaper_en;
    bit hist_en;
    bit preempt_en;
    bit gate_en;

    // time of day and the gates of every port
    lub_tod_model tod;
    lub_gate_port gate[NumPorts];

    // preemption of each port, and the configured stream of each queue since the last core
    // reset: a change is in force from some cycle between the start and the end of its write
    bit preempt_active[NumPorts];
    bit [7:0] preempt_mask[NumPorts];
    stream_e logged_stream[NumQueues];
    longint stream_from[NumQueues][$];
    longint stream_to[NumQueues][$];
    stream_e stream_value[NumQueues][$];
    stream_e stream_base[NumQueues];

    // direct registers
    bit [15:0] flow_ethertype;
    bit [7:0] lossless_classes;
    bit [15:0] hist_bin_width;
    bit [7:0] irq_enable;
    int flow_offset[NumPorts];
    int default_prio[NumPorts];
    int wire_overhead[NumPorts];
    int port_shaper_rate[NumPorts];
    int port_shaper_burst[NumPorts];
    bit strict[NumQueues];
    int alpha[NumQueues];
    int quantum[NumQueues];
    int queue_shaper_rate[NumQueues];
    int queue_shaper_burst[NumQueues];
    int xoff_thresh[NumPortPrios];
    int xon_thresh[NumPortPrios];
    bit [31:0] stage_key;
    bit [31:0] stage_dest;

    // tables and epochs
    lub_bank bank[2];
    lub_staged regs[2];
    lub_staged shadow;
    int epoch;
    bit commit_pending;
    bit commit_window;
    int log_keys[$];
    int reset_era;

    // accounting
    int queue_min_used[NumQueues];
    int queue_shared_used[NumQueues];
    int queue_cells[NumQueues];
    int group_used[NumGroups];
    int pool_shared_used[NumPools];
    int pp_cells[NumPortPrios];
    int pp_headroom_used[NumPortPrios];
    bit pp_xoff[NumPortPrios];
    int admission_slack;

    // cells that frames still arriving may hold or take, lossy ones by pool, all by queue
    int open_pool_cells[NumPools];
    int open_queue_cells[NumQueues];

    // frames
    lub_model_frame frames[int];
    int next_arrival[NumPorts];

    function new(bit mcast_en = 1, bit shaper_en = 1, bit hist_en = 1, bit preempt_en = 1,
                 bit gate_en = 1, lub_tod_model tod = null);
      this.mcast_en = mcast_en;
      this.shaper_en = shaper_en;
      this.hist_en = hist_en;
      this.preempt_en = preempt_en;
      this.gate_en = gate_en;
      begin
        string state;
        state = process::self().get_randstate();
        this.tod = tod;
        if (tod == null) this.tod = new();
        foreach (gate[p]) gate[p] = new(p, gate_en, this.tod);
        process::self().set_randstate(state);
      end
      admission_slack = 16;
      reset_era = 0;
      uncertain_frames = 0;
      hold_uncertain = 0;
      hold_stood = 0;
      core_reset();
    endfunction

    // core reset
    function void core_reset();
      flow_ethertype = 16'hAEFE;
      lossless_classes = '0;
      hist_bin_width = 16'd4;
      irq_enable = '0;
      foreach (flow_offset[p]) begin
        flow_offset[p] = 4;
        default_prio[p] = 0;
        wire_overhead[p] = 20;
        port_shaper_rate[p] = 0;
        port_shaper_burst[p] = 16384;
      end
      foreach (strict[q]) begin
        strict[q] = 1'b0;
        alpha[q] = 6;
        quantum[q] = 2048;
        queue_shaper_rate[q] = 0;
        queue_shaper_burst[q] = 16384;
      end
      foreach (xoff_thresh[i]) begin
        xoff_thresh[i] = 'h200;
        xon_thresh[i]  = 'h100;
      end
      stage_key = '0;
      stage_dest = '0;
      bank[0] = new();
      bank[1] = new();
      regs[0] = new();
      regs[1] = new();
      shadow = new();
      epoch = 0;
      commit_pending = 1'b0;
      commit_window = 1'b0;
      log_keys.delete();
      remap_epochs.delete();
      remap_pcps.delete();
      disable_epoch = -1;
      foreach (queue_disabled[q]) queue_disabled[q] = 1'b0;
      hold_end.delete();
      reset_holds();
      reset_carve();
      foreach (queue_min_used[q]) begin
        queue_min_used[q] = 0;
        queue_shared_used[q] = 0;
        queue_cells[q] = 0;
      end
      foreach (group_used[g]) group_used[g] = 0;
      foreach (pool_shared_used[k]) pool_shared_used[k] = 0;
      foreach (pp_cells[i]) begin
        pp_cells[i] = 0;
        pp_headroom_used[i] = 0;
        pp_xoff[i] = 1'b0;
      end
      foreach (frames[id]) begin
        if (frames[id].charged && !frames[id].released) frames[id].released = 1'b1;
      end
      foreach (next_arrival[p]) next_arrival[p] = 0;
      foreach (preempt_active[p]) begin
        preempt_active[p] = 1'b0;
        preempt_mask[p] = '0;
      end
      foreach (logged_stream[q]) begin
        logged_stream[q] = STREAM_EXPRESS;
        stream_base[q] = STREAM_EXPRESS;
        stream_from[q].delete();
        stream_to[q].delete();
        stream_value[q].delete();
      end
      reset_copies();
      reset_era++;
    endfunction

    function lub_bank active_bank(int frame_epoch);
      return bank[frame_epoch&1];
    endfunction

    function lub_bank shadow_bank();
      return bank[(epoch+1)&1];
    endfunction

    function lub_staged active_regs();
      return regs[epoch&1];
    endfunction

    // register writes
    function void write_reg(bit [15:0] addr, bit [31:0] data);
      int index;
      bit [5:0] offset;
      if (write_copy_reg(addr, data)) return;
      if (addr >= RegPreemptBase && addr < RegPreemptBase + 16'(NumPorts * 'h20)) begin
        index = (addr - RegPreemptBase) / 'h20;
        if (preempt_en && addr[4:0] == PreemptCfg) begin
          preempt_mask[index]   = data[7:0];
          preempt_active[index] = data[8];
        end
        return;
      end
      if (addr == RegIrqEnable) irq_enable = gate_en ? data[7:0] : {4'd0, data[3:0]};
      else if (addr == RegFlowEthertype) flow_ethertype = data[15:0];
      else if (addr == RegLosslessClasses) lossless_classes = data[7:0];
      else if (addr == RegHistBinWidth) hist_bin_width = data[15:0];
      else if (addr == RegStageKey) stage_key = data & 32'h000F_FFFF;
      else if (addr == RegStageDest) stage_dest = data & 32'h80F7_7F03;
      else if (addr == RegPortEnable) shadow.port_enable = data[9:0];
      else if (addr >= RegQueueEnable0 && addr < RegQueueEnable0 + 12) begin
        index = (addr - RegQueueEnable0) / 4;
        for (int b = 0; b < 32; b++) begin
          if (index * 32 + b < NumQueues) shadow.queue_enable[index*32+b] = data[b];
        end
      end else if (addr >= RegPoolSize && addr < RegPoolSize + 16) begin
        shadow.pool_size[(addr-RegPoolSize)/4] = data[14:0];
      end else if (addr == RegHeadroomRegion) shadow.headroom_region = data[14:0];
      else if (addr >= RegResv && addr < RegResv + 64) begin
        index = (addr - RegResv) / 4;
        shadow.resv[index] = data[14:0];
        shadow.resv_pool[index] = data[17:16];
      end else if (addr >= RegMcGroup && addr < RegMcGroup + 256) begin
        shadow.mc_group[(addr-RegMcGroup)/4] = mcast_en ? data[7:0] : 8'h00;
      end else if (addr >= RegPortBase && addr < RegPortBase + 16'(NumPorts * 'h40)) begin
        index  = (addr - RegPortBase) / 'h40;
        offset = addr[5:0];
        case (offset)
          PortCfg: begin
            flow_offset[index]   = data[5:0];
            default_prio[index]  = data[10:8];
            wire_overhead[index] = data[23:16];
          end
          PortShaperRate: if (shaper_en) port_shaper_rate[index] = data[23:0];
          PortShaperBurst: if (shaper_en) port_shaper_burst[index] = data[19:0];
          default: ;
        endcase
      end else if (addr >= RegQueueBase && addr < RegQueueBase + 16'(NumQueues * 'h40)) begin
        index  = (addr - RegQueueBase) / 'h40;
        offset = addr[5:0];
        case (offset)
          QueueCfg: begin
            strict[index] = data[0];
            alpha[index]  = data[7:4] > 9 ? 9 : data[7:4];
          end
          QueueQuantum: quantum[index] = data[15:0];
          QueueShaperRate: if (shaper_en) queue_shaper_rate[index] = data[23:0];
          QueueShaperBurst: if (shaper_en) queue_shaper_burst[index] = data[19:0];
          QueueMin: begin
            shadow.queue_min[index]  = data[14:0];
            shadow.queue_pool[index] = data[17:16];
          end
          default: ;
        endcase
      end else if (addr >= RegPortPrioBase && addr < RegPortPrioBase + 16'(NumPortPrios * 'h10)) begin
        index = (addr - RegPortPrioBase) / 'h10;
        case (addr[3:0])
          PpHeadroom: shadow.pp_headroom[index] = data[14:0];
          PpThresh: begin
            xoff_thresh[index] = data[14:0];
            xon_thresh[index]  = data[30:16];
          end
          default: ;
        endcase
      end
    endfunction

    // expected value of a configuration register, 0 when the model does not predict it
    function bit predict_read(bit [15:0] addr, output bit [31:0] value);
      int index;
      value = '0;
      if (addr >= RegCopyBase && addr < RegCopyBase + 16'(NumRu * 'h20))
        return predict_copy_read(addr, value);
      if (addr >= RegPreemptBase && addr < RegPreemptBase + 16'(NumPorts * 'h20)) begin
        index = (addr - RegPreemptBase) / 'h20;
        if (addr[4:0] != PreemptCfg) return 1'b0;
        value = preempt_en ? {23'd0, preempt_active[index], preempt_mask[index]} : 32'd0;
        return 1'b1;
      end
      if (addr == RegId) value = 32'h4C55_4254;
      else if (addr == RegVersion) value = 32'h0001_0001;
      else if (addr == RegBuild) value = {27'd0, gate_en, preempt_en, hist_en, shaper_en, mcast_en};
      else if (addr == RegIrqEnable) value = {24'd0, irq_enable};
      else if (addr == RegFlowEthertype) value = {16'd0, flow_ethertype};
      else if (addr == RegLosslessClasses) value = {24'd0, lossless_classes};
      else if (addr == RegHistBinWidth) value = hist_en ? {16'd0, hist_bin_width} : 32'd0;
      else if (addr == RegStageKey) value = stage_key;
      else if (addr == RegStageDest) value = stage_dest;
      else if (addr == RegPortEnable) value = {22'd0, shadow.port_enable};
      else if (addr >= RegQueueEnable0 && addr < RegQueueEnable0 + 12) begin
        index = (addr - RegQueueEnable0) / 4;
        for (int b = 0; b < 32; b++) begin
          if (index * 32 + b < NumQueues) value[b] = shadow.queue_enable[index*32+b];
        end
      end else if (addr >= RegPoolSize && addr < RegPoolSize + 16) begin
        value = shadow.pool_size[(addr-RegPoolSize)/4];
      end else if (addr == RegHeadroomRegion) value = shadow.headroom_region;
      else if (addr >= RegResv && addr < RegResv + 64) begin
        index = (addr - RegResv) / 4;
        value = {14'd0, 2'(shadow.resv_pool[index]), 1'b0, 15'(shadow.resv[index])};
      end else if (addr >= RegMcGroup && addr < RegMcGroup + 256) begin
        value = {24'd0, shadow.mc_group[(addr-RegMcGroup)/4]};
      end else if (addr >= RegPortBase && addr < RegPortBase + 16'(NumPorts * 'h40)) begin
        index = (addr - RegPortBase) / 'h40;
        case (addr[5:0])
          PortCfg:
          value = {
            8'd0,
            8'(wire_overhead[index]),
            5'd0,
            3'(default_prio[index]),
            2'd0,
            6'(flow_offset[index])
          };
          PortShaperRate: value = shaper_en ? port_shaper_rate[index] : 0;
          PortShaperBurst: value = shaper_en ? port_shaper_burst[index] : 0;
          default: return 1'b0;
        endcase
      end else if (addr >= RegQueueBase && addr < RegQueueBase + 16'(NumQueues * 'h40)) begin
        index = (addr - RegQueueBase) / 'h40;
        case (addr[5:0])
          QueueCfg: value = {24'd0, 4'(alpha[index]), 3'd0, strict[index]};
          QueueQuantum: value = quantum[index];
          QueueShaperRate: value = shaper_en ? queue_shaper_rate[index] : 0;
          QueueShaperBurst: value = shaper_en ? queue_shaper_burst[index] : 0;
          QueueMin:
          value = {14'd0, 2'(shadow.queue_pool[index]), 1'b0, 15'(shadow.queue_min[index])};
          default: return 1'b0;
        endcase
      end else if (addr >= RegPortPrioBase && addr < RegPortPrioBase + 16'(NumPortPrios * 'h10)) begin
        index = (addr - RegPortPrioBase) / 'h10;
        case (addr[3:0])
          PpHeadroom: value = shadow.pp_headroom[index];
          PpThresh: value = {1'b0, 15'(xon_thresh[index]), 1'b0, 15'(xoff_thresh[index])};
          default: return 1'b0;
        endcase
      end else return 1'b0;
      return 1'b1;
    endfunction

    // staging
    function int stage(int command);
      int port;
      int key;
      lub_bank target;
      entry_t entry;
      int log_key;
      bit in_log;
      if (command == 3) begin
        if (commit_pending) return STAGE_BUSY;
        bank[(epoch+1)&1] = bank[epoch&1].copy();
        log_keys.delete();
        return STAGE_OK;
      end
      if (command != 1 && command != 2) return STAGE_ARG;
      if (commit_pending) return STAGE_BUSY;
      port = stage_key[19:16];
      entry.kind = kind_e'(stage_dest[1:0]);
      entry.dest = stage_dest[14:8];
      entry.cls = stage_dest[18:16];
      entry.group = stage_dest[23:20];
      if (port > 9) return STAGE_ARG;
      if (command == 2 && stage_key[15:3] != 0) return STAGE_ARG;
      if (stage_dest[1:0] == 2'd3) return STAGE_ARG;
      if (entry.kind == KIND_UNICAST && entry.dest >= NumQueues) return STAGE_ARG;
      if (entry.kind == KIND_MULTICAST && entry.dest >= NumMcGroups) return STAGE_ARG;
      target = shadow_bank();
      key = stage_key[19:0];
      log_key = (command == 2) ? (32'h100000 | key) : key;
      in_log = 1'b0;
      foreach (log_keys[i]) if (log_keys[i] == log_key) in_log = 1'b1;
      if (command == 1) begin
        if (stage_dest[31]) begin
          if (!target.flows.exists(key)) return STAGE_ABSENT;
          if (!in_log && log_keys.size() >= LogDepth) return STAGE_LOG_FULL;
          if (target.in_cam[key]) target.cam_used--;
          else target.bucket_used[bucket_of(key)]--;
          target.flows.delete(key);
          target.in_cam.delete(key);
        end else begin
          if (!target.flows.exists(key)) begin
            if (target.bucket_used[bucket_of(key)] >= Ways && target.cam_used >= CamDepth) begin
              return STAGE_FULL;
            end
            if (!in_log && log_keys.size() >= LogDepth) return STAGE_LOG_FULL;
            if (target.bucket_used[bucket_of(key)] < Ways) begin
              target.bucket_used[bucket_of(key)]++;
              target.in_cam[key] = 1'b0;
            end else begin
              target.cam_used++;
              target.in_cam[key] = 1'b1;
            end
          end else if (!in_log && log_keys.size() >= LogDepth) return STAGE_LOG_FULL;
          target.flows[key] = entry;
        end
      end else begin
        if (!in_log && log_keys.size() >= LogDepth) return STAGE_LOG_FULL;
        target.pcp[port][stage_key[2:0]] = entry;
      end
      if (!in_log) log_keys.push_back(log_key);
      return STAGE_OK;
    endfunction

    // queues of a destination: the queue, or the queue of the class on each member port of the
    // group, enabled or not, or on every RU port
    function void entry_queues(entry_t entry, lub_staged staged, int port, ref int queues[$],
                               input bit every_ru = 1'b0);
      bit [7:0] members;
      if (entry.kind == KIND_UNICAST) begin
        if (entry.dest < NumQueues && (is_ru(port) == (entry.dest >= 64)))
          queues.push_back(entry.dest);
      end else if (entry.kind == KIND_MULTICAST && mcast_en && !is_ru(port)) begin
        members = every_ru ? 8'hFF : staged.mc_group[entry.dest];
        for (int p = 0; p < NumRu; p++) if (members[p]) queues.push_back(p * NumPrios + entry.cls);
      end
    endfunction

    // old queues of a logged key in one bank; a flow without an entry falls back to the PCP table,
    // where a multicast entry counts on every RU port
    function void key_queues(lub_bank source, lub_staged staged, int log_key, ref int queues[$]);
      int port;
      int key;
      port = log_key[19:16];
      key  = log_key[19:0];
      queues.delete();
      if (log_key[20]) entry_queues(source.pcp[port][key[2:0]], staged, port, queues);
      else if (source.flows.exists(key)) entry_queues(source.flows[key], staged, port, queues);
      else begin
        for (int c = 0; c < NumPrios; c++) begin
          int reached[$];
          entry_queues(source.pcp[port][c], staged, port, reached, 1'b1);
          foreach (reached[i]) if (!(reached[i] inside {queues})) queues.push_back(reached[i]);
        end
      end
    endfunction

    function bit reaches(entry_t entry);
      return entry.kind == KIND_UNICAST || (entry.kind == KIND_MULTICAST && mcast_en);
    endfunction

    // a queue, or a group with its class
    function bit same_destination(entry_t entry, entry_t other);
      return entry.kind == other.kind && entry.dest == other.dest &&
          (entry.kind != KIND_MULTICAST || entry.cls == other.cls);
    endfunction

    // the one destination of a logged PCP key, or of a logged flow key with an entry, in a bank
    function bit key_destination(lub_bank source, int log_key, output entry_t dest);
      int port;
      int key;
      port = log_key[19:16];
      key  = log_key[19:0];
      dest = log_key[20] ? source.pcp[port][key[2:0]] : source.flows[key];
      return reaches(dest);
    endfunction

    // a remap hold: one new destination, a queue or a group, and an old queue not among its
    // queues
    function bit makes_hold(int old_queues[$], int new_queues[$]);
      if (new_queues.size() == 0) return 1'b0;
      foreach (old_queues[i]) if (!(old_queues[i] inside {new_queues})) return 1'b1;
      return 1'b0;
    endfunction

    // a logged flow key without an entry in the new bank, also one staged and removed again
    // before the commit
    function bit is_removal(int log_key, lub_bank new_bank);
      return !log_key[20] && !new_bank.flows.exists(log_key[19:0]);
    endfunction

    // holds that a logged key gives at a commit, without epoch and fences; a removal gives one
    // for each distinct destination of the port's staged PCP entries, with the PCPs that name it
    function void key_holds(int log_key, lub_bank old_bank, lub_staged old_regs, lub_bank new_bank,
                            lub_staged new_regs, ref lub_model_hold found[$]);
      int port;
      int old_queues[$];
      entry_t dest;
      entry_t dests[$];
      bit [7:0] sets[$];
      port = log_key[19:16];
      key_queues(old_bank, old_regs, log_key, old_queues);
      if (is_removal(log_key, new_bank)) begin
        for (int c = 0; c < NumPrios; c++) begin
          bit known;
          if (!reaches(new_bank.pcp[port][c])) continue;
          known = 1'b0;
          foreach (dests[d]) begin
            if (same_destination(dests[d], new_bank.pcp[port][c])) begin
              sets[d][c] = 1'b1;
              known = 1'b1;
            end
          end
          if (!known) begin
            dests.push_back(new_bank.pcp[port][c]);
            sets.push_back(8'(1 << c));
          end
        end
      end else if (key_destination(new_bank, log_key, dest)) begin
        dests.push_back(dest);
        sets.push_back(8'hFF);
      end
      foreach (dests[d]) begin
        lub_model_hold hold;
        hold = new();
        hold.log_key = log_key;
        hold.pcps = sets[d];
        hold.old_queues = old_queues;
        entry_queues(dests[d], new_regs, port, hold.new_queues);
        if (makes_hold(hold.old_queues, hold.new_queues)) found.push_back(hold);
      end
    endfunction

    // checks of a commit request, in the order of the error table
    function int check_commit(bit [9:0] mask, output int over, output int over_index);
      int used[NumPools];
      int headroom;
      int total;
      int holds_up;
      int holds_down;
      lub_bank old_bank;
      lub_bank new_bank;
      over = 0;
      over_index = 0;
      if (commit_pending) return COMMIT_BUSY;
      foreach (log_keys[i]) begin
        if (!mask[log_keys[i][19:16]]) return COMMIT_UNNAMED_PORT;
      end
      foreach (used[k]) used[k] = 0;
      foreach (shadow.queue_min[q]) used[shadow.queue_pool[q]] += shadow.queue_min[q];
      foreach (shadow.resv[g]) used[shadow.resv_pool[g]] += shadow.resv[g];
      for (int k = 0; k < NumPools; k++) begin
        if (used[k] > shadow.pool_size[k]) begin
          over = 1;
          over_index = k;
          return COMMIT_OVERCOMMIT;
        end
      end
      headroom = 0;
      foreach (shadow.pp_headroom[i]) headroom += shadow.pp_headroom[i];
      if (headroom > shadow.headroom_region) begin
        over = 2;
        return COMMIT_OVERCOMMIT;
      end
      total = shadow.headroom_region;
      foreach (shadow.pool_size[k]) total += shadow.pool_size[k];
      if (total > NumCells) begin
        over = 3;
        return COMMIT_OVERCOMMIT;
      end
      old_bank   = bank[epoch&1];
      new_bank   = bank[(epoch+1)&1];
      holds_up   = 0;
      holds_down = 0;
      foreach (log_keys[i]) begin
        lub_model_hold found[$];
        key_holds(log_keys[i], old_bank, regs[epoch&1], new_bank, shadow, found);
        if (is_ru(log_keys[i][19:16])) holds_up += found.size();
        else holds_down += found.size();
      end
      if (holds_up > MaxHolds || holds_down > MaxHolds) return COMMIT_REMAP_FULL;
      return COMMIT_OK;
    endfunction

    // holds the staged entries would take in a direction
    function int holds_needed(bit up);
      int needed;
      needed = 0;
      foreach (log_keys[i]) begin
        lub_model_hold found[$];
        if (is_ru(log_keys[i][19:16]) != up) continue;
        key_holds(log_keys[i], bank[epoch&1], regs[epoch&1], bank[(epoch+1)&1], shadow, found);
        needed += found.size();
      end
      return needed;
    endfunction

    // logged keys whose queue changed, with the epochs and PCP sets of their holds, and the cycle
    // by which the holds of each epoch were seen to end
    int remap_epochs[int][$];
    bit [7:0] remap_pcps[int][$];
    longint hold_end[int][int];

    // the last commit that disabled a port or queue, and the queues disabled by then
    int disable_epoch = -1;
    bit queue_disabled[NumQueues];

    function void commit_accept(longint cycle = 0);
      bit disabling;
      make_holds(cycle);
      disabling = (regs[epoch&1].port_enable & ~shadow.port_enable) != 0;
      foreach (queue_disabled[q]) begin
        queue_disabled[q] = !shadow.queue_enable[q] || !shadow.port_enable[q/NumPrios];
        if (regs[epoch&1].queue_enable[q] && !shadow.queue_enable[q]) disabling = 1'b1;
      end
      epoch = (epoch + 1) & 16'hFFFF;
      if (disabling) disable_epoch = epoch;
      regs[epoch&1] = shadow.copy();
      carve_commit(regs[epoch&1]);
      commit_pending = 1'b1;
    endfunction

    function void commit_complete();
      if (!commit_pending) return;
      bank[(epoch+1)&1] = bank[epoch&1].copy();
      regs[(epoch+1)&1] = regs[epoch&1].copy();
      log_keys.delete();
      commit_pending = 1'b0;
    endfunction

    function int log_size();
      return log_keys.size();
    endfunction

    // remap holds

    // a hold ends some time after the last frame its fences count has started; the
    // specification bounds neither that delay nor the time from a frame's start to its first
    // beat out, so both are taken wide
    localparam longint HoldEndLag = 1024;
    localparam longint StartLag = 2048;

    lub_model_hold holds[$];
    bit live[int];
    longint queue_last_left[NumQueues];
    lub_hold_judgement judgements[$];
    int hold_uncertain;
    int hold_stood;

    function void reset_holds();
      holds.delete();
      live.delete();
      judgements.delete();
      released_frames.delete();
      released_outcomes.delete();
      released_cycles.delete();
      released_charges.delete();
      foreach (queue_last_left[q]) queue_last_left[q] = 0;
    endfunction

    function void make_holds(longint cycle);
      foreach (log_keys[i]) begin
        lub_model_hold found[$];
        key_holds(log_keys[i], bank[epoch&1], regs[epoch&1], bank[(epoch+1)&1], shadow, found);
        foreach (found[h]) begin
          found[h].epoch = (epoch + 1) & 16'hFFFF;
          found[h].accept_cycle = cycle;
          found[h].fence_cycle = -1;
          holds.push_back(found[h]);
          remap_epochs[found[h].log_key].push_back(found[h].epoch);
          remap_pcps[found[h].log_key].push_back(found[h].pcps);
        end
      end
    endfunction

    // the commit has completed: every frame that ended by now and may sit in an old queue may
    // be counted by the fence, and those enqueued before the acceptance surely are
    function void fence_holds(longint cycle);
      foreach (holds[h]) begin
        lub_model_hold hold;
        hold = holds[h];
        if (hold.fence_cycle >= 0) continue;
        hold.fence_cycle = cycle;
        hold.last_left = 0;
        foreach (hold.old_queues[q]) begin
          if (queue_last_left[hold.old_queues[q]] > hold.last_left)
            hold.last_left = queue_last_left[hold.old_queues[q]];
        end
        foreach (live[id]) begin
          lub_model_frame frame;
          frame = frames[id];
          if (frame.reset_era != reset_era || frame.last_cycle > cycle) continue;
          foreach (frame.outcomes[i]) begin
            if (frame.outcomes[i].drop != DROP_NONE) continue;
            foreach (frame.outcomes[i].queues[j]) begin
              int queue;
              queue = frame.outcomes[i].queues[j];
              if (!(queue inside {hold.old_queues}) || frame.sent_queues.exists(queue) ||
                  frame.flushed.exists(queue)) begin
                continue;
              end
              hold.fenced[id] = 1'b1;
              if (frame.outcomes.size() == 1 && frame.verdict == VERDICT_ADMIT &&
                  frame.last_cycle + 64 <= hold.accept_cycle &&
                  !held(frame.outcomes[i], frame.first_cycle)) begin
                hold.certain[id] = 1'b1;
              end
            end
          end
        end
      end
    endfunction

    // a frame has left a queue for good; returns a message when a commit was accepted over a
    // hold that this frame, not yet started at the checks, kept standing
    function string frame_left(lub_model_frame frame, int queue, longint cycle);
      if (cycle > queue_last_left[queue]) queue_last_left[queue] = cycle;
      foreach (holds[h]) begin
        if (!holds[h].fenced.exists(frame.id) || !(queue inside {holds[h].old_queues})) continue;
        holds[h].fenced.delete(frame.id);
        holds[h].certain.delete(frame.id);
        if (cycle > holds[h].last_left) holds[h].last_left = cycle;
      end
      return judge(frame.id, cycle);
    endfunction

    // a frame dropped, flushed or seen not to be in a queue is no longer waited for there
    function void frame_gone(lub_model_frame frame, longint cycle, int queue = -1);
      foreach (holds[h]) begin
        if (!holds[h].fenced.exists(frame.id)) continue;
        if (queue >= 0 && still_awaited(frame, queue, holds[h])) continue;
        holds[h].fenced.delete(frame.id);
        holds[h].certain.delete(frame.id);
        if (cycle > holds[h].last_left) holds[h].last_left = cycle;
      end
      void'(judge(frame.id, cycle));
    endfunction

    // a frame may still sit in another old queue of the hold than the one it was not seen in
    function bit still_awaited(lub_model_frame frame, int queue, lub_model_hold hold);
      foreach (frame.outcomes[i]) begin
        if (frame.outcomes[i].drop != DROP_NONE) continue;
        foreach (frame.outcomes[i].queues[j]) begin
          int other;
          other = frame.outcomes[i].queues[j];
          if (other != queue && other inside {hold.old_queues} && !frame.sent_queues.exists(other) &&
              !frame.flushed.exists(other)) begin
            return 1'b1;
          end
        end
      end
      return 1'b0;
    endfunction

    // a commit met a hold that may have stood; error is what the design returned
    function void await_judgement(int error, int waiting[$], longint cycle);
      lub_hold_judgement judgement;
      judgement = new();
      judgement.error = error;
      judgement.deadline = cycle + StartLag;
      foreach (waiting[i]) judgement.waiting[waiting[i]] = 1'b1;
      judgements.push_back(judgement);
      void'(judge(-1, cycle));
    endfunction

    // settles the judgements that a frame leaving at a cycle decides; the frame -1 only lets
    // time pass
    function string judge(int id, longint cycle);
      string message;
      message = "";
      for (int j = judgements.size() - 1; j >= 0; j--) begin
        lub_hold_judgement judgement;
        judgement = judgements[j];
        if (judgement.waiting.exists(id)) begin
          judgement.waiting.delete(id);
          if (cycle > judgement.deadline) judgement.stood = 1'b1;
        end
        if (cycle > judgement.deadline && judgement.waiting.num() > 0) judgement.stood = 1'b1;
        if (!judgement.stood && judgement.waiting.num() > 0) continue;
        if (judgement.stood) begin
          hold_stood++;
          if (judgement.error == COMMIT_OK) begin
            message = $sformatf(
                "a commit was accepted over a standing hold: a frame it fenced had not started by %0d",
                judgement.deadline);
          end
        end else hold_uncertain++;
        judgements.delete(j);
      end
      return message;
    endfunction

    function bit hold_ended(lub_model_hold hold, longint cycle);
      return hold.fence_cycle >= 0 && hold.fenced.num() == 0 &&
          hold.last_left + HoldEndLag < cycle;
    endfunction

    // every hold of a key has surely ended by a cycle; those are dropped, and later frames of
    // the key are checked in full
    function bit key_released(int log_key, longint cycle);
      bit released;
      int standing[$];
      released = 1'b1;
      for (int h = holds.size() - 1; h >= 0; h--) begin
        if (holds[h].log_key != log_key || hold_ended(holds[h], cycle)) continue;
        released = 1'b0;
        standing.push_back(holds[h].epoch);
      end

      // the holds of one removal share an epoch, which is over once all of them are
      for (int h = holds.size() - 1; h >= 0; h--) begin
        if (holds[h].log_key != log_key || !hold_ended(holds[h], cycle)) continue;
        if (!(holds[h].epoch inside {standing})) hold_end[log_key][holds[h].epoch] = cycle;
        holds.delete(h);
      end
      return released;
    endfunction

    function void sweep_holds(longint cycle);
      int keys[$];
      foreach (holds[h]) if (!(holds[h].log_key inside {keys})) keys.push_back(holds[h].log_key);
      foreach (keys[i]) void'(key_released(keys[i], cycle));
    endfunction

    // holds that refuse a logged key: its own, for a flow entry those of the PCP entries of its
    // port, and for a PCP entry those of the flow entries of its port
    function bit blocks(int log_key, lub_model_hold hold);
      if (hold.log_key == log_key) return 1'b1;
      return hold.log_key[19:16] == log_key[19:16] && hold.log_key[20] != log_key[20];
    endfunction

    // HOLD_PENDING for the staged entries at a commit written at a cycle: 0 when every hold that
    // refuses them has ended, 1 when one may stand; waiting gets the frames surely fenced by a
    // hold that may stand and not yet seen to leave
    function int holds_pending(longint cycle, ref int waiting[$]);
      int pending;
      pending = 0;
      waiting.delete();
      foreach (log_keys[i]) begin
        foreach (holds[h]) begin
          if (!blocks(log_keys[i], holds[h]) || hold_ended(holds[h], cycle)) continue;
          pending = 1;
          foreach (holds[h].certain[id]) if (!(id inside {waiting})) waiting.push_back(id);
        end
      end
      return pending;
    endfunction

    // holds that may stand in a direction
    function void standing_holds(bit up, longint cycle, ref lub_model_hold found[$]);
      found.delete();
      foreach (holds[h]) begin
        if (is_ru(holds[h].log_key[19:16]) == up && !hold_ended(holds[h], cycle))
          found.push_back(holds[h]);
      end
    endfunction

    // holds that may stand with a disabled queue among their new queues, which the application of
    // a disabling commit waits for
    function void bound_holds(longint cycle, ref lub_model_hold found[$]);
      found.delete();
      foreach (holds[h]) begin
        if (hold_ended(holds[h], cycle)) continue;
        foreach (holds[h].new_queues[q]) begin
          if (queue_disabled[holds[h].new_queues[q]]) begin
            found.push_back(holds[h]);
            break;
          end
        end
      end
    endfunction

    function bit flow_hold_stands(int port, longint cycle);
      foreach (holds[h]) begin
        if (!holds[h].log_key[20] && holds[h].log_key[19:16] == port &&
            !hold_ended(holds[h], cycle)) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // a standing hold 32,768 or more epochs old: 0 none, 1 one that may stand
    function int aged_holds(longint cycle, ref int waiting[$]);
      int aged;
      aged = 0;
      waiting.delete();
      foreach (holds[h]) begin
        if (((epoch - holds[h].epoch) & 32'hFFFF) < 32'h8000 || hold_ended(holds[h], cycle))
          continue;
        aged = 1;
        foreach (holds[h].certain[id]) if (!(id inside {waiting})) waiting.push_back(id);
      end
      return aged;
    endfunction


    // frame checks
    function frame_status_e check_frame(int bytes_per_beat, bit [63:0] keeps[$], bit tuser,
                                        output int length);
      frame_status_e status;
      bit contiguous;
      bit seen_zero;
      status = FRAME_OK;
      length = 0;
      foreach (keeps[i]) begin
        contiguous = keeps[i][0];
        seen_zero  = 1'b0;
        for (int b = 0; b < bytes_per_beat; b++) begin
          if (keeps[i][b]) begin
            if (seen_zero) contiguous = 1'b0;
            length++;
          end else seen_zero = 1'b1;
        end
        if (!contiguous) status = FRAME_TKEEP;
        if (i != keeps.size() - 1 && seen_zero) status = FRAME_TKEEP;
      end
      if (status == FRAME_OK && tuser) status = FRAME_TUSER;
      if (status == FRAME_OK && length > MaxFrame) status = FRAME_OVERSIZE;
      if (status == FRAME_OK && length < MinFrame) status = FRAME_RUNT;
      return status;
    endfunction

    // header fields
    function void parse(lub_model_frame frame, byte unsigned data[$]);
      int ethertype;
      int header_end;
      int position;
      frame.has_vlan = 1'b0;
      frame.pcp = default_prio[frame.port];
      frame.flow_valid = 1'b0;
      frame.flow_id = 0;
      if (data.size() < 14) return;
      ethertype  = {data[12], data[13]};
      header_end = 14;
      if (ethertype == 16'h8100) begin
        if (data.size() < 18) return;
        frame.has_vlan = 1'b1;
        frame.pcp = data[14][7:5];
        ethertype = {data[16], data[17]};
        header_end = 18;
      end
      position = header_end + flow_offset[frame.port];
      if (ethertype == flow_ethertype && data.size() >= position + 2 && position + 2 <= CellBytes) begin
        frame.flow_valid = 1'b1;
        frame.flow_id = {data[position], data[position+1]};
      end
    endfunction

    function lub_outcome classify(lub_model_frame frame, int frame_epoch);
      lub_outcome result;
      lub_bank source;
      lub_staged staged;
      bit [7:0] members;
      result = new();
      result.epoch = frame_epoch;
      result.drop = DROP_NONE;
      source = bank[frame_epoch&1];
      staged = regs[frame_epoch&1];
      result.key = {4'(frame.port), 16'(frame.flow_id)};
      result.flow_valid = frame.flow_valid;
      result.flow_key = result.key;
      if (frame.flow_valid && source.flows.exists(result.key)) begin
        result.flow_hit = 1'b1;
        result.entry = source.flows[result.key];
      end else begin
        result.flow_hit = 1'b0;
        result.entry = source.pcp[frame.port][frame.pcp];
        result.key = {4'(frame.port), 13'd0, 3'(frame.pcp)};
      end
      result.lossless = lossless_classes[result.entry.cls];
      if (!staged.port_enable[frame.port]) result.drop = DROP_PORT_DISABLED;
      else if (result.entry.kind == KIND_DROP) result.drop = DROP_ENTRY;
      else if (result.entry.kind == KIND_UNICAST) begin
        if (is_ru(frame.port) ? (result.entry.dest < 64) : (result.entry.dest >= 64)) begin
          result.drop = DROP_DIRECTION;
        end else if (!staged.queue_enable[result.entry.dest]) result.drop = DROP_QUEUE_DISABLED;
        else begin
          result.queues.push_back(result.entry.dest);
          result.charge_queue = result.entry.dest;
        end
      end else begin
        members = mcast_en ? staged.mc_group[result.entry.dest] : 8'h00;
        members &= staged.port_enable[7:0];
        if (is_ru(frame.port)) members = '0;
        for (int p = NumRu - 1; p >= 0; p--) begin
          if (members[p]) begin
            result.queues.push_front(p * NumPrios + result.entry.cls);
          end
        end
        if (result.queues.size() == 0) result.drop = DROP_NO_MEMBER;
        else result.charge_queue = result.queues[0];
      end
      return result;
    endfunction

    // free shared cells of a pool: its size less the carved minimums and reservations and the
    // shared cells charged, at the low or the high end of the carves
    function int free_shared(int pool, bit optimistic);
      int space;
      space = carved_pool_size(pool, optimistic) - carved_in_pool(pool, optimistic);
      space -= pool_shared_used[pool];
      return space < 0 ? 0 : space;
    endfunction

    function int shared_limit(int queue, int free);
      if (alpha[queue] >= 6) return free << (alpha[queue] - 6);
      return free >> (6 - alpha[queue]);
    endfunction

    // partition carves

    // each item's carved amount lies between lo and hi until the design shows it settled; a
    // minimum or reservation moved to another pool keeps up to old_hi carved in its old pool
    int pool_lo[NumPools];
    int pool_hi[NumPools];
    int qmin_lo[NumQueues];
    int qmin_hi[NumQueues];
    int qmin_pool[NumQueues];
    int qmin_old_pool[NumQueues];
    int qmin_old_hi[NumQueues];
    int resv_lo[NumGroups];
    int resv_hi[NumGroups];
    int resv_pool[NumGroups];
    int resv_old_pool[NumGroups];
    int resv_old_hi[NumGroups];
    int headroom_lo[NumPortPrios];
    int headroom_hi[NumPortPrios];
    int uncertain_frames;

    function void reset_carve();
      settle_carve(active_regs());
    endfunction

    function void settle_carve(lub_staged target);
      foreach (pool_lo[k]) begin
        pool_lo[k] = target.pool_size[k];
        pool_hi[k] = target.pool_size[k];
      end
      foreach (qmin_lo[q]) settle_queue_min(q);
      foreach (resv_lo[g]) settle_resv(g);
      foreach (headroom_lo[i]) begin
        headroom_lo[i] = target.pp_headroom[i];
        headroom_hi[i] = target.pp_headroom[i];
      end
    endfunction

    function void settle_queue_min(int queue);
      qmin_lo[queue] = active_regs().queue_min[queue];
      qmin_hi[queue] = qmin_lo[queue];
      qmin_pool[queue] = active_regs().queue_pool[queue];
      qmin_old_hi[queue] = 0;
    endfunction

    function void settle_resv(int group);
      resv_lo[group] = active_regs().resv[group];
      resv_hi[group] = resv_lo[group];
      resv_pool[group] = active_regs().resv_pool[group];
      resv_old_hi[group] = 0;
    endfunction

    // a shrink is used at once and its carve may stay until the charges fall; a growth is
    // carved as the pool has room; an item moved to another pool starts from zero there
    function void carve_commit(lub_staged target);
      foreach (pool_lo[k]) widen(pool_lo[k], pool_hi[k], target.pool_size[k]);
      foreach (headroom_lo[i]) widen(headroom_lo[i], headroom_hi[i], target.pp_headroom[i]);
      foreach (qmin_lo[q]) begin
        if (target.queue_pool[q] != qmin_pool[q]) begin
          qmin_old_pool[q] = qmin_pool[q];
          if (qmin_hi[q] > qmin_old_hi[q]) qmin_old_hi[q] = qmin_hi[q];
          qmin_pool[q] = target.queue_pool[q];
          qmin_lo[q] = 0;
          qmin_hi[q] = target.queue_min[q];
        end else widen(qmin_lo[q], qmin_hi[q], target.queue_min[q]);
      end
      foreach (resv_lo[g]) begin
        if (target.resv_pool[g] != resv_pool[g]) begin
          resv_old_pool[g] = resv_pool[g];
          if (resv_hi[g] > resv_old_hi[g]) resv_old_hi[g] = resv_hi[g];
          resv_pool[g] = target.resv_pool[g];
          resv_lo[g] = 0;
          resv_hi[g] = target.resv[g];
        end else widen(resv_lo[g], resv_hi[g], target.resv[g]);
      end
    endfunction

    function void widen(ref int lo, ref int hi, input int target);
      if (target < lo) lo = target;
      if (target > hi) hi = target;
    endfunction

    // pending registers read as clear: those carves are at their targets
    function void carve_read(bit [15:0] addr, bit [31:0] value);
      if (addr == RegPartPending && !value[0]) settle_carve(active_regs());
      else if (addr == RegStatus && value[0] && !value[3]) settle_carve(active_regs());
      else if (addr == RegResvPending) begin
        foreach (resv_lo[g]) if (!value[g]) settle_resv(g);
      end else if (addr >= RegQminPending && addr < RegQminPending + 12) begin
        for (int b = 0; b < 32; b++) begin
          int queue;
          queue = (addr - RegQminPending) / 4 * 32 + b;
          if (queue < NumQueues && !value[b]) settle_queue_min(queue);
        end
      end
    endfunction

    // admission limits: the smaller of target and carve
    function int min_limit(int queue, bit optimistic);
      int carved;
      carved = optimistic ? qmin_hi[queue] : qmin_lo[queue];
      return carved < active_regs().queue_min[queue] ? carved : active_regs().queue_min[queue];
    endfunction

    function int resv_limit(int group, bit optimistic);
      int carved;
      carved = optimistic ? resv_hi[group] : resv_lo[group];
      return carved < active_regs().resv[group] ? carved : active_regs().resv[group];
    endfunction

    function int headroom_limit(int index, bit optimistic);
      int carved;
      carved = optimistic ? headroom_hi[index] : headroom_lo[index];
      return carved < active_regs().pp_headroom[index] ? carved : active_regs().pp_headroom[index];
    endfunction

    function int carved_pool_size(int pool, bit optimistic);
      int carved;
      carved = optimistic ? pool_hi[pool] : pool_lo[pool];
      return carved < active_regs().pool_size[pool] ? carved : active_regs().pool_size[pool];
    endfunction

    // minimums and reservations carved in a pool: the fewest when optimistic
    function int carved_in_pool(int pool, bit optimistic);
      int carved;
      carved = 0;
      foreach (qmin_lo[q]) begin
        if (qmin_pool[q] == pool) carved += optimistic ? qmin_lo[q] : qmin_hi[q];
        if (qmin_old_pool[q] == pool && !optimistic) carved += qmin_old_hi[q];
      end
      foreach (resv_lo[g]) begin
        if (resv_pool[g] == pool) carved += optimistic ? resv_lo[g] : resv_hi[g];
        if (resv_old_pool[g] == pool && !optimistic) carved += resv_old_hi[g];
      end
      return carved;
    endfunction

    // a frame that does not fit, with the frames that may have been dropped or already read
    // taken out and a credit of cells on every budget, at the high end of the carves, is surely
    // dropped
    function void sure_drop(lub_model_frame frame, int credit, int read_ids[$]);
      lub_outcome result;
      lub_model_frame out[$];
      bit fits;
      result = frame.outcomes[0];
      if (frame.charged || result.drop != DROP_NONE) return;
      foreach (live[id]) begin
        if (frames[id].charged && (id inside {read_ids} ||
            (frames[id].verdict == VERDICT_MAYBE && frames[id].delivered_copies == 0)))
          out.push_back(frames[id]);
      end
      foreach (out[i]) set_aside(out[i], 1'b1);
      fits = charge(frame, result, -credit, 1'b1);
      if (fits) uncharge(frame, result);
      foreach (out[i]) set_aside(out[i], 1'b0);
      if (fits) return;
      frame.verdict = VERDICT_DROP;
      live.delete(frame.id);
      uncertain_frames--;
    endfunction

    // takes a frame's charges out for a moment and puts them back
    budget_e aside[int][$];

    function void set_aside(lub_model_frame frame, bit take);
      lub_outcome result;
      result = charged_outcome(frame);
      if (take) begin
        aside[frame.id] = frame.charges;
        uncharge(frame, result);
      end else begin
        foreach (aside[frame.id][i]) apply(frame, result, aside[frame.id][i], 1);
        frame.charges = aside[frame.id];
        frame.charged = 1'b1;
        aside.delete(frame.id);
      end
    endfunction

    // releases: a frame's charges as they were returned, and the cycle its last copy was seen
    // to leave, which is after the design read its last cell
    localparam longint ReleaseLag = 16;
    localparam longint ReleaseKeep = 4096;

    lub_model_frame released_frames[$];
    lub_outcome released_outcomes[$];
    longint released_cycles[$];
    budget_e released_charges[$][$];

    function void log_release(lub_model_frame frame, lub_outcome result, longint cycle);
      released_frames.push_back(frame);
      released_outcomes.push_back(result);
      released_cycles.push_back(cycle);
      released_charges.push_back(frame.charges);
      while (released_cycles.size() > 0 && released_cycles[0] + ReleaseKeep < cycle) begin
        void'(released_frames.pop_front());
        void'(released_outcomes.pop_front());
        void'(released_cycles.pop_front());
        void'(released_charges.pop_front());
      end
    endfunction

    // charges of the frames released after a cycle, put back for a moment or taken out again
    function void recent_releases(bit add, longint since);
      for (int i = released_cycles.size() - 1; i >= 0 && released_cycles[i] > since; i--) begin
        for (int c = 0; c < released_charges[i].size(); c++) begin
          apply(released_frames[i], released_outcomes[i], released_charges[i][c], add ? 1 : -1);
        end
      end
    endfunction

    // frames that did not fit at the high end but that the design may still have kept, charged
    // for a moment past their limits
    function void undecided(bit add, ref lub_model_frame taken[$]);
      if (!add) begin
        foreach (taken[i]) uncharge(taken[i], charged_outcome(taken[i]));
        taken.delete();
        return;
      end
      foreach (live[id]) begin
        lub_model_frame other;
        other = frames[id];
        if (other.charged || other.released || other.verdict != VERDICT_MAYBE ||
            other.reset_era != reset_era || charged_outcome(other) == null)
          continue;
        learn_kept(other, charged_outcome(other));
        taken.push_back(other);
      end
    endfunction

    // learned outcomes

    // the design dropped a frame the model was unsure of: its charges return
    function void learn_dropped(lub_model_frame frame);
      lub_outcome result;
      if (!frame.charged || frame.released || frame.reset_era != reset_era) return;
      result = charged_outcome(frame);
      if (result != null) uncharge(frame, result);
    endfunction

    // the design kept a frame the model had not charged: it is charged until its last copy
    // leaves, to the budgets in order and past their limits where the model saw none
    function void learn_kept(lub_model_frame frame, lub_outcome result);
      budget_e budget;
      int index;
      if (frame.charged || frame.released || frame.reset_era != reset_era) return;
      index = frame.port * NumPrios + result.entry.cls;
      frame.charges.delete();
      for (int c = 0; c < frame.cells; c++) begin
        if (queue_min_used[result.charge_queue] < min_limit(result.charge_queue, 1'b1))
          budget = BUDGET_MIN;
        else if (result.lossless &&
                 group_used[result.entry.group] < resv_limit(result.entry.group, 1'b1))
          budget = BUDGET_RESV;
        else if (result.lossless) budget = BUDGET_HEADROOM;
        else budget = BUDGET_SHARED;
        apply(frame, result, budget, 1);
        frame.charges.push_back(budget);
      end
      frame.charged = 1'b1;
    endfunction

    // charges of a frame's cells; returns 0 when a cell found no budget
    function bit charge(lub_model_frame frame, lub_outcome result, int slack, bit optimistic);
      lub_staged staged;
      int queue;
      int group;
      int pool;
      int index;
      int free;
      budget_e budget;
      bit found;
      staged = active_regs();
      queue  = result.charge_queue;
      group  = result.entry.group;
      pool   = staged.queue_pool[queue];
      index  = frame.port * NumPrios + result.entry.cls;
      frame.charges.delete();
      for (int c = 0; c < frame.cells; c++) begin
        found = 1'b0;
        if (queue_min_used[queue] + slack < min_limit(queue, optimistic)) begin
          budget = BUDGET_MIN;
          found  = 1'b1;
        end else if (result.lossless &&
                     group_used[group] + slack < resv_limit(group, optimistic)) begin
          budget = BUDGET_RESV;
          found  = 1'b1;
        end else if (!result.lossless) begin
          free = free_shared(pool, optimistic) - slack;
          if (free > 0 && queue_shared_used[queue] + slack < shared_limit(queue, free)) begin
            budget = BUDGET_SHARED;
            found  = 1'b1;
          end
        end
        if (!found && result.lossless &&
            pp_headroom_used[index] + slack < headroom_limit(index, optimistic)) begin
          budget = BUDGET_HEADROOM;
          found  = 1'b1;
        end
        if (!found) begin
          uncharge(frame, result);
          return 1'b0;
        end
        apply(frame, result, budget, 1);
        frame.charges.push_back(budget);
      end
      frame.charged = 1'b1;
      return 1'b1;
    endfunction

    function void apply(lub_model_frame frame, lub_outcome result, budget_e budget, int sign);
      lub_staged staged;
      int queue;
      int index;
      staged = active_regs();
      queue  = result.charge_queue;
      index  = frame.port * NumPrios + result.entry.cls;
      case (budget)
        BUDGET_MIN: queue_min_used[queue] += sign;
        BUDGET_RESV: group_used[result.entry.group] += sign;
        BUDGET_SHARED: begin
          queue_shared_used[queue] += sign;
          pool_shared_used[staged.queue_pool[queue]] += sign;
        end
        BUDGET_HEADROOM: pp_headroom_used[index] += sign;
        default: ;
      endcase
      queue_cells[queue] += sign;
      if (result.lossless) begin
        pp_cells[index] += sign;
        if (pp_cells[index] >= xoff_thresh[index] || pp_headroom_used[index] > 0)
          pp_xoff[index] = 1'b1;
        else if (pp_cells[index] < xon_thresh[index] && pp_headroom_used[index] == 0) begin
          pp_xoff[index] = 1'b0;
        end
      end
    endfunction

    function void uncharge(lub_model_frame frame, lub_outcome result);
      while (frame.charges.size() > 0) apply(frame, result, frame.charges.pop_back(), -1);
      frame.charged = 1'b0;
    endfunction

    // a frame whose first beat is accepted now takes these epochs
    function void epochs_now(ref int candidates[$]);
      candidates.delete();
      candidates.push_back(epoch);
      if (commit_window) candidates.push_back((epoch + 1) & 16'hFFFF);
    endfunction

    // a frame has ended at ingress
    function lub_model_frame ingress(int id, int port, int bytes_per_beat, bit [63:0] keeps[$],
                                     byte unsigned data[$], bit tuser, int candidates[$],
                                     longint first_cycle, longint last_cycle, bit resync);
      lub_model_frame frame;
      lub_outcome result;
      int length;
      int drops;
      bit margin;
      lub_model_frame undecided_frames[$];
      frame = new();
      frame.id = id;
      frame.port = port;
      frame.arrival = next_arrival[port]++;
      frame.first_cycle = first_cycle;
      frame.last_cycle = last_cycle;
      frame.reset_era = reset_era;
      frame.status = check_frame(bytes_per_beat, keeps, tuser, length);
      frame.length = length;
      if (resync) frame.status = FRAME_RESYNC;
      frame.cells = cells_of(length > MaxFrame ? MaxFrame : length);
      frame.verdict = VERDICT_DROP;
      frame.drop = DROP_BAD;
      frames[id] = frame;
      if (frame.status == FRAME_RESYNC) return frame;
      parse(frame, data);

      // a bad frame is classified too, because its cells reach admission before its end is known
      if (frame.status != FRAME_OK) begin
        foreach (candidates[i]) frame.outcomes.push_back(classify(frame, candidates[i]));
        return frame;
      end
      drops = 0;
      foreach (candidates[i]) begin
        result = classify(frame, candidates[i]);
        frame.outcomes.push_back(result);
        if (result.drop != DROP_NONE) drops++;
      end
      if (drops == frame.outcomes.size()) begin
        frame.drop = frame.outcomes[0].drop;
        return frame;
      end
      frame.drop = DROP_NONE;
      result = frame.outcomes[0].drop == DROP_NONE ? frame.outcomes[0] : frame.outcomes[1];
      if (result.entry.kind == KIND_MULTICAST && !decide_copies(frame, result)) return frame;
      live[frame.id] = 1'b1;
      frame.copies_left = result.queues.size() - frame.copy_maybe.size();
      // the verdict counts again every frame released since a few cycles before this one began,
      // since a cell may be decided against the occupancy of any of the last few cycles and a
      // release reaches admission two cycles after its read, at the low end of every carve
      recent_releases(1'b1, first_cycle - ReleaseLag);
      undecided(1'b1, undecided_frames);
      margin = charge(frame, result, 0, 1'b0);
      if (margin) uncharge(frame, result);
      // a lossy frame must also leave room for the frames still arriving
      if (margin && drops == 0 && !result.lossless) begin
        frame.open_band = !fits_with_open(frame, result, 0);
        margin = !frame.open_band;
      end
      undecided(1'b0, undecided_frames);
      recent_releases(1'b0, first_cycle - ReleaseLag);
      if (!margin) uncertain_frames++;

      // a frame that may have been kept stays charged, at the high end of the carves, until the
      // design shows its outcome
      if (charge(frame, result, 0, 1'b1)) begin
        frame.verdict = (margin && drops == 0) ? VERDICT_ADMIT : VERDICT_MAYBE;
      end else begin
        frame.verdict = VERDICT_MAYBE;
        frame.drop = DROP_ADMISSION;
      end
      if (frame.copies_left == 0) frame.verdict = VERDICT_MAYBE;
      if (!frame.charged) release_copies(frame, 1'b1);
      return frame;
    endfunction

    function void clear_open();
      foreach (open_pool_cells[k]) open_pool_cells[k] = 0;
      foreach (open_queue_cells[q]) open_queue_cells[q] = 0;
    endfunction

    // a frame still arriving, charged under each epoch it may take
    function void add_open(int port, byte unsigned data[$], int length, int candidates[$]);
      lub_model_frame frame;
      lub_outcome result;
      int queues[$];
      int pools[$];
      int cells;
      int pool;
      lub_staged staged;
      staged = active_regs();
      frame = new();
      frame.port = port;
      parse(frame, data);
      cells = cells_of(length > MaxFrame ? MaxFrame : length);
      foreach (candidates[i]) begin
        result = classify(frame, candidates[i]);
        if (result.drop != DROP_NONE || result.charge_queue inside {queues}) continue;
        queues.push_back(result.charge_queue);
        open_queue_cells[result.charge_queue] += cells;
        pool = staged.queue_pool[result.charge_queue];
        if (result.lossless || pool inside {pools}) continue;
        pools.push_back(pool);
        open_pool_cells[pool] += cells;
      end
    endfunction

    // a lossy frame that fits only if the frames still arriving leave it room may be dropped
    function bit fits_with_open(lub_model_frame frame, lub_outcome result, int slack);
      lub_staged staged;
      int queue;
      int min_used;
      int shared_used;
      int pool;
      int pool_free;
      int free;
      staged = active_regs();
      queue = result.charge_queue;
      pool = staged.queue_pool[queue];
      min_used = queue_min_used[queue] + open_queue_cells[queue];
      shared_used = queue_shared_used[queue] + open_queue_cells[queue];
      pool_free = free_shared(pool, 1'b0) - open_pool_cells[pool];
      for (int c = 0; c < frame.cells; c++) begin
        if (min_used + slack < min_limit(queue, 1'b0)) begin
          min_used++;
          continue;
        end
        free = pool_free - slack;
        if (free <= 0 || shared_used + slack >= shared_limit(queue, free)) return 1'b0;
        shared_used++;
        pool_free--;
      end
      return 1'b1;
    endfunction

    // outcome under which a frame left on a queue
    function lub_outcome outcome_for(lub_model_frame frame, int queue);
      foreach (frame.outcomes[i]) begin
        if (frame.outcomes[i].drop == DROP_NONE) begin
          foreach (frame.outcomes[i].queues[j]) begin
            if (frame.outcomes[i].queues[j] == queue) return frame.outcomes[i];
          end
        end
      end
      return null;
    endfunction

    function lub_outcome charged_outcome(lub_model_frame frame);
      foreach (frame.outcomes[i]) if (frame.outcomes[i].drop == DROP_NONE) return frame.outcomes[i];
      return null;
    endfunction

    // the last copy has left or been flushed
    function void release_frame(lub_model_frame frame, longint cycle = -1);
      lub_outcome result;
      release_copies(frame, 1'b0);
      if (frame.released) return;
      frame.released = 1'b1;
      live.delete(frame.id);
      if (!frame.charged || frame.reset_era != reset_era) return;
      result = charged_outcome(frame);
      if (result == null) return;
      if (cycle >= 0) log_release(frame, result, cycle);
      uncharge(frame, result);
    endfunction

    // a frame that may have waited in a remap hold: each hold parks the frames of its key and
    // PCP set from its epoch on, until it is known to have ended; a PCP of -1 matches any set
    function bit held_on(int log_key, int pcp, int frame_epoch, longint first_cycle);
      int hold_epoch;
      if (!remap_epochs.exists(log_key)) return 1'b0;
      foreach (remap_epochs[log_key][i]) begin
        hold_epoch = remap_epochs[log_key][i];
        if (pcp >= 0 && !remap_pcps[log_key][i][pcp]) continue;
        if (!epoch_at_or_past(16'(frame_epoch), 16'(hold_epoch))) continue;
        if (hold_end.exists(log_key) && hold_end[log_key].exists(hold_epoch) &&
            first_cycle > hold_end[log_key][hold_epoch]) begin
          continue;
        end
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // the logged key of an outcome: its flow entry, or its PCP entry
    function int outcome_key(lub_outcome result);
      return result.flow_hit ? int'(result.key) : (32'h100000 | int'(result.key));
    endfunction

    // a hold of a flow also parks the frames of the flow that miss the table, as after the
    // removal of its entry
    function bit held(lub_outcome result, longint first_cycle);
      if (held_on(outcome_key(result), -1, result.epoch, first_cycle)) return 1'b1;
      return !result.flow_hit && result.flow_valid &&
          held_on(int'(result.flow_key), int'(result.key[2:0]), result.epoch, first_cycle);
    endfunction

    // bound on the residence time of a lossless frame
    function int residence_bound(int port, int lossless_ahead_bytes[$], int lower_bytes,
                                 int mac_cycles = 0);
      int bound;
      bound = ResidenceBase + mac_cycles;
      foreach (lossless_ahead_bytes[i]) bound += port_time(port, lossless_ahead_bytes[i]);
      if (lower_bytes > 0) bound += port_time(port, lower_bytes);
      return bound;
    endfunction

    // bytes each backlogged queue of one port sends under deficit round robin, until one runs empty
    function void drr_serve(int queues[$], int lengths[][$], ref longint served[$]);
      int order[$];
      int heads[$];
      served.delete();
      foreach (queues[i]) begin
        heads.push_back(0);
        served.push_back(0);
      end
      drr_order(queues, lengths, 0, order);
      foreach (order[j]) begin
        served[order[j]] += lengths[order[j]][heads[order[j]]];
        heads[order[j]]++;
      end
    endfunction

    // the queues (as indices into queues) in the order deficit round robin selects their frames,
    // from zero deficits with the scan starting at index first, until one queue runs empty
    function void drr_order(int queues[$], int lengths[][$], int first, ref int order[$]);
      int deficit[$];
      int heads[$];
      int current;
      bit any_positive;
      order.delete();
      foreach (queues[i]) begin
        deficit.push_back(0);
        heads.push_back(0);
      end
      current = first;
      forever begin
        foreach (queues[i]) if (heads[i] >= lengths[i].size()) return;
        any_positive = 1'b0;
        foreach (queues[i]) if (deficit[i] > 0) any_positive = 1'b1;
        if (!any_positive) begin
          foreach (queues[i]) deficit[i] += quantum[queues[i]];
          continue;
        end
        while (deficit[current] <= 0) current = (current + 1) % queues.size();
        deficit[current] -= lengths[current][heads[current]];
        order.push_back(current);
        heads[current]++;
      end
    endfunction

    // streams

    // a queue is configured for the preemptable stream when its port is active, the mask names
    // its priority and it is not strict
    function stream_e configured_stream(int queue);
      int port;
      port = queue / NumPrios;
      if (preempt_en && preempt_active[port] && preempt_mask[port][queue%NumPrios] && !strict[queue])
        return STREAM_PREEMPT;
      return STREAM_EXPRESS;
    endfunction

    // after a register write that began at from and ended at to
    function void log_streams(longint from, longint to);
      foreach (logged_stream[q]) begin
        stream_e now;
        now = configured_stream(q);
        if (now == logged_stream[q]) continue;
        logged_stream[q] = now;
        stream_from[q].push_back(from);
        stream_to[q].push_back(to);
        stream_value[q].push_back(now);
        if (stream_value[q].size() > 512) begin
          stream_base[q] = stream_value[q].pop_front();
          void'(stream_from[q].pop_front());
          void'(stream_to[q].pop_front());
        end
      end
    endfunction

    // the streams a queue may have been configured for at some cycle from one cycle to another
    function bit [NumStreams-1:0] streams_configured(int queue, longint from, longint to);
      bit [NumStreams-1:0] allowed;
      stream_e earlier;
      allowed = '0;
      earlier = stream_base[queue];
      foreach (stream_value[queue][i]) begin
        if (stream_to[queue][i] <= from) earlier = stream_value[queue][i];
        else if (stream_from[queue][i] <= to) allowed[stream_value[queue][i]] = 1'b1;
      end
      allowed[earlier] = 1'b1;
      return allowed;
    endfunction

    // multicast copy budgets

    int copy_resv[NumRu];
    int copy_headroom[NumRu];
    int copy_lossy[NumRu];
    int copies_used[NumRu][3];
    int copies_maybe[NumRu];
    longint copy_drops[NumRu];
    longint copy_drops_maybe[NumRu];
    int pp_copies[NumPortPrios];
    int pp_copies_headroom[NumPortPrios];
    bit pp_copy_xoff[NumPortPrios];

    // a copy may be decided against counts a frame still arriving has raised, and against counts
    // the model still holds for copies that were selected but have not yet ended on the wire
    int copy_open_slack = 2;
    int copy_release_slack = 4;

    function void reset_copies();
      foreach (copy_resv[p]) begin
        copy_resv[p] = 512;
        copy_headroom[p] = 256;
        copy_lossy[p] = 256;
        foreach (copies_used[p][b]) copies_used[p][b] = 0;
        copies_maybe[p] = 0;
        copy_drops[p] = 0;
        copy_drops_maybe[p] = 0;
      end
      foreach (pp_copies[i]) begin
        pp_copies[i] = 0;
        pp_copies_headroom[i] = 0;
        pp_copy_xoff[i] = 1'b0;
      end
    endfunction

    function bit write_copy_reg(bit [15:0] addr, bit [31:0] data);
      int port;
      if (addr < RegCopyBase || addr >= RegCopyBase + 16'(NumRu * 'h20)) return 1'b0;
      if (!mcast_en) return 1'b1;
      port = (addr - RegCopyBase) / 'h20;
      case (addr[4:0])
        CopyResv: copy_resv[port] = data[10:0];
        CopyHeadroom: copy_headroom[port] = data[10:0];
        CopyLossy: copy_lossy[port] = data[10:0];
        CopyDrops: begin
          copy_drops[port] = 0;
          copy_drops_maybe[port] = 0;
        end
        default: ;
      endcase
      return 1'b1;
    endfunction

    function bit predict_copy_read(bit [15:0] addr, output bit [31:0] value);
      int port;
      port  = (addr - RegCopyBase) / 'h20;
      value = '0;
      case (addr[4:0])
        CopyResv: value = mcast_en ? copy_resv[port] : 0;
        CopyHeadroom: value = mcast_en ? copy_headroom[port] : 0;
        CopyLossy: value = mcast_en ? copy_lossy[port] : 0;
        default: return 1'b0;
      endcase
      return 1'b1;
    endfunction

    function int copies_held(int port);
      return copies_used[port][COPY_RESV] + copies_used[port][COPY_HEADROOM] +
          copies_used[port][COPY_LOSSY];
    endfunction

    // the budget a copy takes at counts moved by delta, or -1 when it is refused; a copy goes
    // outside copy headroom only while those copies and the copy headroom leave a descriptor
    function int copy_choice(int port, bit lossless, int delta);
      int outside;
      outside = copies_used[port][COPY_RESV] + copies_used[port][COPY_LOSSY] + delta;
      if (copies_held(port) + delta >= CopyDescriptors) return -1;
      if (!lossless) begin
        if (copies_used[port][COPY_LOSSY] + delta < copy_lossy[port] &&
            outside + copy_headroom[port] < CopyDescriptors)
          return COPY_LOSSY;
        return -1;
      end
      if (copies_used[port][COPY_RESV] + delta < copy_resv[port] &&
          outside + copy_headroom[port] < CopyDescriptors)
        return COPY_RESV;
      if (copies_used[port][COPY_HEADROOM] + delta < copy_headroom[port]) return COPY_HEADROOM;
      return -1;
    endfunction

    // copies of a frame decided per member, 0 when none can have been taken: taken for certain
    // when the counts with a copy still opening give a budget, refused for certain when they
    // give none with the copies that may have been refused and those still returning taken out
    function bit decide_copies(lub_model_frame frame, lub_outcome result);
      int kept[$];
      foreach (result.queues[i]) begin
        int queue;
        int port;
        int sure;
        int now;
        int hopeful;
        queue = result.queues[i];
        port  = queue / NumPrios;
        sure = copy_choice(port, result.lossless, copy_open_slack);
        now = copy_choice(port, result.lossless, 0);
        hopeful = copy_choice(port, result.lossless, -copies_maybe[port] - copy_release_slack);
        if (hopeful < 0) begin
          copy_drops[port]++;
          continue;
        end
        if (sure < 0) begin
          copy_drops_maybe[port]++;
          frame.copy_maybe[queue] = 1'b1;
          copies_maybe[port]++;
        end
        kept.push_back(queue);
        hold_copy(frame, queue, copy_budget_e'(now >= 0 ? now : hopeful));
      end
      result.queues = kept;
      if (kept.size() > 0) return 1'b1;
      frame.verdict = VERDICT_DROP;
      frame.drop = DROP_ADMISSION;
      return 1'b0;
    endfunction

    function int copy_port_prio(lub_model_frame frame);
      lub_outcome result;
      result = charged_outcome(frame);
      return frame.port * NumPrios + (result != null ? result.entry.cls : 0);
    endfunction

    function void hold_copy(lub_model_frame frame, int queue, copy_budget_e budget);
      int index;
      index = copy_port_prio(frame);
      frame.copy_budget[queue] = budget;
      copies_used[queue/NumPrios][budget]++;
      if (budget != COPY_LOSSY) pp_copies[index]++;
      if (budget == COPY_HEADROOM) pp_copies_headroom[index]++;
      if (budget == COPY_HEADROOM || pp_copies[index] >= xoff_thresh[index])
        pp_copy_xoff[index] = 1'b1;
    endfunction

    // a copy has left its port or was flushed
    function void release_copy(lub_model_frame frame, int queue);
      int index;
      copy_budget_e budget;
      if (!frame.copy_budget.exists(queue)) return;
      budget = frame.copy_budget[queue];
      frame.copy_budget.delete(queue);
      if (frame.reset_era != reset_era) return;
      if (frame.copy_maybe.exists(queue)) copies_maybe[queue/NumPrios]--;
      index = copy_port_prio(frame);
      copies_used[queue/NumPrios][budget]--;
      if (budget != COPY_LOSSY) pp_copies[index]--;
      if (budget == COPY_HEADROOM) pp_copies_headroom[index]--;
      if (pp_copies_headroom[index] == 0 && pp_copies[index] < xon_thresh[index])
        pp_copy_xoff[index] = 1'b0;
    endfunction

    // copies still held when their frame is released, except one that may have been refused,
    // which the design may still hold until it leaves or the copies are settled
    function void release_copies(lub_model_frame frame, bit with_maybe);
      int queues[$];
      foreach (frame.copy_budget[queue]) begin
        if (with_maybe || !frame.copy_maybe.exists(queue)) queues.push_back(queue);
      end
      foreach (queues[i]) release_copy(frame, queues[i]);
    endfunction

    // once nothing is left to leave, a copy that never left was refused
    function void settle_copies();
      foreach (frames[id]) if (frames[id].released) release_copies(frames[id], 1'b1);
    endfunction

    // cells charged to multicast frames
    function int multicast_cells();
      int cells;
      cells = 0;
      foreach (frames[id]) begin
        lub_outcome result;
        if (!frames[id].charged || frames[id].released || frames[id].reset_era != reset_era) continue;
        result = charged_outcome(frames[id]);
        if (result != null && result.entry.kind == KIND_MULTICAST) cells += frames[id].charges.size();
      end
      return cells;
    endfunction
  endclass

endpackage
