`include "lub_assert.svh"

module lub_adm_xoff
  import lub_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  lub_cnt_t    [   NUM_PP-1:0]                pp_cells_i,
    input  lub_cnt_t    [   NUM_PP-1:0]                pp_headroom_i,
    input  lub_pp_cfg_t [   NUM_PP-1:0]                pp_cfg_i,
    input  logic        [NUM_PRIOS-1:0]                lossless_i,
    input  logic        [NUM_PORTS-1:0]                port_on_i,
    output logic        [NUM_PORTS-1:0][NUM_PRIOS-1:0] xoff_o
);

  logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] xoff_q;
  logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] xoff_d;
  logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] raise;
  logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] clear;

  // hysteresis per ingress port-priority
  always_comb begin
    for (int p = 0; p < int'(NUM_PORTS); p++) begin
      for (int c = 0; c < int'(NUM_PRIOS); c++) begin
        raise[p][c] = (pp_headroom_i[p*NUM_PRIOS+c] != '0) ||
            (lossless_i[c] && (pp_cells_i[p*NUM_PRIOS+c] >= pp_cfg_i[p*NUM_PRIOS+c].xoff));
        clear[p][c] = (pp_headroom_i[p*NUM_PRIOS+c] == '0) &&
            (!lossless_i[c] || (pp_cells_i[p*NUM_PRIOS+c] < pp_cfg_i[p*NUM_PRIOS+c].xon));
        xoff_d[p][c] = port_on_i[p] && (xoff_q[p][c] ? !clear[p][c] : raise[p][c]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xoff_q <= '0;
    end else begin
      xoff_q <= xoff_d;
    end
  end

  assign xoff_o = xoff_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check
    `LUB_ASSERT(DisabledPortSendsNoXoff, !port_on_i[p] |=> xoff_q[p] == '0)
    for (genvar c = 0; c < NUM_PRIOS; c++) begin : g_prio
      `LUB_ASSERT(HeadroomRaisesXoff,
                  port_on_i[p] && (pp_headroom_i[p*NUM_PRIOS+c] != '0) |=> xoff_q[p][c])
    end
  end

endmodule
