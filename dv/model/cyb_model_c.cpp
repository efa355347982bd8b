// C entry points of the reference model

#include "cyb_model_c.h"

#include <algorithm>

#include "cyb_code.h"

using namespace cyb;

namespace {

void put_synd(const Synd& s, int* out) {
  out[0] = s.s1;
  out[1] = s.s3;
  out[2] = s.s5;
  out[3] = s.s7;
}

}  // namespace

extern "C" {

void cyb_c_encode_row(uint8_t* cw) { encode_row(cw); }

void cyb_c_syndrome(const uint8_t* bits, int* synd) { put_synd(syndrome(bits), synd); }

void cyb_c_pos_synd(int pos, int* synd) { put_synd(pos_synd(pos), synd); }

int cyb_c_pos_locator(int pos) { return pos_locator(pos); }

int cyb_c_gf_mul(int a, int b) { return gf_mul(gf(a), gf(b)); }

int cyb_c_bch_decode(const int* synd, int chain_start, int* count, int* pos, int* loc) {
  Synd s{gf(synd[0]), gf(synd[1]), gf(synd[2]), gf(synd[3])};
  BchResult r = bch_decode(s, chain_start != 0);
  *count = r.count;
  for (int i = 0; i < kBchT; i++) {
    pos[i] = r.pos[i];
    loc[i] = r.loc[i];
  }
  return r.ok ? 1 : 0;
}

int cyb_c_soft_decode(const int8_t* llr, const int8_t* ext, int alpha, int beta, int tp,
                      int chain_start, int8_t* ext_out, uint8_t* hd_out, int* lrp,
                      int* select) {
  SoftIn in{};
  std::copy(llr, llr + kCwLen, in.llr);
  std::copy(ext, ext + kCwLen, in.ext);
  in.alpha = alpha;
  in.beta = beta;
  in.tp = tp;
  in.chain_start = chain_start != 0;
  SoftOut out = soft_decode(in);
  std::copy(out.ext, out.ext + kCwLen, ext_out);
  std::copy(out.hd, out.hd + kCwLen, hd_out);
  std::copy(out.lrp, out.lrp + kLrpNum, lrp);
  select[0] = out.best;
  select[1] = out.competitor;
  select[2] = out.metric_best;
  select[3] = out.metric_comp;
  return out.uncorrectable ? 1 : 0;
}

void cyb_c_soft_lanes(const int8_t* llr, const int8_t* ext, int alpha, int tp, int chain_start,
                      int* synd, int* lane_ok, int* lane_metric) {
  SoftIn in{};
  std::copy(llr, llr + kCwLen, in.llr);
  std::copy(ext, ext + kCwLen, in.ext);
  in.alpha = alpha;
  in.beta = 0;
  in.tp = tp;
  in.chain_start = chain_start != 0;
  SoftOut out = soft_decode(in);
  put_synd(out.synd, synd);
  for (int k = 0; k < kTpLanesMax; k++) {
    lane_ok[k] = out.lane_ok[k] ? 1 : 0;
    lane_metric[k] = out.lane_metric[k];
  }
}

int cyb_c_hard_decode(const uint8_t* dec, int chain_start, int* count, int* pos) {
  HardOut out = hard_decode(dec, chain_start != 0);
  *count = out.count;
  for (int i = 0; i < kBchT; i++) pos[i] = out.pos[i];
  return out.uncorrectable ? 1 : 0;
}

int cyb_c_soft_input(int llr, int ext, int alpha) { return soft_input(llr, ext, alpha); }

}  // extern "C"
