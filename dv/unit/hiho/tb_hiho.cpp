// Unit test of the hard stage cyb_hiho against the reference model's hard decoder

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <map>
#include <sstream>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vtb_hiho.h"
#include "cyb_code.h"
#include "cyb_consts.h"
#include "verilated.h"
#if VM_COVERAGE
#include "coverage_dump.h"
#endif

namespace {

constexpr int kWords = cyb::kGroupRows;
constexpr int kLen = cyb::kCwLen;
constexpr int kHalf = cyb::kCwHalf;
constexpr int kMsgLen = cyb::kMsgLen;
constexpr int kParityLen = cyb::kParityLen;
constexpr int kMaxCtlWords = 4;
constexpr long kWatchdogEdges = 200000;
constexpr int kReportLimit = 12;

using cyb::gf;
using cyb::Synd;
using Word = std::array<uint8_t, kLen>;
using Rng = std::mt19937_64;

// ---------------------------------------------------------------------------
// Stimulus

struct Group {
  bool valid = true;
  bool desc_valid = true;
  int hard_en = 3;
  int anchor = 0;   // ANCHOR4 in bit 0, ANCHOR5 in bit 1
  int index = -1;   // group within its pair; -1 takes one from the background
  bool bypass = false;
  bool chain_start = false;
  bool reset_before = false;  // pulse the reset before this group
  int hold_steps = 0;         // input changes without a clock edge before this group
  std::array<uint32_t, kMaxCtlWords> background{};
  std::array<Word, kWords> dec{};
};

int pick(Rng& rng, int n) { return int(rng() % uint64_t(n)); }

// G_s of the anchor guard: O_s - O_(s-1) - 18 - the latency of stage s - 1
int guard_groups(int hard_stage) {
  int s = cyb::kNumSoft + hard_stage;
  int previous_latency = hard_stage == 0 ? cyb::kLSoft : cyb::kLHard;
  return cyb::kOffset[s] - cyb::kOffset[s - 1] - cyb::kSlotTicks - previous_latency;
}

// The anchor rule of the specification for one decoded codeword i: refuse a
// correction on an anchored, fresh column position other than the anchoring
// row's own flip in flight. Returns the anchor, and the one position that an
// anchoring decode corrected in `flip` (-1 for none).
long exempted_flips = 0;

bool anchor_rule(cyb::HardOut& h, int codeword, const bool* previous, const int* previous_flip,
                 bool guard, int groups, int& flip) {
  if (guard && !h.uncorrectable) {
    for (int e = 0; e < h.count; e++) {
      int p = h.pos[e];
      if (p >= kHalf || !previous[p]) continue;
      int difference = codeword / kWords - p / kWords;
      bool own = previous_flip[p] == kHalf + codeword &&
                 difference <= cyb::kLHard - cyb::kSlotTicks;
      if (difference < groups && own) exempted_flips++;
      if (difference < groups && !own) {
        h = cyb::HardOut{true, 0, {-1, -1, -1, -1}};
        break;
      }
    }
  }
  bool anchor = !h.uncorrectable && h.count <= 1;
  flip = anchor && h.count == 1 ? h.pos[0] : -1;
  return anchor;
}

bool chance(Rng& rng, int percent) { return pick(rng, 100) < percent; }

std::vector<int> random_positions(Rng& rng, int weight, int low = 0, int high = kLen) {
  std::vector<int> positions;
  while (int(positions.size()) < weight) {
    int p = low + pick(rng, high - low);
    if (std::find(positions.begin(), positions.end(), p) == positions.end()) positions.push_back(p);
  }
  return positions;
}

// Random codeword; a chain-start pair has an all-zero column part
Word random_codeword(Rng& rng, bool chain) {
  Word w{};
  for (int p = chain ? kHalf : 0; p < kMsgLen; p++) w[p] = uint8_t(rng() & 1);
  cyb::encode_row(w.data());
  return w;
}

void flip_positions(Word& w, const std::vector<int>& positions) {
  for (int p : positions) w[p] ^= 1;
}

uint64_t pack_synd(const Synd& s) {
  return uint64_t(s.s1) | uint64_t(s.s3) << 9 | uint64_t(s.s5) << 18 | uint64_t(s.s7) << 27;
}

Synd unpack_synd(uint64_t v) {
  return Synd{gf(v & 0x1FF), gf((v >> 9) & 0x1FF), gf((v >> 18) & 0x1FF), gf((v >> 27) & 0x1FF)};
}

// Field tables for the stimulus helpers
struct FieldTables {
  std::array<gf, cyb::kGfOrder> power{};      // alpha^e
  std::array<int, 512> position_of{};         // codeword position of a locator, -1 if none
  FieldTables() {
    for (int e = 0; e < cyb::kGfOrder; e++) power[e] = cyb::gf_pow_alpha(e);
    position_of.fill(-1);
    for (int p = 0; p < kLen; p++) position_of[cyb::pos_locator(p)] = p;
  }
};

const FieldTables& field() {
  static const FieldTables tables;
  return tables;
}

Synd element_synd(gf x) {
  gf x2 = cyb::gf_mul(x, x);
  gf x3 = cyb::gf_mul(x, x2);
  gf x5 = cyb::gf_mul(x3, x2);
  gf x7 = cyb::gf_mul(x5, x2);
  return Synd{x, x3, x5, x7};
}

// Words with a chosen syndrome: a codeword plus a pattern on the 36 parity
// positions, whose column syndromes form a basis of the syndrome space.
class SyndromeSolver {
 public:
  SyndromeSolver() {
    for (int j = 0; j < kParityLen; j++) {
      column_[j] = pack_synd(cyb::pos_synd(kMsgLen + j));
    }
  }

