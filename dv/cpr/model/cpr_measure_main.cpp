// Runs a channel folder through the model and measures its errors

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

#include "cpr_arith.h"
#include "cpr_model.h"

using namespace cpr;

namespace {

constexpr int kRingCycles = 64;

[[noreturn]] void die(const std::string& what) {
  std::fprintf(stderr, "cpr_measure: %s\n", what.c_str());
  std::exit(2);
}

// a number from the channel header, found by its key
double header_value(const std::string& text, const std::string& key) {
  const std::string quoted = "\"" + key + "\":";
  const size_t at = text.find(quoted);
  if (at == std::string::npos) die("no " + key + " in channel.json");
  return std::strtod(text.c_str() + at + quoted.size(), nullptr);
}

// Gray bits of one decided component: -48, -16, 16, 48 give 00, 01, 11, 10
int gray(double v) {
  static const int kGray[4] = {0, 1, 3, 2};
  return kGray[(v >= -kThreshold) + (v >= 0) + (v >= kThreshold)];
}

int bit_errors(double i, double q, Sym sent) {
  const int diff_i = gray(i) ^ gray(sent.i);
  const int diff_q = gray(q) ^ gray(sent.q);
  return (diff_i & 1) + (diff_i >> 1) + (diff_q & 1) + (diff_q >> 1);
}

struct Input {
  std::ifstream rx, tx, fc, start, phase;
  bool has_phase = false;
};

struct Held {
  Sym rx[kPols][kLanes];
  Sym tx[kPols][kLanes];
  float phase[kPols][kLanes];
  int32_t fc = -1;
};

struct JumpTally {
  int64_t errors = 0;
  bool corrected = true;
};

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2)
    die("usage: cpr_measure CHANNEL_DIR [--warmup CYCLES] [--measure CYCLES] [--k K] [--v V] "
        "[--t T]");
  const std::string dir = argv[1];
  int64_t warmup = 256;
  int64_t measure = -1;
  uint32_t half = 2;
  uint32_t votes = 4;
  uint32_t threshold = 3;
  for (int a = 2; a + 1 < argc; a += 2) {
    if (!std::strcmp(argv[a], "--warmup"))
      warmup = std::atoll(argv[a + 1]);
    else if (!std::strcmp(argv[a], "--measure"))
      measure = std::atoll(argv[a + 1]);
    else if (!std::strcmp(argv[a], "--k"))
      half = static_cast<uint32_t>(std::atoi(argv[a + 1]));
    else if (!std::strcmp(argv[a], "--v"))
      votes = static_cast<uint32_t>(std::atoi(argv[a + 1]));
    else if (!std::strcmp(argv[a], "--t"))
      threshold = static_cast<uint32_t>(std::atoi(argv[a + 1]));
    else
      die(std::string("unknown option ") + argv[a]);
  }

  std::ifstream header_file(dir + "/channel.json");
  if (!header_file) die("cannot read " + dir + "/channel.json");
  std::stringstream header_text;
  header_text << header_file.rdbuf();
  const std::string header = header_text.str();
  const int64_t cycles = static_cast<int64_t>(header_value(header, "cycles"));
  const int period = static_cast<int>(header_value(header, "pilot_period"));
  if (measure < 0) measure = cycles - warmup - kLatTicks - 2;
  if (warmup + measure + kLatTicks + 2 > cycles) die("the channel is too short for the window");

  Input input;
  input.rx.open(dir + "/rx.bin", std::ios::binary);
  input.tx.open(dir + "/tx.bin", std::ios::binary);
  input.fc.open(dir + "/fc.bin", std::ios::binary);
  input.start.open(dir + "/start.bin", std::ios::binary);
  input.phase.open(dir + "/phase.bin", std::ios::binary);
  input.has_phase = static_cast<bool>(input.phase);
  if (!input.rx || !input.tx || !input.fc || !input.start) die("missing channel files in " + dir);
  if (!input.has_phase) die("the measurements need phase.bin (cpr_channel.py --phase)");

  // phase steps, each with its window from 10 pilot periods before it to 10
  // before the next, per polarization
  std::vector<int64_t> jumps;
  {
    std::ifstream list(dir + "/jumps.txt");
    int64_t pos;
    double angle;
    while (list >> pos >> angle) jumps.push_back(pos);
  }
  std::vector<JumpTally> tally[kPols] = {std::vector<JumpTally>(jumps.size()),
                                        std::vector<JumpTally>(jumps.size())};
  const int64_t lead = 10 * static_cast<int64_t>(period);

  Model model;
  PinsIn in;
  in.rst_n = false;
  in.preset_n = false;
  for (int n = 0; n < 3; ++n) {
    model.outputs(in);
    model.step(in);
  }
  in.rst_n = true;
  in.preset_n = true;
  auto write = [&](uint32_t addr, uint32_t value) {
    in.psel = true;
    in.pwrite = true;
    in.paddr = addr;
    in.pwdata = value;
    for (int phase = 0; phase < 2; ++phase) {
      in.penable = phase == 1;
      if (model.outputs(in).pslverr) die("register write refused at " + std::to_string(addr));
      model.step(in);
    }
    in.psel = false;
    in.penable = false;
    in.pwrite = false;
  };

  // the channel's pilots and frames, and K, V and T (2, 4 and 3 unless given)
  for (int n = 0; n < 2; ++n) {
    model.outputs(in);
    model.step(in);
  }
  const uint32_t psel = static_cast<uint32_t>(header_value(header, "psel"));
  write(0x010, (half & 3) | psel << 4 | (votes & 15) << 8 | (threshold & 15) << 12);
  write(0x014, static_cast<uint32_t>(header_value(header, "frame")));
  write(0x018, static_cast<uint32_t>(header_value(header, "seed_x")));
  write(0x01C, static_cast<uint32_t>(header_value(header, "seed_y")));
  write(0x024, 1);

  static Held ring[kRingCycles];
  int64_t fed = 0;
  int64_t data = 0;
  int64_t bits_out = 0;
  int64_t bits_ideal = 0;
  int64_t quarter[kPols] = {0, 0};
  int64_t quarter_warmup = 0;
  int64_t quarter_before_jumps = 0;
  const int64_t first = warmup;
  const int64_t last = warmup + measure;  // exclusive
  bool done = false;

  while (!done) {
    // next input cycle, when the block is ready for it
    const PinsOut out = model.outputs(in);
    if (out.ready && fed < cycles) {
      Held& held = ring[fed % kRingCycles];
      int8_t raw[kPols * kLanes * 2];
      int8_t start = 0;
      input.rx.read(reinterpret_cast<char*>(raw), sizeof raw);
      for (int p = 0; p < kPols; ++p)
        for (int l = 0; l < kLanes; ++l) {
          held.rx[p][l] = Sym{raw[(p * kLanes + l) * 2], raw[(p * kLanes + l) * 2 + 1]};
          in.in_sym[p][l] = held.rx[p][l];
        }
      input.tx.read(reinterpret_cast<char*>(raw), sizeof raw);
      for (int p = 0; p < kPols; ++p)
        for (int l = 0; l < kLanes; ++l)
          held.tx[p][l] = Sym{raw[(p * kLanes + l) * 2], raw[(p * kLanes + l) * 2 + 1]};
      input.fc.read(reinterpret_cast<char*>(&held.fc), sizeof held.fc);
      input.start.read(reinterpret_cast<char*>(&start), 1);
      input.phase.read(reinterpret_cast<char*>(held.phase), sizeof held.phase);
      if (!input.rx || !input.tx || !input.fc || !input.start || !input.phase)
        die("channel files end early");
      in.in_valid = true;
      in.in_frame_start = start != 0;
      ++fed;
    } else {
      in.in_valid = false;
      in.in_frame_start = false;
    }

    if (out.out_valid) {
      const Model::Probe probe = model.probe();
      const int64_t n = static_cast<int64_t>(probe.out_cycle);
      if (n + 1 >= last) done = true;
      const Held& held = ring[n % kRingCycles];
      for (int l = 0; l < kLanes; ++l) {
        const int64_t pos = n * kLanes + l;
        const int64_t k = static_cast<int64_t>(held.fc) * kLanes + l;
        if (held.fc >= 0 && k % period == 0) continue;
        for (int p = 0; p < kPols; ++p) {
          // quarter-turn error of the noise-free output
          const double applied = (probe.out_phase[p][l] - kPhaseMid) * M_PI / 32;
          const double residual = held.phase[p][l] - applied;
          const long turns = std::lround(residual / (M_PI / 2));
          const bool wrong = ((turns % 4) + 4) % 4 != 0;
          if (n < first) {
            quarter_warmup += wrong;
            continue;
          }
          if (n >= last) continue;

          ++data;
          const Sym y = out.out_sym[p][l];
          bits_out += bit_errors(y.i, y.q, held.tx[p][l]);
          const double c = std::cos(held.phase[p][l]);
          const double s = std::sin(held.phase[p][l]);
          const Sym x = held.rx[p][l];
          const double ideal_i = x.i * c + x.q * s;
          const double ideal_q = x.q * c - x.i * s;
          bits_ideal += bit_errors(ideal_i, ideal_q, held.tx[p][l]);
          if (!wrong) continue;
          ++quarter[p];
          if (jumps.empty()) continue;
          const size_t window =
              std::upper_bound(jumps.begin(), jumps.end(), pos + lead) - jumps.begin();
          if (window == 0) {
            ++quarter_before_jumps;
            continue;
          }
          JumpTally& jump = tally[p][window - 1];
          ++jump.errors;
          if (pos >= jumps[window - 1] + lead) jump.corrected = false;
        }
      }
    }
    model.step(in);
  }

  // counters over APB
  in.in_valid = false;
  auto read = [&](uint32_t addr) {
    in.psel = true;
    in.penable = false;
    in.paddr = addr;
    model.outputs(in);
    model.step(in);
    in.penable = true;
    const uint32_t value = model.outputs(in).prdata;
    model.step(in);
    in.psel = false;
    in.penable = false;
    return value;
  };
  for (int n = 0; n < 4; ++n) {
    model.outputs(in);
    model.step(in);
  }
  static const char* kCounters[13] = {"slip_x",  "slip_y",  "acq_x",   "acq_y",  "loss_x",
                                      "loss_y",  "pilot_x", "pilot_y", "mism_x", "mism_y",
                                      "frames",  "missing", "unexpected"};
  for (int i = 0; i < 13; ++i) {
    const uint64_t lo = read(0x100 + 8 * i);
    const uint64_t hi = read(0x104 + 8 * i);
    std::printf("count_%s %llu\n", kCounters[i], static_cast<unsigned long long>(hi << 32 | lo));
  }

  const Model::Probe probe = model.probe();
  std::printf("cycles %lld\n", static_cast<long long>(cycles));
  std::printf("warmup_cycles %lld\n", static_cast<long long>(warmup));
  std::printf("measured_cycles %lld\n", static_cast<long long>(measure));
  std::printf("measured_symbols_per_pol %lld\n", static_cast<long long>(measure * kLanes));
  std::printf("data_symbols %lld\n", static_cast<long long>(data));
  std::printf("bit_errors %lld\n", static_cast<long long>(bits_out));
  std::printf("bit_errors_ideal %lld\n", static_cast<long long>(bits_ideal));
  std::printf("quarter_x %lld\n", static_cast<long long>(quarter[0]));
  std::printf("quarter_y %lld\n", static_cast<long long>(quarter[1]));
  std::printf("quarter_warmup %lld\n", static_cast<long long>(quarter_warmup));
  std::printf("events_x %llu\n", static_cast<unsigned long long>(probe.events[0]));
  std::printf("events_y %llu\n", static_cast<unsigned long long>(probe.events[1]));
  if (!jumps.empty()) {
    int64_t worst = 0;
    int64_t uncorrected = 0;
    int64_t over = 0;
    for (const auto& pol : tally)
      for (const JumpTally& jump : pol) {
        worst = std::max(worst, jump.errors);
        uncorrected += !jump.corrected;
        over += jump.errors > period;
      }
    std::printf("jumps %zu\n", jumps.size());
    std::printf("jump_worst_errors %lld\n", static_cast<long long>(worst));
    std::printf("jump_uncorrected %lld\n", static_cast<long long>(uncorrected));
    std::printf("jump_over_p %lld\n", static_cast<long long>(over));
    std::printf("quarter_before_jumps %lld\n", static_cast<long long>(quarter_before_jumps));
  }
  return 0;
}
