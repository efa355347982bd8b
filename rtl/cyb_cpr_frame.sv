// Frame flywheel, pilot slots and pilot PRBS at the pipeline entry
//
// We classify the frame-start bit of the input register against the flywheel
// and the candidate of an unexpected frame start, and take the settings
// snapshot at every accepted frame start. The expected and candidate tests
// are registered one tick ahead, so take_o is a few gates from the pins.
// The pilot slots of the cycle follow from P and fc, and each
// polarization's PRBS moves two steps per pilot in one closed-form jump.

`include "cyb_assert.svh"

module cyb_cpr_frame
  import cyb_cpr_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          adv_i,
    input  logic          frame_start_i,
    input  settings_t     active_i,
    input  epoch_t        epoch_i,
    output logic          take_o,
    output settings_t     settings_o,
    output epoch_t        epoch_o,
    output frame_info_t   info_o,
    output frame_report_t report_o
);

  localparam int unsigned SlotW = $clog2(PILOT_SLOTS);
  localparam int unsigned PrbsStepsMax = 2 * PILOT_SLOTS;
  localparam int unsigned PselCount = 1 << $bits(psel_e);

  typedef logic [2*PILOT_SLOTS-1:0] signs_t;
  typedef logic [PrbsStepsMax-1:0] prbs_bits_t;
  typedef logic [PILOT_SLOTS-1:0] slots_t;
  typedef slots_t [PselCount-1:0][1:0] slot_table_t;

  // Slot p is lane 28p, and every pilot period divides two cycles, so the
  // pilot slots of a cycle follow from P and the parity of fc alone.
  function automatic slot_table_t slot_table();
    for (int psel = 0; psel < PselCount; psel++) begin
      for (int parity = 0; parity < 2; parity++) begin
        for (int p = 0; p < PILOT_SLOTS; p++) begin
          slot_table[psel][parity][p] = ((LANES * parity + PILOT_SPACING * p) %
                                         pilot_period(psel_e'(psel))) == 0;
        end
      end
    end
  endfunction

  localparam slot_table_t PilotSlots = slot_table();

  // The first outputs after a state all come from the state itself, because
  // the feedback taps are 14 and 15 places back, so up to eight steps are a
  // single layer of XORs.
  function automatic prbs_bits_t prbs_outputs(seed_t state);
    for (int t = 0; t < PrbsStepsMax; t++) begin
      prbs_outputs[t] = state[SEED_W-1-t] ^ state[SEED_W-2-t];
    end
  endfunction

  function automatic seed_t prbs_advance(seed_t state, int unsigned steps);
    prbs_bits_t bits;
    bits = prbs_outputs(state);
    prbs_advance = state;
    for (int t = 0; t < PrbsStepsMax; t++) begin
      if (t < int'(steps)) begin
        prbs_advance = {prbs_advance[SEED_W-2:0], bits[t]};
      end
    end
  endfunction

  // Reference for the assertions: eight package steps, with the state after
  // the given number of them above the output bits.
  function automatic logic [SEED_W+PrbsStepsMax-1:0] prbs_reference(seed_t state,
                                                                    int unsigned steps);
    logic [SEED_W:0] next;
    seed_t current;
    seed_t after;
    prbs_bits_t bits;
    current = state;
    after   = state;
    for (int t = 0; t < PrbsStepsMax; t++) begin
      next = prbs_step(current);
      bits[t] = next[0];
      current = next[SEED_W:1];
      if (t < int'(steps)) begin
        after = current;
      end
    end
    prbs_reference = {after, bits};
  endfunction

  // flywheel state
  framing_e   framing_q;
  framing_e   framing_d;
  frame_len_t fc_q;
  frame_len_t fc_d;
  logic       expect_q;
  logic       expect_d;
  logic       candidate_q;
  logic       candidate_d;
  frame_len_t candidate_left_q;
  frame_len_t candidate_left_d;
  logic       candidate_due_q;
  logic       candidate_due_d;
  settings_t  settings_q;
  settings_t  settings_d;
  epoch_t     epoch_q;

  logic       framed;
  logic       accepted;
  logic       missing;
  logic       unexpected;
  logic       boundary;

  // classification
  assign framed     = (framing_q != FRAMING_NONE);
  assign accepted   = frame_start_i && (!framed || expect_q || candidate_due_q);
  assign missing    = framed && expect_q && !frame_start_i;
  assign unexpected = framed && !expect_q && frame_start_i && !candidate_due_q;
  assign boundary   = accepted || missing;
  assign take_o     = adv_i && accepted;

  always_comb begin
    framing_d = framing_q;
    if (accepted) begin
      framing_d = FRAMING_CONFIRMED;
    end else if (missing || unexpected) begin
      framing_d = FRAMING_DOUBT;
    end

    fc_d = boundary ? '0 : fc_q + 1'b1;
    settings_d = accepted ? active_i : settings_q;
    expect_d = (framing_d != FRAMING_NONE) && (fc_d == settings_d.f - 1'b1);
  end

  // candidate of a new frame position
  always_comb begin
    candidate_d = candidate_q;
    candidate_left_d = candidate_left_q - 1'b1;
    if (accepted || candidate_due_q) begin
      candidate_d = 1'b0;
    end
    if (unexpected) begin
      candidate_d = 1'b1;
      // F of the set that this frame start would have taken
      candidate_left_d = active_i.f - 1'b1;
    end
    candidate_due_d = candidate_d && (candidate_left_d == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      framing_q        <= FRAMING_NONE;
      fc_q             <= '0;
      expect_q         <= 1'b0;
      candidate_q      <= 1'b0;
      candidate_left_q <= '0;
      candidate_due_q  <= 1'b0;
      settings_q       <= SETTINGS_RESET;
      epoch_q          <= '0;
    end else begin
      framing_q        <= framing_d;
      fc_q             <= fc_d;
      expect_q         <= expect_d;
      candidate_q      <= candidate_d;
      candidate_left_q <= candidate_left_d;
      candidate_due_q  <= candidate_due_d;
      settings_q       <= settings_d;
      if (accepted) begin
        epoch_q <= epoch_i;
      end
    end
  end

  assign settings_o = settings_q;
  assign epoch_o    = epoch_q;

  // pilot slots of the cycle
  logic [PILOT_SLOTS-1:0] pilot;
  logic [SlotW:0] pilot_count;

  always_comb begin
    pilot = PilotSlots[settings_d.psel][fc_d[0]];
    if (framing_d == FRAMING_NONE) begin
      pilot = '0;
    end

    pilot_count = '0;
    for (int p = 0; p < PILOT_SLOTS; p++) begin
      pilot_count = pilot_count + (SlotW + 1)'(pilot[p]);
    end
  end

  // PRBS of each polarization
  seed_t prbs_x_q;
  seed_t prbs_y_q;
  seed_t prbs_x_base;
  seed_t prbs_y_base;
  prbs_bits_t bits_x;
  prbs_bits_t bits_y;
  signs_t sign_x;
  signs_t sign_y;

  assign prbs_x_base = boundary ? settings_d.seed_x : prbs_x_q;
  assign prbs_y_base = boundary ? settings_d.seed_y : prbs_y_q;
  assign bits_x = prbs_outputs(prbs_x_base);
  assign bits_y = prbs_outputs(prbs_y_base);

  // Slot p takes the two bits of the pilots before it in this cycle.
  always_comb begin
    int unsigned index;
    index  = 0;
    sign_x = '0;
    sign_y = '0;
    for (int p = 0; p < PILOT_SLOTS; p++) begin
      if (pilot[p]) begin
        sign_x[2*p+:2] = bits_x[2*index+:2];
        sign_y[2*p+:2] = bits_y[2*index+:2];
        index++;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prbs_x_q <= SETTINGS_RESET.seed_x;
      prbs_y_q <= SETTINGS_RESET.seed_y;
    end else if (framing_d != FRAMING_NONE) begin
      prbs_x_q <= prbs_advance(prbs_x_base, 2 * pilot_count);
      prbs_y_q <= prbs_advance(prbs_y_base, 2 * pilot_count);
    end
  end

  // frame info and framing events, depth 1
  frame_info_t   info_q;
  frame_report_t report_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_q   <= '0;
      report_q <= '0;
    end else begin
      info_q.framed       <= (framing_d != FRAMING_NONE);
      info_q.boundary     <= boundary;
      info_q.accepted     <= accepted;
      info_q.votes        <= (framing_d == FRAMING_CONFIRMED);
      info_q.pilot        <= pilot;
      info_q.sign_x       <= sign_x;
      info_q.sign_y       <= sign_y;
      report_q.accepted   <= accepted;
      report_q.missing    <= missing;
      report_q.unexpected <= unexpected;
      report_q.framed     <= (framing_d == FRAMING_CONFIRMED);
    end
  end

  assign info_o   = info_q;
  assign report_o = report_q;

  // assertions
  `CYB_ASSERT(TakeOnAdvance, take_o |-> adv_i, clk_i, rst_ni)
  `CYB_ASSERT(OneFramingEvent, $onehot0({accepted, missing, unexpected}), clk_i, rst_ni)
  `CYB_ASSERT(SettingsLegal, settings_legal(settings_q), clk_i, rst_ni)
  `CYB_ASSERT(FcInFrame, framed |-> (fc_q < settings_q.f), clk_i, rst_ni)
  `CYB_ASSERT(CandidateOnlyInDoubt, candidate_q |-> (framing_q == FRAMING_DOUBT), clk_i, rst_ni)
  `CYB_ASSERT(PrbsNeverZero, (prbs_x_q != '0) && (prbs_y_q != '0), clk_i, rst_ni)
  `CYB_ASSERT(PrbsClosedForm, {prbs_advance(prbs_y_base, 2 * pilot_count
              ), bits_y} == prbs_reference(prbs_y_base, 2 * pilot_count), clk_i, rst_ni)
  `CYB_ASSERT(SetOnlyAtFrameStart, !info_q.accepted |-> (settings_q == $past(settings_q)
                                   ) && (epoch_q == $past(epoch_q)), clk_i, rst_ni)
  `CYB_ASSERT(PilotsOnlyFramed, !info_q.framed |-> (info_q.pilot == '0), clk_i, rst_ni)
  `CYB_ASSERT(BoundaryAtStart, info_q.accepted |-> info_q.boundary, clk_i, rst_ni)

  `CYB_COVER(CoverMissing, missing, clk_i, rst_ni)
  `CYB_COVER(CoverUnexpected, unexpected, clk_i, rst_ni)
  `CYB_COVER(CoverMoved, accepted && candidate_due_q && !expect_q, clk_i, rst_ni)
  `CYB_COVER(CoverOddCycle224, framed && (settings_d.psel == PSEL_224) && (pilot == '0), clk_i,
             rst_ni)

endmodule
