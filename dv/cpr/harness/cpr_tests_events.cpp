// Top-level test of a slip in every cycle on a noiseless channel

#include <algorithm>
#include <array>

#include "cpr_tests.h"

namespace cpr {
namespace top {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr int kQueueDepth = 20;

}  // namespace

// A noiseless channel at phase 0 turns by a quarter turn at lane 29 of every
// cycle from cycle 20 on, up for X and down for Y. With P = 28 and V = T = 1
// each of those cycles declares a slip (1 for X, 3 for Y) whose start is the
// symbol after the pilot on lane 28, so the exit follows every jump exactly.
// An event per tick, each from its own cycle, keeps the queue one short of
// full, and the exact points give a zero metric at b = 8.
void test_slip_every_cycle(const TestRun& run) {
  BenchOptions options;
  options.channel = steady_channel();
  options.channel.es_n0_db = -1.0;
  options.channel.phase = 0.0;
  auto bench = make_bench(run, options);

  Settings settings;
  settings.f = 64;
  settings.p = 28;
  settings.v = 1;
  settings.t = 1;
  commit_now(*bench, settings);

  const uint64_t first = 20;
  const uint64_t jumps = 60;
  for (uint64_t cycle = first; cycle < first + jumps; cycle++) {
    bench->channel().jump(cycle * kLanes + 29, kPi / 2, 1);
    bench->channel().jump(cycle * kLanes + 29, -kPi / 2, 2);
  }

  int deepest = 0;
  bench->on_after([&](Bench& b) {
    const Model::Probe probe = b.model().probe();
    for (int pol = 0; pol < kPols; pol++) deepest = std::max(deepest, probe.queue[size_t(pol)]);
  });

  bench->hold_input(false);
  bench->run_ticks(first + jumps + 60);
  bench->flush();
  bench->hold_input(true);
  bench->run(8);
  report_stream(*bench);

  // one acquisition at the first voting cycle, then a slip per jump
  const int counters[] = {kCntAcqX, kCntAcqY, kCntSlipX, kCntSlipY, kCntLossX, kCntLossY};
  const uint64_t expected[] = {1, 1, jumps, jumps, 0, 0};
  const char* names[] = {"CNT_ACQ_X", "CNT_ACQ_Y", "CNT_SLIP_X", "CNT_SLIP_Y", "CNT_LOSS_X",
                         "CNT_LOSS_Y"};
  for (size_t i = 0; i < 6; i++) {
    const uint64_t value = bench->read_counter(counters[i]);
    require(value == expected[i], std::string(names[i]) + " is " + std::to_string(value) +
                                      ", expected " + std::to_string(expected[i]));
  }
  note("one acquisition and %llu slips per polarization",
       static_cast<unsigned long long>(jumps));

  uint64_t slip_cycles = 0;
  for (const OutCycle& out : bench->outputs()) {
    const uint64_t index = uint64_t(out.channel_index);
    if (index < first || index >= first + jumps) continue;
    require(out.slip[0] && out.slip[1],
            "no out_slip_o on both polarizations in the output of channel cycle " +
                std::to_string(index));
    slip_cycles++;
  }
  require(slip_cycles == jumps, "the outputs of the jump cycles did not all leave");
  require_no_turned(*bench, "quarter turn in every cycle", [](const OutCycle&) { return true; });

  note("the model's queue held up to %d events", deepest);
  require(deepest >= kQueueDepth - 1 && deepest <= kQueueDepth,
          "the model's queue held up to " + std::to_string(deepest) +
              " events, not QUEUE_DEPTH - 1 or QUEUE_DEPTH");
}

}  // namespace top
}  // namespace cpr
