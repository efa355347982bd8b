// Ingress classification and output timing, straight from the specification

#ifndef TOP_TRACK_H
#define TOP_TRACK_H

#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "cyb_consts.h"
#include "top_stim.h"

namespace top {

constexpr int kLatTicks = cyb::kLatTicks;
constexpr int kRegCycles = cyb::kRIn + cyb::kROut;
constexpr int kFlushBlocks = cyb::kFlushBlocks;

struct Beat {
  bool block_start = false;
  TxBlockPtr block;  // null for junk rows
  int group = 0;
  uint64_t junk = 0;  // seed of the junk rows
};

struct Slot {
  uint64_t start_cycle = 0;
  bool aborted = false;
  bool chain_start = false;
  bool chain_next = false;
  bool chain_end = false;
  int64_t predecessor = -1;  // slot of the previous block of the chain
  uint16_t epoch = 0;
  TxBlockPtr block;  // set when all 18 rows came from one sent block in order
  bool consistent = true;
  uint64_t tick_cycle[kGroups] = {};
};

struct Expected {
  int64_t slot = -1;
  int group = 0;
  bool block_start = false;
  bool status_valid = false;
  uint64_t in_cycle = 0;
};

enum class Taken { kTick, kFiller, kDiscarded };

class Tracker {
 public:
  // datapath reset active in this cycle: everything in flight is gone
  void datapath_reset(uint64_t cycle);
  // a taken cycle; epoch is the one a block accepted in this cycle gets
  Taken taken(uint64_t cycle, const Beat& beat, bool block_start, uint16_t epoch);
  // output expected in this cycle, if any (removes it)
  bool expected_at(uint64_t cycle, Expected& out);
  // output already known to be due in a later cycle, without removing it
  const Expected* due_at(uint64_t cycle) const {
    auto it = expected_.find(cycle);
    return it == expected_.end() ? nullptr : &it->second;
  }
  const Slot& slot(int64_t index) const { return slots_.at(size_t(index)); }
  int64_t slots() const { return int64_t(slots_.size()); }
  uint64_t ticks() const { return ticks_.size(); }
  uint64_t missing() const { return missing_; }
  uint64_t misplaced() const { return misplaced_; }
  // slots accepted but not yet delivered, flush blocks included
  int64_t in_flight() const;
  bool outputs_pending() const { return !expected_.empty(); }
  int64_t delivered() const { return delivered_; }

 private:
  enum State { kHunt, kLocked, kExpect, kFill };
  struct Tick {
    uint64_t cycle;
    int64_t slot;
    int group;
  };

  void tick(uint64_t cycle, int64_t slot, int group);

  State state_ = kHunt;
  int group_ = 0;
  std::vector<Slot> slots_;
  std::vector<Tick> ticks_;
  std::map<uint64_t, Expected> expected_;
  int64_t delivered_ = 0;
  uint64_t missing_ = 0;
  uint64_t misplaced_ = 0;
};

}  // namespace top

#endif
