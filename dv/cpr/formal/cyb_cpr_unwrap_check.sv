// Unwrapping of the estimator against the sequential rule

`include "cyb_assert.svh"

module cyb_cpr_unwrap_check
  import cyb_cpr_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input phase_t    [NUM_SUB-1:0] phase_i,
    input estimate_t               est_i,
    input logic      [        2:0] fill_i
);

  localparam int unsigned FillW = $clog2(EST_DEPTH + 1);
  localparam int Half = int'(PHASE_MID);

  // Advances since the reset. The estimate register holds a cycle of the
  // stream once EST_DEPTH of them have passed, and the arg-min register one
  // advance earlier.
  logic [FillW-1:0] fill_q;
  logic             live;
  logic             loading;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else if (fill_q != FillW'(EST_DEPTH)) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  assign live    = fill_q == FillW'(EST_DEPTH);
  assign loading = fill_q >= FillW'(EST_DEPTH - 1);

  // One sub-block after the other, from the last estimate and count of the
  // stream so far
  phase_t    last_q;
  quad_t     count_q;
  estimate_t expected_d;
  estimate_t expected_q;

  always_comb begin
    phase_t previous;
    int     count;
    int     d;

    previous = last_q;
    count = int'(count_q);
    for (int j = 0; j < NUM_SUB; j++) begin
      d = int'(phase_i[j]) - int'(previous);
      expected_d.step[j].down = 1'b0;
      expected_d.step[j].up = 1'b0;
      if (d > Half) begin
        count = count - 1;
        expected_d.step[j].down = 1'b1;
      end else if (d < -Half) begin
        count = count + 1;
        expected_d.step[j].up = 1'b1;
      end
      expected_d.b[j] = phase_i[j];
      expected_d.q[j] = quad_t'(count);
      previous = phase_i[j];
    end
  end

  // Before stream index 0 the estimate is 8 and q is 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q  <= phase_t'(PHASE_MID);
      count_q <= '0;
    end else if (loading) begin
      last_q  <= phase_i[NUM_SUB-1];
      count_q <= expected_d.q[NUM_SUB-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (loading) begin
      expected_q <= expected_d;
    end
  end

  logic estimate_ok;
  logic carry_reset_ok;
  logic fill_ok;
  logic carry_ok;

  assign estimate_ok = !live || (est_i == expected_q);
  assign carry_reset_ok = live
      || ((est_i.b[NUM_SUB-1] == phase_t'(PHASE_MID)) && (est_i.q[NUM_SUB-1] == '0));
  assign carry_ok = live
      ? ((expected_q.b[NUM_SUB-1] == last_q) && (expected_q.q[NUM_SUB-1] == count_q))
      : ((last_q == phase_t'(PHASE_MID)) && (count_q == '0));
  assign fill_ok = (fill_q <= FillW'(EST_DEPTH)) && 32'(fill_i) == ((fill_q > FillW'(EST_DEPTH - 1)) ? EST_DEPTH - 1 : 32'(fill_q));

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      UnwrapSequential : assert (estimate_ok);
      UnwrapCarryReset : assert (carry_reset_ok);
`ifdef CYB_LEMMAS
      LemmaFill : assert (fill_ok);
      LemmaCarry : assert (carry_ok);
`endif
    end
  end
`else
  `CYB_ASSERT(UnwrapSequential, estimate_ok, clk_i, rst_ni)
  `CYB_ASSERT(UnwrapCarryReset, carry_reset_ok, clk_i, rst_ni)
  `CYB_ASSERT(LemmaFill, fill_ok, clk_i, rst_ni)
  `CYB_ASSERT(LemmaCarry, carry_ok, clk_i, rst_ni)
`endif

endmodule
