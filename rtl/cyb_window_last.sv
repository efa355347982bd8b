// Window slice of stage 4: the soft fields up to R4's copy
//
// Blocks arrive from slice 3 straight from C3's read register, one tick after
// the read. The few tiles whose place still holds the block two slots
// earlier wait in hold registers until R4 has read that block's row group.
// R4 reads each row group here, forms ch and the decision of every position
// and passes both to the hard plane as its copy. A stage-3 column write that
// lands in or after R4's read of its row group also reads the old fields, and
// the positions whose decision it changes go to the hard plane as an update.

`include "cyb_assert.svh"

module cyb_window_last
  import cyb_pkg::*;
  import cyb_window_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input fwd_t fwd_i,

    input logic [RING_DEPTH-1:0] live_i,

    // stage 3 write-back
    input ctl_t                              prev_wb_ctl_i,
    input logic                              prev_wb_row_en_i,
    input logic                              prev_wb_col_en_i,
    input ext_t [GROUP_ROWS-1:0][CW_LEN-1:0] prev_wb_ext_i,

    // stage 4 row read
    input  ctl_t      ctl_i,
    output ctl_t      rd_ctl_o,
    output half_bit_t dec_row_o,

    // to the hard plane
    output plane_copy_t   copy_o,
    output plane_update_t update_o
);

  localparam int unsigned TileW = $bits(tile_llr_t);

  typedef logic [1:0][NUM_BANKS-1:0][TileW-1:0] read_data_t;
  typedef logic [NUM_BANKS-1:0][NUM_ADDRS-1:0] reach_t;

  // A held tile must be one that R4 releases, and stage 3's late row write
  // of it must land no earlier than the tile itself, because the hold
  // registers take no writes.
  if (HOLD_SPAN <= UPDATE_SPAN) begin : g_hold_after_update
    $error("a held tile would wait for a stage-3 column write");
  end
  if (L_SOFT < E_GAP[NUM_SOFT-1]) begin : g_row_write_after_hold
    $error("a stage-3 row write would land on a held tile");
  end

  // A held tile must land before the next forward of its column group, and
  // the older block's stage-3 column write before the direct copy, which
  // lands one tick after the read two slots later.
  if (HOLD_TICKS > SLOT_TICKS) begin : g_hold_within_slot
    $error("a held tile would be overwritten before it lands");
  end
  if (L_SOFT > 2 * SLOT_TICKS) begin : g_column_write_before_copy
    $error("a stage-3 column write would land after the direct copy");
  end

  function automatic reach_t held_reach();
    reach_t reach;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      for (int unsigned addr = 0; addr < NUM_ADDRS; addr++) begin
        reach[bank][addr] = held_tile(addr, int'(mod_sub(bank, addr)));
      end
    end
    return reach;
  endfunction

  localparam reach_t HeldReach = held_reach();
  localparam reach_t AllTiles = '1;

  // stage 3 write-back
  group_t                    prev_group;
  tag_t                      prev_row_tag;
  tag_t                      prev_col_tag;
  tile_ext_t [NUM_BANKS-1:0] prev_row_banks;
  tile_ext_t [NUM_BANKS-1:0] prev_col_banks;
  logic      [NUM_BANKS-1:0] prev_row_store;
  logic      [NUM_BANKS-1:0] late_column;
  addr_t     [NUM_BANKS-1:0] prev_row_addr;
  addr_t     [NUM_BANKS-1:0] prev_col_addr;

  assign prev_group     = prev_wb_ctl_i.group;
  assign prev_row_tag   = prev_wb_ctl_i.desc.tag;
  assign prev_col_tag   = tag_prev(prev_wb_ctl_i.desc.tag);
  assign prev_row_banks = to_banks_llr(tiles_of_row_llr(row_half_llr(prev_wb_ext_i)), prev_group);
  assign prev_col_banks = to_banks_llr(tiles_of_col_llr(col_half_llr(prev_wb_ext_i)), prev_group);

  // late_column: tile (a, b) of this column write has been copied by R4
  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      prev_row_store[bank] = prev_wb_row_en_i && (row_delta(prev_group, bank) > 0);
      prev_row_addr[bank]  = prev_group;
      prev_col_addr[bank]  = bank_addr(prev_group, 1'b1, bank);
      late_column[bank]    = int'(prev_col_addr[bank]) <= int'(prev_group) + UPDATE_SPAN;
    end
  end

  // direct copy, all but the held tiles
  logic  [NUM_BANKS-1:0] copy_en;
  addr_t [NUM_BANKS-1:0] copy_addr;

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      copy_addr[bank] = bank_addr(fwd_i.group, 1'b1, bank);
      copy_en[bank]   = fwd_i.valid && !held_tile(int'(copy_addr[bank]), int'(fwd_i.group));
    end
  end

  // held tiles
  logic      [NUM_BANKS-1:0] land_en;
  addr_t     [NUM_BANKS-1:0] land_addr;
  tag_t                      land_tag;
  logic      [NUM_BANKS-1:0] land_resident;
  tile_llr_t [NUM_BANKS-1:0] land_llr;
  tile_ext_t [NUM_BANKS-1:0] land_ext_row;
  tile_ext_t [NUM_BANKS-1:0] land_ext_col;

  cyb_window_hold u_hold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fwd_i          (fwd_i),
      .land_en_o      (land_en),
      .land_addr_o    (land_addr),
      .land_tag_o     (land_tag),
      .land_resident_o(land_resident),
      .land_llr_o     (land_llr),
      .land_ext_row_o (land_ext_row),
      .land_ext_col_o (land_ext_col)
  );

  // store ports: direct copy, held tiles
  tile_llr_t [1:0][NUM_BANKS-1:0] arrive_llr;
  tile_ext_t [1:0][NUM_BANKS-1:0] arrive_ext_row;
  tile_ext_t [1:0][NUM_BANKS-1:0] arrive_ext_col;

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      arrive_llr[0][bank]     = fwd_i.llr[bank];
      arrive_ext_row[0][bank] = fwd_i.ext_row[bank];
      arrive_ext_col[0][bank] = fwd_i.ext_col[bank];
      arrive_llr[1][bank]     = land_llr[bank];
      arrive_ext_row[1][bank] = land_ext_row[bank];
      arrive_ext_col[1][bank] = land_ext_col[bank];
    end
  end

  // R4 row read; a tile that no later stage-3 write will reach is released
  addr_t [NUM_BANKS-1:0] row_addr;
  logic  [NUM_BANKS-1:0] row_done;

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      row_addr[bank] = ctl_i.group;
      row_done[bank] = ctl_i.valid &&
          (int'(ctl_i.group) > int'(bank_addr(ctl_i.group, 1'b1, bank)) + UPDATE_SPAN);
    end
  end

  // ownership
  logic [1:0][NUM_BANKS-1:0] arrive_busy;
  tag_t [1:0][NUM_BANKS-1:0] arrive_busy_tag;
  logic [1:0][NUM_BANKS-1:0] release_resident;
  tag_t [1:0][NUM_BANKS-1:0] release_tag;
  logic [1:0][NUM_BANKS-1:0] look_ok;
  logic [1:0][NUM_BANKS-1:0] look_leaving;

  cyb_window_owner #(
      .NUM_BUFS    (SOFT_BUFS),
      .NUM_ARRIVALS(2),
      .NUM_RELEASES(2),
      .NUM_LOOKUPS (2)
  ) u_owner (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .arrive_en_i       ({land_en, copy_en}),
      .arrive_buf_i      ({land_tag[0], fwd_i.tag[0]}),
      .arrive_addr_i     ({land_addr, copy_addr}),
      .arrive_tag_i      ({land_tag, fwd_i.tag}),
      .arrive_resident_i ({land_resident, fwd_i.resident}),
      .arrive_busy_o     (arrive_busy),
      .arrive_busy_tag_o (arrive_busy_tag),
      .release_en_i      ({{NUM_BANKS{prev_wb_ctl_i.valid}} & late_column, row_done}),
      .release_buf_i     ({prev_col_tag[0], ctl_i.desc.tag[0]}),
      .release_addr_i    ({prev_col_addr, row_addr}),
      .release_resident_o(release_resident),
      .release_tag_o     (release_tag),
      .look_buf_i        ({prev_col_tag[0], prev_row_tag[0]}),
      .look_addr_i       ({prev_col_addr, prev_row_addr}),
      .look_tag_i        ({prev_col_tag, prev_row_tag}),
      .look_ok_o         (look_ok),
      .look_leaving_o    (look_leaving)
  );

  // A column write releases the tiles it updates, so it may find them leaving.
  logic [NUM_BANKS-1:0] prev_row_ok;
  logic [NUM_BANKS-1:0] prev_col_ok;

  assign prev_row_ok = look_ok[0];
  assign prev_col_ok = look_ok[1] | look_leaving[1];

  // L: copy, held tiles
  read_data_t llr_read;

  cyb_window_store #(
      .NUM_BUFS       (SOFT_BUFS),
      .WIDTH          (TileW),
      .NUM_WRITES     (2),
      .NUM_READS      (2),
      .MAX_BUF_WRITES (2),
      .MAX_TILE_WRITES(1),
      .WRITE_REACH    ({HeldReach, AllTiles})
  ) u_llr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  ({land_en, copy_en}),
      .wr_buf_i ({land_tag[0], fwd_i.tag[0]}),
      .wr_addr_i({land_addr, copy_addr}),
      .wr_mask_i({2 * NUM_BANKS{SOFT_TILE_ONES}}),
      .wr_data_i(arrive_llr),
      .rd_buf_i ({prev_col_tag[0], ctl_i.desc.tag[0]}),
      .rd_addr_i({prev_col_addr, row_addr}),
      .rd_data_o(llr_read)
  );

  // W_R: copy, held tiles, stage 3's late rows
  read_data_t ext_row_read;

  cyb_window_store #(
      .NUM_BUFS       (SOFT_BUFS),
      .WIDTH          (TileW),
      .NUM_WRITES     (3),
      .NUM_READS      (2),
      .MAX_BUF_WRITES (3),
      .MAX_TILE_WRITES(2),
      .WRITE_REACH    ({AllTiles, HeldReach, AllTiles})
  ) u_ext_row (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  ({prev_row_store & prev_row_ok, land_en, copy_en}),
      .wr_buf_i ({prev_row_tag[0], land_tag[0], fwd_i.tag[0]}),
      .wr_addr_i({prev_row_addr, land_addr, copy_addr}),
      .wr_mask_i({3 * NUM_BANKS{SOFT_TILE_ONES}}),
      .wr_data_i({prev_row_banks, arrive_ext_row}),
      .rd_buf_i ({prev_col_tag[0], ctl_i.desc.tag[0]}),
      .rd_addr_i({prev_col_addr, row_addr}),
      .rd_data_o(ext_row_read)
  );

  // W_C: copy, held tiles, stage 3's columns
  read_data_t ext_col_read;

  cyb_window_store #(
      .NUM_BUFS       (SOFT_BUFS),
      .WIDTH          (TileW),
      .NUM_WRITES     (3),
      .NUM_READS      (2),
      .MAX_BUF_WRITES (3),
      .MAX_TILE_WRITES(1),
      .WRITE_REACH    ({AllTiles, HeldReach, AllTiles})
  ) u_ext_col (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  ({{NUM_BANKS{prev_wb_col_en_i}} & prev_col_ok, land_en, copy_en}),
      .wr_buf_i ({prev_col_tag[0], land_tag[0], fwd_i.tag[0]}),
      .wr_addr_i({prev_col_addr, land_addr, copy_addr}),
      .wr_mask_i({3 * NUM_BANKS{SOFT_TILE_ONES}}),
      .wr_data_i({prev_col_banks, arrive_ext_col}),
      .rd_buf_i ({prev_col_tag[0], ctl_i.desc.tag[0]}),
      .rd_addr_i({prev_col_addr, row_addr}),
      .rd_data_o(ext_col_read)
  );

  // R4 decisions
  tile_bit_t [NUM_BANKS-1:0] row_d;
  tile_bit_t [NUM_BANKS-1:0] row_ch;

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      row_d[bank]  = tile_decision(llr_read[0][bank], ext_row_read[0][bank], ext_col_read[0][bank]);
      row_ch[bank] = tile_sign(llr_read[0][bank]);
    end
  end

  // stage-3 update: decisions with the old and the new W_C
  logic      [NUM_BANKS-1:0] update_en;
  tile_bit_t [NUM_BANKS-1:0] update_old;
  tile_bit_t [NUM_BANKS-1:0] update_new;

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      update_en[bank] = prev_wb_col_en_i && prev_col_ok[bank] && late_column[bank];
      update_old[bank] =
          tile_decision(llr_read[1][bank], ext_row_read[1][bank], ext_col_read[1][bank]);
      update_new[bank] =
          tile_decision(llr_read[1][bank], ext_row_read[1][bank], prev_col_banks[bank]);
    end
  end

  // registers
  ctl_t                      rd_ctl_q;
  half_bit_t                 dec_row_q;
  tile_bit_t [NUM_BANKS-1:0] row_d_q;
  tile_bit_t [NUM_BANKS-1:0] row_ch_q;
  logic                      update_valid_q;
  tag_t                      update_tag_q;
  group_t                    update_group_q;
  tile_bit_t [NUM_BANKS-1:0] update_mask_q;
  tile_bit_t [NUM_BANKS-1:0] update_d_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ctl_q       <= '0;
      update_valid_q <= 1'b0;
      update_tag_q   <= '0;
      update_group_q <= '0;
    end else begin
      rd_ctl_q       <= ctl_i;
      update_valid_q <= prev_wb_col_en_i;
      update_tag_q   <= prev_col_tag;
      update_group_q <= prev_group;
    end
  end

  always_ff @(posedge clk_i) begin
    dec_row_q  <= row_of_tiles_bit(from_banks_bit(row_d, ctl_i.group));
    row_d_q    <= row_d;
    row_ch_q   <= row_ch;
    update_d_q <= update_new;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      update_mask_q[bank] <= update_en[bank] ? (update_old[bank] ^ update_new[bank]) : '0;
    end
  end

  assign rd_ctl_o  = rd_ctl_q;
  assign dec_row_o = dec_row_q;

  always_comb begin
    copy_o.valid   = rd_ctl_q.valid;
    copy_o.tag     = rd_ctl_q.desc.tag;
    copy_o.group   = rd_ctl_q.group;
    copy_o.d       = row_d_q;
    copy_o.ch      = row_ch_q;

    update_o.valid = update_valid_q;
    update_o.tag   = update_tag_q;
    update_o.group = update_group_q;
    update_o.mask  = update_mask_q;
    update_o.d     = update_d_q;
  end

  // ownership checks
`ifndef SYNTHESIS
  logic [          1:0][NUM_BANKS-1:0] busy_live;
  logic [NUM_BANKS-1:0]                row_foreign;
  logic [NUM_BANKS-1:0]                col_foreign;

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      for (int unsigned port = 0; port < 2; port++) begin
        busy_live[port][bank] = arrive_busy[port][bank] && live_i[arrive_busy_tag[port][bank]];
      end
      row_foreign[bank] = release_resident[0][bank] && (release_tag[0][bank] != ctl_i.desc.tag);
      col_foreign[bank] = release_resident[1][bank] && (release_tag[1][bank] != prev_col_tag);
    end
  end
