// Top-level tests of cyb_sdfec against the reference model

#include "top_tests.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <map>
#include <memory>
#include <set>

#include "top_bench.h"
#include "top_cases.h"
#include "top_helpers.h"
#include "verilated.h"

namespace top {

namespace {

constexpr uint32_t kIdValue = 0xCA5DFEC1u;
constexpr int kLSoft = cyb::kLSoft;
constexpr int kLHard = cyb::kLHard;
constexpr uint64_t kFullRateLatency = kLatTicks + kRegCycles;

// tick, relative to 18k, in which stage s reads group g of B(k) in its row
// pass, and in which its write for column group g of B(k) lands
constexpr int row_read(int stage, int group) { return cyb::kOffset[stage - 1] + group; }
constexpr int column_landing(int stage, int group) {
  return kGroups + cyb::kOffset[stage - 1] + group + (stage <= cyb::kNumSoft ? kLSoft : kLHard);
}

}  // namespace

void note(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::printf("  ");
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
  std::fflush(stdout);
}

std::unique_ptr<Bench> make_bench(const TestRun& run, BenchOptions options) {
  options.tp_lanes = run.tp_lanes;
  if (options.seed == 1) options.seed = run.seed;
  auto bench = std::make_unique<Bench>(options);
  bench->reset_all();
  return bench;
}

cyb::Profile default_profile(const TestRun& run) { return cyb::default_profile(run.tp_lanes); }

cyb::Profile uniform_profile(const TestRun& run, int tp) {
  cyb::Profile profile = default_profile(run);
  for (int s = 0; s < cyb::kNumSoft; s++) profile.tp[s] = tp;
  return profile;
}

cyb::Profile random_profile(const TestRun& run, Rng& rng, double bypass_chance) {
  cyb::Profile profile;
  for (int s = 0; s < cyb::kNumSoft; s++) {
    profile.tp[s] = rng.range(1, run.tp_lanes);
    profile.alpha[s] = rng.range(0, 31);
    profile.beta[s] = rng.range(0, 31);
  }
  profile.hard_en[0] = rng.chance(0.7);
  profile.hard_en[1] = rng.chance(0.7);
  profile.anchor[0] = rng.chance(0.5);
  profile.anchor[1] = rng.chance(0.5);
  profile.bypass = rng.chance(bypass_chance);
  return profile;
}

void set_profile_now(Bench& bench, const cyb::Profile& profile) {
  bench.push_profile(profile);
  bench.run_until([&] { return bench.apb().idle(); }, 200, "profile commit");
}

// commits plan[id] while the block before it arrives, so block id decodes under it
void commit_ahead(Bench& bench, const std::map<uint64_t, cyb::Profile>& plan) {
  bench.after_cycle = [plan](Bench& b) {
    if (!b.last_taken() || !b.last_in().in_block_start || !b.last_beat().block) return;
    auto it = plan.find(b.last_beat().block->id + 1);
    if (it != plan.end()) b.push_profile(it->second);
  };
}

void check_full_rate(const Bench& bench) {
  for (uint64_t interval : bench.block_intervals()) {
    require(interval == uint64_t(kGroups),
            "blocks left " + std::to_string(interval) + " cycles apart at full rate");
  }
  require(bench.latency_min() == kFullRateLatency && bench.latency_max() == kFullRateLatency,
          "full-rate latency " + std::to_string(bench.latency_min()) + " to " +
              std::to_string(bench.latency_max()) + " cycles, the specification gives " +
              std::to_string(kFullRateLatency));
}

void check_delivered(const Bench& bench, const std::vector<TxBlockPtr>& sent) {
  require(bench.rx().size() == sent.size(),
          std::to_string(bench.rx().size()) + " blocks left, " + std::to_string(sent.size()) +
              " expected");
  for (size_t i = 0; i < sent.size(); i++) {
    require(bench.rx()[i].slot.block == sent[i],
            "block " + std::to_string(i) + " left out of order or mixed");
  }
}

int payload_errors(const Bench& bench) {
  int errors = 0;
  for (const RxBlock& block : bench.rx()) errors += std::max(0, block.payload_errors());
  return errors;
}

void report_stream(const Bench& bench, const char* what) {
  uint64_t raw = 0;
  uint64_t bits = 0;
  for (const RxBlock& block : bench.rx()) {
    if (!block.slot.block) continue;
    raw += uint64_t(raw_errors(*block.slot.block));
    bits += kBlockBits;
  }
  note("%s: %zu blocks out, pre-FEC BER %.2e, latency %llu to %llu cycles (%d ticks + %d), "
       "%d post-FEC payload bit errors",
       what, bench.rx().size(), bits ? double(raw) / double(bits) : 0.0,
       static_cast<unsigned long long>(bench.latency_min()),
       static_cast<unsigned long long>(bench.latency_max()), kLatTicks, kRegCycles,
       payload_errors(bench));
}

bool same_outputs(const std::vector<RxBlock>& a, const std::vector<RxBlock>& b,
                  std::string* difference) {
  if (a.size() != b.size()) {
    *difference = std::to_string(a.size()) + " against " + std::to_string(b.size()) + " blocks";
    return false;
  }
  for (size_t i = 0; i < a.size(); i++) {
    if (a[i].data != b[i].data || cyb::pack_status(a[i].status) != cyb::pack_status(b[i].status)) {
      *difference = "block " + std::to_string(i) + " differs";
      return false;
    }
  }
  return true;
}

// full-rate stream under one profile, flushed with encoded blocks
void stream_test(const TestRun& run, const cyb::Profile& profile, int blocks, const char* what,
                 double gap_probability, std::vector<RxBlock>* outputs, bool random_init) {
  BenchOptions options;
  options.random_init = random_init;
  auto bench = make_bench(run, options);
  set_profile_now(*bench, profile);
  bench->source().set_gaps(gap_probability, 6);
  std::vector<TxBlockPtr> sent = bench->send_new(blocks);
  bench->send_flush();
  bench->finish();
  check_delivered(*bench, sent);
  if (gap_probability == 0.0) check_full_rate(*bench);
  report_stream(*bench, what);
  if (outputs) *outputs = bench->rx();
}

// wrong bits with a given LLR magnitude, at (row, column) of a block
void flip_llr(TxBlock& block, int row, int column, int magnitude) {
  block.llr_at(row, column) = int8_t(block.bit(row, column) ? magnitude : -magnitude);
}

Beat junk_beat(Rng& rng, bool block_start) {
  Beat beat;
  beat.block_start = block_start;
  beat.junk = rng.next();
  return beat;
}

void push_partial(Bench& bench, const TxBlockPtr& block, int rows) {
  for (int g = 0; g < rows; g++) {
    Beat beat;
    beat.block = block;
    beat.group = g;
    beat.block_start = g == 0;
    bench.source().push_beat(beat);
  }
}

// full rate, every profile kind

void test_full_default(const TestRun& run) {
  stream_test(run, default_profile(run), 10 * run.scale, "default profile");
}

void test_full_min(const TestRun& run) {
  stream_test(run, uniform_profile(run, 1), 8 * run.scale, "tp 1/1/1");
}

void test_full_max(const TestRun& run) {
  stream_test(run, uniform_profile(run, run.tp_lanes), 8 * run.scale, "tp at TP_LANES");
}

void test_full_hard_off(const TestRun& run) {
  cyb::Profile profile = default_profile(run);
  profile.hard_en[0] = false;
  profile.hard_en[1] = false;
  stream_test(run, profile, 8 * run.scale, "hard stages off");
}

void test_full_bypass(const TestRun& run) {
  cyb::Profile profile = default_profile(run);
  profile.bypass = true;
  auto bench = make_bench(run);
  set_profile_now(*bench, profile);
  std::vector<TxBlockPtr> sent = bench->send_new(6 * run.scale);
  bench->send_flush();
  bench->finish();
  check_delivered(*bench, sent);
  check_full_rate(*bench);

  // a bypassed stream leaves as the signs of its LLRs
  for (const RxBlock& block : bench->rx()) {
    for (int r = 0; r < kRows; r++) {
      for (int c = 0; c < kPayload; c++) {
        const int sign = block.slot.block->llr_at(r, c) < 0 ? 1 : 0;
        require(block.data[r * kPayload + c] == sign,
                "bypassed bit (" + std::to_string(r) + ", " + std::to_string(c) +
                    ") is not the LLR sign");
      }
    }
    require(block.status.corr_ones == 0 && block.status.corr_zeros == 0,
            "bypassed block reports corrections");
    for (int s = 0; s < cyb::kNumStages; s++) {
      require(block.status.uncorr[s] == 0, "bypassed block counts uncorrectable codewords");
    }
  }
  report_stream(*bench, "bypass");
}

// random gaps: same outputs as at full rate, latency fixed in ticks
void test_gaps(const TestRun& run) {
  std::vector<RxBlock> full;
  std::vector<RxBlock> gapped;
  stream_test(run, default_profile(run), 8 * run.scale, "full rate", 0.0, &full);
  stream_test(run, default_profile(run), 8 * run.scale, "gaps 35%, bursts up to 6", 0.35,
              &gapped);
  std::string difference;
  require(same_outputs(full, gapped, &difference),
          "outputs under gaps differ from full rate: " + difference);
}

// random two-state initial state
void test_random_init(const TestRun& run) {
  stream_test(run, default_profile(run), 6 * run.scale, "random initial state", 0.0, nullptr,
              true);
}

// tp and the rest of the profile changing on every block
void test_tp_every_block(const TestRun& run) {
  auto bench = make_bench(run);
  Rng rng(run.seed + 77);
  const int blocks = 14 * run.scale;
  std::map<uint64_t, cyb::Profile> plan;
  std::vector<TxBlockPtr> sent;
  for (int i = 0; i < blocks; i++) {
    sent.push_back(bench->make_block());
    cyb::Profile profile = random_profile(run, rng, 0.1);
    // steps between the two ends of the range
    if (i % 4 == 0) profile = uniform_profile(run, run.tp_lanes);
    if (i % 4 == 1) profile = uniform_profile(run, 1);
    plan[sent.back()->id] = profile;
  }
  set_profile_now(*bench, plan[sent.front()->id]);
  commit_ahead(*bench, plan);
  for (const TxBlockPtr& block : sent) bench->send(block);
  bench->send_flush();
  bench->finish();
  check_delivered(*bench, sent);
  check_full_rate(*bench);
  for (size_t i = 1; i < bench->rx().size(); i++) {
    require(bench->rx()[i].status.epoch == uint16_t(bench->rx()[i - 1].status.epoch + 1),
            "epoch did not step by one per block at block " + std::to_string(i));
  }
  report_stream(*bench, "profile per block");
}

// tp 93 to 1 and back on consecutive blocks
void test_tp_step(const TestRun& run) {
  auto bench = make_bench(run);
  const int steps[] = {run.tp_lanes, run.tp_lanes, 1, 1, run.tp_lanes, 1, run.tp_lanes,
                       run.tp_lanes / 2 + 1, 1, run.tp_lanes};
  std::map<uint64_t, cyb::Profile> plan;
  std::vector<TxBlockPtr> sent;
  for (int tp : steps) {
    sent.push_back(bench->make_block());
    plan[sent.back()->id] = uniform_profile(run, tp);
  }
  set_profile_now(*bench, plan[sent.front()->id]);
  const uint16_t first_epoch = bench->epoch_register();
  commit_ahead(*bench, plan);
  for (const TxBlockPtr& block : sent) bench->send(block);
  bench->send_flush();
  bench->finish();
  check_delivered(*bench, sent);
  check_full_rate(*bench);

  // each block carries the epoch of its own commit, so block i ran at steps[i]
  std::string stepped;
  for (size_t i = 0; i < bench->rx().size(); i++) {
    require(bench->rx()[i].status.epoch == uint16_t(first_epoch + i),
            "block " + std::to_string(i) + " did not decode under its own commit");
    stepped += " " + std::to_string(steps[i]);
  }
  note("tp per block:%s", stepped.c_str());
  report_stream(*bench, "tp stepping");
}

// LLR corner values

void test_llr_zero(const TestRun& run) {
  auto bench = make_bench(run);
  std::vector<TxBlockPtr> sent;
  for (int i = 0; i < 4 + kFlushBlocks; i++) {
    TxBlockPtr block = bench->encoder().next_zero();
    std::fill(block->llr.begin(), block->llr.end(), 0);
    bench->send(block);
    if (i < 4) sent.push_back(block);
  }
  bench->finish();
  check_delivered(*bench, sent);
  for (const RxBlock& block : bench->rx()) {
    require(block.payload_errors() == 0, "all-zero LLRs did not decode to zeros");
  }
  report_stream(*bench, "all-zero LLRs");
}

void test_llr_saturated(const TestRun& run) {
  BenchOptions options;
  options.clean = true;
  options.clean_magnitude = 31;
  auto bench = make_bench(run, options);
  Rng rng(run.seed + 5);
  std::vector<TxBlockPtr> sent;
  int wrong = 0;
  for (int i = 0; i < 5 * run.scale; i++) {
    TxBlockPtr block = bench->make_block();
    // correct ones at -32, and up to three saturated wrong signs in some rows
    for (int k = 0; k < kBlockBits; k++) {
      if (block->bits[k] && rng.chance(0.5)) block->llr[k] = -32;
    }
    std::set<int> columns_used;
    for (int row = 0; row < kRows; row += 7) {
      const int count = rng.range(1, 3);
      for (int e = 0; e < count; e++) {
        int column = rng.range(0, kCols - 1);
        if (!columns_used.insert(column).second) continue;
        block->llr_at(row, column) = block->bit(row, column) ? 31 : int8_t(rng.chance(0.5) ? -32 : -31);
        wrong++;
      }
      if (columns_used.size() > 150) columns_used.clear();
    }
    sent.push_back(block);
    bench->send(block);
  }
  bench->send_flush();
  bench->finish();
  check_delivered(*bench, sent);
  note("%d saturated wrong-sign LLRs sent", wrong);
  report_stream(*bench, "saturated LLRs");
  require(payload_errors(*bench) == 0, "saturated wrong signs were left in the payload");
}

// five errors whose nearest codeword lies across shortened positions
void test_miscorrect5(const TestRun& run) {
  const CaseFile file = load_case("top_miscorrect5.txt");
  const int row = int(case_values(file, "row", 1)[0]);
  std::vector<int> errors;
  for (long p : case_values(file, "errors", 5)) errors.push_back(int(p));
  std::vector<int> nearest;
  for (long e : case_values(file, "nearest", 4)) nearest.push_back(int(e));

  // the case must be what it claims
  std::vector<int> roots = full_length_decode(errors);
  std::sort(roots.begin(), roots.end());
  std::sort(nearest.begin(), nearest.end());
  require(roots == nearest, "case file: the full-length solution is not the one listed");
  require(std::any_of(roots.begin(), roots.end(), [](int e) { return e >= cyb::kCwLen; }),
          "case file: no shortened position in the nearest codeword");
  for (int p : errors) require(p >= kCols, "case file: errors must be in the row part");

  BenchOptions options;
  options.clean = true;
  auto bench = make_bench(run, options);
  const int target = 3;
  std::map<uint64_t, cyb::Profile> plan;
  std::vector<TxBlockPtr> sent;
  for (int i = 0; i < 6; i++) {
    sent.push_back(bench->make_block());
    plan[sent.back()->id] = default_profile(run);
  }
  for (int p : errors) flip_llr(*sent[target], row, p - kCols, 20);
  plan[sent[target]->id] = uniform_profile(run, 1);
  set_profile_now(*bench, default_profile(run));
  commit_ahead(*bench, plan);
  for (const TxBlockPtr& block : sent) bench->send(block);
  bench->send_flush();
  bench->finish();
  check_delivered(*bench, sent);
  const cyb::Status& status = bench->rx()[target].status;
  note("block %d: uncorr %d %d %d %d %d, %d payload errors left", target, status.uncorr[0],
       status.uncorr[1], status.uncorr[2], status.uncorr[3], status.uncorr[4],
       bench->rx()[target].payload_errors());
  require(status.uncorr[0] == 1, "stage 1 did not declare the five-error codeword a failure");
  require(status.uncorr[3] == 1, "stage 4 did not declare the five-error codeword a failure");
}

// datapath reset in mid-traffic

// irq_o may only rise right after an unflagged status word over the threshold
void watch_irq_source(Bench& bench) {
  auto previous_irq = std::make_shared<bool>(false);
  auto previous_unflagged_over = std::make_shared<bool>(false);
  bench.after_cycle = [previous_irq, previous_unflagged_over](Bench& b) {
    const cyb::PinsOut& out = b.last_out();
    require(!out.irq || *previous_irq || *previous_unflagged_over,
            "irq_o rose without an unflagged uncorrectable block");
    *previous_irq = out.irq;
    *previous_unflagged_over = out.status_valid && out.status.uncorr[0] > 0 &&
                               !(out.status.chain_start || out.status.chain_next ||
                                 out.status.chain_end);
  };
}

void arm_uncorr_alarm(Bench& bench) {
  require(!bench.write_reg(kRegIrqCfg, 0x0001), "IRQ_CFG write failed");
  require(!bench.write_reg(kRegIrqEnable, 0x1), "IRQ_ENABLE write failed");
}

// an unflagged uncorrectable block still raises the alarm
void check_alarm_works(Bench& bench) {
  bench.after_cycle = nullptr;
  const CaseFile file = load_case("top_miscorrect5.txt");
  const int row = int(case_values(file, "row", 1)[0]);
  std::vector<TxBlockPtr> more = bench.send_new(4);
  for (long p : case_values(file, "errors", 5)) flip_llr(*more[3], row, int(p) - kCols, 20);
  bench.send_flush();
  bench.finish();
  require(bench.last_out().irq, "irq_o did not rise for an unflagged uncorrectable block");
  require(bench.read_reg(kRegIrqStatus) & 1, "IRQ_STATUS.UNCORR not set");
}

void test_reset_mid_window(const TestRun& run) {
  BenchOptions options;
  options.clean = true;
  auto bench = make_bench(run, options);
  cyb::Profile profile = default_profile(run);
  profile.beta[0] = 5;
  set_profile_now(*bench, profile);
  arm_uncorr_alarm(*bench);
  watch_irq_source(*bench);

  // reset in the middle of a block; the upstream carries on with its stream
  bench->send_new(14);
  bench->run_until([&] { return bench->taken_cycles() >= 6 * 18 + 7; }, 2000, "traffic");
  for (uint32_t addr : {uint32_t(kRegEpoch), uint32_t(kRegActSoft1), counter_lo(kCntBlocks)}) {
    bench->apb().read(addr);
  }
  bench->set_rst_n(false);
  bench->run(3);
  bench->set_rst_n(true);
  bench->run_until([&] { return bench->last_out().ready; }, 16, "ready after reset");
  const uint64_t resumed = bench->now();
  bench->run_until([&] { return bench->tracker().slots() >= 1; }, 2000, "next block-start");
  note("first block after the reset accepted %llu cycles after ready",
       static_cast<unsigned long long>(bench->tracker().slot(0).start_cycle - resumed + 1));
  bench->send_flush();
  bench->finish();
  note("%zu blocks out after the reset", bench->rx().size());
  require(bench->rx().size() >= 2 && bench->rx()[0].status.chain_start &&
              bench->rx()[1].status.chain_next,
          "the first blocks after the reset are not flagged");
  require(bench->read_reg(kRegEpoch) == 1, "EPOCH changed across a datapath reset");
  check_alarm_works(*bench);
}

// a block-start waiting through the reset goes in the first cycle ready_o is high
void test_rst_first_cycle(const TestRun& run) {
  auto bench = make_bench(run);
  bench->send_new(6);
  bench->run_until(
      [&] {
        const Offer& next = bench->source().peek(0);
        return bench->taken_cycles() > 36 && next.valid && next.beat.group == 16;
      },
      2000, "row group 16");
  bench->set_rst_n(false);
  bench->run(4);
  bench->set_rst_n(true);
  bench->run_until([&] { return bench->last_out().ready; }, 16, "ready after reset");
  const uint64_t first_ready = bench->now() - 1;
  require(bench->tracker().slots() >= 1 && bench->tracker().slot(0).start_cycle == first_ready,
          "block-start in the first ready cycle after the datapath reset was not accepted");
  bench->send_new(2);
  bench->send_flush();
  bench->finish();
  require(!bench->rx().empty() && bench->rx()[0].slot.start_cycle == first_ready &&
              bench->rx()[0].payload_errors() >= 0,
          "the block taken in the first ready cycle did not leave");
  note("%zu blocks out, the first accepted in cycle %llu", bench->rx().size(),
       static_cast<unsigned long long>(first_ready));
}

// resyncs with the upstream encoding carrying on: flagged blocks never raise UNCORR
void test_resync_flags_irq(const TestRun& run) {
  BenchOptions options;
  options.clean = true;
  auto bench = make_bench(run, options);
  arm_uncorr_alarm(*bench);
  watch_irq_source(*bench);
  Rng rng(run.seed + 13);
  bench->send_new(3);
  push_partial(*bench, bench->make_block(), 9);
  bench->send_new(4);
  bench->source().push_beat(junk_beat(rng, false));
  bench->send_new(4);
  bench->send_flush();
  bench->finish();
  int flagged_uncorr = 0;
  for (const RxBlock& block : bench->rx()) {
    const bool flagged =
        block.status.chain_start || block.status.chain_next || block.status.chain_end;
    if (flagged && block.status.uncorr[0] > 0) flagged_uncorr++;
  }
  note("%zu blocks out, %d flagged with stage-1 failures", bench->rx().size(), flagged_uncorr);
  require(flagged_uncorr > 0, "no flagged block had failures, the case proves nothing");
  require((bench->read_reg(kRegIrqStatus) & 1) == 0, "a flagged block set UNCORR");
  require((bench->read_reg(kRegIrqStatus) & 2) != 0, "the resyncs did not set RESYNC");
  bench->write_reg(kRegIrqStatus, 2);
  check_alarm_works(*bench);
}

// profile switches mid-stream

enum class Toggle { kBypass, kHard, kAnchor };

// The anchor case runs at a channel error rate at which codewords with five
// or more errors reach the hard stages.
void toggle_test(const TestRun& run, Toggle what) {
  BenchOptions options;
  if (what == Toggle::kAnchor) options.ber = 2.2e-2;
  auto bench = make_bench(run, options);
  const int pattern[] = {0, 1, 1, 0, 1, 0, 0, 3, 2, 1, 0, 3};
  std::map<uint64_t, cyb::Profile> plan;
  std::vector<TxBlockPtr> sent;
  for (int value : pattern) {
    sent.push_back(bench->make_block());
    cyb::Profile profile = default_profile(run);
    if (what == Toggle::kBypass) {
      profile.bypass = value & 1;
    } else if (what == Toggle::kHard) {
      profile.hard_en[0] = value & 1;
      profile.hard_en[1] = (value >> 1) & 1;
    } else {
      profile.anchor[0] = value & 1;
      profile.anchor[1] = (value >> 1) & 1;
    }
    plan[sent.back()->id] = profile;
  }
  set_profile_now(*bench, plan[sent.front()->id]);
  commit_ahead(*bench, plan);
  for (const TxBlockPtr& block : sent) bench->send(block);
  bench->send_flush();
  bench->finish();
  check_delivered(*bench, sent);
  check_full_rate(*bench);
  const char* what_text = what == Toggle::kBypass ? "bypass toggling"
                          : what == Toggle::kHard ? "hard stages toggling"
                                                  : "anchor guards toggling";
  report_stream(*bench, what_text);
}

void test_bypass_toggle(const TestRun& run) { toggle_test(run, Toggle::kBypass); }
void test_hard_toggle(const TestRun& run) { toggle_test(run, Toggle::kHard); }
void test_anchor_toggle(const TestRun& run) { toggle_test(run, Toggle::kAnchor); }

// block-start errors

void check_sync_counters(Bench& bench) {
  bench.finish();
  uint64_t flagged = 0;
  for (const RxBlock& block : bench.rx()) {
    flagged += block.status.chain_start || block.status.chain_next || block.status.chain_end;
  }
  const uint64_t missing = bench.read_counter(kCntMissing);
  const uint64_t misplaced = bench.read_counter(kCntMisplaced);
  const uint64_t blocks = bench.read_counter(kCntBlocks);
  const uint64_t flagged_count = bench.read_counter(kCntFlagged);
  note("missing %llu, misplaced %llu, blocks %llu, flagged %llu",
       static_cast<unsigned long long>(missing), static_cast<unsigned long long>(misplaced),
       static_cast<unsigned long long>(blocks), static_cast<unsigned long long>(flagged_count));
  require(missing == bench.tracker().missing(),
          "CNT_MISSING " + std::to_string(missing) + ", ingress rules give " +
              std::to_string(bench.tracker().missing()));
  require(misplaced == bench.tracker().misplaced(),
          "CNT_MISPLACED " + std::to_string(misplaced) + ", ingress rules give " +
              std::to_string(bench.tracker().misplaced()));
  require(blocks == bench.rx().size(), "CNT_BLOCKS differs from the status words seen");
  require(flagged_count == flagged, "CNT_FLAGGED differs from the flagged status words seen");
}

void test_sync_misplaced(const TestRun& run) {
  auto bench = make_bench(run);
  bench->send_new(2);
  for (int g = 1; g < kGroups; g++) {
    push_partial(*bench, bench->make_block(), g);
    bench->send_new(3);
  }
  bench->send_flush();
  check_sync_counters(*bench);
  require(bench->tracker().misplaced() == kGroups - 1, "scenario did not make 17 misplaced");
}

void test_sync_missing(const TestRun& run) {
  auto bench = make_bench(run);
  Rng rng(run.seed + 3);
  bench->send_new(2);
  for (int shift = 1; shift < kGroups; shift++) {
    for (int k = 0; k < shift; k++) bench->source().push_beat(junk_beat(rng, false));
    bench->send_new(2);
  }
  // a whole block without its block-start
  bench->source().push_block(bench->make_block(), false);
  bench->send_new(2);
  bench->send_flush();
  check_sync_counters(*bench);
  require(bench->tracker().missing() == kGroups, "scenario did not make 18 missing");
}

void test_sync_back_to_back(const TestRun& run) {
  auto bench = make_bench(run);
  Rng rng(run.seed + 4);
  bench->send_new(2);

  // two block-starts in a row
  bench->source().push_beat(junk_beat(rng, true));
  bench->send_new(3);

  // block-start on the first taken cycle after an aborted slot (misplaced at group 5)
  push_partial(*bench, bench->make_block(), 5);
  push_partial(*bench, bench->make_block(), 13);
  bench->send_new(3);

  // the same with idle cycles and gaps around the abort
  push_partial(*bench, bench->make_block(), 5);
  bench->source().push_idle(7);
  push_partial(*bench, bench->make_block(), 13);
  bench->source().push_idle(3);
  bench->send_new(3);
  bench->send_flush();
  check_sync_counters(*bench);

  // every slot that followed an aborted one started a chain in its first tick
  int after_abort = 0;
  for (int64_t s = 1; s < bench->tracker().slots(); s++) {
    const Slot& slot = bench->tracker().slot(s);
    const Slot& previous = bench->tracker().slot(s - 1);
    if (previous.aborted && !slot.aborted) {
      require(slot.chain_start, "block after an aborted slot did not start a chain");
      after_abort++;
    }
  }
  require(after_abort >= 3, "scenario did not produce the aborted slots");
}

// stray block-start before the true one: the outcome must not depend on gaps
void test_sync_stray(const TestRun& run) {
  std::vector<RxBlock> outputs[3];
  uint64_t counters[3][2];
  for (int variant = 0; variant < 3; variant++) {
    BenchOptions options;
    options.seed = run.seed + 100;
    auto bench = make_bench(run, options);
    Rng rng(run.seed + 9);
    if (variant == 2) bench->source().set_gaps(0.3, 5);
    bench->send_new(3);
    bench->source().push_beat(junk_beat(rng, true));
    if (variant >= 1) bench->source().push_idle(9);
    bench->send_new(3);
    bench->source().push_beat(junk_beat(rng, true));
    if (variant >= 1) bench->source().push_idle(1);
    bench->send_new(3);
    bench->send_flush();
    check_sync_counters(*bench);
    outputs[variant] = bench->rx();
    counters[variant][0] = bench->tracker().misplaced();
    counters[variant][1] = bench->read_counter(kCntMisplaced);
  }
  std::string difference;
  for (int variant = 1; variant < 3; variant++) {
    require(same_outputs(outputs[0], outputs[variant], &difference),
            "stray block-start outcome depends on gaps: " + difference);
    require(counters[variant][1] == counters[0][1], "misplaced count depends on gaps");
  }
}

// commits

// the shadow set lands early and COMMIT's access phase meets block-start cycles of chosen blocks
void test_commit_bs_cycle(const TestRun& run) {
  auto bench = make_bench(run);
  std::vector<TxBlockPtr> sent = bench->send_new(10);
  // commit offsets relative to the block-start cycle: same cycle, one after, one before
  const std::map<uint64_t, int> commits = {
      {sent[3]->id, 0}, {sent[5]->id, 1}, {sent[7]->id, -1}, {sent[8]->id, 0}};
  Rng rng(run.seed + 21);
  std::map<uint64_t, ApbXferPtr> commit_xfers;
  bench->before_cycle = [&](Bench& b) {
    for (size_t ahead = 0; ahead <= 14; ahead++) {
      const Offer& offer = b.source().peek(ahead);
      if (!offer.valid || !offer.beat.block_start || !offer.beat.block) continue;
      auto it = commits.find(offer.beat.block->id);
      if (it == commits.end()) continue;
      if (ahead == 14) {
        cyb::Profile profile = random_profile(run, rng, 0.2);
        b.push_profile(profile, false);
      }
      // setup in this cycle, access in the next one
      if (int64_t(ahead) + it->second == 1) {
        commit_xfers[it->first] = b.apb().write_at(int64_t(b.now()) + 1, kRegCommit, 1);
      }
    }
  };
  bench->send_flush();
  bench->finish();
  check_delivered(*bench, sent);
  const auto& rx = bench->rx();
  for (size_t i = 0; i < sent.size(); i++) {
    auto it = commits.find(sent[i]->id);
    if (it == commits.end()) continue;
    const ApbXferPtr& xfer = commit_xfers[it->first];
    require(xfer && xfer->done &&
                int64_t(xfer->done_cycle) - int64_t(rx[i].slot.start_cycle) == it->second,
            "COMMIT of block " + std::to_string(i) + " missed its cycle");
  }
  for (size_t i = 1; i < sent.size(); i++) {
    auto it = commits.find(sent[i]->id);
    const int step = rx[i].status.epoch - rx[i - 1].status.epoch;
    int want = 0;
    if (it != commits.end() && it->second <= 0) want = 1;
    if (i >= 1 && commits.count(sent[i - 1]->id) && commits.at(sent[i - 1]->id) > 0) want += 1;
    require(step == want, "block " + std::to_string(i) + " epoch step " + std::to_string(step) +
                              ", expected " + std::to_string(want));
  }
  check_full_rate(*bench);
}

void test_commit_twice(const TestRun& run) {
  auto bench = make_bench(run);
  std::vector<TxBlockPtr> sent = bench->send_new(6);
  const uint64_t target = sent[3]->id;
  bench->after_cycle = [&](Bench& b) {
    if (!b.last_taken() || !b.last_in().in_block_start || !b.last_beat().block) return;
    if (b.last_beat().block->id + 1 != target) return;
    b.apb().write(kRegSoft1, soft_word(1, 3, 30));
    b.apb().write(kRegCommit, 1);
    b.apb().write(kRegSoft1, soft_word(run.tp_lanes, 20, 2));
    b.apb().write(kRegCommit, 1);
  };
  bench->send_flush();
  bench->finish();
  check_delivered(*bench, sent);
  require(bench->rx()[3].status.epoch == bench->rx()[2].status.epoch + 2,
          "two commits between block-starts did not advance the epoch by two");
  require(bench->read_reg(kRegActSoft1) == soft_word(run.tp_lanes, 20, 2),
          "the second shadow set is not the active one");
  check_full_rate(*bench);
}

void commit_storm(const TestRun& run, int commits) {
  auto bench = make_bench(run);
  Rng rng(run.seed + 31);
  int issued = 0;
  bench->after_cycle = [&](Bench& b) {
    if (!b.apb().idle() || issued >= commits) return;
    if (!rng.chance(0.15)) return;
    // a random subset of the shadow set, sometimes a read, then COMMIT
    cyb::Profile profile = random_profile(run, rng, 0.1);
    if (rng.chance(0.5)) {
      b.apb().write(kRegSoft1 + 4u * uint32_t(rng.range(0, 2)),
                    soft_word(profile.tp[0], profile.alpha[0], profile.beta[0]));
    } else {
      b.push_profile(profile, false);
    }
    if (rng.chance(0.3)) b.apb().read(uint32_t(rng.range(0, 0x10)) * 4u);
    b.apb().write(kRegCommit, 1);
    issued++;
  };
  const int blocks_per_round = 8;
  while (issued < commits) {
    bench->send_new(blocks_per_round);
    bench->run_until([&] { return bench->source().queued_beats() < 18; }, 100000, "traffic");
  }
  bench->send_flush();
  bench->finish(400000);
  bench->after_cycle = nullptr;
  check_full_rate(*bench);
  const uint32_t epoch = bench->read_reg(kRegEpoch);
  note("%d commits, %zu blocks, final epoch %u", commits, bench->rx().size(), epoch);
  require(epoch == uint32_t(commits & 0xFFFF), "EPOCH does not count every commit");
}

void test_commit_random(const TestRun& run) { commit_storm(run, 40); }
void test_commit_1000(const TestRun& run) { commit_storm(run, 1000); }

// finding 1: a stage-4 correction in the tick stage 5 reads its tile
void hard_race(const TestRun& run, bool stage5) {
  const CaseFile file = load_case("top_hard_race.txt");
  const int raced = int(case_values(file, "raced_column_group", 1)[0]);
  const int failing_offset = int(case_values(file, "failing_row_offset", 1)[0]);
  const int single_offset = int(case_values(file, "single_row_offset", 1)[0]);
  const int column_offset = int(case_values(file, "column_offset", 1)[0]);

  // row group a whose stage-5 read meets the stage-4 landing of column group raced
  const int group = raced - (row_read(5, 0) - column_landing(4, 0));
  require(group >= 0 && group < kGroups && raced + 4 < kPayload / kGroupRows,
          "no raced tile with payload columns for these schedule constants");
  require(column_landing(4, raced) == row_read(5, group), "tile is not raced");
  const int failing_row = group * kGroupRows + failing_offset;
  const int single_row = group * kGroupRows + single_offset;
  std::vector<int> failing_columns;
  for (int k = 0; k < 5; k++) failing_columns.push_back((raced + k) * kGroupRows + column_offset);
  const int single_column = raced * kGroupRows + column_offset + 1;
  note("raced tile (%d, %d): row %d fails, row %d has one error", group, raced, failing_row,
       single_row);

  BenchOptions options;
  options.clean = true;
  auto bench = make_bench(run, options);
  const int target = 3;
  cyb::Profile neutral = uniform_profile(run, 1);
  for (int s = 0; s < cyb::kNumSoft; s++) neutral.beta[s] = 0;
  cyb::Profile own = neutral;
  own.hard_en[0] = false;
  own.hard_en[1] = stage5;
  std::map<uint64_t, cyb::Profile> plan;
  std::vector<TxBlockPtr> sent;
  for (int i = 0; i < 7; i++) {
    sent.push_back(bench->make_block());
    plan[sent.back()->id] = i == target ? own : neutral;
  }
  for (int column : failing_columns) flip_llr(*sent[target], failing_row, column, 20);
  flip_llr(*sent[target], single_row, single_column, 20);
  set_profile_now(*bench, neutral);
  commit_ahead(*bench, plan);
  for (const TxBlockPtr& block : sent) bench->send(block);
  bench->send_flush();
  bench->finish();
  check_delivered(*bench, sent);
  const RxBlock& block = bench->rx()[target];
  note("stage 5 %s: uncorr %d %d %d %d %d, %d payload errors", stage5 ? "on" : "off",
       block.status.uncorr[0], block.status.uncorr[1], block.status.uncorr[2],
       block.status.uncorr[3], block.status.uncorr[4], block.payload_errors());
  require(block.payload_errors() == 0, "the stage-4 correction was undone");
  require(block.status.uncorr[4] == (stage5 ? 1 : 0), "stage 5 count is wrong");
}

void test_finding1_stage5_on(const TestRun& run) { hard_race(run, true); }
void test_finding1_stage5_off(const TestRun& run) { hard_race(run, false); }

// second review, case 1: errors only stage 3's column pass fixes, around R4's copy
void test_c3_tiles(const TestRun& run) {
  require(run.tp_lanes >= 2, "needs TP_LANES of 2 or more");
  const CaseFile file = load_case("top_c3_tiles.txt");
  const auto& squares = case_values(file, "square", 0);
  const int error_magnitude = int(case_values(file, "error_magnitude", 1)[0]);
  BenchOptions options;
  options.clean = true;
  options.clean_magnitude = int(case_values(file, "clean_magnitude", 1)[0]);
  auto bench = make_bench(run, options);

  const int target = 3;
  cyb::Profile own = uniform_profile(run, 1);
  cyb::Profile next = own;
  next.tp[2] = run.tp_lanes;
  std::map<uint64_t, cyb::Profile> plan;
  std::vector<TxBlockPtr> sent;
  for (int i = 0; i < 7; i++) {
    sent.push_back(bench->make_block());
    plan[sent.back()->id] = default_profile(run);
  }
  plan[sent[target]->id] = own;
  plan[sent[target + 1]->id] = next;
  const auto& sides = case_values(file, "after_copy", squares.size() / 2);
  for (size_t k = 0; k + 1 < squares.size(); k += 2) {
    const int row = int(squares[k]);
    const int column = int(squares[k + 1]);
    const int a = row / kGroupRows;
    const int t = column / kGroupRows;
    const bool after = column_landing(3, t) >= row_read(4, a);
    note("square at (%d, %d): stage-3 write lands %s the stage-4 copy", row, column,
         after ? "after" : "before");
    require(after == (sides[k / 2] != 0),
            "case file: the square is on the other side of the copy for these constants");
    for (int r = 0; r < 5; r++) {
      for (int c = 0; c < 5; c++) flip_llr(*sent[target], row + r, column + c, error_magnitude);
    }
  }
  set_profile_now(*bench, default_profile(run));
  commit_ahead(*bench, plan);
  for (const TxBlockPtr& block : sent) bench->send(block);
  bench->send_flush();
  bench->finish();
  check_delivered(*bench, sent);
  const RxBlock& block = bench->rx()[target];
  note("uncorr %d %d %d %d %d, %d payload errors", block.status.uncorr[0], block.status.uncorr[1],
       block.status.uncorr[2], block.status.uncorr[3], block.status.uncorr[4],
       block.payload_errors());
  require(block.payload_errors() == 0, "the squares fixed by stage 3 did not leave corrected");
}

// second review, case 4: flushing
void flush_test(const TestRun& run, bool encoded) {
  BenchOptions options;
  options.ber = 3e-3;
  auto bench = make_bench(run, options);
  Rng rng(run.seed + 41);
  std::vector<TxBlockPtr> sent = bench->send_new(4);
  if (encoded) {
    bench->send_flush();
  } else {
    for (int i = 0; i < kFlushBlocks; i++) {
      for (int g = 0; g < kGroups; g++) bench->source().push_beat(junk_beat(rng, g == 0));
    }
  }
  bench->finish();
  check_delivered(*bench, sent);
  const int last = bench->rx().back().payload_errors();
  note("%s flush: last real block has %d payload errors", encoded ? "encoded" : "unrelated",
       last);
  if (encoded) require(last == 0, "encoded flush blocks corrupted the last real block");
}

void test_flush_encoded(const TestRun& run) { flush_test(run, true); }
void test_flush_unrelated(const TestRun& run) { flush_test(run, false); }

// counters

void counters_test(const TestRun& run, int rounds) {
  auto bench = make_bench(run);
  Rng rng(run.seed + 51);
  for (int round = 0; round < rounds; round++) {
    bench->send_new(6);
    if (rng.chance(0.5)) push_partial(*bench, bench->make_block(), rng.range(1, 17));
    if (rng.chance(0.5)) bench->source().push_beat(junk_beat(rng, false));
    bench->send_new(2);
    // read a few counters while traffic runs
    for (int k = 0; k < 4; k++) bench->apb().read(counter_lo(rng.range(0, kNumCounters - 1)));
    bench->run_until([&] { return bench->source().queued_beats() < 36; }, 100000, "traffic");
  }
  bench->send_flush();
  bench->finish();

  uint64_t sums[kNumCounters] = {};
  for (const RxBlock& block : bench->rx()) {
    for (int s = 0; s < cyb::kNumStages; s++) sums[s] += block.status.uncorr[s];
    sums[kCntOnes] += block.status.corr_ones;
    sums[kCntZeros] += block.status.corr_zeros;
    sums[kCntBlocks] += 1;
    sums[kCntFlagged] +=
        block.status.chain_start || block.status.chain_next || block.status.chain_end;
  }
  sums[kCntMissing] = bench->tracker().missing();
  sums[kCntMisplaced] = bench->tracker().misplaced();
  for (int k = 0; k < kNumCounters; k++) {
    const uint64_t value = bench->read_counter(k);
    require(value == sums[k], "counter " + std::to_string(k) + " reads " + std::to_string(value) +
                                  ", the status words give " + std::to_string(sums[k]));
    require(value == bench->model().counter(k), "counter differs from the model");
  }
  note("%zu blocks, ones %llu, zeros %llu, uncorr1 %llu", bench->rx().size(),
       static_cast<unsigned long long>(sums[kCntOnes]),
       static_cast<unsigned long long>(sums[kCntZeros]),
       static_cast<unsigned long long>(sums[0]));
}

void test_counters(const TestRun& run) { counters_test(run, 2); }
void test_counters_long(const TestRun& run) { counters_test(run, 40); }

// LO read meeting an increment, and the HI latch (finding 11, without the 32-bit carry)
void test_counter_latch(const TestRun& run) {
  auto bench = make_bench(run);
  ApbXferPtr racing;
  bench->before_cycle = [&](Bench& b) {
    const Expected* due = b.tracker().due_at(b.now() + 1);
    if (!racing && due && due->status_valid && b.rx().size() >= 2 && b.apb().bus_idle()) {
      racing = b.apb().read_at(int64_t(b.now()) + 1, counter_lo(kCntBlocks));
    }
  };
  bench->send_new(5);
  bench->send_flush();
  bench->finish();
  bench->before_cycle = nullptr;
  require(racing && racing->done, "the racing read did not happen");
  uint64_t before = 0;
  for (const RxBlock& block : bench->rx()) before += block.status_cycle < racing->done_cycle;
  require(racing->rdata == before, "LO read in the increment cycle returned " +
                                       std::to_string(racing->rdata) + ", expected " +
                                       std::to_string(before));

  // HI returns the latch, not the live value
  const uint32_t low = bench->read_reg(counter_lo(kCntOnes));
  const uint32_t high = bench->read_reg(counter_hi(kCntOnes));
  require(high == 0 && low == bench->model().counter(kCntOnes), "LO/HI pair is inconsistent");
  note("the carry from bits 31:0 into 47:32 is not reachable at the top level in simulation");
}

// CNT_CLEAR meeting an increment
void test_counter_clear_race(const TestRun& run) {
  auto bench = make_bench(run);
  ApbXferPtr clear;
  bench->before_cycle = [&](Bench& b) {
    const Expected* due = b.tracker().due_at(b.now() + 1);
    if (!clear && due && due->status_valid && b.rx().size() >= 2 && b.apb().bus_idle()) {
      clear = b.apb().write_at(int64_t(b.now()) + 1, kRegCntClear, 1);
    }
  };
  bench->send_new(4);
  bench->send_flush();
  bench->run_until([&] { return clear && clear->done; }, 10000, "clear in a status cycle");
  bench->before_cycle = nullptr;
  const uint64_t blocks = bench->read_counter(kCntBlocks);
  require(blocks == 1, "after a clear meeting a status word CNT_BLOCKS is " +
                           std::to_string(blocks) + ", expected 1");
  const cyb::Status& status = bench->rx().back().status;
  require(bench->rx().back().status_cycle == clear->done_cycle, "the clear missed the status word");
  require(bench->read_counter(kCntOnes) == status.corr_ones,
          "CNT_ONES does not hold the racing increment alone");
  bench->finish();

  // clear meeting a missing block-start, which is counted at the edge ending c + 2
  Rng rng(run.seed + 61);
  bench->send_new(2);
  bench->source().push_beat(junk_beat(rng, false));
  bench->send_new(2);
  ApbXferPtr event_clear;
  uint64_t missing_cycle = 0;
  bench->after_cycle = [&](Bench& b) {
    if (!event_clear && b.tracker().missing() == 1) {
      missing_cycle = b.now() - 1;
      event_clear = b.apb().write_at(int64_t(missing_cycle) + 2, kRegCntClear, 1);
    }
  };
  bench->send_flush();
  bench->finish();
  bench->after_cycle = nullptr;
  require(event_clear && event_clear->done, "the missing block-start did not happen");
  require(event_clear->done_cycle == missing_cycle + 2, "the clear missed the counting edge");
  require(bench->read_counter(kCntMissing) == 1,
          "CNT_MISSING after a clear meeting the event is not 1");
}

// interrupt: raised, masked, cleared, and a clear meeting a new event
void test_irq(const TestRun& run) {
  BenchOptions options;
  options.clean = true;
  auto bench = make_bench(run, options);
  const CaseFile file = load_case("top_miscorrect5.txt");
  const int row = int(case_values(file, "row", 1)[0]);
  const auto& errors = case_values(file, "errors", 5);
  // a block with the given number of five-error row codewords
  auto send_bad = [&](int codewords) {
    TxBlockPtr block = bench->make_block();
    for (int k = 0; k < codewords; k++) {
      for (long p : errors) flip_llr(*block, (row + 20 * k) % kRows, int(p) - kCols, 20);
    }
    bench->send(block);
    return block;
  };
  auto settle = [&] {
    bench->send_flush();
    bench->finish();
  };
  set_profile_now(*bench, uniform_profile(run, 1));

  // masked: the cause is set, irq_o stays low
  require(!bench->write_reg(kRegIrqCfg, (0u << 8) | 1u), "IRQ_CFG write failed");
  bench->send_new(3);
  send_bad(1);
  settle();
  require(bench->read_reg(kRegIrqStatus) == 1, "UNCORR not set by an uncorrectable block");
  require(!bench->last_out().irq, "irq_o high while masked");
  bench->write_reg(kRegIrqEnable, 1);
  bench->run(1);
  require(bench->last_out().irq, "irq_o low in the cycle after enabling a set cause");
  bench->write_reg(kRegIrqStatus, 1);
  bench->run(1);
  require(!bench->last_out().irq, "irq_o still high after the clear");

  // threshold 1: one failing codeword is not enough, two are
  require(!bench->write_reg(kRegIrqCfg, (1u << 8) | 1u), "IRQ_CFG write failed");
  bench->send_new(3);
  send_bad(1);
  settle();
  require(bench->read_reg(kRegIrqStatus) == 0, "UNCORR set at a count equal to the threshold");
  bench->send_new(3);
  send_bad(2);
  settle();
  require(bench->read_reg(kRegIrqStatus) == 1, "UNCORR not set above the threshold");
  require(bench->last_out().irq, "irq_o low above the threshold");

  // a clear in the cycle the new event is counted leaves the cause set
  bench->write_reg(kRegIrqStatus, 1);
  bench->send_new(3);
  TxBlockPtr racing = send_bad(2);
  ApbXferPtr clear;
  bench->before_cycle = [&](Bench& b) {
    const Expected* due = b.tracker().due_at(b.now() + 1);
    if (clear || !due || !due->status_valid || !b.apb().bus_idle()) return;
    if (b.tracker().slot(due->slot).block != racing) return;
    clear = b.apb().write_at(int64_t(b.now()) + 1, kRegIrqStatus, 1);
  };
  settle();
  bench->before_cycle = nullptr;
  require(clear && clear->done, "the racing clear did not happen");
  require(bench->read_reg(kRegIrqStatus) & 1, "a clear meeting a new event cleared the cause");

  // RESYNC from a missing block-start
  bench->write_reg(kRegIrqStatus, 3);
  bench->write_reg(kRegIrqEnable, 2);
  bench->run(1);
  require(!bench->last_out().irq, "irq_o high with every cause cleared");
  Rng rng(run.seed + 71);
  bench->send_new(1);
  bench->source().push_beat(junk_beat(rng, false));
  bench->send_new(1);
  settle();
  require(bench->read_reg(kRegIrqStatus) & 2, "RESYNC not set by a missing block-start");
  require(bench->last_out().irq, "irq_o low with RESYNC set and enabled");
}

// APB reset alone in mid-traffic
void apb_reset_test(const TestRun& run, bool first_cycle) {
  auto bench = make_bench(run);
  cyb::Profile profile = uniform_profile(run, 1);
  profile.alpha[1] = 3;
  profile.hard_en[1] = false;
  set_profile_now(*bench, profile);
  bench->write_reg(kRegIrqEnable, 3);
  std::vector<TxBlockPtr> sent = bench->send_new(24);
  bench->run_until([&] { return bench->rx().size() >= 2; }, 4000, "traffic");
  bench->run_until([&] { return bench->tracker().due_at(bench->now() + 3) != nullptr &&
                                bench->tracker().due_at(bench->now() + 3)->status_valid; },
                   100, "a status word two cycles ahead");

  // the status word two cycles on lands inside the APB reset and is lost
  bench->set_preset_n(false);
  bench->run(4);
  bench->set_preset_n(true);

  if (first_cycle) {
    // Setup in the first cycle the reset input is high. The internal reset
    // still holds for that cycle and the next, so the access phase waits one
    // cycle with pready_o low and completes in the second.
    ApbXferPtr first = bench->apb().write(kRegSoft1, soft_word(run.tp_lanes, 4, 7));
    bench->run_until([&] { return first->done; }, 50, "first APB access after reset");
    require(!first->slverr, "first access after APB reset failed");
    require(first->done_cycle == first->setup_cycle + 2,
            "first access did not complete as soon as the internal reset released");
    require(bench->read_reg(kRegSoft1) == soft_word(run.tp_lanes, 4, 7),
            "the first write after APB reset was lost");
    require(bench->read_reg(kRegEpoch) == 0, "EPOCH not 0 after APB reset");
    require(!bench->write_reg(kRegCommit, 1), "first COMMIT after reset failed");
    require(bench->read_reg(kRegEpoch) == 1, "first COMMIT after APB reset did not give epoch 1");
    require(bench->read_reg(kRegActSoft1) == soft_word(run.tp_lanes, 4, 7),
            "first COMMIT after APB reset did not copy the shadow set");
  } else {
    bench->run_until([&] { return bench->last_out().pready; }, 16, "pready after reset");
    require(bench->read_reg(kRegEpoch) == 0, "EPOCH not 0 after APB reset");
    require(bench->read_reg(kRegHard) == 0xB && bench->read_reg(kRegBypass) == 0 &&
                bench->read_reg(kRegIrqEnable) == 0,
            "registers not at their reset values");
    const cyb::Profile reset_profile = default_profile(run);
    for (int s = 0; s < cyb::kNumSoft; s++) {
      const uint32_t want =
          soft_word(reset_profile.tp[s], reset_profile.alpha[s], reset_profile.beta[s]);
      require(bench->read_reg(kRegSoft1 + 4u * uint32_t(s)) == want &&
                  bench->read_reg(kRegActSoft1 + 4u * uint32_t(s)) == want,
              "profile not at reset after APB reset");
    }
    require(bench->read_counter(kCntMissing) == 0, "counters not cleared by APB reset");
    const uint64_t read_cycle = bench->now() + 1;
    uint64_t counted = 0;
    for (const RxBlock& block : bench->rx()) {
      counted +=
          block.status_cycle > bench->last_apb_reset_cycle() && block.status_cycle < read_cycle;
    }
    require(bench->read_reg(counter_lo(kCntBlocks)) == counted,
            "CNT_BLOCKS after APB reset does not count exactly the later status words");
  }

  bench->send_flush();
  bench->finish();
  check_delivered(*bench, sent);
  check_full_rate(*bench);
  std::set<int> epochs;
  for (const RxBlock& block : bench->rx()) epochs.insert(block.status.epoch);
  note("epochs seen on the way out: %zu distinct", epochs.size());
}

void test_apb_reset_mid_traffic(const TestRun& run) { apb_reset_test(run, false); }
void test_apb_first_cycle(const TestRun& run) { apb_reset_test(run, true); }

// every register, unmapped addresses, illegal values, strobes
void test_registers(const TestRun& run) {
  auto bench = make_bench(run);
  const int lanes = run.tp_lanes;
  const cyb::Profile reset_profile = default_profile(run);

  // reset values
  const std::map<uint32_t, uint32_t> reset_values = {
      {kRegId, kIdValue},
      {kRegCaps, uint32_t(lanes) | (uint32_t(kLSoft) << 8) | (uint32_t(kLHard) << 16)},
      {kRegSched, uint32_t(kLatTicks) | (uint32_t(kFlushBlocks) << 8)},
      {kRegSoft1, soft_word(reset_profile.tp[0], 8, 8)},
      {kRegSoft1 + 4, soft_word(reset_profile.tp[1], 10, 10)},
      {kRegSoft1 + 8, soft_word(reset_profile.tp[2], 12, 12)},
      {kRegHard, 0xB},
      {kRegBypass, 0},
      {kRegCommit, 0},
      {kRegEpoch, 0},
      {kRegActSoft1, soft_word(reset_profile.tp[0], 8, 8)},
      {kRegActSoft1 + 4, soft_word(reset_profile.tp[1], 10, 10)},
      {kRegActSoft1 + 8, soft_word(reset_profile.tp[2], 12, 12)},
      {kRegActHard, 0xB},
      {kRegActBypass, 0},
      {kRegIrqStatus, 0},
      {kRegIrqEnable, 0},
      {kRegIrqCfg, 1},
      {kRegCntClear, 0},
  };
  for (const auto& [addr, value] : reset_values) {
    bool error = true;
    const uint32_t got = bench->read_reg(addr, &error);
    require(!error, "read of " + hex(addr) + " failed");
    require(got == value, "reset value of " + hex(addr) + " is " + hex(got) + ", expected " +
                              hex(value));
  }
  for (int k = 0; k < kNumCounters; k++) {
    require(bench->read_counter(k) == 0, "counter not 0 after reset");
  }

  // the map: mapped, read-only and write-only addresses
  std::set<uint32_t> mapped;
  for (const auto& [addr, value] : reset_values) mapped.insert(addr);
  for (int k = 0; k < kNumCounters; k++) {
    mapped.insert(counter_lo(k));
    mapped.insert(counter_hi(k));
  }
  const std::set<uint32_t> writable = {kRegSoft1,     kRegSoft1 + 4,  kRegSoft1 + 8, kRegHard,
                                       kRegBypass,    kRegCommit,     kRegIrqStatus, kRegIrqEnable,
                                       kRegIrqCfg,    kRegCntClear};
  Rng rng(run.seed + 81);
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    if (mapped.count(addr)) {
      if (!writable.count(addr)) {
        const uint32_t before = bench->read_reg(addr);
        require(bench->write_reg(addr, rng.next32()), "write to read-only " + hex(addr) + " accepted");
        if (addr < kRegCntBase) {
          require(bench->read_reg(addr) == before, "write to read-only " + hex(addr) + " changed it");
        }
      }
      continue;
    }
    bool error = false;
    bench->read_reg(addr, &error);
    require(error, "read of unmapped " + hex(addr) + " gave no PSLVERR");
    require(bench->write_reg(addr, rng.next32()), "write to unmapped " + hex(addr) + " accepted");
  }
  for (uint32_t addr : {0x001u, 0x002u, 0x003u, 0x011u, 0x026u, 0x103u}) {
    bool error = false;
    bench->read_reg(addr, &error);
    require(error, "read of unaligned " + hex(addr) + " gave no PSLVERR");
    require(bench->write_reg(addr, 0xFFFFFFFFu), "unaligned write " + hex(addr) + " accepted");
  }

