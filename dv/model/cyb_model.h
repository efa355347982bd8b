// Cycle-stepped transaction-level model of cyb_sdfec

#ifndef CYB_MODEL_H
#define CYB_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <vector>

#include "cyb_code.h"
#include "cyb_consts.h"

namespace cyb {

constexpr int kStatusBits = 91;

// pins in one cycle
struct PinsIn {
  bool rst_n = true;
  bool preset_n = true;

  bool in_valid = false;
  bool in_block_start = false;
  int8_t in_llr[kGroupRows][kBlkCols] = {};  // -32 .. 31

  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0xF;
  uint8_t pprot = 0;
};

struct Status {
  uint16_t epoch = 0;
  bool chain_start = false;
  bool chain_next = false;
  bool chain_end = false;
  uint8_t uncorr[kNumStages] = {};
  uint16_t corr_ones = 0;
  uint16_t corr_zeros = 0;
};

// status_t as packed in the package, bit i in word i / 32
std::array<uint32_t, 3> pack_status(const Status& status);

// predicted pins in the same cycle; out_data, status and prdata are
// defined only where their qualifier says so
struct PinsOut {
  bool ready = false;

  bool out_valid = false;
  bool out_block_start = false;
  uint8_t out_data[kGroupRows][kPayloadCols] = {};

  bool status_valid = false;
  Status status;

  bool pready = false;
  bool pslverr = false;
  bool prdata_defined = false;  // read access phase outside reset
  uint32_t prdata = 0;

  bool irq = false;

  // for messages: block and row group on the output, -1 when none
  int64_t out_block = -1;
  int out_group = -1;
};

struct Profile {
  int tp[kNumSoft];
  int alpha[kNumSoft];
  int beta[kNumSoft];
  bool hard_en[kNumHard];
  bool anchor[kNumHard];
  bool bypass;
};

Profile default_profile(int tp_lanes);

// pass schedule; the defaults are the design's, other values serve sweeps
struct Schedule {
  int l_soft = kLSoft;
  int l_hard = kLHard;
  int e_gap[kNumStages - 1] = {kEGap[0], kEGap[1], kEGap[2], kEGap[3]};

  constexpr int offset(int stage) const {  // stage 0 .. 4
    int o = 0;
    for (int s = 0; s < stage; s++) o += 2 * kSlotTicks + e_gap[s];
    return o;
  }
  constexpr int lat_ticks() const { return offset(kNumStages - 1) + 2 * kSlotTicks + l_hard; }
  constexpr int flush_blocks() const { return (lat_ticks() + kSlotTicks - 1) / kSlotTicks; }
};

static_assert(Schedule().offset(kNumStages - 1) == kOffset[kNumStages - 1], "stage offsets");
static_assert(Schedule().lat_ticks() == kLatTicks, "LAT_TICKS");
static_assert(Schedule().flush_blocks() == kFlushBlocks, "FLUSH_BLOCKS");

// Decoding-rule variants for the correction sweeps. The defaults are the
// specified rules, and only they describe the design.
struct Variant {
  bool mark = false;          // bit marking in the stages of mark_stages
  unsigned mark_stages = 3;   // bit 0 stage 4, bit 1 stage 5
  int mark_threshold = 0;     // |L + W_R + W_C| at or above this
  int anchor_max = 1;         // most corrections that still set an anchor
  bool fresh_only = true;     // anchor guard only on tiles that the previous
                              // column pass wrote before the row pass read them
  bool subtract_input = false;  // extrinsic w = r' - r where C differs
  bool exempt_own = true;     // the specified guard: the bit that the anchoring
                              // row decode flipped is let through at
                              // d <= L_HARD - 18; off gives a lower limit on d
};

// Optional view of the datapath for diagnostics. Pass numbers are
// 2 * stage + 1 for a column pass, stage 0 .. 4, so R1 is 0 and C5 is 9.
class Observer {
 public:
  virtual ~Observer() = default;
  // a decision of block `slot` changed (soft fields before the R4 copy, the plane after)
  virtual void decision_changed(int64_t slot, int row, int col, int pass) = 0;
  // a soft stage decoded codeword `codeword` of `pair`
  virtual void soft_decoded(int stage, int64_t pair, int codeword, const SoftIn& in,
                            const SoftOut& out) = 0;
  // a hard stage decoded a codeword from `dec`; refused is set when a guard failed it
  virtual void hard_decoded(int stage, int64_t pair, int codeword, const uint8_t dec[kCwLen],
                            const HardOut& out, bool refused) = 0;
};

class Core;
class Control;

class Model {
 public:
  explicit Model(int tp_lanes, const Schedule& schedule = Schedule(),
                 const Variant& variant = Variant());
  ~Model();
  Model(const Model&) = delete;
  Model& operator=(const Model&) = delete;

  // one clock cycle: outputs during the cycle, then the closing edge
  PinsOut step(const PinsIn& in);

  uint64_t cycle() const { return cycle_; }
  int tp_lanes() const { return tp_lanes_; }
  const Schedule& schedule() const { return schedule_; }

  // counter values as software would read them (48 bits)
  uint64_t counter(int index) const;
  const Profile& active_profile() const;
  uint16_t epoch() const;

  void set_observer(Observer* observer);

 private:
  int tp_lanes_;
  Schedule schedule_;
  uint64_t cycle_ = 0;
  std::unique_ptr<Core> core_;
  std::unique_ptr<Control> control_;

  // reset input history, bit 0 is the previous cycle
  uint32_t rst_history_ = 0;
  uint32_t preset_history_ = 0;

  struct PendingOutput {
    uint64_t cycle;
    PinsOut pins;
  };
  std::deque<PendingOutput> outputs_;

  struct PendingEvent {
    uint64_t cycle;  // counted at the edge that ends this cycle
    bool missing;
    bool misplaced;
  };
  std::deque<PendingEvent> events_;
};

}  // namespace cyb

#endif
