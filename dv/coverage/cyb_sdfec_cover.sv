// Test plan cover points that need more than one unit

`include "cyb_assert.svh"

module cyb_sdfec_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic commit,
    input logic accept
);

  // The ingress decides a block-start one cycle after its pin cycle, so a
  // COMMIT in the block-start cycle is a commit one cycle before the accept.
  `CYB_COVER(commit_in_block_start_cycle, $past(commit) && accept, clk_i, rst_ni)

endmodule

bind cyb_sdfec cyb_sdfec_cover u_coverage (
    .clk_i (clk_i),
    .rst_ni(rst_dp_n),
    .commit(u_ctrl.commit),
    .accept(u_ingress.accept)
);
