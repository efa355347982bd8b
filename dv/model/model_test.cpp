// Directed tick-level cases of the reference model

#include <cstdio>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "cyb_model.h"

using namespace cyb;

namespace {

int failures = 0;
int checks = 0;

void expect(bool condition, const std::string& what) {
  checks++;
  if (!condition) {
    failures++;
    std::printf("FAIL: %s\n", what.c_str());
  }
}

using Block = std::vector<uint8_t>;  // 216 x 216 bits, row major

// staircase encoder chained from the all-zero block
class Staircase {
 public:
  explicit Staircase(uint32_t seed) : rng_(seed), previous_(kBlkRows * kBlkCols, 0) {}

  Block next(bool zero_payload = false) {
    Block b(kBlkRows * kBlkCols, 0);
    uint8_t cw[kCwLen];
    for (int i = 0; i < kBlkRows; i++) {
      for (int p = 0; p < kCwHalf; p++) cw[p] = previous_[p * kBlkCols + i];
      for (int c = 0; c < kPayloadCols; c++) {
        cw[kCwHalf + c] = zero_payload ? 0 : uint8_t(rng_() & 1);
      }
      encode_row(cw);
      for (int c = 0; c < kBlkCols; c++) b[i * kBlkCols + c] = cw[kCwHalf + c];
    }
    previous_ = b;
    return b;
  }

  void restart() { std::fill(previous_.begin(), previous_.end(), 0); }

 private:
  std::mt19937 rng_;
  Block previous_;
};

struct Apb {
  bool write;
  uint32_t addr;
  uint32_t data;
  uint8_t strobe;
};

// drives one cycle at a time and collects what leaves
class Bench {
 public:
  explicit Bench(int lanes) : model(lanes) {
    PinsIn in;
    in.rst_n = false;
    in.preset_n = false;
    for (int i = 0; i < 4; i++) step(in);
    in.rst_n = true;
    in.preset_n = true;
    for (int i = 0; i < 2; i++) step(in);
  }

  PinsOut step(PinsIn& in) {
    PinsOut out = model.step(in);
    if (out.out_valid) {
      if (out.out_block_start) received.emplace_back(kBlkRows * kPayloadCols, 0);
      if (!received.empty()) {
        Block& b = received.back();
        for (int r = 0; r < kGroupRows; r++) {
          for (int c = 0; c < kPayloadCols; c++) {
            b[(out.out_group * kGroupRows + r) * kPayloadCols + c] = out.out_data[r][c];
          }
        }
      }
      if (out.out_block_start && first_out_cycle == 0) first_out_cycle = model.cycle() - 1;
    }
    if (out.status_valid) statuses.push_back(out.status);
    if (out.irq) irq_seen = true;
    return out;
  }

  // one block of LLRs; block_start may be moved to another group or dropped
  void send(const std::vector<int8_t>& llr, int start_group = 0, int gap_every = 0,
            int extra_start = -1) {
    for (int g = 0; g < kNumGroups; g++) {
      PinsIn in;
      in.in_valid = true;
      in.in_block_start = g == start_group || g == extra_start;
      for (int r = 0; r < kGroupRows; r++) {
        std::memcpy(in.in_llr[r], &llr[(g * kGroupRows + r) * kBlkCols], kBlkCols);
      }
      if (first_in_cycle == 0) first_in_cycle = model.cycle();
      step(in);
      if (gap_every > 0 && g % gap_every == 0) idle(1);
    }
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) {
      PinsIn in;
      step(in);
    }
  }

  PinsOut apb(const Apb& a) {
    PinsIn in;
    in.psel = true;
    in.pwrite = a.write;
    in.paddr = a.addr;
    in.pwdata = a.data;
    in.pstrb = a.strobe;
    step(in);
    in.penable = true;
    PinsOut out = step(in);
    return out;
  }

  uint32_t read(uint32_t addr) { return apb({false, addr, 0, 0}).prdata; }
  bool write(uint32_t addr, uint32_t data, uint8_t strobe = 0xF) {
    return !apb({true, addr, data, strobe}).pslverr;
  }

  Model model;
  std::vector<Block> received;
  std::vector<Status> statuses;
  uint64_t first_in_cycle = 0;
  uint64_t first_out_cycle = 0;
  bool irq_seen = false;
};

