// Top-level tests of register, reset and ingress rules that the stream tests leave out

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

struct MappedRegister {
  uint32_t addr;
  bool writable;
};

std::vector<MappedRegister> register_map() {
  std::vector<MappedRegister> map = {
      {kRegId, false},         {kRegCaps, false},      {kRegSched, false},
      {kRegSoft1, true},       {kRegSoft1 + 4, true},  {kRegSoft1 + 8, true},
      {kRegHard, true},        {kRegBypass, true},     {kRegCommit, true},
      {kRegEpoch, false},      {kRegActSoft1, false},  {kRegActSoft1 + 4, false},
      {kRegActSoft1 + 8, false}, {kRegActHard, false}, {kRegActBypass, false},
      {kRegIrqStatus, true},   {kRegIrqEnable, true},  {kRegIrqCfg, true},
      {kRegCntClear, true},
  };
  for (int k = 0; k < kNumCounters; k++) {
    map.push_back({counter_lo(k), false});
    map.push_back({counter_hi(k), false});
  }
  return map;
}

std::map<uint32_t, uint32_t> read_all(Bench& bench) {
  std::map<uint32_t, uint32_t> values;
  for (const MappedRegister& reg : register_map()) {
    bool error = true;
    values[reg.addr] = bench.read_reg(reg.addr, &error);
    require(!error, "read of mapped " + hex(reg.addr) + " failed");
  }
  return values;
}

void require_same(const std::map<uint32_t, uint32_t>& before,
                  const std::map<uint32_t, uint32_t>& after, const std::string& what) {
  for (const auto& [addr, value] : before) {
    require(after.at(addr) == value, what + " changed " + hex(addr) + " from " + hex(value) +
                                         " to " + hex(after.at(addr)));
  }
}

ApbXferPtr write_prot(Bench& bench, Rng& rng, uint32_t addr, uint32_t data, uint8_t strb) {
  ApbXfer xfer;
  xfer.addr = addr;
  xfer.write = true;
  xfer.data = data;
  xfer.strb = strb;
  xfer.prot = uint8_t(rng.range(0, 7));
  return bench.apb().push(xfer);
}

bool is_flagged(const cyb::Status& status) {
  return status.chain_start || status.chain_next || status.chain_end;
}

// a few blocks and one missing block-start, so counters and RESYNC are nonzero
void busy_stream(Bench& bench, Rng& rng) {
  bench.send_new(3);
  bench.source().push_beat(junk_beat(rng, false));
  bench.send_new(2);
  bench.send_flush();
  bench.finish();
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

// Unmapped and unaligned writes, with any strobes and protection, change nothing
void test_apb_unmapped_writes(const TestRun& run) {
  auto bench = make_bench(run);
  Rng rng(run.seed + 101);
  busy_stream(*bench, rng);
  set_profile_now(*bench, random_profile(run, rng, 0.5));
  bench->push_profile(random_profile(run, rng, 0.5), false);
  require(!bench->write_reg(kRegIrqEnable, 2), "IRQ_ENABLE write failed");
  require(!bench->write_reg(kRegIrqCfg, 0x2A03), "IRQ_CFG write failed");
  bench->run_until([&] { return bench->apb().idle(); }, 200, "shadow writes");
  const auto before = read_all(*bench);
  require(before.at(counter_lo(kCntBlocks)) != 0 && before.at(kRegIrqStatus) != 0,
          "the stream left no counts to lose");

  std::set<uint32_t> mapped;
  for (const MappedRegister& reg : register_map()) mapped.insert(reg.addr);
  std::vector<uint32_t> targets;
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    if (!mapped.count(addr)) targets.push_back(addr);
  }
  for (uint32_t addr : mapped) {
    for (uint32_t low = 1; low < 4; low++) targets.push_back(addr | low);
  }
  for (int k = 0; k < 64; k++) targets.push_back(uint32_t(rng.range(0, 0xFFF)) | 1u);

  // bit 0 set, so an alias of COMMIT, CNT_CLEAR or IRQ_STATUS would act
  int writes = 0;
  for (uint32_t addr : targets) {
    if (mapped.count(addr)) continue;
    const uint32_t data = rng.next32() | 0x3u;
    const uint8_t strb = uint8_t(rng.chance(0.7) ? 0xF : rng.range(0, 15));
    ApbXferPtr xfer = write_prot(*bench, rng, addr, data, strb);
    bench->run_until([&] { return xfer->done; }, 50, "write of " + hex(addr));
    require(xfer->slverr, "write to unmapped " + hex(addr) + " gave no PSLVERR");
    writes++;
  }
  require_same(before, read_all(*bench), "writes to unmapped addresses");
  require(bench->read_reg(kRegEpoch) == bench->epoch_register(), "EPOCH moved");
  note("%d unmapped and unaligned writes, %zu registers unchanged", writes, before.size());

  // writes to read-only registers change nothing either, counters included
  for (const MappedRegister& reg : register_map()) {
    if (reg.writable) continue;
    ApbXferPtr xfer = write_prot(*bench, rng, reg.addr, 0xFFFFFFFFu, 0xF);
    bench->run_until([&] { return xfer->done; }, 50, "write of " + hex(reg.addr));
    require(xfer->slverr, "write to read-only " + hex(reg.addr) + " gave no PSLVERR");
  }
  require_same(before, read_all(*bench), "writes to read-only registers");
}

