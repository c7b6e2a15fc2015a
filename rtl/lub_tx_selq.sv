`include "lub_assert.svh"

module lub_tx_selq
  import lub_pkg::*;
#(
    parameter  int unsigned DEPTH   = 2,
    parameter  int unsigned BEATS_W = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned IDX_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // selected frames of one queue in
    input  logic                     push_i,
    input  lub_frame_t               push_frame_i,
    input  logic                     push_strict_i,
    input  logic       [BEATS_W-1:0] push_beats_i,
    output logic                     full_o,
    // flush of the queue
    input  logic                     mark_i,
    // oldest frame, started or returned
    output logic                     head_valid_o,
    output lub_frame_t               head_frame_o,
    output logic                     head_strict_o,
    output logic                     head_marked_o,
    input  logic                     pop_i,
    // beats of the frames held
    output logic       [  BEATS_W:0] beats_o
);

  typedef logic [IDX_W-1:0] idx_t;

  // a ring, so that a pop moves no frame and the start path does not fan out into the entries
  lub_frame_t [DEPTH-1:0] frame_q;
  logic [DEPTH-1:0][BEATS_W-1:0] beats_q;
  logic [DEPTH-1:0] strict_q;
  logic [DEPTH-1:0] marked_q;
  logic [DEPTH-1:0] marked_d;
  logic [DEPTH-1:0] held;
  logic [DEPTH-1:0] held_d;
  idx_t rd_q;
  idx_t rd_d;
  idx_t tail;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;

  function automatic logic [DEPTH-1:0] slots_held(idx_t first, logic [COUNT_W-1:0] count);
    logic [DEPTH-1:0] slots;
    for (int i = 0; i < DEPTH; i++) begin
      slots[i] = (32'(idx_t'(IDX_W'(i) - first)) < 32'(count));
    end
    return slots;
  endfunction

  assign tail = rd_q + idx_t'(count_q);
  assign rd_d = rd_q + idx_t'(pop_i);
  assign count_d = count_q - COUNT_W'(pop_i) + COUNT_W'(push_i);
  assign held = slots_held(rd_q, count_q);
  assign held_d = slots_held(rd_d, count_d);

  // a frame pushed in the flush cycle was popped from the queue before the flush
  always_comb begin
    marked_d = marked_q;
    if (push_i) begin
      marked_d[tail] = 1'b0;
    end
    if (mark_i) begin
      marked_d = marked_d | held_d;
    end
    marked_d = marked_d & held_d;
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      frame_q[tail] <= push_frame_i;
      beats_q[tail] <= push_beats_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strict_q <= '0;
      marked_q <= '0;
      rd_q     <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        strict_q[tail] <= push_strict_i;
      end
      marked_q <= marked_d;
      rd_q     <= rd_d;
      count_q  <= count_d;
    end
  end

  assign full_o = (32'(count_q) == DEPTH);
  assign head_valid_o = (count_q != '0);
  assign head_frame_o = frame_q[rd_q];
  assign head_strict_o = strict_q[rd_q];
  assign head_marked_o = marked_q[rd_q];

  // summed from the entries, so that no adder follows a push
  always_comb begin
    beats_o = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (held[i]) begin
        beats_o = beats_o + (BEATS_W + 1)'(beats_q[i]);
      end
    end
  end

  `LUB_ASSERT(NoPushWhenFull, push_i |-> !full_o)
  `LUB_ASSERT(NoPopWhenEmpty, pop_i |-> head_valid_o)
  `LUB_ASSERT(CountInRange, 32'(count_q) <= DEPTH)
  `LUB_ASSERT(MarksOnHeldEntries, (marked_q & ~held) == '0)

  if ((DEPTH < 2) || (DEPTH != (1 << IDX_W))) begin : g_bad_depth
    $error("DEPTH must be a power of two of at least 2");
  end

endmodule
