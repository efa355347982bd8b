// Unit test of cyb_soft_stage against the reference model's codeword decoder

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_soft.h"
#include "cyb_code.h"
#include "cyb_consts.h"
#include "verilated.h"

#ifndef SOFT_LANES
#error "SOFT_LANES must match the LANES parameter of the build"
#endif
#ifndef SOFT_STAGE
#error "SOFT_STAGE must match the STAGE parameter of the build"
#endif

namespace {

constexpr int kLanes = SOFT_LANES;
constexpr int kWords = 12;
constexpr int kLen = cyb::kCwLen;
constexpr int kHalf = cyb::kCwHalf;
constexpr int kLatency = cyb::kLSoft - 1;  // the slice's read register is outside
constexpr int kFieldW = 6;

// Stimulus kinds of one codeword
enum Kind {
  kChannel,
  kChannelExt,
  kZero,
  kSaturated,
  kTies,
  kNoise,
  kStrongErrors,
  kNumKinds
};

const char* const kKindNames[kNumKinds] = {"channel", "channel+ext", "zero", "saturated",
                                           "ties", "noise", "strong errors"};

struct Group {
  long edge = 0;  // edge that captures the group
  bool valid = false;
  bool desc_valid = false;
  bool chain_start = false;
  bool bypass = false;
  int group = 0, tag = 0, epoch = 0;
  int tp = 1, alpha = 0, beta = 0;
  int other_tp = 1, other_alpha = 0, other_beta = 0;
  Kind kind[kWords] = {};
  int8_t llr[kWords][kLen] = {};
  int8_t ext[kWords][kLen] = {};
  bool takes_part = false;
  cyb::SoftOut out[kWords];
};

struct Options {
  std::string name = "soft";
  uint64_t seed = 1;
  long groups = 400;
  long reset_at = -1;  // tick of a reset in mid-stream, -1 for none
  long max_fails = 8;
};

// Coverage of the cases the unit must see
struct Coverage {
  long groups = 0, taking_part = 0, bubbles = 0, bypassed = 0, no_desc = 0, chain_starts = 0;
  long words = 0, uncorrectable = 0, no_competitor = 0, same_set_lanes = 0, equal_metrics = 0;
  long gap_limited = 0, known_zero_garbage = 0;
  long kinds[kNumKinds] = {};
  long alpha_min = 0, alpha_max = 0, beta_min = 0, beta_max = 0;
  long tp_seen[cyb::kTpMax + 1] = {};
  long tp_changes = 0;
  long resets = 0;
};

void set_bits(uint32_t* words, int pos, int width, uint32_t value) {
  for (int b = 0; b < width; b++) {
    const int bit = pos + b;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1u) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

uint32_t get_bits(const uint32_t* words, int pos, int width) {
  uint32_t value = 0;
  for (int b = 0; b < width; b++) {
    const int bit = pos + b;
    value |= ((words[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return value;
}

int sign_extend(uint32_t value, int width) {
  const uint32_t top = 1u << (width - 1);
  return int(value ^ top) - int(top);
}

// Q^-1 of the pre-FEC bit error rate of BPSK in AWGN, by bisection
double q_inverse(double ber) {
  double low = 0.0, high = 10.0;
  for (int i = 0; i < 100; i++) {
    const double mid = 0.5 * (low + high);
    if (0.5 * std::erfc(mid / std::sqrt(2.0)) > ber) {
      low = mid;
    } else {
      high = mid;
    }
  }
  return 0.5 * (low + high);
}

class Stimulus {
 public:
  explicit Stimulus(uint64_t seed) : rng_(seed) {}

  int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool chance(double p) { return std::bernoulli_distribution(p)(rng_); }
  double real(double low, double high) {
    return std::uniform_real_distribution<double>(low, high)(rng_);
  }
  double gauss() { return std::normal_distribution<double>(0.0, 1.0)(rng_); }

  int pick_tp() {
    static const int kFavourites[] = {1, 15, 42, 93};
    const int choice = uniform(0, 5);
    if (choice < 4) {
      const int tp = kFavourites[choice];
      if (tp <= kLanes) return tp;
    }
    if (choice == 4) return kLanes;
    return uniform(1, kLanes);
  }

  int pick_setting() {
    const int choice = uniform(0, 3);
    if (choice == 0) return 0;
    if (choice == 1) return 31;
    return uniform(0, 31);
  }

  // a random codeword; the column part of a chain-start pair is zero
  void codeword(uint8_t cw[kLen], bool chain_start) {
    for (int p = 0; p < cyb::kMsgLen; p++) cw[p] = uint8_t(chain_start && p < kHalf ? 0 : uniform(0, 1));
    cyb::encode_row(cw);
  }

  void fill_word(Group& g, int u) {
    uint8_t cw[kLen];
    codeword(cw, g.chain_start);
    int8_t* llr = g.llr[u];
    int8_t* ext = g.ext[u];
    const Kind kind = g.kind[u];

    switch (kind) {
      case kChannel:
      case kChannelExt:
      case kTies: {
        const double ber = real(1.0e-2, 2.5e-2);
        const double sigma = 1.0 / q_inverse(ber);
        const double scale = kind == kTies ? real(0.4, 1.6) : real(3.0, 14.0);
        for (int p = 0; p < kLen; p++) {
          const double y = (cw[p] ? -1.0 : 1.0) + sigma * gauss();
          llr[p] = int8_t(std::clamp<long>(std::lround(y * scale), -32, 31));
        }
        break;
      }
      case kZero:
        for (int p = 0; p < kLen; p++) llr[p] = 0;
        break;
      case kSaturated: {
        for (int p = 0; p < kLen; p++) llr[p] = int8_t(cw[p] ? (chance(0.5) ? -32 : -31) : 31);
        const int wrong = uniform(1, 6);
        for (int i = 0; i < wrong; i++) {
          const int p = uniform(g.chain_start ? kHalf : 0, kLen - 1);
          llr[p] = int8_t(cw[p] ? 31 : (chance(0.5) ? -32 : -31));
        }
        break;
      }
      case kNoise:
        for (int p = 0; p < kLen; p++) llr[p] = int8_t(uniform(-32, 31));
        break;
      case kStrongErrors: {
        for (int p = 0; p < kLen; p++) {
          const int magnitude = uniform(1, 31);
          llr[p] = int8_t(cw[p] ? -magnitude : magnitude);
        }
        const int errors = uniform(1, 6);
        for (int i = 0; i < errors; i++) {
          const int p = uniform(g.chain_start ? kHalf : 0, kLen - 1);
          llr[p] = int8_t(-llr[p]);
        }
        break;
      }
      default:
        break;
    }

    // extrinsic of the other dimension
    const int ext_mode = kind == kChannelExt ? 1 : (kind == kZero ? 0 : uniform(0, 2));
    for (int p = 0; p < kLen; p++) {
      int value = 0;
      if (ext_mode == 1) {
        value = uniform(0, 31) * (cw[p] ? -1 : 1) * (chance(0.05) ? -1 : 1);
      } else if (ext_mode == 2) {
        value = uniform(-31, 31);
      }
      ext[p] = int8_t(value);
    }

    // Known zeros must be ignored, so they get garbage.
    if (g.chain_start) {
      for (int p = 0; p < kHalf; p++) {
        llr[p] = int8_t(uniform(-32, 31));
        ext[p] = int8_t(uniform(-31, 31));
      }
    }
  }

  void make(Group& g, int tick) {
    g.valid = !chance(0.05);
    g.desc_valid = !chance(0.03);
    g.bypass = chance(0.05);
    g.chain_start = chance(0.15);
    g.group = tick % cyb::kNumGroups;
    g.tag = uniform(0, 15);
    g.epoch = uniform(0, 0xFFFF);
    g.tp = pick_tp();
    g.alpha = pick_setting();
    g.beta = pick_setting();
    g.other_tp = uniform(1, cyb::kTpMax);
    g.other_alpha = uniform(0, 31);
    g.other_beta = uniform(0, 31);
    for (int u = 0; u < kWords; u++) {
      const int roll = uniform(0, 99);
      Kind kind = kChannel;
      if (roll < 35) {
        kind = kChannel;
      } else if (roll < 55) {
        kind = kChannelExt;
      } else if (roll < 60) {
        kind = kZero;
      } else if (roll < 68) {
        kind = kSaturated;
      } else if (roll < 78) {
        kind = kTies;
      } else if (roll < 88) {
        kind = kNoise;
      } else {
        kind = kStrongErrors;
      }
      g.kind[u] = kind;
      fill_word(g, u);
    }
    g.takes_part = g.valid && g.desc_valid && !g.bypass;
  }

 private:
  std::mt19937_64 rng_;
};

cyb::SoftIn soft_in(const Group& g, int u) {
  cyb::SoftIn in{};
  for (int p = 0; p < kLen; p++) {
    in.llr[p] = int8_t(cyb::llr_sat(g.llr[u][p]));
    in.ext[p] = g.ext[u][p];
  }
  in.alpha = g.alpha;
  in.beta = g.beta;
  in.tp = g.tp;
  in.chain_start = g.chain_start;
  return in;
}

// Lanes other than D whose candidate is D's codeword; counted for coverage only
int same_set_lanes(const cyb::SoftIn& in, const cyb::SoftOut& out) {
  if (out.best < 0) return 0;
  const int first = in.chain_start ? kHalf : 0;
  uint8_t hard[kLen] = {};
  for (int p = first; p < kLen; p++) {
    hard[p] = cyb::soft_input(in.llr[p], in.ext[p], in.alpha) < 0 ? 1 : 0;
  }
  const cyb::Synd synd = cyb::syndrome(hard);
  auto flip_set = [&](int lane, std::vector<int>& set) {
    cyb::Synd s = synd;
    std::vector<int> flips;
    for (int i = 0; i < cyb::kLrpNum; i++) {
      if (cyb::kPattern[lane] & (1u << i)) {
        s = s ^ cyb::pos_synd(out.lrp[i]);
        flips.push_back(out.lrp[i]);
      }
    }
    const cyb::BchResult r = cyb::bch_decode(s, in.chain_start);
    if (!r.ok) return false;
    for (int j = 0; j < r.count; j++) {
      auto it = std::find(flips.begin(), flips.end(), r.pos[j]);
      if (it == flips.end()) {
        flips.push_back(r.pos[j]);
      } else {
        flips.erase(it);
      }
    }
    std::sort(flips.begin(), flips.end());
    set = flips;
    return true;
  };
  std::vector<int> best_set;
  flip_set(out.best, best_set);
  int count = 0;
  for (int k = 0; k < in.tp; k++) {
    std::vector<int> set;
    if (k != out.best && flip_set(k, set) && set == best_set) count++;
  }
  return count;
}

class Bench {
 public:
  Bench(const Options& options, VerilatedContext* context)
      : options_(options), context_(context), stimulus_(options.seed), top_(new Vtb_soft{context}) {}

  ~Bench() { top_->final(); }

  bool run() {
    // reset with the clock running
    top_->clk_i = 0;
    top_->rst_ni = 0;
    drive_idle();
    top_->eval();
    for (int i = 0; i < 3; i++) edge();
    top_->rst_ni = 1;
    top_->eval();

    int previous_tp = -1;
    for (long tick = 0; tick < options_.groups && fails_ < options_.max_fails; tick++) {
      if (tick == options_.reset_at) reset_mid_stream();

      auto g = std::make_unique<Group>();
      stimulus_.make(*g, int(tick));
      account(*g, previous_tp);
      previous_tp = g->valid ? g->tp : previous_tp;
      drive(*g);
      edge();
      g->edge = edge_count_;
      if (g->takes_part) {
        for (int u = 0; u < kWords; u++) g->out[u] = cyb::soft_decode(soft_in(*g, u));
        cover(*g);
      }
      pending_.push_back(std::move(g));
      check_outputs();
    }

    // drain with bubbles
    drive_idle();
    for (int i = 0; i < kLatency + 2 && fails_ < options_.max_fails; i++) {
      edge();
      check_outputs();
    }
    if (!pending_.empty() && fails_ == 0) fail("watchdog: a group never left the stage");

    report_coverage();
    return fails_ == 0 && coverage_ok();
  }

 private:
  void edge() {
    context_->timeInc(1);
    top_->clk_i = 1;
    top_->eval();
    edge_count_++;
    context_->timeInc(1);
    top_->clk_i = 0;
    top_->eval();
  }

  void drive_idle() {
    Group idle;
    drive(idle);
  }

  void drive(const Group& g) {
    top_->valid_i = g.valid;
    top_->group_i = g.group;
    top_->desc_valid_i = g.desc_valid;
    top_->tag_i = g.tag;
    top_->epoch_i = g.epoch;
    top_->chain_start_i = g.chain_start;
    top_->bypass_i = g.bypass;
    top_->tp_i = g.tp;
    top_->alpha_i = g.alpha;
    top_->beta_i = g.beta;
    top_->other_tp_i = g.other_tp;
    top_->other_alpha_i = g.other_alpha;
    top_->other_beta_i = g.other_beta;
    for (int u = 0; u < kWords; u++) {
      for (int p = 0; p < kLen; p++) {
        const int pos = (u * kLen + p) * kFieldW;
        set_bits(top_->llr_i.data(), pos, kFieldW, uint32_t(g.llr[u][p]) & 0x3F);
        set_bits(top_->ext_i.data(), pos, kFieldW, uint32_t(g.ext[u][p]) & 0x3F);
      }
    }
    // settle the inputs before the edge, so assertions sample them there
    top_->eval();
  }

  // Every group in flight is lost, and so are the ticks held in reset.
  void reset_mid_stream() {
    top_->rst_ni = 0;
    top_->eval();
    pending_.clear();
    if (top_->valid_o || top_->wr_o || top_->uncorr_o) fail("reset: outputs still valid in reset");
    for (int i = 0; i < 2; i++) {
      Group garbage;
      stimulus_.make(garbage, i);
      drive(garbage);
      edge();
    }
    top_->rst_ni = 1;
    top_->eval();
    coverage_.resets++;
  }

  void check_outputs() {
    // the watchdog: nothing may wait past its exit edge
    while (!pending_.empty() && pending_.front()->edge + kLatency - 1 < edge_count_) {
      fail("watchdog: group of edge " + std::to_string(pending_.front()->edge) + " missed its exit");
      pending_.pop_front();
    }
    const Group* g = nullptr;
    if (!pending_.empty() && pending_.front()->edge + kLatency - 1 == edge_count_) {
      g = pending_.front().get();
    }

    if (g == nullptr || !g->valid) {
      if (top_->valid_o || top_->wr_o || top_->uncorr_o) {
        fail("edge " + std::to_string(edge_count_) + ": output valid without a group");
      }
    } else {
      check_group(*g);
    }
    if (g != nullptr) pending_.pop_front();
  }

  void check_group(const Group& g) {
    const std::string where = "edge " + std::to_string(edge_count_) + ": ";
    if (!top_->valid_o || top_->group_o != uint32_t(g.group) || top_->desc_valid_o != g.desc_valid ||
        top_->tag_o != uint32_t(g.tag) || top_->epoch_o != uint32_t(g.epoch) ||
        top_->chain_start_o != g.chain_start || top_->bypass_o != g.bypass ||
        top_->tp_o != uint32_t(g.tp)) {
      fail(where + "control word differs from the one sent 23 ticks before");
      return;
    }
    if (top_->wr_o != g.takes_part) {
      fail(where + "wr_o is " + std::to_string(top_->wr_o) + ", expected " +
           std::to_string(g.takes_part));
      return;
    }
    if (!g.takes_part) {
      if (top_->uncorr_o != 0) fail(where + "uncorr_o set without a write");
      return;
    }
    for (int u = 0; u < kWords; u++) {
      const cyb::SoftOut& out = g.out[u];
      const bool uncorr = (top_->uncorr_o >> u) & 1u;
      int first_bad = -1;
      for (int p = 0; p < kLen && first_bad < 0; p++) {
        const int got = sign_extend(get_bits(top_->ext_o.data(), (u * kLen + p) * kFieldW, kFieldW), kFieldW);
        if (got != out.ext[p]) first_bad = p;
      }
      if (uncorr != out.uncorrectable || first_bad >= 0) {
        describe(g, u, first_bad, uncorr);
        fail(where + "codeword " + std::to_string(u) + " differs from the model");
        if (fails_ >= options_.max_fails) return;
      }
    }
  }

  void describe(const Group& g, int u, int position, bool uncorr) {
    const cyb::SoftOut& out = g.out[u];
    std::printf("  kind %s, tp %d, alpha %d, beta %d, chain_start %d\n", kKindNames[g.kind[u]], g.tp,
                g.alpha, g.beta, g.chain_start);
    std::printf("  model: uncorrectable %d, best lane %d (metric %d), competitor lane %d (metric %d)\n",
                out.uncorrectable, out.best, out.metric_best, out.competitor, out.metric_comp);
    std::printf("  model LRPs:");
    for (int i = 0; i < cyb::kLrpNum; i++) std::printf(" %d", out.lrp[i]);
    std::printf("\n  design: uncorr %d", uncorr);
    if (position >= 0) {
      const int got =
          sign_extend(get_bits(top_->ext_o.data(), (u * kLen + position) * kFieldW, kFieldW), kFieldW);
      std::printf(", first differing position %d: extrinsic %d, model %d", position, got, out.ext[position]);
    }
    std::printf("\n");

    // inputs of the codeword, for a directed rerun
    const std::string file = "fail_" + options_.name + "_" + std::to_string(fails_) + ".txt";
    if (FILE* f = std::fopen(file.c_str(), "w")) {
      std::fprintf(f, "tp %d alpha %d beta %d chain_start %d\nllr", g.tp, g.alpha, g.beta, g.chain_start);
      for (int p = 0; p < kLen; p++) std::fprintf(f, " %d", g.llr[u][p]);
      std::fprintf(f, "\next");
      for (int p = 0; p < kLen; p++) std::fprintf(f, " %d", g.ext[u][p]);
      std::fprintf(f, "\n");
      std::fclose(f);
      std::printf("  inputs written to %s\n", file.c_str());
    }
  }

  void account(const Group& g, int previous_tp) {
    coverage_.groups++;
    if (!g.valid) {
      coverage_.bubbles++;
      return;
    }
    if (!g.desc_valid) coverage_.no_desc++;
    if (g.bypass) coverage_.bypassed++;
    if (!g.takes_part) return;
    coverage_.taking_part++;
    coverage_.tp_seen[g.tp]++;
    if (previous_tp >= 0 && previous_tp != g.tp) coverage_.tp_changes++;
    if (g.chain_start) coverage_.chain_starts++;
    if (g.alpha == 0) coverage_.alpha_min++;
    if (g.alpha == 31) coverage_.alpha_max++;
    if (g.beta == 0) coverage_.beta_min++;
    if (g.beta == 31) coverage_.beta_max++;
  }

  void cover(const Group& g) {
    for (int u = 0; u < kWords; u++) {
      const cyb::SoftOut& out = g.out[u];
      coverage_.words++;
      coverage_.kinds[g.kind[u]]++;
      if (g.chain_start) coverage_.known_zero_garbage++;
      if (out.uncorrectable) {
        coverage_.uncorrectable++;
        continue;
      }
      if (out.competitor < 0) {
        coverage_.no_competitor++;
      } else {
        if (out.metric_comp == out.metric_best) coverage_.equal_metrics++;
        if (out.metric_comp - out.metric_best > cyb::kLlrLimit) coverage_.gap_limited++;
      }
      if (same_set_lanes(soft_in(g, u), out) > 0) coverage_.same_set_lanes++;
    }
  }

  void report_coverage() const {
    const Coverage& c = coverage_;
    std::printf("%s: %ld groups (%ld decoded, %ld bubbles, %ld bypassed, %ld without descriptor), "
                "%ld chain starts, %ld tp changes, %ld resets\n",
                options_.name.c_str(), c.groups, c.taking_part, c.bubbles, c.bypassed, c.no_desc,
                c.chain_starts, c.tp_changes, c.resets);
    std::printf("%s: %ld codewords: %ld uncorrectable, %ld without competitor, %ld with another lane on "
                "the best codeword, %ld equal metrics, %ld gaps limited to 31\n",
                options_.name.c_str(), c.words, c.uncorrectable, c.no_competitor, c.same_set_lanes,
                c.equal_metrics, c.gap_limited);
    std::printf("%s: kinds:", options_.name.c_str());
    for (int k = 0; k < kNumKinds; k++) std::printf(" %s %ld,", kKindNames[k], c.kinds[k]);
    std::printf(" alpha 0/31 %ld/%ld, beta 0/31 %ld/%ld\n", c.alpha_min, c.alpha_max, c.beta_min,
                c.beta_max);
    std::printf("%s: tp 1/15/42/93/%d seen %ld/%ld/%ld/%ld/%ld times\n", options_.name.c_str(), kLanes,
                c.tp_seen[1], c.tp_seen[15], c.tp_seen[42], c.tp_seen[93], c.tp_seen[kLanes]);
  }

  bool coverage_ok() {
    const Coverage& c = coverage_;
    std::vector<std::string> missed;
    auto need = [&](bool hit, const char* what) {
      if (!hit) missed.push_back(what);
    };
    need(c.uncorrectable > 0, "uncorrectable codeword");
    need(c.no_competitor > 0, "no competitor");
    need(c.equal_metrics > 0, "equal metrics of D and C");
    need(c.chain_starts > 0, "chain start");
    need(c.bypassed > 0, "bypass");
    need(c.bubbles > 0, "bubble");
    need(c.tp_changes > 0, "tp change");
    need(c.alpha_min > 0 && c.alpha_max > 0 && c.beta_min > 0 && c.beta_max > 0, "alpha and beta extremes");
    need(c.tp_seen[1] > 0 && c.tp_seen[kLanes] > 0, "tp of 1 and of LANES");
    for (int tp : {15, 42, 93}) {
      if (tp <= kLanes) need(c.tp_seen[tp] > 0, "tp of 15, 42 or 93");
    }
    if (kLanes > 1) {
      need(c.same_set_lanes > 0, "best codeword reached by two lanes");
      need(c.gap_limited > 0, "metric gap above 31");
    }
    if (options_.reset_at >= 0) need(c.resets > 0, "reset in mid-stream");
    for (const std::string& what : missed) {
      std::printf("%s: coverage missed: %s\n", options_.name.c_str(), what.c_str());
    }
    return missed.empty();
  }

  void fail(const std::string& message) {
    fails_++;
    std::printf("%s: %s\n", options_.name.c_str(), message.c_str());
  }

  Options options_;
  VerilatedContext* context_;
  Stimulus stimulus_;
  std::unique_ptr<Vtb_soft> top_;
  std::deque<std::unique_ptr<Group>> pending_;
  Coverage coverage_;
  long edge_count_ = 0;
  long fails_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    auto value = [&]() { return i + 1 < argc ? std::string(argv[++i]) : std::string(); };
    if (arg == "--name") {
      options.name = value();
    } else if (arg == "--seed") {
      options.seed = std::stoull(value());
    } else if (arg == "--groups") {
      options.groups = std::stol(value());
    } else if (arg == "--reset-at") {
      options.reset_at = std::stol(value());
    }
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randSeed(int(options.seed & 0x7FFFFFFF));
  context->randReset(2);

  bool passed = false;
  {
    Bench bench(options, context.get());
    passed = bench.run();
  }
  std::printf("%s %s\n", passed ? "PASS" : "FAIL", options.name.c_str());
  return passed ? 0 : 1;
}
