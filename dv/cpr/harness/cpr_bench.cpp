// Bench that drives cyb_cpr and the model with the same pins and compares them

#include "cpr_bench.h"

#include <cstdio>
#include <sstream>

namespace cpr {
namespace top {

namespace {

// APB transfers complete with no wait state outside the APB reset
constexpr uint64_t kApbWaitLimit = 1;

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

uint64_t Bench::total_cycles_ = 0;

Bench::Bench(const BenchOptions& options)
    : options_(options),
      dut_(new Dut(options.seed, options.random_init)),
      model_(new Model),
      channel_(options.seed * 7919 + 1, options.channel),
      rng_(options.seed * 104729 + 3),
      gap_rng_(options.seed * 15485863 + 11) {
  apb_.set_idle_noise(options.idle_noise);
}

Bench::~Bench() { dut_->final(); }

bool Bench::datapath_in_reset(uint64_t ahead) const {
  // the internal reset is active in cycle c + 2 when rst_ni was low in cycle c
  if (ahead >= 2) return !rst_n_;
  const size_t back = size_t(1 - ahead);
  return rst_history_.size() <= back || !rst_history_[back];
}

bool Bench::apb_in_reset(uint64_t ahead) const {
  if (ahead >= 2) return !preset_n_;
  const size_t back = size_t(1 - ahead);
  return preset_history_.size() <= back || !preset_history_[back];
}

std::string Bench::where() const {
  std::ostringstream text;
  text << "cycle " << cycle_ << " (tick " << ticks_ << " since the datapath reset)";
  return text.str();
}

bool Bench::offer_valid(size_t ahead) {
  while (offer_plan_.size() <= ahead) {
    bool valid = true;
    if (hold_) {
      valid = false;
    } else if (gap_left_ > 0) {
      gap_left_--;
      valid = false;
    } else if (gap_chance_ > 0.0 && gap_rng_.chance(gap_chance_)) {
      gap_left_ = gap_rng_.range(1, gap_longest_) - 1;
      valid = false;
    }
    offer_plan_.push_back(valid);
  }
  return offer_plan_[ahead];
}

bool Bench::will_take(int ahead, const SentCycle** taken) {
  // makes the channel cycles that this cycle and the next one can take
  const bool now_takes = offer_valid(0) && !datapath_in_reset(0);
  if (now_takes) channel_.peek(0);
  bool takes = now_takes;
  size_t channel_ahead = 0;
  if (ahead == 1) {
    takes = offer_valid(1) && !datapath_in_reset(1);
    channel_ahead = now_takes ? 1 : 0;
  }
  const SentCycle* cycle = takes ? &channel_.peek(channel_ahead) : nullptr;
  if (taken) *taken = cycle;
  return takes;
}

void Bench::fill_junk(PinsIn& in) {
  in.in_frame_start = rng_.chance(0.5);
  if (!options_.idle_noise) return;
  for (int pol = 0; pol < kPols; pol++) {
    for (int lane = 0; lane < kLanes; lane += 4) {
      const uint64_t word = rng_.next();
      for (int k = 0; k < 4; k++) {
        Sym& sym = in.in_sym[size_t(pol)][size_t(lane + k)];
        sym.i = int8_t(word >> (16 * k));
        sym.q = int8_t(word >> (16 * k + 8));
      }
    }
  }
}

void Bench::cycle() {
  for (size_t i = 0; i < before_.size(); i++) before_[i](*this);

  // a reset input reaches the design two cycles late, so the first two
  // cycles are in no known state
  const bool datapath_reset = datapath_in_reset();
  const bool apb_reset = apb_in_reset();
  const bool settled = rst_history_.size() >= 2;
  if (datapath_reset && datapath_known_ && !was_in_reset_) segment_++;
  was_in_reset_ = datapath_reset;
  if (datapath_reset && settled) {
    datapath_known_ = true;
    ticks_ = 0;
    in_flight_.clear();
    due_.clear();
    outputs_since_reset_ = 0;
  }
  if (apb_reset && settled) {
    apb_known_ = true;
    epoch_ = 0;
  }
  // The state before both resets have reached the design is undefined, so
  // its assertions start only once both internal resets have been active.
  if (!assertions_on_ && datapath_known_ && apb_known_) {
    dut_->assertions(true);
    assertions_on_ = true;
  }

  // pins of this cycle
  PinsIn in;
  in.rst_n = rst_n_;
  in.preset_n = preset_n_;
  apb_.drive(cycle_, in, rng_);
  const bool ready = datapath_known_ && !datapath_reset;
  bool taken = false;
  if (offer_valid(0)) {
    const SentCycle& next = channel_.peek(0);
    in.in_valid = true;
    in.in_frame_start = next.frame_start;
    in.in_sym = next.in;
    taken = ready;
  } else {
    fill_junk(in);
  }
  offer_plan_.pop_front();

  dut_->drive(in);
  const PinsOut got = dut_->sample();
  const PinsOut expected = model_->outputs(in);
  compare(in, expected, got);
  check_rules(in, got);

  // APB completion and the epoch
  ApbXferPtr done = apb_.observe(cycle_, got.pready, got.prdata, got.pslverr);
  if (apb_.in_access() && apb_known_ && !apb_reset && apb_.access_cycles() > kApbWaitLimit) {
    fail(where() + ": an APB access phase waited outside the APB reset");
  }
  if (done && done->write && done->addr == kRegCommit && (done->strb & 1) && (done->data & 1) &&
      !done->slverr) {
    epoch_++;
  }

  // the tick and the output it releases two cycles later
  last_taken_ = taken;
  if (taken) {
    last_sent_ = channel_.take();
    if (ticks_ >= uint64_t(kLatTicks)) {
      due_.push_back(Due{cycle_ + 2, in_flight_.front()});
      in_flight_.pop_front();
    }
    in_flight_.push_back(InFlight{ticks_, cycle_, last_sent_});
    ticks_++;
    total_ticks_++;
    last_tick_cycle_ = cycle_;
  }

  last_in_ = in;
  last_out_ = got;
  model_->step(in);
  dut_->edge();
  rst_history_.push_front(rst_n_);
  preset_history_.push_front(preset_n_);
  if (rst_history_.size() > 4) rst_history_.pop_back();
  if (preset_history_.size() > 4) preset_history_.pop_back();
  cycle_++;
  total_cycles_++;
  if (dut_->assertion_failed()) fail(where() + ": an assertion in the design failed (see above)");
  for (size_t i = 0; i < after_.size(); i++) after_[i](*this);
}

void Bench::compare(const PinsIn& in, const PinsOut& expected, const PinsOut& got) {
  std::ostringstream text;
  auto report = [&](const std::string& port) {
    fail("MISMATCH " + where() + ": " + port + "\n" + text.str());
  };
  auto bit = [&](const char* port, bool e, bool g) {
    if (e != g) {
      text << "  expected " << e << ", got " << g << "\n";
      report(port);
    }
  };
  static const char* kPolName[kPols] = {"x", "y"};

  if (datapath_known_) {
    bit("ready_o", expected.ready, got.ready);
    bit("out_valid_o", expected.out_valid, got.out_valid);
    for (int pol = 0; pol < kPols; pol++) {
      const std::string name = std::string("out_lock_o[") + kPolName[pol] + "]";
      bit(name.c_str(), expected.out_lock[size_t(pol)], got.out_lock[size_t(pol)]);
    }
    if (expected.out_valid) {
      bit("out_frame_start_o", expected.out_frame_start, got.out_frame_start);
      for (int pol = 0; pol < kPols; pol++) {
        const std::string name = std::string("out_slip_o[") + kPolName[pol] + "]";
        bit(name.c_str(), expected.out_slip[size_t(pol)], got.out_slip[size_t(pol)]);
      }
      for (int pol = 0; pol < kPols; pol++) {
        int differing = 0;
        for (int lane = 0; lane < kLanes; lane++) {
          const Sym& e = expected.out_sym[size_t(pol)][size_t(lane)];
          const Sym& g = got.out_sym[size_t(pol)][size_t(lane)];
          if (same(e, g)) continue;
          if (differing++ < 8) {
            text << "  lane " << lane << ": expected (" << int(e.i) << ", " << int(e.q)
                 << "), got (" << int(g.i) << ", " << int(g.q) << ")\n";
          }
        }
        if (differing) {
          text << "  " << differing << " of " << kLanes << " symbols differ\n";
          report(std::string("out_") + kPolName[pol] + "_o");
        }
      }
    }
  }

  if (apb_known_) {
    bit("pready_o", expected.pready, got.pready);
    bit("irq_o", expected.irq, got.irq);
    const bool access = in.psel && in.penable;
    if (access || apb_in_reset()) bit("pslverr_o", expected.pslverr, got.pslverr);
    if (access && !in.pwrite && expected.pready && expected.prdata != got.prdata) {
      text << "  read of " << hex(in.paddr) << ": expected " << hex(expected.prdata) << ", got "
           << hex(got.prdata) << "\n";
      report("prdata_o");
    }
  }
}

// rules of the specification that need no model
void Bench::check_rules(const PinsIn& in, const PinsOut& got) {
  if (datapath_known_) {
    const bool datapath_reset = datapath_in_reset();
    if (got.ready == datapath_reset) {
      fail(where() + ": ready_o is " + std::to_string(got.ready) +
           (datapath_reset ? " inside" : " outside") + " the datapath reset");
    }
    if (!got.out_valid && (got.out_frame_start || got.out_slip[0] || got.out_slip[1])) {
      fail(where() + ": out_frame_start_o or out_slip_o high without out_valid_o");
    }
    const bool before_output = outputs_since_reset_ == 0 && !got.out_valid;
    if ((datapath_reset || before_output) && (got.out_lock[0] || got.out_lock[1])) {
      fail(where() + ": out_lock_o high before the first output after the datapath reset");
    }
    const bool due = !due_.empty() && due_.front().cycle == cycle_;
    if (got.out_valid != due) {
      std::ostringstream text;
      text << where() << ": out_valid_o is " << got.out_valid << ", the latency rule expects "
           << due;
      if (due) {
        text << " (input tick " << due_.front().entry.tick << " taken in cycle "
             << due_.front().entry.cycle << ")";
      }
      fail(text.str());
    }
    if (due) {
      record_output(got, due_.front().entry);
      due_.pop_front();
    }
  }
  if (apb_known_) {
    const bool apb_reset = apb_in_reset();
    if (got.pready == apb_reset) {
      fail(where() + ": pready_o is " + std::to_string(got.pready) +
           (apb_reset ? " inside" : " outside") + " the APB reset");
    }
    if (apb_reset && (got.irq || got.pslverr)) {
      fail(where() + ": irq_o or pslverr_o high in the APB reset");
    }
  }
  (void)in;
}

void Bench::record_output(const PinsOut& got, const InFlight& entry) {
  OutCycle out;
  out.cycle = cycle_;
  out.segment = segment_;
  out.tick = entry.tick;
  out.in_cycle = entry.cycle;
  out.channel_index = int64_t(entry.sent.index);
  out.frame = entry.sent.frame;
  out.frame_cycle = entry.sent.frame_cycle;
  out.sent_frame_start = entry.sent.frame_start;
  out.known = entry.sent.known;
  out.frame_start = got.out_frame_start;
  out.slip = got.out_slip;
  out.lock = got.out_lock;
  out.pilot = entry.sent.pilot;
  for (int pol = 0; pol < kPols; pol++) {
    bool bypassed = true;
    bool zero = true;
    bool most_negative = false;
    for (int lane = 0; lane < kLanes; lane++) {
      const Sym& y = got.out_sym[size_t(pol)][size_t(lane)];
      if (!same(y, entry.sent.in[size_t(pol)][size_t(lane)])) bypassed = false;
      if (y.i != 0 || y.q != 0) zero = false;
      if (y.i == -128 || y.q == -128) most_negative = true;
      if (entry.sent.known && !entry.sent.pilot[size_t(lane)] &&
          nearest_rotation(y, entry.sent.sent[size_t(pol)][size_t(lane)]) != 0) {
        out.turned[size_t(pol)][size_t(lane)] = true;
      }
    }
    out.bypassed[size_t(pol)] = bypassed;
    out.zero[size_t(pol)] = zero;
    out.most_negative[size_t(pol)] = most_negative;
    if (most_negative && !bypassed) {
      fail(where() + ": a derotated output symbol of polarization " + (pol ? "Y" : "X") +
           " holds -128");
    }
  }
  outputs_.push_back(out);
  outputs_since_reset_++;
  const uint64_t latency = cycle_ - entry.cycle;
  if (latency < latency_min_) latency_min_ = latency;
  if (latency > latency_max_) latency_max_ = latency;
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

void Bench::run_ticks(uint64_t ticks, uint64_t limit) {
  const uint64_t target = total_ticks_ + ticks;
  if (limit == 0) limit = 64 * ticks + 1000;
  run_until([&] { return total_ticks_ >= target; }, limit, std::to_string(ticks) + " ticks");
}

void Bench::reset_all(int cycles) {
  rst_n_ = false;
  preset_n_ = false;
  run(uint64_t(cycles));
  rst_n_ = true;
  preset_n_ = true;
  run_until([&] { return last_out_.ready && last_out_.pready; }, 16, "ready after reset");
}

void Bench::flush() {
  const uint64_t target = ticks_;
  const bool held = hold_;
  hold_input(false);
  run_until([&] { return outputs_since_reset_ >= target; }, 64 * (kLatTicks + 2) + 1000,
            "the output of every tick taken");
  hold_input(held);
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

void Bench::wait_apb() {
  run_until([&] { return apb_.idle(); }, 4000, "the APB queue to drain");
}

ApbXferPtr Bench::push_settings(const Settings& settings, bool commit) {
  apb_.write(kRegEst, settings.est_word());
  apb_.write(kRegFrame, uint32_t(settings.f));
  apb_.write(kRegSeedX, settings.seed_x);
  apb_.write(kRegSeedY, settings.seed_y);
  apb_.write(kRegCtrl, settings.ctrl_word());
  return commit ? apb_.write(kRegCommit, 1) : nullptr;
}

}  // namespace top
}  // namespace cpr
