`include "lub_assert.svh"

module lub_csr_counters
  import lub_pkg::*;
  import lub_csr_pkg::*;
#(
    parameter bit PREEMPT_EN = 1'b1
) (
    input  logic                                                              clk_i,
    input  logic                                                              rst_ni,
    output logic                                                              init_done_o,
    // events
    input  logic           [ NUM_PORTS-1:0]                                   rx_eof_i,
    input  lub_rx_status_e [ NUM_PORTS-1:0]                                   rx_status_i,
    input  logic           [ NUM_PORTS-1:0][FRAME_LEN_W-1:0]                  rx_len_i,
    input  logic           [  NUM_DIRS-1:0]                                   done_valid_i,
    input  lub_port_t      [  NUM_DIRS-1:0]                                   done_port_i,
    input  lub_queue_t     [  NUM_DIRS-1:0]                                   done_queue_i,
    input  logic           [  NUM_DIRS-1:0]                                   done_queue_valid_i,
    input  logic           [  NUM_DIRS-1:0]                                   done_drop_i,
    input  logic           [  NUM_DIRS-1:0][FRAME_LEN_W-1:0]                  done_len_i,
    input  logic           [ NUM_PORTS-1:0][NUM_STREAMS-1:0]                  txf_valid_i,
    input  logic           [ NUM_PORTS-1:0][NUM_STREAMS-1:0][FRAME_LEN_W-1:0] txf_len_i,
    input  logic           [NUM_QUEUES-1:0][           15:0]                  enq_frames_i,
    input  logic           [NUM_QUEUES-1:0][           15:0]                  deq_frames_i,
    // reads
    input  logic                                                              req_valid_i,
    input  csr_bank_e                                                         req_bank_i,
    input  logic           [   ENTRY_W-1:0]                                   req_entry_i,
    output logic                                                              rsp_valid_o,
    output logic           [ COUNTER_W-1:0]                                   rsp_data_o
);

  localparam int unsigned PORT_FRAME_KINDS = 4;
  localparam int unsigned PORT_BYTE_KINDS = 2;
  localparam int unsigned PORT_FRAME_ENTRIES = NUM_PORTS * PORT_FRAME_KINDS;
  localparam int unsigned PORT_BYTE_ENTRIES = NUM_PORTS * PORT_BYTE_KINDS;
  localparam int unsigned PREEMPT_KINDS = 2;
  localparam int unsigned PREEMPT_ENTRIES = NUM_PORTS * PREEMPT_KINDS;
  localparam int unsigned MIRROR_ENTRIES = 2 * NUM_QUEUES;
  localparam int unsigned FRAME_INC_W = 2;
  localparam int unsigned BYTE_INC_W = FRAME_LEN_W + 1;
  localparam int unsigned FRAME_ACC_W = 10;
  localparam int unsigned BYTE_ACC_W = 24;

  localparam int unsigned RX_FRAMES = 0;
  localparam int unsigned RX_ERRORS = 1;
  localparam int unsigned RX_DROPS = 2;
  localparam int unsigned TX_FRAMES = 3;
  localparam int unsigned RX_BYTES = 0;
  localparam int unsigned TX_BYTES = 1;
  localparam int unsigned TXP_FRAMES = 0;
  localparam int unsigned TXP_BYTES = 1;

  // increments per entry, registered from the events so that the decode of the queue and port
  // stays off the accumulator adders
  logic [PORT_FRAME_ENTRIES-1:0][FRAME_INC_W-1:0] port_frame_inc_d;
  logic [PORT_FRAME_ENTRIES-1:0][FRAME_INC_W-1:0] port_frame_inc_q;
  logic [PORT_BYTE_ENTRIES-1:0][BYTE_INC_W-1:0] port_byte_inc_d;
  logic [PORT_BYTE_ENTRIES-1:0][BYTE_INC_W-1:0] port_byte_inc_q;
  logic [NUM_QUEUES-1:0][FRAME_INC_W-1:0] queue_drop_inc_d;
  logic [NUM_QUEUES-1:0][FRAME_INC_W-1:0] queue_drop_inc_q;
  logic [NUM_QUEUES-1:0][BYTE_INC_W-1:0] queue_byte_inc_d;
  logic [NUM_QUEUES-1:0][BYTE_INC_W-1:0] queue_byte_inc_q;

  always_comb begin
    for (int p = 0; p < int'(NUM_PORTS); p++) begin
      port_frame_inc_d[PORT_FRAME_KINDS*p+RX_FRAMES] = FRAME_INC_W'(rx_eof_i[p]);
      port_frame_inc_d[PORT_FRAME_KINDS*p+RX_ERRORS] =
          FRAME_INC_W'(rx_eof_i[p] && (rx_status_i[p] != RX_OK));
      port_frame_inc_d[PORT_FRAME_KINDS*p+RX_DROPS] = '0;
      port_frame_inc_d[PORT_FRAME_KINDS*p+TX_FRAMES] = FRAME_INC_W'(txf_valid_i[p][STREAM_EXPRESS]);
      port_byte_inc_d[PORT_BYTE_KINDS*p+RX_BYTES] = rx_eof_i[p] ? BYTE_INC_W'(rx_len_i[p]) : '0;
      port_byte_inc_d[PORT_BYTE_KINDS*p+TX_BYTES] =
          txf_valid_i[p][STREAM_EXPRESS] ? BYTE_INC_W'(txf_len_i[p][STREAM_EXPRESS]) : '0;
      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        if (done_valid_i[d] && done_drop_i[d] && done_port_i[d] == lub_port_t'(p)) begin
          port_frame_inc_d[PORT_FRAME_KINDS*p+RX_DROPS] += FRAME_INC_W'(1);
        end
      end
    end
    for (int q = 0; q < int'(NUM_QUEUES); q++) begin
      queue_drop_inc_d[q] = '0;
      queue_byte_inc_d[q] = '0;
      for (int d = 0; d < int'(NUM_DIRS); d++) begin
        if (done_valid_i[d] && done_queue_valid_i[d] && done_queue_i[d] == lub_queue_t'(q)) begin
          if (done_drop_i[d]) begin
            queue_drop_inc_d[q] += FRAME_INC_W'(1);
          end else begin
            queue_byte_inc_d[q] += BYTE_INC_W'(done_len_i[d]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_frame_inc_q <= '0;
      port_byte_inc_q  <= '0;
      queue_drop_inc_q <= '0;
      queue_byte_inc_q <= '0;
    end else begin
      port_frame_inc_q <= port_frame_inc_d;
      port_byte_inc_q  <= port_byte_inc_d;
      queue_drop_inc_q <= queue_drop_inc_d;
      queue_byte_inc_q <= queue_byte_inc_d;
    end
  end

  // counter memories
  logic [COUNT_BANKS-1:0] bank_init_done;
  logic [COUNT_BANKS-1:0] bank_rsp_valid;
  logic [COUNT_BANKS-1:0][COUNTER_W-1:0] bank_rsp_data;

  function automatic logic request(csr_bank_e bank, logic valid, csr_bank_e which);
    return valid && (bank == which);
  endfunction

  lub_csr_count_bank #(
      .ENTRIES(PORT_FRAME_ENTRIES),
      .WIDTH  (COUNTER_W),
      .ACC_W  (FRAME_ACC_W),
      .INC_W  (FRAME_INC_W)
  ) u_port_frames (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_i      (port_frame_inc_q),
      .init_done_o(bank_init_done[BANK_PORT_FRAMES]),
      .req_valid_i(request(req_bank_i, req_valid_i, BANK_PORT_FRAMES)),
      .req_index_i($clog2(PORT_FRAME_ENTRIES)'(req_entry_i)),
      .req_clear_i(1'b0),
      .rsp_valid_o(bank_rsp_valid[BANK_PORT_FRAMES]),
      .rsp_data_o (bank_rsp_data[BANK_PORT_FRAMES])
  );

  lub_csr_count_bank #(
      .ENTRIES(PORT_BYTE_ENTRIES),
      .WIDTH  (COUNTER_W),
      .ACC_W  (BYTE_ACC_W),
      .INC_W  (BYTE_INC_W)
  ) u_port_bytes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_i      (port_byte_inc_q),
      .init_done_o(bank_init_done[BANK_PORT_BYTES]),
      .req_valid_i(request(req_bank_i, req_valid_i, BANK_PORT_BYTES)),
      .req_index_i($clog2(PORT_BYTE_ENTRIES)'(req_entry_i)),
      .req_clear_i(1'b0),
      .rsp_valid_o(bank_rsp_valid[BANK_PORT_BYTES]),
      .rsp_data_o (bank_rsp_data[BANK_PORT_BYTES])
  );

  lub_csr_count_bank #(
      .ENTRIES(NUM_QUEUES),
      .WIDTH  (COUNTER_W),
      .ACC_W  (FRAME_ACC_W),
      .INC_W  (FRAME_INC_W)
  ) u_queue_drops (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_i      (queue_drop_inc_q),
      .init_done_o(bank_init_done[BANK_QUEUE_DROPS]),
      .req_valid_i(request(req_bank_i, req_valid_i, BANK_QUEUE_DROPS)),
      .req_index_i($clog2(NUM_QUEUES)'(req_entry_i)),
      .req_clear_i(1'b0),
      .rsp_valid_o(bank_rsp_valid[BANK_QUEUE_DROPS]),
      .rsp_data_o (bank_rsp_data[BANK_QUEUE_DROPS])
  );

  lub_csr_count_bank #(
      .ENTRIES(NUM_QUEUES),
      .WIDTH  (COUNTER_W),
      .ACC_W  (BYTE_ACC_W),
      .INC_W  (BYTE_INC_W)
  ) u_queue_bytes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_i      (queue_byte_inc_q),
      .init_done_o(bank_init_done[BANK_QUEUE_BYTES]),
      .req_valid_i(request(req_bank_i, req_valid_i, BANK_QUEUE_BYTES)),
      .req_index_i($clog2(NUM_QUEUES)'(req_entry_i)),
      .req_clear_i(1'b0),
      .rsp_valid_o(bank_rsp_valid[BANK_QUEUE_BYTES]),
      .rsp_data_o (bank_rsp_data[BANK_QUEUE_BYTES])
  );

  // enqueue and dequeue counts extend the queue manager's own wrapping counts
  lub_csr_count_mirror #(
      .ENTRIES(MIRROR_ENTRIES),
      .WIDTH  (COUNTER_W),
      .LIVE_W (16)
  ) u_queue_frames (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .live_i     ({deq_frames_i, enq_frames_i}),
      .init_done_o(bank_init_done[BANK_QUEUE_FRAMES]),
      .req_valid_i(request(req_bank_i, req_valid_i, BANK_QUEUE_FRAMES)),
      .req_index_i($clog2(MIRROR_ENTRIES)'(req_entry_i)),
      .rsp_valid_o(bank_rsp_valid[BANK_QUEUE_FRAMES]),
      .rsp_data_o (bank_rsp_data[BANK_QUEUE_FRAMES])
  );

  // frames and bytes of the preemptable streams
  if (PREEMPT_EN) begin : g_preempt
    logic [PREEMPT_ENTRIES-1:0][BYTE_INC_W-1:0] preempt_inc_d;
    logic [PREEMPT_ENTRIES-1:0][BYTE_INC_W-1:0] preempt_inc_q;

    always_comb begin
      for (int p = 0; p < int'(NUM_PORTS); p++) begin
        preempt_inc_d[PREEMPT_KINDS*p+TXP_FRAMES] = BYTE_INC_W'(txf_valid_i[p][STREAM_PREEMPT]);
        preempt_inc_d[PREEMPT_KINDS*p+TXP_BYTES] =
            txf_valid_i[p][STREAM_PREEMPT] ? BYTE_INC_W'(txf_len_i[p][STREAM_PREEMPT]) : '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        preempt_inc_q <= '0;
      end else begin
        preempt_inc_q <= preempt_inc_d;
      end
    end

    lub_csr_count_bank #(
        .ENTRIES(PREEMPT_ENTRIES),
        .WIDTH  (COUNTER_W),
        .ACC_W  (BYTE_ACC_W),
        .INC_W  (BYTE_INC_W)
    ) u_preempt (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .inc_i      (preempt_inc_q),
        .init_done_o(bank_init_done[BANK_PREEMPT]),
        .req_valid_i(request(req_bank_i, req_valid_i, BANK_PREEMPT)),
        .req_index_i($clog2(PREEMPT_ENTRIES)'(req_entry_i)),
        .req_clear_i(1'b0),
        .rsp_valid_o(bank_rsp_valid[BANK_PREEMPT]),
        .rsp_data_o (bank_rsp_data[BANK_PREEMPT])
    );
  end else begin : g_no_preempt
    /* verilator lint_off UNUSEDSIGNAL */
    // without the preemptable streams their frame events go nowhere
    logic unused;
    assign unused = ^{txf_valid_i, txf_len_i};
    /* verilator lint_on UNUSEDSIGNAL */
    assign bank_init_done[BANK_PREEMPT] = 1'b1;
    assign bank_rsp_valid[BANK_PREEMPT] = 1'b0;
    assign bank_rsp_data[BANK_PREEMPT] = '0;

    `LUB_ASSERT(NoPreemptRequest, !(req_valid_i && req_bank_i == BANK_PREEMPT))
  end

  assign bank_init_done[BANK_HIST] = 1'b1;
  assign bank_rsp_valid[BANK_HIST] = 1'b0;
  assign bank_rsp_data[BANK_HIST]  = '0;

  always_comb begin
    rsp_data_o = '0;
    for (int b = 0; b < int'(COUNT_BANKS); b++) begin
      if (bank_rsp_valid[b]) begin
        rsp_data_o = bank_rsp_data[b];
      end
    end
  end

  assign rsp_valid_o = |bank_rsp_valid;
  assign init_done_o = &bank_init_done;

  `LUB_ASSERT(OneResponse, $onehot0(bank_rsp_valid))
  `LUB_ASSERT(RequestNotHistogram, req_valid_i |-> req_bank_i != BANK_HIST)

endmodule
