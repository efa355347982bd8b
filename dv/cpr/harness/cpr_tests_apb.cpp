// Top-level tests of the registers, counters, interrupt and resets

#include <map>

#include "cpr_tests.h"

namespace cpr {
namespace top {

namespace {

struct Register {
  uint32_t addr;
  const char* name;
  uint32_t reset;
  bool writable;
};

const Register kRegisters[] = {
    {kRegId, "ID", 0xCA5DCB51, false},
    {kRegCaps, "CAPS", 0x14101070, false},
    {kRegSched, "SCHED", 0x00000C22, false},
    {kRegEst, "EST", 0x00003412, true},
    {kRegFrame, "FRAME", 0x00000100, true},
    {kRegSeedX, "SEED_X", 0x00007FFF, true},
    {kRegSeedY, "SEED_Y", 0x00005A5A, true},
    {kRegCtrl, "CTRL", 0x00000001, true},
    {kRegCommit, "COMMIT", 0, true},
    {kRegEpoch, "EPOCH", 0, false},
    {kRegStatus, "STATUS", 0, false},
    {kRegActEst, "ACT_EST", 0x00003412, false},
    {kRegActFrame, "ACT_FRAME", 0x00000100, false},
    {kRegActSeedX, "ACT_SEED_X", 0x00007FFF, false},
    {kRegActSeedY, "ACT_SEED_Y", 0x00005A5A, false},
    {kRegActCtrl, "ACT_CTRL", 0x00000001, false},
    {kRegIrqStatus, "IRQ_STATUS", 0, true},
    {kRegIrqEnable, "IRQ_ENABLE", 0, true},
    {kRegCntClear, "CNT_CLEAR", 0, true},
};

void expect_read(Bench& bench, uint32_t addr, uint32_t want, const std::string& name) {
  bool error = false;
  const uint32_t value = bench.read_reg(addr, &error);
  require(!error, "a read of " + name + " (" + hex(addr) + ") gave PSLVERR");
  require(value == want, name + " reads " + hex(value) + ", expected " + hex(want));
}

void expect_write(Bench& bench, uint32_t addr, uint32_t data, uint8_t strb, bool error,
                  const std::string& what) {
  const bool got = bench.write_reg(addr, data, strb);
  require(got == error,
          what + ": PSLVERR " + std::to_string(got) + ", expected " + std::to_string(error));
}

bool is_mapped(uint32_t addr) {
  if (addr >= kRegCntBase && addr < kRegCntBase + 8 * kNumCounters) return addr % 4 == 0;
  for (const Register& reg : kRegisters) {
    if (reg.addr == addr) return true;
  }
  return false;
}

void expect_reset_values(Bench& bench) {
  for (const Register& reg : kRegisters) expect_read(bench, reg.addr, reg.reset, reg.name);
  for (int counter = 0; counter < kNumCounters; counter++) {
    expect_read(bench, counter_lo(counter), 0, "CNT LO at " + hex(counter_lo(counter)));
    expect_read(bench, counter_hi(counter), 0, "CNT HI at " + hex(counter_hi(counter)));
  }
}

void settle(Bench& bench) {
  bench.flush();
  bench.hold_input(true);
  bench.run(8);
}

// Holds the input after the next taken frame start of channel frame `from`
// or later, and runs `then` with the clock cycle in which it was taken.
void stop_after_start(Bench& bench, int64_t from, std::function<void(Bench&, uint64_t)> then) {
  auto done = std::make_shared<bool>(false);
  bench.on_after([=](Bench& b) {
    if (*done || !b.last_taken() || !b.last_sent().frame_start || b.last_sent().frame < from)
      return;
    *done = true;
    b.hold_input(true);
    then(b, b.now() - 1);
  });
  bench.run_until([&] { return *done; }, 100000, "a frame start to stop after");
}

}  // namespace

void test_apb_map(const TestRun& run) {
  auto bench = make_bench(run);
  expect_reset_values(*bench);
  note("every register and counter at its reset value");

  // RW fields and reserved bits, while the datapath runs
  bench->hold_input(false);
  expect_write(*bench, kRegEst, 0xFFFF88FF, 0xF, false, "EST all ones with V = T = 8");
  expect_read(*bench, kRegEst, 0x00008833, "EST");
  expect_write(*bench, kRegFrame, 0xFFFFFFFF, 0xF, false, "FRAME all ones");
  expect_read(*bench, kRegFrame, 0x0000FFFF, "FRAME");
  expect_write(*bench, kRegSeedX, 0xFFFFFFFF, 0xF, false, "SEED_X all ones");
  expect_read(*bench, kRegSeedX, 0x00007FFF, "SEED_X");
  expect_write(*bench, kRegSeedY, 0xFFFF8001, 0xF, false, "SEED_Y");
  expect_read(*bench, kRegSeedY, 0x00000001, "SEED_Y");
  expect_write(*bench, kRegCtrl, 0xFFFFFFFE, 0xF, false, "CTRL");
  expect_read(*bench, kRegCtrl, 0x00000002, "CTRL");
  expect_write(*bench, kRegIrqEnable, 0xFFFFFFFF, 0xF, false, "IRQ_ENABLE");
  expect_read(*bench, kRegIrqEnable, 0x0000001F, "IRQ_ENABLE");
  expect_write(*bench, kRegIrqEnable, 0, 0xF, false, "IRQ_ENABLE");
  note("RW fields written with all ones read back with reserved bits at zero");

  // the shadow set reaches ACT_* only through COMMIT
  expect_read(*bench, kRegActEst, 0x00003412, "ACT_EST before COMMIT");
  expect_read(*bench, kRegActCtrl, 0x00000001, "ACT_CTRL before COMMIT");
  expect_write(*bench, kRegCommit, 0xFFFFFFFE, 0xF, false, "COMMIT with bit 0 clear");
  expect_read(*bench, kRegEpoch, 0, "EPOCH after COMMIT with bit 0 clear");
  expect_write(*bench, kRegCommit, 1, 0xF, false, "COMMIT");
  expect_read(*bench, kRegEpoch, 1, "EPOCH");
  expect_read(*bench, kRegCommit, 0, "COMMIT");
  expect_read(*bench, kRegActEst, 0x00008833, "ACT_EST");
  expect_read(*bench, kRegActFrame, 0x0000FFFF, "ACT_FRAME");
  expect_read(*bench, kRegActSeedX, 0x00007FFF, "ACT_SEED_X");
  expect_read(*bench, kRegActSeedY, 0x00000001, "ACT_SEED_Y");
  expect_read(*bench, kRegActCtrl, 0x00000002, "ACT_CTRL");
  const uint32_t status = bench->read_reg(kRegStatus);
  require(status & kStatusPending, "PENDING not set after a COMMIT with F = 65535");
  note("COMMIT copies the shadow set and advances EPOCH, PENDING set");

  // read-only registers keep their values
  for (const Register& reg : kRegisters) {
    if (reg.writable || reg.addr == kRegEpoch || reg.addr == kRegStatus ||
        (reg.addr >= kRegActEst && reg.addr <= kRegActCtrl)) {
      continue;
    }
    expect_read(*bench, reg.addr, reg.reset, reg.name);
  }
  expect_read(*bench, kRegCntClear, 0, "CNT_CLEAR");
  settle(*bench);
}

void test_apb_strobes(const TestRun& run) {
  auto bench = make_bench(run);
  Settings settings;
  settings.f = 32;
  commit_now(*bench, settings);
  bench->channel().at_cycle(3 + 2 * 32 + 9, [](Channel& c) { c.stray_start_here(); });
  bench->hold_input(false);
  bench->run_ticks(3 + 5 * 32);
  settle(*bench);
  require(bench->read_reg(kRegIrqStatus) == kIrqFraming,
          "FRAMING not set by the stray frame start");

  // EST starts at 0x3412 after the reset
  expect_write(*bench, kRegEst, 0x00000000, 0x1, false, "EST byte 0");
  expect_read(*bench, kRegEst, 0x00003400, "EST");
  expect_write(*bench, kRegEst, 0x00001200, 0x2, true, "EST byte 1 with V = 2, T = 1");
  expect_read(*bench, kRegEst, 0x00003400, "EST after the failed write");
  expect_write(*bench, kRegEst, 0x00002300, 0x2, false, "EST byte 1 with V = 3, T = 2");
  expect_read(*bench, kRegEst, 0x00002300, "EST");
  expect_write(*bench, kRegEst, 0xFFFFFFFF, 0x0, false, "EST without strobes");
  expect_read(*bench, kRegEst, 0x00002300, "EST");
  expect_write(*bench, kRegEst, 0x00000000, 0xC, false, "EST reserved bytes");
  expect_read(*bench, kRegEst, 0x00002300, "EST");

  // F = 32 as committed
  expect_write(*bench, kRegFrame, 0x00000000, 0x1, true, "FRAME byte 0 to zero");
  expect_write(*bench, kRegFrame, 0x00000100, 0x2, false, "FRAME byte 1");
  expect_read(*bench, kRegFrame, 0x00000120, "FRAME");
  expect_write(*bench, kRegFrame, 0x00000000, 0x1, false, "FRAME byte 0 with byte 1 set");
  expect_read(*bench, kRegFrame, 0x00000100, "FRAME");
  expect_write(*bench, kRegFrame, 0x00AB0000, 0x4, false, "FRAME reserved byte");
  expect_read(*bench, kRegFrame, 0x00000100, "FRAME");

  // SEED_X 0x7FFF
  expect_write(*bench, kRegSeedX, 0x00000000, 0x1, false, "SEED_X byte 0");
  expect_read(*bench, kRegSeedX, 0x00007F00, "SEED_X");
  expect_write(*bench, kRegSeedX, 0x00000000, 0x2, true, "SEED_X byte 1 to zero");
  expect_read(*bench, kRegSeedX, 0x00007F00, "SEED_X");
  expect_write(*bench, kRegSeedY, 0x00008000, 0x2, false, "SEED_Y byte 1 with bit 15 only");
  expect_read(*bench, kRegSeedY, 0x0000005A, "SEED_Y");

  // CTRL 1, IRQ_ENABLE 0
  expect_write(*bench, kRegCtrl, 0x00000302, 0x2, false, "CTRL byte 1");
  expect_read(*bench, kRegCtrl, 0x00000001, "CTRL");
  expect_write(*bench, kRegIrqEnable, 0xFFFFFFFF, 0x1, false, "IRQ_ENABLE byte 0");
  expect_read(*bench, kRegIrqEnable, 0x0000001F, "IRQ_ENABLE");
  require(bench->last_out().irq, "irq_o low with FRAMING set and enabled");

  // action bits in a byte without strobe are taken as 0
  const uint32_t epoch = bench->read_reg(kRegEpoch);
  expect_write(*bench, kRegCommit, 0xFFFFFFFF, 0xE, false, "COMMIT without byte 0");
  expect_read(*bench, kRegEpoch, epoch, "EPOCH");
  expect_write(*bench, kRegIrqStatus, 0xFFFFFFFF, 0xE, false, "IRQ_STATUS without byte 0");
  expect_read(*bench, kRegIrqStatus, kIrqFraming, "IRQ_STATUS");
  const uint64_t frames = bench->read_counter(kCntFrames);
  require(frames > 0, "no frames counted");
  expect_write(*bench, kRegCntClear, 0xFFFFFFFF, 0xE, false, "CNT_CLEAR without byte 0");
  require(bench->read_counter(kCntFrames) == frames, "CNT_CLEAR without byte 0 cleared a counter");
  expect_write(*bench, kRegCntClear, 0x00000001, 0x1, false, "CNT_CLEAR");
  require(bench->read_counter(kCntFrames) == 0, "CNT_CLEAR did not clear CNT_FRAMES");
  expect_write(*bench, kRegIrqStatus, 0x00000010, 0x1, false, "IRQ_STATUS clear of FRAMING");
  expect_read(*bench, kRegIrqStatus, 0, "IRQ_STATUS");
  require(!bench->last_out().irq, "irq_o high with no cause set");
  expect_write(*bench, kRegCommit, 0x00000001, 0x1, false, "COMMIT byte 0");
  expect_read(*bench, kRegEpoch, epoch + 1, "EPOCH");
  expect_read(*bench, kRegActEst, 0x00002300, "ACT_EST");
  expect_read(*bench, kRegActSeedX, 0x00007F00, "ACT_SEED_X");
  note("merged strobes, legality after the merge, action bits only with byte 0");
}

void test_apb_errors(const TestRun& run) {
  auto bench = make_bench(run);
  bench->hold_input(false);

  // unmapped and misaligned addresses, read and written
  const uint32_t unmapped[] = {0x00C, 0x044, 0x048, 0x04C, 0x058, 0x060, 0x0FC, 0x168, 0x200,
                               0xFFC, 0x001, 0x002, 0x003, 0x011, 0x012, 0x101, 0x106, 0x2D};
  for (uint32_t addr : unmapped) {
    require(!is_mapped(addr), "test table");
    bool error = false;
    bench->read_reg(addr, &error);
    require(error, "a read of unmapped " + hex(addr) + " gave no PSLVERR");
    expect_write(*bench, addr, 0x00000000, 0xF, true, "write to unmapped " + hex(addr));
  }
  expect_read(*bench, kRegEst, 0x00003412, "EST after writes to unmapped addresses");
  expect_read(*bench, kRegFrame, 0x00000100, "FRAME after writes to unmapped addresses");
  note("%zu unmapped or misaligned addresses give PSLVERR on read and write", std::size(unmapped));

  // every read-only register and counter word
  std::vector<uint32_t> read_only;
  for (const Register& reg : kRegisters) {
    if (!reg.writable) read_only.push_back(reg.addr);
  }
  for (int counter = 0; counter < kNumCounters; counter++) {
    read_only.push_back(counter_lo(counter));
    read_only.push_back(counter_hi(counter));
  }
  for (uint32_t addr : read_only) {
    const uint32_t before = bench->read_reg(addr);
    expect_write(*bench, addr, ~before, 0xF, true, "write to read-only " + hex(addr));
    if (addr < kRegCntBase && addr != kRegStatus) {
      expect_read(*bench, addr, before, "read-only " + hex(addr) + " after a write");
    }
  }
  note("%zu read-only words give PSLVERR on write", read_only.size());

  // every V and T of EST
  uint32_t est = 0x00003412;
  int legal = 0;
  for (int v = 0; v < 16; v++) {
    for (int t = 0; t < 16; t++) {
      const bool ok = v >= 1 && v <= 8 && 2 * t > v && t <= v;
      const uint32_t word =
          uint32_t(v) << 8 | uint32_t(t) << 12 | uint32_t((v + t) & 3) | uint32_t(t & 3) << 4;
      expect_write(*bench, kRegEst, word, 0xF, !ok,
                   "EST with V = " + std::to_string(v) + ", T = " + std::to_string(t));
      if (ok) {
        est = word;
        legal++;
      }
    }
    expect_read(*bench, kRegEst, est, "EST after the writes with V = " + std::to_string(v));
  }
  note("EST: %d of 256 V, T pairs legal, every other one refused", legal);

  // F and seeds
  expect_write(*bench, kRegFrame, 0x00000000, 0xF, true, "FRAME with F = 0");
  expect_write(*bench, kRegFrame, 0xFFFF0000, 0xF, true, "FRAME with F = 0 and reserved bits");
  expect_write(*bench, kRegFrame, 0x00000001, 0xF, false, "FRAME with F = 1");
  expect_read(*bench, kRegFrame, 0x00000001, "FRAME");
  for (uint32_t addr : {uint32_t(kRegSeedX), uint32_t(kRegSeedY)}) {
    const uint32_t before = bench->read_reg(addr);
    expect_write(*bench, addr, 0x00000000, 0xF, true, "seed 0 at " + hex(addr));
    expect_write(*bench, addr, 0x00008000, 0xF, true, "seed 0 with bit 15 at " + hex(addr));
    expect_read(*bench, addr, before, "seed after the failed writes");
    expect_write(*bench, addr, 0x00000001, 0xF, false, "seed 1 at " + hex(addr));
  }

  // write-only registers read 0 without error
  expect_read(*bench, kRegCommit, 0, "COMMIT");
  expect_read(*bench, kRegCntClear, 0, "CNT_CLEAR");
  const uint32_t epoch = bench->read_reg(kRegEpoch);
  expect_write(*bench, kRegCommit, 1, 0xF, false, "COMMIT");
  expect_read(*bench, kRegEpoch, epoch + 1, "EPOCH");
  expect_read(*bench, kRegActEst, est, "ACT_EST");
  settle(*bench);
}

// 65,537 COMMITs back to back: the epoch wraps to 1, and PENDING stays set
void test_epoch_wrap(const TestRun& run) {
  auto bench = make_bench(run);
  const uint32_t commits = 65537;
  for (uint32_t n = 0; n < commits; n++) {
    bench->apb().write(kRegCommit, 1);
    if (n % 1024 == 1023) bench->wait_apb();
  }
  bench->wait_apb();
  require(bench->epoch() == 1, "the bench counted " + std::to_string(bench->epoch()) + " (test)");
  expect_read(*bench, kRegEpoch, 1, "EPOCH after 65,537 COMMITs");
  expect_read(*bench, kRegStatus, kStatusPending, "STATUS");
  note("EPOCH wraps modulo 2^16");
}

// LO returns bits 31:0 and latches 47:32 for its own HI. A read that meets
// an increment returns the value before it. The carry from bit 31 into the
// latch is out of reach here: it needs 2^32 increments.
void test_counter_latch(const TestRun& run) {
  auto bench = make_bench(run);
  Settings settings;
  settings.f = 40;
  settings.p = 28;
  commit_now(*bench, settings);
  bench->hold_input(false);
  bench->run_ticks(100);

  // each counter has its own latch
  const uint32_t pilots_lo = bench->read_reg(counter_lo(kCntPilotX));
  const uint32_t frames_lo = bench->read_reg(counter_lo(kCntFrames));
  expect_read(*bench, counter_hi(kCntPilotX), 0, "CNT_PILOT_X HI");
  expect_read(*bench, counter_hi(kCntFrames), 0, "CNT_FRAMES HI");
  require(pilots_lo > 300 && frames_lo >= 2, "counters did not count the stream");

  // a LO read in the cycle of the last increment returns the value before it
  auto late_read = std::make_shared<ApbXferPtr>();
  stop_after_start(*bench, 2, [late_read](Bench& b, uint64_t take) {
    // the pilots of tick n are counted at the edge that ends c(n + 12) + 2
    *late_read = b.apb().read(counter_lo(kCntPilotX), int64_t(take) + 2);
  });
  bench->run(10);
  require(*late_read && (*late_read)->done, "the timed read did not run");
  const uint32_t after = bench->read_reg(counter_lo(kCntPilotX));
  require(after - (*late_read)->rdata == 4,
          "the read in the cycle of the last increment returned " + hex((*late_read)->rdata) +
              ", the counter ends at " + hex(after) + " (4 pilots apart expected)");
  note("a LO read meeting an increment of 4 pilots returned the value before it");
  bench->hold_input(false);
  settle(*bench);
}

void test_counter_clear_race(const TestRun& run) {
  auto bench = make_bench(run);
  Settings settings;
  settings.f = 30;
  commit_now(*bench, settings);
  bench->hold_input(false);

  // CNT_CLEAR at the edge that counts the frame start of the last tick and
  // the pilots of the tick DET_TICKS before it
  stop_after_start(*bench, 4, [](Bench& b, uint64_t take) {
    b.apb().write(kRegCntClear, 1, 0xF, int64_t(take) + 2);
  });
  bench->run(10);
  std::map<int, uint64_t> want = {{kCntFrames, 1}, {kCntPilotX, 2}, {kCntPilotY, 2}};
  for (int counter = 0; counter < kNumCounters; counter++) {
    const uint64_t value = bench->read_counter(counter);
    const uint64_t expected = want.count(counter) ? want[counter] : 0;
    require(value == expected, "counter at " + hex(counter_lo(counter)) + " holds " +
                                   std::to_string(value) +
                                   " after CNT_CLEAR met its increment, "
                                   "expected " +
                                   std::to_string(expected));
  }
  note("CNT_CLEAR meeting an increment leaves the increment alone");

  // one cycle later the increment is cleared too
  bench->hold_input(false);
  stop_after_start(*bench, 7, [](Bench& b, uint64_t take) {
    b.apb().write(kRegCntClear, 1, 0xF, int64_t(take) + 3);
  });
  bench->run(10);
  for (int counter = 0; counter < kNumCounters; counter++) {
    require(bench->read_counter(counter) == 0,
            "counter at " + hex(counter_lo(counter)) +
                " not cleared by a CNT_CLEAR after the last increment");
  }
  note("CNT_CLEAR after the last increment leaves every counter at 0");
  bench->hold_input(false);
  settle(*bench);
}

void test_irq_clear_race(const TestRun& run) {
  auto bench = make_bench(run);
  Settings settings;
  settings.f = 32;
  commit_now(*bench, settings);
  bench->write_reg(kRegIrqEnable, kIrqFraming);
  const uint64_t first_stray = 3 + 2 * 32 + 7;
  const uint64_t second_stray = 3 + 4 * 32 + 7;
  bench->channel().at_cycle(first_stray, [](Channel& c) { c.stray_start_here(); });
  bench->channel().at_cycle(second_stray, [](Channel& c) { c.stray_start_here(); });

  // a W1C of FRAMING at the edge where the second stray frame start is counted
  auto clear = std::make_shared<ApbXferPtr>();
  bench->on_after([clear, second_stray](Bench& b) {
    if (*clear || !b.last_taken() || b.last_sent().index != second_stray) return;
    *clear = b.apb().write(kRegIrqStatus, kIrqFraming, 0xF, int64_t(b.now()) + 1);
  });
  bench->hold_input(false);
  bench->run_until([&] { return bench->channel().next_index() > first_stray + 5; }, 1000,
                   "the first stray");
  require(bench->read_reg(kRegIrqStatus) == kIrqFraming && bench->last_out().irq,
          "FRAMING not raised by the first stray frame start");
  bench->run_until([&] { return *clear && (*clear)->done; }, 1000, "the clear");
  bench->run(2);
  require(bench->read_reg(kRegIrqStatus) == kIrqFraming && bench->last_out().irq,
          "the write of 1 that met a new FRAMING event cleared it");
  note("a W1C meeting a new event of its cause leaves the cause set");
  bench->write_reg(kRegIrqStatus, kIrqFraming);
  require(bench->read_reg(kRegIrqStatus) == 0 && !bench->last_out().irq,
          "FRAMING not cleared by a write of 1 on its own");
  require(bench->read_counter(kCntUnexpected) == 2, "CNT_UNEXPECTED is not 2");
  settle(*bench);
}

namespace {

// Schedules an APB read with its access phase in the first cycle after each
// datapath (or APB) reset ends, unless a transfer is already waiting there,
// and checks that input was taken and an access completed in that cycle.
void access_after_reset(Bench& bench, bool datapath, std::shared_ptr<int> firsts) {
  bench.on_before([datapath](Bench& b) {
    const bool now_in = datapath ? b.datapath_in_reset(0) : b.apb_in_reset(0);
    const bool next_in = datapath ? b.datapath_in_reset(1) : b.apb_in_reset(1);
    if (now_in && !next_in && b.apb().idle()) b.apb().read(kRegId, int64_t(b.now()) + 1);
  });
  auto previous = std::make_shared<bool>(false);
  bench.on_after([datapath, firsts, previous](Bench& b) {
    const bool in_reset = datapath ? !b.last_out().ready : !b.last_out().pready;
    if (*previous && !in_reset) {
      require(b.last_taken(), b.where() + ": no input taken in the first cycle after the reset");
      require(b.last_in().psel && b.last_in().penable && b.last_out().pready,
              b.where() + ": no APB access completed in the first cycle after the reset");
      ++*firsts;
    }
    *previous = in_reset;
  });
}

}  // namespace

// The datapath reset alone, mid-stream, at three lengths and places, with APB
// traffic throughout. Registers, epoch and counters are kept.
void test_reset_datapath(const TestRun& run) {
  auto bench = make_bench(run);
  Settings settings;
  settings.f = 32;
  settings.seed_x = 0x1111;
  commit_now(*bench, settings);
  bench->write_reg(kRegIrqEnable, 0x1F);
  auto firsts = std::make_shared<int>(0);
  access_after_reset(*bench, true, firsts);
  bench->hold_input(false);
  bench->run_ticks(200);

  struct Round {
    int length;
    int frame_cycle;  // where the reset input falls
  };
  const Round rounds[] = {{1, 13}, {3, 30}, {6, 0}};
  for (const Round& round : rounds) {
    bench->run_until(
        [&] { return bench->last_taken() && bench->last_sent().frame_cycle == round.frame_cycle; },
        400, "the reset point");
    const uint64_t frames = bench->read_counter(kCntFrames);
    // a transfer that runs while the reset input falls
    bench->apb().read(kRegStatus);
    bench->set_rst_n(false);
    bench->run(uint64_t(round.length));
    bench->set_rst_n(true);
    bench->run(3);
    expect_read(*bench, kRegStatus, 0, "STATUS right after the datapath reset");
    expect_read(*bench, kRegActSeedX, 0x1111, "ACT_SEED_X after the datapath reset");
    expect_read(*bench, kRegEpoch, 1, "EPOCH after the datapath reset");
    require(bench->read_counter(kCntFrames) >= frames,
            "CNT_FRAMES went back after the datapath reset");
    bench->run_ticks(150);
    require(bench->read_reg(kRegStatus) == (kStatusFramed | kStatusLockX | kStatusLockY),
            "not framed and locked again after the datapath reset");
  }

  // A frame start taken in the cycle before the reset becomes active is lost
  // with it, so a pending COMMIT stays pending.
  Settings next = settings;
  next.seed_y = 0x2222;
  bench->push_settings(next);
  bench->wait_apb();
  // 0 waits for the frame start, 1 holds the reset input low for one cycle
  auto step = std::make_shared<int>(0);
  bench->on_before([step](Bench& b) {
    const SentCycle* cycle = nullptr;
    if (*step == 1) {
      b.set_rst_n(true);
      *step = 2;
    } else if (*step == 0 && b.will_take(1, &cycle) && cycle->frame_start) {
      b.set_rst_n(false);
      *step = 1;
    }
  });
  bench->run_until([&] { return *step == 2; }, 400, "a frame start to lose");
  bench->run(6);
  expect_read(*bench, kRegStatus, kStatusPending, "STATUS after a frame start lost to the reset");
  run_to_frame(*bench, bench->channel().frame() + 1);
  bench->run(3);
  require((bench->read_reg(kRegStatus) & kStatusPending) == 0,
          "PENDING still set after the next frame start");
  expect_read(*bench, kRegEpoch, 2, "EPOCH");
  note("a frame start lost to the datapath reset leaves PENDING set");

  require(*firsts == 4, "saw " + std::to_string(*firsts) + " first cycles after 4 resets");
  note("4 datapath resets: input and an APB access in the first cycle after each");
  settle(*bench);
  report_stream(*bench);
}

// The APB reset alone, mid-stream. The datapath runs on, registers and
// counters return to reset values, and a frame start whose next cycle lies in
// the APB reset or later takes the reset set until the next COMMIT.
void test_reset_apb(const TestRun& run) {
  BenchOptions options;
  options.channel = steady_channel();
  auto bench = make_bench(run, options);
  // F and the seeds stay at their reset values, so the reset set keeps the framing
  Settings settings;
  settings.bypass = true;
  commit_now(*bench, settings);
  auto starts = std::make_shared<std::map<int64_t, uint64_t>>();
  bench->on_after([starts](Bench& b) {
    if (b.last_taken() && b.last_sent().frame_start) (*starts)[b.last_sent().frame] = b.now() - 1;
  });
  auto firsts = std::make_shared<int>(0);
  access_after_reset(*bench, false, firsts);
  bench->write_reg(kRegIrqEnable, 0x1F);
  bench->channel().at_cycle(3 + 20, [](Channel& c) { c.stray_start_here(); });
  bench->hold_input(false);
  bench->run_ticks(300);
  require(bench->last_out().irq, "no interrupt before the APB reset");
  require(bench->read_counter(kCntFrames) > 0, "no frames counted before the APB reset");

  // frame starts from cycle `from` on take bypass (true) or the reset set
  std::map<uint64_t, bool> changes;
  const int lengths[] = {1, 5};
  for (int length : lengths) {
    changes[bench->now() + 1] = false;
    bench->set_preset_n(false);
    // This read waits in its access phase across the reset and completes in
    // the first cycle after it, where STATUS still reads 0.
    ApbXferPtr waiting = bench->apb().read(kRegStatus, int64_t(bench->now()) + 2);
    bench->run(uint64_t(length));
    bench->set_preset_n(true);
    bench->run(4);
    bench->wait_apb();
    require(waiting->done && waiting->rdata == 0 && !waiting->slverr,
            "STATUS read " + hex(waiting->rdata) + " in the first cycle after the APB reset");
    // STATUS follows the datapath's framing and lock again once the reset ends
    for (const Register& reg : kRegisters) {
      const uint32_t want =
          reg.addr == kRegStatus ? kStatusFramed | kStatusLockX | kStatusLockY : reg.reset;
      expect_read(*bench, reg.addr, want, reg.name);
    }
    require(!bench->last_out().irq, "interrupt after the APB reset");
    // the next frame takes the reset set, the one after it bypass again
    run_to_frame(*bench, bench->channel().frame() + 1);
    bench->run(20);
    ApbXferPtr commit = bench->push_settings(settings);
    bench->wait_apb();
    changes[commit->access_cycle] = true;
    run_to_frame(*bench, bench->channel().frame() + 1);
    bench->run_ticks(100);
  }
  require(*firsts == 2, "saw " + std::to_string(*firsts) + " first cycles after 2 APB resets");
  settle(*bench);
  report_stream(*bench);

  std::set<int64_t> bypass;
  for (const auto& start : *starts) {
    bool on = true;
    for (const auto& change : changes) {
      if (start.second >= change.first) on = change.second;
    }
    if (on) bypass.insert(start.first);
  }
  check_bypass_frames(*bench, bypass);
}

}  // namespace top
}  // namespace cpr