// strobes of the write-one registers, back-to-back transfers and pprot
void test_apb_strobes(const TestRun& run) {
  auto bench = make_bench(run);
  Rng rng(run.seed + 103);
  busy_stream(*bench, rng);
  const uint64_t blocks = bench->read_counter(kCntBlocks);
  require(blocks != 0, "no blocks counted");

  // CNT_CLEAR acts only on a strobed byte 0
  require(!bench->write_reg(kRegCntClear, 0xFFFFFFFFu, 0xE), "CNT_CLEAR without byte 0 failed");
  require(bench->read_counter(kCntBlocks) == blocks, "CNT_CLEAR without byte 0 cleared");
  require(!bench->write_reg(kRegCntClear, 0xFFFFFFFEu, 0xF), "CNT_CLEAR of 0 failed");
  require(bench->read_counter(kCntBlocks) == blocks, "CNT_CLEAR with bit 0 low cleared");
  require(!bench->write_reg(kRegCntClear, 0x1, 0x1), "CNT_CLEAR failed");
  for (int k = 0; k < kNumCounters; k++) {
    require(bench->read_counter(k) == 0, "counter " + std::to_string(k) + " not cleared");
  }

  // IRQ_STATUS: RESYNC set by the missing block-start, cleared only by its own bit
  require(bench->read_reg(kRegIrqStatus) & 2, "RESYNC not set");
  require(!bench->write_reg(kRegIrqStatus, 0x1), "IRQ_STATUS write failed");
  require(bench->read_reg(kRegIrqStatus) == 2, "a write of 1 to UNCORR cleared RESYNC");
  require(!bench->write_reg(kRegIrqStatus, 0xFFFFFFFFu, 0xE), "IRQ_STATUS write failed");
  require(bench->read_reg(kRegIrqStatus) == 2, "W1C without byte 0 strobe cleared RESYNC");
  require(!bench->write_reg(kRegIrqStatus, 0x0), "IRQ_STATUS write failed");
  require(!bench->write_reg(kRegIrqStatus, 0x1), "IRQ_STATUS write failed");
  require(bench->read_reg(kRegIrqStatus) == 2, "a write of 0 to RESYNC cleared it");
  require(!bench->write_reg(kRegIrqStatus, 0xFFFFFFFEu, 0x1), "IRQ_STATUS write failed");
  require(bench->read_reg(kRegIrqStatus) == 0, "W1C of RESYNC did not clear it");

  // a register keeps its unstrobed bytes, and a write without strobes is a no-op
  const uint32_t cases[][2] = {{kRegHard, 0xF}, {kRegBypass, 0x1}, {kRegIrqEnable, 0x3}};
  for (const auto& [addr, mask] : cases) {
    require(!bench->write_reg(addr, 0x5), "write of " + hex(addr) + " failed");
    const uint32_t kept = 0x5 & mask;
    require(!bench->write_reg(addr, 0xFFFFFFFAu, 0x0), "write without strobes failed");
    require(bench->read_reg(addr) == kept, "write without strobes changed " + hex(addr));
    require(!bench->write_reg(addr, 0xFFFFFFFAu, 0xE), "write without byte 0 failed");
    require(bench->read_reg(addr) == kept, "unstrobed byte 0 of " + hex(addr) + " changed");
  }
  require(!bench->write_reg(kRegIrqEnable, 0), "IRQ_ENABLE write failed");
  const uint32_t soft2 = bench->read_reg(kRegSoft1 + 4);
  const int tp = rng.range(1, run.tp_lanes);
  require(!bench->write_reg(kRegSoft1 + 4, 0xFFFFFF00u | uint32_t(tp), 0x1), "TP write failed");
  require(bench->read_reg(kRegSoft1 + 4) == ((soft2 & ~0x7Fu) | uint32_t(tp)),
          "a byte 0 write to SOFT2 touched ALPHA or BETA");

  // back-to-back: the setup phase follows the previous access phase directly
  bench->apb().set_spacing(0);
  std::vector<std::pair<ApbXferPtr, uint32_t>> reads;
  for (int k = 0; k < 12; k++) {
    const uint32_t soft = kRegSoft1 + 4u * uint32_t(rng.range(0, 2));
    const uint32_t value = soft_word(rng.range(1, run.tp_lanes), rng.range(0, 31),
                                     rng.range(0, 31));
    write_prot(*bench, rng, soft, value, 0xF);
    reads.push_back({bench->apb().read(soft), value});
    write_prot(*bench, rng, kRegCommit, 1, 0xF);
    reads.push_back({bench->apb().read(kRegActSoft1 + (soft - kRegSoft1)), value});
    reads.push_back({bench->apb().read(kRegEpoch), 0});
    write_prot(*bench, rng, kRegIrqCfg, uint32_t(rng.range(1, 5)) | uint32_t(k) << 8, 0xF);
    reads.push_back({bench->apb().read(kRegIrqCfg), 0});
  }
  const uint64_t first = bench->now();
  bench->run_until([&] { return bench->apb().idle(); }, 400, "back-to-back transfers");
  require(bench->now() - first <= 2 * 12 * 7 + 2, "transfers were not back-to-back");
  uint16_t epoch = 0;
  for (const auto& [xfer, value] : reads) {
    require(xfer->done && !xfer->slverr, "read of " + hex(xfer->addr) + " failed");
    if (xfer->addr == kRegEpoch) {
      require(epoch == 0 || xfer->rdata == uint32_t(epoch + 1) % 0x10000u,
              "EPOCH read right after COMMIT did not step");
      epoch = uint16_t(xfer->rdata);
    } else if (xfer->addr != kRegIrqCfg) {
      require(xfer->rdata == value,
              "read right after a write of " + hex(xfer->addr) + " missed it");
    }
  }
  note("%zu reads, each straight after a write", reads.size());
}

