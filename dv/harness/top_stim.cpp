// Top-level stimulus: random numbers, staircase encoder and channel

#include "top_stim.h"

#include <algorithm>
#include <cmath>

#include "cyb_code.h"

namespace top {

namespace {

uint64_t splitmix64(uint64_t& x) {
  uint64_t z = (x += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

// inverse of the Gaussian tail Q(x), by bisection
double q_inverse(double p) {
  double low = 0.0;
  double high = 10.0;
  for (int i = 0; i < 100; i++) {
    double mid = 0.5 * (low + high);
    double q = 0.5 * std::erfc(mid / std::sqrt(2.0));
    if (q > p) {
      low = mid;
    } else {
      high = mid;
    }
  }
  return 0.5 * (low + high);
}

}  // namespace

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
  double u2 = uniform();
  if (u1 < 1e-300) u1 = 1e-300;
  const double radius = std::sqrt(-2.0 * std::log(u1));
  const double angle = 2.0 * M_PI * u2;
  spare_ = radius * std::sin(angle);
  spare_valid_ = true;
  return radius * std::cos(angle);
}

int Rng::range(int low, int high) {
  const uint64_t span = uint64_t(int64_t(high) - int64_t(low) + 1);
  return int(int64_t(low) + int64_t(next() % span));
}

Encoder::Encoder() : previous_(kBlockBits, 0) {}

void Encoder::restart() { std::fill(previous_.begin(), previous_.end(), 0); }

TxBlockPtr Encoder::next(const std::vector<uint8_t>& payload) {
  auto block = std::make_shared<TxBlock>();
  block->id = next_id_++;
  uint8_t cw[cyb::kCwLen];
  for (int row = 0; row < kRows; row++) {
    for (int p = 0; p < kRows; p++) cw[p] = previous_[p * kCols + row];
    for (int c = 0; c < kPayload; c++) cw[kRows + c] = payload[row * kPayload + c] & 1;
    cyb::encode_row(cw);
    for (int c = 0; c < kCols; c++) block->bits[row * kCols + c] = cw[kRows + c];
  }
  previous_ = block->bits;
  return block;
}

TxBlockPtr Encoder::next_random(Rng& rng) {
  std::vector<uint8_t> payload(kRows * kPayload);
  for (size_t i = 0; i < payload.size(); i += 64) {
    uint64_t word = rng.next();
    for (size_t j = 0; j < 64 && i + j < payload.size(); j++) payload[i + j] = (word >> j) & 1;
  }
  return next(payload);
}

TxBlockPtr Encoder::next_zero() { return next(std::vector<uint8_t>(kRows * kPayload, 0)); }

void channel_awgn(TxBlock& block, double sigma, double scale, Rng& rng) {
  for (int i = 0; i < kBlockBits; i++) {
    const double sent = block.bits[i] ? -1.0 : 1.0;
    const double value = std::nearbyint(scale * (sent + sigma * rng.gauss()));
    block.llr[i] = int8_t(std::clamp(value, -32.0, 31.0));
  }
}

void channel_clean(TxBlock& block, int magnitude) {
  for (int i = 0; i < kBlockBits; i++) {
    block.llr[i] = int8_t(block.bits[i] ? -magnitude : magnitude);
  }
}

double sigma_for_ber(double ber) { return 1.0 / q_inverse(ber); }

int raw_errors(const TxBlock& block) {
  int errors = 0;
  for (int i = 0; i < kBlockBits; i++) {
    if ((block.llr[i] < 0 ? 1 : 0) != block.bits[i]) errors++;
  }
  return errors;
}

}  // namespace top
