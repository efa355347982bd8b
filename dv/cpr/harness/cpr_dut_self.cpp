// A second reference model in place of cyb_cpr, to check the harness itself

#include "cpr_dut.h"

namespace cpr {
namespace top {

struct Dut::Impl {
  Model model;
  PinsIn in;
};

Dut::Dut(uint64_t, bool) : impl_(new Impl) {}

Dut::~Dut() = default;

const char* Dut::kind() { return "second model"; }

void Dut::drive(const PinsIn& in) { impl_->in = in; }

PinsOut Dut::sample() { return impl_->model.outputs(impl_->in); }

void Dut::edge() { impl_->model.step(impl_->in); }

void Dut::assertions(bool) {}

bool Dut::assertion_failed() const { return false; }

void Dut::final() {}

}  // namespace top
}  // namespace cpr
