// BCH lane array of a soft stage
//
// Every codeword slot has LANES lanes, and lane k always decodes pattern k.
// The group's valid, tp and chain start travel beside the lanes, so the
// selector sees each result with the tp it was decoded under.

`include "cyb_assert.svh"

module cyb_bch
  import cyb_pkg::*;
#(
    parameter int unsigned LANES = TP_MAX
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       valid_i,
    input  tp_t                                        tp_i,
    input  logic                                       chain_start_i,
    input  synd_t       [CW_PER_TICK-1:0]              synd_i,
    input  synd_t       [CW_PER_TICK-1:0][LRP_NUM-1:0] lrp_synd_i,
    output logic                                       valid_o,
    output tp_t                                        tp_o,
    output logic                                       chain_start_o,
    output bch_result_t [CW_PER_TICK-1:0][  LANES-1:0] result_o
);

  // Side band, one register per lane stage

  bch_band_t [D_LANE-1:0] band_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      band_q <= '0;
    end else begin
      band_q <= {
        band_q[D_LANE-2:0], bch_band_t'{valid: valid_i, tp: tp_i, chain_start: chain_start_i}
      };
    end
  end

  assign valid_o       = band_q[D_LANE-1].valid;
  assign tp_o          = band_q[D_LANE-1].tp;
  assign chain_start_o = band_q[D_LANE-1].chain_start;

  // Lanes

  for (genvar slot = 0; slot < CW_PER_TICK; slot++) begin : g_slot
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      cyb_bch_lane u_lane (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .lane_idx_i   (tp_t'(lane)),
          .valid_i      (valid_i),
          .tp_i         (tp_i),
          .chain_start_i(chain_start_i),
          .synd_i       (synd_i[slot]),
          .lrp_synd_i   (lrp_synd_i[slot]),
          .result_o     (result_o[slot][lane])
      );
    end
  end

  // Assertions

  if (LANES == 0 || LANES > cyb_pattern_pkg::NUM_PATTERNS) begin : g_lanes_check
    $error("cyb_bch supports 1 to %0d lanes", cyb_pattern_pkg::NUM_PATTERNS);
  end

  `CYB_ASSERT(TpLegal, valid_i |-> (tp_i != '0 && tp_i <= tp_t'(LANES)), clk_i, rst_ni)
  `CYB_ASSERT(ValidLatency, valid_i |-> ##D_LANE valid_o, clk_i, rst_ni)
  `CYB_ASSERT(BubbleLatency, !valid_i |-> ##D_LANE !valid_o, clk_i, rst_ni)
  `CYB_ASSERT(TpLatency, valid_i |-> ##D_LANE(tp_o == $past(tp_i, D_LANE)), clk_i, rst_ni)
  `CYB_ASSERT(ChainLatency, valid_i |-> ##D_LANE(chain_start_o == $past(chain_start_i, D_LANE)),
              clk_i, rst_ni)

endmodule
