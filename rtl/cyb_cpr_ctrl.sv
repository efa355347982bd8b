// APB4 register block of the carrier recovery
//
// Software writes the shadow settings, and COMMIT copies them to the active
// set and advances the epoch. The frame unit takes the active set at each
// accepted frame start, which clears PENDING. The reports of every advance
// drive thirteen 48-bit counters, read through a latch loaded by the
// low-word read, and five sticky interrupt causes.

`include "cyb_assert.svh"

module cyb_cpr_ctrl
  import cyb_cpr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic [  APB_AW-1:0] paddr_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [  APB_DW-1:0] pwdata_i,
    input  logic [APB_DW/8-1:0] pstrb_i,
    input  logic [  APB_PW-1:0] pprot_i,
    output logic [  APB_DW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    // settings for the frame unit
    output settings_t active_o,
    output epoch_t    epoch_o,
    input  logic      take_i,

    // datapath reports
    input logic                        report_valid_i,
    input frame_report_t               frame_report_i,
    input det_report_t   [NUM_POL-1:0] det_report_i,

    output logic irq_o
);

  // register fields
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned CAPS_FIELD_W = 8;
  localparam int unsigned CAPS_LANES_LSB = 0;
  localparam int unsigned CAPS_SUB_LSB = 8;
  localparam int unsigned CAPS_PHASES_LSB = 16;
  localparam int unsigned CAPS_QUEUE_LSB = 24;
  localparam int unsigned SCHED_LAT_TICKS_LSB = 0;
  localparam int unsigned SCHED_DET_TICKS_LSB = 8;
  localparam int unsigned EST_K_LSB = 0;
  localparam int unsigned EST_PSEL_LSB = 4;
  localparam int unsigned EST_V_LSB = 8;
  localparam int unsigned EST_T_LSB = 12;
  localparam int unsigned PSEL_W = $bits(psel_e);
  localparam int unsigned K_W = $bits(k_t);
  localparam int unsigned CTRL_CORR_EN_BIT = 0;
  localparam int unsigned CTRL_BYPASS_BIT = 1;
  localparam int unsigned COMMIT_BIT = 0;
  localparam int unsigned CNT_CLEAR_BIT = 0;
  localparam int unsigned STATUS_PENDING_BIT = 0;
  localparam int unsigned STATUS_FRAMED_BIT = 1;
  localparam int unsigned STATUS_LOCK_LSB = 2;

  // counter split: the low part takes the increment, the upper part a carry
  localparam int unsigned CNT_LOW_W = 16;
  localparam int unsigned CNT_UPPER_W = CNT_W - CNT_LOW_W;
  localparam int unsigned CNT_STEP = 8;
  localparam int unsigned CNT_HI_OFFSET = 4;

  typedef logic [APB_DW-1:0] word_t;

  function automatic word_t est_word(input k_t k, input psel_e psel, input vote_t v,
                                     input vote_t t);
    word_t word;
    word = '0;
    word[EST_K_LSB+:K_W] = k;
    word[EST_PSEL_LSB+:PSEL_W] = psel;
    word[EST_V_LSB+:VOTE_W] = v;
    word[EST_T_LSB+:VOTE_W] = t;
    return word;
  endfunction

  function automatic word_t ctrl_word(input logic corr_en, input logic bypass);
    word_t word;
    word = '0;
    word[CTRL_CORR_EN_BIT] = corr_en;
    word[CTRL_BYPASS_BIT] = bypass;
    return word;
  endfunction

  // state
  settings_t shadow_d;
  settings_t shadow_q;
  settings_t active_d;
  settings_t active_q;
  epoch_t epoch_d;
  epoch_t epoch_q;
  logic pending_d;
  logic pending_q;
  logic framed_q;
  logic [NUM_POL-1:0] lock_q;
  logic [NUM_IRQ-1:0] irq_status_d;
  logic [NUM_IRQ-1:0] irq_status_q;
  logic [NUM_IRQ-1:0] irq_enable_d;
  logic [NUM_IRQ-1:0] irq_enable_q;

  logic [CNT_W-1:0] count_value[NUM_COUNTERS];
  logic [CNT_HI_W-1:0] latch_value[NUM_COUNTERS];

  // APB phases
  logic access;
  logic write_access;
  logic read_access;

  assign access = psel_i & penable_i;
  assign write_access = access & pwrite_i;
  assign read_access = access & ~pwrite_i;

  // byte strobes
  word_t strobe_mask;
  word_t write_bits;

  always_comb begin
    for (int b = 0; b < APB_DW / BYTE_W; b++) begin
      strobe_mask[BYTE_W*b+:BYTE_W] = {BYTE_W{pstrb_i[b]}};
    end
  end

  assign write_bits = pwdata_i & strobe_mask;

  // Value checks take the merged fields of each register straight from the
  // shadow set, off the read mux, because they drive pslverr_o in the same
  // cycle.
  vote_t v_merged;
  vote_t t_merged;
  frame_len_t f_merged;
  seed_t seed_x_merged;
  seed_t seed_y_merged;
  logic est_legal;
  logic frame_legal;
  logic seed_x_legal;
  logic seed_y_legal;

  assign v_merged = (shadow_q.v & ~strobe_mask[EST_V_LSB+:VOTE_W]) | write_bits[EST_V_LSB+:VOTE_W];
  assign t_merged = (shadow_q.t & ~strobe_mask[EST_T_LSB+:VOTE_W]) | write_bits[EST_T_LSB+:VOTE_W];
  assign f_merged = (shadow_q.f & ~strobe_mask[FRAME_W-1:0]) | write_bits[FRAME_W-1:0];
  assign seed_x_merged = (shadow_q.seed_x & ~strobe_mask[SEED_W-1:0]) | write_bits[SEED_W-1:0];
  assign seed_y_merged = (shadow_q.seed_y & ~strobe_mask[SEED_W-1:0]) | write_bits[SEED_W-1:0];

  assign est_legal = votes_legal(v_merged, t_merged);
  assign frame_legal = f_merged != '0;
  assign seed_x_legal = seed_x_merged != '0;
  assign seed_y_legal = seed_y_merged != '0;

  // The address is decoded from a copy taken one cycle earlier, which APB
  // keeps equal to paddr_i in every access phase, so the decode is off the
  // paths from the APB inputs to prdata_o and pslverr_o. The copy has no
  // reset because it must follow the bus through reset: an access phase that
  // waits out a reset completes in the first cycle after it.
  logic [APB_AW-1:0] addr_q;

  always_ff @(posedge clk_i) begin
    addr_q <= paddr_i;
  end

  // counter decode
  logic [NUM_COUNTERS-1:0] cnt_lo_sel;
  logic [NUM_COUNTERS-1:0] cnt_hi_sel;
  word_t cnt_read_word;

  always_comb begin
    cnt_read_word = '0;
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      cnt_lo_sel[k] = (addr_q == ADDR_CNT_BASE + APB_AW'(CNT_STEP * k));
      cnt_hi_sel[k] = (addr_q == ADDR_CNT_BASE + APB_AW'(CNT_STEP * k + CNT_HI_OFFSET));
      if (cnt_lo_sel[k]) cnt_read_word |= count_value[k][APB_DW-1:0];
      if (cnt_hi_sel[k]) cnt_read_word |= APB_DW'(latch_value[k]);
    end
  end

  // address decode and read mux
  logic  reg_mapped;
  logic  reg_writable;
  logic  write_legal;
  word_t read_word;
  logic  sel_est;
  logic  sel_frame;
  logic  sel_seed_x;
  logic  sel_seed_y;
  logic  sel_ctrl;
  logic  sel_commit;
  logic  sel_irq_status;
  logic  sel_irq_enable;
  logic  sel_cnt_clear;

  always_comb begin
    reg_mapped = 1'b1;
    reg_writable = 1'b0;
    write_legal = 1'b1;
    read_word = '0;
    sel_est = 1'b0;
    sel_frame = 1'b0;
    sel_seed_x = 1'b0;
    sel_seed_y = 1'b0;
    sel_ctrl = 1'b0;
    sel_commit = 1'b0;
    sel_irq_status = 1'b0;
    sel_irq_enable = 1'b0;
    sel_cnt_clear = 1'b0;

    case (addr_q)
      ADDR_ID: read_word = CPR_ID;
      ADDR_CAPS: begin
        read_word[CAPS_LANES_LSB+:CAPS_FIELD_W]  = CAPS_FIELD_W'(LANES);
        read_word[CAPS_SUB_LSB+:CAPS_FIELD_W]    = CAPS_FIELD_W'(SUB);
        read_word[CAPS_PHASES_LSB+:CAPS_FIELD_W] = CAPS_FIELD_W'(PHASES);
        read_word[CAPS_QUEUE_LSB+:CAPS_FIELD_W]  = CAPS_FIELD_W'(QUEUE_DEPTH);
      end
      ADDR_SCHED: begin
        read_word[SCHED_LAT_TICKS_LSB+:CAPS_FIELD_W] = CAPS_FIELD_W'(LAT_TICKS);
        read_word[SCHED_DET_TICKS_LSB+:CAPS_FIELD_W] = CAPS_FIELD_W'(DET_TICKS);
      end
      ADDR_EST: begin
        sel_est = 1'b1;
        reg_writable = 1'b1;
        write_legal = est_legal;
        read_word = est_word(shadow_q.k, shadow_q.psel, shadow_q.v, shadow_q.t);
      end
      ADDR_FRAME: begin
        sel_frame = 1'b1;
        reg_writable = 1'b1;
        write_legal = frame_legal;
        read_word[FRAME_W-1:0] = shadow_q.f;
      end
      ADDR_SEED_X: begin
        sel_seed_x = 1'b1;
        reg_writable = 1'b1;
        write_legal = seed_x_legal;
        read_word[SEED_W-1:0] = shadow_q.seed_x;
      end
      ADDR_SEED_Y: begin
        sel_seed_y = 1'b1;
        reg_writable = 1'b1;
        write_legal = seed_y_legal;
        read_word[SEED_W-1:0] = shadow_q.seed_y;
      end
      ADDR_CTRL: begin
        sel_ctrl = 1'b1;
        reg_writable = 1'b1;
        read_word = ctrl_word(shadow_q.corr_en, shadow_q.bypass);
      end
      ADDR_COMMIT: begin
        sel_commit   = 1'b1;
        reg_writable = 1'b1;
      end
      ADDR_EPOCH: read_word[EPOCH_W-1:0] = epoch_q;
      ADDR_STATUS: begin
        read_word[STATUS_PENDING_BIT] = pending_q;
        read_word[STATUS_FRAMED_BIT] = framed_q;
        read_word[STATUS_LOCK_LSB+:NUM_POL] = lock_q;
      end
      ADDR_ACT_EST: read_word = est_word(active_q.k, active_q.psel, active_q.v, active_q.t);
      ADDR_ACT_FRAME: read_word[FRAME_W-1:0] = active_q.f;
      ADDR_ACT_SEED_X: read_word[SEED_W-1:0] = active_q.seed_x;
      ADDR_ACT_SEED_Y: read_word[SEED_W-1:0] = active_q.seed_y;
      ADDR_ACT_CTRL: read_word = ctrl_word(active_q.corr_en, active_q.bypass);
      ADDR_IRQ_STATUS: begin
        sel_irq_status = 1'b1;
        reg_writable = 1'b1;
        read_word[NUM_IRQ-1:0] = irq_status_q;
      end
      ADDR_IRQ_ENABLE: begin
        sel_irq_enable = 1'b1;
        reg_writable = 1'b1;
        read_word[NUM_IRQ-1:0] = irq_enable_q;
      end
      ADDR_CNT_CLEAR: begin
        sel_cnt_clear = 1'b1;
        reg_writable  = 1'b1;
      end
      default: begin
        reg_mapped = |{cnt_lo_sel, cnt_hi_sel};
        read_word  = cnt_read_word;
      end
    endcase
  end

  // transfer outcome
  //
  // Each write enable comes from its own select and check rather than from
  // the combined error, which keeps the decode in front of the flops short.
  logic slave_error;
  logic write_est;
  logic write_frame;
  logic write_seed_x;
  logic write_seed_y;
  logic write_ctrl;
  logic write_irq_enable;
  logic commit;
  logic cnt_clear;
  logic [NUM_IRQ-1:0] irq_clear;

  assign slave_error = access & (~reg_mapped | (pwrite_i & (~reg_writable | ~write_legal)));
  assign write_est = write_access & sel_est & est_legal;
  assign write_frame = write_access & sel_frame & frame_legal;
  assign write_seed_x = write_access & sel_seed_x & seed_x_legal;
  assign write_seed_y = write_access & sel_seed_y & seed_y_legal;
  assign write_ctrl = write_access & sel_ctrl;
  assign write_irq_enable = write_access & sel_irq_enable;
  assign commit = write_access & sel_commit & write_bits[COMMIT_BIT];
  assign cnt_clear = write_access & sel_cnt_clear & write_bits[CNT_CLEAR_BIT];
  assign irq_clear = (write_access & sel_irq_status) ? write_bits[NUM_IRQ-1:0] : '0;

  assign pready_o = rst_ni;
  assign pslverr_o = rst_ni & slave_error;
  assign prdata_o = read_access ? read_word : '0;

  // addressed register with the strobed bytes replaced
  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved bits of the merged word are dropped.
  word_t write_value;
  /* verilator lint_on UNUSEDSIGNAL */

  assign write_value = (read_word & ~strobe_mask) | write_bits;

  // shadow set
  always_comb begin
    shadow_d = shadow_q;
    if (write_est) begin
      shadow_d.k = write_value[EST_K_LSB+:K_W];
      shadow_d.psel = psel_e'(write_value[EST_PSEL_LSB+:PSEL_W]);
      shadow_d.v = write_value[EST_V_LSB+:VOTE_W];
      shadow_d.t = write_value[EST_T_LSB+:VOTE_W];
    end
    if (write_frame) shadow_d.f = write_value[FRAME_W-1:0];
    if (write_seed_x) shadow_d.seed_x = write_value[SEED_W-1:0];
    if (write_seed_y) shadow_d.seed_y = write_value[SEED_W-1:0];
    if (write_ctrl) begin
      shadow_d.corr_en = write_value[CTRL_CORR_EN_BIT];
      shadow_d.bypass  = write_value[CTRL_BYPASS_BIT];
    end
  end

  // active set, epoch and pending commit
  epoch_t epoch_next;

  assign active_d = commit ? shadow_q : active_q;
  assign epoch_next = epoch_q + 1'b1;
  assign epoch_d = commit ? epoch_next : epoch_q;

  // A COMMIT in the cycle of a take is too late for that frame start, so it
  // keeps PENDING set.
  assign pending_d = commit | (pending_q & ~take_i);

  // interrupt
  logic [NUM_IRQ-1:0] irq_set;

  always_comb begin
    irq_set = '0;
    if (report_valid_i) begin
      irq_set[IRQ_SLIP_X]  = det_report_i[POL_X].slip;
      irq_set[IRQ_SLIP_Y]  = det_report_i[POL_Y].slip;
      irq_set[IRQ_LOSS_X]  = det_report_i[POL_X].loss;
      irq_set[IRQ_LOSS_Y]  = det_report_i[POL_Y].loss;
      irq_set[IRQ_FRAMING] = frame_report_i.missing | frame_report_i.unexpected;
    end
  end

  // A cause set in the same cycle as its W1C stays set, so no event is lost.
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
  assign irq_enable_d = write_irq_enable ? write_value[NUM_IRQ-1:0] : irq_enable_q;

  assign irq_o = |(irq_status_q & irq_enable_q);

  // Status bits follow the datapath registers in every cycle, also between
  // advances, so a datapath reset shows as 0 in the next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= SETTINGS_RESET;
      active_q <= SETTINGS_RESET;
      epoch_q <= '0;
      pending_q <= 1'b0;
      framed_q <= 1'b0;
      lock_q <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      shadow_q  <= shadow_d;
      active_q  <= active_d;
      epoch_q   <= epoch_d;
      pending_q <= pending_d;
      framed_q  <= frame_report_i.framed;
      for (int p = 0; p < NUM_POL; p++) lock_q[p] <= det_report_i[p].lock;
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
    end
  end

  assign active_o = active_q;
  assign epoch_o  = epoch_q;

  // counter increments
  logic [PILOT_COUNT_W-1:0] cnt_increment[NUM_COUNTERS];

  always_comb begin
    for (int k = 0; k < NUM_COUNTERS; k++) cnt_increment[k] = '0;
    if (report_valid_i) begin
      cnt_increment[CNT_SLIP_X] = PILOT_COUNT_W'(det_report_i[POL_X].slip);
      cnt_increment[CNT_SLIP_Y] = PILOT_COUNT_W'(det_report_i[POL_Y].slip);
      cnt_increment[CNT_ACQ_X] = PILOT_COUNT_W'(det_report_i[POL_X].acq);
      cnt_increment[CNT_ACQ_Y] = PILOT_COUNT_W'(det_report_i[POL_Y].acq);
      cnt_increment[CNT_LOSS_X] = PILOT_COUNT_W'(det_report_i[POL_X].loss);
      cnt_increment[CNT_LOSS_Y] = PILOT_COUNT_W'(det_report_i[POL_Y].loss);
      cnt_increment[CNT_PILOT_X] = det_report_i[POL_X].pilots;
      cnt_increment[CNT_PILOT_Y] = det_report_i[POL_Y].pilots;
      cnt_increment[CNT_MISM_X] = det_report_i[POL_X].mismatches;
      cnt_increment[CNT_MISM_Y] = det_report_i[POL_Y].mismatches;
      cnt_increment[CNT_FRAMES] = PILOT_COUNT_W'(frame_report_i.accepted);
      cnt_increment[CNT_MISSING] = PILOT_COUNT_W'(frame_report_i.missing);
      cnt_increment[CNT_UNEXPECTED] = PILOT_COUNT_W'(frame_report_i.unexpected);
    end
  end

  // counters and high-word latches
  //
  // The increment is added to the low 16 bits only, and their carry waits in
  // a flop until the next edge adds it to the upper part. The count as read
  // adds the pending carry from registers, so a read in the next cycle sees
  // the whole increment. This keeps the input path to a 16-bit add.
  for (genvar k = 0; k < NUM_COUNTERS; k++) begin : gen_counter
    logic [CNT_LOW_W-1:0] low_d;
    logic [CNT_LOW_W-1:0] low_q;
    logic carry_d;
    logic carry_q;
    logic [CNT_UPPER_W-1:0] upper_d;
    logic [CNT_UPPER_W-1:0] upper_q;
    logic [CNT_UPPER_W-1:0] upper;
    logic [CNT_HI_W-1:0] latch_d;
    logic [CNT_HI_W-1:0] latch_q;

    assign upper = upper_q + CNT_UPPER_W'(carry_q);

    always_comb begin
      if (cnt_clear) begin
        low_d   = CNT_LOW_W'(cnt_increment[k]);
        carry_d = 1'b0;
        upper_d = '0;
      end else begin
        {carry_d, low_d} = {1'b0, low_q} + (CNT_LOW_W + 1)'(cnt_increment[k]);
        upper_d = upper;
      end
    end

    always_comb begin
      latch_d = latch_q;
      if (cnt_clear) begin
        latch_d = '0;
      end else if (read_access && cnt_lo_sel[k]) begin
        latch_d = upper[CNT_UPPER_W-1-:CNT_HI_W];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        low_q   <= '0;
        carry_q <= 1'b0;
        upper_q <= '0;
        latch_q <= '0;
      end else begin
        low_q   <= low_d;
        carry_q <= carry_d;
        upper_q <= upper_d;
        latch_q <= latch_d;
      end
    end

    assign count_value[k] = {upper, low_q};
    assign latch_value[k] = latch_q;
  end

  // The protection attribute plays no part here.
  logic unused_inputs;
  assign unused_inputs = ^pprot_i;

  // Properties that look a cycle ahead also require the reset released in
  // the cycle they start from. The disable condition takes the current reset
  // value, so an attempt started at the release edge would otherwise judge a
  // cycle that the flops spent in reset.

  // APB handshake
  `CYB_ASSERT(ApbEnableSelected, penable_i |-> psel_i, clk_i, rst_ni)
  `CYB_ASSERT(ApbSetupThenAccess, (rst_ni && psel_i && !penable_i) |=> (psel_i && penable_i),
              clk_i, rst_ni)
  `CYB_ASSERT(ApbAccessEnds, (rst_ni && psel_i && penable_i) |=> !penable_i, clk_i, rst_ni)