// IRQ_CFG selects the stage and threshold; a write meeting a status word acts after it
void test_irq_stage_cfg(const TestRun& run) {
  {
    BenchOptions options;
    options.ber = 1.1e-2;
    auto bench = make_bench(run, options);
    Rng rng(run.seed + 107);
    int set_count = 0;
    for (int stage = 1; stage <= 5; stage++) {
      const int threshold = rng.range(0, 4);
      require(!bench->write_reg(kRegIrqCfg, uint32_t(stage) | uint32_t(threshold) << 8),
              "IRQ_CFG write failed");
      require(!bench->write_reg(kRegIrqEnable, 1), "IRQ_ENABLE write failed");
      require(!bench->write_reg(kRegIrqStatus, 3), "IRQ_STATUS write failed");
      const uint64_t armed = bench->now();
      const size_t seen = bench->rx().size();
      bench->send_new(6);
      bench->send_flush();
      bench->finish();
      bool want = false;
      int largest = 0;
      for (size_t i = seen; i < bench->rx().size(); i++) {
        const RxBlock& block = bench->rx()[i];
        if (block.status_cycle < armed || is_flagged(block.status)) continue;
        largest = std::max(largest, int(block.status.uncorr[stage - 1]));
        if (block.status.uncorr[stage - 1] > threshold) want = true;
      }
      const bool got = bench->read_reg(kRegIrqStatus) & 1;
      note("stage %d, threshold %d: largest unflagged count %d, UNCORR %d", stage, threshold,
           largest, int(got));
      require(got == want, "UNCORR for stage " + std::to_string(stage) + " is " +
                               std::to_string(got) + ", the status words give " +
                               std::to_string(want));
      set_count += want;
    }
    require(set_count > 0, "no stage went over its threshold, the case proves nothing");
  }

  BenchOptions options;
  options.clean = true;
  auto bench = make_bench(run, options);
  set_profile_now(*bench, uniform_profile(run, 1));
  require(!bench->write_reg(kRegIrqEnable, 3), "IRQ_ENABLE write failed");

  // IRQ_CFG written in the cycle of a failing status word: the old value decides
  for (int direction = 0; direction < 2; direction++) {
    const uint32_t old_cfg = direction == 0 ? 0x0001 : 0xFF01;
    const uint32_t new_cfg = direction == 0 ? 0xFF01 : 0x0001;
    require(!bench->write_reg(kRegIrqCfg, old_cfg), "IRQ_CFG write failed");
    require(!bench->write_reg(kRegIrqStatus, 3), "IRQ_STATUS write failed");
    bench->send_new(3);
    TxBlockPtr racing = bad_block(*bench, 2);
    bench->send(racing);
    bench->send_flush();
    ApbXferPtr write;
    bench->before_cycle = [&](Bench& b) {
      const Expected* due = b.tracker().due_at(b.now() + 1);
      if (write || !due || !due->status_valid || !b.apb().bus_idle()) return;
      if (b.tracker().slot(due->slot).block != racing) return;
      write = b.apb().write_at(int64_t(b.now()) + 1, kRegIrqCfg, new_cfg);
    };
    bench->run_until([&] { return write && write->done; }, 20000, "IRQ_CFG write racing");
    bench->before_cycle = nullptr;
    require(bench->rx().back().slot.block == racing &&
                bench->rx().back().status_cycle == write->done_cycle &&
                bench->rx().back().status.uncorr[0] >= 1 && !is_flagged(bench->rx().back().status),
            "the IRQ_CFG write did not meet an unflagged failing status word");
    const bool set = bench->read_reg(kRegIrqStatus) & 1;
    require(set == (direction == 0), std::string("IRQ_CFG write meeting a status word: UNCORR ") +
                                         (set ? "set" : "clear") +
                                         ", the old IRQ_CFG gives the opposite");
    bench->finish();
  }

  // W1C of one cause leaves the other
  require(!bench->write_reg(kRegIrqCfg, 0x0001), "IRQ_CFG write failed");
  Rng rng(run.seed + 109);
  bench->send_new(3);
  bench->send(bad_block(*bench, 1));
  bench->send_new(1);
  bench->source().push_beat(junk_beat(rng, false));
  bench->send_new(2);
  bench->send_flush();
  bench->finish();
  require(bench->read_reg(kRegIrqStatus) == 3, "both causes not set");
  require(!bench->write_reg(kRegIrqEnable, 2), "IRQ_ENABLE write failed");
  require(!bench->write_reg(kRegIrqStatus, 1), "IRQ_STATUS write failed");
  require(bench->read_reg(kRegIrqStatus) == 2, "clearing UNCORR touched RESYNC");
  require(bench->last_out().irq, "irq_o low with RESYNC set and enabled");
  require(!bench->write_reg(kRegIrqEnable, 1), "IRQ_ENABLE write failed");
  bench->run(1);
  require(!bench->last_out().irq, "irq_o high with only a masked cause set");

  // a RESYNC clear in the cycle a missing block-start is counted leaves it set
  require(!bench->write_reg(kRegIrqEnable, 2), "IRQ_ENABLE write failed");
  require(!bench->write_reg(kRegIrqStatus, 2), "IRQ_STATUS write failed");
  bench->send_new(2);
  bench->source().push_beat(junk_beat(rng, false));
  bench->send_new(2);
  ApbXferPtr clear;
  const uint64_t missing_before = bench->tracker().missing();
  uint64_t missing_cycle = 0;
  bench->after_cycle = [&](Bench& b) {
    if (!clear && b.tracker().missing() > missing_before) {
      missing_cycle = b.now() - 1;
      clear = b.apb().write_at(int64_t(missing_cycle) + 2, kRegIrqStatus, 2);
    }
  };
  bench->send_flush();
  bench->finish();
  bench->after_cycle = nullptr;
  require(clear && clear->done && clear->done_cycle == missing_cycle + 2,
          "the RESYNC clear missed the counting edge");
  require(bench->read_reg(kRegIrqStatus) & 2, "a clear meeting a RESYNC event cleared it");
  require(bench->last_out().irq, "irq_o low after a RESYNC clear met a new event");
}

