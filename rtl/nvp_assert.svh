// Assertion macros of Nyssa-VPU
`ifndef NVP_ASSERT_SVH
`define NVP_ASSERT_SVH

`ifndef SYNTHESIS
`define NVP_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("assertion %s failed", `"name`");
`define NVP_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (!$isunknown(sig))) \
    else $error("assertion %s failed", `"name`");
`define NVP_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));
`else
`define NVP_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define NVP_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define NVP_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

`endif
