// Bank arithmetic of the window and the hard plane budget of the schedule

`include "cyb_assert.svh"

module cyb_window_banks_check
  import cyb_pkg::*;
  import cyb_window_pkg::*;
#(
    parameter int unsigned TICK_W = 12
) (
    input logic clk_i,

    input group_t                  group_i,
    input group_t                  index_i,
    input group_t                  other_index_i,
    input tiles_bit_t              tiles_i,
    input logic       [TICK_W-1:0] tick_i,
    input group_t                  bank_i
);

  localparam int unsigned NumSources = 6;

  // plane write sources
  localparam int unsigned Copy = 0;
  localparam int unsigned Update = 1;
  localparam int unsigned RowFlip4 = 2;
  localparam int unsigned ColFlip4 = 3;
  localparam int unsigned RowFlip5 = 4;
  localparam int unsigned ColFlip5 = 5;

  logic inputs_legal;

  assign inputs_legal = (group_i < GROUP_W'(NUM_GROUPS)) && (index_i < GROUP_W'(NUM_GROUPS))
      && (other_index_i < GROUP_W'(NUM_GROUPS)) && (bank_i < GROUP_W'(NUM_BANKS));

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    assume (inputs_legal);
  end
`endif

  // A row group a holds tile (a, b) in bank (a + b) mod 18, and a column
  // group b holds the same tile there. Distinct tiles of one group land in
  // distinct banks, so each group access touches every bank exactly once.
  group_t row_bank;
  group_t other_row_bank;
  group_t column_bank;
  group_t other_column_bank;

  assign row_bank          = mod_add(int'(group_i), int'(index_i));
  assign other_row_bank    = mod_add(int'(group_i), int'(other_index_i));
  assign column_bank       = mod_add(int'(index_i), int'(group_i));
  assign other_column_bank = mod_add(int'(other_index_i), int'(group_i));

  logic row_banks_ok;
  logic column_banks_ok;
  logic tile_address_ok;

  assign row_banks_ok = (row_bank < GROUP_W'(NUM_BANKS))
      && ((index_i == other_index_i) || (row_bank != other_row_bank));
  assign column_banks_ok = (column_bank < GROUP_W'(NUM_BANKS))
      && ((index_i == other_index_i) || (column_bank != other_column_bank));

  // tile (a, b) = (group_i, index_i) at address a of bank (a + b) mod 18,
  // whether a row access to a or a column access to b looks for it
  assign tile_address_ok = (bank_addr(
      group_i, 1'b0, int'(row_bank)
  ) == group_i) && (bank_addr(
      index_i, 1'b1, int'(row_bank)
  ) == group_i);

  // moving a group between its own tile order and bank order
  tiles_bit_t banks;
  tiles_bit_t back;
  logic       bank_order_ok;

  assign banks = to_banks_bit(tiles_i, group_i);
  assign back = from_banks_bit(banks, group_i);
  assign bank_order_ok = (back == tiles_i) && (banks[row_bank] == tiles_i[index_i]);

  // Hard plane writes landing in one tick. Source k of block m lands its
  // group g in tick 18m + Land[k] + g, as a row group or a column group.
  localparam int unsigned Land[NumSources] = '{
      O_STAGE[3] + 1,
      O_STAGE[2] + SLOT_TICKS + L_SOFT + 1,
      O_STAGE[3] + L_HARD,
      O_STAGE[3] + SLOT_TICKS + L_HARD,
      O_STAGE[4] + L_HARD,
      O_STAGE[4] + SLOT_TICKS + L_HARD
  };
  localparam logic [NumSources-1:0] IsColumn = 6'b101010;

  logic   [NumSources-1:0]             active;
  logic   [NumSources-1:0][TICK_W-1:0] block;
  group_t [NumSources-1:0]             tile_row;
  group_t [NumSources-1:0]             tile_col;

  always_comb begin
    for (int unsigned k = 0; k < NumSources; k++) begin
      logic   [TICK_W-1:0] since;
      group_t              group;
      since       = tick_i - TICK_W'(Land[k]);
      active[k]   = tick_i >= TICK_W'(Land[k]);
      block[k]    = since / TICK_W'(SLOT_TICKS);
      group       = group_t'(since % TICK_W'(SLOT_TICKS));
      // the tile of this group in bank_i
      tile_row[k] = IsColumn[k] ? bank_addr(group, 1'b1, int'(bank_i)) : group;
      tile_col[k] = IsColumn[k] ? group : mod_sub(int'(bank_i), int'(group));
    end

    // a stage-3 update writes only tiles that R4 had already copied
    if (int'(tile_row[Update]) > int'(tile_col[Update]) + UPDATE_SPAN) active[Update] = 1'b0;
  end

  // Two writes meet on one tile only as the copy with an update, or an update
  // with an R4 flip, and at most three writes go to one block per bank.
  logic [NumSources-1:0][NumSources-1:0] meet;
  logic                                  meet_ok;
  logic                                  block_writes_ok;

  always_comb begin
    meet_ok = 1'b1;
    block_writes_ok = 1'b1;
    for (int unsigned k = 0; k < NumSources; k++) begin
      int unsigned same_block;
      same_block = 0;
      for (int unsigned l = 0; l < NumSources; l++) begin
        meet[k][l] = active[k] && active[l] && (block[k] == block[l])
            && (tile_row[k] == tile_row[l]) && (tile_col[k] == tile_col[l]);
        if (active[k] && active[l] && (block[k] == block[l])) same_block++;
        if ((k < l) && meet[k][l] && !(((k == Copy) && (l == Update))
            || ((k == Update) && (l == RowFlip4)))) begin
          meet_ok = 1'b0;
        end
      end
      if (same_block > 3) block_writes_ok = 1'b0;
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (inputs_legal) begin
`ifdef CYB_CHECK_BANKS
      RowGroupCoversBanks : assert (row_banks_ok);
      ColumnGroupCoversBanks : assert (column_banks_ok);
      TileAddress : assert (tile_address_ok);
      BankOrder : assert (bank_order_ok);
`endif
`ifdef CYB_CHECK_PLANE
      PlaneWritesMeetAsAllowed : assert (meet_ok);
      PlaneWritesPerBlock : assert (block_writes_ok);
`endif
    end
  end
`else
  `CYB_ASSERT(RowGroupCoversBanks, inputs_legal |-> row_banks_ok, clk_i, 1'b1)
  `CYB_ASSERT(ColumnGroupCoversBanks, inputs_legal |-> column_banks_ok, clk_i, 1'b1)
  `CYB_ASSERT(TileAddress, inputs_legal |-> tile_address_ok, clk_i, 1'b1)
  `CYB_ASSERT(BankOrder, inputs_legal |-> bank_order_ok, clk_i, 1'b1)
  `CYB_ASSERT(PlaneWritesMeetAsAllowed, inputs_legal |-> meet_ok, clk_i, 1'b1)
  `CYB_ASSERT(PlaneWritesPerBlock, inputs_legal |-> block_writes_ok, clk_i, 1'b1)
`endif

endmodule
