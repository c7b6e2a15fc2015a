`include "lub_assert.svh"

module lub_tx_engine
  import lub_pkg::*;
#(
    parameter int unsigned NUM_OUT = NUM_DU,
    parameter int unsigned PORT_BASE = NUM_RU,
    localparam int unsigned OUT_W = (NUM_OUT > 1) ? $clog2(NUM_OUT) : 1
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // next cell read of each port
    input  logic         [NUM_OUT-1:0]             req_valid_i,
    input  logic         [NUM_OUT-1:0]             req_lossless_i,
    input  lub_ptr_t     [NUM_OUT-1:0]             req_ptr_i,
    input  logic         [NUM_OUT-1:0]             req_last_i,
    input  lub_acct_t    [NUM_OUT-1:0]             req_acct_i,
    input  logic         [NUM_OUT-1:0]             req_mcast_i,
    input  logic         [NUM_OUT-1:0][NUM_RU-1:0] req_members_i,
    input  lub_budget_e  [NUM_OUT-1:0]             req_last_budget_i,
    output logic         [NUM_OUT-1:0]             grant_o,
    // chain reads, data one cycle later
    output logic                                   chain_rd_valid_o,
    output lub_ptr_t                               chain_rd_ptr_o,
    input  lub_chain_t                             chain_rd_data_i,
    output logic         [NUM_OUT-1:0]             chain_valid_o,
    output lub_ptr_t                               chain_next_o,
    // buffer reads
    output logic                                   rd_valid_o,
    output lub_ptr_t                               rd_ptr_o,
    output logic                                   rd_lossless_o,
    output lub_port_t                              rd_tag_o,
    input  logic                                   rd_ready_i,
    input  logic                                   rdata_valid_i,
    input  lub_port_t                              rdata_tag_i,
    output logic         [NUM_OUT-1:0]             cell_valid_o,
    // cells read, for release
    output logic                                   rel_valid_o,
    output lub_release_t                           rel_o,
    output logic         [ NUM_RU-1:0]             rel_members_o
);

  // accepted reads whose data has not returned, at the buffer's longest latency
  localparam int unsigned MAX_IN_FLIGHT = 3;

  logic        [NUM_OUT-1:0] lossless_req;
  logic        [NUM_OUT-1:0] arb_req;
  logic        [NUM_OUT-1:0] gnt;
  logic        [  OUT_W-1:0] gnt_idx;
  logic                      gnt_valid;
  logic                      slot_free;
  logic                      accept;
  lub_budget_e               budget;

  // read register, presented to the buffer until accepted
  logic                      rd_valid_q;
  lub_ptr_t                  rd_ptr_q;
  logic        [  OUT_W-1:0] rd_port_q;
  logic                      rd_lossless_q;
  logic                      rd_last_q;
  lub_acct_t                 rd_acct_q;
  logic                      rd_mcast_q;
  logic        [ NUM_RU-1:0] rd_members_q;
  lub_budget_e               rd_budget_q;
  logic                      rd_fresh_q;

  logic                      chain_pending_q;
  logic        [  OUT_W-1:0] chain_port_q;
  logic        [        2:0] in_flight_q;
  logic        [  OUT_W-1:0] rdata_port;

  // lossless first, round robin among the ports otherwise
  assign slot_free = !rd_valid_q || rd_ready_i;
  assign lossless_req = req_valid_i & req_lossless_i;
  assign arb_req = !slot_free ? '0 : (lossless_req != '0) ? lossless_req : req_valid_i;

  lub_rr_arb #(
      .N(NUM_OUT)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (arb_req),
      .advance_i  (1'b1),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  assign grant_o = gnt;

  // the chain read goes out with the grant so that the cursor is ready two cycles later
  assign chain_rd_valid_o = gnt_valid && !req_last_i[gnt_idx];
  assign chain_rd_ptr_o = req_ptr_i[gnt_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_pending_q <= 1'b0;
      chain_port_q    <= '0;
    end else begin
      chain_pending_q <= chain_rd_valid_o;
      chain_port_q    <= gnt_idx;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_OUT; p++) begin
      chain_valid_o[p] = chain_pending_q && (chain_port_q == OUT_W'(p));
    end
  end

  assign chain_next_o = chain_rd_data_i.next;

  // read register
  assign accept = rd_valid_q && rd_ready_i;
  assign budget = rd_fresh_q ? chain_rd_data_i.budget : rd_budget_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q    <= 1'b0;
      rd_ptr_q      <= '0;
      rd_port_q     <= '0;
      rd_lossless_q <= 1'b0;
      rd_last_q     <= 1'b0;
      rd_acct_q     <= '0;
      rd_mcast_q    <= 1'b0;
      rd_members_q  <= '0;
      rd_budget_q   <= BUDGET_NONE;
      rd_fresh_q    <= 1'b0;
    end else if (gnt_valid) begin
      rd_valid_q    <= 1'b1;
      rd_ptr_q      <= req_ptr_i[gnt_idx];
      rd_port_q     <= gnt_idx;
      rd_lossless_q <= req_lossless_i[gnt_idx];
      rd_last_q     <= req_last_i[gnt_idx];
      rd_acct_q     <= req_acct_i[gnt_idx];
      rd_mcast_q    <= req_mcast_i[gnt_idx];
      rd_members_q  <= req_members_i[gnt_idx];
      rd_budget_q   <= req_last_budget_i[gnt_idx];
      rd_fresh_q    <= !req_last_i[gnt_idx];
    end else begin
      if (accept) begin
        rd_valid_q <= 1'b0;
      end
      rd_budget_q <= budget;
      rd_fresh_q  <= 1'b0;
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_ptr_o = rd_ptr_q;
  assign rd_lossless_o = rd_lossless_q;
  assign rd_tag_o = lub_port_t'(PORT_BASE + 32'(rd_port_q));

  // release report of each accepted read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_o   <= 1'b0;
      rel_o         <= '0;
      rel_members_o <= '0;
    end else begin
      rel_valid_o <= accept;
      if (accept) begin
        rel_o.ptr    <= rd_ptr_q;
        rel_o.budget <= budget;
        rel_o.acct   <= rd_acct_q;
        rel_o.mcast  <= rd_mcast_q;
        rel_o.last   <= rd_last_q;
        rel_members_o <= rd_members_q;
      end
    end
  end

  // read data to its port
  assign rdata_port = OUT_W'(rdata_tag_i - lub_port_t'(PORT_BASE));

  always_comb begin
    for (int p = 0; p < NUM_OUT; p++) begin
      cell_valid_o[p] = rdata_valid_i && (rdata_port == OUT_W'(p));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 3'(accept) - 3'(rdata_valid_i);
    end
  end

  `LUB_ASSERT(ReadHeldUntilAccepted, rd_valid_q && !rd_ready_i |=> rd_valid_q && $stable
                                     ({rd_ptr_q, rd_port_q, rd_lossless_q}))
  `LUB_ASSERT(OneGrant, $onehot0(gnt))
  `LUB_ASSERT(LosslessFirst, gnt_valid && !req_lossless_i[gnt_idx] |-> (lossless_req == '0))
  `LUB_ASSERT(GrantOnRequest, (gnt & ~req_valid_i) == '0)
  `LUB_ASSERT(DataWasRead, rdata_valid_i |-> (in_flight_q != '0))
  `LUB_ASSERT(InFlightBounded, 32'(in_flight_q) <= MAX_IN_FLIGHT)
  `LUB_ASSERT(DataTagIsPort, rdata_valid_i |-> (32'(rdata_tag_i) - PORT_BASE < NUM_OUT))

endmodule
