// Unit test of the pilot detector against a reference of its voting, position and event rules

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_pilot.h"
#include "frame_ref.h"
#include "verilated.h"
#if VM_COVERAGE
#include "coverage_dump.h"
#endif

namespace {

using namespace cpr_unit;

constexpr int kNumSub = 7;
constexpr int kSub = 16;
constexpr int kHistory = 8;
constexpr int kBackLimit = 16;
constexpr int kRotDepth = 10;
constexpr int kDecideDepth = 13;
constexpr int kEventDepth = 16;
constexpr int kReportLimit = 12;

using Rng = std::mt19937_64;

struct Sym {
  int i = 0;
  int q = 0;
};

// quadrant from the sign bits, zero counted as positive
int quadrant(bool negative_i, bool negative_q) {
  if (!negative_i && !negative_q) return 0;
  if (negative_i && !negative_q) return 1;
  if (negative_i && negative_q) return 2;
  return 3;
}

int quadrant(const Sym& y) { return quadrant(y.i < 0, y.q < 0); }

int sent_quadrant(int sign, int slot) {
  return quadrant((sign >> (2 * slot)) & 1, (sign >> (2 * slot + 1)) & 1);
}

// what the detector sees of one cycle at its input depth
struct CycleIn {
  FrameInfo info;
  Settings settings;
  std::array<Sym, kPilotSlots> pilot{};
  int sign = 0;
  int up = 0;
  int down = 0;
  int garbage_x = 0;
  int garbage_y = 0;
};

// ---------------------------------------------------------------------------
// Reference detector

struct HistoryPilot {
  long pos = 0;
  int r = 0;
  long down = -1;  // last step of each kind in the pilot's interval
  long up = -1;
  long start = 0;  // first symbol of the interval
  std::string seeded_by;  // the declaration whose cycle held the pilot, if any
};

struct Decision {
  bool slip = false;
  bool acq = false;
  bool loss = false;
  bool lock = false;
  int pilots = 0;
  int mismatches = 0;
  bool event = false;
  long pos = 0;
  int value = 0;
  bool restart = false;
  int restart_value = 0;

  // for the cover points and the failure reports
  int k = -1;
  std::string rule;
  bool first = false;
  bool limited_back = false;
  bool limited_event = false;
  bool corr_on = false;
  bool beyond_history = false;  // the start came from a pilot the history no longer holds
  std::string a_seeded_by;      // a came from the cycle of this earlier declaration
  std::string history;
};

class Detector {
 public:
  Detector() { reset(); }

  void reset() {
    c_ref_ = 0;
    locked_ = false;
    history_.clear();
    searched_.clear();
    interval_start_ = 0;
    last_down_ = -1;
    last_up_ = -1;
    acquired_ = false;
    has_event_ = false;
    last_event_ = 0;
    previous_corr_en_ = Settings().corr_en;
  }

  Decision step(long n, const CycleIn& in) {
    Decision d;

    // steps and pilots in symbol order; a pilot closes the interval that
    // holds the steps at or before it
    std::vector<HistoryPilot> fresh;
    for (int lane = 0; lane < kLanes; lane++) {
      long pos = long(kLanes) * n + lane;
      if (lane % kSub == 0) {
        int j = lane / kSub;
        if ((in.down >> j) & 1) last_down_ = pos;
        if ((in.up >> j) & 1) last_up_ = pos;
      }
      if (lane % kPilotSpacing == 0 && ((in.info.pilot >> (lane / kPilotSpacing)) & 1)) {
        int slot = lane / kPilotSpacing;
        int o = (quadrant(in.pilot[slot]) - sent_quadrant(in.sign, slot)) & 3;
        HistoryPilot p;
        p.pos = pos;
        p.r = (o - c_ref_) & 3;
        p.down = last_down_;
        p.up = last_up_;
        p.start = interval_start_;
        fresh.push_back(p);
        interval_start_ = pos + 1;
        last_down_ = -1;
        last_up_ = -1;
      }
    }

    // Correction turned on at a frame start: a restart at lane 0 with c_ref
    // before this cycle's declaration. It is the previous event of the
    // declaration's own event.
    if (in.info.accepted && in.settings.corr_en && !previous_corr_en_) {
      d.restart = true;
      d.restart_value = c_ref_;
      d.corr_on = true;
      has_event_ = true;
      last_event_ = long(kLanes) * n;
    }
    previous_corr_en_ = in.settings.corr_en;

    bool declared_with_event = false;
    long start = 0;
    if (in.info.votes && !fresh.empty()) {
      d.pilots = int(fresh.size());
      for (const HistoryPilot& p : fresh) {
        d.mismatches += p.r != 0;
        history_.push_back(p);
        searched_.push_back(p);
      }
      while (int(history_.size()) > kHistory) history_.pop_front();
      d.history = describe();

      std::array<int, 4> count{};
      int used = std::min<int>(in.settings.v, int(history_.size()));
      for (int h = int(history_.size()) - used; h < int(history_.size()); h++) count[history_[h].r]++;
      int reached = -1;
      for (int k = 0; k < 4; k++)
        if (count[k] >= in.settings.t) reached = k;

      if (!locked_ && reached >= 0) {
        d.acq = true;
        d.k = reached;
      } else if (locked_ && reached > 0) {
        d.slip = true;
        d.k = reached;
      } else if (locked_ && count[1] + count[2] + count[3] >= in.settings.t) {
        d.loss = true;
      }

      if (d.slip || d.acq) {
        long floor_back = long(kLanes) * std::max<long>(n - kBackLimit, 0);
        if (d.acq && !acquired_) {
          d.first = true;
          d.rule = "first";
          start = floor_back;
        } else {
          start = position(d.k, d.rule, d.beyond_history, d.a_seeded_by);
        }
        if (start < floor_back) {
          d.limited_back = true;
          start = floor_back;
        }
        if (has_event_ && start < last_event_) {
          d.limited_event = true;
          start = last_event_;
        }
        c_ref_ = (c_ref_ + d.k) & 3;
        locked_ = true;
        acquired_ = acquired_ || d.acq;
        history_.clear();

        // The search restarts from this cycle's pilots, taken again against
        // the new c_ref.
        searched_.clear();
        for (HistoryPilot p : fresh) {
          p.r = (p.r - d.k) & 3;
          p.seeded_by = d.slip ? "a slip" : "an acquisition";
          searched_.push_back(p);
        }
        declared_with_event = in.settings.corr_en;
      } else if (d.loss) {
        locked_ = false;
        history_.clear();
        searched_.clear();
      }
    }

    if (declared_with_event) {
      d.event = true;
      d.pos = start;
      d.value = c_ref_;
      if (has_event_ && d.pos < last_event_) std::printf("reference: events out of order\n");
      has_event_ = true;
      last_event_ = d.pos;
    }
    d.lock = locked_;
    return d;
  }

