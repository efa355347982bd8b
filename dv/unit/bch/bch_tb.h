// Shared pieces of the BCH lane and array testbenches

#ifndef BCH_TB_H
#define BCH_TB_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "cyb_code.h"
#include "cyb_consts.h"
#include "verilated.h"

namespace bch_tb {

using cyb::gf;
using cyb::Synd;

constexpr int kSyndBits = 36;
constexpr int kResultBits = 40;
constexpr int kLrpNum = cyb::kLrpNum;

// D_LANE of the package, given as +depth+N; zero when missing
// The bench's own context takes the plusargs too, so that the random
// initial state and its seed reach the model.
inline VerilatedContext* new_context(int argc, char** argv) {
  auto* context = new VerilatedContext;
  context->commandArgs(argc, argv);
  return context;
}

inline int lane_depth_arg() {
  const char* arg = Verilated::commandArgsPlusMatch("depth+");
  return (arg && *arg) ? std::atoi(arg + 7) : 0;
}

// Packed layouts of cyb_pkg::synd_t and cyb_pkg::bch_result_t

inline uint64_t pack_synd(const Synd& s) {
  return uint64_t(s.s1) | uint64_t(s.s3) << 9 | uint64_t(s.s5) << 18 | uint64_t(s.s7) << 27;
}

struct LaneResult {
  bool ok;
  int count;
  std::array<gf, 4> loc;
};

inline LaneResult unpack_result(uint64_t raw) {
  LaneResult r;
  for (int i = 0; i < 4; i++) r.loc[i] = gf((raw >> (9 * i)) & 0x1FF);
  r.count = int((raw >> 36) & 0x7);
  r.ok = (raw >> 39) & 1;
  return r;
}

// Bit fields of a Verilator wide signal

inline void put_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

inline uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

// Expected result of lane k: the model's decoder on the pattern syndrome

inline Synd pattern_synd(const Synd& synd, const Synd lrp[kLrpNum], int lane) {
  Synd s = synd;
  for (int i = 0; i < kLrpNum; i++) {
    if ((cyb::kPattern[lane] >> i) & 1) s = s ^ lrp[i];
  }
  return s;
}

// Compares the lane's result with the model's; loc entries as a set
inline bool same_result(const LaneResult& got, const cyb::BchResult& want) {
  if (got.ok != want.ok) return false;
  if (!want.ok) return true;
  if (got.count != want.count) return false;
  std::array<gf, 4> a = got.loc;
  std::array<gf, 4> b{want.loc[0], want.loc[1], want.loc[2], want.loc[3]};
  std::sort(a.begin(), a.end());
  std::sort(b.begin(), b.end());
  return a == b;
}

inline std::string describe(const Synd& s) {
  char text[64];
  std::snprintf(text, sizeof text, "S=(%03x %03x %03x %03x)", s.s1, s.s3, s.s5, s.s7);
  return text;
}

inline std::string describe(const LaneResult& r) {
  char text[80];
  std::snprintf(text, sizeof text, "ok=%d count=%d loc={%03x %03x %03x %03x}", r.ok, r.count,
                r.loc[0], r.loc[1], r.loc[2], r.loc[3]);
  return text;
}

inline std::string describe(const cyb::BchResult& r) {
  char text[80];
  std::snprintf(text, sizeof text, "ok=%d count=%d loc={%03x %03x %03x %03x}", r.ok, r.count,
                r.loc[0], r.loc[1], r.loc[2], r.loc[3]);
  return text;
}

// Syndromes that are not words: power sums of arbitrary field elements, and
// the syndrome sequence that a chosen locator polynomial generates

inline Synd element_synd(gf x) {
  gf x2 = cyb::gf_mul(x, x);
  gf x3 = cyb::gf_mul(x, x2);
  gf x5 = cyb::gf_mul(x3, x2);
  gf x7 = cyb::gf_mul(x5, x2);
  return Synd{x, x3, x5, x7};
}

// S1 .. S7 with S_j + sigma1 S_(j-1) + ... = 0 for the locator
// z^4 + sigma1 z^3 + sigma2 z^2 + sigma3 z + sigma4
inline Synd newton_synd(gf sigma1, gf sigma2, gf sigma3, gf sigma4) {
  using cyb::gf_mul;
  gf s1 = sigma1;
  gf s2 = gf_mul(s1, s1);
  gf s3 = gf(gf_mul(sigma1, s2) ^ gf_mul(sigma2, s1) ^ sigma3);
  gf s4 = gf_mul(s2, s2);
  gf s5 = gf(gf_mul(sigma1, s4) ^ gf_mul(sigma2, s3) ^ gf_mul(sigma3, s2) ^ gf_mul(sigma4, s1));
  gf s6 = gf_mul(s3, s3);
  gf s7 = gf(gf_mul(sigma1, s6) ^ gf_mul(sigma2, s5) ^ gf_mul(sigma3, s4) ^ gf_mul(sigma4, s3));
  return Synd{s1, s3, s5, s7};
}

// elementary symmetric functions of four roots
inline std::array<gf, 4> symmetric(const std::array<gf, 4>& r) {
  using cyb::gf_mul;
  gf e1 = gf(r[0] ^ r[1] ^ r[2] ^ r[3]);
  gf e2 = 0;
  gf e3 = 0;
  for (int i = 0; i < 4; i++) {
    for (int j = i + 1; j < 4; j++) {
      e2 ^= gf_mul(r[i], r[j]);
      for (int k = j + 1; k < 4; k++) e3 ^= gf_mul(gf_mul(r[i], r[j]), r[k]);
    }
  }
  gf e4 = gf_mul(gf_mul(r[0], r[1]), gf_mul(r[2], r[3]));
  return {e1, e2, e3, e4};
}

// Exponent e of the field element alpha^e, by table
class FieldLog {
 public:
  FieldLog() {
    log_.fill(-1);
    for (int e = 0; e < cyb::kGfOrder; e++) log_[cyb::gf_pow_alpha(e)] = e;
  }
  int operator()(gf x) const { return log_[x]; }

