// Unit test of the BCH lane array: every lane below each group's tp, and
// the valid, tp and chain-start side band, against the reference model

#include <deque>
#include <memory>

#include "Vcyb_bch.h"
#include "bch_tb.h"
#include "verilated.h"

using namespace bch_tb;

namespace {

constexpr uint64_t kSeed = 20261221;
constexpr int kSlots = 12;
constexpr long kWatchdogCycles = 100000;

struct Slot {
  Synd synd;
  Synd lrp[kLrpNum];
};

struct Group {
  bool valid;
  int tp;
  bool chain;
  Slot slot[kSlots];
};

class ArrayBench {
 public:
  ArrayBench(int lanes, int depth, int argc, char** argv)
      : lanes_(lanes),
        depth_(depth),
        context_(new_context(argc, argv)),
        dut_(new Vcyb_bch(context_.get())) {
    // a failed assertion marks the run and lets it finish its report
    context_->fatalOnError(false);
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    dut_->valid_i = 0;
    dut_->tp_i = 1;
    dut_->eval();
    for (int i = 0; i < 3; i++) tick();
    dut_->rst_ni = 1;
    tick();
  }

  ~ArrayBench() { dut_->final(); }

  void run(const char* name, const std::vector<Group>& groups) {
    long bad_before = mismatches_;
    Tally tally;
    // groups of the last D_LANE + 1 cycles, oldest first
    std::deque<Group> flight;
    size_t next = 0;
    int tail = 0;
    while (next < groups.size() || tail++ < depth_) {
      Group presented{};
      presented.tp = 1;
      if (next < groups.size()) presented = groups[next++];
      drive(presented);
      flight.push_back(presented);
      if (flight.size() > size_t(depth_)) {
        check(flight.front(), tally);
        flight.pop_front();
      }
      tick();
    }
    tally.print(name);
    bool pass = mismatches_ == bad_before && !context_->gotError();
    std::printf("%s %s\n", pass ? "PASS" : "FAIL", name);
    if (!pass) failed_ = true;
  }

  bool failed() const { return failed_ || context_->gotError(); }

 private:
  void drive(const Group& g) {
    dut_->valid_i = g.valid;
    dut_->tp_i = uint8_t(g.tp);
    dut_->chain_start_i = g.chain;
    for (int s = 0; s < kSlots; s++) {
      put_bits(dut_->synd_i.data(), s * kSyndBits, kSyndBits, pack_synd(g.slot[s].synd));
      for (int i = 0; i < kLrpNum; i++) {
        put_bits(dut_->lrp_synd_i.data(), (s * kLrpNum + i) * kSyndBits, kSyndBits,
                 pack_synd(g.slot[s].lrp[i]));
      }
    }
  }

  void tick() {
    dut_->clk_i = 0;
    dut_->eval();
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    if (++cycles_ > kWatchdogCycles) {
      std::printf("FAIL bch_array: watchdog after %ld cycles\n", cycles_);
      std::exit(1);
    }
  }

  void report(const std::string& what) {
    if (mismatches_ < 20) std::printf("mismatch: %s\n", what.c_str());
    mismatches_++;
  }

  // outputs of the group presented D_LANE cycles ago
  void check(const Group& g, Tally& tally) {
    dut_->clk_i = 0;
    dut_->eval();
    if (bool(dut_->valid_o) != g.valid) report("valid_o");
    if (!g.valid) return;
    if (int(dut_->tp_o) != g.tp) report("tp_o");
    if (bool(dut_->chain_start_o) != g.chain) report("chain_start_o");

    for (int s = 0; s < kSlots; s++) {
      for (int lane = 0; lane < std::min(g.tp, lanes_); lane++) {
        Synd synd = pattern_synd(g.slot[s].synd, g.slot[s].lrp, lane);
        cyb::BchResult want = cyb::bch_decode(synd, g.chain);
        LaneResult got = unpack_result(
            get_bits(dut_->result_o.data(), (s * lanes_ + lane) * kResultBits, kResultBits));
        tally.add(want);
        if (!same_result(got, want)) {
          report("slot " + std::to_string(s) + " lane " + std::to_string(lane) + " tp " +
                 std::to_string(g.tp) + " " + describe(synd) + " chain=" +
                 std::to_string(g.chain) + ": rtl " + describe(got) + ", model " + describe(want));
        }
      }
    }
  }