  // read-write registers: random legal values, reserved bits read zero
  for (int trial = 0; trial < 20; trial++) {
    const uint32_t soft = kRegSoft1 + 4u * uint32_t(rng.range(0, 2));
    uint32_t value = rng.next32();
    value = (value & ~0x7Fu) | uint32_t(rng.range(1, lanes));
    require(!bench->write_reg(soft, value), "legal SOFT write failed");
    require(bench->read_reg(soft) == (value & 0x001F1F7Fu), "SOFT readback");
    value = rng.next32();
    require(!bench->write_reg(kRegHard, value), "HARD write failed");
    require(bench->read_reg(kRegHard) == (value & 0xF), "HARD readback");
    require(!bench->write_reg(kRegBypass, value), "BYPASS write failed");
    require(bench->read_reg(kRegBypass) == (value & 1), "BYPASS readback");
    require(!bench->write_reg(kRegIrqEnable, value), "IRQ_ENABLE write failed");
    require(bench->read_reg(kRegIrqEnable) == (value & 3), "IRQ_ENABLE readback");
    value = (rng.next32() & ~7u) | uint32_t(rng.range(1, 5));
    require(!bench->write_reg(kRegIrqCfg, value), "IRQ_CFG write failed");
    require(bench->read_reg(kRegIrqCfg) == (value & 0xFF07u), "IRQ_CFG readback");
  }
  bench->write_reg(kRegIrqEnable, 0);

