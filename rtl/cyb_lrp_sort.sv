// Tournament for the 8 least reliable positions of one codeword
//
// Each aligned block of 8 positions is sorted by (reliability, position), then
// sorted lists are merged pairwise, each merge keeping the best 8, until one
// list is left. Excluded positions sort after every other one. Both steps work
// by rank: every comparison is made at once, each entry counts the entries
// that come before it, and the count picks its place in the result.

`include "cyb_assert.svh"

module cyb_lrp_sort
  import cyb_pkg::*;
(
    input  logic               clk_i,
    input  mag_t [ CW_LEN-1:0] mag_i,
    input  logic [ CW_LEN-1:0] excluded_i,
    output pos_t [LRP_NUM-1:0] lrp_pos_o
);

  // Positions are compared only where the key ties, and there the order is
  // known from the wiring, so the comparators see the key alone.
  typedef struct packed {
    logic excluded;
    mag_t mag;
  } key_t;

  typedef struct packed {
    key_t key;
    pos_t pos;
  } entry_t;

  typedef entry_t [LRP_NUM-1:0] list_t;
  typedef logic [LRP_NUM-1:0][LRP_NUM-1:0] table_t;

  localparam int unsigned NUM_BLOCKS = CW_LEN / LRP_NUM;
  localparam int unsigned NUM_MERGES = $clog2(NUM_BLOCKS);
  localparam int unsigned PLACE_W = $clog2(LRP_NUM);
  localparam int unsigned ENTRY_W = $bits(entry_t);

  // Registers follow the block sort and merge levels 2, 4 and 5, which puts
  // two merges in each of the second and third ticks. A merge takes about a
  // third of a tick, and the lists after levels 2 and 4 are half as many as
  // after levels 1 and 3. The last merge leaves unregistered, because the
  // codeword looks up the locators of its result in the same tick.
  localparam logic [NUM_MERGES:0] REGISTER_AFTER = 7'b011_0101;

  function automatic int unsigned lists_at(input int unsigned level);
    return (NUM_BLOCKS + (1 << level) - 1) >> level;
  endfunction

  // Block sort

  // Entry i goes to the place given by the count of entries before it. Of
  // two equal keys the lower position comes first.
  function automatic list_t sort_block(input list_t block);
    table_t ahead;
    logic [LRP_NUM-1:0][PLACE_W-1:0] place;
    list_t sorted;

    ahead = '0;
    for (int unsigned i = 0; i < LRP_NUM; i++) begin
      for (int unsigned j = i + 1; j < LRP_NUM; j++) begin
        ahead[j][i] = block[i].key <= block[j].key;
        ahead[i][j] = !ahead[j][i];
      end
    end

    for (int unsigned i = 0; i < LRP_NUM; i++) begin
      place[i] = PLACE_W'($countones(ahead[i]));
    end

    sorted = '0;
    for (int unsigned k = 0; k < LRP_NUM; k++) begin
      for (int unsigned i = 0; i < LRP_NUM; i++) begin
        sorted[k] |= block[i] & {ENTRY_W{place[i] == PLACE_W'(k)}};
      end
    end
    return sorted;
  endfunction

  // Merge

  // low covers lower positions than high, so low wins a tie, and
  // low_first[i][j] holds where low[i] comes ahead of high[j]. An entry's place
  // is its own index plus the count of entries of the other list ahead of it,
  // which reads as a thermometer code along its row or column of the table.
  // For example, low[2] behind high[0] and high[1] lands at place 4. Places
  // past 7 are dropped, so only the comparisons with i + j < 8 are made.
  function automatic list_t merge(input list_t low, input list_t high);
    table_t low_first;
    logic [LRP_NUM:0] behind;
    list_t merged;

    low_first = '0;
    for (int unsigned i = 0; i < LRP_NUM; i++) begin
      for (int unsigned j = 0; i + j < LRP_NUM; j++) begin
        low_first[i][j] = low[i].key <= high[j].key;
      end
    end

    merged = '0;
    for (int unsigned i = 0; i < LRP_NUM; i++) begin
      // behind[n]: at least n entries of high come before low[i]
      behind = '0;
      behind[0] = 1'b1;
      for (int unsigned n = 1; i + n <= LRP_NUM; n++) begin
        behind[n] = !low_first[i][n-1];
      end
      for (int unsigned k = i; k < LRP_NUM; k++) begin
        merged[k] |= low[i] & {ENTRY_W{behind[k-i] && !behind[k-i+1]}};
      end
    end

    for (int unsigned j = 0; j < LRP_NUM; j++) begin
      // behind[n]: at least n entries of low come before high[j]
      behind = '0;
      behind[0] = 1'b1;
      for (int unsigned n = 1; j + n <= LRP_NUM; n++) begin
        behind[n] = low_first[n-1][j];
      end
      for (int unsigned k = j; k < LRP_NUM; k++) begin
        merged[k] |= high[j] & {ENTRY_W{behind[k-j] && !behind[k-j+1]}};
      end
    end
    return merged;
  endfunction

  // Tournament levels

  for (genvar level = 0; level <= NUM_MERGES; level++) begin : g_level
    localparam int unsigned COUNT = lists_at(level);

    list_t [COUNT-1:0] lists_d;
    list_t [COUNT-1:0] lists;

    if (level == 0) begin : g_blocks
      for (genvar b = 0; b < COUNT; b++) begin : g_block
        list_t block;
        for (genvar i = 0; i < LRP_NUM; i++) begin : g_entry
          localparam int unsigned P = b * LRP_NUM + i;
          assign block[i] = entry_t'{
                  key: key_t'{excluded: excluded_i[P], mag: mag_i[P]},
                  pos: pos_t'(P)
              };
        end
        assign lists_d[b] = sort_block(block);
      end
    end else begin : g_merges
      localparam int unsigned PREVIOUS = lists_at(level - 1);
      for (genvar m = 0; m < COUNT; m++) begin : g_merge
        if (2 * m + 1 < PREVIOUS) begin : g_pair
          assign lists_d[m] = merge(g_level[level-1].lists[2*m], g_level[level-1].lists[2*m+1]);
        end else begin : g_single
          assign lists_d[m] = g_level[level-1].lists[2*m];
        end
      end
    end

    if (REGISTER_AFTER[level]) begin : g_cut
      always_ff @(posedge clk_i) begin
        lists <= lists_d;
      end
    end else begin : g_through
      assign lists = lists_d;
    end
  end

  for (genvar i = 0; i < LRP_NUM; i++) begin : g_out
    assign lrp_pos_o[i] = g_level[NUM_MERGES].lists[0][i].pos;
  end

  // Assertions

`ifndef SYNTHESIS
  localparam int unsigned DEPTH = $countones(REGISTER_AFTER);

  // No reset here, so the checks wait until the power-up contents have left
  // the tournament.
  logic  [DEPTH-1:0] settled_q;
  logic              enough_included;
  logic              chose_excluded;
  logic              positions_distinct;
  list_t             result;

  initial settled_q = '0;

  always @(posedge clk_i) settled_q <= {settled_q[DEPTH-2:0], 1'b1};

  assign enough_included = $countones(~excluded_i) >= LRP_NUM;
  assign result = g_level[NUM_MERGES].lists[0];

  always_comb begin
    chose_excluded     = 1'b0;
    positions_distinct = 1'b1;
    for (int unsigned i = 0; i < LRP_NUM; i++) begin
      if (result[i].key.excluded) chose_excluded = 1'b1;
      for (int unsigned j = i + 1; j < LRP_NUM; j++) begin
        if (result[i].pos == result[j].pos) positions_distinct = 1'b0;
      end
    end
  end
`endif

  `CYB_ASSERT(ExcludedOnlyWhenShort, $past(enough_included, DEPTH) |-> !chose_excluded, clk_i,
              settled_q[DEPTH-1])
  `CYB_ASSERT(LrpPositionsDistinct, positions_distinct, clk_i, settled_q[DEPTH-1])

  if (NUM_MERGES != 6 || $countones(REGISTER_AFTER) != D_LRP - 1) begin : g_depth_check
    $error("cyb_lrp_sort: register plan does not match D_LRP");
  end

endmodule