  // parity positions whose column syndromes sum to target
  std::vector<int> solve(uint64_t target) const {
    // each row keeps the set of parity positions that it sums
    std::array<uint64_t, kParityLen> basis = column_;
    std::array<uint64_t, kParityLen> used{};
    for (int j = 0; j < kParityLen; j++) used[j] = uint64_t(1) << j;
    // Gaussian elimination over GF(2), one pivot bit per column
    int rank = 0;
    std::array<int, kParityLen> pivot_bit{};
    for (int bit = 0; bit < kParityLen && rank < kParityLen; bit++) {
      int row = -1;
      for (int j = rank; j < kParityLen; j++) {
        if ((basis[j] >> bit) & 1) {
          row = j;
          break;
        }
      }
      if (row < 0) continue;
      std::swap(basis[rank], basis[row]);
      std::swap(used[rank], used[row]);
      for (int j = 0; j < kParityLen; j++) {
        if (j != rank && ((basis[j] >> bit) & 1)) {
          basis[j] ^= basis[rank];
          used[j] ^= used[rank];
        }
      }
      pivot_bit[rank] = bit;
      rank++;
    }
    if (rank != kParityLen) {
      std::printf("parity columns do not span the syndrome space (rank %d)\n", rank);
      std::exit(1);
    }
    uint64_t mix = 0;
    for (int r = 0; r < kParityLen; r++) {
      if ((target >> pivot_bit[r]) & 1) mix ^= used[r];
    }
    std::vector<int> positions;
    for (int j = 0; j < kParityLen; j++) {
      if ((mix >> j) & 1) positions.push_back(kMsgLen + j);
    }
    return positions;
  }

  Word word_with(const Synd& target, Rng& rng, bool chain) const {
    Word w = random_codeword(rng, chain);
    flip_positions(w, solve(pack_synd(target)));
    return w;
  }

 private:
  std::array<uint64_t, kParityLen> column_{};
};

// Nearest correction over all 511 exponents of the unshortened code, by
// Berlekamp-Massey and a search of every nonzero element. It only sorts
// stimulus into kinds; expected values come from the model.
std::vector<int> unshortened_correction(const Synd& s) {
  using cyb::gf_mul;
  if (cyb::is_zero(s)) return {};
  gf full[9];
  full[1] = s.s1;
  full[3] = s.s3;
  full[5] = s.s5;
  full[7] = s.s7;
  full[2] = gf_mul(full[1], full[1]);
  full[4] = gf_mul(full[2], full[2]);
  full[6] = gf_mul(full[3], full[3]);
  full[8] = gf_mul(full[4], full[4]);

  std::array<gf, 10> lambda{1};
  std::array<gf, 10> prev{1};
  int length = 0;
  int shift = 1;
  gf prev_disc = 1;
  for (int n = 0; n < 8; n++) {
    gf disc = full[n + 1];
    for (int i = 1; i <= length; i++) disc ^= gf_mul(lambda[i], full[n + 1 - i]);
    if (disc == 0) {
      shift++;
      continue;
    }
    gf scale = gf_mul(disc, cyb::gf_inv(prev_disc));
    std::array<gf, 10> saved = lambda;
    for (int i = 0; i + shift < 10; i++) lambda[i + shift] ^= gf_mul(scale, prev[i]);
    if (2 * length <= n) {
      length = n + 1 - length;
      prev = saved;
      prev_disc = disc;
      shift = 1;
    } else {
      shift++;
    }
  }
  if (length == 0 || length > cyb::kBchT) return {};

  // lambda(x) = prod (1 + X x), so X = alpha^e is an error when lambda(alpha^-e) = 0
  std::vector<int> exponents;
  for (int e = 0; e < cyb::kGfOrder; e++) {
    gf x = field().power[(cyb::kGfOrder - e) % cyb::kGfOrder];
    gf value = 0;
    gf power = 1;
    for (int i = 0; i <= length; i++) {
      value ^= gf_mul(lambda[i], power);
      power = gf_mul(power, x);
    }
    if (value == 0) exponents.push_back(e);
  }
  if (int(exponents.size()) != length) return {};
  Synd check{0, 0, 0, 0};
  for (int e : exponents) check = check ^ element_synd(field().power[e]);
  if (!(check == s)) return {};
  return exponents;
}

// ---------------------------------------------------------------------------
// Bench

struct Tally {
  long groups = 0;
  long passive = 0;
  long failed = 0;
  long guarded = 0;
  long exempted = 0;
  long ok[cyb::kBchT + 1] = {};
  long chain = 0;
};

struct Flight {
  Group group;
  std::array<uint32_t, kMaxCtlWords> ctl_in{};
  bool dropped = false;  // lost to a reset; outputs must be idle
  bool active = false;
  std::array<cyb::HardOut, kWords> want{};
  long guarded = 0;
  long exempted = 0;
  Tally* tally = nullptr;
};

class HihoBench {
 public:
  explicit HihoBench(VerilatedContext* context)
      : context_(context), dut_(new Vtb_hiho(context)) {
    context_->fatalOnError(false);
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    dut_->eval();
    latency_ = int(dut_->latency_o);
    stage_ = int(dut_->stage_o);
    ctl_width_ = int(dut_->ctl_width_o);
    ctl_words_ = (ctl_width_ + 31) / 32;
    if (ctl_words_ > kMaxCtlWords || latency_ < 2) {
      std::printf("unexpected build: ctl width %d, latency %d\n", ctl_width_, latency_);
      std::exit(1);
    }
    std::printf("cyb_hiho STAGE = %d, latency %d ticks\n", stage_, latency_);
    for (int i = 0; i < 3; i++) edge();
    dut_->rst_ni = 1;
    dut_->eval();
    snapshot();
    for (int i = 0; i < latency_ - 1; i++) flight_.push_back(dropped_entry());
  }

  ~HihoBench() { dut_->final(); }

  int stage() const { return stage_; }
  int latency() const { return latency_; }
  long mismatches() const { return mismatches_; }

  void run(const std::vector<Group>& groups, Tally& tally, Rng& rng) {
    for (const Group& g : groups) {
      if (g.reset_before) pulse_reset(rng);
      for (int i = 0; i < g.hold_steps; i++) hold_step(rng);
      drive(g);
      Flight f;
      f.group = g;
      f.tally = &tally;
      read_words(dut_->ctl_in_o.data(), f.ctl_in.data());
      f.active = g.valid && g.desc_valid && ((g.hard_en >> stage_) & 1) && !g.bypass;
      if (f.active) {
        for (int u = 0; u < kWords; u++) f.want[u] = cyb::hard_decode(g.dec[u].data(), g.chain_start);
      }
      apply_anchors(g, f);
      tally.groups++;
      check_unchanged("input change before the edge");
      edge();
      flight_.push_back(f);
      if (int(flight_.size()) >= latency_) {
        check(flight_.front());
        flight_.pop_front();
      }
    }
  }

