// Unit testbench of the ingress, the descriptor ring and the egress
//
// Stand-ins replace the rest of the decoder. The stages are delay lines of
// their control word whose uncorrectable bits are a hash of it, and the hard
// plane keeps each real row group as its LLR signs with a few positions
// flipped. The reference below follows the ingress table and the schedule
// of the interface specification and predicts every tick, event, output
// row group and status word cycle by cycle.

`timescale 1ns / 1ps

module tb_front;
  import cyb_pkg::*;

  localparam int unsigned GroupW = $clog2(NUM_GROUPS);
  localparam int unsigned Cycles = 30000;
  localparam int unsigned MaxDepth = L_SOFT;

  typedef logic [GroupW-1:0] group_t;
  typedef logic [GROUP_ROWS-1:0][BLK_COLS-1:0] plane_rows_t;
  typedef logic [GROUP_ROWS-1:0][PAYLOAD_COLS-1:0] out_rows_t;
  typedef llr_t [GROUP_ROWS-1:0][BLK_COLS-1:0] llr_rows_t;

  // clock and resets
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic pin_rst_n = 1'b0;
  logic rst_n;

  cyb_reset_sync #(
      .STAGES(2)
  ) u_reset_sync (
      .clk_i (clk),
      .rst_ni(pin_rst_n),
      .rst_no(rst_n)
  );

  // framer and control stand-in
  logic        in_valid = 1'b0;
  logic        in_start = 1'b0;
  llr_rows_t   in_llr;
  profile_t    active = profile_default(TP_MAX);
  epoch_t      epoch = '0;

  // ingress
  logic        ready;
  sync_event_t sync_event;
  logic        adv;
  llr_rows_t   row_llr;
  group_t      row_group;
  logic        row_real;
  tag_t        row_tag;
  logic        desc_wr;
  desc_t       desc;
  logic        abort;
  logic        end_wr;
  tag_t        end_tag;

  cyb_ingress u_ingress (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ready_o         (ready),
      .in_valid_i      (in_valid),
      .in_block_start_i(in_start),
      .in_llr_i        (in_llr),
      .active_i        (active),
      .epoch_i         (epoch),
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

  cyb_clock_gate u_clock_gate (
      .clk_i    (clk),
      .en_i     (adv),
      .test_en_i(1'b0),
      .clk_o    (clk_tick)
  );

  // ring
  ctl_t    [NUM_STAGES-1:0]                  stage_ctl;
  ctl_t    [NUM_STAGES-1:0]                  wb_ctl;
  logic    [NUM_STAGES-1:0][CW_PER_TICK-1:0] wb_uncorr;
  logic    [RING_DEPTH-1:0]                  aborted;
  logic    [RING_DEPTH-1:0]                  live;
  ctl_t                                      egress_ctl;
  status_t                                   egress_status;

  cyb_desc_ring u_ring (
      .clk_i          (clk_tick),
      .rst_ni         (rst_n),
      .desc_wr_i      (desc_wr),
      .desc_i         (desc),
      .abort_i        (abort),
      .abort_tag_i    (row_tag),
      .end_wr_i       (end_wr),
      .end_tag_i      (end_tag),
      .stage_ctl_o    (stage_ctl),
      .wb_ctl_i       (wb_ctl),
      .wb_uncorr_i    (wb_uncorr),
      .aborted_o      (aborted),
      .live_o         (live),
      .egress_ctl_o   (egress_ctl),
      .egress_status_o(egress_status)
  );

  // egress
  plane_rows_t plane_ch_read;
  plane_rows_t plane_d_read;
  logic        out_valid;
  logic        out_start;
  out_rows_t   out_data;
  logic        status_valid;
  status_t     status;

  cyb_egress u_egress (
      .clk_i            (clk),
      .clk_tick_i       (clk_tick),
      .rst_ni           (rst_n),
      .adv_i            (adv),
      .read_valid_i     (egress_ctl.valid),
      .read_group_i     (egress_ctl.group),
      .status_i         (egress_status),
      .plane_ch_i       (plane_ch_read),
      .plane_d_i        (plane_d_read),
      .out_valid_o      (out_valid),
      .out_block_start_o(out_start),
      .out_data_o       (out_data),
      .status_valid_o   (status_valid),
      .status_o         (status)
  );

  // stand-in functions shared by the stand-ins and the reference

  function automatic logic [CW_PER_TICK-1:0] fake_uncorr(input epoch_t block_epoch, input int stage,
                                                         input int group, input int tag);
    logic [31:0] hash;
    hash = {block_epoch, 4'(stage), 5'(group), 4'(tag), 3'b101} * 32'h9E37_79B1;
    hash ^= hash >> 15;
    hash *= 32'h85EB_CA6B;
    hash ^= hash >> 13;
    return hash[11:0] & hash[27:16];
  endfunction

  // decision kept in the plane: the sign, flipped at -31 and at 1
  function automatic logic plane_d(input llr_t llr);
    return (llr < 0) ^ ((llr == llr_t'(-31)) || (llr == llr_t'(1)));
  endfunction

  // stage stand-ins: the control word delayed to the write-back tick
  ctl_t stage_pipe[NUM_STAGES][MaxDepth];

  always_ff @(posedge clk_tick or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_STAGES; s++) begin
        for (int k = 0; k < MaxDepth; k++) stage_pipe[s][k] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_STAGES; s++) begin
        for (int k = MaxDepth - 1; k > 0; k--) stage_pipe[s][k] <= stage_pipe[s][k-1];
        stage_pipe[s][0] <= stage_ctl[s];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_STAGES; s++) begin
      int depth;
      depth        = (s < NUM_SOFT) ? L_SOFT : L_HARD;
      wb_ctl[s]    = stage_pipe[s][depth-1];
      wb_uncorr[s] = '0;
      if (wb_ctl[s].valid && wb_ctl[s].desc.valid) begin
        wb_uncorr[s] =
            fake_uncorr(wb_ctl[s].desc.epoch, s, int'(wb_ctl[s].group), int'(wb_ctl[s].desc.tag));
      end
    end
  end

  // hard plane stand-in
  plane_rows_t plane_ch [RING_DEPTH][NUM_GROUPS];
  plane_rows_t plane_dec[RING_DEPTH][NUM_GROUPS];

  plane_rows_t row_ch;
  plane_rows_t row_dec;

  always_comb begin
    for (int r = 0; r < GROUP_ROWS; r++) begin
      for (int c = 0; c < BLK_COLS; c++) begin
        row_ch[r][c]  = row_llr[r][c] < 0;
        row_dec[r][c] = plane_d(row_llr[r][c]);
      end
    end
  end

  always_ff @(posedge clk_tick) begin
    if (row_real) begin
      plane_ch[row_tag][row_group]  <= row_ch;
      plane_dec[row_tag][row_group] <= row_dec;
    end
  end

  assign plane_ch_read = plane_ch[egress_ctl.desc.tag][egress_ctl.group];
  assign plane_d_read  = plane_dec[egress_ctl.desc.tag][egress_ctl.group];

  // ---------------------------------------------------------------------
  // stimulus, driven at the falling edge

  int unsigned seed;
  int          phase;
  int          gen_pos = 0;
  int          reset_hold = 0;
  int          commit_next = 0;

  int          p_gap;  // percent
  int          p_misplace;  // per mille of in-block cycles
  int          p_truncate;  // per mille of in-block cycles
  int          p_missing;  // percent of blocks
  int          p_garbage;  // percent of block gaps
  int          p_commit;  // per mille of cycles
  int          p_reset;  // per 10,000 cycles

  // One draw gives the value and the choice of a special value, with the
  // limits and the flipped values about four times as likely as others.
  function automatic llr_t random_llr();
    logic [31:0] draw;
    draw = $urandom;
    case (draw[11:6])
      0, 1: return llr_t'(-32);
      2, 3: return llr_t'(-31);
      4, 5: return llr_t'(1);
      6: return llr_t'(31);
      default: return llr_t'(draw[5:0]);
    endcase
  endfunction

  function automatic profile_t random_profile();
    profile_t profile;
    profile = profile_t'({$urandom, $urandom});
    profile.bypass = ($urandom % 5) == 0;
    return profile;
  endfunction

  task automatic commit();
    epoch  = epoch + 1'b1;
    active = random_profile();
  endtask

  int cycle = 0;

  always @(negedge clk) begin
    phase = (cycle < 3000) ? 0 : (cycle < 9000) ? 1 : (cycle < 16000) ? 2 : (cycle < 24000) ? 3 : 4;
    unique case (phase)
      0, 4: begin
        p_gap = 0;
        p_misplace = 0;
        p_truncate = 0;
        p_missing = 0;
        p_garbage = 0;
        p_commit = 5;
        p_reset = 0;
      end
      1: begin
        p_gap = 30;
        p_misplace = 0;
        p_truncate = 0;
        p_missing = 0;
        p_garbage = 0;
        p_commit = 10;
        p_reset = 0;
      end
      2: begin
        p_gap = 20;
        p_misplace = 4;
        p_truncate = 3;
        p_missing = 5;
        p_garbage = 10;
        p_commit = 10;
        p_reset = 0;
      end
      default: begin
        p_gap = 15;
        p_misplace = 3;
        p_truncate = 2;
        p_missing = 4;
        p_garbage = 8;
        p_commit = 20;
        p_reset = 8;
      end
    endcase

    // Pin reset. A two-state simulator starts the internal reset at 0 with no
    // falling edge, and the gated clock does not run during reset, so the
    // reset is released once and asserted again to reach every flop.
    if (cycle < 3) begin
      pin_rst_n = 1'b1;
    end else if (cycle < 8) begin
      pin_rst_n = 1'b0;
    end else if (reset_hold > 0) begin
      pin_rst_n  = 1'b0;
      reset_hold = reset_hold - 1;
    end else begin
      pin_rst_n = 1'b1;
      if (($urandom % 10000) < p_reset) reset_hold = 1 + $urandom % 4;
    end

    // commits, some of them right after a block-start
    if (commit_next > 0) begin
      commit_next = commit_next - 1;
      if (commit_next == 0) commit();
    end else if (($urandom % 1000) < p_commit) begin
      commit();
    end

    // row groups
    for (int r = 0; r < GROUP_ROWS; r++) begin
      for (int c = 0; c < BLK_COLS; c++) in_llr[r][c] = random_llr();
    end

    if (cycle < 8 || ($urandom % 100) < p_gap) begin
      in_valid = 1'b0;
      in_start = 1'b0;
    end else if (gen_pos == 0 && ($urandom % 100) < p_garbage) begin
      in_valid = 1'b1;
      in_start = 1'b0;
    end else begin
      in_valid = 1'b1;
      if (gen_pos == 0) begin
        in_start = ($urandom % 100) >= p_missing;
        if (in_start && ($urandom % 10) < 3) commit_next = 1 + $urandom % 2;
      end else begin
        in_start = ($urandom % 1000) < p_misplace;
      end
      if (gen_pos != 0 && ($urandom % 1000) < p_truncate) begin
        gen_pos = 0;
      end else begin
        gen_pos = (gen_pos == NUM_GROUPS - 1) ? 0 : gen_pos + 1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // reference

  typedef enum int {
    REF_HUNT,
    REF_LOCKED,
    REF_EXPECT,
    REF_FILL
  } ref_state_e;

  typedef struct {
    bit       aborted;
    int       abort_tick;
    bit       chain_start;
    bit       chain_next;
    bit       chain_end;
    epoch_t   epoch;
    profile_t profile;
    int       ones;
    int       zeros;
  } ref_block_t;

  typedef struct {
    int tick;
    bit real_row;
    bit accept;
    bit abort;
    bit end_wr;
  } ref_tick_t;

  typedef struct {
    bit        start;
    out_rows_t data;
    bit        status_valid;
    status_t   status;
  } ref_out_t;

  ref_state_e  ref_state;
  int          ref_ticks;
  int          ref_pending_accept;
  bit          ref_end_pending;
  bit          ref_reset_hist         [2];
  ref_block_t  ref_blocks             [int];
  out_rows_t   ref_rows               [int];
  ref_tick_t   exp_tick               [int];
  ref_out_t    exp_out                [int];
  sync_event_t exp_event              [int];

  // results
  int          errors = 0;
  int          checked_ticks = 0;
  int          checked_rows = 0;
  int          checked_status = 0;
  int          seen_missing = 0;
  int          seen_misplaced = 0;
  int          seen_abort = 0;
  int          seen_chain_end = 0;
  int          seen_chain_next = 0;
  int          seen_bypass = 0;
  int          seen_resets = 0;
  int          first_start_cycle = -1;
  int          first_out_cycle = -1;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  task automatic ref_reset();
    ref_state          = REF_HUNT;
    ref_ticks          = 0;
    ref_pending_accept = -1;
    ref_blocks.delete();
    ref_rows.delete();
    exp_tick.delete();
    exp_out.delete();
    exp_event.delete();
  endtask

  function automatic status_t ref_status(input int n);
    status_t expected;
    expected             = '0;
    expected.epoch       = ref_blocks[n].epoch;
    expected.chain_start = ref_blocks[n].chain_start;
    expected.chain_next  = ref_blocks[n].chain_next;
    expected.chain_end   = ref_blocks[n].chain_end;
    expected.corr_ones   = CORR_W'(ref_blocks[n].ones);
    expected.corr_zeros  = CORR_W'(ref_blocks[n].zeros);
    if (!ref_blocks[n].profile.bypass) begin
      for (int s = 0; s < NUM_STAGES; s++) begin
        int sum;
        sum = 0;
        for (int g = 0; g < NUM_GROUPS; g++) begin
          sum += $countones(fake_uncorr(ref_blocks[n].epoch, s, g, n % RING_DEPTH));
        end
        expected.uncorr[s] = unc_t'(sum);
      end
    end
    return expected;
  endfunction

  // one tick of the reference, from a taken cycle
  task automatic ref_tick(input bit real_row, input bit accept, input bit abort_slot,
                          input bit end_wr);
    int tick;
    int slot;
    int group;
    tick  = ref_ticks;
    slot  = tick / NUM_GROUPS;
    group = tick % NUM_GROUPS;
    ref_ticks++;

    exp_tick[cycle+R_IN] = '{tick, real_row, accept, abort_slot, end_wr};

    if (accept) begin
      ref_blocks[slot] = '{0, 0, ref_state == REF_HUNT, 0, 0, '0, '0, 0, 0};
      if (ref_state == REF_EXPECT && ref_blocks.exists(slot - 1)) begin
        ref_blocks[slot].chain_next = ref_blocks[slot-1].chain_start;
      end
      ref_pending_accept = slot;
    end

    if (abort_slot) begin
      ref_blocks[slot].aborted    = 1'b1;
      ref_blocks[slot].abort_tick = tick;
    end

    if (real_row) begin
      out_rows_t rows;
      for (int r = 0; r < GROUP_ROWS; r++) begin
        for (int c = 0; c < BLK_COLS; c++) begin
          llr_t value;
          value = (in_llr[r][c] == llr_t'(-32)) ? llr_t'(-31) : in_llr[r][c];
          if (c < PAYLOAD_COLS) rows[r][c] = plane_d(value);
          if (value == llr_t'(-31)) ref_blocks[slot].ones++;
          if (value == llr_t'(1)) ref_blocks[slot].zeros++;
        end
      end
      ref_rows[tick] = rows;
    end

    // row group leaving in this tick
    if (tick >= LAT_TICKS) begin
      int source;
      int leave_slot;
      int leave_group;
      source      = tick - LAT_TICKS;
      leave_slot  = source / NUM_GROUPS;
      leave_group = source % NUM_GROUPS;
      if (ref_blocks.exists(leave_slot) && !ref_blocks[leave_slot].aborted) begin
        ref_out_t expected;
        expected.start            = (leave_group == 0);
        expected.data             = ref_rows[source];
        expected.status_valid     = (leave_group == NUM_GROUPS - 1);
        expected.status           = expected.status_valid ? ref_status(leave_slot) : '0;
        exp_out[cycle+R_IN+R_OUT] = expected;
      end
      ref_rows.delete(source);
      if (leave_group == NUM_GROUPS - 1) ref_blocks.delete(leave_slot - 1);
    end
  endtask

  // stage and egress control words in the tick cycle of tick tau
  task automatic check_reads(input int tick);
    for (int s = 0; s <= NUM_STAGES; s++) begin
      int   offset;
      ctl_t got;
      offset = (s < NUM_STAGES) ? O_STAGE[s] : LAT_TICKS;
      got    = (s < NUM_STAGES) ? stage_ctl[s] : egress_ctl;
      if (tick < offset) begin
        if (got.valid) fail($sformatf("reader %0d valid before its offset, tick %0d", s, tick));
      end else begin
        int slot;
        int group;
        bit expect_valid;
        slot = (tick - offset) / NUM_GROUPS;
        group = (tick - offset) % NUM_GROUPS;
        expect_valid = ref_blocks.exists(slot);
        if (s == NUM_STAGES) expect_valid = expect_valid && !ref_blocks[slot].aborted;
        if (got.valid != expect_valid || int'(got.group) != group) begin
          fail($sformatf(
               "reader %0d tick %0d: valid %0d group %0d, expected %0d %0d",
               s,
               tick,
               got.valid,
               got.group,
               expect_valid,
               group
               ));
        end else if (expect_valid) begin
          bit expect_aborted;
          expect_aborted = ref_blocks[slot].aborted && (ref_blocks[slot].abort_tick <= tick);
          if (!got.desc.valid || int'(got.desc.tag) != slot % RING_DEPTH
              || got.desc.epoch != ref_blocks[slot].epoch
              || got.desc.profile != ref_blocks[slot].profile
              || got.desc.chain_start != ref_blocks[slot].chain_start
              || got.desc.chain_next != ref_blocks[slot].chain_next
              || got.desc.aborted != expect_aborted) begin
            fail($sformatf("reader %0d tick %0d slot %0d: wrong descriptor", s, tick, slot));
          end
        end
      end
    end
  endtask

  task automatic check_cycle();
    // tick outputs
    if (exp_tick.exists(cycle)) begin
      ref_tick_t expected;
      expected = exp_tick[cycle];
      exp_tick.delete(cycle);
      checked_ticks++;
      if (!adv) begin
        fail($sformatf("tick %0d missing", expected.tick));
      end else begin
        if (int'(row_group) != expected.tick % NUM_GROUPS || row_real != expected.real_row
            || int'(row_tag) != (expected.tick / NUM_GROUPS) % RING_DEPTH
            || desc_wr != expected.accept || abort != expected.abort
            || end_wr != expected.end_wr) begin
          fail($sformatf("tick %0d: wrong row group outputs", expected.tick));
        end
        if (desc_wr) begin
          int slot;
          slot = expected.tick / NUM_GROUPS;
          if (desc.epoch != ref_blocks[slot].epoch || desc.profile != ref_blocks[slot].profile
              || desc.chain_start != ref_blocks[slot].chain_start
              || desc.chain_next != ref_blocks[slot].chain_next
              || desc.aborted || !desc.valid) begin
            fail($sformatf("tick %0d: wrong descriptor", expected.tick));
          end
        end
        if (row_real) begin
          for (int r = 0; r < GROUP_ROWS; r++) begin
            for (int c = 0; c < BLK_COLS; c++) begin
              if (row_llr[r][c] == llr_t'(-32)) fail("row group not saturated");
            end
          end
        end
        check_reads(expected.tick);
      end
    end else if (adv) begin
      fail("unexpected tick");
    end

    // events
    begin
      sync_event_t expected;
      expected = exp_event.exists(cycle) ? exp_event[cycle] : '0;
      exp_event.delete(cycle);
      if (sync_event != expected) fail("wrong sync event");
    end

    // output pins
    if (exp_out.exists(cycle)) begin
      ref_out_t expected;
      expected = exp_out[cycle];
      exp_out.delete(cycle);
      checked_rows++;
      if (first_out_cycle < 0) first_out_cycle = cycle;
      if (!out_valid || out_start != expected.start || out_data != expected.data) begin
        fail($sformatf(
             "output row group: valid %0d start %0d (expected start %0d), data %s",
             out_valid,
             out_start,
             expected.start,
             (out_data == expected.data) ? "equal" : "differs"
             ));
      end
      if (status_valid != expected.status_valid) begin
        fail("status strobe");
      end else if (status_valid) begin
        checked_status++;
        if (status != expected.status) begin
          fail($sformatf("status %h, expected %h", status, expected.status));
        end
        if (status.chain_end) seen_chain_end++;
        if (status.chain_next) seen_chain_next++;
      end
    end else if (out_valid || out_start || status_valid) begin
      fail("output strobe without a leaving row group");
    end
  endtask

  task automatic ref_classify();
    bit last;
    if (!in_valid) return;
    last = (ref_ticks % NUM_GROUPS) == NUM_GROUPS - 1;
    unique case (ref_state)
      REF_HUNT: begin
        if (in_start) begin
          ref_tick(1, 1, 0, 0);
          ref_state = REF_LOCKED;
        end
      end
      REF_LOCKED: begin
        if (in_start) begin
          int slot;
          slot = ref_ticks / NUM_GROUPS;
          exp_event[cycle+R_IN] = '{missing: 1'b0, misplaced: 1'b1};
          seen_misplaced++;
          seen_abort++;
          if (!ref_blocks[slot].chain_start) ref_blocks[slot-1].chain_end = 1'b1;
          ref_tick(0, 0, 1, !ref_blocks[slot].chain_start);
          ref_state = last ? REF_HUNT : REF_FILL;
        end else begin
          ref_tick(1, 0, 0, 0);
          if (last) ref_state = REF_EXPECT;
        end
      end
      REF_EXPECT: begin
        if (in_start) begin
          ref_tick(1, 1, 0, 0);
          ref_state = REF_LOCKED;
        end else begin
          exp_event[cycle+R_IN] = '{missing: 1'b1, misplaced: 1'b0};
          seen_missing++;
          ref_blocks[ref_ticks/NUM_GROUPS-1].chain_end = 1'b1;
          ref_end_pending = 1'b1;
          ref_state = REF_HUNT;
        end
      end
      default: begin
        if (in_start) begin
          exp_event[cycle+R_IN] = '{missing: 1'b0, misplaced: 1'b1};
          seen_misplaced++;
        end
        ref_tick(0, 0, 0, 0);
        if (last) ref_state = REF_HUNT;
      end
    endcase
  endtask

  // The reset synchronizer starts unknown in a four-state simulator, and an
  // unknown reset does not disable a check, so checks start once it is known.
  initial begin
    $assertoff;
    repeat (3) @(posedge clk);
    $asserton;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    ref_reset();
    ref_end_pending   = 1'b0;
    ref_reset_hist[0] = 1'b0;
    ref_reset_hist[1] = 1'b0;
  end

  always @(posedge clk) begin
    bit internal_reset;
    internal_reset    = !ref_reset_hist[1];
    ref_reset_hist[1] = ref_reset_hist[0];
    ref_reset_hist[0] = pin_rst_n;

    if (cycle >= 3) begin
      if (ready != !internal_reset) fail("ready_o");

      if (internal_reset) begin
        if (ref_ticks != 0 || ref_state != REF_HUNT) seen_resets++;
        ref_reset();
        ref_end_pending = 1'b0;
        if (adv || out_valid || out_start || status_valid || sync_event != '0) begin
          fail("strobe during reset");
        end
      end else begin
        // descriptor snapshot of a block accepted in the previous cycle
        if (ref_pending_accept >= 0) begin
          ref_blocks[ref_pending_accept].epoch   = epoch;
          ref_blocks[ref_pending_accept].profile = active;
          if (active.bypass) seen_bypass++;
          ref_pending_accept = -1;
        end

        check_cycle();

        // A chain break at a missing block-start is marked with the next tick.
        if (in_valid && ref_end_pending && (ref_state == REF_HUNT && in_start)) begin
          ref_end_pending = 1'b0;
          ref_classify();
          exp_tick[cycle+R_IN].end_wr = 1'b1;
        end else begin
          ref_classify();
        end

        if (phase == 0 && in_valid && in_start && first_start_cycle < 0) begin
          first_start_cycle = cycle;
        end
      end
    end

    cycle++;
    if (cycle == Cycles) finish();
  end

  task automatic finish();
    int latency;
    latency = first_out_cycle - first_start_cycle;
    $display("ticks %0d, row groups %0d, status words %0d", checked_ticks, checked_rows,
             checked_status);
    $display("missing %0d, misplaced %0d, chain_end %0d, chain_next %0d, bypass %0d, resets %0d",
             seen_missing, seen_misplaced, seen_chain_end, seen_chain_next, seen_bypass,
             seen_resets);
    $display("full-rate latency %0d cycles", latency);
    if (latency != int'(LATENCY_FULL)) fail($sformatf("latency %0d", latency));
    if (checked_status < 100 || seen_missing == 0 || seen_misplaced == 0 || seen_chain_end == 0
        || seen_chain_next == 0 || seen_bypass == 0 || seen_resets == 0) begin
      fail("a scenario was not exercised");
    end
    if (errors == 0) begin
      $display("PASS front_unit");
    end else begin
      $display("FAIL front_unit (%0d errors)", errors);
    end
    $finish;
  endtask

endmodule
