// Unit test of the delay line, event queue and exit correction against an exit model

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_delay.h"
#include "verilated.h"
#if VM_COVERAGE
#include "coverage_dump.h"
#endif

namespace {

constexpr int kLanes = 112;
constexpr int kBackLimit = 16;
constexpr int kQueueDepth = 20;
constexpr int kRotDepth = 10;
constexpr int kDecideDepth = 13;
constexpr int kEventDepth = 16;
constexpr int kOutDepth = 35;
constexpr int kReportLimit = 12;

using Rng = std::mt19937_64;

struct Sym {
  int i = 0;
  int q = 0;
  bool operator==(const Sym& o) const { return i == o.i && q == o.q; }
};

using Lanes = std::array<Sym, kLanes>;

// multiplication by (-j)^k
Sym rotate_quarter(const Sym& x, int k) {
  switch (k & 3) {
    case 0: return x;
    case 1: return {x.q, -x.i};
    case 2: return {-x.i, -x.q};
    default: return {-x.q, x.i};
  }
}

struct Event {
  bool valid = false;
  long pos = 0;
  int value = 0;
};

struct Cycle {
  Lanes stream{};
  bool bypass = false;
  bool frame_start = false;
  bool lock = false;
  bool restart = false;  // a restart at lane 0 of this cycle, issued first
  int restart_value = 0;
  Event event;  // the slip or acquisition event of this cycle's decision
};

struct Output {
  Lanes out{};
  bool frame_start = false;
  bool slip = false;
  bool lock = false;
  int events = 0;
  bool restart = false;
};

// Exit model: each output cycle resolves the events whose positions lie in
// it, in the order they were issued.
std::vector<Output> exit_model(const std::vector<Cycle>& cycles) {
  std::map<long, std::vector<Event>> by_cycle;
  for (long n = 0; n < long(cycles.size()); n++) {
    const Cycle& c = cycles[n];
    if (c.restart) by_cycle[n].push_back({true, n * kLanes, c.restart_value});
    if (c.event.valid) by_cycle[c.event.pos / kLanes].push_back(c.event);
  }
  std::vector<Output> out(cycles.size());
  int c_out = 0;
  for (long m = 0; m < long(cycles.size()); m++) {
    const std::vector<Event>& events = by_cycle[m];
    Output& o = out[m];
    for (int l = 0; l < kLanes; l++) {
      int c = c_out;
      for (const Event& e : events)
        if (e.pos % kLanes <= l) c = e.value;
      const Sym& x = cycles[m].stream[l];
      o.out[l] = cycles[m].bypass ? x : rotate_quarter(x, c);
      if (l == kLanes - 1) c_out = c;
    }
    o.frame_start = cycles[m].frame_start;
    o.slip = !events.empty();
    o.lock = cycles[m].lock;
    o.events = int(events.size()) - cycles[m].restart;
    o.restart = cycles[m].restart;
  }
  return out;
}

// ---------------------------------------------------------------------------
// Stimulus

enum class Mode { kSparse, kEveryCycleNow, kEveryCycleBack16, kPairs, kDense, kNone, kCount };

const char* mode_name(Mode m) {
  switch (m) {
    case Mode::kSparse: return "sparse events";
    case Mode::kEveryCycleNow: return "an event every cycle, back 0";
    case Mode::kEveryCycleBack16: return "an event every cycle, back 16";
    case Mode::kPairs: return "two events in one output cycle";
    case Mode::kDense: return "dense events";
    case Mode::kNone: return "no events";
    default: return "?";
  }
}

struct Generator {
  Rng rng;
  explicit Generator(uint64_t seed) : rng(seed) {}
  int pick(int n) { return int(rng() % uint64_t(n)); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }

