// BCH(432,396) code, soft and hard codeword decoders of the reference model

#ifndef CYB_CODE_H
#define CYB_CODE_H

#include <cstdint>

namespace cyb {

constexpr int kGfM = 9;
constexpr int kGfOrder = 511;
constexpr int kCwLen = 432;
constexpr int kCwHalf = 216;
constexpr int kMsgLen = 396;
constexpr int kParityLen = 36;
constexpr int kBchT = 4;
constexpr int kLrpNum = 8;
constexpr int kLlrLimit = 31;
constexpr int kTpLanesMax = 93;

// GF(2^9), x^9 + x^4 + 1, bit i is the coefficient of alpha^i
using gf = uint16_t;

gf gf_mul(gf a, gf b);
gf gf_inv(gf a);  // zero maps to zero
gf gf_pow_alpha(int k);
gf pos_locator(int p);  // alpha^(431 - p)

struct Synd {
  gf s1, s3, s5, s7;
};

inline bool operator==(const Synd& a, const Synd& b) {
  return a.s1 == b.s1 && a.s3 == b.s3 && a.s5 == b.s5 && a.s7 == b.s7;
}
inline Synd operator^(const Synd& a, const Synd& b) {
  return Synd{gf(a.s1 ^ b.s1), gf(a.s3 ^ b.s3), gf(a.s5 ^ b.s5), gf(a.s7 ^ b.s7)};
}
inline bool is_zero(const Synd& s) { return (s.s1 | s.s3 | s.s5 | s.s7) == 0; }

Synd pos_synd(int p);
Synd syndrome(const uint8_t bits[kCwLen]);

// pos ascending; unused entries are -1 in pos and 0 in loc; a failure has count 0
struct BchResult {
  bool ok;
  int count;
  int pos[kBchT];
  gf loc[kBchT];
};

// chain_start forbids positions 0 .. 215 (known-zero predecessor)
BchResult bch_decode(const Synd& s, bool chain_start);

// The decoder skips the search for locators that do not split into distinct
// factors over GF(2^9). The results are the same either way; the switch
// exists so that a test can show it.
void set_split_filter(bool enable);

// fills positions 396 .. 431 from 0 .. 395
void encode_row(uint8_t cw[kCwLen]);

// soft input r = sat(L + alpha * W / 16), half rounded up
int soft_input(int llr, int ext, int alpha);

// -32 reads as -31
inline int llr_sat(int llr) { return llr < -kLlrLimit ? -kLlrLimit : llr; }

// Chase-Pyndiah soft decoding of one codeword
struct SoftIn {
  int8_t llr[kCwLen];  // saturated to -31 .. 31
  int8_t ext[kCwLen];  // extrinsic of the other dimension
  int alpha, beta, tp;
  bool chain_start;
  bool subtract_input;  // sweep variant: w = r' - r where D and C differ
};

struct SoftOut {
  bool uncorrectable;
  int8_t ext[kCwLen];
  uint8_t hd[kCwLen];  // decision of D, or of r when uncorrectable
  int lrp[kLrpNum];
  int best, competitor;  // lane indices, -1 if none
  int metric_best, metric_comp;
  Synd synd;                      // of the hard decision
  bool lane_ok[kTpLanesMax];      // lanes below tp only
  int lane_metric[kTpLanesMax];   // 0 where not ok
};

SoftOut soft_decode(const SoftIn& in);

// hard decoding of one codeword with the empty pattern
struct HardOut {
  bool uncorrectable;
  int count;
  int pos[kBchT];  // positions to flip, ascending, -1 unused
};

HardOut hard_decode(const uint8_t dec[kCwLen], bool chain_start);

}  // namespace cyb

#endif
