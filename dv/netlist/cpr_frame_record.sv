// Port trace of the frame flywheel's unit testbench, on the clock ahead of its gate

`include "cpr_ports.svh"

bind tb_frame netlist_record #(
    .IN_WIDTH  ($bits({`CPR_FRAME_IN})),
    .OUT_WIDTH ($bits({`CPR_FRAME_OUT})),
    .FIRST_EDGE(1'b1)
) u_record (
    .clk_i(clk_i),
    .in_i ({`CPR_FRAME_IN}),
    .out_i({`CPR_FRAME_OUT})
);
