// Cycle-stepped transaction-level model of cyb_sdfec

#include "cyb_model.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

namespace cyb {

namespace {

constexpr int kBlkPositions = kBlkRows * kBlkCols;
constexpr int kStatusWords = 3;

enum class IngressState { kHunt, kLocked, kExpect, kFill };

uint8_t plane_decision(int llr, int ext_row, int ext_col) {
  return (llr + ext_row + ext_col) < 0 ? 1 : 0;
}

}  // namespace

Profile default_profile(int tp_lanes) {
  Profile p{};
  for (int s = 0; s < kNumSoft; s++) {
    p.tp[s] = std::min(kTpDefault[s], tp_lanes);
    p.alpha[s] = kAlphaDefault[s];
    p.beta[s] = kBetaDefault[s];
  }
  for (int h = 0; h < kNumHard; h++) {
    p.hard_en[h] = ((kHardDefault >> h) & 1u) != 0;
    p.anchor[h] = ((kHardDefault >> (kNumHard + h)) & 1u) != 0;
  }
  p.bypass = false;
  return p;
}

std::array<uint32_t, kStatusWords> pack_status(const Status& status) {
  std::array<uint32_t, kStatusWords> words{};
  int bit = 0;
  auto put = [&](uint32_t value, int width) {
    for (int i = 0; i < width; i++, bit++) {
      if ((value >> i) & 1u) words[bit / 32] |= 1u << (bit % 32);
    }
  };
  // least significant field first
  put(status.corr_zeros, 16);
  put(status.corr_ones, 16);
  for (int s = 0; s < kNumStages; s++) put(status.uncorr[s], 8);
  put(status.chain_end, 1);
  put(status.chain_next, 1);
  put(status.chain_start, 1);
  put(status.epoch, 16);
  return words;
}

// ---------------------------------------------------------------------------
// datapath, one call per taken cycle

struct BlockStore {
  int64_t slot = 0;
  bool aborted = false;
  bool chain_start = false;
  bool chain_next = false;
  bool chain_end = false;
  Profile profile{};
  uint16_t epoch = 0;

  std::vector<int8_t> llr = std::vector<int8_t>(kBlkPositions, 0);
  std::vector<int8_t> ext_row = std::vector<int8_t>(kBlkPositions, 0);
  std::vector<int8_t> ext_col = std::vector<int8_t>(kBlkPositions, 0);
  std::vector<uint8_t> channel = std::vector<uint8_t>(kBlkPositions, 0);
  std::vector<uint8_t> decision = std::vector<uint8_t>(kBlkPositions, 0);
  std::vector<uint8_t> mark;  // bit-marking variant only
  bool copied[kNumGroups] = {};

  int uncorr[kNumStages] = {};
  int corr_ones = 0;
  int corr_zeros = 0;

  static int index(int row, int col) { return row * kBlkCols + col; }
};

struct SoftWrite {
  int stage;
  int64_t pair;
  int codeword;
  bool chain_start;
  int8_t ext[kCwLen];
};

struct HardWrite {
  int stage;
  int64_t pair;
  int codeword;
  int count;
  int pos[kBchT];
  uint8_t value[kBchT];
};

struct PlaneCopy {
  int64_t slot;
  int group;
  uint8_t channel[kGroupRows][kBlkCols];
  uint8_t decision[kGroupRows][kBlkCols];
  uint8_t mark[kGroupRows][kBlkCols];
};

struct TickResult {
  bool tick = false;
  bool missing = false;
  bool misplaced = false;
  bool out_valid = false;
  bool out_block_start = false;
  uint8_t out_data[kGroupRows][kPayloadCols] = {};
  bool status_valid = false;
  Status status;
  int64_t out_block = -1;
  int out_group = -1;
};

class Core {
 public:
  Core(const Schedule& schedule, const Variant& variant) : schedule_(schedule), variant_(variant) {
    for (int s = 0; s < kNumStages; s++) offset_[s] = schedule.offset(s);
    lat_ticks_ = schedule.lat_ticks();
  }

  void reset() {
    state_ = IngressState::kHunt;
    next_group_ = 0;
    tick_ = 0;
    last_slot_ = -1;
    blocks_.clear();
    soft_writes_.clear();
    hard_writes_.clear();
    for (auto& a : anchors_) a.clear();
    for (auto& a : anchor_flips_) a.clear();
  }

  void set_observer(Observer* observer) { observer_ = observer; }

