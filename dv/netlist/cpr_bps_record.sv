// Port trace of the phase estimator's unit testbench

`include "cpr_ports.svh"

bind tb_bps netlist_record #(
    .IN_WIDTH  ($bits({`CPR_BPS_IN})),
    .OUT_WIDTH ($bits({`CPR_BPS_OUT})),
    .FIRST_EDGE(1'b1)
) u_record (
    .clk_i(clk_i),
    .in_i ({`CPR_BPS_IN}),
    .out_i({`CPR_BPS_OUT})
);
