// Constrained-random soak: in-service changes of every kind under traffic

#include <algorithm>
#include <cstdint>
#include <string>
#include <vector>

#include "top_helpers.h"

namespace top {

namespace {

// The pre-FEC error rates of the correction targets, and lighter ones at
// which the reduced build still corrects, so that the hard stages and their
// guards see both repairable and failing codewords.
const double kErrorRates[] = {3e-3, 8e-3, 1e-2, 1.2e-2, 1.4e-2, 1.5e-2, 1.7e-2, 1.9e-2};
constexpr int kNumErrorRates = sizeof(kErrorRates) / sizeof(kErrorRates[0]);

struct SoakCounts {
  int blocks = 0;
  int commits = 0;
  int aimed_commits = 0;
  int illegal_writes = 0;
  int counter_reads = 0;
  int clears = 0;
  int irq_services = 0;
  int misplaced = 0;
  int missing = 0;
  int resets = 0;
};

uint32_t hard_word(const cyb::Profile& profile) {
  return uint32_t(profile.hard_en[0]) | uint32_t(profile.hard_en[1]) << 1 |
         uint32_t(profile.anchor[0]) << 2 | uint32_t(profile.anchor[1]) << 3;
}

// shadow writes of a random subset of the fields, sometimes byte by byte
void write_some_fields(Bench& bench, Rng& rng, const TestRun& run) {
  cyb::Profile profile = random_profile(run, rng, 0.15);
  for (int s = 0; s < cyb::kNumSoft; s++) {
    if (rng.chance(0.2)) profile.tp[s] = rng.chance(0.5) ? 1 : run.tp_lanes;
  }
  for (int s = 0; s < cyb::kNumSoft; s++) {
    if (!rng.chance(0.6)) continue;
    const uint32_t addr = kRegSoft1 + 4u * uint32_t(s);
    const uint32_t word = soft_word(profile.tp[s], profile.alpha[s], profile.beta[s]);
    if (rng.chance(0.2)) {
      for (int byte = 0; byte < 3; byte++) {
        bench.apb().write(addr, word | (rng.next32() & ~(0xFFu << (8 * byte))),
                          uint8_t(1u << byte));
      }
    } else {
      bench.apb().write(addr, word);
    }
  }
  if (rng.chance(0.5)) bench.apb().write(kRegHard, hard_word(profile));
  if (rng.chance(0.4)) bench.apb().write(kRegBypass, profile.bypass ? 1u : 0u);
}

void soak(const TestRun& run, bool resets) {
  auto bench = make_bench(run);
  Rng rng(run.seed * 7 + 211);
  Rng channel(run.seed * 13 + 223);
  Rng payload(run.seed * 17 + 227);
  SoakCounts counts;
  const int target_blocks = 200 * run.scale;

  set_profile_now(*bench, default_profile(run));
  require(!bench->write_reg(kRegIrqEnable, 3), "IRQ_ENABLE write failed");

  // Resets, when asked for: datapath, APB or both, for 1 to 5 cycles at
  // random points of the traffic. The order check covers the blocks after
  // the last datapath reset.
  int reset_left = 0;
  int reset_kind = 0;
  size_t segment_start = 0;
  auto drive_resets = [&](Bench& b) {
    if (b.datapath_in_reset()) segment_start = b.rx().size();
    if (reset_left == 0 && rng.chance(1.0 / 1500)) {
      reset_left = rng.range(1, 5);
      reset_kind = rng.range(0, 2);
      counts.resets++;
    }
    b.set_rst_n(!(reset_left > 0 && reset_kind != 1));
    b.set_preset_n(!(reset_left > 0 && reset_kind != 0));
    if (reset_left > 0) reset_left--;
  };

  // COMMIT aimed at a block-start cycle, or one cycle either side of it
  bench->before_cycle = [&](Bench& b) {
    if (resets) drive_resets(b);
    if (!b.apb().idle() || !rng.chance(0.03)) return;
    for (int ahead = 0; ahead <= 2; ahead++) {
      const Offer& offer = b.source().peek(size_t(ahead));
      if (!offer.valid || !offer.beat.block_start) continue;
      b.apb().write_at(int64_t(b.now()) + 1, kRegCommit, 1);
      counts.aimed_commits++;
      return;
    }
  };

  // software: profile changes, counters, interrupt service
  ApbXferPtr status_read;
  bench->after_cycle = [&](Bench& b) {
    if (status_read) {
      if (!status_read->done) return;
      if (status_read->rdata != 0) b.apb().write(kRegIrqStatus, status_read->rdata);
      status_read.reset();
      counts.irq_services++;
      return;
    }
    if (!b.apb().idle()) return;
    if (b.last_out().irq && rng.chance(0.2)) {
      status_read = b.apb().read(kRegIrqStatus);
      return;
    }
    if (!rng.chance(0.05)) return;
    const int action = rng.range(0, 99);
    if (action < 30) {
      write_some_fields(b, rng, run);
      b.apb().write(kRegCommit, 1);
      if (rng.chance(0.1)) b.apb().write(kRegCommit, 1);
      counts.commits++;
    } else if (action < 38) {
      if (rng.chance(0.5)) {
        const int tp = rng.chance(0.5) ? 0 : rng.range(run.tp_lanes + 1, 127);
        b.apb().write(kRegSoft1 + 4u * uint32_t(rng.range(0, 2)),
                      soft_word(tp, rng.range(0, 31), rng.range(0, 31)));
      } else {
        b.apb().write(kRegIrqCfg, uint32_t(rng.chance(0.5) ? 0 : rng.range(6, 7)));
      }
      counts.illegal_writes++;
    } else if (action < 63) {
      const int counter = rng.range(0, kNumCounters - 1);
      b.apb().read(counter_lo(counter));
      b.apb().read(counter_hi(counter));
      counts.counter_reads++;
    } else if (action < 67) {
      b.apb().write(kRegCntClear, 1);
      counts.clears++;
    } else if (action < 77) {
      b.apb().write(kRegIrqCfg, uint32_t(rng.range(1, 5)) | uint32_t(rng.range(0, 4)) << 8);
      b.apb().write(kRegIrqEnable, uint32_t(rng.range(0, 3)));
    } else {
      const uint32_t reads[] = {kRegEpoch,          kRegActSoft1,  kRegActSoft1 + 4,
                                kRegActSoft1 + 8,   kRegActHard,   kRegActBypass,
                                kRegIrqStatus,      kRegSoft1 + 4, kRegHard};
      b.apb().read(reads[rng.range(0, 8)]);
    }
  };

  // Traffic in episodes of one error rate and gap setting. After a chain
  // break the encoder restarts, so the next chain start is a valid codeword.
  while (counts.blocks < target_blocks) {
    const double ber = kErrorRates[rng.range(0, kNumErrorRates - 1)];
    const bool clean = rng.chance(0.1);
    if (rng.chance(0.4)) {
      bench->source().set_gaps(0.0, 1);
    } else {
      bench->source().set_gaps(rng.chance(0.5) ? 0.1 : 0.35, rng.range(1, 8));
    }
    const int episode = rng.range(3, 10);
    for (int i = 0; i < episode; i++) {
      const int event = rng.range(0, 99);
      if (event < 4) {
        push_partial(*bench, bench->encoder().next_random(payload), rng.range(1, 17));
        for (int g = 0; g < kGroups; g++) bench->source().push_beat(junk_beat(rng, g == 0));
        bench->encoder().restart();
        counts.misplaced++;
      } else if (event < 7) {
        bench->source().push_beat(junk_beat(rng, false));
        bench->encoder().restart();
        counts.missing++;
      } else if (event < 9) {
        bench->source().push_block(bench->encoder().next_random(payload), false);
        bench->encoder().restart();
        counts.missing++;
      } else if (event < 11) {
        bench->source().push_beat(junk_beat(rng, true));
        for (int g = 1; g < kGroups; g++) bench->source().push_beat(junk_beat(rng, g == 1));
        bench->encoder().restart();
        counts.misplaced++;
      } else if (event < 14) {
        bench->source().push_idle(rng.range(1, 30));
      }
      TxBlockPtr block = bench->encoder().next_random(payload);
      if (clean) {
        channel_clean(*block, rng.range(4, 31));
      } else {
        channel_awgn(*block, sigma_for_ber(ber), bench->options().llr_scale, channel);
      }
      bench->send(block);
      counts.blocks++;
    }
    bench->run_until([&] { return bench->source().queued_beats() < 36; }, 100000, "traffic");
  }
  bench->send_flush();
  bench->before_cycle = [&](Bench& b) {
    if (b.datapath_in_reset()) segment_start = b.rx().size();
    b.set_rst_n(true);
    b.set_preset_n(true);
  };
  bench->finish(400000);
  bench->before_cycle = nullptr;
  bench->after_cycle = nullptr;

  // every accepted block left once and in order, except the flush blocks still inside
  std::vector<int64_t> accepted;
  for (int64_t s = 0; s < bench->tracker().slots(); s++) {
    if (!bench->tracker().slot(s).aborted) accepted.push_back(s);
  }
  require(accepted.size() >= size_t(kFlushBlocks), "fewer blocks than the flush");
  accepted.resize(accepted.size() - size_t(kFlushBlocks));
  require(bench->rx().size() - segment_start == accepted.size(),
          std::to_string(bench->rx().size() - segment_start) + " blocks left, " +
              std::to_string(accepted.size()) + " accepted blocks should have");
  for (size_t i = 0; i < accepted.size(); i++) {
    require(bench->rx()[segment_start + i].slot_index == accepted[i],
            "block " + std::to_string(i) + " left out of order");
  }

  require(bench->read_reg(kRegEpoch) == bench->epoch_register(),
          "EPOCH does not count every COMMIT");
  for (int k = 0; k < kNumCounters; k++) {
    require(bench->read_counter(k) == bench->model().counter(k),
            "counter " + std::to_string(k) + " differs from the model");
  }

  int errors = 0;
  int flagged = 0;
  for (const RxBlock& block : bench->rx()) {
    errors += std::max(0, block.payload_errors());
    flagged += block.status.chain_start || block.status.chain_next || block.status.chain_end;
  }
  note("%d blocks sent, %zu left (%d flagged), %d payload bit errors after decoding", counts.blocks,
       bench->rx().size(), flagged, errors);
  note("%d commits (%d aimed at block-starts), final epoch %u, %d illegal writes",
       counts.commits, counts.aimed_commits, bench->epoch_register(), counts.illegal_writes);
  note("%d counter reads, %d clears, %d interrupt services, %d misplaced and %d missing "
       "block-starts planted (%llu and %llu by the ingress rules)",
       counts.counter_reads, counts.clears, counts.irq_services, counts.misplaced,
       counts.missing, static_cast<unsigned long long>(bench->tracker().misplaced()),
       static_cast<unsigned long long>(bench->tracker().missing()));
  note("latency %llu to %llu cycles", static_cast<unsigned long long>(bench->latency_min()),
       static_cast<unsigned long long>(bench->latency_max()));
  if (resets) note("%d resets in traffic", counts.resets);
}

}  // namespace

void test_soak(const TestRun& run) { soak(run, false); }
void test_soak_resets(const TestRun& run) { soak(run, true); }

}  // namespace top
