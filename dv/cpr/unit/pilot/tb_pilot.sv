// Unit testbench top of the pilot detector: plain ports for the C++ driver

module tb_pilot
  import cyb_cpr_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              framed_i,
    input  logic                              boundary_i,
    input  logic                              accepted_i,
    input  logic                              votes_i,
    input  logic [           PILOT_SLOTS-1:0] pilot_slot_i,
    input  logic [         2*PILOT_SLOTS-1:0] info_sign_x_i,
    input  logic [         2*PILOT_SLOTS-1:0] info_sign_y_i,
    input  logic [PILOT_SLOTS*2*SAMPLE_W-1:0] pilot_i,
    input  logic [         2*PILOT_SLOTS-1:0] sign_i,
    input  logic [               NUM_SUB-1:0] step_up_i,
    input  logic [               NUM_SUB-1:0] step_down_i,
    input  logic [                       1:0] k_i,
    input  logic [                       1:0] psel_i,
    input  logic [                VOTE_W-1:0] v_i,
    input  logic [                VOTE_W-1:0] t_i,
    input  logic [               FRAME_W-1:0] f_i,
    input  logic [                SEED_W-1:0] seed_x_i,
    input  logic [                SEED_W-1:0] seed_y_i,
    input  logic                              corr_en_i,
    input  logic                              bypass_i,
    output logic                              slip_o,
    output logic                              acq_o,
    output logic                              loss_o,
    output logic                              lock_o,
    output logic [         PILOT_COUNT_W-1:0] pilots_o,
    output logic [         PILOT_COUNT_W-1:0] mismatches_o,
    output logic                              event_valid_o,
    output logic [                BACK_W-1:0] event_back_o,
    output logic [                LANE_W-1:0] event_lane_o,
    output logic [                QUAD_W-1:0] event_value_o,
    output logic                              restart_o,
    output logic [                QUAD_W-1:0] restart_value_o
);

  frame_info_t                   info;
  sym_t        [PILOT_SLOTS-1:0] pilot;
  step_cycle_t                   step;
  settings_t                     settings;
  det_report_t                   report;
  cpr_event_t                    cpr_event;

  always_comb begin
    info.framed   = framed_i;
    info.boundary = boundary_i;
    info.accepted = accepted_i;
    info.votes    = votes_i;
    info.pilot    = pilot_slot_i;
    info.sign_x   = info_sign_x_i;
    info.sign_y   = info_sign_y_i;
  end

  assign pilot = pilot_i;

  for (genvar j = 0; j < NUM_SUB; j++) begin : g_step
    assign step[j].up   = step_up_i[j];
    assign step[j].down = step_down_i[j];
  end

  always_comb begin
    settings.k       = k_i;
    settings.psel    = psel_e'(psel_i);
    settings.v       = v_i;
    settings.t       = t_i;
    settings.f       = f_i;
    settings.seed_x  = seed_x_i;
    settings.seed_y  = seed_y_i;
    settings.corr_en = corr_en_i;
    settings.bypass  = bypass_i;
  end

  cyb_cpr_pilot u_pilot (
      .clk_i,
      .rst_ni,
      .info_i    (info),
      .pilot_i   (pilot),
      .sign_i,
      .step_i    (step),
      .settings_i(settings),
      .report_o  (report),
      .event_o   (cpr_event)
  );

  assign slip_o          = report.slip;
  assign acq_o           = report.acq;
  assign loss_o          = report.loss;
  assign lock_o          = report.lock;
  assign pilots_o        = report.pilots;
  assign mismatches_o    = report.mismatches;
  assign event_valid_o   = cpr_event.valid;
  assign event_back_o    = cpr_event.back;
  assign event_lane_o    = cpr_event.lane;
  assign event_value_o   = cpr_event.value;
  assign restart_o       = cpr_event.restart;
  assign restart_value_o = cpr_event.restart_value;

endmodule
