// Carrier recovery arithmetic shared by the model, its self-test and the measurements

#ifndef CPR_ARITH_H
#define CPR_ARITH_H

#include <cstdint>

#include "cpr_model.h"

namespace cpr {

constexpr int kSub = 16;
constexpr int kNumSub = kLanes / kSub;
constexpr int kPhases = 16;
constexpr int kPhaseMid = kPhases / 2;
constexpr int kAmp = 16;
constexpr int kLevelInner = kAmp;
constexpr int kLevelOuter = 3 * kAmp;
constexpr int kThreshold = 2 * kAmp;
constexpr int kErrMax = 15;
constexpr int kSampleLimit = 127;
constexpr int kHistory = 8;
constexpr int kBackLimit = 16;
constexpr int kQueueDepth = 20;
constexpr int kPilotSpacing = 28;
constexpr int kPilotSlots = kLanes / kPilotSpacing;
constexpr int kNumCounters = 13;
// The package's event register depth: an event issued on input cycle n
// starts to wait at tick n + kEventDepth - 1.
constexpr int kEventDepth = 16;

// round(256 cos phi_b) and round(256 sin phi_b), phi_b = (b - 8) pi/32
constexpr int kRotCos[kPhases] = {181, 198, 213, 226, 237, 245, 251, 255,
                                  256, 255, 251, 245, 237, 226, 213, 198};
constexpr int kRotSin[kPhases] = {-181, -162, -142, -121, -98, -74, -50, -25,
                                  0,    25,   50,   74,   98,  121, 142, 162};

struct Rot {
  int i = 0;
  int q = 0;
};

// floor division by 256; >> on a negative int is arithmetic in g++
inline int floor256(int value) { return value >> 8; }

inline Rot rotate_fine(Sym x, int b) {
  const int c = kRotCos[b];
  const int s = kRotSin[b];
  return Rot{floor256(x.i * c + x.q * s + 128), floor256(x.q * c - x.i * s + 128)};
}

inline int decision_level(int v) {
  if (v < -kThreshold) return -kLevelOuter;
  if (v < 0) return -kLevelInner;
  if (v < kThreshold) return kLevelInner;
  return kLevelOuter;
}

inline int decision_error(int v) {
  int error = v - decision_level(v);
  if (error > kErrMax) error = kErrMax;
  if (error < -kErrMax) error = -kErrMax;
  return error;
}

inline int distance(Rot v) {
  const int error_i = decision_error(v.i);
  const int error_q = decision_error(v.q);
  return error_i * error_i + error_q * error_q;
}

inline int8_t saturate(int v) {
  if (v > kSampleLimit) v = kSampleLimit;
  if (v < -kSampleLimit) v = -kSampleLimit;
  return static_cast<int8_t>(v);
}

// multiplication by (-j)^k; the input must lie in -127 to 127
inline Sym rotate_quarter(Sym x, int k) {
  switch (k & 3) {
    case 0:
      return x;
    case 1:
      return Sym{x.q, static_cast<int8_t>(-x.i)};
    case 2:
      return Sym{static_cast<int8_t>(-x.i), static_cast<int8_t>(-x.q)};
    default:
      return Sym{static_cast<int8_t>(-x.q), x.i};
  }
}

inline int quadrant(Sym x) {
  const bool neg_i = x.i < 0;
  const bool neg_q = x.q < 0;
  if (!neg_i && !neg_q) return 0;
  if (neg_i && !neg_q) return 1;
  if (neg_i && neg_q) return 2;
  return 3;
}

// one step of x^15 + x^14 + 1: returns the output bit and shifts it in
inline int prbs_step(uint16_t& state) {
  const int out = ((state >> 14) ^ (state >> 13)) & 1;
  state = static_cast<uint16_t>(((state << 1) | out) & 0x7FFF);
  return out;
}

inline int pilot_period(int psel) {
  static constexpr int kPeriods[4] = {28, 56, 112, 224};
  return kPeriods[psel & 3];
}

// M(b) of one sub-block for every b. This is distance() written without
// branches, so that the compiler vectorizes the inner loop.
inline void metric_sub(const Sym* x, uint16_t* metric) {
  int xi[kSub];
  int xq[kSub];
  for (int k = 0; k < kSub; ++k) {
    xi[k] = x[k].i;
    xq[k] = x[k].q;
  }
  for (int b = 0; b < kPhases; ++b) {
    const int c = kRotCos[b];
    const int s = kRotSin[b];
    int sum = 0;
    for (int k = 0; k < kSub; ++k) {
      const int vi = (xi[k] * c + xq[k] * s + 128) >> 8;
      const int vq = (xq[k] * c - xi[k] * s + 128) >> 8;
      const int rank_i = (vi >= -kThreshold) + (vi >= 0) + (vi >= kThreshold);
      const int rank_q = (vq >= -kThreshold) + (vq >= 0) + (vq >= kThreshold);
      int ei = vi - (2 * kLevelInner * rank_i - kLevelOuter);
      int eq = vq - (2 * kLevelInner * rank_q - kLevelOuter);
      ei = ei < -kErrMax ? -kErrMax : (ei > kErrMax ? kErrMax : ei);
      eq = eq < -kErrMax ? -kErrMax : (eq > kErrMax ? kErrMax : eq);
      sum += ei * ei + eq * eq;
    }
    metric[b] = static_cast<uint16_t>(sum);
  }
}

}  // namespace cpr

#endif
