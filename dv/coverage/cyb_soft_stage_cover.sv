// Test plan cover points of a soft stage

`include "cyb_assert.svh"

module cyb_soft_stage_cover
  import cyb_pkg::*;
#(
    parameter int unsigned STAGE = 0,
    parameter int unsigned LANES = TP_MAX
) (
    input logic clk_i,
    input logic rst_ni,
    input ctl_t ctl_i
);

  localparam logic [$clog2(NUM_GROUPS)-1:0] LastGroup = NUM_GROUPS - 1;

  logic taken;
  logic pair_start;
  tp_t  tp;

  assign taken = ctl_i.valid && ctl_i.desc.valid && !ctl_i.desc.profile.bypass;
  assign pair_start = taken && ctl_i.group == '0;
  assign tp = ctl_i.desc.profile.soft_stage[STAGE].tp;

  // tp and group of the group taken last
  logic                          last_valid_q;
  logic [$clog2(NUM_GROUPS)-1:0] last_group_q;
  tp_t                           last_tp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_group_q <= '0;
      last_tp_q    <= '0;
    end else if (taken) begin
      last_valid_q <= 1'b1;
      last_group_q <= ctl_i.group;
      last_tp_q    <= tp;
    end
  end

  `CYB_COVER(tp_one, pair_start && tp == tp_t'(1), clk_i, rst_ni)
  `CYB_COVER(tp_all_lanes, pair_start && tp == tp_t'(LANES), clk_i, rst_ni)

  // A new tp right behind the last group of the previous pair, while that
  // pair is still inside the lanes.
  `CYB_COVER(tp_change_between_pairs,
             pair_start && last_valid_q && last_group_q == LastGroup && last_tp_q != tp, clk_i,
             rst_ni)

endmodule

bind cyb_soft_stage cyb_soft_stage_cover #(
    .STAGE(STAGE),
    .LANES(LANES)
) u_coverage (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .ctl_i (ctl_i)
);
