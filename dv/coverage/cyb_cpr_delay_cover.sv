// Test plan cover points of the delay line's exit

`include "cyb_assert.svh"

module cyb_cpr_delay_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [1:0] event_due,
    input logic       restart_due,
    input logic       bypass
);

  // events that meet in one exit cycle
  `CYB_COVER(two_events_one_cycle, event_due[1], clk_i, rst_ni)
  `CYB_COVER(restart_with_two_events, restart_due && event_due[1], clk_i, rst_ni)

  // bypass of the exit cycle, and a change of it between consecutive cycles
  `CYB_COVER(bypass_on, bypass, clk_i, rst_ni)
  `CYB_COVER(bypass_off, !bypass, clk_i, rst_ni)
  `CYB_COVER(bypass_turned_on, bypass && !$past(bypass), clk_i, rst_ni)
  `CYB_COVER(bypass_turned_off, !bypass && $past(bypass), clk_i, rst_ni)

endmodule

bind cyb_cpr_delay cyb_cpr_delay_cover u_coverage (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .event_due  (event_due),
    .restart_due(restart_q[ExitDepth].valid),
    .bypass     (bypass_q[ExitDepth])
);
