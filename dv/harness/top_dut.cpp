// Verilated cyb_sdfec behind the model's pin structs

#include "top_dut.h"

#include <memory>

#include "Vcyb_sdfec.h"
#include "verilated.h"

namespace top {

namespace {

constexpr int kLlrBits = 6;

uint32_t field(const std::array<uint32_t, 3>& raw, int low, int width) {
  uint64_t word = raw[low / 32];
  if (low / 32 + 1 < 3) word |= uint64_t(raw[low / 32 + 1]) << 32;
  return uint32_t((word >> (low % 32)) & ((1ull << width) - 1));
}

}  // namespace

struct Dut::Impl {
  VerilatedContext* context;
  std::unique_ptr<Vcyb_sdfec> top;
};

Dut::Dut(VerilatedContext* context) : impl_(new Impl{context, std::make_unique<Vcyb_sdfec>(context)}) {
  impl_->top->clk_i = 0;
  impl_->top->rst_ni = 0;
  impl_->top->presetn_i = 0;
}

Dut::~Dut() = default;

void Dut::drive(const cyb::PinsIn& in) {
  auto& top_ = impl_->top;
  top_->rst_ni = in.rst_n;
  top_->presetn_i = in.preset_n;
  top_->in_valid_i = in.in_valid;
  top_->in_block_start_i = in.in_block_start;

  // in_llr_i[r][c] is bits (r * 216 + c) * 6 +: 6
  auto& llr = top_->in_llr_i;
  constexpr int kWords = (cyb::kGroupRows * cyb::kBlkCols * kLlrBits + 31) / 32;
  for (int w = 0; w < kWords; w++) llr[w] = 0;
  int bit = 0;
  for (int r = 0; r < cyb::kGroupRows; r++) {
    for (int c = 0; c < cyb::kBlkCols; c++) {
      uint64_t value = uint64_t(uint8_t(in.in_llr[r][c]) & 0x3F) << (bit % 32);
      llr[bit / 32] |= uint32_t(value);
      if ((bit % 32) + kLlrBits > 32) llr[bit / 32 + 1] |= uint32_t(value >> 32);
      bit += kLlrBits;
    }
  }

  top_->paddr_i = in.paddr & 0xFFF;
  top_->psel_i = in.psel;
  top_->penable_i = in.penable;
  top_->pwrite_i = in.pwrite;
  top_->pwdata_i = in.pwdata;
  top_->pstrb_i = in.pstrb & 0xF;
  top_->pprot_i = in.pprot & 0x7;
}

void Dut::eval() { impl_->top->eval(); }

bool Dut::ready() const { return impl_->top->ready_o; }

cyb::PinsOut Dut::sample(std::array<uint32_t, 3>& status_raw) const {
  const auto& top_ = impl_->top;
  cyb::PinsOut out;
  out.ready = top_->ready_o;
  out.out_valid = top_->out_valid_o;
  out.out_block_start = top_->out_block_start_o;
  const auto& data = top_->out_data_o;
  for (int r = 0; r < cyb::kGroupRows; r++) {
    for (int c = 0; c < cyb::kPayloadCols; c++) {
      const int bit = r * cyb::kPayloadCols + c;
      out.out_data[r][c] = (data[bit / 32] >> (bit % 32)) & 1;
    }
  }
  out.status_valid = top_->status_valid_o;
  for (int w = 0; w < 3; w++) status_raw[w] = top_->status_o[w];
  status_raw[2] &= (1u << (cyb::kStatusBits - 64)) - 1;
  out.status = unpack_status(status_raw);
  out.pready = top_->pready_o;
  out.pslverr = top_->pslverr_o;
  out.prdata = top_->prdata_o;
  out.irq = top_->irq_o;
  return out;
}

void Dut::edge() {
  impl_->context->timeInc(1);
  impl_->top->clk_i = 1;
  impl_->top->eval();
  impl_->context->timeInc(1);
  impl_->top->clk_i = 0;
  impl_->top->eval();
}

void Dut::final() { impl_->top->final(); }

// status_t: epoch, chain_start, chain_next, chain_end, uncorr[4:0], corr_ones, corr_zeros
cyb::Status unpack_status(const std::array<uint32_t, 3>& raw) {
  cyb::Status status;
  status.corr_zeros = uint16_t(field(raw, 0, 16));
  status.corr_ones = uint16_t(field(raw, 16, 16));
  for (int s = 0; s < cyb::kNumStages; s++) status.uncorr[s] = uint8_t(field(raw, 32 + 8 * s, 8));
  status.chain_end = field(raw, 72, 1);
  status.chain_next = field(raw, 73, 1);
  status.chain_start = field(raw, 74, 1);
  status.epoch = uint16_t(field(raw, 75, 16));
  return status;
}

}  // namespace top
