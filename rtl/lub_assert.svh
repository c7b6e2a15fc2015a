`ifndef LUB_ASSERT_SVH
`define LUB_ASSERT_SVH

`ifndef SYNTHESIS
`define LUB_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`");

`define LUB_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assumption %s failed", `"name`");

`define LUB_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("assertion %s failed: unknown value", `"name`");

`define LUB_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define LUB_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define LUB_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define LUB_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define LUB_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

`endif
