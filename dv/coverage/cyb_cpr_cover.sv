// Test plan cover points of the carrier recovery top

`include "cyb_assert.svh"

module cyb_cpr_cover (
    input logic clk_i,
    input logic rst_apb_n,
    input logic rst_dp_n,
    input logic taken,
    input logic in_frame_start_i
);

  // A taken cycle is lost when the datapath reset is active in the cycle
  // after it. The check runs on the APB reset, because the datapath reset is
  // the event itself.
  `CYB_COVER(frame_start_lost_to_reset, $past(taken && in_frame_start_i) && !rst_dp_n, clk_i,
             rst_apb_n)

endmodule

bind cyb_cpr cyb_cpr_cover u_coverage (
    .clk_i           (clk_i),
    .rst_apb_n       (rst_apb_n),
    .rst_dp_n        (rst_dp_n),
    .taken           (taken),
    .in_frame_start_i(in_frame_start_i)
);