  // idle ticks until every group has been checked
  void drain(Rng& rng) {
    Tally idle;
    std::vector<Group> groups;
    for (int i = 0; i < latency_; i++) groups.push_back(idle_group(rng));
    run(groups, idle, rng);
  }

  // The anchor guard as the specification states it. Anchors of a pair are
  // recorded per valid group by its index and become the previous pair's
  // after group 17, which matches the stage's order of decoding.
  void apply_anchors(const Group& g, Flight& f) {
    if (!g.valid) return;
    int index = group_index(g);
    bool guard = f.active && ((g.anchor >> stage_) & 1);
    for (int u = 0; u < kWords; u++) {
      cyb::HardOut& h = f.want[u];
      bool before = h.uncorrectable;
      int flip = -1;
      long exempted_before = exempted_flips;
      bool anchor = anchor_rule(h, index * kWords + u, anchor_prev_.data(), flip_prev_.data(),
                                guard, guard_groups(stage_), flip);
      if (f.active && h.uncorrectable && !before) f.guarded++;
      if (f.active) f.exempted += exempted_flips - exempted_before;
      anchor_fill_[index * kWords + u] = f.active && anchor;
      flip_fill_[index * kWords + u] = f.active ? flip : -1;
    }
    if (index == cyb::kNumGroups - 1) {
      anchor_prev_ = anchor_fill_;
      flip_prev_ = flip_fill_;
    }
  }

  bool anchor_of_previous(int codeword) const { return anchor_prev_[codeword]; }

  Group idle_group(Rng& rng) {
    Group g;
    g.valid = false;
    g.desc_valid = chance(rng, 50);
    g.hard_en = pick(rng, 4);
    g.bypass = chance(rng, 30);
    g.chain_start = chance(rng, 30);
    randomize_background(g, rng);
    for (auto& w : g.dec) {
      for (auto& b : w) b = uint8_t(rng() & 1);
    }
    return g;
  }

  void randomize_background(Group& g, Rng& rng) {
    for (int i = 0; i < kMaxCtlWords; i++) g.background[i] = uint32_t(rng());
  }

 private:
  static int group_index(const Group& g) {
    return g.index >= 0 ? g.index : int(g.background[0] % cyb::kNumGroups);
  }

  Flight dropped_entry() {
    Flight f;
    f.dropped = true;
    return f;
  }

  void drive(const Group& g) {
    for (int i = 0; i < ctl_words_; i++) {
      uint32_t word = g.background[i];
      int bits = ctl_width_ - 32 * i;
      if (bits < 32) word &= (uint32_t(1) << bits) - 1;
      dut_->ctl_bits_i.data()[i] = word;
    }
    dut_->valid_i = g.valid;
    dut_->desc_valid_i = g.desc_valid;
    dut_->hard_en_i = uint8_t(g.hard_en & 3);
    dut_->anchor_i = uint8_t(g.anchor & 3);
    dut_->group_i = uint8_t(group_index(g));
    dut_->bypass_i = g.bypass;
    dut_->chain_start_i = g.chain_start;
    uint32_t* words = dut_->dec_i.data();
    std::memset(words, 0, sizeof(uint32_t) * ((kWords * kLen + 31) / 32));
    for (int u = 0; u < kWords; u++) {
      for (int p = 0; p < kLen; p++) {
        int bit = u * kLen + p;
        if (g.dec[u][p]) words[bit / 32] |= uint32_t(1) << (bit % 32);
      }
    }
    dut_->eval();
  }

  void edge() {
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    snapshot();
    if (++edges_ > kWatchdogEdges) {
      std::printf("watchdog: %ld clock edges\n", edges_);
      throw std::runtime_error("watchdog");
    }
  }

  // Outputs are registered, so nothing may change between edges
  void snapshot() {
    std::memcpy(shot_ctl_.data(), dut_->ctl_o.data(), sizeof(uint32_t) * ctl_words_);
    std::memcpy(shot_flip_.data(), dut_->flip_o.data(), sizeof(shot_flip_));
    std::memcpy(shot_val_.data(), dut_->flip_val_o.data(), sizeof(shot_val_));
    shot_uncorr_ = dut_->uncorr_o;
  }

  void check_unchanged(const char* when) {
    bool same = std::memcmp(shot_ctl_.data(), dut_->ctl_o.data(), sizeof(uint32_t) * ctl_words_) == 0 &&
                std::memcmp(shot_flip_.data(), dut_->flip_o.data(), sizeof(shot_flip_)) == 0 &&
                std::memcmp(shot_val_.data(), dut_->flip_val_o.data(), sizeof(shot_val_)) == 0 &&
                shot_uncorr_ == dut_->uncorr_o;
    if (!same) report(std::string("outputs changed without a clock edge (") + when + ")");
  }

  // Random inputs, no edge: outputs hold
  void hold_step(Rng& rng) {
    drive(idle_group(rng));
    check_unchanged("hold");
  }

  // Asynchronous reset in mid-stream: outputs go idle at once, and every
  // group in flight is lost
  void pulse_reset(Rng& rng) {
    dut_->rst_ni = 0;
    dut_->eval();
    bool idle = ctl_is_zero(dut_->ctl_o.data()) && flips_are_zero() && dut_->uncorr_o == 0;
    if (!idle) report("outputs not idle while reset is asserted");
    for (int i = 0; i < 2; i++) {
      drive(idle_group(rng));
      edge();
      idle = ctl_is_zero(dut_->ctl_o.data()) && flips_are_zero() && dut_->uncorr_o == 0;
      if (!idle) report("outputs not idle during reset");
    }
    dut_->rst_ni = 1;
    dut_->eval();
    snapshot();
    anchor_fill_.fill(false);
    anchor_prev_.fill(false);
    flip_fill_.fill(-1);
    flip_prev_.fill(-1);
    flight_.clear();
    for (int i = 0; i < latency_ - 1; i++) flight_.push_back(dropped_entry());
  }

