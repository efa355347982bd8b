// Test plan cover points of the carrier recovery register block

`include "cyb_assert.svh"

module cyb_cpr_ctrl_cover
  import cyb_cpr_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          commit,
    input logic          pending_q,
    input logic          take_i,
    input logic          report_valid_i,
    input frame_report_t frame_report_i
);

  // The frame unit takes an accepted frame start in cycle c + 1 of its taken
  // cycle c, so a COMMIT in the frame start's own cycle comes one cycle
  // before the take, and one in the take's cycle waits for the next frame.
  `CYB_COVER(commit_in_frame_start_cycle, $past(commit) && take_i, clk_i, rst_ni)
  `CYB_COVER(commit_pending_after_frame_start, $past(take_i) && pending_q, clk_i, rst_ni)
  `CYB_COVER(commit_pending_over_missing_start,
             pending_q && report_valid_i && frame_report_i.missing, clk_i, rst_ni)

endmodule

bind cyb_cpr_ctrl cyb_cpr_ctrl_cover u_coverage (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .commit        (commit),
    .pending_q     (pending_q),
    .take_i        (take_i),
    .report_valid_i(report_valid_i),
    .frame_report_i(frame_report_i)
);
