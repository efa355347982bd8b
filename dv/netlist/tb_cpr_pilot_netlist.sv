// Replay of the pilot detector's unit test on its synthesis netlist

`timescale 1ns / 1ps

`include "cpr_ports.svh"

module tb_cpr_pilot_netlist;
  import cyb_cpr_pkg::*;

  logic                              clk_i;
  logic                              rst_ni;
  logic                              framed_i;
  logic                              boundary_i;
  logic                              accepted_i;
  logic                              votes_i;
  logic [           PILOT_SLOTS-1:0] pilot_slot_i;
  logic [         2*PILOT_SLOTS-1:0] info_sign_x_i;
  logic [         2*PILOT_SLOTS-1:0] info_sign_y_i;
  logic [PILOT_SLOTS*2*SAMPLE_W-1:0] pilot_i;
  logic [         2*PILOT_SLOTS-1:0] sign_i;
  logic [               NUM_SUB-1:0] step_up_i;
  logic [               NUM_SUB-1:0] step_down_i;
  logic [                       1:0] k_i;
  logic [                       1:0] psel_i;
  logic [                VOTE_W-1:0] v_i;
  logic [                VOTE_W-1:0] t_i;
  logic [               FRAME_W-1:0] f_i;
  logic [                SEED_W-1:0] seed_x_i;
  logic [                SEED_W-1:0] seed_y_i;
  logic                              corr_en_i;
  logic                              bypass_i;

  typedef struct packed {
    logic                     slip;
    logic                     acq;
    logic                     loss;
    logic                     lock;
    logic [PILOT_COUNT_W-1:0] pilots;
    logic [PILOT_COUNT_W-1:0] mismatches;
    logic                     event_valid;
    logic [BACK_W-1:0]        event_back;
    logic [LANE_W-1:0]        event_lane;
    logic [QUAD_W-1:0]        event_value;
    logic                     restart;
    logic [QUAD_W-1:0]        restart_value;
  } outputs_t;

  localparam int unsigned InWidth = $bits({`CPR_PILOT_IN});

  outputs_t result;
  outputs_t expected;

  tb_pilot u_bench (
      .clk_i,
      .rst_ni,
      .framed_i,
      .boundary_i,
      .accepted_i,
      .votes_i,
      .pilot_slot_i,
      .info_sign_x_i,
      .info_sign_y_i,
      .pilot_i,
      .sign_i,
      .step_up_i,
      .step_down_i,
      .k_i,
      .psel_i,
      .v_i,
      .t_i,
      .f_i,
      .seed_x_i,
      .seed_y_i,
      .corr_en_i,
      .bypass_i,
      .slip_o         (result.slip),
      .acq_o          (result.acq),
      .loss_o         (result.loss),
      .lock_o         (result.lock),
      .pilots_o       (result.pilots),
      .mismatches_o   (result.mismatches),
      .event_valid_o  (result.event_valid),
      .event_back_o   (result.event_back),
      .event_lane_o   (result.event_lane),
      .event_value_o  (result.event_value),
      .restart_o      (result.restart),
      .restart_value_o(result.restart_value)
  );

  // The decisions, counts and event strobes are checked on every cycle. The
  // place and value of an event are data, and must be known with its strobe.
  function automatic outputs_t care_mask(input outputs_t rtl);
    outputs_t mask;
    mask               = '1;
    mask.event_back    = rtl.event_valid ? '1 : '0;
    mask.event_lane    = rtl.event_valid ? '1 : '0;
    mask.event_value   = rtl.event_valid ? '1 : '0;
    mask.restart_value = rtl.restart ? '1 : '0;
    return mask;
  endfunction

  netlist_replay #(
      .IN_WIDTH(InWidth),
      .OUT_WIDTH($bits(outputs_t)),
      .COMPARE_BEFORE_EDGE(1'b1)
  ) u_replay (
      .clk_o     (clk_i),
      .in_o      ({`CPR_PILOT_IN}),
      .expected_o(expected),
      .out_i     (result),
      .care_i    (care_mask(expected))
  );

endmodule
