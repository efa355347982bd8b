// Phase estimate of one polarization
//
// We add the metric of each sub-block and of its K neighbours on either side
// into a window sum, across cycle boundaries, and pick the test phase with
// the smallest sum in an arg-min tree over two ticks. The unwrapper turns
// jumps of more than half the phase range between neighbouring estimates
// into quadrant steps, and carries the last estimate and quadrant count into
// the next cycle.

`include "cyb_assert.svh"

module cyb_cpr_estimate
  import cyb_cpr_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  metric_cycle_t metric_i,
    input  k_t            k_i,
    output estimate_t     est_o
);

  // stream of sub-blocks around one cycle
  localparam int unsigned SPAN = NUM_SUB + 2 * K_MAX;
  localparam int unsigned WINDOW_MAX = (2 * K_MAX + 1) * SUB * 2 * ERR_MAX * ERR_MAX;

  // low half of the carry-select adder
  localparam int unsigned LOW_W = WINDOW_W / 2;

  // arg-min levels in the first tick
  localparam int unsigned FIRST_LEVELS = 2;
  localparam int unsigned FINALISTS = PHASES >> FIRST_LEVELS;

  // advances since the reset, enough to tell which depths hold the stream
  localparam int unsigned FILL_MAX = EST_DEPTH - 1;
  localparam int unsigned FILL_W = $clog2(FILL_MAX + 1);
  localparam int unsigned HISTORY_FILL = METRIC_DEPTH + 1;
  localparam int unsigned UNWRAP_FILL = EST_DEPTH - 1;

  localparam estimate_t EST_RESET = '{b: {NUM_SUB{phase_t'(PHASE_MID)}}, q: '0, step: '0};

  typedef window_t [PHASES-1:0] window_sub_t;

  typedef struct packed {
    window_t sum;
    phase_t  b;
  } candidate_t;

  typedef candidate_t [FINALISTS-1:0] finalists_t;

  typedef struct packed {
    window_t sums;
    window_t carries;
  } saved_t;

  logic          [ FILL_W-1:0] fill_q;
  metric_cycle_t               metric_q;
  metric_sub_t   [  K_MAX-1:0] history_d;
  metric_sub_t   [  K_MAX-1:0] history_q;
  metric_sub_t   [   SPAN-1:0] stream;
  window_sub_t   [NUM_SUB-1:0] window_d;
  window_sub_t   [NUM_SUB-1:0] window_q;
  finalists_t    [NUM_SUB-1:0] finalist_d;
  finalists_t    [NUM_SUB-1:0] finalist_q;
  phase_t        [NUM_SUB-1:0] phase_d;
  phase_t        [NUM_SUB-1:0] phase_q;
  estimate_t                   est_d;
  estimate_t                   est_q;

  // The register at depth d holds a cycle of the stream once d advances
  // have passed since the reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else if (fill_q != FILL_W'(FILL_MAX)) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  // Depth 4: metric of the cycle
  always_ff @(posedge clk_i) begin
    metric_q <= metric_i;
  end

  // Depth 5: history and window sums
  //
  // The history loads zero until the cycle at depth 4 is in the stream,
  // because sub-blocks before stream index 0 count as M = 0. The metric
  // pipeline has no reset and still holds the cycles from before it.
  assign history_d = (fill_q >= FILL_W'(HISTORY_FILL)) ? metric_q[NUM_SUB-1-:K_MAX] : '0;

  always_ff @(posedge clk_i) begin
    history_q <= history_d;
  end

  always_comb begin
    for (int unsigned s = 0; s < K_MAX; s++) begin
      stream[s] = history_q[s];
      stream[K_MAX+NUM_SUB+s] = metric_i[s];
    end
    for (int unsigned j = 0; j < NUM_SUB; j++) begin
      stream[K_MAX+j] = metric_q[j];
    end
  end

  // K and the look-ahead metrics both arrive late in the tick from the
  // ports. We therefore add the window of every K in carry-save form, with
  // the look-ahead terms last, and K only picks the pair of rows that a
  // carry-select adder resolves.
  function automatic saved_t add_saved(saved_t a, window_t b);
    add_saved.sums = a.sums ^ a.carries ^ b;
    add_saved.carries = ((a.sums & a.carries) | (a.sums & b) | (a.carries & b)) << 1;
  endfunction

  function automatic window_t resolve(saved_t a);
    logic [LOW_W:0] low;
    logic [WINDOW_W-LOW_W-1:0] high;
    logic [WINDOW_W-LOW_W-1:0] high_carry;

    low = a.sums[LOW_W-1:0] + a.carries[LOW_W-1:0];
    high = a.sums[WINDOW_W-1:LOW_W] + a.carries[WINDOW_W-1:LOW_W];
    high_carry = a.sums[WINDOW_W-1:LOW_W] + a.carries[WINDOW_W-1:LOW_W] + 1'b1;
    resolve = {low[LOW_W] ? high_carry : high, low[LOW_W-1:0]};
  endfunction

  always_comb begin
    for (int unsigned j = 0; j < NUM_SUB; j++) begin
      for (int unsigned b = 0; b < PHASES; b++) begin
        saved_t early;
        saved_t [K_MAX:0] rows;

        for (int unsigned k = 0; k <= K_MAX; k++) begin
          saved_t row;

          // registered terms
          if (k == 0) begin
            early = '{sums: WINDOW_W'(stream[j+K_MAX][b]), carries: '0};
          end else begin
            early = add_saved(early, WINDOW_W'(stream[j+K_MAX-k][b]));
            if (j + k < NUM_SUB) begin
              early = add_saved(early, WINDOW_W'(stream[j+K_MAX+k][b]));
            end
          end

          // look-ahead terms
          row = early;
          for (int unsigned m = 1; m <= k; m++) begin
            if (j + m >= NUM_SUB) begin
              row = add_saved(row, WINDOW_W'(metric_i[j+m-NUM_SUB][b]));
            end
          end
          rows[k] = row;
        end

        window_d[j][b] = resolve(rows[k_i]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    window_q <= window_d;
  end

  // Depth 6: arg-min down to the finalists
  //
  // The lower half of each pair always holds the smaller phases, so it
  // wins a tie.
  function automatic candidate_t lower(candidate_t low, candidate_t high);
    lower = (high.sum < low.sum) ? high : low;
  endfunction

  always_comb begin
    candidate_t [PHASES-1:0] candidates;

    for (int unsigned j = 0; j < NUM_SUB; j++) begin
      for (int unsigned b = 0; b < PHASES; b++) begin
        candidates[b] = '{sum: window_q[j][b], b: phase_t'(b)};
      end
      for (int unsigned level = 1; level <= FIRST_LEVELS; level++) begin
        for (int unsigned i = 0; i < (PHASES >> level); i++) begin
          candidates[i] = lower(candidates[2*i], candidates[2*i+1]);
        end
      end
      finalist_d[j] = candidates[FINALISTS-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    finalist_q <= finalist_d;
  end

  // Depth 7: estimates
  always_comb begin
    finalists_t candidates;

    for (int unsigned j = 0; j < NUM_SUB; j++) begin
      candidates = finalist_q[j];
      for (int unsigned width = FINALISTS / 2; width >= 1; width /= 2) begin
        for (int unsigned i = 0; i < width; i++) begin
          candidates[i] = lower(candidates[2*i], candidates[2*i+1]);
        end
      end
      phase_d[j] = candidates[0].b;
    end
  end

  always_ff @(posedge clk_i) begin
    phase_q <= phase_d;
  end

  // Depth 8: unwrapping
  //
  // The quadrant count of each sub-block is the carry plus the steps up to
  // it. The carry is the last estimate and count of the cycle before, which
  // the reset sets to 8 and 0 and which holds until the stream arrives.
  always_comb begin
    phase_t                  previous;
    quad_t                   count;
    logic signed [PHASE_W:0] jump;

    previous = est_q.b[NUM_SUB-1];
    count = est_q.q[NUM_SUB-1];
    for (int unsigned j = 0; j < NUM_SUB; j++) begin
      jump = signed'({1'b0, phase_q[j]}) - signed'({1'b0, previous});
      est_d.step[j].down = int'(jump) > int'(PHASE_MID);
      est_d.step[j].up = int'(jump) < -int'(PHASE_MID);
      count = count + quad_t'(est_d.step[j].up) - quad_t'(est_d.step[j].down);
      est_d.b[j] = phase_q[j];
      est_d.q[j] = count;
      previous = phase_q[j];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_q <= EST_RESET;
    end else if (fill_q >= FILL_W'(UNWRAP_FILL)) begin
      est_q <= est_d;
    end
  end

  assign est_o = est_q;

  // Assertions

`ifndef SYNTHESIS
  logic                 window_live;
  logic                 phase_live;
  logic                 window_in_range;
  phase_t [NUM_SUB-1:0] phase_reference;
  phase_t               carry_b_q;
  quad_t                carry_q_q;
  logic                 unwrap_consistent;
  logic                 one_step_kind;
  logic                 step_seen;
  logic                 tie_seen;
  logic                 half_jump_seen;

  assign window_live = fill_q >= FILL_W'(METRIC_DEPTH + 2);
  assign phase_live  = fill_q >= FILL_W'(METRIC_DEPTH + 4);

  // plain arg-min with the lowest phase on a tie
  always_comb begin
    window_in_range = 1'b1;
    for (int unsigned j = 0; j < NUM_SUB; j++) begin
      phase_reference[j] = '0;
      for (int unsigned b = 0; b < PHASES; b++) begin
        window_in_range &= 32'(window_q[j][b]) <= WINDOW_MAX;
        if (window_q[j][b] < window_q[j][phase_reference[j]]) begin
          phase_reference[j] = phase_t'(b);
        end
      end
    end
  end

  // carry of the cycle before, as the unwrapper saw it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_b_q <= phase_t'(PHASE_MID);
      carry_q_q <= '0;
    end else begin
      carry_b_q <= est_q.b[NUM_SUB-1];
      carry_q_q <= est_q.q[NUM_SUB-1];
    end
  end

  always_comb begin
    phase_t previous;
    quad_t  count;
    int     jump;

    unwrap_consistent = 1'b1;
    one_step_kind = 1'b1;
    step_seen = 1'b0;
    half_jump_seen = 1'b0;
    previous = carry_b_q;
    count = carry_q_q;
    for (int unsigned j = 0; j < NUM_SUB; j++) begin
      jump = int'(est_q.b[j]) - int'(previous);
      one_step_kind &= !(est_q.step[j].up && est_q.step[j].down);
      unwrap_consistent &= est_q.step[j].up == (jump < -int'(PHASE_MID));
      unwrap_consistent &= est_q.step[j].down == (jump > int'(PHASE_MID));
      if (est_q.step[j].up) count = count + 1'b1;
      if (est_q.step[j].down) count = count - 1'b1;
      unwrap_consistent &= est_q.q[j] == count;
      step_seen |= est_q.step[j].up || est_q.step[j].down;
      half_jump_seen |= jump == int'(PHASE_MID) || jump == -int'(PHASE_MID);
      previous = est_q.b[j];
    end
  end

  always_comb begin
    tie_seen = 1'b0;
    for (int unsigned j = 0; j < NUM_SUB; j++) begin
      tie_seen |= finalist_q[j][0].sum == finalist_q[j][1].sum;
    end
  end
`endif

  `CYB_ASSERT(WindowInRange, window_live |-> window_in_range, clk_i, rst_ni)
  `CYB_ASSERT(ArgMinLowest, phase_live |-> phase_q == $past(phase_reference, 2), clk_i, rst_ni)
  `CYB_ASSERT(OneStepKind, one_step_kind, clk_i, rst_ni)
  `CYB_ASSERT(StepsMatchEstimates, unwrap_consistent, clk_i, rst_ni)
  `CYB_COVER(WindowK0, window_live && k_i == 2'd0, clk_i, rst_ni)
  `CYB_COVER(WindowK3, window_live && k_i == 2'd3, clk_i, rst_ni)
  `CYB_COVER(FinalistTie, phase_live && tie_seen, clk_i, rst_ni)
  `CYB_COVER(UnwrapStep, step_seen, clk_i, rst_ni)
  `CYB_COVER(HalfJumpNoStep, half_jump_seen, clk_i, rst_ni)

endmodule
