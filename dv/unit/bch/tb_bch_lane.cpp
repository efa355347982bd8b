// Unit test of one BCH lane against the reference model's decoder

#include <deque>
#include <memory>

#include "Vcyb_bch_lane.h"
#include "bch_tb.h"
#include "verilated.h"
#if VM_COVERAGE
#include "coverage_dump.h"
#endif

using namespace bch_tb;

namespace {

constexpr uint64_t kSeed = 20261220;
constexpr long kWatchdogCycles = 2000000;

struct Group {
  bool valid;
  int tp;
  bool chain;
  Synd synd;
  Synd lrp[kLrpNum];
  std::string kind;
};

class LaneBench {
 public:
  LaneBench(int depth, int argc, char** argv)
      : depth_(depth), context_(new_context(argc, argv)), dut_(new Vcyb_bch_lane(context_.get())) {
    // a failed assertion marks the run and lets it finish its report
    context_->fatalOnError(false);
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    dut_->valid_i = 0;
    dut_->tp_i = 1;
    dut_->lane_idx_i = 0;
    dut_->eval();
    for (int i = 0; i < 3; i++) tick();
    dut_->rst_ni = 1;
    tick();
  }

  ~LaneBench() {
    dut_->final();
#if VM_COVERAGE
    coverage_dump(context_.get());
#endif
  }

