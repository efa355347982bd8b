// Cycle-level bench: drives cyb_sdfec and the reference model with the same pins

#include "top_bench.h"

#include <cstdio>
#include <sstream>

#include "verilated.h"
#if VM_COVERAGE
#include "coverage_dump.h"
#endif

namespace top {

namespace {

// cycles without a tick or an output before the bench gives up
constexpr uint64_t kStallCycles = 4000;
// cycles an APB access phase may wait outside reset
constexpr uint64_t kApbWaitLimit = 16;

}  // namespace

void fail(const std::string& message) { throw TestFailure(message); }

void require(bool condition, const std::string& message) {
  if (!condition) fail(message);
}

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

uint32_t soft_word(int tp, int alpha, int beta) {
  return uint32_t(tp & 0x7F) | (uint32_t(alpha & 0x1F) << 8) | (uint32_t(beta & 0x1F) << 16);
}

// source

void Source::push_block(const TxBlockPtr& block, bool block_start) {
  for (int g = 0; g < kGroups; g++) {
    Beat beat;
    beat.block = block;
    beat.group = g;
    beat.block_start = block_start && g == 0;
    push_beat(beat);
  }
}

void Source::push_beat(const Beat& beat) { items_.push_back(Item{false, beat}); }

void Source::push_idle(int cycles) {
  for (int i = 0; i < cycles; i++) items_.push_back(Item{true, Beat{}});
}

const Offer& Source::peek(size_t ahead) {
  while (plan_.size() <= ahead) {
    Offer offer;
    if (gap_left_ > 0) {
      gap_left_--;
    } else if (!items_.empty() && !items_.front().idle && gap_probability_ > 0.0 &&
               rng_.chance(gap_probability_)) {
      gap_left_ = rng_.range(1, gap_longest_) - 1;
    } else if (!items_.empty()) {
      if (!items_.front().idle) {
        offer.valid = true;
        offer.beat = items_.front().beat;
      }
      items_.pop_front();
    }
    plan_.push_back(offer);
  }
  return plan_[ahead];
}

bool Source::plan_empty() const {
  for (const Offer& offer : plan_) {
    if (offer.valid) return false;
  }
  return true;
}

size_t Source::queued_beats() const {
  size_t count = 0;
  for (const Item& item : items_) count += item.idle ? 0 : 1;
  for (const Offer& offer : plan_) count += offer.valid ? 1 : 0;
  return count;
}

// received blocks

int RxBlock::payload_errors() const {
  if (!slot.block || !slot.consistent) return -1;
  int errors = 0;
  for (int r = 0; r < kRows; r++) {
    for (int c = 0; c < kPayload; c++) {
      if (data[r * kPayload + c] != slot.block->bit(r, c)) errors++;
    }
  }
  return errors;
}

// bench

uint64_t Bench::total_cycles_ = 0;

// Every bench has its own context, because Verilator takes no second model
// into a context whose time has moved.
Bench::Bench(const BenchOptions& options)
    : options_(options),
      context_(new VerilatedContext),
      dut_(nullptr),
      model_(new cyb::Model(options.tp_lanes)),
      source_(options.seed * 7919 + 1),
      rng_(options.seed * 104729 + 3),
      payload_rng_(options.seed * 15485863 + 11),
      channel_rng_(options.seed * 1299709 + 5) {
  apb_.set_idle_noise(options.idle_noise);
  context_->fatalOnError(false);
  if (options.random_init) {
    context_->randReset(2);
    context_->randSeed(int(options.seed % 1000000) + 17);
  }
  // The state before both resets have reached the design is undefined, so
  // its assertions start only once both internal resets are active.
  context_->assertOn(false);
  dut_.reset(new Dut(context_.get()));
}

// The counters are written before final(), which frees the separately
// Verilated units' models and with them their counters.
Bench::~Bench() {
#if VM_COVERAGE
  coverage_dump(context_.get());
#endif
  dut_->final();
}

bool Bench::datapath_in_reset() const {
  return rst_history_.size() >= 2 && !rst_history_[1];
}

bool Bench::apb_in_reset() const {
  return preset_history_.size() >= 2 && !preset_history_[1];
}

std::string Bench::where() const {
  std::ostringstream text;
  text << "cycle " << cycle_ << " (tick " << tracker_.ticks() << " since the datapath reset, "
       << taken_count_ << " taken cycles)";
  return text.str();
}

void Bench::fill_rows(cyb::PinsIn& in, const Beat& beat) {
  if (!beat.block) {
    Rng junk(beat.junk);
    for (int r = 0; r < kGroupRows; r++) {
      for (int c = 0; c < kCols; c++) in.in_llr[r][c] = int8_t(junk.range(-32, 31));
    }
    return;
  }
  for (int r = 0; r < kGroupRows; r++) {
    for (int c = 0; c < kCols; c++) {
      in.in_llr[r][c] = beat.block->llr_at(beat.group * kGroupRows + r, c);
    }
  }
}

void Bench::fill_junk(cyb::PinsIn& in) {
  if (!options_.idle_noise) return;
  for (int r = 0; r < kGroupRows; r++) {
    for (int c = 0; c < kCols; c += 8) {
      uint64_t word = rng_.next();
      for (int k = 0; k < 8 && c + k < kCols; k++) {
        in.in_llr[r][c + k] = int8_t(int((word >> (8 * k)) & 0x3F) - 32);
      }
    }
  }
  in.in_block_start = rng_.chance(0.25);
}

void Bench::cycle() {
  if (before_cycle) before_cycle(*this);

  const bool datapath_reset = datapath_in_reset();
  const bool apb_reset = apb_in_reset();
  if (datapath_reset) {
    datapath_known_ = true;
    tracker_.datapath_reset(cycle_);
    current_open_ = false;
    seen_block_start_ = false;
  }
  if (apb_reset) {
    apb_known_ = true;
    epoch_ = 0;
    last_apb_reset_ = cycle_;
  }
  if (!assertions_on_ && datapath_known_ && apb_known_) {
    context_->assertOn(true);
    assertions_on_ = true;
  }

  cyb::PinsIn in;
  in.rst_n = rst_n_;
  in.preset_n = preset_n_;
  apb_.drive(cycle_, in, rng_);
  dut_->drive(in);
  dut_->eval();
  const bool ready = dut_->ready();

  // data pins: an offered beat stays until the datapath takes it
  const Offer offer = source_.peek(0);
  bool taken = false;
  if (offer.valid) {
    in.in_valid = true;
    in.in_block_start = offer.beat.block_start;
    fill_rows(in, offer.beat);
    taken = ready;
    if (taken) source_.pop();
  } else {
    fill_junk(in);
    if (options_.valid_in_reset && !ready) {
      // always a block-start in the last cycle of the datapath reset
      const bool last = rst_history_.size() >= 2 && !rst_history_[1] && rst_history_[0];
      in.in_valid = true;
      in.in_block_start = last || rng_.chance(0.5);
    }
    source_.pop();
  }

  dut_->drive(in);
  dut_->eval();
  std::array<uint32_t, 3> status_raw{};
  const cyb::PinsOut got = dut_->sample(status_raw);
  const cyb::PinsOut expected = model_->step(in);
  compare(in, expected, got, status_raw);

  // APB completion and the epoch register as the spec defines it
  ApbXferPtr done = apb_.observe(cycle_, got.pready, got.prdata, got.pslverr);
  if (apb_.in_access() && !apb_reset && apb_known_ && apb_.access_cycles() > kApbWaitLimit) {
    fail(where() + ": APB access phase waited " + std::to_string(apb_.access_cycles()) +
         " cycles outside reset");
  }
  const bool commit = done && done->write && done->addr == kRegCommit && (done->strb & 1) &&
                      (done->data & 1) && !done->slverr;
  uint16_t epoch_next = uint16_t(epoch_ + (commit ? 1 : 0));
  // a block accepted now takes the epoch of the next cycle, which may be in reset
  if (!preset_history_.empty() && !preset_history_[0]) epoch_next = 0;

  last_taken_ = taken;
  last_beat_ = offer.valid ? offer.beat : Beat{};
  last_taken_kind_ = Taken::kDiscarded;
  if (taken) {
    taken_count_++;
    last_taken_kind_ = tracker_.taken(cycle_, offer.beat, in.in_block_start, epoch_next);
    if (last_taken_kind_ != Taken::kDiscarded) last_progress_ = cycle_;
  }
  check_timing(got);
  epoch_ = epoch_next;

  last_in_ = in;
  last_out_ = got;
  rst_history_.push_front(rst_n_);
  preset_history_.push_front(preset_n_);
  if (rst_history_.size() > 4) rst_history_.pop_back();
  if (preset_history_.size() > 4) preset_history_.pop_back();
  dut_->edge();
  cycle_++;
  total_cycles_++;
  if (context_->gotError()) fail(where() + ": an assertion in the design failed (see above)");

  if (source_.queued_beats() > 0 && cycle_ - last_progress_ > kStallCycles) {
    fail(where() + ": no tick and no output for " + std::to_string(kStallCycles) +
         " cycles while input is waiting");
  }
  if (after_cycle) after_cycle(*this);
}

void Bench::check_timing(const cyb::PinsOut& got) {
  if (!datapath_known_) return;
  const bool datapath_reset = datapath_in_reset();
  if (got.ready == datapath_reset) {
    fail(where() + ": ready_o is " + std::to_string(got.ready) +
         (datapath_reset ? " inside" : " outside") + " the datapath reset");
  }
  if (datapath_reset && (got.out_valid || got.status_valid)) {
    fail(where() + ": output strobe inside the datapath reset");
  }

  Expected e;
  const bool due = tracker_.expected_at(cycle_, e);
  if (options_.check_timing && due != got.out_valid) {
    std::ostringstream text;
    text << where() << ": out_valid_o is " << got.out_valid << ", the latency rule expects "
         << due;
    if (due) {
      text << " (slot " << e.slot << ", row group " << e.group << ", taken in cycle " << e.in_cycle
           << ")";
    }
    fail(text.str());
  }
  if (!got.out_valid) return;
  if (!due) return;

  // latency, throughput and the block as it leaves
  last_progress_ = cycle_;
  rows_out_++;
  const uint64_t latency = cycle_ - e.in_cycle;
  if (latency < latency_min_) latency_min_ = latency;
  if (latency > latency_max_) latency_max_ = latency;
  if (options_.check_timing) {
    require(got.out_block_start == e.block_start,
            where() + ": out_block_start_o is " + std::to_string(got.out_block_start) +
                " at row group " + std::to_string(e.group));
    require(got.status_valid == e.status_valid,
            where() + ": status_valid_o is " + std::to_string(got.status_valid) +
                " at row group " + std::to_string(e.group));
  }
  if (e.block_start) {
    if (seen_block_start_) block_intervals_.push_back(cycle_ - last_block_start_);
    seen_block_start_ = true;
    last_block_start_ = cycle_;
    current_ = RxBlock();
    current_.slot = tracker_.slot(e.slot);
    current_.slot_index = e.slot;
    current_.data.assign(kRows * kPayload, 0);
    current_.start_cycle = cycle_;
    current_open_ = true;
  }
  if (!current_open_) return;
  for (int r = 0; r < kGroupRows; r++) {
    for (int c = 0; c < kPayload; c++) {
      current_.data[(e.group * kGroupRows + r) * kPayload + c] = got.out_data[r][c];
    }
  }
  if (!e.status_valid) return;

  // flags and epoch from the ingress rules
  current_.status = got.status;
  current_.status_cycle = cycle_;
  const Slot& slot = current_.slot;
  if (options_.check_timing) {
    std::ostringstream text;
    if (got.status.chain_start != slot.chain_start || got.status.chain_next != slot.chain_next ||
        got.status.chain_end != slot.chain_end) {
      text << where() << ": status flags start/next/end " << got.status.chain_start << "/"
           << got.status.chain_next << "/" << got.status.chain_end << ", the ingress rules give "
           << slot.chain_start << "/" << slot.chain_next << "/" << slot.chain_end << " (slot "
           << e.slot << ")";
      fail(text.str());
    }
    if (got.status.epoch != slot.epoch) {
      text << where() << ": status epoch " << got.status.epoch << ", the commit rule gives "
           << slot.epoch << " (slot " << e.slot << ", block-start in cycle " << slot.start_cycle
           << ")";
      fail(text.str());
    }
  }
  rx_.push_back(current_);
  current_open_ = false;
}

void Bench::compare(const cyb::PinsIn& in, const cyb::PinsOut& expected, const cyb::PinsOut& got,
                    const std::array<uint32_t, 3>& status_raw) {
  std::ostringstream text;
  auto report = [&](const std::string& port) {
    std::ostringstream head;
    head << "MISMATCH " << where();
    if (expected.out_block >= 0) {
      head << ", output block " << expected.out_block << " row group " << expected.out_group;
    }
    head << ": " << port << "\n" << text.str();
    fail(head.str());
  };
  auto bit = [&](const char* port, bool e, bool g) {
    if (e != g) {
      text << "  expected " << e << ", got " << g << "\n";
      report(port);
    }
  };

  if (datapath_known_) {
    bit("ready_o", expected.ready, got.ready);
    bit("out_valid_o", expected.out_valid, got.out_valid);
    if (expected.out_valid) bit("out_block_start_o", expected.out_block_start, got.out_block_start);
    bit("status_valid_o", expected.status_valid, got.status_valid);
    if (expected.out_valid) {
      int shown = 0;
      int differing = 0;
      for (int r = 0; r < cyb::kGroupRows; r++) {
        for (int c = 0; c < cyb::kPayloadCols; c++) {
          if (expected.out_data[r][c] == got.out_data[r][c]) continue;
          differing++;
          if (shown++ < 8) {
            text << "  row " << (expected.out_group * cyb::kGroupRows + r) << " (lane row " << r
                 << ") column " << c << ": expected " << int(expected.out_data[r][c]) << ", got "
                 << int(got.out_data[r][c]) << "\n";
          }
        }
      }
      if (differing) {
        text << "  " << differing << " of 2160 bits differ\n";
        report("out_data_o");
      }
    }
    if (expected.status_valid) {
      const auto want = cyb::pack_status(expected.status);
      if (want != status_raw) {
        const cyb::Status& e = expected.status;
        const cyb::Status& g = got.status;
        auto field = [&](const char* name, unsigned a, unsigned b) {
          if (a != b) text << "  " << name << ": expected " << a << ", got " << b << "\n";
        };
        field("epoch", e.epoch, g.epoch);
        field("chain_start", e.chain_start, g.chain_start);
        field("chain_next", e.chain_next, g.chain_next);
        field("chain_end", e.chain_end, g.chain_end);
        for (int s = 0; s < cyb::kNumStages; s++) {
          std::string name = "uncorr[" + std::to_string(s) + "]";
          field(name.c_str(), e.uncorr[s], g.uncorr[s]);
        }
        field("corr_ones", e.corr_ones, g.corr_ones);
        field("corr_zeros", e.corr_zeros, g.corr_zeros);
        text << "  packed expected " << hex(want[2]) << "_" << hex(want[1]) << "_" << hex(want[0])
             << ", got " << hex(status_raw[2]) << "_" << hex(status_raw[1]) << "_"
             << hex(status_raw[0]) << "\n";
        report("status_o");
      }
    }
  }

  if (apb_known_) {
    bit("pready_o", expected.pready, got.pready);
    bit("irq_o", expected.irq, got.irq);
    const bool access = in.psel && in.penable;
    if (access || apb_in_reset()) bit("pslverr_o", expected.pslverr, got.pslverr);
    if (access && !in.pwrite && expected.prdata_defined && expected.pready &&
        expected.prdata != got.prdata) {
      text << "  read of " << hex(in.paddr) << ": expected " << hex(expected.prdata) << ", got "
           << hex(got.prdata) << " (bits " << hex(expected.prdata ^ got.prdata) << " differ)\n";
      report("prdata_o");
    }
  }
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) cycle();
}

