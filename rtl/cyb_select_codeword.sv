// Candidate selection and extrinsic of one codeword
//
// Each lane's candidate flips the LRPs of its pattern and the positions its
// decoder corrects. The lanes (cyb_select_lane) split that flip set into its
// LRP part, an 8-bit mask, and the corrections that land off the LRPs, and sum
// the reliabilities of both. A tree here keeps the best candidate and the best
// one with another flip set, and cyb_select_extrinsic writes the Pyndiah
// extrinsic of all 432 positions.

`include "cyb_assert.svh"

module cyb_select_codeword
  import cyb_pkg::*;
#(
    parameter int unsigned LANES = TP_MAX
) (
    input  logic                      clk_i,
    input  tp_t                       tp_i,
    input  beta_t                     beta_i,
    input  logic                      chain_start_i,
    input  bch_result_t [  LANES-1:0] result_i,
    input  mag_t        [ CW_LEN-1:0] mag_i,
    input  logic        [ CW_LEN-1:0] hd_i,
    input  pos_t        [LRP_NUM-1:0] lrp_pos_i,
    output ext_t        [ CW_LEN-1:0] ext_o,
    output logic                      found_o
);

  localparam int unsigned NUM_ELEMENTS = 2 ** GF_M;
  localparam int unsigned EXT_DELAY = D_METRIC + D_BEST;

  // position of each field element, valid bit on top
  typedef logic [NUM_ELEMENTS-1:0][POS_W:0] position_table_t;

  function automatic position_table_t position_table();
    position_table_t table_value;
    table_value = '0;
    for (int unsigned position = 0; position < CW_LEN; position++) begin
      table_value[pos_locator(position)] = {1'b1, pos_t'(position)};
    end
    return table_value;
  endfunction

  localparam position_table_t POSITION_OF = position_table();

  // Side band to the extrinsic tick

  beta_t               beta_q       [EXT_DELAY];
  logic                chain_start_q[EXT_DELAY];
  logic  [ CW_LEN-1:0] hd_q         [EXT_DELAY];
  pos_t  [LRP_NUM-1:0] lrp_pos_q    [EXT_DELAY];

  always_ff @(posedge clk_i) begin
    beta_q[0]        <= beta_i;
    chain_start_q[0] <= chain_start_i;
    hd_q[0]          <= hd_i;
    lrp_pos_q[0]     <= lrp_pos_i;
    for (int unsigned t = 1; t < EXT_DELAY; t++) begin
      beta_q[t]        <= beta_q[t-1];
      chain_start_q[t] <= chain_start_q[t-1];
      hd_q[t]          <= hd_q[t-1];
      lrp_pos_q[t]     <= lrp_pos_q[t-1];
    end
  end

  // Ticks 1 and 2: LRP hits, reliability look-ups and metrics

  mag_table_t               mag_by_loc;
  gf_t        [LRP_NUM-1:0] lrp_loc;
  mag_t       [LRP_NUM-1:0] lrp_mag_d;
  mag_t       [LRP_NUM-1:0] lrp_mag_q;

  // The table is a permutation of the reliabilities, so it is only wiring.
  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_element
    if (POSITION_OF[e][POS_W]) begin : g_valid
      assign mag_by_loc[e] = mag_i[POSITION_OF[e][POS_W-1:0]];
    end else begin : g_none
      assign mag_by_loc[e] = '0;
    end
  end

  for (genvar i = 0; i < LRP_NUM; i++) begin : g_lrp
    cyb_locator_rom u_rom (
        .pos_i(lrp_pos_i[i]),
        .loc_o(lrp_loc[i])
    );
    assign lrp_mag_d[i] = (lrp_pos_i[i] < pos_t'(CW_LEN)) ? mag_i[lrp_pos_i[i]] : '0;
  end

  always_ff @(posedge clk_i) begin
    lrp_mag_q <= lrp_mag_d;
  end

  candidate_t [LANES-1:0] leaf;

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    cyb_select_lane u_lane (
        .clk_i       (clk_i),
        .pattern_i   (cyb_pattern_pkg::PATTERN[k]),
        .enable_i    (tp_t'(k) < tp_i),
        .result_i    (result_i[k]),
        .mag_by_loc_i(mag_by_loc),
        .lrp_loc_i   (lrp_loc),
        .lrp_mag_i   (lrp_mag_q),
        .candidate_o (leaf[k])
    );
  end

  // Ticks 3 to 5: rest of the tree, best and competitor
  //
  // Every valid candidate is a codeword, and two codewords differ in at least
  // 9 positions. Two flip sets with equal LRP parts differ in at most the 8
  // corrections off the LRPs, so they are equal exactly when the LRP parts
  // are. The tree therefore compares flip sets by their 8-bit LRP masks.

  // a comes before b; on equal metrics only when ties go to a
  function automatic logic precedes(input logic a_valid, input metric_t a_metric,
                                    input logic b_valid, input metric_t b_metric, input logic ties);
    return !b_valid || (a_valid && (ties ? a_metric <= b_metric : a_metric < b_metric));
  endfunction

  // The competitor is the winner's second or the loser's best or second, so
  // all four comparisons run side by side with the one for the best. On equal
  // metrics the candidate from the left, lower lanes, comes first.
  function automatic leader_pair_t combine(input leader_pair_t left, input leader_pair_t right);
    logic    left_wins;
    logic    same_set;
    logic    left_over_second;
    logic    left_over_best;
    logic    right_over_second;
    logic    right_over_best;
    logic    second_first;
    leader_pair_t result;

    left_wins =
        precedes(left.best.valid, left.best.metric, right.best.valid, right.best.metric, 1'b1);
    same_set = left.best.flips.lrp_flips == right.best.flips.lrp_flips;

    // the second of either side against the other side's second and best
    left_over_second = precedes(left.second.valid, left.second.metric, right.second.valid,
                                right.second.metric, 1'b1);
    left_over_best =
        precedes(left.second.valid, left.second.metric, right.best.valid, right.best.metric, 1'b1);
    right_over_second = precedes(right.second.valid, right.second.metric, left.second.valid,
                                 left.second.metric, 1'b0);
    right_over_best =
        precedes(right.second.valid, right.second.metric, left.best.valid, left.best.metric, 1'b0);

    if (left_wins) begin
      second_first  = same_set ? left_over_second : left_over_best;
      result.best   = left.best;
      result.second = second_first ? left.second : same_set ? right.second : right.best;
    end else begin
      second_first  = same_set ? right_over_second : right_over_best;
      result.best   = right.best;
      result.second = second_first ? right.second : same_set ? left.second : left.best;
    end
    return result;
  endfunction

  // Level 1 closes tick 2, and the remaining levels share ticks 3 to 5.
  localparam int unsigned TREE_LEVELS = ($clog2(LANES) < D_BEST) ? D_BEST : $clog2(LANES);
  localparam int unsigned CUT_LEAVES = 1;
  localparam int unsigned CUT_FIRST = CUT_LEAVES + (TREE_LEVELS - CUT_LEAVES + 2) / 3;
  localparam int unsigned CUT_SECOND = CUT_FIRST + (TREE_LEVELS - CUT_FIRST + 1) / 2;

  function automatic int unsigned leaders_at(input int unsigned level);
    return (LANES + (1 << level) - 1) >> level;
  endfunction

  for (genvar level = 0; level <= TREE_LEVELS; level++) begin : g_tree
    localparam int unsigned COUNT = leaders_at(level);

    leader_pair_t [COUNT-1:0] leaders_d;
    leader_pair_t [COUNT-1:0] leaders;

    if (level == 0) begin : g_leaves
      for (genvar k = 0; k < LANES; k++) begin : g_leaf
        assign leaders_d[k] = leader_pair_t'{best: leaf[k], second: '0};
      end
    end else begin : g_nodes
      localparam int unsigned PREVIOUS = leaders_at(level - 1);
      for (genvar n = 0; n < COUNT; n++) begin : g_node
        if (2 * n + 1 < PREVIOUS) begin : g_pair
          assign leaders_d[n] = combine(
              g_tree[level-1].leaders[2*n], g_tree[level-1].leaders[2*n+1]
          );
        end else begin : g_single
          assign leaders_d[n] = g_tree[level-1].leaders[2*n];
        end
      end
    end

    if (level == CUT_LEAVES || level == CUT_FIRST || level == CUT_SECOND) begin : g_register
      leader_pair_t [COUNT-1:0] leaders_q;

      always_ff @(posedge clk_i) begin
        leaders_q <= leaders_d;
      end

      assign leaders = leaders_q;
    end else begin : g_wire
      assign leaders = leaders_d;
    end
  end

  candidate_t best;
  candidate_t competitor;
  mag_t       gap_d;
  mag_t       gap_q;
  logic       best_valid_q;
  logic       competitor_valid_q;
  flip_set_t  best_q;
  flip_set_t  competitor_q;

  assign best       = g_tree[TREE_LEVELS].leaders[0].best;
  assign competitor = g_tree[TREE_LEVELS].leaders[0].second;

  // metric difference, limited to the extrinsic range
  always_comb begin
    metric_t difference;
    difference = competitor.metric - best.metric;
    gap_d = (difference > metric_t'(LLR_LIMIT)) ? mag_t'(LLR_LIMIT) : mag_t'(difference);
  end

  always_ff @(posedge clk_i) begin
    best_valid_q       <= best.valid;
    competitor_valid_q <= competitor.valid;
    best_q             <= best.flips;
    competitor_q       <= competitor.flips;
    gap_q              <= gap_d;
  end

  // Tick 6: extrinsic

  localparam int unsigned LAST = EXT_DELAY - 1;

  cyb_select_extrinsic u_extrinsic (
      .clk_i             (clk_i),
      .beta_i            (beta_q[LAST]),
      .chain_start_i     (chain_start_q[LAST]),
      .hd_i              (hd_q[LAST]),
      .lrp_pos_i         (lrp_pos_q[LAST]),
      .best_valid_i      (best_valid_q),
      .competitor_valid_i(competitor_valid_q),
      .best_i            (best_q),
      .competitor_i      (competitor_q),
      .gap_i             (gap_q),
      .ext_o             (ext_o),
      .found_o           (found_o)
  );

  // Assertions

`ifndef SYNTHESIS
  // The slice has no reset, so the checks wait until the power-up contents
  // have left the tree.
  logic [EXT_DELAY-1:0] settled_q;

  initial settled_q = '0;

  always @(posedge clk_i) settled_q <= {settled_q[EXT_DELAY-2:0], 1'b1};
`endif

  `CYB_ASSERT(CompetitorNotAhead,
              competitor.valid |-> (best.valid && best.metric <= competitor.metric), clk_i,
              settled_q[EXT_DELAY-1])
  `CYB_ASSERT(CompetitorOtherSet,
              competitor.valid |-> (competitor.flips.lrp_flips != best.flips.lrp_flips), clk_i,
              settled_q[EXT_DELAY-1])

  if (D_METRIC != 2 || D_EXT != 1 || D_BEST != 3) begin : g_depth_check
    $error("cyb_select_codeword: the pipeline is built for 2 + 3 + 1 ticks");
  end

endmodule
