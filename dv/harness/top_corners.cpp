// Top-level tests of requests that meet in one cycle, resets next to traffic and extreme inputs

#include <algorithm>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "top_cases.h"
#include "top_helpers.h"

namespace top {

namespace {

// full-rate cycles from a block-start to that block's status word
constexpr uint64_t kStatusAfterStart = kGroups - 1 + kLatTicks + kRegCycles;

bool is_flagged(const cyb::Status& status) {
  return status.chain_start || status.chain_next || status.chain_end;
}

void push_groups(Bench& bench, const TxBlockPtr& block, int first, int last) {
  for (int g = first; g <= last; g++) {
    Beat beat;
    beat.block = block;
    beat.group = g;
    beat.block_start = g == 0;
    bench.source().push_beat(beat);
  }
}

// Transfers aimed at the cycle of their access phase. Each one is queued in
// the cycle before, so its setup phase is the cycle just ahead of the access.
class AimedBus {
 public:
  ApbXferPtr write(uint64_t access, uint32_t addr, uint32_t data, uint8_t strb = 0xF) {
    ApbXfer xfer;
    xfer.addr = addr;
    xfer.write = true;
    xfer.data = data;
    xfer.strb = strb;
    return add(access, xfer);
  }
  ApbXferPtr read(uint64_t access, uint32_t addr) {
    ApbXfer xfer;
    xfer.addr = addr;
    return add(access, xfer);
  }

  // call from before_cycle
  void drive(Bench& bench) {
    if (!plan_.empty() && plan_.begin()->first <= bench.now()) {
      fail("transfer to " + hex(plan_.begin()->second->addr) + " aimed at cycle " +
           std::to_string(plan_.begin()->first) + " was not issued in time");
    }
    auto it = plan_.find(bench.now() + 1);
    if (it == plan_.end()) return;
    if (!bench.apb().idle()) {
      fail("APB busy before the transfer aimed at cycle " + std::to_string(it->first));
    }
    bench.apb().enqueue(it->second);
    live_.push_back(it->second);
    plan_.erase(it);
  }

  bool empty() {
    live_.erase(std::remove_if(live_.begin(), live_.end(),
                               [](const ApbXferPtr& xfer) { return xfer->done; }),
                live_.end());
    return plan_.empty() && live_.empty();
  }

