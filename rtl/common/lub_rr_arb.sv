`include "lub_assert.svh"

module lub_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [    N-1:0] req_i,
    input  logic             advance_i,
    output logic [    N-1:0] gnt_o,
    output logic [IDX_W-1:0] gnt_idx_o,
    output logic             gnt_valid_o
);

  // priority mask of requesters after the last grant
  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick;

  // each bit looks at all the bits below it at once, so that no carry runs across the vector
  function automatic logic [N-1:0] lowest(logic [N-1:0] vec);
    logic [N-1:0] first;
    for (int i = 0; i < int'(N); i++) begin
      first[i] = vec[i] && ((vec & ((N'(1) << i) - 1'b1)) == '0);
    end
    return first;
  endfunction

  assign masked_req = req_i & mask_q;
  assign pick = (masked_req != '0) ? lowest(masked_req) : lowest(req_i);

  // the grant is one-hot, so each bit of its index is an or of grant bits
  always_comb begin
    gnt_idx_o = '0;
    for (int i = 0; i < int'(N); i++) begin
      gnt_idx_o |= pick[i] ? IDX_W'(i) : '0;
    end
  end

  assign gnt_o = pick;
  assign gnt_valid_o = (req_i != '0);

  // every requester above the winner goes first next time
  logic [N-1:0] above;

  always_comb begin
    for (int i = 0; i < int'(N); i++) begin
      above[i] = ((pick & ((N'(1) << i) - 1'b1)) != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && gnt_valid_o) begin
      mask_q <= above;
    end
  end

  `LUB_ASSERT(OneHotGrant, $onehot0(gnt_o))
  `LUB_ASSERT(GrantIsRequest, (gnt_o & ~req_i) == '0)

endmodule
