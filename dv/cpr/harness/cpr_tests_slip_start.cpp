// Top-level tests of where the correction of an abrupt phase jump starts

#include <algorithm>
#include <array>
#include <cmath>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "cpr_tests.h"

namespace cpr {
namespace top {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr int kPilotPeriod = 28;

void settle(Bench& bench) {
  bench.flush();
  bench.hold_input(true);
  bench.run(8);
}

// Quarter turns that the exit applied to every output lane, as (-j)^c. We
// take them from the output against the sent point, less the turn that the
// channel's jumps alone would leave, so this needs a channel on which the
// unwrapper never steps.
class AppliedTurns {
 public:
  using ChannelTurns = std::function<int(uint64_t position, int pol)>;
  using Lanes = std::array<std::array<int8_t, kLanes>, kPols>;

  AppliedTurns(Bench& bench, ChannelTurns channel_turns)
      : channel_turns_(std::move(channel_turns)) {
    bench.on_after([this](Bench& b) { observe(b); });
  }

  // by channel cycle
  const std::map<uint64_t, Lanes>& lanes() const { return lanes_; }

 private:
  void observe(Bench& bench) {
    if (bench.last_taken()) sent_[bench.last_sent().index] = bench.last_sent().sent;
    if (!bench.last_out().out_valid || bench.outputs().empty()) return;
    const OutCycle& out = bench.outputs().back();
    if (out.cycle + 1 != bench.now() || !out.known) return;
    auto sent = sent_.find(uint64_t(out.channel_index));
    if (sent == sent_.end()) return;
    Lanes& turns = lanes_[sent->first];
    for (int pol = 0; pol < kPols; pol++) {
      for (int lane = 0; lane < kLanes; lane++) {
        const int seen = nearest_rotation(bench.last_out().out_sym[size_t(pol)][size_t(lane)],
                                          sent->second[size_t(pol)][size_t(lane)]);
        const int jumped = channel_turns_(position_of(out, lane), pol);
        turns[size_t(pol)][size_t(lane)] = int8_t((seen - jumped) & 3);
      }
    }
    sent_.erase(sent_.begin(), std::next(sent));
  }

