// APB4 register block
//
// Software writes a shadow profile, and COMMIT copies it to the active set,
// which the ingress samples, and advances the epoch. Status words and ingress
// events drive eleven 48-bit counters, whose high words are read through a
// latch loaded by the low-word read, and two sticky interrupt causes. Every
// transfer completes without wait states, and read data is a plain mux of
// the registers, so a read sees the state of its own access phase.

`include "cyb_assert.svh"

module cyb_ctrl
  import cyb_pkg::*;
#(
    parameter int unsigned TP_LANES = TP_MAX
) (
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

    // profile sampled by the ingress
    output profile_t active_o,
    output epoch_t   epoch_o,

    // datapath events
    input logic        status_valid_i,
    input status_t     status_i,
    input sync_event_t event_i,

    output logic irq_o
);

  // register fields
  localparam int unsigned SOFT_TP_LSB = 0;
  localparam int unsigned SOFT_ALPHA_LSB = 8;
  localparam int unsigned SOFT_BETA_LSB = 16;
  localparam int unsigned HARD_EN_LSB = 0;
  localparam int unsigned HARD_ANCHOR_LSB = 2;
  localparam int unsigned BYPASS_BIT = 0;
  localparam int unsigned CAPS_FIELD_W = 8;
  localparam int unsigned CAPS_TP_LANES_LSB = 0;
  localparam int unsigned CAPS_L_SOFT_LSB = 8;
  localparam int unsigned CAPS_L_HARD_LSB = 16;
  localparam int unsigned SCHED_LAT_TICKS_LSB = 0;
  localparam int unsigned SCHED_FLUSH_BLOCKS_LSB = 8;
  localparam int unsigned COMMIT_BIT = 0;
  localparam int unsigned CNT_CLEAR_BIT = 0;
  localparam int unsigned STAGE_W = 3;
  localparam int unsigned IRQ_CFG_STAGE_LSB = 0;
  localparam int unsigned IRQ_CFG_THRESHOLD_LSB = 8;

  // counter split: the low part takes the increment, the upper part a carry
  localparam int unsigned CNT_LOW_W = CORR_W;
  localparam int unsigned CNT_UPPER_W = COUNT_W - CNT_LOW_W;
  localparam int unsigned CNT_HI_W = COUNT_W - APB_DW;

  localparam logic [STAGE_W-1:0] IRQ_STAGE_DEFAULT = STAGE_W'(1);
  localparam unc_t IRQ_THRESHOLD_DEFAULT = '0;
  localparam profile_t PROFILE_DEFAULT = profile_default(TP_LANES);

  // counter addresses in counter_e order
  localparam reg_addr_e CNT_LO_ADDR[NUM_COUNTERS] = '{
      REG_CNT_UNC1_LO,
      REG_CNT_UNC2_LO,
      REG_CNT_UNC3_LO,
      REG_CNT_UNC4_LO,
      REG_CNT_UNC5_LO,
      REG_CNT_ONES_LO,
      REG_CNT_ZEROS_LO,
      REG_CNT_BLOCK_LO,
      REG_CNT_FLAG_LO,
      REG_CNT_MISS_LO,
      REG_CNT_MISP_LO
  };
  localparam reg_addr_e CNT_HI_ADDR[NUM_COUNTERS] = '{
      REG_CNT_UNC1_HI,
      REG_CNT_UNC2_HI,
      REG_CNT_UNC3_HI,
      REG_CNT_UNC4_HI,
      REG_CNT_UNC5_HI,
      REG_CNT_ONES_HI,
      REG_CNT_ZEROS_HI,
      REG_CNT_BLOCK_HI,
      REG_CNT_FLAG_HI,
      REG_CNT_MISS_HI,
      REG_CNT_MISP_HI
  };

  typedef logic [APB_DW-1:0] word_t;

  function automatic word_t soft_word(input soft_cfg_t cfg);
    word_t word;
    word = '0;
    word[SOFT_TP_LSB+:TP_W] = cfg.tp;
    word[SOFT_ALPHA_LSB+:ALPHA_W] = cfg.alpha;
    word[SOFT_BETA_LSB+:BETA_W] = cfg.beta;
    return word;
  endfunction

  function automatic logic tp_legal(input tp_t tp);
    return (tp != '0) && (tp <= tp_t'(TP_LANES));
  endfunction

  function automatic logic stage_legal(input logic [STAGE_W-1:0] stage);
    return (stage != '0) && (stage <= STAGE_W'(NUM_STAGES));
  endfunction

  // state
  profile_t shadow_d;
  profile_t shadow_q;
  profile_t active_d;
  profile_t active_q;
  epoch_t epoch_d;
  epoch_t epoch_q;
  logic [IRQ_NUM-1:0] irq_status_d;
  logic [IRQ_NUM-1:0] irq_status_q;
  logic [IRQ_NUM-1:0] irq_enable_d;
  logic [IRQ_NUM-1:0] irq_enable_q;
  logic [STAGE_W-1:0] irq_stage_d;
  logic [STAGE_W-1:0] irq_stage_q;
  unc_t irq_threshold_d;
  unc_t irq_threshold_q;

  logic [COUNT_W-1:0] count_value[NUM_COUNTERS];
  logic [CNT_HI_W-1:0] latch_value[NUM_COUNTERS];

  // APB phases
  logic access;
  logic write_access;
  logic read_access;

  assign access = psel_i & penable_i;
  assign write_access = access & pwrite_i;
  assign read_access = access & ~pwrite_i;

  // byte strobes
  localparam int unsigned BYTE_W = 8;

  word_t strobe_mask;
  word_t write_bits;

  always_comb begin
    for (int b = 0; b < APB_DW / BYTE_W; b++) begin
      strobe_mask[BYTE_W*b+:BYTE_W] = {BYTE_W{pstrb_i[b]}};
    end
  end

  assign write_bits = pwdata_i & strobe_mask;

  // Value checks use the merged field of each register directly, off the
  // read mux, because they drive pslverr_o in the same cycle.
  tp_t soft_tp_merged[NUM_SOFT];
  logic [NUM_SOFT-1:0] soft_legal;
  logic [STAGE_W-1:0] irq_stage_merged;
  logic irq_cfg_legal;
  word_t irq_cfg_word;

  always_comb begin
    for (int s = 0; s < NUM_SOFT; s++) begin
      soft_tp_merged[s] = (shadow_q.soft_stage[s].tp & ~strobe_mask[SOFT_TP_LSB+:TP_W])
          | write_bits[SOFT_TP_LSB+:TP_W];
      soft_legal[s] = tp_legal(soft_tp_merged[s]);
    end
  end

  assign irq_stage_merged = (irq_stage_q & ~strobe_mask[IRQ_CFG_STAGE_LSB+:STAGE_W])
      | write_bits[IRQ_CFG_STAGE_LSB+:STAGE_W];
  assign irq_cfg_legal = stage_legal(irq_stage_merged);

  always_comb begin
    irq_cfg_word = '0;
    irq_cfg_word[IRQ_CFG_STAGE_LSB+:STAGE_W] = irq_stage_q;
    irq_cfg_word[IRQ_CFG_THRESHOLD_LSB+:UNC_W] = irq_threshold_q;
  end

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
      cnt_lo_sel[k] = (addr_q == CNT_LO_ADDR[k]);
      cnt_hi_sel[k] = (addr_q == CNT_HI_ADDR[k]);
      if (cnt_lo_sel[k]) cnt_read_word |= count_value[k][APB_DW-1:0];
      if (cnt_hi_sel[k]) cnt_read_word |= APB_DW'(latch_value[k]);
    end
  end

  // address decode and read mux
  logic reg_mapped;
  logic reg_writable;
  logic write_legal;
  word_t read_word;
  logic [NUM_SOFT-1:0] sel_soft;
  logic sel_hard;
  logic sel_bypass;
  logic sel_commit;
  logic sel_irq_status;
  logic sel_irq_enable;
  logic sel_irq_cfg;
  logic sel_cnt_clear;

  always_comb begin
    reg_mapped = 1'b1;
    reg_writable = 1'b0;
    write_legal = 1'b1;
    read_word = '0;
    sel_soft = '0;
    sel_hard = 1'b0;
    sel_bypass = 1'b0;
    sel_commit = 1'b0;
    sel_irq_status = 1'b0;
    sel_irq_enable = 1'b0;
    sel_irq_cfg = 1'b0;
    sel_cnt_clear = 1'b0;

    case (addr_q)
      REG_ID: read_word = CYB_ID;
      REG_CAPS: begin
        read_word[CAPS_TP_LANES_LSB+:CAPS_FIELD_W] = CAPS_FIELD_W'(TP_LANES);
        read_word[CAPS_L_SOFT_LSB+:CAPS_FIELD_W]   = CAPS_FIELD_W'(L_SOFT);
        read_word[CAPS_L_HARD_LSB+:CAPS_FIELD_W]   = CAPS_FIELD_W'(L_HARD);
      end
      REG_SCHED: begin
        read_word[SCHED_LAT_TICKS_LSB+:CAPS_FIELD_W] = CAPS_FIELD_W'(LAT_TICKS);
        read_word[SCHED_FLUSH_BLOCKS_LSB+:CAPS_FIELD_W] = CAPS_FIELD_W'(FLUSH_BLOCKS);
      end
      REG_SOFT1: begin
        sel_soft[0] = 1'b1;
        reg_writable = 1'b1;
        write_legal = soft_legal[0];
        read_word = soft_word(shadow_q.soft_stage[0]);
      end
      REG_SOFT2: begin
        sel_soft[1] = 1'b1;
        reg_writable = 1'b1;
        write_legal = soft_legal[1];
        read_word = soft_word(shadow_q.soft_stage[1]);
      end
      REG_SOFT3: begin
        sel_soft[2] = 1'b1;
        reg_writable = 1'b1;
        write_legal = soft_legal[2];
        read_word = soft_word(shadow_q.soft_stage[2]);
      end
      REG_HARD: begin
        sel_hard = 1'b1;
        reg_writable = 1'b1;
        read_word[HARD_EN_LSB+:NUM_HARD] = shadow_q.hard_en;
        read_word[HARD_ANCHOR_LSB+:NUM_HARD] = shadow_q.anchor;
      end
      REG_BYPASS: begin
        sel_bypass = 1'b1;
        reg_writable = 1'b1;
        read_word[BYPASS_BIT] = shadow_q.bypass;
      end
      REG_COMMIT: begin
        sel_commit   = 1'b1;
        reg_writable = 1'b1;
      end
      REG_EPOCH: read_word[EPOCH_W-1:0] = epoch_q;
      REG_ACT_SOFT1: read_word = soft_word(active_q.soft_stage[0]);
      REG_ACT_SOFT2: read_word = soft_word(active_q.soft_stage[1]);
      REG_ACT_SOFT3: read_word = soft_word(active_q.soft_stage[2]);
      REG_ACT_HARD: begin
        read_word[HARD_EN_LSB+:NUM_HARD] = active_q.hard_en;
        read_word[HARD_ANCHOR_LSB+:NUM_HARD] = active_q.anchor;
      end
      REG_ACT_BYPASS: read_word[BYPASS_BIT] = active_q.bypass;
      REG_IRQ_STATUS: begin
        sel_irq_status = 1'b1;
        reg_writable = 1'b1;
        read_word[IRQ_NUM-1:0] = irq_status_q;
      end
      REG_IRQ_ENABLE: begin
        sel_irq_enable = 1'b1;
        reg_writable = 1'b1;
        read_word[IRQ_NUM-1:0] = irq_enable_q;
      end
      REG_IRQ_CFG: begin
        sel_irq_cfg = 1'b1;
        reg_writable = 1'b1;
        write_legal = irq_cfg_legal;
        read_word = irq_cfg_word;
      end
      REG_CNT_CLEAR: begin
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
  // the combined error, which keeps the decode in front of the epoch and
  // counter flops short.
  logic slave_error;
  logic [NUM_SOFT-1:0] write_soft;
  logic write_hard;
  logic write_bypass;
  logic write_irq_enable;
  logic write_irq_cfg;
  logic commit;
  logic cnt_clear;
  logic [IRQ_NUM-1:0] irq_clear;

  assign slave_error = access & (~reg_mapped | (pwrite_i & (~reg_writable | ~write_legal)));
  assign write_soft = {NUM_SOFT{write_access}} & sel_soft & soft_legal;
  assign write_hard = write_access & sel_hard;
  assign write_bypass = write_access & sel_bypass;
  assign write_irq_enable = write_access & sel_irq_enable;
  assign write_irq_cfg = write_access & sel_irq_cfg & irq_cfg_legal;
  assign commit = write_access & sel_commit & write_bits[COMMIT_BIT];
  assign cnt_clear = write_access & sel_cnt_clear & write_bits[CNT_CLEAR_BIT];
  assign irq_clear = (write_access & sel_irq_status) ? write_bits[IRQ_NUM-1:0] : '0;

  assign pready_o = rst_ni;
  assign pslverr_o = rst_ni & slave_error;
  assign prdata_o = read_access ? read_word : '0;

  // addressed register with the strobed bytes replaced
  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved bits of the merged word are dropped.
  word_t write_value;
  /* verilator lint_on UNUSEDSIGNAL */

  assign write_value = (read_word & ~strobe_mask) | write_bits;

  // profile and epoch
  always_comb begin
    shadow_d = shadow_q;
    for (int s = 0; s < NUM_SOFT; s++) begin
      if (write_soft[s]) begin
        shadow_d.soft_stage[s].tp = write_value[SOFT_TP_LSB+:TP_W];
        shadow_d.soft_stage[s].alpha = write_value[SOFT_ALPHA_LSB+:ALPHA_W];
        shadow_d.soft_stage[s].beta = write_value[SOFT_BETA_LSB+:BETA_W];
      end
    end
    if (write_hard) begin
      shadow_d.hard_en = write_value[HARD_EN_LSB+:NUM_HARD];
      shadow_d.anchor  = write_value[HARD_ANCHOR_LSB+:NUM_HARD];
    end
    if (write_bypass) shadow_d.bypass = write_value[BYPASS_BIT];
  end

  epoch_t epoch_next;

  assign active_d = commit ? shadow_q : active_q;
  assign epoch_next = epoch_q + 1'b1;
  assign epoch_d = commit ? epoch_next : epoch_q;

  // interrupt
  logic status_flagged;
  unc_t irq_stage_uncorr;
  logic [IRQ_NUM-1:0] irq_set;

  assign status_flagged = status_i.chain_start | status_i.chain_next | status_i.chain_end;

  always_comb begin
    irq_stage_uncorr = '0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (irq_stage_q == STAGE_W'(s + 1)) irq_stage_uncorr = status_i.uncorr[s];
    end
  end

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_UNCORR] = status_valid_i & ~status_flagged & (irq_stage_uncorr > irq_threshold_q);
    irq_set[IRQ_RESYNC] = event_i.missing | event_i.misplaced;
  end

  // A cause set in the same cycle as its W1C stays set, so no event is lost.
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;

  always_comb begin
    irq_enable_d = irq_enable_q;
    irq_stage_d = irq_stage_q;
    irq_threshold_d = irq_threshold_q;
    if (write_irq_enable) irq_enable_d = write_value[IRQ_NUM-1:0];
    if (write_irq_cfg) begin
      irq_stage_d = write_value[IRQ_CFG_STAGE_LSB+:STAGE_W];
      irq_threshold_d = write_value[IRQ_CFG_THRESHOLD_LSB+:UNC_W];
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= PROFILE_DEFAULT;
      active_q <= PROFILE_DEFAULT;
      epoch_q <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_stage_q <= IRQ_STAGE_DEFAULT;
      irq_threshold_q <= IRQ_THRESHOLD_DEFAULT;
    end else begin
      shadow_q <= shadow_d;
      active_q <= active_d;
      epoch_q <= epoch_d;
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_stage_q <= irq_stage_d;
      irq_threshold_q <= irq_threshold_d;
    end
  end

  assign active_o = active_q;
  assign epoch_o  = epoch_q;

  // counter increments
  logic [CNT_LOW_W-1:0] cnt_increment[NUM_COUNTERS];

  always_comb begin
    for (int k = 0; k < NUM_COUNTERS; k++) cnt_increment[k] = '0;
    if (status_valid_i) begin
      for (int s = 0; s < NUM_STAGES; s++) begin
        cnt_increment[int'(CNT_UNC1)+s] = CNT_LOW_W'(status_i.uncorr[s]);
      end
      cnt_increment[CNT_ONES]  = status_i.corr_ones;
      cnt_increment[CNT_ZEROS] = status_i.corr_zeros;
      cnt_increment[CNT_BLOCK] = CNT_LOW_W'(1);
      cnt_increment[CNT_FLAG]  = CNT_LOW_W'(status_flagged);
    end
    cnt_increment[CNT_MISS] = CNT_LOW_W'(event_i.missing);
    cnt_increment[CNT_MISP] = CNT_LOW_W'(event_i.misplaced);
  end

  // counters and high-word latches
  //
  // The increment is added to the low 16 bits only, and their carry waits in
  // a flop until the next edge adds it to the upper part. The count as read
  // adds the pending carry from registers, so a read in the next cycle sees
  // the whole increment. This keeps the input path to a 16-bit add, because a
  // 48-bit add after the input delay does not close at 480 MHz.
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
        low_d   = cnt_increment[k];
        carry_d = 1'b0;
        upper_d = '0;
      end else begin
        {carry_d, low_d} = {1'b0, low_q} + {1'b0, cnt_increment[k]};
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

  // The protection attribute and the status epoch play no part here.
  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, status_i.epoch};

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

  // profile and epoch
  `CYB_ASSERT(ShadowTpLegal, tp_legal(shadow_q.soft_stage[0].tp) && tp_legal(
              shadow_q.soft_stage[1].tp) && tp_legal(shadow_q.soft_stage[2].tp), clk_i, rst_ni)
  `CYB_ASSERT(ActiveTpLegal, tp_legal(active_q.soft_stage[0].tp) && tp_legal(
              active_q.soft_stage[1].tp) && tp_legal(active_q.soft_stage[2].tp), clk_i, rst_ni)
  `CYB_ASSERT(IrqStageInRange, stage_legal(irq_stage_q), clk_i, rst_ni)
  `CYB_ASSERT(CommitAdvancesEpoch, (rst_ni && commit) |=> (epoch_q == $past(epoch_q) + 1'b1),
              clk_i, rst_ni)
  `CYB_ASSERT(ActiveChangesOnCommit, (rst_ni && !commit) |=> $stable(active_q), clk_i, rst_ni)
  `CYB_ASSERT(FailedWriteNoEffect, (rst_ni && slave_error) |=> ($stable(shadow_q) && $stable
                                   (irq_enable_q) && $stable(irq_stage_q) && $stable
                                   (irq_threshold_q)), clk_i, rst_ni)

  // interrupt and counters
  `CYB_ASSERT(IrqSetIsKept, (rst_ni && irq_set != '0) |=> ((irq_status_q & $past(irq_set)) == $past
                            (irq_set)), clk_i, rst_ni)
  `CYB_ASSERT(IrqKnown, !$isunknown(irq_o), clk_i, rst_ni)
  `CYB_ASSERT(DatapathInputsKnown, !$isunknown({status_valid_i, event_i}), clk_i, rst_ni)
  `CYB_ASSERT(
      CntClearKeepsIncrement, (rst_ni && cnt_clear) |=> (count_value[CNT_BLOCK] == COUNT_W'($past
                              (status_valid_i))), clk_i, rst_ni)

endmodule
