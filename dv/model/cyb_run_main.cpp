// Post-FEC error count of an LLR stream run through the model at full rate

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "cyb_model.h"

using namespace cyb;

namespace {

constexpr int kBlockBits = kBlkRows * kBlkCols;
constexpr int kPackedBytes = kBlockBits / 8;

std::vector<int> parse_list(const char* text) {
  std::vector<int> values;
  const char* p = text;
  while (*p) {
    values.push_back(std::atoi(p));
    const char* comma = std::strchr(p, ',');
    if (comma == nullptr) break;
    p = comma + 1;
  }
  return values;
}

[[noreturn]] void usage(const char* message) {
  std::fprintf(stderr,
               "cyb_run: %s\n"
               "usage: cyb_run --blocks N --flush F [--tp 42,15,15] [--alpha 8,10,12]\n"
               "       [--beta 8,10,12] [--hard 3] [--lanes 93] [--lsoft 24] [--egap 2,2,2,2]\n"
               "       [--guard mark] [--guard-stages 3] [--mark 40] [--fresh 0] [--anchor-max 4]\n"
               "       [--subtract 1] [--exempt-own 1]\n"
               "       [--diagnose FILE]\n"
               "       < stream from gen_llr.py --stream\n",
               message);
  std::exit(2);
}

const char* const kPassNames[2 * kNumStages] = {"R1", "C1", "R2", "C2", "R3",
                                                "C3", "R4", "C4", "R5", "C5"};

// Follows every decision and every hard decode against the sent bits, and
// explains each wrong output bit. A miscorrection is a successful decode of a
// codeword holding more than four errors that flips at least one correct bit.
class Diagnosis : public Observer {
 public:
  explicit Diagnosis(FILE* out) : out_(out) {
    std::fprintf(out_, "block row col last wR4 wC4 wR5 wC5 miscorr flipped_by_miscorr stall "
                       "soft_wrong\n");
  }

  void sent(int64_t slot, const std::vector<uint8_t>& bits) {
    truth_[slot] = bits;
    last_[slot].assign(bits.size(), -1);
  }

  void decision_changed(int64_t slot, int row, int col, int pass) override {
    auto it = last_.find(slot);
    if (it != last_.end()) it->second[size_t(row) * kBlkCols + col] = int8_t(pass);
  }

  void soft_decoded(int stage, int64_t pair, int codeword, const SoftIn&,
                    const SoftOut& out) override {
    if (out.uncorrectable) return;
    uint8_t want[kCwLen];
    if (!expected(pair, codeword, want)) return;
    for (int p = 0; p < kCwLen; p++) {
      if (out.hd[p] != want[p]) {
        record(pair).soft_wrong[codeword] |= uint8_t(1u << stage);
        return;
      }
    }
  }

  void hard_decoded(int stage, int64_t pair, int codeword, const uint8_t dec[kCwLen],
                    const HardOut& out, bool refused) override {
    uint8_t want[kCwLen];
    if (!expected(pair, codeword, want)) return;
    const int hard = stage - kNumSoft;
    int weight = 0;
    for (int p = 0; p < kCwLen; p++) weight += dec[p] != want[p];
    bool wrong_flip = false;
    for (int e = 0; e < out.count && !out.uncorrectable; e++) {
      wrong_flip |= dec[out.pos[e]] == want[out.pos[e]];
    }
    PairRecord& r = record(pair);
    r.weight[hard][codeword] = int16_t(weight);
    const bool corrects = !out.uncorrectable && out.count > 0;
    const bool miscorrects = corrects && weight > kBchT && wrong_flip;
    if (miscorrects && !refused) r.miscorr[hard][codeword] = 1;
    long long* tally = stats_[hard];
    if (corrects && !refused) tally[miscorrects ? 0 : 1]++;
    if (refused) tally[miscorrects ? 2 : 3]++;
  }

