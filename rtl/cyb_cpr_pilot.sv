// Pilot detector of one polarization
//
// The first stage takes the quadrant offset of each pilot and closes the
// step record of every pilot's interval. The second stage is the only loop:
// votes against c_ref, the history of HISTORY pilots, the acquisition, slip
// and loss decisions with the c_ref and lock update, and the slip anchor that
// follows every pilot since the last declaration. Off the loop, the following
// ticks take each event's start from the anchor, apply the two lower limits
// and issue the event.

`include "cyb_assert.svh"

module cyb_cpr_pilot
  import cyb_cpr_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  frame_info_t                     info_i,
    input  sym_t        [  PILOT_SLOTS-1:0] pilot_i,
    input  logic        [2*PILOT_SLOTS-1:0] sign_i,
    input  step_cycle_t                     step_i,
    input  settings_t                       settings_i,
    output det_report_t                     report_o,
    output cpr_event_t                      event_o
);

  localparam int unsigned CountW = $clog2(PILOT_SLOTS + 1);
  localparam int unsigned TallyW = $clog2(HISTORY + 1);
  localparam int unsigned EntryMax = ROT_DEPTH + BACK_LIMIT;
  localparam int unsigned EntryW = $clog2(EntryMax + 1);
  localparam int unsigned QuadCount = 1 << QUAD_W;

  typedef logic [CountW-1:0] count_t;
  typedef logic [TallyW-1:0] tally_t;

  // Ages count cycles back from the cycle in the stage. Anything older than
  // BACK_LIMIT is clamped to the limit later, so ages stop at AgeBeyond,
  // which also stands for position 0 before the first pilot.
  localparam age_t AgeBeyond = age_t'(BACK_LIMIT + 1);

  localparam slip_anchor_t AnchorEmpty = '{
      state: ANCHOR_EMPTY,
      mark: '{age: AgeBeyond, slot: '0},
      down: '0,
      up: '0
  };

  // slips that an unwrap step can explain
  localparam quad_t SlipDown = 2'd1;
  localparam quad_t SlipUp = 2'd3;

  function automatic age_t age_next(age_t age);
    age_next = (age >= AgeBeyond) ? AgeBeyond : age + 1'b1;
  endfunction

  function automatic pilot_interval_t interval_next(pilot_interval_t interval);
    interval_next = interval;
    interval_next.previous.age = age_next(interval.previous.age);
    interval_next.pilot.age = age_next(interval.pilot.age);
    interval_next.down.age = age_next(interval.down.age);
    interval_next.up.age = age_next(interval.up.age);
  endfunction

  function automatic slip_anchor_t anchor_next(slip_anchor_t anchor);
    anchor_next = anchor;
    anchor_next.mark.age = age_next(anchor.mark.age);
    anchor_next.down.age = age_next(anchor.down.age);
    anchor_next.up.age = age_next(anchor.up.age);
  endfunction

  // append one cycle's pilots, oldest first
  function automatic slip_anchor_t anchor_append(
      slip_anchor_t anchor, logic [PILOT_SLOTS-1:0] taken, logic [PILOT_SLOTS-1:0] agrees,
      pilot_interval_t [PILOT_SLOTS-1:0] interval);
    anchor_append = anchor;
    for (int i = PILOT_SLOTS - 1; i >= 0; i--) begin
      if (taken[i]) begin
        if (agrees[i]) begin
          anchor_append.state = ANCHOR_WAITING;
          anchor_append.mark  = interval[i].pilot;
          anchor_append.down  = '0;
          anchor_append.up    = '0;
        end else if (anchor_append.state == ANCHOR_EMPTY) begin
          anchor_append.state = ANCHOR_FIRST;
          anchor_append.mark  = interval[i].previous;
          anchor_append.down  = interval[i].down;
          anchor_append.up    = interval[i].up;
        end else if (anchor_append.state == ANCHOR_WAITING) begin
          anchor_append.state = ANCHOR_AFTER;
          anchor_append.down  = interval[i].down;
          anchor_append.up    = interval[i].up;
        end
      end
    end
  endfunction

  // the pilot slot whose interval holds the first symbol of sub-block j
  function automatic int unsigned sub_segment(int unsigned j);
    sub_segment = (SUB * j + PILOT_SPACING - 1) / PILOT_SPACING;
  endfunction

  function automatic logic position_before(age_t age, lane_t lane, age_t other_age,
                                           lane_t other_lane);
    position_before = (age > other_age) || ((age == other_age) && (lane < other_lane));
  endfunction

  // cycles since reset
  logic [EntryW-1:0] entered_q;
  logic              in_valid;
  age_t              back_limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entered_q <= '0;
    end else if (entered_q != EntryW'(EntryMax)) begin
      entered_q <= entered_q + 1'b1;
    end
  end

  assign in_valid   = (entered_q >= EntryW'(ROT_DEPTH));
  assign back_limit = in_valid ? age_t'(entered_q - EntryW'(ROT_DEPTH)) : '0;

  // offsets of the pilot slots
  logic  [PILOT_SLOTS-1:0] pilot;
  quad_t [PILOT_SLOTS-1:0] offset;

  always_comb begin
    sym_t sent;
    pilot = in_valid ? info_i.pilot : '0;
    for (int p = 0; p < PILOT_SLOTS; p++) begin
      sent.i    = sign_i[2*p] ? -sample_t'(LEVEL_OUTER) : sample_t'(LEVEL_OUTER);
      sent.q    = sign_i[2*p+1] ? -sample_t'(LEVEL_OUTER) : sample_t'(LEVEL_OUTER);
      offset[p] = quadrant(pilot_i[p]) - quadrant(sent);
    end
  end

  // interval records
  pilot_interval_t                   pending_q;
  pilot_interval_t                   pending_d;
  pilot_interval_t [PILOT_SLOTS-1:0] slot_interval;

  // Steps of the cycles before cycle 0 can only reach the first interval,
  // and the lower limit moves any of them to position 0 anyway.
  always_comb begin
    pilot_interval_t running;
    running = interval_next(pending_q);
    slot_interval = '0;
    for (int p = 0; p <= PILOT_SLOTS; p++) begin
      for (int j = 0; j < NUM_SUB; j++) begin
        if (sub_segment(j) == p) begin
          if (step_i[j].down) begin
            running.down = '{valid: 1'b1, age: '0, sub: sub_index_t'(j)};
          end
          if (step_i[j].up) begin
            running.up = '{valid: 1'b1, age: '0, sub: sub_index_t'(j)};
          end
        end
      end
      if (p < PILOT_SLOTS) begin
        if (pilot[p]) begin
          running.pilot = '{age: '0, slot: pilot_slot_t'(p)};
          slot_interval[p] = running;
          running.previous = running.pilot;
          running.down.valid = 1'b0;
          running.up.valid = 1'b0;
        end
      end
    end
    pending_d = running;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '{
          previous: '{age: AgeBeyond, slot: '0},
          pilot: '{age: AgeBeyond, slot: '0},
          down: '{valid: 1'b0, age: AgeBeyond, sub: '0},
          up: '{valid: 1'b0, age: AgeBeyond, sub: '0}
      };
    end else begin
      pending_q <= pending_d;
    end
  end

  // new pilots, newest first
  count_t                            new_count;
  quad_t           [PILOT_SLOTS-1:0] new_offset;
  pilot_interval_t [PILOT_SLOTS-1:0] new_interval;
  logic            [PILOT_SLOTS-1:0] new_window;
  logic            [    HISTORY-1:0] old_window;

  always_comb begin
    new_count = '0;
    new_offset = '0;
    new_interval = '0;
    for (int p = 0; p < PILOT_SLOTS; p++) begin
      if (pilot[p]) begin
        new_count = new_count + 1'b1;
        for (int i = PILOT_SLOTS - 1; i > 0; i--) begin
          new_offset[i]   = new_offset[i-1];
          new_interval[i] = new_interval[i-1];
        end
        new_offset[0]   = offset[p];
        new_interval[0] = slot_interval[p];
      end
    end

    for (int i = 0; i < PILOT_SLOTS; i++) begin
      new_window[i] = (i < int'(new_count)) && (i < int'(settings_i.v));
    end
    for (int j = 0; j < HISTORY; j++) begin
      old_window[j] = (j + int'(new_count) < int'(settings_i.v));
    end
  end

  // correction turned on at a frame start
  logic corr_en_q;
  logic corr_on;

  assign corr_on = in_valid && info_i.accepted && settings_i.corr_en && !corr_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_en_q <= SETTINGS_RESET.corr_en;
    end else if (in_valid) begin
      corr_en_q <= settings_i.corr_en;
    end
  end

  // entry register, depth ROT_DEPTH + 1
  logic                              entry_votes_q;
  count_t                            entry_count_q;
  quad_t           [PILOT_SLOTS-1:0] entry_offset_q;
  pilot_interval_t [PILOT_SLOTS-1:0] entry_interval_q;
  logic            [PILOT_SLOTS-1:0] entry_new_window_q;
  logic            [    HISTORY-1:0] entry_old_window_q;
  vote_t                             entry_t_q;
  logic                              entry_corr_en_q;
  logic                              entry_corr_on_q;
  age_t                              entry_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_votes_q      <= 1'b0;
      entry_count_q      <= '0;
      entry_new_window_q <= '0;
      entry_old_window_q <= '0;
      entry_t_q          <= SETTINGS_RESET.t;
      entry_corr_en_q    <= 1'b0;
      entry_corr_on_q    <= 1'b0;
      entry_limit_q      <= '0;
    end else begin
      entry_votes_q      <= in_valid && info_i.votes && (new_count != '0);
      entry_count_q      <= new_count;
      entry_new_window_q <= new_window;
      entry_old_window_q <= old_window;
      entry_t_q          <= settings_i.t;
      entry_corr_en_q    <= in_valid && settings_i.corr_en;
      entry_corr_on_q    <= corr_on;
      entry_limit_q      <= back_limit;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_offset_q   <= new_offset;
    entry_interval_q <= new_interval;
  end

  // one-tick loop of votes, decisions and history
  quad_t                    c_ref_q;
  quad_t                    c_ref_d;
  logic                     lock_q;
  logic                     lock_d;
  logic                     acquired_q;
  logic   [    HISTORY-1:0] history_q;
  logic   [    HISTORY-1:0] history_d;
  quad_t  [    HISTORY-1:0] vote_q;
  quad_t  [    HISTORY-1:0] vote_d;

  quad_t  [PILOT_SLOTS-1:0] new_vote;
  logic   [    HISTORY-1:0] appended;
  tally_t [  QuadCount-1:0] tally;
  logic   [  QuadCount-1:0] reaches;
  tally_t                   disagree;
  logic                     reached;
  quad_t                    reached_k;
  logic                     acq;
  logic                     slip;
  logic                     loss;
  count_t                   mismatches;

  always_comb begin
    for (int i = 0; i < PILOT_SLOTS; i++) begin
      new_vote[i] = entry_offset_q[i] - c_ref_q;
    end

    tally = '0;
    for (int k = 0; k < QuadCount; k++) begin
      for (int i = 0; i < PILOT_SLOTS; i++) begin
        tally[k] = tally[k] + tally_t'(entry_new_window_q[i] && (new_vote[i] == quad_t'(k)));
      end
      for (int j = 0; j < HISTORY; j++) begin
        tally[k] = tally[k] + tally_t'(entry_old_window_q[j] && history_q[j] &&
                                       (vote_q[j] == quad_t'(k)));
      end
    end
    disagree  = tally[1] + tally[2] + tally[3];

    // T > V/2, so at most one k reaches T
    reached_k = '0;
    for (int k = 0; k < QuadCount; k++) begin
      reaches[k] = (tally[k] >= tally_t'(entry_t_q));
      if (reaches[k]) begin
        reached_k = quad_t'(k);
      end
    end
    reached = (reaches != '0);

    acq = entry_votes_q && !lock_q && reached;
    slip = entry_votes_q && lock_q && reached && (reached_k != '0);
    loss = entry_votes_q && lock_q && !slip && (disagree >= tally_t'(entry_t_q));

    mismatches = '0;
    for (int i = 0; i < PILOT_SLOTS; i++) begin
      mismatches = mismatches + count_t'((i < int'(entry_count_q)) && (new_vote[i] != '0));
    end
  end

  // history after appending the cycle's pilots, before any clear
  always_comb begin
    appended = history_q;
    vote_d   = vote_q;
    for (int shift = 1; shift <= PILOT_SLOTS; shift++) begin
      if (entry_votes_q && (int'(entry_count_q) == shift)) begin
        for (int i = 0; i < shift; i++) begin
          appended[i] = 1'b1;
          vote_d[i]   = new_vote[i];
        end
        for (int j = 0; j + shift < HISTORY; j++) begin
          appended[j+shift] = history_q[j];
          vote_d[j+shift]   = vote_q[j];
        end
      end
    end

    history_d = (acq || slip || loss) ? '0 : appended;
    c_ref_d   = (acq || slip) ? c_ref_q + reached_k : c_ref_q;
    lock_d    = acq || (lock_q && !loss);
  end

  // Reseed after a slip or acquisition. Each k gets its own anchor from this
  // cycle's pilots with r taken against c_ref + k, and the one that reaches T
  // is kept, so the late vote only drives a select.
  logic         [PILOT_SLOTS-1:0] entry_taken;
  slip_anchor_t [  QuadCount-1:0] seed_candidate;
  slip_anchor_t                   seed;
  slip_anchor_t                   decide_seed_q;

  always_comb begin
    logic [PILOT_SLOTS-1:0] agrees;
    for (int i = 0; i < PILOT_SLOTS; i++) begin
      entry_taken[i] = entry_votes_q && (i < int'(entry_count_q));
    end

    seed = AnchorEmpty;
    for (int k = 0; k < QuadCount; k++) begin
      for (int i = 0; i < PILOT_SLOTS; i++) begin
        agrees[i] = (new_vote[i] == quad_t'(k));
      end
      seed_candidate[k] = anchor_append(AnchorEmpty, entry_taken, agrees, entry_interval_q);
      if (reaches[k]) begin
        seed = seed_candidate[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_ref_q    <= '0;
      lock_q     <= 1'b0;
      acquired_q <= 1'b0;
      history_q  <= '0;
      vote_q     <= '0;
    end else begin
      c_ref_q    <= c_ref_d;
      lock_q     <= lock_d;
      acquired_q <= acquired_q || acq;
      history_q  <= history_d;
      vote_q     <= vote_d;
    end
  end

  // decision register, depth ROT_DEPTH + 2
  logic   decide_acq_q;
  logic   decide_slip_q;
  logic   decide_loss_q;
  logic   decide_first_q;
  quad_t  decide_k_q;
  logic   decide_issue_q;
  logic   decide_restart_q;
  quad_t  decide_restart_value_q;
  count_t decide_pilots_q;
  count_t decide_mismatches_q;
  age_t   decide_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_acq_q           <= 1'b0;
      decide_slip_q          <= 1'b0;
      decide_loss_q          <= 1'b0;
      decide_first_q         <= 1'b0;
      decide_k_q             <= '0;
      decide_issue_q         <= 1'b0;
      decide_restart_q       <= 1'b0;
      decide_restart_value_q <= '0;
      decide_pilots_q        <= '0;
      decide_mismatches_q    <= '0;
      decide_limit_q         <= '0;
      decide_seed_q          <= AnchorEmpty;
    end else begin
      decide_acq_q           <= acq;
      decide_slip_q          <= slip;
      decide_loss_q          <= loss;
      decide_first_q         <= acq && !acquired_q;
      decide_k_q             <= reached_k;
      decide_issue_q         <= entry_corr_en_q && (acq || slip);
      // the restart takes c_ref from before this cycle's declaration
      decide_restart_q       <= entry_corr_on_q;
      decide_restart_value_q <= c_ref_q;
      decide_pilots_q        <= entry_votes_q ? entry_count_q : '0;
      decide_mismatches_q    <= entry_votes_q ? mismatches : '0;
      decide_limit_q         <= entry_limit_q;
      decide_seed_q          <= seed;
    end
  end

  // Slip anchor over the pilots since the last declaration. Its register
  // holds the anchor as appended, so the locator reads it as it stood before
  // the declaration. One tick later the anchor starts again from the deciding
  // cycle's seed, or empty after a loss, before the next cycle's pilots are
  // taken in.
  slip_anchor_t                   anchor_q;
  slip_anchor_t                   anchor_base;
  slip_anchor_t                   anchor_d;
  logic         [PILOT_SLOTS-1:0] entry_agrees;
  logic                           gap;

  // A cycle with pilot positions that does not vote, seen while the anchor
  // waits on a, moves the start of the next pilot's interval away from a.
  // The anchor then settles on a with no step, as if that pilot had come.
  always_comb begin
    if (decide_acq_q || decide_slip_q) begin
      anchor_base = anchor_next(decide_seed_q);
    end else if (decide_loss_q) begin
      anchor_base = AnchorEmpty;
    end else begin
      anchor_base = anchor_next(anchor_q);
    end

    gap = !entry_votes_q && (entry_count_q != '0) && (anchor_base.state == ANCHOR_WAITING);
    if (gap) begin
      anchor_base.state = ANCHOR_AFTER;
    end

    for (int i = 0; i < PILOT_SLOTS; i++) begin
      entry_agrees[i] = (new_vote[i] == '0);
    end
    anchor_d = anchor_append(anchor_base, entry_taken, entry_agrees, entry_interval_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anchor_q <= AnchorEmpty;
    end else begin
      anchor_q <= anchor_d;
    end
  end

`ifndef SYNTHESIS
  // a relock or slip that starts from a pilot that has left the history
  logic agreed_in_history;
  logic beyond_history;

  always_comb begin
    agreed_in_history = 1'b0;
    for (int j = 0; j < HISTORY; j++) begin
      agreed_in_history |= appended[j] && (vote_d[j] == '0);
    end
    beyond_history = entry_corr_en_q && (slip || (acq && acquired_q)) &&
        (anchor_d.state == ANCHOR_AFTER) && !agreed_in_history;
  end
`endif

  `CYB_COVER(CoverAgreedBeyondHistory, beyond_history, clk_i, rst_ni)

  // counted decisions, depth DECIDE_DEPTH
  det_report_t report_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= '0;
    end else begin
      report_q.slip       <= decide_slip_q;
      report_q.acq        <= decide_acq_q;
      report_q.loss       <= decide_loss_q;
      report_q.lock       <= lock_q;
      report_q.pilots     <= PILOT_COUNT_W'(decide_pilots_q);
      report_q.mismatches <= PILOT_COUNT_W'(decide_mismatches_q);
    end
  end

  assign report_o = report_q;

  // The top passes this polarization's signs on sign_i, and the detector
  // needs none of the estimator's or the exit's settings.
  logic unused_inputs;
  assign unused_inputs = ^{
    info_i.sign_x,
    info_i.sign_y,
    settings_i.k,
    settings_i.psel,
    settings_i.f,
    settings_i.seed_x,
    settings_i.seed_y,
    settings_i.bypass
  };

  // assertions
  `CYB_ASSERT(PilotsOnlyFramed, in_valid && (info_i.pilot != '0) |-> info_i.framed, clk_i, rst_ni)
  `CYB_ASSERT(AcceptedAtBoundary, in_valid && info_i.accepted |-> info_i.boundary, clk_i, rst_ni)
  `CYB_ASSERT(SettingsLegal, in_valid |-> settings_legal(settings_i), clk_i, rst_ni)
  `CYB_ASSERT(OneDeclaration, $onehot0({decide_acq_q, decide_slip_q, decide_loss_q}), clk_i, rst_ni)
  `CYB_ASSERT(AtMostOneReaches, entry_votes_q |-> $onehot0(reaches), clk_i, rst_ni)
  `CYB_ASSERT(PilotCount, report_q.pilots <= PILOT_COUNT_W'(PILOT_SLOTS), clk_i, rst_ni)
  `CYB_ASSERT(MismatchCount, report_q.mismatches <= report_q.pilots, clk_i, rst_ni)
  `CYB_ASSERT(ReferenceOnDeclaration,
              (c_ref_q != $past(c_ref_q)) |-> decide_acq_q || decide_slip_q, clk_i, rst_ni)
  `CYB_ASSERT(AcquireOnlyUnlocked, decide_acq_q |-> !$past(lock_q), clk_i, rst_ni)
  `CYB_ASSERT(HistoryPacked, ((history_q + 1'b1) & history_q) == '0, clk_i, rst_ni)
  `CYB_ASSERT(NoPilotsBeforeEntry, !in_valid |-> (new_count == '0), clk_i, rst_ni)

  `CYB_COVER(CoverAcquisition, decide_acq_q, clk_i, rst_ni)
  `CYB_COVER(CoverRelock, decide_acq_q && !decide_first_q, clk_i, rst_ni)
  `CYB_COVER(CoverSlip, decide_slip_q, clk_i, rst_ni)
  `CYB_COVER(CoverLoss, decide_loss_q, clk_i, rst_ni)
  `CYB_COVER(CoverCorrectionOn, decide_restart_q, clk_i, rst_ni)
  `CYB_COVER(CoverRestartWithEvent, decide_restart_q && decide_issue_q, clk_i, rst_ni)
  `CYB_COVER(CoverFullHistory, &history_q, clk_i, rst_ni)
  `CYB_COVER(
      CoverReseedAgrees,
      (decide_acq_q || decide_slip_q) && ((decide_seed_q.state == ANCHOR_WAITING) || (decide_seed_q.state == ANCHOR_AFTER)),
      clk_i, rst_ni)
  `CYB_COVER(CoverGapAfterAgreement, gap, clk_i, rst_ni)

  // event start from the anchor
  step_mark_t step;
  age_t       start_age;
  lane_t      start_lane;

  // A down-step explains a slip of 1 and an up-step a slip of 3. Without
  // one, the start is the symbol after the mark.
  always_comb begin
    step = '0;
    if (decide_k_q == SlipDown) begin
      step = anchor_q.down;
    end else if (decide_k_q == SlipUp) begin
      step = anchor_q.up;
    end

    if (step.valid) begin
      start_age  = step.age;
      start_lane = lane_t'(SUB * step.sub);
    end else begin
      start_age  = anchor_q.mark.age;
      start_lane = lane_t'(PILOT_SPACING * anchor_q.mark.slot + 1);
    end
  end

  // locate register, depth DECIDE_DEPTH
  logic  locate_issue_q;
  logic  locate_restart_q;
  quad_t locate_restart_value_q;
  logic  locate_first_q;
  quad_t locate_value_q;
  age_t  locate_limit_q;
  age_t  locate_age_q;
  lane_t locate_lane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locate_issue_q         <= 1'b0;
      locate_restart_q       <= 1'b0;
      locate_restart_value_q <= '0;
      locate_first_q         <= 1'b0;
      locate_value_q         <= '0;
      locate_limit_q         <= '0;
      locate_age_q           <= '0;
      locate_lane_q          <= '0;
    end else begin
      locate_issue_q         <= decide_issue_q;
      locate_restart_q       <= decide_restart_q;
      locate_restart_value_q <= decide_restart_value_q;
      locate_first_q         <= decide_first_q;
      locate_value_q         <= c_ref_q;
      locate_limit_q         <= decide_limit_q;
      locate_age_q           <= start_age;
      locate_lane_q          <= start_lane;
    end
  end

  // lower limit, two registers to depth EVENT_DEPTH - 1
  logic  [1:0] limit_issue_q;
  logic  [1:0] limit_restart_q;
  quad_t [1:0] limit_restart_value_q;
  quad_t [1:0] limit_value_q;
  age_t  [1:0] limit_age_q;
  lane_t [1:0] limit_lane_q;
  age_t        limited_age;
  lane_t       limited_lane;

  always_comb begin
    limited_age  = locate_age_q;
    limited_lane = locate_lane_q;
    if (locate_first_q || (locate_age_q > locate_limit_q)) begin
      limited_age  = locate_limit_q;
      limited_lane = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_issue_q <= '0;
      limit_restart_q <= '0;
      limit_restart_value_q <= '0;
      limit_value_q <= '0;
      limit_age_q <= '0;
      limit_lane_q <= '0;
    end else begin
      limit_issue_q <= {limit_issue_q[0], locate_issue_q};
      limit_restart_q <= {limit_restart_q[0], locate_restart_q};
      limit_restart_value_q <= {limit_restart_value_q[0], locate_restart_value_q};
      limit_value_q <= {limit_value_q[0], locate_value_q};
      limit_age_q <= {limit_age_q[0], limited_age};
      limit_lane_q <= {limit_lane_q[0], limited_lane};
    end
  end

  // previous event limit and issue, depth EVENT_DEPTH
  logic       last_valid_q;
  age_t       last_age_q;
  lane_t      last_lane_q;
  age_t       last_age;
  logic       previous_valid;
  age_t       previous_age;
  lane_t      previous_lane;
  logic       before_last;
  age_t       final_age;
  lane_t      final_lane;
  cpr_event_t event_q;

  // A restart at lane 0 of the deciding cycle is the previous event of the
  // declaration issued with it.
  assign last_age = age_next(last_age_q);
  assign previous_valid = last_valid_q || limit_restart_q[1];
  assign previous_age = limit_restart_q[1] ? '0 : last_age;
  assign previous_lane = limit_restart_q[1] ? '0 : last_lane_q;
  assign before_last = previous_valid && position_before(
      limit_age_q[1], limit_lane_q[1], previous_age, previous_lane
  );
  assign final_age = before_last ? previous_age : limit_age_q[1];
  assign final_lane = before_last ? previous_lane : limit_lane_q[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_age_q   <= AgeBeyond;
      last_lane_q  <= '0;
      event_q      <= '0;
    end else begin
      last_valid_q <= previous_valid || limit_issue_q[1];
      last_age_q <= limit_issue_q[1] ? final_age : previous_age;
      last_lane_q <= limit_issue_q[1] ? final_lane : previous_lane;
      event_q <= '{
          valid: limit_issue_q[1],
          back: limit_issue_q[1] ? final_age : '0,
          lane: limit_issue_q[1] ? final_lane : '0,
          value: limit_issue_q[1] ? limit_value_q[1] : '0,
          restart: limit_restart_q[1],
          restart_value: limit_restart_q[1] ? limit_restart_value_q[1] : '0
      };
    end
  end

  assign event_o = event_q;

`ifndef SYNTHESIS
  // decisions not yet handed to the delay line, for the top's checks
  logic events_pending;

  assign events_pending = decide_issue_q || decide_restart_q || locate_issue_q ||
      locate_restart_q || (limit_issue_q != '0) || (limit_restart_q != '0) || event_q.valid ||
      event_q.restart;
`endif

  `CYB_ASSERT(EventBackInRange, event_q.valid |-> (event_q.back <= BACK_W'(BACK_LIMIT)), clk_i,
              rst_ni)
  `CYB_ASSERT(EventLaneInRange, event_q.valid |-> (event_q.lane < lane_t'(LANES)), clk_i, rst_ni)
  `CYB_ASSERT(EventsInOrder, limit_issue_q[1] && previous_valid |-> !position_before(
                             final_age, final_lane, previous_age, previous_lane), clk_i, rst_ni)
  `CYB_ASSERT(StartFromAnchor, decide_issue_q |-> (anchor_q.state != ANCHOR_EMPTY), clk_i, rst_ni)
  `CYB_ASSERT(SeedHoldsPilots,
              decide_acq_q || decide_slip_q |-> (decide_seed_q.state != ANCHOR_EMPTY), clk_i,
              rst_ni)

  `CYB_COVER(CoverStepStart, decide_issue_q && !decide_first_q && step.valid, clk_i, rst_ni)
  `CYB_COVER(CoverNoAgreement, decide_issue_q && (anchor_q.state == ANCHOR_FIRST), clk_i, rst_ni)
  `CYB_COVER(CoverLowerLimit, locate_issue_q && !locate_first_q && (locate_age_q > locate_limit_q),
             clk_i, rst_ni)
  `CYB_COVER(CoverPreviousLimit, limit_issue_q[1] && before_last, clk_i, rst_ni)

endmodule
