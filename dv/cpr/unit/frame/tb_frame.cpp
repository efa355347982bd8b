// Unit test of the frame flywheel, pilot slots, PRBS and settings snapshot

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_frame.h"
#include "frame_ref.h"
#include "verilated.h"
#if VM_COVERAGE
#include "coverage_dump.h"
#endif

namespace {

using namespace cpr_unit;
using Rng = std::mt19937_64;

constexpr int kReportLimit = 12;

struct Tick {
  bool frame_start = false;
  Settings active;  // the active set in the advance cycle
  int epoch = 0;
  int holds = 0;    // cycles without an advance before this tick's advance
};

struct Builder {
  Rng& rng;
  std::vector<Tick> ticks;
  Settings active;
  int epoch = 0;
  long next_fs = -1;
  double hold_rate = 0.2;

  explicit Builder(Rng& r) : rng(r) {}
  int pick(int n) { return int(rng() % uint64_t(n)); }
  long now() const { return long(ticks.size()); }

  Settings random_settings() {
    Settings s;
    s.k = pick(4);
    s.psel = pick(4);
    s.v = 1 + pick(8);
    s.t = s.v / 2 + 1 + pick(s.v - s.v / 2);
    s.f = pick(3) == 0 ? 1 + pick(3) : 1 + pick(10);
    s.seed_x = 1 + pick(0x7FFF);
    s.seed_y = 1 + pick(0x7FFF);
    s.corr_en = pick(2);
    s.bypass = pick(2);
    return s;
  }

  void run(int count) {
    for (int i = 0; i < count; i++) {
      Tick t;
      t.frame_start = now() == next_fs;
      if (t.frame_start) next_fs += active.f;
      t.active = active;
      t.epoch = epoch;
      t.holds = std::uniform_real_distribution<double>(0.0, 1.0)(rng) < hold_rate ? 1 + pick(3) : 0;
      ticks.push_back(t);
    }
  }

  void commit(const Settings& s) {
    active = s;
    epoch = (epoch + 1) & 0xFFFF;
  }
  void skip_frame_start() { next_fs += active.f; }
  void stray_frame_start() {
    run(1);
    ticks.back().frame_start = true;
  }
  void move_frames(long delta) { next_fs += delta; }
};

struct Run {
  std::string name;
  std::vector<Tick> ticks;
};

std::vector<Run> make_runs(Rng& rng, int random_count) {
  std::vector<Run> runs;
  auto add = [&runs](const std::string& name, Builder& b) { runs.push_back({name, b.ticks}); };

  // pilot slots and PRBS of every P, with a snapshot changing F and seeds
  for (int psel = 0; psel < 4; psel++) {
    Builder b(rng);
    Settings s = b.random_settings();
    s.psel = psel;
    s.f = 5;
    b.commit(s);
    b.next_fs = 7;
    b.run(20);
    s.f = 3;
    s.seed_x = 1 + b.pick(0x7FFF);
    s.seed_y = 1 + b.pick(0x7FFF);
    b.commit(s);
    b.run(20);
    add("P " + std::to_string(pilot_period(psel)), b);
  }

  // F = 1, a frame start every cycle
  {
    Builder b(rng);
    Settings s = b.random_settings();
    s.f = 1;
    b.commit(s);
    b.next_fs = 3;
    b.run(10);
    b.skip_frame_start();
    b.run(10);
    add("F 1", b);
  }

  // framing moved by a framer that changed F after a commit of the new F
  {
    Builder b(rng);
    Settings s = b.random_settings();
    s.f = 5;
    b.commit(s);
    b.next_fs = 1;
    b.run(12);
    s.f = 8;
    b.commit(s);
    b.move_frames(3);
    b.run(30);
    add("framing moved with a new F", b);
  }

  // missing, stray and moved frame starts
  {
    Builder b(rng);
    Settings s = b.random_settings();
    s.f = 6;
    b.commit(s);
    b.next_fs = 2;
    b.run(15);
    b.skip_frame_start();
    b.run(15);
    b.stray_frame_start();
    b.run(15);
    b.move_frames(2);
    b.run(20);
    b.skip_frame_start();
    b.skip_frame_start();
    b.run(30);
    add("framing disturbances", b);
  }

  for (int r = 0; r < random_count; r++) {
    Builder b(rng);
    b.commit(b.random_settings());
    b.next_fs = b.pick(20);
    b.hold_rate = 0.1 * b.pick(4);
    while (b.now() < 150 + r * 5) {
      switch (b.pick(8)) {
        case 0: b.commit(b.random_settings()); break;
        case 1: if (b.pick(3) == 0) b.skip_frame_start(); break;
        case 2: if (b.pick(3) == 0) b.stray_frame_start(); break;
        case 3: if (b.pick(4) == 0) b.move_frames(1 + b.pick(4)); break;
        default: break;
      }
      b.run(1 + b.pick(8));
    }
    add("random " + std::to_string(r), b);
  }
  return runs;
}

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : context_(context), top_(new Vtb_frame(context)) {
    // The reset must fall after time zero to reach flip-flops that are only
    // reset asynchronously.
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->adv_i = 0;
    top_->eval();
  }
  ~Bench() {
#if VM_COVERAGE
    coverage_dump(context_);
#endif
    top_->final();
  }

