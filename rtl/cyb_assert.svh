// Assertion macros shared by every module

`ifndef CYB_ASSERT_SVH
`define CYB_ASSERT_SVH

`ifndef SYNTHESIS
`define CYB_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");
`define CYB_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define CYB_ASSERT(name, prop, clk, rst_n)
`define CYB_COVER(name, prop, clk, rst_n)
`endif

`endif
