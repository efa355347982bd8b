// Candidate of one selector lane
//
// The lane matches its decoder's corrections against the LRP locators, looks
// up the reliability of each correction and registers the flip set. In the
// next tick it sums the metric over the flip set. The pattern and the lane's
// enable are ports, not parameters, so that the simulator builds the lane once.

`include "cyb_assert.svh"

module cyb_select_lane
  import cyb_pkg::*;
(
    input  logic                      clk_i,
    input  logic        [LRP_NUM-1:0] pattern_i,
    input  logic                      enable_i,
    input  bch_result_t               result_i,
    input  mag_table_t                mag_by_loc_i,
    input  gf_t         [LRP_NUM-1:0] lrp_loc_i,
    input  mag_t        [LRP_NUM-1:0] lrp_mag_i,
    output candidate_t                candidate_o
);

  // With --hierarchical, the lane is built once as its own simulation model.
  // Inlined, the lanes of the three soft stages make most of the top's code.
  /* verilator hier_block */

  select_lane_t lane_d;
  select_lane_t lane_q;

  // Tick 1: LRP hits and reliability look-ups
  //
  // The lane leaves unused locators zero, in any of the four places, and
  // zero is no locator. The reliability of a correction is looked up beside
  // the LRP compare and masked by keep in tick 2, so the two stay parallel.
  always_comb begin
    logic [LRP_NUM-1:0] lrp_hits;
    logic               used;
    logic               hit;

    lrp_hits = '0;
    lane_d.valid = result_i.ok && enable_i;
    lane_d.flips.loc = result_i.loc;
    for (int unsigned j = 0; j < BCH_T; j++) begin
      used = result_i.loc[j] != '0;
      hit  = 1'b0;
      for (int unsigned i = 0; i < LRP_NUM; i++) begin
        if (used && result_i.loc[j] == lrp_loc_i[i]) begin
          lrp_hits[i] = 1'b1;
          hit = 1'b1;
        end
      end
      lane_d.flips.keep[j] = used && !hit;
      lane_d.corr_mag[j]   = mag_by_loc_i[result_i.loc[j]];
    end
    // A correction on a flipped LRP cancels the flip.
    lane_d.flips.lrp_flips = pattern_i ^ lrp_hits;
  end

  always_ff @(posedge clk_i) begin
    lane_q <= lane_d;
  end

  // Tick 2: metric

  metric_t metric;

  always_comb begin
    metric = '0;
    for (int unsigned i = 0; i < LRP_NUM; i++) begin
      if (lane_q.flips.lrp_flips[i]) metric += metric_t'(lrp_mag_i[i]);
    end
    for (int unsigned j = 0; j < BCH_T; j++) begin
      if (lane_q.flips.keep[j]) metric += metric_t'(lane_q.corr_mag[j]);
    end
  end

  assign candidate_o = candidate_t'{valid: lane_q.valid, metric: metric, flips: lane_q.flips};

  // the correction count is not needed, only the locators
  logic unused_count;
  assign unused_count = ^result_i.count;

  // Assertions

`ifndef SYNTHESIS
  // The lane has no reset, so the check skips the first tick.
  logic settled_q;
  logic keep_used;

  initial settled_q = 1'b0;

  always @(posedge clk_i) settled_q <= 1'b1;

  always_comb begin
    keep_used = 1'b1;
    for (int unsigned j = 0; j < BCH_T; j++) begin
      if (lane_q.flips.keep[j] && lane_q.flips.loc[j] == '0) keep_used = 1'b0;
    end
  end
`endif

  `CYB_ASSERT(KeepOnlyUsedLocators, keep_used, clk_i, settled_q)

endmodule