void Bench::run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  const uint64_t start = cycle_;
  while (!done()) {
    if (cycle_ - start >= limit) {
      fail(where() + ": watchdog, " + what + " did not happen within " + std::to_string(limit) +
           " cycles");
    }
    cycle();
  }
}

void Bench::reset_all(int cycles) {
  rst_n_ = false;
  preset_n_ = false;
  run(uint64_t(cycles));
  rst_n_ = true;
  preset_n_ = true;
  run_until([&] { return last_out_.ready && last_out_.pready; }, 16, "ready after reset");
}

void Bench::finish(uint64_t limit) {
  run_until(
      [&] { return source_.drained() && apb_.idle() && !tracker_.outputs_pending(); }, limit,
      "delivery of every block that can leave");
  run(8);
}

void Bench::apply_channel(TxBlock& block) {
  if (options_.clean) {
    channel_clean(block, options_.clean_magnitude);
  } else {
    channel_awgn(block, sigma_for_ber(options_.ber), options_.llr_scale, channel_rng_);
  }
}

TxBlockPtr Bench::make_block(bool zero_payload) {
  TxBlockPtr block = zero_payload ? encoder_.next_zero() : encoder_.next_random(payload_rng_);
  apply_channel(*block);
  return block;
}

std::vector<TxBlockPtr> Bench::send_new(int count) {
  std::vector<TxBlockPtr> blocks;
  for (int i = 0; i < count; i++) {
    blocks.push_back(make_block());
    send(blocks.back());
  }
  return blocks;
}

