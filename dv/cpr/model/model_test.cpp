// Directed self-test of the carrier recovery model, with no RTL

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <string>
#include <vector>

#include "cpr_arith.h"
#include "cpr_model.h"

using namespace cpr;

namespace {

int failures = 0;

void check(bool ok, const std::string& what) {
  if (!ok) {
    ++failures;
    std::printf("check failed: %s\n", what.c_str());
  }
}

template <typename T>
void check_eq(T got, T want, const std::string& what) {
  if (got != want) {
    ++failures;
    std::printf("check failed: %s: got %lld, want %lld\n", what.c_str(),
                static_cast<long long>(got), static_cast<long long>(want));
  }
}

using Lanes = std::array<std::array<Sym, kLanes>, kPols>;

// register offsets
constexpr uint32_t kId = 0x000, kCaps = 0x004, kSched = 0x008, kEst = 0x010, kFrame = 0x014;
constexpr uint32_t kSeedX = 0x018, kSeedY = 0x01C, kCtrl = 0x020, kCommit = 0x024;
constexpr uint32_t kEpoch = 0x028, kStatus = 0x02C, kActEst = 0x030, kActFrame = 0x034;
constexpr uint32_t kActSeedX = 0x038, kActSeedY = 0x03C, kActCtrl = 0x040;
constexpr uint32_t kIrqStatus = 0x050, kIrqEnable = 0x054, kCntClear = 0x05C;
constexpr uint32_t kCntSlipX = 0x100, kCntAcqX = 0x110, kCntLossX = 0x120;
constexpr uint32_t kCntPilotX = 0x130, kCntPilotY = 0x138, kCntMismX = 0x140;
constexpr uint32_t kCntMismY = 0x148, kCntFrames = 0x150, kCntMissing = 0x158;
constexpr uint32_t kCntUnexpected = 0x160;

// PRBS from its definition, one bit per list element, bit k of r is r[k]
std::vector<int> prbs_bits(uint16_t seed, int count) {
  int r[15];
  for (int k = 0; k < 15; ++k) r[k] = seed >> k & 1;
  std::vector<int> bits;
  for (int n = 0; n < count; ++n) {
    const int out = r[14] ^ r[13];
    for (int k = 14; k > 0; --k) r[k] = r[k - 1];
    r[0] = out;
    bits.push_back(out);
  }
  return bits;
}

Sym quantize(double i, double q) {
  auto one = [](double v) {
    long r = std::lround(v);
    if (r > 127) r = 127;
    if (r < -128) r = -128;
    return static_cast<int8_t>(r);
  };
  return Sym{one(i), one(q)};
}

Sym rotate(Sym s, double angle) {
  const double c = std::cos(angle);
  const double n = std::sin(angle);
  return quantize(s.i * c - s.q * n, s.i * n + s.q * c);
}

bool same(Sym a, Sym b) { return a.i == b.i && a.q == b.q; }

// a test stream: sent symbols with pilots, and what the channel delivers
struct Stream {
  std::vector<Lanes> sent;
  std::vector<Lanes> rx;
  std::vector<bool> frame_start;
  std::vector<std::array<bool, kLanes>> pilot;
};

// Frames of `frame` cycles from cycle `first`, pilots every `period`
// symbols and the channel phase given per symbol position.
Stream make_stream(int cycles, int frame, int period, uint16_t seed_x, uint16_t seed_y,
                   const std::function<double(int64_t)>& phase, int first = 0) {
  static const int kLevels[4] = {-48, -16, 16, 48};
  Stream s;
  const int per_frame = kLanes * frame / period + 1;
  const std::vector<int> bits_x = prbs_bits(seed_x, 2 * per_frame);
  const std::vector<int> bits_y = prbs_bits(seed_y, 2 * per_frame);
  uint32_t lcg = 12345;
  for (int n = 0; n < cycles; ++n) {
    Lanes sent{};
    Lanes rx{};
    std::array<bool, kLanes> is_pilot{};
    const int fc = n < first ? -1 : (n - first) % frame;
    for (int l = 0; l < kLanes; ++l) {
      const int k = kLanes * fc + l;
      for (int p = 0; p < kPols; ++p) {
        Sym value;
        if (fc >= 0 && k % period == 0) {
          const std::vector<int>& bits = p == 0 ? bits_x : bits_y;
          const int i = k / period;
          value = Sym{static_cast<int8_t>(bits[2 * i] ? -48 : 48),
                      static_cast<int8_t>(bits[2 * i + 1] ? -48 : 48)};
          is_pilot[l] = true;
        } else {
          lcg = lcg * 1103515245u + 12345u;
          value = Sym{static_cast<int8_t>(kLevels[lcg >> 16 & 3]),
                      static_cast<int8_t>(kLevels[lcg >> 18 & 3])};
        }
        sent[p][l] = value;
        rx[p][l] = rotate(value, phase(static_cast<int64_t>(n) * kLanes + l));
      }
    }
    s.sent.push_back(sent);
    s.rx.push_back(rx);
    s.frame_start.push_back(fc == 0);
    s.pilot.push_back(is_pilot);
  }
  return s;
}

double test_phase(int b) { return (b - 8) * M_PI / 32; }

struct OutRec {
  uint64_t clock = 0;
  bool frame_start = false;
  std::array<bool, kPols> lock{};
  std::array<bool, kPols> slip{};
  Lanes sym{};
  std::array<std::array<uint8_t, kLanes>, kPols> phase{};
  std::array<int, kPols> event_count{};
  std::array<std::array<Model::Probe::OutEvent, kMaxOutEvents>, kPols> events{};
};

struct Bench {
  Model model;
  PinsIn in;
  PinsOut out;
  uint64_t clock = 0;
  std::vector<OutRec> outs;
  std::vector<uint64_t> tick_clock;

  void step() {
    out = model.outputs(in);
    if (out.out_valid) {
      OutRec rec;
      rec.clock = clock;
      rec.frame_start = out.out_frame_start;
      rec.lock = out.out_lock;
      rec.slip = out.out_slip;
      rec.sym = out.out_sym;
      const Model::Probe probe = model.probe();
      rec.phase = probe.out_phase;
      rec.event_count = probe.out_event_count;
      rec.events = probe.out_events;
      outs.push_back(rec);
    }
    if (out.ready && in.in_valid) tick_clock.push_back(clock);
    model.step(in);
    ++clock;
  }

  void idle(int cycles) {
    in.in_valid = false;
    for (int i = 0; i < cycles; ++i) step();
  }

  // both resets low for three cycles, then two cycles until ready
  void reset() {
    in = PinsIn{};
    in.rst_n = false;
    in.preset_n = false;
    idle(3);
    in.rst_n = true;
    in.preset_n = true;
    idle(2);
    outs.clear();
    tick_clock.clear();
  }

  uint32_t read(uint32_t addr, bool* error = nullptr) {
    in.psel = true;
    in.penable = false;
    in.pwrite = false;
    in.paddr = addr;
    step();
    in.penable = true;
    step();
    const uint32_t value = out.prdata;
    if (error) *error = out.pslverr;
    check(out.pready, "pready in an access phase outside reset");
    in.psel = false;
    in.penable = false;
    return value;
  }

  // returns pslverr
  bool write(uint32_t addr, uint32_t data, uint8_t strobe = 0xF) {
    in.psel = true;
    in.penable = false;
    in.pwrite = true;
    in.paddr = addr;
    in.pwdata = data;
    in.pstrb = strobe;
    step();
    in.penable = true;
    step();
    const bool error = out.pslverr;
    in.psel = false;
    in.penable = false;
    in.pwrite = false;
    in.pstrb = 0xF;
    return error;
  }