  int c_ref() const { return c_ref_; }
  bool locked() const { return locked_; }

 private:
  // Start of a slip of k, or of a relock, searched among the pilots since
  // the last declaration. The agreeing pilot can be older than the history
  // keeps, or come from the cycle of the declaration before.
  long position(int k, std::string& rule, bool& beyond_history, std::string& a_seeded_by) const {
    auto right_step = [k](const HistoryPilot& p) -> long {
      if (k == 1) return p.down;
      if (k == 3) return p.up;
      return -1;
    };
    const int count = int(searched_.size());
    int a = -1;
    for (int h = 0; h < count; h++)
      if (searched_[h].r == 0) a = h;
    const HistoryPilot& used = searched_[std::max(a, 0)];
    beyond_history = used.seeded_by.empty() && std::max(a, 0) < count - int(history_.size());
    if (a >= 0) a_seeded_by = searched_[a].seeded_by;
    if (a >= 0 && a + 1 < count) {
      const HistoryPilot& next = searched_[a + 1];
      bool gap = next.start != searched_[a].pos + 1;
      long s = right_step(next);
      if (!gap && s >= 0) {
        rule = "after-a-step";
        return s;
      }
      rule = gap ? (s >= 0 ? "after-a-gap-step" : "after-a-gap") : "after-a";
      return searched_[a].pos + 1;
    }
    if (a >= 0) {
      rule = "a-newest";
      return searched_[a].pos + 1;
    }
    long s = right_step(searched_.front());
    if (s >= 0) {
      rule = "first-step";
      return s;
    }
    rule = "first-start";
    return searched_.front().start;
  }

  std::string describe() const {
    std::string text = " " + std::to_string(searched_.size()) + " searched,";
    char buffer[96];
    for (const HistoryPilot& p : history_) {
      std::snprintf(buffer, sizeof buffer, " [pos %ld r %d start %ld down %ld up %ld]", p.pos, p.r,
                    p.start, p.down, p.up);
      text += buffer;
    }
    return text;
  }

  int c_ref_;
  bool locked_;
  std::deque<HistoryPilot> history_;
  std::vector<HistoryPilot> searched_;
  long interval_start_;
  long last_down_;
  long last_up_;
  bool acquired_;
  bool has_event_;
  long last_event_;
  bool previous_corr_en_;
};

// ---------------------------------------------------------------------------
// Stimulus

struct Stim {
  bool frame_start = false;
  Settings active;
  std::array<int, kPilotSlots> o{};  // offset of each slot's pilot against the sent one
  int up = 0;
  int down = 0;
};

Settings make_settings(int psel, int v, int t, int f, bool corr_en) {
  Settings s;
  s.psel = psel;
  s.v = v;
  s.t = t;
  s.f = f;
  s.corr_en = corr_en;
  return s;
}

// Builds the input cycles of one run. Frame starts follow the F of the
// active set, so framing stays confirmed unless a case disturbs it.
struct Builder {
  Rng& rng;
  std::vector<Stim> cycles;
  Settings active;
  int channel = 0;
  double noise = 0.0;
  double step_rate = 0.0;
  long next_fs = -1;

  explicit Builder(Rng& r) : rng(r) {}

  int pick(int n) { return int(rng() % uint64_t(n)); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }

  long now() const { return long(cycles.size()); }

  void frames_from(long cycle) { next_fs = cycle; }

  Stim make() {
    Stim s;
    s.frame_start = now() == next_fs;
    if (s.frame_start) next_fs += active.f;
    s.active = active;
    for (int p = 0; p < kPilotSlots; p++) s.o[p] = chance(noise) ? pick(4) : channel;
    for (int j = 0; j < kNumSub; j++) {
      if (!chance(step_rate)) continue;
      if (pick(2)) s.up |= 1 << j;
      else s.down |= 1 << j;
    }
    return s;
  }

