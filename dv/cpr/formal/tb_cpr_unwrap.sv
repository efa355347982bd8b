// Random metrics for the concurrent twin of the unwrapping proof

`timescale 1ns / 1ps

module tb_cpr_unwrap;
  import cyb_cpr_pkg::*;

  localparam int unsigned Cycles = 200000;
  localparam int unsigned Bits = $bits(metric_cycle_t);

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic          rst_n = 1'b1;
  metric_cycle_t metric = '0;
  k_t            k = 2'd2;
  estimate_t     estimate;

  cyb_cpr_estimate u_estimate (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .metric_i(metric),
      .k_i     (k),
      .est_o   (estimate)
  );

  cyb_cpr_unwrap_check u_check (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .phase_i(u_estimate.phase_q),
      .est_i  (estimate),
      .fill_i (u_estimate.fill_q)
  );

  // counts
  int unsigned downs = 0;
  int unsigned ups = 0;
  int unsigned half_jumps = 0;
  int unsigned resets = 0;

  always_ff @(posedge clk) begin
    int d;
    if (rst_n && u_check.live) begin
      for (int j = 0; j < NUM_SUB; j++) begin
        downs += int'(estimate.step[j].down);
        ups += int'(estimate.step[j].up);
        if (j > 0) begin
          d = int'(estimate.b[j]) - int'(estimate.b[j-1]);
          if (d == 8 || d == -8) half_jumps++;
        end
      end
    end
  end

  // A phase that walks around the 16 test phases, with a jump now and then
  // across the wrap, gives the estimator real steps in both directions.
  int unsigned seed = 1;
  int unsigned target = 8;
  int unsigned mode = 0;
  int unsigned reset_at = 0;

  function automatic metric_t phase_metric(int unsigned b, int unsigned centre);
    int unsigned distance;
    distance = (b > centre) ? b - centre : centre - b;
    if (distance > PHASES / 2) distance = PHASES - distance;
    return metric_t'(distance * 400 + $urandom_range(0, 300));
  endfunction

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    #0.5 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);

      // modes: a walking phase, random sums, and ties
      if (cycle % 5000 == 0) mode = $urandom_range(0, 3);
      if (cycle % 30000 == 0) reset_at = cycle + $urandom_range(100, 29999);
      if (cycle == reset_at) begin
        rst_n <= 1'b0;
        resets++;
      end else begin
        rst_n <= 1'b1;
      end
      if ($urandom_range(0, 99) < 2) k <= k_t'($urandom_range(0, 3));

      for (int j = 0; j < NUM_SUB; j++) begin
        unique case (mode)
          0, 1: begin
            if ($urandom_range(0, 99) < 30)
              target = (target + PHASES - 1 + $urandom_range(0, 2)) % PHASES;
            if ($urandom_range(0, 999) < 5) target = $urandom_range(0, PHASES - 1);
            for (int b = 0; b < PHASES; b++) metric[j][b] <= phase_metric(b, target);
          end
          2: begin
            for (int b = 0; b < PHASES; b++) metric[j][b] <= metric_t'($urandom_range(0, 7200));
          end
          default: begin
            for (int b = 0; b < PHASES; b++) metric[j][b] <= metric_t'(450 * SUB);
          end
        endcase
      end
    end

    $display("down-steps %0d, up-steps %0d, half jumps %0d, resets %0d", downs, ups, half_jumps,
             resets);
    if (downs > 1000 && ups > 1000 && half_jumps > 100 && resets > 3) begin
      $display("PASS cpr_formal_unwrap_sva");
    end else begin
      $display("FAIL cpr_formal_unwrap_sva: too few steps or resets reached the checks");
    end
    $finish;
  end

endmodule