void Bench::send_flush(int count) {
  for (int i = 0; i < count; i++) send(make_block(true));
}

uint32_t Bench::read_reg(uint32_t addr, bool* slverr) {
  ApbXferPtr xfer = apb_.read(addr);
  run_until([&] { return xfer->done; }, 2000, "APB read of " + hex(addr));
  if (slverr) *slverr = xfer->slverr;
  return xfer->rdata;
}

bool Bench::write_reg(uint32_t addr, uint32_t data, uint8_t strb) {
  ApbXferPtr xfer = apb_.write(addr, data, strb);
  run_until([&] { return xfer->done; }, 2000, "APB write of " + hex(addr));
  return xfer->slverr;
}

uint64_t Bench::read_counter(int counter) {
  const uint64_t low = read_reg(counter_lo(counter));
  const uint64_t high = read_reg(counter_hi(counter)) & 0xFFFF;
  return (high << 32) | low;
}

void Bench::push_profile(const cyb::Profile& profile, bool commit) {
  for (int s = 0; s < cyb::kNumSoft; s++) {
    apb_.write(kRegSoft1 + 4u * uint32_t(s),
               soft_word(profile.tp[s], profile.alpha[s], profile.beta[s]));
  }
  apb_.write(kRegHard, uint32_t(profile.hard_en[0]) | (uint32_t(profile.hard_en[1]) << 1) |
                          (uint32_t(profile.anchor[0]) << 2) | (uint32_t(profile.anchor[1]) << 3));
  apb_.write(kRegBypass, profile.bypass ? 1u : 0u);
  if (commit) apb_.write(kRegCommit, 1);
}

}  // namespace top
