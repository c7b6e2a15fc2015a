`include "lub_assert.svh"

module lub_cls_lookup
  import lub_pkg::*;
#(
    localparam int unsigned TABLE_BANKS = 2
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  logic                                                            enable_i,
    // cells in
    input  logic                                                            in_valid_i,
    input  lub_cell_t                                                       in_cell_i,
    output logic                                                            in_ready_o,
    // cells out with their classification
    output logic                                                            out_valid_o,
    output lub_cell_t                                                       out_cell_o,
    output lub_cls_res_t                                                    out_res_o,
    input  logic                                                            out_ready_i,
    // bucket read, data one cycle later per bank
    output logic                                                            rd_en_o,
    output logic                                                            rd_bank_o,
    output logic            [   BUCKET_W-1:0]                               rd_bucket_o,
    output logic                                                            hold_o,
    output logic                                                            hold_bank_o,
    input  lub_flow_entry_t [TABLE_BANKS-1:0][FLOW_WAYS-1:0]                rd_bucket_i,
    // overflow cam and pcp tables
    input  lub_flow_entry_t [TABLE_BANKS-1:0][ FLOW_CAM-1:0]                cam_i,
    input  lub_dest_t       [TABLE_BANKS-1:0][NUM_PORTS-1:0][NUM_PRIOS-1:0] pcp_i,
    output logic                                                            use_o,
    output logic                                                            use_bank_o
);

  logic s1_valid_q, s1_valid_d;
  lub_cell_t s1_cell_q;
  logic s1_first_q;
  logic s1_read_q;
  logic s1_bank_q;
  logic s1_advance;

  logic s2_valid_q, s2_valid_d;
  lub_cell_t s2_cell_q;
  lub_cls_res_t s2_res_q;

  lub_cls_res_t [NUM_PORTS-1:0] frame_res_q;

  logic accept;
  lub_flow_key_t s1_key;
  lub_cls_res_t held_res;
  lub_flow_entry_t [FLOW_WAYS-1:0] bucket;
  lub_flow_entry_t [FLOW_CAM-1:0] cam;
  logic [FLOW_WAYS-1:0] way_hit;
  logic [FLOW_CAM-1:0] cam_hit;
  lub_dest_t pcp_dest;
  lub_cls_res_t first_res;
  lub_cls_res_t s1_res;

  // handshake
  assign s1_advance = !s2_valid_q || out_ready_i;
  assign in_ready_o = enable_i && (!s1_valid_q || s1_advance);
  assign accept = in_valid_i && in_ready_o;

  // bucket read for a first cell with a flow id
  assign rd_en_o = accept && in_cell_i.hdr.first && in_cell_i.hdr.flow_valid;
  assign rd_bank_o = in_cell_i.hdr.epoch[0];
  assign rd_bucket_o = flow_hash(flow_key(in_cell_i.hdr.port, in_cell_i.hdr.flow_id));

  // a stalled first cell keeps the read data in the memory output register
  assign hold_o = s1_valid_q && s1_read_q && !s1_advance;
  assign hold_bank_o = s1_bank_q;
  assign use_o = s1_valid_q && s1_first_q;
  assign use_bank_o = s1_bank_q;

  always_comb begin
    s1_valid_d = s1_valid_q;
    if (s1_advance) begin
      s1_valid_d = 1'b0;
    end
    if (in_ready_o) begin
      s1_valid_d = in_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_first_q <= 1'b0;
      s1_read_q  <= 1'b0;
      s1_bank_q  <= 1'b0;
    end else begin
      s1_valid_q <= s1_valid_d;
      if (accept) begin
        s1_first_q <= in_cell_i.hdr.first;
        s1_read_q  <= rd_en_o;
        s1_bank_q  <= rd_bank_o;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_cell_q <= in_cell_i;
    end
  end

  // flow match
  assign s1_key = flow_key(s1_cell_q.hdr.port, s1_cell_q.hdr.flow_id);
  assign bucket = rd_bucket_i[s1_bank_q];
  assign cam = cam_i[s1_bank_q];

  always_comb begin
    for (int w = 0; w < FLOW_WAYS; w++) begin
      way_hit[w] = s1_read_q && bucket[w].valid && (bucket[w].key == s1_key);
    end
    for (int i = 0; i < FLOW_CAM; i++) begin
      cam_hit[i] = s1_cell_q.hdr.flow_valid && cam[i].valid && (cam[i].key == s1_key);
    end
  end

  // per-port entries by compare, so that a port number past the last one reads port 0
  always_comb begin
    pcp_dest = pcp_i[s1_bank_q][0][s1_cell_q.hdr.pcp];
    held_res = frame_res_q[0];
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (s1_cell_q.hdr.port == PORT_W'(p)) begin
        pcp_dest = pcp_i[s1_bank_q][p][s1_cell_q.hdr.pcp];
        held_res = frame_res_q[p];
      end
    end
  end

  always_comb begin
    first_res.dest = pcp_dest;
    first_res.flow_hit = 1'b0;
    for (int w = 0; w < FLOW_WAYS; w++) begin
      if (way_hit[w]) begin
        first_res.dest = bucket[w].dest;
        first_res.flow_hit = 1'b1;
      end
    end
    for (int i = 0; i < FLOW_CAM; i++) begin
      if (cam_hit[i]) begin
        first_res.dest = cam[i].dest;
        first_res.flow_hit = 1'b1;
      end
    end
  end

  assign s1_res = s1_first_q ? first_res : held_res;

  // result per ingress port for the later cells of its frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_res_q <= '0;
    end else if (s1_valid_q && s1_first_q && s1_advance) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (s1_cell_q.hdr.port == PORT_W'(p)) begin
          frame_res_q[p] <= first_res;
        end
      end
    end
  end

  // output register
  assign s2_valid_d = s1_advance ? s1_valid_q : s2_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_res_q   <= '0;
    end else begin
      s2_valid_q <= s2_valid_d;
      if (s1_advance && s1_valid_q) begin
        s2_res_q <= s1_res;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_advance && s1_valid_q) begin
      s2_cell_q <= s1_cell_q;
    end
  end

  assign out_valid_o = s2_valid_q;
  assign out_cell_o  = s2_cell_q;
  assign out_res_o   = s2_res_q;

  `LUB_ASSERT_KNOWN(InValidKnown, in_valid_i)
  `LUB_ASSERT_KNOWN(OutReadyKnown, out_ready_i)
  `LUB_ASSERT(InStable, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_cell_i))
  `LUB_ASSERT(InPortInRange, in_valid_i |-> (32'(in_cell_i.hdr.port) < NUM_PORTS))
  `LUB_ASSERT(OutStable, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_cell_o)
                         && $stable(out_res_o))
  `LUB_ASSERT(KeyHeldOnce, s1_valid_q |-> $onehot0({way_hit, cam_hit}))
  `LUB_ASSERT(NoAcceptWhileFull, s1_valid_q && !s1_advance |-> !in_ready_o)

endmodule
