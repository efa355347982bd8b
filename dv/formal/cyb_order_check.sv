// Delivery, order and pass checks on the ingress, descriptor ring and egress

`include "cyb_assert.svh"

module cyb_order_check
  import cyb_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = RING_DEPTH,
    parameter bit          PICK_BY_TAG  = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // framer pins
    input logic in_valid_i,
    input logic in_block_start_i,
    input logic ready_i,

    // ingress, tick cycle
    input logic                           adv_i,
    input logic  [$clog2(NUM_GROUPS)-1:0] row_group_i,
    input tag_t                           row_tag_i,
    input logic                           desc_wr_i,
    input desc_t                          desc_i,
    input logic                           abort_i,

    // descriptor ring
    input ctl_t    [NUM_STAGES-1:0] stage_ctl_i,
    input ctl_t                     egress_ctl_i,
    input status_t                  egress_status_i,

    // output pins
    input logic    out_valid_i,
    input logic    out_block_start_i,
    input logic    status_valid_i,
    input status_t status_i,

    // block choice of each tracker when PICK_BY_TAG is off
    input logic [NUM_TRACKERS-1:0] pick_i
);

  localparam int unsigned GroupW = $clog2(NUM_GROUPS);
  localparam int unsigned SlotW = $clog2(RING_DEPTH + 1);
  localparam int unsigned AgeW = $clog2((RING_DEPTH + 1) * SLOT_TICKS);
  localparam logic [GroupW-1:0] LastGroup = GroupW'(NUM_GROUPS - 1);
  localparam int unsigned LastAge = RING_DEPTH * SLOT_TICKS + NUM_GROUPS - 1;

  typedef logic [GroupW-1:0] group_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [AgeW-1:0] age_t;

  // A taken cycle reaches the tick outputs two cycles later, so the delayed
  // block-start pin tells whether a tick carried one.
  logic [1:0] start_pipe_q;
  logic       tick_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pipe_q <= '0;
    end else begin
      start_pipe_q <= {start_pipe_q[0], in_valid_i && ready_i && in_block_start_i};
    end
  end

  assign tick_start = start_pipe_q[1];

  // A block-start inside a slot aborts it, unless it is already aborted.
  logic slot_aborted_q;
  logic misplaced;
  logic abort_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_aborted_q <= 1'b0;
    end else if (adv_i && desc_wr_i) begin
      slot_aborted_q <= 1'b0;
    end else if (adv_i && abort_i) begin
      slot_aborted_q <= 1'b1;
    end
  end

  assign misplaced = adv_i && (row_group_i != '0) && tick_start;
  assign abort_ok  = tick_start && (row_group_i != '0) && !slot_aborted_q;

  // egress reads, as they should appear at the pins two cycles later
  logic   [1:0] leave_pipe_q;
  logic   [1:0] first_pipe_q;
  logic   [1:0] last_pipe_q;
  epoch_t [1:0] epoch_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leave_pipe_q <= '0;
      first_pipe_q <= '0;
      last_pipe_q  <= '0;
      epoch_pipe_q <= '0;
    end else begin
      leave_pipe_q <= {leave_pipe_q[0], adv_i && egress_ctl_i.valid};
      first_pipe_q <= {first_pipe_q[0], egress_ctl_i.group == '0};
      last_pipe_q  <= {last_pipe_q[0], egress_ctl_i.group == LastGroup};
      epoch_pipe_q <= {epoch_pipe_q[0], egress_status_i.epoch};
    end
  end

  logic pins_valid_ok;
  logic pins_start_ok;
  logic pins_status_ok;
  logic pins_epoch_ok;

  assign pins_valid_ok  = out_valid_i == leave_pipe_q[1];
  assign pins_start_ok  = out_block_start_i == (leave_pipe_q[1] && first_pipe_q[1]);
  assign pins_status_ok = status_valid_i == (leave_pipe_q[1] && last_pipe_q[1]);
  assign pins_epoch_ok  = !status_valid_i || (status_i.epoch == epoch_pipe_q[1]);

  // stage 1 reads group 0 of a block in the tick that accepts it
  logic arrival;
  logic arrival_ok;

  assign arrival = adv_i && desc_wr_i;
  assign arrival_ok = stage_ctl_i[0].valid && (stage_ctl_i[0].group == '0)
      && stage_ctl_i[0].desc.valid && !stage_ctl_i[0].desc.aborted
      && (stage_ctl_i[0].desc.tag == desc_i.tag) && (stage_ctl_i[0].desc.epoch == desc_i.epoch)
      && (stage_ctl_i[0].desc.profile == desc_i.profile);

  // Every reader walks its passes group by group. Within one pass the tag,
  // epoch and profile stay those of group 0.
  logic [NUM_STAGES-1:0] pass_keep;
  logic [NUM_STAGES-1:0] pass_keep_ok;
  logic [NUM_STAGES-1:0] pass_next;
  logic [NUM_STAGES-1:0] pass_next_ok;

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_pass
    logic     valid_q;
    group_t   group_q;
    tag_t     tag_q;
    epoch_t   epoch_q;
    profile_t profile_q;
    ctl_t     ctl;

    assign ctl = stage_ctl_i[stage];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
        group_q <= '0;
      end else if (adv_i) begin
        valid_q <= ctl.valid;
        group_q <= ctl.group;
      end
    end

    always_ff @(posedge clk_i) begin
      if (adv_i) begin
        tag_q     <= ctl.desc.tag;
        epoch_q   <= ctl.desc.epoch;
        profile_q <= ctl.desc.profile;
      end
    end

    assign pass_keep[stage] = adv_i && ctl.valid && (ctl.group != '0);
    assign pass_keep_ok[stage] = valid_q && (ctl.group == group_q + group_t'(1))
        && (ctl.desc.tag == tag_q) && (ctl.desc.epoch == epoch_q)
        && (ctl.desc.profile == profile_q);
    assign pass_next[stage] = adv_i && valid_q;
    assign pass_next_ok[stage] = ctl.valid
        && ((group_q == LastGroup) ? (ctl.group == '0) : (ctl.group != '0));
  end

  // A tracker follows one accepted block from its descriptor write until its
  // ring entry is written again, counting ticks. In the proofs one tracker
  // picks its block freely, and in simulation one tracker per tag follows
  // every block.
  // trackers
  logic [NUM_TRACKERS-1:0]                 read_due;
  logic [NUM_TRACKERS-1:0][NUM_STAGES-1:0] stage_due;
  logic [NUM_TRACKERS-1:0][NUM_STAGES-1:0] stage_ok;
  logic [NUM_TRACKERS-1:0]                 leave_due;
  logic [NUM_TRACKERS-1:0]                 leave_ok;
  logic [NUM_TRACKERS-1:0]                 leave_seen;
  logic [NUM_TRACKERS-1:0]                 leave_expected;
  logic [NUM_TRACKERS-1:0]                 reuse;
  logic [NUM_TRACKERS-1:0]                 reuse_ok;

  for (genvar track = 0; track < NUM_TRACKERS; track++) begin : g_track
    logic     busy_q;
    slot_t    slot_q;
    group_t   group_q;
    logic     aborted_q;
    tag_t     tag_q;
    epoch_t   epoch_q;
    profile_t profile_q;

    logic     pick;
    logic     rewrite;
    logic     start;
    age_t     age;
    logic     aborted_now;

    assign pick = PICK_BY_TAG ? (desc_i.tag == tag_t'(track)) : pick_i[track];
    assign rewrite = busy_q && adv_i && desc_wr_i && (desc_i.tag == tag_q);
    assign start = adv_i && desc_wr_i && pick && (!busy_q || rewrite);
    assign age = age_t'(slot_q) * age_t'(SLOT_TICKS) + age_t'(group_q);
    assign aborted_now = aborted_q || (abort_i && (row_tag_i == tag_q));

    // The age counts ticks after the accepting one and stops at its last
    // value, which a block reaches only if its entry is never written again.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q    <= 1'b0;
        slot_q    <= '0;
        group_q   <= '0;
        aborted_q <= 1'b0;
      end else if (start) begin
        busy_q    <= 1'b1;
        slot_q    <= '0;
        group_q   <= group_t'(1);
        aborted_q <= 1'b0;
      end else if (rewrite) begin
        busy_q <= 1'b0;
      end else if (busy_q && adv_i) begin
        if (age != age_t'(LastAge)) begin
          if (group_q == LastGroup) begin
            group_q <= '0;
            slot_q  <= slot_q + slot_t'(1);
          end else begin
            group_q <= group_q + group_t'(1);
          end
        end
        aborted_q <= aborted_now;
      end
    end

    always_ff @(posedge clk_i) begin
      if (start) begin
        tag_q     <= desc_i.tag;
        epoch_q   <= desc_i.epoch;
        profile_q <= desc_i.profile;
      end
    end

    assign read_due[track] = busy_q && adv_i;

    // stage s reads group (age - O_s) of the block's pair
    for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_stage
      localparam int unsigned First = O_STAGE[stage];
      ctl_t ctl;
      logic aborted_seen;

      assign ctl = stage_ctl_i[stage];
      assign aborted_seen = (stage == 0) ? aborted_now : aborted_q;
      assign stage_due[track][stage] = (age >= age_t'(First)) && (age < age_t'(First + NUM_GROUPS));
      assign stage_ok[track][stage] = ctl.valid && (ctl.group == group_t'(age - age_t'(First)))
          && ctl.desc.valid && (ctl.desc.aborted == aborted_seen) && (ctl.desc.tag == tag_q)
          && (ctl.desc.epoch == epoch_q) && (ctl.desc.profile == profile_q);
    end

    // the egress reads group (age - LAT_TICKS) unless the block was aborted
    assign leave_due[track] = busy_q && adv_i && !aborted_q && (age >= age_t'(LAT_TICKS))
        && (age < age_t'(LAT_TICKS + NUM_GROUPS));
    assign leave_ok[track] = egress_ctl_i.valid
        && (egress_ctl_i.group == group_t'(age - age_t'(LAT_TICKS)))
        && (egress_ctl_i.desc.tag == tag_q) && (egress_ctl_i.desc.epoch == epoch_q)
        && (egress_status_i.epoch == epoch_q);
    assign leave_seen[track] = busy_q && adv_i && egress_ctl_i.valid
        && (egress_ctl_i.desc.tag == tag_q);
    assign leave_expected[track] = !aborted_q && (age >= age_t'(LAT_TICKS))
        && (age < age_t'(LAT_TICKS + NUM_GROUPS));

    // the entry is written again only after the block has left
    assign reuse[track] = rewrite;
    assign reuse_ok[track] = age >= age_t'(LAT_TICKS + NUM_GROUPS);
  end

`ifdef FORMAL
  // Proofs: immediate assertions, one expression each, checked in every cycle
  // outside the datapath reset.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
