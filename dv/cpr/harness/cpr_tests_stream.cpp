// Top-level tests of rate, jumps, extreme inputs, framing and acquisition

#include <algorithm>
#include <array>
#include <cmath>

#include "cpr_tests.h"

namespace cpr {
namespace top {

namespace {

constexpr double kPi = 3.14159265358979323846;

bool all(const OutCycle&) { return true; }

// holds the input once every tick so far has left and its counts have landed
void settle(Bench& bench) {
  bench.flush();
  bench.hold_input(true);
  bench.run(8);
}

uint64_t pilot_position(uint64_t channel_cycle, int lane) {
  return channel_cycle * kLanes + uint64_t(lane);
}

}  // namespace

void test_full_rate(const TestRun& run) {
  TestRun random_start = run;
  random_start.random_init = true;
  BenchOptions options;
  options.channel = quiet_channel();
  options.channel.phase += kPi / 2;
  options.channel.pol_phase = {{0.0, kPi}};
  auto bench = make_bench(random_start, options);

  Settings settings;
  settings.f = 48;
  commit_now(*bench, settings);
  bench->hold_input(false);
  bench->run_ticks(1500);
  settle(*bench);

  report_stream(*bench);
  check_full_rate(*bench);
  check_throughput(*bench);
  check_frame_starts(*bench, all);
  require_no_turned(*bench, "full rate", all);
  const OutCycle& last = bench->outputs().back();
  require(last.lock[0] && last.lock[1], "not locked at the end of the stream");
}

void test_random_gaps(const TestRun& run) {
  BenchOptions options;
  options.channel = quiet_channel();
  options.channel.phase += kPi;
  auto bench = make_bench(run, options);

  Settings settings;
  settings.f = 40;
  settings.p = 28;
  commit_now(*bench, settings);
  bench->set_gaps(0.3, 6);
  bench->hold_input(false);
  bench->run_ticks(600);
  bench->hold_input(true);
  bench->run(120);
  bench->hold_input(false);
  bench->run_ticks(600);
  settle(*bench);

  report_stream(*bench);
  require(bench->latency_min() >= uint64_t(kFullRateLatency),
          "an output left " + std::to_string(bench->latency_min()) + " cycles after its input");
  require(bench->latency_max() > uint64_t(kFullRateLatency) + 100,
          "the idle stretch did not hold the pipeline");
  note("every output left 2 cycles after the tick %d ticks after its own", kLatTicks);
  check_throughput(*bench);
  check_frame_starts(*bench, all);
  require_no_turned(*bench, "random gaps", all);
}

// Jumps one symbol before and one after a pilot, for each size, on each pilot
// lane at P = 56 and on lane 0 at P = 224.
void test_jump_pilot(const TestRun& run) {
  auto bench = make_bench(run);
  Settings settings;
  settings.f = 64;
  commit_now(*bench, settings);

  const double sizes[] = {kPi / 2, -kPi / 2, kPi};
  std::vector<Jump> jumps;
  uint64_t cycle = 30;
  for (int lane : {0, 56}) {
    for (int side : {-1, 1}) {
      for (double size : sizes) {
        const int mask = 1 + int(jumps.size() % 3);
        jumps.push_back(Jump{pilot_position(cycle, lane) + uint64_t(side), size, mask, 56});
        cycle += 14;
      }
    }
  }
  // from channel frame 8 on, P = 224 puts a pilot on lane 0 of every even fc
  Settings sparse = settings;
  sparse.p = 224;
  const int64_t sparse_frame = 8;
  const uint64_t sparse_start = 3 + uint64_t(sparse_frame) * 64;
  commit_for_frame(*bench, sparse, sparse_frame);
  cycle = std::max(cycle, sparse_start + 20);
  for (int side : {-1, 1}) {
    for (double size : sizes) {
      const uint64_t even = sparse_start + ((cycle - sparse_start + 1) / 2) * 2;
      jumps.push_back(Jump{pilot_position(even, 0) + uint64_t(side), size, 3, 224});
      cycle = even + 24;
    }
  }
  schedule_jumps(*bench, jumps);
  bench->hold_input(false);
  bench->run_ticks(cycle + 30);
  settle(*bench);

  report_stream(*bench);
  check_jumps(*bench, jumps, 0);
}

// Jumps on sub-block and cycle boundaries under four pilot periods and windows
void test_jump_boundary(const TestRun& run) {
  auto bench = make_bench(run);
  const int frame_cycles = 48;
  struct Phase {
    int p;
    int k;
  };
  const Phase phases[] = {{56, 2}, {28, 3}, {112, 0}, {224, 1}};
  const int frames_per_phase = 4;
  const double sizes[] = {kPi / 2, -kPi / 2, kPi};

  std::vector<Jump> jumps;
  for (int n = 0; n < 4; n++) {
    Settings settings;
    settings.f = frame_cycles;
    settings.p = phases[n].p;
    settings.k = phases[n].k;
    const int64_t frame = int64_t(n) * frames_per_phase;
    if (n == 0) {
      commit_now(*bench, settings);
    } else {
      commit_for_frame(*bench, settings, frame);
    }
    const uint64_t start = 3 + uint64_t(frame) * uint64_t(frame_cycles);
    for (int j = 0; j < 8; j++) {
      const uint64_t cycle = start + 24 + 20 * uint64_t(j);
      const int lane = (j % 2) ? 16 * (1 + j % 6) : 0;
      jumps.push_back(
          Jump{pilot_position(cycle, lane), sizes[(j + n) % 3], 1 + (j + n) % 3, phases[n].p});
    }
  }
  schedule_jumps(*bench, jumps);
  bench->hold_input(false);
  bench->run_ticks(3 + 4 * frames_per_phase * frame_cycles + 20);
  settle(*bench);

  report_stream(*bench);
  check_jumps(*bench, jumps, 0);
}

// Two jumps within one detection span of V P symbols. Each pair is followed by
// a slip or a loss and relock, and the data after it are right.
void test_jump_double(const TestRun& run) {
  auto bench = make_bench(run);
  Settings settings;
  settings.f = 64;
  commit_now(*bench, settings);

  struct Pair {
    double first;
    double second;
    int apart;  // symbols
  };
  const Pair pairs[] = {
      {kPi / 2, kPi / 2, 56},                       // slips of 1 then 1, or one of 2
      {kPi / 2, kPi, 56},                           // mixed votes, so a loss of lock and a relock
      {kPi / 2, -kPi / 2, 60},                      // back where it was
      {-kPi / 2, kPi, 100},    {kPi, kPi / 2, 30},  // both inside one cycle
      {kPi / 2, kPi / 2, 8},                        // both inside one sub-block
  };
  std::vector<Jump> jumps;
  std::vector<uint64_t> settled;
  uint64_t cycle = 30;
  for (const Pair& pair : pairs) {
    const uint64_t at = pilot_position(cycle, 20);
    jumps.push_back(Jump{at, pair.first, 3, -1});
    jumps.push_back(Jump{at + uint64_t(pair.apart), pair.second, 3, -1});
    cycle += 40;
    settled.push_back(cycle - 18);
  }
  schedule_jumps(*bench, jumps);
  bench->hold_input(false);
  bench->run_ticks(cycle + 10);
  settle(*bench);
  report_stream(*bench);

  // each pair ends corrected well before the next one starts
  for (size_t n = 0; n < settled.size(); n++) {
    const uint64_t from = settled[n];
    const uint64_t to = from + 14;
    require_no_turned(*bench, "after pair " + std::to_string(n + 1), [&](const OutCycle& out) {
      return uint64_t(out.channel_index) >= from && uint64_t(out.channel_index) < to;
    });
  }
  uint64_t total = turned(*bench, all);
  note("%llu data symbols a quarter turn off around the %zu pairs",
       static_cast<unsigned long long>(total), settled.size());

  const uint64_t losses = bench->read_counter(kCntLossX);
  const uint64_t acquisitions = bench->read_counter(kCntAcqX);
  note("CNT_LOSS_X %llu, CNT_ACQ_X %llu, CNT_SLIP_X %llu", static_cast<unsigned long long>(losses),
       static_cast<unsigned long long>(acquisitions),
       static_cast<unsigned long long>(bench->read_counter(kCntSlipX)));
  require(losses >= 1 && acquisitions >= 2, "no loss of lock and relock among the pairs");
}

// Offsets of 1/256 and -1/512 cycles per symbol turn the phase a quarter turn
// every 4 and every 8 sub-blocks, so the unwrapper steps up, then down, all
// the time.
void test_frequency_steps(const TestRun& run) {
  auto bench = make_bench(run);
  Settings settings;
  settings.f = 64;
  settings.k = 0;
  commit_now(*bench, settings);
  bench->channel().config().frequency = 1.0 / 256;

  Settings wide = settings;
  wide.k = 1;
  const uint64_t change = 3 + 8 * 64;
  commit_for_frame(*bench, wide, 8);
  bench->channel().at_cycle(change, [change](Channel& channel) {
    // keep the phase continuous across the change of offset
    ChannelConfig& config = channel.config();
    const double next = -1.0 / 512;
    config.phase += 2.0 * kPi * (config.frequency - next) * double(change * kLanes);
    config.frequency = next;
  });
  bench->hold_input(false);
  bench->run_ticks(change + 600);
  settle(*bench);

  // the cycles before the first frame start run at the reset set's K = 2,
  // whose window spans too much phase at this offset
  report_stream(*bench);
  require_no_turned(*bench, "frequency offset", [](const OutCycle& out) { return out.frame >= 0; });
  require(bench->read_counter(kCntSlipX) == 0 && bench->read_counter(kCntSlipY) == 0,
          "a slip was declared on a steady frequency offset");
  note("no slip counted");
}

// All-zero input gives estimate 0 and an all-zero output, and the data after
// it come out right once the detector has caught up.
void test_zero_input(const TestRun& run) {
  auto bench = make_bench(run);
  Settings settings;
  settings.f = 40;
  commit_now(*bench, settings);
  const uint64_t zero_from = 120;
  const uint64_t zero_to = 420;
  bench->channel().at_cycle(zero_from, [](Channel& c) { c.config().input = Input::kZero; });
  bench->channel().at_cycle(zero_to, [](Channel& c) { c.config().input = Input::kQam; });
  bench->hold_input(false);
  bench->run_ticks(zero_to + 300);
  settle(*bench);

  report_stream(*bench);
  uint64_t zero_outputs = 0;
  for (const OutCycle& out : bench->outputs()) {
    const bool in_zero =
        uint64_t(out.channel_index) >= zero_from && uint64_t(out.channel_index) < zero_to;
    if (!in_zero) continue;
    require(out.zero[0] && out.zero[1], "the output of all-zero input cycle " +
                                            std::to_string(out.channel_index) + " is not zero");
    zero_outputs++;
  }
  note("%llu outputs of all-zero input are all zero",
       static_cast<unsigned long long>(zero_outputs));
  require_no_turned(*bench, "before the zero input",
                    [&](const OutCycle& out) { return uint64_t(out.channel_index) < zero_from; });
  require_no_turned(*bench, "from 60 cycles after the zero input", [&](const OutCycle& out) {
    return uint64_t(out.channel_index) >= zero_to + 60;
  });
}

// Components at the rails, including -128, then 16QAM at three times the
// level. No derotated output holds -128, and bypass passes the input as is.
void test_saturated_input(const TestRun& run) {
  BenchOptions options;
  options.channel = steady_channel();
  auto bench = make_bench(run, options);
  Settings settings;
  settings.f = 32;
  commit_now(*bench, settings);
  Settings bypass = settings;
  bypass.bypass = true;
  const int64_t bypass_frame = 12;
  commit_for_frame(*bench, bypass, bypass_frame);
  bench->channel().at_cycle(40, [](Channel& c) { c.config().input = Input::kSaturated; });
  bench->channel().at_cycle(200, [](Channel& c) {
    c.config().input = Input::kQam;
    c.config().gain = 3.0;
  });
  bench->channel().at_cycle(300, [](Channel& c) { c.config().input = Input::kSaturated; });
  bench->hold_input(false);
  bench->run_ticks(3 + 32 * (bypass_frame + 2));
  settle(*bench);

  report_stream(*bench);
  uint64_t rails = 0;
  for (const OutCycle& out : bench->outputs()) {
    if (out.frame >= bypass_frame) {
      require(out.bypassed[0] && out.bypassed[1], "a bypassed output differs from its input");
      rails += out.most_negative[0] || out.most_negative[1];
      continue;
    }
    require(!out.most_negative[0] && !out.most_negative[1],
            "a derotated output holds -128 (tick " + std::to_string(out.tick) + ")");
  }
  require(rails > 0, "no -128 reached the output in bypass");
  note("no derotated component at -128; %llu bypassed outputs carry -128",
       static_cast<unsigned long long>(rails));
}

// V = T = 1, P = 28 on all-zero input, then on random bytes. A declaration in
// most cycles keeps the event queue close to full.
void test_zero_queue(const TestRun& run) {
  BenchOptions options;
  options.channel = quiet_channel();
  options.channel.input = Input::kZero;
  auto bench = make_bench(run, options);
  Settings settings;
  settings.f = 50;
  settings.p = 28;
  settings.v = 1;
  settings.t = 1;
  commit_now(*bench, settings);
  const uint64_t random_from = 400;
  const uint64_t qam_from = 700;
  std::array<int, 2> deepest{{0, 0}};
  bench->on_after([&](Bench& b) {
    const size_t part = b.channel().next_index() < random_from + kLatTicks ? 0 : 1;
    const Model::Probe probe = b.model().probe();
    for (int pol = 0; pol < kPols; pol++)
      deepest[part] = std::max(deepest[part], probe.queue[size_t(pol)]);
  });
  bench->channel().at_cycle(random_from, [](Channel& c) { c.config().input = Input::kRandom; });
  bench->channel().at_cycle(qam_from, [](Channel& c) { c.config().input = Input::kQam; });
  bench->hold_input(false);
  bench->run_ticks(qam_from + 200);
  settle(*bench);
  report_stream(*bench);

  const char* names[] = {"zero", "random"};
  for (size_t part = 0; part < 2; part++) {
    uint64_t slips = 0;
    uint64_t cycles = 0;
    for (const OutCycle& out : bench->outputs()) {
      const uint64_t index = uint64_t(out.channel_index);
      if (index < 20 ||
          (part == 0 ? index >= random_from : index < random_from || index >= qam_from)) {
        continue;
      }
      cycles += kPols;
      slips += uint64_t(out.slip[0]) + uint64_t(out.slip[1]);
    }
    note(
        "%s input: out_slip_o in %llu of %llu polarization cycles, the model's queue held up to %d",
        names[part], static_cast<unsigned long long>(slips),
        static_cast<unsigned long long>(cycles), deepest[part]);
    require(slips * 5 >= cycles * 2, "events in fewer than 40% of the polarization cycles");
    require(deepest[part] <= 20, "the model's queue exceeded QUEUE_DEPTH");
  }
  require(std::max(deepest[0], deepest[1]) >= 15, "the queue never ran close to full");
  require_no_turned(*bench, "16QAM after the zero and random input", [&](const OutCycle& out) {
    return uint64_t(out.channel_index) >= qam_from + 40;
  });
}

namespace {

struct FramingCounts {
  uint64_t frames = 0;
  uint64_t missing = 0;
  uint64_t unexpected = 0;
};

FramingCounts read_framing(Bench& bench) {
  FramingCounts counts;
  counts.frames = bench.read_counter(kCntFrames);
  counts.missing = bench.read_counter(kCntMissing);
  counts.unexpected = bench.read_counter(kCntUnexpected);
  note("CNT_FRAMES %llu, CNT_MISSING %llu, CNT_UNEXPECTED %llu",
       static_cast<unsigned long long>(counts.frames),
       static_cast<unsigned long long>(counts.missing),
       static_cast<unsigned long long>(counts.unexpected));
  return counts;
}

// counts the frame starts that the datapath took
std::shared_ptr<uint64_t> count_starts(Bench& bench) {
  auto starts = std::make_shared<uint64_t>(0);
  bench.on_after([starts](Bench& b) {
    if (b.last_taken() && b.last_sent().frame_start) ++*starts;
  });
  return starts;
}

}  // namespace

void test_frame_missing(const TestRun& run) {
  auto bench = make_bench(run);
  Settings settings;
  settings.f = 32;
  commit_now(*bench, settings);
  auto starts = count_starts(*bench);
  const uint64_t first = 3;
  for (int64_t frame : {6, 10, 11}) {
    bench->channel().at_cycle(first + uint64_t(frame) * 32 - 1,
                              [](Channel& c) { c.drop_next_start(); });
  }
  bench->write_reg(kRegIrqEnable, kIrqFraming);
  bench->hold_input(false);
  bench->run_ticks(first + 32 * 16);
  settle(*bench);

  report_stream(*bench);
  check_frame_starts(*bench, all);
  require_no_turned(*bench, "missing frame starts", all);
  const FramingCounts counts = read_framing(*bench);
  require(counts.missing == 3 && counts.unexpected == 0 && counts.frames == *starts,
          "the frame counters disagree with the three missing frame starts");
  require((bench->read_reg(kRegIrqStatus) & kIrqFraming) && bench->last_out().irq,
          "FRAMING is not set");
  require(bench->read_counter(kCntSlipX) == 0 && bench->read_counter(kCntLossX) == 0,
          "a slip or loss of lock followed a missing frame start");
}

void test_frame_stray(const TestRun& run) {
  auto bench = make_bench(run);
  Settings settings;
  settings.f = 32;
  commit_now(*bench, settings);
  auto starts = count_starts(*bench);
  const uint64_t first = 3;
  // mid-frame, one cycle after a boundary, and in a frame's last cycle
  for (uint64_t at : {first + 5 * 32 + 13, first + 9 * 32 + 1, first + 13 * 32 + 31}) {
    bench->channel().at_cycle(at, [](Channel& c) { c.stray_start_here(); });
  }
  bench->hold_input(false);
  bench->run_ticks(first + 32 * 16);
  settle(*bench);

  report_stream(*bench);
  check_frame_starts(*bench, all);
  require_no_turned(*bench, "stray frame starts", all);
  const FramingCounts counts = read_framing(*bench);
  require(counts.unexpected == 3 && counts.missing == 0 && counts.frames == *starts - 3,
          "the frame counters disagree with the three stray frame starts");
  require(bench->read_counter(kCntSlipX) == 0 && bench->read_counter(kCntSlipY) == 0,
          "a slip followed a stray frame start");
}

// Framing moved twice, at the same F and to a new F committed just before the
// framer changes. The second move is followed within two frames.
void test_frame_moved(const TestRun& run) {
  auto bench = make_bench(run);
  Settings settings;
  settings.f = 32;
  commit_now(*bench, settings);
  const uint64_t first = 3;
  const uint64_t move = first + 5 * 32 + 11;
  bench->channel().at_cycle(move, [](Channel& c) { c.restart_frame_here(); });
  bench->hold_input(false);
  run_to_frame(*bench, 12);

  Settings wide = settings;
  wide.f = 45;
  bench->push_settings(wide);
  bench->wait_apb();
  const uint64_t second = bench->channel().made() + 1;
  bench->channel().plan_framing(bench->channel().frame() + 1, wide.framing());
  bench->channel().at_cycle(second, [](Channel& c) { c.restart_frame_here(); });
  bench->run_ticks(300);
  settle(*bench);

  report_stream(*bench);
  // the frame opened by each move is accepted only at its second frame start
  check_frame_starts(*bench, [&](const OutCycle& out) {
    const uint64_t index = uint64_t(out.channel_index);
    return !(index >= move && index < move + 32) && !(index >= second && index < second + 45);
  });
  require_no_turned(*bench, "framing moved", all);
  const FramingCounts counts = read_framing(*bench);
  require(counts.unexpected == 2 && counts.missing == 2,
          "each move should count one unexpected and one missing frame start");
  require(bench->read_reg(kRegStatus) & kStatusFramed, "framing not confirmed after the moves");
}

// A datapath reset, then the channel at each quadrant. The first acquisition
// applies from the oldest symbol in the delay line (BACK_LIMIT cycles back),
// and every data symbol from there on is right.
void test_acquire_quadrants(const TestRun& run) {
  BenchOptions options;
  options.channel = steady_channel();
  auto bench = make_bench(run, options);
  Settings settings;
  settings.f = 64;
  commit_now(*bench, settings);
  bench->hold_input(false);
  bench->run_ticks(100);

  std::vector<uint64_t> changed_at;
  for (int quadrant = 0; quadrant < 4; quadrant++) {
    // reset so that the next frame start comes about 30 ticks after it ends
    bench->run_until([&] { return bench->last_taken() && bench->last_sent().frame_cycle == 28; },
                     200, "frame cycle 28");
    bench->set_rst_n(false);
    const uint64_t change = bench->channel().made();
    changed_at.push_back(change);
    bench->channel().at_cycle(change, [quadrant](Channel& c) {
      c.config().pol_phase = {{quadrant * kPi / 2, (quadrant + 2) * kPi / 2}};
    });
    bench->run(3);
    bench->set_rst_n(true);
    bench->run_ticks(90);
  }
  settle(*bench);
  report_stream(*bench);

  for (int quadrant = 0; quadrant < 4; quadrant++) {
    const uint64_t segment = uint64_t(quadrant) + 1;
    for (int pol = 0; pol < kPols; pol++) {
      const int rotation = pol == 0 ? quadrant : (quadrant + 2) % 4;
      // the event of the first acquisition lies in the first output with a slip
      int64_t event_tick = -1;
      for (const OutCycle& out : bench->outputs()) {
        if (out.segment == segment && out.slip[size_t(pol)]) {
          event_tick = int64_t(out.tick);
          break;
        }
      }
      require(event_tick >= 0, "no acquisition event after reset " + std::to_string(segment));
      uint64_t early = 0;
      uint64_t early_data = 0;
      for (const OutCycle& out : bench->outputs()) {
        if (out.segment != segment || uint64_t(out.channel_index) < changed_at[size_t(quadrant)]) {
          continue;
        }
        if (int64_t(out.tick) < event_tick) {
          early += uint64_t(out.turned_count(pol));
          early_data += uint64_t(kLanes - int(out.pilot.count()));
          continue;
        }
        // the event's own cycle may begin after lane 0
        if (int64_t(out.tick) == event_tick) continue;
        require(out.turned_count(pol) == 0, "quadrant " + std::to_string(rotation) +
                                                ": data a quarter turn off after the "
                                                "acquisition event (tick " +
                                                std::to_string(out.tick) + ")");
      }
      require(rotation == 0 ? early == 0 : early == early_data,
              "quadrant " + std::to_string(rotation) + ": " + std::to_string(early) + " of " +
                  std::to_string(early_data) + " data symbols before the event were turned");
      note(
          "reset %llu, polarization %c at quadrant %d: event at tick %lld, %llu data symbols "
          "before "
          "it left uncorrected",
          static_cast<unsigned long long>(segment), pol ? 'Y' : 'X', rotation,
          static_cast<long long>(event_tick), static_cast<unsigned long long>(early_data));
    }
  }
}

}  // namespace top
}  // namespace cpr