  void run(int count) {
    for (int i = 0; i < count; i++) cycles.push_back(make());
  }

  // one cycle with the offsets of its four slots given
  void with(std::array<int, kPilotSlots> o, int down = 0, int up = 0) {
    Stim s = make();
    s.o = o;
    s.down = down;
    s.up = up;
    cycles.push_back(s);
  }

  // The channel turns by delta quarter turns from sub-block j of the next
  // cycle, with the unwrap step that explains it when asked.
  void jump(int delta, int j, bool with_step) {
    Stim s = make();
    channel = (channel + delta) & 3;
    for (int p = 0; p < kPilotSlots; p++)
      if (kPilotSpacing * p >= kSub * j) s.o[p] = channel;
    if (with_step) {
      if (delta == 1) s.down |= 1 << j;
      else if (delta == 3) s.up |= 1 << j;
      else if (pick(2)) s.down |= 1 << j;
      else s.up |= 1 << j;
    }
    cycles.push_back(s);
  }

  void skip_frame_start() { next_fs += active.f; }
  void stray_frame_start() {
    Stim s = make();
    s.frame_start = true;
    cycles.push_back(s);
  }
  void move_frames(long delta) { next_fs += delta; }
};

struct Run {
  std::string name;
  std::vector<Stim> cycles;
};

// legal V and T pairs: V/2 < T <= V
std::vector<std::pair<int, int>> vote_pairs() {
  std::vector<std::pair<int, int>> out;
  for (int v = 1; v <= 8; v++)
    for (int t = 1; t <= v; t++)
      if (2 * t > v) out.push_back({v, t});
  return out;
}

std::vector<Run> directed_runs(Rng& rng) {
  std::vector<Run> runs;
  // Every case runs on long enough for its last decision to leave.
  auto add = [&runs](const std::string& name, Builder& b) {
    b.run(kEventDepth + 2);
    runs.push_back({name, b.cycles});
  };

  // acquisition of each k, early and late in the stream
  for (int k = 0; k < 4; k++) {
    Builder b(rng);
    b.active = make_settings(1, 4, 3, 8, true);
    b.channel = k;
    b.frames_from(2 + k);
    b.run(30);
    add("acquire " + std::to_string(k), b);
  }
  {
    Builder b(rng);
    b.active = make_settings(1, 4, 3, 8, true);
    b.channel = 3;
    b.frames_from(40);
    b.run(60);
    add("late first acquisition", b);
  }

  // a slip of each k, from each sub-block, with and without its step
  for (int k = 1; k < 4; k++) {
    for (int with_step = 0; with_step < 2; with_step++) {
      Builder b(rng);
      b.active = make_settings(1, 4, 3, 8, true);
      b.frames_from(1);
      b.run(12);
      b.jump(k, b.pick(kNumSub), with_step);
      b.run(12);
      b.jump(k, b.pick(kNumSub), with_step);
      b.run(14);
      add("slip " + std::to_string(k) + (with_step ? " with step" : " without step"), b);
    }
  }

  // the position rule's branches at P = 56 (slots 0 and 2 carry pilots)
  for (int with_step = 0; with_step < 2; with_step++) {
    Builder b(rng);
    b.active = make_settings(1, 4, 3, 8, true);
    b.frames_from(1);
    b.run(6);
    b.with({0, 0, 1, 0}, with_step ? 1 << 2 : 0);
    b.with({1, 0, 1, 0});
    b.channel = 1;
    b.run(6);
    add(std::string("a followed by a newer pilot") + (with_step ? ", step" : ", no step"), b);
  }
  {
    Builder b(rng);
    b.active = make_settings(1, 4, 3, 8, true);
    b.frames_from(1);
    b.run(6);
    b.with({1, 0, 1, 0}, 1 << 1);
    b.with({1, 0, 0, 0}, 1 << 3);
    b.run(6);
    add("a newest", b);
  }
  for (int with_step = 0; with_step < 2; with_step++) {
    Builder b(rng);
    b.active = make_settings(1, 4, 3, 8, true);
    b.frames_from(1);
    b.run(6);
    b.jump(1, 0, false);
    b.run(1);
    b.jump(1, 0, with_step);
    b.run(8);
    add(std::string("no agreeing pilot") + (with_step ? ", step" : ", no step"), b);
  }

  // loss of lock, then relock with and without an agreeing pilot
  for (int variant = 0; variant < 2; variant++) {
    Builder b(rng);
    b.active = make_settings(1, 4, 3, 8, true);
    b.frames_from(1);
    b.run(6);
    b.with({1, 0, 2, 0});
    b.with({3, 0, 1, 0});
    if (variant == 0) {
      b.channel = 2;
    } else {
      b.with({0, 0, 2, 0}, 0, 1 << 1);
      b.channel = 2;
    }
    b.run(10);
    add(std::string("loss and relock") + (variant ? ", agreeing pilot" : ""), b);
  }

  // P = 28 with V = 8 and T = 6 to 8: four pilots a cycle, so the agreeing
  // pilot has often left the history by the time the vote reaches T
  for (int t = 6; t <= 8; t++) {
    for (int j = 0; j < kNumSub; j++) {
      for (int with_step = 0; with_step < 2; with_step++) {
        Builder b(rng);
        b.active = make_settings(0, 8, t, 64, true);
        b.frames_from(1);
        b.run(6);
        b.jump(1 + b.pick(3), j, with_step);
        b.run(6);
        add("P 28 T " + std::to_string(t) + " jump at sub-block " + std::to_string(j) +
                (with_step ? ", step" : ", no step"),
            b);
      }
    }
  }

  // Loss and relock with no agreeing pilot among the 16 since the loss. The
  // pilots alternate between 1 and 3, so no k reaches T = 6 until the
  // channel settles. The step variant puts a down-step in the interval of
  // the first pilot after the loss.
  for (int with_step = 0; with_step < 2; with_step++) {
    Builder b(rng);
    b.active = make_settings(0, 8, 6, 64, true);
    b.frames_from(1);
    b.run(6);
    b.with({1, 3, 1, 3});
    b.with({1, 3, 1, 3}, with_step ? 1 << 6 : 0);
    for (int i = 0; i < 3; i++) b.with({1, 3, 1, 3});
    b.channel = 1;
    b.run(6);
    add(std::string("relock after 16 disagreeing pilots") + (with_step ? ", step" : ""), b);
  }

  // A second quarter turn soon after a slip, and soon after the first
  // acquisition. The deciding cycle ends with `keep` pilots of the first
  // turn and then pilots of the second, so after the declaration the first
  // ones agree with the new c_ref and the next slip starts after them. The
  // first turn must reach T within the newest 8, so keep >= T - 4.
  for (int t = 5; t <= 7; t++) {
    for (int keep = t - 4; keep <= 3; keep++) {
      Builder b(rng);
      b.active = make_settings(0, 8, t, 64, true);
      b.frames_from(1);
      b.run(6);
      std::vector<int> offsets((4 - (t + 4 - keep) % 4) % 4, 0);
      offsets.insert(offsets.end(), t, 1);
      offsets.insert(offsets.end(), 4 - keep, 2);
      for (size_t i = 0; i < offsets.size(); i += 4)
        b.with({offsets[i], offsets[i + 1], offsets[i + 2], offsets[i + 3]});
      b.channel = 2;
      b.run(8);
      add("second jump after a slip, T " + std::to_string(t) + ", " + std::to_string(keep) +
              " agreeing",
          b);
    }
  }
  for (int t = 5; t <= 7; t++) {
    Builder b(rng);
    b.active = make_settings(0, 8, t, 64, true);
    b.frames_from(3);
    b.run(4);
    std::array<int, kPilotSlots> last{};
    for (int slot = t - 4; slot < kPilotSlots; slot++) last[slot] = 1;
    b.with(last);
    b.channel = 1;
    b.run(8);
    add("second jump after the first acquisition, T " + std::to_string(t), b);
  }
  for (int i = 0; i < 8; i++) {
    Builder b(rng);
    b.active = make_settings(b.pick(2), 4 + b.pick(5), 0, 64, true);
    b.active.t = b.active.v / 2 + 1 + b.pick((b.active.v + 1) / 2);
    b.frames_from(1);
    b.run(8);
    b.jump(1 + b.pick(3), b.pick(kNumSub), b.pick(2));
    b.run(b.pick(3));
    b.jump(1 + b.pick(3), b.pick(kNumSub), b.pick(2));
    b.run(10);
    add("two jumps close together " + std::to_string(i), b);
  }

  // Framing in doubt between a and the next voting pilot, with a jump and
  // a step of the right kind inside the gap. The step lies in the interval
  // of the pilot after a, but that interval does not begin right after a.
  for (int variant = 0; variant < 3; variant++) {
    Builder b(rng);
    b.active = make_settings(2, 4, 3, 7, true);
    b.frames_from(1);
    b.run(22);
    b.skip_frame_start();
    b.run(1);
    b.jump(variant == 2 ? 3 : 1, 2, false);
    b.run(4);
    int step = variant == 1 ? 0 : 1 << 3;
    if (variant == 2) b.with({3, 3, 3, 3}, 0, step);
    else b.with({1, 1, 1, 1}, step);
    b.run(8);
    add(std::string("step after a framing gap") +
            (variant == 1 ? ", no step" : (variant == 2 ? ", up-step" : "")),
        b);
  }

  // A long doubt between the agreeing pilot and the slip takes the start
  // below n - 16, so the limit sets it.
  {
    Builder b(rng);
    b.active = make_settings(1, 4, 3, 20, true);
    b.frames_from(1);
    b.run(41);
    b.skip_frame_start();
    b.run(4);
    b.channel = 1;
    b.run(30);
    add("start limited by n - 16", b);
  }

  // Correction turned on at a frame start, with a slip declared on that
  // cycle, and then a slip whose start lies before that frame start.
  {
    Builder b(rng);
    b.active = make_settings(1, 4, 3, 8, false);
    b.frames_from(2);
    b.run(5);
    b.active.corr_en = true;
    b.run(4);
    b.jump(1, 0, false);
    b.run(10);
    add("declaration on a correction-on frame start", b);
  }
  {
    Builder b(rng);
    b.active = make_settings(3, 4, 3, 8, false);
    b.frames_from(2);
    b.run(5);
    b.active.corr_en = true;
    b.run(2);
    b.jump(1, 0, false);
    b.run(12);
    add("start limited by the correction-on event", b);
  }

  // At P = 28 and V = T = 1 a slip on the restart's cycle f starts at lane
  // 57 of f, and a slip on f + 1 at lane 85 of f, so cycle f holds three
  // boundaries.
  {
    Builder b(rng);
    b.active = make_settings(0, 1, 1, 4, false);
    b.frames_from(2);
    b.run(7);
    b.active.corr_en = true;
    b.run(3);
    b.with({0, 0, 0, 1});
    b.with({2, 2, 2, 2});
    b.channel = 2;
    b.run(6);
    add("restart and two slips in one cycle", b);
  }

  // correction off throughout, then on
  {
    Builder b(rng);
    b.active = make_settings(1, 3, 2, 6, false);
    b.frames_from(0);
    b.run(8);
    for (int i = 0; i < 4; i++) {
      b.jump(1 + b.pick(3), b.pick(kNumSub), b.pick(2));
      b.run(6);
    }
    b.active.corr_en = true;
    b.run(10);
    b.jump(2, 3, false);
    b.run(10);
    add("correction off", b);
  }

  // every V and T, with noisy pilots and jumps, P cycling through its values
  int index = 0;
  for (auto [v, t] : vote_pairs()) {
    Builder b(rng);
    b.active = make_settings(index % 4, v, t, 4 + b.pick(8), b.pick(4) != 0);
    b.noise = 0.15;
    b.step_rate = 0.1;
    b.frames_from(b.pick(4));
    for (int i = 0; i < 6; i++) {
      b.run(10 + b.pick(10));
      b.jump(1 + b.pick(3), b.pick(kNumSub), b.pick(2));
    }
    b.run(10);
    add("V " + std::to_string(v) + " T " + std::to_string(t), b);
    index++;
  }

  // V = T = 1 at P = 28 with random offsets: a declaration every cycle
  {
    Builder b(rng);
    b.active = make_settings(0, 1, 1, 5, true);
    b.noise = 1.0;
    b.step_rate = 0.3;
    b.frames_from(0);
    b.run(120);
    add("a declaration every cycle", b);
  }

  // P = 224, a pilot every other cycle, with all eight in the vote
  {
    Builder b(rng);
    b.active = make_settings(3, 8, 5, 9, true);
    b.noise = 0.1;
    b.step_rate = 0.1;
    b.frames_from(3);
    for (int i = 0; i < 4; i++) {
      b.run(30);
      b.jump(1 + b.pick(3), b.pick(kNumSub), true);
    }
    b.run(30);
    add("P = 224", b);
  }

  // framing disturbances: a missing frame start, a stray one, and framing
  // moved to a new position, with the channel turning in between
  {
    Builder b(rng);
    b.active = make_settings(1, 4, 3, 7, true);
    b.step_rate = 0.05;
    b.frames_from(2);
    b.run(20);
    b.skip_frame_start();
    b.run(10);
    b.jump(1, 2, true);
    b.run(10);
    b.stray_frame_start();
    b.run(12);
    b.jump(3, 5, true);
    b.move_frames(3);
    b.run(25);
    add("framing disturbances", b);
  }
  return runs;
}

std::vector<Run> random_runs(Rng& rng, int count) {
  std::vector<Run> runs;
  auto pairs = vote_pairs();
  for (int r = 0; r < count; r++) {
    Builder b(rng);
    auto random_settings = [&]() {
      auto [v, t] = pairs[b.pick(int(pairs.size()))];
      Settings s = make_settings(b.pick(4), v, t, 1 + b.pick(12), b.pick(5) != 0);
      s.k = b.pick(4);
      s.seed_x = 1 + b.pick(0x7FFF);
      s.seed_y = 1 + b.pick(0x7FFF);
      s.bypass = b.pick(4) == 0;
      return s;
    };
    b.active = random_settings();
    b.channel = b.pick(4);
    b.noise = b.pick(3) == 0 ? 0.5 : 0.05 * b.pick(4);
    b.step_rate = 0.05 * b.pick(5);
    b.frames_from(b.pick(30));
    int length = 100 + b.pick(400);
    while (b.now() < length) {
      switch (b.pick(8)) {
        case 0: b.jump(1 + b.pick(3), b.pick(kNumSub), b.pick(3) != 0); break;
        case 1: b.active = random_settings(); break;
        case 2: if (b.pick(4) == 0) b.skip_frame_start(); break;
        case 3: if (b.pick(4) == 0) b.stray_frame_start(); break;
        case 4: if (b.pick(6) == 0) b.move_frames(1 + b.pick(5)); break;
        case 5: b.noise = b.pick(3) == 0 ? 0.6 : 0.05 * b.pick(4); break;
        default: break;
      }
      b.run(1 + b.pick(12));
    }
    b.run(kEventDepth + 2);
    runs.push_back({"random " + std::to_string(r), b.cycles});
  }
  return runs;
}

// symbol of the given quadrant, zero now and then to check the sign rule
Sym point_in(Rng& rng, int quad) {
  auto magnitude = [&rng]() {
    int choice = int(rng() % 8);
    if (choice == 0) return 0;
    if (choice < 4) return 48 + int(rng() % 21) - 10;
    return int(rng() % 128);
  };
  auto negative = [&rng]() { return -1 - int(rng() % 127); };
  bool neg_i = quad == 1 || quad == 2;
  bool neg_q = quad == 2 || quad == 3;
  Sym y;
  y.i = neg_i ? negative() : magnitude();
  y.q = neg_q ? negative() : magnitude();
  return y;
}

// ---------------------------------------------------------------------------
// Bench

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : context_(context), top_(new Vtb_pilot(context)) {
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

  void drive(const CycleIn& in) {
    top_->framed_i = in.info.framed;
    top_->boundary_i = in.info.boundary;
    top_->accepted_i = in.info.accepted;
    top_->votes_i = in.info.votes;
    top_->pilot_slot_i = uint8_t(in.info.pilot);
    top_->info_sign_x_i = uint8_t(in.garbage_x);
    top_->info_sign_y_i = uint8_t(in.garbage_y);
    uint64_t pilots = 0;
    for (int p = 0; p < kPilotSlots; p++) {
      uint64_t bits = (uint64_t(uint8_t(in.pilot[p].i)) << 8) | uint64_t(uint8_t(in.pilot[p].q));
      pilots |= bits << (16 * p);
    }
    top_->pilot_i = pilots;
    top_->sign_i = uint8_t(in.sign);
    top_->step_up_i = uint8_t(in.up);
    top_->step_down_i = uint8_t(in.down);
    const Settings& s = in.settings;
    top_->k_i = uint8_t(s.k);
    top_->psel_i = uint8_t(s.psel);
    top_->v_i = uint8_t(s.v);
    top_->t_i = uint8_t(s.t);
    top_->f_i = uint16_t(s.f);
    top_->seed_x_i = uint16_t(s.seed_x);
    top_->seed_y_i = uint16_t(s.seed_y);
    top_->corr_en_i = s.corr_en;
    top_->bypass_i = s.bypass;
  }

  void set_reset(bool active) {
    top_->rst_ni = active ? 0 : 1;
    top_->eval();
  }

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

  Vtb_pilot& top() { return *top_; }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vtb_pilot> top_;
};

struct Expected {
  Decision decision;
  long cycle = 0;
  int v = 0;
  int t = 0;
  int period = 0;
  bool corr_en = false;
};

class Checker {
 public:
  explicit Checker(Rng& rng) : rng_(rng) {}