  TickResult taken(bool block_start, const int8_t llr[kGroupRows][kBlkCols],
                   const Profile& profile, uint16_t epoch);

 private:
  uint8_t marked(int llr, int ext_row, int ext_col) const {
    return std::abs(llr + ext_row + ext_col) >= variant_.mark_threshold ? 1 : 0;
  }

  BlockStore* block(int64_t slot) {
    auto it = blocks_.find(slot);
    return it == blocks_.end() ? nullptr : it->second.get();
  }
  BlockStore* live_block(int64_t slot) {
    BlockStore* b = block(slot);
    return (b != nullptr && !b->aborted) ? b : nullptr;
  }

  void accept(bool chain_start, const Profile& profile, uint16_t epoch);
  void store_group(int group, const int8_t llr[kGroupRows][kBlkCols]);
  void soft_pass(int stage, int64_t pair, int group);
  void hard_pass(int stage, int64_t pair, int group, std::vector<PlaneCopy>& copies);
  void egress(TickResult& result);
  void land(std::vector<PlaneCopy>& copies);

  Schedule schedule_;
  Variant variant_;
  Observer* observer_ = nullptr;
  int offset_[kNumStages];
  int lat_ticks_;
  IngressState state_ = IngressState::kHunt;
  int next_group_ = 0;
  int64_t tick_ = 0;
  int64_t last_slot_ = -1;
  std::map<int64_t, std::unique_ptr<BlockStore>> blocks_;
  std::map<int64_t, std::vector<SoftWrite>> soft_writes_;
  std::map<int64_t, std::vector<HardWrite>> hard_writes_;
  // anchoring variant: per hard stage and pair, which codewords ended decoded
  std::map<int64_t, std::array<uint8_t, kCwHalf>> anchors_[kNumHard];
  // the one position an anchoring decode corrected, -1 for none
  std::map<int64_t, std::array<int16_t, kCwHalf>> anchor_flips_[kNumHard];
};

void Core::accept(bool chain_start, const Profile& profile, uint16_t epoch) {
  const int64_t slot = tick_ / kSlotTicks;
  auto b = std::make_unique<BlockStore>();
  b->slot = slot;
  b->chain_start = chain_start;
  BlockStore* previous = live_block(slot - 1);
  b->chain_next = !chain_start && previous != nullptr && previous->chain_start;
  b->profile = profile;
  b->epoch = epoch;
  if (variant_.mark) b->mark.assign(kBlkPositions, 0);
  blocks_[slot] = std::move(b);
  last_slot_ = slot;
}

void Core::store_group(int group, const int8_t llr[kGroupRows][kBlkCols]) {
  BlockStore* b = block(tick_ / kSlotTicks);
  for (int r = 0; r < kGroupRows; r++) {
    for (int c = 0; c < kBlkCols; c++) {
      int i = BlockStore::index(group * kGroupRows + r, c);
      b->llr[i] = int8_t(llr_sat(llr[r][c]));
      b->ext_row[i] = 0;
      b->ext_col[i] = 0;
    }
  }
}

TickResult Core::taken(bool block_start, const int8_t llr[kGroupRows][kBlkCols],
                       const Profile& profile, uint16_t epoch) {
  TickResult result;

  // ingress classification
  bool data = false;
  switch (state_) {
    case IngressState::kHunt:
      if (!block_start) return result;
      accept(true, profile, epoch);
      data = true;
      state_ = IngressState::kLocked;
      next_group_ = 1;
      break;
    case IngressState::kExpect:
      if (!block_start) {
        result.missing = true;
        if (BlockStore* last = live_block(last_slot_)) last->chain_end = true;
        state_ = IngressState::kHunt;
        return result;
      }
      accept(false, profile, epoch);
      data = true;
      state_ = IngressState::kLocked;
      next_group_ = 1;
      break;
    case IngressState::kLocked:
      if (block_start) {
        result.misplaced = true;
        BlockStore* current = block(tick_ / kSlotTicks);
        current->aborted = true;
        if (!current->chain_start) {
          if (BlockStore* previous = live_block(current->slot - 1)) previous->chain_end = true;
        }
        state_ = next_group_ == kNumGroups - 1 ? IngressState::kHunt : IngressState::kFill;
        next_group_ = (next_group_ + 1) % kNumGroups;
      } else {
        data = true;
        state_ = next_group_ == kNumGroups - 1 ? IngressState::kExpect : IngressState::kLocked;
        next_group_ = (next_group_ + 1) % kNumGroups;
      }
      break;
    case IngressState::kFill:
      result.misplaced = block_start;
      state_ = next_group_ == kNumGroups - 1 ? IngressState::kHunt : IngressState::kFill;
      next_group_ = (next_group_ + 1) % kNumGroups;
      break;
  }
  result.tick = true;

  if (data) store_group(int(tick_ % kSlotTicks), llr);

  // Every pass reads before any write of this tick lands, which is the
  // freshness rule. The R4 copy lands first, then soft writes, then flips.
  std::vector<PlaneCopy> copies;
  for (int s = 0; s < kNumStages; s++) {
    int64_t since = tick_ - offset_[s];
    if (since < 0) continue;
    int64_t pair = since / kSlotTicks;
    int group = int(since % kSlotTicks);
    if (live_block(pair) == nullptr) continue;
    if (s < kNumSoft) {
      soft_pass(s, pair, group);
    } else {
      hard_pass(s, pair, group, copies);
    }
  }
  egress(result);

  // writes landing in this tick
  land(copies);

  tick_++;
  return result;
}

void Core::soft_pass(int stage, int64_t pair, int group) {
  BlockStore* newer = live_block(pair);
  if (newer->profile.bypass) return;
  BlockStore* older = newer->chain_start ? nullptr : live_block(pair - 1);
  if (!newer->chain_start && older == nullptr) {
    std::fprintf(stderr, "cyb_model: pair %lld has no older block\n", (long long)pair);
    std::abort();
  }

  SoftIn in{};
  in.alpha = newer->profile.alpha[stage];
  in.beta = newer->profile.beta[stage];
  in.tp = newer->profile.tp[stage];
  in.chain_start = newer->chain_start;
  in.subtract_input = variant_.subtract_input;
  std::vector<SoftWrite>& queue = soft_writes_[tick_ + schedule_.l_soft];

  for (int k = 0; k < kGroupRows; k++) {
    const int cw = group * kGroupRows + k;
    for (int p = 0; p < kCwHalf; p++) {
      if (older != nullptr) {
        int i = BlockStore::index(p, cw);
        in.llr[p] = older->llr[i];
        in.ext[p] = older->ext_row[i];
      } else {
        in.llr[p] = 0;
        in.ext[p] = 0;
      }
      int j = BlockStore::index(cw, p);
      in.llr[kCwHalf + p] = newer->llr[j];
      in.ext[kCwHalf + p] = newer->ext_col[j];
    }
    SoftOut out = soft_decode(in);
    if (observer_ != nullptr) observer_->soft_decoded(stage, pair, cw, in, out);
    if (out.uncorrectable) newer->uncorr[stage]++;
    SoftWrite w;
    w.stage = stage;
    w.pair = pair;
    w.codeword = cw;
    w.chain_start = newer->chain_start;
    std::copy(out.ext, out.ext + kCwLen, w.ext);
    queue.push_back(w);
  }
}

void Core::hard_pass(int stage, int64_t pair, int group, std::vector<PlaneCopy>& copies) {
  BlockStore* newer = live_block(pair);
  BlockStore* older = newer->chain_start ? nullptr : live_block(pair - 1);

  // R4 copies the row group into the hard plane in its read tick
  const PlaneCopy* copy = nullptr;
  if (stage == kNumSoft) {
    copies.emplace_back();
    PlaneCopy& c = copies.back();
    c.slot = pair;
    c.group = group;
    for (int r = 0; r < kGroupRows; r++) {
      for (int col = 0; col < kBlkCols; col++) {
        int i = BlockStore::index(group * kGroupRows + r, col);
        c.channel[r][col] = newer->llr[i] < 0 ? 1 : 0;
        c.decision[r][col] = plane_decision(newer->llr[i], newer->ext_row[i], newer->ext_col[i]);
        c.mark[r][col] = marked(newer->llr[i], newer->ext_row[i], newer->ext_col[i]);
      }
    }
    copy = &c;
  }

  const int hard = stage - kNumSoft;
  if (newer->profile.bypass || !newer->profile.hard_en[hard]) return;

  const bool anchoring = newer->profile.anchor[hard];
  const bool marking = variant_.mark && ((variant_.mark_stages >> hard) & 1u);
  std::map<int64_t, std::array<uint8_t, kCwHalf>>& anchors = anchors_[hard];
  std::map<int64_t, std::array<int16_t, kCwHalf>>& flips = anchor_flips_[hard];
  if (group == 0) {
    anchors[pair].fill(0);
    flips[pair].fill(-1);
    while (!anchors.empty() && anchors.begin()->first < pair - 1) anchors.erase(anchors.begin());
    while (!flips.empty() && flips.begin()->first < pair - 1) flips.erase(flips.begin());
  }
  auto previous = anchors.find(pair - 1);
  const uint8_t* anchored = previous != anchors.end() ? previous->second.data() : nullptr;
  auto previous_flips = flips.find(pair - 1);
  const int16_t* flipped = previous_flips != flips.end() ? previous_flips->second.data() : nullptr;

  // Column group t minus row group g below this limit: the previous stage's
  // column write to the tile landed before our row pass read it.
  const int previous_latency = stage - 1 < kNumSoft ? schedule_.l_soft : schedule_.l_hard;
  const int fresh_limit = variant_.fresh_only
                              ? offset_[stage] - offset_[stage - 1] - kSlotTicks - previous_latency
                              : kNumGroups;

  std::vector<HardWrite>& queue = hard_writes_[tick_ + schedule_.l_hard];
  uint8_t dec[kCwLen];
  for (int k = 0; k < kGroupRows; k++) {
    const int cw = group * kGroupRows + k;
    for (int p = 0; p < kCwHalf; p++) {
      dec[p] = older != nullptr ? older->decision[BlockStore::index(p, cw)] : 0;
      dec[kCwHalf + p] =
          copy != nullptr ? copy->decision[k][p] : newer->decision[BlockStore::index(cw, p)];
    }
    HardOut h = hard_decode(dec, newer->chain_start);
    bool refused = false;
    for (int e = 0; e < h.count && !h.uncorrectable; e++) {
      const int p = h.pos[e];
      if (anchoring) {
        const int difference = cw / kGroupRows - p / kGroupRows;
        const int own_limit = schedule_.l_hard - kSlotTicks;
        bool guarded = p < kCwHalf && anchored != nullptr && anchored[p] && difference < fresh_limit;
        if (variant_.exempt_own) {
          // The row's own flip of this bit may not have landed yet when the
          // column read it, so only that one position is let through.
          guarded &= !(flipped != nullptr && flipped[p] == kCwHalf + cw && difference <= own_limit);
        } else {
          guarded &= difference > own_limit;
        }
        refused |= guarded;
      }
      if (marking) {
        if (p < kCwHalf) {
          refused |= older->mark[BlockStore::index(p, cw)] != 0;
        } else {
          refused |= (copy != nullptr ? copy->mark[k][p - kCwHalf]
                                      : newer->mark[BlockStore::index(cw, p - kCwHalf)]) != 0;
        }
      }
    }
    if (observer_ != nullptr) observer_->hard_decoded(stage, pair, cw, dec, h, refused);
    if (refused) h.uncorrectable = true;
    anchors[pair][cw] = !h.uncorrectable && h.count <= variant_.anchor_max ? 1 : 0;
    if (!h.uncorrectable && h.count == 1 && anchors[pair][cw]) flips[pair][cw] = int16_t(h.pos[0]);
    if (h.uncorrectable) {
      newer->uncorr[stage]++;
      continue;
    }
    if (h.count == 0) continue;
    HardWrite w;
    w.stage = stage;
    w.pair = pair;
    w.codeword = cw;
    w.count = h.count;
    for (int e = 0; e < h.count; e++) {
      w.pos[e] = h.pos[e];
      w.value[e] = uint8_t(dec[h.pos[e]] ^ 1);
    }
    queue.push_back(w);
  }
}

void Core::egress(TickResult& result) {
  int64_t since = tick_ - lat_ticks_;
  if (since < 0) return;
  int64_t slot = since / kSlotTicks;
  int group = int(since % kSlotTicks);
  BlockStore* b = block(slot);
  if (b == nullptr) return;
  if (!b->aborted) {
    result.out_valid = true;
    result.out_block_start = group == 0;
    result.out_block = slot;
    result.out_group = group;
    for (int r = 0; r < kGroupRows; r++) {
      int row = group * kGroupRows + r;
      for (int c = 0; c < kBlkCols; c++) {
        int i = BlockStore::index(row, c);
        uint8_t d = b->decision[i];
        if (c < kPayloadCols) result.out_data[r][c] = d;
        if (b->channel[i] && !d) b->corr_ones++;
        if (!b->channel[i] && d) b->corr_zeros++;
      }
    }
    if (group == kNumGroups - 1) {
      result.status_valid = true;
      Status& st = result.status;
      st.epoch = b->epoch;
      st.chain_start = b->chain_start;
      st.chain_next = b->chain_next;
      st.chain_end = b->chain_end;
      for (int s = 0; s < kNumStages; s++) st.uncorr[s] = uint8_t(b->uncorr[s]);
      st.corr_ones = uint16_t(b->corr_ones);
      st.corr_zeros = uint16_t(b->corr_zeros);
    }
  }
  if (group == kNumGroups - 1) blocks_.erase(slot);
}

void Core::land(std::vector<PlaneCopy>& copies) {
  // R4 copy
  for (const PlaneCopy& c : copies) {
    BlockStore* b = live_block(c.slot);
    if (b == nullptr) continue;
    for (int r = 0; r < kGroupRows; r++) {
      for (int col = 0; col < kBlkCols; col++) {
        int i = BlockStore::index(c.group * kGroupRows + r, col);
        b->channel[i] = c.channel[r][col];
        b->decision[i] = c.decision[r][col];
        if (!b->mark.empty()) b->mark[i] = c.mark[r][col];
      }
    }
    b->copied[c.group] = true;
  }

  // soft write-backs; a column write behind the R4 copy updates the plane
  auto soft = soft_writes_.find(tick_);
  if (soft != soft_writes_.end()) {
    for (const SoftWrite& w : soft->second) {
      BlockStore* newer = live_block(w.pair);
      if (newer == nullptr) continue;
      const int cw = w.codeword;
      const bool row_copied = newer->copied[cw / kGroupRows];
      for (int p = 0; p < kCwHalf; p++) {
        int i = BlockStore::index(cw, p);
        if (observer_ != nullptr && !row_copied &&
            plane_decision(newer->llr[i], newer->ext_row[i], newer->ext_col[i]) !=
                plane_decision(newer->llr[i], w.ext[kCwHalf + p], newer->ext_col[i])) {
          observer_->decision_changed(w.pair, cw, p, 2 * w.stage);
        }
        newer->ext_row[i] = w.ext[kCwHalf + p];
      }
      if (w.chain_start) continue;
      BlockStore* older = live_block(w.pair - 1);
      if (older == nullptr) continue;
      for (int p = 0; p < kCwHalf; p++) {
        int i = BlockStore::index(p, cw);
        if (older->copied[p / kGroupRows]) {
          uint8_t before = plane_decision(older->llr[i], older->ext_row[i], older->ext_col[i]);
          uint8_t after = plane_decision(older->llr[i], older->ext_row[i], w.ext[p]);
          if (before != after) {
            if (observer_ != nullptr && older->decision[i] != after) {
              observer_->decision_changed(w.pair - 1, p, cw, 2 * w.stage + 1);
            }
            older->decision[i] = after;
            if (!older->mark.empty()) {
              older->mark[i] = marked(older->llr[i], older->ext_row[i], w.ext[p]);
            }
          }
        } else if (observer_ != nullptr &&
                   plane_decision(older->llr[i], older->ext_row[i], older->ext_col[i]) !=
                       plane_decision(older->llr[i], older->ext_row[i], w.ext[p])) {
          observer_->decision_changed(w.pair - 1, p, cw, 2 * w.stage + 1);
        }
        older->ext_col[i] = w.ext[p];
      }
    }
    soft_writes_.erase(soft);
  }

  // hard flips
  auto hard = hard_writes_.find(tick_);
  if (hard != hard_writes_.end()) {
    for (const HardWrite& w : hard->second) {
      BlockStore* newer = live_block(w.pair);
      if (newer == nullptr) continue;
      BlockStore* older = live_block(w.pair - 1);
      for (int e = 0; e < w.count; e++) {
        int p = w.pos[e];
        BlockStore* target = p < kCwHalf ? older : newer;
        int i = p < kCwHalf ? BlockStore::index(p, w.codeword)
                            : BlockStore::index(w.codeword, p - kCwHalf);
        if (observer_ != nullptr && target->decision[i] != w.value[e]) {
          observer_->decision_changed(target->slot, i / kBlkCols, i % kBlkCols,
                                      2 * w.stage + (p < kCwHalf ? 1 : 0));
        }
        target->decision[i] = w.value[e];
      }
    }
    hard_writes_.erase(hard);
  }
}

// ---------------------------------------------------------------------------
// registers, counters and interrupt

class Control {
 public:
  Control(int tp_lanes, const Schedule& schedule) : tp_lanes_(tp_lanes), schedule_(schedule) {
    reset();
  }