// A block-start event is counted at the edge ending c + 2 and lost when the
// datapath reset is active in c + 1 or c + 2. One-cycle reset pulses.
void test_event_reset_loss(const TestRun& run) {
  auto bench = make_bench(run);
  Rng rng(run.seed + 113);
  for (int misplaced = 0; misplaced < 2; misplaced++) {
    for (int apb = 0; apb < 2; apb++) {
      for (int active = 1; active <= 3; active++) {
        require(!bench->write_reg(kRegCntClear, 1), "CNT_CLEAR failed");
        require(!bench->write_reg(kRegIrqStatus, 3), "IRQ_STATUS write failed");
        bench->send_new(3);
        Beat marker;
        if (misplaced) {
          push_partial(*bench, bench->make_block(), 7);
          marker.block = bench->make_block();
          marker.block_start = true;
          bench->source().push_block(marker.block);
        } else {
          marker = junk_beat(rng, false);
          bench->source().push_beat(marker);
        }
        bench->send_new(3);

        // the reset input goes low for one cycle, active - 2 cycles after the event
        auto is_marker = [&](const Offer& offer) {
          return offer.valid && offer.beat.block == marker.block &&
                 offer.beat.junk == marker.junk && offer.beat.block_start == marker.block_start &&
                 offer.beat.group == 0;
        };
        int64_t pulse = -1;
        uint64_t event_cycle = 0;
        bench->before_cycle = [&](Bench& b) {
          if (apb) {
            b.set_preset_n(int64_t(b.now()) != pulse);
          } else {
            b.set_rst_n(int64_t(b.now()) != pulse);
          }
          if (pulse >= 0) return;
          for (int ahead = 0; ahead <= 1; ahead++) {
            if (!is_marker(b.source().peek(size_t(ahead)))) continue;
            event_cycle = b.now() + uint64_t(ahead);
            pulse = int64_t(event_cycle) + active - 2;
            if (pulse == int64_t(b.now())) {
              if (apb) {
                b.set_preset_n(false);
              } else {
                b.set_rst_n(false);
              }
            }
            return;
          }
        };
        bench->send_flush();
        bench->finish();
        bench->before_cycle = nullptr;
        bench->set_rst_n(true);
        bench->set_preset_n(true);
        require(pulse >= 0, "the block-start event did not happen");
        const uint64_t counted = bench->read_counter(misplaced ? kCntMisplaced : kCntMissing);
        const bool resync = bench->read_reg(kRegIrqStatus) & 2;
        // datapath: lost for 1 and 2; APB: the reset clears it for 2 and 3
        const uint64_t want = apb ? (active == 1 ? 1 : 0) : (active == 3 ? 1 : 0);
        note("%s block-start in cycle %llu, %s reset active in c + %d: counted %llu, RESYNC %d",
             misplaced ? "misplaced" : "missing", static_cast<unsigned long long>(event_cycle),
             apb ? "APB" : "datapath", active, static_cast<unsigned long long>(counted),
             int(resync));
        require(counted == want && resync == (want != 0),
                std::string(misplaced ? "CNT_MISPLACED " : "CNT_MISSING ") +
                    std::to_string(counted) + " with the " + (apb ? "APB" : "datapath") +
                    " reset active in c + " + std::to_string(active) + ", expected " +
                    std::to_string(want));
      }
    }
  }
}

