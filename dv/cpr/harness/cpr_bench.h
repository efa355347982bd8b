// Bench that drives cyb_cpr and the model with the same pins and compares them

#ifndef CPR_BENCH_H
#define CPR_BENCH_H

#include <array>
#include <bitset>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "cpr_apb.h"
#include "cpr_channel.h"
#include "cpr_dut.h"
#include "cpr_model.h"

namespace cpr {
namespace top {

constexpr int kLatTicks = cpr::kLatTicks;
constexpr int kDetTicks = cpr::kDetTicks;
constexpr int kFullRateLatency = kLatTicks + 2;
constexpr int kBackLimit = 16;

struct TestFailure : std::runtime_error {
  explicit TestFailure(const std::string& what) : std::runtime_error(what) {}
};

[[noreturn]] void fail(const std::string& message);
void require(bool condition, const std::string& message);
std::string hex(uint64_t value);

struct BenchOptions {
  uint64_t seed = 1;
  bool random_init = false;
  bool idle_noise = true;  // random pins in cycles without a transfer
  ChannelConfig channel;
};

// one output cycle, checked against what was sent
struct OutCycle {
  uint64_t cycle = 0;
  uint64_t segment = 0;        // datapath resets before it
  uint64_t tick = 0;           // input tick since the datapath reset
  uint64_t in_cycle = 0;       // clock cycle in which that tick was taken
  int64_t channel_index = -1;  // the channel cycle it carries
  int64_t frame = -1;          // channel frame and fc
  int frame_cycle = 0;
  bool sent_frame_start = false;
  bool known = false;
  bool frame_start = false;  // pins
  std::array<bool, kPols> slip{};
  std::array<bool, kPols> lock{};
  std::bitset<kLanes> pilot;
  std::array<std::bitset<kLanes>, kPols> turned;  // data lanes a quarter turn off the sent point
  std::array<bool, kPols> bypassed{};             // the output equals the input pins
  std::array<bool, kPols> zero{};                 // every output symbol is (0, 0)
  std::array<bool, kPols> most_negative{};        // some component is -128
  int turned_count(int pol) const { return int(turned[size_t(pol)].count()); }
};

class Bench {
 public:
  explicit Bench(const BenchOptions& options);
  ~Bench();

  const BenchOptions& options() const { return options_; }
  Channel& channel() { return channel_; }
  ApbDriver& apb() { return apb_; }
  Rng& rng() { return rng_; }
  Model& model() { return *model_; }
  uint64_t now() const { return cycle_; }
  static uint64_t total_cycles() { return total_cycles_; }

  // resets, as pins for the cycles to come
  void set_rst_n(bool value) { rst_n_ = value; }
  void set_preset_n(bool value) { preset_n_ = value; }
  bool datapath_in_reset(uint64_t ahead = 0) const;
  bool apb_in_reset(uint64_t ahead = 0) const;

  // input of channel cycles in order, with random gaps or held off
  void set_gaps(double chance, int longest) {
    gap_chance_ = chance;
    gap_longest_ = longest;
  }
  void hold_input(bool hold) {
    hold_ = hold;
    if (hold) offer_plan_.clear();
  }
  // whether cycle now + ahead (0 or 1) takes a channel cycle, and which. The
  // channel makes every cycle that these two cycles can take.
  bool will_take(int ahead, const SentCycle** taken = nullptr);

  // one clock cycle
  void cycle();
  void run(uint64_t cycles);
  void run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  void run_ticks(uint64_t ticks, uint64_t limit = 0);
  // both resets for a few cycles, then wait for ready_o and pready_o
  void reset_all(int cycles = 4);
  // keeps the input going until every tick taken so far has left
  void flush();

  // APB, blocking
  uint32_t read_reg(uint32_t addr, bool* slverr = nullptr);
  bool write_reg(uint32_t addr, uint32_t data, uint8_t strb = 0xF);  // returns pslverr
  uint64_t read_counter(int counter);
  void wait_apb();
  // shadow writes and a COMMIT, queued
  ApbXferPtr push_settings(const Settings& settings, bool commit = true);
  uint16_t epoch() const { return epoch_; }

  // observations
  const std::vector<OutCycle>& outputs() const { return outputs_; }
  const PinsIn& last_in() const { return last_in_; }
  const PinsOut& last_out() const { return last_out_; }
  bool last_taken() const { return last_taken_; }
  const SentCycle& last_sent() const { return last_sent_; }
  uint64_t ticks() const { return ticks_; }  // since the datapath reset
  uint64_t total_ticks() const { return total_ticks_; }
  uint64_t last_tick_cycle() const { return last_tick_cycle_; }
  uint64_t latency_min() const { return latency_min_; }
  uint64_t latency_max() const { return latency_max_; }
  uint64_t outputs_since_reset() const { return outputs_since_reset_; }
  uint64_t segment() const { return segment_; }
  int64_t pending_outputs() const { return int64_t(in_flight_.size()); }

  // called at the start of every cycle, before its pins are set, and after its edge
  void on_before(std::function<void(Bench&)> hook) { before_.push_back(std::move(hook)); }
  void on_after(std::function<void(Bench&)> hook) { after_.push_back(std::move(hook)); }

  std::string where() const;

 private:
  struct InFlight {
    uint64_t tick;
    uint64_t cycle;
    SentCycle sent;
  };
  struct Due {
    uint64_t cycle;
    InFlight entry;
  };

  bool offer_valid(size_t ahead);
  void fill_junk(PinsIn& in);
  void compare(const PinsIn& in, const PinsOut& expected, const PinsOut& got);
  void check_rules(const PinsIn& in, const PinsOut& got);
  void record_output(const PinsOut& got, const InFlight& entry);

  BenchOptions options_;
  std::vector<std::function<void(Bench&)>> before_;
  std::vector<std::function<void(Bench&)>> after_;
  std::unique_ptr<Dut> dut_;
  std::unique_ptr<Model> model_;
  Channel channel_;
  ApbDriver apb_;
  Rng rng_;
  Rng gap_rng_;

  uint64_t cycle_ = 0;
  bool rst_n_ = false;
  bool preset_n_ = false;
  std::deque<bool> rst_history_;  // front is the previous cycle
  std::deque<bool> preset_history_;
  bool datapath_known_ = false;
  bool apb_known_ = false;
  bool assertions_on_ = false;
  uint16_t epoch_ = 0;
  static uint64_t total_cycles_;

  double gap_chance_ = 0.0;
  int gap_longest_ = 1;
  int gap_left_ = 0;
  bool hold_ = false;
  std::deque<bool> offer_plan_;

  PinsIn last_in_;
  PinsOut last_out_;
  bool last_taken_ = false;
  SentCycle last_sent_;
  uint64_t ticks_ = 0;
  uint64_t total_ticks_ = 0;
  uint64_t last_tick_cycle_ = 0;
  uint64_t last_progress_ = 0;
  std::deque<InFlight> in_flight_;
  std::deque<Due> due_;
  std::vector<OutCycle> outputs_;
  uint64_t outputs_since_reset_ = 0;
  uint64_t segment_ = 0;
  bool was_in_reset_ = false;
  uint64_t latency_min_ = ~0ull;
  uint64_t latency_max_ = 0;
};

}  // namespace top
}  // namespace cpr

#endif
