// Replay of the hard stage's unit test on its synthesis netlist

`timescale 1ns / 1ps

module tb_hiho_netlist;
  import cyb_pkg::*;

  typedef logic [CW_PER_TICK-1:0][CW_LEN-1:0] group_bits_t;

  localparam int unsigned InWidth = 1 + $bits(ctl_t) + $bits(group_bits_t);
  localparam int unsigned OutWidth = $bits(ctl_t) + 2 * $bits(group_bits_t) + CW_PER_TICK;

  typedef struct packed {
    ctl_t                   ctl;
    group_bits_t            flip;
    group_bits_t            flip_val;
    logic [CW_PER_TICK-1:0] uncorr;
  } outputs_t;

  logic        clk;
  logic        rst_n;
  ctl_t        ctl;
  group_bits_t dec;
  outputs_t    result;
  outputs_t    expected;

  cyb_hiho u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .ctl_i     (ctl),
      .dec_i     (dec),
      .ctl_o     (result.ctl),
      .flip_o    (result.flip),
      .flip_val_o(result.flip_val),
      .uncorr_o  (result.uncorr)
  );

  // Control word, flip mask and failure flags are checked on every cycle.
  // The value written is data, and must be known where the RTL flipped.
  function automatic outputs_t care_mask(input outputs_t rtl);
    outputs_t mask;
    mask          = '1;
    mask.flip_val = rtl.flip;
    return mask;
  endfunction

  netlist_replay #(
      .IN_WIDTH (InWidth),
      .OUT_WIDTH(OutWidth)
  ) u_replay (
      .clk_o     (clk),
      .in_o      ({rst_n, ctl, dec}),
      .expected_o(expected),
      .out_i     (result),
      .care_i    (care_mask(expected))
  );

endmodule
