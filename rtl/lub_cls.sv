`include "lub_assert.svh"

module lub_cls
  import lub_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    output logic                             init_done_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // only bit 0 of the epoch selects a table bank
    input  lub_epoch_t                       epoch_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // lookup, one pipeline per direction
    input  logic           [   NUM_DIRS-1:0] in_valid_i,
    input  lub_cell_t      [   NUM_DIRS-1:0] in_cell_i,
    output logic           [   NUM_DIRS-1:0] in_ready_o,
    output logic           [   NUM_DIRS-1:0] out_valid_o,
    output lub_cell_t      [   NUM_DIRS-1:0] out_cell_o,
    output lub_cls_res_t   [   NUM_DIRS-1:0] out_res_o,
    input  logic           [   NUM_DIRS-1:0] out_ready_i,
    // staging
    input  logic                             stage_valid_i,
    input  lub_stage_req_t                   stage_req_i,
    output logic                             stage_busy_o,
    output logic                             stage_done_o,
    output lub_stage_err_e                   stage_err_o,
    output logic           [  STAGE_LOG_W:0] log_count_o,
    output logic           [  NUM_PORTS-1:0] staged_ports_o,
    // staged changes, read by reconfiguration for remap holds
    input  logic           [STAGE_LOG_W-1:0] log_rd_idx_i,
    output logic                             log_rd_pcp_o,
    output lub_flow_key_t                    log_rd_key_o,
    output lub_dest_t                        log_rd_old_o,
    output logic                             log_rd_old_valid_o,
    output lub_dest_t                        log_rd_new_o,
    output logic                             log_rd_new_valid_o,
    // commit and replay
    input  logic                             commit_pending_i,
    input  logic                             replay_i,
    output logic                             replay_done_o
);

  localparam int unsigned TABLE_BANKS = 2;
  localparam int unsigned BUCKET_BITS = FLOW_WAYS * $bits(lub_flow_entry_t);
  localparam int unsigned WAIT_W = 4;

  logic init_done;

  // lookup pipelines
  logic [NUM_DIRS-1:0] lookup_enable;
  logic [NUM_DIRS-1:0] lookup_rd_en;
  logic [NUM_DIRS-1:0] lookup_rd_bank;
  logic [NUM_DIRS-1:0][BUCKET_W-1:0] lookup_rd_bucket;
  logic [NUM_DIRS-1:0] lookup_hold;
  logic [NUM_DIRS-1:0] lookup_hold_bank;
  logic [NUM_DIRS-1:0] lookup_use;
  logic [NUM_DIRS-1:0] lookup_use_bank;
  lub_flow_entry_t [NUM_DIRS-1:0][TABLE_BANKS-1:0][FLOW_WAYS-1:0] ram_rd_data;

  // staging engine
  logic engine_rd_req;
  logic engine_rd_bank;
  logic [BUCKET_W-1:0] engine_rd_bucket;
  logic engine_rd_gnt;
  lub_flow_entry_t [FLOW_WAYS-1:0] engine_rd_data;
  logic [TABLE_BANKS-1:0] engine_wr_en;
  logic [BUCKET_W-1:0] engine_wr_bucket;
  lub_flow_entry_t [FLOW_WAYS-1:0] engine_wr_data;
  lub_flow_entry_t [TABLE_BANKS-1:0][FLOW_CAM-1:0] cam;
  lub_dest_t [TABLE_BANKS-1:0][NUM_PORTS-1:0][NUM_PRIOS-1:0] pcp;
  logic table_wr;
  logic table_wr_bank;

  // read port sharing
  logic [NUM_DIRS-1:0] port_taken;
  logic gnt_dir;
  logic gnt_dir_q;
  logic gnt_bank_q;
  logic [WAIT_W-1:0] wait_q;
  logic hold_off;

  for (genvar d = 0; d < NUM_DIRS; d++) begin : g_lookup
    lub_cls_lookup u_lookup (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .enable_i   (lookup_enable[d]),
        .in_valid_i (in_valid_i[d]),
        .in_cell_i  (in_cell_i[d]),
        .in_ready_o (in_ready_o[d]),
        .out_valid_o(out_valid_o[d]),
        .out_cell_o (out_cell_o[d]),
        .out_res_o  (out_res_o[d]),
        .out_ready_i(out_ready_i[d]),
        .rd_en_o    (lookup_rd_en[d]),
        .rd_bank_o  (lookup_rd_bank[d]),
        .rd_bucket_o(lookup_rd_bucket[d]),
        .hold_o     (lookup_hold[d]),
        .hold_bank_o(lookup_hold_bank[d]),
        .rd_bucket_i(ram_rd_data[d]),
        .cam_i      (cam),
        .pcp_i      (pcp),
        .use_o      (lookup_use[d]),
        .use_bank_o (lookup_use_bank[d])
    );
  end

  lub_cls_stage u_stage (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .epoch_bank_i      (epoch_i[0]),
      .init_done_o       (init_done),
      .stage_valid_i     (stage_valid_i),
      .stage_req_i       (stage_req_i),
      .stage_busy_o      (stage_busy_o),
      .stage_done_o      (stage_done_o),
      .stage_err_o       (stage_err_o),
      .log_count_o       (log_count_o),
      .staged_ports_o    (staged_ports_o),
      .log_rd_idx_i      (log_rd_idx_i),
      .log_rd_pcp_o      (log_rd_pcp_o),
      .log_rd_key_o      (log_rd_key_o),
      .log_rd_old_o      (log_rd_old_o),
      .log_rd_old_valid_o(log_rd_old_valid_o),
      .log_rd_new_o      (log_rd_new_o),
      .log_rd_new_valid_o(log_rd_new_valid_o),
      .commit_pending_i  (commit_pending_i),
      .replay_i          (replay_i),
      .replay_done_o     (replay_done_o),
      .rd_req_o          (engine_rd_req),
      .rd_bank_o         (engine_rd_bank),
      .rd_bucket_o       (engine_rd_bucket),
      .rd_gnt_i          (engine_rd_gnt),
      .rd_data_i         (engine_rd_data),
      .wr_en_o           (engine_wr_en),
      .wr_bucket_o       (engine_wr_bucket),
      .wr_data_o         (engine_wr_data),
      .cam_o             (cam),
      .pcp_o             (pcp),
      .table_wr_o        (table_wr),
      .table_wr_bank_o   (table_wr_bank)
  );

  // the engine reads a bucket through a lookup read port that is idle in this cycle
  always_comb begin
    for (int d = 0; d < NUM_DIRS; d++) begin
      port_taken[d] = (lookup_rd_en[d] && (lookup_rd_bank[d] == engine_rd_bank))
          || (lookup_hold[d] && (lookup_hold_bank[d] == engine_rd_bank));
    end
  end

  assign gnt_dir = port_taken[DIR_UL];
  assign engine_rd_gnt = engine_rd_req && !(port_taken[DIR_UL] && port_taken[DIR_DL]);

  // an engine read that finds no idle port for 15 cycles pauses the uplink input until it is
  // granted, so that lookups cannot starve a replay
  assign hold_off = (wait_q == '1);
  assign lookup_enable[DIR_UL] = init_done && !hold_off;
  assign lookup_enable[DIR_DL] = init_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_dir_q <= 1'b0;
      gnt_bank_q <= 1'b0;
      wait_q <= '0;
    end else begin
      if (engine_rd_gnt) begin
        gnt_dir_q  <= gnt_dir;
        gnt_bank_q <= engine_rd_bank;
      end
      if (engine_rd_gnt || !engine_rd_req) begin
        wait_q <= '0;
      end else if (!hold_off) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  assign engine_rd_data = ram_rd_data[gnt_dir_q][gnt_bank_q];

  // bucket memories, one copy per direction and bank
  for (genvar d = 0; d < NUM_DIRS; d++) begin : g_dir
    for (genvar b = 0; b < TABLE_BANKS; b++) begin : g_bank
      logic lookup_read;
      logic engine_read;
      logic [BUCKET_BITS-1:0] rd_data;

      assign lookup_read = lookup_rd_en[d] && (lookup_rd_bank[d] == 1'(b));
      assign engine_read = engine_rd_gnt && (gnt_dir == 1'(d)) && (engine_rd_bank == 1'(b));

      lub_ram_1r1w #(
          .DEPTH(FLOW_BUCKETS),
          .WIDTH(BUCKET_BITS)
      ) u_ram (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .wr_en_i  (engine_wr_en[b]),
          .wr_addr_i(engine_wr_bucket),
          .wr_data_i(engine_wr_data),
          .rd_en_i  (lookup_read || engine_read),
          .rd_addr_i(lookup_read ? lookup_rd_bucket[d] : engine_rd_bucket),
          .rd_data_o(rd_data)
      );

      assign ram_rd_data[d][b] = rd_data;

      `LUB_ASSERT(OneReader, !(lookup_read && engine_read))
    end

    // lookups read the bank of their frame's epoch and every write goes to the other bank
    `LUB_ASSERT(LookupReadAvoidsWrite, lookup_rd_en[d] |-> !engine_wr_en[lookup_rd_bank[d]])
    `LUB_ASSERT(LookupUseAvoidsWrite,
                lookup_use[d] |-> !engine_wr_en[lookup_use_bank[d]]
                && !(table_wr && (table_wr_bank == lookup_use_bank[d])))
  end

  assign init_done_o = init_done;

  `LUB_ASSERT(NoGrantToHeldPort, engine_rd_gnt |-> !port_taken[gnt_dir])
  `LUB_ASSERT(NoLookupBeforeInit, !init_done |-> in_ready_o == '0)

endmodule
