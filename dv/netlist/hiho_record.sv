// Port trace of cyb_hiho under its unit test

bind cyb_hiho netlist_record #(
    .IN_WIDTH ($bits({rst_ni, ctl_i, dec_i})),
    .OUT_WIDTH($bits({ctl_o, flip_o, flip_val_o, uncorr_o}))
) u_record (
    .clk_i(clk_i),
    .in_i ({rst_ni, ctl_i, dec_i}),
    .out_i({ctl_o, flip_o, flip_val_o, uncorr_o})
);
