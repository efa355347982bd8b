// Cycle-stepped model of cyb_cpr, from the interface specification

#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "cpr_arith.h"
#include "cpr_model.h"

namespace cpr {

namespace {

[[noreturn]] void fail(const char* what, uint64_t cycle, int pol) {
  std::fprintf(stderr, "cpr model: %s (input cycle %llu, polarization %c)\n", what,
               static_cast<unsigned long long>(cycle), pol == 0 ? 'X' : 'Y');
  std::abort();
}

constexpr uint64_t kCountMask = (uint64_t{1} << 48) - 1;
constexpr int kRing = 64;
constexpr int kQueueRing = 64;

enum Framing { kFramingNone = 0, kFramingConfirmed = 1, kFramingDoubt = 2 };

// counters in register order
enum Counter {
  kSlipX,
  kSlipY,
  kAcqX,
  kAcqY,
  kLossX,
  kLossY,
  kPilotX,
  kPilotY,
  kMismX,
  kMismY,
  kFrames,
  kMissing,
  kUnexpected
};

enum IrqCause { kIrqSlipX = 1, kIrqSlipY = 2, kIrqLossX = 4, kIrqLossY = 8, kIrqFraming = 16 };

// register map
constexpr uint32_t kAddrId = 0x000;
constexpr uint32_t kAddrCaps = 0x004;
constexpr uint32_t kAddrSched = 0x008;
constexpr uint32_t kAddrEst = 0x010;
constexpr uint32_t kAddrFrame = 0x014;
constexpr uint32_t kAddrSeedX = 0x018;
constexpr uint32_t kAddrSeedY = 0x01C;
constexpr uint32_t kAddrCtrl = 0x020;
constexpr uint32_t kAddrCommit = 0x024;
constexpr uint32_t kAddrEpoch = 0x028;
constexpr uint32_t kAddrStatus = 0x02C;
constexpr uint32_t kAddrActEst = 0x030;
constexpr uint32_t kAddrActFrame = 0x034;
constexpr uint32_t kAddrActSeedX = 0x038;
constexpr uint32_t kAddrActSeedY = 0x03C;
constexpr uint32_t kAddrActCtrl = 0x040;
constexpr uint32_t kAddrIrqStatus = 0x050;
constexpr uint32_t kAddrIrqEnable = 0x054;
constexpr uint32_t kAddrCntClear = 0x05C;
constexpr uint32_t kAddrCntBase = 0x100;

constexpr uint32_t kId = 0xCA5DCB51;
constexpr uint32_t kCaps = 0x14101070;
constexpr uint32_t kSched = 0x00000C22;
constexpr uint32_t kEstFields = 0xFF33;

struct Settings {
  int k = 2;
  int psel = 1;
  int v = 4;
  int t = 3;
  int f = 256;
  uint16_t seed_x = 0x7FFF;
  uint16_t seed_y = 0x5A5A;
  bool corr_en = true;
  bool bypass = false;
};

const Settings kResetSettings{};

uint32_t encode_est(const Settings& set) {
  return static_cast<uint32_t>(set.k | set.psel << 4 | set.v << 8 | set.t << 12);
}

uint32_t encode_ctrl(const Settings& set) {
  return static_cast<uint32_t>((set.corr_en ? 1 : 0) | (set.bypass ? 2 : 0));
}

struct Regs {
  Settings shadow;
  Settings active;
  uint16_t epoch = 0;
  bool pending = false;
  bool framed = false;
  std::array<bool, kPols> lock{};
  uint8_t irq_status = 0;
  uint8_t irq_enable = 0;
  std::array<uint64_t, kNumCounters> count{};
  std::array<uint16_t, kNumCounters> latch{};
};

// detector decisions of one input cycle and polarization
struct Decision {
  bool slip = false;
  bool acq = false;
  bool loss = false;
  bool lock = false;
  int pilots = 0;
  int mismatches = 0;
  int c_ref = 0;
};

struct CycleRec {
  Settings set;
  bool framed = false;
  bool boundary = false;
  bool accepted = false;
  bool missing = false;
  bool unexpected = false;
  bool votes = false;
  bool restart = false;
  int framing_after = kFramingNone;
  uint8_t pilot_mask = 0;  // slot p is lane 28p
  Sym sent[kPols][kPilotSlots];
  std::array<std::array<Sym, kLanes>, kPols> x;
  std::array<std::array<Sym, kLanes>, kPols> y;
  uint8_t phase[kPols][kNumSub];  // b + 16 q mod 64
  uint16_t metric[kPols][kNumSub][kPhases];
  Decision decision[kPols];
};

struct Pilot {
  int64_t pos = 0;
  int64_t start = 0;  // first symbol of its interval
  int64_t down = -1;  // last down-step in the interval
  int64_t up = -1;
  int r = 0;
};

struct Event {
  int64_t pos = 0;
  int value = 0;
  bool restart = false;
  uint64_t cycle = 0;  // input cycle whose decision issued it
};

struct PolState {
  // unwrapper
  int last_b = kPhaseMid;
  int q = 0;