  // illegal values leave the register alone
  const uint32_t keep = soft_word(1, 2, 3);
  require(!bench->write_reg(kRegSoft1, keep), "SOFT1 write failed");
  for (uint32_t tp : {0u, uint32_t(lanes + 1), 127u}) {
    if (tp <= uint32_t(lanes) && tp != 0) continue;
    require(bench->write_reg(kRegSoft1, soft_word(int(tp), 9, 9)),
            "TP " + std::to_string(tp) + " accepted");
    require(bench->read_reg(kRegSoft1) == keep, "illegal TP write changed SOFT1");
  }
  require(!bench->write_reg(kRegIrqCfg, 0x0203), "IRQ_CFG write failed");
  for (uint32_t stage : {0u, 6u, 7u}) {
    require(bench->write_reg(kRegIrqCfg, 0x0500 | stage), "IRQ_CFG STAGE " +
                                                               std::to_string(stage) + " accepted");
    require(bench->read_reg(kRegIrqCfg) == 0x0203, "illegal STAGE write changed IRQ_CFG");
  }

  // byte strobes merge, and the legality check sees the merged value
  require(!bench->write_reg(kRegSoft1, 0x00FF1F00u, 0x2), "strobed ALPHA write failed");
  require(bench->read_reg(kRegSoft1) == ((keep & ~0x1F00u) | 0x1F00u), "byte 1 strobe merge");
  require(!bench->write_reg(kRegSoft1, 0x00150000u, 0x4), "strobed BETA write failed");
  require(bench->read_reg(kRegSoft1) == ((keep & 0x7Fu) | 0x1F00u | 0x150000u),
          "byte 2 strobe merge");
  require(bench->write_reg(kRegSoft1, 0x00000000u, 0x1), "strobed TP 0 accepted");
  require(!bench->write_reg(kRegSoft1, 0x00000000u, 0x0), "write without strobes failed");
  require(bench->read_reg(kRegSoft1) == ((keep & 0x7Fu) | 0x1F00u | 0x150000u),
          "write without strobes changed SOFT1");
  const uint32_t epoch = bench->read_reg(kRegEpoch);
  require(!bench->write_reg(kRegCommit, 0x1, 0xE), "COMMIT without byte 0 failed");
  require(bench->read_reg(kRegEpoch) == epoch, "COMMIT without byte 0 strobe committed");
  require(!bench->write_reg(kRegCommit, 0x1, 0x1), "COMMIT failed");
  require(bench->read_reg(kRegEpoch) == epoch + 1, "COMMIT did not commit");
  require(bench->read_reg(kRegActSoft1) == bench->read_reg(kRegSoft1), "COMMIT did not copy SOFT1");
  require(!bench->write_reg(kRegIrqCfg, 0x00000004u, 0x1), "strobed STAGE write failed");
  require(bench->read_reg(kRegIrqCfg) == 0x0204, "IRQ_CFG byte 0 merge");
  require(bench->write_reg(kRegIrqCfg, 0x00000000u, 0x1), "strobed STAGE 0 accepted");
  require(!bench->write_reg(kRegIrqCfg, 0x0000FF00u, 0x2), "strobed THRESHOLD write failed");
  require(bench->read_reg(kRegIrqCfg) == 0xFF04, "IRQ_CFG byte 1 merge");

