// Hard plane write budget on the real plane, driven by the real sequencers

`include "cyb_assert.svh"

module cyb_formal_plane
  import cyb_pkg::*;
  import cyb_window_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic update_en_i,
    input logic row_en4_i,
    input logic col_en4_i,
    input logic row_en5_i,
    input logic col_en5_i
);

  localparam int unsigned NumReaders = 8;
  localparam int unsigned Turn = RING_DEPTH * SLOT_TICKS;
  localparam int unsigned TicksW = $clog2(Turn + 1);
  localparam tile_bit_t TileOnes = '1;

  typedef logic [GROUP_ROWS-1:0][CW_LEN-1:0] bit_port_t;

`ifdef FORMAL
  // The proof starts in reset. Only the solver sees this initial value.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end
`endif

  // ticks since reset, up to one turn of the ring
  logic [TicksW-1:0] ticks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ticks_q <= '0;
    end else if (ticks_q != TicksW'(Turn)) begin
      ticks_q <= ticks_q + 1'b1;
    end
  end

  // One solver step is one tick. Each source gets its control word from a
  // cyb_sched whose offset is the tick it acts, which stands in for the ring,
  // the read registers and the stage pipelines.
  // sequencers: stage 1 as the reference, then one per write source
  localparam int unsigned Offset[NumReaders] = '{
      0,
      O_STAGE[3] + 1,
      O_STAGE[2] + L_SOFT + 1,
      O_STAGE[3] + L_HARD,
      O_STAGE[4] + L_HARD,
      LAT_TICKS,
      O_STAGE[3],
      O_STAGE[4]
  };
  localparam int unsigned Base = 0;
  localparam int unsigned CopySource = 1;
  localparam int unsigned UpdateSource = 2;
  localparam int unsigned Flip4Source = 3;
  localparam int unsigned Flip5Source = 4;
  localparam int unsigned EgressSource = 5;
  localparam int unsigned Read4Source = 6;
  localparam int unsigned Read5Source = 7;

  logic   [NumReaders-1:0] valid;
  group_t [NumReaders-1:0] group;
  tag_t   [NumReaders-1:0] tag;

  for (genvar reader = 0; reader < NumReaders; reader++) begin : g_reader
    cyb_sched #(
        .OFFSET(Offset[reader])
    ) u_sched (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_o(valid[reader]),
        .group_o(group[reader]),
        .tag_o  (tag[reader])
    );
  end

  // The first pair after a reset is a chain start, whose older block was
  // never copied, so its column part writes nothing.
  logic [NumReaders-1:0] older_block;

  for (genvar reader = 0; reader < NumReaders; reader++) begin : g_older
    assign older_block[reader] = int'(ticks_q) >= Offset[reader] + SLOT_TICKS;
  end

  // R4 copy: the slice 4 read register, data tied to zero
  plane_copy_t copy;

  always_comb begin
    copy       = '0;
    copy.valid = valid[CopySource];
    copy.tag   = tag[CopySource];
    copy.group = group[CopySource];
  end

  // Stage-3 update of the previous block's column group, on the tiles that
  // R4 has copied, as slice 4 registers it
  plane_update_t update;

  always_comb begin
    update       = '0;
    update.valid = valid[UpdateSource] && update_en_i && older_block[UpdateSource];
    update.tag   = tag_prev(tag[UpdateSource]);
    update.group = group[UpdateSource];
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      if (int'(bank_addr(
              group[UpdateSource], 1'b1, bank
          )) <= int'(group[UpdateSource]) + UPDATE_SPAN) begin
        update.mask[bank] = TileOnes;
      end
    end
  end

  // hard stage write-backs, flipping every position of their group, and the
  // reads of C4, stage 5 and the egress
  ctl_t read4_ctl;
  ctl_t read5_ctl;
  ctl_t egress_ctl;
  ctl_t wb4_ctl;
  ctl_t wb5_ctl;
  logic wb4_row_en;
  logic wb4_col_en;
  logic wb5_row_en;
  logic wb5_col_en;

  always_comb begin
    read4_ctl           = '0;
    read4_ctl.valid     = valid[Read4Source];
    read4_ctl.group     = group[Read4Source];
    read4_ctl.desc.tag  = tag[Read4Source];
    read5_ctl           = '0;
    read5_ctl.valid     = valid[Read5Source];
    read5_ctl.group     = group[Read5Source];
    read5_ctl.desc.tag  = tag[Read5Source];
    egress_ctl          = '0;
    egress_ctl.valid    = valid[EgressSource];
    egress_ctl.group    = group[EgressSource];
    egress_ctl.desc.tag = tag[EgressSource];
    wb4_ctl             = '0;
    wb4_ctl.valid       = valid[Flip4Source];
    wb4_ctl.group       = group[Flip4Source];
    wb4_ctl.desc.tag    = tag[Flip4Source];
    wb5_ctl             = '0;
    wb5_ctl.valid       = valid[Flip5Source];
    wb5_ctl.group       = group[Flip5Source];
    wb5_ctl.desc.tag    = tag[Flip5Source];
  end

  assign wb4_row_en = valid[Flip4Source] && row_en4_i;
  assign wb4_col_en = wb4_row_en && col_en4_i && older_block[Flip4Source];
  assign wb5_row_en = valid[Flip5Source] && row_en5_i;
  assign wb5_col_en = wb5_row_en && col_en5_i && older_block[Flip5Source];

  // A block is live from its first tick until the egress has read its last
  // row group, as the ring keeps it. Every slot here holds a whole block.
  logic [RING_DEPTH-1:0] live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      if (valid[Base] && (group[Base] == '0)) live_q[tag[Base]] <= 1'b1;
      if (valid[EgressSource] && (group[EgressSource] == group_t'(NUM_GROUPS - 1))) begin
        live_q[tag[EgressSource]] <= 1'b0;
      end
    end
  end

  half_bit_t dec_col4;
  ctl_t      rd_ctl5;
  bit_port_t dec5;
  half_bit_t plane_ch;
  half_bit_t plane_d;

  cyb_window_hard u_plane (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .copy_i        (copy),
      .update_i      (update),
      .live_i        (live_q),
      .ctl4_i        (read4_ctl),
      .dec_col4_o    (dec_col4),
      .ctl5_i        (read5_ctl),
      .rd_ctl5_o     (rd_ctl5),
      .dec5_o        (dec5),
      .wb4_ctl_i     (wb4_ctl),
      .wb4_row_en_i  (wb4_row_en),
      .wb4_col_en_i  (wb4_col_en),
      .wb4_flip_i    ('1),
      .wb4_flip_val_i('0),
      .wb5_ctl_i     (wb5_ctl),
      .wb5_row_en_i  (wb5_row_en),
      .wb5_col_en_i  (wb5_col_en),
      .wb5_flip_i    ('1),
      .wb5_flip_val_i('0),
      .egress_ctl_i  (egress_ctl),
      .plane_ch_o    (plane_ch),
      .plane_d_o     (plane_d)
  );

  // Writes of the plane, in port order: copy, update, R4, C4, R5 and C5
  // flips. Only the copy with an update, and an update with an R4 flip, may
  // meet on a tile, and at most three writes go to one buffer of a bank.
  localparam int unsigned NumPorts = 6;
  localparam logic [NumPorts*NumPorts-1:0] PlaneAllowed = (1 << (0 * NumPorts + 1))
      | (1 << (1 * NumPorts + 2));

  logic [NumPorts-1:0][NUM_BANKS-1:0] plane_en;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        plane_en[port][bank] = u_plane.wr_valid[port] && (u_plane.wr_mask[port][bank] != '0);
      end
    end
  end

`ifndef CYB_CHECK_READS
  cyb_tile_writes_check #(
      .NUM_WRITES       (NumPorts),
      .BUF_W            (HARD_BUF_W),
      .MAX_BUFFER_WRITES(3),
      .ALLOWED          (PlaneAllowed)
  ) u_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (plane_en),
      .wr_buf_i (u_plane.wr_buf),
      .wr_tag_i (u_plane.wr_tag),
      .wr_addr_i(u_plane.wr_addr)
  );