// datapath reset while a block is partly delivered, APB traffic during it,
// then both resets together
void test_reset_mid_output(const TestRun& run) {
  auto bench = make_bench(run);
  Rng rng(run.seed + 127);
  set_profile_now(*bench, random_profile(run, rng, 0.0));
  require(!bench->write_reg(kRegIrqEnable, 3), "IRQ_ENABLE write failed");
  bench->send_new(30);

  // output of a block halfway, and its status word then falls inside the reset
  bench->run_until([&] { return bench->rx().size() >= 3; }, 20000, "three blocks out");
  bench->run_until(
      [&] {
        const Expected* due = bench->tracker().due_at(bench->now() + 1);
        return due && due->group == 9;
      },
      100, "row group 9 on the output");
  const size_t delivered = bench->rx().size();
  bench->set_rst_n(false);
  const cyb::Profile during = random_profile(run, rng, 0.0);
  bench->push_profile(during);
  bench->apb().read(counter_lo(kCntBlocks));
  bench->apb().read(kRegEpoch);
  bench->run(5);
  bench->set_rst_n(true);
  bench->run_until([&] { return bench->last_out().ready; }, 16, "ready after reset");
  require(bench->rx().size() == delivered, "a partly delivered block completed");
  bench->run_until([&] { return bench->apb().idle(); }, 200, "APB during the reset");
  require(bench->read_reg(kRegEpoch) == 2, "a COMMIT during the datapath reset was lost");
  bench->send_new(4);
  bench->send_flush();
  bench->finish();
  require(bench->rx().size() > delivered + 2 && bench->rx()[delivered].status.chain_start &&
              bench->rx()[delivered].status.epoch == 2,
          "the first block after the reset did not start a chain under the new profile");
  require(bench->read_counter(kCntBlocks) == bench->rx().size(),
          "CNT_BLOCKS counts a block the reset discarded");

  // a reset input pulse that makes the internal reset active in a status cycle
  bench->send_new(8);
  bench->run_until(
      [&] {
        const Expected* due = bench->tracker().due_at(bench->now() + 2);
        return bench->rx().size() > delivered + 4 && due && due->status_valid;
      },
      20000, "a status word two cycles ahead");
  const size_t before_pulse = bench->rx().size();
  bench->set_rst_n(false);
  bench->run(1);
  bench->set_rst_n(true);
  bench->run(3);
  require(bench->rx().size() == before_pulse, "a status word left inside the datapath reset");
  bench->send_new(3);
  bench->send_flush();
  bench->finish();
  require(bench->read_counter(kCntBlocks) == bench->rx().size(),
          "CNT_BLOCKS differs from the status words seen after a one-cycle reset");

  // both resets at once, mid-output
  bench->send_new(20);
  bench->run_until(
      [&] {
        const Expected* due = bench->tracker().due_at(bench->now() + 1);
        return bench->rx().size() > before_pulse + 4 && due && due->group == 4;
      },
      20000, "row group 4 on the output");
  bench->set_rst_n(false);
  bench->set_preset_n(false);
  bench->run(3);
  bench->set_rst_n(true);
  bench->set_preset_n(true);
  bench->run_until([&] { return bench->last_out().ready && bench->last_out().pready; }, 16,
                   "ready after both resets");
  const size_t after_both = bench->rx().size();
  require(bench->read_reg(kRegEpoch) == 0 && bench->read_counter(kCntBlocks) == 0,
          "the APB reset did not clear EPOCH and the counters");
  bench->send_new(4);
  bench->send_flush();
  bench->finish();
  require(bench->rx().size() > after_both && bench->rx()[after_both].status.chain_start &&
              bench->rx()[after_both].status.epoch == 0,
          "the first block after both resets is not a chain start at epoch 0");
  require(bench->read_counter(kCntBlocks) == bench->rx().size() - after_both,
          "CNT_BLOCKS after both resets");
}

