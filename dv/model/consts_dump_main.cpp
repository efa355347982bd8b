// Prints the model's copies of the package constants, in the order of cyb_consts_dump.sv

#include <cstdio>

#include "cyb_code.h"
#include "cyb_consts.h"
#include "cyb_model.h"

using namespace cyb;

int main() {
  std::printf("BLK_ROWS=%d\n", kBlkRows);
  std::printf("BLK_COLS=%d\n", kBlkCols);
  std::printf("PAYLOAD_COLS=%d\n", kPayloadCols);
  std::printf("GROUP_ROWS=%d\n", kGroupRows);
  std::printf("NUM_GROUPS=%d\n", kNumGroups);
  std::printf("CW_LEN=%d\n", kCwLen);
  std::printf("GF_POLY_LOW=%d\n", 0x011);
  std::printf("LRP_NUM=%d\n", kLrpNum);
  std::printf("TP_MAX=%d\n", kTpMax);
  std::printf("LLR_LIMIT=%d\n", kLlrLimit);
  std::printf("ALPHA_FRAC=%d\n", kAlphaFrac);
  std::printf("L_SOFT=%d\n", kLSoft);
  std::printf("L_HARD=%d\n", kLHard);
  for (int s = 0; s < kNumStages - 1; s++) std::printf("E_GAP%d=%d\n", s + 1, kEGap[s]);
  for (int s = 0; s < kNumStages; s++) {
    if (Schedule().offset(s) != kOffset[s]) std::printf("offset table differs at stage %d\n", s + 1);
    std::printf("O_STAGE%d=%d\n", s + 1, kOffset[s]);
  }
  std::printf("LAT_TICKS=%d\n", kLatTicks);
  std::printf("R_IN=%d\n", kRIn);
  std::printf("R_OUT=%d\n", kROut);
  std::printf("LATENCY_FULL=%d\n", kLatencyFull);
  std::printf("FLUSH_BLOCKS=%d\n", kFlushBlocks);
  std::printf("RING_DEPTH=%d\n", kRingDepth);
  std::printf("EPOCH_W=%d\n", kEpochW);
  std::printf("UNC_W=%d\n", kUncW);
  std::printf("CORR_W=%d\n", kCorrW);
  std::printf("COUNT_W=%d\n", kCountW);
  std::printf("CYB_ID=%u\n", kCybId);
  std::printf("STATUS_BITS=%d\n", kStatusBits);
  for (int s = 0; s < kNumSoft; s++) {
    std::printf("TP_DEFAULT%d=%d\n", s + 1, kTpDefault[s]);
    std::printf("ALPHA_DEFAULT%d=%d\n", s + 1, kAlphaDefault[s]);
    std::printf("BETA_DEFAULT%d=%d\n", s + 1, kBetaDefault[s]);
  }
  std::printf("REG_ID=%u\n", kRegId);
  std::printf("REG_CAPS=%u\n", kRegCaps);
  std::printf("REG_SCHED=%u\n", kRegSched);
  std::printf("REG_SOFT1=%u\n", kRegSoft1);
  std::printf("REG_SOFT2=%u\n", kRegSoft2);
  std::printf("REG_SOFT3=%u\n", kRegSoft3);
  std::printf("REG_HARD=%u\n", kRegHard);
  std::printf("REG_BYPASS=%u\n", kRegBypass);
  std::printf("REG_COMMIT=%u\n", kRegCommit);
  std::printf("REG_EPOCH=%u\n", kRegEpoch);
  std::printf("REG_ACT_SOFT1=%u\n", kRegActSoft1);
  std::printf("REG_ACT_SOFT2=%u\n", kRegActSoft2);
  std::printf("REG_ACT_SOFT3=%u\n", kRegActSoft3);
  std::printf("REG_ACT_HARD=%u\n", kRegActHard);
  std::printf("REG_ACT_BYPASS=%u\n", kRegActBypass);
  std::printf("REG_IRQ_STATUS=%u\n", kRegIrqStatus);
  std::printf("REG_IRQ_ENABLE=%u\n", kRegIrqEnable);
  std::printf("REG_IRQ_CFG=%u\n", kRegIrqCfg);
  std::printf("REG_CNT_CLEAR=%u\n", kRegCntClear);
  std::printf("REG_CNT_UNC1_LO=%u\n", kRegCntUnc1Lo);
  std::printf("REG_CNT_MISP_HI=%u\n", kRegCntLast);
  std::printf("NUM_COUNTERS=%d\n", kNumCounters);
  std::printf("NUM_PATTERNS=%d\n", kNumPatterns);
  for (int k = 0; k < kNumPatterns; k++) std::printf("PATTERN%d=%d\n", k, kPattern[k]);
  return 0;
}
