`include "lub_assert.svh"

module lub_recfg_flush
  import lub_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic       [NUM_QUEUES-1:0]       queue_enable_i,
    input  logic       [ NUM_PORTS-1:0]       port_enable_i,
    input  logic       [NUM_QUEUES-1:0][15:0] enq_frames_i,
    input  logic       [NUM_QUEUES-1:0][15:0] deq_frames_i,
    output logic       [  NUM_DIRS-1:0]       flush_valid_o,
    output lub_queue_t [  NUM_DIRS-1:0]       flush_queue_o,
    input  logic       [  NUM_DIRS-1:0]       flush_ready_i,
    input  logic       [  NUM_DIRS-1:0]       walker_idle_i,
    input  logic       [ NUM_PORTS-1:0]       egress_open_i,
    input  logic                              hold_wait_i,
    output logic                              quiet_o
);

  // the frame counts of a flushed queue settle a few cycles after the flush is taken
  localparam int unsigned HOLDOFF_CYCLES = 3;
  localparam int unsigned QUIET_CYCLES = 4;
  localparam int unsigned WAIT_W = 3;

  logic [NUM_QUEUES-1:0] pending;
  logic [NUM_DIRS-1:0] busy;
  logic open_wait;
  logic [WAIT_W-1:0] quiet_q;

  // queues that are disabled, or whose port is, and still hold a frame
  always_comb begin
    for (int q = 0; q < int'(NUM_QUEUES); q++) begin
      pending[q] = (!queue_enable_i[q] || !port_enable_i[q/NUM_PRIOS])
                   && (enq_frames_i[q] != deq_frames_i[q]);
    end
  end

  for (genvar d = 0; d < NUM_DIRS; d++) begin : g_dir
    localparam int unsigned BASE = (d == DIR_UL) ? NUM_DL_QUEUES : 0;
    localparam int unsigned COUNT = (d == DIR_UL) ? NUM_UL_QUEUES : NUM_DL_QUEUES;
    localparam int unsigned IDX_W = $clog2(COUNT);

    logic [COUNT-1:0] gnt;
    logic [IDX_W-1:0] gnt_idx;
    logic gnt_valid;
    logic load;
    logic valid_q;
    lub_queue_t queue_q;
    logic [WAIT_W-1:0] holdoff_q;

    assign load = !valid_q && (holdoff_q == '0) && gnt_valid;

    lub_rr_arb #(
        .N(COUNT)
    ) u_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (pending[BASE+:COUNT]),
        .advance_i  (load),
        .gnt_o      (gnt),
        .gnt_idx_o  (gnt_idx),
        .gnt_valid_o(gnt_valid)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q   <= 1'b0;
        queue_q   <= '0;
        holdoff_q <= '0;
      end else begin
        if (valid_q && flush_ready_i[d]) begin
          valid_q   <= 1'b0;
          holdoff_q <= WAIT_W'(HOLDOFF_CYCLES);
        end else if (load) begin
          valid_q <= 1'b1;
          queue_q <= lub_queue_t'(BASE) + lub_queue_t'(gnt_idx);
        end else if (holdoff_q != '0) begin
          holdoff_q <= holdoff_q - 1'b1;
        end
      end
    end

    assign flush_valid_o[d] = valid_q;
    assign flush_queue_o[d] = queue_q;
    assign busy[d] = valid_q || (holdoff_q != '0) || gnt_valid || !walker_idle_i[d];

    /* verilator lint_off UNUSEDSIGNAL */
    // the index alone names the queue
    logic unused_gnt;
    assign unused_gnt = ^gnt;
    /* verilator lint_on UNUSEDSIGNAL */

    // stated on the ports, because Verilator keeps one $past of queue_q for both copies of
    // this block and so compares the downlink queue with the uplink one
    `LUB_ASSERT(
        FlushHeld,
        flush_valid_o[d] && !flush_ready_i[d] |=> flush_valid_o[d] && $stable(flush_queue_o[d]))
    `LUB_ASSERT(FlushInDirection, valid_q |-> 32'(queue_q) - BASE < COUNT)
  end

  // a disabled port still reading the cells of a frame it started, on either stream
  assign open_wait = (egress_open_i & ~port_enable_i) != '0;

  // flushes and the walks behind them have finished, no disabled port has a frame open, and no
  // hold is left to append frames to a flushed queue; the quiet cycles after the last such hold
  // cover the count of its append
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (busy != '0 || open_wait || hold_wait_i) begin
      quiet_q <= '0;
    end else if (quiet_q != WAIT_W'(QUIET_CYCLES)) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  assign quiet_o = (quiet_q == WAIT_W'(QUIET_CYCLES));

endmodule