// Block-starts next to an APB reset take the reset profile and epoch 0 when
// cycle c + 1 is in the reset, and the profile before it otherwise.
void test_apb_reset_block_start(const TestRun& run) {
  auto bench = make_bench(run);
  cyb::Profile own = uniform_profile(run, 1);
  own.alpha[0] = 31;
  own.beta[2] = 1;
  own.hard_en[0] = false;
  std::vector<TxBlockPtr> sent;
  std::vector<size_t> targets;
  // pulse offsets from the block-start cycle: internal reset from c + 2, c + 1, c
  for (int low_at : {0, -1, -2}) {
    set_profile_now(*bench, own);
    std::vector<TxBlockPtr> round = bench->send_new(4);
    const TxBlockPtr target = round[2];
    int64_t pulse = -1;
    bench->before_cycle = [&](Bench& b) {
      b.set_preset_n(int64_t(b.now()) != pulse);
      if (pulse >= 0) return;
      for (int ahead = 0; ahead <= 2; ahead++) {
        const Offer& offer = b.source().peek(size_t(ahead));
        if (!offer.valid || offer.beat.block != target || offer.beat.group != 0) continue;
        if (ahead + low_at != 0) return;
        pulse = int64_t(b.now());
        b.set_preset_n(false);
        return;
      }
    };
    bench->run_until([&] { return pulse >= 0 && int64_t(bench->now()) > pulse + 4; }, 20000,
                     "APB reset next to a block-start");
    bench->before_cycle = nullptr;
    bench->set_preset_n(true);
    bench->run_until([&] { return bench->last_out().pready; }, 16, "pready after APB reset");
    for (const TxBlockPtr& block : round) sent.push_back(block);
    targets.push_back(sent.size() - 2);
  }
  bench->send_flush();
  bench->finish();
  check_delivered(*bench, sent);
  const uint16_t want[] = {1, 0, 0};
  for (size_t k = 0; k < targets.size(); k++) {
    const RxBlock& block = bench->rx()[targets[k]];
    note("block-start %d cycles after the APB reset input fell: epoch %u", int(k),
         block.status.epoch);
    require(block.status.epoch == want[k],
            "block next to the APB reset has epoch " + std::to_string(block.status.epoch) +
                ", expected " + std::to_string(want[k]));
  }
  check_full_rate(*bench);
}