  ChannelTurns channel_turns_;
  std::map<uint64_t, PolLanes> sent_;
  std::map<uint64_t, Lanes> lanes_;
};

// A clean channel at 0.2 rad on both polarizations, P = 28, V = 8, F = 64 and
// frame starts from tick 0. X turns by +pi/2 from lane 48 of input cycle 100.
// The pilots on lanes 0 and 28 of that cycle still agree and the next ten
// disagree, so the slip is declared on cycle 102 at T = 7 and at T = 8. The
// newest agreeing pilot (lane 28 of cycle 100) has left the 8-pilot history
// by then, and the correction must still start at lane 29 of cycle 100, the
// symbol after it, which leaves the 19 data symbols on lanes 29 to 47 a
// quarter turn off.
void slip_start_case(const TestRun& run, int threshold) {
  const uint64_t jump_cycle = 100;
  const int jump_lane = 48;
  const int start_lane = 29;
  const uint64_t jump_at = jump_cycle * kLanes + uint64_t(jump_lane);

  BenchOptions options;
  options.channel = steady_channel();
  options.channel.es_n0_db = -1.0;
  options.channel.phase = 0.2;
  options.channel.frames_after = 0;
  auto bench = make_bench(run, options);

  Settings settings;
  settings.k = 2;
  settings.p = kPilotPeriod;
  settings.v = 8;
  settings.t = threshold;
  settings.f = 64;
  commit_now(*bench, settings);
  bench->channel().jump(jump_at, kPi / 2, 1);

  // a turn of +pi/2 leaves a point nearest (-j)^3 times itself
  AppliedTurns applied(*bench, [jump_at](uint64_t position, int pol) {
    return pol == 0 && position >= jump_at ? 3 : 0;
  });

  bench->hold_input(false);
  bench->run_ticks(jump_cycle + 40);
  settle(*bench);
  report_stream(*bench);

  // what left the block
  const OutCycle* jump_out = nullptr;
  std::vector<uint64_t> slips_x;
  std::vector<uint64_t> slips_y;
  uint64_t turned_x = 0;
  uint64_t turned_y = 0;
  for (const OutCycle& out : bench->outputs()) {
    if (uint64_t(out.channel_index) == jump_cycle) jump_out = &out;
    if (out.tick >= 1 && out.slip[0]) slips_x.push_back(out.tick);
    if (out.tick >= 1 && out.slip[1]) slips_y.push_back(out.tick);
    turned_x += uint64_t(out.turned_count(0));
    turned_y += uint64_t(out.turned_count(1));
  }
  require(jump_out && jump_out->tick == jump_cycle,
          "the output of input cycle " + std::to_string(jump_cycle) + " did not leave as tick " +
              std::to_string(jump_cycle));

  // first lane of X that the exit turns, and every lane of Y
  int64_t first_cycle = -1;
  int first_lane = -1;
  int first_value = 0;
  uint64_t y_turned_lanes = 0;
  for (const auto& [cycle, turns] : applied.lanes()) {
    for (int lane = 0; lane < kLanes; lane++) {
      const int value = turns[0][size_t(lane)];
      if (first_cycle < 0 && value != 0) {
        first_cycle = int64_t(cycle);
        first_lane = lane;
        first_value = value;
      }
      y_turned_lanes += turns[1][size_t(lane)] != 0;
    }
  }
  uint64_t after_start = 0;
  uint64_t after_start_right = 0;
  for (const auto& [cycle, turns] : applied.lanes()) {
    for (int lane = 0; lane < kLanes; lane++) {
      if (first_cycle < 0 || int64_t(cycle) < first_cycle ||
          (int64_t(cycle) == first_cycle && lane < first_lane)) {
        continue;
      }
      after_start++;
      after_start_right += turns[0][size_t(lane)] == 1;
    }
  }

  std::string slip_ticks;
  for (uint64_t tick : slips_x) slip_ticks += " " + std::to_string(tick);
  note("out_slip_o[0] after tick 0 in the outputs of ticks:%s",
       slip_ticks.empty() ? " none" : slip_ticks.c_str());
  note("X correction first applied at lane %d of channel cycle %lld, by %d quarter turns",
       first_lane, static_cast<long long>(first_cycle), first_value);
  note("X: %llu data symbols a quarter turn off; Y: %llu, with %llu lanes turned by the exit",
       static_cast<unsigned long long>(turned_x), static_cast<unsigned long long>(turned_y),
       static_cast<unsigned long long>(y_turned_lanes));
  const uint64_t slips = bench->read_counter(kCntSlipX);
  const uint64_t acquisitions = bench->read_counter(kCntAcqX);
  const uint64_t losses = bench->read_counter(kCntLossX);
  const uint64_t slips_of_y = bench->read_counter(kCntSlipY);
  note("CNT_SLIP_X %llu, CNT_ACQ_X %llu, CNT_LOSS_X %llu, CNT_SLIP_Y %llu",
       static_cast<unsigned long long>(slips), static_cast<unsigned long long>(acquisitions),
       static_cast<unsigned long long>(losses), static_cast<unsigned long long>(slips_of_y));

  require(slips == 1 && acquisitions == 1 && losses == 0,
          "X should see one acquisition and one slip, and no loss of lock");
  require(jump_out->slip[0], "out_slip_o[0] is low in output cycle " + std::to_string(jump_cycle));
  require(slips_x.size() == 1, "out_slip_o[0] is high in more than output cycle " +
                                   std::to_string(jump_cycle) + " after tick 0");
  require(first_cycle == int64_t(jump_cycle) && first_lane == start_lane && first_value == 1,
          "the correction of X starts at lane " + std::to_string(first_lane) +
              " of channel cycle " + std::to_string(first_cycle) +
              ", the slip position rule gives lane " +
              std::to_string(start_lane) + " of cycle " + std::to_string(jump_cycle));
  require(after_start == after_start_right,
          "the correction of X does not hold one quarter turn from its start on");
  require(slips_y.empty() && slips_of_y == 0 && turned_y == 0 && y_turned_lanes == 0,
          "polarization Y was touched by the slip of X");
  require(turned_x < uint64_t(kPilotPeriod),
          std::to_string(turned_x) + " data symbols of X left a quarter turn off, fewer than P = " +
              std::to_string(kPilotPeriod) + " allowed");
  require(bench->outputs().back().lock[0] && bench->outputs().back().lock[1],
          "not locked at the end of the stream");
}


// A directed run with +pi/2 jumps of X on a clean channel. The applied turns
// of X must change exactly at the listed positions, out_slip_o must be high
// in exactly the listed output cycles, and the counters and the number of
// data symbols left with a wrong correction must match.
struct SlipSequence {
  Settings settings;
  ChannelConfig channel;
  std::vector<uint64_t> jumps;  // X, +pi/2 each
  std::vector<std::pair<uint64_t, int>> corrections;  // X turns from each position on
  std::array<std::set<uint64_t>, kPols> event_cycles;
  uint64_t slips = 0;
  uint64_t wrong = 0;  // data symbols of X
  uint64_t missing = 0;
  uint64_t length = 0;
  std::function<void(Bench&)> prepare;
  std::function<void(Bench&)> finish;
};

std::string position_text(uint64_t position) {
  return std::to_string(position / kLanes) + ":" + std::to_string(position % kLanes);
}

void run_slip_sequence(const TestRun& run, const SlipSequence& plan) {
  BenchOptions options;
  options.channel = plan.channel;
  auto bench = make_bench(run, options);
  commit_now(*bench, plan.settings);
  for (uint64_t position : plan.jumps) bench->channel().jump(position, kPi / 2, 1);
  if (plan.prepare) plan.prepare(*bench);

  const std::vector<uint64_t> jumps = plan.jumps;
  AppliedTurns applied(*bench, [jumps](uint64_t position, int pol) {
    if (pol != 0) return 0;
    int count = 0;
    for (uint64_t jump : jumps) count += position >= jump;
    return (-count) & 3;
  });

  bench->hold_input(false);
  bench->run_ticks(plan.length);
  settle(*bench);
  report_stream(*bench);

  // where the applied turns of each polarization change
  std::array<std::vector<std::pair<uint64_t, int>>, kPols> changes;
  std::array<int, kPols> last{{0, 0}};
  for (const auto& [cycle, turns] : applied.lanes()) {
    for (int pol = 0; pol < kPols; pol++) {
      for (int lane = 0; lane < kLanes; lane++) {
        const int value = turns[size_t(pol)][size_t(lane)];
        if (value == last[size_t(pol)]) continue;
        changes[size_t(pol)].emplace_back(cycle * kLanes + uint64_t(lane), value);
        last[size_t(pol)] = value;
      }
    }
  }
  std::array<std::set<uint64_t>, kPols> slip_cycles;
  uint64_t wrong_x = 0;
  uint64_t wrong_y = 0;
  for (const OutCycle& out : bench->outputs()) {
    for (int pol = 0; pol < kPols; pol++) {
      if (out.slip[size_t(pol)]) slip_cycles[size_t(pol)].insert(uint64_t(out.channel_index));
    }
    wrong_x += uint64_t(out.turned_count(0));
    wrong_y += uint64_t(out.turned_count(1));
  }

  std::string seen;
  for (const auto& [position, value] : changes[0]) {
    seen += " " + position_text(position) + "=" + std::to_string(value);
  }
  note("X correction changes (cycle:lane=turns):%s", seen.empty() ? " none" : seen.c_str());
  for (int pol = 0; pol < kPols; pol++) {
    std::string cycles;
    for (uint64_t cycle : slip_cycles[size_t(pol)]) cycles += " " + std::to_string(cycle);
    note("out_slip_o[%d] in the outputs of input cycles:%s", pol,
         cycles.empty() ? " none" : cycles.c_str());
  }
  note("data symbols with a wrong correction: X %llu, Y %llu",
       static_cast<unsigned long long>(wrong_x), static_cast<unsigned long long>(wrong_y));
  const uint64_t slips_x = bench->read_counter(kCntSlipX);
  const uint64_t slips_y = bench->read_counter(kCntSlipY);
  const uint64_t acq_x = bench->read_counter(kCntAcqX);
  const uint64_t acq_y = bench->read_counter(kCntAcqY);
  const uint64_t loss_x = bench->read_counter(kCntLossX);
  const uint64_t loss_y = bench->read_counter(kCntLossY);
  const uint64_t missing = bench->read_counter(kCntMissing);
  const uint64_t unexpected = bench->read_counter(kCntUnexpected);
  note("CNT_SLIP_X %llu, CNT_ACQ_X %llu, CNT_LOSS_X %llu, CNT_SLIP_Y %llu, CNT_ACQ_Y %llu, "
       "CNT_LOSS_Y %llu, CNT_MISSING %llu, CNT_UNEXPECTED %llu",
       static_cast<unsigned long long>(slips_x), static_cast<unsigned long long>(acq_x),
       static_cast<unsigned long long>(loss_x), static_cast<unsigned long long>(slips_y),
       static_cast<unsigned long long>(acq_y), static_cast<unsigned long long>(loss_y),
       static_cast<unsigned long long>(missing), static_cast<unsigned long long>(unexpected));
  if (plan.finish) plan.finish(*bench);

  // against what was sent
  for (size_t i = 0; i < plan.corrections.size(); i++) {
    const auto& [position, value] = plan.corrections[i];
    require(i < changes[0].size() && changes[0][i].first == position &&
                changes[0][i].second == value,
            "correction " + std::to_string(i + 1) + " of X should give " + std::to_string(value) +
                " quarter turns from " + position_text(position) + ", seen:" + seen);
  }
  require(changes[0].size() == plan.corrections.size(),
          "X correction changes more often than expected, seen:" + seen);
  require(changes[1].empty() && wrong_y == 0, "polarization Y was turned by the exit");
  for (int pol = 0; pol < kPols; pol++) {
    require(slip_cycles[size_t(pol)] == plan.event_cycles[size_t(pol)],
            "out_slip_o[" + std::to_string(pol) + "] is not high in exactly the output cycles "
            "of the expected events");
  }
  require(wrong_x == plan.wrong, std::to_string(wrong_x) + " data symbols of X have a wrong "
                                     "correction, the slip position rule gives " +
                                     std::to_string(plan.wrong));
  require(slips_x == plan.slips && acq_x == 1 && loss_x == 0,
          "X should count " + std::to_string(plan.slips) +
              " slips, one acquisition and no loss of lock");
  require(slips_y == 0 && acq_y == 1 && loss_y == 0,
          "Y should count one acquisition and nothing else");
  require(missing == plan.missing && unexpected == 0, "unexpected framing counts");
  require(bench->outputs().back().lock[0] && bench->outputs().back().lock[1],
          "not locked at the end of the stream");
}

ChannelConfig clean_channel(int frames_after) {
  ChannelConfig channel = steady_channel();
  channel.es_n0_db = -1.0;
  channel.phase = 0.2;
  channel.frames_after = frames_after;
  return channel;
}

}  // namespace

void test_slip_start_t7(const TestRun& run) { slip_start_case(run, 7); }

void test_slip_start_t8(const TestRun& run) { slip_start_case(run, 8); }

// Jumps of +pi/2, -pi/2 and pi at random symbols 20 to 60 pilot periods apart,
// on the quiet channel at a random phase, with P = 28 and V = 8. K, T (6 to 8),
// F and the seeds change every few frames. Every jump must give a correction
// that starts in the pilot interval holding the jump and leave fewer than P
// data symbols a quarter turn off.
void test_jump_random_p28(const TestRun& run) {
  Rng draw(run.seed * 2862933555777941757ull + 28);
  BenchOptions options;
  options.channel = quiet_channel();
  options.channel.phase = draw.uniform() * 2 * kPi;
  auto bench = make_bench(run, options);

  // settings, a T of each value in every three segments
  const int segments = 15;
  const uint64_t segment_cycles = 200;
  uint64_t length = uint64_t(options.channel.frames_after);
  int64_t frame = 0;
  std::array<int, 3> thresholds{{6, 7, 8}};
  std::string drawn;
  for (int segment = 0; segment < segments; segment++) {
    if (segment % 3 == 0) {
      for (int i = 2; i > 0; i--) {
        std::swap(thresholds[size_t(i)], thresholds[size_t(draw.range(0, i))]);
      }
    }
    Settings settings;
    settings.k = draw.range(0, 3);
    settings.p = kPilotPeriod;
    settings.v = 8;
    settings.t = thresholds[size_t(segment % 3)];
    // a COMMIT between frame starts needs about 14 cycles
    settings.f = draw.range(24, 160);
    settings.seed_x = uint16_t(draw.range(1, 0x7FFF));
    settings.seed_y = uint16_t(draw.range(1, 0x7FFF));
    if (segment == 0) {
      commit_now(*bench, settings);
    } else {
      commit_for_frame(*bench, settings, frame);
    }
    const uint64_t frame_cycles = uint64_t(settings.f);
    const int64_t frames = int64_t((segment_cycles + frame_cycles - 1) / frame_cycles);
    frame += frames;
    length += uint64_t(frames) * uint64_t(settings.f);
    drawn += " " + std::to_string(settings.k) + "/" + std::to_string(settings.t) + "/" +
             std::to_string(settings.f);
  }
  note("K/T/F of the %d segments:%s", segments, drawn.c_str());

  const double sizes[] = {kPi / 2, -kPi / 2, kPi};
  std::vector<Jump> jumps;
  uint64_t position = 40 * uint64_t(kLanes) + uint64_t(draw.range(0, kLanes - 1));
  while (position < (length - 30) * uint64_t(kLanes)) {
    jumps.push_back(Jump{position, sizes[draw.range(0, 2)], draw.range(1, 3), kPilotPeriod - 1});
    position += uint64_t(kPilotPeriod) * uint64_t(draw.range(20, 60)) +
                uint64_t(draw.range(0, kPilotPeriod - 1));
  }
  schedule_jumps(*bench, jumps);
  bench->hold_input(false);
  bench->run_ticks(length + 10);
  settle(*bench);
  report_stream(*bench);

  // The event lies in the interval of the first pilot at or after the jump,
  // which begins in the cycle before when that pilot is on lane 0.
  std::map<uint64_t, std::array<bool, kPols>> slip_by_cycle;
  for (const OutCycle& out : bench->outputs()) {
    slip_by_cycle[uint64_t(out.channel_index)] = out.slip;
  }
  uint64_t missed = 0;
  std::string first_missed;
  for (const Jump& jump : jumps) {
    const uint64_t pilot = (jump.position + kPilotPeriod - 1) / kPilotPeriod * kPilotPeriod;
    const uint64_t opens = pilot - (kPilotPeriod - 1);
    for (int pol = 0; pol < kPols; pol++) {
      if (!(jump.mask & (1 << pol))) continue;
      bool seen = false;
      for (uint64_t cycle = opens / kLanes; cycle <= pilot / kLanes; cycle++) {
        seen = seen || slip_by_cycle[cycle][size_t(pol)];
      }
      if (!seen) {
        if (missed == 0) {
          first_missed = "no out_slip_o[" + std::to_string(pol) +
                         "] in the output of the pilot interval " + std::to_string(opens) + " to " +
                         std::to_string(pilot) + " that holds the jump of " +
                         std::to_string(jump.radians) + " rad at position " +
                         std::to_string(jump.position);
        }
        missed++;
      }
    }
  }
  note("%llu of the jumps' polarizations without out_slip_o in the jump's pilot interval",
       static_cast<unsigned long long>(missed));

  // turned data symbols of each jump, each counted at the nearest jump
  std::vector<std::array<uint64_t, kPols>> count(jumps.size(), {{0, 0}});
  for (const OutCycle& out : bench->outputs()) {
    for (int pol = 0; pol < kPols; pol++) {
      for (int lane = 0; lane < kLanes; lane++) {
        if (!out.turned[size_t(pol)][size_t(lane)]) continue;
        const uint64_t at = position_of(out, lane);
        size_t nearest = jumps.size();
        uint64_t distance = ~0ull;
        for (size_t j = 0; j < jumps.size(); j++) {
          if (!(jumps[j].mask & (1 << pol))) continue;
          const uint64_t jump_at = jumps[j].position;
          const uint64_t d = at > jump_at ? at - jump_at : jump_at - at;
          if (d < distance) {
            distance = d;
            nearest = j;
          }
        }
        if (nearest < jumps.size()) count[nearest][size_t(pol)]++;
      }
    }
  }
  uint64_t over = 0;
  uint64_t checked = 0;
  uint64_t worst = 0;
  for (size_t j = 0; j < jumps.size(); j++) {
    for (int pol = 0; pol < kPols; pol++) {
      if (!(jumps[j].mask & (1 << pol))) continue;
      checked++;
      over += count[j][size_t(pol)] >= uint64_t(kPilotPeriod);
      worst = std::max(worst, count[j][size_t(pol)]);
    }
  }
  note("%zu jumps, %llu of their %llu polarizations left P = %d or more data symbols a quarter "
       "turn off, at most %llu",
       jumps.size(), static_cast<unsigned long long>(over),
       static_cast<unsigned long long>(checked),
       kPilotPeriod, static_cast<unsigned long long>(worst));
  check_jumps(*bench, jumps, 0);
  require(missed == 0, first_missed);
}

// P = 28, V = 8, T = 5, F = 64 and frame starts from tick 0. X turns by +pi/2
// at 100:10, so the slip declared on cycle 101 starts at 100:1 after the
// pilot at 100:0. A second +pi/2 at 101:40 is declared on cycle 103. The
// search starts again from the pilots of cycle 101, so the pilot at 101:28
// agrees with the new reference and the correction starts at 101:29,
// leaving 9 + 11 data symbols wrong.
void test_slip_second_jump(const TestRun& run) {
  const uint64_t m = 100;
  SlipSequence plan;
  plan.settings.k = 2;
  plan.settings.p = kPilotPeriod;
  plan.settings.v = 8;
  plan.settings.t = 5;
  plan.settings.f = 64;
  plan.channel = clean_channel(0);
  plan.jumps = {m * kLanes + 10, (m + 1) * kLanes + 40};
  plan.corrections = {{m * kLanes + 1, 1}, {(m + 1) * kLanes + 29, 2}};
  plan.event_cycles[0] = {0, m, m + 1};
  plan.event_cycles[1] = {0};
  plan.slips = 2;
  plan.wrong = 9 + 11;
  plan.length = m + 40;
  run_slip_sequence(run, plan);
}

// The first frame start is at cycle 30, with P = 28, V = 8 and T = 5, and X
// turns by +pi/2 at 31:40. Cycle 31 acquires 0 (at 15:0, the oldest symbol
// in the delay line) and cycle 33 declares the slip, which must start at
// 31:29 after the agreeing pilot at 31:28 of the acquiring cycle.
void test_slip_after_acquisition(const TestRun& run) {
  const uint64_t f = 30;
  SlipSequence plan;
  plan.settings.k = 2;
  plan.settings.p = kPilotPeriod;
  plan.settings.v = 8;
  plan.settings.t = 5;
  plan.settings.f = 64;
  plan.channel = clean_channel(int(f));
  plan.jumps = {(f + 1) * kLanes + 40};
  plan.corrections = {{(f + 1) * kLanes + 29, 1}};
  plan.event_cycles[0] = {f + 1 - kBackLimit, f + 1};
  plan.event_cycles[1] = {f + 1 - kBackLimit};
  plan.slips = 1;
  plan.wrong = 11;
  plan.length = f + 40;
  run_slip_sequence(run, plan);
}

// P = 112, V = 4, T = 3 and F = 7 from cycle 3, so pilot a is at n:0 with
// n = 51. The frame start of cycle 52 is missing, so cycles 52 to 58 do
// not vote and 59 confirms framing again. X turns by +pi/2 at 53:32, and
// a short phase ramp on both polarizations makes the unwrapper step down at
// 58:48, in the interval of 59:0, the pilot appended after a. That interval
// does not begin right after a, so the slip declared on cycle 61 must start
// at 51:1 and not at the step.
void test_slip_gap(const TestRun& run) {
  const uint64_t n = 51;
  const uint64_t step_at = (n + 7) * kLanes + 48;
  const double ramp_rate = -0.002;  // radians per symbol
  const int ramp_symbols = 125;
  const int ramp_lead = 67;

  SlipSequence plan;
  plan.settings.k = 2;
  plan.settings.p = 112;
  plan.settings.v = 4;
  plan.settings.t = 3;
  plan.settings.f = 7;
  plan.channel = clean_channel(3);
  plan.channel.phase = -0.70;
  plan.jumps = {(n + 2) * kLanes + 32};
  plan.corrections = {{n * kLanes + 1, 1}};
  plan.event_cycles[0] = {0, n};
  plan.event_cycles[1] = {0};
  plan.slips = 1;
  plan.wrong = 111 + 111 + 31;
  plan.missing = 1;
  plan.length = n + 40;

  // estimates of X per sub-block, from the model
  auto estimates = std::make_shared<std::map<uint64_t, std::array<int, 7>>>();
  plan.prepare = [=](Bench& bench) {
    bench.channel().at_cycle(n + 1, [](Channel& channel) { channel.drop_next_start(); });
    const uint64_t ramp_from = step_at - uint64_t(ramp_lead);
    for (int i = 0; i < ramp_symbols; i++) {
      bench.channel().jump(ramp_from + uint64_t(i), ramp_rate, 3);
    }
    bench.on_after([estimates](Bench& b) {
      const Model::Probe probe = b.model().probe();
      std::array<int, 7>& row = (*estimates)[probe.out_cycle];
      for (int j = 0; j < 7; j++) row[size_t(j)] = probe.out_phase[0][size_t(16 * j)] & 15;
    });
  };

  // unwrapper steps of X near the gap
  plan.finish = [=](Bench&) {
    std::string steps;
    std::vector<uint64_t> down_steps;
    int previous = -1;
    for (const auto& [cycle, row] : *estimates) {
      for (int j = 0; j < 7; j++) {
        const int b = row[size_t(j)];
        const uint64_t position = cycle * kLanes + uint64_t(16 * j);
        if (previous >= 0 && cycle + 1 >= n && cycle <= n + 10) {
          const int d = b - previous;
          if (d > 8) down_steps.push_back(position);
          if (d > 8 || d < -8) steps += std::string(d > 8 ? " down " : " up ") + position_text(position);
        }
        previous = b;
      }
    }
    note("unwrapper steps of X in the model, cycles %llu to %llu:%s",
         static_cast<unsigned long long>(n), static_cast<unsigned long long>(n + 10),
         steps.empty() ? " none" : steps.c_str());
    uint64_t last_down = 0;
    for (uint64_t position : down_steps) {
      if (position > (n + 7) * kLanes && position <= (n + 8) * kLanes) last_down = position;
    }
    require(last_down == step_at,
            "test construction: the last down-step of X in the interval of " +
                position_text((n + 8) * kLanes) + " should be at " + position_text(step_at));
  };
  run_slip_sequence(run, plan);
}

}  // namespace top
}  // namespace cpr
