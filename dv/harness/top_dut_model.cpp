// A second reference model in place of cyb_sdfec, to check the harness itself

#include <memory>

#include "top_dut.h"

namespace top {

struct Dut::Impl {
  cyb::Model model;
  cyb::PinsIn in;
  cyb::PinsOut out;
  bool stepped = false;
  bool rst_history[2] = {false, false};  // inputs of the two previous cycles
};

Dut::Dut(VerilatedContext*) : impl_(new Impl{cyb::Model(TP_LANES)}) {}

Dut::~Dut() = default;

void Dut::drive(const cyb::PinsIn& in) { impl_->in = in; }

void Dut::eval() {}

// ready_o follows the datapath reset two cycles late and no input of the cycle
bool Dut::ready() const { return impl_->rst_history[1]; }

cyb::PinsOut Dut::sample(std::array<uint32_t, 3>& status_raw) const {
  if (!impl_->stepped) {
    impl_->out = impl_->model.step(impl_->in);
    impl_->stepped = true;
  }
  status_raw = cyb::pack_status(impl_->out.status);
  return impl_->out;
}

void Dut::edge() {
  std::array<uint32_t, 3> unused;
  sample(unused);
  impl_->stepped = false;
  impl_->rst_history[1] = impl_->rst_history[0];
  impl_->rst_history[0] = impl_->in.rst_n;
}

void Dut::final() {}

}  // namespace top
