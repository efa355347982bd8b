// Unit testbench top of cyb_hiho: plain ports for the C++ driver

module tb_hiho
  import cyb_pkg::*;
#(
    parameter int unsigned STAGE = 0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [      $bits(ctl_t)-1:0] ctl_bits_i,
    input  logic                          valid_i,
    input  logic                          desc_valid_i,
    input  logic [          NUM_HARD-1:0] hard_en_i,
    input  logic [          NUM_HARD-1:0] anchor_i,
    input  logic [                   4:0] group_i,
    input  logic                          bypass_i,
    input  logic                          chain_start_i,
    input  logic [CW_PER_TICK*CW_LEN-1:0] dec_i,
    output logic [      $bits(ctl_t)-1:0] ctl_in_o,
    output logic [      $bits(ctl_t)-1:0] ctl_o,
    output logic [CW_PER_TICK*CW_LEN-1:0] flip_o,
    output logic [CW_PER_TICK*CW_LEN-1:0] flip_val_o,
    output logic [       CW_PER_TICK-1:0] uncorr_o,
    output logic [                  31:0] latency_o,
    output logic [                  31:0] stage_o,
    output logic [                  31:0] ctl_width_o
);

  ctl_t ctl_in;
  ctl_t ctl_out;
  logic [CW_PER_TICK-1:0][CW_LEN-1:0] flip;
  logic [CW_PER_TICK-1:0][CW_LEN-1:0] flip_val;

  // Random background, with the fields under test driven explicitly. The
  // aborted bit stays low because the top, not the stage, drops aborted
  // writes.
  always_comb begin
    ctl_in                      = ctl_t'(ctl_bits_i);
    ctl_in.valid                = valid_i;
    ctl_in.group                = group_i;
    ctl_in.desc.valid           = desc_valid_i;
    ctl_in.desc.aborted         = 1'b0;
    ctl_in.desc.profile.hard_en = hard_en_i;
    ctl_in.desc.profile.anchor  = anchor_i;
    ctl_in.desc.profile.bypass  = bypass_i;
    ctl_in.desc.chain_start     = chain_start_i;
  end

  cyb_hiho #(
      .STAGE(STAGE)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ctl_i     (ctl_in),
      .dec_i     (dec_i),
      .ctl_o     (ctl_out),
      .flip_o    (flip),
      .flip_val_o(flip_val),
      .uncorr_o  (uncorr_o)
  );

  assign ctl_in_o    = ctl_in;
  assign ctl_o       = ctl_out;
  assign flip_o      = flip;
  assign flip_val_o  = flip_val;
  assign latency_o   = L_HARD - D_READ;
  assign stage_o     = STAGE;
  assign ctl_width_o = $bits(ctl_t);

endmodule