  bool ctl_is_zero(const uint32_t* ctl) const {
    for (int i = 0; i < ctl_words_; i++) {
      if (ctl[i] != 0) return false;
    }
    return true;
  }

  bool flips_are_zero() const {
    const uint32_t* words = dut_->flip_o.data();
    for (int i = 0; i < (kWords * kLen + 31) / 32; i++) {
      if (words[i] != 0) return false;
    }
    return true;
  }

  void read_words(const uint32_t* from, uint32_t* to) const {
    for (int i = 0; i < ctl_words_; i++) to[i] = from[i];
  }

  static bool bit_of(const uint32_t* words, int bit) { return (words[bit / 32] >> (bit % 32)) & 1; }

  void check(const Flight& f) {
    const uint32_t* ctl = dut_->ctl_o.data();
    const uint32_t* flip = dut_->flip_o.data();
    const uint32_t* value = dut_->flip_val_o.data();
    unsigned uncorr = dut_->uncorr_o;

    if (f.dropped) {
      if (!ctl_is_zero(ctl) || !flips_are_zero() || uncorr != 0) {
        report("a group lost to the reset left outputs");
      }
      return;
    }

    for (int i = 0; i < ctl_words_; i++) {
      if (ctl[i] != f.ctl_in[i]) {
        char text[160];
        std::snprintf(text, sizeof text, "ctl_o word %d is %08x, the group entered with %08x", i,
                      ctl[i], f.ctl_in[i]);
        report(text);
        break;
      }
    }

    Tally& tally = *f.tally;
    tally.guarded += f.guarded;
    tally.exempted += f.exempted;
    for (int u = 0; u < kWords; u++) {
      std::vector<int> want_flips;
      bool want_uncorr = false;
      if (f.active) {
        const cyb::HardOut& h = f.want[u];
        want_uncorr = h.uncorrectable;
        if (!h.uncorrectable) {
          for (int i = 0; i < h.count; i++) want_flips.push_back(h.pos[i]);
          tally.ok[h.count]++;
        } else {
          tally.failed++;
        }
        if (f.group.chain_start) tally.chain++;
      } else {
        tally.passive++;
      }

      std::vector<int> got_flips;
      for (int p = 0; p < kLen; p++) {
        if (bit_of(flip, u * kLen + p)) got_flips.push_back(p);
      }
      bool got_uncorr = (uncorr >> u) & 1;

      bool values_ok = true;
      for (int p : got_flips) {
        if (bit_of(value, u * kLen + p) != !f.group.dec[u][p]) values_ok = false;
      }

      if (got_flips != want_flips || got_uncorr != want_uncorr || !values_ok) {
        std::string text = "codeword " + std::to_string(u) + (f.active ? " active" : " passive") +
                           (f.group.chain_start ? " chain-start" : "") + ": flips {";
        for (int p : got_flips) text += " " + std::to_string(p);
        text += " } uncorr " + std::to_string(got_uncorr) + ", model flips {";
        for (int p : want_flips) text += " " + std::to_string(p);
        text += " } uncorr " + std::to_string(want_uncorr);
        if (!values_ok) text += ", flip_val_o is not the complement of the bit read";
        report(text);
      }
    }
  }

  void report(const std::string& text) {
    if (mismatches_ < kReportLimit) std::printf("mismatch: %s\n", text.c_str());
    mismatches_++;
  }

  VerilatedContext* context_;
  std::unique_ptr<Vtb_hiho> dut_;
  int latency_ = 0;
  int stage_ = 0;
  int ctl_width_ = 0;
  int ctl_words_ = 0;
  long edges_ = 0;
  long mismatches_ = 0;
  std::deque<Flight> flight_;
  std::array<bool, kHalf> anchor_fill_{};
  std::array<bool, kHalf> anchor_prev_{};
  std::array<int, kHalf> flip_fill_ = minus_ones();
  std::array<int, kHalf> flip_prev_ = minus_ones();