  void drive(bool adv, bool frame_start, const Settings& s, int epoch) {
    top_->adv_i = adv;
    top_->frame_start_i = frame_start;
    top_->k_i = uint8_t(s.k);
    top_->psel_i = uint8_t(s.psel);
    top_->v_i = uint8_t(s.v);
    top_->t_i = uint8_t(s.t);
    top_->f_i = uint16_t(s.f);
    top_->seed_x_i = uint16_t(s.seed_x);
    top_->seed_y_i = uint16_t(s.seed_y);
    top_->corr_en_i = s.corr_en;
    top_->bypass_i = s.bypass;
    top_->epoch_i = uint16_t(epoch);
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

  Settings settings() const {
    Settings s;
    s.k = top_->k_o;
    s.psel = top_->psel_o;
    s.v = top_->v_o;
    s.t = top_->t_o;
    s.f = top_->f_o;
    s.seed_x = top_->seed_x_o;
    s.seed_y = top_->seed_y_o;
    s.corr_en = top_->corr_en_o;
    s.bypass = top_->bypass_o;
    return s;
  }

  Vtb_frame& top() { return *top_; }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vtb_frame> top_;
};

std::string settings_text(const Settings& s) {
  char text[160];
  std::snprintf(text, sizeof text, "K %d PSEL %d V %d T %d F %d seeds %04x %04x corr %d bypass %d",
                s.k, s.psel, s.v, s.t, s.f, s.seed_x, s.seed_y, s.corr_en, s.bypass);
  return text;
}

// mask of the sign bits of the slots that hold pilots
int sign_mask(int pilot) {
  int mask = 0;
  for (int p = 0; p < kPilotSlots; p++)
    if ((pilot >> p) & 1) mask |= 3 << (2 * p);
  return mask;
}

}  // namespace

