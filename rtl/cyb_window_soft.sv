// Window slice of soft stage 2 or 3: L, W_R and W_C of the blocks it reads
//
// Blocks arrive one column group per tick from the previous slice, COPY_TICKS
// (e_s) ticks after the previous stage read that group. The stage reads its
// row part and the older block's column part here, and the column read
// forwards the tiles on to the next slice. Row writes of both stages and
// column writes of the previous stage land wherever the block's tile is in
// their landing tick.

`include "cyb_assert.svh"

module cyb_window_soft
  import cyb_pkg::*;
  import cyb_window_pkg::*;
#(
    parameter int unsigned COPY_TICKS = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input fwd_t fwd_i,

    input logic [RING_DEPTH-1:0] live_i,

    // previous stage write-back
    input ctl_t                              prev_wb_ctl_i,
    input logic                              prev_wb_row_en_i,
    input logic                              prev_wb_col_en_i,
    input ext_t [GROUP_ROWS-1:0][CW_LEN-1:0] prev_wb_ext_i,

    // this stage's read
    input  ctl_t                              ctl_i,
    output ctl_t                              rd_ctl_o,
    output llr_t [GROUP_ROWS-1:0][CW_LEN-1:0] rd_llr_o,
    output ext_t [GROUP_ROWS-1:0][CW_LEN-1:0] rd_ext_o,

    // this stage's write-back
    input ctl_t                              wb_ctl_i,
    input logic                              wb_row_en_i,
    input ext_t [GROUP_ROWS-1:0][CW_LEN-1:0] wb_ext_i,

    output fwd_t fwd_o
);

  localparam int unsigned TileW = $bits(tile_llr_t);

  typedef logic [NUM_BANKS-1:0][TileW-1:0] bank_data_t;

  // previous stage: late row writes and column writes
  group_t                    prev_group;
  tag_t                      prev_row_tag;
  tag_t                      prev_col_tag;
  tile_ext_t [NUM_BANKS-1:0] prev_row_banks;
  tile_ext_t [NUM_BANKS-1:0] prev_col_banks;
  logic      [NUM_BANKS-1:0] prev_row_store;
  addr_t     [NUM_BANKS-1:0] prev_row_addr;
  addr_t     [NUM_BANKS-1:0] prev_col_addr;

  assign prev_group     = prev_wb_ctl_i.group;
  assign prev_row_tag   = prev_wb_ctl_i.desc.tag;
  assign prev_col_tag   = tag_prev(prev_wb_ctl_i.desc.tag);
  assign prev_row_banks = to_banks_llr(tiles_of_row_llr(row_half_llr(prev_wb_ext_i)), prev_group);
  assign prev_col_banks = to_banks_llr(tiles_of_col_llr(col_half_llr(prev_wb_ext_i)), prev_group);

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      prev_row_store[bank] = prev_wb_row_en_i && (row_delta(prev_group, bank) >= int'(COPY_TICKS));
      prev_row_addr[bank]  = prev_group;
      prev_col_addr[bank]  = bank_addr(prev_group, 1'b1, bank);
    end
  end

  // this stage: early row writes
  group_t                    wb_group;
  tag_t                      wb_tag;
  tile_ext_t [NUM_BANKS-1:0] wb_banks;
  logic      [NUM_BANKS-1:0] wb_store;
  logic      [NUM_BANKS-1:0] wb_side;
  addr_t     [NUM_BANKS-1:0] wb_addr;

  assign wb_group = wb_ctl_i.group;
  assign wb_tag   = wb_ctl_i.desc.tag;
  assign wb_banks = to_banks_llr(tiles_of_row_llr(row_half_llr(wb_ext_i)), wb_group);

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      wb_store[bank] = wb_row_en_i && (row_delta(wb_group, bank) < 0);
      wb_side[bank]  = wb_row_en_i && (row_delta(wb_group, bank) == 0);
      wb_addr[bank]  = wb_group;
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

  // reads
  tag_t                  col_tag;
  addr_t [NUM_BANKS-1:0] row_addr;
  addr_t [NUM_BANKS-1:0] col_addr;

  assign col_tag = tag_prev(ctl_i.desc.tag);

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      row_addr[bank] = ctl_i.group;
      col_addr[bank] = bank_addr(ctl_i.group, 1'b1, bank);
    end
  end

  // ownership
  logic [NUM_BANKS-1:0] arrive_busy;
  tag_t [NUM_BANKS-1:0] arrive_busy_tag;
  logic [NUM_BANKS-1:0] col_resident;
  tag_t [NUM_BANKS-1:0] col_owner;
  logic [2:0][NUM_BANKS-1:0] look_ok;
  logic [2:0][NUM_BANKS-1:0] look_leaving;

  cyb_window_owner #(
      .NUM_BUFS    (SOFT_BUFS),
      .NUM_RELEASES(1),
      .NUM_LOOKUPS (3)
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
      .release_en_i      ({NUM_BANKS{ctl_i.valid}}),
      .release_buf_i     (col_tag[0]),
      .release_addr_i    (col_addr),
      .release_resident_o(col_resident),
      .release_tag_o     (col_owner),
      .look_buf_i        ({wb_tag[0], prev_col_tag[0], prev_row_tag[0]}),
      .look_addr_i       ({wb_addr, prev_col_addr, prev_row_addr}),
      .look_tag_i        ({wb_tag, prev_col_tag, prev_row_tag}),
      .look_ok_o         (look_ok),
      .look_leaving_o    (look_leaving)
  );

  logic [NUM_BANKS-1:0] prev_row_ok;
  logic [NUM_BANKS-1:0] prev_col_ok;
  logic [NUM_BANKS-1:0] wb_ok;
  logic [NUM_BANKS-1:0] wb_leaving;

  assign prev_row_ok = look_ok[0];
  assign prev_col_ok = look_ok[1];
  assign wb_ok       = look_ok[2];
  assign wb_leaving  = look_leaving[2];

  // L: copy
  logic [1:0][NUM_BANKS-1:0][TileW-1:0] llr_read;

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
      .rd_buf_i ({col_tag[0], ctl_i.desc.tag[0]}),
      .rd_addr_i({col_addr, row_addr}),
      .rd_data_o(llr_read)
  );

  // W_R: copy, previous stage's late rows, this stage's early rows
  bank_data_t ext_row_read;

  cyb_window_store #(
      .NUM_BUFS       (SOFT_BUFS),
      .WIDTH          (TileW),
      .NUM_WRITES     (3),
      .NUM_READS      (1),
      .MAX_BUF_WRITES (3),
      .MAX_TILE_WRITES(2)
  ) u_ext_row (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  ({wb_store & wb_ok, prev_row_store & prev_row_ok, {NUM_BANKS{copy.valid}}}),
      .wr_buf_i ({wb_tag[0], prev_row_tag[0], copy.tag[0]}),
      .wr_addr_i({wb_addr, prev_row_addr, copy_addr}),
      .wr_mask_i({3 * NUM_BANKS{SOFT_TILE_ONES}}),
      .wr_data_i({wb_banks, prev_row_banks, copy.ext_row}),
      .rd_buf_i (col_tag[0]),
      .rd_addr_i(col_addr),
      .rd_data_o(ext_row_read)
  );

  // W_C: copy, previous stage's columns
  logic [1:0][NUM_BANKS-1:0][TileW-1:0] ext_col_read;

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
      .rd_buf_i ({col_tag[0], ctl_i.desc.tag[0]}),
      .rd_addr_i({col_addr, row_addr}),
      .rd_data_o(ext_col_read)
  );

  // read registers
  ctl_t                       rd_ctl_q;
  tiles_llr_t                 row_llr_q;
  tiles_llr_t                 row_ext_col_q;
  tiles_llr_t                 col_llr_q;
  tiles_llr_t                 col_ext_row_q;
  tiles_llr_t                 col_ext_col_q;
  logic       [NUM_BANKS-1:0] resident_q;
  logic       [NUM_BANKS-1:0] side_en_q;
  tile_ext_t  [NUM_BANKS-1:0] side_ext_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ctl_q   <= '0;
      resident_q <= '0;
      side_en_q  <= '0;
    end else begin
      rd_ctl_q <= ctl_i;
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        resident_q[bank] <= ctl_i.valid && col_resident[bank] && (col_owner[bank] == col_tag);
      end
      side_en_q <= wb_side & wb_leaving;
    end
  end

  always_ff @(posedge clk_i) begin
    row_llr_q     <= from_banks_llr(llr_read[0], ctl_i.group);
    row_ext_col_q <= from_banks_llr(ext_col_read[0], ctl_i.group);
    col_llr_q     <= from_banks_llr(llr_read[1], ctl_i.group);
    col_ext_row_q <= from_banks_llr(ext_row_read, ctl_i.group);
    col_ext_col_q <= from_banks_llr(ext_col_read[1], ctl_i.group);
    side_ext_q    <= wb_banks;
  end

  // stage input: the column part of a chain start is known zero
  half_llr_t row_llr;
  half_ext_t row_ext_col;
  half_llr_t col_llr;
  half_ext_t col_ext_row;

  assign row_llr     = row_of_tiles_llr(row_llr_q);
  assign row_ext_col = row_of_tiles_llr(row_ext_col_q);
  assign col_llr     = col_of_tiles_llr(col_llr_q);
  assign col_ext_row = col_of_tiles_llr(col_ext_row_q);

  always_comb begin
    rd_ctl_o = rd_ctl_q;
    for (int unsigned u = 0; u < GROUP_ROWS; u++) begin
      rd_llr_o[u] = {row_llr[u], rd_ctl_q.desc.chain_start ? '0 : col_llr[u]};
      rd_ext_o[u] = {row_ext_col[u], rd_ctl_q.desc.chain_start ? '0 : col_ext_row[u]};
    end
  end

  // forward to the next slice
  tile_ext_t [NUM_BANKS-1:0] fwd_ext_row;

  assign fwd_ext_row = to_banks_llr(col_ext_row_q, rd_ctl_q.group);

  always_comb begin
    fwd_o.valid    = rd_ctl_q.valid;
    fwd_o.tag      = tag_prev(rd_ctl_q.desc.tag);
    fwd_o.group    = rd_ctl_q.group;
    fwd_o.resident = resident_q;
    fwd_o.llr      = to_banks_llr(col_llr_q, rd_ctl_q.group);
    fwd_o.ext_col  = to_banks_llr(col_ext_col_q, rd_ctl_q.group);
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      fwd_o.ext_row[bank] = side_en_q[bank] ? side_ext_q[bank] : fwd_ext_row[bank];
    end
  end

  // ownership checks
`ifndef SYNTHESIS
  logic [NUM_BANKS-1:0] busy_live;
  logic [NUM_BANKS-1:0] col_foreign;

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      busy_live[bank]   = arrive_busy[bank] && live_i[arrive_busy_tag[bank]];
      col_foreign[bank] = col_resident[bank] && (col_owner[bank] != col_tag);
    end
  end
