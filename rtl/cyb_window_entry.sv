// Window slice 1: L and W_R of the blocks that stage 1 reads
//
// The ingress writes each row group into the slice as it arrives and clears
// its W_R. Stage 1 reads the row part straight from the ingress and the
// column part of the older block from here, and that column read also
// forwards the tiles to slice 2. W_C is zero for a block in this slice, so it
// is not stored.

`include "cyb_assert.svh"

module cyb_window_entry
  import cyb_pkg::*;
  import cyb_window_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ingress, tick cycle
    input logic      row_valid_i,
    input group_t    row_group_i,
    input tag_t      row_tag_i,
    input half_llr_t row_llr_i,

    input logic [RING_DEPTH-1:0] live_i,

    // stage 1 read
    input  ctl_t                              ctl_i,
    output ctl_t                              rd_ctl_o,
    output llr_t [GROUP_ROWS-1:0][CW_LEN-1:0] rd_llr_o,
    output ext_t [GROUP_ROWS-1:0][CW_LEN-1:0] rd_ext_o,

    // stage 1 write-back
    input ctl_t                              wb_ctl_i,
    input logic                              wb_row_en_i,
    input ext_t [GROUP_ROWS-1:0][CW_LEN-1:0] wb_ext_i,

    output fwd_t fwd_o
);

  localparam int unsigned TileW = $bits(tile_llr_t);

  typedef logic [NUM_BANKS-1:0][TileW-1:0] bank_data_t;

  // ingress row group
  tile_llr_t [NUM_BANKS-1:0] in_banks;

  assign in_banks = to_banks_llr(tiles_of_row_llr(row_llr_i), row_group_i);

  // stage 1 row write-back
  group_t                    wb_group;
  tag_t                      wb_tag;
  tile_ext_t [NUM_BANKS-1:0] wb_banks;
  logic      [NUM_BANKS-1:0] wb_store;
  logic      [NUM_BANKS-1:0] wb_side;

  assign wb_group = wb_ctl_i.group;
  assign wb_tag   = wb_ctl_i.desc.tag;
  assign wb_banks = to_banks_llr(tiles_of_row_llr(row_half_llr(wb_ext_i)), wb_group);

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      wb_store[bank] = wb_row_en_i && (row_delta(wb_group, bank) < 0);
      wb_side[bank]  = wb_row_en_i && (row_delta(wb_group, bank) == 0);
    end
  end

  // column read and forward of the older block
  tag_t                  col_tag;
  addr_t [NUM_BANKS-1:0] col_addr;
  addr_t [NUM_BANKS-1:0] row_addr;
  addr_t [NUM_BANKS-1:0] wb_addr;

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      col_addr[bank] = bank_addr(ctl_i.group, 1'b1, bank);
      row_addr[bank] = row_group_i;
      wb_addr[bank]  = wb_group;
    end
  end

  assign col_tag = tag_prev(ctl_i.desc.tag);

  // ownership
  logic [NUM_BANKS-1:0] arrive_busy;
  tag_t [NUM_BANKS-1:0] arrive_busy_tag;
  logic [NUM_BANKS-1:0] col_resident;
  tag_t [NUM_BANKS-1:0] col_owner;
  logic [NUM_BANKS-1:0] wb_ok;
  logic [NUM_BANKS-1:0] wb_leaving;

  cyb_window_owner #(
      .NUM_BUFS    (SOFT_BUFS),
      .NUM_RELEASES(1),
      .NUM_LOOKUPS (1)
  ) u_owner (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .arrive_en_i       ({NUM_BANKS{row_valid_i}}),
      .arrive_buf_i      (row_tag_i[0]),
      .arrive_addr_i     (row_addr),
      .arrive_tag_i      (row_tag_i),
      .arrive_resident_i ('1),
      .arrive_busy_o     (arrive_busy),
      .arrive_busy_tag_o (arrive_busy_tag),
      .release_en_i      ({NUM_BANKS{ctl_i.valid}}),
      .release_buf_i     (col_tag[0]),
      .release_addr_i    (col_addr),
      .release_resident_o(col_resident),
      .release_tag_o     (col_owner),
      .look_buf_i        (wb_tag[0]),
      .look_addr_i       (wb_addr),
      .look_tag_i        (wb_tag),
      .look_ok_o         (wb_ok),
      .look_leaving_o    (wb_leaving)
  );

  // L: ingress
  bank_data_t llr_read;

  cyb_window_store #(
      .NUM_BUFS       (SOFT_BUFS),
      .WIDTH          (TileW),
      .NUM_WRITES     (1),
      .NUM_READS      (1),
      .MAX_BUF_WRITES (1),
      .MAX_TILE_WRITES(1)
  ) u_llr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  ({NUM_BANKS{row_valid_i}}),
      .wr_buf_i (row_tag_i[0]),
      .wr_addr_i(row_addr),
      .wr_mask_i({NUM_BANKS{SOFT_TILE_ONES}}),
      .wr_data_i(in_banks),
      .rd_buf_i (col_tag[0]),
      .rd_addr_i(col_addr),
      .rd_data_o(llr_read)
  );

  // W_R: ingress clear, then stage 1's early row writes
  bank_data_t ext_row_read;

  cyb_window_store #(
      .NUM_BUFS       (SOFT_BUFS),
      .WIDTH          (TileW),
      .NUM_WRITES     (2),
      .NUM_READS      (1),
      .MAX_BUF_WRITES (1),
      .MAX_TILE_WRITES(1)
  ) u_ext_row (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  ({wb_store & wb_ok, {NUM_BANKS{row_valid_i}}}),
      .wr_buf_i ({wb_tag[0], row_tag_i[0]}),
      .wr_addr_i({wb_addr, row_addr}),
      .wr_mask_i({2 * NUM_BANKS{SOFT_TILE_ONES}}),
      .wr_data_i({wb_banks, {NUM_BANKS{SOFT_TILE_ZERO}}}),
      .rd_buf_i (col_tag[0]),
      .rd_addr_i(col_addr),
      .rd_data_o(ext_row_read)
  );

  // read registers
  ctl_t                       rd_ctl_q;
  half_llr_t                  row_llr_q;
  tiles_llr_t                 col_llr_q;
  tiles_llr_t                 col_ext_row_q;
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
    row_llr_q     <= row_llr_i;
    col_llr_q     <= from_banks_llr(llr_read, ctl_i.group);
    col_ext_row_q <= from_banks_llr(ext_row_read, ctl_i.group);
    side_ext_q    <= wb_banks;
  end

  // stage 1 input: the column part of a chain start is known zero
  half_llr_t col_llr;
  half_ext_t col_ext_row;

  assign col_llr     = col_of_tiles_llr(col_llr_q);
  assign col_ext_row = col_of_tiles_llr(col_ext_row_q);

  always_comb begin
    rd_ctl_o = rd_ctl_q;
    for (int unsigned u = 0; u < GROUP_ROWS; u++) begin
      rd_llr_o[u] = {row_llr_q[u], rd_ctl_q.desc.chain_start ? '0 : col_llr[u]};
      rd_ext_o[u] = {{CW_HALF{ext_t'(0)}}, rd_ctl_q.desc.chain_start ? '0 : col_ext_row[u]};
    end
  end

  // forward to slice 2
  tile_ext_t [NUM_BANKS-1:0] fwd_ext_row;

  assign fwd_ext_row = to_banks_llr(col_ext_row_q, rd_ctl_q.group);

  always_comb begin
    fwd_o.valid    = rd_ctl_q.valid;
    fwd_o.tag      = tag_prev(rd_ctl_q.desc.tag);
    fwd_o.group    = rd_ctl_q.group;
    fwd_o.resident = resident_q;
    fwd_o.llr      = to_banks_llr(col_llr_q, rd_ctl_q.group);
    fwd_o.ext_col  = {NUM_BANKS{SOFT_TILE_ZERO}};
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

  `CYB_ASSERT(IngressClearsNoLiveBlock, row_valid_i |-> busy_live == '0, clk_i, rst_ni)
  `CYB_ASSERT(WriteInStageTick, wb_row_en_i |-> wb_ctl_i.valid, clk_i, rst_ni)
  `CYB_ASSERT(IngressOntoFreeTiles, row_valid_i |-> arrive_busy == '0, clk_i, rst_ni)
  `CYB_ASSERT(EarlyWriteOwnedTile, (wb_store & ~wb_ok) == '0, clk_i, rst_ni)
  `CYB_ASSERT(SameTickWriteForwarded, (wb_side & ~wb_leaving) == '0, clk_i, rst_ni)
  `CYB_ASSERT(ForwardReadsOwnBlock, ctl_i.valid |-> col_foreign == '0, clk_i, rst_ni)

endmodule
