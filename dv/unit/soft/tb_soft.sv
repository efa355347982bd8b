// Unit testbench top of cyb_soft_stage: plain ports for the C++ driver

module tb_soft
  import cyb_pkg::*;
#(
    parameter int unsigned STAGE = 0,
    parameter int unsigned LANES = TP_MAX
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                valid_i,
    input  logic [                         4:0] group_i,
    input  logic                                desc_valid_i,
    input  logic [                         3:0] tag_i,
    input  logic [                        15:0] epoch_i,
    input  logic                                chain_start_i,
    input  logic                                bypass_i,
    input  logic [                         6:0] tp_i,
    input  logic [                         4:0] alpha_i,
    input  logic [                         4:0] beta_i,
    input  logic [                         6:0] other_tp_i,
    input  logic [                         4:0] other_alpha_i,
    input  logic [                         4:0] other_beta_i,
    input  logic [CW_PER_TICK*CW_LEN*LLR_W-1:0] llr_i,
    input  logic [CW_PER_TICK*CW_LEN*EXT_W-1:0] ext_i,
    output logic                                valid_o,
    output logic [                         4:0] group_o,
    output logic                                desc_valid_o,
    output logic [                         3:0] tag_o,
    output logic [                        15:0] epoch_o,
    output logic                                chain_start_o,
    output logic                                bypass_o,
    output logic [                         6:0] tp_o,
    output logic                                wr_o,
    output logic [CW_PER_TICK*CW_LEN*EXT_W-1:0] ext_o,
    output logic [             CW_PER_TICK-1:0] uncorr_o
);

  ctl_t ctl_in;
  ctl_t ctl_out;

  // The other soft stages get settings of their own, so a stage that read
  // the wrong entry of the profile would be seen.
  always_comb begin
    ctl_in = '0;
    ctl_in.valid = valid_i;
    ctl_in.group = group_i;
    ctl_in.desc.valid = desc_valid_i;
    ctl_in.desc.tag = tag_i;
    ctl_in.desc.epoch = epoch_i;
    ctl_in.desc.chain_start = chain_start_i;
    ctl_in.desc.chain_next = epoch_i[0];
    ctl_in.desc.aborted = epoch_i[1];
    ctl_in.desc.profile.bypass = bypass_i;
    ctl_in.desc.profile.hard_en = epoch_i[3:2];
    for (int unsigned s = 0; s < NUM_SOFT; s++) begin
      ctl_in.desc.profile.soft_stage[s] = soft_cfg_t'{
          tp: other_tp_i,
          alpha: other_alpha_i,
          beta: other_beta_i
      };
    end
    ctl_in.desc.profile.soft_stage[STAGE] = soft_cfg_t'{tp: tp_i, alpha: alpha_i, beta: beta_i};
  end

  cyb_soft_stage #(
      .STAGE(STAGE),
      .LANES(LANES)
  ) u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .ctl_i   (ctl_in),
      .llr_i   (llr_i),
      .ext_i   (ext_i),
      .ctl_o   (ctl_out),
      .wr_o    (wr_o),
      .ext_o   (ext_o),
      .uncorr_o(uncorr_o)
  );

  assign valid_o       = ctl_out.valid;
  assign group_o       = ctl_out.group;
  assign desc_valid_o  = ctl_out.desc.valid;
  assign tag_o         = ctl_out.desc.tag;
  assign epoch_o       = ctl_out.desc.epoch;
  assign chain_start_o = ctl_out.desc.chain_start;
  assign bypass_o      = ctl_out.desc.profile.bypass;
  assign tp_o          = ctl_out.desc.profile.soft_stage[STAGE].tp;

endmodule
