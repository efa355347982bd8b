// APB4 bus-functional driver for the harness

#ifndef TOP_APB_H
#define TOP_APB_H

#include <cstdint>
#include <deque>
#include <memory>

#include "cyb_model.h"
#include "top_stim.h"

namespace top {

// register offsets, from the register map
enum : uint32_t {
  kRegId = 0x000,
  kRegCaps = 0x004,
  kRegSched = 0x008,
  kRegSoft1 = 0x010,
  kRegHard = 0x01C,
  kRegBypass = 0x020,
  kRegCommit = 0x024,
  kRegEpoch = 0x028,
  kRegActSoft1 = 0x030,
  kRegActHard = 0x03C,
  kRegActBypass = 0x040,
  kRegIrqStatus = 0x050,
  kRegIrqEnable = 0x054,
  kRegIrqCfg = 0x058,
  kRegCntClear = 0x05C,
  kRegCntBase = 0x100,
};

enum Counter {
  kCntUnc1 = 0,
  kCntOnes = 5,
  kCntZeros = 6,
  kCntBlocks = 7,
  kCntFlagged = 8,
  kCntMissing = 9,
  kCntMisplaced = 10,
  kNumCounters = 11,
};

inline uint32_t counter_lo(int counter) { return kRegCntBase + 8u * uint32_t(counter); }
inline uint32_t counter_hi(int counter) { return counter_lo(counter) + 4u; }

struct ApbXfer {
  uint32_t addr = 0;
  bool write = false;
  uint32_t data = 0;
  uint8_t strb = 0xF;
  uint8_t prot = 0;
  int64_t access_at = -1;  // wanted cycle of the first access phase, -1 when free

  bool done = false;
  uint32_t rdata = 0;
  bool slverr = false;
  uint64_t setup_cycle = 0;
  uint64_t done_cycle = 0;
};

using ApbXferPtr = std::shared_ptr<ApbXfer>;

class ApbDriver {
 public:
  ApbXferPtr push(const ApbXfer& xfer);
  // queues a transfer whose handle the caller already holds
  void enqueue(const ApbXferPtr& xfer) { queue_.push_back(xfer); }
  ApbXferPtr write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  ApbXferPtr read(uint32_t addr);
  // transfer whose access phase starts in the given cycle
  ApbXferPtr write_at(int64_t access_cycle, uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  ApbXferPtr read_at(int64_t access_cycle, uint32_t addr);

  bool idle() const { return phase_ == kIdle && queue_.empty(); }
  bool bus_idle() const { return phase_ == kIdle; }
  bool in_access() const { return phase_ == kAccess; }
  uint64_t access_cycles() const { return access_cycles_; }
  const ApbXferPtr& current() const { return current_; }

  // random address and data on an idle bus, which the slave must ignore
  void set_idle_noise(bool on) { idle_noise_ = on; }
  // idle cycles between transfers
  void set_spacing(int cycles) { spacing_ = cycles; }

  void drive(uint64_t cycle, cyb::PinsIn& pins, Rng& rng);
  // the transfer finished in this cycle, if any
  ApbXferPtr observe(uint64_t cycle, bool pready, uint32_t prdata, bool pslverr);
  void clear();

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

#endif
