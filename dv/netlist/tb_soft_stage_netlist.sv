// Replay of the soft stage's unit test on its netlist, composed of parts

`timescale 1ns / 1ps

module tb_soft_stage_netlist;
  import cyb_pkg::*;

  typedef llr_t [CW_PER_TICK-1:0][CW_LEN-1:0] llr_group_t;
  typedef ext_t [CW_PER_TICK-1:0][CW_LEN-1:0] ext_group_t;

  typedef struct packed {
    ctl_t                   ctl;
    logic                   wr;
    ext_group_t             ext;
    logic [CW_PER_TICK-1:0] uncorr;
  } outputs_t;

  localparam int unsigned InWidth = 1 + $bits(ctl_t) + $bits(llr_group_t) + $bits(ext_group_t);
  localparam int unsigned OutWidth = $bits(outputs_t);

  logic       clk;
  logic       rst_n;
  ctl_t       ctl;
  llr_group_t llr;
  ext_group_t ext;
  outputs_t   result;
  outputs_t   expected;

  cyb_soft_stage u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .ctl_i   (ctl),
      .llr_i   (llr),
      .ext_i   (ext),
      .ctl_o   (result.ctl),
      .wr_o    (result.wr),
      .ext_o   (result.ext),
      .uncorr_o(result.uncorr)
  );

  // The valid bit, the write strobe and the failure flags are checked on
  // every cycle. The rest of the control word is data, and must be known
  // with its valid bit, and the extrinsics with the write strobe.
  function automatic outputs_t care_mask(input outputs_t rtl);
    outputs_t mask;
    mask           = '0;
    mask.ctl       = rtl.ctl.valid ? '1 : '0;
    mask.ctl.valid = 1'b1;
    mask.wr        = 1'b1;
    mask.ext       = rtl.wr ? '1 : '0;
    mask.uncorr    = '1;
    return mask;
  endfunction

  netlist_replay #(
      .IN_WIDTH (InWidth),
      .OUT_WIDTH(OutWidth)
  ) u_replay (
      .clk_o     (clk),
      .in_o      ({rst_n, ctl, llr, ext}),
      .expected_o(expected),
      .out_i     (result),
      .care_i    (care_mask(expected))
  );

endmodule
