// Port trace of the pilot detector's unit testbench

`include "cpr_ports.svh"

bind tb_pilot netlist_record #(
    .IN_WIDTH  ($bits({`CPR_PILOT_IN})),
    .OUT_WIDTH ($bits({`CPR_PILOT_OUT})),
    .FIRST_EDGE(1'b1)
) u_record (
    .clk_i(clk_i),
    .in_i ({`CPR_PILOT_IN}),
    .out_i({`CPR_PILOT_OUT})
);
