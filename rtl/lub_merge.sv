`include "lub_assert.svh"

module lub_merge
  import lub_pkg::*;
#(
    parameter int unsigned NUM_IN = NUM_RU,
    parameter int unsigned FIFO_DEPTH = 4,
    localparam int unsigned IDX_W = (NUM_IN > 1) ? $clog2(NUM_IN) : 1,
    localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic      [NUM_IN-1:0] in_valid_i,
    input  lub_cell_t [NUM_IN-1:0] in_cell_i,
    output logic      [NUM_IN-1:0] in_ready_o,
    output logic                   out_valid_o,
    output lub_cell_t              out_cell_o,
    input  logic                   out_ready_i
);

  logic [NUM_IN-1:0] fifo_full;
  logic [NUM_IN-1:0] fifo_empty;
  logic [NUM_IN-1:0] fifo_pop;
  lub_cell_t [NUM_IN-1:0] fifo_head;
  logic [NUM_IN-1:0][COUNT_W-1:0] fifo_count;
  logic [NUM_IN-1:0] grant;
  logic [IDX_W-1:0] grant_idx;
  logic grant_valid;
  logic advance;
  logic out_valid_q;
  lub_cell_t out_cell_q;

  // per-port cell fifos
  // data and header are kept apart so that each array stays within the 4,096 bits past which
  // arrays go to RAM macros, and four data words are exactly that
  for (genvar p = 0; p < NUM_IN; p++) begin : g_port
    logic push;
    logic hdr_full;
    logic hdr_empty;
    logic [COUNT_W-1:0] hdr_count;

    assign push = in_valid_i[p] && !fifo_full[p];

    lub_fifo #(
        .DEPTH(FIFO_DEPTH),
        .WIDTH(CELL_W)
    ) u_data_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .push_i     (push),
        .push_data_i(in_cell_i[p].data),
        .full_o     (fifo_full[p]),
        .pop_i      (fifo_pop[p]),
        .pop_data_o (fifo_head[p].data),
        .empty_o    (fifo_empty[p]),
        .count_o    (fifo_count[p])
    );

    lub_fifo #(
        .DEPTH(FIFO_DEPTH),
        .WIDTH($bits(lub_cell_hdr_t))
    ) u_hdr_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .push_i     (push),
        .push_data_i(in_cell_i[p].hdr),
        .full_o     (hdr_full),
        .pop_i      (fifo_pop[p]),
        .pop_data_o (fifo_head[p].hdr),
        .empty_o    (hdr_empty),
        .count_o    (hdr_count)
    );

    assign in_ready_o[p] = !fifo_full[p];

    `LUB_ASSERT(
        HdrFifoInStep,
        hdr_count == fifo_count[p] && hdr_full == fifo_full[p] && hdr_empty == fifo_empty[p])
  end

  // one cell per cycle by round robin
  assign advance = !out_valid_q || out_ready_i;

  lub_rr_arb #(
      .N(NUM_IN)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (~fifo_empty),
      .advance_i  (advance),
      .gnt_o      (grant),
      .gnt_idx_o  (grant_idx),
      .gnt_valid_o(grant_valid)
  );

  assign fifo_pop = advance ? grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (advance) begin
      out_valid_q <= grant_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && grant_valid) begin
      out_cell_q <= fifo_head[grant_idx];
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_cell_o  = out_cell_q;

  `LUB_ASSERT(OutHeldUntilTaken, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_cell_o))
  `LUB_ASSERT(GrantHasCell, grant_valid |-> fifo_count[grant_idx] != '0)

  // a port fifo that fills means the depth misses the line-rate merge delay
  for (genvar p = 0; p < NUM_IN; p++) begin : g_cover
    `LUB_COVER(FifoFull, 32'(fifo_count[p]) == FIFO_DEPTH)
  end

endmodule