`endif

  `CYB_ASSERT(CopyOverwritesNoLiveBlock, busy_live == '0, clk_i, rst_ni)
  `CYB_ASSERT(PreviousWriteInItsTick, prev_wb_row_en_i |-> prev_wb_ctl_i.valid, clk_i, rst_ni)
  `CYB_ASSERT(ColumnWithRow, prev_wb_col_en_i |-> prev_wb_row_en_i, clk_i, rst_ni)
  `CYB_ASSERT(LateRowWriteBeforeRead, (prev_row_store & look_leaving[0]) == '0, clk_i, rst_ni)
  `CYB_ASSERT(CopyOntoFreeTiles, arrive_busy == '0, clk_i, rst_ni)
  `CYB_ASSERT(LateRowWriteOwnedTile, (prev_row_store & ~prev_row_ok) == '0, clk_i, rst_ni)
  `CYB_ASSERT(ColumnWriteOwnedTile, prev_wb_col_en_i |-> prev_col_ok == '1, clk_i, rst_ni)
  `CYB_ASSERT(RowReadOwnBlock, ctl_i.valid |-> row_foreign == '0, clk_i, rst_ni)
  `CYB_ASSERT(UpdateReadOwnBlock, prev_wb_col_en_i |-> col_foreign == '0, clk_i, rst_ni)

endmodule