  // detector
  int c_ref = 0;
  bool locked = false;
  bool acquired = false;
  Pilot history[kHistory];
  int history_len = 0;

  // slip start among the pilots since the last declaration, which can be
  // more than the history keeps
  bool agree_found = false;
  Pilot agree;
  bool follow_found = false;
  Pilot follow;  // right after agree, or the first pilot when none agreed

  int64_t interval_start = 0;
  int64_t open_down = -1;
  int64_t open_up = -1;
  int64_t prev_event = -1;
  uint64_t events = 0;

  // event queue and exit
  Event queue[kQueueRing];
  int queue_head = 0;
  int queue_size = 0;
  int waiting = 0;
  int c_out = 0;
};

struct OutStage {
  bool valid = false;
  bool frame_start = false;
  uint64_t cycle = 0;
  std::array<bool, kPols> lock{};
  std::array<bool, kPols> slip{};
  std::array<std::array<Sym, kLanes>, kPols> sym{};
  std::array<std::array<uint8_t, kLanes>, kPols> phase{};
  std::array<int, kPols> event_count{};
  std::array<std::array<Model::Probe::OutEvent, kMaxOutEvents>, kPols> events{};
};

struct Report {
  bool valid = false;
  bool accepted = false;
  bool missing = false;
  bool unexpected = false;
  bool framed = false;
  bool det_valid = false;
  Decision decision[kPols];
};

// a is the newest pilot with r = 0, and the follower the pilot after it
void search(PolState& state, const Pilot& pilot) {
  if (pilot.r == 0) {
    state.agree_found = true;
    state.agree = pilot;
    state.follow_found = false;
  } else if (!state.follow_found) {
    state.follow_found = true;
    state.follow = pilot;
  }
}

}  // namespace

struct Model::State {
  // reset inputs of the last two cycles
  bool rst_d1 = false;
  bool rst_d2 = false;
  bool prst_d1 = false;
  bool prst_d2 = false;

  Regs regs;
  bool snapshot_taken = false;

  // datapath
  uint64_t ticks = 0;
  int framing = kFramingNone;
  uint32_t fc = 0;
  bool candidate = false;
  uint64_t candidate_cycle = 0;
  int candidate_f = 0;
  Settings frame_set;
  Settings prev_set;
  uint16_t prbs[kPols] = {0, 0};
  PolState pol[kPols];
  CycleRec ring[kRing];

  OutStage out1;
  OutStage out2;
  std::array<bool, kPols> lock_held{};

  // framing and lock as the counts see them, copied into STATUS every edge
  bool status_framed = false;
  std::array<bool, kPols> status_lock{};
  Report rep1;
  Report rep2;

  State() { reset_datapath(); }

  void reset_datapath();
  void frame_entry(CycleRec& rec, bool frame_start, const Settings& snapshot, uint64_t n);
  void decide(uint64_t n);
  void detect(int p, uint64_t n, CycleRec& rec, const bool* down, const bool* up);
  void issue(int p, uint64_t n, int64_t pos, int value, bool restart);
  void exit(uint64_t n, uint64_t tick, OutStage& out);
  void tick(const PinsIn& in, const Settings& snapshot, Report& report, OutStage& out);

