`include "lub_assert.svh"

module lub_tx_engine
  import lub_pkg::*;
#(
    parameter int unsigned NUM_OUT = NUM_DU,
    parameter int unsigned PORT_BASE = NUM_RU,
    parameter bit PREEMPT_EN = 1'b1,
    parameter bit CHAIN_STAGE = 1'b0,
    localparam int unsigned STREAMS = PREEMPT_EN ? NUM_STREAMS : 1,
    localparam int unsigned NUM_REQ = NUM_OUT * STREAMS,
    localparam int unsigned OUT_W = (NUM_OUT > 1) ? $clog2(NUM_OUT) : 1
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // next cell read of each stream, the streams of a port side by side
    input  logic         [NUM_REQ-1:0]             req_valid_i,
    input  logic         [NUM_REQ-1:0]             req_lossless_i,
    input  lub_ptr_t     [NUM_REQ-1:0]             req_ptr_i,
    input  logic         [NUM_REQ-1:0]             req_last_i,
    input  lub_acct_t    [NUM_REQ-1:0]             req_acct_i,
    input  logic         [NUM_REQ-1:0]             req_mcast_i,
    input  logic         [NUM_REQ-1:0][NUM_RU-1:0] req_members_i,
    input  lub_budget_e  [NUM_REQ-1:0]             req_last_budget_i,
    output logic         [NUM_REQ-1:0]             grant_o,
    // ports with a read granted and not yet reported for release
    output logic         [NUM_OUT-1:0]             reading_o,
    // chain reads, data one cycle later
    output logic                                   chain_rd_valid_o,
    output lub_ptr_t                               chain_rd_ptr_o,
    input  lub_chain_t                             chain_rd_data_i,
    output logic         [NUM_REQ-1:0]             chain_valid_o,
    output lub_ptr_t                               chain_next_o,
    // buffer reads
    output logic                                   rd_valid_o,
    output lub_ptr_t                               rd_ptr_o,
    output logic                                   rd_lossless_o,
    output lub_port_t                              rd_tag_o,
    input  logic                                   rd_ready_i,
    input  logic                                   rdata_valid_i,
    input  lub_port_t                              rdata_tag_i,
    output logic         [NUM_REQ-1:0]             cell_valid_o,
    // cells read, for release
    output logic                                   rel_valid_o,
    output lub_release_t                           rel_o,
    output logic         [ NUM_RU-1:0]             rel_members_o
);

  // accepted reads whose data has not returned, at the buffer's longest latency
  localparam int unsigned MAX_IN_FLIGHT = 3;
  localparam int unsigned REQ_W = (NUM_REQ > 1) ? $clog2(NUM_REQ) : 1;
  localparam int unsigned STREAM_W = (STREAMS > 1) ? $clog2(STREAMS) : 1;

  logic        [ NUM_REQ-1:0] express;
  logic        [ NUM_REQ-1:0] lossless_req;
  logic        [ NUM_REQ-1:0] express_req;
  logic        [ NUM_REQ-1:0] arb_req;
  logic        [ NUM_REQ-1:0] gnt;
  logic        [   REQ_W-1:0] gnt_idx;
  logic                       gnt_valid;
  logic                       slot_free;
  logic                       accept;
  lub_budget_e                budget;
  logic                       chain_read;
  logic        [   REQ_W-1:0] chain_read_req;

  // read register, presented to the buffer until accepted
  logic                       rd_valid_q;
  lub_ptr_t                   rd_ptr_q;
  logic        [   REQ_W-1:0] rd_req_q;
  logic        [   OUT_W-1:0] rd_port;
  logic        [   OUT_W-1:0] rel_port_q;
  logic                       rd_lossless_q;
  logic                       rd_last_q;
  lub_acct_t                  rd_acct_q;
  logic                       rd_mcast_q;
  logic        [  NUM_RU-1:0] rd_members_q;
  lub_budget_e                rd_budget_q;
  logic                       rd_fresh_q;
  logic                       rd_early_q;

  logic                       chain_pending_q;
  logic        [   REQ_W-1:0] chain_req_q;
  logic        [         2:0] in_flight_q;
  logic        [   OUT_W-1:0] rdata_port;
  logic        [STREAM_W-1:0] rdata_stream;

  // the port and stream of a requester
  function automatic logic [OUT_W-1:0] req_port(logic [REQ_W-1:0] idx);
    return OUT_W'(32'(idx) / STREAMS);
  endfunction

  function automatic logic [STREAM_W-1:0] req_stream(logic [REQ_W-1:0] idx);
    return STREAM_W'(32'(idx) % STREAMS);
  endfunction

  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      express[r] = (r % STREAMS == int'(STREAM_EXPRESS));
    end
  end

  // lossless express first, then the other express streams, then the preemptable ones, each tier
  // in round robin; preemptable streams filling their FIFOs would otherwise take enough reads to
  // leave an express frame without a beat at line rate
  assign slot_free = !rd_valid_q || rd_ready_i;
  assign lossless_req = req_valid_i & req_lossless_i & express;
  assign express_req = req_valid_i & express;
  assign arb_req = !slot_free ? '0
                 : (lossless_req != '0) ? lossless_req
                 : (express_req != '0) ? express_req
                 : req_valid_i;

  lub_rr_arb #(
      .N(NUM_REQ)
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

  // chain read of each granted cell but the last of its frame
  assign chain_read = gnt_valid && !req_last_i[gnt_idx];

  // The chain read goes out with the grant, so that the cursor is ready two cycles later.
  // CHAIN_STAGE registers it instead, which keeps the requests of the streams, and the pause and
  // enable inputs behind them, off the address of the chain memory.
  if (CHAIN_STAGE) begin : g_chain_stage
    logic                 valid_q;
    lub_ptr_t             ptr_q;
    logic     [REQ_W-1:0] req_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
        ptr_q   <= '0;
        req_q   <= '0;
      end else begin
        valid_q <= chain_read;
        ptr_q   <= req_ptr_i[gnt_idx];
        req_q   <= gnt_idx;
      end
    end

    assign chain_rd_valid_o = valid_q;
    assign chain_rd_ptr_o   = ptr_q;
    assign chain_read_req   = req_q;
  end else begin : g_chain_direct
    assign chain_rd_valid_o = chain_read;
    assign chain_rd_ptr_o   = req_ptr_i[gnt_idx];
    assign chain_read_req   = gnt_idx;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_pending_q <= 1'b0;
      chain_req_q     <= '0;
    end else begin
      chain_pending_q <= chain_rd_valid_o;
      chain_req_q     <= chain_read_req;
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      chain_valid_o[r] = chain_pending_q && (chain_req_q == REQ_W'(r));
    end
  end

  assign chain_next_o = chain_rd_data_i.next;

  // read register
  assign accept = rd_valid_q && rd_ready_i;

  // The chain entry of the cell arrives in the cycle of rd_fresh_q, which rd_early_q announces a
  // cycle ahead when the chain read is registered.
  assign budget = rd_fresh_q ? chain_rd_data_i.budget : rd_budget_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q    <= 1'b0;
      rd_ptr_q      <= '0;
      rd_req_q      <= '0;
      rd_lossless_q <= 1'b0;
      rd_last_q     <= 1'b0;
      rd_acct_q     <= '0;
      rd_mcast_q    <= 1'b0;
      rd_members_q  <= '0;
      rd_budget_q   <= BUDGET_NONE;
      rd_fresh_q    <= 1'b0;
      rd_early_q    <= 1'b0;
    end else if (gnt_valid) begin
      rd_valid_q    <= 1'b1;
      rd_ptr_q      <= req_ptr_i[gnt_idx];
      rd_req_q      <= gnt_idx;
      rd_lossless_q <= req_lossless_i[gnt_idx];
      rd_last_q     <= req_last_i[gnt_idx];
      rd_acct_q     <= req_acct_i[gnt_idx];
      rd_mcast_q    <= req_mcast_i[gnt_idx];
      rd_members_q  <= req_members_i[gnt_idx];
      rd_budget_q   <= req_last_budget_i[gnt_idx];
      rd_fresh_q    <= !CHAIN_STAGE && !req_last_i[gnt_idx];
      rd_early_q    <= CHAIN_STAGE && !req_last_i[gnt_idx];
    end else begin
      if (accept) begin
        rd_valid_q <= 1'b0;
      end
      rd_budget_q <= budget;
      rd_fresh_q  <= rd_early_q;
      rd_early_q  <= 1'b0;
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_ptr_o = rd_ptr_q;
  assign rd_lossless_o = rd_lossless_q;
  assign rd_port = req_port(rd_req_q);
  assign rd_tag_o = lub_port_t'(PORT_BASE + 32'(rd_port));

  // accepted read on its way to the release report
  logic                      rel_take;
  lub_release_t              rel_next;
  logic         [NUM_RU-1:0] rel_next_members;
  logic         [ OUT_W-1:0] rel_next_port;
  logic                      rel_waiting;
  logic         [ OUT_W-1:0] rel_waiting_port;

  // With the chain read registered, a read can be accepted before the chain entry that holds its
  // budget arrives. Every accepted read then waits a cycle, so that the reports keep their order.
  if (CHAIN_STAGE) begin : g_rel_stage
    logic                      wait_q;
    logic                      chain_q;
    lub_release_t              rel_q;
    logic         [NUM_RU-1:0] members_q;
    logic         [ OUT_W-1:0] port_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q    <= 1'b0;
        chain_q   <= 1'b0;
        rel_q     <= '0;
        members_q <= '0;
        port_q    <= '0;
      end else begin
        wait_q <= accept;
        if (accept) begin
          chain_q      <= rd_early_q;
          port_q       <= rd_port;
          rel_q.ptr    <= rd_ptr_q;
          rel_q.budget <= budget;
          rel_q.acct   <= rd_acct_q;
          rel_q.mcast  <= rd_mcast_q;
          rel_q.last   <= rd_last_q;
          members_q    <= rd_members_q;
        end
      end
    end

    always_comb begin
      rel_next = rel_q;
      if (chain_q) begin
        rel_next.budget = chain_rd_data_i.budget;
      end
    end

    assign rel_take = wait_q;
    assign rel_next_members = members_q;
    assign rel_next_port = port_q;
    assign rel_waiting = wait_q;
    assign rel_waiting_port = port_q;

    `LUB_ASSERT(ChainBudgetDue, wait_q && chain_q |-> chain_pending_q && !rel_q.last)
  end else begin : g_rel_direct
    always_comb begin
      rel_next.ptr    = rd_ptr_q;
      rel_next.budget = budget;
      rel_next.acct   = rd_acct_q;
      rel_next.mcast  = rd_mcast_q;
      rel_next.last   = rd_last_q;
    end

    assign rel_take = accept;
    assign rel_next_members = rd_members_q;
    assign rel_next_port = rd_port;
    assign rel_waiting = 1'b0;
    assign rel_waiting_port = '0;
  end

  // release report of each accepted read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_o   <= 1'b0;
      rel_o         <= '0;
      rel_members_o <= '0;
      rel_port_q    <= '0;
    end else begin
      rel_valid_o <= rel_take;
      if (rel_take) begin
        rel_port_q    <= rel_next_port;
        rel_o         <= rel_next;
        rel_members_o <= rel_next_members;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_OUT; p++) begin
      reading_o[p] = (rd_valid_q && (rd_port == OUT_W'(p))) || (rel_valid_o && (rel_port_q == OUT_W'(
          p))) || (rel_waiting && (rel_waiting_port == OUT_W'(p)));
    end
  end

  // The read data carries only its port. The reads of a direction return in order, so the stream
  // of each accepted read is kept here in the same order.
  assign rdata_port = OUT_W'(rdata_tag_i - lub_port_t'(PORT_BASE));

  if (PREEMPT_EN) begin : g_streams
    logic [STREAM_W+OUT_W-1:0] flight_head;
    logic                      flight_empty;
    logic                      flight_full;

    lub_fifo #(
        .DEPTH(MAX_IN_FLIGHT + 1),
        .WIDTH(STREAM_W + OUT_W)
    ) u_flight (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .push_i     (accept),
        .push_data_i({req_stream(rd_req_q), rd_port}),
        .full_o     (flight_full),
        .pop_i      (rdata_valid_i),
        .pop_data_o (flight_head),
        .empty_o    (flight_empty),
        /* verilator lint_off PINCONNECTEMPTY */
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign rdata_stream = flight_head[STREAM_W+OUT_W-1:OUT_W];

    `LUB_ASSERT(FlightNoPushWhenFull, accept |-> !flight_full)
    `LUB_ASSERT(FlightNoPopWhenEmpty, rdata_valid_i |-> !flight_empty)
    `LUB_ASSERT(FlightPortMatchesTag, rdata_valid_i |-> (flight_head[OUT_W-1:0] == rdata_port))
  end else begin : g_express
    assign rdata_stream = '0;
  end

  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      cell_valid_o[r] = rdata_valid_i && (rdata_port == req_port(REQ_W'(r))) &&
          (rdata_stream == req_stream(REQ_W'(r)));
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
                                     ({rd_ptr_q, rd_req_q, rd_lossless_q}))
  `LUB_ASSERT(OneGrant, $onehot0(gnt))
  `LUB_ASSERT(OneChainResult, $onehot0(chain_valid_o))
  `LUB_ASSERT(OneCellReadPerCycle, $onehot0(cell_valid_o))
  `LUB_ASSERT(LosslessFirst,
              gnt_valid && !(req_lossless_i[gnt_idx] && express[gnt_idx]) |-> (lossless_req == '0))
  `LUB_ASSERT(GrantOnRequest, (gnt & ~req_valid_i) == '0)
  `LUB_ASSERT(DataWasRead, rdata_valid_i |-> (in_flight_q != '0))
  `LUB_ASSERT(InFlightBounded, 32'(in_flight_q) <= MAX_IN_FLIGHT)
  `LUB_ASSERT(DataTagIsPort, rdata_valid_i |-> (32'(rdata_tag_i) - PORT_BASE < NUM_OUT))

endmodule
