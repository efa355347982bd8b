// Hard plane: channel sign and decision of every block from R4 to the egress
//
// One plane of 2 bits per position serves stages 4 and 5 and the egress. R4's
// copy fills a block's plane one row group per tick, and the buffer it takes
// is recorded against the block's tag for every later access. Stage-3
// updates and the hard stages' flips write single positions through masks.

`include "cyb_assert.svh"

module cyb_window_hard
  import cyb_pkg::*;
  import cyb_window_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input plane_copy_t   copy_i,
    input plane_update_t update_i,

    input logic [RING_DEPTH-1:0] live_i,

    // stage 4 column read
    input  ctl_t      ctl4_i,
    output half_bit_t dec_col4_o,

    // stage 5 read
    input  ctl_t                              ctl5_i,
    output ctl_t                              rd_ctl5_o,
    output logic [GROUP_ROWS-1:0][CW_LEN-1:0] dec5_o,

    // hard write-backs
    input ctl_t                              wb4_ctl_i,
    input logic                              wb4_row_en_i,
    input logic                              wb4_col_en_i,
    input logic [GROUP_ROWS-1:0][CW_LEN-1:0] wb4_flip_i,
    input logic [GROUP_ROWS-1:0][CW_LEN-1:0] wb4_flip_val_i,
    input ctl_t                              wb5_ctl_i,
    input logic                              wb5_row_en_i,
    input logic                              wb5_col_en_i,
    input logic [GROUP_ROWS-1:0][CW_LEN-1:0] wb5_flip_i,
    input logic [GROUP_ROWS-1:0][CW_LEN-1:0] wb5_flip_val_i,

    // egress, combinational in the tick cycle
    input  ctl_t      egress_ctl_i,
    output half_bit_t plane_ch_o,
    output half_bit_t plane_d_o
);

  localparam int unsigned TileW = $bits(tile_bit_t);
  localparam int unsigned NumWrites = 6;
  localparam int unsigned NumLookups = 5;
  localparam tile_bit_t TileOnes = '1;

  typedef logic [HARD_BUF_W-1:0] buf_t;
  typedef logic [NUM_BANKS-1:0][TileW-1:0] bank_data_t;

  // buffer of each tag, taken when R4 starts the block
  buf_t map_q      [RING_DEPTH];
  buf_t buf_of     [RING_DEPTH];
  buf_t alloc_q;
  buf_t copy_buf;
  logic copy_start;

  assign copy_start = copy_i.valid && (copy_i.group == '0);
  assign copy_buf   = buf_of[copy_i.tag];

  // A block's first copy and its first stage-3 update can land in one tick,
  // so the update must see the buffer taken in that tick.
  always_comb begin
    for (int unsigned tag = 0; tag < RING_DEPTH; tag++) begin
      buf_of[tag] = (copy_start && (copy_i.tag == tag_t'(tag))) ? alloc_q : map_q[tag];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned tag = 0; tag < RING_DEPTH; tag++) map_q[tag] <= '0;
      alloc_q <= '0;
    end else if (copy_start) begin
      map_q[copy_i.tag] <= alloc_q;
      alloc_q <= (alloc_q == buf_t'(HARD_BUFS - 1)) ? '0 : alloc_q + 1'b1;
    end
  end

  // write sources, in the order they apply: copy, stage-3 update, flips
  logic      [NumWrites-1:0]                wr_valid;
  tag_t      [NumWrites-1:0]                wr_tag;
  buf_t      [NumWrites-1:0]                wr_buf;
  addr_t     [NumWrites-1:0][NUM_BANKS-1:0] wr_addr;
  tile_bit_t [NumWrites-1:0][NUM_BANKS-1:0] wr_mask;
  tile_bit_t [NumWrites-1:0][NUM_BANKS-1:0] wr_data;
  logic      [NumWrites-1:0][NUM_BANKS-1:0] wr_en;

  always_comb begin
    wr_valid[0] = copy_i.valid;
    wr_tag[0]   = copy_i.tag;
    wr_buf[0]   = copy_buf;
    wr_mask[0]  = {NUM_BANKS{TileOnes}};
    wr_data[0]  = copy_i.d;

    wr_valid[1] = update_i.valid;
    wr_tag[1]   = update_i.tag;
    wr_buf[1]   = buf_of[update_i.tag];
    wr_mask[1]  = update_i.mask;
    wr_data[1]  = update_i.d;

    wr_valid[2] = wb4_row_en_i;
    wr_tag[2]   = wb4_ctl_i.desc.tag;
    wr_mask[2]  = to_banks_bit(tiles_of_row_bit(row_half_bit(wb4_flip_i)), wb4_ctl_i.group);
    wr_data[2]  = to_banks_bit(tiles_of_row_bit(row_half_bit(wb4_flip_val_i)), wb4_ctl_i.group);

    wr_valid[3] = wb4_col_en_i;
    wr_tag[3]   = tag_prev(wb4_ctl_i.desc.tag);
    wr_mask[3]  = to_banks_bit(tiles_of_col_bit(col_half_bit(wb4_flip_i)), wb4_ctl_i.group);
    wr_data[3]  = to_banks_bit(tiles_of_col_bit(col_half_bit(wb4_flip_val_i)), wb4_ctl_i.group);

    wr_valid[4] = wb5_row_en_i;
    wr_tag[4]   = wb5_ctl_i.desc.tag;
    wr_mask[4]  = to_banks_bit(tiles_of_row_bit(row_half_bit(wb5_flip_i)), wb5_ctl_i.group);
    wr_data[4]  = to_banks_bit(tiles_of_row_bit(row_half_bit(wb5_flip_val_i)), wb5_ctl_i.group);

    wr_valid[5] = wb5_col_en_i;
    wr_tag[5]   = tag_prev(wb5_ctl_i.desc.tag);
    wr_mask[5]  = to_banks_bit(tiles_of_col_bit(col_half_bit(wb5_flip_i)), wb5_ctl_i.group);
    wr_data[5]  = to_banks_bit(tiles_of_col_bit(col_half_bit(wb5_flip_val_i)), wb5_ctl_i.group);

    for (int unsigned port = 2; port < NumWrites; port++) wr_buf[port] = buf_of[wr_tag[port]];

    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      wr_addr[0][bank] = bank_addr(copy_i.group, 1'b0, bank);
      wr_addr[1][bank] = bank_addr(update_i.group, 1'b1, bank);
      wr_addr[2][bank] = bank_addr(wb4_ctl_i.group, 1'b0, bank);
      wr_addr[3][bank] = bank_addr(wb4_ctl_i.group, 1'b1, bank);
      wr_addr[4][bank] = bank_addr(wb5_ctl_i.group, 1'b0, bank);
      wr_addr[5][bank] = bank_addr(wb5_ctl_i.group, 1'b1, bank);
    end
  end

  // ownership; the egress read ends a block's residence
  logic  [ NUM_BANKS-1:0]                arrive_busy;
  tag_t  [ NUM_BANKS-1:0]                arrive_busy_tag;
  logic  [ NUM_BANKS-1:0]                egress_resident;
  tag_t  [ NUM_BANKS-1:0]                egress_owner;
  logic  [NumLookups-1:0][NUM_BANKS-1:0] look_ok;
  logic  [NumLookups-1:0][NUM_BANKS-1:0] look_leaving;
  buf_t                                  egress_buf;
  addr_t [ NUM_BANKS-1:0]                egress_addr;

  assign egress_buf = buf_of[egress_ctl_i.desc.tag];

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) egress_addr[bank] = egress_ctl_i.group;
  end

  cyb_window_owner #(
      .NUM_BUFS    (HARD_BUFS),
      .NUM_RELEASES(1),
      .NUM_LOOKUPS (NumLookups)
  ) u_owner (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .arrive_en_i       ({NUM_BANKS{copy_i.valid}}),
      .arrive_buf_i      (copy_buf),
      .arrive_addr_i     (wr_addr[0]),
      .arrive_tag_i      (copy_i.tag),
      .arrive_resident_i ('1),
      .arrive_busy_o     (arrive_busy),
      .arrive_busy_tag_o (arrive_busy_tag),
      .release_en_i      ({NUM_BANKS{egress_ctl_i.valid}}),
      .release_buf_i     (egress_buf),
      .release_addr_i    (egress_addr),
      .release_resident_o(egress_resident),
      .release_tag_o     (egress_owner),
      .look_buf_i        (wr_buf[NumWrites-1:1]),
      .look_addr_i       (wr_addr[NumWrites-1:1]),
      .look_tag_i        (wr_tag[NumWrites-1:1]),
      .look_ok_o         (look_ok),
      .look_leaving_o    (look_leaving)
  );

  // Masked sources clock only the tiles they change.
  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      wr_en[0][bank] = wr_valid[0];
      for (int unsigned port = 1; port < NumWrites; port++) begin
        wr_en[port][bank] = wr_valid[port] && look_ok[port-1][bank] && (wr_mask[port][bank] != '0);
      end
    end
  end

  // reads: C4, R5, C5 and the egress
  localparam int unsigned NumReads = 4;

  buf_t       [NumReads-1:0]                rd_buf;
  addr_t      [NumReads-1:0][NUM_BANKS-1:0] rd_addr;
  bank_data_t [NumReads-1:0]                d_read;
  bank_data_t                               ch_read;

  always_comb begin
    rd_buf[0] = buf_of[tag_prev(ctl4_i.desc.tag)];
    rd_buf[1] = buf_of[ctl5_i.desc.tag];
    rd_buf[2] = buf_of[tag_prev(ctl5_i.desc.tag)];
    rd_buf[3] = egress_buf;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      rd_addr[0][bank] = bank_addr(ctl4_i.group, 1'b1, bank);
      rd_addr[1][bank] = bank_addr(ctl5_i.group, 1'b0, bank);
      rd_addr[2][bank] = bank_addr(ctl5_i.group, 1'b1, bank);
      rd_addr[3][bank] = egress_addr[bank];
    end
  end

  cyb_window_store #(
      .NUM_BUFS       (HARD_BUFS),
      .WIDTH          (TileW),
      .NUM_WRITES     (NumWrites),
      .NUM_READS      (NumReads),
      .MAX_BUF_WRITES (3),
      .MAX_TILE_WRITES(2)
  ) u_d (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_en),
      .wr_buf_i (wr_buf),
      .wr_addr_i(wr_addr),
      .wr_mask_i(wr_mask),
      .wr_data_i(wr_data),
      .rd_buf_i (rd_buf),
      .rd_addr_i(rd_addr),
      .rd_data_o(d_read)
  );

  cyb_window_store #(
      .NUM_BUFS       (HARD_BUFS),
      .WIDTH          (TileW),
      .NUM_WRITES     (1),
      .NUM_READS      (1),
      .MAX_BUF_WRITES (1),
      .MAX_TILE_WRITES(1)
  ) u_ch (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_en[0]),
      .wr_buf_i (copy_buf),
      .wr_addr_i(wr_addr[0]),
      .wr_mask_i(wr_mask[0]),
      .wr_data_i(copy_i.ch),
      .rd_buf_i (egress_buf),
      .rd_addr_i(egress_addr),
      .rd_data_o(ch_read)
  );

  // R4's copy lands one tick after its read, so C4's read of tile (17, 0)
  // falls in the copy's landing tick and takes the copy (and any update of
  // that tick) directly.
  tile_bit_t [NUM_BANKS-1:0] c4_d;

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      c4_d[bank] = d_read[0][bank];
      for (int unsigned port = 0; port < 2; port++) begin
        if (wr_en[port][bank] && (wr_buf[port] == rd_buf[0])
            && (wr_addr[port][bank] == rd_addr[0][bank])) begin
          c4_d[bank] = (c4_d[bank] & ~wr_mask[port][bank])
              | (wr_data[port][bank] & wr_mask[port][bank]);
        end
      end
    end
  end

  // read registers
  logic       ctl4_chain_start_q;
  ctl_t       rd_ctl5_q;
  tiles_bit_t dec_col4_q;
  tiles_bit_t row5_q;
  tiles_bit_t col5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl4_chain_start_q <= 1'b0;
      rd_ctl5_q          <= '0;
    end else begin
      ctl4_chain_start_q <= ctl4_i.valid && ctl4_i.desc.chain_start;
      rd_ctl5_q          <= ctl5_i;
    end
  end

  always_ff @(posedge clk_i) begin
    dec_col4_q <= from_banks_bit(c4_d, ctl4_i.group);
    row5_q     <= from_banks_bit(d_read[1], ctl5_i.group);
    col5_q     <= from_banks_bit(d_read[2], ctl5_i.group);
  end

  // the column part of a chain start is known zero
  half_bit_t row5;
  half_bit_t col5;

  assign row5       = row_of_tiles_bit(row5_q);
  assign col5       = col_of_tiles_bit(col5_q);
  assign dec_col4_o = ctl4_chain_start_q ? '0 : col_of_tiles_bit(dec_col4_q);
  assign rd_ctl5_o  = rd_ctl5_q;

  always_comb begin
    for (int unsigned u = 0; u < GROUP_ROWS; u++) begin
      dec5_o[u] = {row5[u], rd_ctl5_q.desc.chain_start ? '0 : col5[u]};
    end
  end

  // egress
  assign plane_ch_o = row_of_tiles_bit(from_banks_bit(ch_read, egress_ctl_i.group));
  assign plane_d_o  = row_of_tiles_bit(from_banks_bit(d_read[3], egress_ctl_i.group));

  // checks
`ifndef SYNTHESIS
  logic [ NUM_BANKS-1:0]                busy_live;
  logic [ NUM_BANKS-1:0]                egress_foreign;
  logic [NumLookups-1:0][NUM_BANKS-1:0] write_foreign;
  logic [ NUM_BANKS-1:0]                late_read;
  logic [  NumReads-1:0]                read_valid;
  logic [NumLookups-1:0][NUM_BANKS-1:0] write_leaving;
  logic [NumLookups-1:0][NUM_BANKS-1:0] write_dead;

  assign read_valid = {egress_ctl_i.valid, ctl5_i.valid, ctl5_i.valid, ctl4_i.valid};

  always_comb begin
    late_read = '0;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      busy_live[bank] = arrive_busy[bank] && live_i[arrive_busy_tag[bank]];
      egress_foreign[bank] = egress_resident[bank] && (egress_owner[bank] != egress_ctl_i.desc.tag);
      for (int unsigned port = 1; port < NumWrites; port++) begin
        write_foreign[port-1][bank] = wr_valid[port] && (wr_mask[port][bank] != '0)
            && !look_ok[port-1][bank];
        write_leaving[port-1][bank] = wr_valid[port] && look_leaving[port-1][bank];
        write_dead[port-1][bank] = wr_valid[port] && (wr_mask[port][bank] != '0)
            && !live_i[wr_tag[port]];
      end
      for (int unsigned read = 1; read < NumReads; read++) begin
        for (int unsigned port = 0; port < 2; port++) begin
          if (read_valid[read] && wr_en[port][bank] && (wr_buf[port] == rd_buf[read])
              && (wr_addr[port][bank] == rd_addr[read][bank])) begin
            late_read[bank] = 1'b1;
          end
        end
      end
    end
  end
`endif

  `CYB_ASSERT(CopyOverwritesNoLiveBlock, copy_i.valid |-> busy_live == '0, clk_i, rst_ni)
  `CYB_ASSERT(WriteOwnedTile, write_foreign == '0, clk_i, rst_ni)
  `CYB_ASSERT(EgressReadsOwnBlock, egress_ctl_i.valid |-> egress_foreign == '0, clk_i, rst_ni)
  `CYB_ASSERT(NoWriteAtEgressRead, write_leaving == '0, clk_i, rst_ni)
  `CYB_ASSERT(WriteLiveBlock, write_dead == '0, clk_i, rst_ni)
  `CYB_ASSERT(OnlyC4ReadsLandingCopy, late_read == '0, clk_i, rst_ni)
  `CYB_ASSERT(Stage4FlipsInItsTicks, wb4_row_en_i |-> wb4_ctl_i.valid, clk_i, rst_ni)
  `CYB_ASSERT(Stage5FlipsInItsTicks, wb5_row_en_i |-> wb5_ctl_i.valid, clk_i, rst_ni)
  `CYB_ASSERT(Stage4ColumnWithRow, wb4_col_en_i |-> wb4_row_en_i, clk_i, rst_ni)
  `CYB_ASSERT(Stage5ColumnWithRow, wb5_col_en_i |-> wb5_row_en_i, clk_i, rst_ni)

endmodule
