// Port trace of cyb_bch_lane under its unit test

bind cyb_bch_lane netlist_record #(
    .IN_WIDTH ($bits({rst_ni, lane_idx_i, valid_i, tp_i, chain_start_i, synd_i, lrp_synd_i})),
    .OUT_WIDTH($bits(result_o))
) u_record (
    .clk_i(clk_i),
    .in_i ({rst_ni, lane_idx_i, valid_i, tp_i, chain_start_i, synd_i, lrp_synd_i}),
    .out_i(result_o)
);
