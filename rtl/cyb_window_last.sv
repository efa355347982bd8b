// Window slice of stage 4: the soft fields up to R4's copy
//
// Blocks arrive from slice 3 as C3 reads them, and R4 reads each row group
// here, forms ch and the decision of every position and passes both to the
// hard plane as its copy. A stage-3 column write that lands in or after
// R4's read of its row group also reads the old fields, and the positions
// whose decision it changes go to the hard plane as an update.

`include "cyb_assert.svh"

module cyb_window_last
  import cyb_pkg::*;
  import cyb_window_pkg::*;
#(
    parameter int unsigned COPY_TICKS = 2
) (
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
      prev_row_store[bank] = prev_wb_row_en_i && (row_delta(prev_group, bank) >= int'(COPY_TICKS));
      prev_row_addr[bank]  = prev_group;
      prev_col_addr[bank]  = bank_addr(prev_group, 1'b1, bank);
      late_column[bank]    = int'(prev_col_addr[bank]) <= int'(prev_group) + UPDATE_SPAN;
    end
  end

  // arriving copy
  fwd_t                  copy;
  addr_t [NUM_BANKS-1:0] copy_addr;

  cyb_window_copy #(
      .COPY_TICKS(COPY_TICKS)
  ) u_copy (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .fwd_i      (fwd_i),
      .wb_row_en_i(prev_wb_row_en_i),
      .wb_group_i (prev_group),
      .wb_tag_i   (prev_row_tag),
      .wb_banks_i (prev_row_banks),
      .copy_o     (copy)
  );

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      copy_addr[bank] = bank_addr(copy.group, 1'b1, bank);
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
  logic [NUM_BANKS-1:0]                arrive_busy;
  tag_t [NUM_BANKS-1:0]                arrive_busy_tag;
  logic [          1:0][NUM_BANKS-1:0] release_resident;
  tag_t [          1:0][NUM_BANKS-1:0] release_tag;
  logic [          1:0][NUM_BANKS-1:0] look_ok;
  logic [          1:0][NUM_BANKS-1:0] look_leaving;

  cyb_window_owner #(
      .NUM_BUFS    (SOFT_BUFS),
      .NUM_RELEASES(2),
      .NUM_LOOKUPS (2)
  ) u_owner (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .arrive_en_i       ({NUM_BANKS{copy.valid}}),
      .arrive_buf_i      (copy.tag[0]),
      .arrive_addr_i     (copy_addr),
      .arrive_tag_i      (copy.tag),
      .arrive_resident_i (copy.resident),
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

  // L: copy
  read_data_t llr_read;

  cyb_window_store #(
      .NUM_BUFS       (SOFT_BUFS),
      .WIDTH          (TileW),
      .NUM_WRITES     (1),
      .NUM_READS      (2),
      .MAX_BUF_WRITES (1),
      .MAX_TILE_WRITES(1)
  ) u_llr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  ({NUM_BANKS{copy.valid}}),
      .wr_buf_i (copy.tag[0]),
      .wr_addr_i(copy_addr),
      .wr_mask_i({NUM_BANKS{SOFT_TILE_ONES}}),
      .wr_data_i(copy.llr),
      .rd_buf_i ({prev_col_tag[0], ctl_i.desc.tag[0]}),
      .rd_addr_i({prev_col_addr, row_addr}),
      .rd_data_o(llr_read)
  );

  // W_R: copy, stage 3's late rows
  read_data_t ext_row_read;

  cyb_window_store #(
      .NUM_BUFS       (SOFT_BUFS),
      .WIDTH          (TileW),
      .NUM_WRITES     (2),
      .NUM_READS      (2),
      .MAX_BUF_WRITES (2),
      .MAX_TILE_WRITES(2)
  ) u_ext_row (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  ({prev_row_store & prev_row_ok, {NUM_BANKS{copy.valid}}}),
      .wr_buf_i ({prev_row_tag[0], copy.tag[0]}),
      .wr_addr_i({prev_row_addr, copy_addr}),
      .wr_mask_i({2 * NUM_BANKS{SOFT_TILE_ONES}}),
      .wr_data_i({prev_row_banks, copy.ext_row}),
      .rd_buf_i ({prev_col_tag[0], ctl_i.desc.tag[0]}),
      .rd_addr_i({prev_col_addr, row_addr}),
      .rd_data_o(ext_row_read)
  );

  // W_C: copy, stage 3's columns
  read_data_t ext_col_read;

  cyb_window_store #(
      .NUM_BUFS       (SOFT_BUFS),
      .WIDTH          (TileW),
      .NUM_WRITES     (2),
      .NUM_READS      (2),
      .MAX_BUF_WRITES (2),
      .MAX_TILE_WRITES(1)
  ) u_ext_col (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  ({{NUM_BANKS{prev_wb_col_en_i}} & prev_col_ok, {NUM_BANKS{copy.valid}}}),
      .wr_buf_i ({prev_col_tag[0], copy.tag[0]}),
      .wr_addr_i({prev_col_addr, copy_addr}),
      .wr_mask_i({2 * NUM_BANKS{SOFT_TILE_ONES}}),
      .wr_data_i({prev_col_banks, copy.ext_col}),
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
  logic [NUM_BANKS-1:0] busy_live;
  logic [NUM_BANKS-1:0] row_foreign;
  logic [NUM_BANKS-1:0] col_foreign;

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      busy_live[bank]   = arrive_busy[bank] && live_i[arrive_busy_tag[bank]];
      row_foreign[bank] = release_resident[0][bank] && (release_tag[0][bank] != ctl_i.desc.tag);
      col_foreign[bank] = release_resident[1][bank] && (release_tag[1][bank] != prev_col_tag);
    end
  end
`endif

  `CYB_ASSERT(CopyOverwritesNoLiveBlock, copy.valid |-> busy_live == '0, clk_i, rst_ni)
  `CYB_ASSERT(PreviousWriteInItsTick, prev_wb_row_en_i |-> prev_wb_ctl_i.valid, clk_i, rst_ni)
  `CYB_ASSERT(ColumnWithRow, prev_wb_col_en_i |-> prev_wb_row_en_i, clk_i, rst_ni)
  `CYB_ASSERT(LateRowWriteBeforeRead, (prev_row_store & look_leaving[0]) == '0, clk_i, rst_ni)
  `CYB_ASSERT(CopyOntoFreeTiles, copy.valid |-> arrive_busy == '0, clk_i, rst_ni)
  `CYB_ASSERT(LateRowWriteOwnedTile, (prev_row_store & ~prev_row_ok) == '0, clk_i, rst_ni)
  `CYB_ASSERT(ColumnWriteOwnedTile, prev_wb_col_en_i |-> prev_col_ok == '1, clk_i, rst_ni)
  `CYB_ASSERT(RowReadOwnBlock, ctl_i.valid |-> row_foreign == '0, clk_i, rst_ni)
  `CYB_ASSERT(UpdateReadOwnBlock, prev_wb_col_en_i |-> col_foreign == '0, clk_i, rst_ni)

endmodule
