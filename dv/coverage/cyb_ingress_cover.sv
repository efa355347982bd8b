// Test plan cover points of the ingress

`include "cyb_assert.svh"

module cyb_ingress_cover
  import cyb_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic  [                   1:0] state_q,
    input logic  [$clog2(NUM_GROUPS)-1:0] group_q,
    input logic                           missing,
    input logic                           misplaced,
    input logic                           desc_wr_o,
    input desc_t                          desc_o
);

  // state encoding of cyb_ingress
  localparam logic [1:0] LOCKED = 2'd1;
  localparam logic [1:0] FILL = 2'd3;

  // Resync causes by the row group the slot expected. A missing block-start
  // can only fall where row group 0 is expected.
  covergroup resync_cg @(posedge clk_i);
    misplaced_row: coverpoint group_q iff (rst_ni && misplaced && state_q == LOCKED) {
      bins row_01 = {1};
      bins row_02 = {2};
      bins row_03 = {3};
      bins row_04 = {4};
      bins row_05 = {5};
      bins row_06 = {6};
      bins row_07 = {7};
      bins row_08 = {8};
      bins row_09 = {9};
      bins row_10 = {10};
      bins row_11 = {11};
      bins row_12 = {12};
      bins row_13 = {13};
      bins row_14 = {14};
      bins row_15 = {15};
      bins row_16 = {16};
      bins row_17 = {17};
    }
    missing_row: coverpoint group_q iff (rst_ni && missing) {bins row_00 = {0};}
    misplaced_in_fill: coverpoint state_q iff (rst_ni && misplaced) {bins fill = {FILL};}
  endgroup

  resync_cg resync = new();

  // profile of each accepted block
  `CYB_COVER(block_bypass_on, desc_wr_o && desc_o.profile.bypass, clk_i, rst_ni)
  `CYB_COVER(block_bypass_off, desc_wr_o && !desc_o.profile.bypass, clk_i, rst_ni)

endmodule

bind cyb_ingress cyb_ingress_cover u_coverage (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .state_q  (state_q),
    .group_q  (group_q),
    .missing  (missing),
    .misplaced(misplaced),
    .desc_wr_o(desc_wr_o),
    .desc_o   (desc_o)
);
