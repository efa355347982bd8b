// Cycle-level bench: drives cyb_sdfec and the reference model with the same pins

#ifndef TOP_BENCH_H
#define TOP_BENCH_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "cyb_model.h"
#include "top_apb.h"
#include "top_dut.h"
#include "top_stim.h"
#include "top_track.h"

class VerilatedContext;

namespace top {

struct TestFailure : std::runtime_error {
  explicit TestFailure(const std::string& what) : std::runtime_error(what) {}
};

[[noreturn]] void fail(const std::string& message);
void require(bool condition, const std::string& message);
std::string hex(uint64_t value);

struct Offer {
  bool valid = false;
  Beat beat;
};

// upstream framer: beats in order, idle cycles and random gaps between them
class Source {
 public:
  explicit Source(uint64_t seed) : rng_(seed) {}
  void push_block(const TxBlockPtr& block, bool block_start = true);
  void push_beat(const Beat& beat);
  void push_idle(int cycles);
  void set_gaps(double probability, int longest) {
    gap_probability_ = probability;
    gap_longest_ = longest;
  }
  const Offer& peek(size_t ahead);
  void pop() { plan_.pop_front(); }
  bool drained() const { return items_.empty() && plan_empty(); }
  size_t queued_beats() const;

 private:
  struct Item {
    bool idle;
    Beat beat;
  };
  bool plan_empty() const;
  Rng rng_;
  std::deque<Item> items_;
  std::deque<Offer> plan_;
  double gap_probability_ = 0.0;
  int gap_longest_ = 1;
  int gap_left_ = 0;
};

struct BenchOptions {
  int tp_lanes = 4;
  uint64_t seed = 1;
  bool idle_noise = true;  // random rows and strobes in idle cycles
  bool check_timing = true;
  double ber = 1e-2;
  double llr_scale = 8.0;
  bool clean = false;  // noise-free LLRs of clean_magnitude
  int clean_magnitude = 20;
  bool random_init = false;  // random two-state initial state, seeded
  bool valid_in_reset = false;  // junk rows with in_valid_i high while ready_o is low
};

struct RxBlock {
  Slot slot;
  int64_t slot_index = -1;
  std::vector<uint8_t> data;  // 216 x 180
  cyb::Status status;
  uint64_t start_cycle = 0;
  uint64_t status_cycle = 0;
  int payload_errors() const;  // against the sent payload, -1 when unknown
};

class Bench {
 public:
  explicit Bench(const BenchOptions& options);
  ~Bench();

  const BenchOptions& options() const { return options_; }
  Source& source() { return source_; }
  ApbDriver& apb() { return apb_; }
  Encoder& encoder() { return encoder_; }
  Rng& rng() { return rng_; }
  Tracker& tracker() { return tracker_; }
  cyb::Model& model() { return *model_; }
  uint64_t now() const { return cycle_; }

  void set_rst_n(bool value) { rst_n_ = value; }
  void set_preset_n(bool value) { preset_n_ = value; }
  bool datapath_in_reset() const;
  bool apb_in_reset() const;

  // one clock cycle
  void cycle();
  void run(uint64_t cycles);
  void run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  // both resets for a few cycles, then wait for ready_o and pready_o
  void reset_all(int cycles = 6);
  // source drained, APB idle and every expected output seen
  void finish(uint64_t limit = 200000);

  // blocks, with the bench's channel
  TxBlockPtr make_block(bool zero_payload = false);
  void apply_channel(TxBlock& block);
  void send(const TxBlockPtr& block) { source_.push_block(block); }
  std::vector<TxBlockPtr> send_new(int count);
  // flush blocks that continue the encoding
  void send_flush(int count = kFlushBlocks);

  // APB, blocking
  uint32_t read_reg(uint32_t addr, bool* slverr = nullptr);
  bool write_reg(uint32_t addr, uint32_t data, uint8_t strb = 0xF);  // returns pslverr
  uint64_t read_counter(int counter);
  // shadow writes and a COMMIT, queued
  void push_profile(const cyb::Profile& profile, bool commit = true);

  // observations
  const std::vector<RxBlock>& rx() const { return rx_; }
  const cyb::PinsOut& last_out() const { return last_out_; }
  const cyb::PinsIn& last_in() const { return last_in_; }
  bool last_taken() const { return last_taken_; }
  const Beat& last_beat() const { return last_beat_; }
  Taken last_taken_kind() const { return last_taken_kind_; }
  uint64_t taken_cycles() const { return taken_count_; }
  const std::vector<uint64_t>& block_intervals() const { return block_intervals_; }
  uint64_t latency_min() const { return latency_min_; }
  uint64_t latency_max() const { return latency_max_; }
  uint64_t rows_out() const { return rows_out_; }
  uint16_t epoch_register() const { return epoch_; }
  uint64_t last_apb_reset_cycle() const { return last_apb_reset_; }
  static uint64_t total_cycles() { return total_cycles_; }

  std::function<void(Bench&)> before_cycle;
  std::function<void(Bench&)> after_cycle;

 private:
  void compare(const cyb::PinsIn& in, const cyb::PinsOut& expected, const cyb::PinsOut& got,
               const std::array<uint32_t, 3>& status_raw);
  void check_timing(const cyb::PinsOut& got);
  std::string where() const;
  void fill_rows(cyb::PinsIn& in, const Beat& beat);
  void fill_junk(cyb::PinsIn& in);

  BenchOptions options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Dut> dut_;
  std::unique_ptr<cyb::Model> model_;
  Source source_;
  ApbDriver apb_;
  Encoder encoder_;
  Rng rng_;
  Rng payload_rng_;
  Rng channel_rng_;
  Tracker tracker_;

  uint64_t cycle_ = 0;
  bool rst_n_ = false;
  bool preset_n_ = false;
  std::deque<bool> rst_history_;     // front is the previous cycle
  std::deque<bool> preset_history_;
  bool datapath_known_ = false;
  bool apb_known_ = false;
  bool assertions_on_ = false;
  uint16_t epoch_ = 0;
  uint64_t last_apb_reset_ = 0;
  static uint64_t total_cycles_;

  cyb::PinsIn last_in_;
  cyb::PinsOut last_out_;
  bool last_taken_ = false;
  Beat last_beat_;
  Taken last_taken_kind_ = Taken::kDiscarded;
  uint64_t taken_count_ = 0;
  uint64_t last_progress_ = 0;

  std::vector<RxBlock> rx_;
  RxBlock current_;
  bool current_open_ = false;
  int current_rows_ = 0;
  uint64_t last_block_start_ = 0;
  bool seen_block_start_ = false;
  std::vector<uint64_t> block_intervals_;
  uint64_t latency_min_ = ~0ull;
  uint64_t latency_max_ = 0;
  uint64_t rows_out_ = 0;
};

// profile register fields
uint32_t soft_word(int tp, int alpha, int beta);

}  // namespace top

#endif
