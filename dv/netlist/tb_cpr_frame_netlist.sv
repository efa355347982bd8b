// Replay of the frame flywheel's unit test on its synthesis netlist

`timescale 1ns / 1ps

`include "cpr_ports.svh"

module tb_cpr_frame_netlist;
  import cyb_cpr_pkg::*;

  logic                     clk_i;
  logic                     rst_ni;
  logic                     adv_i;
  logic                     frame_start_i;
  logic [              1:0] k_i;
  logic [              1:0] psel_i;
  logic [       VOTE_W-1:0] v_i;
  logic [       VOTE_W-1:0] t_i;
  logic [      FRAME_W-1:0] f_i;
  logic [       SEED_W-1:0] seed_x_i;
  logic [       SEED_W-1:0] seed_y_i;
  logic                     corr_en_i;
  logic                     bypass_i;
  logic [      EPOCH_W-1:0] epoch_i;
  logic                     take_o;
  logic [              1:0] k_o;
  logic [              1:0] psel_o;
  logic [       VOTE_W-1:0] v_o;
  logic [       VOTE_W-1:0] t_o;
  logic [      FRAME_W-1:0] f_o;
  logic [       SEED_W-1:0] seed_x_o;
  logic [       SEED_W-1:0] seed_y_o;
  logic                     corr_en_o;
  logic                     bypass_o;
  logic [      EPOCH_W-1:0] epoch_o;
  logic                     framed_o;
  logic                     boundary_o;
  logic                     accepted_o;
  logic                     votes_o;
  logic [  PILOT_SLOTS-1:0] pilot_o;
  logic [2*PILOT_SLOTS-1:0] sign_x_o;
  logic [2*PILOT_SLOTS-1:0] sign_y_o;
  logic                     report_accepted_o;
  logic                     report_missing_o;
  logic                     report_unexpected_o;
  logic                     report_framed_o;

  localparam int unsigned InWidth = $bits({`CPR_FRAME_IN});
  localparam int unsigned OutWidth = $bits({`CPR_FRAME_OUT});

  logic [OutWidth-1:0] expected;

  // The bench's clock gate and the netlist of cyb_cpr_frame behind it
  tb_frame u_bench (.*);

  // Every output is a control output or a register with a reset, so all of
  // them are compared on every cycle.
  netlist_replay #(
      .IN_WIDTH(InWidth),
      .OUT_WIDTH(OutWidth),
      .COMPARE_BEFORE_EDGE(1'b1)
  ) u_replay (
      .clk_o     (clk_i),
      .in_o      ({`CPR_FRAME_IN}),
      .expected_o(expected),
      .out_i     ({`CPR_FRAME_OUT}),
      .care_i    ('1)
  );

endmodule
