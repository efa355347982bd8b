// Soft front end of one codeword
//
// Every position gets its soft input r = sat(L + alpha * W), hard decision
// and reliability |r|. The decisions' syndrome and the tournament for the 8
// least reliable positions run side by side, and the last tick turns the LRP
// positions into column syndromes for the lanes. In a chain-start pair the
// column part is known zero: decision 0, reliability 31, never an LRP.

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
  localparam mag_t KNOWN_ZERO_MAG = mag_t'(LLR_LIMIT);

  // Soft input, decision and reliability

  mag_t [CW_LEN-1:0] mag_d;
  logic [CW_LEN-1:0] hd_d;
  mag_t [CW_LEN-1:0] mag_q         [LATENCY];
  logic [CW_LEN-1:0] hd_q          [LATENCY];
  logic              chain_start_q;

  // This is soft_input() of the package, saturated and split into sign and
  // magnitude. We form -sum beside sum from the complemented product, which
  // keeps the negation off the end of the saturation.
  function automatic logic [MAG_W:0] soft_split(input llr_t llr, input ext_t ext,
                                                input alpha_t alpha);
    soft_sum_t prod;
    soft_sum_t sum;
    soft_sum_t neg;
    logic      negative;
    mag_t      mag;

    prod = soft_sum_t'(ext) * soft_sum_t'({1'b0, alpha});
    sum = ((prod + soft_sum_t'(8)) >>> ALPHA_FRAC) + soft_sum_t'(llr);
    neg = ((~prod + soft_sum_t'(8)) >>> ALPHA_FRAC) - soft_sum_t'(llr);
    negative = sum < 0;
    if (negative) mag = (neg > soft_sum_t'(LLR_LIMIT)) ? mag_t'(LLR_LIMIT) : mag_t'(neg);
    else mag = (sum > soft_sum_t'(LLR_LIMIT)) ? mag_t'(LLR_LIMIT) : mag_t'(sum);
    return {negative, mag};
  endfunction

  always_comb begin
    for (int unsigned p = 0; p < CW_LEN; p++) begin
      if (chain_start_i && p < CW_HALF) begin
        hd_d[p]  = 1'b0;
        mag_d[p] = KNOWN_ZERO_MAG;
      end else begin
        {hd_d[p], mag_d[p]} = soft_split(llr_sat(llr_i[p]), ext_i[p], alpha_i);
      end
    end
  end

  // Decisions and reliabilities wait for the tournament.
  always_ff @(posedge clk_i) begin
    mag_q[0]      <= mag_d;
    hd_q[0]       <= hd_d;
    chain_start_q <= chain_start_i;
    for (int unsigned t = 1; t < LATENCY; t++) begin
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
      .word_i(hd_q[0]),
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
      .mag_i     (mag_q[0]),
      .excluded_i(excluded),
      .lrp_pos_o (sorted_pos)
  );

  // LRP column syndromes

  for (genvar i = 0; i < LRP_NUM; i++) begin : g_lrp
    gf_t   loc;
    gf_t   loc_sq;
    gf_t   loc_cube;
    synd_t column_d;

    cyb_locator_rom u_rom (
        .pos_i(sorted_pos[i]),
        .loc_o(loc)
    );

    // X^3 = X^2 X, X^5 = X^4 X, X^7 = (X^3)^2 X
    assign loc_sq      = gf_sq(loc);
    assign loc_cube    = gf_mul(loc_sq, loc);
    assign column_d.s1 = loc;
    assign column_d.s3 = loc_cube;
    assign column_d.s5 = gf_mul(gf_sq(loc_sq), loc);
    assign column_d.s7 = gf_mul(gf_sq(loc_cube), loc);

    always_ff @(posedge clk_i) begin
      lrp_synd_o[i] <= column_d;
      lrp_pos_o[i]  <= sorted_pos[i];
    end
  end

  if (LATENCY != 7 || D_SOFT_IN != 1 || D_LRP_SYND != 1) begin : g_depth_check
    $error("cyb_lrp_codeword: the pipeline is built for 1 + D_LRP + 1 ticks");
  end

endmodule