// block-starts inside FILL, an abort at row group 17, and a COMMIT on a misplaced start
void test_sync_fill_starts(const TestRun& run) {
  auto bench = make_bench(run);
  Rng rng(run.seed + 137);
  bench->source().set_gaps(0.2, 4);
  bench->send_new(2);

  // misplaced at row group 4, then block-starts on filler ticks 6, 9 and 17
  push_partial(*bench, bench->make_block(), 4);
  for (int group = 4; group < kGroups; group++) {
    bench->source().push_beat(junk_beat(rng, group == 4 || group == 6 || group == 9 || group == 17));
  }
  bench->send_new(3);

  // misplaced at row group 17, and the next block-start directly after it
  push_partial(*bench, bench->make_block(), 17);
  bench->source().push_beat(junk_beat(rng, true));
  bench->send_new(3);

  // a COMMIT whose access phase is the misplaced block-start cycle
  push_partial(*bench, bench->make_block(), 10);
  Beat misplaced = junk_beat(rng, true);
  bench->source().push_beat(misplaced);
  for (int group = 11; group < kGroups; group++) bench->source().push_beat(junk_beat(rng, false));
  std::vector<TxBlockPtr> after = bench->send_new(3);
  ApbXferPtr commit;
  bench->before_cycle = [&](Bench& b) {
    const Offer& next = b.source().peek(1);
    if (commit || !next.valid || next.beat.junk != misplaced.junk || !next.beat.block_start) {
      return;
    }
    if (!b.apb().bus_idle()) fail("APB busy before the misplaced block-start");
    commit = b.apb().write_at(int64_t(b.now()) + 1, kRegCommit, 1);
  };
  bench->send_flush();
  check_sync_counters(*bench);
  bench->before_cycle = nullptr;
  require(bench->tracker().misplaced() == 6, "scenario did not make 6 misplaced block-starts");
  require(commit && commit->done, "the COMMIT did not happen");
  for (const RxBlock& block : bench->rx()) {
    if (block.slot.block != after[0]) continue;
    require(block.status.chain_start && block.status.epoch == 1,
            "the block after the aborted one did not take the COMMIT made on the misplaced "
            "block-start");
  }
}

