// BCH engine lane
//
// A lane decodes one Chase test pattern of one codeword per tick. It adds the
// pattern's LRP column syndromes to the hard-decision syndrome, solves
// Peterson's t = 4 system in closed form, and turns the locator into an
// affine polynomial c4 u^4 + c2 u^2 + c1 u = r whose 9 x 9 GF(2) system is
// solved by a Gaussian elimination over three stages. The decode succeeds when
// the roots are as many as the degree, distinct, valid and not forbidden.
// Instead of recomputing syndromes from the roots, we check that the locator
// satisfies all four of Newton's identities, which holds by construction for
// degree 3 and 4 and takes det = 0 and one more sum for degree 1 and 2.

`include "cyb_assert.svh"

module cyb_bch_lane
  import cyb_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  tp_t                       lane_idx_i,
    input  logic                      valid_i,
    input  tp_t                       tp_i,
    input  logic                      chain_start_i,
    input  synd_t                     synd_i,
    input  synd_t       [LRP_NUM-1:0] lrp_synd_i,
    output bch_result_t               result_o
);

  // With --hierarchical, the lane is built once as its own simulation model.
  // A flat model of a few thousand lanes takes hours to build.
  /* verilator hier_block */

  // The logic needs eight register stages. The remaining stages of D_LANE
  // only delay the result, where the lane state is narrowest.
  localparam int unsigned LOGIC_STAGES = 8;
  localparam int unsigned DELAY_STAGES = D_LANE - LOGIC_STAGES;

  localparam int unsigned ROOTS = BCH_T;

  // GF(2^9) helpers

  // alpha^(step * i) for i = 0 .. 8
  function automatic gf_t [GF_M-1:0] basis_powers(input int unsigned step);
    gf_t [GF_M-1:0] powers;
    for (int unsigned i = 0; i < GF_M; i++) begin
      powers[i] = gf_alpha_pow(step * i);
    end
    return powers;
  endfunction

  localparam gf_t [GF_M-1:0] BASIS_1 = basis_powers(1);
  localparam gf_t [GF_M-1:0] BASIS_2 = basis_powers(2);
  localparam gf_t [GF_M-1:0] BASIS_4 = basis_powers(4);

  // Gaussian elimination on pivot bits first_bit .. first_bit + num_bits - 1.
  // A pair that served as a pivot is never read again, so only pairs
  // without a pivot are reduced. A target bit that no pair can clear marks
  // r as outside the image.
  function automatic lane_system_t eliminate(
      input lane_system_t state, input int unsigned first_bit, input int unsigned num_bits);
    lane_system_t            next;
    logic         [GF_M-1:0] candidate;
    logic         [GF_M-1:0] select;
    logic                    taken;
    gf_t                     pivot_image;
    gf_t                     pivot_preimage;

    next = state;
    for (int unsigned bit_idx = first_bit; bit_idx < first_bit + num_bits; bit_idx++) begin
      // lowest free pair with this bit
      for (int unsigned i = 0; i < GF_M; i++) begin
        candidate[i] = !next.pivot[i] && next.image[i][bit_idx];
      end
      taken = 1'b0;
      for (int unsigned i = 0; i < GF_M; i++) begin
        select[i] = candidate[i] && !taken;
        taken     = taken || candidate[i];
      end

      pivot_image    = '0;
      pivot_preimage = '0;
      for (int unsigned i = 0; i < GF_M; i++) begin
        if (select[i]) begin
          pivot_image |= next.image[i];
          pivot_preimage |= next.preimage[i];
        end
      end

      // reduce the other free pairs and the target
      for (int unsigned i = 0; i < GF_M; i++) begin
        if (candidate[i] && !select[i]) begin
          next.image[i] ^= pivot_image;
          next.preimage[i] ^= pivot_preimage;
        end
      end
      if (next.target[bit_idx]) begin
        next.target ^= pivot_image;
        next.partial ^= pivot_preimage;
      end
      next.conflict = next.conflict || next.target[bit_idx];
      next.pivot    = next.pivot | select;
    end
    return next;
  endfunction

  // Lane activity and stage clocks
  //
  // A stage is clocked only when the group entering it belongs to this lane
  // (tp > lane index). The activity flags travel with the groups and are
  // never gated, so a group of an earlier tp still finishes when tp drops.

  logic [LRP_NUM-1:0] pattern;
  logic               active_in;
  logic [   D_LANE:1] active_q;
  logic [   D_LANE:1] stage_en;
  logic [   D_LANE:1] stage_clk;

  assign pattern   = (lane_idx_i < tp_t'(cyb_pattern_pkg::NUM_PATTERNS))
                   ? cyb_pattern_pkg::PATTERN[lane_idx_i] : '0;
  assign active_in = valid_i && (tp_i > lane_idx_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
    end else begin
      active_q <= {active_q[D_LANE-1:1], active_in};
    end
  end

  assign stage_en = {active_q[D_LANE-1:1], active_in};

  for (genvar stage = 1; stage <= D_LANE; stage++) begin : g_gate
    cyb_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (stage_en[stage]),
        .test_en_i(1'b0),
        .clk_o    (stage_clk[stage])
    );
  end

  // Stage 1: input registers
  //
  // The LRP syndromes outside the lane's pattern are dropped before the
  // register. The lane index is tied off in every instance, so synthesis
  // removes those flops.

  lane_input_t input_d;
  lane_input_t input_q;

  always_comb begin
    input_d.synd  = synd_i;
    input_d.chain = chain_start_i;
    for (int unsigned i = 0; i < LRP_NUM; i++) begin
      input_d.lrp[i] = pattern[i] ? lrp_synd_i[i] : '0;
    end
  end

  always_ff @(posedge stage_clk[1]) begin
    input_q <= input_d;
  end

  // Stage 2: pattern syndrome and Peterson's numerators
  //
  // With sigma1 = S1 and sigma3 = S3 + S1^3 + S1 sigma2, the last two
  // equations give sigma2 = num2 / det and sigma4 = num4 / det.

  lane_poly_t poly_d;
  lane_poly_t poly_q;

  always_comb begin
    synd_t synd;
    gf_t   s1;
    gf_t   s3;
    gf_t   s5;
    gf_t   s7;
    gf_t   s1_2;
    gf_t   s1_3;
    gf_t   s1_4;
    gf_t   s1_5;
    gf_t   s1_6;
    gf_t   s1_8;
    gf_t   s1_10;
    gf_t   s3_2;
    gf_t   s5_2;
    gf_t   s1s3;
    gf_t   s1_2s3;
    gf_t   s1_4s3;
    gf_t   s1s5;
    gf_t   s3s5;
    gf_t   s1s7;
    gf_t   s3s7;

    // pattern syndrome
    synd = input_q.synd;
    for (int unsigned i = 0; i < LRP_NUM; i++) begin
      synd ^= input_q.lrp[i];
    end
    s1 = synd.s1;
    s3 = synd.s3;
    s5 = synd.s5;
    s7 = synd.s7;

    // powers and products
    s1_2 = gf_sq(s1);
    s1_4 = gf_sq(s1_2);
    s1_8 = gf_sq(s1_4);
    s3_2 = gf_sq(s3);
    s5_2 = gf_sq(s5);
    s1_3 = gf_mul(s1, s1_2);
    s1_5 = gf_mul(s1, s1_4);
    s1_6 = gf_sq(s1_3);
    s1_10 = gf_sq(s1_5);
    s1s3 = gf_mul(s1, s3);
    s1_2s3 = gf_mul(s1_2, s3);
    s1_4s3 = gf_mul(s1_4, s3);
    s1s5 = gf_mul(s1, s5);
    s3s5 = gf_mul(s3, s5);
    s1s7 = gf_mul(s1, s7);
    s3s7 = gf_mul(s3, s7);

    // numerators
    poly_d.s1 = s1;
    poly_d.s3_sum = s3 ^ s1_3;
    poly_d.det = s3_2 ^ gf_mul(s1, s1_2s3) ^ s1s5 ^ s1_6;
    poly_d.num2 = s3s5 ^ s1s7 ^ gf_mul(s1_4, s1s3) ^ s1_8;
    poly_d.num4 = s3s7 ^ gf_mul(s1s3, s3_2) ^ gf_mul(s1_2, s1s7) ^ s1_10 ^ s5_2 ^
        gf_mul(s1_2, s3s5) ^ gf_mul(s1_4, s1s5) ^ gf_mul(s1_3, s1_4s3);

    // The degree 1 and 2 branch only uses the first two equations. det = 0
    // makes its roots reproduce S5, and this sum must vanish for S7.
    poly_d.newton_ok = (s1s7 ^ gf_sq(s1s3) ^ s3s5 ^ gf_mul(s1_2, s1s5)) == '0;

    poly_d.synd_zero = synd == '0;
    poly_d.chain = input_q.chain;
  end

  always_ff @(posedge stage_clk[2]) begin
    poly_q <= poly_d;
  end

  // Stage 3: affine polynomial
  //
  // MODE_HIGH_SHIFT writes X = k + 1 / u with k^2 = sigma3 / sigma1, which
  // removes the cubic term. Scaling by g = S1 det keeps every coefficient a
  // polynomial in the syndromes: with kz = g k, the equation in u is
  // kz^4 + num2 S1^2 det kz^2 + num4 S1^4 det^3 for u^4,
  // S1^4 det^3 (num2 + kz) for u^2, S1 g^4 for u and g^4 on the right.
  // The inverse of g, needed for k, is formed beside the elimination.

  lane_affine_t affine_d;
  lane_affine_t affine_q;

  always_comb begin
    gf_t s1;
    gf_t det;
    gf_t num2;
    gf_t num3;
    gf_t num4;
    gf_t scale;
    gf_t scale_3;
    gf_t scale_4;
    gf_t det_3;
    gf_t s1_2det;
    gf_t s1_4det_3;
    gf_t shift_scaled;
    gf_t shift_scaled_2;
    logic [1:0] form;

    s1                    = poly_q.s1;
    det                   = poly_q.det;
    num2                  = poly_q.num2;
    num4                  = poly_q.num4;
    num3                  = gf_mul(det, poly_q.s3_sum) ^ gf_mul(s1, num2);  // det * sigma3

    scale                 = gf_mul(s1, det);
    scale_3               = gf_mul(scale, gf_sq(scale));
    scale_4               = gf_sq_n(scale, 2);
    det_3                 = gf_mul(det, gf_sq(det));
    s1_2det               = gf_mul(gf_sq(s1), det);
    s1_4det_3             = gf_mul(gf_sq_n(s1, 2), det_3);
    shift_scaled          = gf_sqrt(gf_mul(num3, scale));
    shift_scaled_2        = gf_sq(shift_scaled);

    affine_d.shift_scaled = shift_scaled;
    affine_d.scale_15     = gf_mul(scale_3, gf_sq_n(scale_3, 2));

    form                  = {det != '0, s1 != '0};
    unique case (form)
      2'b11: begin
        affine_d.mode = MODE_HIGH_SHIFT;
        affine_d.coef4 = gf_sq(shift_scaled_2) ^ gf_mul(gf_mul(num2, s1_2det), shift_scaled_2) ^
            gf_mul(num4, s1_4det_3);
        affine_d.coef2 = gf_mul(s1_4det_3, num2 ^ shift_scaled);
        affine_d.coef1 = gf_mul(s1, scale_4);
        affine_d.rhs = scale_4;
      end
      2'b10: begin
        affine_d.mode  = MODE_HIGH;
        affine_d.coef4 = det;
        affine_d.coef2 = num2;
        affine_d.coef1 = num3;
        affine_d.rhs   = num4;
      end
      2'b01: begin
        // S1 (z^2 + S1 z + sigma2)
        affine_d.mode  = MODE_LOW;
        affine_d.coef4 = '0;
        affine_d.coef2 = s1;
        affine_d.coef1 = gf_sq(s1);
        affine_d.rhs   = poly_q.s3_sum;
      end
      2'b00: begin
        // No roots are used. u = 0 keeps the solver in its normal range.
        affine_d.mode  = MODE_ZERO;
        affine_d.coef4 = '0;
        affine_d.coef2 = '0;
        affine_d.coef1 = gf_t'(1);
        affine_d.rhs   = '0;
      end
    endcase

    affine_d.synd_zero = poly_q.synd_zero;
    affine_d.newton_ok = poly_q.newton_ok;
    affine_d.chain     = poly_q.chain;
  end

  always_ff @(posedge stage_clk[3]) begin
    affine_q <= affine_d;
  end

  // Stage 4: system matrix and pivot bits 0 .. 2
  //
  // Column i of the matrix is L(alpha^i), and its preimage is alpha^i.

  lane_system_low_t system_low_d;
  lane_system_low_t system_low_q;

  always_comb begin
    lane_system_t state;
    gf_t scale_255;

    for (int unsigned i = 0; i < GF_M; i++) begin
      state.image[i] = gf_mul(affine_q.coef4, BASIS_4[i]) ^ gf_mul(affine_q.coef2, BASIS_2[i]) ^
          gf_mul(affine_q.coef1, BASIS_1[i]);
      state.preimage[i] = BASIS_1[i];
    end
    state.pivot    = '0;
    state.target   = affine_q.rhs;
    state.partial  = '0;
    state.conflict = 1'b0;
    state          = eliminate(state, 0, LANE_PIVOTS);

    for (int unsigned i = 0; i < GF_M; i++) begin
      system_low_d.image[i] = state.image[i][GF_M-1:LANE_CLEARED_LOW];
    end
    system_low_d.preimage  = state.preimage;
    system_low_d.pivot     = state.pivot;
    system_low_d.target    = state.target[GF_M-1:LANE_CLEARED_LOW];
    system_low_d.partial   = state.partial;
    system_low_d.conflict  = state.conflict;

    // k = kz / g, with g^-1 = (g^255)^2
    scale_255              = gf_mul(affine_q.scale_15, gf_sq_n(affine_q.scale_15, 4));
    system_low_d.shift     = gf_mul(affine_q.shift_scaled, gf_sq(scale_255));

    system_low_d.mode      = affine_q.mode;
    system_low_d.synd_zero = affine_q.synd_zero;
    system_low_d.newton_ok = affine_q.newton_ok;
    system_low_d.chain     = affine_q.chain;
  end

  always_ff @(posedge stage_clk[4]) begin
    system_low_q <= system_low_d;
  end

  // Stage 5: pivot bits 3 .. 5

  lane_system_high_t system_high_d;
  lane_system_high_t system_high_q;

  always_comb begin
    lane_system_t state;

    for (int unsigned i = 0; i < GF_M; i++) begin
      state.image[i] = {system_low_q.image[i], LANE_CLEARED_LOW'(0)};
    end
    state.preimage = system_low_q.preimage;
    state.pivot    = system_low_q.pivot;
    state.target   = {system_low_q.target, LANE_CLEARED_LOW'(0)};
    state.partial  = system_low_q.partial;
    state.conflict = system_low_q.conflict;
    state          = eliminate(state, LANE_CLEARED_LOW, LANE_PIVOTS);

    for (int unsigned i = 0; i < GF_M; i++) begin
      system_high_d.image[i] = state.image[i][GF_M-1:LANE_CLEARED_HIGH];
    end
    system_high_d.preimage  = state.preimage;
    system_high_d.pivot     = state.pivot;
    system_high_d.target    = state.target[GF_M-1:LANE_CLEARED_HIGH];
    system_high_d.partial   = state.partial;
    system_high_d.conflict  = state.conflict;
    system_high_d.shift     = system_low_q.shift;
    system_high_d.mode      = system_low_q.mode;
    system_high_d.synd_zero = system_low_q.synd_zero;
    system_high_d.newton_ok = system_low_q.newton_ok;
    system_high_d.chain     = system_low_q.chain;
  end

  always_ff @(posedge stage_clk[5]) begin
    system_high_q <= system_high_d;
  end

  // Stage 6: pivot bits 6 .. 8 and the solution set
  //
  // The pairs left without a pivot span the kernel. L is a nonzero
  // polynomial of degree 4 or less, so the kernel has at most two
  // dimensions, and the solutions are base + span(kernel1, kernel2).

  lane_roots_t            roots_d;
  lane_roots_t            roots_q;
  logic        [GF_M-1:0] free_pairs;

  always_comb begin
    lane_system_t            state;
    logic         [GF_M-1:0] first_free;
    logic         [GF_M-1:0] last_free;
    logic                    taken;
    logic                    kernel_1d;
    logic                    kernel_2d;

    for (int unsigned i = 0; i < GF_M; i++) begin
      state.image[i] = {system_high_q.image[i], LANE_CLEARED_HIGH'(0)};
    end
    state.preimage = system_high_q.preimage;
    state.pivot    = system_high_q.pivot;
    state.target   = {system_high_q.target, LANE_CLEARED_HIGH'(0)};
    state.partial  = system_high_q.partial;
    state.conflict = system_high_q.conflict;
    state          = eliminate(state, LANE_CLEARED_HIGH, GF_M - LANE_CLEARED_HIGH);

    // kernel basis
    free_pairs     = ~state.pivot;
    taken          = 1'b0;
    for (int unsigned i = 0; i < GF_M; i++) begin
      first_free[i] = free_pairs[i] && !taken;
      taken         = taken || free_pairs[i];
    end
    taken = 1'b0;
    for (int i = GF_M - 1; i >= 0; i--) begin
      last_free[i] = free_pairs[i] && !taken;
      taken        = taken || free_pairs[i];
    end
    kernel_1d = (free_pairs != '0) && (first_free == last_free);
    kernel_2d = (free_pairs != '0) && (first_free != last_free);

    roots_d.kernel1 = '0;
    roots_d.kernel2 = '0;
    for (int unsigned i = 0; i < GF_M; i++) begin
      if (first_free[i]) roots_d.kernel1 |= state.preimage[i];
      if (last_free[i]) roots_d.kernel2 |= state.preimage[i];
    end
    roots_d.base = state.partial;

    // The high modes need four distinct roots (one of them zero for
    // degree 3) and the low mode two (one of them zero for degree 1).
    unique case (system_high_q.mode)
      MODE_HIGH, MODE_HIGH_SHIFT: roots_d.solved = !state.conflict && kernel_2d;
      MODE_LOW: roots_d.solved = !state.conflict && kernel_1d && system_high_q.newton_ok;
      MODE_ZERO: roots_d.solved = system_high_q.synd_zero;
    endcase

    roots_d.shift = system_high_q.shift;
    roots_d.mode  = system_high_q.mode;
    roots_d.chain = system_high_q.chain;
  end

  always_ff @(posedge stage_clk[6]) begin
    roots_q <= roots_d;
  end

  // Stage 7: locators from the roots

  lane_locs_t locs_d;
  lane_locs_t locs_q;

  always_comb begin
    gf_t root;

    for (int unsigned m = 0; m < ROOTS; m++) begin
      root = roots_q.base;
      if (m[0]) root ^= roots_q.kernel1;
      if (m[1]) root ^= roots_q.kernel2;

      unique case (roots_q.mode)
        MODE_HIGH_SHIFT: locs_d.loc[m] = roots_q.shift ^ gf_inv(root);
        MODE_HIGH: locs_d.loc[m] = root;
        MODE_LOW: locs_d.loc[m] = (m < 2) ? root : '0;
        MODE_ZERO: locs_d.loc[m] = '0;
      endcase
    end

    locs_d.solved = roots_q.solved;
    locs_d.chain  = roots_q.chain;
  end

  always_ff @(posedge stage_clk[7]) begin
    locs_q <= locs_d;
  end

  // Stage 8: position checks
  //
  // A zero locator is the extra root of a degree-3 or degree-1 locator, or
  // an unused entry. Every other locator must be a codeword position, and
  // none may lie in the known-zero half of a chain-start pair.

  bch_result_t check_d;
  bch_result_t check_q;

  always_comb begin
    logic                   positions_ok;
    logic [LOC_COUNT_W-1:0] count;

    positions_ok = 1'b1;
    count        = '0;
    for (int unsigned m = 0; m < ROOTS; m++) begin
      if (locs_q.loc[m] != '0) begin
        count = count + LOC_COUNT_W'(1);
        if (!VALID_LOC_MASK[locs_q.loc[m]]) positions_ok = 1'b0;
        if (locs_q.chain && KNOWN_ZERO_LOC_MASK[locs_q.loc[m]]) positions_ok = 1'b0;
      end
    end

    check_d.ok    = locs_q.solved && positions_ok;
    check_d.count = check_d.ok ? count : '0;
    check_d.loc   = locs_q.loc;
  end

  always_ff @(posedge stage_clk[8]) begin
    check_q <= check_d;
  end

  // Stages 9 .. D_LANE: result delay

  bch_result_t final_result;

  if (DELAY_STAGES == 0) begin : g_no_delay
    assign final_result = check_q;
  end else begin : g_delay
    for (genvar stage = 1; stage <= DELAY_STAGES; stage++) begin : g_stage
      bch_result_t held_d;
      bch_result_t held_q;

      if (stage == 1) begin : g_first
        assign held_d = check_q;
      end else begin : g_next
        assign held_d = g_stage[stage-1].held_q;
      end

      always_ff @(posedge stage_clk[LOGIC_STAGES+stage]) begin
        held_q <= held_d;
      end
    end

    assign final_result = g_stage[DELAY_STAGES].held_q;
  end

  always_comb begin
    result_o    = final_result;
    result_o.ok = final_result.ok && active_q[D_LANE];
  end

  // Assertions

  if (D_LANE < LOGIC_STAGES) begin : g_depth_check
    $error("cyb_bch_lane needs D_LANE >= %0d", LOGIC_STAGES);
  end

  `CYB_ASSERT(LaneIdxInTable, lane_idx_i < tp_t'(cyb_pattern_pkg::NUM_PATTERNS), clk_i, rst_ni)
  `CYB_ASSERT(TpInRange, valid_i |-> (tp_i != '0 && tp_i <= tp_t'(TP_MAX)), clk_i, rst_ni)
  `CYB_ASSERT(KernelAtMost2d, active_q[5] |-> $countones(free_pairs) <= 2, clk_i, rst_ni)
  `CYB_ASSERT(ResultCountRange, result_o.ok |-> result_o.count <= LOC_COUNT_W'(BCH_T), clk_i,
              rst_ni)
  `CYB_ASSERT(ResultOnlyWhenActive, !active_q[D_LANE] |-> !result_o.ok, clk_i, rst_ni)

endmodule