std::vector<int8_t> to_llr(const Block& bits, int magnitude, std::mt19937* rng = nullptr,
                           double flip_rate = 0.0) {
  std::vector<int8_t> llr(bits.size());
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  for (size_t i = 0; i < bits.size(); i++) {
    bool flip = rng != nullptr && uniform(*rng) < flip_rate;
    int m = flip ? 1 + int((*rng)() % 4) : magnitude;
    llr[i] = int8_t((bits[i] ^ (flip ? 1 : 0)) ? -m : m);
  }
  return llr;
}

bool payload_equal(const Block& sent, const Block& got) {
  for (int r = 0; r < kBlkRows; r++) {
    for (int c = 0; c < kPayloadCols; c++) {
      if (sent[r * kBlkCols + c] != got[r * kPayloadCols + c]) return false;
    }
  }
  return true;
}

int payload_errors(const Block& sent, const Block& got) {
  int errors = 0;
  for (int r = 0; r < kBlkRows; r++) {
    for (int c = 0; c < kPayloadCols; c++) {
      errors += sent[r * kBlkCols + c] != got[r * kPayloadCols + c];
    }
  }
  return errors;
}

// clean stream at full rate: payload, latency and flags
void clean_stream() {
  Bench bench(kTpMax);
  Staircase code(1);
  std::vector<Block> sent;
  for (int n = 0; n < 3 + kFlushBlocks; n++) {
    sent.push_back(code.next());
    bench.send(to_llr(sent.back(), 20));
  }
  bench.idle(10);
  expect(bench.statuses.size() == 3, "clean: 3 blocks leave after 15 sent");
  expect(bench.first_out_cycle - bench.first_in_cycle == uint64_t(kLatencyFull),
         "clean: latency " + std::to_string(bench.first_out_cycle - bench.first_in_cycle));
  for (size_t n = 0; n < bench.statuses.size(); n++) {
    expect(payload_equal(sent[n], bench.received[n]), "clean: payload of block " + std::to_string(n));
  }
  if (bench.statuses.size() == 3) {
    expect(bench.statuses[0].chain_start && !bench.statuses[0].chain_next, "clean: chain start");
    expect(bench.statuses[1].chain_next && !bench.statuses[1].chain_start, "clean: chain next");
    bool quiet = true;
    for (const Status& s : bench.statuses) {
      for (int i = 0; i < kNumStages; i++) quiet &= s.uncorr[i] == 0;
      quiet &= s.corr_ones == 0 && s.corr_zeros == 0 && !s.chain_end;
    }
    expect(quiet, "clean: no corrections and no uncorrectable codewords");
  }
  expect(bench.model.counter(7) == 3, "clean: block counter");
  expect(bench.model.counter(8) == 2, "clean: flagged counter");
}

// noisy stream with gaps decodes to the payload; gaps do not change the result
void noisy_stream() {
  std::vector<std::vector<Block>> outputs;
  std::vector<std::vector<Status>> statuses;
  for (int gaps = 0; gaps < 2; gaps++) {
    Bench bench(kTpMax);
    Staircase code(2);
    std::mt19937 rng(7);
    std::vector<Block> sent;
    for (int n = 0; n < 4 + kFlushBlocks; n++) {
      sent.push_back(code.next());
      bench.send(to_llr(sent.back(), 12, &rng, 0.004), 0, gaps ? 5 : 0);
    }
    bench.idle(10);
    int errors = 0;
    for (size_t n = 0; n < bench.statuses.size(); n++) errors += payload_errors(sent[n], bench.received[n]);
    expect(bench.statuses.size() == 4, "noisy: 4 blocks leave");
    expect(errors == 0, "noisy: " + std::to_string(errors) + " payload errors");
    int corrected = 0;
    for (const Status& s : bench.statuses) corrected += s.corr_ones + s.corr_zeros;
    expect(corrected > 500, "noisy: corrected count " + std::to_string(corrected));
    outputs.push_back(bench.received);
    statuses.push_back(bench.statuses);
  }
  bool same = outputs[0] == outputs[1] && statuses[0].size() == statuses[1].size();
  for (size_t i = 0; same && i < statuses[0].size(); i++) {
    same &= pack_status(statuses[0][i]) == pack_status(statuses[1][i]);
  }
  expect(same, "noisy: input gaps leave data and status unchanged");
}

