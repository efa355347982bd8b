// Test plan cover points of the frame flywheel

`include "cyb_assert.svh"

module cyb_cpr_frame_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic framed,
    input logic accepted,
    input logic missing,
    input logic unexpected,
    input logic expect_q
);

  // framing outcomes of a tick. A frame start that is accepted outside the
  // expected cycle while framed is the second of two that agree, so framing
  // moves there.
  `CYB_COVER(frame_start_missing, missing, clk_i, rst_ni)
  `CYB_COVER(frame_start_stray, unexpected, clk_i, rst_ni)
  `CYB_COVER(framing_moved, framed && accepted && !expect_q, clk_i, rst_ni)

endmodule

bind cyb_cpr_frame cyb_cpr_frame_cover u_coverage (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .framed    (framed),
    .accepted  (accepted),
    .missing   (missing),
    .unexpected(unexpected),
    .expect_q  (expect_q)
);