  int lanes_;
  int depth_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcyb_bch> dut_;
  long cycles_ = 0;
  long mismatches_ = 0;
  bool failed_ = false;
};

std::vector<int> random_positions(std::mt19937_64& rng, int weight, int low, int high) {
  std::vector<int> positions;
  while (int(positions.size()) < weight) {
    int p = low + int(rng() % uint64_t(high - low));
    if (std::find(positions.begin(), positions.end(), p) == positions.end()) positions.push_back(p);
  }
  return positions;
}

// A codeword with 0 to 6 errors, some of them on LRPs, so that patterns of
// every weight find corrections. Known zeros are never LRPs.
Slot make_slot(std::mt19937_64& rng, bool chain) {
  Slot slot{};
  std::vector<int> lrp = random_positions(rng, kLrpNum, chain ? cyb::kCwHalf : 0, cyb::kCwLen);
  std::vector<int> errors = random_positions(rng, int(rng() % 7), 0, cyb::kCwLen);
  int flips = int(rng() % 4);
  for (int k : random_positions(rng, flips, 0, kLrpNum)) {
    auto at = std::find(errors.begin(), errors.end(), lrp[k]);
    if (at == errors.end()) {
      errors.push_back(lrp[k]);
    } else {
      errors.erase(at);
    }
  }
  slot.synd = Synd{0, 0, 0, 0};
  for (int p : errors) slot.synd = slot.synd ^ cyb::pos_synd(p);
  for (int k = 0; k < kLrpNum; k++) slot.lrp[k] = cyb::pos_synd(lrp[k]);
  return slot;
}

Group make_group(std::mt19937_64& rng, int tp, bool valid) {
  Group g{};
  g.valid = valid;
  g.tp = tp;
  g.chain = rng() % 8 == 0;
  for (int s = 0; s < kSlots; s++) g.slot[s] = make_slot(rng, g.chain);
  return g;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const char* lanes_arg = Verilated::commandArgsPlusMatch("lanes+");
  int lanes = (lanes_arg && *lanes_arg) ? std::atoi(lanes_arg + 7) : cyb::kTpMax;
  int depth = lane_depth_arg();
  if (depth <= 0) {
    std::printf("FAIL bch_array: no +depth+ argument\n");
    return 1;
  }
  std::mt19937_64 rng(kSeed);
  ArrayBench bench(lanes, depth, argc, argv);

  // random tp, bubbles and chain starts
  std::vector<Group> random_groups;
  for (int i = 0; i < 240; i++) {
    int tp = (i % 3 == 0) ? lanes : 1 + int(rng() % uint64_t(lanes));
    random_groups.push_back(make_group(rng, tp, rng() % 10 != 0));
  }
  bench.run("bch_array_random", random_groups);

  // tp stepping down and back up on back-to-back groups, so that lanes at
  // or above the low tp still hold groups of the high tp
  std::vector<int> steps = {lanes, 1,         lanes, 1,     1, lanes, lanes, 1,     lanes, 2,
                            lanes, lanes / 2, 1,     lanes, 1, 1,     1,     lanes, lanes, 1};
  std::vector<Group> step_groups;
  for (int round = 0; round < 4; round++) {
    for (int tp : steps) step_groups.push_back(make_group(rng, std::max(tp, 1), true));
  }
  bench.run("bch_array_tp_step", step_groups);

  bool pass = !bench.failed();
  std::printf("%s bch_array\n", pass ? "PASS" : "FAIL");
  return pass ? 0 : 1;
}
