// Port trace of the carrier recovery top under its top-level harness

`include "cpr_ports.svh"

bind cyb_cpr netlist_record #(
    .IN_WIDTH ($bits({`CPR_TOP_IN})),
    .OUT_WIDTH($bits({`CPR_TOP_OUT}))
) u_record (
    .clk_i(clk_i),
    .in_i ({`CPR_TOP_IN}),
    .out_i({`CPR_TOP_OUT})
);