int main(int argc, char** argv) {
  std::string name = "cpr_unit_frame";
  uint64_t seed = 1;
  int random_count = 30;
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
  long mismatches = 0;
  std::map<std::string, long> cover;
  bool pass = true;
  {
    Bench bench(context.get());
    Builder noise(rng);
    std::vector<Run> runs = make_runs(rng, random_count);
    for (const Run& run : runs) {
      FrameRef ref;
      std::vector<FrameCycle> expected;
      std::vector<int> epochs;
      int epoch_of_set = -1;
      for (const Tick& t : run.ticks) {
        FrameCycle f = ref.step(t.frame_start, t.active);
        if (f.info.accepted) epoch_of_set = t.epoch;
        expected.push_back(f);
        epochs.push_back(epoch_of_set);
      }

      auto mismatch = [&](long n, const std::string& what) {
        mismatches++;
        if (mismatches <= kReportLimit) std::printf("mismatch: %s, tick %ld: %s\n", run.name.c_str(), n, what.c_str());
      };

      // reset, with no advance as in the top
      bench.set_reset(true);
      for (int i = 0; i < 2; i++) {
        bench.drive(false, noise.pick(2), noise.random_settings(), noise.pick(0x10000));
        bench.settle();
        bench.edge();
      }
      bench.set_reset(false);
      if (verbose) std::printf("%s: reset released at time %ld\n", run.name.c_str(), long(context->time()));

      long last = -1;  // the tick at depth 1
      for (long n = 0; n < long(run.ticks.size()); n++) {
        const Tick& t = run.ticks[n];
        for (int h = 0; h <= t.holds; h++) {
          bool adv = h == t.holds;
          // the active set may change in any cycle; the advance cycle's is taken
          Settings active = adv ? t.active : noise.random_settings();
          int epoch = adv ? t.epoch : noise.pick(0x10000);
          bench.drive(adv, t.frame_start, active, epoch);
          bench.settle();
          Vtb_frame& top = bench.top();

          bool take = adv && expected[n].info.accepted;
          if (top.take_o != take) {
            mismatch(n, std::string("take expected ") + (take ? "1" : "0") + (adv ? " in the advance cycle" : " in a hold cycle"));
          }
          if (take && t.holds > 0) cover["take after hold cycles"]++;

          char text[400];
          if (last < 0) {
            if (top.framed_o || top.votes_o || top.report_framed_o) {
              std::snprintf(text, sizeof text, "before the first advance: framed %d votes %d report framed %d",
                            top.framed_o, top.votes_o, top.report_framed_o);
              mismatch(n, text);
            }
          } else {
            const FrameCycle& e = expected[last];
            const FrameInfo& i = e.info;
            int mask = sign_mask(i.pilot);
            bool info_ok = top.framed_o == i.framed && top.boundary_o == i.boundary &&
                           top.accepted_o == i.accepted && top.votes_o == i.votes &&
                           top.pilot_o == i.pilot && (top.sign_x_o & mask) == i.sign_x &&
                           (top.sign_y_o & mask) == i.sign_y;
            if (!info_ok) {
              std::snprintf(text, sizeof text,
                            "info (fc %d, P %d) expected framed %d boundary %d accepted %d votes %d "
                            "pilot %x sign_x %02x sign_y %02x, got %d %d %d %d %x %02x %02x",
                            e.fc, pilot_period(e.settings.psel), i.framed, i.boundary, i.accepted,
                            i.votes, i.pilot, i.sign_x, i.sign_y, top.framed_o, top.boundary_o,
                            top.accepted_o, top.votes_o, top.pilot_o, top.sign_x_o & mask,
                            top.sign_y_o & mask);
              mismatch(last, text);
            }
            const FrameReport& r = e.report;
            if (top.report_accepted_o != r.accepted || top.report_missing_o != r.missing ||
                top.report_unexpected_o != r.unexpected || top.report_framed_o != r.framed) {
              std::snprintf(text, sizeof text,
                            "report expected accepted %d missing %d unexpected %d framed %d, got %d %d %d %d",
                            r.accepted, r.missing, r.unexpected, r.framed, top.report_accepted_o,
                            top.report_missing_o, top.report_unexpected_o, top.report_framed_o);
              mismatch(last, text);
            }
            Settings got = bench.settings();
            if (!(got == e.settings)) {
              mismatch(last, "settings expected " + settings_text(e.settings) + ", got " + settings_text(got));
            }
            if (epochs[last] >= 0 && top.epoch_o != epochs[last]) {
              std::snprintf(text, sizeof text, "epoch expected %d, got %d", epochs[last], top.epoch_o);
              mismatch(last, text);
            }
          }
          bench.edge();
          if (adv) last = n;
        }
        const FrameCycle& e = expected[n];
        if (e.report.accepted) cover["accepted"]++;
        if (e.report.missing) cover["missing"]++;
        if (e.report.unexpected) cover["unexpected"]++;
        if (e.info.accepted && n > 0 && expected[n - 1].state == FrameRef::kDoubt && e.info.boundary &&
            expected[n - 1].fc != expected[n - 1].settings.f - 1)
          cover["framing moved"]++;
        if (e.info.accepted && n > 0 && expected[n - 1].state == FrameRef::kDoubt && e.info.boundary &&
            expected[n - 1].fc != expected[n - 1].settings.f - 1 && e.settings.f != expected[n - 1].settings.f)
          cover["framing moved with a new F"]++;
        if (e.info.accepted && n > 0 && !(expected[n - 1].settings == e.settings)) cover["set changed by a snapshot"]++;
        if (e.info.pilot) cover["pilots at P " + std::to_string(pilot_period(e.settings.psel))]++;
        if (e.settings.f == 1 && e.info.accepted) cover["F 1"]++;
      }
      if (&run != &runs.front()) cover["resets in mid-stream"]++;
    }
  }

  const char* needs[] = {"accepted", "missing", "unexpected", "framing moved", "framing moved with a new F",
                         "set changed by a snapshot",
                         "pilots at P 28", "pilots at P 56", "pilots at P 112", "pilots at P 224",
                         "F 1", "take after hold cycles", "resets in mid-stream"};
  for (const char* need : needs) {
    long have = cover.count(need) ? cover[need] : 0;
    std::printf("%s: %ld\n", need, have);
    if (have == 0) {
      std::printf("not covered: %s\n", need);
      pass = false;
    }
  }
  std::printf("mismatches %ld\n", mismatches);
  if (mismatches != 0) pass = false;
  if (context->gotError()) {
    std::printf("an assertion failed\n");
    pass = false;
  }
  std::printf("%s %s\n", pass ? "PASS" : "FAIL", name.c_str());
  return pass ? 0 : 1;
}
