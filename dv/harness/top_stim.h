// Top-level stimulus: random numbers, staircase encoder and channel

#ifndef TOP_STIM_H
#define TOP_STIM_H

#include <cstdint>
#include <memory>
#include <vector>

namespace top {

constexpr int kRows = 216;
constexpr int kCols = 216;
constexpr int kPayload = 180;
constexpr int kGroups = 18;
constexpr int kGroupRows = 12;
constexpr int kBlockBits = kRows * kCols;

// xoshiro256**, seeded through splitmix64, so runs repeat on every host
class Rng {
 public:
  explicit Rng(uint64_t seed = 1);
  uint64_t next();
  uint32_t next32() { return uint32_t(next() >> 32); }
  double uniform();  // [0, 1)
  double gauss();
  int range(int low, int high);  // inclusive
  bool chance(double p) { return uniform() < p; }

 private:
  uint64_t state_[4];
  bool spare_valid_ = false;
  double spare_ = 0.0;
};

struct TxBlock {
  uint64_t id = 0;
  std::vector<uint8_t> bits;  // row-major, 216 x 216
  std::vector<int8_t> llr;    // row-major, -32 .. 31

  TxBlock() : bits(kBlockBits, 0), llr(kBlockBits, 0) {}
  uint8_t bit(int row, int col) const { return bits[row * kCols + col]; }
  int8_t& llr_at(int row, int col) { return llr[row * kCols + col]; }
  int8_t llr_at(int row, int col) const { return llr[row * kCols + col]; }
};

using TxBlockPtr = std::shared_ptr<TxBlock>;

// staircase encoder: row i of B(k) completes codeword [column i of B(k-1), row i of B(k)]
class Encoder {
 public:
  Encoder();
  void restart();  // predecessor becomes the all-zero block
  TxBlockPtr next(const std::vector<uint8_t>& payload);  // 216 x 180
  TxBlockPtr next_random(Rng& rng);
  TxBlockPtr next_zero();
  const std::vector<uint8_t>& previous() const { return previous_; }

 private:
  std::vector<uint8_t> previous_;
  uint64_t next_id_ = 0;
};

// BPSK over AWGN, LLR = round(scale * y) limited to -32 .. 31
void channel_awgn(TxBlock& block, double sigma, double scale, Rng& rng);
// noise-free LLRs of the given magnitude
void channel_clean(TxBlock& block, int magnitude);
// sigma giving a raw BER of ber for unit-amplitude BPSK
double sigma_for_ber(double ber);
// LLR sign errors against the sent bits (zero counts as bit 0)
int raw_errors(const TxBlock& block);

}  // namespace top

#endif
