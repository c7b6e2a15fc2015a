`include "lub_assert.svh"

module lub_adm_xoff
  import lub_pkg::*;
#(
    parameter int unsigned PORTS = NUM_PORTS,
    parameter int unsigned PRIOS = NUM_PRIOS,
    parameter int unsigned CELLS = NUM_CELLS,
    localparam int unsigned PORT_PRIOS = PORTS * PRIOS,
    localparam int unsigned COUNT_W = $clog2(CELLS) + 1
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic        [PORT_PRIOS-1:0][COUNT_W-1:0] pp_cells_i,
    input  logic        [PORT_PRIOS-1:0][COUNT_W-1:0] pp_headroom_i,
    input  lub_pp_cfg_t [PORT_PRIOS-1:0]              pp_cfg_i,
    input  logic        [     PRIOS-1:0]              lossless_i,
    input  logic        [     PORTS-1:0]              port_on_i,
    output logic        [     PORTS-1:0][  PRIOS-1:0] xoff_o
);

  logic [PORTS-1:0][PRIOS-1:0] xoff_q;
  logic [PORTS-1:0][PRIOS-1:0] xoff_d;
  logic [PORTS-1:0][PRIOS-1:0] raise;
  logic [PORTS-1:0][PRIOS-1:0] clear;

  // hysteresis per ingress port-priority
  always_comb begin
    for (int p = 0; p < int'(PORTS); p++) begin
      for (int c = 0; c < int'(PRIOS); c++) begin
        raise[p][c] = (pp_headroom_i[p*PRIOS+c] != '0) ||
            (lossless_i[c] && (32'(pp_cells_i[p*PRIOS+c]) >= 32'(pp_cfg_i[p*PRIOS+c].xoff)));
        clear[p][c] = (pp_headroom_i[p*PRIOS+c] == '0) &&
            (!lossless_i[c] || (32'(pp_cells_i[p*PRIOS+c]) < 32'(pp_cfg_i[p*PRIOS+c].xon)));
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

  for (genvar p = 0; p < PORTS; p++) begin : g_check
    `LUB_ASSERT(DisabledPortSendsNoXoff, !port_on_i[p] |=> xoff_q[p] == '0)
    for (genvar c = 0; c < PRIOS; c++) begin : g_prio
      `LUB_ASSERT(HeadroomRaisesXoff,
                  port_on_i[p] && (pp_headroom_i[p*PRIOS+c] != '0) |=> xoff_q[p][c])
    end
  end

endmodule
