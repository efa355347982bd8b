// cyb_sdfec behind the model's pin structs

#ifndef TOP_DUT_H
#define TOP_DUT_H

#include <array>
#include <cstdint>
#include <memory>

#include "cyb_model.h"

class VerilatedContext;

namespace top {

class Dut {
 public:
  explicit Dut(VerilatedContext* context);
  ~Dut();

  void drive(const cyb::PinsIn& in);
  void eval();
  bool ready() const;
  // outputs during the current cycle; status_raw holds status_o as packed
  cyb::PinsOut sample(std::array<uint32_t, 3>& status_raw) const;
  void edge();
  void final();

 private:
  struct Impl;
  std::unique_ptr<Impl> impl_;
};

cyb::Status unpack_status(const std::array<uint32_t, 3>& raw);

}  // namespace top

#endif
