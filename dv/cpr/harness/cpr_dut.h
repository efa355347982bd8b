// cyb_cpr or a second model behind the model's pin structs

#ifndef CPR_DUT_H
#define CPR_DUT_H

#include <cstdint>
#include <memory>

#include "cpr_model.h"

namespace cpr {
namespace top {

class Dut {
 public:
  // random_init gives the design a seeded two-state random start
  Dut(uint64_t seed, bool random_init);
  ~Dut();

  static const char* kind();
  void drive(const PinsIn& in);
  // pins during the cycle, after drive()
  PinsOut sample();
  // the edge that ends the cycle
  void edge();
  // design assertions enabled, and whether one has failed
  void assertions(bool on);
  bool assertion_failed() const;
  void final();

 private:
  struct Impl;
  std::unique_ptr<Impl> impl_;
};

}  // namespace top
}  // namespace cpr

#endif