`ifdef CYB_CHECK_DELIVERY
      OutValidFollowsEgress : assert (pins_valid_ok);
      OutStartFollowsEgress : assert (pins_start_ok);
      StatusFollowsEgress : assert (pins_status_ok);
      StatusEpochFollowsEgress : assert (pins_epoch_ok);
`endif
`ifdef CYB_CHECK_PASS
      Stage1ReadsArrival : assert (!arrival || arrival_ok);
`endif
`ifdef CYB_CHECK_INGRESS
      MisplacedStartAborts : assert (!misplaced || abort_i || slot_aborted_q);
      AbortOnMisplacedStart : assert (!(adv_i && abort_i) || abort_ok);
`endif
    end
  end

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_pass_assert
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
`ifdef CYB_CHECK_PASS
        PassKeepsDescriptor : assert (!pass_keep[stage] || pass_keep_ok[stage]);
        PassContinues : assert (!pass_next[stage] || pass_next_ok[stage]);
`endif
      end
    end
  end

  for (genvar track = 0; track < NUM_TRACKERS; track++) begin : g_track_assert
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
`ifdef CYB_CHECK_DELIVERY
        LeaveOnTime : assert (!leave_due[track] || leave_ok[track]);
        LeaveOnce : assert (!leave_seen[track] || leave_expected[track]);
        EntryKeptUntilLeft : assert (!reuse[track] || reuse_ok[track]);
`endif
      end
    end

    for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_stage_assert
      always_ff @(posedge clk_i) begin
        if (rst_ni) begin