  static std::array<int, kHalf> minus_ones() {
    std::array<int, kHalf> values;
    values.fill(-1);
    return values;
  }
  std::array<uint32_t, kMaxCtlWords> shot_ctl_{};
  std::array<uint32_t, (kWords * kLen + 31) / 32> shot_flip_{};
  std::array<uint32_t, (kWords * kLen + 31) / 32> shot_val_{};
  unsigned shot_uncorr_ = 0;
};

// ---------------------------------------------------------------------------
// Cases

struct CaseContext {
  HihoBench& bench;
  Rng& rng;
  const SyndromeSolver& solver;
  std::vector<std::string>& problems;  // stimulus the model does not classify as intended
};

// valid, described and enabled for the stage under test; the other stage's
// enable is random
Group enabled_group(CaseContext& c, bool chain) {
  Group g;
  g.hard_en = (1 << c.bench.stage()) | (pick(c.rng, 2) << (1 - c.bench.stage()));
  g.chain_start = chain;
  c.bench.randomize_background(g, c.rng);
  return g;
}

// Codeword with weight random errors; a chain-start pair keeps its column part zero
Word error_word(CaseContext& c, bool chain, int weight) {
  Word w = random_codeword(c.rng, chain);
  flip_positions(w, random_positions(c.rng, weight, chain ? kHalf : 0, kLen));
  return w;
}

std::vector<Group> case_random(CaseContext& c) {
  std::vector<Group> groups;
  for (int i = 0; i < 400; i++) {
    Group g = enabled_group(c, chance(c.rng, 25));
    for (int u = 0; u < kWords; u++) g.dec[u] = error_word(c, g.chain_start, pick(c.rng, 7));
    groups.push_back(g);
  }
  return groups;
}

// Locators of degree 0 to 4, the degree-3 and degree-4 forms with S1 = 0,
// and nonzero syndromes with S1 = S3 = 0
std::vector<Group> case_degrees(CaseContext& c) {
  std::vector<Group> groups;
  for (int i = 0; i < 100; i++) {
    Group g = enabled_group(c, chance(c.rng, 20));
    for (int u = 0; u < kWords; u++) {
      int kind = (i * kWords + u) % 8;
      Word w = random_codeword(c.rng, g.chain_start);
      int low = g.chain_start ? kHalf : 0;
      if (kind <= 4) {
        flip_positions(w, random_positions(c.rng, kind, low, kLen));
      } else if (kind == 5 || kind == 6) {
        // X_c = X_a + X_b (+ X_d) gives S1 = 0
        int extra = kind == 5 ? 2 : 3;
          for (;;) {
          std::vector<int> s = random_positions(c.rng, extra, low, kLen);
          gf sum = 0;
          for (int p : s) sum ^= cyb::pos_locator(p);
          int last = field().position_of[sum];
          if (last < low || std::find(s.begin(), s.end(), last) != s.end()) continue;
          s.push_back(last);
          flip_positions(w, s);
          break;
        }
      } else {
        Synd target{0, 0, gf(1 + pick(c.rng, cyb::kGfOrder)), gf(pick(c.rng, cyb::kGfOrder + 1))};
        w = c.solver.word_with(target, c.rng, g.chain_start);
      }
      g.dec[u] = w;
    }
    groups.push_back(g);
  }
  return groups;
}

std::vector<Group> case_all_zero(CaseContext& c) {
  std::vector<Group> groups;
  for (int i = 0; i < 4; i++) {
    Group g = enabled_group(c, i & 1);
    if (i >= 2) {
      // an all-ones word among zeros
      for (auto& b : g.dec[i * 5 % kWords]) b = 1;
    }
    groups.push_back(g);
  }
  return groups;
}

std::vector<Group> case_zero_syndrome(CaseContext& c) {
  std::vector<Group> groups;
  for (int i = 0; i < 24; i++) {
    Group g = enabled_group(c, i % 3 == 0);
    for (int u = 0; u < kWords; u++) {
      g.dec[u] = random_codeword(c.rng, g.chain_start);
      cyb::HardOut h = cyb::hard_decode(g.dec[u].data(), g.chain_start);
      if (h.uncorrectable || h.count != 0) c.problems.push_back("a codeword is not clean");
    }
    groups.push_back(g);
  }
  return groups;
}

std::vector<Group> case_edge_positions(CaseContext& c) {
  std::vector<std::vector<int>> sets = {
      {0},          {431},          {215},          {216},           {0, 431},
      {215, 216},   {0, 215},       {216, 431},     {0, 215, 216},   {215, 431},
      {0, 216, 431}, {0, 215, 216, 431}, {1, 430},  {214, 217},      {0, 1, 2, 3},
      {428, 429, 430, 431}, {212, 213, 214, 215}, {216, 217, 218, 219}, {0, 431, 215, 216, 100},
  };
  for (int i = 0; i < 60; i++) {
    std::vector<int> s = random_positions(c.rng, 1 + i % 3);
    int edge = std::array<int, 4>{0, 215, 216, 431}[i % 4];
    if (std::find(s.begin(), s.end(), edge) == s.end()) s.push_back(edge);
    sets.push_back(s);
  }
  std::vector<Group> groups;
  size_t next = 0;
  for (bool chain : {false, true}) {
    for (size_t k = 0; k < (sets.size() + kWords - 1) / kWords; k++) {
      Group g = enabled_group(c, chain);
      // In a chain-start pair, the errors at 0 .. 215 are ones in the known-zero part
      for (int u = 0; u < kWords; u++) {
        g.dec[u] = random_codeword(c.rng, chain);
        flip_positions(g.dec[u], sets[next++ % sets.size()]);
      }
      groups.push_back(g);
    }
  }
  return groups;
}

// Five errors whose nearest correction over the 511 exponents lands on a
// shortened exponent: the stage must fail and change nothing
std::vector<Group> case_shortened(CaseContext& c) {
  // the search must return exactly the exponents 431 - p of known errors
  for (int i = 0; i < 40; i++) {
    std::vector<int> errors = random_positions(c.rng, 1 + i % cyb::kBchT);
    Word w{};
    flip_positions(w, errors);
    std::vector<int> want;
    for (int p : errors) want.push_back(kLen - 1 - p);
    std::sort(want.begin(), want.end());
    if (unshortened_correction(cyb::syndrome(w.data())) != want) {
      c.problems.push_back("the unshortened search misses a known error set");
      break;
    }
  }

  std::vector<Group> groups;
  long tries = 0;
  int found = 0;
  for (int i = 0; i < 6; i++) {
    Group g = enabled_group(c, i % 3 == 2);
    for (int u = 0; u < kWords; u++) {
      for (;;) {
        if (++tries > 200000) {
          c.problems.push_back("no five-error word found with a shortened nearest correction");
          return groups;
        }
        Word w = error_word(c, g.chain_start, 5);
        std::vector<int> nearest = unshortened_correction(cyb::syndrome(w.data()));
        if (nearest.empty()) continue;
        bool shortened = false;
        for (int e : nearest) shortened = shortened || e >= kLen;
        if (!shortened) continue;
        cyb::HardOut h = cyb::hard_decode(w.data(), g.chain_start);
        if (!h.uncorrectable) c.problems.push_back("model corrects a shortened-position word");
        g.dec[u] = w;
        found++;
        break;
      }
    }
    groups.push_back(g);
  }
  std::printf("shortened: %d words from %ld five-error tries\n", found, tries);
  return groups;
}

// Syndromes that a lower-degree locator explains except for S5 or S7
std::vector<Group> case_low_degree_mismatch(CaseContext& c) {
  std::vector<Group> groups;
  for (int i = 0; i < 20; i++) {
    Group g = enabled_group(c, i % 4 == 3);
    for (int u = 0; u < kWords; u++) {
      Synd target;
      int kind = (i * kWords + u) % 4;
      if (kind == 0) {
        target = Synd{1, 1, 1, 0};
      } else {
        // one or two valid locators with S7 (or S5 and S7) replaced
        int low = g.chain_start ? kHalf : 0;
        std::vector<int> s = random_positions(c.rng, kind == 1 ? 1 : 2, low, kLen);
        target = Synd{0, 0, 0, 0};
        for (int p : s) target = target ^ cyb::pos_synd(p);
        gf wrong = gf(1 + pick(c.rng, cyb::kGfOrder));
        target.s7 ^= wrong;
        if (kind == 3) target.s5 ^= gf(1 + pick(c.rng, cyb::kGfOrder));
      }
      g.dec[u] = c.solver.word_with(target, c.rng, g.chain_start);
      if (kind != 3) {
        cyb::HardOut h = cyb::hard_decode(g.dec[u].data(), g.chain_start);
        if (!h.uncorrectable) c.problems.push_back("model corrects a mismatched low-degree syndrome");
      }
    }
    groups.push_back(g);
  }
  return groups;
}

// Chain-start pairs whose only fitting correction touches 0 .. 215: a
// codeword with one to three ones in its column part, those ones cleared,
// plus row-part errors. The same word without chain start is corrected.
std::vector<Group> case_chain_forbidden(CaseContext& c) {
  std::vector<Group> groups;
  for (int i = 0; i < 16; i++) {
    bool chain = i % 4 != 3;
    Group g = enabled_group(c, chain);
    for (int u = 0; u < kWords; u++) {
      int column_ones = 1 + pick(c.rng, 3);
      int row_errors = pick(c.rng, cyb::kBchT - column_ones + 1);
      std::vector<int> column = random_positions(c.rng, column_ones, 0, kHalf);
      Word w{};
      for (int p = kHalf; p < kMsgLen; p++) w[p] = uint8_t(c.rng() & 1);
      for (int p : column) w[p] = 1;
      cyb::encode_row(w.data());
      for (int p : column) w[p] = 0;
      flip_positions(w, random_positions(c.rng, row_errors, kHalf, kLen));
      cyb::HardOut free_decode = cyb::hard_decode(w.data(), false);
      bool touches = false;
      for (int k = 0; k < free_decode.count; k++) touches = touches || free_decode.pos[k] < kHalf;
      if (free_decode.uncorrectable || !touches) c.problems.push_back("column-part correction not found");
      if (chain && !cyb::hard_decode(w.data(), true).uncorrectable) {
        c.problems.push_back("model corrects the known-zero half");
      }
      g.dec[u] = w;
    }
    groups.push_back(g);
  }
  return groups;
}

std::vector<Group> random_traffic(CaseContext& c, int count) {
  std::vector<Group> groups;
  for (int i = 0; i < count; i++) {
    Group g = enabled_group(c, chance(c.rng, 25));
    for (int u = 0; u < kWords; u++) g.dec[u] = error_word(c, g.chain_start, pick(c.rng, 7));
    groups.push_back(g);
  }
  return groups;
}

std::vector<Group> case_disabled(CaseContext& c) {
  std::vector<Group> groups = random_traffic(c, 40);
  for (auto& g : groups) g.hard_en &= ~(1 << c.bench.stage());
  return groups;
}

std::vector<Group> case_bypass(CaseContext& c) {
  std::vector<Group> groups = random_traffic(c, 40);
  for (auto& g : groups) {
    g.bypass = true;
    g.hard_en = pick(c.rng, 4);
  }
  return groups;
}

std::vector<Group> case_invalid(CaseContext& c) {
  std::vector<Group> groups = random_traffic(c, 48);
  for (size_t i = 0; i < groups.size(); i++) {
    groups[i].valid = i % 3 == 1;
    groups[i].desc_valid = i % 3 == 0 && chance(c.rng, 50);
    groups[i].hard_en = pick(c.rng, 4);
    groups[i].bypass = chance(c.rng, 20);
  }
  return groups;
}

// Back to back, every group with its own enables
std::vector<Group> case_mixed(CaseContext& c) {
  std::vector<Group> groups = random_traffic(c, 600);
  for (auto& g : groups) {
    switch (pick(c.rng, 5)) {
      case 0: g.hard_en &= ~(1 << c.bench.stage()); break;
      case 1: g.bypass = true; break;
      case 2: g.valid = chance(c.rng, 50); g.desc_valid = !g.valid; break;
      default: break;
    }
  }
  return groups;
}

// Reset asserted in mid-stream, twice, with traffic before and after
std::vector<Group> case_reset(CaseContext& c) {
  std::vector<Group> groups = case_mixed(c);
  groups.resize(160);
  groups[60].reset_before = true;
  groups[63].reset_before = true;
  return groups;
}

// Inputs that change between edges
std::vector<Group> case_hold(CaseContext& c) {
  std::vector<Group> groups = case_mixed(c);
  groups.resize(80);
  for (auto& g : groups) g.hold_steps = 1 + pick(c.rng, 3);
  return groups;
}

// Anchor guard

std::string anchor_file;

// One pair of 216 codewords in decoding order, with its own ANCHOR bits
std::vector<Group> pair_groups(CaseContext& c, const std::vector<Word>& words, int anchor) {
  std::vector<Group> groups;
  for (int index = 0; index < cyb::kNumGroups; index++) {
    Group g = enabled_group(c, false);
    g.index = index;
    g.anchor = anchor;
    for (int u = 0; u < kWords; u++) g.dec[u] = words[index * kWords + u];
    groups.push_back(g);
  }
  return groups;
}

struct PairOutcome {
  std::vector<cyb::HardOut> decode;
  std::vector<bool> anchors;
  std::array<int, kHalf> flips{};
  int uncorr = 0;
};

// The rule of the specification, pair by pair, for the directed case's own
// expectations
PairOutcome decode_pair(const std::vector<Word>& words, const std::array<bool, kHalf>& previous,
                        const std::array<int, kHalf>& previous_flips, bool guard, int stage) {
  PairOutcome out;
  for (int i = 0; i < kHalf; i++) {
    cyb::HardOut h = cyb::hard_decode(words[i].data(), false);
    out.anchors.push_back(anchor_rule(h, i, previous.data(), previous_flips.data(), guard,
                                      guard_groups(stage), out.flips[i]));
    out.uncorr += h.uncorrectable;
    out.decode.push_back(h);
  }
  return out;
}

std::string mode_of_stage(int stage) { return "stage" + std::to_string(4 + stage) + "_set"; }

std::string flips_text(const cyb::HardOut& h) {
  if (h.uncorrectable) return "fails";
  std::string text = "flips";
  for (int i = 0; i < h.count; i++) text += " " + std::to_string(h.pos[i]);
  return text;
}

// Two pairs from the case file, decoded with ANCHOR clear and then set. The
// file's expectations are checked against the rule above, and the design
// against the bench's own copy of the rule.
std::vector<Group> case_anchor(CaseContext& c) {
  std::vector<Word> previous(kHalf, Word{});
  std::vector<Word> current(kHalf, Word{});
  std::map<std::string, std::string> expect;
  std::ifstream file(anchor_file);
  if (!file) {
    c.problems.push_back("cannot read the case file '" + anchor_file + "'");
    return {};
  }
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream in(line);
    std::string head, which, what;
    in >> head;
    if (head == "previous" || head == "current") {
      int codeword = -1;
      in >> codeword >> what;
      if (codeword < 0 || codeword >= kHalf || what != "errors") {
        c.problems.push_back("unparsed line '" + line + "'");
        continue;
      }
      Word& w = (head == "previous" ? previous : current)[codeword];
      for (int position; in >> position;) w[position] ^= 1;
    } else if (head == "expect") {
      in >> which;
      if (which != "anchors_clear") in >> what;
      std::string rest;
      std::getline(in, rest);
      std::string key = which == "anchors_clear" ? which : which + " " + what;
      expect[key] = rest.empty() ? "" : rest.substr(1);
    } else {
      c.problems.push_back("unparsed line '" + line + "'");
    }
  }