`endif

  `CYB_ASSERT(CopyOverwritesNoLiveBlock, copy.valid |-> busy_live == '0, clk_i, rst_ni)
  `CYB_ASSERT(WriteInStageTick, wb_row_en_i |-> wb_ctl_i.valid, clk_i, rst_ni)
  `CYB_ASSERT(PreviousWriteInItsTick, prev_wb_row_en_i |-> prev_wb_ctl_i.valid, clk_i, rst_ni)
  `CYB_ASSERT(ColumnWithRow, prev_wb_col_en_i |-> prev_wb_row_en_i, clk_i, rst_ni)
  `CYB_ASSERT(LateRowWriteAfterForward, (prev_row_store & look_leaving[0]) == '0, clk_i, rst_ni)
  `CYB_ASSERT(ColumnWriteAfterForward, prev_wb_col_en_i |-> look_leaving[1] == '0, clk_i, rst_ni)
  `CYB_ASSERT(EarlyRowWriteBeforeForward, (wb_store & look_leaving[2]) == '0, clk_i, rst_ni)
  `CYB_ASSERT(CopyOntoFreeTiles, copy.valid |-> arrive_busy == '0, clk_i, rst_ni)
  `CYB_ASSERT(LateRowWriteOwnedTile, (prev_row_store & ~prev_row_ok) == '0, clk_i, rst_ni)
  `CYB_ASSERT(ColumnWriteOwnedTile, prev_wb_col_en_i |-> prev_col_ok == '1, clk_i, rst_ni)
  `CYB_ASSERT(EarlyRowWriteOwnedTile, (wb_store & ~wb_ok) == '0, clk_i, rst_ni)
  `CYB_ASSERT(SameTickWriteForwarded, (wb_side & ~wb_leaving) == '0, clk_i, rst_ni)
  `CYB_ASSERT(ForwardReadsOwnBlock, ctl_i.valid |-> col_foreign == '0, clk_i, rst_ni)

endmodule
