`include "lub_assert.svh"

module lub_csr_cfg
  import lub_pkg::*;
  import lub_csr_pkg::*;
#(
    parameter bit MCAST_EN   = 1'b1,
    parameter bit SHAPER_EN  = 1'b1,
    parameter bit PREEMPT_EN = 1'b1
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // register access
    input  csr_reg_e                          reg_id_i,
    input  logic           [     INDEX_W-1:0] index_i,
    input  logic                              wr_valid_i,
    input  logic           [  APB_DATA_W-1:0] wr_data_i,
    input  logic           [APB_DATA_W/8-1:0] wr_strb_i,
    output logic           [  APB_DATA_W-1:0] rd_word_o,
    // configuration
    output lub_port_cfg_t  [   NUM_PORTS-1:0] port_cfg_o,
    output lub_queue_cfg_t [  NUM_QUEUES-1:0] queue_cfg_o,
    output lub_pp_cfg_t    [      NUM_PP-1:0] pp_cfg_o,
    output lub_partition_t                    part_shadow_o,
    output logic           [   NUM_PORTS-1:0] port_enable_shadow_o,
    output logic           [  NUM_QUEUES-1:0] queue_enable_shadow_o,
    output lub_mc_groups_t                    mc_groups_shadow_o,
    output lub_copy_cfg_t  [      NUM_RU-1:0] copy_cfg_o
);

  localparam int unsigned QMIN_FIELD = 16;

  lub_port_cfg_t [NUM_PORTS-1:0] port_cfg_q;
  lub_queue_cfg_t [NUM_QUEUES-1:0] queue_cfg_q;
  lub_pp_cfg_t [NUM_PP-1:0] pp_cfg_q;
  lub_partition_t part_q;
  logic [NUM_PORTS-1:0] port_enable_q;
  logic [2:0][31:0] queue_enable_q;
  lub_mc_groups_t mc_groups_q;
  lub_copy_cfg_t [NUM_RU-1:0] copy_cfg_q;
  logic [APB_DATA_W-1:0] rd_word_q;

  logic [PORT_W-1:0] port;
  lub_queue_t queue;
  logic [PP_W-1:0] pp;
  logic [RGROUP_W-1:0] group;
  logic [POOL_W-1:0] pool;
  logic [MC_GROUP_W-1:0] mc_group;
  logic [1:0] word;
  logic [APB_DATA_W-1:0] old_word;
  logic [APB_DATA_W-1:0] new_word;

  assign port = PORT_W'(index_i);
  assign queue = QUEUE_W'(index_i);
  assign pp = PP_W'(index_i);
  assign group = RGROUP_W'(index_i);
  assign pool = POOL_W'(index_i);
  assign mc_group = MC_GROUP_W'(index_i);
  assign word = 2'(index_i);

  // register images
  function automatic logic [31:0] port_cfg_word(logic [FLOW_OFFSET_W-1:0] flow_offset,
                                                logic [PRIO_W-1:0] default_prio,
                                                logic [7:0] wire_overhead);
    return {8'h00, wire_overhead, 5'h00, default_prio, 2'b00, flow_offset};
  endfunction

  function automatic logic [31:0] cells_word(lub_cnt_t cells, logic [POOL_W-1:0] pool_id);
    return {14'h0, pool_id, 1'b0, cells};
  endfunction

  // alpha codes above the largest are taken as the largest
  function automatic logic [ALPHA_W-1:0] alpha_code(logic [ALPHA_W-1:0] code);
    return (code > ALPHA_W'(ALPHA_MAX)) ? ALPHA_W'(ALPHA_MAX) : code;
  endfunction

  // each array selected so that no index passes its end
  lub_port_cfg_t sel_port;
  lub_queue_cfg_t sel_queue;
  lub_cnt_t sel_queue_min;
  logic [POOL_W-1:0] sel_queue_pool;
  lub_cnt_t sel_headroom;
  lub_pp_cfg_t sel_pp;
  logic [31:0] sel_queue_enable;
  lub_copy_cfg_t sel_copy;

  always_comb begin
    sel_port = '0;
    sel_queue = '0;
    sel_queue_min = '0;
    sel_queue_pool = '0;
    sel_headroom = '0;
    sel_pp = '0;
    sel_queue_enable = '0;
    sel_copy = '0;
    for (int p = 0; p < int'(NUM_RU); p++) begin
      if (index_i == INDEX_W'(p)) begin
        sel_copy = copy_cfg_q[p];
      end
    end
    for (int p = 0; p < int'(NUM_PORTS); p++) begin
      if (index_i == INDEX_W'(p)) begin
        sel_port = port_cfg_q[p];
      end
    end
    for (int q = 0; q < int'(NUM_QUEUES); q++) begin
      if (index_i == INDEX_W'(q)) begin
        sel_queue = queue_cfg_q[q];
        sel_queue_min = part_q.queue_min[q];
        sel_queue_pool = part_q.queue_pool[q];
      end
    end
    for (int i = 0; i < int'(NUM_PP); i++) begin
      if (index_i == INDEX_W'(i)) begin
        sel_headroom = part_q.headroom[i];
        sel_pp = pp_cfg_q[i];
      end
    end
    for (int w = 0; w < 3; w++) begin
      if (index_i == INDEX_W'(w)) begin
        sel_queue_enable = queue_enable_q[w];
      end
    end
  end

  always_comb begin
    unique case (reg_id_i)
      REG_PORT_CFG:
      old_word = port_cfg_word(sel_port.flow_offset, sel_port.default_prio, sel_port.wire_overhead);
      REG_PORT_SHAPER_RATE: old_word = 32'(sel_port.shaper_rate);
      REG_PORT_SHAPER_BURST: old_word = 32'(sel_port.shaper_burst);
      REG_PREEMPT: old_word = {23'h0, sel_port.preempt_active, sel_port.preempt_mask};
      REG_QUEUE_CFG: old_word = {24'h0, sel_queue.alpha, 3'b000, sel_queue.strict};
      REG_QUEUE_QUANTUM: old_word = 32'(sel_queue.quantum);
      REG_QUEUE_SHAPER_RATE: old_word = 32'(sel_queue.shaper_rate);
      REG_QUEUE_SHAPER_BURST: old_word = 32'(sel_queue.shaper_burst);
      REG_QUEUE_MIN: old_word = cells_word(sel_queue_min, sel_queue_pool);
      REG_PP_HEADROOM: old_word = 32'(sel_headroom);
      REG_PP_THRESH: old_word = {1'b0, sel_pp.xon, 1'b0, sel_pp.xoff};
      REG_POOL_SIZE: old_word = 32'(part_q.pool_size[pool]);
      REG_HEADROOM_REGION: old_word = 32'(part_q.headroom_region);
      REG_RESV: old_word = cells_word(part_q.resv[group], part_q.resv_pool[group]);
      REG_PORT_ENABLE: old_word = 32'(port_enable_q);
      REG_QUEUE_ENABLE: old_word = sel_queue_enable;
      REG_MC_GROUP: old_word = 32'(mc_groups_q[mc_group]);
      REG_COPY_RESV: old_word = 32'(sel_copy.resv);
      REG_COPY_HEADROOM: old_word = 32'(sel_copy.headroom);
      REG_COPY_LOSSY: old_word = 32'(sel_copy.lossy);
      default: old_word = '0;
    endcase
  end

  assign new_word = merge(old_word, wr_data_i, wr_strb_i);

  // writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < int'(NUM_PORTS); p++) begin
        port_cfg_q[p] <= port_cfg_reset();
      end
      for (int q = 0; q < int'(NUM_QUEUES); q++) begin
        queue_cfg_q[q] <= queue_cfg_reset();
      end
      for (int i = 0; i < int'(NUM_PP); i++) begin
        pp_cfg_q[i] <= pp_cfg_reset();
      end
      part_q <= partition_reset();
      port_enable_q <= '1;
      queue_enable_q <= {32'h0000_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF};
      mc_groups_q <= '0;
      for (int p = 0; p < int'(NUM_RU); p++) begin
        copy_cfg_q[p] <= MCAST_EN ? copy_cfg_reset() : '0;
      end
    end else if (wr_valid_i) begin
      unique case (reg_id_i)
        REG_PORT_CFG: begin
          port_cfg_q[port].flow_offset   <= new_word[5:0];
          port_cfg_q[port].default_prio  <= new_word[10:8];
          port_cfg_q[port].wire_overhead <= new_word[23:16];
        end
        REG_PORT_SHAPER_RATE: begin
          if (SHAPER_EN) begin
            port_cfg_q[port].shaper_rate <= new_word[RATE_W-1:0];
          end
        end
        REG_PORT_SHAPER_BURST: begin
          if (SHAPER_EN) begin
            port_cfg_q[port].shaper_burst <= new_word[BURST_W-1:0];
          end
        end
        REG_PREEMPT: begin
          if (PREEMPT_EN) begin
            port_cfg_q[port].preempt_mask   <= new_word[NUM_PRIOS-1:0];
            port_cfg_q[port].preempt_active <= new_word[NUM_PRIOS];
          end
        end
        REG_QUEUE_CFG: begin
          queue_cfg_q[queue].strict <= new_word[0];
          queue_cfg_q[queue].alpha  <= alpha_code(new_word[7:4]);
        end
        REG_QUEUE_QUANTUM: queue_cfg_q[queue].quantum <= new_word[QUANTUM_W-1:0];
        REG_QUEUE_SHAPER_RATE: begin
          if (SHAPER_EN) begin
            queue_cfg_q[queue].shaper_rate <= new_word[RATE_W-1:0];
          end
        end
        REG_QUEUE_SHAPER_BURST: begin
          if (SHAPER_EN) begin
            queue_cfg_q[queue].shaper_burst <= new_word[BURST_W-1:0];
          end
        end
        REG_QUEUE_MIN: begin
          part_q.queue_min[queue]  <= new_word[CNT_W-1:0];
          part_q.queue_pool[queue] <= new_word[QMIN_FIELD+:POOL_W];
        end
        REG_PP_HEADROOM: part_q.headroom[pp] <= new_word[CNT_W-1:0];
        REG_PP_THRESH: begin
          pp_cfg_q[pp].xoff <= new_word[CNT_W-1:0];
          pp_cfg_q[pp].xon  <= new_word[16+:CNT_W];
        end
        REG_POOL_SIZE: part_q.pool_size[pool] <= new_word[CNT_W-1:0];
        REG_HEADROOM_REGION: part_q.headroom_region <= new_word[CNT_W-1:0];
        REG_RESV: begin
          part_q.resv[group] <= new_word[CNT_W-1:0];
          part_q.resv_pool[group] <= new_word[QMIN_FIELD+:POOL_W];
        end
        REG_PORT_ENABLE: port_enable_q <= new_word[NUM_PORTS-1:0];
        REG_QUEUE_ENABLE: begin
          if (word == 2'd2) begin
            queue_enable_q[word] <= {16'h0000, new_word[15:0]};
          end else begin
            queue_enable_q[word] <= new_word;
          end
        end
        REG_MC_GROUP: begin
          if (MCAST_EN) begin
            mc_groups_q[mc_group] <= new_word[NUM_RU-1:0];
          end
        end
        REG_COPY_RESV: begin
          if (MCAST_EN) begin
            copy_cfg_q[port[2:0]].resv <= new_word[COPY_W-1:0];
          end
        end
        REG_COPY_HEADROOM: begin
          if (MCAST_EN) begin
            copy_cfg_q[port[2:0]].headroom <= new_word[COPY_W-1:0];
          end
        end
        REG_COPY_LOSSY: begin
          if (MCAST_EN) begin
            copy_cfg_q[port[2:0]].lossy <= new_word[COPY_W-1:0];
          end
        end
        default: ;
      endcase
    end
  end

  // read word of the target, one cycle behind it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_word_q <= '0;
    end else begin
      rd_word_q <= old_word;
    end
  end

  assign rd_word_o = rd_word_q;
  assign port_cfg_o = port_cfg_q;
  assign queue_cfg_o = queue_cfg_q;
  assign pp_cfg_o = pp_cfg_q;
  assign part_shadow_o = part_q;
  assign port_enable_shadow_o = port_enable_q;
  assign queue_enable_shadow_o = {queue_enable_q[2][15:0], queue_enable_q[1], queue_enable_q[0]};
  assign mc_groups_shadow_o = mc_groups_q;
  assign copy_cfg_o = copy_cfg_q;

  `LUB_ASSERT(
      PortIndexInRange,
      wr_valid_i && reg_id_i inside {REG_PORT_CFG, REG_PORT_SHAPER_RATE, REG_PORT_SHAPER_BURST, REG_PREEMPT} |-> 32'(port) < NUM_PORTS)
  `LUB_ASSERT(
      QueueIndexInRange,
      wr_valid_i && reg_id_i inside {REG_QUEUE_CFG, REG_QUEUE_QUANTUM, REG_QUEUE_SHAPER_RATE, REG_QUEUE_SHAPER_BURST, REG_QUEUE_MIN} |-> 32'(queue) < NUM_QUEUES)
  `LUB_ASSERT(QueueEnableIndexInRange, wr_valid_i && reg_id_i == REG_QUEUE_ENABLE |-> word < 2'd3)

endmodule
