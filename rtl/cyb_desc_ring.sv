// Block descriptor ring and pass sequencing
//
// Each slot's descriptor lives in entry (slot mod RING_DEPTH) from its
// block-start until its block has left, which is well inside the 16 slots
// that the ring covers. In every tick we tell each stage and the egress which
// slot and group they read, with that slot's descriptor, and we add the
// stages' uncorrectable bits into the entry of the pair they belong to.

`include "cyb_assert.svh"

module cyb_desc_ring
  import cyb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ingress, tick cycle
    input logic  desc_wr_i,
    input desc_t desc_i,
    input logic  abort_i,
    input tag_t  abort_tag_i,
    input logic  end_wr_i,
    input tag_t  end_tag_i,

    // stages
    output ctl_t [NUM_STAGES-1:0]                  stage_ctl_o,
    input  ctl_t [NUM_STAGES-1:0]                  wb_ctl_i,
    input  logic [NUM_STAGES-1:0][CW_PER_TICK-1:0] wb_uncorr_i,
    output logic [RING_DEPTH-1:0]                  aborted_o,
    output logic [RING_DEPTH-1:0]                  live_o,

    // egress
    output ctl_t    egress_ctl_o,
    output status_t egress_status_o
);

  localparam int unsigned CountW = $clog2(CW_PER_TICK + 1);

  typedef logic [CountW-1:0] count_t;

  function automatic count_t count_ones(input logic [CW_PER_TICK-1:0] bits);
    count_t sum;
    sum = '0;
    for (int unsigned i = 0; i < CW_PER_TICK; i++) begin
      sum += count_t'(bits[i]);
    end
    return sum;
  endfunction

  // entries
  ring_entry_t [RING_DEPTH-1:0]                 entry_q;
  logic        [RING_DEPTH-1:0]                 valid_q;
  logic        [RING_DEPTH-1:0]                 aborted_q;
  logic        [RING_DEPTH-1:0]                 live_q;
  logic        [RING_DEPTH-1:0]                 chain_end_q;
  unc_t        [RING_DEPTH-1:0][NUM_STAGES-1:0] uncorr_q;

  desc_t       [RING_DEPTH-1:0]                 stored_desc;

  always_comb begin
    for (int unsigned tag = 0; tag < RING_DEPTH; tag++) begin
      stored_desc[tag].valid       = valid_q[tag];
      stored_desc[tag].aborted     = aborted_q[tag];
      stored_desc[tag].tag         = tag_t'(tag);
      stored_desc[tag].epoch       = entry_q[tag].epoch;
      stored_desc[tag].profile     = entry_q[tag].profile;
      stored_desc[tag].chain_start = entry_q[tag].chain_start;
      stored_desc[tag].chain_next  = entry_q[tag].chain_next;
    end
  end

  // sequencers, one per stage and one for the egress
  logic   [NUM_STAGES-1:0] stage_valid;
  group_t [NUM_STAGES-1:0] stage_group;
  tag_t   [NUM_STAGES-1:0] stage_tag;
  logic                    egress_valid;
  group_t                  egress_group;
  tag_t                    egress_tag;

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_stage
    cyb_sched #(
        .OFFSET(O_STAGE[stage])
    ) u_sched (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_o(stage_valid[stage]),
        .group_o(stage_group[stage]),
        .tag_o  (stage_tag[stage])
    );
  end

  cyb_sched #(
      .OFFSET(LAT_TICKS)
  ) u_egress_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_o(egress_valid),
      .group_o(egress_group),
      .tag_o  (egress_tag)
  );

  // Stage 1 reads row group 0 in the tick that accepts the block and the
  // first filler group in the tick that aborts it, so it takes both from the
  // ingress before the entry is written.
  always_comb begin
    for (int unsigned stage = 0; stage < NUM_STAGES; stage++) begin
      stage_ctl_o[stage]       = '0;
      stage_ctl_o[stage].valid = stage_valid[stage];
      stage_ctl_o[stage].group = stage_group[stage];
      if (stage_valid[stage]) begin
        stage_ctl_o[stage].desc = stored_desc[stage_tag[stage]];
      end
    end

    if (desc_wr_i) stage_ctl_o[0].desc = desc_i;
    if (abort_i) stage_ctl_o[0].desc.aborted = 1'b1;
  end

  // egress
  logic leave;
  logic leave_last;

  assign leave      = egress_valid && valid_q[egress_tag] && !aborted_q[egress_tag];
  assign leave_last = leave && (egress_group == LastGroup);

  always_comb begin
    egress_ctl_o       = '0;
    egress_ctl_o.valid = leave;
    egress_ctl_o.group = egress_group;
    egress_ctl_o.desc  = stored_desc[egress_tag];
  end

  always_comb begin
    egress_status_o             = '0;
    egress_status_o.epoch       = entry_q[egress_tag].epoch;
    egress_status_o.chain_start = entry_q[egress_tag].chain_start;
    egress_status_o.chain_next  = entry_q[egress_tag].chain_next;
    egress_status_o.chain_end   = chain_end_q[egress_tag];
    egress_status_o.uncorr      = uncorr_q[egress_tag];
  end

  // Uncorrectable bits are registered as they arrive and added one tick
  // later. The last count of a pair lands long before its block leaves.
  logic   [NUM_STAGES-1:0] count_en_q;
  tag_t   [NUM_STAGES-1:0] count_tag_q;
  count_t [NUM_STAGES-1:0] count_q;
  logic   [NUM_STAGES-1:0] count_hit;
  unc_t   [NUM_STAGES-1:0] count_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_en_q  <= '0;
      count_tag_q <= '0;
      count_q     <= '0;
    end else begin
      for (int unsigned stage = 0; stage < NUM_STAGES; stage++) begin
        count_en_q[stage] <= wb_ctl_i[stage].valid && wb_ctl_i[stage].desc.valid
            && !wb_ctl_i[stage].desc.profile.bypass && (wb_uncorr_i[stage] != '0);
        count_tag_q[stage] <= wb_ctl_i[stage].desc.tag;
        count_q[stage] <= count_ones(wb_uncorr_i[stage]);
      end
    end
  end

  always_comb begin
    for (int unsigned stage = 0; stage < NUM_STAGES; stage++) begin
      count_hit[stage] = count_en_q[stage] && !aborted_q[count_tag_q[stage]];
      count_sum[stage] = uncorr_q[count_tag_q[stage]][stage] + unc_t'(count_q[stage]);
    end
  end

  // entry updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q     <= '0;
      valid_q     <= '0;
      aborted_q   <= '0;
      live_q      <= '0;
      chain_end_q <= '0;
      uncorr_q    <= '0;
    end else begin
      for (int unsigned tag = 0; tag < RING_DEPTH; tag++) begin
        if (desc_wr_i && (desc_i.tag == tag_t'(tag))) begin
          entry_q[tag].epoch       <= desc_i.epoch;
          entry_q[tag].profile     <= desc_i.profile;
          entry_q[tag].chain_start <= desc_i.chain_start;
          entry_q[tag].chain_next  <= desc_i.chain_next;
          valid_q[tag]             <= 1'b1;
          aborted_q[tag]           <= 1'b0;
          live_q[tag]              <= 1'b1;
          chain_end_q[tag]         <= 1'b0;
          uncorr_q[tag]            <= '0;
        end else begin
          if (abort_i && (abort_tag_i == tag_t'(tag))) begin
            aborted_q[tag] <= 1'b1;
            live_q[tag]    <= 1'b0;
          end
          if (leave_last && (egress_tag == tag_t'(tag))) begin
            live_q[tag] <= 1'b0;
          end
          if (end_wr_i && (end_tag_i == tag_t'(tag))) begin
            chain_end_q[tag] <= 1'b1;
          end
          for (int unsigned stage = 0; stage < NUM_STAGES; stage++) begin
            if (count_hit[stage] && (count_tag_q[stage] == tag_t'(tag))) begin
              uncorr_q[tag][stage] <= count_sum[stage];
            end
          end
        end
      end
    end
  end

  assign aborted_o = aborted_q;
  assign live_o    = live_q;

`ifndef SYNTHESIS
  // ticks since reset, saturating past the last reader's offset
  localparam int unsigned CheckTicksW = $clog2(LAT_TICKS + 2);
  logic [CheckTicksW-1:0] check_ticks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_ticks_q <= '0;
    end else if (check_ticks_q <= CheckTicksW'(LAT_TICKS)) begin
      check_ticks_q <= check_ticks_q + 1'b1;
    end
  end

  // slot and group of a reader that trails stage 1 by the given whole slots
  // and remaining ticks
  function automatic logic [GROUP_W+TAG_W-1:0] expected_read(
      input int unsigned slots, input int unsigned rest, input group_t group, input tag_t tag);
    if (int'(group) >= int'(rest)) begin
      return {group_t'(int'(group) - int'(rest)), tag_t'(int'(tag) - int'(slots))};
    end
    return {group_t'(int'(group) + SLOT_TICKS - int'(rest)), tag_t'(int'(tag) - int'(slots) - 1)};
  endfunction
`endif

  // ingress strobes against stage 1
  `CYB_ASSERT(AcceptAtStage1Start,
              desc_wr_i |-> (stage_group[0] == '0) && (desc_i.tag == stage_tag[0]), clk_i, rst_ni)
  `CYB_ASSERT(AbortInsideStage1Slot,
              abort_i |-> (stage_group[0] != '0) && (abort_tag_i == stage_tag[0]), clk_i, rst_ni)
  `CYB_ASSERT(AbortStoredBlockOnce, abort_i |-> valid_q[abort_tag_i] && !aborted_q[abort_tag_i],
              clk_i, rst_ni)
  `CYB_ASSERT(ChainEndOnStoredBlock, end_wr_i |-> valid_q[end_tag_i] && !aborted_q[end_tag_i],
              clk_i, rst_ni)

  // exactly once: an entry is reused only after its block has left or was
  // aborted, and a block leaves only while it is live
  `CYB_ASSERT(AcceptIntoFreeEntry, desc_wr_i |-> !live_q[desc_i.tag], clk_i, rst_ni)
  `CYB_ASSERT(LeaveWhileLive, leave |-> live_q[egress_tag], clk_i, rst_ni)
  `CYB_ASSERT(AbortedNeverLeaves, egress_ctl_o.valid |-> !egress_ctl_o.desc.aborted, clk_i, rst_ni)
  `CYB_ASSERT(LeaveWholeBlock, (leave && (egress_group != '0)) |-> $past(leave), clk_i, rst_ni)

  // in order: every reader walks the slots exactly as stage 1 does, offset by
  // its schedule constant
  `CYB_ASSERT(Stage1FromReset, stage_valid[0], clk_i, rst_ni)
  for (genvar stage = 1; stage < NUM_STAGES; stage++) begin : g_stage_check
    localparam int unsigned Slots = O_STAGE[stage] / SLOT_TICKS;
    localparam int unsigned Rest = O_STAGE[stage] % SLOT_TICKS;
    `CYB_ASSERT(StageStartsAtOffset,
                stage_valid[stage] == (int'(check_ticks_q) >= int'(O_STAGE[stage])), clk_i, rst_ni)
    `CYB_ASSERT(StageFollowsStage1,
                stage_valid[stage] |-> ({stage_group[stage], stage_tag[stage]} == expected_read(
                    Slots, Rest, stage_group[0], stage_tag[0]
                )),
                clk_i, rst_ni)
  end
  localparam int unsigned EgressSlots = LAT_TICKS / SLOT_TICKS;
  localparam int unsigned EgressRest = LAT_TICKS % SLOT_TICKS;
  `CYB_ASSERT(EgressStartsAtOffset, egress_valid == (int'(check_ticks_q) >= int'(LAT_TICKS)),
              clk_i, rst_ni)
  `CYB_ASSERT(EgressFollowsStage1, egress_valid |-> ({egress_group, egress_tag} == expected_read(
                                   EgressSlots, EgressRest, stage_group[0], stage_tag[0])), clk_i,
              rst_ni)

  // a stage never mixes two descriptors in one pass
  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_pass_check
    `CYB_ASSERT(PassKeepsDescriptor,
                (stage_valid[stage] && (stage_group[stage] != '0)) |-> $stable(
                    {
                      stage_ctl_o[stage].desc.epoch,
                      stage_ctl_o[stage].desc.profile,
                      stage_ctl_o[stage].desc.tag,
                      stage_ctl_o[stage].desc.chain_start
                    }
                ),
                clk_i, rst_ni)
  end

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_count_check
    `CYB_ASSERT(
        CountWhileLive,
        (count_en_q[stage] && !aborted_q[count_tag_q[stage]]) |-> live_q[count_tag_q[stage]], clk_i,
        rst_ni)
  end

  `CYB_COVER(CoverAbort, abort_i, clk_i, rst_ni)
  `CYB_COVER(CoverChainEnd, end_wr_i, clk_i, rst_ni)
  `CYB_COVER(CoverLeave, leave_last, clk_i, rst_ni)

endmodule
