// Unit test of the phase estimator (seven metrics and the estimator) against a plain BPS

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_bps.h"
#include "verilated.h"
#if VM_COVERAGE
#include "coverage_dump.h"
#endif

namespace {

constexpr int kLanes = 112;
constexpr int kSub = 16;
constexpr int kNumSub = 7;
constexpr int kPhases = 16;
constexpr int kMetricDepth = 3;
constexpr int kKDepth = kMetricDepth + 1;
constexpr int kEstDepth = 8;
constexpr int kMetricWidth = 13;
constexpr int kReportLimit = 10;

const int kCos[kPhases] = {181, 198, 213, 226, 237, 245, 251, 255,
                           256, 255, 251, 245, 237, 226, 213, 198};
const int kSin[kPhases] = {-181, -162, -142, -121, -98, -74, -50, -25,
                           0,    25,   50,   74,   98,  121, 142, 162};

using Rng = std::mt19937_64;

struct Sym {
  int i = 0;
  int q = 0;
};

using CycleSyms = std::array<Sym, kLanes>;

// ---------------------------------------------------------------------------
// Reference

int floor_div(int value, int divisor) {
  int quotient = value / divisor;
  if ((value % divisor != 0) && ((value < 0) != (divisor < 0))) quotient--;
  return quotient;
}

int decide(int v) {
  if (v < -32) return -48;
  if (v < 0) return -16;
  if (v < 32) return 16;
  return 48;
}

int error_of(int v) { return std::clamp(v - decide(v), -15, 15); }

int distance(const Sym& x, int b) {
  int ri = floor_div(x.i * kCos[b] + x.q * kSin[b] + 128, 256);
  int rq = floor_div(x.q * kCos[b] - x.i * kSin[b] + 128, 256);
  int ei = error_of(ri);
  int eq = error_of(rq);
  return ei * ei + eq * eq;
}

using Sums = std::array<int, kPhases>;

struct Estimate {
  std::array<Sums, kNumSub> metric{};
  std::array<int, kNumSub> b{};
  std::array<int, kNumSub> q{};
  std::array<int, kNumSub> up{};
  std::array<int, kNumSub> down{};
  std::array<Sums, kNumSub> window{};
};

struct Tally {
  long checked = 0;
  long up = 0;
  long down = 0;
  long distance8 = 0;
  long ties = 0;
  long ties_above_zero = 0;
  long resets = 0;
  std::array<long, 4> k{};
};

// One stream after a reset: M per stream index, then windows, arg-min and
// the sequential unwrapping rule.
std::vector<Estimate> reference(const std::vector<CycleSyms>& syms, const std::vector<int>& ks,
                                Tally& tally) {
  int cycles = int(syms.size());
  std::vector<Sums> metric(size_t(cycles) * kNumSub);
  for (int n = 0; n < cycles; n++) {
    for (int j = 0; j < kNumSub; j++) {
      Sums& m = metric[size_t(n) * kNumSub + j];
      for (int b = 0; b < kPhases; b++) {
        int sum = 0;
        for (int l = 0; l < kSub; l++) sum += distance(syms[n][kSub * j + l], b);
        m[b] = sum;
      }
    }
  }

  std::vector<Estimate> out(cycles);
  int previous_b = 8;
  int q = 0;
  long streams = long(cycles) * kNumSub;
  for (int n = 0; n < cycles; n++) {
    int k = ks[n];
    for (int j = 0; j < kNumSub; j++) {
      long s = long(n) * kNumSub + j;
      Sums w{};
      for (int m = -k; m <= k; m++) {
        long index = s + m;
        if (index < 0) continue;
        // beyond the stream's end only in cycles that are never checked
        if (index >= streams) continue;
        for (int b = 0; b < kPhases; b++) w[b] += metric[size_t(index)][b];
      }
      int best = 0;
      for (int b = 1; b < kPhases; b++)
        if (w[b] < w[best]) best = b;
      int equal = 0;
      for (int b = 0; b < kPhases; b++) equal += w[b] == w[best];
      if (equal > 1) {
        tally.ties++;
        if (best > 0) tally.ties_above_zero++;
      }
      int d = best - previous_b;
      Estimate& e = out[n];
      e.up[j] = d < -8;
      e.down[j] = d > 8;
      if (d > 8) q = (q + 3) & 3;
      if (d < -8) q = (q + 1) & 3;
      if (d == 8 || d == -8) tally.distance8++;
      e.b[j] = best;
      e.q[j] = q;
      e.window[j] = w;
      e.metric[j] = metric[size_t(s)];
      previous_b = best;
    }
  }
  return out;
}

// ---------------------------------------------------------------------------
// Stimulus

enum class Kind { kUniform, kQamDrift, kZero, kSaturated, kSmall, kCount };

const char* kind_name(Kind kind) {
  switch (kind) {
    case Kind::kUniform: return "uniform";
    case Kind::kQamDrift: return "16qam-drift";
    case Kind::kZero: return "zero";
    case Kind::kSaturated: return "saturated";
    case Kind::kSmall: return "small";
    default: return "?";
  }
}

int clamp8(double v) { return std::clamp(int(std::lround(v)), -128, 127); }

struct Generator {
  Rng rng;
  double phase = 0.0;
  double frequency = 0.0;
  double sigma = 4.0;