// bypass: the stream leaves as the signs of its LLRs
void bypass_stream() {
  Bench bench(4);
  expect(bench.write(kRegBypass, 1), "bypass: write");
  expect(bench.write(kRegCommit, 1), "bypass: commit");
  std::mt19937 rng(3);
  Staircase code(3);
  std::vector<std::vector<int8_t>> sent;
  for (int n = 0; n < 2 + kFlushBlocks; n++) {
    sent.push_back(to_llr(code.next(), 9, &rng, 0.01));
    bench.send(sent.back());
  }
  bench.idle(10);
  bool signs = bench.statuses.size() == 2;
  for (size_t n = 0; signs && n < bench.statuses.size(); n++) {
    for (int r = 0; r < kBlkRows; r++) {
      for (int c = 0; c < kPayloadCols; c++) {
        signs &= bench.received[n][r * kPayloadCols + c] == (sent[n][r * kBlkCols + c] < 0);
      }
    }
  }
  expect(signs, "bypass: output is the LLR signs");
  expect(bench.statuses.size() == 2 && bench.statuses[0].epoch == 1, "bypass: epoch 1");
}

// registers, errors, strobes, commit and counters
void registers() {
  Bench bench(4);
  expect(bench.read(kRegId) == kCybId, "regs: ID");
  expect(bench.read(kRegCaps) == (4u | uint32_t(kLSoft) << 8 | uint32_t(kLHard) << 16), "regs: CAPS");
  expect(bench.read(kRegSched) == (uint32_t(kLatTicks) | uint32_t(kFlushBlocks) << 8), "regs: SCHED");
  expect(bench.read(kRegSoft1) == (4u | 8u << 8 | 8u << 16), "regs: SOFT1 reset limited to TP_LANES");
  expect(!bench.write(kRegSoft1, 5), "regs: TP above TP_LANES refused");
  expect(!bench.write(kRegSoft1, 0x0A0A00), "regs: TP 0 refused");
  expect(bench.write(kRegSoft2, 0x00030102), "regs: SOFT2 write");
  expect(bench.read(kRegSoft2) == 0x00030102, "regs: SOFT2 read back");
  expect(bench.write(kRegSoft2, 0xFFFFFF03, 0x1), "regs: strobed write of byte 0");
  expect(bench.read(kRegSoft2) == 0x00030103, "regs: strobe keeps bytes 1 to 3");
  expect(!bench.write(kRegId, 0), "regs: write to ID refused");
  expect(!bench.write(0x00C, 0), "regs: unmapped write refused");
  expect(bench.apb({false, 0x002, 0, 0}).pslverr, "regs: unaligned read refused");
  expect(bench.read(kRegCommit) == 0, "regs: COMMIT reads 0");
  expect(bench.write(kRegCommit, 0x100), "regs: COMMIT without bit 0");
  expect(bench.read(kRegEpoch) == 0, "regs: no commit without bit 0");
  expect(bench.write(kRegCommit, 1, 0x2), "regs: COMMIT with bit 0 outside the strobes");
  expect(bench.read(kRegEpoch) == 0, "regs: no commit without strobe");
  expect(bench.write(kRegCommit, 1), "regs: COMMIT");
  expect(bench.read(kRegEpoch) == 1 && bench.read(kRegActSoft2) == 0x00030103, "regs: active set");
  expect(!bench.write(kRegIrqCfg, 0x0306), "regs: IRQ stage 6 refused");
  expect(bench.write(kRegIrqCfg, 0x0305), "regs: IRQ_CFG");
  expect(bench.read(kRegIrqCfg) == 0x0305, "regs: IRQ_CFG read back");
}

