// Derotation of one polarization by the estimated phase
//
// The input symbols wait in a plain register line until their estimates
// arrive at depth 8. There we fold each sub-block's quarter turn into its
// pair of rotation factors, and in the stage into the output register at
// depth 10 each symbol is multiplied, rounded and saturated. The bypass mux
// sits in that last stage, and the pilot lanes are taken before it.

`include "cyb_assert.svh"

module cyb_cpr_rotate
  import cyb_cpr_pkg::*;
#(
    // lane count, reduced only for layout
    parameter int unsigned NUM_LANES = LANES
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  sym_t      [  NUM_LANES-1:0] sym_i,
    input  estimate_t                   est_i,
    input  logic                        bypass_i,
    output sym_t      [  NUM_LANES-1:0] stream_o,
    output sym_t      [PILOT_SLOTS-1:0] pilot_o
);

  localparam int unsigned ConstDepth = EST_DEPTH + 1;
  localparam int unsigned SumW = SAMPLE_W + ROT_CONST_W + 1;

  localparam int unsigned Parts = 2;
  localparam int unsigned PartI = 0;
  localparam int unsigned PartQ = 1;

  typedef logic signed [ROT_CONST_W-1:0] rot_const_t;
  typedef logic signed [SumW-1:0] rot_sum_t;
  typedef sym_t [NUM_LANES-1:0] lanes_t;

  // input delay, depths 1 to 9
  lanes_t [ConstDepth:1] line_q;

  always_ff @(posedge clk_i) begin
    line_q[1] <= sym_i;
    for (int unsigned depth = 2; depth <= ConstDepth; depth++) begin
      line_q[depth] <= line_q[depth-1];
    end
  end

  // Factors of each sub-block
  //
  // Each output part is floor((x.i F0 + x.q F1 + round) / 256). Part p of a
  // symbol turned by q quarters is part I turned by q + p, with the factors
  // (cos, sin), (-sin, cos), (-cos, -sin) and (sin, -cos) for turns 0 to 3.
  // A negated part is floor((-sum + 127) / 256), so it takes the rounding
  // constant one lower, and saturation commutes with the negation because
  // its range is symmetric. The quarter turn thus costs nothing in the last
  // stage.
  rot_const_t [NUM_SUB-1:0][Parts-1:0][Parts-1:0] factor_d;
  logic       [NUM_SUB-1:0][Parts-1:0]            round_down_d;

  always_comb begin
    for (int unsigned sub = 0; sub < NUM_SUB; sub++) begin
      rot_const_t cos_value;
      rot_const_t sin_value;

      cos_value = rot_cos(est_i.b[sub]);
      sin_value = rot_sin(est_i.b[sub]);
      for (int unsigned part = 0; part < Parts; part++) begin
        quad_t turn;

        turn = est_i.q[sub] + quad_t'(part);
        unique case (turn)
          2'd0: factor_d[sub][part] = {sin_value, cos_value};
          2'd1: factor_d[sub][part] = {cos_value, -sin_value};
          2'd2: factor_d[sub][part] = {-sin_value, -cos_value};
          default: factor_d[sub][part] = {-cos_value, sin_value};
        endcase
        round_down_d[sub][part] = turn[1];
      end
    end
  end

  // factors, depth 9
  rot_const_t [NUM_SUB-1:0][Parts-1:0][Parts-1:0] factor_q;
  logic       [NUM_SUB-1:0][Parts-1:0]            round_down_q;
  logic                                           bypass_q;

  always_ff @(posedge clk_i) begin
    factor_q     <= factor_d;
    round_down_q <= round_down_d;
    bypass_q     <= bypass_i;
  end

  // rotation and saturation
  lanes_t derotated;

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      int unsigned             sub;
      sym_t                    x;
      rot_sum_t                sum;
      sample_t     [Parts-1:0] result;

      sub = lane / SUB;
      x   = line_q[ConstDepth][lane];
      for (int unsigned part = 0; part < Parts; part++) begin
        // 128, or 127 for a negated part
        sum = rot_sum_t'({!round_down_q[sub][part], {(ROT_FRAC - 1) {round_down_q[sub][part]}}})
            + rot_sum_t'(x.i) * rot_sum_t'(factor_q[sub][part][0])
            + rot_sum_t'(x.q) * rot_sum_t'(factor_q[sub][part][1]);
        result[part] = saturate(ROT_W'(sum >>> ROT_FRAC));
      end
      derotated[lane] = '{i: result[PartI], q: result[PartQ]};
    end
  end

  // output register, depth 10
  lanes_t                   stream_q;
  sym_t   [PILOT_SLOTS-1:0] pilot_q;

  always_ff @(posedge clk_i) begin
    stream_q <= bypass_q ? line_q[ConstDepth] : derotated;
    // With fewer lanes, the pilot taps wrap onto the lanes there are.
    for (int unsigned slot = 0; slot < PILOT_SLOTS; slot++) begin
      pilot_q[slot] <= derotated[(slot*PILOT_SPACING)%NUM_LANES];
    end
  end

  assign stream_o = stream_q;
  assign pilot_o  = pilot_q;

  // the unwrap steps go to the pilot detector by another path
  logic unused_steps;
  assign unused_steps = ^est_i.step;

  // Assertions

`ifndef SYNTHESIS
  // The saturated range lets a later quarter turn negate without overflow.
  logic derotated_in_range;

  always_comb begin
    derotated_in_range = 1'b1;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      if (derotated[lane].i == -8'sd128 || derotated[lane].q == -8'sd128) begin
        derotated_in_range = 1'b0;
      end
    end
  end
`endif

  `CYB_ASSERT(DerotatedInRange, derotated_in_range, clk_i, rst_ni)
  `CYB_ASSERT(BypassPassesInput, $past(bypass_q) |-> (stream_q == $past(line_q[ConstDepth])),
              clk_i, rst_ni)
  `CYB_ASSERT(PilotsNeverBypassed, pilot_q[0] == $past(derotated[0]), clk_i, rst_ni)

  `CYB_COVER(CoverBypass, bypass_q, clk_i, rst_ni)
  `CYB_COVER(CoverSaturated, !bypass_q && derotated[0].i == 8'sd127, clk_i, rst_ni)

endmodule