// the 16-bit epoch wraps
void test_epoch_wrap(const TestRun& run) {
  BenchOptions options;
  options.idle_noise = false;
  auto bench = make_bench(run, options);
  bench->apb().set_spacing(0);
  const int commits = 0x10000;
  for (int k = 0; k < commits - 1; k++) bench->apb().write(kRegCommit, 1);
  bench->run_until([&] { return bench->apb().idle(); }, 4 * uint64_t(commits), "commits");
  require(bench->read_reg(kRegEpoch) == 0xFFFF, "EPOCH is not 0xFFFF after 65,535 commits");
  std::vector<TxBlockPtr> sent = bench->send_new(2);
  bench->run_until([&] { return bench->tracker().slots() >= 2; }, 200, "two block-starts");
  require(!bench->write_reg(kRegCommit, 1), "COMMIT failed");
  require(bench->read_reg(kRegEpoch) == 0, "EPOCH did not wrap to 0");
  for (const TxBlockPtr& block : bench->send_new(2)) sent.push_back(block);
  bench->send_flush();
  bench->finish();
  check_delivered(*bench, sent);
  note("epochs on the way out: %u %u %u %u", bench->rx()[0].status.epoch,
       bench->rx()[1].status.epoch, bench->rx()[2].status.epoch, bench->rx()[3].status.epoch);
  require(bench->rx()[0].status.epoch == 0xFFFF && bench->rx()[2].status.epoch == 0,
          "the status epoch did not wrap with the register");
}

// APB reset reaching a transfer in its access phase: pready_o stays low
// through the reset, and the transfer completes and acts in the first cycle after it
void test_apb_reset_in_transfer(const TestRun& run) {
  auto bench = make_bench(run);
  bench->send_new(6);
  const uint32_t word = soft_word(run.tp_lanes, 17, 3);
  for (int length : {1, 3}) {
    for (uint32_t addr : {uint32_t(kRegSoft1), uint32_t(kRegCommit), counter_lo(kCntBlocks)}) {
      // the reset input falls in the cycle before the setup phase, so the
      // access phase starts in reset
      bench->set_preset_n(false);
      bench->run(1);
      const uint64_t setup = bench->now();
      ApbXferPtr xfer = addr == counter_lo(kCntBlocks)
                            ? bench->apb().read(addr)
                            : bench->apb().write(addr, addr == kRegCommit ? 1 : word);
      bench->run(uint64_t(length) - 1);
      bench->set_preset_n(true);
      bench->run_until([&] { return xfer->done; }, 20, "the transfer after the APB reset");
      require(xfer->setup_cycle == setup, "the transfer did not start in the cycle planned");
      require(!xfer->slverr, "the transfer after the APB reset failed");
      require(xfer->done_cycle == bench->last_apb_reset_cycle() + 1,
              "the transfer did not complete in the first cycle after the APB reset");
      if (addr == kRegSoft1) {
        require(bench->read_reg(kRegSoft1) == word, "the write held through the reset was lost");
      } else if (addr == kRegCommit) {
        require(bench->read_reg(kRegEpoch) == 1, "the COMMIT held through the reset was lost");
      }
    }
  }
  bench->send_flush();
  bench->finish();
}

// idle spans of up to 300 cycles anywhere, with commits and reads inside them
void test_long_gaps(const TestRun& run) {
  auto bench = make_bench(run);
  Rng rng(run.seed + 139);
  std::vector<TxBlockPtr> sent;
  for (int i = 0; i < 16; i++) {
    TxBlockPtr block = bench->make_block();
    sent.push_back(block);
    for (int g = 0; g < kGroups; g++) {
      Beat beat;
      beat.block = block;
      beat.group = g;
      beat.block_start = g == 0;
      bench->source().push_beat(beat);
      if (rng.chance(0.08)) bench->source().push_idle(rng.range(20, 300));
    }
  }
  bench->after_cycle = [&](Bench& b) {
    if (!b.apb().idle() || !rng.chance(0.01)) return;
    if (rng.chance(0.5)) {
      b.push_profile(random_profile(run, rng, 0.2));
    } else {
      b.apb().read(counter_lo(rng.range(0, kNumCounters - 1)));
    }
  };
  bench->send_flush();
  bench->finish();
  bench->after_cycle = nullptr;
  check_delivered(*bench, sent);
  note("%zu blocks through %llu cycles, latency %llu to %llu cycles", bench->rx().size(),
       static_cast<unsigned long long>(bench->now()),
       static_cast<unsigned long long>(bench->latency_min()),
       static_cast<unsigned long long>(bench->latency_max()));
}

}  // namespace top