  // one line per wrong payload bit of block `slot`
  void explain(int64_t slot, const std::vector<uint8_t>& got, const std::vector<uint8_t>& want) {
    const PairRecord& rows = record(slot);
    const PairRecord& cols = record(slot + 1);
    const std::vector<int8_t>& last = last_[slot];
    for (int r = 0; r < kBlkRows; r++) {
      for (int c = 0; c < kPayloadCols; c++) {
        size_t i = size_t(r) * kPayloadCols + c;
        if (got[i] == want[i]) continue;
        const int pass = last[size_t(r) * kBlkCols + c];
        std::string miscorr;
        bool flipped = false;
        for (int h = 0; h < kNumHard; h++) {
          const int stage = kNumSoft + h;
          if (rows.miscorr[h][r]) {
            append(miscorr, kPassNames[2 * stage]);
            flipped |= pass == 2 * stage;
          }
          if (cols.miscorr[h][c]) {
            append(miscorr, kPassNames[2 * stage + 1]);
            flipped |= pass == 2 * stage + 1;
          }
        }
        std::string soft;
        for (int s = 0; s < kNumSoft; s++) {
          if ((rows.soft_wrong[r] >> s) & 1) append(soft, kPassNames[2 * s]);
          if ((cols.soft_wrong[c] >> s) & 1) append(soft, kPassNames[2 * s + 1]);
        }
        const bool stall = rows.weight[1][r] > kBchT && cols.weight[1][c] > kBchT;
        std::fprintf(out_, "%lld %d %d %s %d %d %d %d %s %d %d %s\n", (long long)slot, r, c,
                     pass < 0 ? "none" : kPassNames[pass], rows.weight[0][r], cols.weight[0][c],
                     rows.weight[1][r], cols.weight[1][c], miscorr.empty() ? "-" : miscorr.c_str(),
                     flipped ? 1 : 0, stall ? 1 : 0, soft.empty() ? "-" : soft.c_str());
      }
    }
  }

  void retire(int64_t slot) {
    pairs_.erase(slot);
    last_.erase(slot);
    truth_.erase(slot - 1);
  }

  // hard-stage decode tallies: miscorrections, good corrections, refused bad, refused good
  void print_stats() const {
    for (int h = 0; h < kNumHard; h++) {
      std::printf(" miscorr%d=%lld goodcorr%d=%lld refused_bad%d=%lld refused_good%d=%lld", h + 4,
                  stats_[h][0], h + 4, stats_[h][1], h + 4, stats_[h][2], h + 4, stats_[h][3]);
    }
  }

 private:
  static void append(std::string& list, const char* name) {
    if (!list.empty()) list += ",";
    list += name;
  }

  struct PairRecord {
    int16_t weight[kNumHard][kCwHalf] = {};  // -1 where not decoded
    uint8_t miscorr[kNumHard][kCwHalf] = {};
    uint8_t soft_wrong[kCwHalf] = {};
    PairRecord() {
      for (auto& w : weight) std::fill(w, w + kCwHalf, int16_t(-1));
    }
  };

  PairRecord& record(int64_t pair) { return pairs_[pair]; }

  // the sent codeword of pair `pair`; the first pair's predecessor is zero
  bool expected(int64_t pair, int codeword, uint8_t want[kCwLen]) const {
    auto newer = truth_.find(pair);
    auto older = truth_.find(pair - 1);
    if (newer == truth_.end() || (pair > 0 && older == truth_.end())) return false;
    for (int p = 0; p < kCwHalf; p++) {
      want[p] = pair > 0 ? older->second[size_t(p) * kBlkCols + codeword] : 0;
      want[kCwHalf + p] = newer->second[size_t(codeword) * kBlkCols + p];
    }
    return true;
  }

  FILE* out_;
  std::map<int64_t, std::vector<uint8_t>> truth_;
  std::map<int64_t, std::vector<int8_t>> last_;
  std::map<int64_t, PairRecord> pairs_;
  long long stats_[kNumHard][4] = {};
};

class Runner {
 public:
  Runner(int lanes, const Schedule& schedule, const Variant& variant)
      : model_(lanes, schedule, variant) {
    PinsIn in;
    in.rst_n = false;
    in.preset_n = false;
    for (int i = 0; i < 4; i++) model_.step(in);
    in.rst_n = true;
    in.preset_n = true;
    for (int i = 0; i < 2; i++) model_.step(in);
  }

