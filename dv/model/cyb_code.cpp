// BCH(432,396) code, soft and hard codeword decoders of the reference model

#include "cyb_code.h"

#include <algorithm>
#include <array>

#include "cyb_consts.h"

namespace cyb {

namespace {

constexpr gf kPolyLow = 0x011;  // x^9 = x^4 + 1

struct Tables {
  std::array<gf, 2 * kGfOrder> exp;
  std::array<int, 1 << kGfM> log;
  std::array<gf, kCwLen> locator;
  std::array<Synd, kCwLen> synd;
  std::array<uint8_t, kParityLen + 1> generator;  // coefficient of x^i
  // log of X_p^-i for i = 0 .. 4
  std::array<std::array<uint16_t, kCwLen>, kBchT + 1> inv_power_log;

  Tables() {
    gf x = 1;
    for (int i = 0; i < kGfOrder; i++) {
      exp[i] = x;
      exp[i + kGfOrder] = x;
      log[x] = i;
      x = gf(x << 1);
      if (x & (1 << kGfM)) x = gf((x ^ (1 << kGfM)) ^ kPolyLow);
    }
    log[0] = -1;

    for (int p = 0; p < kCwLen; p++) {
      int e = kCwLen - 1 - p;
      locator[p] = exp[e];
      synd[p] = Synd{exp[e], exp[(3 * e) % kGfOrder], exp[(5 * e) % kGfOrder],
                     exp[(7 * e) % kGfOrder]};
      for (int i = 0; i <= kBchT; i++) {
        inv_power_log[i][p] = uint16_t((i * (kGfOrder - e)) % kGfOrder);
      }
    }

    build_generator();
  }

  gf mul(gf a, gf b) const {
    if (a == 0 || b == 0) return 0;
    return exp[log[a] + log[b]];
  }