  bool read(uint32_t addr, uint32_t& value) const;
};

void Model::State::reset_datapath() {
  ticks = 0;
  framing = kFramingNone;
  fc = 0;
  candidate = false;
  frame_set = kResetSettings;
  prev_set = kResetSettings;
  for (auto& state : pol) state = PolState{};
  out1 = OutStage{};
  out2 = OutStage{};
  lock_held = {};
  status_framed = false;
  status_lock = {};
  rep1 = Report{};
  rep2 = Report{};
  snapshot_taken = false;
}

// framing flywheel, settings and pilots of input cycle n
void Model::State::frame_entry(CycleRec& rec, bool frame_start, const Settings& snapshot,
                               uint64_t n) {
  rec.accepted = false;
  rec.missing = false;
  rec.unexpected = false;
  bool accept = false;

  if (framing == kFramingNone) {
    accept = frame_start;
  } else {
    const bool expected = fc + 1 == static_cast<uint32_t>(prev_set.f);
    const bool candidate_due = candidate && n - candidate_cycle == static_cast<uint64_t>(candidate_f);
    if (frame_start && (expected || candidate_due)) {
      accept = true;
    } else if (expected) {
      rec.missing = true;
      framing = kFramingDoubt;
      fc = 0;
    } else if (frame_start) {
      rec.unexpected = true;
      framing = kFramingDoubt;
      ++fc;
      candidate = true;
      candidate_cycle = n;
      candidate_f = snapshot.f;
    } else {
      ++fc;
    }
    if (candidate && n - candidate_cycle >= static_cast<uint64_t>(candidate_f)) candidate = false;
  }

  if (accept) {
    rec.accepted = true;
    framing = kFramingConfirmed;
    fc = 0;
    candidate = false;
    frame_set = snapshot;
  }

  rec.set = frame_set;
  rec.framed = framing != kFramingNone;
  rec.boundary = rec.framed && fc == 0;
  rec.votes = framing == kFramingConfirmed;
  rec.framing_after = framing;
  rec.restart = rec.accepted && rec.set.corr_en && !prev_set.corr_en;
  prev_set = rec.set;

  // pilots and the sent corner points
  rec.pilot_mask = 0;
  if (!rec.framed) return;
  if (rec.boundary) {
    prbs[0] = rec.set.seed_x;
    prbs[1] = rec.set.seed_y;
  }
  const uint32_t period = static_cast<uint32_t>(pilot_period(rec.set.psel));
  for (int slot = 0; slot < kPilotSlots; ++slot) {
    const uint32_t k = kLanes * fc + kPilotSpacing * slot;
    if (k % period != 0) continue;
    rec.pilot_mask |= static_cast<uint8_t>(1 << slot);
    for (int p = 0; p < kPols; ++p) {
      const int sign_i = prbs_step(prbs[p]);
      const int sign_q = prbs_step(prbs[p]);
      rec.sent[p][slot] = Sym{static_cast<int8_t>(sign_i ? -kLevelOuter : kLevelOuter),
                              static_cast<int8_t>(sign_q ? -kLevelOuter : kLevelOuter)};
    }
  }
}

// Estimate, unwrapping, derotation and detection of input cycle n run in
// tick n + 1, when the window's look-ahead is in. The pins see the results
// only at their specified cycles, through the output and report stages.
void Model::State::decide(uint64_t n) {
  CycleRec& rec = ring[n % kRing];
  const CycleRec& before = ring[(n + kRing - 1) % kRing];
  const CycleRec& after = ring[(n + 1) % kRing];
  static const uint16_t kZero[kPhases] = {};
  const int half = rec.set.k;

  for (int p = 0; p < kPols; ++p) {
    PolState& state = pol[p];

    // sub-blocks of cycles n - 1, n and n + 1, none before stream index 0
    const uint16_t* metric[3 * kNumSub];
    for (int j = 0; j < kNumSub; ++j) {
      metric[j] = n == 0 ? kZero : before.metric[p][j];
      metric[kNumSub + j] = rec.metric[p][j];
      metric[2 * kNumSub + j] = after.metric[p][j];
    }

    bool down[kNumSub];
    bool up[kNumSub];
    for (int j = 0; j < kNumSub; ++j) {
      // window sum and arg-min, lowest b on a tie
      int best_b = 0;
      int best = 0;
      for (int b = 0; b < kPhases; ++b) {
        int sum = 0;
        for (int m = -half; m <= half; ++m) sum += metric[kNumSub + j + m][b];
        if (b == 0 || sum < best) {
          best = sum;
          best_b = b;
        }
      }

      // unwrapping
      const int d = best_b - state.last_b;
      down[j] = d > kPhaseMid;
      up[j] = d < -kPhaseMid;
      if (down[j]) state.q = (state.q + 3) & 3;
      if (up[j]) state.q = (state.q + 1) & 3;
      state.last_b = best_b;
      rec.phase[p][j] = static_cast<uint8_t>((best_b + 16 * state.q) & 63);

      // derotation
      for (int l = kSub * j; l < kSub * (j + 1); ++l) {
        const Rot r = rotate_fine(rec.x[p][l], best_b);
        rec.y[p][l] = rotate_quarter(Sym{saturate(r.i), saturate(r.q)}, state.q);
      }
    }

    detect(p, n, rec, down, up);
  }
}

void Model::State::issue(int p, uint64_t n, int64_t pos, int value, bool restart) {
  PolState& state = pol[p];
  if (pos < state.prev_event) fail("event before the previous one", n, p);
  if (state.queue_size == kQueueRing) fail("event queue of the model is full", n, p);
  Event& event = state.queue[(state.queue_head + state.queue_size) % kQueueRing];
  event.pos = pos;
  event.value = value;
  event.restart = restart;
  event.cycle = n;
  ++state.queue_size;
  state.prev_event = pos;
  ++state.events;
}

// pilot detector of one polarization for input cycle n
void Model::State::detect(int p, uint64_t n, CycleRec& rec, const bool* down, const bool* up) {
  static const int kMarks[] = {0, 16, 28, 32, 48, 56, 64, 80, 84, 96};
  PolState& state = pol[p];
  const int64_t base = static_cast<int64_t>(kLanes * n);
  const int c_before = state.c_ref;
  Decision& decision = rec.decision[p];
  decision = Decision{};

  // steps and pilot intervals in symbol order; a step on a pilot's own
  // symbol lies in that pilot's interval
  Pilot fresh[kPilotSlots];
  int fresh_count = 0;
  for (int lane : kMarks) {
    const int64_t pos = base + lane;
    if (lane % kSub == 0) {
      const int j = lane / kSub;
      if (down[j]) state.open_down = pos;
      if (up[j]) state.open_up = pos;
    }
    if (lane % kPilotSpacing != 0 || !(rec.pilot_mask >> (lane / kPilotSpacing) & 1)) continue;
    Pilot pilot;
    pilot.pos = pos;
    pilot.start = state.interval_start;
    pilot.down = state.open_down;
    pilot.up = state.open_up;
    state.interval_start = pos + 1;
    state.open_down = -1;
    state.open_up = -1;
    if (!rec.votes) continue;
    const int offset = quadrant(rec.y[p][lane]) - quadrant(rec.sent[p][lane / kPilotSpacing]);
    pilot.r = (offset - c_before) & 3;
    fresh[fresh_count++] = pilot;
  }

  int declared = -1;  // k of a slip or acquisition
  bool first_acq = false;
  int64_t start = 0;
  if (fresh_count > 0) {
    // history keeps the newest kHistory pilots
    for (int i = 0; i < fresh_count; ++i) {
      if (state.history_len == kHistory) {
        std::memmove(&state.history[0], &state.history[1], sizeof(Pilot) * (kHistory - 1));
        --state.history_len;
      }
      state.history[state.history_len++] = fresh[i];
      decision.pilots++;
      if (fresh[i].r != 0) decision.mismatches++;
      search(state, fresh[i]);
    }

    // votes over the newest V
    int votes[4] = {0, 0, 0, 0};
    const int counted = state.history_len < rec.set.v ? state.history_len : rec.set.v;
    for (int i = state.history_len - counted; i < state.history_len; ++i) votes[state.history[i].r]++;
    const int threshold = rec.set.t;

    if (!state.locked) {
      for (int k = 0; k < 4; ++k) {
        if (votes[k] >= threshold) {
          declared = k;
          decision.acq = true;
          first_acq = !state.acquired;
          break;
        }
      }
    } else {
      for (int k = 1; k < 4; ++k) {
        if (votes[k] >= threshold) {
          declared = k;
          decision.slip = true;
          break;
        }
      }
      if (declared < 0 && votes[1] + votes[2] + votes[3] >= threshold) decision.loss = true;
    }

    // start position from the pilots searched so far
    if (declared >= 0 && !first_acq) {
      const int64_t step =
          declared == 1 ? state.follow.down : (declared == 3 ? state.follow.up : -1);
      if (state.agree_found && state.follow_found) {
        // A non-voting cycle between the two can hold a later step.
        const bool adjacent = state.follow.start == state.agree.pos + 1;
        start = adjacent && step >= 0 ? step : state.agree.pos + 1;
      } else if (state.agree_found)
        start = state.agree.pos + 1;
      else
        start = step >= 0 ? step : state.follow.start;
    }

    if (declared >= 0) {
      state.c_ref = (state.c_ref + declared) & 3;
      if (decision.acq) {
        state.locked = true;
        state.acquired = true;
      }
    } else if (decision.loss) {
      state.locked = false;
    }
    if (declared >= 0 || decision.loss) {
      state.history_len = 0;
      state.agree_found = false;
      state.follow_found = false;
    }

    // reseed the search from this cycle's pilots against the new c_ref
    if (declared >= 0) {
      for (int i = 0; i < fresh_count; ++i) {
        Pilot pilot = fresh[i];
        pilot.r = (pilot.r - declared) & 3;
        search(state, pilot);
      }
    }
  }

  // events, the restart first so that it limits the declaration's own
  if (rec.restart) issue(p, n, base, c_before, true);
  if (declared >= 0 && rec.set.corr_en) {
    const int64_t back = n > static_cast<uint64_t>(kBackLimit)
                             ? static_cast<int64_t>(kLanes * (n - kBackLimit))
                             : 0;
    if (first_acq || start < back) start = back;
    if (start < state.prev_event) start = state.prev_event;
    issue(p, n, start, state.c_ref, false);
  }

  decision.lock = state.locked;
  decision.c_ref = state.c_ref;
}

// exit of output cycle n in tick `tick`
void Model::State::exit(uint64_t n, uint64_t tick, OutStage& out) {
  const CycleRec& rec = ring[n % kRing];
  const int64_t base = static_cast<int64_t>(kLanes * n);
  out.valid = true;
  out.cycle = n;
  out.frame_start = rec.boundary;

  for (int p = 0; p < kPols; ++p) {
    PolState& state = pol[p];
    int c = state.c_out;
    int applied = 0;
    int restarts = 0;
    int others = 0;
    int correction[kLanes];
    for (int l = 0; l < kLanes; ++l) {
      while (state.queue_size > 0 && state.queue[state.queue_head].pos <= base + l) {
        const Event& event = state.queue[state.queue_head];
        if (event.pos < base) fail("event reached the exit after its position left", event.cycle, p);
        if (event.restart) {
          if (event.pos != base) fail("restart off lane 0", event.cycle, p);
          if (++restarts > 1) fail("more than one restart in one output cycle", n, p);
        } else if (++others > 2) {
          fail("more than two events besides the restart in one output cycle", n, p);
        }
        out.events[p][applied] = Model::Probe::OutEvent{static_cast<uint8_t>(l),
                                                        static_cast<uint8_t>(event.value),
                                                        event.restart};
        c = event.value;
        ++applied;
        state.queue_head = (state.queue_head + 1) % kQueueRing;
        --state.queue_size;
      }
      correction[l] = c;
    }
    state.c_out = c;

    out.event_count[p] = applied;
    out.slip[p] = applied > 0;
    out.lock[p] = rec.decision[p].lock;
    for (int l = 0; l < kLanes; ++l) {
      out.sym[p][l] = rec.set.bypass ? rec.x[p][l] : rotate_quarter(rec.y[p][l], correction[l]);
      out.phase[p][l] = static_cast<uint8_t>((rec.phase[p][l / kSub] + 16 * correction[l]) & 63);
    }

    // an event waits from the event depth until its cycle leaves
    int waiting = 0;
    for (int i = 0; i < state.queue_size; ++i) {
      const Event& event = state.queue[(state.queue_head + i) % kQueueRing];
      if (event.cycle + kEventDepth - 1 > tick) break;
      ++waiting;
    }
    if (waiting > kQueueDepth) fail("more than QUEUE_DEPTH events waiting", n, p);
    state.waiting = waiting;

    const uint64_t decided = tick - 1;
    if (state.queue_size == 0 && ring[decided % kRing].set.corr_en && state.c_out != state.c_ref)
      fail("c_out differs from c_ref with correction on and no event waiting", decided, p);
  }
}

void Model::State::tick(const PinsIn& in, const Settings& snapshot, Report& report,
                        OutStage& out) {
  const uint64_t n = ticks;
  CycleRec& rec = ring[n % kRing];
  rec.x = in.in_sym;
  frame_entry(rec, in.in_frame_start, snapshot, n);
  for (int p = 0; p < kPols; ++p)
    for (int j = 0; j < kNumSub; ++j) metric_sub(&rec.x[p][kSub * j], rec.metric[p][j]);

  if (n >= 1) decide(n - 1);
  if (n >= static_cast<uint64_t>(kLatTicks)) exit(n - kLatTicks, n, out);

  report.valid = true;
  report.accepted = rec.accepted;
  report.missing = rec.missing;
  report.unexpected = rec.unexpected;
  report.framed = rec.framing_after == kFramingConfirmed;
  if (n >= static_cast<uint64_t>(kDetTicks)) {
    report.det_valid = true;
    const CycleRec& counted = ring[(n - kDetTicks) % kRing];
    for (int p = 0; p < kPols; ++p) report.decision[p] = counted.decision[p];
  }
  ++ticks;
}

bool Model::State::read(uint32_t addr, uint32_t& value) const {
  value = 0;
  if (addr >= kAddrCntBase && addr < kAddrCntBase + 8 * kNumCounters && addr % 4 == 0) {
    const int index = (addr - kAddrCntBase) / 8;
    value = addr % 8 == 0 ? static_cast<uint32_t>(regs.count[index]) : regs.latch[index];
    return true;
  }
  const Settings& shadow = regs.shadow;
  const Settings& active = regs.active;
  switch (addr) {
    case kAddrId:
      value = kId;
      return true;
    case kAddrCaps:
      value = kCaps;
      return true;
    case kAddrSched:
      value = kSched;
      return true;
    case kAddrEst:
      value = encode_est(shadow);
      return true;
    case kAddrFrame:
      value = static_cast<uint32_t>(shadow.f);
      return true;
    case kAddrSeedX:
      value = shadow.seed_x;
      return true;
    case kAddrSeedY:
      value = shadow.seed_y;
      return true;
    case kAddrCtrl:
      value = encode_ctrl(shadow);
      return true;
    case kAddrCommit:
    case kAddrCntClear:
      return true;
    case kAddrEpoch:
      value = regs.epoch;
      return true;
    case kAddrStatus:
      value = (regs.pending ? 1u : 0u) | (regs.framed ? 2u : 0u) | (regs.lock[0] ? 4u : 0u) |
              (regs.lock[1] ? 8u : 0u);
      return true;
    case kAddrActEst:
      value = encode_est(active);
      return true;
    case kAddrActFrame:
      value = static_cast<uint32_t>(active.f);
      return true;
    case kAddrActSeedX:
      value = active.seed_x;
      return true;
    case kAddrActSeedY:
      value = active.seed_y;
      return true;
    case kAddrActCtrl:
      value = encode_ctrl(active);
      return true;
    case kAddrIrqStatus:
      value = regs.irq_status;
      return true;
    case kAddrIrqEnable:
      value = regs.irq_enable;
      return true;
    default:
      return false;
  }
}

namespace {

// effect of one APB write on the registers; false gives PSLVERR
struct WriteEffect {
  bool commit = false;
  bool clear = false;
  uint8_t irq_clear = 0;
};

bool apb_write(Regs& regs, uint32_t addr, uint32_t data, uint8_t strobe, WriteEffect& effect) {
  uint32_t mask = 0;
  for (int byte = 0; byte < 4; ++byte)
    if (strobe >> byte & 1) mask |= 0xFFu << (8 * byte);
  auto merge = [mask, data](uint32_t old) { return (old & ~mask) | (data & mask); };
  Settings& shadow = regs.shadow;

  switch (addr) {
    case kAddrEst: {
      const uint32_t value = merge(encode_est(shadow)) & kEstFields;
      const int v = value >> 8 & 15;
      const int t = value >> 12 & 15;
      if (v == 0 || v > kHistory || 2 * t <= v || t > v) return false;
      shadow.k = value & 3;
      shadow.psel = value >> 4 & 3;
      shadow.v = v;
      shadow.t = t;
      return true;
    }
    case kAddrFrame: {
      const uint32_t value = merge(static_cast<uint32_t>(shadow.f)) & 0xFFFF;
      if (value == 0) return false;
      shadow.f = static_cast<int>(value);
      return true;
    }
    case kAddrSeedX:
    case kAddrSeedY: {
      uint16_t& seed = addr == kAddrSeedX ? shadow.seed_x : shadow.seed_y;
      const uint32_t value = merge(seed) & 0x7FFF;
      if (value == 0) return false;
      seed = static_cast<uint16_t>(value);
      return true;
    }
    case kAddrCtrl: {
      const uint32_t value = merge(encode_ctrl(shadow));
      shadow.corr_en = value & 1;
      shadow.bypass = value >> 1 & 1;
      return true;
    }
    case kAddrCommit:
      effect.commit = (data & mask & 1) != 0;
      return true;
    case kAddrCntClear:
      effect.clear = (data & mask & 1) != 0;
      return true;
    case kAddrIrqStatus:
      effect.irq_clear = static_cast<uint8_t>(data & mask & 0x1F);
      return true;
    case kAddrIrqEnable:
      regs.irq_enable = static_cast<uint8_t>(merge(regs.irq_enable) & 0x1F);
      return true;
    default:
      // read-only registers and unmapped addresses alike
      return false;
  }
}

}  // namespace

Model::Model() : state_(new State) {}

Model::~Model() = default;

PinsOut Model::outputs(const PinsIn& in) {
  const State& s = *state_;
  const bool dp_reset = !s.rst_d2;
  const bool apb_reset = !s.prst_d2;
  PinsOut out;

  out.ready = !dp_reset;
  if (!dp_reset) {
    if (s.out2.valid) {
      out.out_valid = true;
      out.out_frame_start = s.out2.frame_start;
      out.out_sym = s.out2.sym;
      out.out_lock = s.out2.lock;
      out.out_slip = s.out2.slip;
    } else {
      out.out_lock = s.lock_held;
    }
  }

  out.pready = !apb_reset;
  if (!apb_reset && in.psel && in.penable) {
    const uint32_t addr = in.paddr & 0xFFF;
    uint32_t value = 0;
    const bool mapped = s.read(addr, value);
    if (in.pwrite) {
      Regs scratch = s.regs;
      WriteEffect effect;
      out.pslverr = !apb_write(scratch, addr, in.pwdata, in.pstrb & 0xF, effect);
    } else {
      out.pslverr = !mapped;
      out.prdata = mapped ? value : 0;
    }
  }
  out.irq = !apb_reset && (s.regs.irq_status & s.regs.irq_enable) != 0;
  return out;
}

void Model::step(const PinsIn& in) {
  State& s = *state_;
  const bool dp_reset = !s.rst_d2;
  const bool apb_reset = !s.prst_d2;
  const bool apb_reset_next = !s.prst_d1;

  // APB access of this cycle
  Regs next = s.regs;
  WriteEffect effect;
  int latch_read = -1;
  if (!apb_reset && in.psel && in.penable) {
    const uint32_t addr = in.paddr & 0xFFF;
    if (in.pwrite) {
      Regs trial = s.regs;
      if (apb_write(trial, addr, in.pwdata, in.pstrb & 0xF, effect)) {
        next.shadow = trial.shadow;
        next.irq_enable = trial.irq_enable;
      } else {
        effect = WriteEffect{};
      }
    } else if (addr >= kAddrCntBase && addr < kAddrCntBase + 8 * kNumCounters && addr % 8 == 0) {
      latch_read = (addr - kAddrCntBase) / 8;
    }
  }
  if (effect.commit) {
    next.active = s.regs.shadow;
    next.epoch = static_cast<uint16_t>(s.regs.epoch + 1);
  }

  // counts and causes of the report two cycles after its tick
  std::array<uint64_t, kNumCounters> increment{};
  uint8_t causes = 0;
  const Report& report = s.rep2;
  if (report.valid && !dp_reset) {
    s.status_framed = report.framed;
    if (report.det_valid)
      for (int p = 0; p < kPols; ++p) s.status_lock[p] = report.decision[p].lock;
  }
  if (report.valid && !dp_reset && !apb_reset) {
    increment[kFrames] = report.accepted;
    increment[kMissing] = report.missing;
    increment[kUnexpected] = report.unexpected;
    if (report.missing || report.unexpected) causes |= kIrqFraming;
    if (report.det_valid) {
      for (int p = 0; p < kPols; ++p) {
        const Decision& d = report.decision[p];
        increment[kSlipX + p] = d.slip;
        increment[kAcqX + p] = d.acq;
        increment[kLossX + p] = d.loss;
        increment[kPilotX + p] = static_cast<uint64_t>(d.pilots);
        increment[kMismX + p] = static_cast<uint64_t>(d.mismatches);
        if (d.slip) causes |= p == 0 ? kIrqSlipX : kIrqSlipY;
        if (d.loss) causes |= p == 0 ? kIrqLossX : kIrqLossY;
      }
    }
  }
  for (int i = 0; i < kNumCounters; ++i) {
    if (i == latch_read) next.latch[i] = static_cast<uint16_t>(s.regs.count[i] >> 32);
    if (effect.clear) next.latch[i] = 0;
    next.count[i] = ((effect.clear ? 0 : s.regs.count[i]) + increment[i]) & kCountMask;
  }
  next.irq_status = static_cast<uint8_t>((s.regs.irq_status & ~effect.irq_clear) | causes);

  // a snapshot taken in this cycle clears PENDING, unless a COMMIT sets it
  if (effect.commit)
    next.pending = true;
  else if (s.snapshot_taken && !dp_reset)
    next.pending = false;

  // datapath tick; its snapshot is the active set of the next cycle
  if (s.out2.valid && !dp_reset) s.lock_held = s.out2.lock;
  Report fresh_report;
  OutStage fresh_out;
  bool accepted = false;
  if (!dp_reset && in.in_valid) {
    const Settings& snapshot = apb_reset || apb_reset_next ? kResetSettings : next.active;
    s.tick(in, snapshot, fresh_report, fresh_out);
    accepted = fresh_report.accepted;
  }
  s.out2 = s.out1;
  s.out1 = fresh_out;
  s.rep2 = s.rep1;
  s.rep1 = fresh_report;
  s.snapshot_taken = accepted;

  // STATUS copies the datapath's view at every edge, so it returns right
  // after an APB reset without waiting for a count
  if (dp_reset) s.reset_datapath();
  next.framed = s.status_framed;
  next.lock = s.status_lock;
  if (apb_reset) next = Regs{};
  s.regs = next;

  s.rst_d2 = s.rst_d1;
  s.rst_d1 = in.rst_n;
  s.prst_d2 = s.prst_d1;
  s.prst_d1 = in.preset_n;
}

Model::Probe Model::probe() const {
  const State& s = *state_;
  Probe probe;
  probe.tick = s.ticks;
  for (int p = 0; p < kPols; ++p) {
    if (s.ticks > static_cast<uint64_t>(kDetTicks)) {
      const Decision& d = s.ring[(s.ticks - 1 - kDetTicks) % kRing].decision[p];
      probe.c_ref[p] = d.c_ref;
      probe.locked[p] = d.lock;
    }
    probe.c_out[p] = s.pol[p].c_out;
    probe.queue[p] = s.pol[p].waiting;
    probe.events[p] = s.pol[p].events;
  }
  probe.framing = s.framing;
  probe.epoch = s.regs.epoch;
  probe.out_cycle = s.out2.cycle;
  probe.out_phase = s.out2.phase;
  probe.out_event_count = s.out2.event_count;
  probe.out_events = s.out2.events;
  return probe;
}

}  // namespace cpr