  void write(uint32_t addr, uint32_t data) {
    PinsIn in;
    in.psel = true;
    in.pwrite = true;
    in.paddr = addr;
    in.pwdata = data;
    step(in);
    in.penable = true;
    PinsOut out = step(in);
    if (out.pslverr) {
      std::fprintf(stderr, "cyb_run: write of 0x%x to 0x%03x refused\n", data, addr);
      std::exit(2);
    }
  }

  void send(const std::vector<int8_t>& llr) {
    for (int g = 0; g < kNumGroups; g++) {
      PinsIn in;
      in.in_valid = true;
      in.in_block_start = g == 0;
      std::memcpy(in.in_llr, &llr[size_t(g) * kGroupRows * kBlkCols], sizeof(in.in_llr));
      step(in);
    }
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) step(PinsIn());
  }

  PinsOut step(const PinsIn& in) {
    PinsOut out = model_.step(in);
    if (out.out_valid) {
      if (out.out_block_start) {
        received_.emplace_back(size_t(kBlkRows) * kPayloadCols, 0);
      }
      std::vector<uint8_t>& block = received_.back();
      for (int r = 0; r < kGroupRows; r++) {
        std::memcpy(&block[size_t(out.out_group * kGroupRows + r) * kPayloadCols], out.out_data[r],
                    kPayloadCols);
      }
    }
    if (out.status_valid) statuses_.push_back(out.status);
    return out;
  }

  std::deque<std::vector<uint8_t>>& received() { return received_; }
  std::deque<Status>& statuses() { return statuses_; }
  Model& model() { return model_; }

 private:
  Model model_;
  std::deque<std::vector<uint8_t>> received_;
  std::deque<Status> statuses_;
};

}  // namespace