 private:
  std::array<int, 512> log_;
};

// Finds whether some set of at most four nonzero field elements, shortened
// exponents included, has syndrome S, by a meet-in-the-middle search over
// pairs. It only sorts test inputs into kinds; expected values come from the
// model.
class NearestSearch {
 public:
  NearestSearch() : slots_(kSlots, 0), pair_of_slot_(kSlots, 0) {
    for (int a = 0; a < cyb::kGfOrder; a++) single_[a] = element_synd(cyb::gf_pow_alpha(a));
    for (int a = 0; a < cyb::kGfOrder; a++) {
      for (int b = a + 1; b < cyb::kGfOrder; b++) {
        uint64_t key = pack_synd(single_[a] ^ single_[b]);
        uint32_t pair = uint32_t(a << 16 | b);
        keys_.push_back(key);
        pairs_.push_back(pair);
        size_t slot = home(key);
        while (slots_[slot] != 0) slot = (slot + 1) & (kSlots - 1);
        slots_[slot] = key;
        pair_of_slot_[slot] = pair;
      }
    }
  }

  // exponents of the set, empty if none
  std::vector<int> find(const Synd& s) const {
    if (cyb::is_zero(s)) return {};
    uint64_t target = pack_synd(s);
    for (int a = 0; a < cyb::kGfOrder; a++) {
      if (single_[a] == s) return {a};
    }
    uint32_t pair;
    if (lookup(target, pair)) return {int(pair >> 16), int(pair & 0xFFFF)};
    for (int a = 0; a < cyb::kGfOrder; a++) {
      if (lookup(target ^ pack_synd(single_[a]), pair)) {
        int b = int(pair >> 16);
        int c = int(pair & 0xFFFF);
        if (b != a && c != a) return {a, b, c};
      }
    }
    for (size_t i = 0; i < keys_.size(); i++) {
      if (!lookup(target ^ keys_[i], pair)) continue;
      int a = int(pairs_[i] >> 16);
      int b = int(pairs_[i] & 0xFFFF);
      int c = int(pair >> 16);
      int d = int(pair & 0xFFFF);
      if (a != c && a != d && b != c && b != d) return {a, b, c, d};
    }
    return {};
  }

 private:
  // open addressing; a pair of distinct elements never has a zero syndrome
  static constexpr size_t kSlots = size_t(1) << 19;

  static size_t home(uint64_t key) { return size_t((key * 0x9E3779B97F4A7C15ull) >> 45); }

  bool lookup(uint64_t key, uint32_t& pair) const {
    for (size_t slot = home(key); slots_[slot] != 0; slot = (slot + 1) & (kSlots - 1)) {
      if (slots_[slot] == key) {
        pair = pair_of_slot_[slot];
        return true;
      }
    }
    return false;
  }

  std::array<Synd, cyb::kGfOrder> single_;
  std::vector<uint64_t> keys_;
  std::vector<uint32_t> pairs_;
  std::vector<uint64_t> slots_;
  std::vector<uint32_t> pair_of_slot_;
};

// Tally of outcomes, printed as the run's coverage
struct Tally {
  long fail = 0;
  long ok[5] = {0, 0, 0, 0, 0};
  void add(const cyb::BchResult& r) {
    if (r.ok) {
      ok[r.count]++;
    } else {
      fail++;
    }
  }
  void print(const char* name) const {
    std::printf("%s: %ld decodes, corrections of 0..4: %ld %ld %ld %ld %ld, failures %ld\n", name,
                fail + ok[0] + ok[1] + ok[2] + ok[3] + ok[4], ok[0], ok[1], ok[2], ok[3], ok[4],
                fail);
  }
};

}  // namespace bch_tb

#endif
