// Framing, pilot slots and pilot PRBS of the carrier recovery, per input cycle

#ifndef CPR_FRAME_REF_H
#define CPR_FRAME_REF_H

#include <array>
#include <cstdint>

namespace cpr_unit {

constexpr int kLanes = 112;
constexpr int kPilotSlots = 4;
constexpr int kPilotSpacing = 28;

struct Settings {
  int k = 2;
  int psel = 1;
  int v = 4;
  int t = 3;
  int f = 256;
  int seed_x = 0x7FFF;
  int seed_y = 0x5A5A;
  bool corr_en = true;
  bool bypass = false;

  bool operator==(const Settings& o) const {
    return k == o.k && psel == o.psel && v == o.v && t == o.t && f == o.f && seed_x == o.seed_x &&
           seed_y == o.seed_y && corr_en == o.corr_en && bypass == o.bypass;
  }
};

inline int pilot_period(int psel) {
  static const int kPeriods[4] = {28, 56, 112, 224};
  return kPeriods[psel & 3];
}

struct FrameInfo {
  bool framed = false;
  bool boundary = false;
  bool accepted = false;
  bool votes = false;
  int pilot = 0;   // bit p: lane 28p holds a pilot
  int sign_x = 0;  // bit 2p: I of slot p is negative, bit 2p + 1: Q
  int sign_y = 0;
};

struct FrameReport {
  bool accepted = false;
  bool missing = false;
  bool unexpected = false;
  bool framed = false;  // framing confirmed after the cycle
};

struct FrameCycle {
  FrameInfo info;
  FrameReport report;
  Settings settings;  // the set of the cycle
  int fc = -1;        // -1 before the first frame
  int state = 0;
};

// PRBS x^15 + x^14 + 1, one output bit per step
inline int prbs_step(int& state) {
  int out = ((state >> 14) ^ (state >> 13)) & 1;
  state = ((state << 1) | out) & 0x7FFF;
  return out;
}

class FrameRef {
 public:
  enum State { kNone = 0, kConfirmed = 1, kDoubt = 2 };

  FrameRef() { reset(); }

  void reset() {
    state_ = kNone;
    fc_ = 0;
    current_ = Settings();
    candidate_ = false;
    candidate_cycle_ = 0;
    candidate_f_ = 0;
    cycle_ = 0;
    prbs_ = {0, 0};
  }

  const Settings& current() const { return current_; }

  // One input cycle with its frame-start bit. `active` is the set that a
  // snapshot takes on this cycle.
  FrameCycle step(bool frame_start, const Settings& active) {
    FrameCycle out;
    bool accepted = false;
    bool boundary = false;
    if (state_ == kNone) {
      if (frame_start) {
        accepted = true;
        boundary = true;
        state_ = kConfirmed;
        fc_ = 0;
      }
    } else {
      bool expected = fc_ == current_.f - 1;
      if (expected) {
        fc_ = 0;
        boundary = true;
        if (frame_start) {
          accepted = true;
          state_ = kConfirmed;
          candidate_ = false;
        } else {
          out.report.missing = true;
          state_ = kDoubt;
        }
      } else if (frame_start && candidate_ && cycle_ - candidate_cycle_ == candidate_f_) {
        accepted = true;
        boundary = true;
        fc_ = 0;
        state_ = kConfirmed;
        candidate_ = false;
      } else if (frame_start) {
        out.report.unexpected = true;
        state_ = kDoubt;
        fc_++;
        candidate_ = true;
        // the F that the candidate would have taken as a snapshot
        candidate_cycle_ = cycle_;
        candidate_f_ = active.f;
      } else {
        fc_++;
        if (candidate_ && cycle_ - candidate_cycle_ >= candidate_f_) candidate_ = false;
      }
    }
    if (accepted) current_ = active;

    FrameInfo& info = out.info;
    info.framed = state_ != kNone;
    info.boundary = boundary;
    info.accepted = accepted;
    info.votes = state_ == kConfirmed;
    if (info.framed) {
      if (boundary) prbs_ = {current_.seed_x, current_.seed_y};
      int period = pilot_period(current_.psel);
      for (int p = 0; p < kPilotSlots; p++) {
        long symbol = long(kLanes) * fc_ + kPilotSpacing * p;
        if (symbol % period != 0) continue;
        info.pilot |= 1 << p;
        info.sign_x |= prbs_step(prbs_[0]) << (2 * p);
        info.sign_x |= prbs_step(prbs_[0]) << (2 * p + 1);
        info.sign_y |= prbs_step(prbs_[1]) << (2 * p);
        info.sign_y |= prbs_step(prbs_[1]) << (2 * p + 1);
      }
    }
    out.report.accepted = accepted;
    out.report.framed = state_ == kConfirmed;
    out.settings = current_;
    out.fc = info.framed ? fc_ : -1;
    out.state = state_;
    cycle_++;
    return out;
  }

 private:
  State state_;
  int fc_;
  Settings current_;
  bool candidate_;
  long candidate_cycle_;
  int candidate_f_;
  long cycle_;
  std::array<int, 2> prbs_;
};

}  // namespace cpr_unit

#endif
