// One Chase-Pyndiah soft stage
//
// The soft front end, the lane array and the selector run back to back, and
// the decisions, reliabilities, LRP positions and control word wait beside
// the lanes. A group takes part only when it is valid, its descriptor is
// valid and the pair is not bypassed, and it uses the tp, alpha and beta of
// its own descriptor all the way down.

`include "cyb_assert.svh"

module cyb_soft_stage
  import cyb_pkg::*;
#(
    parameter int unsigned STAGE = 0,
    parameter int unsigned LANES = TP_MAX
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  ctl_t                               ctl_i,
    input  llr_t [CW_PER_TICK-1:0][CW_LEN-1:0] llr_i,
    input  ext_t [CW_PER_TICK-1:0][CW_LEN-1:0] ext_i,
    output ctl_t                               ctl_o,
    output logic                               wr_o,
    output ext_t [CW_PER_TICK-1:0][CW_LEN-1:0] ext_o,
    output logic [CW_PER_TICK-1:0]             uncorr_o
);

  localparam int unsigned LRP_LATENCY = D_SOFT_IN + D_LRP + D_LRP_SYND;
  localparam int unsigned SELECT_START = LRP_LATENCY + D_LANE;
  localparam int unsigned LATENCY = SELECT_START + D_METRIC + D_BEST + D_EXT;

  function automatic logic takes_part(input logic valid, input logic desc_valid,
                                      input logic bypass);
    return valid && desc_valid && !bypass;
  endfunction

  // Control word, one register per tick. Only the valid bits are reset.

  logic [LATENCY:1] ctl_valid_q;
  ctl_t [LATENCY:1] ctl_data_q;
  ctl_t [LATENCY:0] ctl_at;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_valid_q <= '0;
    end else begin
      ctl_valid_q <= {ctl_valid_q[LATENCY-1:1], ctl_i.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    ctl_data_q <= {ctl_data_q[LATENCY-1:1], ctl_i};
  end

  always_comb begin
    ctl_at[0] = ctl_i;
    for (int unsigned t = 1; t <= LATENCY; t++) begin
      ctl_at[t]       = ctl_data_q[t];
      ctl_at[t].valid = ctl_valid_q[t];
    end
  end

  // Settings of each group, taken where they are used

  logic   take_in;
  logic   take_lanes;
  logic   take_select;
  alpha_t alpha_in;
  tp_t    tp_lanes;
  tp_t    tp_select;
  beta_t  beta_select;

  assign take_in = takes_part(ctl_at[0].valid, ctl_at[0].desc.valid, ctl_at[0].desc.profile.bypass);
  assign take_lanes = takes_part(
      ctl_at[LRP_LATENCY].valid,
      ctl_at[LRP_LATENCY].desc.valid,
      ctl_at[LRP_LATENCY].desc.profile.bypass
  );
  assign take_select = takes_part(
      ctl_at[SELECT_START].valid,
      ctl_at[SELECT_START].desc.valid,
      ctl_at[SELECT_START].desc.profile.bypass
  );

  assign alpha_in = ctl_at[0].desc.profile.soft_stage[STAGE].alpha;
  assign tp_lanes = ctl_at[LRP_LATENCY].desc.profile.soft_stage[STAGE].tp;
  assign tp_select = ctl_at[SELECT_START].desc.profile.soft_stage[STAGE].tp;
  assign beta_select = ctl_at[SELECT_START].desc.profile.soft_stage[STAGE].beta;

  // Soft front end

  logic                                 lrp_valid;
  synd_t [CW_PER_TICK-1:0]              lrp_synd;
  pos_t  [CW_PER_TICK-1:0][LRP_NUM-1:0] lrp_pos;
  synd_t [CW_PER_TICK-1:0][LRP_NUM-1:0] lrp_column_synd;
  mag_t  [CW_PER_TICK-1:0][ CW_LEN-1:0] lrp_mag;
  logic  [CW_PER_TICK-1:0][ CW_LEN-1:0] lrp_hd;

  cyb_lrp u_lrp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (take_in),
      .alpha_i      (alpha_in),
      .chain_start_i(ctl_at[0].desc.chain_start),
      .llr_i        (llr_i),
      .ext_i        (ext_i),
      .valid_o      (lrp_valid),
      .synd_o       (lrp_synd),
      .lrp_pos_o    (lrp_pos),
      .lrp_synd_o   (lrp_column_synd),
      .mag_o        (lrp_mag),
      .hd_o         (lrp_hd)
  );

  // Lanes

  logic                                     bch_valid;
  tp_t                                      bch_tp;
  logic                                     bch_chain_start;
  bch_result_t [CW_PER_TICK-1:0][LANES-1:0] bch_result;

  cyb_bch #(
      .LANES(LANES)
  ) u_bch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (lrp_valid),
      .tp_i         (tp_lanes),
      .chain_start_i(ctl_at[LRP_LATENCY].desc.chain_start),
      .synd_i       (lrp_synd),
      .lrp_synd_i   (lrp_column_synd),
      .valid_o      (bch_valid),
      .tp_o         (bch_tp),
      .chain_start_o(bch_chain_start),
      .result_o     (bch_result)
  );

  // Side band beside the lanes

  mag_t [D_LANE-1:0][CW_PER_TICK-1:0][ CW_LEN-1:0] mag_q;
  logic [D_LANE-1:0][CW_PER_TICK-1:0][ CW_LEN-1:0] hd_q;
  pos_t [D_LANE-1:0][CW_PER_TICK-1:0][LRP_NUM-1:0] lrp_pos_q;

  always_ff @(posedge clk_i) begin
    mag_q     <= {mag_q[D_LANE-2:0], lrp_mag};
    hd_q      <= {hd_q[D_LANE-2:0], lrp_hd};
    lrp_pos_q <= {lrp_pos_q[D_LANE-2:0], lrp_pos};
  end

  // Selection and extrinsic

  logic                   select_valid;
  logic [CW_PER_TICK-1:0] select_uncorr;

  cyb_select #(
      .LANES(LANES)
  ) u_select (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (bch_valid),
      .tp_i         (tp_select),
      .beta_i       (beta_select),
      .chain_start_i(ctl_at[SELECT_START].desc.chain_start),
      .result_i     (bch_result),
      .mag_i        (mag_q[D_LANE-1]),
      .hd_i         (hd_q[D_LANE-1]),
      .lrp_pos_i    (lrp_pos_q[D_LANE-1]),
      .valid_o      (select_valid),
      .ext_o        (ext_o),
      .uncorr_o     (select_uncorr)
  );

  assign ctl_o    = ctl_at[LATENCY];
  assign wr_o     = takes_part(ctl_o.valid, ctl_o.desc.valid, ctl_o.desc.profile.bypass);
  assign uncorr_o = select_uncorr & {CW_PER_TICK{wr_o}};

  // Assertions

  `CYB_ASSERT(LrpInStep, lrp_valid == take_lanes, clk_i, rst_ni)
  `CYB_ASSERT(LanesInStep, bch_valid == take_select, clk_i, rst_ni)
  `CYB_ASSERT(LanesTpCarried, bch_valid |-> (bch_tp == tp_select), clk_i, rst_ni)
  `CYB_ASSERT(LanesChainCarried,
              bch_valid |-> (bch_chain_start == ctl_at[SELECT_START].desc.chain_start), clk_i,
              rst_ni)
  `CYB_ASSERT(SelectInStep, select_valid == wr_o, clk_i, rst_ni)
  `CYB_ASSERT(UncorrWritten, (uncorr_o != '0) |-> wr_o, clk_i, rst_ni)

  if (LATENCY != L_SOFT - D_READ) begin : g_latency_check
    $error("cyb_soft_stage: %0d ticks, the schedule expects %0d", LATENCY, L_SOFT - D_READ);
  end

  if (STAGE >= NUM_SOFT) begin : g_stage_check
    $error("cyb_soft_stage: STAGE must be below %0d", NUM_SOFT);
  end

endmodule
