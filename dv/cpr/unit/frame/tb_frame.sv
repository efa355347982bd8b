// Unit testbench top of the frame flywheel, with the tick clock gated as in the top

module tb_frame
  import cyb_cpr_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     adv_i,
    input  logic                     frame_start_i,
    input  logic [              1:0] k_i,
    input  logic [              1:0] psel_i,
    input  logic [       VOTE_W-1:0] v_i,
    input  logic [       VOTE_W-1:0] t_i,
    input  logic [      FRAME_W-1:0] f_i,
    input  logic [       SEED_W-1:0] seed_x_i,
    input  logic [       SEED_W-1:0] seed_y_i,
    input  logic                     corr_en_i,
    input  logic                     bypass_i,
    input  logic [      EPOCH_W-1:0] epoch_i,
    output logic                     take_o,
    output logic [              1:0] k_o,
    output logic [              1:0] psel_o,
    output logic [       VOTE_W-1:0] v_o,
    output logic [       VOTE_W-1:0] t_o,
    output logic [      FRAME_W-1:0] f_o,
    output logic [       SEED_W-1:0] seed_x_o,
    output logic [       SEED_W-1:0] seed_y_o,
    output logic                     corr_en_o,
    output logic                     bypass_o,
    output logic [      EPOCH_W-1:0] epoch_o,
    output logic                     framed_o,
    output logic                     boundary_o,
    output logic                     accepted_o,
    output logic                     votes_o,
    output logic [  PILOT_SLOTS-1:0] pilot_o,
    output logic [2*PILOT_SLOTS-1:0] sign_x_o,
    output logic [2*PILOT_SLOTS-1:0] sign_y_o,
    output logic                     report_accepted_o,
    output logic                     report_missing_o,
    output logic                     report_unexpected_o,
    output logic                     report_framed_o
);

  logic          tick_clk;
  settings_t     active;
  settings_t     settings;
  frame_info_t   info;
  frame_report_t report;

  // As in the top, the reset holds the gate open, so the flywheel's flops
  // see clock edges while they are reset.
  logic          tick_en;

  assign tick_en = adv_i || !rst_ni;

  cyb_clock_gate u_tick_gate (
      .clk_i,
      .en_i     (tick_en),
      .test_en_i(1'b0),
      .clk_o    (tick_clk)
  );

  always_comb begin
    active.k       = k_i;
    active.psel    = psel_e'(psel_i);
    active.v       = v_i;
    active.t       = t_i;
    active.f       = f_i;
    active.seed_x  = seed_x_i;
    active.seed_y  = seed_y_i;
    active.corr_en = corr_en_i;
    active.bypass  = bypass_i;
  end

  cyb_cpr_frame u_frame (
      .clk_i     (tick_clk),
      .rst_ni,
      .adv_i,
      .frame_start_i,
      .active_i  (active),
      .epoch_i,
      .take_o,
      .settings_o(settings),
      .epoch_o,
      .info_o    (info),
      .report_o  (report)
  );

  assign k_o                 = settings.k;
  assign psel_o              = settings.psel;
  assign v_o                 = settings.v;
  assign t_o                 = settings.t;
  assign f_o                 = settings.f;
  assign seed_x_o            = settings.seed_x;
  assign seed_y_o            = settings.seed_y;
  assign corr_en_o           = settings.corr_en;
  assign bypass_o            = settings.bypass;
  assign framed_o            = info.framed;
  assign boundary_o          = info.boundary;
  assign accepted_o          = info.accepted;
  assign votes_o             = info.votes;
  assign pilot_o             = info.pilot;
  assign sign_x_o            = info.sign_x;
  assign sign_y_o            = info.sign_y;
  assign report_accepted_o   = report.accepted;
  assign report_missing_o    = report.missing;
  assign report_unexpected_o = report.unexpected;
  assign report_framed_o     = report.framed;

endmodule