  long mismatches = 0;
  bool verbose = false;
  std::map<std::string, long> cover;

  // Runs one case after a reset. Cycles whose results leave after the end of
  // the case are cut by the next case's reset.
  void run_case(Bench& bench, const Run& run) {
    FrameRef frame;
    Detector detector;
    std::vector<CycleIn> inputs;
    std::vector<Expected> expected;
    int x_or_y = int(rng_() % 2);
    for (long n = 0; n < long(run.cycles.size()); n++) {
      const Stim& s = run.cycles[n];
      FrameCycle f = frame.step(s.frame_start, s.active);
      CycleIn in;
      in.info = f.info;
      in.settings = f.settings;
      in.sign = x_or_y ? f.info.sign_y : f.info.sign_x;
      in.garbage_x = int(rng_() & 0xFF);
      in.garbage_y = int(rng_() & 0xFF);
      for (int p = 0; p < kPilotSlots; p++) {
        if ((f.info.pilot >> p) & 1) {
          in.pilot[p] = point_in(rng_, (sent_quadrant(in.sign, p) + s.o[p]) & 3);
        } else {
          in.pilot[p] = {int(rng_() % 255) - 127, int(rng_() % 255) - 127};
        }
      }
      in.up = s.up;
      in.down = s.down;
      Expected e;
      e.decision = detector.step(n, in);
      e.cycle = n;
      e.v = in.settings.v;
      e.t = in.settings.t;
      e.period = pilot_period(in.settings.psel);
      e.corr_en = in.settings.corr_en;
      inputs.push_back(in);
      expected.push_back(e);
      if (f.info.pilot && !f.info.votes) cover["pilots in cycles that do not vote"]++;
    }

    // reset with garbage on the inputs
    bench.set_reset(true);
    int reset_periods = 1 + int(rng_() % 3);
    for (int i = 0; i < reset_periods; i++) {
      bench.drive(garbage());
      bench.settle();
      bench.edge();
    }
    bench.set_reset(false);

    // Period p holds cycle p - 10 at the input depth, the report of cycle
    // p - 13 and the event of cycle p - 16.
    long periods = long(run.cycles.size());
    for (long p = 0; p < periods; p++) {
      long c = p - kRotDepth;
      bench.drive(c >= 0 ? inputs[c] : before_stream());
      bench.settle();
      check_report(bench, run, p - kDecideDepth, expected);
      check_event(bench, run, p - kEventDepth, expected);
      bench.edge();
    }
    for (long n = 0; n + kEventDepth < periods; n++) tally(expected[n]);
    if (verbose) {
      for (long n = 0; n + kEventDepth < periods; n++) {
        const Decision& d = expected[n].decision;
        if (!(d.slip || d.acq || d.loss || d.restart)) continue;
        std::printf("%s: cycle %ld %s k %d%s%s", run.name.c_str(), n,
                    d.slip ? "slip" : (d.acq ? "acquisition" : (d.loss ? "loss" : "restart only")), d.k,
                    d.rule.empty() ? "" : (" rule " + d.rule).c_str(), d.restart ? " restart" : "");
        if (d.event) std::printf(" event back %ld lane %ld value %d", n - d.pos / kLanes, d.pos % kLanes, d.value);
        std::printf("\n");
      }
    }

    // boundaries that fall in one cycle
    std::map<long, std::pair<int, int>> in_cycle;  // restarts, other events
    for (long n = 0; n + kEventDepth < periods; n++) {
      const Decision& d = expected[n].decision;
      if (d.restart) in_cycle[n].first++;
      if (d.event) in_cycle[d.pos / kLanes].second++;
    }
    for (const auto& [cycle, count] : in_cycle) {
      if (count.second == 2) cover["two events in one cycle"]++;
      if (count.first == 1 && count.second == 2) cover["restart and two events in one cycle"]++;
      if (count.second > 2) std::printf("reference: more than two events in cycle %ld\n", cycle);
    }
  }

