// Test plan cover points of a hard stage

`include "cyb_assert.svh"

module cyb_hiho_cover
  import cyb_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          active_out,
    input bch_result_t [CW_PER_TICK-1:0] result,
    input logic        [CW_PER_TICK-1:0] decoded,
    input logic        [CW_PER_TICK-1:0] guard_hit
);

  logic [CW_PER_TICK-1:0] zero_syndrome;
  logic [CW_PER_TICK-1:0] corrected;
  logic [CW_PER_TICK-1:0] failed;

  // outcome of each codeword as the guard sees it
  always_comb begin
    for (int u = 0; u < CW_PER_TICK; u++) begin
      zero_syndrome[u] = active_out && result[u].ok && result[u].count == '0;
      corrected[u] = active_out && result[u].ok && result[u].count != '0;
      failed[u] = active_out && !result[u].ok;
    end
  end

  `CYB_COVER(outcome_zero_syndrome, |zero_syndrome, clk_i, rst_ni)
  `CYB_COVER(outcome_corrected, |corrected, clk_i, rst_ni)
  `CYB_COVER(outcome_failed, |failed, clk_i, rst_ni)
  `CYB_COVER(outcome_guarded, |(decoded & guard_hit), clk_i, rst_ni)

endmodule

bind cyb_hiho cyb_hiho_cover u_coverage (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .active_out(active_out),
    .result    (result),
    .decoded   (decoded),
    .guard_hit (guard_hit)
);
