`include "lub_assert.svh"

module lub_csr_count_mirror #(
    parameter  int unsigned ENTRIES = 160,
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned LIVE_W  = 16,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic [ENTRIES-1:0][LIVE_W-1:0] live_i,
    output logic                           init_done_o,
    // one read at a time
    input  logic                           req_valid_i,
    input  logic [INDEX_W-1:0]             req_index_i,
    output logic                           rsp_valid_o,
    output logic [  WIDTH-1:0]             rsp_data_o
);

  typedef enum logic [1:0] {
    OP_SCAN = 2'd0,
    OP_INIT = 2'd1,
    OP_READ = 2'd2
  } mirror_op_e;

  logic [INDEX_W-1:0] scan_q;
  logic init_q;
  logic pend_valid_q;
  logic [INDEX_W-1:0] pend_index_q;
  logic last_req_q;
  logic take_req;
  mirror_op_e op0;
  logic [INDEX_W-1:0] index0;
  logic [LIVE_W-1:0] live;
  logic s1_valid_q;
  mirror_op_e s1_op_q;
  logic [INDEX_W-1:0] s1_index_q;
  logic [LIVE_W-1:0] s1_live_q;
  logic [WIDTH-1:0] ram_data;
  logic [WIDTH-1:0] base;
  logic [WIDTH-1:0] next_value;
  logic s2_valid_q;
  logic [INDEX_W-1:0] s2_index_q;
  logic [WIDTH-1:0] s2_data_q;
  logic rsp_valid_q;
  logic [WIDTH-1:0] rsp_data_q;

  always_comb begin
    live = '0;
    for (int e = 0; e < int'(ENTRIES); e++) begin
      if (index0 == INDEX_W'(e)) begin
        live = live_i[e];
      end
    end
  end

  // slot selection
  assign take_req = pend_valid_q && !init_q && !last_req_q;

  always_comb begin
    if (init_q) begin
      op0 = OP_INIT;
      index0 = scan_q;
    end else if (take_req) begin
      op0 = OP_READ;
      index0 = pend_index_q;
    end else begin
      op0 = OP_SCAN;
      index0 = scan_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q <= '0;
      init_q <= 1'b1;
      pend_valid_q <= 1'b0;
      pend_index_q <= '0;
      last_req_q <= 1'b0;
    end else begin
      if (op0 != OP_READ) begin
        scan_q <= (32'(scan_q) == ENTRIES - 1) ? '0 : scan_q + 1'b1;
        if (32'(scan_q) == ENTRIES - 1) begin
          init_q <= 1'b0;
        end
      end
      if (req_valid_i) begin
        pend_valid_q <= 1'b1;
        pend_index_q <= req_index_i;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_op_q <= OP_SCAN;
      s1_index_q <= '0;
      s1_live_q <= '0;
      s2_valid_q <= 1'b0;
      s2_index_q <= '0;
      s2_data_q <= '0;
    end else begin
      s1_valid_q <= 1'b1;
      s1_op_q <= op0;
      s1_index_q <= index0;
      s1_live_q <= live;
      s2_valid_q <= s1_valid_q;
      s2_index_q <= s1_index_q;
      s2_data_q <= next_value;
    end
  end

  // the low bits follow the live count, and a smaller live count than stored means it wrapped
  assign base = (s2_valid_q && s2_index_q == s1_index_q) ? s2_data_q : ram_data;

  always_comb begin
    if (s1_op_q == OP_INIT) begin
      next_value = WIDTH'(s1_live_q);
    end else begin
      next_value[LIVE_W-1:0] = s1_live_q;
      next_value[WIDTH-1:LIVE_W] = base[WIDTH-1:LIVE_W] + (WIDTH - LIVE_W)'(s1_live_q < base[LIVE_W-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_data_q  <= '0;
    end else begin
      rsp_valid_q <= s1_valid_q && s1_op_q == OP_READ;
      if (s1_valid_q && s1_op_q == OP_READ) begin
        rsp_data_q <= next_value;
      end
    end
  end

  assign init_done_o = !init_q;
  assign rsp_valid_o = rsp_valid_q;
  assign rsp_data_o  = rsp_data_q;

  `LUB_ASSERT(RequestWhileIdle, req_valid_i |-> !pend_valid_q && !rsp_valid_q)
  `LUB_ASSERT(RequestIndexInRange, req_valid_i |-> 32'(req_index_i) < ENTRIES)

endmodule
