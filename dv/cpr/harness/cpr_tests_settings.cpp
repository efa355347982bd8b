// Top-level tests of commits, settings in service, correction and bypass, and the soak

#include <cmath>
#include <map>

#include "cpr_tests.h"

namespace cpr {
namespace top {

namespace {

constexpr double kPi = 3.14159265358979323846;

bool all(const OutCycle&) { return true; }

void settle(Bench& bench) {
  bench.flush();
  bench.hold_input(true);
  bench.run(8);
}

Settings random_settings(Rng& rng, int f_low, int f_high) {
  static const int kPeriods[] = {28, 56, 112, 224};
  Settings settings;
  settings.k = rng.range(0, 3);
  settings.p = kPeriods[rng.range(0, 3)];
  settings.v = rng.range(1, 8);
  settings.t = rng.range(settings.v / 2 + 1, settings.v);
  settings.f = rng.range(f_low, f_high);
  settings.seed_x = uint16_t(rng.range(1, 0x7FFF));
  settings.seed_y = uint16_t(rng.range(1, 0x7FFF));
  settings.corr_en = rng.chance(0.8);
  settings.bypass = rng.chance(0.25);
  return settings;
}

// Random settings committed at random times. The COMMIT goes out only when
// the channel has not yet made its next frame boundary, so the channel knows
// which frame takes the set.
class CommitPlanner {
 public:
  CommitPlanner(double chance, int f_low, int f_high)
      : chance_(chance), f_low_(f_low), f_high_(f_high) {}

  void step(Bench& bench) {
    if (!shadow_written_) {
      if (bench.apb().idle() && bench.rng().chance(chance_)) {
        pending_ = random_settings(bench.rng(), f_low_, f_high_);
        bench.push_settings(pending_, false);
        shadow_written_ = true;
      }
      return;
    }
    if (!bench.apb().idle()) return;

    // The COMMIT's access phase is next cycle, so the first frame start taken
    // from then on gets the set. We wait while that frame start is already made.
    const bool takes_now = bench.will_take(1);
    Channel& channel = bench.channel();
    if (channel.boundary_made_from(channel.next_index() + (takes_now ? 1 : 0))) return;
    const int64_t frame = channel.frame() + 1;
    bench.apb().write(kRegCommit, 1, 0xF, int64_t(bench.now()) + 1);
    channel.plan_framing(frame, pending_.framing());
    if (verbose) {
      note("cycle %llu: COMMIT for channel frame %lld, EST %s, F %d, seeds %s %s, CTRL %s",
           static_cast<unsigned long long>(bench.now() + 1), static_cast<long long>(frame),
           hex(pending_.est_word()).c_str(), pending_.f, hex(pending_.seed_x).c_str(),
           hex(pending_.seed_y).c_str(), hex(pending_.ctrl_word()).c_str());
    }
    planned_[frame] = pending_;
    last_ = pending_;
    commits_++;
    shadow_written_ = false;
  }

  uint64_t commits() const { return commits_; }
  bool verbose = false;
  const Settings& last() const { return last_; }

  // channel frames up to `last_frame` that run in bypass, from `start` on
  std::set<int64_t> bypass_frames(const Settings& start, int64_t last_frame) const {
    std::set<int64_t> frames;
    Settings current = start;
    for (int64_t frame = 0; frame <= last_frame; frame++) {
      auto it = planned_.find(frame);
      if (it != planned_.end()) current = it->second;
      if (current.bypass) frames.insert(frame);
    }
    return frames;
  }