`endif

  // The copy and the stage-3 update land a tick after the values they carry
  // were decided, so a read of their tile in the landing tick would miss
  // them. Only C4 may meet them, and it takes them through its bypass. The
  // check counts a write before the tile ownership check, like the budget.
  localparam int unsigned NumReads = 4;

  logic [ NumReads-1:0] read_valid;
  logic [NUM_BANKS-1:0] late_read;

  assign read_valid = {egress_ctl.valid, read5_ctl.valid, read5_ctl.valid, read4_ctl.valid};

  always_comb begin
    late_read = '0;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      for (int unsigned read = 1; read < NumReads; read++) begin
        for (int unsigned port = 0; port < 2; port++) begin
          if (read_valid[read] && plane_en[port][bank]
              && (u_plane.wr_buf[port] == u_plane.rd_buf[read])
              && (u_plane.wr_addr[port][bank] == u_plane.rd_addr[read][bank])) begin
            late_read[bank] = 1'b1;
          end
        end
      end
    end
  end

`ifdef FORMAL
`ifdef CYB_CHECK_READS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      PlaneReadsMissLandingWrites : assert (late_read == '0);
    end
  end
`endif
`else
  `CYB_ASSERT(PlaneReadsMissLandingWrites, late_read == '0, clk_i, rst_ni)
`endif

`ifdef FORMAL
  // Lemmas for the induction: the sequencers against the reference and the
  // ticks since reset, and the buffers of the last five blocks that R4 began
  // to copy.
  logic [2:0] starts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starts_q <= '0;
    end else begin
      if (copy.valid && (copy.group == '0) && (starts_q != 3'(HARD_BUFS))) begin
        starts_q <= starts_q + 1'b1;
      end
    end
  end

  function automatic int unsigned ring_pos(input tag_t tag, input group_t group,
                                           input int unsigned offset);
    int unsigned pos;
    pos = int'(tag) * SLOT_TICKS + int'(group) + offset;
    return (pos >= Turn) ? pos - Turn : pos;
  endfunction

  int unsigned base_pos;

  assign base_pos = ring_pos(tag[Base], group[Base], 0);

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      LemmaBase :
      assert ((group[Base] < GROUP_W'(NUM_GROUPS)) && valid[Base]
          && (g_reader[Base].u_sched.warm_q == '0)
          && ((ticks_q == TicksW'(Turn)) || (base_pos == int'(ticks_q))));
    end
  end

  for (genvar reader = 1; reader < NumReaders; reader++) begin : g_reader_lemma
    localparam int unsigned WarmSlots = (Offset[reader] + SLOT_TICKS - 1) / SLOT_TICKS;
    localparam int unsigned StartGroup = WarmSlots * SLOT_TICKS - Offset[reader];

    int unsigned warm;

    assign warm = int'(g_reader[reader].u_sched.warm_q);

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        LemmaReaderGroup : assert (group[reader] < GROUP_W'(NUM_GROUPS));
        LemmaReaderWarm :
        assert ((int'(ticks_q) >= Offset[reader]) || (!valid[reader]
            && (tag[reader] == '0) && (warm <= WarmSlots)
            && ((WarmSlots - warm) * SLOT_TICKS + int'(group[reader])
            == StartGroup + int'(ticks_q))));
        LemmaReaderFollows :
        assert ((int'(ticks_q) < Offset[reader]) || (valid[reader] && (ring_pos(
            tag[reader], group[reader], Offset[reader]
        ) == base_pos)));
      end
    end
  end

  // The last block whose copy has begun took buffer alloc_q - 1, the one
  // before it alloc_q - 2, and so on.
  localparam int unsigned CopyStart = Offset[CopySource];

  tag_t        latest;
  int unsigned starts_expected;

  assign latest = (copy.group == '0) ? tag_prev(copy.tag) : copy.tag;
  assign starts_expected = (int'(ticks_q) <= CopyStart) ? 0
      : (int'(ticks_q) - CopyStart - 1) / SLOT_TICKS + 1;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      LemmaStarts :
      assert (int'(starts_q) == ((starts_expected < HARD_BUFS) ? starts_expected : HARD_BUFS));
      LemmaAllocFromReset :
      assert ((int'(starts_q) == HARD_BUFS) || (int'(u_plane.alloc_q) == int'(starts_q)));
    end
  end

  // Until five blocks have been copied since the reset, every other tag
  // still points at buffer 0.
  for (genvar tag_index = 0; tag_index < RING_DEPTH; tag_index++) begin : g_reset_lemma
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        LemmaBufferFromReset :
        assert ((int'(starts_q) == HARD_BUFS) || (int'(tag_t'(latest - tag_t'(tag_index)))
            < int'(starts_q)) || (u_plane.map_q[tag_index] == '0));
      end
    end
  end

  for (genvar back = 0; back < HARD_BUFS; back++) begin : g_map_lemma
    tag_t tag_back;
    int unsigned expected;

    assign tag_back = latest - tag_t'(back);
    assign expected = (int'(u_plane.alloc_q) + 2 * HARD_BUFS - 1 - back) % HARD_BUFS;

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        LemmaBuffer :
        assert ((int'(u_plane.alloc_q) < HARD_BUFS) && ((int'(starts_q) <= back)
            || (int'(u_plane.map_q[tag_back]) == expected)));
      end
    end
  end
`endif

endmodule
