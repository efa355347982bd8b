// Replay of the BCH lane's unit test on its synthesis netlist

`timescale 1ns / 1ps

module tb_bch_lane_netlist;
  import cyb_pkg::*;

  localparam int unsigned InWidth = 1 + 2 * $bits(tp_t) + 2 + (1 + LRP_NUM) * $bits(synd_t);
  localparam int unsigned OutWidth = $bits(bch_result_t);

  logic                      clk;
  logic                      rst_n;
  tp_t                       lane_idx;
  logic                      valid;
  tp_t                       tp;
  logic                      chain_start;
  synd_t                     synd;
  synd_t       [LRP_NUM-1:0] lrp_synd;
  bch_result_t               result;
  bch_result_t               expected;

  cyb_bch_lane u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .lane_idx_i   (lane_idx),
      .valid_i      (valid),
      .tp_i         (tp),
      .chain_start_i(chain_start),
      .synd_i       (synd),
      .lrp_synd_i   (lrp_synd),
      .result_o     (result)
  );

  // The flag ok is checked on every cycle. Count and locators are data, and
  // must be known wherever the RTL run set ok.
  function automatic bch_result_t care_mask(input bch_result_t expected);
    bch_result_t mask;
    mask    = expected.ok ? '1 : '0;
    mask.ok = 1'b1;
    return mask;
  endfunction

  netlist_replay #(
      .IN_WIDTH (InWidth),
      .OUT_WIDTH(OutWidth)
  ) u_replay (
      .clk_o     (clk),
      .in_o      ({rst_n, lane_idx, valid, tp, chain_start, synd, lrp_synd}),
      .expected_o(expected),
      .out_i     (result),
      .care_i    (care_mask(expected))
  );

endmodule
