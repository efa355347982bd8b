// Carrier phase recovery: parameters, types and arithmetic shared by every unit

package cyb_cpr_pkg;

  // symbol geometry
  localparam int unsigned LANES = 112;
  localparam int unsigned SUB = 16;
  localparam int unsigned NUM_SUB = LANES / SUB;
  localparam int unsigned NUM_POL = 2;
  localparam int unsigned POL_X = 0;
  localparam int unsigned POL_Y = 1;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned SUB_W = $clog2(NUM_SUB);

  // 16QAM levels and decisions
  localparam int unsigned SAMPLE_W = 8;
  localparam int signed AMP = 16;
  localparam int signed LEVEL_INNER = AMP;
  localparam int signed LEVEL_OUTER = 3 * AMP;
  localparam int signed THRESHOLD = 2 * AMP;
  localparam int signed SAMPLE_LIMIT = 127;

  // test phases and rotation constants, 8 fraction bits
  localparam int unsigned PHASES = 16;
  localparam int unsigned PHASE_W = $clog2(PHASES);
  localparam int unsigned PHASE_MID = PHASES / 2;
  localparam int unsigned ROT_FRAC = 8;
  localparam int unsigned ROT_CONST_W = $clog2((1 << ROT_FRAC) + 1) + 1;  // -181 to 256
  // A turn keeps the magnitude, so a rotated component stays within sqrt(2)
  // of the sample range (-182 to 181 with rounding).
  localparam int unsigned ROT_W = SAMPLE_W + 1;

  // distances and sums
  localparam int signed ERR_MAX = 15;
  localparam int unsigned ERR_MAG_W = $clog2(ERR_MAX + 1);
  localparam int unsigned DIST_W = $clog2(2 * ERR_MAX * ERR_MAX + 1);  // 0 to 450
  localparam int unsigned METRIC_W = $clog2(SUB * 2 * ERR_MAX * ERR_MAX + 1);  // 0 to 7,200
  localparam int unsigned K_MAX = 3;
  // 2K + 1 sums, 0 to 50,400
  localparam int unsigned WINDOW_W = $clog2((2 * K_MAX + 1) * SUB * 2 * ERR_MAX * ERR_MAX + 1);

  // unwrapping, pilots and detection
  localparam int unsigned QUADRANTS = 4;
  localparam int unsigned QUAD_W = $clog2(QUADRANTS);
  localparam int unsigned SEED_W = 15;
  localparam int unsigned FRAME_W = 16;
  localparam int unsigned HISTORY = 8;
  localparam int unsigned VOTE_W = $clog2(HISTORY + 1);
  localparam int unsigned PILOT_SLOTS = 4;  // lanes 0, 28, 56, 84
  localparam int unsigned PILOT_SPACING = 28;
  localparam int unsigned SLOT_W = $clog2(PILOT_SLOTS);
  localparam int unsigned PILOT_COUNT_W = $clog2(PILOT_SLOTS + 1);
  localparam int unsigned BACK_LIMIT = 16;
  localparam int unsigned BACK_W = $clog2(BACK_LIMIT + 2);  // ages reach BACK_LIMIT + 1
  localparam int unsigned QUEUE_DEPTH = 20;

  // pipeline depths, in ticks. A register at depth d holds input cycle n
  // from the advance of tick n + d - 1 until the next advance; the input
  // register is depth 0, and the output register is depth LAT_TICKS + 1.
  localparam int unsigned LAT_TICKS = 34;
  localparam int unsigned DET_TICKS = 12;
  localparam int unsigned FRAME_DEPTH = 1;
  localparam int unsigned METRIC_DEPTH = 3;
  localparam int unsigned EST_DEPTH = 8;
  localparam int unsigned ROT_DEPTH = 10;
  localparam int unsigned DECIDE_DEPTH = DET_TICKS + 1;
  localparam int unsigned EVENT_DEPTH = 16;
  localparam int unsigned OUT_DEPTH = LAT_TICKS + 1;

  // resets
  localparam int unsigned RESET_STAGES = 2;

  // APB
  localparam int unsigned APB_AW = 12;
  localparam int unsigned APB_DW = 32;
  localparam int unsigned APB_PW = 3;
  localparam int unsigned EPOCH_W = 16;
  localparam int unsigned CNT_W = 48;
  localparam int unsigned CNT_HI_W = CNT_W - 32;

  localparam logic [APB_DW-1:0] CPR_ID = 32'hCA5D_CB51;

  typedef logic signed [SAMPLE_W-1:0] sample_t;

  typedef struct packed {
    sample_t i;
    sample_t q;
  } sym_t;

  typedef sym_t [LANES-1:0] sym_lanes_t;
  typedef sym_t [SUB-1:0] sym_sub_t;

  typedef struct packed {
    logic signed [ROT_W-1:0] i;
    logic signed [ROT_W-1:0] q;
  } rot_t;

  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic [QUAD_W-1:0] quad_t;
  typedef logic [DIST_W-1:0] dist_t;
  typedef logic [METRIC_W-1:0] metric_t;
  typedef metric_t [PHASES-1:0] metric_sub_t;  // M_j(b) of one sub-block
  typedef metric_sub_t [NUM_SUB-1:0] metric_cycle_t;
  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [EPOCH_W-1:0] epoch_t;

  // settings
  typedef enum logic [1:0] {
    PSEL_28  = 2'd0,
    PSEL_56  = 2'd1,
    PSEL_112 = 2'd2,
    PSEL_224 = 2'd3
  } psel_e;

  typedef logic [$clog2(K_MAX+1)-1:0] k_t;
  typedef logic [VOTE_W-1:0] vote_t;
  typedef logic [FRAME_W-1:0] frame_len_t;
  typedef logic [SEED_W-1:0] seed_t;

  typedef struct packed {
    k_t         k;
    psel_e      psel;
    vote_t      v;
    vote_t      t;
    frame_len_t f;
    seed_t      seed_x;
    seed_t      seed_y;
    logic       corr_en;
    logic       bypass;
  } settings_t;

  localparam settings_t SETTINGS_RESET = '{
      k: 2'd2,
      psel: PSEL_56,
      v: 4'd4,
      t: 4'd3,
      f: 16'd256,
      seed_x: 15'h7FFF,
      seed_y: 15'h5A5A,
      corr_en: 1'b1,
      bypass: 1'b0
  };

  // unwrap steps of one sub-block: located at its first symbol
  typedef struct packed {
    logic up;
    logic down;
  } step_t;

  typedef step_t [NUM_SUB-1:0] step_cycle_t;

  // estimator result of one cycle and polarization
  typedef struct packed {
    phase_t [NUM_SUB-1:0] b;
    quad_t [NUM_SUB-1:0]  q;
    step_cycle_t          step;
  } estimate_t;

  // framing of one input cycle, decided at entry. Pilot slot p is lane 28p;
  // sign bit 2p is I and 2p + 1 is Q of the sent pilot in that slot.
  typedef struct packed {
    logic                     framed;    // framing none is 0
    logic                     boundary;  // fc = 0
    logic                     accepted;  // an accepted frame start
    logic                     votes;     // framing confirmed after this cycle
    logic [PILOT_SLOTS-1:0]   pilot;
    logic [2*PILOT_SLOTS-1:0] sign_x;
    logic [2*PILOT_SLOTS-1:0] sign_y;
  } frame_info_t;

  // flywheel state of the frame unit
  typedef enum logic [1:0] {
    FRAMING_NONE      = 2'd0,
    FRAMING_CONFIRMED = 2'd1,
    FRAMING_DOUBT     = 2'd2
  } framing_e;

  // framing events of one tick, for the counters
  typedef struct packed {
    logic accepted;
    logic missing;
    logic unexpected;
    logic framed;
  } frame_report_t;

  // Events of one polarization issued by the decision on one cycle. A slip
  // or acquisition applies the new correction from lane `lane` of the cycle
  // `back` cycles before the deciding cycle. A restart (correction turned on
  // at a frame start) applies restart_value from lane 0 of the deciding cycle
  // itself, ahead of the other event.
  typedef struct packed {
    logic              valid;
    logic [BACK_W-1:0] back;
    lane_t             lane;
    quad_t             value;
    logic              restart;
    quad_t             restart_value;
  } cpr_event_t;

  // restart carried down the delay line with its own cycle
  typedef struct packed {
    logic  valid;
    quad_t value;
  } restart_t;

  // pilot and step positions in the detector's history
  typedef logic [BACK_W-1:0] age_t;
  typedef logic [SLOT_W-1:0] pilot_slot_t;
  typedef logic [SUB_W-1:0] sub_index_t;

  typedef struct packed {
    age_t        age;
    pilot_slot_t slot;
  } pilot_mark_t;

  typedef struct packed {
    logic       valid;
    age_t       age;
    sub_index_t sub;
  } step_mark_t;

  // interval of one pilot, which begins after the previous pilot position
  typedef struct packed {
    pilot_mark_t previous;
    pilot_mark_t pilot;
    step_mark_t  down;
    step_mark_t  up;
  } pilot_interval_t;

  // Slip start kept over the pilots since the last declaration. Waiting means
  // the newest pilot agreed. Otherwise the steps are those of the pilot after
  // the agreeing one, none when a cycle that did not vote came between them,
  // or those of the first pilot when none agreed.
  typedef enum logic [1:0] {
    ANCHOR_EMPTY   = 2'd0,
    ANCHOR_WAITING = 2'd1,
    ANCHOR_AFTER   = 2'd2,
    ANCHOR_FIRST   = 2'd3
  } anchor_e;

  // The mark is the agreeing pilot, or in ANCHOR_FIRST the pilot position
  // before the first pilot's interval.
  typedef struct packed {
    anchor_e     state;
    pilot_mark_t mark;
    step_mark_t  down;
    step_mark_t  up;
  } slip_anchor_t;

  // detector decisions of one cycle and polarization, for the counters
  typedef struct packed {
    logic                     slip;
    logic                     acq;
    logic                     loss;
    logic                     lock;
    logic [PILOT_COUNT_W-1:0] pilots;
    logic [PILOT_COUNT_W-1:0] mismatches;
  } det_report_t;

  // registers
  localparam logic [APB_AW-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_AW-1:0] ADDR_CAPS = 12'h004;
  localparam logic [APB_AW-1:0] ADDR_SCHED = 12'h008;
  localparam logic [APB_AW-1:0] ADDR_EST = 12'h010;
  localparam logic [APB_AW-1:0] ADDR_FRAME = 12'h014;
  localparam logic [APB_AW-1:0] ADDR_SEED_X = 12'h018;
  localparam logic [APB_AW-1:0] ADDR_SEED_Y = 12'h01C;
  localparam logic [APB_AW-1:0] ADDR_CTRL = 12'h020;
  localparam logic [APB_AW-1:0] ADDR_COMMIT = 12'h024;
  localparam logic [APB_AW-1:0] ADDR_EPOCH = 12'h028;
  localparam logic [APB_AW-1:0] ADDR_STATUS = 12'h02C;
  localparam logic [APB_AW-1:0] ADDR_ACT_EST = 12'h030;
  localparam logic [APB_AW-1:0] ADDR_ACT_FRAME = 12'h034;
  localparam logic [APB_AW-1:0] ADDR_ACT_SEED_X = 12'h038;
  localparam logic [APB_AW-1:0] ADDR_ACT_SEED_Y = 12'h03C;
  localparam logic [APB_AW-1:0] ADDR_ACT_CTRL = 12'h040;
  localparam logic [APB_AW-1:0] ADDR_IRQ_STATUS = 12'h050;
  localparam logic [APB_AW-1:0] ADDR_IRQ_ENABLE = 12'h054;
  localparam logic [APB_AW-1:0] ADDR_CNT_CLEAR = 12'h05C;
  localparam logic [APB_AW-1:0] ADDR_CNT_BASE = 12'h100;

  typedef enum int unsigned {
    CNT_SLIP_X     = 0,
    CNT_SLIP_Y     = 1,
    CNT_ACQ_X      = 2,
    CNT_ACQ_Y      = 3,
    CNT_LOSS_X     = 4,
    CNT_LOSS_Y     = 5,
    CNT_PILOT_X    = 6,
    CNT_PILOT_Y    = 7,
    CNT_MISM_X     = 8,
    CNT_MISM_Y     = 9,
    CNT_FRAMES     = 10,
    CNT_MISSING    = 11,
    CNT_UNEXPECTED = 12
  } counter_e;

  localparam int unsigned NUM_COUNTERS = 13;

  localparam int unsigned IRQ_SLIP_X = 0;
  localparam int unsigned IRQ_SLIP_Y = 1;
  localparam int unsigned IRQ_LOSS_X = 2;
  localparam int unsigned IRQ_LOSS_Y = 3;
  localparam int unsigned IRQ_FRAMING = 4;
  localparam int unsigned NUM_IRQ = 5;

  // rotation constants, round(256 cos phi_b) and round(256 sin phi_b)
  function automatic logic signed [ROT_CONST_W-1:0] rot_cos(phase_t b);
    unique case (b)
      4'd0: rot_cos = 10'sd181;
      4'd1, 4'd15: rot_cos = 10'sd198;
      4'd2, 4'd14: rot_cos = 10'sd213;
      4'd3, 4'd13: rot_cos = 10'sd226;
      4'd4, 4'd12: rot_cos = 10'sd237;
      4'd5, 4'd11: rot_cos = 10'sd245;
      4'd6, 4'd10: rot_cos = 10'sd251;
      4'd7, 4'd9: rot_cos = 10'sd255;
      default: rot_cos = 10'sd256;
    endcase
  endfunction

  function automatic logic signed [ROT_CONST_W-1:0] rot_sin(phase_t b);
    unique case (b)
      4'd0: rot_sin = -10'sd181;
      4'd1: rot_sin = -10'sd162;
      4'd2: rot_sin = -10'sd142;
      4'd3: rot_sin = -10'sd121;
      4'd4: rot_sin = -10'sd98;
      4'd5: rot_sin = -10'sd74;
      4'd6: rot_sin = -10'sd50;
      4'd7: rot_sin = -10'sd25;
      4'd9: rot_sin = 10'sd25;
      4'd10: rot_sin = 10'sd50;
      4'd11: rot_sin = 10'sd74;
      4'd12: rot_sin = 10'sd98;
      4'd13: rot_sin = 10'sd121;
      4'd14: rot_sin = 10'sd142;
      4'd15: rot_sin = 10'sd162;
      default: rot_sin = 10'sd0;
    endcase
  endfunction

  // Test rotation by -phi_b with round half up. The metric calls it with a
  // constant b, so synthesis builds constant multipliers there.
  function automatic rot_t rotate_fine(sym_t x, phase_t b);
    logic signed [ROT_CONST_W-1:0] c;
    logic signed [ROT_CONST_W-1:0] s;
    logic signed [SAMPLE_W+ROT_CONST_W:0] sum_i;
    logic signed [SAMPLE_W+ROT_CONST_W:0] sum_q;
    c = rot_cos(b);
    s = rot_sin(b);
    sum_i = x.i * c + x.q * s + (1 <<< (ROT_FRAC - 1));
    sum_q = x.q * c - x.i * s + (1 <<< (ROT_FRAC - 1));
    rotate_fine.i = ROT_W'(sum_i >>> ROT_FRAC);
    rotate_fine.q = ROT_W'(sum_q >>> ROT_FRAC);
  endfunction

  // decision error of one rotated component, saturated to +-ERR_MAX
  function automatic logic signed [ERR_MAG_W:0] decision_error(logic signed [ROT_W-1:0] v);
    int level;
    int error;
    if (int'(v) < -THRESHOLD) level = -LEVEL_OUTER;
    else if (int'(v) < 0) level = -LEVEL_INNER;
    else if (int'(v) < THRESHOLD) level = LEVEL_INNER;
    else level = LEVEL_OUTER;
    error = int'(v) - level;
    if (error > ERR_MAX) error = ERR_MAX;
    else if (error < -ERR_MAX) error = -ERR_MAX;
    decision_error = (ERR_MAG_W + 1)'(error);
  endfunction

  // squared distance of a rotated symbol to its decision
  function automatic dist_t distance(rot_t v);
    logic signed [ERR_MAG_W:0] error_i;
    logic signed [ERR_MAG_W:0] error_q;
    error_i  = decision_error(v.i);
    error_q  = decision_error(v.q);
    distance = DIST_W'(int'(error_i) * int'(error_i) + int'(error_q) * int'(error_q));
  endfunction

  // saturation of a rotated component to the symmetric sample range
  function automatic sample_t saturate(logic signed [ROT_W-1:0] v);
    int value;
    value = int'(v);
    if (value > SAMPLE_LIMIT) value = SAMPLE_LIMIT;
    else if (value < -SAMPLE_LIMIT) value = -SAMPLE_LIMIT;
    saturate = sample_t'(value);
  endfunction

  // rotation by k quarter turns clockwise, (-j)^k. The input must lie in
  // -127 to 127, so the negations never overflow.
  function automatic sym_t rotate_quarter(sym_t x, quad_t k);
    unique case (k)
      2'd0: rotate_quarter = x;
      2'd1: rotate_quarter = '{i: x.q, q: -x.i};
      2'd2: rotate_quarter = '{i: -x.i, q: -x.q};
      default: rotate_quarter = '{i: -x.q, q: x.i};
    endcase
  endfunction

  // quadrant from the sign bits, zero counted as positive
  function automatic quad_t quadrant(sym_t x);
    unique case ({
      x.i[SAMPLE_W-1], x.q[SAMPLE_W-1]
    })
      2'b00:   quadrant = 2'd0;
      2'b10:   quadrant = 2'd1;
      2'b11:   quadrant = 2'd2;
      default: quadrant = 2'd3;
    endcase
  endfunction

  // pilot PRBS x^15 + x^14 + 1: one step returns the output bit in bit 0
  // and the next state above it
  function automatic logic [SEED_W:0] prbs_step(seed_t state);
    logic out;
    out = state[SEED_W-1] ^ state[SEED_W-2];
    prbs_step = {state[SEED_W-2:0], out, out};
  endfunction

  // V in 1 to HISTORY, and V/2 < T <= V
  function automatic logic votes_legal(vote_t v, vote_t t);
    votes_legal = (v != '0) && (v <= vote_t'(HISTORY)) && (t <= v) && ({t, 1'b0} > {1'b0, v});
  endfunction

  // A set that software can make active. K, P and the control bits take
  // every value, so they are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic settings_legal(settings_t settings);
    settings_legal = votes_legal(settings.v, settings.t) && (settings.f != '0) &&
        (settings.seed_x != '0) && (settings.seed_y != '0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // the pilot period in symbols
  function automatic int unsigned pilot_period(psel_e psel);
    unique case (psel)
      PSEL_28:  pilot_period = 28;
      PSEL_56:  pilot_period = 56;
      PSEL_112: pilot_period = 112;
      default:  pilot_period = 224;
    endcase
  endfunction

endpackage
