`include "lub_assert.svh"

module lub_sched
  import lub_pkg::*;
#(
    parameter bit SHAPER_EN  = 1'b1,
    parameter bit PREEMPT_EN = 1'b1
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // queues of this port
    input  logic           [  NUM_PRIOS-1:0]                  head_valid_i,
    input  logic           [  NUM_PRIOS-1:0][FRAME_LEN_W-1:0] head_len_i,
    input  logic           [  NUM_PRIOS-1:0][           15:0] queue_frames_i,
    // eligibility
    input  logic           [  NUM_PRIOS-1:0]                  pause_i,
    input  logic           [  NUM_PRIOS-1:0]                  queue_enable_i,
    input  logic                                              port_enable_i,
    // the ingress fields, the shaper fields in a build without shapers and the preemption
    // inputs in a build without preemption are not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lub_queue_cfg_t [  NUM_PRIOS-1:0]                  queue_cfg_i,
    input  lub_port_cfg_t                                     port_cfg_i,
    input  logic           [  NUM_PRIOS-1:0][NUM_STREAMS-1:0] queue_busy_i,
    input  logic           [NUM_STREAMS-1:0]                  lookahead_ok_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // selection to the read engine
    output logic                                              sel_valid_o,
    output logic           [     PRIO_W-1:0]                  sel_prio_o,
    output logic                                              sel_strict_o,
    output lub_stream_e                                       sel_stream_o,
    input  logic                                              sel_ready_i
);

  // the deficit stays above -2^FRAME_LEN_W and at most 2^QUANTUM_W - 1
  localparam int unsigned DEFICIT_W = QUANTUM_W + 2;
  localparam int unsigned COST_W = FRAME_LEN_W + 1;
  localparam int unsigned STREAMS = PREEMPT_EN ? NUM_STREAMS : 1;

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  logic     [NUM_PRIOS-1:0]                strict_cfg;
  logic     [NUM_PRIOS-1:0]                backlogged;
  logic     [NUM_PRIOS-1:0]                shaper_ok;
  logic     [NUM_PRIOS-1:0]                settled;
  logic     [NUM_PRIOS-1:0]                eligible;
  logic     [NUM_PRIOS-1:0]                strict_req;
  logic     [NUM_PRIOS-1:0]                drr_cand;
  logic     [NUM_PRIOS-1:0]                positive;
  logic     [NUM_PRIOS-1:0]                drr_credit;
  logic     [NUM_PRIOS-1:0]                stream_preempt;
  logic     [  STREAMS-1:0][NUM_PRIOS-1:0] on_stream;
  logic     [  STREAMS-1:0][NUM_PRIOS-1:0] drr_req;
  logic     [  STREAMS-1:0][NUM_PRIOS-1:0] drr_upper;
  logic     [  STREAMS-1:0][NUM_PRIOS-1:0] drr_pick;
  logic     [  STREAMS-1:0][   PRIO_W-1:0] drr_idx;
  logic     [  STREAMS-1:0]                drr_any;
  logic     [  STREAMS-1:0]                drr_go;
  logic     [  STREAMS-1:0]                take_drr;
  logic     [  STREAMS-1:0]                refill;
  logic     [   PRIO_W-1:0]                strict_idx;
  logic                                    strict_wait;
  logic                                    strict_any;
  logic                                    preempt_go;
  logic                                    take;
  logic     [NUM_PRIOS-1:0]                served;
  logic     [NUM_PRIOS-1:0]                refilled;
  deficit_t [NUM_PRIOS-1:0]                deficit_q;
  deficit_t [NUM_PRIOS-1:0]                deficit_d;
  logic     [  STREAMS-1:0][   PRIO_W-1:0] rr_q;

  function automatic logic [NUM_PRIOS-1:0] lowest(logic [NUM_PRIOS-1:0] vec);
    return vec & (~vec + 1'b1);
  endfunction

  // eligibility on frames held, since a head is briefly invalid after a pop
  always_comb begin
    for (int q = 0; q < NUM_PRIOS; q++) begin
      strict_cfg[q] = queue_cfg_i[q].strict;
      backlogged[q] = (queue_frames_i[q] != '0) || head_valid_i[q];
      positive[q]   = !deficit_q[q][DEFICIT_W-1] && (deficit_q[q] != '0);
    end
  end

  // current stream of each queue
  if (PREEMPT_EN) begin : g_preempt
    logic [NUM_PRIOS-1:0] preempt_cfg;
    logic [NUM_PRIOS-1:0] busy;
    logic [NUM_PRIOS-1:0] taken_q;
    logic [NUM_PRIOS-1:0] stream_q;
    logic [NUM_PRIOS-1:0] stream_d;

    // The busy bits are registered in the read engine and rise two cycles after a selection, so
    // the queue taken in the cycle before counts as busy as well.
    always_comb begin
      for (int q = 0; q < NUM_PRIOS; q++) begin
        preempt_cfg[q] = port_cfg_i.preempt_active && port_cfg_i.preempt_mask[q] && !strict_cfg[q];
        busy[q] = queue_busy_i[q][stream_q[q]] || taken_q[q];
        stream_d[q] = busy[q] ? stream_q[q] : preempt_cfg[q];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stream_q <= '0;
        taken_q  <= '0;
      end else begin
        stream_q <= stream_d;
        for (int q = 0; q < NUM_PRIOS; q++) begin
          taken_q[q] <= take && (sel_prio_o == PRIO_W'(q));
        end
      end
    end

    assign stream_preempt = stream_q;
    assign settled = ~(stream_q ^ preempt_cfg);

    for (genvar q = 0; q < NUM_PRIOS; q++) begin : g_rule
      `LUB_ASSERT(OneStreamBusy,
                  !(queue_busy_i[q][STREAM_EXPRESS] && queue_busy_i[q][STREAM_PREEMPT]))
      `LUB_ASSERT(StreamKeptWhileBusy, queue_busy_i[q][stream_q[q]] |=> $stable(stream_q[q]))
      `LUB_ASSERT(StreamKeptAfterSelection, taken_q[q] |-> (stream_d[q] == stream_q[q]))
    end
  end else begin : g_express
    assign stream_preempt = '0;
    assign settled = '1;
  end

  for (genvar s = 0; s < STREAMS; s++) begin : g_on_stream
    assign on_stream[s] = (s == int'(STREAM_PREEMPT)) ? stream_preempt : ~stream_preempt;
  end

  assign eligible = backlogged & ~pause_i & queue_enable_i & {NUM_PRIOS{port_enable_i}} & shaper_ok
      & settled;
  assign strict_req = eligible & strict_cfg;
  assign drr_cand = eligible & ~strict_cfg;
  assign drr_credit = drr_cand & positive;

  // strict priority, highest first
  always_comb begin
    strict_idx = '0;
    for (int q = 0; q < NUM_PRIOS; q++) begin
      if (strict_req[q]) begin
        strict_idx = PRIO_W'(q);
      end
    end
  end

  // a strict queue without its head holds the port for that cycle
  assign strict_wait = (strict_req != '0);
  assign strict_any  = strict_wait && head_valid_i[strict_idx];

  // deficit round robin per stream, the last served queue first while its deficit lasts
  for (genvar s = 0; s < STREAMS; s++) begin : g_drr
    assign drr_req[s] = drr_credit & head_valid_i & on_stream[s] & {NUM_PRIOS{!strict_wait}};

    assign drr_upper[s] = drr_req[s] & ~((NUM_PRIOS'(1) << rr_q[s]) - 1'b1);
    assign drr_pick[s]  = (drr_upper[s] != '0) ? lowest(drr_upper[s]) : lowest(drr_req[s]);
    assign drr_any[s]   = (drr_req[s] != '0);
    assign refill[s]    = ((drr_cand & on_stream[s]) != '0) && ((drr_credit & on_stream[s]) == '0);

    always_comb begin
      drr_idx[s] = '0;
      for (int q = 0; q < NUM_PRIOS; q++) begin
        if (drr_pick[s][q]) begin
          drr_idx[s] = PRIO_W'(q);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rr_q[s] <= '0;
      end else if (take_drr[s]) begin
        rr_q[s] <= drr_idx[s];
      end
    end
  end

  // selection, strict first, then express and preemptable round robin
  assign drr_go[STREAM_EXPRESS] = drr_any[STREAM_EXPRESS] && lookahead_ok_i[STREAM_EXPRESS];

  if (PREEMPT_EN) begin : g_preempt_go
    assign drr_go[STREAM_PREEMPT] = drr_any[STREAM_PREEMPT] && lookahead_ok_i[STREAM_PREEMPT]
        && !drr_go[STREAM_EXPRESS];
    assign preempt_go = drr_go[STREAM_PREEMPT];
  end else begin : g_no_preempt_go
    assign preempt_go = 1'b0;
  end

  assign sel_valid_o  = strict_any || (drr_go != '0);
  assign sel_strict_o = strict_wait;
  assign sel_stream_o = preempt_go ? STREAM_PREEMPT : STREAM_EXPRESS;

  if (PREEMPT_EN) begin : g_prio
    assign sel_prio_o = strict_wait ? strict_idx :
        preempt_go ? drr_idx[STREAM_PREEMPT] : drr_idx[STREAM_EXPRESS];
  end else begin : g_prio_express
    assign sel_prio_o = strict_wait ? strict_idx : drr_idx[STREAM_EXPRESS];
  end

  assign take = sel_valid_o && sel_ready_i;
  assign take_drr = {STREAMS{take}} & drr_go;

  // deficits; an idle or strict queue keeps none
  always_comb begin
    served   = '0;
    refilled = '0;
    for (int s = 0; s < STREAMS; s++) begin
      served   = served | (drr_pick[s] & {NUM_PRIOS{take_drr[s]}});
      refilled = refilled | (on_stream[s] & {NUM_PRIOS{refill[s]}});
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_PRIOS; q++) begin
      deficit_d[q] = deficit_q[q];
      if (!backlogged[q] || strict_cfg[q]) begin
        deficit_d[q] = '0;
      end else if (served[q]) begin
        deficit_d[q] = deficit_q[q] - deficit_t'({1'b0, head_len_i[q]});
      end else if (refilled[q] && !positive[q]) begin
        deficit_d[q] = deficit_q[q] + deficit_t'({1'b0, queue_cfg_i[q].quantum});
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q <= '0;
    end else begin
      deficit_q <= deficit_d;
    end
  end

  // shapers
  if (SHAPER_EN) begin : g_shaper
    logic [NUM_PRIOS-1:0] queue_negative;
    logic                 port_negative;
    logic                 port_charge_q;
    logic [   COST_W-1:0] port_cost_q;

    for (genvar q = 0; q < NUM_PRIOS; q++) begin : g_queue
      logic [COST_W-1:0] cost;

      assign cost = COST_W'(head_len_i[q]) + COST_W'(port_cfg_i.wire_overhead);

      lub_sched_shaper #(
          .COST_W(COST_W)
      ) u_bucket (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .rate_i    (queue_cfg_i[q].shaper_rate),
          .burst_i   (queue_cfg_i[q].shaper_burst),
          .charge_i  (take && (sel_prio_o == PRIO_W'(q))),
          .cost_i    (cost),
          .negative_o(queue_negative[q])
      );
    end

    // the port bucket is charged one cycle late to keep the selection out of its adder
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_charge_q <= 1'b0;
        port_cost_q   <= '0;
      end else begin
        port_charge_q <= take;
        port_cost_q   <= COST_W'(head_len_i[sel_prio_o]) + COST_W'(port_cfg_i.wire_overhead);
      end
    end

    lub_sched_shaper #(
        .COST_W(COST_W)
    ) u_port_bucket (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .rate_i    (port_cfg_i.shaper_rate),
        .burst_i   (port_cfg_i.shaper_burst),
        .charge_i  (port_charge_q),
        .cost_i    (port_cost_q),
        .negative_o(port_negative)
    );

    assign shaper_ok = ~queue_negative & {NUM_PRIOS{!port_negative}};
  end else begin : g_no_shaper
    assign shaper_ok = '1;
  end

  // selection checks
  `LUB_ASSERT(ReadyOnlyWhenValid, sel_ready_i |-> sel_valid_o)
  `LUB_ASSERT(SelectionHasHead, sel_valid_o |-> head_valid_i[sel_prio_o])
  `LUB_ASSERT(SelectionEligible, sel_valid_o |-> eligible[sel_prio_o])
  `LUB_ASSERT(SelectionNotPaused, sel_valid_o |-> !pause_i[sel_prio_o])
  `LUB_ASSERT(SelectionOnOwnStream, sel_valid_o |-> (stream_preempt[sel_prio_o] == sel_stream_o))
  `LUB_ASSERT(StrictMatchesConfig, sel_valid_o |-> (sel_strict_o == strict_cfg[sel_prio_o]))
  `LUB_ASSERT(StrictOnExpress, sel_valid_o && sel_strict_o |-> (sel_stream_o == STREAM_EXPRESS))
  `LUB_ASSERT(StrictIsHighest, sel_valid_o && sel_strict_o |-> (strict_req >> sel_prio_o) == 1)
  `LUB_ASSERT(LowerClassGated,
              sel_valid_o && !sel_strict_o |-> lookahead_ok_i[sel_stream_o] && positive[sel_prio_o])
  `LUB_ASSERT(NoSlipBehindStrict, sel_valid_o && !sel_strict_o |-> (strict_req == '0))
  `LUB_ASSERT(StrictWaitsForHead, strict_wait && !head_valid_i[strict_idx] |-> !sel_valid_o)
  `LUB_ASSERT(RefillOnlyWhenSpent, (refill & take_drr) == '0)
  `LUB_ASSERT_KNOWN(SelectionKnown, {sel_valid_o, sel_prio_o, sel_strict_o, sel_stream_o})

  for (genvar q = 0; q < NUM_PRIOS; q++) begin : g_bound
    `LUB_ASSERT(DeficitBounded,
                (deficit_q[q] <= deficit_t'(2 ** QUANTUM_W - 1))
                                && (deficit_q[q] > -deficit_t'(2 ** FRAME_LEN_W)))
    `LUB_ASSERT(IdleQueueNoDeficit, !backlogged[q] |=> (deficit_q[q] == '0))
  end

endmodule
