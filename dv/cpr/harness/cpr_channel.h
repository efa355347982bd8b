// Seeded 16QAM channel with pilots and framing for the carrier recovery harness

#ifndef CPR_CHANNEL_H
#define CPR_CHANNEL_H

#include <array>
#include <bitset>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <vector>

#include "cpr_model.h"

namespace cpr {
namespace top {

constexpr int kAmp = 16;
constexpr int kLanes = cpr::kLanes;
constexpr int kPols = cpr::kPols;

using Lanes = std::array<Sym, kLanes>;
using PolLanes = std::array<Lanes, kPols>;

// xoshiro256** seeded through splitmix64, so runs repeat on every host
class Rng {
 public:
  explicit Rng(uint64_t seed = 1);
  uint64_t next();
  double uniform();  // [0, 1)
  double gauss();
  int range(int low, int high);  // inclusive
  bool chance(double p) { return uniform() < p; }

 private:
  uint64_t state_[4];
  bool spare_valid_ = false;
  double spare_ = 0.0;
};

// the framer's F in cycles, P in symbols and PRBS seeds
struct Framing {
  int f = 256;
  int p = 56;
  std::array<uint16_t, kPols> seed{{0x7FFF, 0x5A5A}};
};

// one input cycle as the channel made it
struct SentCycle {
  uint64_t index = 0;        // cycle number in the channel's stream
  int64_t frame = -1;        // channel frame, -1 before the first
  int frame_cycle = 0;       // fc in the channel's own framing
  bool frame_start = false;  // the pin
  bool known = false;        // sent holds the points behind in
  PolLanes in{};             // pins
  PolLanes sent{};           // constellation points
  std::bitset<kLanes> pilot;
};

enum class Input { kQam, kZero, kSaturated, kRandom };

struct ChannelConfig {
  double es_n0_db = 25.0;  // below 0 turns the noise off
  double linewidth = 0.0;  // linewidth times symbol period
  double frequency = 0.0;  // offset in cycles per symbol
  double phase = 0.0;      // common phase at symbol 0, radians
  std::array<double, kPols> pol_phase{{0.0, 0.0}};
  double gain = 1.0;
  Input input = Input::kQam;
  int frames_after = 0;  // cycles before the first frame start
};

class Channel {
 public:
  Channel(uint64_t seed, const ChannelConfig& config);

  ChannelConfig& config() { return config_; }
  const Framing& framing() const { return framing_; }

  // framing of the frames that start at frame number `frame` or later
  void plan_framing(int64_t frame, const Framing& framing) { plan_[frame] = framing; }
  // runs `action` just before cycle `index` is made
  void at_cycle(uint64_t index, std::function<void(Channel&)> action);
  // phase step of `radians` from symbol `position` on, for polarizations in `mask`
  void jump(uint64_t position, double radians, int mask = 3);

  // framing faults, each for the next frame boundary or this cycle
  void drop_next_start() { drop_next_ = true; }
  void stray_start_here() { stray_here_ = true; }
  void restart_frame_here() { restart_here_ = true; }

  const SentCycle& peek(size_t ahead = 0);
  SentCycle take();
  uint64_t next_index() const { return next_index_; }  // of the next cycle to take
  uint64_t made() const { return made_; }              // of the next cycle to make
  int64_t frame() const { return frame_; }             // of the last cycle made
  // the next cycle to make that opens a frame, unless a fault moves it
  uint64_t next_boundary() const;
  // whether a cycle made but not yet taken, from `index` on, opens a frame
  bool boundary_made_from(uint64_t index) const;

 private:
  SentCycle make();
  Sym received(const Sym& point, double phase);

  ChannelConfig config_;
  Rng rng_;
  Rng noise_rng_;
  Framing framing_;
  std::map<int64_t, Framing> plan_;
  std::multimap<uint64_t, std::function<void(Channel&)>> actions_;
  std::multimap<uint64_t, std::pair<double, int>> jumps_;
  std::deque<SentCycle> ahead_;
  uint64_t next_index_ = 0;  // of the next cycle to make
  uint64_t made_ = 0;
  int64_t frame_ = -1;
  int frame_cycle_ = 0;
  std::array<uint16_t, kPols> prbs_{};
  double wiener_ = 0.0;
  std::array<double, kPols> jump_phase_{{0.0, 0.0}};
  bool drop_next_ = false;
  bool stray_here_ = false;
  bool restart_here_ = false;
};

// symbol helpers
Sym rotate_quarter(const Sym& x, int k);              // (-j)^k
int nearest_rotation(const Sym& y, const Sym& sent);  // k with y nearest rotq(sent, k)
bool same(const Sym& a, const Sym& b);
int psel_of(int p);  // 28 -> 0 ... 224 -> 3

}  // namespace top
}  // namespace cpr

#endif
