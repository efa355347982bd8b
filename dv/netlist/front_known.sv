// Known control outputs of the front units' netlists under tb_front

bind cyb_ingress netlist_known #(
    .WIDTH(5 + $bits(
        cyb_pkg::sync_event_t
    ) + $clog2(
        cyb_pkg::NUM_GROUPS
    ) + 2 * $bits(
        cyb_pkg::tag_t
    )),
    .NAME("cyb_ingress")
) u_known (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .value_i({
      ready_o,
      event_o,
      adv_o,
      row_group_o,
      row_real_o,
      row_tag_o,
      desc_wr_o,
      abort_o,
      end_wr_o,
      end_tag_o
    })
);

bind cyb_desc_ring netlist_known #(
    .WIDTH((cyb_pkg::NUM_STAGES + 1) * $bits(cyb_pkg::ctl_t) + 2 * cyb_pkg::RING_DEPTH),
    .NAME ("cyb_desc_ring")
) u_known (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .value_i({stage_ctl_o, aborted_o, live_o, egress_ctl_o})
);

bind cyb_egress netlist_known #(
    .WIDTH(3),
    .NAME ("cyb_egress")
) u_known (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .value_i({out_valid_o, out_block_start_o, status_valid_o})
);