// missing and misplaced block-starts
void resync() {
  Bench bench(4);
  bench.write(kRegIrqEnable, 2);
  Staircase code(4);
  std::vector<Block> sent;

  // B0, B1, then a misplaced block-start inside B2, then a new chain
  sent.push_back(code.next());
  bench.send(to_llr(sent.back(), 20));
  sent.push_back(code.next());
  bench.send(to_llr(sent.back(), 20));
  sent.push_back(code.next());
  bench.send(to_llr(sent.back(), 20));
  bench.send(to_llr(code.next(), 20), 0, 0, 5);  // misplaced at group 5 of B3; B3 aborted
  bench.idle(5);
  expect(bench.model.counter(10) == 1, "resync: misplaced counted");
  expect(bench.irq_seen, "resync: RESYNC interrupt");

  // after the fill, a new chain; then stop sending block-starts: missing
  code.restart();
  std::vector<Block> second;
  for (int n = 0; n < kFlushBlocks + 1; n++) {
    second.push_back(code.next());
    bench.send(to_llr(second.back(), 20));
  }
  PinsIn in;
  in.in_valid = true;
  bench.step(in);  // missing block-start
  bench.idle(5);
  expect(bench.model.counter(9) == 1, "resync: missing counted");

  // first chain B0 .. B2 leave; B2 ends its chain because B3 was aborted
  expect(bench.statuses.size() == 4, "resync: statuses " + std::to_string(bench.statuses.size()));
  if (bench.statuses.size() >= 4) {
    expect(bench.statuses[0].chain_start, "resync: B0 chain start");
    expect(!bench.statuses[1].chain_end && bench.statuses[2].chain_end, "resync: B2 chain end");
    expect(bench.statuses[3].chain_start, "resync: next chain starts");
  }
  if (bench.received.size() >= 4) {
    bool payload = true;
    for (int n = 0; n < 3; n++) payload &= payload_equal(sent[n], bench.received[n]);
    expect(payload, "resync: payload of the first chain");
    expect(payload_equal(second[0], bench.received[3]), "resync: payload of the second chain");
  }
}

// a counter LO read latches the upper bits; CNT_CLEAR clears
void counters() {
  Bench bench(4);
  Staircase code(5);
  for (int n = 0; n < 3 + kFlushBlocks; n++) bench.send(to_llr(code.next(), 20));
  bench.idle(10);
  uint32_t blocks = bench.read(kRegCntUnc1Lo + 0x38);
  expect(blocks == 3, "counters: 3 blocks, read " + std::to_string(blocks));
  expect(bench.read(kRegCntUnc1Lo + 0x3C) == 0, "counters: HI latch");
  expect(bench.write(kRegCntClear, 1), "counters: clear");
  expect(bench.read(kRegCntUnc1Lo + 0x38) == 0, "counters: cleared");
}

// a COMMIT access phase in the block-start cycle reaches that block
void commit_at_block_start() {
  Bench bench(4);
  Staircase code(6);
  bench.write(kRegSoft1, 0x00080803);
  std::vector<int8_t> llr = to_llr(code.next(), 20);
  PinsIn in;
  in.psel = true;
  in.pwrite = true;
  in.paddr = kRegCommit;
  in.pwdata = 1;
  bench.step(in);  // setup phase
  in.penable = true;
  in.in_valid = true;
  in.in_block_start = true;
  for (int r = 0; r < kGroupRows; r++) std::memcpy(in.in_llr[r], &llr[r * kBlkCols], kBlkCols);
  bench.step(in);  // access phase with the block-start of B0
  for (int g = 1; g < kNumGroups; g++) {
    PinsIn data;
    data.in_valid = true;
    for (int r = 0; r < kGroupRows; r++) {
      std::memcpy(data.in_llr[r], &llr[(g * kGroupRows + r) * kBlkCols], kBlkCols);
    }
    bench.step(data);
  }
  for (int n = 0; n < kFlushBlocks; n++) bench.send(to_llr(code.next(), 20));
  bench.idle(10);
  expect(bench.statuses.size() == 1 && bench.statuses[0].epoch == 1, "commit: B0 gets epoch 1");
  expect(bench.model.active_profile().tp[0] == 3, "commit: active TP of stage 1");
}

}  // namespace

int main() {
  clean_stream();
  noisy_stream();
  bypass_stream();
  registers();
  resync();
  counters();
  commit_at_block_start();
  std::printf("%d passed, %d failed\n", checks - failures, failures);
  return failures == 0 ? 0 : 1;
}
