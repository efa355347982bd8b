// Replay of the delay line's unit test on its synthesis netlist

`timescale 1ns / 1ps

`include "cpr_ports.svh"

module tb_cpr_delay_netlist;
  import cyb_cpr_pkg::*;

  logic                        clk_i;
  logic                        rst_ni;
  logic [LANES*2*SAMPLE_W-1:0] stream_i;
  logic                        bypass_i;
  logic                        frame_start_i;
  logic                        event_valid_i;
  logic [          BACK_W-1:0] event_back_i;
  logic [          LANE_W-1:0] event_lane_i;
  logic [          QUAD_W-1:0] event_value_i;
  logic                        restart_i;
  logic [          QUAD_W-1:0] restart_value_i;
  logic                        lock_i;

  typedef struct packed {
    logic [LANES*2*SAMPLE_W-1:0] out;
    logic                        frame_start;
    logic                        slip;
    logic                        lock;
  } outputs_t;

  localparam int unsigned InWidth = $bits({`CPR_DELAY_IN});

  outputs_t result;
  outputs_t expected;

  tb_delay u_bench (
      .clk_i,
      .rst_ni,
      .stream_i,
      .bypass_i,
      .frame_start_i,
      .event_valid_i,
      .event_back_i,
      .event_lane_i,
      .event_value_i,
      .restart_i,
      .restart_value_i,
      .lock_i,
      .out_o        (result.out),
      .frame_start_o(result.frame_start),
      .slip_o       (result.slip),
      .lock_o       (result.lock)
  );

  // The symbols have no reset. The bench checks them from period 35 after
  // each reset, when the line holds the symbols of that run, and so do we.
  localparam int unsigned OutPeriods = OUT_DEPTH;

  int unsigned periods_q = 0;

  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) periods_q <= 0;
    else if (periods_q < OutPeriods) periods_q <= periods_q + 1;
  end

  function automatic outputs_t care_mask(input int unsigned periods);
    outputs_t mask;
    mask     = '1;
    mask.out = (periods >= OutPeriods) ? '1 : '0;
    return mask;
  endfunction

  netlist_replay #(
      .IN_WIDTH(InWidth),
      .OUT_WIDTH($bits(outputs_t)),
      .COMPARE_BEFORE_EDGE(1'b1)
  ) u_replay (
      .clk_o     (clk_i),
      .in_o      ({`CPR_DELAY_IN}),
      .expected_o(expected),
      .out_i     (result),
      .care_i    (care_mask(periods_q))
  );

endmodule
