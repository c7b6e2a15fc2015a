`include "lub_assert.svh"

module lub_csr_count_bank #(
    parameter  int unsigned ENTRIES  = 40,
    parameter  int unsigned WIDTH    = 64,
    parameter  int unsigned ACC_W    = 8,
    parameter  int unsigned INC_W    = 1,
    parameter  bit          SATURATE = 1'b0,
    localparam int unsigned INDEX_W  = $clog2(ENTRIES)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [ENTRIES-1:0][INC_W-1:0] inc_i,
    output logic                          init_done_o,
    // one read or clear at a time
    input  logic                          req_valid_i,
    input  logic [INDEX_W-1:0]            req_index_i,
    input  logic                          req_clear_i,
    output logic                          rsp_valid_o,
    output logic [  WIDTH-1:0]            rsp_data_o
);

  typedef enum logic [1:0] {
    OP_SCAN  = 2'd0,
    OP_INIT  = 2'd1,
    OP_READ  = 2'd2,
    OP_CLEAR = 2'd3
  } bank_op_e;

  logic [ENTRIES-1:0][ACC_W-1:0] acc_q;
  logic [INDEX_W-1:0] scan_q;
  logic init_q;
  logic pend_valid_q;
  logic [INDEX_W-1:0] pend_index_q;
  logic pend_clear_q;
  bank_op_e op0;
  logic [INDEX_W-1:0] index0;
  logic [ACC_W-1:0] snap0;
  logic take_req;
  logic blocked;
  logic s1_valid_q;
  bank_op_e s1_op_q;
  logic [INDEX_W-1:0] s1_index_q;
  logic [ACC_W-1:0] s1_snap_q;
  logic last_req_q;
  logic [WIDTH-1:0] ram_data;
  logic [WIDTH-1:0] base;
  logic s2_valid_q;
  logic [INDEX_W-1:0] s2_index_q;
  logic [WIDTH-1:0] s2_data_q;
  logic [WIDTH:0] sum;
  logic [WIDTH-1:0] next_value;
  logic rsp_valid_q;
  logic [WIDTH-1:0] rsp_data_q;

  // slot selection, at most every other cycle so that the scan period stays bounded
  assign blocked  = last_req_q;
  assign take_req = pend_valid_q && !init_q && !blocked;

  always_comb begin
    if (init_q) begin
      op0 = OP_INIT;
      index0 = scan_q;
    end else if (take_req) begin
      op0 = pend_clear_q ? OP_CLEAR : OP_READ;
      index0 = pend_index_q;
    end else begin
      op0 = OP_SCAN;
      index0 = scan_q;
    end
  end

  always_comb begin
    snap0 = '0;
    for (int e = 0; e < int'(ENTRIES); e++) begin
      if (index0 == INDEX_W'(e)) begin
        snap0 = acc_q[e];
      end
    end
  end

  // accumulators, the selected one restarts from this cycle's events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else begin
      for (int e = 0; e < int'(ENTRIES); e++) begin
        if (INDEX_W'(e) == index0) begin
          acc_q[e] <= ACC_W'(inc_i[e]);
        end else begin
          acc_q[e] <= acc_q[e] + ACC_W'(inc_i[e]);
        end
      end
    end
  end

  // scan and request state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q <= '0;
      init_q <= 1'b1;
      pend_valid_q <= 1'b0;
      pend_index_q <= '0;
      pend_clear_q <= 1'b0;
      last_req_q <= 1'b0;
    end else begin
      if (op0 == OP_SCAN || op0 == OP_INIT) begin
        scan_q <= (32'(scan_q) == ENTRIES - 1) ? '0 : scan_q + 1'b1;
        if (32'(scan_q) == ENTRIES - 1) begin
          init_q <= 1'b0;
        end
      end
      if (req_valid_i) begin
        pend_valid_q <= 1'b1;
        pend_index_q <= req_index_i;
        pend_clear_q <= req_clear_i;
      end else if (take_req) begin
        pend_valid_q <= 1'b0;
      end
      last_req_q <= take_req;
    end
  end

  lub_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (s1_valid_q),
      .wr_addr_i(s1_index_q),
      .wr_data_i(next_value),
      .rd_en_i  (1'b1),
      .rd_addr_i(index0),
      .rd_data_o(ram_data)
  );

  // read-modify-write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_op_q <= OP_SCAN;
      s1_index_q <= '0;
      s1_snap_q <= '0;
    end else begin
      s1_valid_q <= 1'b1;
      s1_op_q <= op0;
      s1_index_q <= index0;
      s1_snap_q <= snap0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_index_q <= '0;
      s2_data_q  <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_index_q <= s1_index_q;
      s2_data_q  <= next_value;
    end
  end

  // the memory returns the old word when the entry was written in the cycle of its read
  assign base = (s2_valid_q && s2_index_q == s1_index_q) ? s2_data_q : ram_data;

  always_comb begin
    unique case (s1_op_q)
      OP_INIT:  sum = (WIDTH + 1)'(s1_snap_q);
      OP_CLEAR: sum = '0;
      default:  sum = {1'b0, base} + (WIDTH + 1)'(s1_snap_q);
    endcase
    if (SATURATE && sum[WIDTH]) begin
      next_value = '1;
    end else begin
      next_value = sum[WIDTH-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_data_q  <= '0;
    end else begin
      rsp_valid_q <= s1_valid_q && (s1_op_q == OP_READ || s1_op_q == OP_CLEAR);
      if (s1_valid_q && s1_op_q == OP_READ) begin
        rsp_data_q <= next_value;
      end else if (s1_valid_q && s1_op_q == OP_CLEAR) begin
        rsp_data_q <= '0;
      end
    end
  end

  assign init_done_o = !init_q;
  assign rsp_valid_o = rsp_valid_q;
  assign rsp_data_o  = rsp_data_q;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_acc_check
    `LUB_ASSERT(AccumulatorNoWrap,
                (ACC_W + 1)'(acc_q[e]) + (ACC_W + 1)'(inc_i[e]) < (ACC_W + 1)'(1) << ACC_W)
  end
  `LUB_ASSERT(RequestWhileIdle, req_valid_i |-> !pend_valid_q && !rsp_valid_q)
  `LUB_ASSERT(RequestIndexInRange, req_valid_i |-> 32'(req_index_i) < ENTRIES)

endmodule