  Sym sample(bool bypass) {
    // Derotated symbols lie in -127 to 127; a bypassed input can hold -128.
    int low = bypass ? -128 : -127;
    int span = 127 - low + 1;
    if (pick(6) == 0) {
      static const int kEdges[4] = {-128, -127, 127, 0};
      int a = kEdges[pick(4)];
      int b = kEdges[pick(4)];
      return {std::max(a, low), std::max(b, low)};
    }
    return {low + pick(span), low + pick(span)};
  }
};

struct Tally {
  std::map<std::string, long> cover;
};

// One run after a reset: symbols, strobes and events that keep the rules of
// the detector (positions in order, at most 16 cycles back, at most two per
// output cycle, one per decision).
std::vector<Cycle> make_run(Generator& gen, int length, std::vector<Mode>& modes) {
  std::vector<Cycle> cycles(length);
  std::map<long, int> per_cycle;
  long last_pos = 0;
  bool bypass = gen.pick(4) == 0;
  bool lock = false;
  Mode mode = Mode::kSparse;
  int mode_left = 0;
  modes.assign(length, Mode::kNone);

  auto place = [&](long n, long pos, int value) {
    if (pos < last_pos) pos = last_pos;
    long cycle = pos / kLanes;
    if (cycle > n || cycle < std::max<long>(n - kBackLimit, 0)) return false;
    if (per_cycle[cycle] >= 2) return false;
    per_cycle[cycle]++;
    last_pos = pos;
    cycles[n].event = {true, pos, value};
    return true;
  };

  for (long n = 0; n < length; n++) {
    if (mode_left == 0) {
      mode = Mode(gen.pick(int(Mode::kCount)));
      mode_left = 10 + gen.pick(50);
      if (mode == Mode::kEveryCycleNow) mode_left = 45;
    }
    mode_left--;
    modes[n] = mode;
    if (gen.chance(0.05)) bypass = !bypass;
    if (gen.chance(0.1)) lock = !lock;
    Cycle& c = cycles[n];
    c.bypass = bypass;
    c.lock = lock;
    c.frame_start = gen.chance(0.1);
    for (Sym& x : c.stream) x = gen.sample(bypass);

    // A restart lies at lane 0 of its own cycle and comes before the
    // decision's own event, which it then limits. Restarts are never on
    // consecutive cycles, because the cycle before one has correction off.
    bool restart_allowed = n == 0 || !cycles[n - 1].restart;
    if (restart_allowed && gen.chance(mode == Mode::kPairs ? 0.3 : 0.04)) {
      c.restart = true;
      c.restart_value = gen.pick(4);
      last_pos = n * kLanes;
    }

    long floor_cycle = std::max<long>(n - kBackLimit, 0);
    int value = gen.pick(4);
    switch (mode) {
      case Mode::kSparse:
        if (gen.chance(0.15)) {
          long cycle = floor_cycle + gen.pick(int(n - floor_cycle + 1));
          place(n, cycle * kLanes + gen.pick(kLanes), value);
        }
        break;
      case Mode::kEveryCycleNow:
        place(n, n * kLanes + gen.pick(kLanes), value);
        break;
      case Mode::kEveryCycleBack16:
        if (n >= kBackLimit) place(n, floor_cycle * kLanes + gen.pick(kLanes), value);
        break;
      case Mode::kPairs: {
        // the second event of a pair lands in the cycle of the first,
        // sometimes on the same lane or on the first and last lanes
        const Event& previous = n > 0 ? cycles[n - 1].event : Event();
        if (previous.valid && previous.pos / kLanes >= floor_cycle &&
            per_cycle[previous.pos / kLanes] == 1) {
          long cycle = previous.pos / kLanes;
          int lane_first = int(previous.pos % kLanes);
          int choice = gen.pick(3);
          int lane = choice == 0 ? lane_first : (choice == 1 ? kLanes - 1 : lane_first + gen.pick(kLanes - lane_first));
          place(n, cycle * kLanes + lane, value);
        } else if (gen.chance(0.7)) {
          int back = std::min<long>(n, 1 + gen.pick(kBackLimit - 1));
          int lane = gen.pick(3) == 0 ? 0 : gen.pick(kLanes);
          place(n, (n - back) * kLanes + lane, value);
        }
        break;
      }
      case Mode::kDense:
        if (gen.chance(0.7)) {
          long cycle = floor_cycle + gen.pick(int(n - floor_cycle + 1));
          place(n, cycle * kLanes + gen.pick(kLanes), value);
        }
        break;
      default: break;
    }
  }
  return cycles;
}

// ---------------------------------------------------------------------------
// Bench

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : context_(context), top_(new Vtb_delay(context)) {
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

  void drive_stream(const Lanes& lanes, bool bypass, bool frame_start) {
    for (int w = 0; w < kLanes / 2; w++) {
      uint32_t word = 0;
      for (int h = 0; h < 2; h++) {
        const Sym& x = lanes[2 * w + h];
        uint32_t bits = (uint32_t(uint8_t(x.i)) << 8) | uint32_t(uint8_t(x.q));
        word |= bits << (16 * h);
      }
      top_->stream_i[w] = word;
    }
    top_->bypass_i = bypass;
    top_->frame_start_i = frame_start;
  }

  void drive_event(bool valid, int back, int lane, int value, bool restart, int restart_value) {
    top_->restart_i = restart;
    top_->restart_value_i = uint8_t(restart_value);
    top_->event_valid_i = valid;
    top_->event_back_i = uint8_t(back);
    top_->event_lane_i = uint8_t(lane);
    top_->event_value_i = uint8_t(value);
  }

  void drive_lock(bool lock) { top_->lock_i = lock; }

  Sym out(int lane) const {
    uint32_t word = top_->out_o[lane / 2] >> (16 * (lane % 2));
    return {int(int8_t(uint8_t(word >> 8))), int(int8_t(uint8_t(word)))};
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

  Vtb_delay& top() { return *top_; }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vtb_delay> top_;
};

// largest number of slip and acquisition events issued and not yet at the
// exit, at any edge
int peak_waiting(const std::vector<Cycle>& cycles) {
  int peak = 0;
  for (long t = 0; t < long(cycles.size()); t++) {
    // after the edge that ends period t: issued by decision n <= t - 16,
    // with its cycle still to reach the exit (n - back + 35 > t)
    int waiting = 0;
    for (long n = std::max<long>(0, t - kOutDepth); n <= t - kEventDepth; n++) {
      const Event& e = cycles[n].event;
      if (e.valid && e.pos / kLanes + kOutDepth > t) waiting++;
    }
    peak = std::max(peak, waiting);
  }
  return peak;
}

}  // namespace

int main(int argc, char** argv) {
  std::string name = "cpr_unit_delay";
  uint64_t seed = 1;
  int runs = 8;
  int run_cycles = 600;
  for (int i = 1; i + 1 < argc; i++) {
    std::string arg = argv[i];
    if (arg == "--name") name = argv[++i];
    else if (arg == "--seed") seed = std::strtoull(argv[++i], nullptr, 0);
    else if (arg == "--runs") runs = std::atoi(argv[++i]);
    else if (arg == "--cycles") run_cycles = std::atoi(argv[++i]);
  }

  std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  Generator gen(seed);
  Tally tally;
  long mismatches = 0;
  long checked = 0;
  bool pass = true;
  auto mismatch = [&](const char* text) {
    mismatches++;
    if (mismatches <= kReportLimit) std::printf("mismatch: %s\n", text);
  };
  {
    Bench bench(context.get());
    for (int run = 0; run < runs; run++) {
      int length = run_cycles / 2 + gen.pick(run_cycles);
      std::vector<Mode> modes;
      std::vector<Cycle> cycles = make_run(gen, length, modes);
      std::vector<Output> expected = exit_model(cycles);
      int peak = peak_waiting(cycles);
      tally.cover["peak events waiting >= " + std::to_string(kQueueDepth - 1)] += peak >= kQueueDepth - 1;

      // Reset with random inputs; the outputs stay low throughout.
      bench.set_reset(true);
      int reset_periods = 1 + gen.pick(3);
      for (int i = 0; i < reset_periods; i++) {
        Lanes junk;
        for (Sym& x : junk) x = gen.sample(true);
        bench.drive_stream(junk, gen.pick(2), gen.pick(2));
        bench.drive_event(gen.pick(2), gen.pick(17), gen.pick(kLanes), gen.pick(4), gen.pick(2),
                          gen.pick(4));
        bench.drive_lock(gen.pick(2));
        bench.settle();
        Vtb_delay& top = bench.top();
        if (top.lock_o || top.slip_o || top.frame_start_o) {
          char text[160];
          std::snprintf(text, sizeof text, "run %d: in reset, lock %d slip %d frame start %d", run,
                        top.lock_o, top.slip_o, top.frame_start_o);
          mismatch(text);
        }
        bench.edge();
      }
      bench.set_reset(false);

      // Period p holds cycle p - 10 at the stream input, the lock of cycle
      // p - 13, the event of decision p - 16 and the output of cycle p - 35.
      for (long p = 0; p < length; p++) {
        long c = p - kRotDepth;
        if (c >= 0) {
          bench.drive_stream(cycles[c].stream, cycles[c].bypass, cycles[c].frame_start);
        } else {
          Lanes junk;
          for (Sym& x : junk) x = gen.sample(true);
          bench.drive_stream(junk, false, false);
        }
        long l = p - kDecideDepth;
        bench.drive_lock(l >= 0 ? cycles[l].lock : false);
        long d = p - kEventDepth;
        bool restart = d >= 0 && cycles[d].restart;
        int restart_value = restart ? cycles[d].restart_value : gen.pick(4);
        if (d >= 0 && cycles[d].event.valid) {
          const Event& e = cycles[d].event;
          bench.drive_event(true, int(d - e.pos / kLanes), int(e.pos % kLanes), e.value, restart,
                            restart_value);
        } else {
          bench.drive_event(false, gen.pick(17), gen.pick(kLanes), gen.pick(4), restart, restart_value);
        }
        bench.settle();

        Vtb_delay& top = bench.top();
        long m = p - kOutDepth;
        char text[300];
        if (m < 0) {
          if (top.lock_o || top.slip_o || top.frame_start_o) {
            std::snprintf(text, sizeof text,
                          "run %d period %ld after reset, before the first output: lock %d slip %d "
                          "frame start %d",
                          run, p, top.lock_o, top.slip_o, top.frame_start_o);
            mismatch(text);
          }
        } else {
          const Output& e = expected[m];
          checked++;
          if (top.frame_start_o != e.frame_start || top.slip_o != e.slip || top.lock_o != e.lock) {
            std::snprintf(text, sizeof text,
                          "run %d output cycle %ld (%s): expected frame start %d slip %d lock %d, "
                          "got %d %d %d",
                          run, m, mode_name(modes[m]), e.frame_start, e.slip, e.lock,
                          top.frame_start_o, top.slip_o, top.lock_o);
            mismatch(text);
          }
          int bad = 0;
          int first = -1;
          for (int lane = 0; lane < kLanes; lane++) {
            if (bench.out(lane) == e.out[lane]) continue;
            if (first < 0) first = lane;
            bad++;
          }
          if (bad) {
            Sym got = bench.out(first);
            std::string events;
            if (cycles[m].restart)
              events += " [restart value " + std::to_string(cycles[m].restart_value) + "]";
            for (long n = m; n <= std::min<long>(m + kBackLimit, length - 1); n++) {
              const Event& ev = cycles[n].event;
              if (!ev.valid || ev.pos / kLanes != m) continue;
              events += " [decision " + std::to_string(n) + " back " + std::to_string(n - m) +
                        " lane " + std::to_string(ev.pos % kLanes) + " value " +
                        std::to_string(ev.value) + "]";
            }
            std::snprintf(text, sizeof text,
                          "run %d output cycle %ld (%s, bypass %d): %d lanes differ, first lane %d "
                          "expected (%d, %d) from input (%d, %d), got (%d, %d); events in the "
                          "cycle:%s",
                          run, m, mode_name(modes[m]), cycles[m].bypass, bad, first,
                          e.out[first].i, e.out[first].q, cycles[m].stream[first].i,
                          cycles[m].stream[first].q, got.i, got.q,
                          events.empty() ? " none" : events.c_str());
            mismatch(text);
          }
          if (e.events == 2) tally.cover["two events in one output cycle"]++;
          if (e.restart) tally.cover["restart"]++;
          if (e.restart && e.events == 2) tally.cover["restart and two events in one output cycle"]++;
          if (e.slip && cycles[m].bypass) tally.cover["event in a bypass cycle"]++;
          if (cycles[m].bypass) tally.cover["bypass cycles"]++;
        }
        bench.edge();
      }
      for (long n = 0; n + kOutDepth < length; n++) {
        const Event& e = cycles[n].event;
        if (!e.valid || e.pos / kLanes + kOutDepth >= length) continue;
        long back = n - e.pos / kLanes;
        if (back == 0) tally.cover["event back 0"]++;
        if (back == kBackLimit) tally.cover["event back 16"]++;
        if (e.pos % kLanes == 0) tally.cover["event at lane 0"]++;
        if (e.pos % kLanes == kLanes - 1) tally.cover["event at lane 111"]++;
      }
      if (run > 0) tally.cover["resets in mid-stream"]++;
    }
  }

  const char* needs[] = {"two events in one output cycle",
                         "restart",
                         "restart and two events in one output cycle",
                         "event in a bypass cycle",
                         "bypass cycles",
                         "event back 0",
                         "event back 16",
                         "event at lane 0",
                         "event at lane 111",
                         "resets in mid-stream"};
  std::string full = "peak events waiting >= " + std::to_string(kQueueDepth - 1);
  for (const char* need : needs) {
    long have = tally.cover.count(need) ? tally.cover[need] : 0;
    std::printf("%s: %ld\n", need, have);
    if (have == 0) {
      std::printf("not covered: %s\n", need);
      pass = false;
    }
  }
  long full_runs = tally.cover[full];
  std::printf("runs with %d events waiting: %ld\n", kQueueDepth - 1, full_runs);
  if (full_runs == 0) {
    std::printf("not covered: %s\n", full.c_str());
    pass = false;
  }
  std::printf("output cycles checked %ld, mismatches %ld\n", checked, mismatches);
  if (mismatches != 0) pass = false;
  if (context->gotError()) {
    std::printf("an assertion failed\n");
    pass = false;
  }
  std::printf("%s %s\n", pass ? "PASS" : "FAIL", name.c_str());
  return pass ? 0 : 1;
}
