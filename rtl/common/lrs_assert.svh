// Assertion macros
`ifndef LRS_ASSERT_SVH
`define LRS_ASSERT_SVH

`ifndef SYNTHESIS

`define LRS_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s failed", `"name`");

`define LRS_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s unknown", `"name`");

`define LRS_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define LRS_ASSERT(name, prop, clk, rst_n)
`define LRS_ASSERT_KNOWN(name, sig, clk, rst_n)
`define LRS_COVER(name, prop, clk, rst_n)

`endif

`endif