 private:
  CycleIn garbage() {
    CycleIn in;
    in.info.framed = rng_() & 1;
    in.info.boundary = rng_() & 1;
    in.info.accepted = rng_() & 1;
    in.info.votes = rng_() & 1;
    in.info.pilot = int(rng_() & 0xF);
    in.sign = int(rng_() & 0xFF);
    in.up = int(rng_() & 0x7F);
    in.down = int(rng_() & 0x7F);
    for (auto& y : in.pilot) y = {int(rng_() % 255) - 127, int(rng_() % 255) - 127};
    return in;
  }

  // A cycle before stream index 0 holds no frame, no pilot and the reset
  // set. Its steps are random, because no interval reaches before position 0.
  CycleIn before_stream() {
    CycleIn in;
    in.sign = int(rng_() & 0xFF);
    in.up = int(rng_() & 0x7F);
    in.down = int(rng_() & 0x7F);
    for (auto& y : in.pilot) y = {int(rng_() % 255) - 127, int(rng_() % 255) - 127};
    return in;
  }

  void report_case(const Run& run, const Expected& e, const std::string& what) {
    mismatches++;
    if (mismatches > kReportLimit) return;
    std::printf("mismatch: %s, cycle %ld (V %d T %d P %d corr %d): %s\n", run.name.c_str(), e.cycle,
                e.v, e.t, e.period, e.corr_en, what.c_str());
    if (!e.decision.history.empty())
      std::printf("  history after the cycle's pilots:%s\n", e.decision.history.c_str());
  }