 private:
  ApbXferPtr add(uint64_t access, ApbXfer xfer) {
    require(!plan_.count(access), "two transfers aimed at cycle " + std::to_string(access));
    xfer.access_at = int64_t(access);
    ApbXferPtr entry = std::make_shared<ApbXfer>(xfer);
    plan_[access] = entry;
    return entry;
  }
  std::map<uint64_t, ApbXferPtr> plan_;
  std::vector<ApbXferPtr> live_;
};

void run_aimed(Bench& bench, AimedBus& bus) {
  bench.before_cycle = [&bus](Bench& b) { bus.drive(b); };
}

const RxBlock* block_started_at(const Bench& bench, uint64_t cycle) {
  for (const RxBlock& block : bench.rx()) {
    if (block.slot.start_cycle == cycle) return &block;
  }
  return nullptr;
}

// a block whose row codewords hold the five-error case, one per listed row
TxBlockPtr bad_block(Bench& bench, int codewords) {
  const CaseFile file = load_case("top_miscorrect5.txt");
  const int row = int(case_values(file, "row", 1)[0]);
  const auto& errors = case_values(file, "errors", 5);
  TxBlockPtr block = bench.make_block();
  for (int k = 0; k < codewords; k++) {
    for (long p : errors) flip_llr(*block, (row + 20 * k) % kRows, int(p) - kCols, 20);
  }
  return block;
}

}  // namespace

// COMMIT three cycles either side of a block-start that idle cycles surround
void test_commit_bs_gaps(const TestRun& run) {
  auto bench = make_bench(run);
  Rng rng(run.seed + 301);
  const int offsets[] = {-3, -2, -1, 0, 1, 2, 3};

  std::vector<TxBlockPtr> sent = {bench->make_block()};
  bench->send(sent.back());
  std::map<const TxBlock*, int> offset_of;
  std::map<const TxBlock*, cyb::Profile> profile_of;
  for (int round = 0; round < 2; round++) {
    for (int offset : offsets) {
      TxBlockPtr block = bench->make_block();
      // round 0 keeps both sides of the block-start idle, round 1 lets some offsets hit rows
      const int before = round == 0 ? 3 : rng.range(0, 30);
      const int after = round == 0 ? 3 : rng.range(0, 6);
      bench->source().push_idle(before);
      push_groups(*bench, block, 0, 0);
      bench->source().push_idle(after);
      push_groups(*bench, block, 1, kGroups - 1);
      offset_of[block.get()] = offset;
      cyb::Profile profile = random_profile(run, rng, 0.0);
      profile.bypass = offset_of.size() % 2 == 1;
      profile_of[block.get()] = profile;
      sent.push_back(block);
    }
  }
  for (TxBlockPtr block : bench->send_new(2)) sent.push_back(block);
  bench->send_flush();

  AimedBus bus;
  std::map<const TxBlock*, ApbXferPtr> commits;
  std::set<const TxBlock*> shadowed;
  bench->before_cycle = [&](Bench& b) {
    for (size_t ahead = 0; ahead <= 8; ahead++) {
      const Offer& offer = b.source().peek(ahead);
      if (!offer.valid || !offer.beat.block_start || !offer.beat.block) continue;
      auto it = offset_of.find(offer.beat.block.get());
      if (it == offset_of.end() || commits.count(it->first)) continue;
      const int64_t access = int64_t(b.now() + ahead) + it->second;
      if (access <= int64_t(b.now())) continue;
      commits[it->first] = bus.write(uint64_t(access), kRegCommit, 1);
    }
    bus.drive(b);
  };
  // the next target's shadow set goes in while row group 2 arrives
  bench->after_cycle = [&](Bench& b) {
    if (!b.last_taken() || !b.last_beat().block || b.last_beat().group != 2) return;
    for (size_t i = 0; i + 1 < sent.size(); i++) {
      if (sent[i] != b.last_beat().block) continue;
      const TxBlock* next = sent[i + 1].get();
      if (profile_of.count(next) && !shadowed.count(next)) {
        b.push_profile(profile_of[next], false);
        shadowed.insert(next);
      }
    }
  };
  bench->finish();
  bench->before_cycle = nullptr;
  bench->after_cycle = nullptr;
  check_delivered(*bench, sent);

  const auto& rx = bench->rx();
  int previous_late = 0;
  for (size_t i = 1; i < rx.size(); i++) {
    const TxBlock* block = sent[i].get();
    int want = previous_late;
    previous_late = 0;
    if (offset_of.count(block)) {
      const int offset = offset_of[block];
      const ApbXferPtr& xfer = commits[block];
      require(xfer && xfer->done && !xfer->slverr, "COMMIT for block " + std::to_string(i) +
                                                       " did not complete");
      require(int64_t(xfer->done_cycle) - int64_t(rx[i].slot.start_cycle) == offset,
              "COMMIT for block " + std::to_string(i) + " missed its cycle");
      if (offset <= 0) want += 1;
      if (offset > 0) previous_late = 1;
    }
    const int step = uint16_t(rx[i].status.epoch - rx[i - 1].status.epoch);
    require(step == want, "block " + std::to_string(i) + " epoch step " + std::to_string(step) +
                              ", expected " + std::to_string(want));
  }
  note("%zu blocks, %zu commits aimed at idle-surrounded block-starts", rx.size(), commits.size());
}

// Each reset alone in mid-traffic, with a block-start and an APB access in
// the first cycle after it ends
void test_reset_first_access(const TestRun& run) {
  auto bench = make_bench(run);
  Rng rng(run.seed + 311);
  set_profile_now(*bench, default_profile(run));
  require(!bench->write_reg(kRegIrqEnable, 3), "IRQ_ENABLE write failed");
  AimedBus bus;
  std::vector<uint64_t> firsts;
  std::vector<uint16_t> first_epochs;

  // datapath reset: the block-start waits through it and goes in the first ready cycle
  for (int round = 0; round < 3; round++) {
    cyb::Profile profile = random_profile(run, rng, 0.0);
    profile.bypass = round == 1;
    bench->push_profile(profile, false);
    bench->run_until([&] { return bench->apb().idle(); }, 200, "shadow writes");
    bench->send_new(kFlushBlocks + 6);
    const uint64_t taken = bench->taken_cycles();
    bench->run_until(
        [&] {
          const Offer& next = bench->source().peek(0);
          return bench->taken_cycles() > taken + 40 && next.valid && next.beat.group == 16;
        },
        4000, "row group 16");
    const uint16_t epoch = uint16_t(bench->read_reg(kRegEpoch));
    // the wait for the read may have passed row group 16
    bench->run_until(
        [&] {
          const Offer& next = bench->source().peek(0);
          return next.valid && next.beat.group == 16;
        },
        4000, "row group 16 again");
    const uint64_t low = bench->now();
    const uint64_t first = low + 5;
    bench->set_rst_n(false);
    uint16_t want = epoch;
    if (round == 0) {
      bus.write(first, kRegCommit, 1);
      bus.read(first + 2, counter_lo(kCntBlocks));
      want = uint16_t(epoch + 1);
    } else if (round == 1) {
      bus.write(first - 2, kRegCommit, 1);
      bus.read(first, counter_lo(kCntMissing));
      want = uint16_t(epoch + 1);
    } else {
      bus.read(first, kRegEpoch);
      bus.write(first + 2, kRegCommit, 1);
    }
    run_aimed(*bench, bus);
    bench->run(3);
    bench->set_rst_n(true);
    bench->run_until([&] { return bench->last_out().ready; }, 16, "ready after reset");
    require(bench->now() - 1 == first, "the datapath reset did not end in the cycle planned");
    firsts.push_back(first);
    first_epochs.push_back(want);
    bench->run_until([&] { return bus.empty(); }, 100, "aimed transfers");
    bench->before_cycle = nullptr;

    // the block must leave before the next reset discards it
    bench->run_until([&] { return block_started_at(*bench, first) != nullptr; }, 8000,
                     "the first block after the datapath reset on the output");
  }

  // APB reset: a block-start and an access phase in the first cycle after it
  std::vector<uint64_t> apb_firsts;
  for (int round = 0; round < 2; round++) {
    cyb::Profile profile = random_profile(run, rng, 0.0);
    profile.bypass = true;
    set_profile_now(*bench, profile);
    bench->send_new(6);
    bench->run_until([&] { return bench->tracker().slots() >= 2; }, 4000, "traffic");
    const uint64_t taken = bench->taken_cycles();
    bench->run_until([&] { return bench->taken_cycles() > taken + 40; }, 4000, "traffic");
    int64_t pulse = -1;
    bench->before_cycle = [&](Bench& b) {
        if (pulse < 0) {
        const Offer& offer = b.source().peek(4);
        if (offer.valid && offer.beat.block_start) {
          pulse = int64_t(b.now());
          const uint64_t first = b.now() + 4;
          if (round == 0) {
            bus.write(first, kRegCommit, 1);
          } else {
            bus.read(first, counter_lo(kCntBlocks));
            bus.write(first + 2, kRegCommit, 1);
          }
          apb_firsts.push_back(first);
        }
      }
      b.set_preset_n(!(pulse >= 0 && int64_t(b.now()) - pulse < 2));
      bus.drive(b);
    };
    bench->run_until([&] { return pulse >= 0 && bus.empty(); }, 4000, "APB reset and access");
    bench->before_cycle = nullptr;
    require(bench->last_apb_reset_cycle() + 1 == apb_firsts.back(),
            "the APB reset did not end in the cycle planned");
  }
  bench->send_flush();
  bench->finish();

  for (size_t k = 0; k < firsts.size(); k++) {
    const RxBlock* block = block_started_at(*bench, firsts[k]);
    require(block != nullptr, "no block accepted in the first cycle after datapath reset " +
                                  std::to_string(k));
    require(block->status.chain_start && block->status.epoch == first_epochs[k],
            "block after datapath reset " + std::to_string(k) + " has epoch " +
                std::to_string(block->status.epoch) + ", expected " +
                std::to_string(first_epochs[k]));
  }
  for (size_t k = 0; k < apb_firsts.size(); k++) {
    const RxBlock* block = block_started_at(*bench, apb_firsts[k]);
    require(block != nullptr, "no block-start in the first cycle after APB reset " +
                                  std::to_string(k));
    const uint16_t want = k == 0 ? 1 : 0;
    require(block->status.epoch == want,
            "block-start in the first cycle after APB reset " + std::to_string(k) +
                " has epoch " + std::to_string(block->status.epoch) + ", expected " +
                std::to_string(want));
  }
  require(bench->read_reg(kRegEpoch) == 1, "EPOCH after the last APB reset and COMMIT");
  note("%zu blocks out across %zu datapath and %zu APB resets", bench->rx().size(),
       firsts.size(), apb_firsts.size());
}

// IRQ_CFG changed at offsets from a failing block's status word, from long
// before it (while the block is inside) to the cycle after
void test_irq_cfg_timing(const TestRun& run) {
  BenchOptions options;
  options.clean = true;
  auto bench = make_bench(run, options);
  set_profile_now(*bench, uniform_profile(run, 1));
  require(!bench->write_reg(kRegIrqEnable, 1), "IRQ_ENABLE write failed");

  struct Round {
    uint32_t old_cfg;
    uint32_t new_cfg;
    int offset;
  };
  std::vector<Round> rounds;
  for (int offset : {-200, -60, -2, -1, 0, 1}) {
    rounds.push_back({0x0001, 0xFF01, offset});
    rounds.push_back({0xFF01, 0x0001, offset});
  }
  for (int offset : {-1, 0}) {
    rounds.push_back({0x0003, 0x0001, offset});
    rounds.push_back({0x0001, 0x0003, offset});
  }

  // rounds that change IRQ_CFG long before the status word get a longer stretch
  auto period = [&](const Round& round) { return round.offset <= -100 ? 14 : 6; };
  auto lead = [&](const Round& round) { return uint64_t(period(round) * kGroups - 22); };
  std::vector<TxBlockPtr> bad;
  bench->send_new(3);
  for (const Round& round : rounds) {
    bad.push_back(bad_block(*bench, 1));
    bench->send(bad.back());
    bench->send_new(period(round) - 1);
  }
  bench->send_flush();

  AimedBus bus;
  std::vector<ApbXferPtr> checks(rounds.size());
  std::vector<uint64_t> status_cycles(rounds.size());
  size_t armed = 0;
  bench->before_cycle = [&](Bench& b) {
    if (armed < rounds.size()) {
      const Offer& offer = b.source().peek(2);
      if (offer.valid && offer.beat.block == bad[armed] && offer.beat.group == 0) {
        const Round& round = rounds[armed];
        const uint64_t start = b.now() + 2;
        const uint64_t status = start + kStatusAfterStart;
        status_cycles[armed] = status;
        bus.write(status - lead(round), kRegIrqCfg, round.old_cfg);
        bus.write(status - lead(round) + 3, kRegIrqStatus, 3);
        bus.write(uint64_t(int64_t(status) + round.offset), kRegIrqCfg, round.new_cfg);
        checks[armed] = bus.read(status + 4, kRegIrqStatus);
        armed++;
      }
    }
    bus.drive(b);
  };
  bench->finish();
  bench->before_cycle = nullptr;
  require(armed == rounds.size(), "not every round was armed");

  int set_count = 0;
  for (size_t r = 0; r < rounds.size(); r++) {
    const RxBlock* block = nullptr;
    for (const RxBlock& candidate : bench->rx()) {
      if (candidate.slot.block == bad[r]) block = &candidate;
    }
    require(block != nullptr && block->status_cycle == status_cycles[r],
            "round " + std::to_string(r) +
                ": the failing block's status word was not where planned");
    // every status word between the clear and the read, against IRQ_CFG of its cycle
    const Round& round = rounds[r];
    const int64_t changed = int64_t(status_cycles[r]) + round.offset;
    bool want = false;
    for (const RxBlock& other : bench->rx()) {
      if (other.status_cycle < status_cycles[r] - lead(round) + 3 ||
          other.status_cycle > status_cycles[r] + 3) {
        continue;
      }
      const uint32_t cfg = int64_t(other.status_cycle) > changed ? round.new_cfg : round.old_cfg;
      const int stage = int(cfg & 7);
      want |= !is_flagged(other.status) && other.status.uncorr[stage - 1] > int((cfg >> 8) & 0xFF);
    }
    require(checks[r] && checks[r]->done, "IRQ_STATUS read of round " + std::to_string(r));
    const bool got = checks[r]->rdata & 1;
    require(got == want, "round " + std::to_string(r) + ": IRQ_CFG " + hex(round.old_cfg) +
                             " to " + hex(round.new_cfg) + " at status cycle " +
                             (round.offset < 0 ? "" : "+") + std::to_string(round.offset) +
                             ", UNCORR " + std::to_string(got) + ", expected " +
                             std::to_string(want));
    set_count += want;
  }
  require(set_count > 0 && set_count < int(rounds.size()), "the rounds do not go both ways");
  note("%zu rounds, UNCORR expected set in %d", rounds.size(), set_count);
}

// Misplaced block-starts at every row group, each with a COMMIT in its cycle,
// and missing ones, with idle cycles after the event and a racing read,
// clear, W1C or datapath reset next to it
void test_event_rows(const TestRun& run) {
  auto bench = make_bench(run);
  Rng rng(run.seed + 331);
  require(!bench->write_reg(kRegIrqEnable, 2), "IRQ_ENABLE write failed");
  bench->send_new(2);

  struct Event {
    Beat beat;
    int action;
    int group;  // row group of a misplaced block-start, 0 for a missing one
  };
  std::vector<Event> events;
  for (int g = 1; g < kGroups; g++) {
    push_groups(*bench, bench->make_block(), 0, g - 1);
    Beat misplaced = junk_beat(rng, true);
    bench->source().push_beat(misplaced);
    events.push_back({misplaced, g % 7, g});
    bench->source().push_idle(g % 4);
    for (int filler = g + 1; filler < kGroups; filler++) {
      bench->source().push_beat(junk_beat(rng, filler == 13 && g % 3 == 0));
    }
    bench->encoder().restart();
    bench->send_new(2);

    // and a missing block-start after the second block
    Beat missing = junk_beat(rng, false);
    bench->source().push_beat(missing);
    events.push_back({missing, (g + 3) % 7, 0});
    bench->source().push_idle((g + 1) % 4);
    bench->encoder().restart();
    bench->send_new(2);
  }
  bench->send_flush();

  AimedBus bus;
  size_t next = 0;
  int resets = 0;
  int64_t reset_at = -1;
  bench->before_cycle = [&](Bench& b) {
    const int64_t now = int64_t(b.now());
    b.set_rst_n(!(reset_at >= 0 && now >= reset_at && now < reset_at + 2));
    if (next < events.size()) {
      const Offer& offer = b.source().peek(10);
      const Event& event = events[next];
      if (offer.valid && offer.beat.junk == event.beat.junk &&
          offer.beat.block_start == event.beat.block_start) {
        const uint64_t c = b.now() + 10;
        const bool misplaced = event.group > 0;
        const int counter = misplaced ? kCntMisplaced : kCntMissing;

        // a new shadow set, committed on every misplaced block-start
        const int stage = rng.range(0, cyb::kNumSoft - 1);
        bus.write(c - 6, kRegSoft1 + 4u * uint32_t(stage),
                  soft_word(rng.range(1, run.tp_lanes), rng.range(0, 31), rng.range(0, 31)));
        bus.write(c - 3, kRegBypass, uint32_t(next % 2));
        if (misplaced && event.action != 0) bus.write(c, kRegCommit, 1);
        if (misplaced && event.group % 3 == 0 && event.action != 6) {
          reset_at = int64_t(c) + 1;
          resets++;
        }
        switch (event.action) {
          case 0:
            bus.write(c, kRegCommit, 1);
            break;
          case 1:
            bus.read(c + 2, counter_lo(counter));
            break;
          case 2:
            bus.read(c + 3, counter_lo(counter));
            break;
          case 3:
            bus.write(c + 2, kRegCntClear, 1);
            break;
          case 4:
            bus.write(c + 2, kRegIrqStatus, 2);
            break;
          case 5:
            bus.write(c + 2, kRegIrqEnable, 0);
            bus.write(c + 4, kRegIrqEnable, 2);
            break;
          default:
            // reset input low in c + 1 and c + 2: active in c + 3, after the count
            reset_at = int64_t(c) + 1;
            resets++;
            break;
        }
        bus.write(c + 8, kRegIrqStatus, 2);
        next++;
      }
    }
    bus.drive(b);
  };
  bench->finish();
  bench->before_cycle = nullptr;
  bench->set_rst_n(true);
  require(next == events.size(), "not every block-start event happened");
  for (int k = 0; k < kNumCounters; k++) {
    require(bench->read_counter(k) == bench->model().counter(k),
            "counter " + std::to_string(k) + " differs from the model");
  }
  note("%zu events, %d datapath resets, %llu misplaced and %llu missing by the ingress rules",
       events.size(), resets, static_cast<unsigned long long>(bench->tracker().misplaced()),
       static_cast<unsigned long long>(bench->tracker().missing()));
}

// Every profile field changing per block at error rates where the hard
// stages and their guards do most of the work, with input gaps
void test_hard_mix(const TestRun& run) {
  auto bench = make_bench(run);
  Rng rng(run.seed + 341);
  Rng channel(run.seed + 343);
  std::map<uint64_t, cyb::Profile> plan;
  std::vector<TxBlockPtr> sent;
  for (int i = 0; i < 18; i++) {
    TxBlockPtr block = bench->make_block();
    channel_awgn(*block, sigma_for_ber(i % 2 ? 2.2e-2 : 1.6e-2), bench->options().llr_scale,
                 channel);
    cyb::Profile profile = random_profile(run, rng, 0.15);
    if (rng.chance(0.6)) {
      for (int s = 0; s < cyb::kNumSoft; s++) {
        profile.tp[s] = 1;
        profile.beta[s] = rng.range(0, 4);
      }
    }
    plan[block->id] = profile;
    sent.push_back(block);
  }
  set_profile_now(*bench, plan[sent.front()->id]);
  commit_ahead(*bench, plan);
  bench->source().set_gaps(0.2, 4);
  for (const TxBlockPtr& block : sent) bench->send(block);
  bench->send_flush();
  bench->finish();
  bench->after_cycle = nullptr;
  check_delivered(*bench, sent);
  int hard_failures = 0;
  for (const RxBlock& block : bench->rx()) {
    hard_failures += block.status.uncorr[3] + block.status.uncorr[4];
  }
  note("%d hard-stage failures", hard_failures);
  require(hard_failures > 0, "the hard stages never failed, the case proves nothing");
  report_stream(*bench, "every field per block, high error rate");
}

// All-zero, saturated, all-wrong and -32 LLRs under extreme profiles
void test_llr_extremes(const TestRun& run) {
  auto bench = make_bench(run);
  Rng rng(run.seed + 351);
  std::map<uint64_t, cyb::Profile> plan;
  std::vector<TxBlockPtr> sent;
  for (int i = 0; i < 20; i++) {
    const int kind = i % 5;
    TxBlockPtr block = kind == 2 ? bench->encoder().next_zero() : bench->make_block();
    switch (kind) {
      case 0:
        std::fill(block->llr.begin(), block->llr.end(), 0);
        break;
      case 1:
        channel_clean(*block, 31);
        for (int k = 0; k < kBlockBits; k++) {
          if (block->bits[k] && rng.chance(0.5)) block->llr[k] = -32;
        }
        break;
      case 2:
        // every channel bit wrong at the smallest magnitude
        std::fill(block->llr.begin(), block->llr.end(), -1);
        break;
      case 3:
        channel_clean(*block, 31);
        for (int k = 0; k < kBlockBits; k++) {
          if (rng.chance(0.012)) block->llr[k] = block->bits[k] ? 31 : -32;
        }
        break;
      default:
        for (int k = 0; k < kBlockBits; k++) {
          if (rng.chance(0.03)) block->llr[k] = block->bits[k] ? 31 : -32;
          else if (rng.chance(0.2)) block->llr[k] = 0;
        }
        break;
    }
    cyb::Profile profile = random_profile(run, rng, 0.2);
    for (int s = 0; s < cyb::kNumSoft; s++) {
      profile.tp[s] = rng.chance(0.5) ? 1 : run.tp_lanes;
      profile.alpha[s] = rng.chance(0.5) ? 0 : 31;
      profile.beta[s] = rng.chance(0.5) ? 0 : 31;
    }
    plan[block->id] = profile;
    sent.push_back(block);
  }
  set_profile_now(*bench, plan[sent.front()->id]);
  commit_ahead(*bench, plan);
  for (const TxBlockPtr& block : sent) bench->send(block);
  bench->send_flush();
  bench->finish();
  bench->after_cycle = nullptr;
  check_delivered(*bench, sent);
  check_full_rate(*bench);
  uint64_t ones = 0;
  uint64_t zeros = 0;
  for (const RxBlock& block : bench->rx()) {
    ones += block.status.corr_ones;
    zeros += block.status.corr_zeros;
  }
  note("corrected ones %llu, zeros %llu", static_cast<unsigned long long>(ones),
       static_cast<unsigned long long>(zeros));
  report_stream(*bench, "extreme LLRs and profiles");
}

// Idle spans far past a slot in each ingress state, with commits, reads and
// idle-cycle block-start noise inside them
void test_long_idle(const TestRun& run) {
  auto bench = make_bench(run);
  Rng rng(run.seed + 361);
  const uint64_t idle = 6000;
  std::vector<TxBlockPtr> sent;
  auto quiet = [&](const char* state) {
    bench->run_until([&] { return bench->source().drained(); }, 4000, "input before the idle span");
    const uint64_t start = bench->now();
    bench->push_profile(random_profile(run, rng, 0.3));
    bench->apb().read(counter_lo(kCntBlocks));
    bench->run(idle);
    bench->push_profile(random_profile(run, rng, 0.3));
    bench->run_until([&] { return bench->apb().idle(); }, 200, "commit after the idle span");
    note("%llu idle cycles in %s", static_cast<unsigned long long>(bench->now() - start), state);
  };

  // HUNT, then EXPECT between blocks
  quiet("HUNT");
  for (TxBlockPtr block : bench->send_new(3)) sent.push_back(block);
  quiet("EXPECT");

  // LOCKED in the middle of a block
  sent.push_back(bench->make_block());
  push_groups(*bench, sent.back(), 0, 8);
  quiet("LOCKED");
  push_groups(*bench, sent.back(), 9, kGroups - 1);
  for (TxBlockPtr block : bench->send_new(2)) sent.push_back(block);

  // FILL after a misplaced block-start at row group 6
  push_groups(*bench, bench->make_block(), 0, 5);
  bench->source().push_beat(junk_beat(rng, true));
  for (int g = 7; g < 11; g++) bench->source().push_beat(junk_beat(rng, false));
  quiet("FILL");
  for (int g = 11; g < kGroups; g++) bench->source().push_beat(junk_beat(rng, false));
  bench->encoder().restart();
  std::vector<TxBlockPtr> after = bench->send_new(3);
  for (TxBlockPtr block : after) sent.push_back(block);

  // EXPECT again while the last blocks are deep inside, then the flush
  quiet("EXPECT, blocks inside");
  bench->send_flush();
  bench->finish();
  require(bench->rx().size() == sent.size(), std::to_string(bench->rx().size()) +
                                                 " blocks left, " + std::to_string(sent.size()) +
                                                 " expected");
  for (size_t i = 0; i < sent.size(); i++) {
    require(bench->rx()[i].slot.block == sent[i], "block " + std::to_string(i) + " out of order");
  }
  require(bench->read_counter(kCntMisplaced) == 1, "CNT_MISPLACED after the idle spans");
  note("%zu blocks, latency %llu to %llu cycles", bench->rx().size(),
       static_cast<unsigned long long>(bench->latency_min()),
       static_cast<unsigned long long>(bench->latency_max()));
}

// LO reads of every counter in the cycle of its increment, and register corners
void test_counter_reads_race(const TestRun& run) {
  BenchOptions options;
  options.ber = 1.4e-2;
  auto bench = make_bench(run, options);
  Rng rng(run.seed + 371);
  cyb::Profile weak = uniform_profile(run, 1);
  set_profile_now(*bench, weak);

  int raced = 0;
  std::set<int> counters_raced;
  bench->before_cycle = [&](Bench& b) {
    const Expected* due = b.tracker().due_at(b.now() + 1);
    if (!due || !due->status_valid || !b.apb().bus_idle() || !b.apb().idle()) return;
    const int counter = raced % (kCntFlagged + 1);
    b.apb().read_at(int64_t(b.now()) + 1, counter_lo(counter));
    b.apb().read(counter_hi(counter));
    counters_raced.insert(counter);
    raced++;
  };
  Rng junk(run.seed + 373);
  for (int round = 0; round < 3; round++) {
    bench->send_new(4);
    bench->source().push_beat(junk_beat(junk, false));
    bench->encoder().restart();
  }
  bench->send_new(2);
  bench->send_flush();
  bench->finish();
  bench->before_cycle = nullptr;
  require(int(counters_raced.size()) == kCntFlagged + 1, "not every status counter was raced");

  // write-only registers read zero after a write of one
  require(!bench->write_reg(kRegCommit, 1), "COMMIT failed");
  require(bench->read_reg(kRegCommit) == 0, "COMMIT reads back nonzero");
  require(!bench->write_reg(kRegCntClear, 0xFFFFFFFFu), "CNT_CLEAR failed");
  require(bench->read_reg(kRegCntClear) == 0, "CNT_CLEAR reads back nonzero");
  for (int k = 0; k < kNumCounters; k++) {
    require(bench->read_counter(k) == 0, "counter " + std::to_string(k) + " not cleared");
  }

  // a write without strobes to a read-only register still fails
  for (uint32_t addr : {uint32_t(kRegId), uint32_t(kRegEpoch), uint32_t(kRegActHard),
                        counter_lo(kCntBlocks), counter_hi(kCntOnes)}) {
    require(bench->write_reg(addr, 0xFFFFFFFFu, 0x0),
            "write without strobes to read-only " + hex(addr) + " gave no PSLVERR");
  }
  // reserved IRQ_STATUS bits
  require(!bench->write_reg(kRegIrqStatus, 0xFFFFFFFCu), "IRQ_STATUS write failed");
  require((bench->read_reg(kRegIrqStatus) & ~3u) == 0, "IRQ_STATUS reserved bits read nonzero");
  note("%d LO reads in status-word cycles", raced);
}


// A failing block's status word and a misplaced block-start counted at one
// edge, with a W1C, CNT_CLEAR, LO read or IRQ_CFG write in the same cycle
void test_status_event_edge(const TestRun& run) {
  BenchOptions options;
  options.clean = true;
  auto bench = make_bench(run, options);
  Rng rng(run.seed + 381);
  set_profile_now(*bench, uniform_profile(run, 1));
  require(!bench->write_reg(kRegIrqCfg, 0x0001), "IRQ_CFG write failed");
  require(!bench->write_reg(kRegIrqEnable, 3), "IRQ_ENABLE write failed");

  enum Action { kW1cBoth, kW1cUncorr, kW1cResync, kClear, kReadMisplaced, kReadUncorr, kCfg };
  const Action actions[] = {kW1cBoth,      kW1cUncorr,  kW1cResync, kClear,
                            kReadMisplaced, kReadUncorr, kCfg};
  struct Round {
    TxBlockPtr bad;
    Beat misplaced;
    Action action;
    uint64_t status = 0;
    ApbXferPtr irq_status;
    std::vector<ApbXferPtr> counts;
  };
  std::vector<Round> rounds;

  // The status word of B(n) leaves four cycles after row group 15 of
  // B(n + 12) arrives, so a misplaced block-start at that block's row group 17
  // is counted at the same edge at full rate.
  for (Action action : actions) {
    bench->encoder().restart();
    bench->send_new(2);
    Round round;
    round.bad = bad_block(*bench, 1);
    bench->send(round.bad);
    bench->send_new(kFlushBlocks - 1);
    push_groups(*bench, bench->make_block(), 0, kGroups - 2);
    round.misplaced = junk_beat(rng, true);
    bench->source().push_beat(round.misplaced);
    round.action = action;
    rounds.push_back(round);
  }
  bench->encoder().restart();
  bench->send_new(2);
  bench->send_flush();

  AimedBus bus;
  size_t armed = 0;
  bench->before_cycle = [&](Bench& b) {
    if (armed < rounds.size()) {
      const Offer& offer = b.source().peek(12);
      Round& round = rounds[armed];
      if (offer.valid && offer.beat.block_start && offer.beat.junk == round.misplaced.junk) {
        const uint64_t s = b.now() + 12 + 2;
        round.status = s;
        bus.write(s - 6, kRegIrqStatus, 3);
        switch (round.action) {
          case kW1cBoth:
            bus.write(s, kRegIrqStatus, 3);
            break;
          case kW1cUncorr:
            bus.write(s, kRegIrqStatus, 1);
            break;
          case kW1cResync:
            bus.write(s, kRegIrqStatus, 2);
            break;
          case kClear:
            bus.write(s, kRegCntClear, 1);
            round.counts.push_back(bus.read(s + 2, counter_lo(kCntUnc1)));
            round.counts.push_back(bus.read(s + 4, counter_lo(kCntMisplaced)));
            round.counts.push_back(bus.read(s + 6, counter_lo(kCntBlocks)));
            break;
          case kReadMisplaced:
            bus.read(s, counter_lo(kCntMisplaced));
            break;
          case kReadUncorr:
            bus.read(s, counter_lo(kCntUnc1));
            break;
          case kCfg:
            bus.write(s, kRegIrqCfg, 0xFF01);
            bus.write(s + 4, kRegIrqCfg, 0x0001);
            break;
        }
        round.irq_status = bus.read(s + 8, kRegIrqStatus);
        armed++;
      }
    }
    bus.drive(b);
  };
  bench->finish();
  bench->before_cycle = nullptr;
  require(armed == rounds.size(), "not every round was armed");

  for (size_t r = 0; r < rounds.size(); r++) {
    const Round& round = rounds[r];
    const RxBlock* block = nullptr;
    for (const RxBlock& candidate : bench->rx()) {
      if (candidate.slot.block == round.bad) block = &candidate;
    }
    const std::string name = "round " + std::to_string(r);
    require(block != nullptr && block->status_cycle == round.status,
            name + ": the failing block's status word did not meet the misplaced block-start");
    require(!is_flagged(block->status) && block->status.uncorr[0] > 0,
            name + ": the status word is flagged or has no stage-1 failure");
    require(round.irq_status && round.irq_status->done && round.irq_status->rdata == 3,
            name + ": IRQ_STATUS " + hex(round.irq_status->rdata) +
                " after both causes, expected 0x3");
    if (round.action == kClear) {
      require(round.counts[0]->rdata == block->status.uncorr[0] && round.counts[1]->rdata == 1 &&
                  round.counts[2]->rdata == 1,
              name + ": CNT_CLEAR meeting a status word and a misplaced block-start left " +
                  std::to_string(round.counts[0]->rdata) + ", " +
                  std::to_string(round.counts[1]->rdata) + ", " +
                  std::to_string(round.counts[2]->rdata));
    }
  }
  for (int k = 0; k < kNumCounters; k++) {
    require(bench->read_counter(k) == bench->model().counter(k),
            "counter " + std::to_string(k) + " differs from the model");
  }
  note("%zu rounds, each with a status word and a misplaced block-start at one edge",
       rounds.size());
}

// Uncorrectable counts of 128 and more, from blocks of random LLRs inside a
// chain, against thresholds on both sides of them
void test_irq_large_uncorr(const TestRun& run) {
  auto bench = make_bench(run);
  Rng rng(run.seed + 391);
  set_profile_now(*bench, uniform_profile(run, 1));
  require(!bench->write_reg(kRegIrqEnable, 1), "IRQ_ENABLE write failed");

  const uint32_t configs[] = {0x6401, 0x7F01, 0x8001, 0xC801, 0xD701, 0xFF01,
                              0x6402, 0x9603, 0x6404, 0x7805, 0x0001, 0xD801};
  const int period = 8;
  std::vector<TxBlockPtr> random_blocks;
  bench->send_new(3);
  for (size_t r = 0; r < sizeof(configs) / sizeof(configs[0]); r++) {
    TxBlockPtr block = bench->make_block();
    for (int8_t& llr : block->llr) llr = int8_t(rng.range(-32, 31));
    random_blocks.push_back(block);
    bench->send(block);
    bench->send_new(period - 1);
  }
  bench->send_flush();

  AimedBus bus;
  std::vector<ApbXferPtr> checks;
  std::vector<uint64_t> status_cycles;
  bench->before_cycle = [&](Bench& b) {
    const size_t r = status_cycles.size();
    if (r < random_blocks.size()) {
      const Offer& offer = b.source().peek(2);
      if (offer.valid && offer.beat.block == random_blocks[r] && offer.beat.group == 0) {
        const uint64_t s = b.now() + 2 + kStatusAfterStart;
        status_cycles.push_back(s);
        bus.write(s - 64, kRegIrqCfg, configs[r]);
        bus.write(s - 61, kRegIrqStatus, 3);
        checks.push_back(bus.read(s + 60, kRegIrqStatus));
      }
    }
    bus.drive(b);
  };
  bench->finish();
  bench->before_cycle = nullptr;
  require(status_cycles.size() == random_blocks.size(), "not every round was armed");

  int set_count = 0;
  int largest = 0;
  for (size_t r = 0; r < status_cycles.size(); r++) {
    const int stage = int(configs[r] & 7);
    const int threshold = int(configs[r] >> 8);
    bool want = false;
    for (const RxBlock& block : bench->rx()) {
      if (block.status_cycle < status_cycles[r] - 61 ||
          block.status_cycle >= status_cycles[r] + 60) {
        continue;
      }
      largest = std::max(largest, int(block.status.uncorr[stage - 1]));
      want |= !is_flagged(block.status) && block.status.uncorr[stage - 1] > threshold;
    }
    const bool got = checks[r]->rdata & 1;
    require(got == want, "stage " + std::to_string(stage) + ", threshold " +
                             std::to_string(threshold) + ": UNCORR " + std::to_string(got) +
                             ", the status words give " + std::to_string(want));
    set_count += want;
  }
  require(largest >= 128, "no count reached 128, the case proves nothing");
  for (int k = 0; k < kNumCounters; k++) {
    require(bench->read_counter(k) == bench->model().counter(k),
            "counter " + std::to_string(k) + " differs from the model");
  }
  note("%zu thresholds, UNCORR expected set in %d, largest count %d", status_cycles.size(),
       set_count, largest);
}


// Rows and block-starts offered while ready_o is low, a block-start always
// in the last cycle of the datapath reset, and withdrawn before it ends
void test_valid_in_reset(const TestRun& run) {
  BenchOptions options;
  options.valid_in_reset = true;
  auto bench = make_bench(run, options);
  const int lengths[] = {1, 2, 3, 5};
  const int idles[] = {0, 1, 0, 2};
  std::vector<uint64_t> firsts;
  for (int round = 0; round < 4; round++) {
    bench->send_new(kFlushBlocks + 2);
    bench->run_until([&] { return bench->source().drained(); }, 4000, "input drained");
    bench->run(3);
    bench->set_rst_n(false);
    bench->run(uint64_t(lengths[round]));
    bench->set_rst_n(true);
    bench->run(2);
    bench->run_until([&] { return bench->last_out().ready; }, 16, "ready after reset");
    require(bench->tracker().slots() == 0, "a block was accepted while ready_o was low");
    bench->source().push_idle(idles[round]);
    firsts.push_back(bench->now() + uint64_t(idles[round]));
  }
  bench->send_new(3);
  bench->send_flush();
  bench->finish();
  require(bench->tracker().slots() > 0 && bench->tracker().slot(0).start_cycle == firsts.back(),
          "the first block after the last reset was not accepted where planned");
  note("%zu blocks out across %zu resets with valid input while ready_o was low",
       bench->rx().size(), firsts.size());
}

}  // namespace top
