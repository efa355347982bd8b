// Replay of the phase estimator's unit test on the netlists of the metric and the estimator

`timescale 1ns / 1ps

`include "cpr_ports.svh"

module tb_cpr_bps_netlist;
  import cyb_cpr_pkg::*;

  logic                        clk_i;
  logic                        rst_ni;
  logic [LANES*2*SAMPLE_W-1:0] sym_i;
  logic [                 1:0] k_i;

  typedef struct packed {
    logic [NUM_SUB*PHASE_W-1:0]       b;
    logic [NUM_SUB*QUAD_W-1:0]        q;
    logic [NUM_SUB-1:0]               up;
    logic [NUM_SUB-1:0]               down;
    logic [$bits(metric_cycle_t)-1:0] metric;
  } outputs_t;

  localparam int unsigned InWidth = $bits({`CPR_BPS_IN});

  outputs_t result;
  outputs_t expected;

  // seven cyb_cpr_metric netlists and one of cyb_cpr_estimate
  tb_bps u_bench (
      .clk_i,
      .rst_ni,
      .sym_i,
      .k_i,
      .b_o     (result.b),
      .q_o     (result.q),
      .up_o    (result.up),
      .down_o  (result.down),
      .metric_o(result.metric)
  );

  // Neither unit resets its data. As in the bench, the sums are checked
  // from period 3 after each reset and the estimates from period 8, when
  // they stem from symbols of that run.
  localparam int unsigned MetricPeriods = METRIC_DEPTH;
  localparam int unsigned EstimatePeriods = EST_DEPTH;

  int unsigned periods_q = 0;

  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) periods_q <= 0;
    else if (periods_q < EstimatePeriods) periods_q <= periods_q + 1;
  end

  function automatic outputs_t care_mask(input int unsigned periods);
    outputs_t mask;
    mask        = (periods >= EstimatePeriods) ? '1 : '0;
    mask.metric = (periods >= MetricPeriods) ? '1 : '0;
    return mask;
  endfunction

  netlist_replay #(
      .IN_WIDTH(InWidth),
      .OUT_WIDTH($bits(outputs_t)),
      .COMPARE_BEFORE_EDGE(1'b1)
  ) u_replay (
      .clk_o     (clk_i),
      .in_o      ({`CPR_BPS_IN}),
      .expected_o(expected),
      .out_i     (result),
      .care_i    (care_mask(periods_q))
  );

endmodule