  void check_report(Bench& bench, const Run& run, long n, const std::vector<Expected>& expected) {
    Vtb_pilot& top = bench.top();
    char text[256];
    if (n < 0) {
      if (top.slip_o || top.acq_o || top.loss_o || top.lock_o || top.pilots_o || top.mismatches_o) {
        std::snprintf(text, sizeof text, "report of a cycle before stream index 0 is not zero");
        Expected e;
        e.cycle = n;
        report_case(run, e, text);
      }
      return;
    }
    const Decision& d = expected[n].decision;
    bool ok = top.slip_o == d.slip && top.acq_o == d.acq && top.loss_o == d.loss &&
              top.lock_o == d.lock && top.pilots_o == d.pilots && top.mismatches_o == d.mismatches;
    if (ok) return;
    std::snprintf(text, sizeof text,
                  "report expected slip %d acq %d loss %d lock %d pilots %d mismatches %d, "
                  "got slip %d acq %d loss %d lock %d pilots %d mismatches %d",
                  d.slip, d.acq, d.loss, d.lock, d.pilots, d.mismatches, top.slip_o, top.acq_o,
                  top.loss_o, top.lock_o, top.pilots_o, top.mismatches_o);
    report_case(run, expected[n], text);
  }

  void check_event(Bench& bench, const Run& run, long n, const std::vector<Expected>& expected) {
    Vtb_pilot& top = bench.top();
    char text[256];
    if (n < 0) {
      if (top.event_valid_o || top.restart_o) {
        Expected e;
        e.cycle = n;
        report_case(run, e, "event for a cycle before stream index 0");
      }
      return;
    }
    const Decision& d = expected[n].decision;
    long back = d.event ? n - d.pos / kLanes : 0;
    long lane = d.event ? d.pos % kLanes : 0;
    bool ok = top.event_valid_o == d.event && top.restart_o == d.restart;
    if (ok && d.event)
      ok = top.event_back_o == back && top.event_lane_o == lane && top.event_value_o == d.value;
    if (ok && d.restart) ok = top.restart_value_o == d.restart_value;
    if (ok) return;
    std::snprintf(text, sizeof text,
                  "event expected valid %d back %ld lane %ld value %d (position %ld, %s%s) restart %d "
                  "value %d, got valid %d back %d lane %d value %d restart %d value %d",
                  d.event, back, lane, d.value, d.pos,
                  d.slip ? "slip" : (d.acq ? "acquisition" : "none"),
                  d.rule.empty() ? "" : (", rule " + d.rule).c_str(), d.restart, d.restart_value,
                  top.event_valid_o, top.event_back_o, top.event_lane_o, top.event_value_o,
                  top.restart_o, top.restart_value_o);
    report_case(run, expected[n], text);
  }

