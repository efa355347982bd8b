// Two selector lanes that differ only in entry 0 of the reliability table,
// for the proof that mutant 31 is equivalent: their candidates must agree.

module select_lane_entry0
  import cyb_pkg::*;
(
    input  logic                      clk_i,
    input  logic        [LRP_NUM-1:0] pattern_i,
    input  logic                      enable_i,
    input  bch_result_t               result_i,
    input  mag_table_t                mag_by_loc_i,
    input  mag_t                      other_entry0_i,
    input  gf_t         [LRP_NUM-1:0] lrp_loc_i,
    input  mag_t        [LRP_NUM-1:0] lrp_mag_i,
    output logic                      same_o
);

  mag_table_t other_table;
  candidate_t first;
  candidate_t second;

  always_comb begin
    other_table    = mag_by_loc_i;
    other_table[0] = other_entry0_i;
  end

  cyb_select_lane u_first (
      .clk_i       (clk_i),
      .pattern_i   (pattern_i),
      .enable_i    (enable_i),
      .result_i    (result_i),
      .mag_by_loc_i(mag_by_loc_i),
      .lrp_loc_i   (lrp_loc_i),
      .lrp_mag_i   (lrp_mag_i),
      .candidate_o (first)
  );

  cyb_select_lane u_second (
      .clk_i       (clk_i),
      .pattern_i   (pattern_i),
      .enable_i    (enable_i),
      .result_i    (result_i),
      .mag_by_loc_i(other_table),
      .lrp_loc_i   (lrp_loc_i),
      .lrp_mag_i   (lrp_mag_i),
      .candidate_o (second)
  );

  assign same_o = (first == second);

endmodule