 private:
  double chance_;
  int f_low_;
  int f_high_;
  bool shadow_written_ = false;
  Settings pending_;
  Settings last_;
  std::map<int64_t, Settings> planned_;
  uint64_t commits_ = 0;
};

uint32_t read_checked(Bench& bench, uint32_t addr, uint32_t want, const char* name) {
  const uint32_t value = bench.read_reg(addr);
  require(value == want, std::string(name) + " reads " + hex(value) + ", expected " + hex(want));
  return value;
}

// records the clock cycle in which each channel frame's frame start was taken
std::shared_ptr<std::map<int64_t, uint64_t>> record_starts(Bench& bench) {
  auto starts = std::make_shared<std::map<int64_t, uint64_t>>();
  bench.on_after([starts](Bench& b) {
    if (b.last_taken() && b.last_sent().frame_cycle == 0 && b.last_sent().frame >= 0) {
      (*starts)[b.last_sent().frame] = b.now() - 1;
    }
  });
  return starts;
}

}  // namespace

void test_commit_frame_start(const TestRun& run) {
  BenchOptions options;
  options.channel = steady_channel();
  auto bench = make_bench(run, options);
  Settings base;
  base.f = 32;
  commit_now(*bench, base);
  auto starts = record_starts(*bench);
  bench->set_gaps(0.2, 3);
  bench->hold_input(false);

  // frame 5 takes A through a COMMIT in its frame start's taken cycle
  Settings a = base;
  a.bypass = true;
  a.seed_x = 0x1234;
  a.seed_y = 0x0F0F;
  a.k = 0;
  bench->push_settings(a, false);
  bench->channel().plan_framing(5, a.framing());
  XferSlot on_time = commit_at_start(*bench, 5, 0);
  run_to_frame(*bench, 5);
  bench->run(2);
  require(*on_time && (*on_time)->done && (*on_time)->access_cycle == starts->at(5),
          "the COMMIT did not meet frame 5's frame start");
  read_checked(*bench, kRegStatus, kStatusFramed | kStatusLockX | kStatusLockY,
               "STATUS after the meeting COMMIT");
  read_checked(*bench, kRegEpoch, 2, "EPOCH");
  read_checked(*bench, kRegActCtrl, a.ctrl_word(), "ACT_CTRL");
  read_checked(*bench, kRegActSeedX, a.seed_x, "ACT_SEED_X");
  note("a COMMIT in the taken cycle of a frame start: that frame takes the new set, PENDING 0");

  // frame 9 keeps A because the COMMIT comes one cycle late, and frame 10 takes B
  Settings b = base;
  b.seed_x = 0x2222;
  b.seed_y = 0x3333;
  b.p = 28;
  bench->push_settings(b, false);
  bench->channel().plan_framing(10, b.framing());
  XferSlot late = commit_at_start(*bench, 9, 1);
  run_to_frame(*bench, 9);
  bench->run(1);
  require(*late && (*late)->done && (*late)->access_cycle == starts->at(9) + 1,
          "the COMMIT did not land one cycle after frame 9's frame start");
  read_checked(*bench, kRegStatus, kStatusPending | kStatusFramed | kStatusLockX | kStatusLockY,
               "STATUS after the late COMMIT");

  // frame 10's frame start clears PENDING at the edge that ends the cycle after it
  auto around = std::make_shared<std::vector<ApbXferPtr>>();
  bench->on_before([around](Bench& b) {
    const SentCycle* next = nullptr;
    if (!around->empty() || !b.will_take(1, &next) || next->frame != 10 || next->frame_cycle != 0) {
      return;
    }
    around->push_back(b.apb().read(kRegStatus, int64_t(b.now()) + 2));
    around->push_back(b.apb().read(kRegStatus, int64_t(b.now()) + 4));
  });
  run_to_frame(*bench, 10);
  bench->run(4);
  require(around->size() == 2 && (*around)[0]->done && (*around)[1]->done,
          "the reads around frame 10's frame start did not run");
  require(((*around)[0]->rdata & kStatusPending) && !((*around)[1]->rdata & kStatusPending),
          "PENDING reads " + std::to_string((*around)[0]->rdata & 1) + " and " +
              std::to_string((*around)[1]->rdata & 1) +
              " one and three cycles after the frame start, expected 1 and 0");
  note("a COMMIT one cycle after the frame start: that frame keeps the old set, PENDING stays 1");
  note("PENDING reads 1 in the cycle after the next frame start and 0 from the one after");

  // two COMMITs in one frame
  run_to_frame(*bench, 12);
  Settings c = base;
  c.bypass = true;
  Settings d = base;
  d.k = 3;
  d.seed_x = 0x0101;
  d.f = 40;
  bench->push_settings(c);
  bench->push_settings(d);
  bench->channel().plan_framing(13, d.framing());
  bench->wait_apb();
  require(bench->channel().frame() <= 12, "frame 13 began before both COMMITs (test construction)");
  read_checked(*bench, kRegEpoch, 5, "EPOCH after two COMMITs in one frame");
  run_to_frame(*bench, 15);
  settle(*bench);

  report_stream(*bench);
  check_bypass_frames(*bench, {5, 6, 7, 8, 9});
  check_frame_starts(*bench, all);
  require_no_turned(*bench, "commits",
                    [](const OutCycle& out) { return out.frame < 5 || out.frame > 9; });
}

// A COMMIT long before any frame start, and one across missing frame starts
void test_commit_pending(const TestRun& run) {
  BenchOptions options;
  options.channel = steady_channel();
  options.channel.frames_after = 600;
  auto bench = make_bench(run, options);
  bench->hold_input(false);
  bench->run_ticks(50);

  Settings a;
  a.f = 48;
  a.bypass = true;
  a.seed_x = 0x00FF;
  a.seed_y = 0x7F00;
  a.p = 112;
  bench->channel().plan_framing(0, a.framing());
  bench->push_settings(a);
  bench->wait_apb();
  read_checked(*bench, kRegActCtrl, a.ctrl_word(), "ACT_CTRL right after the COMMIT");
  read_checked(*bench, kRegActFrame, uint32_t(a.f), "ACT_FRAME right after the COMMIT");
  int reads = 0;
  while (bench->channel().next_index() < 590) {
    read_checked(*bench, kRegStatus, kStatusPending, "STATUS with no frame start yet");
    reads++;
    bench->run(40);
  }
  note("PENDING read 1 %d times over %llu cycles with no frame start", reads,
       static_cast<unsigned long long>(bench->now()));
  run_to_frame(*bench, 0);
  bench->run(3);
  require((bench->read_reg(kRegStatus) & kStatusPending) == 0,
          "PENDING still set after the frame start");

  // B waits over three missing frame starts and applies at frame 5
  run_to_frame(*bench, 1);
  Settings b = a;
  b.bypass = false;
  b.seed_x = 0x4444;
  b.k = 1;
  bench->channel().plan_framing(2, b.framing());
  for (int64_t frame : {2, 3, 4}) {
    bench->channel().at_cycle(600 + uint64_t(frame) * 48 - 1,
                              [](Channel& c) { c.drop_next_start(); });
  }
  bench->push_settings(b);
  bench->wait_apb();
  for (int64_t frame : {2, 3, 4}) {
    run_to_frame(*bench, frame);
    bench->run(10);
    require(bench->read_reg(kRegStatus) & kStatusPending,
            "PENDING cleared at the missing frame start of frame " + std::to_string(frame));
  }
  run_to_frame(*bench, 5);
  bench->run(3);
  require((bench->read_reg(kRegStatus) & kStatusPending) == 0, "PENDING still set after frame 5");
  bench->run_ticks(100);
  settle(*bench);

  report_stream(*bench);
  check_bypass_frames(*bench, {0, 1, 2, 3, 4});
  check_frame_starts(*bench, all);
  require(bench->read_counter(kCntMissing) == 3, "CNT_MISSING is not 3");
}

// K, P, V, T, F and the seeds changed on chosen frames, consecutive ones
// included, down to F = 1
void test_settings_midstream(const TestRun& run) {
  BenchOptions options;
  options.channel = steady_channel();
  auto bench = make_bench(run, options);
  auto starts = std::make_shared<uint64_t>(0);
  bench->on_after([starts](Bench& b) {
    if (b.last_taken() && b.last_sent().frame_start) ++*starts;
  });

  struct Step {
    int64_t frame;
    int k, p, v, t, f;
    uint16_t seed_x, seed_y;
  };
  const Step steps[] = {
      {0, 2, 56, 4, 3, 48, 0x7FFF, 0x5A5A},  {3, 0, 28, 8, 5, 40, 0x0001, 0x7FFE},
      {5, 3, 224, 2, 2, 33, 0x1357, 0x2468}, {6, 1, 112, 1, 1, 64, 0x4000, 0x0002},
      {7, 2, 56, 6, 4, 20, 0x0ACE, 0x7531},  {9, 3, 28, 4, 3, 24, 0x5555, 0x2AAA},
  };
  for (const Step& step : steps) {
    Settings settings;
    settings.k = step.k;
    settings.p = step.p;
    settings.v = step.v;
    settings.t = step.t;
    settings.f = step.f;
    settings.seed_x = step.seed_x;
    settings.seed_y = step.seed_y;
    if (step.frame == 0) {
      commit_now(*bench, settings);
    } else {
      commit_for_frame(*bench, settings, step.frame);
    }
  }
  bench->set_gaps(0.1, 2);
  bench->hold_input(false);
  run_to_frame(*bench, 11);

  // F = 2, then F = 1, each through a COMMIT in the frame start's taken cycle
  Settings tiny;
  tiny.f = 2;
  tiny.p = 224;
  tiny.k = 1;
  bench->push_settings(tiny, false);
  bench->channel().plan_framing(12, tiny.framing());
  commit_at_start(*bench, 12, 0);
  run_to_frame(*bench, 12);
  bench->run_ticks(40);
  Settings single = tiny;
  single.f = 1;
  single.p = 56;
  single.seed_x = 0x0777;
  bench->push_settings(single, false);
  bench->wait_apb();
  const int64_t single_frame = bench->channel().frame() + 4;
  bench->channel().plan_framing(single_frame, single.framing());
  commit_at_start(*bench, single_frame, 0);
  run_to_frame(*bench, single_frame);
  bench->run_ticks(40);
  Settings back;
  back.f = 30;
  back.seed_y = 0x0123;
  bench->push_settings(back, false);
  bench->wait_apb();
  const int64_t back_frame = bench->channel().frame() + 4;
  bench->channel().plan_framing(back_frame, back.framing());
  commit_at_start(*bench, back_frame, 0);
  run_to_frame(*bench, back_frame + 3);
  settle(*bench);

  report_stream(*bench);
  check_frame_starts(*bench, all);
  require_no_turned(*bench, "settings changed mid-stream", all);
  for (int counter : {kCntSlipX, kCntSlipY, kCntLossX, kCntLossY, kCntMismX, kCntMismY, kCntMissing,
                      kCntUnexpected}) {
    require(bench->read_counter(counter) == 0,
            "counter at " + hex(counter_lo(counter)) + " is not 0 after clean setting changes");
  }
  const uint64_t frames = bench->read_counter(kCntFrames);
  require(frames == *starts, "CNT_FRAMES " + std::to_string(frames) + ", " +
                                 std::to_string(*starts) + " frame starts sent");
  note("no slip, loss, pilot mismatch or framing error across the changes; %llu frames",
       static_cast<unsigned long long>(frames));
}

// Random commits of every setting under traffic at full rate
void test_commit_random(const TestRun& run) {
  BenchOptions options;
  options.channel = steady_channel();
  auto bench = make_bench(run, options);
  CommitPlanner planner(0.3, 3, 24);
  bench->on_before([&planner](Bench& b) { planner.step(b); });
  bench->hold_input(false);
  const uint64_t target = 1000;
  bench->run_until([&] { return planner.commits() >= target; }, 200 * target, "random commits");
  bench->wait_apb();
  const int64_t last_frame = bench->channel().frame() + 2;
  run_to_frame(*bench, last_frame);
  settle(*bench);

  report_stream(*bench);
  note("%llu random commits", static_cast<unsigned long long>(planner.commits()));
  check_full_rate(*bench);
  check_throughput(*bench);
  check_bypass_frames(*bench, planner.bypass_frames(Settings(), last_frame));
  read_checked(*bench, kRegEpoch, uint32_t(planner.commits() & 0xFFFF), "EPOCH");
  read_checked(*bench, kRegActEst, planner.last().est_word(), "ACT_EST");
  read_checked(*bench, kRegActFrame, uint32_t(planner.last().f), "ACT_FRAME");
}

// Bypass and correction toggled on consecutive frames, with P changing too
void test_bypass_toggle(const TestRun& run) {
  BenchOptions options;
  options.channel = steady_channel();
  options.channel.phase += kPi / 2;
  auto bench = make_bench(run, options);
  Settings base;
  base.f = 24;
  commit_now(*bench, base);

  struct Step {
    int64_t frame;
    bool bypass;
    bool corr_en;
    int p;
  };
  const Step steps[] = {{2, true, true, 56},   {3, false, true, 56},   {4, true, true, 28},
                        {5, false, false, 28}, {6, true, false, 112},  {7, false, true, 112},
                        {8, true, true, 56},   {9, false, false, 224}, {10, false, true, 56},
                        {11, true, false, 56}, {12, true, true, 28},   {13, false, true, 28}};
  std::set<int64_t> bypass_frames;
  std::set<int64_t> corr_on_again;
  bool corr_before = true;
  for (const Step& step : steps) {
    Settings settings = base;
    settings.bypass = step.bypass;
    settings.corr_en = step.corr_en;
    settings.p = step.p;
    commit_for_frame(*bench, settings, step.frame);
    if (step.bypass) bypass_frames.insert(step.frame);
    if (step.corr_en && !corr_before) corr_on_again.insert(step.frame);
    corr_before = step.corr_en;
  }
  bench->set_gaps(0.1, 3);
  bench->hold_input(false);
  run_to_frame(*bench, 16);
  settle(*bench);

  report_stream(*bench);
  check_bypass_frames(*bench, bypass_frames);
  check_frame_starts(*bench, all);
  require_no_turned(*bench, "frames out of bypass",
                    [&](const OutCycle& out) { return bypass_frames.count(out.frame) == 0; });
  // an event at the first symbol of each frame that turns correction on
  for (const OutCycle& out : bench->outputs()) {
    if (out.frame_cycle != 0 || corr_on_again.count(out.frame) == 0) continue;
    require(out.slip[0] && out.slip[1],
            "no out_slip_o where correction turns on at frame " + std::to_string(out.frame));
  }
  note("out_slip_o at each of the %zu frame starts that turn correction on", corr_on_again.size());
}

// With correction off a jump is counted once and raises SLIP once. Turning
// correction on at a frame start corrects the data from there.
void test_correction_off_jump(const TestRun& run) {
  auto bench = make_bench(run);
  Settings base;
  base.f = 32;
  commit_now(*bench, base);
  Settings off = base;
  off.corr_en = false;
  commit_for_frame(*bench, off, 3);
  const int64_t on_frame = 12;
  commit_for_frame(*bench, base, on_frame);
  const uint64_t jump_cycle = 3 + 5 * 32 + 10;
  const uint64_t jump_at = jump_cycle * kLanes + 40;
  bench->channel().jump(jump_at, kPi / 2, 3);
  bench->write_reg(kRegIrqEnable, kIrqSlipX | kIrqSlipY | kIrqLossX | kIrqLossY);
  bench->hold_input(false);

  run_to_frame(*bench, 7);
  require(bench->read_reg(kRegIrqStatus) == (kIrqSlipX | kIrqSlipY) && bench->last_out().irq,
          "SLIP_X and SLIP_Y not raised by the jump");
  bench->write_reg(kRegIrqStatus, kIrqSlipX | kIrqSlipY);
  uint64_t irq_cycles = 0;
  bench->on_after([&irq_cycles](Bench& b) { irq_cycles += b.last_out().irq; });
  run_to_frame(*bench, on_frame - 1);
  require(irq_cycles == 0 && bench->read_reg(kRegIrqStatus) == 0,
          "the interrupt came back after it was cleared, with correction off");
  require(bench->read_counter(kCntSlipX) == 1 && bench->read_counter(kCntSlipY) == 1,
          "the jump was not counted exactly once per polarization");
  run_to_frame(*bench, on_frame + 3);
  settle(*bench);

  report_stream(*bench);
  require(bench->read_counter(kCntSlipX) == 1 && bench->read_counter(kCntSlipY) == 1,
          "more slips counted after correction came back on");
  require_no_turned(*bench, "before the jump",
                    [&](const OutCycle& out) { return uint64_t(out.channel_index) < jump_cycle; });
  uint64_t off_data = 0;
  uint64_t off_turned = 0;
  for (const OutCycle& out : bench->outputs()) {
    if (uint64_t(out.channel_index) <= jump_cycle || out.frame >= on_frame) continue;
    off_turned += uint64_t(out.turned_count(0) + out.turned_count(1));
    off_data += 2 * uint64_t(kLanes - int(out.pilot.count()));
  }
  require(off_turned == off_data, std::to_string(off_turned) + " of " + std::to_string(off_data) +
                                      " data symbols turned between the jump and correction on");
  note("every data symbol between the jump and correction on left a quarter turn off (%llu)",
       static_cast<unsigned long long>(off_data));
  require_no_turned(*bench, "from the frame that turns correction on",
                    [&](const OutCycle& out) { return out.frame >= on_frame; });
  for (const OutCycle& out : bench->outputs()) {
    if (out.frame == on_frame && out.frame_cycle == 0) {
      require(out.slip[0] && out.slip[1], "no event at the frame start that turns correction on");
    }
  }
}

// A slip declared on the frame start that turns correction back on. The
// restart event lies at lane 0, and the slip's own event is limited to lane 0 too.
void test_restart_meets_slip(const TestRun& run) {
  auto bench = make_bench(run);
  Settings base;
  base.f = 32;
  commit_now(*bench, base);
  Settings off = base;
  off.corr_en = false;
  commit_for_frame(*bench, off, 3);
  commit_for_frame(*bench, base, 5);
  // The jump turns the pilot on lane 56 of frame 4's last cycle, and the two
  // pilots of the next cycle make the third vote.
  const uint64_t restart = 3 + 5 * 32;
  bench->channel().jump((restart - 1) * kLanes + 1, kPi / 2, 3);
  bench->hold_input(false);
  run_to_frame(*bench, 8);
  settle(*bench);

  report_stream(*bench);
  require(bench->read_counter(kCntSlipX) == 1 && bench->read_counter(kCntSlipY) == 1,
          "the jump was not counted as one slip per polarization");
  for (const OutCycle& out : bench->outputs()) {
    // the first acquisition's event lies in channel cycle 0
    const uint64_t index = uint64_t(out.channel_index);
    if (index == 0) continue;
    const bool at_restart = index == restart;
    require(out.slip[0] == at_restart && out.slip[1] == at_restart,
            "out_slip_o is " + std::to_string(out.slip[0]) + std::to_string(out.slip[1]) +
                " in the output of channel cycle " + std::to_string(index));
    const int want = index == restart - 1 ? kLanes - 2 : 0;
    for (int pol = 0; pol < kPols; pol++) {
      require(out.turned_count(pol) == want, std::to_string(out.turned_count(pol)) +
                                                 " data symbols a quarter turn off in the output "
                                                 "of channel cycle " +
                                                 std::to_string(index) + ", expected " +
                                                 std::to_string(want));
    }
  }
  note(
      "the restart and the slip both start at lane 0 of the frame; only the %d data symbols after "
      "the jump in the cycle before it are left turned",
      kLanes - 2);
}

// The specification's example of three events in one output cycle: with
// P = 28 and V = T = 1, the restart at lane 0 of the frame that turns
// correction on, a slip declared on that cycle from lane 57 and one declared
// on the next cycle from lane 85. Two jumps inside the cycle set them up.
void test_events_one_cycle(const TestRun& run) {
  auto bench = make_bench(run);
  Settings base;
  base.f = 32;
  base.p = 28;
  base.v = 1;
  base.t = 1;
  commit_now(*bench, base);
  Settings off = base;
  off.corr_en = false;
  commit_for_frame(*bench, off, 4);
  commit_for_frame(*bench, base, 5);
  const uint64_t restart = 3 + 5 * 32;
  bench->channel().jump(restart * kLanes + 70, kPi / 2, 3);
  bench->channel().jump(restart * kLanes + 100, kPi / 2, 3);
  bench->hold_input(false);
  run_to_frame(*bench, 8);
  settle(*bench);

  report_stream(*bench);
  require(bench->read_counter(kCntSlipX) == 2 && bench->read_counter(kCntSlipY) == 2,
          "the two jumps were not counted as two slips per polarization");
  for (const OutCycle& out : bench->outputs()) {
    const uint64_t index = uint64_t(out.channel_index);
    if (index == 0) continue;
    const bool here = index == restart;
    require(out.slip[0] == here && out.slip[1] == here,
            "out_slip_o is " + std::to_string(out.slip[0]) + std::to_string(out.slip[1]) +
                " in the output of channel cycle " + std::to_string(index));
    for (int pol = 0; pol < kPols; pol++) {
      for (int lane = 0; lane < kLanes; lane++) {
        // lanes 57 to 69 take the first slip before its jump, and lanes 85 to
        // 99 the second one before its own
        const bool want = here && ((lane >= 57 && lane < 70) || (lane >= 85 && lane < 100));
        require(out.turned[size_t(pol)][size_t(lane)] == want,
                "lane " + std::to_string(lane) + " of channel cycle " + std::to_string(index) +
                    (want ? " is not" : " is") + " a quarter turn off on polarization " +
                    (pol ? "Y" : "X"));
      }
    }
  }
  note("three events in one output cycle, each applied from its own lane");
}

// Every in-service change at random (commits, jumps, framing faults, extreme
// inputs, gaps and holds, each reset, and register traffic)
void test_soak(const TestRun& run) {
  BenchOptions options;
  options.channel = quiet_channel();
  options.channel.es_n0_db = 18.0;
  auto bench = make_bench(run, options);
  Rng& rng = bench->rng();
  CommitPlanner planner(0.02, 2, 64);
  planner.verbose = run.verbose;
  bench->on_before([&planner](Bench& b) { planner.step(b); });
  bench->hold_input(false);

  static const uint32_t kReadable[] = {
      kRegId,        kRegEst,       kRegFrame,  kRegStatus,   kRegEpoch, kRegActEst, kRegActCtrl,
      kRegIrqStatus, kRegIrqEnable, kRegCommit, kRegCntClear, 0x00C,     0x061};
  const uint64_t end = 60000;
  int actions[12] = {};
  while (bench->now() < end) {
    const int action = rng.range(0, 11);
    actions[action]++;
    Channel& channel = bench->channel();
    const uint64_t ahead = channel.made() + uint64_t(rng.range(1, 20));
    if (run.verbose) {
      note("cycle %llu, channel cycle %llu: action %d, at channel cycle %llu",
           static_cast<unsigned long long>(bench->now()),
           static_cast<unsigned long long>(channel.next_index()), action,
           static_cast<unsigned long long>(ahead));
    }
    switch (action) {
      case 0: {
        static const double kSizes[] = {kPi / 2, -kPi / 2, kPi, 0.4, -1.9};
        channel.jump(ahead * kLanes + uint64_t(rng.range(0, kLanes - 1)), kSizes[rng.range(0, 4)],
                     rng.range(1, 3));
        break;
      }
      case 1:
        channel.at_cycle(ahead, [](Channel& c) { c.drop_next_start(); });
        break;
      case 2:
        channel.at_cycle(
            ahead, rng.chance(0.5)
                       ? std::function<void(Channel&)>([](Channel& c) { c.stray_start_here(); })
                       : std::function<void(Channel&)>([](Channel& c) { c.restart_frame_here(); }));
        break;
      case 3: {
        static const Input kInputs[] = {Input::kZero, Input::kSaturated, Input::kRandom};
        const Input input = kInputs[rng.range(0, 2)];
        channel.at_cycle(ahead, [input](Channel& c) { c.config().input = input; });
        channel.at_cycle(ahead + uint64_t(rng.range(1, 60)),
                         [](Channel& c) { c.config().input = Input::kQam; });
        break;
      }
      case 4:
        bench->set_gaps(rng.chance(0.5) ? 0.0 : rng.uniform() * 0.5, rng.range(1, 8));
        break;
      case 5:
        bench->hold_input(true);
        bench->run(uint64_t(rng.range(1, 80)));
        bench->hold_input(false);
        break;
      case 6:
        bench->set_rst_n(false);
        bench->run(uint64_t(rng.range(1, 5)));
        bench->set_rst_n(true);
        break;
      case 7:
        bench->set_preset_n(false);
        bench->run(uint64_t(rng.range(1, 5)));
        bench->set_preset_n(true);
        break;
      case 8:
        for (int i = rng.range(1, 6); i > 0; i--) {
          if (rng.chance(0.5)) {
            bench->apb().read(counter_lo(rng.range(0, kNumCounters - 1)) +
                              4u * uint32_t(rng.range(0, 1)));
          } else {
            bench->apb().read(kReadable[rng.range(0, 12)]);
          }
        }
        break;
      case 9:
        bench->apb().write(kRegIrqEnable, uint32_t(rng.range(0, 31)));
        bench->apb().write(kRegIrqStatus, uint32_t(rng.range(0, 31)), uint8_t(rng.range(0, 15)));
        if (rng.chance(0.3)) bench->apb().write(kRegCntClear, 1, uint8_t(rng.range(0, 15)));
        break;
      case 10: {
        // register writes that may fail, and strobes
        static const uint32_t kWritable[] = {kRegEst,  kRegFrame, kRegSeedX, kRegSeedY,
                                             kRegCtrl, kRegId,    0x044};
        bench->apb().write(kWritable[rng.range(0, 6)], uint32_t(rng.next()),
                           uint8_t(rng.range(0, 15)));
        break;
      }
      default:
        break;
    }
    bench->run(uint64_t(rng.range(20, 300)));
  }
  bench->set_rst_n(true);
  bench->set_preset_n(true);
  bench->wait_apb();
  bench->set_gaps(0.0, 1);
  settle(*bench);

  report_stream(*bench);
  note(
      "%llu commits, %d jumps, %d dropped and %d stray or moved frame starts, %d input bursts, "
      "%d datapath and %d APB resets",
      static_cast<unsigned long long>(planner.commits()), actions[0], actions[1], actions[2],
      actions[3], actions[6], actions[7]);
}

}  // namespace top
}  // namespace cpr
