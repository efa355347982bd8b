// Seeded 16QAM channel with pilots and framing for the carrier recovery harness

#include "cpr_channel.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

namespace cpr {
namespace top {

namespace {

constexpr double kPi = 3.14159265358979323846;

uint64_t splitmix64(uint64_t& x) {
  uint64_t z = (x += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

int8_t clamp8(double value) {
  const double rounded = std::floor(value + 0.5);
  return int8_t(std::max(-128.0, std::min(127.0, rounded)));
}

// one step of the pilot PRBS x^15 + x^14 + 1
int prbs_step(uint16_t& state) {
  const int out = ((state >> 14) ^ (state >> 13)) & 1;
  state = uint16_t(((state << 1) | out) & 0x7FFF);
  return out;
}

}  // namespace

// random numbers

Rng::Rng(uint64_t seed) {
  uint64_t x = seed;
  for (auto& s : state_) s = splitmix64(x);
}

uint64_t Rng::next() {
  const uint64_t result = rotl(state_[1] * 5, 7) * 9;
  const uint64_t t = state_[1] << 17;
  state_[2] ^= state_[0];
  state_[3] ^= state_[1];
  state_[1] ^= state_[2];
  state_[0] ^= state_[3];
  state_[2] ^= t;
  state_[3] = rotl(state_[3], 45);
  return result;
}

double Rng::uniform() { return double(next() >> 11) * (1.0 / 9007199254740992.0); }

// Box-Muller, written out so that the values do not depend on the C++ library
double Rng::gauss() {
  if (spare_valid_) {
    spare_valid_ = false;
    return spare_;
  }
  double u1 = uniform();
  while (u1 <= 0.0) u1 = uniform();
  const double u2 = uniform();
  const double radius = std::sqrt(-2.0 * std::log(u1));
  spare_ = radius * std::sin(2.0 * kPi * u2);
  spare_valid_ = true;
  return radius * std::cos(2.0 * kPi * u2);
}

int Rng::range(int low, int high) { return low + int(next() % uint64_t(int64_t(high) - low + 1)); }

// symbols

Sym rotate_quarter(const Sym& x, int k) {
  Sym y;
  switch (k & 3) {
    case 0:
      y = x;
      break;
    case 1:
      y.i = x.q;
      y.q = int8_t(-int(x.i));
      break;
    case 2:
      y.i = int8_t(-int(x.i));
      y.q = int8_t(-int(x.q));
      break;
    default:
      y.i = int8_t(-int(x.q));
      y.q = x.i;
      break;
  }
  return y;
}

int nearest_rotation(const Sym& y, const Sym& sent) {
  int best = 0;
  int best_distance = 1 << 30;
  for (int k = 0; k < 4; k++) {
    const Sym r = rotate_quarter(sent, k);
    const int di = int(y.i) - int(r.i);
    const int dq = int(y.q) - int(r.q);
    const int distance = di * di + dq * dq;
    if (distance < best_distance) {
      best_distance = distance;
      best = k;
    }
  }
  return best;
}

bool same(const Sym& a, const Sym& b) { return a.i == b.i && a.q == b.q; }

int psel_of(int p) {
  switch (p) {
    case 28:
      return 0;
    case 56:
      return 1;
    case 112:
      return 2;
    case 224:
      return 3;
    default:
      throw std::invalid_argument("pilot period " + std::to_string(p));
  }
}

// channel

Channel::Channel(uint64_t seed, const ChannelConfig& config)
    : config_(config),
      rng_(seed * 6364136223846793005ull + 1),
      noise_rng_(seed * 1442695040888963407ull + 7) {}

void Channel::at_cycle(uint64_t index, std::function<void(Channel&)> action) {
  if (index < made_) throw std::logic_error("channel action for a cycle already made");
  actions_.emplace(index, std::move(action));
}

void Channel::jump(uint64_t position, double radians, int mask) {
  if (position < made_ * kLanes) throw std::logic_error("channel jump into a cycle already made");
  jumps_.emplace(position, std::make_pair(radians, mask));
}

uint64_t Channel::next_boundary() const {
  if (frame_ < 0) return std::max<uint64_t>(made_, uint64_t(config_.frames_after));
  return made_ + uint64_t(framing_.f - 1 - frame_cycle_);
}

bool Channel::boundary_made_from(uint64_t index) const {
  for (const SentCycle& cycle : ahead_) {
    if (cycle.index >= index && cycle.frame >= 0 && cycle.frame_cycle == 0) return true;
  }
  return false;
}

const SentCycle& Channel::peek(size_t ahead) {
  while (ahead_.size() <= ahead) ahead_.push_back(make());
  return ahead_[ahead];
}

SentCycle Channel::take() {
  peek(0);
  SentCycle cycle = ahead_.front();
  ahead_.pop_front();
  next_index_++;
  return cycle;
}

Sym Channel::received(const Sym& point, double phase) {
  const double c = std::cos(phase) * config_.gain;
  const double s = std::sin(phase) * config_.gain;
  double re = point.i * c - point.q * s;
  double im = point.i * s + point.q * c;
  if (config_.es_n0_db >= 0.0) {
    // Es = 10 A^2 for 16QAM, split over two components
    const double sigma = config_.gain * std::sqrt(10.0 * kAmp * kAmp /
                                                  std::pow(10.0, config_.es_n0_db / 10.0) / 2.0);
    re += sigma * noise_rng_.gauss();
    im += sigma * noise_rng_.gauss();
  }
  Sym out;
  out.i = clamp8(re);
  out.q = clamp8(im);
  return out;
}

SentCycle Channel::make() {
  const uint64_t index = made_++;
  for (auto range = actions_.equal_range(index); range.first != range.second; ++range.first) {
    range.first->second(*this);
  }
  actions_.erase(index);

  SentCycle cycle;
  cycle.index = index;

  // frame boundaries
  bool boundary = false;
  if (frame_ < 0) {
    boundary = index >= uint64_t(config_.frames_after);
  } else if (restart_here_ || frame_cycle_ + 1 >= framing_.f) {
    boundary = true;
  }
  if (boundary) {
    frame_++;
    frame_cycle_ = 0;
    const bool dropped = drop_next_;
    if (!dropped) {
      auto it = plan_.upper_bound(frame_);
      if (it != plan_.begin()) {
        framing_ = std::prev(it)->second;
        plan_.erase(plan_.begin(), it);
      }
    }
    prbs_ = framing_.seed;
    cycle.frame_start = !dropped;
    drop_next_ = false;
  } else if (frame_ >= 0) {
    frame_cycle_++;
  }
  restart_here_ = false;
  if (stray_here_) cycle.frame_start = true;
  stray_here_ = false;
  cycle.frame = frame_;
  cycle.frame_cycle = frame_cycle_;

  // points and pilots
  for (int lane = 0; lane < kLanes; lane++) {
    const int64_t k = int64_t(frame_cycle_) * kLanes + lane;
    const bool pilot = frame_ >= 0 && k % framing_.p == 0;
    cycle.pilot[size_t(lane)] = pilot;
    for (int pol = 0; pol < kPols; pol++) {
      Sym& point = cycle.sent[size_t(pol)][size_t(lane)];
      if (pilot) {
        const int sign_i = prbs_step(prbs_[size_t(pol)]);
        const int sign_q = prbs_step(prbs_[size_t(pol)]);
        point.i = int8_t(sign_i ? -3 * kAmp : 3 * kAmp);
        point.q = int8_t(sign_q ? -3 * kAmp : 3 * kAmp);
      } else {
        const uint64_t bits = rng_.next();
        point.i = int8_t((2 * int(bits & 3) - 3) * kAmp);
        point.q = int8_t((2 * int((bits >> 2) & 3) - 3) * kAmp);
      }
    }
  }

  // phase of every symbol, then the pins
  cycle.known = config_.input == Input::kQam;
  const double step = std::sqrt(2.0 * kPi * config_.linewidth);
  for (int lane = 0; lane < kLanes; lane++) {
    const uint64_t position = index * kLanes + uint64_t(lane);
    for (auto range = jumps_.equal_range(position); range.first != range.second; ++range.first) {
      for (int pol = 0; pol < kPols; pol++) {
        if (range.first->second.second & (1 << pol))
          jump_phase_[size_t(pol)] += range.first->second.first;
      }
    }
    jumps_.erase(position);
    if (step > 0.0) wiener_ += step * noise_rng_.gauss();
    const double common =
        config_.phase + 2.0 * kPi * config_.frequency * double(position) + wiener_;
    for (int pol = 0; pol < kPols; pol++) {
      Sym& pin = cycle.in[size_t(pol)][size_t(lane)];
      switch (config_.input) {
        case Input::kQam:
          pin = received(cycle.sent[size_t(pol)][size_t(lane)],
                         common + config_.pol_phase[size_t(pol)] + jump_phase_[size_t(pol)]);
          break;
        case Input::kZero:
          pin = Sym{};
          break;
        case Input::kSaturated: {
          const uint64_t bits = rng_.next();
          pin.i = int8_t((bits & 1) ? -128 : 127);
          pin.q = int8_t((bits & 2) ? -128 : 127);
          if (bits & 4) pin.i = int8_t((bits & 1) ? -127 : 127);
          break;
        }
        case Input::kRandom: {
          const uint64_t bits = rng_.next();
          pin.i = int8_t(bits & 0xFF);
          pin.q = int8_t((bits >> 8) & 0xFF);
          break;
        }
      }
    }
  }
  return cycle;
}

}  // namespace top
}  // namespace cpr
