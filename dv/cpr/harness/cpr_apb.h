// APB4 driver and register map of cyb_cpr for the harness

#ifndef CPR_APB_H
#define CPR_APB_H

#include <cstdint>
#include <deque>
#include <memory>

#include "cpr_channel.h"
#include "cpr_model.h"

namespace cpr {
namespace top {

enum : uint32_t {
  kRegId = 0x000,
  kRegCaps = 0x004,
  kRegSched = 0x008,
  kRegEst = 0x010,
  kRegFrame = 0x014,
  kRegSeedX = 0x018,
  kRegSeedY = 0x01C,
  kRegCtrl = 0x020,
  kRegCommit = 0x024,
  kRegEpoch = 0x028,
  kRegStatus = 0x02C,
  kRegActEst = 0x030,
  kRegActFrame = 0x034,
  kRegActSeedX = 0x038,
  kRegActSeedY = 0x03C,
  kRegActCtrl = 0x040,
  kRegIrqStatus = 0x050,
  kRegIrqEnable = 0x054,
  kRegCntClear = 0x05C,
  kRegCntBase = 0x100,
};

enum Counter {
  kCntSlipX = 0,
  kCntSlipY,
  kCntAcqX,
  kCntAcqY,
  kCntLossX,
  kCntLossY,
  kCntPilotX,
  kCntPilotY,
  kCntMismX,
  kCntMismY,
  kCntFrames,
  kCntMissing,
  kCntUnexpected,
  kNumCounters,
};

enum : uint32_t {
  kStatusPending = 1,
  kStatusFramed = 2,
  kStatusLockX = 4,
  kStatusLockY = 8,
  kIrqSlipX = 1,
  kIrqSlipY = 2,
  kIrqLossX = 4,
  kIrqLossY = 8,
  kIrqFraming = 16,
};

inline uint32_t counter_lo(int counter) { return kRegCntBase + 8u * uint32_t(counter); }
inline uint32_t counter_hi(int counter) { return counter_lo(counter) + 4u; }

// the settings as software writes them
struct Settings {
  int k = 2;
  int p = 56;
  int v = 4;
  int t = 3;
  int f = 256;
  uint16_t seed_x = 0x7FFF;
  uint16_t seed_y = 0x5A5A;
  bool corr_en = true;
  bool bypass = false;

  uint32_t est_word() const {
    return uint32_t(k) | uint32_t(psel_of(p)) << 4 | uint32_t(v) << 8 | uint32_t(t) << 12;
  }
  uint32_t ctrl_word() const { return uint32_t(corr_en) | uint32_t(bypass) << 1; }
  Framing framing() const {
    Framing framing;
    framing.f = f;
    framing.p = p;
    framing.seed = {{seed_x, seed_y}};
    return framing;
  }
};

struct ApbXfer {
  uint32_t addr = 0;
  bool write = false;
  uint32_t data = 0;
  uint8_t strb = 0xF;
  uint8_t prot = 0;
  int64_t access_at = -1;  // wanted cycle of the access phase, -1 when free

  bool done = false;
  uint32_t rdata = 0;
  bool slverr = false;
  uint64_t access_cycle = 0;
};

using ApbXferPtr = std::shared_ptr<ApbXfer>;

class ApbDriver {
 public:
  ApbXferPtr write(uint32_t addr, uint32_t data, uint8_t strb = 0xF, int64_t access_at = -1);
  ApbXferPtr read(uint32_t addr, int64_t access_at = -1);

  bool idle() const { return phase_ == kIdle && queue_.empty(); }
  bool in_access() const { return phase_ == kAccess; }
  uint64_t access_cycles() const { return access_cycles_; }
  void set_idle_noise(bool on) { idle_noise_ = on; }
  void set_spacing(int cycles) { spacing_ = cycles; }

  void drive(uint64_t cycle, PinsIn& pins, Rng& rng);
  // the transfer that finished in this cycle, if any
  ApbXferPtr observe(uint64_t cycle, bool pready, uint32_t prdata, bool pslverr);

 private:
  enum Phase { kIdle, kSetup, kAccess };
  std::deque<ApbXferPtr> queue_;
  ApbXferPtr current_;
  Phase phase_ = kIdle;
  uint64_t access_cycles_ = 0;
  int spacing_ = 0;
  int since_done_ = 1 << 20;
  bool idle_noise_ = true;
};

}  // namespace top
}  // namespace cpr

#endif