  void reset() {
    shadow_ = default_profile(tp_lanes_);
    active_ = shadow_;
    epoch_ = 0;
    irq_status_ = 0;
    irq_enable_ = 0;
    irq_stage_ = 1;
    irq_threshold_ = 0;
    for (int i = 0; i < kNumCounters; i++) {
      counters_[i] = 0;
      latches_[i] = 0;
    }
  }

  // access phase: outputs of the cycle, and the write to apply at its edge
  void access(const PinsIn& in, PinsOut& out);
  // the closing edge of a cycle
  void edge(const Status* status, int missing, int misplaced);

  bool irq() const { return (irq_status_ & irq_enable_) != 0; }
  const Profile& active() const { return active_; }
  uint16_t epoch() const { return epoch_; }
  uint64_t counter(int index) const { return counters_[index]; }

 private:
  static uint32_t soft_word(const Profile& p, int s) {
    return uint32_t(p.tp[s]) | uint32_t(p.alpha[s]) << 8 | uint32_t(p.beta[s]) << 16;
  }
  static uint32_t hard_word(const Profile& p) {
    return uint32_t(p.hard_en[0]) | uint32_t(p.hard_en[1]) << 1 | uint32_t(p.anchor[0]) << 2 |
           uint32_t(p.anchor[1]) << 3;
  }
  bool read(uint32_t addr, uint32_t& value);