  explicit Generator(uint64_t seed) : rng(seed) {}

  int pick(int n) { return int(rng() % uint64_t(n)); }
  double uniform(double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng); }

  void new_segment(Kind kind) {
    if (kind == Kind::kQamDrift) {
      // large enough offsets that the estimate wraps every few cycles
      frequency = uniform(0.001, 0.03) * (pick(2) ? 1 : -1);
      sigma = uniform(0.0, 8.0);
    }
  }

  CycleSyms cycle(Kind kind) {
    static const int kLevels[4] = {-48, -16, 16, 48};
    static const int kRails[5] = {-128, -127, 127, 126, -126};
    std::normal_distribution<double> noise(0.0, 1.0);
    CycleSyms out{};
    for (int l = 0; l < kLanes; l++) {
      Sym& x = out[l];
      switch (kind) {
        case Kind::kUniform:
          x.i = pick(256) - 128;
          x.q = pick(256) - 128;
          break;
        case Kind::kQamDrift: {
          double i = kLevels[pick(4)] + sigma * noise(rng);
          double q = kLevels[pick(4)] + sigma * noise(rng);
          phase += frequency + 0.01 * noise(rng);
          x.i = clamp8(i * std::cos(phase) - q * std::sin(phase));
          x.q = clamp8(i * std::sin(phase) + q * std::cos(phase));
          break;
        }
        case Kind::kZero: break;
        case Kind::kSaturated:
          if (pick(3) == 0) {
            x.i = kLevels[pick(4)] * 3;
            x.q = kLevels[pick(4)] * 3;
            x.i = std::clamp(x.i, -128, 127);
            x.q = std::clamp(x.q, -128, 127);
          } else {
            x.i = kRails[pick(5)];
            x.q = kRails[pick(5)];
          }
          break;
        case Kind::kSmall:
          x.i = pick(5) - 2;
          x.q = pick(5) - 2;
          break;
        default: break;
      }
    }
    return out;
  }

  std::vector<CycleSyms> garbage(int cycles) {
    std::vector<CycleSyms> out;
    for (int n = 0; n < cycles; n++) out.push_back(cycle(Kind::kUniform));
    return out;
  }
};

