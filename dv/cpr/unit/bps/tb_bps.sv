// Unit testbench top of the phase estimator: seven metrics and one estimator

module tb_bps
  import cyb_cpr_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic [     LANES*2*SAMPLE_W-1:0] sym_i,
    input  logic [                      1:0] k_i,
    output logic [      NUM_SUB*PHASE_W-1:0] b_o,
    output logic [       NUM_SUB*QUAD_W-1:0] q_o,
    output logic [              NUM_SUB-1:0] up_o,
    output logic [              NUM_SUB-1:0] down_o,
    output logic [$bits(metric_cycle_t)-1:0] metric_o
);

  sym_lanes_t    sym;
  metric_cycle_t metric;
  estimate_t     est;

  assign sym = sym_lanes_t'(sym_i);

  // sub-block j of the cycle into metric j, its sums into slot j
  for (genvar j = 0; j < NUM_SUB; j++) begin : g_metric
    cyb_cpr_metric u_metric (
        .clk_i,
        .rst_ni,
        .sym_i(sym[SUB*j+:SUB]),
        .sum_o(metric[j])
    );
  end

  cyb_cpr_estimate u_estimate (
      .clk_i,
      .rst_ni,
      .metric_i(metric),
      .k_i     (k_t'(k_i)),
      .est_o   (est)
  );

  assign metric_o = metric;

  // flat fields for the driver
  for (genvar j = 0; j < NUM_SUB; j++) begin : g_fields
    assign b_o[PHASE_W*j+:PHASE_W] = est.b[j];
    assign q_o[QUAD_W*j+:QUAD_W]   = est.q[j];
    assign up_o[j]                 = est.step[j].up;
    assign down_o[j]               = est.step[j].down;
  end

endmodule
