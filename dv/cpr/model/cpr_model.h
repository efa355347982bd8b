// Cycle-stepped transaction-level model of cyb_cpr

#ifndef CPR_MODEL_H
#define CPR_MODEL_H

#include <array>
#include <cstdint>
#include <memory>

namespace cpr {

constexpr int kLanes = 112;
constexpr int kPols = 2;  // 0 is X, 1 is Y
constexpr int kLatTicks = 34;
constexpr int kDetTicks = 12;
constexpr int kMaxOutEvents = 3;  // one restart and two other events

struct Sym {
  int8_t i = 0;
  int8_t q = 0;
};

// pins in one cycle, sampled at the edge that ends it
struct PinsIn {
  bool rst_n = true;
  bool preset_n = true;

  bool in_valid = false;
  bool in_frame_start = false;
  std::array<std::array<Sym, kLanes>, kPols> in_sym{};  // [pol][lane]

  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0xF;
  uint8_t pprot = 0;
};

// predicted pins during the same cycle. out_sym and out_frame_start and
// out_slip are defined only with out_valid; prdata and pslverr only in an
// APB access phase.
struct PinsOut {
  bool ready = false;

  bool out_valid = false;
  bool out_frame_start = false;
  std::array<std::array<Sym, kLanes>, kPols> out_sym{};
  std::array<bool, kPols> out_lock{};
  std::array<bool, kPols> out_slip{};

  bool pready = false;
  bool pslverr = false;
  uint32_t prdata = 0;

  bool irq = false;
};

// The model is stepped once per clock cycle: outputs() gives the pins
// during the cycle for the given inputs (combinational paths such as prdata
// included), and step() then advances through the edge that ends it. The
// state before the first call is that of a device whose clock has run with
// both resets held low.
class Model {
 public:
  Model();
  ~Model();
  Model(const Model&) = delete;
  Model& operator=(const Model&) = delete;

  PinsOut outputs(const PinsIn& in);
  void step(const PinsIn& in);

  // observation for tests and measurements (not pins)
  struct Probe {
    uint64_t tick = 0;                   // ticks since the datapath reset
    std::array<int, kPols> c_ref{};      // detector reference correction
    std::array<int, kPols> c_out{};      // applied correction at the exit
    std::array<bool, kPols> locked{};
    std::array<int, kPols> queue{};      // events waiting
    int framing = 0;                     // 0 none, 1 confirmed, 2 in doubt
    uint16_t epoch = 0;                  // active epoch

    // the output during the cycle that the next outputs() call gives
    uint64_t out_cycle = 0;              // its input cycle
    // applied phase per lane in units of pi/32, b + 16 (q + c) mod 64, so
    // the symbol was derotated by (out_phase - 8) pi/32
    std::array<std::array<uint8_t, kLanes>, kPols> out_phase{};
    std::array<uint64_t, kPols> events{};  // issued since the datapath reset

    // events applied in that output cycle, in order
    struct OutEvent {
      uint8_t lane = 0;
      uint8_t value = 0;
      bool restart = false;
    };
    std::array<int, kPols> out_event_count{};
    std::array<std::array<OutEvent, kMaxOutEvents>, kPols> out_events{};
  };
  Probe probe() const;

 private:
  struct State;
  std::unique_ptr<State> state_;
};

}  // namespace cpr

#endif