int main(int argc, char** argv) {
  int blocks = -1;
  int flush = -1;
  int lanes = kTpMax;
  std::vector<int> tp = {kTpDefault[0], kTpDefault[1], kTpDefault[2]};
  std::vector<int> alpha = {kAlphaDefault[0], kAlphaDefault[1], kAlphaDefault[2]};
  std::vector<int> beta = {kBetaDefault[0], kBetaDefault[1], kBetaDefault[2]};
  int hard = int(kHardDefault);
  Schedule schedule;
  Variant variant;
  std::string diagnose;

  for (int i = 1; i < argc; i++) {
    std::string option = argv[i];
    if (i + 1 >= argc) usage("option without value");
    const char* value = argv[++i];
    if (option == "--blocks") {
      blocks = std::atoi(value);
    } else if (option == "--flush") {
      flush = std::atoi(value);
    } else if (option == "--lanes") {
      lanes = std::atoi(value);
    } else if (option == "--tp") {
      tp = parse_list(value);
    } else if (option == "--alpha") {
      alpha = parse_list(value);
    } else if (option == "--beta") {
      beta = parse_list(value);
    } else if (option == "--hard") {
      hard = std::atoi(value);
    } else if (option == "--lsoft") {
      schedule.l_soft = std::atoi(value);
    } else if (option == "--egap") {
      std::vector<int> gaps = parse_list(value);
      if (gaps.size() != kNumStages - 1) usage("--egap needs four values");
      for (int s = 0; s < kNumStages - 1; s++) schedule.e_gap[s] = gaps[s];
    } else if (option == "--guard") {
      std::string guard = value;
      if (guard != "mark" && guard != "none") usage("--guard takes none or mark");
      variant.mark = guard == "mark";
    } else if (option == "--guard-stages") {
      variant.mark_stages = unsigned(std::atoi(value));
    } else if (option == "--mark") {
      variant.mark_threshold = std::atoi(value);
    } else if (option == "--anchor-max") {
      variant.anchor_max = std::atoi(value);
    } else if (option == "--fresh") {
      variant.fresh_only = std::atoi(value) != 0;
    } else if (option == "--subtract") {
      variant.subtract_input = std::atoi(value) != 0;
    } else if (option == "--exempt-own") {
      variant.exempt_own = std::atoi(value) != 0;
    } else if (option == "--diagnose") {
      diagnose = value;
    } else {
      usage(("unknown option " + option).c_str());
    }
  }
  if (blocks < 1) usage("--blocks is required");
  if (flush < schedule.flush_blocks()) usage("--flush is below the schedule's flush blocks");
  if (tp.size() != kNumSoft || alpha.size() != kNumSoft || beta.size() != kNumSoft) {
    usage("--tp, --alpha and --beta take three values");
  }

  Runner runner(lanes, schedule, variant);
  FILE* diagnosis_file = nullptr;
  std::unique_ptr<Diagnosis> diagnosis;
  if (!diagnose.empty()) {
    diagnosis_file = std::fopen(diagnose.c_str(), "w");
    if (diagnosis_file == nullptr) usage(("cannot write " + diagnose).c_str());
    diagnosis = std::make_unique<Diagnosis>(diagnosis_file);
    runner.model().set_observer(diagnosis.get());
  }
  for (int s = 0; s < kNumSoft; s++) {
    runner.write(kRegSoft1 + 4 * s, uint32_t(tp[s]) | uint32_t(alpha[s]) << 8 | uint32_t(beta[s]) << 16);
  }
  runner.write(kRegHard, uint32_t(hard));
  runner.write(kRegCommit, 1);

  std::vector<uint8_t> packed(kPackedBytes);
  std::vector<int8_t> llr(kBlockBits);
  std::deque<std::vector<uint8_t>> sent;  // payload bits awaiting their output
  long long post_errors = 0;
  long long pre_errors = 0;
  long long error_blocks = 0;
  long long max_block_errors = 0;
  long long uncorr[kNumStages] = {};
  int checked = 0;
  auto started = std::chrono::steady_clock::now();

  auto compare_ready = [&]() {
    while (!runner.statuses().empty()) {
      const Status& status = runner.statuses().front();
      if (checked < blocks) {
        const std::vector<uint8_t>& got = runner.received().front();
        const std::vector<uint8_t>& want = sent.front();
        long long errors = 0;
        for (size_t i = 0; i < got.size(); i++) errors += got[i] != want[i];
        post_errors += errors;
        error_blocks += errors > 0;
        if (errors > max_block_errors) max_block_errors = errors;
        for (int s = 0; s < kNumStages; s++) uncorr[s] += status.uncorr[s];
        if (diagnosis != nullptr && errors > 0) diagnosis->explain(checked, got, want);
      }
      if (diagnosis != nullptr) diagnosis->retire(checked);
      checked++;
      runner.statuses().pop_front();
      runner.received().pop_front();
      sent.pop_front();
    }
  };

  for (int n = 0; n < blocks + flush; n++) {
    if (std::fread(packed.data(), 1, packed.size(), stdin) != packed.size() ||
        std::fread(llr.data(), 1, llr.size(), stdin) != llr.size()) {
      std::fprintf(stderr, "cyb_run: stream ended at block %d\n", n);
      return 2;
    }
    std::vector<uint8_t> payload(size_t(kBlkRows) * kPayloadCols);
    std::vector<uint8_t> bits(kBlockBits);
    for (int r = 0; r < kBlkRows; r++) {
      for (int c = 0; c < kBlkCols; c++) {
        int i = r * kBlkCols + c;
        uint8_t bit = (packed[i / 8] >> (7 - i % 8)) & 1;
        bits[i] = bit;
        if (c < kPayloadCols) {
          payload[size_t(r) * kPayloadCols + c] = bit;
          if (n < blocks) pre_errors += (llr[i] < 0) != (bit == 1);
        }
      }
    }
    sent.push_back(std::move(payload));
    if (diagnosis != nullptr) diagnosis->sent(n, bits);
    runner.send(llr);
    compare_ready();
  }
  runner.idle(kRIn + kROut + 1);
  compare_ready();

  double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  if (checked < blocks) {
    std::fprintf(stderr, "cyb_run: only %d of %d blocks left the model\n", checked, blocks);
    return 1;
  }
  std::printf("blocks=%d payload_bits=%lld pre_errors=%lld post_errors=%lld error_blocks=%lld "
              "max_block_errors=%lld",
              blocks, (long long)blocks * kBlkRows * kPayloadCols, pre_errors, post_errors,
              error_blocks, max_block_errors);
  for (int s = 0; s < kNumStages; s++) std::printf(" uncorr%d=%lld", s + 1, uncorr[s]);
  if (diagnosis != nullptr) {
    diagnosis->print_stats();
    std::fclose(diagnosis_file);
  }
  std::printf(" seconds=%.1f\n", seconds);
  return 0;
}
