// Verilated cyb_cpr behind the model's pin structs

#include "cpr_dut.h"

#include "Vcyb_cpr.h"
#include "verilated.h"
#if VM_COVERAGE
#include "coverage_dump.h"
#endif

namespace cpr {
namespace top {

struct Dut::Impl {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vcyb_cpr> top;
};

// Every bench has its own context, because Verilator takes no second model
// into a context whose time has moved.
Dut::Dut(uint64_t seed, bool random_init) : impl_(new Impl) {
  impl_->context.reset(new VerilatedContext);
  impl_->context->fatalOnError(false);
  if (random_init) {
    impl_->context->randReset(2);
    impl_->context->randSeed(int(seed % 1000000) + 17);
  }
  impl_->context->assertOn(false);
  impl_->top.reset(new Vcyb_cpr(impl_->context.get()));
  impl_->top->clk_i = 0;
  impl_->top->rst_ni = 0;
  impl_->top->presetn_i = 0;
  impl_->top->eval();
}

Dut::~Dut() = default;

const char* Dut::kind() { return "cyb_cpr"; }

void Dut::drive(const PinsIn& in) {
  Vcyb_cpr& top = *impl_->top;
  top.rst_ni = in.rst_n;
  top.presetn_i = in.preset_n;
  top.in_valid_i = in.in_valid;
  top.in_frame_start_i = in.in_frame_start;
  for (int lane = 0; lane < kLanes; lane += 2) {
    uint32_t word_x = 0;
    uint32_t word_y = 0;
    for (int half = 0; half < 2; half++) {
      const Sym& x = in.in_sym[0][size_t(lane + half)];
      const Sym& y = in.in_sym[1][size_t(lane + half)];
      word_x |= ((uint32_t(uint8_t(x.i)) << 8) | uint8_t(x.q)) << (16 * half);
      word_y |= ((uint32_t(uint8_t(y.i)) << 8) | uint8_t(y.q)) << (16 * half);
    }
    top.in_x_i[size_t(lane / 2)] = word_x;
    top.in_y_i[size_t(lane / 2)] = word_y;
  }
  top.paddr_i = in.paddr & 0xFFF;
  top.psel_i = in.psel;
  top.penable_i = in.penable;
  top.pwrite_i = in.pwrite;
  top.pwdata_i = in.pwdata;
  top.pstrb_i = in.pstrb & 0xF;
  top.pprot_i = in.pprot & 0x7;
  top.eval();
}

PinsOut Dut::sample() {
  const Vcyb_cpr& top = *impl_->top;
  PinsOut out;
  out.ready = top.ready_o;
  out.out_valid = top.out_valid_o;
  out.out_frame_start = top.out_frame_start_o;
  for (int lane = 0; lane < kLanes; lane++) {
    const uint32_t x = top.out_x_o[size_t(lane / 2)] >> (16 * (lane % 2));
    const uint32_t y = top.out_y_o[size_t(lane / 2)] >> (16 * (lane % 2));
    out.out_sym[0][size_t(lane)] = Sym{int8_t(x >> 8), int8_t(x)};
    out.out_sym[1][size_t(lane)] = Sym{int8_t(y >> 8), int8_t(y)};
  }
  for (int pol = 0; pol < kPols; pol++) {
    out.out_lock[size_t(pol)] = (top.out_lock_o >> pol) & 1;
    out.out_slip[size_t(pol)] = (top.out_slip_o >> pol) & 1;
  }
  out.pready = top.pready_o;
  out.pslverr = top.pslverr_o;
  out.prdata = top.prdata_o;
  out.irq = top.irq_o;
  return out;
}

void Dut::edge() {
  VerilatedContext& context = *impl_->context;
  context.timeInc(1);
  impl_->top->clk_i = 1;
  impl_->top->eval();
  context.timeInc(1);
  impl_->top->clk_i = 0;
  impl_->top->eval();
}

void Dut::assertions(bool on) { impl_->context->assertOn(on); }

bool Dut::assertion_failed() const { return impl_->context->gotError(); }

// The counters are written before final(), which frees the separately
// Verilated metric blocks' models and with them their counters.
void Dut::final() {
#if VM_COVERAGE
  coverage_dump(impl_->context.get());
#endif
  impl_->top->final();
}

}  // namespace top
}  // namespace cpr
