// Soft front end of a soft stage: the 12 codewords of a group side by side

`include "cyb_assert.svh"

module cyb_lrp
  import cyb_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  valid_i,
    input  alpha_t                                alpha_i,
    input  logic                                  chain_start_i,
    input  llr_t   [CW_PER_TICK-1:0][ CW_LEN-1:0] llr_i,
    input  ext_t   [CW_PER_TICK-1:0][ CW_LEN-1:0] ext_i,
    output logic                                  valid_o,
    output synd_t  [CW_PER_TICK-1:0]              synd_o,
    output pos_t   [CW_PER_TICK-1:0][LRP_NUM-1:0] lrp_pos_o,
    output synd_t  [CW_PER_TICK-1:0][LRP_NUM-1:0] lrp_synd_o,
    output mag_t   [CW_PER_TICK-1:0][ CW_LEN-1:0] mag_o,
    output logic   [CW_PER_TICK-1:0][ CW_LEN-1:0] hd_o
);

  localparam int unsigned LATENCY = D_SOFT_IN + D_LRP + D_LRP_SYND;

  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[LATENCY-1];

  for (genvar u = 0; u < CW_PER_TICK; u++) begin : g_word
    cyb_lrp_codeword u_codeword (
        .clk_i        (clk_i),
        .alpha_i      (alpha_i),
        .chain_start_i(chain_start_i),
        .llr_i        (llr_i[u]),
        .ext_i        (ext_i[u]),
        .synd_o       (synd_o[u]),
        .lrp_pos_o    (lrp_pos_o[u]),
        .lrp_synd_o   (lrp_synd_o[u]),
        .mag_o        (mag_o[u]),
        .hd_o         (hd_o[u])
    );
  end

  // Assertions

`ifndef SYNTHESIS
  logic [LATENCY-1:0] chain_start_q;
  logic               lrp_order_ok;

  always_ff @(posedge clk_i) begin
    chain_start_q <= {chain_start_q[LATENCY-2:0], chain_start_i};
  end

  // LRPs ascend by (reliability, position) and avoid the known zeros
  always_comb begin
    lrp_order_ok = 1'b1;
    for (int unsigned u = 0; u < CW_PER_TICK; u++) begin
      for (int unsigned i = 0; i < LRP_NUM; i++) begin
        if (lrp_pos_o[u][i] >= pos_t'(CW_LEN)) begin
          lrp_order_ok = 1'b0;
        end else begin
          if (chain_start_q[LATENCY-1] && lrp_pos_o[u][i] < pos_t'(CW_HALF)) lrp_order_ok = 1'b0;
          if (i > 0 && lrp_pos_o[u][i-1] < pos_t'(CW_LEN) &&
              {mag_o[u][lrp_pos_o[u][i]], lrp_pos_o[u][i]} <=
              {mag_o[u][lrp_pos_o[u][i-1]], lrp_pos_o[u][i-1]}) begin
            lrp_order_ok = 1'b0;
          end
        end
      end
    end
  end
`endif

  `CYB_ASSERT(ValidLatency, valid_i |-> ##LATENCY valid_o, clk_i, rst_ni)
  `CYB_ASSERT(BubbleLatency, !valid_i |-> ##LATENCY !valid_o, clk_i, rst_ni)
  `CYB_ASSERT(LrpOrder, valid_o |-> lrp_order_ok, clk_i, rst_ni)

endmodule
