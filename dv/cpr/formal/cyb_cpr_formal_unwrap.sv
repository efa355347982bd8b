// Estimator with free arg-min results, for the unwrapping proof

module cyb_cpr_formal_unwrap
  import cyb_cpr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input k_t   k_i
);

  // The proof starts in reset. Only the solver sees this initial value.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // The metrics are tied to zero, and the arg-min register is a cut point,
  // so every phase is free in every tick.
  estimate_t estimate;

  cyb_cpr_estimate u_estimate (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .metric_i('0),
      .k_i     (k_i),
      .est_o   (estimate)
  );

  cyb_cpr_unwrap_check u_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .phase_i(u_estimate.phase_q),
      .est_i  (estimate),
      .fill_i (u_estimate.fill_q)
  );

endmodule
