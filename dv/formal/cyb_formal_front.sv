// The decoder's front end as cyb_sdfec connects it, for the order checks

`include "cyb_assert.svh"

module cyb_formal_front
  import cyb_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = RING_DEPTH,
    parameter bit          PICK_BY_TAG  = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic in_valid_i,
    input logic in_block_start_i,

    input profile_t active_i,
    input epoch_t   epoch_i,

    input ctl_t [NUM_STAGES-1:0]                  wb_ctl_i,
    input logic [NUM_STAGES-1:0][CW_PER_TICK-1:0] wb_uncorr_i,

    input logic [NUM_TRACKERS-1:0] pick_i,

    output logic    out_valid_o,
    output logic    out_block_start_o,
    output logic    status_valid_o,
    output status_t status_o
);

  localparam int unsigned GroupW = $clog2(NUM_GROUPS);

`ifdef FORMAL
  // The proofs start in reset. Only the solver sees this initial value.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end
`endif

  typedef llr_t [GROUP_ROWS-1:0][BLK_COLS-1:0] rows_llr_t;
  typedef logic [GROUP_ROWS-1:0][BLK_COLS-1:0] rows_bit_t;

  // The LLR pins and the hard plane are tied to zero, because no check reads
  // them.

  // ingress
  logic                     ready;
  sync_event_t              sync_event;
  logic                     adv;
  rows_llr_t                row_llr;
  logic        [GroupW-1:0] row_group;
  logic                     row_real;
  tag_t                     row_tag;
  logic                     desc_wr;
  desc_t                    desc;
  logic                     abort;
  logic                     end_wr;
  tag_t                     end_tag;

  cyb_ingress u_ingress (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ready_o         (ready),
      .in_valid_i      (in_valid_i),
      .in_block_start_i(in_block_start_i),
      .in_llr_i        ('0),
      .active_i        (active_i),
      .epoch_i         (epoch_i),
      .event_o         (sync_event),
      .adv_o           (adv),
      .row_llr_o       (row_llr),
      .row_group_o     (row_group),
      .row_real_o      (row_real),
      .row_tag_o       (row_tag),
      .desc_wr_o       (desc_wr),
      .desc_o          (desc),
      .abort_o         (abort),
      .end_wr_o        (end_wr),
      .end_tag_o       (end_tag)
  );

  logic clk_tick;

  cyb_clock_gate u_adv_gate (
      .clk_i    (clk_i),
      .en_i     (adv),
      .test_en_i(1'b0),
      .clk_o    (clk_tick)
  );

  // descriptor ring
  ctl_t    [NUM_STAGES-1:0] stage_ctl;
  logic    [RING_DEPTH-1:0] aborted;
  logic    [RING_DEPTH-1:0] live;
  ctl_t                     egress_ctl;
  status_t                  egress_status;

  cyb_desc_ring u_ring (
      .clk_i          (clk_tick),
      .rst_ni         (rst_ni),
      .desc_wr_i      (desc_wr),
      .desc_i         (desc),
      .abort_i        (abort),
      .abort_tag_i    (row_tag),
      .end_wr_i       (end_wr),
      .end_tag_i      (end_tag),
      .stage_ctl_o    (stage_ctl),
      .wb_ctl_i       (wb_ctl_i),
      .wb_uncorr_i    (wb_uncorr_i),
      .aborted_o      (aborted),
      .live_o         (live),
      .egress_ctl_o   (egress_ctl),
      .egress_status_o(egress_status)
  );

  // egress
  logic [GROUP_ROWS-1:0][PAYLOAD_COLS-1:0] out_data;

  cyb_egress u_egress (
      .clk_i            (clk_i),
      .clk_tick_i       (clk_tick),
      .rst_ni           (rst_ni),
      .adv_i            (adv),
      .read_valid_i     (egress_ctl.valid),
      .read_group_i     (egress_ctl.group),
      .status_i         (egress_status),
      .plane_ch_i       (rows_bit_t'('0)),
      .plane_d_i        (rows_bit_t'('0)),
      .out_valid_o      (out_valid_o),
      .out_block_start_o(out_block_start_o),
      .out_data_o       (out_data),
      .status_valid_o   (status_valid_o),
      .status_o         (status_o)
  );

`ifdef CYB_LEMMAS
  // Lemmas for the induction. They tie every sequencer, the ingress slot
  // position, the trackers and the egress registers to the position of
  // stage 1 in the ring of RING_DEPTH slots, and to the ticks since reset
  // while those are fewer than one turn of the ring.
  localparam int unsigned Turn = RING_DEPTH * SLOT_TICKS;
  localparam int unsigned TicksW = $clog2(Turn + 1);

  // Encodings of the ingress states HUNT and EXPECT. The solver front end
  // cannot name another module's enum constants.
  localparam int IngressHunt = 0;
  localparam int IngressExpect = 2;

  logic [TicksW-1:0] ticks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ticks_q <= '0;
    end else if (adv && (ticks_q != TicksW'(Turn))) begin
      ticks_q <= ticks_q + 1'b1;
    end
  end

  function automatic int unsigned ring_pos(input tag_t tag, input logic [GroupW-1:0] group,
                                           input int unsigned offset);
    int unsigned pos;
    pos = int'(tag) * SLOT_TICKS + int'(group) + offset;
    return (pos >= Turn) ? pos - Turn : pos;
  endfunction

  int unsigned stage1_pos;
  int unsigned ingress_pos;

  assign stage1_pos = ring_pos(
      u_ring.g_stage[0].u_sched.tag_q, u_ring.g_stage[0].u_sched.group_q, 0
  );
  assign ingress_pos = ring_pos(u_ingress.tag_q, u_ingress.group_q, 0);

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      LemmaStage1Group :
      assert ((u_ring.g_stage[0].u_sched.group_q < GroupW'(NUM_GROUPS))
          && (u_ring.g_stage[0].u_sched.warm_q == '0));
      LemmaStage1Ticks : assert ((ticks_q == TicksW'(Turn)) || (stage1_pos == int'(ticks_q)));
      LemmaIngressGroup : assert (u_ingress.group_q < GroupW'(NUM_GROUPS));
      LemmaIngressAhead :
      assert (ingress_pos == (u_ingress.adv_q
          ? ((stage1_pos == Turn - 1) ? 0 : stage1_pos + 1) : stage1_pos));
      LemmaTickPosition :
      assert (!u_ingress.adv_q
          || ((u_ingress.row_tag_q == u_ring.g_stage[0].u_sched.tag_q)
          && (u_ingress.row_group_q == u_ring.g_stage[0].u_sched.group_q)));
      LemmaIngressState :
      assert ((int'(u_ingress.state_q) inside {IngressHunt, IngressExpect})
          == (u_ingress.group_q == '0));
      LemmaAcceptAtSlotStart :
      assert ((u_ingress.adv_q && (u_ingress.row_group_q == '0)) == u_ingress.desc_wr_q);
      LemmaAbortInSlot :
      assert (!u_ingress.abort_q || (u_ingress.adv_q && (u_ingress.row_group_q != '0)));
`ifdef CYB_CHECK_DELIVERY
      LemmaEgressLeave :
      assert (u_check.leave_pipe_q[0] == (u_egress.tick_q && u_egress.read_valid_q));
      LemmaEgressRead :
      assert (!u_egress.tick_q
          || ((u_check.first_pipe_q[0] == (u_egress.read_group_q == '0))
          && (u_check.last_pipe_q[0] == (u_egress.read_group_q == GroupW'(NUM_GROUPS - 1)))
          && (u_check.epoch_pipe_q[0] == u_egress.read_status_q.epoch)));
`endif
    end
  end

  // sequencers behind stage 1
  for (genvar reader = 1; reader <= NUM_STAGES; reader++) begin : g_reader_lemma
    localparam int unsigned Offset = (reader < NUM_STAGES) ? O_STAGE[reader] : LAT_TICKS;
    localparam int unsigned WarmSlots = (Offset + SLOT_TICKS - 1) / SLOT_TICKS;
    localparam int unsigned StartGroup = WarmSlots * SLOT_TICKS - Offset;

    logic        [GroupW-1:0] group;
    tag_t                     tag;
    int unsigned              warm;
    logic                     valid;

    if (reader < NUM_STAGES) begin : g_stage
      assign group = u_ring.g_stage[reader].u_sched.group_q;
      assign tag   = u_ring.g_stage[reader].u_sched.tag_q;
      assign warm  = int'(u_ring.g_stage[reader].u_sched.warm_q);
      assign valid = u_ring.g_stage[reader].u_sched.valid_o;
    end else begin : g_egress
      assign group = u_ring.u_egress_sched.group_q;
      assign tag   = u_ring.u_egress_sched.tag_q;
      assign warm  = int'(u_ring.u_egress_sched.warm_q);
      assign valid = u_ring.u_egress_sched.valid_o;
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        LemmaReaderGroup : assert (group < GroupW'(NUM_GROUPS));
        LemmaReaderWarm :
        assert ((int'(ticks_q) >= Offset) || (!valid && (tag == '0)
            && (warm <= WarmSlots)
            && ((WarmSlots - warm) * SLOT_TICKS + int'(group) == StartGroup + int'(ticks_q))));
        LemmaReaderFollows :
        assert ((int'(ticks_q) < Offset) || (valid && (ring_pos(
            tag, group, Offset
        ) == stage1_pos)));
      end
    end
  end

  // trackers against stage 1 and their ring entries
  for (genvar track = 0; track < NUM_TRACKERS; track++) begin : g_track_lemma
    logic        busy;
    tag_t        tag;
    int unsigned slot;
    int unsigned group;

    assign busy  = u_check.g_track[track].busy_q;
    assign tag   = u_check.g_track[track].tag_q;
    assign slot  = int'(u_check.g_track[track].slot_q);
    assign group = int'(u_check.g_track[track].group_q);

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        LemmaTrackerAge :
        assert (!busy || (((slot < RING_DEPTH) || ((slot == RING_DEPTH)
            && (group == 0))) && ((slot != 0) || (group != 0))));
        LemmaTrackerGroup : assert (!busy || (group == int'(u_ring.g_stage[0].u_sched.group_q)));
        LemmaTrackerSlot :
        assert (!busy || (tag_t'(u_ring.g_stage[0].u_sched.tag_q - tag) == tag_t'(slot)));
        LemmaTrackerTicks :
        assert (!busy || (ticks_q == TicksW'(Turn))
            || (slot * SLOT_TICKS + group <= int'(ticks_q)));
        LemmaTrackerEntry :
        assert (!busy || (u_ring.valid_q[tag]
            && (u_ring.aborted_q[tag] == u_check.g_track[track].aborted_q)
            && (u_ring.entry_q[tag].epoch == u_check.g_track[track].epoch_q)
            && (u_ring.entry_q[tag].profile == u_check.g_track[track].profile_q)));
      end
    end
  end

`ifdef CYB_CHECK_PASS
  // pass monitors against their sequencer and the ring between ticks
  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_pass_lemma
    localparam int unsigned Offset = O_STAGE[stage];

    logic [GroupW-1:0] group;
    tag_t              tag;

    if (stage == 0) begin : g_first
      assign group = u_ring.g_stage[0].u_sched.group_q;
      assign tag   = u_ring.g_stage[0].u_sched.tag_q;
    end else begin : g_later
      assign group = u_ring.g_stage[stage].u_sched.group_q;
      assign tag   = u_ring.g_stage[stage].u_sched.tag_q;
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        LemmaPassValid : assert (u_check.g_pass[stage].valid_q == (int'(ticks_q) > Offset));
        LemmaPassStep :
        assert (!u_check.g_pass[stage].valid_q
            || (u_check.g_pass[stage].group_q < GroupW'(NUM_GROUPS)) && (ring_pos(
            tag, group, 0
        ) == ring_pos(
            u_check.g_pass[stage].tag_q, u_check.g_pass[stage].group_q, 1
        )));
        LemmaPassHolds :
        assert (!u_check.g_pass[stage].valid_q
            || !stage_ctl[stage].valid || (stage_ctl[stage].group == '0)
            || ((stage_ctl[stage].desc.tag == u_check.g_pass[stage].tag_q)
            && (stage_ctl[stage].desc.epoch == u_check.g_pass[stage].epoch_q)
            && (stage_ctl[stage].desc.profile == u_check.g_pass[stage].profile_q)));
      end
    end
  end
`endif
`endif

  cyb_order_check #(
      .NUM_TRACKERS(NUM_TRACKERS),
      .PICK_BY_TAG (PICK_BY_TAG)
  ) u_check (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .in_valid_i       (in_valid_i),
      .in_block_start_i (in_block_start_i),
      .ready_i          (ready),
      .adv_i            (adv),
      .row_group_i      (row_group),
      .row_tag_i        (row_tag),
      .desc_wr_i        (desc_wr),
      .desc_i           (desc),
      .abort_i          (abort),
      .stage_ctl_i      (stage_ctl),
      .egress_ctl_i     (egress_ctl),
      .egress_status_i  (egress_status),
      .out_valid_i      (out_valid_o),
      .out_block_start_i(out_block_start_o),
      .status_valid_i   (status_valid_o),
      .status_i         (status_o),
      .pick_i           (pick_i)
  );

endmodule
