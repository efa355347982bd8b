// Test plan cover points of the event queue

`include "cyb_assert.svh"

module cyb_cpr_queue_cover
  import cyb_cpr_pkg::*;
#(
    parameter int unsigned DEPTH   = 1,
    parameter int unsigned COUNT_W = 1
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic       [COUNT_W-1:0] count_q,
    input cpr_event_t               event_i
);

  // An event waits from the event register of the detector, one tick before
  // the queue takes it, until its cycle leaves.
  logic [COUNT_W:0] waiting;

  assign waiting = count_q + event_i.valid;

  `CYB_COVER(one_below_full, waiting == (COUNT_W + 1)'(DEPTH - 1), clk_i, rst_ni)

endmodule

bind cyb_cpr_queue cyb_cpr_queue_cover #(
    .DEPTH  (DEPTH),
    .COUNT_W(CountW)
) u_coverage (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .count_q(count_q),
    .event_i(event_i)
);
