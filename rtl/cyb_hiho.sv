// Hard stage
//
// Decodes the 12 codewords of a group with the BCH lane on the empty pattern
// and writes only the positions it corrects. The value written is the
// complement of the bit we read, never a whole tile, so a correction that
// another pass lands after our read is never undone. The lane already fails
// a correction in a known-zero position; a disabled stage, a bypassed or an
// invalid pair writes nothing and counts nothing. We also keep an anchor bit
// per codeword of the previous pair, set where we found it clean or fixed one
// bit. With the anchor guard on, a correction in the column part whose row
// codeword is anchored fails, in the tiles that the previous stage's column
// pass had written before we read them. The one bit that the anchoring row
// decode flipped is let through where our own flip has not landed yet.

`include "cyb_assert.svh"

module cyb_hiho
  import cyb_pkg::*;
#(
    parameter int unsigned STAGE = 0
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  ctl_t                               ctl_i,
    input  logic [CW_PER_TICK-1:0][CW_LEN-1:0] dec_i,
    output ctl_t                               ctl_o,
    output logic [CW_PER_TICK-1:0][CW_LEN-1:0] flip_o,
    output logic [CW_PER_TICK-1:0][CW_LEN-1:0] flip_val_o,
    output logic [CW_PER_TICK-1:0]             uncorr_o
);

  localparam int unsigned DELAY = D_HARD_SYND + D_LANE;

  // Group distance below which the previous stage's column write landed
  // before our row read (G_4 = 3, G_5 = 9)
  localparam int unsigned STAGE_INDEX = NUM_SOFT + STAGE;
  localparam int unsigned PREV_LATENCY = (STAGE == 0) ? L_SOFT : L_HARD;
  localparam int GUARD_GROUPS = int'(O_STAGE[STAGE_INDEX]) - int'(O_STAGE[STAGE_INDEX-1])
                                - int'(SLOT_TICKS) - int'(PREV_LATENCY);

  typedef logic [CW_PER_TICK-1:0][CW_LEN-1:0] group_bits_t;

  // X_p of every position, wiring only
  function automatic gf_t [CW_LEN-1:0] locator_table();
    gf_t [CW_LEN-1:0] table_value;
    for (int unsigned p = 0; p < CW_LEN; p++) table_value[p] = pos_locator(p);
    return table_value;
  endfunction

  localparam gf_t [CW_LEN-1:0] LOCATOR = locator_table();

  // Stage activity

  logic active;

  assign active = ctl_i.valid && ctl_i.desc.valid && ctl_i.desc.profile.hard_en[STAGE]
                  && !ctl_i.desc.profile.bypass;

  // Decision syndrome

  synd_t [CW_PER_TICK-1:0] synd_d;
  synd_t [CW_PER_TICK-1:0] synd_q;

  for (genvar u = 0; u < CW_PER_TICK; u++) begin : g_synd
    cyb_synd432 u_synd (
        .word_i(dec_i[u]),
        .synd_o(synd_d[u])
    );
  end

  always_ff @(posedge clk_i) begin
    synd_q <= synd_d;
  end

  // Side band: control, activity and the bits as read

  ctl_t        [DELAY-1:0] ctl_q;
  logic        [DELAY-1:0] active_q;
  group_bits_t [DELAY-1:0] dec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q    <= '0;
      active_q <= '0;
    end else begin
      ctl_q    <= {ctl_q[DELAY-2:0], ctl_i};
      active_q <= {active_q[DELAY-2:0], active};
    end
  end

  always_ff @(posedge clk_i) begin
    dec_q <= {dec_q[DELAY-2:0], dec_i};
  end

  // Lanes on the empty pattern

  bch_result_t [CW_PER_TICK-1:0] result;

  for (genvar u = 0; u < CW_PER_TICK; u++) begin : g_lane
    cyb_bch_lane u_lane (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .lane_idx_i   (tp_t'(0)),
        .valid_i      (active_q[0]),
        .tp_i         (tp_t'(1)),
        .chain_start_i(ctl_q[0].desc.chain_start),
        .synd_i       (synd_q[u]),
        .lrp_synd_i   ('0),
        .result_o     (result[u])
    );
  end

  // Guard and flip mask

  typedef logic [CW_HALF-1:0] pair_bits_t;

  localparam int unsigned StaleLimit = SLOT_TICKS - L_HARD;

  function automatic int unsigned onehot_index(input logic [NUM_GROUPS-1:0] onehot);
    int unsigned index;
    index = 0;
    for (int unsigned k = 0; k < NUM_GROUPS; k++) begin
      if (onehot[k]) index |= k;
    end
    return index;
  endfunction

  group_bits_t                      match;
  group_bits_t                      flip_d;
  logic           [CW_PER_TICK-1:0] decoded;
  logic           [CW_PER_TICK-1:0] guard_hit;
  logic           [CW_PER_TICK-1:0] accepted;
  logic           [CW_PER_TICK-1:0] uncorr_d;
  logic           [CW_PER_TICK-1:0] anchor_d;
  logic                             active_out;
  logic                             guard_on;
  group_t                           group_out;
  pair_bits_t                       fresh;
  pair_bits_t                       stale;
  pair_bits_t                       anchor_prev_q;
  hard_own_flip_t [    CW_HALF-1:0] own_prev_q;
  hard_own_flip_t [CW_PER_TICK-1:0] own_d;
  pair_bits_t     [CW_PER_TICK-1:0] exempt;

  assign active_out = active_q[DELAY-1];
  assign guard_on   = ctl_q[DELAY-1].desc.profile.anchor[STAGE];
  assign group_out  = ctl_q[DELAY-1].group;

  // Column positions p with d = floor(i / 12) - floor(p / 12) below G_s, and
  // those with d <= L_HARD - 18, where our own row flip of the previous pair
  // has not landed when we read the bit
  always_comb begin
    for (int p = 0; p < CW_HALF; p++) begin
      fresh[p] = int'(group_out) - p / int'(GROUP_ROWS) < GUARD_GROUPS;
      stale[p] = p / int'(GROUP_ROWS) - int'(group_out) >= int'(StaleLimit);
    end
  end

  always_comb begin
    for (int u = 0; u < CW_PER_TICK; u++) begin
      for (int p = 0; p < CW_HALF; p++) begin
        exempt[u][p] = stale[p] && own_prev_q[p].valid && (own_prev_q[p].group == group_out)
            && (own_prev_q[p].row == row_t'(u));
      end
    end
  end

  // The lane leaves its unused entries zero, and they can sit at any index of
  // loc, so we compare all four entries instead of the first count. Zero is
  // no position's locator.
  always_comb begin
    for (int u = 0; u < CW_PER_TICK; u++) begin
      for (int p = 0; p < CW_LEN; p++) begin
        match[u][p] = 1'b0;
        for (int e = 0; e < BCH_T; e++) begin
          if (result[u].loc[e] == LOCATOR[p]) match[u][p] = 1'b1;
        end
      end
    end
  end

  // Column position p of codeword i is bit i of row p of the older block,
  // whose row codeword is codeword p of the previous pair.
  always_comb begin
    for (int u = 0; u < CW_PER_TICK; u++) begin
      decoded[u] = active_out && result[u].ok;
      guard_hit[u] = guard_on && |(match[u][CW_HALF-1:0] & anchor_prev_q & fresh & ~exempt[u]);
      accepted[u] = decoded[u] && !guard_hit[u];
      uncorr_d[u] = active_out && !accepted[u];
      flip_d[u] = accepted[u] ? match[u] : '0;
      anchor_d[u] = accepted[u] && (result[u].count <= LOC_COUNT_W'(1));
    end
  end

  // A one-bit correction in the row part, by column group and row
  always_comb begin
    for (int u = 0; u < CW_PER_TICK; u++) begin
      logic [NUM_GROUPS-1:0] group_hit;
      logic [GROUP_ROWS-1:0] row_hit;
      for (int k = 0; k < NUM_GROUPS; k++) begin
        group_hit[k] = |match[u][CW_HALF+k*GROUP_ROWS+:GROUP_ROWS];
      end
      for (int r = 0; r < GROUP_ROWS; r++) begin
        row_hit[r] = 1'b0;
        for (int k = 0; k < NUM_GROUPS; k++) row_hit[r] |= match[u][CW_HALF+k*GROUP_ROWS+r];
      end
      own_d[u].valid = anchor_d[u] && (result[u].count == LOC_COUNT_W'(1)) && |group_hit;
      own_d[u].group = group_t'(onehot_index(group_hit));
      own_d[u].row   = row_t'(onehot_index({{(NUM_GROUPS - GROUP_ROWS) {1'b0}}, row_hit}));
    end
  end

  group_bits_t                   flip_q;
  group_bits_t                   flip_val_q;
  logic        [CW_PER_TICK-1:0] uncorr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_o    <= '0;
      flip_q   <= '0;
      uncorr_q <= '0;
    end else begin
      ctl_o    <= ctl_q[DELAY-1];
      flip_q   <= flip_d;
      uncorr_q <= uncorr_d;
    end
  end

  always_ff @(posedge clk_i) begin
    flip_val_q <= ~dec_q[DELAY-1];
  end

  assign flip_o     = flip_q;
  assign flip_val_o = flip_val_q;
  assign uncorr_o   = uncorr_q;

  // Anchors of the pair in decoding and of the previous one
  //
  // Group 17 of a pair leaves the guard in the tick before group 0 of the
  // next pair enters it, so the whole previous pair is in place when the
  // guard first needs it. A stage that sat idle before its first pair sees
  // no anchor at all.

  logic           [LastGroup-1:0][CW_PER_TICK-1:0] anchor_fill_q;
  hard_own_flip_t [LastGroup-1:0][CW_PER_TICK-1:0] own_fill_q;
  logic                                            last_group;

  assign last_group = ctl_q[DELAY-1].valid && (ctl_q[DELAY-1].group == LastGroup);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anchor_fill_q <= '0;
      anchor_prev_q <= '0;
      own_fill_q    <= '0;
      own_prev_q    <= '0;
    end else if (ctl_q[DELAY-1].valid) begin
      if (last_group) begin
        anchor_prev_q <= {anchor_d, anchor_fill_q};
        own_prev_q    <= {own_d, own_fill_q};
      end else begin
        anchor_fill_q[ctl_q[DELAY-1].group] <= anchor_d;
        own_fill_q[ctl_q[DELAY-1].group]    <= own_d;
      end
    end
  end

  // Assertions

  for (genvar u = 0; u < CW_PER_TICK; u++) begin : g_check
    `CYB_ASSERT(a_at_most_four_flips, $countones(flip_o[u]) <= BCH_T, clk_i, rst_ni)
    `CYB_ASSERT(a_no_flip_on_failure, !(uncorr_o[u] && |flip_o[u]), clk_i, rst_ni)
  end

  `CYB_ASSERT(a_quiet_when_inactive, !ctl_o.valid |-> (flip_o == '0 && uncorr_o == '0), clk_i,
              rst_ni)
  `CYB_COVER(c_guard_refused, |(decoded & guard_hit), clk_i, rst_ni)

endmodule
