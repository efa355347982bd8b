// Blind phase search metric of one sub-block
//
// We register the 16 symbols, then rotate each by every test phase, decide
// both components and add the squared errors of each symbol group. The next
// tick adds the groups into M(b) for the 16 phases. The phases are generate
// constants, so synthesis builds constant multipliers for the rotations.

`include "cyb_assert.svh"

// The full lint pass names this hierarchical block after its parameter set
// (cyb_cpr_metric_8), which no longer matches the file name.
/* verilator lint_off DECLFILENAME */
module cyb_cpr_metric
  import cyb_cpr_pkg::*;
#(
    // symbols of the sub-block, reduced only for layout
    parameter int unsigned NUM_SYMBOLS = SUB
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  sym_t        [NUM_SYMBOLS-1:0] sym_i,
    output metric_sub_t                   sum_o
);

  // With --hierarchical, the simulator builds the 14 sub-blocks of the top
  // from one model.
  /* verilator hier_block */

  // Groups of eight symbols, two at full size, keep the rotation, the
  // decision and the first adder tree within one tick, and cost fewer flops
  // than the errors.
  localparam int unsigned GROUP_SIZE = SUB / 2;
  localparam int unsigned GROUPS = NUM_SYMBOLS / GROUP_SIZE;
  localparam int unsigned GROUP_W = DIST_W + $clog2(GROUP_SIZE);
  localparam int unsigned DIST_MAX = 2 * ERR_MAX * ERR_MAX;
  localparam int unsigned GROUP_MAX = GROUP_SIZE * DIST_MAX;
  localparam int unsigned METRIC_MAX = NUM_SYMBOLS * DIST_MAX;

  // decision bits: the levels repeat every 2A inside -4A to 4A
  localparam int unsigned LEVEL_BIT = $clog2(AMP);
  localparam int unsigned INSIDE_BIT = $clog2(4 * AMP);

  typedef logic [GROUP_W-1:0] group_sum_t;
  typedef group_sum_t [GROUPS-1:0] group_sums_t;

  sym_t        [NUM_SYMBOLS-1:0] sym_q;
  group_sums_t [     PHASES-1:0] group_d;
  group_sums_t [     PHASES-1:0] group_q;
  metric_sub_t                   sum_d;
  metric_sub_t                   sum_q;

  // Inside -4A to 4A the decision error is the value modulo 2A less A, so
  // we read its magnitude from the low bits. The compares of the package's
  // decision_error cost too much time in this tick. Outside, and at -A, the
  // error saturates.
  function automatic logic [ERR_MAG_W-1:0] error_magnitude(logic signed [ROT_W-1:0] v);
    logic [ERR_MAG_W-1:0] low;

    low = v[LEVEL_BIT-1:0];
    if (v[ROT_W-1:INSIDE_BIT] != '0 && v[ROT_W-1:INSIDE_BIT] != '1) begin
      error_magnitude = ERR_MAG_W'(ERR_MAX);
    end else if (v[LEVEL_BIT]) begin
      error_magnitude = low;
    end else if (low == '0) begin
      error_magnitude = ERR_MAG_W'(ERR_MAX);
    end else begin
      error_magnitude = -low;
    end
  endfunction

  function automatic dist_t sym_distance(rot_t v);
    logic [ERR_MAG_W-1:0] magnitude_i;
    logic [ERR_MAG_W-1:0] magnitude_q;

    magnitude_i  = error_magnitude(v.i);
    magnitude_q  = error_magnitude(v.q);
    sym_distance = DIST_W'(magnitude_i * magnitude_i) + DIST_W'(magnitude_q * magnitude_q);
  endfunction

  if (ERR_MAX != AMP - 1 || ERR_MAG_W != LEVEL_BIT) begin : g_decision_check
    $error("cyb_cpr_metric: the error magnitude is built for ERR_MAX = A - 1");
  end

  if (NUM_SYMBOLS == 0 || NUM_SYMBOLS % GROUP_SIZE != 0) begin : g_size_check
    $error("cyb_cpr_metric: NUM_SYMBOLS must be a multiple of %0d", GROUP_SIZE);
  end

  // Depth 1: symbols
  always_ff @(posedge clk_i) begin
    sym_q <= sym_i;
  end

  // Depth 2: distances of each group
  for (genvar b = 0; b < PHASES; b++) begin : g_phase
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      always_comb begin
        group_d[b][g] = '0;
        for (int unsigned s = 0; s < GROUP_SIZE; s++) begin
          group_d[b][g] += GROUP_W'(sym_distance(rotate_fine(sym_q[g*GROUP_SIZE+s], phase_t'(b))));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    group_q <= group_d;
  end

  // Depth 3: sums
  always_comb begin
    for (int unsigned b = 0; b < PHASES; b++) begin
      sum_d[b] = '0;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        sum_d[b] += METRIC_W'(group_q[b][g]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sum_q <= sum_d;
  end

  assign sum_o = sum_q;

  // Assertions

`ifndef SYNTHESIS
  // The data registers have no reset and start at any value, so a stage is
  // checked only once it has been loaded since the reset, and in four-state
  // runs only when the symbols it came from were known.
  logic [1:0] loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= '0;
    end else if (loaded_q != 2'(METRIC_DEPTH)) begin
      loaded_q <= loaded_q + 1'b1;
    end
  end

  logic group_in_range;
  logic sum_in_range;
  logic sum_zero;
  logic sum_full;

  always_comb begin
    group_in_range = 1'b1;
    sum_in_range = 1'b1;
    sum_zero = 1'b0;
    sum_full = 1'b0;
    for (int unsigned b = 0; b < PHASES; b++) begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        group_in_range &= 32'(group_q[b][g]) <= GROUP_MAX;
      end
      sum_in_range &= 32'(sum_q[b]) <= METRIC_MAX;
      sum_zero |= sum_q[b] == '0;
      sum_full |= 32'(sum_q[b]) == METRIC_MAX;
    end
  end
`endif

  `CYB_ASSERT(GroupInRange, loaded_q >= 2'd2 && !$isunknown($past(sym_i, 2)) |-> group_in_range,
              clk_i, rst_ni)
  `CYB_ASSERT(SumInRange, loaded_q == 2'(METRIC_DEPTH) && !$isunknown($past(sym_i, 3))
                          |-> sum_in_range, clk_i, rst_ni)
  `CYB_ASSERT(SumKnown, loaded_q == 2'(METRIC_DEPTH) && !$isunknown($past(sym_i, 3))
                        |-> !$isunknown(sum_q), clk_i, rst_ni)
  `CYB_COVER(SumZero, sum_zero, clk_i, rst_ni)
  `CYB_COVER(SumFull, sum_full, clk_i, rst_ni)

endmodule
