// Port trace of cyb_soft_stage under its unit test

bind cyb_soft_stage netlist_record #(
    .IN_WIDTH ($bits({rst_ni, ctl_i, llr_i, ext_i})),
    .OUT_WIDTH($bits({ctl_o, wr_o, ext_o, uncorr_o}))
) u_record (
    .clk_i(clk_i),
    .in_i ({rst_ni, ctl_i, llr_i, ext_i}),
    .out_i({ctl_o, wr_o, ext_o, uncorr_o})
);
