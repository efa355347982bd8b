// Ingress alignment and pipeline advance
//
// We register the pins, classify each taken cycle one cycle later against the
// row group the current slot expects, and register the advance together with
// the row group, so the pipeline sees both in the tick cycle. Every slot
// starts with an accepted block-start. A misplaced block-start aborts its
// slot, which is then completed with filler ticks, and a missing one breaks
// the chain.

`include "cyb_assert.svh"

module cyb_ingress
  import cyb_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic ready_o,

    // framer pins
    input logic                                in_valid_i,
    input logic                                in_block_start_i,
    input llr_t [GROUP_ROWS-1:0][BLK_COLS-1:0] in_llr_i,

    // cyb_ctrl
    input  profile_t    active_i,
    input  epoch_t      epoch_i,
    output sync_event_t event_o,

    // tick cycle outputs
    output logic                                         adv_o,
    output llr_t  [        GROUP_ROWS-1:0][BLK_COLS-1:0] row_llr_o,
    output logic  [$clog2(NUM_GROUPS)-1:0]               row_group_o,
    output logic                                         row_real_o,
    output tag_t                                         row_tag_o,
    output logic                                         desc_wr_o,
    output desc_t                                        desc_o,
    output logic                                         abort_o,
    output logic                                         end_wr_o,
    output tag_t                                         end_tag_o
);

  // The internal reset holds the pin register, so input while ready_o is
  // low never reaches the classifier.
  assign ready_o = rst_ni;

  // pin register
  logic                                pin_valid_q;
  logic                                pin_start_q;
  llr_t [GROUP_ROWS-1:0][BLK_COLS-1:0] pin_llr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_valid_q <= 1'b0;
      pin_start_q <= 1'b0;
    end else begin
      pin_valid_q <= in_valid_i;
      pin_start_q <= in_block_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    pin_llr_q <= in_llr_i;
  end

  // classification
  ingress_state_e state_q;
  ingress_state_e state_d;
  group_t group_q;
  group_t group_d;
  tag_t tag_q;
  tag_t tag_d;
  logic head_q;
  logic head_d;
  logic end_pending_q;
  logic end_pending_d;

  logic last_group;
  logic tick;
  logic real_row;
  logic accept;
  logic abort;
  logic missing;
  logic misplaced;
  logic chain_end;

  assign last_group = (group_q == LastGroup);

  always_comb begin
    state_d   = state_q;
    tick      = 1'b0;
    real_row  = 1'b0;
    accept    = 1'b0;
    abort     = 1'b0;
    missing   = 1'b0;
    misplaced = 1'b0;

    unique case (state_q)
      INGRESS_HUNT: begin
        if (pin_valid_q && pin_start_q) begin
          tick     = 1'b1;
          real_row = 1'b1;
          accept   = 1'b1;
          state_d  = INGRESS_LOCKED;
        end
      end

      INGRESS_LOCKED: begin
        if (pin_valid_q) begin
          tick = 1'b1;
          if (pin_start_q) begin
            misplaced = 1'b1;
            abort     = 1'b1;
            state_d   = last_group ? INGRESS_HUNT : INGRESS_FILL;
          end else begin
            real_row = 1'b1;
            if (last_group) state_d = INGRESS_EXPECT;
          end
        end
      end

      INGRESS_EXPECT: begin
        if (pin_valid_q) begin
          if (pin_start_q) begin
            tick     = 1'b1;
            real_row = 1'b1;
            accept   = 1'b1;
            state_d  = INGRESS_LOCKED;
          end else begin
            missing = 1'b1;
            state_d = INGRESS_HUNT;
          end
        end
      end

      INGRESS_FILL: begin
        if (pin_valid_q) begin
          tick      = 1'b1;
          misplaced = pin_start_q;
          if (last_group) state_d = INGRESS_HUNT;
        end
      end
    endcase
  end

  // slot position and tag
  always_comb begin
    group_d = group_q;
    tag_d   = tag_q;
    if (tick) begin
      if (last_group) begin
        group_d = '0;
        tag_d   = tag_q + tag_t'(1);
      end else begin
        group_d = group_q + group_t'(1);
      end
    end
  end

  // Chain bookkeeping. head_q says that the block of the current slot, or of
  // the last completed one, started its chain. A break marks the last
  // complete block chain_end, which always sits in the slot before tag_q.
  // A missing block-start is no tick, so its mark waits for the next tick.
  always_comb begin
    head_d        = head_q;
    end_pending_d = end_pending_q;
    chain_end     = 1'b0;

    if (accept) head_d = (state_q == INGRESS_HUNT);

    if (missing) end_pending_d = 1'b1;

    if (tick) begin
      chain_end     = end_pending_q || (abort && !head_q);
      end_pending_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= INGRESS_HUNT;
      group_q       <= '0;
      tag_q         <= '0;
      head_q        <= 1'b0;
      end_pending_q <= 1'b0;
    end else begin
      state_q       <= state_d;
      group_q       <= group_d;
      tag_q         <= tag_d;
      head_q        <= head_d;
      end_pending_q <= end_pending_d;
    end
  end

  // tick cycle register
  logic                                       adv_q;
  logic                                       row_real_q;
  group_t                                     row_group_q;
  tag_t                                       row_tag_q;
  logic                                       desc_wr_q;
  logic                                       abort_q;
  logic                                       end_wr_q;
  tag_t                                       end_tag_q;
  sync_event_t                                event_q;
  llr_t        [GROUP_ROWS-1:0][BLK_COLS-1:0] row_llr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adv_q       <= 1'b0;
      row_real_q  <= 1'b0;
      row_group_q <= '0;
      row_tag_q   <= '0;
      desc_wr_q   <= 1'b0;
      abort_q     <= 1'b0;
      end_wr_q    <= 1'b0;
      end_tag_q   <= '0;
      event_q     <= '0;
    end else begin
      adv_q             <= tick;
      row_real_q        <= real_row;
      row_group_q       <= group_q;
      row_tag_q         <= tag_q;
      desc_wr_q         <= accept;
      abort_q           <= abort;
      end_wr_q          <= chain_end;
      end_tag_q         <= tag_q - tag_t'(1);
      event_q.missing   <= missing;
      event_q.misplaced <= misplaced;
    end
  end

  // descriptor snapshot, taken from cyb_ctrl in the decision cycle
  epoch_t   epoch_q;
  profile_t profile_q;
  logic     chain_start_q;
  logic     chain_next_q;

  always_ff @(posedge clk_i) begin
    epoch_q       <= epoch_i;
    profile_q     <= active_i;
    chain_start_q <= (state_q == INGRESS_HUNT);
    chain_next_q  <= (state_q == INGRESS_EXPECT) && head_q;
  end

  always_comb begin
    desc_o             = '0;
    desc_o.valid       = 1'b1;
    desc_o.tag         = row_tag_q;
    desc_o.epoch       = epoch_q;
    desc_o.profile     = profile_q;
    desc_o.chain_start = chain_start_q;
    desc_o.chain_next  = chain_next_q;
  end

  // row group, -32 read as -31
  always_ff @(posedge clk_i) begin
    for (int unsigned row = 0; row < GROUP_ROWS; row++) begin
      for (int unsigned col = 0; col < BLK_COLS; col++) begin
        row_llr_q[row][col] <= llr_sat(pin_llr_q[row][col]);
      end
    end
  end

  assign adv_o       = adv_q;
  assign row_llr_o   = row_llr_q;
  assign row_group_o = row_group_q;
  assign row_real_o  = row_real_q;
  assign row_tag_o   = row_tag_q;
  assign desc_wr_o   = desc_wr_q;
  assign abort_o     = abort_q;
  assign end_wr_o    = end_wr_q;
  assign end_tag_o   = end_tag_q;
  assign event_o     = event_q;

`ifndef SYNTHESIS
  // slot position seen from the tick outputs alone
  group_t check_slot_q;
  tag_t   check_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_slot_q <= '0;
      check_tag_q  <= '0;
    end else if (adv_o) begin
      check_slot_q <= (check_slot_q == LastGroup) ? '0 : check_slot_q + group_t'(1);
      if (check_slot_q == LastGroup) check_tag_q <= check_tag_q + tag_t'(1);
    end
  end
