// Self-checks of the code functions and the codeword decoders

#include <cstdio>
#include <cstdlib>
#include <random>
#include <set>

#include "cyb_code.h"
#include "cyb_consts.h"
#include "cyb_model_c.h"

using namespace cyb;

namespace {

int failures = 0;
int checks = 0;

void expect(bool condition, const char* what) {
  checks++;
  if (!condition) {
    failures++;
    std::printf("FAIL: %s\n", what);
  }
}

void random_codeword(std::mt19937& rng, uint8_t cw[kCwLen]) {
  for (int p = 0; p < kMsgLen; p++) cw[p] = uint8_t(rng() & 1);
  encode_row(cw);
}

std::set<int> random_positions(std::mt19937& rng, int count, int low) {
  std::set<int> set;
  while (int(set.size()) < count) set.insert(low + int(rng() % unsigned(kCwLen - low)));
  return set;
}

}  // namespace

int main() {
  std::mt19937 rng(12345);

  // field
  expect(gf_pow_alpha(9) == 0x011, "alpha^9 = alpha^4 + 1");
  expect(gf_pow_alpha(511) == 1, "alpha^511 = 1");
  bool inverse_ok = true;
  for (int a = 1; a < 512; a++) inverse_ok &= gf_mul(gf(a), gf_inv(gf(a))) == 1;
  expect(inverse_ok, "a * a^-1 = 1");
  expect(pos_locator(431) == 1 && pos_locator(430) == 2, "X_p = alpha^(431 - p)");

  // encoder and syndromes
  bool zero_ok = true;
  uint8_t cw[kCwLen];
  for (int n = 0; n < 200; n++) {
    random_codeword(rng, cw);
    zero_ok &= is_zero(syndrome(cw));
  }
  expect(zero_ok, "codewords have zero syndrome");

  // hard decoding of 1 to 4 errors, with and without chain start
  bool hard_ok = true;
  for (int n = 0; n < 2000; n++) {
    bool chain_start = (n & 1) != 0;
    random_codeword(rng, cw);
    if (chain_start) {
      for (int p = 0; p < kCwHalf; p++) cw[p] = 0;
      encode_row(cw);
    }
    int weight = 1 + int(n % 4);
    std::set<int> errors = random_positions(rng, weight, chain_start ? kCwHalf : 0);
    for (int p : errors) cw[p] ^= 1;
    HardOut h = hard_decode(cw, chain_start);
    hard_ok &= !h.uncorrectable && h.count == weight;
    int i = 0;
    for (int p : errors) hard_ok &= h.pos[i++] == p;
  }
  expect(hard_ok, "1 to 4 errors corrected");

  // a correction in the known-zero half of a chain start fails
  std::fill(cw, cw + kCwLen, uint8_t(0));
  cw[10] = 1;
  expect(!hard_decode(cw, false).uncorrectable, "error at 10 corrected");
  expect(hard_decode(cw, true).uncorrectable, "error at 10 fails in a chain start");

  // a closed-form solver would drop to degree 1 here
  expect(!bch_decode(Synd{1, 1, 1, 0}, false).ok, "S1 = S3 = S5 = 1, S7 = 0 fails");
  expect(bch_decode(Synd{1, 1, 1, 1}, false).ok, "S = (1, 1, 1, 1) is position 431");
  expect(bch_decode(Synd{0, 0, 0, 0}, true).ok, "zero syndrome succeeds");

  // a single error at a shortened exponent fails
  gf x = gf_pow_alpha(450);
  Synd shortened{x, gf_mul(gf_mul(x, x), x), 0, 0};
  shortened.s5 = gf_mul(shortened.s3, gf_mul(x, x));
  shortened.s7 = gf_mul(shortened.s5, gf_mul(x, x));
  expect(!bch_decode(shortened, false).ok, "shortened exponent 450 fails");

  // the split shortcut changes no result: random syndromes, and sums of 1 to 5
  // locators anywhere in the field
  bool same = true;
  for (int n = 0; n < 60000; n++) {
    Synd syn{};
    if (n % 2 == 0) {
      syn = Synd{gf(rng() & 511), gf(rng() & 511), gf(rng() & 511), gf(rng() & 511)};
    } else {
      for (int e = 0; e < 1 + int(rng() % 5); e++) {
        gf y = gf_pow_alpha(int(rng() % kGfOrder));
        gf y2 = gf_mul(y, y);
        gf y3 = gf_mul(y2, y);
        gf y5 = gf_mul(y3, y2);
        syn = syn ^ Synd{y, y3, y5, gf_mul(y5, y2)};
      }
    }
    bool chain_start = (n & 2) != 0;
    set_split_filter(false);
    BchResult plain = bch_decode(syn, chain_start);
    set_split_filter(true);
    BchResult fast = bch_decode(syn, chain_start);
    same &= plain.ok == fast.ok && plain.count == fast.count;
    for (int i = 0; i < kBchT; i++) same &= plain.pos[i] == fast.pos[i];
  }
  expect(same, "split shortcut gives the plain search result");

  // soft decoding of a clean codeword
  SoftIn in{};
  random_codeword(rng, cw);
  for (int p = 0; p < kCwLen; p++) {
    in.llr[p] = int8_t(cw[p] ? -20 : 20);
    in.ext[p] = 0;
  }
  in.llr[5] = int8_t(cw[5] ? 2 : -2);
  in.llr[300] = int8_t(cw[300] ? 1 : -1);
  in.alpha = 8;
  in.beta = 9;
  in.tp = 42;
  in.chain_start = false;
  SoftOut out = soft_decode(in);
  bool soft_ok = !out.uncorrectable && out.best == 0 && out.metric_best == 3;
  for (int p = 0; p < kCwLen; p++) soft_ok &= out.hd[p] == cw[p];
  expect(soft_ok, "two weak errors corrected by the soft decoder");
  expect(out.lrp[0] == 300 && out.lrp[1] == 5, "LRP order by magnitude");

  bool ext_ok = true;
  for (int p = 0; p < kCwLen; p++) {
    int sign = cw[p] ? -1 : 1;
    int magnitude = out.ext[p] * sign;
    ext_ok &= magnitude >= 0 && magnitude <= kLlrLimit;
  }
  expect(ext_ok, "extrinsic signs follow the decision");

  // the C entry points give the same answers
  int c_ext_ok = 1;
  {
    int8_t ext_out[kCwLen];
    uint8_t hd_out[kCwLen];
    int lrp[kLrpNum];
    int select[4];
    int unc = cyb_c_soft_decode(in.llr, in.ext, in.alpha, in.beta, in.tp, 0, ext_out, hd_out, lrp,
                                select);
    c_ext_ok &= unc == 0 && select[0] == out.best && select[2] == out.metric_best;
    for (int p = 0; p < kCwLen; p++) c_ext_ok &= ext_out[p] == out.ext[p] && hd_out[p] == out.hd[p];
    int synd[4];
    int lane_ok[kTpLanesMax];
    int lane_metric[kTpLanesMax];
    cyb_c_soft_lanes(in.llr, in.ext, in.alpha, in.tp, 0, synd, lane_ok, lane_metric);
    c_ext_ok &= lane_ok[0] == 0 || lane_metric[0] == out.lane_metric[0];
    c_ext_ok &= lane_ok[out.best] == 1 && lane_metric[out.best] == out.metric_best;
    int s[4] = {1, 1, 1, 0};
    int count;
    int pos[4];
    int loc[4];
    c_ext_ok &= cyb_c_bch_decode(s, 0, &count, pos, loc) == 0;
  }
  expect(c_ext_ok != 0, "C entry points agree with the C++ functions");

  // soft input rounding and saturation
  expect(soft_input(0, 1, 8) == 1, "0 + (8 + 8) / 16 = 1");
  expect(soft_input(0, -1, 8) == 0, "0 + floor(0 / 16) = 0");
  expect(soft_input(0, -1, 9) == -1, "0 + floor(-1 / 16) = -1");
  expect(soft_input(30, 31, 31) == 31, "saturates high");
  expect(soft_input(-31, -31, 31) == -31, "saturates low");

  std::printf("%d passed, %d failed\n", checks - failures, failures);
  return failures == 0 ? 0 : 1;
}