  // A phase decodes its groups in lane lane_idx, back to back with bubbles
  void run(const char* name, int lane_idx, const std::vector<Group>& groups, std::mt19937_64& rng,
           int bubble_percent) {
    long bad_before = mismatches_;
    Tally tally;
    dut_->lane_idx_i = uint8_t(lane_idx);
    // groups of the last D_LANE + 1 cycles, oldest first
    std::deque<Group> flight;
    size_t next = 0;
    int tail = 0;
    while (next < groups.size() || tail++ < depth_) {
      Group presented{};
      presented.tp = 1;
      if (next < groups.size() && int(rng() % 100) >= bubble_percent) presented = groups[next++];
      drive(presented);
      flight.push_back(presented);
      if (flight.size() > size_t(depth_)) {
        check(flight.front(), lane_idx, tally);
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
    dut_->synd_i = pack_synd(g.synd);
    for (int i = 0; i < kLrpNum; i++) {
      put_bits(dut_->lrp_synd_i.data(), i * kSyndBits, kSyndBits, pack_synd(g.lrp[i]));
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
      std::printf("FAIL bch_lane: watchdog after %ld cycles\n", cycles_);
      std::exit(1);
    }
  }

  // output of the group presented D_LANE cycles ago, sampled before the edge
  void check(const Group& g, int lane_idx, Tally& tally) {
    dut_->clk_i = 0;
    dut_->eval();
    if (!g.valid || g.tp <= lane_idx) return;
    cyb::BchResult want = cyb::bch_decode(pattern_synd(g.synd, g.lrp, lane_idx), g.chain);
    LaneResult got = unpack_result(dut_->result_o);
    tally.add(want);
    if (!same_result(got, want)) {
      if (mismatches_ < 20) {
        std::printf("mismatch (%s) lane %d %s chain=%d: rtl %s, model %s\n", g.kind.c_str(),
                    lane_idx, describe(pattern_synd(g.synd, g.lrp, lane_idx)).c_str(), g.chain,
                    describe(got).c_str(), describe(want).c_str());
      }
      mismatches_++;
    }
  }

  int depth_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcyb_bch_lane> dut_;
  long cycles_ = 0;
  long mismatches_ = 0;
  bool failed_ = false;
};

Group make_group(const Synd& s, bool chain, const std::string& kind, int tp = cyb::kTpMax) {
  Group g{};
  g.valid = true;
  g.tp = tp;
  g.chain = chain;
  g.synd = s;
  g.kind = kind;
  return g;
}

Synd word_synd(const std::vector<int>& positions) {
  Synd s{0, 0, 0, 0};
  for (int p : positions) s = s ^ cyb::pos_synd(p);
  return s;
}

std::vector<int> random_positions(std::mt19937_64& rng, int weight, int low = 0,
                                  int high = cyb::kCwLen) {
  std::vector<int> positions;
  while (int(positions.size()) < weight) {
    int p = low + int(rng() % uint64_t(high - low));
    if (std::find(positions.begin(), positions.end(), p) == positions.end()) positions.push_back(p);
  }
  return positions;
}

gf random_element(std::mt19937_64& rng) { return gf(1 + rng() % cyb::kGfOrder); }

// Words with 0 to 6 errors at random positions
std::vector<Group> random_words(std::mt19937_64& rng, int count) {
  std::vector<Group> groups;
  for (int i = 0; i < count; i++) {
    int weight = i % 7;
    groups.push_back(make_group(word_synd(random_positions(rng, weight)), rng() % 4 == 0,
                                "word of weight " + std::to_string(weight)));
  }
  return groups;
}

// All-zero word, the first and last positions and the two halves' border
std::vector<Group> edge_words(std::mt19937_64& rng) {
  std::vector<std::vector<int>> sets = {
      {},         {0},           {431},          {215},        {216},
      {0, 431},   {215, 216},    {0, 215},       {216, 431},   {0, 215, 216},
      {215, 431}, {0, 216, 431}, {0, 215, 216, 431}, {1, 430},  {214, 217},
  };
  for (int i = 0; i < 40; i++) {
    std::vector<int> s = random_positions(rng, 1 + i % 3);
    s.push_back((i & 1) ? 0 : 431);
    if (std::find(s.begin() + 0, s.end() - 1, s.back()) == s.end() - 1) sets.push_back(s);
  }
  std::vector<Group> groups;
  for (const auto& s : sets) {
    for (bool chain : {false, true}) groups.push_back(make_group(word_synd(s), chain, "edge word"));
  }
  return groups;
}

// Known-zero half of a chain-start pair
std::vector<Group> chain_words(std::mt19937_64& rng, int count) {
  std::vector<Group> groups;
  for (int i = 0; i < count; i++) {
    int weight = 1 + i % 4;
    int in_low = int(rng() % uint64_t(weight + 1));
    std::vector<int> s = random_positions(rng, in_low, 0, cyb::kCwHalf);
    for (int p : random_positions(rng, weight - in_low, cyb::kCwHalf, cyb::kCwLen)) s.push_back(p);
    groups.push_back(make_group(word_synd(s), true, "chain-start word"));
    groups.push_back(make_group(word_synd(s), false, "same word, no chain start"));
  }
  return groups;
}

// Five-error words whose nearest correction over all 511 exponents falls on
// a shortened exponent, and five- and six-error words that miscorrect at
// valid positions
std::vector<Group> miscorrection_words(std::mt19937_64& rng, int want_shortened, int want_valid,
                                       bool& found_all) {
  NearestSearch search;
  std::vector<Group> groups;
  int shortened = 0;
  int valid = 0;
  for (int tries = 0; tries < 20000 && (shortened < want_shortened || valid < want_valid);
       tries++) {
    int weight = (tries % 4 == 3) ? 6 : 5;
    Synd s = word_synd(random_positions(rng, weight));
    std::vector<int> nearest = search.find(s);
    if (nearest.empty()) continue;
    bool touches_shortened = false;
    for (int e : nearest) touches_shortened |= e >= cyb::kCwLen;
    if (touches_shortened && weight == 5 && shortened < want_shortened) {
      groups.push_back(make_group(s, rng() & 1, "five errors, correction in shortened positions"));
      shortened++;
    } else if (!touches_shortened && valid < want_valid) {
      groups.push_back(make_group(s, rng() & 1, "miscorrection at valid positions"));
      valid++;
    }
  }
  std::printf("bch_lane_miscorrect: %d words steer into shortened positions, %d miscorrect\n",
              shortened, valid);
  found_all = shortened == want_shortened && valid == want_valid;
  return groups;
}

// Syndromes that no word of the shortened code gives
std::vector<Group> special_syndromes(std::mt19937_64& rng, int count) {
  std::vector<Group> groups;
  groups.push_back(make_group(Synd{1, 1, 1, 0}, false, "S1 = S3 = S5 = 1, S7 = 0"));
  groups.push_back(make_group(Synd{1, 1, 1, 0}, true, "S1 = S3 = S5 = 1, S7 = 0"));
  groups.push_back(make_group(Synd{0, 0, 0, 0}, false, "zero syndrome"));
  for (int i = 0; i < count; i++) {
    bool chain = rng() % 4 == 0;
    // uniform, and with S1 or S3 zero
    Synd r{gf(rng() % 512), gf(rng() % 512), gf(rng() % 512), gf(rng() % 512)};
    if (i % 5 == 1) r.s1 = 0;
    if (i % 5 == 2) r.s3 = 0;
    if (i % 5 == 3) r.s1 = r.s3 = 0;
    groups.push_back(make_group(r, chain, "random syndrome"));

    // one to four field elements, shortened exponents allowed
    std::array<gf, 4> roots{};
    int weight = 1 + i % 4;
    Synd e{0, 0, 0, 0};
    for (int k = 0; k < weight; k++) {
      gf x;
      do {
        x = random_element(rng);
      } while (std::find(roots.begin(), roots.begin() + k, x) != roots.begin() + k);
      roots[k] = x;
      e = e ^ element_synd(x);
    }
    groups.push_back(make_group(e, chain, "field elements of weight " + std::to_string(weight)));

    // locators with a repeated root
    gf a = random_element(rng);
    gf b = random_element(rng);
    gf c = random_element(rng);
    auto rep4 = symmetric({a, a, b, c});
    groups.push_back(make_group(newton_synd(rep4[0], rep4[1], rep4[2], rep4[3]), chain,
                                "locator (z+a)^2 (z+b) (z+c)"));
    auto rep3 = symmetric({a, a, b, 0});
    groups.push_back(
        make_group(newton_synd(rep3[0], rep3[1], rep3[2], 0), chain, "locator (z+a)^2 (z+b)"));

    // random locators of degree 4 and 3, mostly not splitting
    groups.push_back(make_group(newton_synd(gf(rng() % 512), gf(rng() % 512), gf(rng() % 512),
                                            random_element(rng)),
                                chain, "random locator of degree 4"));
    groups.push_back(make_group(
        newton_synd(gf(rng() % 512), gf(rng() % 512), random_element(rng), 0), chain,
        "random locator of degree 3"));

    // det = 0 with S1 != 0, so the degree 1 and 2 branch decides
    gf s1 = random_element(rng);
    gf s3 = gf(rng() % 512);
    gf s1_3 = cyb::gf_mul(s1, cyb::gf_mul(s1, s1));
    gf s5 = cyb::gf_mul(cyb::gf_inv(s1),
                        gf(cyb::gf_mul(s3, s3) ^ cyb::gf_mul(s1_3, s3) ^ cyb::gf_mul(s1_3, s1_3)));
    groups.push_back(make_group(Synd{s1, s3, s5, gf(rng() % 512)}, chain, "det = 0, random S7"));

    // S1 = S3 = 0: only the zero syndrome decodes
    groups.push_back(make_group(Synd{0, 0, gf(rng() % 512), gf(rng() % 512)}, chain, "S1 = S3 = 0"));
  }
  return groups;
}

// Real LRP syndromes through a lane with a pattern of weight 3
std::vector<Group> pattern_words(std::mt19937_64& rng, int lane_idx, int count) {
  std::vector<Group> groups;
  for (int i = 0; i < count; i++) {
    std::vector<int> lrp = random_positions(rng, kLrpNum);
    std::vector<int> errors = random_positions(rng, i % 7);
    // errors on some LRPs, so that the pattern can remove them
    for (int k = 0; k < kLrpNum; k++) {
      if (((cyb::kPattern[lane_idx] >> k) & 1) && rng() % 2 == 0) {
        auto at = std::find(errors.begin(), errors.end(), lrp[k]);
        if (at == errors.end()) {
          errors.push_back(lrp[k]);
        } else {
          errors.erase(at);
        }
      }
    }
    // Half of the groups have a random tp, so some are not this lane's
    int tp = (rng() % 2) ? cyb::kTpMax : 1 + int(rng() % cyb::kTpMax);
    Group g = make_group(word_synd(errors), rng() % 4 == 0, "word with LRPs", tp);
    for (int k = 0; k < kLrpNum; k++) g.lrp[k] = cyb::pos_synd(lrp[k]);
    groups.push_back(g);
  }
  return groups;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  int depth = lane_depth_arg();
  if (depth <= 0) {
    std::printf("FAIL bch_lane: no +depth+ argument\n");
    return 1;
  }
  std::mt19937_64 rng(kSeed);
  LaneBench bench(depth, argc, argv);

  bench.run("bch_lane_words", 0, random_words(rng, 21000), rng, 10);
  bench.run("bch_lane_edges", 0, edge_words(rng), rng, 0);
  bench.run("bch_lane_chain", 0, chain_words(rng, 2000), rng, 5);
  bool found_all = false;
  std::vector<Group> miscorrect = miscorrection_words(rng, 25, 25, found_all);
  bench.run("bch_lane_miscorrect", 0, miscorrect, rng, 0);
  if (!found_all) std::printf("FAIL bch_lane_miscorrect_search: too few words found\n");
  bench.run("bch_lane_special", 0, special_syndromes(rng, 3000), rng, 10);

  // Lane 13 flips LRPs 0, 1 and 2, lane 92 LRPs 5, 6 and 7
  bench.run("bch_lane_pattern13", 13, pattern_words(rng, 13, 3000), rng, 10);
  bench.run("bch_lane_pattern92", 92, pattern_words(rng, 92, 3000), rng, 10);

  bool pass = !bench.failed() && found_all;
  std::printf("%s bch_lane\n", pass ? "PASS" : "FAIL");
  return pass ? 0 : 1;
}