  int tp_lanes_;
  Schedule schedule_;
  Profile shadow_{};
  Profile active_{};
  uint16_t epoch_ = 0;
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  int irq_stage_ = 1;
  int irq_threshold_ = 0;
  uint64_t counters_[kNumCounters] = {};
  uint16_t latches_[kNumCounters] = {};

  // effects of this cycle's transfer, applied at the edge
  enum class Pending { kNone, kWrite, kLatch };
  Pending pending_ = Pending::kNone;
  uint32_t pending_addr_ = 0;
  uint32_t pending_data_ = 0;
  uint32_t pending_strobe_ = 0;
  int pending_latch_ = 0;
};

bool Control::read(uint32_t addr, uint32_t& value) {
  value = 0;
  switch (addr) {
    case kRegId:
      value = kCybId;
      return true;
    case kRegCaps:
      value = uint32_t(tp_lanes_) | uint32_t(schedule_.l_soft) << 8 | uint32_t(schedule_.l_hard) << 16;
      return true;
    case kRegSched:
      value = uint32_t(schedule_.lat_ticks()) | uint32_t(schedule_.flush_blocks()) << 8;
      return true;
    case kRegSoft1:
    case kRegSoft2:
    case kRegSoft3:
      value = soft_word(shadow_, int(addr - kRegSoft1) / 4);
      return true;
    case kRegHard:
      value = hard_word(shadow_);
      return true;
    case kRegBypass:
      value = shadow_.bypass ? 1 : 0;
      return true;
    case kRegCommit:
    case kRegCntClear:
      return true;
    case kRegEpoch:
      value = epoch_;
      return true;
    case kRegActSoft1:
    case kRegActSoft2:
    case kRegActSoft3:
      value = soft_word(active_, int(addr - kRegActSoft1) / 4);
      return true;
    case kRegActHard:
      value = hard_word(active_);
      return true;
    case kRegActBypass:
      value = active_.bypass ? 1 : 0;
      return true;
    case kRegIrqStatus:
      value = irq_status_;
      return true;
    case kRegIrqEnable:
      value = irq_enable_;
      return true;
    case kRegIrqCfg:
      value = uint32_t(irq_stage_) | uint32_t(irq_threshold_) << 8;
      return true;
    default:
      break;
  }
  if (addr >= kRegCntUnc1Lo && addr <= kRegCntLast && (addr & 3) == 0) {
    int index = int(addr - kRegCntUnc1Lo) / 8;
    if ((addr & 4) == 0) {
      value = uint32_t(counters_[index]);
    } else {
      value = latches_[index];
    }
    return true;
  }
  return false;
}

void Control::access(const PinsIn& in, PinsOut& out) {
  pending_ = Pending::kNone;
  out.pready = true;
  out.irq = irq();
  if (!(in.psel && in.penable)) return;

  const uint32_t addr = in.paddr & 0xFFFu;
  uint32_t current = 0;
  const bool mapped = read(addr, current);
  if (!mapped) {
    out.pslverr = true;
    return;
  }
  if (!in.pwrite) {
    out.prdata = current;
    out.prdata_defined = true;
    if (addr >= kRegCntUnc1Lo && (addr & 4) == 0) {
      pending_ = Pending::kLatch;
      pending_latch_ = int(addr - kRegCntUnc1Lo) / 8;
    }
    return;
  }

  uint32_t strobe = 0;
  for (int byte = 0; byte < 4; byte++) {
    if ((in.pstrb >> byte) & 1) strobe |= 0xFFu << (8 * byte);
  }
  const uint32_t merged = (current & ~strobe) | (in.pwdata & strobe);
  bool legal = true;
  switch (addr) {
    case kRegSoft1:
    case kRegSoft2:
    case kRegSoft3: {
      int tp = int(merged & 0x7F);
      legal = tp >= 1 && tp <= tp_lanes_;
      break;
    }
    case kRegHard:
    case kRegBypass:
    case kRegCommit:
    case kRegIrqStatus:
    case kRegIrqEnable:
    case kRegCntClear:
      break;
    case kRegIrqCfg: {
      int stage = int(merged & 0x7);
      legal = stage >= 1 && stage <= kNumStages;
      break;
    }
    default:
      legal = false;  // read-only
      break;
  }
  if (!legal) {
    out.pslverr = true;
    return;
  }
  pending_ = Pending::kWrite;
  pending_addr_ = addr;
  pending_data_ = merged;
  pending_strobe_ = strobe;
}

void Control::edge(const Status* status, int missing, int misplaced) {
  // a status word of this edge meets IRQ_CFG as it was during the cycle
  const int irq_stage = irq_stage_;
  const int irq_threshold = irq_threshold_;
  bool commit = false;
  bool clear = false;
  uint32_t irq_clear = 0;

  if (pending_ == Pending::kLatch) {
    latches_[pending_latch_] = uint16_t(counters_[pending_latch_] >> 32);
  } else if (pending_ == Pending::kWrite) {
    const uint32_t v = pending_data_;
    switch (pending_addr_) {
      case kRegSoft1:
      case kRegSoft2:
      case kRegSoft3: {
        int s = int(pending_addr_ - kRegSoft1) / 4;
        shadow_.tp[s] = int(v & 0x7F);
        shadow_.alpha[s] = int((v >> 8) & 0x1F);
        shadow_.beta[s] = int((v >> 16) & 0x1F);
        break;
      }
      case kRegHard:
        shadow_.hard_en[0] = (v & 1) != 0;
        shadow_.hard_en[1] = (v & 2) != 0;
        shadow_.anchor[0] = (v & 4) != 0;
        shadow_.anchor[1] = (v & 8) != 0;
        break;
      case kRegBypass:
        shadow_.bypass = (v & 1) != 0;
        break;
      case kRegCommit:
        // a bit in a byte without strobe is taken as 0
        commit = (v & pending_strobe_ & 1) != 0;
        break;
      case kRegIrqStatus:
        irq_clear = v & pending_strobe_ & 3;
        break;
      case kRegIrqEnable:
        irq_enable_ = v & 3;
        break;
      case kRegIrqCfg:
        irq_stage_ = int(v & 7);
        irq_threshold_ = int((v >> 8) & 0xFF);
        break;
      case kRegCntClear:
        clear = (v & pending_strobe_ & 1) != 0;
        break;
      default:
        break;
    }
  }

  // increments of this edge
  uint64_t add[kNumCounters] = {};
  uint32_t irq_set = 0;
  if (status != nullptr) {
    for (int s = 0; s < kNumStages; s++) add[s] = status->uncorr[s];
    add[5] = status->corr_ones;
    add[6] = status->corr_zeros;
    add[7] = 1;
    bool flagged = status->chain_start || status->chain_next || status->chain_end;
    add[8] = flagged ? 1 : 0;
    if (!flagged && status->uncorr[irq_stage - 1] > irq_threshold) irq_set |= 1u;
  }
  add[9] = uint64_t(missing);
  add[10] = uint64_t(misplaced);
  if (missing + misplaced > 0) irq_set |= 2u;

  const uint64_t mask = (uint64_t(1) << kCountW) - 1;
  for (int i = 0; i < kNumCounters; i++) {
    counters_[i] = clear ? (add[i] & mask) : ((counters_[i] + add[i]) & mask);
    if (clear) latches_[i] = 0;
  }
  irq_status_ = (irq_status_ & ~irq_clear) | irq_set;

  if (commit) {
    active_ = shadow_;
    epoch_ = uint16_t(epoch_ + 1);
  }
  pending_ = Pending::kNone;
}

// ---------------------------------------------------------------------------
// pins

Model::Model(int tp_lanes, const Schedule& schedule, const Variant& variant)
    : tp_lanes_(tp_lanes),
      schedule_(schedule),
      core_(std::make_unique<Core>(schedule, variant)),
      control_(std::make_unique<Control>(tp_lanes, schedule)) {
  if (tp_lanes < 1 || tp_lanes > kTpMax) {
    std::fprintf(stderr, "cyb_model: TP_LANES %d out of range\n", tp_lanes);
    std::abort();
  }
  core_->reset();
}

Model::~Model() = default;

uint64_t Model::counter(int index) const { return control_->counter(index); }
const Profile& Model::active_profile() const { return control_->active(); }
uint16_t Model::epoch() const { return control_->epoch(); }
void Model::set_observer(Observer* observer) { core_->set_observer(observer); }

PinsOut Model::step(const PinsIn& in) {
  // internal resets lag their inputs by two cycles; before cycle 0 both are asserted
  const bool dp_reset = cycle_ < 2 || ((rst_history_ >> 1) & 1u) == 0;
  const bool apb_reset = cycle_ < 2 || ((preset_history_ >> 1) & 1u) == 0;
  const bool apb_reset_next = cycle_ < 1 || (preset_history_ & 1u) == 0;

  if (dp_reset) {
    core_->reset();
    outputs_.clear();
    events_.clear();
  }
  if (apb_reset) control_->reset();

  PinsOut out;
  out.ready = !dp_reset;
  while (!outputs_.empty() && outputs_.front().cycle < cycle_) outputs_.pop_front();
  if (!outputs_.empty() && outputs_.front().cycle == cycle_) {
    out = outputs_.front().pins;
    out.ready = !dp_reset;
    outputs_.pop_front();
  }
  out.pready = false;
  out.pslverr = false;
  out.prdata_defined = false;
  out.prdata = 0;
  out.irq = false;
  if (!apb_reset) control_->access(in, out);

  // closing edge: control first, so a block-start sees this cycle's COMMIT
  int missing = 0;
  int misplaced = 0;
  while (!events_.empty() && events_.front().cycle <= cycle_) {
    if (events_.front().cycle == cycle_) {
      missing += events_.front().missing ? 1 : 0;
      misplaced += events_.front().misplaced ? 1 : 0;
    }
    events_.pop_front();
  }
  if (!apb_reset) control_->edge(out.status_valid ? &out.status : nullptr, missing, misplaced);

  if (in.in_valid && !dp_reset) {
    const Profile reset_value = default_profile(tp_lanes_);
    const Profile& snapshot = apb_reset_next ? reset_value : control_->active();
    const uint16_t epoch = apb_reset_next ? 0 : control_->epoch();
    TickResult r = core_->taken(in.in_block_start, in.in_llr, snapshot, epoch);
    if (r.missing || r.misplaced) events_.push_back({cycle_ + 2, r.missing, r.misplaced});
    if (r.out_valid) {
      PendingOutput pending;
      pending.cycle = cycle_ + kRIn + kROut;
      PinsOut& p = pending.pins;
      p.out_valid = true;
      p.out_block_start = r.out_block_start;
      std::copy(&r.out_data[0][0], &r.out_data[0][0] + kGroupRows * kPayloadCols,
                &p.out_data[0][0]);
      p.status_valid = r.status_valid;
      p.status = r.status;
      p.out_block = r.out_block;
      p.out_group = r.out_group;
      outputs_.push_back(pending);
    }
  }

  rst_history_ = (rst_history_ << 1) | (in.rst_n ? 1u : 0u);
  preset_history_ = (preset_history_ << 1) | (in.preset_n ? 1u : 0u);
  cycle_++;
  return out;
}

}  // namespace cyb
