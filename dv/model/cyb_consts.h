// Design constants of the reference model, checked against the RTL packages

#ifndef CYB_CONSTS_H
#define CYB_CONSTS_H

#include <cstdint>

namespace cyb {

// block geometry
constexpr int kBlkRows = 216;
constexpr int kBlkCols = 216;
constexpr int kPayloadCols = 180;
constexpr int kGroupRows = 12;
constexpr int kNumGroups = 18;
constexpr int kSlotTicks = kNumGroups;

// soft decoding
constexpr int kTpMax = 93;
constexpr int kAlphaFrac = 4;
constexpr int kAlphaMax = 31;
constexpr int kBetaMax = 31;
constexpr int kNumSoft = 3;
constexpr int kNumHard = 2;
constexpr int kNumStages = kNumSoft + kNumHard;

// pass schedule, in ticks
constexpr int kLSoft = 22;
constexpr int kLHard = 11;
constexpr int kEGap[kNumStages - 1] = {7, 7, 7, 2};
constexpr int kOffset[kNumStages] = {0, 43, 86, 129, 167};
constexpr int kLatTicks = 214;
constexpr int kRIn = 2;
constexpr int kROut = 2;
constexpr int kLatencyFull = kLatTicks + kRIn + kROut;
constexpr int kFlushBlocks = 12;
constexpr int kRingDepth = 16;

// control and status widths
constexpr int kEpochW = 16;
constexpr int kUncW = 8;
constexpr int kCorrW = 16;
constexpr int kCountW = 48;
constexpr uint32_t kCybId = 0xCA5DFEC1u;

// register map (byte addresses)
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegCaps = 0x004;
constexpr uint32_t kRegSched = 0x008;
constexpr uint32_t kRegSoft1 = 0x010;
constexpr uint32_t kRegSoft2 = 0x014;
constexpr uint32_t kRegSoft3 = 0x018;
constexpr uint32_t kRegHard = 0x01C;
constexpr uint32_t kRegBypass = 0x020;
constexpr uint32_t kRegCommit = 0x024;
constexpr uint32_t kRegEpoch = 0x028;
constexpr uint32_t kRegActSoft1 = 0x030;
constexpr uint32_t kRegActSoft2 = 0x034;
constexpr uint32_t kRegActSoft3 = 0x038;
constexpr uint32_t kRegActHard = 0x03C;
constexpr uint32_t kRegActBypass = 0x040;
constexpr uint32_t kRegIrqStatus = 0x050;
constexpr uint32_t kRegIrqEnable = 0x054;
constexpr uint32_t kRegIrqCfg = 0x058;
constexpr uint32_t kRegCntClear = 0x05C;
constexpr uint32_t kRegCntUnc1Lo = 0x100;
constexpr uint32_t kRegCntLast = 0x154;  // CNT_MISP_HI
constexpr int kNumCounters = 11;

// profile reset values
constexpr int kTpDefault[kNumSoft] = {42, 15, 15};
constexpr int kAlphaDefault[kNumSoft] = {8, 10, 12};
constexpr int kBetaDefault[kNumSoft] = {8, 10, 12};
constexpr uint32_t kHardDefault = 0xB;  // EN4, EN5, ANCHOR5

// Chase pattern order, lane k flips the LRPs set in entry k
constexpr int kNumPatterns = 93;
constexpr uint8_t kPattern[kNumPatterns] = {
    0x00, 0x01, 0x02, 0x04, 0x03, 0x08, 0x05, 0x10,
    0x06, 0x09, 0x20, 0x0A, 0x11, 0x07, 0x40, 0x0C,
    0x12, 0x21, 0x0B, 0x80, 0x14, 0x22, 0x41, 0x0D,
    0x13, 0x18, 0x24, 0x42, 0x81, 0x0E, 0x15, 0x23,
    0x28, 0x44, 0x82, 0x16, 0x19, 0x25, 0x43, 0x30,
    0x48, 0x84, 0x1A, 0x26, 0x29, 0x45, 0x83, 0x50,
    0x88, 0x1C, 0x2A, 0x31, 0x46, 0x49, 0x85, 0x60,
    0x90, 0x2C, 0x32, 0x4A, 0x51, 0x86, 0x89, 0xA0,
    0x34, 0x4C, 0x52, 0x61, 0x8A, 0x91, 0xC0, 0x38,
    0x54, 0x62, 0x8C, 0x92, 0xA1, 0x58, 0x64, 0x94,
    0xA2, 0xC1, 0x68, 0x98, 0xA4, 0xC2, 0x70, 0xA8,
    0xC4, 0xB0, 0xC8, 0xD0, 0xE0,
};

}  // namespace cyb

#endif