  int stage = c.bench.stage();
  std::array<bool, kHalf> none{};
  std::array<int, kHalf> no_flips;
  no_flips.fill(-1);
  std::array<bool, kHalf> anchored{};
  PairOutcome first = decode_pair(previous, none, no_flips, false, stage);
  for (int i = 0; i < kHalf; i++) anchored[i] = first.anchors[i];
  std::map<std::string, std::string> got;
  for (int i = 0; i < kHalf; i++) {
    if (!first.decode[i].uncorrectable && first.decode[i].count == 0) continue;
    got["previous " + std::to_string(i)] = flips_text(first.decode[i]);
  }
  got["previous uncorr"] = std::to_string(first.uncorr);
  for (bool guard : {false, true}) {
    std::string mode = guard ? "stage" + std::to_string(4 + stage) + "_set" : "clear";
    PairOutcome second = decode_pair(current, anchored, first.flips, guard, stage);
    for (int i = 0; i < kHalf; i++) {
      if (!second.decode[i].uncorrectable && second.decode[i].count == 0) continue;
      got[mode + " " + std::to_string(i)] = flips_text(second.decode[i]);
    }
    got[mode + " uncorr"] = std::to_string(second.uncorr);
    if (guard) {
      std::string cleared;
      for (int i = 0; i < kHalf; i++) {
        if (!second.anchors[i]) cleared += (cleared.empty() ? "" : " ") + std::to_string(i);
      }
      got["anchors_clear"] = cleared;
    }
  }
  for (const auto& [key, value] : expect) {
    bool other_stage = key.rfind("stage", 0) == 0 && key.rfind(mode_of_stage(stage), 0) != 0;
    if (other_stage) continue;
    if (got[key] != value) {
      c.problems.push_back("expected '" + key + " " + value + "', the rule gives '" + got[key] + "'");
    }
  }