// ---------------------------------------------------------------------------
// Bench

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : context_(context), top_(new Vtb_bps(context)) {
    // The reset must fall after time zero to reach flip-flops that are only
    // reset asynchronously.
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->eval();
  }
  ~Bench() {
#if VM_COVERAGE
    coverage_dump(context_);
#endif
    top_->final();
  }

  void drive(const CycleSyms& syms, int k) {
    for (int w = 0; w < kLanes / 2; w++) {
      uint32_t word = 0;
      for (int h = 0; h < 2; h++) {
        const Sym& x = syms[2 * w + h];
        uint32_t bits = (uint32_t(uint8_t(x.i)) << 8) | uint32_t(uint8_t(x.q));
        word |= bits << (16 * h);
      }
      top_->sym_i[w] = word;
    }
    top_->k_i = uint8_t(k & 3);
  }

  void set_reset(bool active) {
    top_->rst_ni = active ? 0 : 1;
    top_->eval();
  }

  // inputs settle with the clock low, then the edge that ends the period
  void settle() {
    top_->clk_i = 0;
    top_->eval();
    context_->timeInc(1);
  }

  void edge() {
    top_->clk_i = 1;
    top_->eval();
    context_->timeInc(1);
  }

  int b(int j) const { return int((top_->b_o >> (4 * j)) & 0xF); }
  int q(int j) const { return int((top_->q_o >> (2 * j)) & 0x3); }
  int up(int j) const { return (top_->up_o >> j) & 1; }
  int down(int j) const { return (top_->down_o >> j) & 1; }

  // M_j(b) of the cycle at the metric depth
  int metric(int j, int b) const {
    int bit = (j * kPhases + b) * kMetricWidth;
    uint64_t pair = top_->metric_o[bit / 32];
    if (bit / 32 + 1 < int(sizeof(top_->metric_o) / sizeof(top_->metric_o[0])))
      pair |= uint64_t(top_->metric_o[bit / 32 + 1]) << 32;
    return int((pair >> (bit % 32)) & ((1u << kMetricWidth) - 1));
  }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vtb_bps> top_;
};

struct Segment {
  Kind kind;
  int cycles;
  bool hold_k;
};

}  // namespace

