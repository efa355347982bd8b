// APB4 driver and register map of cyb_cpr for the harness

#include "cpr_apb.h"

#include <stdexcept>
#include <string>

namespace cpr {
namespace top {

ApbXferPtr ApbDriver::write(uint32_t addr, uint32_t data, uint8_t strb, int64_t access_at) {
  auto xfer = std::make_shared<ApbXfer>();
  xfer->addr = addr;
  xfer->write = true;
  xfer->data = data;
  xfer->strb = strb;
  xfer->access_at = access_at;
  queue_.push_back(xfer);
  return xfer;
}

ApbXferPtr ApbDriver::read(uint32_t addr, int64_t access_at) {
  auto xfer = std::make_shared<ApbXfer>();
  xfer->addr = addr;
  xfer->access_at = access_at;
  queue_.push_back(xfer);
  return xfer;
}

void ApbDriver::drive(uint64_t cycle, PinsIn& pins, Rng& rng) {
  // next transfer, or the one whose access phase is due next cycle
  if (phase_ == kIdle && !queue_.empty() && since_done_ >= spacing_) {
    const ApbXferPtr& next = queue_.front();
    if (next->access_at >= 0 && int64_t(cycle) + 1 > next->access_at) {
      throw std::runtime_error("APB transfer to " + std::to_string(next->addr) +
                               " wanted its access phase in cycle " +
                               std::to_string(next->access_at) + " but the bus was busy");
    }
    if (next->access_at < 0 || int64_t(cycle) + 1 == next->access_at) {
      current_ = next;
      queue_.pop_front();
      // a read carries random write data, which the slave must ignore
      if (!current_->write) current_->data = uint32_t(rng.next());
      current_->prot = uint8_t(rng.next() & 7);
      phase_ = kSetup;
      access_cycles_ = 0;
    }
  }

  if (phase_ == kIdle) {
    pins.psel = false;
    pins.penable = false;
    if (idle_noise_) {
      const uint64_t noise = rng.next();
      pins.paddr = uint32_t(noise & 0xFFF);
      pins.pwrite = (noise >> 12) & 1;
      pins.pstrb = uint8_t((noise >> 16) & 0xF);
      pins.pprot = uint8_t((noise >> 20) & 0x7);
      pins.pwdata = uint32_t(noise >> 32);
    }
    return;
  }
  pins.psel = true;
  pins.penable = phase_ == kAccess;
  pins.paddr = current_->addr;
  pins.pwrite = current_->write;
  pins.pwdata = current_->data;
  pins.pstrb = current_->write ? current_->strb : 0;
  pins.pprot = current_->prot;
}

ApbXferPtr ApbDriver::observe(uint64_t cycle, bool pready, uint32_t prdata, bool pslverr) {
  if (phase_ == kIdle) {
    since_done_++;
    return nullptr;
  }
  if (phase_ == kSetup) {
    phase_ = kAccess;
    return nullptr;
  }
  access_cycles_++;
  if (!pready) return nullptr;
  ApbXferPtr finished = current_;
  finished->done = true;
  finished->rdata = prdata;
  finished->slverr = pslverr;
  finished->access_cycle = cycle;
  current_.reset();
  phase_ = kIdle;
  since_done_ = 0;
  return finished;
}

}  // namespace top
}  // namespace cpr