  int anchor = 1 << c.bench.stage();
  std::vector<Group> groups;
  for (int mode : {0, anchor}) {
    for (const auto& words : {previous, current}) {
      std::vector<Group> pair = pair_groups(c, words, mode);
      groups.insert(groups.end(), pair.begin(), pair.end());
    }
  }
  return groups;
}

// Pairs in decoding order with mostly correctable codewords, some of five
// or six errors, and ANCHOR set or clear per pair
std::vector<Group> case_anchor_random(CaseContext& c) {
  static const int kWeights[] = {0, 0, 1, 2, 3, 4, 5, 5, 6};
  std::vector<Group> groups;
  for (int pair = 0; pair < 8; pair++) {
    std::vector<Word> words;
    for (int i = 0; i < kHalf; i++) words.push_back(error_word(c, false, kWeights[pick(c.rng, 9)]));
    int anchor = pick(c.rng, 4) == 0 ? 0 : pick(c.rng, 4);
    std::vector<Group> next = pair_groups(c, words, anchor | (1 << c.bench.stage()));
    if (anchor == 0) {
      for (auto& g : next) g.anchor = 0;
    }
    groups.insert(groups.end(), next.begin(), next.end());
  }
  return groups;
}

// Error patterns on all-zero words laid out as a staircase: the column part of
// codeword i of a pair is column i of the previous pair's row parts, so a
// row's one-bit correction meets the column that holds the same bit. The
// bench does not land flips, as where the stage's own flip is still in flight.
std::vector<Group> case_anchor_staircase(CaseContext& c) {
  static const int kWeights[] = {0, 0, 0, 1, 1, 1, 2, 3, 5};
  std::vector<Group> groups;
  std::vector<Word> previous(kHalf, Word{});
  for (int pair = 0; pair < 10; pair++) {
    std::vector<Word> words(kHalf, Word{});
    for (int i = 0; i < kHalf; i++) {
      for (int p = 0; p < kHalf; p++) words[i][p] = previous[p][kHalf + i];
      flip_positions(words[i], random_positions(c.rng, kWeights[pick(c.rng, 9)], kHalf, kLen));
    }
    int anchor = pair == 0 ? 0 : (1 << c.bench.stage());
    std::vector<Group> next = pair_groups(c, words, anchor);
    groups.insert(groups.end(), next.begin(), next.end());
    previous = words;
  }
  return groups;
}

