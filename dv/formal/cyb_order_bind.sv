// Order checks bound into the top, for a top-level testbench

bind cyb_sdfec cyb_order_check #(
    .NUM_TRACKERS(cyb_pkg::RING_DEPTH),
    .PICK_BY_TAG (1'b1)
) u_order_check (
    .clk_i            (clk_i),
    .rst_ni           (rst_dp_n),
    .in_valid_i       (in_valid_i),
    .in_block_start_i (in_block_start_i),
    .ready_i          (ready_o),
    .adv_i            (adv),
    .row_group_i      (row_group),
    .row_tag_i        (row_tag),
    .desc_wr_i        (desc_wr),
    .desc_i           (desc),
    .abort_i          (abort),
    .stage_ctl_i      (stage_ctl),
    .egress_ctl_i     (egress_ctl),
    .egress_status_i  (egress_status),
    .out_valid_i      (out_valid_o),
    .out_block_start_i(out_block_start_o),
    .status_valid_i   (status_valid_o),
    .status_i         (status_o),
    .pick_i           ('0)
);
