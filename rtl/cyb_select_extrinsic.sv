// Pyndiah extrinsic of the 432 positions of one codeword
//
// A position that the competitor decides like the best candidate, or every
// position when there is no competitor, gets beta with the sign of the
// decision. Any other position gets the metric gap. The module has no
// parameters, so that the simulator builds it once.

`include "cyb_assert.svh"

module cyb_select_extrinsic
  import cyb_pkg::*;
(
    input  logic                    clk_i,
    input  beta_t                   beta_i,
    input  logic                    chain_start_i,
    input  logic      [ CW_LEN-1:0] hd_i,
    input  pos_t      [LRP_NUM-1:0] lrp_pos_i,
    input  logic                    best_valid_i,
    input  logic                    competitor_valid_i,
    input  flip_set_t               best_i,
    input  flip_set_t               competitor_i,
    input  mag_t                    gap_i,
    output ext_t      [ CW_LEN-1:0] ext_o,
    output logic                    found_o
);

  // With --hierarchical, the 432 positions are built once as their own
  // simulation model instead of once per codeword.
  /* verilator hier_block */

  ext_t [CW_LEN-1:0] ext_d;
  ext_t [CW_LEN-1:0] ext_q;
  logic              found_q;
  ext_t              beta_pos;
  ext_t              beta_neg;
  ext_t              gap_pos;
  ext_t              gap_neg;

  assign beta_pos = ext_t'({1'b0, beta_i});
  assign beta_neg = -beta_pos;
  assign gap_pos  = ext_t'({1'b0, gap_i});
  assign gap_neg  = -gap_pos;

  for (genvar p = 0; p < CW_LEN; p++) begin : g_position
    localparam gf_t LOCATOR = pos_locator(p);

    logic in_best;
    logic in_competitor;
    logic decision;
    logic differs;

    always_comb begin
      in_best = 1'b0;
      in_competitor = 1'b0;
      for (int unsigned i = 0; i < LRP_NUM; i++) begin
        if (lrp_pos_i[i] == pos_t'(p)) begin
          in_best |= best_i.lrp_flips[i];
          in_competitor |= competitor_i.lrp_flips[i];
        end
      end
      for (int unsigned j = 0; j < BCH_T; j++) begin
        in_best |= best_i.keep[j] && best_i.loc[j] == LOCATOR;
        in_competitor |= competitor_i.keep[j] && competitor_i.loc[j] == LOCATOR;
      end

      decision = hd_i[p] ^ in_best;
      differs  = competitor_valid_i && (in_best != in_competitor);
    end

    if (p < CW_HALF) begin : g_column
      assign ext_d[p] = (!best_valid_i || chain_start_i) ? '0 :
                        differs ? (decision ? gap_neg : gap_pos) : (decision ? beta_neg : beta_pos);
    end else begin : g_row
      assign ext_d[p] = !best_valid_i ? '0 :
                        differs ? (decision ? gap_neg : gap_pos) : (decision ? beta_neg : beta_pos);
    end
  end

  always_ff @(posedge clk_i) begin
    ext_q   <= ext_d;
    found_q <= best_valid_i;
  end

  assign ext_o   = ext_q;
  assign found_o = found_q;

  // Assertions

`ifndef SYNTHESIS
  // The slice has no reset, so the check skips the first tick, whose
  // register contents are from power-up.
  logic settled_q;

  initial settled_q = 1'b0;

  always @(posedge clk_i) settled_q <= 1'b1;
`endif

  `CYB_ASSERT(NoCandidateNoExtrinsic, !found_q |-> ext_q == '0, clk_i, settled_q)

endmodule