  void tally(const Expected& e) {
    const Decision& d = e.decision;
    if (d.acq) cover["acquisition of " + std::to_string(d.k)]++;
    if (d.acq && !d.first) cover["relock"]++;
    if (d.slip) cover["slip of " + std::to_string(d.k)]++;
    if (d.loss) cover["loss of lock"]++;
    if (!d.rule.empty()) cover["rule " + d.rule]++;
    if (!d.rule.empty() && d.beyond_history) cover["rule " + d.rule + " beyond the history"]++;
    if (!d.a_seeded_by.empty()) cover["a from the cycle of " + d.a_seeded_by]++;
    if (d.first && e.cycle < kBackLimit) cover["first acquisition before cycle 16"]++;
    if (d.first && e.cycle > kBackLimit) cover["first acquisition after cycle 16"]++;
    if (d.limited_back) cover["start limited by n - 16"]++;
    if (d.limited_event) cover["start limited by the previous event"]++;
    if (d.corr_on) cover["restart event"]++;
    if (d.corr_on && (d.slip || d.acq)) cover["declaration on a correction-on frame start"]++;
    if (d.corr_on && d.event && d.pos == long(kLanes) * e.cycle)
      cover["declaration's event limited by its own restart"]++;
    if ((d.slip || d.acq) && !e.corr_en) cover["declaration with correction off"]++;
    if (d.slip || d.acq || d.loss) {
      cover["declaration at V " + std::to_string(e.v) + " T " + std::to_string(e.t)]++;
      cover["declaration at P " + std::to_string(e.period)]++;
    }
    if (d.event && d.pos / kLanes == e.cycle - kBackLimit) cover["event 16 cycles back"]++;
    if (d.event && d.pos / kLanes == e.cycle) cover["event in its own cycle"]++;
    if (d.pilots == 4) cover["four pilots in a cycle"]++;
  }