  // product of the minimal polynomials of alpha, alpha^3, alpha^5, alpha^7
  void build_generator() {
    std::array<gf, kParityLen + 1> poly{};
    poly[0] = 1;
    int degree = 0;
    bool used[kGfOrder] = {};
    for (int j : {1, 3, 5, 7}) {
      int e = j;
      while (!used[e]) {
        used[e] = true;
        // poly *= (x + alpha^e)
        gf root = exp[e];
        for (int i = degree + 1; i >= 1; i--) poly[i] = gf(poly[i - 1] ^ mul(poly[i], root));
        poly[0] = mul(poly[0], root);
        degree++;
        e = (2 * e) % kGfOrder;
      }
    }
    for (int i = 0; i <= kParityLen; i++) generator[i] = uint8_t(poly[i]);
  }
};

const Tables& tables() {
  static const Tables t;
  return t;
}

bool split_filter = true;

// x^512 = x mod lambda(x), lambda of degree 1 .. 4 with lambda[0] = 1
bool splits(const Tables& t, const gf* lambda, int degree) {
  gf lead_inv = gf(t.exp[(kGfOrder - t.log[lambda[degree]]) % kGfOrder]);
  gf monic[kBchT + 1];
  for (int i = 0; i <= degree; i++) monic[i] = t.mul(lambda[i], lead_inv);

  gf r[2 * kBchT] = {};
  if (degree == 1) {
    r[0] = monic[0];  // x = -monic[0] mod (x + monic[0])
  } else {
    r[1] = 1;
  }
  for (int k = 0; k < kGfM; k++) {
    // square, then reduce from the top
    gf sq[2 * kBchT] = {};
    for (int i = 0; i < degree; i++) sq[2 * i] = t.mul(r[i], r[i]);
    for (int d = 2 * degree - 2; d >= degree; d--) {
      gf c = sq[d];
      if (c == 0) continue;
      sq[d] = 0;
      for (int i = 0; i < degree; i++) sq[d - degree + i] ^= t.mul(c, monic[i]);
    }
    for (int i = 0; i < degree; i++) r[i] = sq[i];
  }
  gf x_mod[kBchT] = {};
  if (degree == 1) {
    x_mod[0] = monic[0];
  } else {
    x_mod[1] = 1;
  }
  for (int i = 0; i < degree; i++) {
    if (r[i] != x_mod[i]) return false;
  }
  return true;
}

}  // namespace

void set_split_filter(bool enable) { split_filter = enable; }

gf gf_mul(gf a, gf b) { return tables().mul(a, b); }

gf gf_inv(gf a) {
  if (a == 0) return 0;
  const Tables& t = tables();
  return t.exp[(kGfOrder - t.log[a]) % kGfOrder];
}

gf gf_pow_alpha(int k) {
  int e = k % kGfOrder;
  if (e < 0) e += kGfOrder;
  return tables().exp[e];
}

gf pos_locator(int p) { return tables().locator[p]; }

Synd pos_synd(int p) { return tables().synd[p]; }

Synd syndrome(const uint8_t bits[kCwLen]) {
  const Tables& t = tables();
  Synd s{0, 0, 0, 0};
  for (int p = 0; p < kCwLen; p++) {
    if (bits[p] & 1) s = s ^ t.synd[p];
  }
  return s;
}

BchResult bch_decode(const Synd& s, bool chain_start) {
  const Tables& t = tables();
  BchResult res{};
  res.ok = false;
  res.count = 0;
  for (int i = 0; i < kBchT; i++) {
    res.pos[i] = -1;
    res.loc[i] = 0;
  }
  if (is_zero(s)) {
    res.ok = true;
    return res;
  }

  // full syndrome sequence S1 .. S8
  gf full[2 * kBchT + 1];
  full[1] = s.s1;
  full[3] = s.s3;
  full[5] = s.s5;
  full[7] = s.s7;
  full[2] = t.mul(full[1], full[1]);
  full[4] = t.mul(full[2], full[2]);
  full[6] = t.mul(full[3], full[3]);
  full[8] = t.mul(full[4], full[4]);

  // Berlekamp-Massey
  constexpr int kMaxDeg = 2 * kBchT + 1;
  gf lambda[kMaxDeg + 1] = {1};
  gf prev[kMaxDeg + 1] = {1};
  int length = 0;
  int shift = 1;
  gf prev_disc = 1;
  for (int n = 0; n < 2 * kBchT; n++) {
    gf disc = full[n + 1];
    for (int i = 1; i <= length; i++) disc ^= t.mul(lambda[i], full[n + 1 - i]);
    if (disc == 0) {
      shift++;
      continue;
    }
    gf scale = t.mul(disc, gf_inv(prev_disc));
    gf saved[kMaxDeg + 1];
    std::copy(lambda, lambda + kMaxDeg + 1, saved);
    for (int i = 0; i + shift <= kMaxDeg; i++) lambda[i + shift] ^= t.mul(scale, prev[i]);
    if (2 * length <= n) {
      length = n + 1 - length;
      std::copy(saved, saved + kMaxDeg + 1, prev);
      prev_disc = disc;
      shift = 1;
    } else {
      shift++;
    }
  }

  int degree = 0;
  for (int i = kMaxDeg; i > 0; i--) {
    if (lambda[i] != 0) {
      degree = i;
      break;
    }
  }
  if (length > kBchT || degree != length || degree == 0) return res;

  // Shortcut, exact: the search can only find `degree` roots when lambda
  // divides x^512 - x, i.e. it has distinct roots all in GF(2^9).
  if (split_filter && !splits(t, lambda, degree)) return res;

  // plain search over the 432 positions: lambda(X_p^-1) = 0, one term at a time
  gf value[kCwLen];
  std::fill(value, value + kCwLen, lambda[0]);
  for (int i = 1; i <= degree; i++) {
    if (lambda[i] == 0) continue;
    const int base = t.log[lambda[i]];
    const uint16_t* step = t.inv_power_log[i].data();
    for (int p = 0; p < kCwLen; p++) value[p] ^= t.exp[base + step[p]];
  }
  int found = 0;
  int pos[kBchT];
  for (int p = 0; p < kCwLen; p++) {
    if (value[p] == 0) {
      if (found == kBchT) return res;
      pos[found++] = p;
    }
  }
  if (found != degree) return res;

  // the roots must reproduce all four syndromes
  Synd check{0, 0, 0, 0};
  for (int i = 0; i < found; i++) check = check ^ t.synd[pos[i]];
  if (!(check == s)) return res;

  if (chain_start) {
    for (int i = 0; i < found; i++) {
      if (pos[i] < kCwHalf) return res;
    }
  }

  res.ok = true;
  res.count = found;
  for (int i = 0; i < found; i++) {
    res.pos[i] = pos[i];
    res.loc[i] = t.locator[pos[i]];
  }
  return res;
}

void encode_row(uint8_t cw[kCwLen]) {
  const Tables& t = tables();
  // remainder of m(x) x^36 mod g(x); position p is the coefficient of x^(431 - p)
  uint8_t rem[kParityLen] = {};  // rem[i] is the coefficient of x^i
  for (int p = 0; p < kMsgLen; p++) {
    uint8_t feedback = uint8_t((cw[p] & 1) ^ rem[kParityLen - 1]);
    for (int i = kParityLen - 1; i > 0; i--) {
      rem[i] = uint8_t(rem[i - 1] ^ (feedback & t.generator[i]));
    }
    rem[0] = uint8_t(feedback & t.generator[0]);
  }
  for (int i = 0; i < kParityLen; i++) cw[kCwLen - 1 - i] = rem[i];
}

int soft_input(int llr, int ext, int alpha) {
  int sum = ((ext * alpha + 8) >> kAlphaFrac) + llr;
  return std::clamp(sum, -kLlrLimit, kLlrLimit);
}

SoftOut soft_decode(const SoftIn& in) {
  const Tables& t = tables();
  SoftOut out{};
  out.uncorrectable = true;
  out.best = -1;
  out.competitor = -1;
  out.metric_best = 0;
  out.metric_comp = 0;
  for (int i = 0; i < kLrpNum; i++) out.lrp[i] = -1;
  for (int k = 0; k < kTpLanesMax; k++) {
    out.lane_ok[k] = false;
    out.lane_metric[k] = 0;
  }

  // soft input, decision and reliability; known zeros of a chain start
  int soft[kCwLen] = {};
  int mag[kCwLen];
  uint8_t hard[kCwLen];
  const int first = in.chain_start ? kCwHalf : 0;
  Synd synd{0, 0, 0, 0};
  for (int p = 0; p < kCwLen; p++) {
    if (p < first) {
      hard[p] = 0;
      mag[p] = kLlrLimit;
      continue;
    }
    int r = soft_input(in.llr[p], in.ext[p], in.alpha);
    soft[p] = r;
    hard[p] = r < 0 ? 1 : 0;
    mag[p] = r < 0 ? -r : r;
    if (hard[p]) synd = synd ^ t.synd[p];
  }

  // 8 least reliable by (magnitude, position)
  int order[kCwLen];
  int candidates = 0;
  for (int p = first; p < kCwLen; p++) order[candidates++] = p;
  std::partial_sort(order, order + kLrpNum, order + candidates, [&](int a, int b) {
    return mag[a] != mag[b] ? mag[a] < mag[b] : a < b;
  });
  for (int i = 0; i < kLrpNum; i++) out.lrp[i] = order[i];
  out.synd = synd;

  // candidates: flip sets as sorted position lists
  struct Candidate {
    bool valid;
    int size;
    int pos[kLrpNum + kBchT];
    int metric;
  };
  const int lanes = std::clamp(in.tp, 0, kNumPatterns);
  Candidate cand[kNumPatterns];
  for (int k = 0; k < lanes; k++) {
    Candidate& c = cand[k];
    c.valid = false;
    Synd lane_synd = synd;
    int flips[kLrpNum];
    int flip_count = 0;
    for (int i = 0; i < kLrpNum; i++) {
      if (kPattern[k] & (1u << i)) {
        lane_synd = lane_synd ^ t.synd[out.lrp[i]];
        flips[flip_count++] = out.lrp[i];
      }
    }
    BchResult r = bch_decode(lane_synd, in.chain_start);
    if (!r.ok) continue;
    for (int i = 1; i < flip_count; i++) {
      for (int j = i; j > 0 && flips[j - 1] > flips[j]; j--) std::swap(flips[j - 1], flips[j]);
    }

    // symmetric difference of the flipped LRPs and the correction
    c.valid = true;
    c.size = 0;
    c.metric = 0;
    int a = 0;
    int b = 0;
    while (a < flip_count || b < r.count) {
      int next;
      if (b == r.count || (a < flip_count && flips[a] < r.pos[b])) {
        next = flips[a++];
      } else if (a == flip_count || r.pos[b] < flips[a]) {
        next = r.pos[b++];
      } else {
        a++;
        b++;
        continue;
      }
      c.pos[c.size++] = next;
      c.metric += mag[next];
    }
  }

  for (int k = 0; k < lanes; k++) {
    out.lane_ok[k] = cand[k].valid;
    out.lane_metric[k] = cand[k].valid ? cand[k].metric : 0;
  }

  auto same_set = [](const Candidate& x, const Candidate& y) {
    if (x.size != y.size) return false;
    for (int i = 0; i < x.size; i++) {
      if (x.pos[i] != y.pos[i]) return false;
    }
    return true;
  };

  // best D and competitor C, lower lane on a tie
  int best = -1;
  for (int k = 0; k < lanes; k++) {
    if (cand[k].valid && (best < 0 || cand[k].metric < cand[best].metric)) best = k;
  }
  if (best < 0) {
    for (int p = 0; p < kCwLen; p++) {
      out.ext[p] = 0;
      out.hd[p] = hard[p];
    }
    return out;
  }
  int comp = -1;
  for (int k = 0; k < lanes; k++) {
    if (!cand[k].valid || same_set(cand[k], cand[best])) continue;
    if (comp < 0 || cand[k].metric < cand[comp].metric) comp = k;
  }

  out.uncorrectable = false;
  out.best = best;
  out.competitor = comp;
  out.metric_best = cand[best].metric;
  out.metric_comp = comp >= 0 ? cand[comp].metric : 0;

  // Pyndiah extrinsic: metric difference where D and C differ, beta elsewhere
  uint8_t in_best[kCwLen] = {};
  uint8_t in_comp[kCwLen] = {};
  for (int i = 0; i < cand[best].size; i++) in_best[cand[best].pos[i]] = 1;
  if (comp >= 0) {
    for (int i = 0; i < cand[comp].size; i++) in_comp[cand[comp].pos[i]] = 1;
  }
  const int diff = comp >= 0 ? std::min(out.metric_comp - out.metric_best, kLlrLimit) : 0;
  const int beta = std::clamp(in.beta, 0, kLlrLimit);
  for (int p = 0; p < kCwLen; p++) {
    out.hd[p] = uint8_t(hard[p] ^ in_best[p]);
    if (p < first) {
      out.ext[p] = 0;
      continue;
    }
    const bool differ = comp >= 0 && in_best[p] != in_comp[p];
    int magnitude = differ ? diff : beta;
    out.ext[p] = int8_t(out.hd[p] ? -magnitude : magnitude);
    if (differ && in.subtract_input) {
      out.ext[p] = int8_t(std::clamp(out.ext[p] - soft[p], -kLlrLimit, kLlrLimit));
    }
  }
  return out;
}

HardOut hard_decode(const uint8_t dec[kCwLen], bool chain_start) {
  HardOut out{};
  out.uncorrectable = false;
  out.count = 0;
  for (int i = 0; i < kBchT; i++) out.pos[i] = -1;
  BchResult r = bch_decode(syndrome(dec), chain_start);
  if (!r.ok) {
    out.uncorrectable = true;
    return out;
  }
  out.count = r.count;
  for (int i = 0; i < r.count; i++) out.pos[i] = r.pos[i];
  return out;
}

}  // namespace cyb