`endif

  // advance handshake
  `CYB_ASSERT(AdvFromTakenCycle, adv_o |-> $past(pin_valid_q), clk_i, rst_ni)
  `CYB_ASSERT(AdvInLockedAndFill,
              $past(pin_valid_q && (state_q == INGRESS_LOCKED || state_q == INGRESS_FILL))
              |-> adv_o, clk_i, rst_ni)
  `CYB_ASSERT(StrobesOnlyInTick, (desc_wr_o || abort_o || end_wr_o) |-> adv_o, clk_i, rst_ni)
  `CYB_ASSERT(RowGroupMatchesSlot, adv_o |-> (row_group_o == check_slot_q), clk_i, rst_ni)
  `CYB_ASSERT(RowTagMatchesSlot, adv_o |-> (row_tag_o == check_tag_q), clk_i, rst_ni)

  // One accepted block per slot of 18 ticks. A new block's storage is
  // written only at its slot start, in a tag that the ring has released. The
  // ring checks the tag, and the storage checks its own buffers against
  // row_tag_o and the ring's live bits.
  `CYB_ASSERT(AcceptAtSlotStart, desc_wr_o |-> (check_slot_q == '0) && row_real_o, clk_i, rst_ni)
  `CYB_ASSERT(SlotStartIsAccepted, (adv_o && check_slot_q == '0) |-> desc_wr_o, clk_i, rst_ni)
  `CYB_ASSERT(AbortIsFiller, abort_o |-> !row_real_o && !desc_wr_o, clk_i, rst_ni)
  `CYB_ASSERT(DescriptorTag, desc_wr_o |-> (desc_o.tag == row_tag_o), clk_i, rst_ni)
  `CYB_ASSERT(ChainEndIsPreviousSlot, end_wr_o |-> (end_tag_o == row_tag_o - tag_t'(1)), clk_i,
              rst_ni)

  // state machine
  `CYB_ASSERT(FillerAfterAbortOnly,
              (adv_o && !row_real_o) |-> (state_q == INGRESS_FILL || state_q == INGRESS_HUNT),
              clk_i, rst_ni)
  `CYB_ASSERT(GroupInRange, group_q <= LastGroup, clk_i, rst_ni)
  `CYB_ASSERT(GroupZeroBetweenBlocks,
              (state_q == INGRESS_HUNT || state_q == INGRESS_EXPECT) |-> (group_q == '0), clk_i,
              rst_ni)
  `CYB_ASSERT(GroupInsideBlock,
              (state_q == INGRESS_LOCKED || state_q == INGRESS_FILL) |-> (group_q != '0), clk_i,
              rst_ni)
  `CYB_ASSERT(OneEventAtATime, !(event_o.missing && event_o.misplaced), clk_i, rst_ni)
  `CYB_ASSERT(PendingEndOnlyInHunt, end_pending_q |-> (state_q == INGRESS_HUNT), clk_i, rst_ni)
  `CYB_ASSERT(OneChainEndPerTick, !(end_pending_q && abort), clk_i, rst_ni)

endmodule