int main(int argc, char** argv) {
  std::string name = "cpr_unit_bps";
  uint64_t seed = 1;
  int runs = 3;
  int run_cycles = 2000;
  for (int i = 1; i + 1 < argc; i++) {
    std::string arg = argv[i];
    if (arg == "--name") name = argv[++i];
    else if (arg == "--seed") seed = std::strtoull(argv[++i], nullptr, 0);
    else if (arg == "--runs") runs = std::atoi(argv[++i]);
    else if (arg == "--cycles") run_cycles = std::atoi(argv[++i]);
  }

  std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  Generator gen(seed);
  Tally tally;
  long mismatches = 0;
  long metric_mismatches = 0;
  bool pass = true;
  {
    Bench bench(context.get());

    for (int run = 0; run < runs; run++) {
      // Reset for a few periods with random symbols on the input and in the
      // metrics, so that the estimator must treat them as before stream
      // index 0. Every run after the first starts in mid-stream.
      int reset_periods = 1 + gen.pick(4);
      bench.set_reset(true);
      for (const CycleSyms& junk : gen.garbage(reset_periods)) {
        bench.drive(junk, gen.pick(4));
        bench.settle();
        bench.edge();
      }
      if (run > 0) tally.resets++;

      // stream of segments, K held or changing every cycle
      std::vector<CycleSyms> syms;
      std::vector<int> ks;
      std::vector<Kind> kinds;
      int k = gen.pick(4);
      while (int(syms.size()) < run_cycles) {
        Segment seg{Kind(gen.pick(int(Kind::kCount))), 4 + gen.pick(60), gen.pick(2) == 0};
        if (syms.empty() && run == 0) seg.kind = Kind::kZero;
        gen.new_segment(seg.kind);
        for (int n = 0; n < seg.cycles && int(syms.size()) < run_cycles; n++) {
          if (!seg.hold_k && gen.pick(3) == 0) k = gen.pick(4);
          syms.push_back(gen.cycle(seg.kind));
          ks.push_back(k);
          kinds.push_back(seg.kind);
        }
      }
      std::vector<Estimate> expected = reference(syms, ks, tally);

      // Period p holds cycle p at depth 0 and K of cycle p - 4. The estimate
      // of cycle n is seen in period n + 8, and cycles without their
      // look-ahead cycle in the run are left unchecked.
      bench.set_reset(false);
      for (int p = 0; p < run_cycles; p++) {
        int k_cycle = p - kKDepth;
        bench.drive(syms[p], k_cycle >= 0 ? ks[k_cycle] : gen.pick(4));
        bench.settle();
        int m = p - kMetricDepth;
        if (m >= 0) {
          const Estimate& e = expected[m];
          for (int j = 0; j < kNumSub; j++) {
            for (int b = 0; b < kPhases; b++) {
              if (bench.metric(j, b) == e.metric[j][b]) continue;
              metric_mismatches++;
              if (metric_mismatches <= kReportLimit) {
                std::printf("metric mismatch: run %d cycle %d sub-block %d b %d, %s input: expected M %d, "
                            "got %d\n", run, m, j, b, kind_name(kinds[m]), e.metric[j][b],
                            bench.metric(j, b));
                std::printf("  symbols (I, Q):");
                for (int l = 0; l < kSub; l++)
                  std::printf(" (%d, %d)", syms[m][kSub * j + l].i, syms[m][kSub * j + l].q);
                std::printf("\n");
              }
            }
          }
        }
        int n = p - kEstDepth;
        if (n >= 0 && n + 1 < run_cycles) {
          const Estimate& e = expected[n];
          tally.checked++;
          tally.k[ks[n]]++;
          for (int j = 0; j < kNumSub; j++) {
            bool ok = bench.b(j) == e.b[j] && bench.q(j) == e.q[j] && bench.up(j) == e.up[j] &&
                      bench.down(j) == e.down[j];
            tally.up += e.up[j];
            tally.down += e.down[j];
            if (ok) continue;
            mismatches++;
            if (mismatches <= kReportLimit) {
              std::printf("mismatch: run %d cycle %d sub-block %d (stream index %ld), K %d, %s input: "
                          "expected b %d q %d up %d down %d, got b %d q %d up %d down %d\n",
                          run, n, j, long(n) * kNumSub + j, ks[n], kind_name(kinds[n]), e.b[j],
                          e.q[j], e.up[j], e.down[j], bench.b(j), bench.q(j), bench.up(j),
                          bench.down(j));
              std::printf("  expected W(b):");
              for (int b = 0; b < kPhases; b++) std::printf(" %d", e.window[j][b]);
              std::printf("\n");
            }
          }
        }
        bench.edge();
      }
    }
  }

  // cover points of the stimulus
  struct Need {
    const char* what;
    long have;
    long need;
  };
  const Need needs[] = {
      {"up-steps", tally.up, 20},
      {"down-steps", tally.down, 20},
      {"|d| = 8 without a step", tally.distance8, 20},
      {"ties", tally.ties, 20},
      {"ties won by b > 0", tally.ties_above_zero, 1},
      {"resets in mid-stream", tally.resets, 1},
      {"cycles at K = 0", tally.k[0], 50},
      {"cycles at K = 1", tally.k[1], 50},
      {"cycles at K = 2", tally.k[2], 50},
      {"cycles at K = 3", tally.k[3], 50},
  };
  for (const Need& need : needs) {
    std::printf("%s: %ld\n", need.what, need.have);
    if (need.have < need.need) {
      std::printf("not covered: %s (%ld, need %ld)\n", need.what, need.have, need.need);
      pass = false;
    }
  }
  std::printf("cycles checked %ld, sub-block mismatches %ld, metric mismatches %ld\n", tally.checked,
              mismatches, metric_mismatches);
  if (mismatches != 0 || metric_mismatches != 0) pass = false;
  if (context->gotError()) {
    std::printf("an assertion failed\n");
    pass = false;
  }
  std::printf("%s %s\n", pass ? "PASS" : "FAIL", name.c_str());
  return pass ? 0 : 1;
}
