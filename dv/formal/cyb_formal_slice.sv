// Write budget of a soft window slice, driven by the real sequencers

`include "cyb_assert.svh"

module cyb_formal_slice
  import cyb_pkg::*;
  import cyb_window_pkg::*;
#(
    parameter int unsigned STAGE = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic arrive_en_i,
    input logic prev_row_en_i,
    input logic prev_col_en_i,
    input logic row_en_i
);

  // Slice 4 has two more sequencers, for the plane ports
  localparam int unsigned NumReaders = (STAGE == NUM_SOFT) ? 7 : 5;
  localparam int unsigned Turn = RING_DEPTH * SLOT_TICKS;
  localparam int unsigned TicksW = $clog2(Turn + 1);
  localparam int unsigned PrevStage = (STAGE > 0) ? STAGE - 1 : 0;

  typedef ext_t [GROUP_ROWS-1:0][CW_LEN-1:0] ext_port_t;
  typedef llr_t [GROUP_ROWS-1:0][CW_LEN-1:0] llr_port_t;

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

  // One solver step is one tick. STAGE is the stage that reads the slice,
  // counted from 0, so slice 1 is STAGE 0. Each source gets its control word
  // from a cyb_sched whose offset is the tick it acts.
  // sequencers: stage 1 as the reference, then one per source
  localparam int unsigned Offset[7] = '{
      0,
      O_STAGE[PrevStage] + 1,
      O_STAGE[PrevStage] + L_SOFT,
      O_STAGE[STAGE] + L_SOFT,
      O_STAGE[STAGE],
      O_STAGE[STAGE] + 1,
      O_STAGE[PrevStage] + L_SOFT + 1
  };
  localparam int unsigned Base = 0;
  localparam int unsigned ForwardSource = 1;
  localparam int unsigned PrevSource = 2;
  localparam int unsigned OwnSource = 3;
  localparam int unsigned ReadSource = 4;
  localparam int unsigned CopySource = 5;
  localparam int unsigned UpdateSource = 6;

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

  // The first pair after a reset is a chain start, whose older block never
  // arrived, so its column part writes nothing.
  logic older_block;

  assign older_block = int'(ticks_q) >= Offset[PrevSource] + SLOT_TICKS;

  // Forward of the previous slice's column read, data tied to zero. The
  // first forward after a reset carries the chain start's older block, which
  // was never resident.
  fwd_t fwd;
  logic older_forward;

  assign older_forward = int'(ticks_q) >= Offset[ForwardSource] + SLOT_TICKS;

  always_comb begin
    fwd          = '0;
    fwd.valid    = valid[ForwardSource];
    fwd.tag      = tag_prev(tag[ForwardSource]);
    fwd.group    = group[ForwardSource];
    fwd.resident = {NUM_BANKS{older_forward}};
  end

  // Position in the ring of the tick where the sequencer of that offset
  // gives (tag, group), and of this tick
  function automatic int unsigned ring_pos(input tag_t block, input group_t index,
                                           input int unsigned offset);
    int unsigned pos;
    pos = (int'(block) * SLOT_TICKS + int'(index) + offset) % Turn;
    return pos;
  endfunction

  int unsigned base_pos;

  assign base_pos = ring_pos(tag[Base], group[Base], 0);

  ctl_t read_ctl;
  ctl_t prev_ctl;
  ctl_t own_ctl;
  logic arrive_en;
  logic prev_row_en;
  logic prev_col_en;
  logic own_row_en;

  always_comb begin
    read_ctl          = '0;
    read_ctl.valid    = valid[ReadSource];
    read_ctl.group    = group[ReadSource];
    read_ctl.desc.tag = tag[ReadSource];
    prev_ctl          = '0;
    prev_ctl.valid    = valid[PrevSource];
    prev_ctl.group    = group[PrevSource];
    prev_ctl.desc.tag = tag[PrevSource];
    own_ctl           = '0;
    own_ctl.valid     = valid[OwnSource];
    own_ctl.group     = group[OwnSource];
    own_ctl.desc.tag  = tag[OwnSource];
  end

  assign arrive_en   = valid[Base] && arrive_en_i;
  assign prev_row_en = valid[PrevSource] && prev_row_en_i;
  assign prev_col_en = prev_row_en && prev_col_en_i && older_block;
  assign own_row_en  = valid[OwnSource] && row_en_i;

  ctl_t      rd_ctl;
  llr_port_t rd_llr;
  ext_port_t rd_ext;
  fwd_t      fwd_out;

  if (STAGE == 0) begin : g_entry
    // Slice 1: the ingress writes L and clears W_R, and stage 1 writes its
    // early rows. The two never go to one buffer of a bank.
    cyb_window_entry u_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .row_valid_i(arrive_en),
        .row_group_i(group[Base]),
        .row_tag_i  (tag[Base]),
        .row_llr_i  ('0),
        .live_i     ('0),
        .ctl_i      (read_ctl),
        .rd_ctl_o   (rd_ctl),
        .rd_llr_o   (rd_llr),
        .rd_ext_o   (rd_ext),
        .wb_ctl_i   (own_ctl),
        .wb_row_en_i(own_row_en),
        .wb_ext_i   ('0),
        .fwd_o      (fwd_out)
    );

    logic  [1:0][NUM_BANKS-1:0] row_en;
    tag_t  [1:0]                row_tag;
    addr_t [1:0][NUM_BANKS-1:0] row_addr;
    logic  [1:0]                row_buf;

    assign row_en   = {u_slice.wb_store, {NUM_BANKS{arrive_en}}};
    assign row_tag  = {u_slice.wb_tag, tag[Base]};
    assign row_addr = {u_slice.wb_addr, u_slice.row_addr};
    assign row_buf  = {row_tag[1][0], row_tag[0][0]};

    cyb_tile_writes_check #(
        .NUM_WRITES       (2),
        .BUF_W            (1),
        .MAX_BUFFER_WRITES(1),
        .ALLOWED          ('0)
    ) u_row_check (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (row_en),
        .wr_buf_i (row_buf),
        .wr_tag_i (row_tag),
        .wr_addr_i(row_addr)
    );
  end else if (STAGE < NUM_SOFT) begin : g_soft
    // Slices 2 and 3. W_R: copy, the previous stage's late rows, this stage's
    // early rows, where only the copy and a late row may meet on a tile. W_C:
    // copy and the previous stage's columns, which never meet.
    cyb_window_soft #(
        .COPY_TICKS(E_GAP[PrevStage])
    ) u_slice (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .fwd_i           (fwd),
        .live_i          ('0),
        .prev_wb_ctl_i   (prev_ctl),
        .prev_wb_row_en_i(prev_row_en),
        .prev_wb_col_en_i(prev_col_en),
        .prev_wb_ext_i   ('0),
        .ctl_i           (read_ctl),
        .rd_ctl_o        (rd_ctl),
        .rd_llr_o        (rd_llr),
        .rd_ext_o        (rd_ext),
        .wb_ctl_i        (own_ctl),
        .wb_row_en_i     (own_row_en),
        .wb_ext_i        ('0),
        .fwd_o           (fwd_out)
    );

    logic  [2:0][NUM_BANKS-1:0] row_en;
    tag_t  [2:0]                row_tag;
    addr_t [2:0][NUM_BANKS-1:0] row_addr;
    logic  [2:0]                row_buf;
    logic  [1:0][NUM_BANKS-1:0] col_en;
    tag_t  [1:0]                col_tag;
    addr_t [1:0][NUM_BANKS-1:0] col_addr;
    logic  [1:0]                col_buf;

    assign row_en   = {u_slice.wb_store, u_slice.prev_row_store, {NUM_BANKS{u_slice.copy.valid}}};
    assign row_tag  = {u_slice.wb_tag, u_slice.prev_row_tag, u_slice.copy.tag};
    assign row_addr = {u_slice.wb_addr, u_slice.prev_row_addr, u_slice.copy_addr};
    assign row_buf  = {row_tag[2][0], row_tag[1][0], row_tag[0][0]};
    assign col_en   = {{NUM_BANKS{prev_col_en}}, {NUM_BANKS{u_slice.copy.valid}}};
    assign col_tag  = {u_slice.prev_col_tag, u_slice.copy.tag};
    assign col_addr = {u_slice.prev_col_addr, u_slice.copy_addr};
    assign col_buf  = {col_tag[1][0], col_tag[0][0]};

    cyb_tile_writes_check #(
        .NUM_WRITES       (3),
        .BUF_W            (1),
        .MAX_BUFFER_WRITES(3),
        .ALLOWED          (9'(1 << 1))
    ) u_row_check (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (row_en),
        .wr_buf_i (row_buf),
        .wr_tag_i (row_tag),
        .wr_addr_i(row_addr)
    );

    cyb_tile_writes_check #(
        .NUM_WRITES       (2),
        .BUF_W            (1),
        .MAX_BUFFER_WRITES(2),
        .ALLOWED          ('0)
    ) u_col_check (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (col_en),
        .wr_buf_i (col_buf),
        .wr_tag_i (col_tag),
        .wr_addr_i(col_addr)
    );
  end else begin : g_last
    // Slice 4. W_R: copy and stage 3's late rows, which may meet on a tile.
    // W_C: copy and stage 3's columns, which never meet.
    half_bit_t     dec_row;
    plane_copy_t   plane_copy;
    plane_update_t plane_update;

    cyb_window_last u_slice (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .fwd_i           (fwd),
        .live_i          ('0),
        .prev_wb_ctl_i   (prev_ctl),
        .prev_wb_row_en_i(prev_row_en),
        .prev_wb_col_en_i(prev_col_en),
        .prev_wb_ext_i   ('0),
        .ctl_i           (read_ctl),
        .rd_ctl_o        (rd_ctl),
        .dec_row_o       (dec_row),
        .copy_o          (plane_copy),
        .update_o        (plane_update)
    );

    // The plane proof drives the copy and the update from sequencers at
    // these offsets and marks every tile that R4 has copied as updated. Here
    // we check that slice 4 keeps to that, so the two proofs chain.
    logic                 copy_ok;
    logic                 update_ok;
    logic [NUM_BANKS-1:0] update_tile_ok;
    logic                 update_older;

    assign update_older = int'(ticks_q) >= Offset[UpdateSource] + SLOT_TICKS;
    assign copy_ok = (plane_copy.valid == valid[CopySource]) && (!plane_copy.valid
        || ((plane_copy.tag == tag[CopySource]) && (plane_copy.group == group[CopySource])));
    assign update_ok = !plane_update.valid || (valid[UpdateSource] && update_older
        && (plane_update.tag == tag_prev(
        tag[UpdateSource]
    )) && (plane_update.group == group[UpdateSource]));

    always_comb begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        update_tile_ok[bank] = (plane_update.mask[bank] == '0) ||
            (int'(bank_addr(plane_update.group, 1'b1, bank)) <=
             int'(plane_update.group) + UPDATE_SPAN);
      end
    end

`ifdef FORMAL
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        CopyOnSchedule : assert (copy_ok);
        UpdateOnSchedule : assert (update_ok);
        UpdateOnCopiedTiles : assert (update_tile_ok == '1);
      end
    end
`else
    `CYB_ASSERT(CopyOnSchedule, copy_ok, clk_i, rst_ni)
    `CYB_ASSERT(UpdateOnSchedule, update_ok, clk_i, rst_ni)
    `CYB_ASSERT(UpdateOnCopiedTiles, update_tile_ok == '1, clk_i, rst_ni)
`endif

    // Arrivals. A tile lands straight from the forward one tick after C3's
    // read, or from its hold register in the tick R4 reads its row group of
    // the block two slots earlier, exactly when held_tile says it waits.
    // Either way the block two slots earlier is done with the place (its R4
    // read or stage-3 update was in this tick or before), and the arriving
    // block's own R4 read comes later. Every stage-3 row write that slice 4
    // takes lands in or after its tile's arrival.
    logic  [          1:0][NUM_BANKS-1:0] arrival_en;
    tag_t  [          1:0]                arrival_tag;
    addr_t [          1:0][NUM_BANKS-1:0] arrival_addr;
    logic  [          1:0][NUM_BANKS-1:0] arrive_on_rule;
    logic  [          1:0][NUM_BANKS-1:0] arrive_after_last_use;
    logic  [          1:0][NUM_BANKS-1:0] arrive_before_read;
    logic  [NUM_BANKS-1:0]                row_after_arrival;

    assign arrival_en   = {u_slice.land_en, u_slice.copy_en};
    assign arrival_tag  = {u_slice.land_tag, fwd.tag};
    assign arrival_addr = {u_slice.land_addr, u_slice.copy_addr};

    function automatic int unsigned ticks_since(input int unsigned pos);
      return (base_pos >= pos) ? base_pos - pos : base_pos + Turn - pos;
    endfunction

    // tick of the arrival of tile (a, b) of the block with this tag
    function automatic int unsigned arrival_pos(input tag_t block, input group_t row,
                                                input group_t column);
      return held_tile(int'(row), int'(column)) ? ring_pos(block - 2'd2, row, O_STAGE[NUM_SOFT]) :
          ring_pos(block + 1'b1, column, O_STAGE[PrevStage] + 1);
    endfunction

    always_comb begin
      arrive_on_rule        = '1;
      arrive_after_last_use = '1;
      arrive_before_read    = '1;
      row_after_arrival     = '1;
      for (int unsigned port = 0; port < 2; port++) begin
        for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
          group_t      row;
          group_t      column;
          int unsigned last_use;
          row = arrival_addr[port][bank];
          column = mod_sub(bank, int'(row));
          last_use = (int'(row) > int'(column) + UPDATE_SPAN) ?
              ring_pos(arrival_tag[port] - 2'd2, row, O_STAGE[NUM_SOFT]) :
              ring_pos(arrival_tag[port] - 1'b1, column, O_STAGE[PrevStage] + L_SOFT);
          if (arrival_en[port][bank]) begin
            arrive_on_rule[port][bank] = (row < GROUP_W'(NUM_GROUPS)) &&
                ((port == 1) == held_tile(int'(row), int'(column))) &&
                (arrival_pos(arrival_tag[port], row, column) == base_pos);
            arrive_after_last_use[port][bank] = ticks_since(last_use) < Turn / 2;
            arrive_before_read[port][bank] = (
                ticks_since(ring_pos(arrival_tag[port], row, O_STAGE[NUM_SOFT])) >= Turn / 2);
          end
        end
      end
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (u_slice.prev_row_store[bank]) begin
          row_after_arrival[bank] = ticks_since(
            arrival_pos(
              u_slice.prev_row_tag, u_slice.prev_group, mod_sub(bank, int'(u_slice.prev_group)))
          ) < Turn / 2;
        end
      end
    end

`ifdef FORMAL
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        ArrivalOnRule : assert (arrive_on_rule == '1);
        ArrivalAfterLastUse : assert (arrive_after_last_use == '1);
        ArrivalBeforeRowRead : assert (arrive_before_read == '1);
        LateRowAfterArrival : assert (row_after_arrival == '1);
      end
    end
`else
    `CYB_ASSERT(ArrivalOnRule, arrive_on_rule == '1, clk_i, rst_ni)
    `CYB_ASSERT(ArrivalAfterLastUse, arrive_after_last_use == '1, clk_i, rst_ni)
    `CYB_ASSERT(ArrivalBeforeRowRead, arrive_before_read == '1, clk_i, rst_ni)
    `CYB_ASSERT(LateRowAfterArrival, row_after_arrival == '1, clk_i, rst_ni)
`endif

    // Write budget. L: copy and held tiles, which never meet. W_R: copy, held
    // tiles and stage 3's late rows, where only the copy and a late row may
    // meet on a tile. W_C: copy, held tiles and stage 3's columns, which never
    // meet.
    logic  [1:0][NUM_BANKS-1:0] llr_en;
    logic  [1:0]                llr_buf;
    logic  [2:0][NUM_BANKS-1:0] row_en;
    tag_t  [2:0]                row_tag;
    addr_t [2:0][NUM_BANKS-1:0] row_addr;
    logic  [2:0]                row_buf;
    logic  [2:0][NUM_BANKS-1:0] col_en;
    tag_t  [2:0]                col_tag;
    addr_t [2:0][NUM_BANKS-1:0] col_addr;
    logic  [2:0]                col_buf;

    assign llr_en   = arrival_en;
    assign llr_buf  = {arrival_tag[1][0], arrival_tag[0][0]};
    assign row_en   = {u_slice.prev_row_store, arrival_en};
    assign row_tag  = {u_slice.prev_row_tag, arrival_tag};
    assign row_addr = {u_slice.prev_row_addr, arrival_addr};
    assign row_buf  = {row_tag[2][0], row_tag[1][0], row_tag[0][0]};
    assign col_en   = {{NUM_BANKS{prev_col_en}}, arrival_en};
    assign col_tag  = {u_slice.prev_col_tag, arrival_tag};
    assign col_addr = {u_slice.prev_col_addr, arrival_addr};
    assign col_buf  = {col_tag[2][0], col_tag[1][0], col_tag[0][0]};

    cyb_tile_writes_check #(
        .NUM_WRITES       (2),
        .BUF_W            (1),
        .MAX_BUFFER_WRITES(2),
        .ALLOWED          ('0)
    ) u_llr_check (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (llr_en),
        .wr_buf_i (llr_buf),
        .wr_tag_i (arrival_tag),
        .wr_addr_i(arrival_addr)
    );

    cyb_tile_writes_check #(
        .NUM_WRITES       (3),
        .BUF_W            (1),
        .MAX_BUFFER_WRITES(3),
        .ALLOWED          (9'(1 << 2))
    ) u_row_check (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (row_en),
        .wr_buf_i (row_buf),
        .wr_tag_i (row_tag),
        .wr_addr_i(row_addr)
    );

    cyb_tile_writes_check #(
        .NUM_WRITES       (3),
        .BUF_W            (1),
        .MAX_BUFFER_WRITES(3),
        .ALLOWED          ('0)
    ) u_col_check (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (col_en),
        .wr_buf_i (col_buf),
        .wr_tag_i (col_tag),
        .wr_addr_i(col_addr)
    );
  end

`ifdef FORMAL
  // Lemmas for the induction: the sequencers against the reference and the
  // ticks since reset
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
        assert ((int'(ticks_q) >= Offset[reader]) || (!valid[reader] && (tag[reader] == '0)
            && (warm <= WarmSlots) && ((WarmSlots - warm) * SLOT_TICKS + int'(group[reader])
            == StartGroup + int'(ticks_q))));
        LemmaReaderFollows :
        assert ((int'(ticks_q) < Offset[reader]) || (valid[reader] && (ring_pos(
            tag[reader], group[reader], Offset[reader]
        ) == base_pos)));
      end
    end
  end

  // the copy pipeline, or slice 4's record of recent forwards: stage k holds
  // the forward of k ticks ago
  if (STAGE > 0) begin : g_copy_lemma
    localparam int unsigned Depth = (STAGE < NUM_SOFT) ? E_GAP[PrevStage] - 1 : HOLD_TICKS;

    for (genvar k = 1; k <= Depth; k++) begin : g_stage
      logic   held_valid;
      tag_t   held_tag;
      group_t held_group;

      if (STAGE < NUM_SOFT) begin : g_soft
        assign held_valid = g_soft.u_slice.u_copy.valid_q[k];
        assign held_tag   = g_soft.u_slice.u_copy.g_stage[k].stage_q.tag;
        assign held_group = g_soft.u_slice.u_copy.g_stage[k].stage_q.group;
      end else begin : g_last
        assign held_valid = g_last.u_slice.u_hold.hold_valid_q[k];
        assign held_tag   = g_last.u_slice.u_hold.hold_tag_q[k];
        assign held_group = g_last.u_slice.u_hold.hold_group_q[k];
      end

      always_ff @(posedge clk_i) begin
        if (rst_ni) begin
          LemmaCopyStage :
          assert ((held_valid == (int'(ticks_q) >= Offset[ForwardSource] + k)) && (!held_valid
              || ((held_group < GROUP_W'(NUM_GROUPS)) && (ring_pos(
              tag_t'(held_tag + 1'b1), held_group, Offset[ForwardSource] + k
          ) == base_pos))));
        end
      end
    end
  end
`endif

endmodule
