// Post-FEC error count of an LLR stream run through the model at full rate

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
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
               "       < stream from gen_llr.py --stream\n",
               message);
  std::exit(2);
}

class Runner {
 public:
  Runner(int lanes, const Schedule& schedule) : model_(lanes, schedule) {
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
  int hard = 3;
  Schedule schedule;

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
    } else {
      usage(("unknown option " + option).c_str());
    }
  }
  if (blocks < 1) usage("--blocks is required");
  if (flush < schedule.flush_blocks()) usage("--flush is below the schedule's flush blocks");
  if (tp.size() != kNumSoft || alpha.size() != kNumSoft || beta.size() != kNumSoft) {
    usage("--tp, --alpha and --beta take three values");
  }

  Runner runner(lanes, schedule);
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
      }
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
    for (int r = 0; r < kBlkRows; r++) {
      for (int c = 0; c < kBlkCols; c++) {
        int i = r * kBlkCols + c;
        uint8_t bit = (packed[i / 8] >> (7 - i % 8)) & 1;
        if (c < kPayloadCols) {
          payload[size_t(r) * kPayloadCols + c] = bit;
          if (n < blocks) pre_errors += (llr[i] < 0) != (bit == 1);
        }
      }
    }
    sent.push_back(std::move(payload));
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
  std::printf(" seconds=%.1f\n", seconds);
  return 0;
}