  void feed(const Stream& s, int from, int to, const std::vector<bool>* starts = nullptr) {
    for (int n = from; n < to; ++n) {
      in.in_valid = true;
      in.in_frame_start = starts ? (*starts)[n] : s.frame_start[n];
      in.in_sym = s.rx[n];
      step();
    }
    in.in_valid = false;
    in.in_frame_start = false;
  }
};

// estimate that the test expects for a sub-block, from the arithmetic helpers
int argmin_of(const Sym* x) {
  uint16_t metric[kPhases];
  metric_sub(x, metric);
  int best = 0;
  for (int b = 1; b < kPhases; ++b)
    if (metric[b] < metric[best]) best = b;
  return best;
}

void test_constants() {
  // the specification's table
  const int table_c[16] = {181, 198, 213, 226, 237, 245, 251, 255, 256, 255, 251, 245, 237, 226, 213, 198};
  const int table_s[16] = {-181, -162, -142, -121, -98, -74, -50, -25, 0, 25, 50, 74, 98, 121, 142, 162};
  for (int b = 0; b < kPhases; ++b) {
    check_eq(kRotCos[b], table_c[b], "C_b against the table, b = " + std::to_string(b));
    check_eq(kRotSin[b], table_s[b], "S_b against the table, b = " + std::to_string(b));
    check_eq(kRotCos[b], static_cast<int>(std::lround(256 * std::cos(test_phase(b)))),
             "C_b = round(256 cos phi_b), b = " + std::to_string(b));
    check_eq(kRotSin[b], static_cast<int>(std::lround(256 * std::sin(test_phase(b)))),
             "S_b = round(256 sin phi_b), b = " + std::to_string(b));
  }
}

void test_arithmetic() {
  struct Case {
    int i, q, b, ri, rq, dist;
  };
  // worked by hand from the formulas
  const Case cases[] = {
      {48, 0, 0, 34, 34, 392},     {-128, -128, 15, -180, -18, 229}, {48, 48, 8, 48, 48, 0},
      {0, 0, 3, 0, 0, 450},        {100, -37, 5, 106, -7, 306},      {-128, 127, 0, -180, -1, 450},
      {17, -90, 12, -19, -90, 234},
  };
  for (const Case& c : cases) {
    const Sym x{static_cast<int8_t>(c.i), static_cast<int8_t>(c.q)};
    const Rot r = rotate_fine(x, c.b);
    const std::string name = "rotation of (" + std::to_string(c.i) + ", " + std::to_string(c.q) +
                             ") by b = " + std::to_string(c.b);
    check_eq(r.i, c.ri, name + ", I");
    check_eq(r.q, c.rq, name + ", Q");
    check_eq(distance(r), c.dist, name + ", distance");
  }

  check_eq(static_cast<int>(saturate(-180)), -127, "saturate -180");
  check_eq(static_cast<int>(saturate(181)), 127, "saturate 181");
  check_eq(static_cast<int>(saturate(-127)), -127, "saturate -127");
  const Sym x{3, -5};
  check(same(rotate_quarter(x, 0), Sym{3, -5}), "rotq by 0");
  check(same(rotate_quarter(x, 1), Sym{-5, -3}), "rotq by 1");
  check(same(rotate_quarter(x, 2), Sym{-3, 5}), "rotq by 2");
  check(same(rotate_quarter(x, 3), Sym{5, 3}), "rotq by 3");
  check_eq(quadrant(Sym{0, 0}), 0, "quadrant of zero");
  check_eq(quadrant(Sym{-1, 0}), 1, "quadrant 1");
  check_eq(quadrant(Sym{-1, -1}), 2, "quadrant 2");
  check_eq(quadrant(Sym{0, -1}), 3, "quadrant 3");
  check_eq(quadrant(rotate_quarter(Sym{48, 48}, 3)), 1, "+pi/2 moves a corner to the next quadrant");

  // every input and phase: range of R, and the fast metric against distance()
  int low = 0;
  int high = 0;
  int mismatches = 0;
  for (int i = -128; i < 128; ++i) {
    for (int q = -128; q < 128; ++q) {
      Sym block[kSub];
      for (Sym& s : block) s = Sym{static_cast<int8_t>(i), static_cast<int8_t>(q)};
      uint16_t metric[kPhases];
      metric_sub(block, metric);
      for (int b = 0; b < kPhases; ++b) {
        const Rot r = rotate_fine(block[0], b);
        low = std::min({low, r.i, r.q});
        high = std::max({high, r.i, r.q});
        if (metric[b] != 16 * distance(r)) ++mismatches;
      }
    }
  }
  check(low >= -182 && high <= 181, "test rotations lie in -182 to 181");
  check_eq(mismatches, 0, "fast metric against 16 x distance");
}

void test_prbs() {
  const char* want_x = "00000000000000100000000000001100";
  const char* want_y = "11011101110111101100110011000110";
  uint16_t state_x = 0x7FFF;
  uint16_t state_y = 0x5A5A;
  std::string got_x;
  std::string got_y;
  for (int n = 0; n < 32; ++n) {
    got_x += static_cast<char>('0' + prbs_step(state_x));
    got_y += static_cast<char>('0' + prbs_step(state_y));
  }
  check(got_x == want_x, "PRBS from seed 0x7FFF: " + got_x);
  check(got_y == want_y, "PRBS from seed 0x5A5A: " + got_y);
  check(prbs_bits(0x7FFF, 32) == [&] {
    std::vector<int> v;
    for (const char* c = want_x; *c; ++c) v.push_back(*c - '0');
    return v;
  }(), "the test's own PRBS agrees");
}

void test_reset_and_timing() {
  Bench bench;
  // both resets were held before the first cycle, so they act in cycles 0 and 1
  bench.in.rst_n = true;
  bench.in.preset_n = true;
  bench.step();
  check(!bench.out.ready && !bench.out.pready, "resets active in cycle 0");
  bench.step();
  check(!bench.out.ready && !bench.out.pready, "resets active in cycle 1");
  bench.step();
  check(bench.out.ready && bench.out.pready, "ready and pready in cycle 2");

  // one low cycle of rst_ni gives one reset cycle two cycles later
  bench.in.rst_n = false;
  bench.step();
  bench.in.rst_n = true;
  bench.step();
  check(bench.out.ready, "ready one cycle after rst_ni low");
  bench.step();
  check(!bench.out.ready && bench.out.pready, "datapath reset alone two cycles after rst_ni low");
  bench.step();
  check(bench.out.ready, "ready again after one reset cycle");

  // all-zero input at full rate: every estimate is 0, no step, zero output
  Stream zero;
  zero.rx.assign(60, Lanes{});
  zero.frame_start.assign(60, false);
  bench.outs.clear();
  bench.tick_clock.clear();
  bench.feed(zero, 0, 60);
  bench.idle(4);
  check_eq(static_cast<int>(bench.outs.size()), 60 - kLatTicks, "outputs of 60 ticks");
  bool zero_out = true;
  bool zero_phase = true;
  bool flags_low = true;
  for (size_t k = 0; k < bench.outs.size(); ++k) {
    const OutRec& rec = bench.outs[k];
    for (int p = 0; p < kPols; ++p)
      for (int l = 0; l < kLanes; ++l) {
        zero_out &= same(rec.sym[p][l], Sym{0, 0});
        zero_phase &= rec.phase[p][l] == 0;
      }
    flags_low &= !rec.frame_start && !rec.lock[0] && !rec.slip[0] && !rec.lock[1] && !rec.slip[1];
    if (k == 0) check_eq(rec.clock, bench.tick_clock[kLatTicks] + 2, "first output at c(34) + 2");
  }
  check(zero_out, "all-zero input leaves as zero");
  check(zero_phase, "all-zero input: every estimate 0, q 0 (tie rule, |d| = 8 no step)");
  check(flags_low, "no frame start, lock or slip without framing");
}

// Commits the estimator's settings and frame length before a stream.
void configure(Bench& bench, uint32_t est, uint32_t frame, uint32_t ctrl = 1) {
  check(!bench.write(kEst, est), "write EST");
  check(!bench.write(kFrame, frame), "write FRAME");
  check(!bench.write(kCtrl, ctrl), "write CTRL");
  check(!bench.write(kCommit, 1), "COMMIT");
}

void test_unwrap() {
  // b per sub-block, with the q and u that the unwrapping rule gives
  const std::vector<int> b_seq = {8, 8, 8, 8, 8, 8, 8, 8, 0,  15, 7, 15, 6, 14,
                                  14, 5, 13, 4, 12, 3, 11, 11, 2, 10, 1, 9, 0, 8};
  std::vector<int> u_seq;
  int q = 0;
  int last = 8;
  for (int b : b_seq) {
    if (b - last > 8) q = (q + 3) & 3;
    if (b - last < -8) q = (q + 1) & 3;
    last = b;
    u_seq.push_back((b + 16 * q) & 63);
  }
  // hand check of the rule's steps: down at 0 -> 15, ups at every -9
  check_eq(u_seq[9], 15 + 48, "0 -> 15 is a down-step");
  check_eq(u_seq[10], 7 + 48, "15 -> 7 (d = -8) is no step");
  check_eq(u_seq[11], 15 + 48, "7 -> 15 (d = 8) is no step");
  check_eq(u_seq[12], 6, "15 -> 6 is an up-step");

  // The channel phase follows u, so the derotation is right and every pilot
  // agrees. K = 0 makes each estimate its own sub-block's.
  const int subs = static_cast<int>(b_seq.size());
  auto phase = [&](int64_t pos) {
    const int64_t s = pos / kSub;
    const int u = s < subs ? u_seq[s] : u_seq[subs - 1];
    return (u - 8) * M_PI / 32;
  };
  Stream stream = make_stream(50, 256, 56, 0x7FFF, 0x5A5A, phase);
  for (int s = 0; s < subs; ++s)
    for (int p = 0; p < kPols; ++p)
      check_eq(argmin_of(&stream.rx[s / kNumSub][p][kSub * (s % kNumSub)]), b_seq[s],
               "test stream's own estimate, sub-block " + std::to_string(s));

  Bench bench;
  bench.reset();
  configure(bench, 0x3410, 256);
  bench.feed(stream, 0, 50);
  bench.idle(4);
  check_eq(static_cast<int>(bench.outs.size()), 50 - kLatTicks, "outputs of the unwrap stream");
  bool phases = true;
  bool outputs = true;
  for (size_t k = 0; k < bench.outs.size(); ++k) {
    for (int l = 0; l < kLanes; ++l) {
      const int s = static_cast<int>(k) * kNumSub + l / kSub;
      const int u = s < subs ? u_seq[s] : u_seq[subs - 1];
      const int b = u & 15;
      const int qs = u >> 4;
      for (int p = 0; p < kPols; ++p) {
        phases &= bench.outs[k].phase[p][l] == u;
        const Rot r = rotate_fine(stream.rx[k][p][l], b);
        const Sym y = rotate_quarter(Sym{saturate(r.i), saturate(r.q)}, qs);
        outputs &= same(bench.outs[k].sym[p][l], y);
      }
    }
  }
  check(phases, "applied phase follows the unwrapped estimates");
  check(outputs, "outputs are the derotated symbols, bit for bit");
  check(bench.outs[0].slip[0] && bench.outs[0].slip[1], "first acquisition lands in output cycle 0");
  check_eq(bench.read(kCntAcqX), 1u, "one acquisition of X");
  check_eq(bench.read(kCntSlipX), 0u, "no slip of X");
  check_eq(bench.read(kCntMismX), 0u, "no pilot mismatch of X");
  check_eq(bench.read(kCntMismY), 0u, "no pilot mismatch of Y");
}

// pilot count of voting cycles 0 .. cycles - 1 of frames of `frame` cycles
uint32_t pilot_count(int cycles, int period) {
  uint32_t count = 0;
  for (int n = 0; n < cycles; ++n)
    for (int l = 0; l < kLanes; l += 28)
      if ((kLanes * n + l) % period == 0) ++count;
  return count;
}

void test_pilots() {
  // frames of 8 cycles, P = 28: four pilots per cycle, 32 per frame
  Stream stream = make_stream(80, 8, 28, 0x7FFF, 0x5A5A, [](int64_t) { return 0.0; });
  Bench bench;
  bench.reset();
  configure(bench, 0x3402, 8);
  bench.feed(stream, 0, 80);
  bench.idle(4);
  // the detector's counts of cycle n come with tick n + DET_TICKS
  const uint32_t pilots = pilot_count(80 - kDetTicks, 28);
  check_eq(bench.read(kCntPilotX), pilots, "pilots of X");
  check_eq(bench.read(kCntPilotY), pilots, "pilots of Y");
  check_eq(bench.read(kCntMismX), 0u, "PRBS pilots of X all agree");
  check_eq(bench.read(kCntMismY), 0u, "PRBS pilots of Y all agree");
  check_eq(bench.read(kCntFrames), 10u, "frames 0 to 9");
  check_eq(bench.read(kStatus), 0xEu, "STATUS: framed and both locked, nothing pending");

  // one wrong sign on pilot 5 of frame 2 of Y
  Stream bad = stream;
  const int cycle = 16 + 5 * 28 / kLanes;
  const int lane = 5 * 28 % kLanes;
  bad.rx[cycle][1][lane].i = static_cast<int8_t>(-bad.rx[cycle][1][lane].i);
  Bench second;
  second.reset();
  configure(second, 0x3402, 8);
  second.feed(bad, 0, 80);
  second.idle(4);
  check_eq(second.read(kCntMismX), 0u, "X unaffected by a wrong pilot of Y");
  check_eq(second.read(kCntMismY), 1u, "one mismatch of Y");
}

void test_framing() {
  Stream stream = make_stream(90, 8, 56, 0x7FFF, 0x5A5A, [](int64_t) { return 0.0; });
  struct Case {
    const char* name;
    std::vector<int> starts;  // cycles 0 to 44; later ones keep the last framing
    std::vector<int> boundaries;  // cycles with out_frame_start
    uint32_t frames, missing, unexpected;
    bool framed;
  };
  const Case cases[] = {
      {"missing", {0, 8, 16, 32, 40, 48, 56, 64, 72, 80, 88}, {0, 8, 16, 24, 32, 40}, 5, 1, 0, true},
      {"stray", {0, 8, 11, 16, 24, 32, 40, 48, 56, 64, 72, 80, 88}, {0, 8, 16, 24, 32, 40}, 6, 0, 1, true},
      {"moved", {0, 8, 13, 21, 29, 37, 45, 53, 61, 69, 77, 85}, {0, 8, 16, 21, 29, 37}, 5, 1, 1, true},
      {"left in doubt", {0, 8, 19}, {0, 8, 16, 24, 32, 40}, 2, 4, 1, false},
  };
  for (const Case& c : cases) {
    std::vector<bool> starts(90, false);
    for (int n : c.starts) starts[n] = true;
    Bench bench;
    bench.reset();
    configure(bench, 0x3412, 8);
    bench.feed(stream, 0, 45, &starts);
    bench.idle(4);
    check_eq(bench.read(kCntFrames), c.frames, std::string(c.name) + ": CNT_FRAMES");
    check_eq(bench.read(kCntMissing), c.missing, std::string(c.name) + ": CNT_MISSING");
    check_eq(bench.read(kCntUnexpected), c.unexpected, std::string(c.name) + ": CNT_UNEXPECTED");
    check_eq(bench.read(kStatus) >> 1 & 1, c.framed ? 1u : 0u, std::string(c.name) + ": FRAMED");
    // Framing that moved off the stream's own pilots can also declare slips.
    check_eq(bench.read(kIrqStatus) & 0x10, 0x10u, std::string(c.name) + ": FRAMING cause");

    bench.feed(stream, 45, 90, &starts);
    bench.idle(4);
    std::vector<int> seen;
    for (size_t k = 0; k < 45 && k < bench.outs.size(); ++k)
      if (bench.outs[k].frame_start) seen.push_back(static_cast<int>(k));
    check(seen == c.boundaries, std::string(c.name) + ": out_frame_start cycles");
  }
}

// The framer moves from 8 to 10 cycles at its frame start of cycle 16, and
// FRAME = 10 is committed late, after that frame start. The candidate of
// cycle 26 takes F' from the active set of cycle 27, so a commit before it
// moves framing at 36 and a commit after it only at 46, with 36 as the next
// candidate.
void test_candidate_length() {
  Stream stream = make_stream(90, 256, 56, 0x7FFF, 0x5A5A, [](int64_t) { return 0.0; });
  std::vector<bool> starts(90, false);
  for (int n : {0, 8, 16, 26, 36, 46, 56, 66, 76, 86}) starts[n] = true;
  struct Case {
    const char* name;
    int commit_after;  // input cycles fed before the commit
    std::vector<int> boundaries;
    uint32_t frames, missing, unexpected;
  };
  const Case cases[] = {
      {"commit before the candidate", 20, {0, 8, 16, 24, 32, 36, 46}, 9, 2, 1},
      {"commit after the candidate", 30, {0, 8, 16, 24, 32, 40, 46}, 8, 3, 2},
  };
  for (const Case& c : cases) {
    const std::string name = std::string("F changed, ") + c.name + ": ";
    Bench bench;
    bench.reset();
    configure(bench, 0x3412, 8);
    bench.feed(stream, 0, c.commit_after, &starts);
    check(!bench.write(kFrame, 10), name + "FRAME");
    check(!bench.write(kCommit, 1), name + "COMMIT");
    bench.feed(stream, c.commit_after, 90, &starts);
    bench.idle(4);
    check_eq(bench.read(kCntFrames), c.frames, name + "CNT_FRAMES");
    check_eq(bench.read(kCntMissing), c.missing, name + "CNT_MISSING");
    check_eq(bench.read(kCntUnexpected), c.unexpected, name + "CNT_UNEXPECTED");
    check_eq(bench.read(kStatus) & 3, 2u, name + "STATUS framed, nothing pending");
    std::vector<int> seen;
    for (size_t k = 0; k < bench.outs.size(); ++k)
      if (bench.outs[k].frame_start) seen.push_back(static_cast<int>(k));
    std::vector<int> want = c.boundaries;
    for (int n = 56; n < 90 - kLatTicks; n += 10) want.push_back(n);
    check(seen == want, name + "out_frame_start cycles");
  }
}

void test_registers() {
  Bench bench;
  bench.reset();
  struct Value {
    uint32_t addr, value;
  };
  const Value resets[] = {
      {kId, 0xCA5DCB51},   {kCaps, 0x14101070},   {kSched, 0x00000C22},  {kEst, 0x3412},
      {kFrame, 0x100},     {kSeedX, 0x7FFF},      {kSeedY, 0x5A5A},      {kCtrl, 1},
      {kCommit, 0},        {kEpoch, 0},           {kStatus, 0},          {kActEst, 0x3412},
      {kActFrame, 0x100},  {kActSeedX, 0x7FFF},   {kActSeedY, 0x5A5A},   {kActCtrl, 1},
      {kIrqStatus, 0},     {kIrqEnable, 0},       {kCntClear, 0},        {kCntSlipX, 0},
      {kCntSlipX + 4, 0},  {kCntUnexpected, 0},   {kCntUnexpected + 4, 0},
  };
  for (const Value& v : resets) {
    bool error = true;
    check_eq(bench.read(v.addr, &error), v.value, "reset value at " + std::to_string(v.addr));
    check(!error, "read without error at " + std::to_string(v.addr));
  }

  // unmapped addresses, on reads and writes
  for (uint32_t addr : {0x00Cu, 0x044u, 0x048u, 0x04Cu, 0x058u, 0x060u, 0x0FCu, 0x168u, 0x200u,
                        0xFFCu, 0x002u, 0x101u, 0x013u}) {
    bool error = false;
    bench.read(addr, &error);
    check(error, "read error at unmapped " + std::to_string(addr));
    check(bench.write(addr, 0), "write error at unmapped " + std::to_string(addr));
  }
  // read-only registers
  for (uint32_t addr : {kId, kCaps, kSched, kEpoch, kStatus, kActEst, kActFrame, kActSeedX,
                        kActSeedY, kActCtrl, kCntSlipX, kCntSlipX + 4, kCntUnexpected + 4})
    check(bench.write(addr, 0x5), "write error at read-only " + std::to_string(addr));
  check_eq(bench.read(kId), 0xCA5DCB51u, "ID kept after a refused write");

  // legality of EST after the merge
  check(bench.write(kEst, 0x0012), "V = 0 refused");
  check(bench.write(kEst, 0x5912), "V = 9 refused");
  check(bench.write(kEst, 0x2412), "T = 2 with V = 4 refused");
  check(bench.write(kEst, 0x5412), "T = 5 with V = 4 refused");
  check_eq(bench.read(kEst), 0x3412u, "EST kept after refused writes");
  check(!bench.write(kEst, 0x1133), "V = 1, T = 1, K = 3, P = 224 accepted");
  check_eq(bench.read(kEst), 0x1133u, "EST written");
  check(!bench.write(kEst, 0xFFFFCC00, 0x1), "byte 0 alone: K and PSEL 0, reserved ignored");
  check_eq(bench.read(kEst), 0x1100u, "EST after a byte-0 write");
  check(bench.write(kEst, 0x00000200, 0x2), "byte 1 alone with T = 0, V = 2 refused");
  check(!bench.write(kEst, 0x00005800, 0x2), "byte 1 alone with T = 5, V = 8 accepted");
  check_eq(bench.read(kEst), 0x5800u, "EST after a byte-1 write");

  // FRAME and the seeds
  check(bench.write(kFrame, 0x10000), "F = 0 (bit 16 reserved) refused");
  check(bench.write(kFrame, 0x00, 0x2), "upper byte 0 leaves F = 0, refused");
  check(!bench.write(kFrame, 0x0000, 0x1), "lower byte 0 leaves F = 0x100, accepted");
  check_eq(bench.read(kFrame), 0x100u, "FRAME merged");
  check(bench.write(kSeedX, 0x8000), "seed 0 (bit 15 reserved) refused");
  check(!bench.write(kSeedX, 0x00, 0x1), "seed byte 0 of 0x7FFF cleared leaves 0x7F00");
  check_eq(bench.read(kSeedX), 0x7F00u, "SEED_X merged");
  check(bench.write(kSeedY, 0, 0xF), "SEED_Y 0 refused");
  check(!bench.write(kCtrl, 0xFFFFFFFF), "CTRL accepts any value");
  check_eq(bench.read(kCtrl), 3u, "CTRL keeps its two bits");

  // COMMIT, with and without strobe
  check(!bench.write(kCommit, 1, 0x2), "COMMIT without strobe on byte 0");
  check_eq(bench.read(kEpoch), 0u, "no commit without strobe");
  check(!bench.write(kCommit, 0), "COMMIT of 0");
  check_eq(bench.read(kEpoch), 0u, "no commit from 0");
  check(!bench.write(kCommit, 1), "COMMIT");
  check(!bench.write(kCommit, 1), "second COMMIT");
  check_eq(bench.read(kEpoch), 2u, "two commits advance the epoch by 2");
  check_eq(bench.read(kStatus), 1u, "PENDING after COMMIT");
  check_eq(bench.read(kActEst), 0x5800u, "ACT_EST");
  check_eq(bench.read(kActSeedX), 0x7F00u, "ACT_SEED_X");
  check_eq(bench.read(kActCtrl), 3u, "ACT_CTRL");

  // IRQ_ENABLE and W1C without a cause
  check(!bench.write(kIrqEnable, 0xFF), "IRQ_ENABLE");
  check_eq(bench.read(kIrqEnable), 0x1Fu, "IRQ_ENABLE keeps five bits");
  check(!bench.write(kIrqStatus, 0x1F), "IRQ_STATUS write");
  check(!bench.out.irq, "no interrupt without a cause");

  // an accepted frame start takes the snapshot and clears PENDING
  Stream stream = make_stream(4, 256, 56, 0x7F00, 0x5A5A, [](int64_t) { return 0.0; });
  bench.feed(stream, 0, 1);
  bench.idle(1);
  check_eq(bench.read(kStatus) & 1, 0u, "PENDING cleared by the frame start");

  // the APB reset alone returns every register to reset
  bench.in.preset_n = false;
  bench.step();
  bench.in.preset_n = true;
  bench.step();
  check(bench.out.pready, "pready in the cycle after presetn_i low");
  bench.step();
  check(!bench.out.pready && bench.out.ready, "APB reset alone, two cycles after presetn_i low");
  bench.step();
  check(bench.out.pready, "pready back after one reset cycle");
  check_eq(bench.read(kEpoch), 0u, "epoch reset");
  check_eq(bench.read(kActEst), 0x3412u, "active set reset");
  check_eq(bench.read(kIrqEnable), 0u, "IRQ_ENABLE reset");
}

void test_counter_timing() {
  // frame start taken in cycle c, read of CNT_FRAMES in c + offset
  auto seen = [](int offset) {
    Bench bench;
    bench.reset();
    bench.in.in_valid = true;
    bench.in.in_frame_start = true;
    bench.step();
    bench.in.in_valid = false;
    bench.in.in_frame_start = false;
    bench.idle(offset - 2);
    bench.in.psel = true;
    bench.in.paddr = kCntFrames;
    bench.step();
    bench.in.penable = true;
    bench.step();
    return bench.out.prdata;
  };
  check_eq(seen(2), 0u, "frame count not yet seen in c(n) + 2");
  check_eq(seen(3), 1u, "frame count seen in c(n) + 3");

  Bench bench;
  bench.reset();
  bench.in.in_valid = true;
  bench.in.in_frame_start = true;
  bench.step();
  bench.in.in_valid = false;
  bench.idle(2);

  // LO read latches HI; CNT_CLEAR clears counters and latches
  check_eq(bench.read(kCntFrames), 1u, "CNT_FRAMES LO");
  check_eq(bench.read(kCntFrames + 4), 0u, "CNT_FRAMES HI latch");
  check(!bench.write(kCntClear, 1), "CNT_CLEAR");
  check_eq(bench.read(kCntFrames), 0u, "CNT_FRAMES cleared");

  // a datapath reset between the tick and its count edge loses the count
  bench.in.in_valid = true;
  bench.in.in_frame_start = true;
  bench.in.rst_n = false;  // internal reset two cycles later, in c + 2
  bench.step();
  bench.in.in_valid = false;
  bench.in.rst_n = true;
  bench.idle(4);
  check_eq(bench.read(kCntFrames), 0u, "count lost to a datapath reset in c(n) + 2");
}

// Ticks 0 to 39 at full rate with rst_ni low in the cycle of tick 38, so the
// datapath reset is active in the cycle after the taken cycle 39. Cycle 39
// (a frame start) is therefore no tick, and tick 38 would leave in the reset
// cycle, so the outputs are those of ticks 34 to 37. The COMMIT before stays
// pending until the first frame start after the reset.
void test_taken_before_reset() {
  Bench bench;
  bench.reset();
  check(!bench.write(kCommit, 1), "COMMIT");
  bench.outs.clear();
  const uint64_t start = bench.clock;
  for (int n = 0; n < 40; ++n) {
    bench.in.in_valid = true;
    bench.in.in_frame_start = n == 39;
    bench.in.rst_n = n != 38;
    bench.step();
  }
  bench.in.in_valid = false;
  bench.in.in_frame_start = false;
  bench.in.rst_n = true;
  bench.step();
  check(!bench.out.ready && !bench.out.out_valid, "reset cycle after the taken cycle");
  bench.idle(3);

  std::vector<uint64_t> clocks;
  for (const OutRec& rec : bench.outs) clocks.push_back(rec.clock - start);
  check(clocks == std::vector<uint64_t>{36, 37, 38, 39}, "outputs of ticks 34 to 37 only");
  check_eq(bench.read(kStatus), 1u, "frame start lost with its cycle: PENDING stays");
  check_eq(bench.read(kCntFrames), 0u, "frame start lost with its cycle: not counted");

  // ticks count from 0 again, so the first output is the frame start
  Stream zero;
  zero.rx.assign(40, Lanes{});
  zero.frame_start.assign(40, false);
  zero.frame_start[0] = true;
  bench.outs.clear();
  bench.tick_clock.clear();
  bench.feed(zero, 0, 40);
  bench.idle(4);
  check_eq(static_cast<int>(bench.outs.size()), 40 - kLatTicks, "outputs after the reset");
  check(!bench.outs.empty() && bench.outs[0].frame_start, "first output after the reset is its frame start");
  check(!bench.outs.empty() && bench.outs[0].clock == bench.tick_clock[kLatTicks] + 2,
        "first output after the reset at c(34) + 2");
  check_eq(bench.read(kStatus) & 3, 2u, "frame start after the reset: framed, PENDING cleared");
  check_eq(bench.read(kCntFrames), 1u, "frame start after the reset counted");
}

// STATUS read with its access phase `offset` cycles after the single cycle
// of a datapath or APB reset, framed and both polarizations locked before.
uint32_t status_around_reset(bool apb, int offset, bool& pready) {
  Stream stream = make_stream(60, 8, 28, 0x7FFF, 0x5A5A, [](int64_t) { return 0.0; });
  Bench bench;
  bench.reset();
  configure(bench, 0x3402, 8);
  bench.feed(stream, 0, 40);
  bench.idle(4);
  uint32_t value = 0;
  for (int k = -3; k <= offset; ++k) {
    PinsIn& in = bench.in;
    in.rst_n = apb || k != -2;
    in.preset_n = !apb || k != -2;
    in.psel = k >= offset - 1;
    in.penable = k == offset;
    in.paddr = kStatus;
    bench.step();
    if (k == 0) check(apb ? !bench.out.pready : !bench.out.ready, "reset cycle at offset 0");
    if (k == offset) {
      value = bench.out.prdata;
      pready = bench.out.pready;
    }
  }
  bench.in.psel = false;
  bench.in.penable = false;
  return value;
}

void test_status_resets() {
  struct Case {
    bool apb;
    int offset;
    bool pready;
    uint32_t status;
  };
  const Case cases[] = {
      {false, -1, true, 0xE}, {false, 0, true, 0xE}, {false, 1, true, 0}, {false, 2, true, 0},
      {true, -1, true, 0xE},  {true, 0, false, 0},   {true, 1, true, 0},  {true, 2, true, 0xE},
      {true, 3, true, 0xE},
  };
  for (const Case& c : cases) {
    const std::string name = std::string(c.apb ? "APB" : "datapath") + " reset, STATUS read " +
                             std::to_string(c.offset) + " cycles after it";
    bool pready = false;
    const uint32_t status = status_around_reset(c.apb, c.offset, pready);
    check_eq(pready, c.pready, name + ": pready");
    if (c.pready) check_eq(status, c.status, name);
  }

  // after a datapath reset FRAMED returns at the edge that counts the frame
  // start, ending c + 2
  auto framed_seen = [](int offset) {
    Bench bench;
    bench.reset();
    bench.in.in_valid = true;
    bench.in.in_frame_start = true;
    bench.step();
    bench.in.in_valid = false;
    bench.in.in_frame_start = false;
    bench.idle(offset - 2);
    bench.in.psel = true;
    bench.in.paddr = kStatus;
    bench.step();
    bench.in.penable = true;
    bench.step();
    return bench.out.prdata;
  };
  check_eq(framed_seen(2), 0u, "FRAMED not yet seen in c + 2");
  check_eq(framed_seen(3), 2u, "FRAMED seen in c + 3, with the frame count");
}

// Compares every output symbol with rotq(rotq(sat(R(x, b)), q), c) for the
// b, q and c that the test expects at each position.
void check_outputs(const Bench& bench, const Stream& stream, int cycles,
                   const std::function<int(int64_t)>& b_of, const std::function<int(int64_t)>& q_of,
                   const std::function<int(int64_t)>& c_of, const std::string& name) {
  int64_t first_bad = -1;
  check(static_cast<int>(bench.outs.size()) >= cycles, name + "enough outputs");
  for (int k = 0; k < cycles && k < static_cast<int>(bench.outs.size()); ++k) {
    for (int l = 0; l < kLanes; ++l) {
      const int64_t pos = static_cast<int64_t>(k) * kLanes + l;
      for (int p = 0; p < kPols; ++p) {
        const Rot r = rotate_fine(stream.rx[k][p][l], b_of(pos));
        const Sym y = rotate_quarter(Sym{saturate(r.i), saturate(r.q)}, q_of(pos));
        if (!same(bench.outs[k].sym[p][l], rotate_quarter(y, c_of(pos))) && first_bad < 0)
          first_bad = pos;
      }
    }
  }
  check(first_bad < 0, name + "outputs bit for bit, first difference at " + std::to_string(first_bad));
}

void check_slips(const Bench& bench, int cycles, const std::vector<int>& want_cycles,
                 const std::string& name) {
  std::vector<int> seen;
  for (int k = 0; k < cycles && k < static_cast<int>(bench.outs.size()); ++k) {
    check(bench.outs[k].slip[0] == bench.outs[k].slip[1], name + "same out_slip on X and Y");
    if (bench.outs[k].slip[0]) seen.push_back(k);
  }
  check(seen == want_cycles, name + "out_slip cycles");
}

// A phase jump of +pi/2 at symbol `jump` of a stream at b = 0. With `step`
// the jump is 15 pi/32 instead, so that the unwrapper takes a down-step at
// the jump and the slip can be explained by it. K = 0 keeps every estimate
// to its own sub-block. The first acquisition is of 0 on cycle 1.
void run_slip_case(int64_t jump, bool step, int64_t position, uint32_t mismatches) {
  auto phase = [&](int64_t pos) {
    if (pos < jump) return test_phase(0);
    return step ? test_phase(15) : test_phase(0) + M_PI / 2;
  };
  Stream stream = make_stream(60, 256, 56, 0x7FFF, 0x5A5A, phase);
  const std::string name = std::string(step ? "slip at a down-step" : "blind slip") + " from " +
                           std::to_string(jump) + ": ";
  bool estimates = true;
  for (int s = 0; s < 60 * kNumSub; ++s)
    estimates &= argmin_of(&stream.rx[s / kNumSub][0][kSub * (s % kNumSub)]) ==
                 (s * kSub >= jump && step ? 15 : 0);
  check(estimates, name + "stream's own estimates");

  Bench bench;
  bench.reset();
  configure(bench, 0x3410, 256);
  bench.feed(stream, 0, 60);
  bench.idle(4);

  const int64_t jump_sub = jump / kSub * kSub;
  check_outputs(
      bench, stream, 26, [&](int64_t pos) { return pos >= jump_sub && step ? 15 : 0; },
      [&](int64_t pos) { return pos >= jump_sub && step ? 3 : 0; },
      [&](int64_t pos) { return pos >= position ? 1 : 0; }, name);
  check_slips(bench, 26, {0, static_cast<int>(position / kLanes)}, name);

  // a blind jump leaves the symbols from the position to the jump a quarter turn off
  if (!step) {
    int wrong = 0;
    for (int64_t pos = 0; pos < jump + 200; ++pos) {
      const Sym out = bench.outs[pos / kLanes].sym[0][pos % kLanes];
      const Sym sent = stream.sent[pos / kLanes][0][pos % kLanes];
      if (quadrant(out) != quadrant(sent)) ++wrong;
    }
    check_eq(static_cast<int64_t>(wrong), jump - position, name + "symbols a quarter turn off");
  }
  check_eq(bench.read(kCntSlipX), 1u, name + "CNT_SLIP_X");
  check_eq(bench.read(kCntAcqX), 1u, name + "CNT_ACQ_X");
  check_eq(bench.read(kCntMismX), mismatches, name + "CNT_MISM_X");
  check_eq(bench.read(kCntLossX), 0u, name + "CNT_LOSS_X");
  check_eq(bench.read(kIrqStatus), 3u, name + "SLIP_X and SLIP_Y causes");
  check(!bench.out.irq, name + "no interrupt while disabled");
  check(!bench.write(kIrqEnable, 2), name + "enable SLIP_Y");
  bench.idle(1);
  check(bench.out.irq, name + "interrupt with SLIP_Y enabled");
  check(!bench.write(kIrqStatus, 2), name + "clear SLIP_Y");
  bench.idle(1);
  check(!bench.out.irq, name + "interrupt gone after W1C");
}

void test_slips() {
  // agreeing pilot at 560 and the next at 616: from 561, or from the step
  run_slip_case(576, false, 561, 3);
  run_slip_case(576, true, 576, 3);
  // no agreeing pilot left after the acquisition's clear: the oldest pilot
  // (224) has the interval 169 to 224
  run_slip_case(192, false, 169, 4);
  run_slip_case(192, true, 192, 4);
}

// C1: the channel a quarter turn k off and the first frame start in cycle
// 30, so the first acquisition (of k, on cycle 31) applies from the oldest
// symbol in the delay line, lane 0 of cycle 15.
void test_first_acquisition() {
  for (int k = 1; k < 4; ++k) {
    Stream stream =
        make_stream(90, 256, 56, 0x7FFF, 0x5A5A, [k](int64_t) { return k * M_PI / 2; }, 30);
    Bench bench;
    bench.reset();
    bench.feed(stream, 0, 90);
    bench.idle(4);
    const std::string name = "first acquisition of " + std::to_string(k) + ": ";
    check_outputs(
        bench, stream, 56, [](int64_t) { return 8; }, [](int64_t) { return 0; },
        [k](int64_t pos) { return pos >= kLanes * 15 ? k : 0; }, name);
    check_slips(bench, 56, {15}, name);
    check_eq(bench.read(kCntAcqX), 1u, name + "CNT_ACQ_X");
    check_eq(bench.read(kCntSlipX), 0u, name + "CNT_SLIP_X");
    check_eq(bench.read(kStatus), 0xEu, name + "STATUS framed and locked");
  }
}

// The history survives framing in doubt. Pilots of cycles 12 to 15 agree,
// frame starts stop after 8, the channel turns a quarter at cycle 20 and
// framing is confirmed again at 40. The slip on cycle 41 would start after
// the pilot at 1736 but is held at lane 0 of cycle 41 - 16.
void test_back_limit() {
  const int64_t jump = kLanes * 20;
  Stream stream = make_stream(120, 8, 56, 0x7FFF, 0x5A5A,
                              [&](int64_t pos) { return pos < jump ? 0.0 : M_PI / 2; });
  std::vector<bool> starts(120, false);
  for (int n = 0; n < 120; n += 8) starts[n] = n <= 8 || n >= 40;
  Bench bench;
  bench.reset();
  configure(bench, 0x3412, 8);
  bench.feed(stream, 0, 120, &starts);
  bench.idle(4);
  const std::string name = "back limit: ";
  check_outputs(
      bench, stream, 86, [](int64_t) { return 8; }, [](int64_t) { return 0; },
      [](int64_t pos) { return pos >= kLanes * 25 ? 1 : 0; }, name);
  check_slips(bench, 86, {0, 25}, name);
  check_eq(bench.read(kCntSlipX), 1u, name + "CNT_SLIP_X");
  check_eq(bench.read(kCntMissing), 3u, name + "CNT_MISSING");
}

// P = 28. The channel turns a quarter from cycle 2 lane 90 to cycle 3 lane
// 70, so cycle 3's pilots vote 1, 1, 1, 0: a slip of 1 with the newest pilot
// agreeing starts at 421. Cycle 4 then votes 3 four times, and its slip
// starts in the interval of its oldest pilot (421 to 448), held at the
// previous event. Both events land on lane 85 of cycle 3 and the newest, 0,
// applies.
void test_excursion() {
  auto phase = [](int64_t pos) { return pos >= 314 && pos < 406 ? M_PI / 2 : 0.0; };
  Stream stream = make_stream(50, 256, 28, 0x7FFF, 0x5A5A, phase);
  Bench bench;
  bench.reset();
  configure(bench, 0x3402, 256);
  bench.feed(stream, 0, 50);
  bench.idle(4);
  const std::string name = "excursion: ";
  check_outputs(
      bench, stream, 16, [](int64_t) { return 8; }, [](int64_t) { return 0; },
      [](int64_t) { return 0; }, name);
  check_slips(bench, 16, {0, 3}, name);
  check_eq(bench.read(kCntSlipX), 2u, name + "CNT_SLIP_X");
  check_eq(bench.read(kCntLossX), 0u, name + "CNT_LOSS_X");
}

// V = 2, T = 2 and P = 28, with single pilots of cycle 3 a quarter turn off
// (lanes 0 and 84). Only the newest two pilots vote, so nothing is declared.
void test_isolated_errors() {
  auto phase = [](int64_t pos) { return pos == 336 || pos == 420 ? M_PI / 2 : 0.0; };
  Stream stream = make_stream(50, 256, 28, 0x7FFF, 0x5A5A, phase);
  Bench bench;
  bench.reset();
  configure(bench, 0x2202, 256);
  bench.feed(stream, 0, 50);
  bench.idle(4);
  const std::string name = "isolated pilot errors: ";
  check_slips(bench, 16, {0}, name);
  check_eq(bench.read(kCntMismX), 2u, name + "CNT_MISM_X");
  check_eq(bench.read(kCntSlipX), 0u, name + "CNT_SLIP_X");
  check_eq(bench.read(kCntLossX), 0u, name + "CNT_LOSS_X");
}

// F = 2. Acquisition on cycle 1 clears the history, framing is in doubt from
// the missing frame start of cycle 2 to the frame start of cycle 6, and the
// channel turns a quarter at 478. The search restarts from the acquisition's
// own pilots, so the pilot at 168 is a for the slip on cycle 7. The next one
// searched (672) has the interval from 617, which does not begin right after
// a because of the pilot positions in doubt, so the start is 169.
void test_doubt_intervals() {
  Stream stream = make_stream(60, 2, 56, 0x7FFF, 0x5A5A,
                              [](int64_t pos) { return pos < 478 ? 0.0 : M_PI / 2; });
  std::vector<bool> starts(60, false);
  for (int n = 0; n < 60; n += 2) starts[n] = n == 0 || n >= 6;
  Bench bench;
  bench.reset();
  configure(bench, 0x3412, 2);
  bench.feed(stream, 0, 60, &starts);
  bench.idle(4);
  const std::string name = "intervals in doubt: ";
  check_outputs(
      bench, stream, 26, [](int64_t) { return 8; }, [](int64_t) { return 0; },
      [](int64_t pos) { return pos >= 169 ? 1 : 0; }, name);
  check_slips(bench, 26, {0, 1}, name);
  check_eq(bench.read(kCntMissing), 2u, name + "CNT_MISSING");
  check_eq(bench.read(kCntSlipX), 1u, name + "CNT_SLIP_X");
}

// C5: correction off, a jump is counted once and not corrected; correction
// turned on at a later frame start issues a restart there.
void test_correction_on() {
  const int64_t jump = kLanes * 20 + 40;
  auto phase = [&](int64_t pos) { return pos < jump ? 0.0 : M_PI / 2; };
  Stream stream = make_stream(100, 16, 56, 0x7FFF, 0x5A5A, phase);
  Bench bench;
  bench.reset();
  configure(bench, 0x3412, 16, 0);
  bench.feed(stream, 0, 40);
  // correction on from the frame start of cycle 48
  check(!bench.write(kCtrl, 1), "CTRL correction on");
  check(!bench.write(kCommit, 1), "COMMIT correction on");
  bench.feed(stream, 40, 100);
  bench.idle(4);
  check_eq(bench.read(kCntSlipX), 1u, "one slip counted with correction off");
  check_eq(bench.read(kCntAcqX), 1u, "one acquisition");
  int slips = 0;
  for (size_t k = 0; k < bench.outs.size(); ++k)
    if (bench.outs[k].slip[0]) {
      ++slips;
      check_eq(static_cast<int>(k), 48, "the only event is at the frame start of cycle 48");
    }
  check_eq(slips, 1, "one out_slip of X");
  bool before = true;
  bool after = true;
  for (int n = 21; n < 66; ++n)
    for (int l = 0; l < kLanes; ++l) {
      const bool off = quadrant(bench.outs[n].sym[0][l]) != quadrant(stream.sent[n][0][l]);
      if (n < 48) before &= off;
      else after &= !off;
    }
  check(before, "uncorrected a quarter turn off before the frame start");
  check(after, "corrected from the frame start on");
}

// Correction turned on at the frame start of cycle 32 issues a restart at
// 3584 with c = 0. The channel turns a quarter at 3532, after the pilot at
// 3528, and the slip on cycle 33 would start at 3529 but is held at the
// restart.
void test_previous_event_limit() {
  const int64_t jump = kLanes * 31 + 60;
  Stream stream = make_stream(80, 16, 56, 0x7FFF, 0x5A5A,
                              [&](int64_t pos) { return pos < jump ? 0.0 : M_PI / 2; });
  Bench bench;
  bench.reset();
  configure(bench, 0x3412, 16, 0);
  bench.feed(stream, 0, 20);
  check(!bench.write(kCtrl, 1), "CTRL correction on");
  check(!bench.write(kCommit, 1), "COMMIT correction on");
  bench.feed(stream, 20, 80);
  bench.idle(4);
  const std::string name = "previous event limit: ";
  check_outputs(
      bench, stream, 46, [](int64_t) { return 8; }, [](int64_t) { return 0; },
      [](int64_t pos) { return pos >= kLanes * 32 ? 1 : 0; }, name);
  check_slips(bench, 46, {32}, name);
  check_eq(bench.outs[32].event_count[0], 2, name + "restart and slip in output cycle 32");
  check_eq(bench.read(kCntSlipX), 1u, name + "CNT_SLIP_X");
}

// The spec's example of a full output cycle: P = 28, V = T = 1, frames of 8
// and correction off until the frame start of cycle 16. The channel is at pi
// (acquisition of 2 on cycle 0, no event), turns to 3 pi/2 at lane 60 of 16
// and to 0 at lane 100. Cycle 16 issues the restart (c = 2, c_ref before its
// own slip) and a slip from lane 57, and cycle 17 a slip whose oldest pilot
// has the interval from lane 85 of 16, so output cycle 16 holds all three.
void test_restart_with_slip() {
  const int64_t base = kLanes * 16;
  auto phase = [&](int64_t pos) {
    if (pos < base + 60) return M_PI;
    return pos < base + 100 ? 1.5 * M_PI : 0.0;
  };
  Stream stream = make_stream(60, 8, 28, 0x7FFF, 0x5A5A, phase);
  Bench bench;
  bench.reset();
  configure(bench, 0x1100, 8, 0);
  bench.feed(stream, 0, 10);
  check(!bench.write(kCtrl, 1), "CTRL correction on");
  check(!bench.write(kCommit, 1), "COMMIT correction on");
  bench.feed(stream, 10, 60);
  bench.idle(4);

  const std::string name = "restart with a slip: ";
  check_outputs(
      bench, stream, 26, [](int64_t) { return 8; }, [](int64_t) { return 0; },
      [&](int64_t pos) {
        if (pos < base) return 0;
        if (pos < base + 57) return 2;
        return pos < base + 85 ? 3 : 0;
      },
      name);
  check_slips(bench, 26, {16}, name);
  const Model::Probe::OutEvent want[3] = {{0, 2, true}, {57, 3, false}, {85, 0, false}};
  for (int p = 0; p < kPols; ++p) {
    const std::string pol = name + (p == 0 ? "X " : "Y ");
    check_eq(bench.outs[16].event_count[p], 3, pol + "events in output cycle 16");
    for (int e = 0; e < 3; ++e) {
      const Model::Probe::OutEvent& got = bench.outs[16].events[p][e];
      const std::string which = pol + "event " + std::to_string(e);
      check_eq(static_cast<int>(got.lane), static_cast<int>(want[e].lane), which + " lane");
      check_eq(static_cast<int>(got.value), static_cast<int>(want[e].value), which + " value");
      check_eq(got.restart, want[e].restart, which + " restart");
    }
  }
  check_eq(bench.read(kCntAcqX), 1u, name + "CNT_ACQ_X");
  check_eq(bench.read(kCntSlipX), 2u, name + "CNT_SLIP_X");
  check_eq(bench.read(kCntSlipX + 8), 2u, name + "CNT_SLIP_Y");
  const Model::Probe probe = bench.model.probe();
  check_eq(probe.c_out[0], 0, name + "c_out of X back at 0");
  check_eq(probe.c_ref[0], 0, name + "c_ref of X at 0");
}

// X and Y of the same sent symbols, each through its own channel phase
Stream make_pair_stream(int cycles, int frame, int period,
                        const std::function<double(int64_t)>& phase_x,
                        const std::function<double(int64_t)>& phase_y) {
  Stream stream = make_stream(cycles, frame, period, 0x7FFF, 0x5A5A, phase_x);
  const Stream other = make_stream(cycles, frame, period, 0x7FFF, 0x5A5A, phase_y);
  for (int n = 0; n < cycles; ++n) stream.rx[n][1] = other.rx[n][1];
  return stream;
}

// first output position of one polarization that is not rotq(rotq(sat(R(x,
// b)), q), c), or -1
int64_t first_difference(const Bench& bench, const Stream& stream, int pol, int cycles,
                         const std::function<int(int64_t)>& b_of,
                         const std::function<int(int64_t)>& q_of,
                         const std::function<int(int64_t)>& c_of) {
  for (int k = 0; k < cycles && k < static_cast<int>(bench.outs.size()); ++k) {
    for (int l = 0; l < kLanes; ++l) {
      const int64_t pos = static_cast<int64_t>(k) * kLanes + l;
      const Rot r = rotate_fine(stream.rx[k][pol][l], b_of(pos));
      const Sym y = rotate_quarter(Sym{saturate(r.i), saturate(r.q)}, q_of(pos));
      if (!same(bench.outs[k].sym[pol][l], rotate_quarter(y, c_of(pos)))) return pos;
    }
  }
  return static_cast<int>(bench.outs.size()) < cycles ? static_cast<int64_t>(cycles) * kLanes : -1;
}

std::vector<int> slip_cycles(const Bench& bench, int pol, int cycles) {
  std::vector<int> seen;
  for (int k = 0; k < cycles && k < static_cast<int>(bench.outs.size()); ++k)
    if (bench.outs[k].slip[pol]) seen.push_back(k);
  return seen;
}

int quarter_errors(const Bench& bench, const Stream& stream, int pol, int cycles) {
  int wrong = 0;
  for (int k = 0; k < cycles && k < static_cast<int>(bench.outs.size()); ++k)
    for (int l = 0; l < kLanes; ++l)
      wrong += quadrant(bench.outs[k].sym[pol][l]) != quadrant(stream.sent[k][pol][l]);
  return wrong;
}

// The specification's example of a start older than the history. K = 2,
// P = 28, V = 8, F = 64, both polarizations at 0.2 rad, and X turns by
// +pi/2 from lane 48 of cycle 100. Pilots 0 and 28 of cycle 100 agree, 56
// and 84 do not, and the slip of X is declared on cycle 102 with T = 7 and
// with T = 8. By then the pilot at lane 28 has left the history, and the
// start is the symbol after it, lane 29 of cycle 100 (lane 85 by the rule
// that searched the history alone). Lanes 29 to 47 leave wrong.
void run_old_agree_case(int threshold) {
  const int64_t jump = kLanes * 100 + 48;
  const int64_t start = kLanes * 100 + 29;
  Stream stream = make_pair_stream(
      150, 64, 28, [&](int64_t pos) { return pos < jump ? 0.2 : 0.2 + M_PI / 2; },
      [](int64_t) { return 0.2; });
  const std::string name = "agreeing pilot out of the history, T = " + std::to_string(threshold) + ": ";
  bool estimates = true;
  for (int s = 0; s < 150 * kNumSub; ++s)
    for (int p = 0; p < kPols; ++p)
      estimates &= argmin_of(&stream.rx[s / kNumSub][p][kSub * (s % kNumSub)]) == 10;
  check(estimates, name + "stream's own estimates");

  Bench bench;
  bench.reset();
  configure(bench, 0x0802 | static_cast<uint32_t>(threshold) << 12, 64);

  // the decision of cycle n is seen once tick n + DET_TICKS has been taken
  bench.feed(stream, 0, 102 + kDetTicks);
  check_eq(bench.model.probe().c_ref[0], 0, name + "no slip of X decided on cycle 101");
  bench.feed(stream, 102 + kDetTicks, 103 + kDetTicks);
  check_eq(bench.model.probe().c_ref[0], 1, name + "slip of X decided on cycle 102");
  bench.feed(stream, 103 + kDetTicks, 150);
  bench.idle(4);

  auto fine = [](int64_t) { return 10; };
  auto none = [](int64_t) { return 0; };
  check_eq(first_difference(bench, stream, 0, 110, fine, none,
                            [&](int64_t pos) { return pos >= start ? 1 : 0; }),
           int64_t{-1}, name + "X outputs bit for bit, first difference");
  check_eq(first_difference(bench, stream, 1, 110, fine, none, none), int64_t{-1},
           name + "Y outputs bit for bit, first difference");
  check(slip_cycles(bench, 0, 110) == std::vector<int>{0, 100}, name + "out_slip cycles of X");
  check(slip_cycles(bench, 1, 110) == std::vector<int>{0}, name + "out_slip cycles of Y");
  check_eq(quarter_errors(bench, stream, 0, 110), 19, name + "symbols of X a quarter turn off");
  check_eq(bench.read(kCntSlipX), 1u, name + "CNT_SLIP_X");
  check_eq(bench.read(kCntSlipX + 8), 0u, name + "CNT_SLIP_Y");
  check_eq(bench.read(kCntAcqX), 1u, name + "CNT_ACQ_X");
  check_eq(bench.read(kCntMismX), 10u, name + "CNT_MISM_X");
  check_eq(bench.read(kCntMismY), 0u, name + "CNT_MISM_Y");
}

// As above with K = 0 and a step instead of a blind turn. The channel moves
// from b = 0 to b = 15 at lane 48 of cycle 100, so the unwrapper takes a
// down-step there, and pilots 56 and 84 of cycle 100 vote 1. The slip on
// cycle 102 starts at the step, which lies in the interval of the pilot
// after the agreeing one at lane 28, so no symbol leaves wrong.
void test_old_agree_step() {
  const int64_t jump = kLanes * 100 + 48;
  auto after = [&](int64_t pos) { return pos >= jump; };
  Stream stream = make_stream(150, 64, 28, 0x7FFF, 0x5A5A,
                              [&](int64_t pos) { return test_phase(after(pos) ? 15 : 0); });
  const std::string name = "step after an agreeing pilot out of the history: ";
  bool estimates = true;
  for (int s = 0; s < 150 * kNumSub; ++s)
    estimates &= argmin_of(&stream.rx[s / kNumSub][0][kSub * (s % kNumSub)]) ==
                 (after(static_cast<int64_t>(s) * kSub) ? 15 : 0);
  check(estimates, name + "stream's own estimates");

  Bench bench;
  bench.reset();
  configure(bench, 0x7800, 64);
  bench.feed(stream, 0, 150);
  bench.idle(4);
  check_outputs(
      bench, stream, 110, [&](int64_t pos) { return after(pos) ? 15 : 0; },
      [&](int64_t pos) { return after(pos) ? 3 : 0; },
      [&](int64_t pos) { return after(pos) ? 1 : 0; }, name);
  check_slips(bench, 110, {0, 100}, name);
  check_eq(quarter_errors(bench, stream, 0, 110), 0, name + "symbols a quarter turn off");
  check_eq(bench.read(kCntSlipX), 1u, name + "CNT_SLIP_X");
}

// A loss of lock followed by a relock with no agreeing pilot among more
// than 8 since the clear. P = 28, V = 8, T = 6, K = 2 at 0.2 rad. From cycle
// 20 the pilots alone turn by +pi/2 and -pi/2 in turn, so they vote 1, 3,
// 1, 3 and the lock is lost on cycle 21. Cycles 22 to 24 add 12 more such
// pilots, and from cycle 25 everything turns by +pi/2, so the relock of 1
// comes on cycle 25 with 16 pilots since the clear. It starts at the first
// symbol of the interval of the first of them (lane 0 of cycle 22), lane 85
// of cycle 21, and not at that of the oldest pilot in the history (lane 85
// of cycle 23).
void test_relock_without_agreement() {
  const int64_t turn = kLanes * 25;
  auto phase = [&](int64_t pos) {
    if (pos >= turn) return 0.2 + M_PI / 2;
    if (pos >= kLanes * 20 && pos % 28 == 0) return 0.2 + (pos / 28 % 2 == 0 ? 1 : -1) * M_PI / 2;
    return 0.2;
  };
  Stream stream = make_stream(80, 64, 28, 0x7FFF, 0x5A5A, phase);
  const std::string name = "relock with no agreeing pilot since the loss: ";
  bool estimates = true;
  for (int s = 0; s < 80 * kNumSub; ++s)
    estimates &= argmin_of(&stream.rx[s / kNumSub][0][kSub * (s % kNumSub)]) == 10;
  check(estimates, name + "stream's own estimates");

  Bench bench;
  bench.reset();
  configure(bench, 0x6802, 64);
  bench.feed(stream, 0, 80);
  bench.idle(4);
  const int64_t start = kLanes * 21 + 85;
  check_outputs(
      bench, stream, 40, [](int64_t) { return 10; }, [](int64_t) { return 0; },
      [&](int64_t pos) { return pos >= start ? 1 : 0; }, name);
  check_slips(bench, 40, {0, 21}, name);
  check_eq(bench.read(kCntLossX), 1u, name + "CNT_LOSS_X");
  check_eq(bench.read(kCntAcqX), 2u, name + "CNT_ACQ_X");
  check_eq(bench.read(kCntSlipX), 0u, name + "CNT_SLIP_X");
  check_eq(bench.read(kCntMismX), 24u, name + "CNT_MISM_X");
  check_eq(bench.read(kStatus), 0xEu, name + "STATUS framed and locked again");
}

// P = 28, V = 8, T = 5, F = 64 and K = 0, noiseless. The channel turns by
// +pi/2 at lane 10 of cycle 20, and the slip on cycle 21 starts at lane 1
// of cycle 20. It turns again at lane 40 of cycle 21, so pilots 0 and 28 of
// that cycle agree with the new c_ref and pilots 56 and 84 vote 1. The
// second slip, on cycle 23, starts after the pilot at lane 28 (lane 29 of
// cycle 21) and leaves 11 symbols wrong, where starting after the newest
// agreeing pilot since the clear would leave 43.
void test_second_jump_after_slip() {
  const int64_t first = kLanes * 20 + 10;
  const int64_t second = kLanes * 21 + 40;
  const int64_t first_start = kLanes * 20 + 1;
  const int64_t second_start = kLanes * 21 + 29;
  auto phase = [&](int64_t pos) {
    return test_phase(0) + (pos >= first ? M_PI / 2 : 0) + (pos >= second ? M_PI / 2 : 0);
  };
  Stream stream = make_stream(80, 64, 28, 0x7FFF, 0x5A5A, phase);
  const std::string name = "second jump after a slip: ";
  bool estimates = true;
  for (int s = 0; s < 80 * kNumSub; ++s)
    estimates &= argmin_of(&stream.rx[s / kNumSub][0][kSub * (s % kNumSub)]) == 0;
  check(estimates, name + "stream's own estimates");

  Bench bench;
  bench.reset();
  configure(bench, 0x5800, 64);
  bench.feed(stream, 0, 80);
  bench.idle(4);
  auto none = [](int64_t) { return 0; };
  check_outputs(
      bench, stream, 40, none, none,
      [&](int64_t pos) { return pos >= second_start ? 2 : (pos >= first_start ? 1 : 0); }, name);
  check_slips(bench, 40, {0, 20, 21}, name);
  check_eq(quarter_errors(bench, stream, 0, 40), 9 + 11, name + "symbols of X a quarter turn off");
  check_eq(bench.read(kCntSlipX), 2u, name + "CNT_SLIP_X");
  check_eq(bench.read(kCntAcqX), 1u, name + "CNT_ACQ_X");
  check_eq(bench.read(kCntLossX), 0u, name + "CNT_LOSS_X");
}

// The same at the first acquisition. The first frame start is at cycle 30
// and the channel turns by +pi/2 at lane 40 of cycle 31. Cycle 31 decides
// an acquisition of 0 with six agreeing pilots, and the slip on cycle 33
// starts at lane 29 of cycle 31 (lane 85 before the search was reseeded).
void test_second_jump_after_acquisition() {
  const int64_t jump = kLanes * 31 + 40;
  const int64_t start = kLanes * 31 + 29;
  auto phase = [&](int64_t pos) { return test_phase(0) + (pos >= jump ? M_PI / 2 : 0); };
  Stream stream = make_stream(90, 64, 28, 0x7FFF, 0x5A5A, phase, 30);
  const std::string name = "jump after the first acquisition: ";
  Bench bench;
  bench.reset();
  configure(bench, 0x5800, 64);
  bench.feed(stream, 0, 32 + kDetTicks);
  check(bench.model.probe().locked[0], name + "locked on cycle 31");
  check_eq(bench.model.probe().c_ref[0], 0, name + "acquisition of 0");
  bench.feed(stream, 32 + kDetTicks, 90);
  bench.idle(4);
  auto none = [](int64_t) { return 0; };
  check_outputs(
      bench, stream, 50, none, none, [&](int64_t pos) { return pos >= start ? 1 : 0; }, name);
  check_slips(bench, 50, {15, 31}, name);
  check_eq(quarter_errors(bench, stream, 0, 50), 11, name + "symbols of X a quarter turn off");
  check_eq(bench.read(kCntAcqX), 1u, name + "CNT_ACQ_X");
  check_eq(bench.read(kCntSlipX), 1u, name + "CNT_SLIP_X");
}

// P = 112, V = 4, T = 3, F = 7 and K = 0. The pilot at lane 0 of cycle 20 is
// a, and the frame start of cycle 21 is missing, so framing is in doubt on
// cycles 21 to 27. The channel turns by +pi/2 at lane 32 of cycle 22, and at
// lane 48 of cycle 27 a drift of -pi/32 gives the unwrapper a down-step. The
// slip on cycle 30 would take that step from the interval of the pilot of
// cycle 28, but the interval begins at lane 1 of cycle 27, so the start is
// the symbol after a.
void test_step_after_gap() {
  const int64_t jump = kLanes * 22 + 32;
  const int64_t drift = kLanes * 27 + 48;
  const int64_t start = kLanes * 20 + 1;
  auto phase = [&](int64_t pos) {
    return test_phase(pos >= drift ? 15 : 0) + (pos >= jump ? M_PI / 2 : 0) -
           (pos >= drift ? M_PI / 2 : 0);
  };
  Stream stream = make_stream(80, 7, 112, 0x7FFF, 0x5A5A, phase);
  std::vector<bool> starts = stream.frame_start;
  starts[21] = false;
  const std::string name = "step after a framing gap: ";
  bool estimates = true;
  for (int s = 0; s < 80 * kNumSub; ++s)
    estimates &= argmin_of(&stream.rx[s / kNumSub][0][kSub * (s % kNumSub)]) ==
                 (static_cast<int64_t>(s) * kSub >= drift ? 15 : 0);
  check(estimates, name + "stream's own estimates");

  Bench bench;
  bench.reset();
  configure(bench, 0x3420, 7);
  bench.feed(stream, 0, 80, &starts);
  bench.idle(4);
  check_outputs(
      bench, stream, 40, [&](int64_t pos) { return pos >= drift ? 15 : 0; },
      [&](int64_t pos) { return pos >= drift ? 3 : 0; },
      [&](int64_t pos) { return pos >= start ? 1 : 0; }, name);
  check_slips(bench, 40, {0, 20}, name);
  check_eq(bench.read(kCntSlipX), 1u, name + "CNT_SLIP_X");
  check_eq(bench.read(kCntMissing), 1u, name + "CNT_MISSING");
  check_eq(bench.read(kCntLossX), 0u, name + "CNT_LOSS_X");
}

// C3: random input at V = T = 1, P = 28, so that events come nearly every
// cycle. The model aborts if an event falls before the previous one, if an
// output cycle holds more than one restart or more than two other events, or
// if more than QUEUE_DEPTH wait. With `toggle`, every cycle is a frame start
// and correction is committed off and on in turn, so that every second cycle
// issues a restart.
void test_event_storm(bool toggle) {
  const int frame = toggle ? 1 : 32;
  Bench bench;
  bench.reset();
  configure(bench, 0x1103, static_cast<uint32_t>(frame));
  uint32_t lcg = 99;
  Stream stream;
  const int cycles = 20000;
  for (int n = 0; n < cycles; ++n) {
    Lanes lanes;
    for (auto& pol : lanes)
      for (Sym& s : pol) {
        lcg = lcg * 1103515245u + 12345u;
        s = Sym{static_cast<int8_t>(lcg >> 8), static_cast<int8_t>(lcg >> 16)};
      }
    stream.rx.push_back(lanes);
    stream.frame_start.push_back(n % frame == 0);
  }
  uint64_t most = 0;
  int restarts = 0;
  for (int n = 0; n < cycles; ++n) {
    bench.feed(stream, n, n + 1);
    if (n % 3 == 2) bench.idle(1);
    if (toggle) {
      bench.write(kCtrl, static_cast<uint32_t>(n & 1));
      bench.write(kCommit, 1);
    }
    const Model::Probe probe = bench.model.probe();
    most = std::max<uint64_t>(most, std::max(probe.queue[0], probe.queue[1]));
  }
  bench.idle(4);
  for (const OutRec& rec : bench.outs)
    for (int e = 0; e < rec.event_count[0]; ++e) restarts += rec.events[0][e].restart;
  const uint32_t slips = bench.read(kCntSlipX);
  const std::string name = toggle ? "event storm with restarts" : "event storm";
  std::printf("%s: %u slips of X, %llu events, %d restarts, at most %llu waiting\n", name.c_str(),
              slips, static_cast<unsigned long long>(bench.model.probe().events[0]), restarts,
              static_cast<unsigned long long>(most));
  check(slips > static_cast<uint32_t>(cycles / 4), name + ": slips in most cycles");
  check(most > 10, name + ": the queue fills");
  if (toggle) check(restarts > cycles / 4, name + ": restarts in every second cycle");
}

// Random gaps, frame starts, commits, register writes, jumps and both
// resets. The model's own consistency checks must hold throughout, and
// ready, pready and out_valid must keep their timing rules.
void test_random_traffic() {
  static const int kLevels[4] = {-48, -16, 16, 48};
  static const uint32_t kWritable[] = {kEst, kFrame, kSeedX, kSeedY, kCtrl, kCommit,
                                       kIrqStatus, kIrqEnable, kCntClear, kEpoch};
  Bench bench;
  bench.reset();
  uint64_t lcg = 2024;
  auto next = [&lcg](int range) {
    lcg = lcg * 6364136223846793005ull + 1442695040888963407ull;
    return static_cast<int>((lcg >> 33) % static_cast<uint64_t>(range));
  };

  std::vector<bool> rst_low;
  std::vector<bool> prst_low;
  std::vector<uint64_t> ticks;  // clock cycles of the ticks since the datapath reset
  uint64_t reset_end = 0;       // last cycle with the datapath reset active, plus one
  double phase = 0.3;
  int frame_count = 0;
  int frame = 12;
  int apb_phase = 0;
  int timing_errors = 0;
  int outputs = 0;

  for (int cycle = 0; cycle < 60000; ++cycle) {
    PinsIn& in = bench.in;
    in.rst_n = next(3000) != 0;
    in.preset_n = next(4000) != 0;
    in.in_valid = next(10) < 8;
    in.in_frame_start = false;
    if (in.in_valid) {
      if (++frame_count >= frame) frame_count = 0;
      in.in_frame_start = frame_count == 0 ? next(20) != 0 : next(200) == 0;
      if (next(400) == 0) phase += M_PI / 2 * (1 + next(3));
      phase += 0.002;
      for (auto& pol : in.in_sym)
        for (Sym& sym : pol)
          sym = rotate(Sym{static_cast<int8_t>(kLevels[next(4)]), static_cast<int8_t>(kLevels[next(4)])},
                       phase + 0.05 * (next(21) - 10) / 10.0);
    }

    // one transfer every few cycles, setup then access
    if (apb_phase == 0 && next(8) == 0) {
      in.psel = true;
      in.penable = false;
      in.pwrite = next(3) != 0;
      in.paddr = next(6) == 0 ? static_cast<uint32_t>(4 * next(0x60)) : kWritable[next(10)];
      in.pwdata = static_cast<uint32_t>(next(1 << 16));
      if (in.paddr == kEst) in.pwdata = static_cast<uint32_t>(next(4) | next(4) << 4 | (1 + next(8)) << 8 | next(9) << 12);
      if (in.paddr == kFrame) in.pwdata = static_cast<uint32_t>(4 + next(20));
      in.pstrb = static_cast<uint8_t>(next(16));
      apb_phase = 1;
    } else if (apb_phase == 1) {
      in.penable = true;
      apb_phase = 2;
    } else {
      in.psel = false;
      in.penable = false;
      apb_phase = 0;
    }

    // both resets were released two cycles before the loop
    const bool dp_reset = cycle >= 2 && rst_low[cycle - 2];
    const bool apb_reset = cycle >= 2 && prst_low[cycle - 2];
    if (apb_reset) apb_phase = 0;
    bench.step();
    const PinsOut& out = bench.out;
    rst_low.push_back(!in.rst_n);
    prst_low.push_back(!in.preset_n);

    if (out.ready == dp_reset || out.pready == apb_reset) ++timing_errors;
    if (dp_reset) {
      ticks.clear();
      reset_end = cycle + 1;
    }
    bool want_valid = false;
    for (size_t m = kLatTicks; m < ticks.size(); ++m)
      if (ticks[m] + 2 == static_cast<uint64_t>(cycle) && ticks[m] + 1 >= reset_end) want_valid = true;
    if (out.out_valid != want_valid) ++timing_errors;
    outputs += out.out_valid;
    if (!dp_reset && in.in_valid) ticks.push_back(cycle);
  }
  int restarts = 0;
  for (const OutRec& rec : bench.outs)
    for (int e = 0; e < rec.event_count[0]; ++e) restarts += rec.events[0][e].restart;
  std::printf("random traffic: %d outputs, %d restarts of X\n", outputs, restarts);
  check_eq(timing_errors, 0, "random traffic: ready, pready and out_valid timing");
  check(outputs > 10000, "random traffic: outputs flowed");
  check(restarts > 0, "random traffic: restarts reached the exit");
}

}  // namespace

int main() {
  test_constants();
  test_arithmetic();
  test_prbs();
  test_reset_and_timing();
  test_unwrap();
  test_pilots();
  test_framing();
  test_registers();
  test_counter_timing();
  test_taken_before_reset();
  test_status_resets();
  test_candidate_length();
  test_slips();
  test_first_acquisition();
  test_back_limit();
  test_excursion();
  test_isolated_errors();
  test_doubt_intervals();
  test_correction_on();
  test_previous_event_limit();
  test_restart_with_slip();
  run_old_agree_case(7);
  run_old_agree_case(8);
  test_old_agree_step();
  test_relock_without_agreement();
  test_second_jump_after_slip();
  test_second_jump_after_acquisition();
  test_step_after_gap();
  test_event_storm(false);
  test_event_storm(true);
  test_random_traffic();
  std::printf("%d failed checks\n", failures);
  return failures == 0 ? 0 : 1;
}
