// Test plan cover points of the carrier recovery estimator

`include "cyb_assert.svh"

module cyb_cpr_estimate_cover
  import cyb_cpr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic window_live,
    input k_t   k_i
);

  // window half-width of a cycle whose window sums are formed
  covergroup window_cg @(posedge clk_i);
    half_width: coverpoint k_i iff (rst_ni && window_live) {
      bins k0 = {0}; bins k1 = {1}; bins k2 = {2}; bins k3 = {3};
    }
  endgroup

  window_cg window = new();

endmodule

bind cyb_cpr_estimate cyb_cpr_estimate_cover u_coverage (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .window_live(window_live),
    .k_i        (k_i)
);
