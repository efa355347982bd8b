// Port trace of the delay line's unit testbench

`include "cpr_ports.svh"

bind tb_delay netlist_record #(
    .IN_WIDTH  ($bits({`CPR_DELAY_IN})),
    .OUT_WIDTH ($bits({`CPR_DELAY_OUT})),
    .FIRST_EDGE(1'b1)
) u_record (
    .clk_i(clk_i),
    .in_i ({`CPR_DELAY_IN}),
    .out_i({`CPR_DELAY_OUT})
);
