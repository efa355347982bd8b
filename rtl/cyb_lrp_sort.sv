// Tournament for the 8 least reliable positions of one codeword
//
// Each aligned block of 8 positions is sorted by (reliability, position),
// then sorted lists are merged pairwise, each merge keeping the best 8, until
// one list is left. Excluded positions sort after every other one. The
// network is cut by registers into D_LRP ticks of 6 compare levels each.

module cyb_lrp_sort
  import cyb_pkg::*;
(
    input  logic               clk_i,
    input  mag_t [ CW_LEN-1:0] mag_i,
    input  logic [ CW_LEN-1:0] excluded_i,
    output pos_t [LRP_NUM-1:0] lrp_pos_o
);

  typedef struct packed {
    logic excluded;
    mag_t mag;
    pos_t pos;
  } key_t;

  typedef key_t [LRP_NUM-1:0] list_t;

  localparam int unsigned NUM_BLOCKS = CW_LEN / LRP_NUM;
  localparam int unsigned NUM_MERGES = $clog2(NUM_BLOCKS);

  // Level 0 sorts the blocks (6 compare levels), each later level is one
  // merge (4 compare levels). Registers follow levels 0, 3 and 6 and cut the
  // merges of levels 2 and 5 after their second compare level.
  localparam logic [NUM_MERGES:0] REGISTER_AFTER = 7'b100_1001;
  localparam logic [NUM_MERGES:0] REGISTER_INSIDE = 7'b010_0100;
  localparam int unsigned INSIDE_CUT = 2;

  function automatic int unsigned lists_at(input int unsigned level);
    return (NUM_BLOCKS + (1 << level) - 1) >> level;
  endfunction

  // Block sort: 19 compare-exchanges in 6 levels. Entry i of a level is
  // paired with sort_partner(level, i), or with itself where it rests.
  localparam int unsigned SORT_LEVELS = 6;
  localparam int unsigned MERGE_LEVELS = 4;

  function automatic int unsigned sort_partner(input int unsigned level, input int unsigned i);
    logic [LRP_NUM-1:0][2:0] row;
    case (level)
      0: row = {3'd5, 3'd4, 3'd7, 3'd6, 3'd1, 3'd0, 3'd3, 3'd2};
      1: row = {3'd3, 3'd2, 3'd1, 3'd0, 3'd7, 3'd6, 3'd5, 3'd4};
      2: row = {3'd6, 3'd7, 3'd4, 3'd5, 3'd2, 3'd3, 3'd0, 3'd1};
      3: row = {3'd7, 3'd6, 3'd3, 3'd2, 3'd5, 3'd4, 3'd1, 3'd0};
      4: row = {3'd7, 3'd3, 3'd5, 3'd1, 3'd6, 3'd2, 3'd4, 3'd0};
      default: row = {3'd7, 3'd5, 3'd6, 3'd3, 3'd4, 3'd1, 3'd2, 3'd0};
    endcase
    return int'(row[i]);
  endfunction

  // one compare-exchange level, the smaller key to the lower index
  function automatic key_t exchange(input key_t own, input key_t other, input logic lower);
    logic other_first;
    other_first = lower ? (other < own) : (own < other);
    return other_first ? other : own;
  endfunction

  for (genvar level = 0; level <= NUM_MERGES; level++) begin : g_level
    localparam int unsigned COUNT = lists_at(level);

    list_t [COUNT-1:0] lists_d;
    list_t [COUNT-1:0] lists;

    if (level == 0) begin : g_blocks
      for (genvar b = 0; b < COUNT; b++) begin : g_block
        list_t [SORT_LEVELS:0] stage;
        for (genvar i = 0; i < LRP_NUM; i++) begin : g_key
          localparam int unsigned P = b * LRP_NUM + i;
          assign stage[0][i] = key_t'{excluded: excluded_i[P], mag: mag_i[P], pos: pos_t'(P)};
        end
        for (genvar s = 0; s < SORT_LEVELS; s++) begin : g_sort
          for (genvar i = 0; i < LRP_NUM; i++) begin : g_entry
            localparam int unsigned J = sort_partner(s, i);
            if (J == i) begin : g_rest
              assign stage[s+1][i] = stage[s][i];
            end else begin : g_exchange
              assign stage[s+1][i] = exchange(stage[s][i], stage[s][J], i < J);
            end
          end
        end
        assign lists_d[b] = stage[SORT_LEVELS];
      end
    end else begin : g_merges
      localparam int unsigned PREVIOUS = lists_at(level - 1);
      for (genvar m = 0; m < COUNT; m++) begin : g_merge
        if (2 * m + 1 < PREVIOUS) begin : g_pair
          list_t low;
          list_t high;
          list_t cut;
          list_t [MERGE_LEVELS-1:0] stage;

          assign low  = g_level[level-1].lists[2*m];
          assign high = g_level[level-1].lists[2*m+1];

          // The elementwise minimum of one list and the other reversed holds
          // the best 8 as a bitonic sequence, which three half-cleaners sort.
          for (genvar i = 0; i < LRP_NUM; i++) begin : g_minimum
            assign stage[0][i] = exchange(low[i], high[LRP_NUM-1-i], 1'b1);
          end

          if (REGISTER_INSIDE[level]) begin : g_cut
            always_ff @(posedge clk_i) begin
              cut <= stage[INSIDE_CUT-1];
            end
          end else begin : g_through
            assign cut = stage[INSIDE_CUT-1];
          end

          for (genvar s = 1; s < MERGE_LEVELS; s++) begin : g_clean
            localparam int unsigned DISTANCE = LRP_NUM >> s;
            list_t source;
            if (s == INSIDE_CUT) begin : g_from_cut
              assign source = cut;
            end else begin : g_from_stage
              assign source = stage[s-1];
            end
            for (genvar i = 0; i < LRP_NUM; i++) begin : g_entry
              localparam int unsigned J = i ^ DISTANCE;
              assign stage[s][i] = exchange(source[i], source[J], i < J);
            end
          end
          assign lists_d[m] = stage[MERGE_LEVELS-1];
        end else begin : g_single
          // A list without a partner waits out the cut of its level.
          if (REGISTER_INSIDE[level]) begin : g_cut
            list_t held;
            always_ff @(posedge clk_i) begin
              held <= g_level[level-1].lists[2*m];
            end
            assign lists_d[m] = held;
          end else begin : g_through
            assign lists_d[m] = g_level[level-1].lists[2*m];
          end
        end
      end
    end

    if (REGISTER_AFTER[level]) begin : g_register
      always_ff @(posedge clk_i) begin
        lists <= lists_d;
      end
    end else begin : g_wire
      assign lists = lists_d;
    end
  end

  for (genvar i = 0; i < LRP_NUM; i++) begin : g_out
    assign lrp_pos_o[i] = g_level[NUM_MERGES].lists[0][i].pos;
  end

  if (NUM_MERGES != 6 || $countones(
          REGISTER_AFTER
      ) + $countones(
          REGISTER_INSIDE
      ) != D_LRP || (REGISTER_AFTER & REGISTER_INSIDE) != '0) begin : g_depth_check
    $error("cyb_lrp_sort: register plan does not match D_LRP");
  end

endmodule
