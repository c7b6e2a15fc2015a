`include "lub_assert.svh"

module lub_tx_selq
  import lub_pkg::*;
#(
    parameter  int unsigned DEPTH   = 2,
    parameter  int unsigned BEATS_W = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // selected frames of one queue in
    input  logic                          push_i,
    input  lub_frame_t                    push_frame_i,
    input  logic                          push_strict_i,
    input  lub_stream_e                   push_stream_i,
    input  logic        [    BEATS_W-1:0] push_beats_i,
    output logic                          full_o,
    // flush of the queue
    input  logic                          mark_i,
    // oldest frame, started or returned
    output logic                          head_valid_o,
    output lub_frame_t                    head_frame_o,
    output logic                          head_strict_o,
    output logic                          head_marked_o,
    output lub_stream_e                   head_stream_o,
    input  logic                          pop_i,
    // beats and streams of the frames held
    output logic        [      BEATS_W:0] beats_o,
    output logic        [NUM_STREAMS-1:0] streams_o
);

  lub_frame_t [DEPTH-1:0] frame_q;
  lub_frame_t [DEPTH-1:0] frame_d;
  logic [DEPTH-1:0][BEATS_W-1:0] beats_q;
  logic [DEPTH-1:0][BEATS_W-1:0] beats_d;
  logic [DEPTH-1:0] strict_q;
  logic [DEPTH-1:0] strict_d;
  logic [DEPTH-1:0] marked_q;
  logic [DEPTH-1:0] marked_d;
  lub_stream_e [DEPTH-1:0] stream_q;
  lub_stream_e [DEPTH-1:0] stream_d;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic [COUNT_W-1:0] kept;

  // entry 0 is the head, so that the head is a register for the start path; a pop shifts the
  // others down
  always_comb begin
    frame_d  = frame_q;
    beats_d  = beats_q;
    strict_d = strict_q;
    marked_d = marked_q;
    stream_d = stream_q;
    if (pop_i) begin
      for (int i = 0; i < DEPTH - 1; i++) begin
        frame_d[i]  = frame_q[i+1];
        beats_d[i]  = beats_q[i+1];
        strict_d[i] = strict_q[i+1];
        marked_d[i] = marked_q[i+1];
        stream_d[i] = stream_q[i+1];
      end
      marked_d[DEPTH-1] = 1'b0;
    end

    kept = count_q - COUNT_W'(pop_i);
    if (push_i) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (kept == COUNT_W'(i)) begin
          frame_d[i]  = push_frame_i;
          beats_d[i]  = push_beats_i;
          strict_d[i] = push_strict_i;
          stream_d[i] = push_stream_i;
          marked_d[i] = 1'b0;
        end
      end
    end
    count_d = kept + COUNT_W'(push_i);

    // a frame pushed in the flush cycle was popped from the queue before the flush
    if (mark_i) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (COUNT_W'(i) < count_d) begin
          marked_d[i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    frame_q <= frame_d;
    beats_q <= beats_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strict_q <= '0;
      marked_q <= '0;
      stream_q <= {DEPTH{STREAM_EXPRESS}};
      count_q  <= '0;
    end else begin
      strict_q <= strict_d;
      marked_q <= marked_d;
      stream_q <= stream_d;
      count_q  <= count_d;
    end
  end

  assign full_o = (32'(count_q) == DEPTH);
  assign head_valid_o = (count_q != '0);
  assign head_frame_o = frame_q[0];
  assign head_strict_o = strict_q[0];
  assign head_marked_o = marked_q[0];
  assign head_stream_o = stream_q[0];

  // summed from the entries, so that no adder follows a push
  always_comb begin
    beats_o = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (COUNT_W'(i) < count_q) begin
        beats_o = beats_o + (BEATS_W + 1)'(beats_q[i]);
      end
    end
  end

  always_comb begin
    streams_o = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (COUNT_W'(i) < count_q) begin
        streams_o[stream_q[i]] = 1'b1;
      end
    end
  end

  `LUB_ASSERT(NoPushWhenFull, push_i |-> !full_o)
  `LUB_ASSERT(OneStreamHeld, streams_o != '1)
  `LUB_ASSERT(StrictOnExpress, push_i && push_strict_i |-> (push_stream_i == STREAM_EXPRESS))
  `LUB_ASSERT(NoPopWhenEmpty, pop_i |-> head_valid_o)
  `LUB_ASSERT(CountInRange, 32'(count_q) <= DEPTH)

endmodule