  Rng& rng_;
};

}  // namespace

int main(int argc, char** argv) {
  std::string name = "cpr_unit_pilot";
  uint64_t seed = 1;
  int random_count = 40;
  bool verbose = false;
  for (int i = 1; i + 1 < argc; i++) {
    std::string arg = argv[i];
    if (arg == "--name") name = argv[++i];
    else if (arg == "--seed") seed = std::strtoull(argv[++i], nullptr, 0);
    else if (arg == "--random") random_count = std::atoi(argv[++i]);
    else if (arg == "--verbose") verbose = std::atoi(argv[++i]) != 0;
  }

  std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  Rng rng(seed);
  bool pass = true;
  Checker checker(rng);
  checker.verbose = verbose;
  {
    Bench bench(context.get());
    std::vector<Run> runs = directed_runs(rng);
    for (Run& r : random_runs(rng, random_count)) runs.push_back(r);
    long cycles = 0;
    for (const Run& run : runs) {
      long before = checker.mismatches;
      checker.run_case(bench, run);
      cycles += long(run.cycles.size());
      if (checker.mismatches != before)
        std::printf("%s: %ld mismatches\n", run.name.c_str(), checker.mismatches - before);
    }
    std::printf("%zu cases, %ld cycles, %ld mismatches\n", runs.size(), cycles, checker.mismatches);
  }

  // cover points
  std::vector<std::string> needs = {
      "acquisition of 0", "acquisition of 1", "acquisition of 2", "acquisition of 3",
      "slip of 1", "slip of 2", "slip of 3", "loss of lock", "relock",
            "rule after-a-step", "rule after-a", "rule a-newest", "rule first-step",
      "rule first-start", "rule after-a-gap", "rule after-a-gap-step",
      "a from the cycle of a slip", "a from the cycle of an acquisition",
      "rule after-a-step beyond the history",
      "rule after-a beyond the history", "rule first-start beyond the history",
      "rule first-step beyond the history", "first acquisition before cycle 16",
      "first acquisition after cycle 16", "start limited by n - 16",
      "start limited by the previous event", "restart event",
      "declaration's event limited by its own restart", "two events in one cycle",
      "restart and two events in one cycle",
      "declaration on a correction-on frame start", "declaration with correction off",
      "pilots in cycles that do not vote", "event 16 cycles back", "event in its own cycle",
      "four pilots in a cycle"};
  for (auto [v, t] : vote_pairs())
    needs.push_back("declaration at V " + std::to_string(v) + " T " + std::to_string(t));
  for (int period : {28, 56, 112, 224}) needs.push_back("declaration at P " + std::to_string(period));
  for (const std::string& need : needs) {
    long have = checker.cover.count(need) ? checker.cover[need] : 0;
    std::printf("%s: %ld\n", need.c_str(), have);
    if (have == 0) {
      std::printf("not covered: %s\n", need.c_str());
      pass = false;
    }
  }
  if (checker.mismatches != 0) pass = false;
  if (context->gotError()) {
    std::printf("an assertion failed\n");
    pass = false;
  }
  std::printf("%s %s\n", pass ? "PASS" : "FAIL", name.c_str());
  return pass ? 0 : 1;
}
