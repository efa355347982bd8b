// Helpers shared by the top-level tests, and the test table

#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <map>

#include "cpr_tests.h"

namespace cpr {
namespace top {

void note(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::printf("  ");
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
  std::fflush(stdout);
}

ChannelConfig quiet_channel() {
  ChannelConfig config;
  config.es_n0_db = 25.0;
  config.linewidth = 2e-6;
  config.frequency = 2e-4;
  config.phase = 0.3;
  config.frames_after = 3;
  return config;
}

ChannelConfig steady_channel() {
  ChannelConfig config = quiet_channel();
  config.linewidth = 0.0;
  config.frequency = 0.0;
  return config;
}

std::unique_ptr<Bench> make_bench(const TestRun& run, const BenchOptions& options) {
  BenchOptions copy = options;
  if (copy.seed == 1) copy.seed = run.seed;
  copy.random_init = copy.random_init || run.random_init;
  auto bench = std::make_unique<Bench>(copy);
  bench->hold_input(true);
  bench->reset_all();
  return bench;
}

std::unique_ptr<Bench> make_bench(const TestRun& run) {
  BenchOptions options;
  options.channel = quiet_channel();
  return make_bench(run, options);
}

void commit_for_frame(Bench& bench, const Settings& settings, int64_t frame) {
  bench.channel().plan_framing(frame, settings.framing());
  auto commit = std::make_shared<ApbXferPtr>();
  auto checked = std::make_shared<bool>(false);
  bench.on_after([=](Bench& b) {
    if (*checked || !b.last_taken() || b.last_sent().frame_cycle != 0) return;
    if (b.last_sent().frame == frame - 1 && !*commit) *commit = b.push_settings(settings);
    if (b.last_sent().frame == frame) {
      *checked = true;
      const uint64_t take = b.now() - 1;
      require(*commit && (*commit)->done && (*commit)->access_cycle <= take,
              "the COMMIT for channel frame " + std::to_string(frame) +
                  " did not complete before its frame start (test construction)");
    }
  });
}

void commit_now(Bench& bench, const Settings& settings) {
  bench.channel().plan_framing(0, settings.framing());
  bench.push_settings(settings);
  bench.wait_apb();
}

XferSlot commit_at_start(Bench& bench, int64_t frame, int offset) {
  auto slot = std::make_shared<ApbXferPtr>();
  bench.on_before([=](Bench& b) {
    if (*slot) return;
    const SentCycle* next = nullptr;
    if (!b.will_take(offset == 0 ? 1 : 0, &next)) return;
    if (next->frame != frame || next->frame_cycle != 0) return;
    *slot = b.apb().write(kRegCommit, 1, 0xF, int64_t(b.now()) + 1);
  });
  return slot;
}

void run_to_frame(Bench& bench, int64_t frame, uint64_t limit) {
  bench.run_until([&] { return bench.last_taken() && bench.last_sent().frame >= frame; }, limit,
                  "the frame start of channel frame " + std::to_string(frame));
}

uint64_t position_of(const OutCycle& out, int lane) {
  return uint64_t(out.channel_index) * kLanes + uint64_t(lane);
}

uint64_t turned(const Bench& bench, const Select& select, int pol_mask) {
  uint64_t count = 0;
  for (const OutCycle& out : bench.outputs()) {
    if (!out.known || !select(out)) continue;
    for (int pol = 0; pol < kPols; pol++) {
      if (pol_mask & (1 << pol)) count += uint64_t(out.turned_count(pol));
    }
  }
  return count;
}

void require_no_turned(const Bench& bench, const std::string& what, const Select& select) {
  uint64_t symbols = 0;
  for (const OutCycle& out : bench.outputs()) {
    if (!out.known || !select(out)) continue;
    symbols += uint64_t(kLanes - int(out.pilot.count())) * kPols;
    for (int pol = 0; pol < kPols; pol++) {
      if (out.turned_count(pol) == 0) continue;
      int lane = 0;
      while (!out.turned[size_t(pol)][size_t(lane)]) lane++;
      fail(what + ": " + std::to_string(out.turned_count(pol)) + " data symbols of polarization " +
           (pol ? "Y" : "X") + " a quarter turn off in the output of tick " +
           std::to_string(out.tick) + " (channel cycle " + std::to_string(out.channel_index) +
           ", first at lane " + std::to_string(lane) + ", output cycle " +
           std::to_string(out.cycle) + ")");
    }
  }
  require(symbols > 0, what + ": no data symbols were checked");
  note("%s: %llu data symbols, none a quarter turn off", what.c_str(),
       static_cast<unsigned long long>(symbols));
}

void check_full_rate(const Bench& bench) {
  require(!bench.outputs().empty(), "no output");
  require(bench.latency_min() == uint64_t(kFullRateLatency) &&
              bench.latency_max() == uint64_t(kFullRateLatency),
          "full-rate latency " + std::to_string(bench.latency_min()) + " to " +
              std::to_string(bench.latency_max()) + " cycles, the specification gives " +
              std::to_string(kFullRateLatency));
  note("latency %d cycles at full rate", kFullRateLatency);
}

void check_throughput(const Bench& bench) {
  // the bench's latency rule already holds out_valid_o to one output per tick
  const std::vector<OutCycle>& outputs = bench.outputs();
  require(!outputs.empty(), "no output");
  for (size_t i = 1; i < outputs.size(); i++) {
    if (outputs[i].tick == 0) continue;
    require(outputs[i].tick == outputs[i - 1].tick + 1,
            "output of tick " + std::to_string(outputs[i].tick) + " follows tick " +
                std::to_string(outputs[i - 1].tick));
  }
  note("%zu outputs of %d symbols per polarization, one per input tick", outputs.size(), kLanes);
}

void check_frame_starts(const Bench& bench, const Select& select) {
  uint64_t starts = 0;
  for (const OutCycle& out : bench.outputs()) {
    if (!select(out)) continue;
    const bool boundary = out.frame >= 0 && out.frame_cycle == 0;
    if (out.frame_start != boundary) {
      fail("out_frame_start_o is " + std::to_string(out.frame_start) + " in the output of tick " +
           std::to_string(out.tick) + " (channel frame " + std::to_string(out.frame) + " cycle " +
           std::to_string(out.frame_cycle) + ")");
    }
    starts += boundary;
  }
  note("out_frame_start_o on all %llu channel frame boundaries and nowhere else",
       static_cast<unsigned long long>(starts));
}

void check_bypass_frames(const Bench& bench, const std::set<int64_t>& frames) {
  uint64_t bypassed = 0;
  for (const OutCycle& out : bench.outputs()) {
    const bool want = frames.count(out.frame) > 0;
    for (int pol = 0; pol < kPols; pol++) {
      if (out.bypassed[size_t(pol)] != want) {
        fail(std::string("the output of tick ") + std::to_string(out.tick) + " (channel frame " +
             std::to_string(out.frame) + ") " + (want ? "differs from" : "equals") +
             " its input on polarization " + (pol ? "Y" : "X"));
      }
    }
    bypassed += want;
  }
  note("%llu outputs in bypass, exactly those of the bypassed frames",
       static_cast<unsigned long long>(bypassed));
}

void schedule_jumps(Bench& bench, const std::vector<Jump>& jumps) {
  for (const Jump& jump : jumps) bench.channel().jump(jump.position, jump.radians, jump.mask);
}

void check_jumps(const Bench& bench, const std::vector<Jump>& jumps, uint64_t from) {
  const uint64_t reach = uint64_t(kBackLimit + 4) * kLanes;
  std::vector<std::array<uint64_t, kPols>> count(jumps.size(), {{0, 0}});
  std::vector<bool> slipped(jumps.size(), false);
  auto near = [&](uint64_t position, size_t j) {
    const uint64_t at = jumps[j].position;
    return (position > at ? position - at : at - position) <= reach;
  };
  for (const OutCycle& out : bench.outputs()) {
    const uint64_t first = position_of(out, 0);
    for (size_t j = 0; j < jumps.size(); j++) {
      for (int pol = 0; pol < kPols; pol++) {
        if ((jumps[j].mask & (1 << pol)) && out.slip[size_t(pol)] &&
            (near(first, j) || near(first + kLanes - 1, j))) {
          slipped[j] = true;
        }
      }
    }
    if (!out.known || first < from) continue;
    for (int pol = 0; pol < kPols; pol++) {
      for (int lane = 0; lane < kLanes; lane++) {
        if (!out.turned[size_t(pol)][size_t(lane)]) continue;
        const uint64_t position = position_of(out, lane);
        size_t nearest = jumps.size();
        uint64_t distance = ~0ull;
        for (size_t j = 0; j < jumps.size(); j++) {
          if (!(jumps[j].mask & (1 << pol))) continue;
          const uint64_t at = jumps[j].position;
          const uint64_t d = position > at ? position - at : at - position;
          if (d < distance) {
            distance = d;
            nearest = j;
          }
        }
        if (nearest == jumps.size() || distance > reach) {
          fail("a data symbol a quarter turn off at position " + std::to_string(position) +
               ", far from every jump (tick " + std::to_string(out.tick) + ", lane " +
               std::to_string(lane) + ", polarization " + (pol ? "Y" : "X") + ")");
        }
        count[nearest][size_t(pol)]++;
      }
    }
  }
  uint64_t worst = 0;
  for (size_t j = 0; j < jumps.size(); j++) {
    require(slipped[j],
            "no out_slip_o near the jump at position " + std::to_string(jumps[j].position));
    for (int pol = 0; pol < kPols; pol++) {
      if (jumps[j].limit >= 0 && count[j][size_t(pol)] > uint64_t(jumps[j].limit)) {
        fail(std::to_string(count[j][size_t(pol)]) + " data symbols of polarization " +
             (pol ? "Y" : "X") + " a quarter turn off near the jump of " +
             std::to_string(jumps[j].radians) + " rad at position " +
             std::to_string(jumps[j].position) + ", at most " + std::to_string(jumps[j].limit) +
             " allowed");
      }
      worst = std::max(worst, count[j][size_t(pol)]);
    }
  }
  note("%zu jumps, each with a slip and at most %llu data symbols a quarter turn off", jumps.size(),
       static_cast<unsigned long long>(worst));
}

void report_stream(const Bench& bench) {
  note("%llu ticks, %zu outputs, latency %llu to %llu cycles",
       static_cast<unsigned long long>(bench.total_ticks()), bench.outputs().size(),
       static_cast<unsigned long long>(bench.latency_min()),
       static_cast<unsigned long long>(bench.latency_max()));
}

const std::vector<TestCase>& test_cases() {
  static const std::vector<TestCase> cases = {
      {"cpr_top_full_rate", test_full_rate},
      {"cpr_top_random_gaps", test_random_gaps},
      {"cpr_top_commit_frame_start", test_commit_frame_start},
      {"cpr_top_commit_pending", test_commit_pending},
      {"cpr_top_settings_midstream", test_settings_midstream},
      {"cpr_top_commit_random", test_commit_random},
      {"cpr_top_jump_pilot", test_jump_pilot},
      {"cpr_top_jump_boundary", test_jump_boundary},
      {"cpr_top_jump_double", test_jump_double},
      {"cpr_top_slip_start_t7", test_slip_start_t7},
      {"cpr_top_slip_start_t8", test_slip_start_t8},
      {"cpr_top_jump_random_p28", test_jump_random_p28},
      {"cpr_top_slip_second_jump", test_slip_second_jump},
      {"cpr_top_slip_after_acquisition", test_slip_after_acquisition},
      {"cpr_top_slip_gap", test_slip_gap},
      {"cpr_top_frequency_steps", test_frequency_steps},
      {"cpr_top_zero_input", test_zero_input},
      {"cpr_top_saturated_input", test_saturated_input},
      {"cpr_top_zero_queue", test_zero_queue},
      {"cpr_top_frame_missing", test_frame_missing},
      {"cpr_top_frame_stray", test_frame_stray},
      {"cpr_top_frame_moved", test_frame_moved},
      {"cpr_top_bypass_toggle", test_bypass_toggle},
      {"cpr_top_correction_off_jump", test_correction_off_jump},
      {"cpr_top_restart_meets_slip", test_restart_meets_slip},
      {"cpr_top_events_one_cycle", test_events_one_cycle},
      {"cpr_top_acquire_quadrants", test_acquire_quadrants},
      {"cpr_top_slip_every_cycle", test_slip_every_cycle},
      {"cpr_top_reset_datapath", test_reset_datapath},
      {"cpr_top_reset_apb", test_reset_apb},
      {"cpr_top_apb_map", test_apb_map},
      {"cpr_top_apb_strobes", test_apb_strobes},
      {"cpr_top_apb_errors", test_apb_errors},
      {"cpr_top_epoch_wrap", test_epoch_wrap},
      {"cpr_top_counter_latch", test_counter_latch},
      {"cpr_top_counter_clear_race", test_counter_clear_race},
      {"cpr_top_irq_clear_race", test_irq_clear_race},
      {"cpr_top_soak", test_soak},
  };
  return cases;
}

}  // namespace top
}  // namespace cpr
