// Candidate selection and extrinsic of the 12 codewords of a group

`include "cyb_assert.svh"

module cyb_select
  import cyb_pkg::*;
#(
    parameter int unsigned LANES = TP_MAX
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       valid_i,
    input  tp_t                                        tp_i,
    input  beta_t                                      beta_i,
    input  logic                                       chain_start_i,
    input  bch_result_t [CW_PER_TICK-1:0][  LANES-1:0] result_i,
    input  mag_t        [CW_PER_TICK-1:0][ CW_LEN-1:0] mag_i,
    input  logic        [CW_PER_TICK-1:0][ CW_LEN-1:0] hd_i,
    input  pos_t        [CW_PER_TICK-1:0][LRP_NUM-1:0] lrp_pos_i,
    output logic                                       valid_o,
    output ext_t        [CW_PER_TICK-1:0][ CW_LEN-1:0] ext_o,
    output logic        [CW_PER_TICK-1:0]              uncorr_o
);

  localparam int unsigned LATENCY = D_METRIC + D_BEST + D_EXT;

  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[LATENCY-1];

  logic [CW_PER_TICK-1:0] found;

  for (genvar u = 0; u < CW_PER_TICK; u++) begin : g_word
    cyb_select_codeword #(
        .LANES(LANES)
    ) u_codeword (
        .clk_i        (clk_i),
        .tp_i         (tp_i),
        .beta_i       (beta_i),
        .chain_start_i(chain_start_i),
        .result_i     (result_i[u]),
        .mag_i        (mag_i[u]),
        .hd_i         (hd_i[u]),
        .lrp_pos_i    (lrp_pos_i[u]),
        .ext_o        (ext_o[u]),
        .found_o      (found[u])
    );
  end

  // no valid candidate
  assign uncorr_o = {CW_PER_TICK{valid_o}} & ~found;

  // Assertions

`ifndef SYNTHESIS
  logic ext_in_range;

  always_comb begin
    ext_in_range = 1'b1;
    for (int unsigned u = 0; u < CW_PER_TICK; u++) begin
      for (int unsigned p = 0; p < CW_LEN; p++) begin
        if (ext_o[u][p] == ext_t'(-LLR_LIMIT - 1)) ext_in_range = 1'b0;
      end
    end
  end
`endif

  `CYB_ASSERT(TpLegal, valid_i |-> (tp_i != '0 && tp_i <= tp_t'(LANES)), clk_i, rst_ni)
  `CYB_ASSERT(ValidLatency, valid_i |-> ##LATENCY valid_o, clk_i, rst_ni)
  `CYB_ASSERT(BubbleLatency, !valid_i |-> ##LATENCY !valid_o, clk_i, rst_ni)
  `CYB_ASSERT(ExtSaturated, valid_o |-> ext_in_range, clk_i, rst_ni)

  if (LANES == 0 || LANES > cyb_pattern_pkg::NUM_PATTERNS) begin : g_lanes_check
    $error("cyb_select supports 1 to %0d lanes", cyb_pattern_pkg::NUM_PATTERNS);
  end

endmodule