`ifndef SYNTHESIS
  // Copies of the request from the previous cycle, compared in the access
  // phase. Write data and strobes matter only in a write.
  logic                request_write_q;
  logic [  APB_DW-1:0] request_wdata_q;
  logic [APB_DW/8-1:0] request_strb_q;

  always_ff @(posedge clk_i) begin
    request_write_q <= pwrite_i;
    request_wdata_q <= pwdata_i;
    request_strb_q  <= pstrb_i;
  end

  `CYB_ASSERT(
      ApbRequestStable,
      (psel_i && penable_i) |-> (pwrite_i == request_write_q && (!pwrite_i || (pwdata_i == request_wdata_q && pstrb_i == request_strb_q))),
      clk_i, rst_ni)
`endif
  `CYB_ASSERT(ApbControlKnown, !$isunknown({psel_i, penable_i}), clk_i, rst_ni)
  `CYB_ASSERT(ApbRequestKnown, psel_i |-> !$isunknown({paddr_i, pwrite_i}), clk_i, rst_ni)
  `CYB_ASSERT(ApbAddressCopied, (psel_i && penable_i) |-> (addr_q == paddr_i), clk_i, rst_ni)
  `CYB_ASSERT(ApbErrorInAccess, pslverr_o |-> (psel_i && penable_i), clk_i, rst_ni)
  `CYB_ASSERT(ApbReadyOutsideReset, rst_ni |-> pready_o, clk_i, rst_ni)

  // settings, epoch and commit
  `CYB_ASSERT(ShadowLegal, settings_legal(shadow_q), clk_i, rst_ni)
  `CYB_ASSERT(ActiveLegal, settings_legal(active_q), clk_i, rst_ni)
  `CYB_ASSERT(CommitAdvancesEpoch, (rst_ni && commit) |=> (epoch_q == $past(epoch_q) + 1'b1),
              clk_i, rst_ni)
  `CYB_ASSERT(ActiveChangesOnCommit, (rst_ni && !commit) |=> $stable(active_q), clk_i, rst_ni)
  `CYB_ASSERT(CommitSetsPending, (rst_ni && commit) |=> pending_q, clk_i, rst_ni)
  `CYB_ASSERT(TakeClearsPending, (rst_ni && take_i && !commit) |=> !pending_q, clk_i, rst_ni)
  `CYB_ASSERT(FailedWriteNoEffect, (rst_ni && slave_error) |=> ($stable(shadow_q) && $stable
                                   (irq_enable_q)), clk_i, rst_ni)

  // reports, interrupt and counters
  `CYB_ASSERT(ReportInputsKnown, !$isunknown({report_valid_i, take_i}), clk_i, rst_ni)
  `CYB_ASSERT(FrameEventsExclusive,
              report_valid_i |-> $onehot0({frame_report_i.accepted, frame_report_i.missing,
                                           frame_report_i.unexpected}), clk_i, rst_ni)
  `CYB_ASSERT(DecisionsExclusive,
              report_valid_i |-> ($onehot0
              ({det_report_i[POL_X].slip, det_report_i[POL_X].acq, det_report_i[POL_X].loss})
              && $onehot0
              ({det_report_i[POL_Y].slip, det_report_i[POL_Y].acq, det_report_i[POL_Y].loss})),
              clk_i, rst_ni)
  `CYB_ASSERT(
      PilotCountsBounded,
      report_valid_i |-> (det_report_i[POL_X].pilots <= PILOT_COUNT_W'(PILOT_SLOTS) && det_report_i[POL_Y].pilots <= PILOT_COUNT_W'(PILOT_SLOTS) && det_report_i[POL_X].mismatches <= det_report_i[POL_X].pilots && det_report_i[POL_Y].mismatches <= det_report_i[POL_Y].pilots),
      clk_i, rst_ni)
  `CYB_ASSERT(IrqSetIsKept, (rst_ni && irq_set != '0) |=> ((irq_status_q & $past(irq_set)) == $past
                            (irq_set)), clk_i, rst_ni)
  `CYB_ASSERT(IrqKnown, !$isunknown(irq_o), clk_i, rst_ni)
  `CYB_ASSERT(CntClearKeepsIncrement,
              (rst_ni && cnt_clear) |=> (count_value[CNT_FRAMES] == CNT_W'($past
              (report_valid_i && frame_report_i.accepted))), clk_i, rst_ni)

  // requests that meet
  `CYB_COVER(CommitMeetsTake, commit && take_i, clk_i, rst_ni)
  `CYB_COVER(ClearMeetsIncrement, cnt_clear && report_valid_i, clk_i, rst_ni)
  `CYB_COVER(LowReadMeetsIncrement, read_access && (cnt_lo_sel != '0) && report_valid_i, clk_i,
             rst_ni)
  `CYB_COVER(ClearMeetsCause, (irq_clear & irq_set) != '0, clk_i, rst_ni)

endmodule