`ifdef CYB_CHECK_EPOCH
          StageReadsBlock :
          assert (!(read_due[track] && stage_due[track][stage]) || stage_ok[track][stage]);
`endif
        end
      end
    end
  end

`else
  // simulation: the same checks as concurrent assertions
  `CYB_ASSERT(OutValidFollowsEgress, pins_valid_ok, clk_i, rst_ni)
  `CYB_ASSERT(OutStartFollowsEgress, out_block_start_i |-> pins_start_ok, clk_i, rst_ni)
  `CYB_ASSERT(OutStartAtGroupZero, leave_pipe_q[1] && first_pipe_q[1] |-> out_block_start_i, clk_i,
              rst_ni)
  `CYB_ASSERT(StatusFollowsEgress, status_valid_i |-> leave_pipe_q[1] && last_pipe_q[1], clk_i,
              rst_ni)
  `CYB_ASSERT(StatusAtLastGroup, leave_pipe_q[1] && last_pipe_q[1] |-> status_valid_i, clk_i,
              rst_ni)
  `CYB_ASSERT(StatusEpochFollowsEgress, status_valid_i |-> status_i.epoch == epoch_pipe_q[1],
              clk_i, rst_ni)
  `CYB_ASSERT(Stage1ReadsArrival, arrival |-> arrival_ok, clk_i, rst_ni)
  `CYB_ASSERT(MisplacedStartAborts, misplaced |-> abort_i || slot_aborted_q, clk_i, rst_ni)
  `CYB_ASSERT(AbortOnMisplacedStart, adv_i && abort_i |-> abort_ok, clk_i, rst_ni)

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_pass_assert
    `CYB_ASSERT(PassKeepsDescriptor, pass_keep[stage] |-> pass_keep_ok[stage], clk_i, rst_ni)
    `CYB_ASSERT(PassContinues, pass_next[stage] |-> pass_next_ok[stage], clk_i, rst_ni)
  end

  for (genvar track = 0; track < NUM_TRACKERS; track++) begin : g_track_assert
    `CYB_ASSERT(LeaveOnTime, leave_due[track] |-> leave_ok[track], clk_i, rst_ni)
    `CYB_ASSERT(LeaveOnce, leave_seen[track] |-> leave_expected[track], clk_i, rst_ni)
    `CYB_ASSERT(EntryKeptUntilLeft, reuse[track] |-> reuse_ok[track], clk_i, rst_ni)
    for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_stage_assert
      `CYB_ASSERT(StageReadsBlock,
                  read_due[track] && stage_due[track][stage] |-> stage_ok[track][stage], clk_i,
                  rst_ni)
    end
  end
`endif

endmodule