// Single errors placed so that every column position meets the guard's
// limits: row p of the first pair carries one error at column i, and codeword
// i of the second pair one error at p = i + shift, so the group difference is
// fixed per shift and crosses G_s and the in-flight limit. A last pair puts
// position 0 in every group.
std::vector<Group> case_anchor_edges(CaseContext& c) {
  int anchor = 1 << c.bench.stage();
  std::vector<Group> groups;
  for (int shift : {0, 12, 24, 84, 108, 204}) {
    std::vector<Word> rows(kHalf, Word{});
    std::vector<Word> columns(kHalf, Word{});
    for (int i = 0; i < kHalf; i++) {
      int p = (i + shift) % kHalf;
      rows[p][kHalf + i] = 1;
      columns[i][p] = 1;
    }
    for (const auto& words : {rows, columns}) {
      std::vector<Group> pair = pair_groups(c, words, anchor);
      groups.insert(groups.end(), pair.begin(), pair.end());
    }
  }
  std::vector<Word> clean(kHalf, Word{});
  std::vector<Word> corner(kHalf, Word{});
  for (int g = 0; g < cyb::kNumGroups; g++) corner[g * kWords][0] = 1;
  for (const auto& words : {clean, corner}) {
    std::vector<Group> pair = pair_groups(c, words, anchor);
    groups.insert(groups.end(), pair.begin(), pair.end());
  }
  return groups;
}

struct Case {
  const char* name;
  std::function<std::vector<Group>(CaseContext&)> make;
  bool need_all_degrees;
};

const std::vector<Case>& cases() {
  static const std::vector<Case> list = {
      {"random", case_random, true},
      {"degrees", case_degrees, true},
      {"all_zero", case_all_zero, false},
      {"zero_syndrome", case_zero_syndrome, false},
      {"edge_positions", case_edge_positions, false},
      {"shortened", case_shortened, false},
      {"low_degree_mismatch", case_low_degree_mismatch, false},
      {"chain_forbidden", case_chain_forbidden, false},
      {"disabled", case_disabled, false},
      {"bypass", case_bypass, false},
      {"invalid", case_invalid, false},
      {"mixed", case_mixed, false},
      {"reset", case_reset, false},
      {"hold", case_hold, false},
      {"anchor", case_anchor, false},
      {"anchor_random", case_anchor_random, false},
      {"anchor_staircase", case_anchor_staircase, false},
      {"anchor_edges", case_anchor_edges, false},
  };
  return list;
}

// what every case must have exercised, from the model's outcomes
bool covered(const Case& k, const Tally& t, std::string& why) {
  std::string name = k.name;
  long active = t.failed + t.ok[0] + t.ok[1] + t.ok[2] + t.ok[3] + t.ok[4];
  if (k.need_all_degrees) {
    for (int d = 0; d <= cyb::kBchT; d++) {
      if (t.ok[d] == 0) why += " no correction of " + std::to_string(d);
    }
    if (t.failed == 0) why += " no failure";
    if (t.chain == 0) why += " no chain start";
  }
  if (name == "all_zero" || name == "zero_syndrome") {
    if (t.ok[0] == 0) why += " no clean word";
  }
  if (name == "shortened" || name == "low_degree_mismatch" || name == "chain_forbidden") {
    if (t.failed == 0) why += " no failure";
  }
  if (name == "disabled" || name == "bypass" || name == "invalid") {
    if (active != 0 || t.passive == 0) why += " not passive";
  }
  if (name == "mixed" || name == "reset" || name == "hold") {
    if (active == 0 || t.passive == 0) why += " not mixed";
  }
  if (name == "anchor_random") {
    if (t.guarded == 0) why += " no correction refused by the guard";
  }
  if (name == "anchor_staircase" || name == "anchor_edges") {
    if (t.exempted == 0) why += " no own flip let through";
  }
  if (name == "anchor_edges") {
    if (t.guarded == 0) why += " no correction refused by the guard";
  }
  return why.empty();
}

void print_tally(const char* name, const Tally& t) {
  std::printf("%s: %ld groups; corrections of 0..4: %ld %ld %ld %ld %ld; failures %ld "
              "(guard %ld, own flips let through %ld); chain-start %ld; passive %ld\n",
              name, t.groups, t.ok[0], t.ok[1], t.ok[2], t.ok[3], t.ok[4], t.failed, t.guarded,
              t.exempted, t.chain, t.passive);
}

}  // namespace

int main(int argc, char** argv) {
  std::string only = "all";
  std::string name = "hiho";
  uint64_t seed = 1;
  for (int i = 1; i + 1 < argc; i++) {
    std::string arg = argv[i];
    if (arg == "--case") only = argv[++i];
    else if (arg == "--name") name = argv[++i];
    else if (arg == "--seed") seed = std::strtoull(argv[++i], nullptr, 0);
    else if (arg == "--anchor-file") anchor_file = argv[++i];
  }

  std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->commandArgs(argc, argv);

  bool pass = true;
  try {
    HihoBench bench(context.get());
    SyndromeSolver solver;
    bool any = false;
    for (size_t k = 0; k < cases().size(); k++) {
      const Case& item = cases()[k];
      if (only != "all" && only != item.name) continue;
      any = true;
      Rng rng(seed * 1000 + k);
      std::vector<std::string> problems;
      CaseContext context_for_case{bench, rng, solver, problems};
      std::vector<Group> groups = item.make(context_for_case);
      long before = bench.mismatches();
      Tally tally;
      bench.run(groups, tally, rng);
      bench.drain(rng);
      print_tally(item.name, tally);
      std::string why;
      bool ok = covered(item, tally, why) && problems.empty() && bench.mismatches() == before;
      for (const auto& p : problems) std::printf("%s: stimulus problem: %s\n", item.name, p.c_str());
      if (!why.empty()) std::printf("%s: not covered:%s\n", item.name, why.c_str());
      std::printf("%s: %s\n", item.name, ok ? "ok" : "FAILED");
      pass = pass && ok;
    }
    if (!any) {
      std::printf("no case named %s\n", only.c_str());
      pass = false;
    }
  } catch (const std::exception& e) {
    std::printf("stopped: %s\n", e.what());
    pass = false;
  }
  if (context->gotError()) {
    std::printf("an assertion failed\n");
    pass = false;
  }
#if VM_COVERAGE
  coverage_dump(context.get());
#endif
  std::printf("%s %s\n", pass ? "PASS" : "FAIL", name.c_str());
  return pass ? 0 : 1;
}
