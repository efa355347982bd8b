// Assertion macros shared by every module

`ifndef CYB_ASSERT_SVH
`define CYB_ASSERT_SVH

// A check is off unless the reset was sampled high, so an X reset out of the
// synchronizer at power-up, or the edge where the reset releases, never fires
// it.
//
// A testbench that starts from a random state must also keep assertions off
// until every reset input has been low for the synchronizer's stages. Before
// that, a synchronizer that starts at 1 shows a released reset over random
// state.
`ifndef SYNTHESIS
`define CYB_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff ($sampled(rst_n) !== 1'b1) (prop)) \
    else $error("%m: %s", `"name`");
`define CYB_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff ($sampled(rst_n) !== 1'b1) (prop));
`else
`define CYB_ASSERT(name, prop, clk, rst_n)
`define CYB_COVER(name, prop, clk, rst_n)
`endif

`endif
