`include "lub_assert.svh"

module lub_csr_hist
  import lub_pkg::*;
  import lub_csr_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    output logic                                    init_done_o,
    input  logic [            15:0]                 bin_width_i,
    // frames sent
    input  logic [   NUM_PORTS-1:0]                 txf_valid_i,
    input  logic [   NUM_PORTS-1:0][    PRIO_W-1:0] txf_cls_i,
    input  logic [   NUM_PORTS-1:0][RES_TIME_W-1:0] txf_res_time_i,
    // bin reads and clears
    input  logic                                    req_valid_i,
    input  logic [HIST_INDEX_W-1:0]                 req_index_i,
    input  logic                                    req_clear_i,
    output logic                                    rsp_valid_o,
    output logic [  APB_DATA_W-1:0]                 rsp_data_o
);

  localparam int unsigned BIN_W = $clog2(HIST_BINS);
  localparam int unsigned EDGE_W = RES_TIME_W + BIN_W;
  localparam int unsigned INC_W = $clog2(NUM_PORTS + 1);
  localparam int unsigned ACC_W = 12;

  logic [HIST_BINS-1:1][EDGE_W-1:0] edge_q;
  logic [NUM_PORTS-1:0] event_valid_q;
  logic [NUM_PORTS-1:0][PRIO_W-1:0] event_cls_q;
  logic [NUM_PORTS-1:0][RES_TIME_W-1:0] event_time_q;
  logic [NUM_PORTS-1:0] bin_valid_q;
  logic [NUM_PORTS-1:0][HIST_INDEX_W-1:0] bin_index_q;
  logic [HIST_ENTRIES-1:0][INC_W-1:0] bin_inc;
  logic [EDGE_W-1:0] width;
  logic [NUM_PORTS-1:0][BIN_W-1:0] bin;

  // lower edges of bins 1 to 15, recomputed whenever the width changes
  assign width = (bin_width_i == '0) ? EDGE_W'(1) : EDGE_W'(bin_width_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_q <= '0;
    end else begin
      for (int k = 1; k < int'(HIST_BINS); k++) begin
        edge_q[k] <= width * EDGE_W'(k);
      end
    end
  end

  // bin index
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= '0;
      event_cls_q   <= '0;
      event_time_q  <= '0;
      bin_valid_q   <= '0;
      bin_index_q   <= '0;
    end else begin
      event_valid_q <= txf_valid_i;
      event_cls_q   <= txf_cls_i;
      event_time_q  <= txf_res_time_i;
      bin_valid_q   <= event_valid_q;
      for (int p = 0; p < int'(NUM_PORTS); p++) begin
        bin_index_q[p] <= {event_cls_q[p], bin[p]};
      end
    end
  end

  // the edges rise, so the bin is the last edge reached
  always_comb begin
    for (int p = 0; p < int'(NUM_PORTS); p++) begin
      bin[p] = '0;
      for (int k = 1; k < int'(HIST_BINS); k++) begin
        if (EDGE_W'(event_time_q[p]) >= edge_q[k]) begin
          bin[p] = BIN_W'(k);
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < int'(HIST_ENTRIES); e++) begin
      bin_inc[e] = '0;
      for (int p = 0; p < int'(NUM_PORTS); p++) begin
        if (bin_valid_q[p] && bin_index_q[p] == HIST_INDEX_W'(e)) begin
          bin_inc[e] += INC_W'(1);
        end
      end
    end
  end

  lub_csr_count_bank #(
      .ENTRIES (HIST_ENTRIES),
      .WIDTH   (APB_DATA_W),
      .ACC_W   (ACC_W),
      .INC_W   (INC_W),
      .SATURATE(1'b1)
  ) u_bins (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_i      (bin_inc),
      .init_done_o(init_done_o),
      .req_valid_i(req_valid_i),
      .req_index_i(req_index_i),
      .req_clear_i(req_clear_i),
      .rsp_valid_o(rsp_valid_o),
      .rsp_data_o (rsp_data_o)
  );

  `LUB_ASSERT(EdgesRise, edge_q[1] == '0 || edge_q[2] > edge_q[1])

endmodule