  // back-to-back transfers with idle noise in between
  bench->apb().set_spacing(0);
  for (int k = 0; k < 32; k++) bench->apb().read(*std::next(mapped.begin(), rng.range(0, int(mapped.size()) - 1)));
  bench->run_until([&] { return bench->apb().idle(); }, 200, "back-to-back reads");
}

// datapath reset at each of the 18 phases of a slot, some of them with tiles in slice 4's hold
// registers
void reset_phase_test(const TestRun& run, double gaps) {
  for (int phase = 0; phase < 18; phase++) {
    BenchOptions options;
    options.seed = run.seed + phase;
    auto bench = make_bench(run, options);
    set_profile_now(*bench, default_profile(run));
    if (gaps > 0.0) bench->source().set_gaps(gaps, 4);
    bench->send_new(12);
    bench->run_until([&] { return bench->taken_cycles() >= uint64_t(7 * 18 + phase); }, 4000,
                     "traffic");
    bench->set_rst_n(false);
    bench->run(2);
    bench->set_rst_n(true);
    bench->run_until([&] { return bench->last_out().ready; }, 16, "ready after reset");
    bench->send_new(6);
    bench->send_flush();
    bench->finish();
    note("phase %d: %zu blocks out", phase, bench->rx().size());
  }
}

void test_reset_phases(const TestRun& run) { reset_phase_test(run, 0.0); }
void test_reset_phases_gaps(const TestRun& run) { reset_phase_test(run, 0.3); }

