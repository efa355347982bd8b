// Hold registers at the entrance of slice 4
//
// Slice 4 takes each forwarded column group straight from C3's read
// register. Tile (a, b) with a - b > HOLD_SPAN would land while its place
// still holds the block two slots earlier, so it waits here instead, one
// register per such tile, and lands a - b - HOLD_SPAN ticks later, in the
// tick R4 reads row group a of that older block.

`include "cyb_assert.svh"

module cyb_window_hold
  import cyb_pkg::*;
  import cyb_window_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input fwd_t fwd_i,

    // tiles that land in this tick, in bank order
    output logic      [NUM_BANKS-1:0] land_en_o,
    output addr_t     [NUM_BANKS-1:0] land_addr_o,
    output tag_t                      land_tag_o,
    output logic      [NUM_BANKS-1:0] land_resident_o,
    output tile_llr_t [NUM_BANKS-1:0] land_llr_o,
    output tile_ext_t [NUM_BANKS-1:0] land_ext_row_o,
    output tile_ext_t [NUM_BANKS-1:0] land_ext_col_o
);

  localparam int unsigned HoldDepth = (HOLD_TICKS > 0) ? HOLD_TICKS : 1;

  // one register per held tile (a, b)
  held_tile_t [NUM_ADDRS-1:0][NUM_GROUPS-1:0] held;

  for (genvar row = 0; row < NUM_ADDRS; row++) begin : g_row
    for (genvar column = 0; column < NUM_GROUPS; column++) begin : g_column
      if (held_tile(row, column)) begin : g_held
        localparam int unsigned Bank = (row + column) % NUM_BANKS;

        held_tile_t held_q;

        always_ff @(posedge clk_i) begin
          if (fwd_i.valid && (fwd_i.group == group_t'(column))) begin
            held_q.resident <= fwd_i.resident[Bank];
            held_q.llr      <= fwd_i.llr[Bank];
            held_q.ext_row  <= fwd_i.ext_row[Bank];
            held_q.ext_col  <= fwd_i.ext_col[Bank];
          end
        end

        assign held[row][column] = held_q;
      end else begin : g_free
        assign held[row][column] = '0;
      end
    end
  end

  // forwards of the last HOLD_TICKS ticks
  logic   [HoldDepth:1] hold_valid_q;
  tag_t   [HoldDepth:1] hold_tag_q;
  group_t [HoldDepth:1] hold_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
      hold_tag_q   <= '0;
      hold_group_q <= '0;
    end else begin
      hold_valid_q[1] <= fwd_i.valid;
      hold_tag_q[1]   <= fwd_i.tag;
      hold_group_q[1] <= fwd_i.group;
      for (int unsigned k = 2; k <= HoldDepth; k++) begin
        hold_valid_q[k] <= hold_valid_q[k-1];
        hold_tag_q[k]   <= hold_tag_q[k-1];
        hold_group_q[k] <= hold_group_q[k-1];
      end
    end
  end

  // landing
  logic [NUM_BANKS-1:0] seen;
  held_tile_t [NUM_BANKS-1:0] land;

  // The first held tile of a bank is its default output, so a bank with one
  // held tile needs no multiplexer.
  always_comb begin
    land_en_o   = '0;
    land_addr_o = '0;
    land_tag_o  = '0;
    seen        = '0;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      land[bank] = '0;
    end
    for (int unsigned row = 0; row < NUM_ADDRS; row++) begin
      for (int unsigned column = 0; column < NUM_GROUPS; column++) begin
        if (held_tile(row, column)) begin
          int   k;
          int   bank;
          logic now;
          k    = int'(row) - int'(column) - HOLD_SPAN;
          bank = int'(mod_add(row, column));
          now  = hold_valid_q[k] && (hold_group_q[k] == group_t'(column));
          if (!seen[bank] || now) land[bank] = held[row][column];
          seen[bank] = 1'b1;
          if (now) begin
            land_en_o[bank]   = 1'b1;
            land_addr_o[bank] = addr_t'(row);
            land_tag_o        = hold_tag_q[k];
          end
        end
      end
    end
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      land_resident_o[bank] = land[bank].resident;
      land_llr_o[bank]      = land[bank].llr;
      land_ext_row_o[bank]  = land[bank].ext_row;
      land_ext_col_o[bank]  = land[bank].ext_col;
    end
  end

  // one held tile per bank and tick, all of one block
`ifndef SYNTHESIS
  logic [NUM_BANKS-1:0] landed;
  logic [NUM_BANKS-1:0] land_twice;
  logic                 land_mixed;

  always_comb begin
    landed     = '0;
    land_twice = '0;
    land_mixed = 1'b0;
    for (int unsigned row = 0; row < NUM_ADDRS; row++) begin
      for (int unsigned column = 0; column < NUM_GROUPS; column++) begin
        if (held_tile(row, column)) begin
          int     k;
          group_t bank;
          k    = int'(row) - int'(column) - HOLD_SPAN;
          bank = mod_add(row, column);
          if (hold_valid_q[k] && (hold_group_q[k] == group_t'(column))) begin
            if (landed[bank]) land_twice[bank] = 1'b1;
            if (hold_tag_q[k] != land_tag_o) land_mixed = 1'b1;
            landed[bank] = 1'b1;
          end
        end
      end
    end
  end
`endif

  `CYB_ASSERT(HeldTileLandsAlone, land_twice == '0, clk_i, rst_ni)
  `CYB_ASSERT(HeldTilesOfOneBlock, !land_mixed, clk_i, rst_ni)

endmodule
