// Ingress classification and output timing, straight from the specification

#include "top_track.h"

namespace top {

void Tracker::datapath_reset(uint64_t cycle) {
  state_ = kHunt;
  group_ = 0;
  slots_.clear();
  ticks_.clear();
  delivered_ = 0;
  expected_.erase(expected_.lower_bound(cycle), expected_.end());
}

void Tracker::tick(uint64_t cycle, int64_t slot, int group) {
  ticks_.push_back(Tick{cycle, slot, group});
  slots_[size_t(slot)].tick_cycle[group] = cycle;

  // row group leaving with this tick
  const int64_t index = int64_t(ticks_.size()) - 1 - kLatTicks;
  if (index < 0) return;
  const Tick& source = ticks_[size_t(index)];
  if (slots_[size_t(source.slot)].aborted) return;
  Expected e;
  e.slot = source.slot;
  e.group = source.group;
  e.block_start = source.group == 0;
  e.status_valid = source.group == kGroups - 1;
  e.in_cycle = source.cycle;
  expected_[cycle + kRegCycles] = e;
}

Taken Tracker::taken(uint64_t cycle, const Beat& beat, bool block_start, uint16_t epoch) {
  auto open_slot = [&](bool chain_start) {
    Slot slot;
    slot.start_cycle = cycle;
    slot.chain_start = chain_start;
    slot.epoch = epoch;
    if (!chain_start) {
      slot.predecessor = int64_t(slots_.size()) - 1;
      slot.chain_next = slots_.back().chain_start;
    }
    slot.block = beat.block;
    slot.consistent = beat.block != nullptr && beat.group == 0;
    slots_.push_back(slot);
    tick(cycle, int64_t(slots_.size()) - 1, 0);
  };
  auto add_row = [&](int group) {
    Slot& slot = slots_.back();
    if (beat.block != slot.block || beat.group != group) slot.consistent = false;
    tick(cycle, int64_t(slots_.size()) - 1, group);
  };

  switch (state_) {
    case kHunt:
      if (!block_start) return Taken::kDiscarded;
      open_slot(true);
      state_ = kLocked;
      group_ = 1;
      return Taken::kTick;

    case kExpect:
      if (!block_start) {
        missing_++;
        slots_.back().chain_end = true;
        state_ = kHunt;
        return Taken::kDiscarded;
      }
      open_slot(false);
      state_ = kLocked;
      group_ = 1;
      return Taken::kTick;

    case kLocked:
      if (!block_start) {
        add_row(group_);
        if (group_ == kGroups - 1) {
          state_ = kExpect;
        } else {
          group_++;
        }
        return Taken::kTick;
      } else {
        misplaced_++;
        Slot& slot = slots_.back();
        slot.aborted = true;
        slot.consistent = false;
        if (slot.predecessor >= 0) slots_[size_t(slot.predecessor)].chain_end = true;
        tick(cycle, int64_t(slots_.size()) - 1, group_);
        if (group_ == kGroups - 1) {
          state_ = kHunt;
        } else {
          state_ = kFill;
          group_++;
        }
        return Taken::kFiller;
      }

    case kFill:
      if (block_start) misplaced_++;
      tick(cycle, int64_t(slots_.size()) - 1, group_);
      if (group_ == kGroups - 1) {
        state_ = kHunt;
      } else {
        group_++;
      }
      return Taken::kFiller;
  }
  return Taken::kDiscarded;
}

bool Tracker::expected_at(uint64_t cycle, Expected& out) {
  auto it = expected_.find(cycle);
  if (it == expected_.end()) return false;
  out = it->second;
  expected_.erase(it);
  if (out.status_valid) delivered_++;
  return true;
}

int64_t Tracker::in_flight() const {
  int64_t blocks = 0;
  for (const Slot& slot : slots_) {
    if (!slot.aborted) blocks++;
  }
  // the slot still arriving counts too
  return blocks - delivered_;
}

}  // namespace top
