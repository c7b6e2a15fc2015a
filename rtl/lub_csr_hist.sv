`include "lub_assert.svh"

module lub_csr_hist
  import lub_pkg::*;
  import lub_csr_pkg::*;
#(
    parameter bit PREEMPT_EN = 1'b1
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    output logic                                                     init_done_o,
    input  logic [            15:0]                                  bin_width_i,
    // frames sent on each stream
    input  logic [   NUM_PORTS-1:0][NUM_STREAMS-1:0]                 txf_valid_i,
    input  logic [   NUM_PORTS-1:0][NUM_STREAMS-1:0][    PRIO_W-1:0] txf_cls_i,
    input  logic [   NUM_PORTS-1:0][NUM_STREAMS-1:0][RES_TIME_W-1:0] txf_res_time_i,
    // bin reads and clears
    input  logic                                                     req_valid_i,
    input  logic [HIST_INDEX_W-1:0]                                  req_index_i,
    input  logic                                                     req_clear_i,
    output logic                                                     rsp_valid_o,
    output logic [  APB_DATA_W-1:0]                                  rsp_data_o
);

  localparam int unsigned STREAMS = PREEMPT_EN ? NUM_STREAMS : 1;
  localparam int unsigned EVENTS = NUM_PORTS * STREAMS;
  localparam int unsigned BIN_W = $clog2(HIST_BINS);
  localparam int unsigned EDGE_W = RES_TIME_W + BIN_W;
  localparam int unsigned INC_W = $clog2(EVENTS + 1);
  // room for every event of a scan period in one bin, a period being at most twice the entries
  // when reads take every other slot
  localparam int unsigned ACC_W = $clog2(2 * HIST_ENTRIES * EVENTS + 1);

  logic [HIST_BINS-1:1][EDGE_W-1:0] edge_q;
  logic [EVENTS-1:0] txf_valid;
  logic [EVENTS-1:0][PRIO_W-1:0] txf_cls;
  logic [EVENTS-1:0][RES_TIME_W-1:0] txf_res_time;
  logic [EVENTS-1:0] event_valid_q;
  logic [EVENTS-1:0][PRIO_W-1:0] event_cls_q;
  logic [EVENTS-1:0][RES_TIME_W-1:0] event_time_q;
  logic [EVENTS-1:0] bin_valid_q;
  logic [EVENTS-1:0][HIST_INDEX_W-1:0] bin_index_q;
  logic [HIST_ENTRIES-1:0][INC_W-1:0] bin_inc;
  logic [EDGE_W-1:0] width;
  logic [EVENTS-1:0][BIN_W-1:0] bin;

  // events of the streams built, express first
  always_comb begin
    for (int p = 0; p < int'(NUM_PORTS); p++) begin
      for (int s = 0; s < int'(STREAMS); s++) begin
        txf_valid[STREAMS*p+s] = txf_valid_i[p][s];
        txf_cls[STREAMS*p+s] = txf_cls_i[p][s];
        txf_res_time[STREAMS*p+s] = txf_res_time_i[p][s];
      end
    end
  end

  if (!PREEMPT_EN) begin : g_no_preempt
    /* verilator lint_off UNUSEDSIGNAL */
    // without the preemptable streams their frame events go nowhere
    logic unused;
    assign unused = ^{txf_valid_i, txf_cls_i, txf_res_time_i};
    /* verilator lint_on UNUSEDSIGNAL */
  end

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
      event_valid_q <= txf_valid;
      event_cls_q   <= txf_cls;
      event_time_q  <= txf_res_time;
      bin_valid_q   <= event_valid_q;
      for (int i = 0; i < int'(EVENTS); i++) begin
        bin_index_q[i] <= {event_cls_q[i], bin[i]};
      end
    end
  end

  // the edges rise, so the bin is the last edge reached
  always_comb begin
    for (int i = 0; i < int'(EVENTS); i++) begin
      bin[i] = '0;
      for (int k = 1; k < int'(HIST_BINS); k++) begin
        if (EDGE_W'(event_time_q[i]) >= edge_q[k]) begin
          bin[i] = BIN_W'(k);
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < int'(HIST_ENTRIES); e++) begin
      bin_inc[e] = '0;
      for (int i = 0; i < int'(EVENTS); i++) begin
        if (bin_valid_q[i] && bin_index_q[i] == HIST_INDEX_W'(e)) begin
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
