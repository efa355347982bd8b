// Soft front end of one codeword
//
// Every position gets its soft input r = sat(L + alpha * W), hard decision
// and reliability |r|. The decisions' syndrome and the tournament for the 8
// least reliable positions run side by side, and the last tick turns the LRP
// positions into column syndromes for the lanes. In a chain-start pair the
// column part is known zero: decision 0, reliability 31, never an LRP.

`include "cyb_assert.svh"

module cyb_lrp_codeword
  import cyb_pkg::*;
(
    input  logic                 clk_i,
    input  alpha_t               alpha_i,
    input  logic                 chain_start_i,
    input  llr_t   [ CW_LEN-1:0] llr_i,
    input  ext_t   [ CW_LEN-1:0] ext_i,
    output synd_t                synd_o,
    output pos_t   [LRP_NUM-1:0] lrp_pos_o,
    output synd_t  [LRP_NUM-1:0] lrp_synd_o,
    output mag_t   [ CW_LEN-1:0] mag_o,
    output logic   [ CW_LEN-1:0] hd_o
);

  localparam int unsigned LATENCY = D_SOFT_IN + D_LRP + D_LRP_SYND;
  localparam int unsigned SYND_DELAY = LATENCY - D_SOFT_IN;
  localparam int unsigned SOFT_W = MAG_W + 3;

  // Soft input, decision and reliability

  // r = (alpha W + 8) / 16 + L before its saturation lies within +-93, and
  // the known zeros take +31. We register r and saturate it in the next tick,
  // because the product waits for alpha from across the boundary and the
  // tournament's first tick has time to spare.
  typedef logic signed [SOFT_W-1:0] soft_t;

  soft_t [CW_LEN-1:0] soft_d;
  soft_t [CW_LEN-1:0] soft_q;
  mag_t  [CW_LEN-1:0] mag_d;
  logic  [CW_LEN-1:0] hd_d;
  mag_t  [CW_LEN-1:0] mag_q         [1:LATENCY-1];
  logic  [CW_LEN-1:0] hd_q          [1:LATENCY-1];
  logic               chain_start_q;

  function automatic soft_t soft_sum(input llr_t llr, input ext_t ext, input alpha_t alpha);
    soft_sum_t prod;
    prod = soft_sum_t'(ext) * soft_sum_t'({1'b0, alpha});
    return soft_t'(((prod + soft_sum_t'(8)) >>> ALPHA_FRAC) + soft_sum_t'(llr));
  endfunction

  function automatic mag_t soft_mag(input soft_t value);
    soft_t size;
    size = value[SOFT_W-1] ? -value : value;
    return (size > soft_t'(LLR_LIMIT)) ? mag_t'(LLR_LIMIT) : mag_t'(size);
  endfunction

  always_comb begin
    for (int unsigned p = 0; p < CW_LEN; p++) begin
      if (chain_start_i && p < CW_HALF) begin
        soft_d[p] = soft_t'(LLR_LIMIT);
      end else begin
        soft_d[p] = soft_sum(llr_sat(llr_i[p]), ext_i[p], alpha_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    soft_q        <= soft_d;
    chain_start_q <= chain_start_i;
  end

  always_comb begin
    for (int unsigned p = 0; p < CW_LEN; p++) begin
      hd_d[p]  = soft_q[p][SOFT_W-1];
      mag_d[p] = soft_mag(soft_q[p]);
    end
  end

  // Decisions and reliabilities wait for the tournament.
  always_ff @(posedge clk_i) begin
    mag_q[1] <= mag_d;
    hd_q[1]  <= hd_d;
    for (int unsigned t = 2; t < LATENCY; t++) begin
      mag_q[t] <= mag_q[t-1];
      hd_q[t]  <= hd_q[t-1];
    end
  end

  assign mag_o = mag_q[LATENCY-1];
  assign hd_o  = hd_q[LATENCY-1];

  // Syndrome of the decisions

  synd_t synd_d;
  synd_t synd_q [SYND_DELAY];

  cyb_synd432 u_synd (
      .word_i(hd_d),
      .synd_o(synd_d)
  );

  always_ff @(posedge clk_i) begin
    synd_q[0] <= synd_d;
    for (int unsigned t = 1; t < SYND_DELAY; t++) synd_q[t] <= synd_q[t-1];
  end

  assign synd_o = synd_q[SYND_DELAY-1];

  // Tournament

  logic [ CW_LEN-1:0] excluded;
  pos_t [LRP_NUM-1:0] sorted_pos;

  assign excluded = {{(CW_LEN - CW_HALF) {1'b0}}, {CW_HALF{chain_start_q}}};

  cyb_lrp_sort u_sort (
      .clk_i     (clk_i),
      .mag_i     (mag_d),
      .excluded_i(excluded),
      .lrp_pos_o (sorted_pos)
  );

  // The look-up of the locators shares the tournament's last tick, which
  // holds one merge only, and the sort leaves that tick's register to us.
  gf_t  [LRP_NUM-1:0] loc_d;
  gf_t  [LRP_NUM-1:0] loc_q;
  pos_t [LRP_NUM-1:0] pos_q;

  for (genvar i = 0; i < LRP_NUM; i++) begin : g_locator
    cyb_locator_rom u_rom (
        .pos_i(sorted_pos[i]),
        .loc_o(loc_d[i])
    );
  end

  always_ff @(posedge clk_i) begin
    loc_q <= loc_d;
    pos_q <= sorted_pos;
  end

  // LRP column syndromes

  for (genvar i = 0; i < LRP_NUM; i++) begin : g_lrp
    gf_t   loc_sq;
    gf_t   loc_cube;
    synd_t column_d;

    // X^3 = X^2 X, X^5 = X^4 X, X^7 = (X^3)^2 X
    assign loc_sq      = gf_sq(loc_q[i]);
    assign loc_cube    = gf_mul(loc_sq, loc_q[i]);
    assign column_d.s1 = loc_q[i];
    assign column_d.s3 = loc_cube;
    assign column_d.s5 = gf_mul(gf_sq(loc_sq), loc_q[i]);
    assign column_d.s7 = gf_mul(gf_sq(loc_cube), loc_q[i]);

    always_ff @(posedge clk_i) begin
      lrp_synd_o[i] <= column_d;
      lrp_pos_o[i]  <= pos_q[i];
    end
  end

  // Assertions

`ifndef SYNTHESIS
  // No reset here, so the checks wait until the power-up contents have left
  // the pipeline.
  logic [LATENCY-1:0] settled_q;
  logic               lrp_in_range;
  logic               lrp_synd_match;

  initial settled_q = '0;

  always @(posedge clk_i) settled_q <= {settled_q[LATENCY-2:0], 1'b1};

  always_comb begin
    lrp_in_range   = 1'b1;
    lrp_synd_match = 1'b1;
    for (int unsigned i = 0; i < LRP_NUM; i++) begin
      if (lrp_pos_o[i] >= pos_t'(CW_LEN)) lrp_in_range = 1'b0;
      else if (lrp_synd_o[i] != pos_synd(32'(lrp_pos_o[i]))) lrp_synd_match = 1'b0;
    end
  end
`endif

  `CYB_ASSERT(LrpInRange, lrp_in_range, clk_i, settled_q[LATENCY-1])
  `CYB_ASSERT(LrpSyndMatchesPosition, lrp_synd_match, clk_i, settled_q[LATENCY-1])

  if (LATENCY != 7 || D_SOFT_IN != 1 || D_LRP_SYND != 1) begin : g_depth_check
    $error("cyb_lrp_codeword: the pipeline is built for 1 + D_LRP + 1 ticks");
  end

endmodule