// test table

const std::vector<TestCase>& test_cases() {
  static const std::vector<TestCase> cases = {
      {"top_full_rate", false, test_full_default},
      {"top_full_min", false, test_full_min},
      {"top_full_max", false, test_full_max},
      {"top_full_hard_off", false, test_full_hard_off},
      {"top_full_bypass", false, test_full_bypass},
      {"top_random_gaps", false, test_gaps},
      {"top_random_init", false, test_random_init},
      {"top_tp_every_block", false, test_tp_every_block},
      {"top_tp_step", false, test_tp_step},
      {"top_llr_zero", false, test_llr_zero},
      {"top_llr_saturated", false, test_llr_saturated},
      {"top_miscorrect5", false, test_miscorrect5},
      {"top_reset_mid_window", false, test_reset_mid_window},
      {"top_reset_phases", false, test_reset_phases},
      {"top_reset_phases_gaps", false, test_reset_phases_gaps},
      {"top_rst_first_cycle", false, test_rst_first_cycle},
      {"top_resync_flags_irq", false, test_resync_flags_irq},
      {"top_bypass_toggle", false, test_bypass_toggle},
      {"top_anchor_toggle", false, test_anchor_toggle},
      {"top_hard_toggle", false, test_hard_toggle},
      {"top_sync_misplaced", false, test_sync_misplaced},
      {"top_sync_missing", false, test_sync_missing},
      {"top_sync_back_to_back", false, test_sync_back_to_back},
      {"top_stray_start_gaps", false, test_sync_stray},
      {"top_commit_bs_cycle", false, test_commit_bs_cycle},
      {"top_commit_twice", false, test_commit_twice},
      {"top_commit_random", false, test_commit_random},
      {"top_finding1_stage5_on", false, test_finding1_stage5_on},
      {"top_finding1_stage5_off", false, test_finding1_stage5_off},
      {"top_c3_late_update", false, test_c3_tiles},
      {"top_flush_encoded", false, test_flush_encoded},
      {"top_flush_unrelated", false, test_flush_unrelated},
      {"top_counters", false, test_counters},
      {"top_counter_latch", false, test_counter_latch},
      {"top_counter_clear_race", false, test_counter_clear_race},
      {"top_irq", false, test_irq},
      {"top_apb_reset_mid_traffic", false, test_apb_reset_mid_traffic},
      {"top_apb_first_cycle", false, test_apb_first_cycle},
      {"top_registers", false, test_registers},
      {"top_apb_unmapped_writes", false, test_apb_unmapped_writes},
      {"top_apb_strobes", false, test_apb_strobes},
      {"top_irq_stage_cfg", false, test_irq_stage_cfg},
      {"top_event_reset_loss", false, test_event_reset_loss},
      {"top_reset_mid_output", false, test_reset_mid_output},
      {"top_apb_reset_block_start", false, test_apb_reset_block_start},
      {"top_sync_fill_starts", false, test_sync_fill_starts},
      {"top_epoch_wrap", false, test_epoch_wrap},
      {"top_apb_reset_in_transfer", false, test_apb_reset_in_transfer},
      {"top_long_gaps", false, test_long_gaps},
      {"top_commit_bs_gaps", false, test_commit_bs_gaps},
      {"top_reset_first_access", false, test_reset_first_access},
      {"top_irq_cfg_timing", false, test_irq_cfg_timing},
      {"top_event_rows", false, test_event_rows},
      {"top_hard_mix", false, test_hard_mix},
      {"top_llr_extremes", false, test_llr_extremes},
      {"top_long_idle", false, test_long_idle},
      {"top_counter_reads_race", false, test_counter_reads_race},
      {"top_status_event_edge", false, test_status_event_edge},
      {"top_irq_large_uncorr", false, test_irq_large_uncorr},
      {"top_valid_in_reset", false, test_valid_in_reset},
      {"top_soak", false, test_soak},
      {"top_soak_resets", true, test_soak_resets},
      {"top_commit_1000", true, test_commit_1000},
      {"top_counters_long", true, test_counters_long},
  };
  return cases;
}

}  // namespace top
