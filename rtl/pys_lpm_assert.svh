// Assertion macros shared by every module of the block.
`ifndef PYS_LPM_ASSERT_SVH
`define PYS_LPM_ASSERT_SVH

`ifndef SYNTHESIS
`define PYS_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`");
`define PYS_ASSUME(name, prop, clk, rst_n) \
  name : assume property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assumption %s failed", `"name`");
`define PYS_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`define PYS_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `PYS_ASSERT(name, !$isunknown(sig), clk, rst_n)
`else
`define PYS_ASSERT(name, prop, clk, rst_n)
`define PYS_ASSUME(name, prop, clk, rst_n)
`define PYS_COVER(name, prop, clk, rst_n)
`define PYS_ASSERT_KNOWN(name, sig, clk, rst_n)
`endif

`endif
