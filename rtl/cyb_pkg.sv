// Cayambe-SDFEC shared parameters, types and GF(2^9) helpers

package cyb_pkg;

  // block geometry
  localparam int unsigned BLK_ROWS = 216;
  localparam int unsigned BLK_COLS = 216;
  localparam int unsigned PAYLOAD_COLS = 180;
  localparam int unsigned PARITY_COLS = 36;
  localparam int unsigned GROUP_ROWS = 12;
  localparam int unsigned NUM_GROUPS = 18;
  localparam int unsigned GROUP_W = $clog2(NUM_GROUPS);
  localparam int unsigned SLOT_TICKS = NUM_GROUPS;
  localparam int unsigned TILE = 12;

  // component code: BCH(511,475), t = 4, shortened to 432
  localparam int unsigned GF_M = 9;
  localparam int unsigned GF_ORDER = 511;
  localparam logic [GF_M-1:0] GF_POLY_LOW = 9'h011;  // x^9 + x^4 + 1
  localparam int unsigned CW_LEN = 432;
  localparam int unsigned CW_HALF = 216;
  localparam int unsigned CW_SHORTENED = 79;
  localparam int unsigned BCH_T = 4;
  localparam int unsigned NUM_SYND = 4;  // S1, S3, S5, S7
  localparam int unsigned CW_PER_TICK = 12;

  // soft decoding
  localparam int unsigned LRP_NUM = 8;
  localparam int unsigned TP_MAX = 93;
  localparam int unsigned LLR_W = 6;
  localparam int unsigned EXT_W = 6;
  localparam int unsigned MAG_W = 5;
  localparam int signed LLR_LIMIT = 31;
  localparam int unsigned ALPHA_W = 5;  // unsigned, value / 16
  localparam int unsigned ALPHA_FRAC = 4;
  localparam int unsigned BETA_W = 5;  // unsigned, LLR units
  localparam int unsigned TP_W = 7;
  localparam int unsigned METRIC_W = 9;
  localparam int unsigned POS_W = 9;
  localparam int unsigned NUM_SOFT = 3;
  localparam int unsigned NUM_HARD = 2;
  localparam int unsigned NUM_STAGES = NUM_SOFT + NUM_HARD;

  // pass schedule, in ticks
  //
  // Per-step depth of a soft stage. The lane depth is shared with the hard
  // stage, so a change to the lane moves L_SOFT and L_HARD together.
  localparam int unsigned D_READ = 1;  // slice read register
  localparam int unsigned D_SOFT_IN = 1;  // r = L + alpha * W, saturated in the tournament
  localparam int unsigned D_LRP = 5;  // syndrome and 8-of-432 tournament
  localparam int unsigned D_LRP_SYND = 1;  // LRP column syndromes, lane input
  localparam int unsigned D_LANE = 8;  // pattern syndrome, locator, roots, check
  localparam int unsigned D_METRIC = 2;  // reliability look-up and metric sum
  localparam int unsigned D_BEST = 3;  // best and competitor
  localparam int unsigned D_EXT = 1;  // extrinsic and write register
  localparam int unsigned L_SOFT        = D_READ + D_SOFT_IN + D_LRP + D_LRP_SYND + D_LANE
                                          + D_METRIC + D_BEST + D_EXT;
  // Per-step depth of a hard stage
  localparam int unsigned D_HARD_SYND = 1;  // decision syndrome
  localparam int unsigned D_FLIP = 1;  // guard and flip mask
  localparam int unsigned L_HARD = D_READ + D_HARD_SYND + D_LANE + D_FLIP;

  // Extra spacing between stage s and s+1 (e_s). O_1 = 0, O_(s+1) = O_s + 36 + e_s.
  // The latency allows about 25 ticks in all. They go between the soft stages,
  // where each tick of spacing lets more of the previous pass's writes land
  // before the next pass reads.
  localparam int unsigned E_GAP[NUM_STAGES-1] = '{7, 7, 7, 2};

  function automatic int unsigned stage_offset(input int unsigned stage);
    int unsigned offset;
    offset = 0;
    for (int unsigned s = 1; s < stage; s++) begin
      offset += 2 * SLOT_TICKS + E_GAP[s-1];
    end
    return offset;
  endfunction

  localparam int unsigned O_STAGE[NUM_STAGES] = '{
      stage_offset(1),
      stage_offset(2),
      stage_offset(3),
      stage_offset(4),
      stage_offset(5)
  };

  // egress reads row group g of B(n) in tick 18n + g + LAT_TICKS
  localparam int unsigned LAT_TICKS = O_STAGE[NUM_STAGES-1] + 2 * SLOT_TICKS + L_HARD;
  localparam int unsigned R_IN = 2;  // pin register and advance decision
  localparam int unsigned R_OUT = 2;  // egress read and output register
  localparam int unsigned LATENCY_FULL = LAT_TICKS + R_IN + R_OUT;
  localparam int unsigned FLUSH_BLOCKS = (LAT_TICKS + SLOT_TICKS - 1) / SLOT_TICKS;

  // descriptor ring and block tags
  localparam int unsigned RING_DEPTH = 16;
  localparam int unsigned TAG_W = $clog2(RING_DEPTH);

  // control and status widths
  localparam int unsigned EPOCH_W = 16;
  localparam int unsigned UNC_W = 8;
  localparam int unsigned CORR_W = 16;
  localparam int unsigned COUNT_W = 48;
  localparam int unsigned APB_AW = 12;
  localparam int unsigned APB_DW = 32;
  localparam int unsigned APB_PW = 3;

  // field types
  typedef logic [GF_M-1:0] gf_t;
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic signed [EXT_W-1:0] ext_t;
  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [TP_W-1:0] tp_t;
  typedef logic [ALPHA_W-1:0] alpha_t;
  typedef logic [BETA_W-1:0] beta_t;
  typedef logic [METRIC_W-1:0] metric_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [UNC_W-1:0] unc_t;

  // row group of a block, and row within a group
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [$clog2(GROUP_ROWS)-1:0] row_t;

  localparam group_t LastGroup = group_t'(NUM_GROUPS - 1);

  // syndrome set (S1, S3, S5, S7)
  typedef struct packed {
    gf_t s7;
    gf_t s5;
    gf_t s3;
    gf_t s1;
  } synd_t;

  // lane result: up to four error locators X = alpha^(431 - p)
  localparam int unsigned LOC_COUNT_W = $clog2(BCH_T + 1);

  typedef struct packed {
    logic                   ok;
    logic [LOC_COUNT_W-1:0] count;
    gf_t [BCH_T-1:0]        loc;
  } bch_result_t;

  // reliability of each field element, indexed by locator
  typedef mag_t [GF_ORDER:0] mag_table_t;

  // candidate flip set: LRP part, and the corrections off the LRPs
  typedef struct packed {
    logic [LRP_NUM-1:0] lrp_flips;
    logic [BCH_T-1:0]   keep;
    gf_t [BCH_T-1:0]    loc;
  } flip_set_t;

  typedef struct packed {
    logic      valid;
    metric_t   metric;
    flip_set_t flips;
  } candidate_t;

  // BCH lane pipeline

  // elimination, three pivot bits per stage
  localparam int unsigned LANE_PIVOTS = 3;
  localparam int unsigned LANE_CLEARED_LOW = LANE_PIVOTS;
  localparam int unsigned LANE_CLEARED_HIGH = 2 * LANE_PIVOTS;

  // Locator forms, chosen from det (Peterson's determinant) and S1
  typedef enum logic [1:0] {
    MODE_ZERO,       // det = 0, S1 = 0: only S = 0 decodes
    MODE_LOW,        // det = 0, S1 != 0: degree 1 or 2
    MODE_HIGH,       // det != 0, S1 = 0: degree 3 or 4, already affine
    MODE_HIGH_SHIFT  // det != 0, S1 != 0: degree 3 or 4, shifted and inverted
  } lane_mode_e;

  // elimination state: image = L(preimage) for every pair, target = r + L(partial)
  typedef struct packed {
    gf_t [GF_M-1:0]  image;
    gf_t [GF_M-1:0]  preimage;
    logic [GF_M-1:0] pivot;
    gf_t             target;
    gf_t             partial;
    logic            conflict;
  } lane_system_t;

  // Stage contents

  typedef struct packed {
    synd_t               synd;
    synd_t [LRP_NUM-1:0] lrp;
    logic                chain;
  } lane_input_t;

  typedef struct packed {
    gf_t  s1;
    gf_t  s3_sum;     // S3 + S1^3
    gf_t  det;
    gf_t  num2;       // det * sigma2
    gf_t  num4;       // det * sigma4
    logic synd_zero;
    logic newton_ok;  // a locator of degree 2 or less reproduces S7
    logic chain;
  } lane_poly_t;

  typedef struct packed {
    gf_t coef4;
    gf_t coef2;
    gf_t coef1;
    gf_t rhs;
    gf_t shift_scaled;
    gf_t scale_15;
    lane_mode_e mode;
    logic synd_zero;
    logic newton_ok;
    logic chain;
  } lane_affine_t;

  // Images and targets are stored without the bits that earlier steps cleared
  typedef struct packed {
    logic [GF_M-1:0][GF_M-1:LANE_CLEARED_LOW] image;
    gf_t [GF_M-1:0]                           preimage;
    logic [GF_M-1:0]                          pivot;
    logic [GF_M-1:LANE_CLEARED_LOW]           target;
    gf_t                                      partial;
    logic                                     conflict;
    gf_t                                      shift;
    lane_mode_e                               mode;
    logic                                     synd_zero;
    logic                                     newton_ok;
    logic                                     chain;
  } lane_system_low_t;

  typedef struct packed {
    logic [GF_M-1:0][GF_M-1:LANE_CLEARED_HIGH] image;
    gf_t [GF_M-1:0]                            preimage;
    logic [GF_M-1:0]                           pivot;
    logic [GF_M-1:LANE_CLEARED_HIGH]           target;
    gf_t                                       partial;
    logic                                      conflict;
    gf_t                                       shift;
    lane_mode_e                                mode;
    logic                                      synd_zero;
    logic                                      newton_ok;
    logic                                      chain;
  } lane_system_high_t;

  typedef struct packed {
    gf_t base;
    gf_t kernel1;
    gf_t kernel2;
    gf_t shift;
    lane_mode_e mode;
    logic solved;
    logic chain;
  } lane_roots_t;

  typedef struct packed {
    gf_t [BCH_T-1:0] loc;
    logic            solved;
    logic            chain;
  } lane_locs_t;

  // selector: best candidate, and best with another flip set
  typedef struct packed {
    candidate_t best;
    candidate_t second;
  } leader_pair_t;

  // selector lane register
  typedef struct packed {
    logic             valid;
    flip_set_t        flips;
    mag_t [BCH_T-1:0] corr_mag;
  } select_lane_t;

  // decoding profile
  typedef struct packed {
    tp_t    tp;
    alpha_t alpha;
    beta_t  beta;
  } soft_cfg_t;

  typedef struct packed {
    soft_cfg_t [NUM_SOFT-1:0] soft_stage;
    logic [NUM_HARD-1:0]      hard_en;
    logic [NUM_HARD-1:0]      anchor;
    logic                     bypass;
  } profile_t;

  // block descriptor, as carried down a stage pipeline with each group
  typedef struct packed {
    logic     valid;
    logic     aborted;
    tag_t     tag;
    epoch_t   epoch;
    profile_t profile;
    logic     chain_start;
    logic     chain_next;
  } desc_t;

  // ingress block alignment
  typedef enum logic [1:0] {
    INGRESS_HUNT,
    INGRESS_LOCKED,
    INGRESS_EXPECT,
    INGRESS_FILL
  } ingress_state_e;

  // descriptor ring entry
  typedef struct packed {
    epoch_t   epoch;
    profile_t profile;
    logic     chain_start;
    logic     chain_next;
  } ring_entry_t;

  // side band of the BCH lanes, one per lane stage
  typedef struct packed {
    logic valid;
    tp_t  tp;
    logic chain_start;
  } bch_band_t;

  // control word that travels with each codeword group down a stage
  typedef struct packed {
    logic   valid;
    group_t group;
    desc_t  desc;
  } ctl_t;

  // hard stage: column of a row decode's one flip in the row part, as group and row
  typedef struct packed {
    logic   valid;
    group_t group;
    row_t   row;
  } hard_own_flip_t;

  // per-block status word on status_o
  typedef struct packed {
    epoch_t                epoch;
    logic                  chain_start;
    logic                  chain_next;
    logic                  chain_end;
    unc_t [NUM_STAGES-1:0] uncorr;
    logic [CORR_W-1:0]     corr_ones;
    logic [CORR_W-1:0]     corr_zeros;
  } status_t;

  // ingress events towards cyb_ctrl
  typedef struct packed {
    logic missing;
    logic misplaced;
  } sync_event_t;

  // register map (byte addresses)
  typedef enum logic [APB_AW-1:0] {
    REG_ID           = 12'h000,
    REG_CAPS         = 12'h004,
    REG_SCHED        = 12'h008,
    REG_SOFT1        = 12'h010,
    REG_SOFT2        = 12'h014,
    REG_SOFT3        = 12'h018,
    REG_HARD         = 12'h01C,
    REG_BYPASS       = 12'h020,
    REG_COMMIT       = 12'h024,
    REG_EPOCH        = 12'h028,
    REG_ACT_SOFT1    = 12'h030,
    REG_ACT_SOFT2    = 12'h034,
    REG_ACT_SOFT3    = 12'h038,
    REG_ACT_HARD     = 12'h03C,
    REG_ACT_BYPASS   = 12'h040,
    REG_IRQ_STATUS   = 12'h050,
    REG_IRQ_ENABLE   = 12'h054,
    REG_IRQ_CFG      = 12'h058,
    REG_CNT_CLEAR    = 12'h05C,
    REG_CNT_UNC1_LO  = 12'h100,
    REG_CNT_UNC1_HI  = 12'h104,
    REG_CNT_UNC2_LO  = 12'h108,
    REG_CNT_UNC2_HI  = 12'h10C,
    REG_CNT_UNC3_LO  = 12'h110,
    REG_CNT_UNC3_HI  = 12'h114,
    REG_CNT_UNC4_LO  = 12'h118,
    REG_CNT_UNC4_HI  = 12'h11C,
    REG_CNT_UNC5_LO  = 12'h120,
    REG_CNT_UNC5_HI  = 12'h124,
    REG_CNT_ONES_LO  = 12'h128,
    REG_CNT_ONES_HI  = 12'h12C,
    REG_CNT_ZEROS_LO = 12'h130,
    REG_CNT_ZEROS_HI = 12'h134,
    REG_CNT_BLOCK_LO = 12'h138,
    REG_CNT_BLOCK_HI = 12'h13C,
    REG_CNT_FLAG_LO  = 12'h140,
    REG_CNT_FLAG_HI  = 12'h144,
    REG_CNT_MISS_LO  = 12'h148,
    REG_CNT_MISS_HI  = 12'h14C,
    REG_CNT_MISP_LO  = 12'h150,
    REG_CNT_MISP_HI  = 12'h154
  } reg_addr_e;

  localparam int unsigned NUM_COUNTERS = 11;
  localparam logic [APB_DW-1:0] CYB_ID = 32'hCA5D_FEC1;

  typedef enum logic [3:0] {
    CNT_UNC1  = 4'd0,
    CNT_UNC2  = 4'd1,
    CNT_UNC3  = 4'd2,
    CNT_UNC4  = 4'd3,
    CNT_UNC5  = 4'd4,
    CNT_ONES  = 4'd5,
    CNT_ZEROS = 4'd6,
    CNT_BLOCK = 4'd7,
    CNT_FLAG  = 4'd8,
    CNT_MISS  = 4'd9,
    CNT_MISP  = 4'd10
  } counter_e;

  // interrupt causes
  localparam int unsigned IRQ_UNCORR = 0;
  localparam int unsigned IRQ_RESYNC = 1;
  localparam int unsigned IRQ_NUM = 2;

  // reset values of the profile
  localparam int unsigned TP_DEFAULT[NUM_SOFT] = '{42, 15, 15};
  localparam alpha_t ALPHA_DEFAULT[NUM_SOFT] = '{alpha_t'(8), alpha_t'(10), alpha_t'(12)};
  localparam beta_t BETA_DEFAULT[NUM_SOFT] = '{beta_t'(8), beta_t'(10), beta_t'(12)};

  // The anchor guard of stage 4 blocks repairs of R4's own miscorrections, so
  // only stage 5 has it on at reset.
  localparam logic [NUM_HARD-1:0] ANCHOR_DEFAULT = 2'b10;

  // tp is limited to the lanes of the build
  function automatic tp_t tp_default(input int unsigned stage, input int unsigned lanes);
    int unsigned want;
    want = 0;
    for (int unsigned s = 0; s < NUM_SOFT; s++) begin
      if (stage == s) want = TP_DEFAULT[s];
    end
    return tp_t'((want > lanes) ? lanes : want);
  endfunction

  function automatic profile_t profile_default(input int unsigned lanes);
    profile_t p;
    for (int unsigned s = 0; s < NUM_SOFT; s++) begin
      p.soft_stage[s].tp    = tp_default(s, lanes);
      p.soft_stage[s].alpha = ALPHA_DEFAULT[s];
      p.soft_stage[s].beta  = BETA_DEFAULT[s];
    end
    p.hard_en = '1;
    p.anchor  = ANCHOR_DEFAULT;
    p.bypass  = 1'b0;
    return p;
  endfunction

  // GF(2^9) arithmetic

  function automatic gf_t gf_mul(input gf_t a, input gf_t b);
    logic [2*GF_M-2:0] prod;
    prod = '0;
    for (int i = 0; i < GF_M; i++) begin
      if (b[i]) prod ^= ({{(GF_M - 1) {1'b0}}, a} << i);
    end
    for (int i = 2 * GF_M - 2; i >= GF_M; i--) begin
      if (prod[i]) begin
        prod[i] = 1'b0;
        prod[i-GF_M+:GF_M] ^= GF_POLY_LOW;
      end
    end
    return prod[GF_M-1:0];
  endfunction

  function automatic gf_t gf_sq(input gf_t a);
    return gf_mul(a, a);
  endfunction

  // a^(2^k), a linear map
  function automatic gf_t gf_sq_n(input gf_t a, input int unsigned k);
    gf_t x;
    x = a;
    for (int unsigned i = 0; i < k; i++) x = gf_sq(x);
    return x;
  endfunction

  // a^-1 = a^(2^9 - 2), zero maps to zero
  function automatic gf_t gf_inv(input gf_t a);
    gf_t a3;
    gf_t a15;
    gf_t a255;
    a3   = gf_mul(gf_sq(a), a);
    a15  = gf_mul(gf_sq_n(a3, 2), a3);
    a255 = gf_mul(gf_sq_n(a15, 4), a15);
    return gf_sq(a255);
  endfunction

  // square root: a^(2^8)
  function automatic gf_t gf_sqrt(input gf_t a);
    return gf_sq_n(a, GF_M - 1);
  endfunction

  // elaboration-time helpers

  function automatic gf_t gf_alpha_pow(input int unsigned k);
    gf_t result;
    gf_t base;
    int unsigned e;
    result = gf_t'(1);
    base   = gf_t'(2);
    e      = k % GF_ORDER;
    while (e != 0) begin
      if (e[0]) result = gf_mul(result, base);
      base = gf_sq(base);
      e    = e >> 1;
    end
    return result;
  endfunction

  // locator of codeword position p (0 .. 431)
  function automatic gf_t pos_locator(input int unsigned p);
    return gf_alpha_pow(CW_LEN - 1 - p);
  endfunction

  function automatic synd_t pos_synd(input int unsigned p);
    synd_t s;
    gf_t   x;
    x    = pos_locator(p);
    s.s1 = x;
    s.s3 = gf_mul(gf_sq(x), x);
    s.s5 = gf_mul(s.s3, gf_sq(x));
    s.s7 = gf_mul(s.s5, gf_sq(x));
    return s;
  endfunction

  // bit e is set when element e is the locator of a codeword position
  function automatic logic [2**GF_M-1:0] valid_locator_mask();
    logic [2**GF_M-1:0] mask;
    gf_t x;
    mask = '0;
    x    = gf_t'(1);
    for (int unsigned k = 0; k < CW_LEN; k++) begin
      mask[x] = 1'b1;
      x = gf_mul(x, gf_t'(2));
    end
    return mask;
  endfunction

  // bit e is set when element e is the locator of positions 0 .. 215,
  // the known-zero half of a chain-start pair
  function automatic logic [2**GF_M-1:0] known_zero_mask();
    logic [2**GF_M-1:0] mask;
    gf_t x;
    mask = '0;
    x    = gf_alpha_pow(CW_LEN - CW_HALF);
    for (int unsigned k = CW_LEN - CW_HALF; k < CW_LEN; k++) begin
      mask[x] = 1'b1;
      x = gf_mul(x, gf_t'(2));
    end
    return mask;
  endfunction

  localparam logic [2**GF_M-1:0] VALID_LOC_MASK = valid_locator_mask();
  localparam logic [2**GF_M-1:0] KNOWN_ZERO_LOC_MASK = known_zero_mask();

  // soft input r = sat(L + alpha * W), round half up
  localparam int unsigned SOFT_SUM_W = EXT_W + ALPHA_W + 2;
  typedef logic signed [SOFT_SUM_W-1:0] soft_sum_t;

  // input saturation: -32 reads as -31
  function automatic llr_t llr_sat(input llr_t llr);
    return (llr == llr_t'(-32)) ? llr_t'(-LLR_LIMIT) : llr;
  endfunction

  // decision copied into the hard plane: 1 when L + W_R + W_C < 0
  typedef logic signed [LLR_W+1:0] plane_sum_t;

  function automatic logic plane_decision(input llr_t llr, input ext_t ext_row,
                                          input ext_t ext_col);
    plane_sum_t sum;
    sum = plane_sum_t'(llr) + plane_sum_t'(ext_row) + plane_sum_t'(ext_col);
    return sum[LLR_W+1];
  endfunction

endpackage
