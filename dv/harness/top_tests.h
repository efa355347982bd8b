// Top-level test table

#ifndef TOP_TESTS_H
#define TOP_TESTS_H

#include <cstdint>
#include <vector>

namespace top {

struct TestRun {
  int tp_lanes;
  uint64_t seed;
  int scale;  // block count factor, 1 for the regular set
};

struct TestCase {
  const char* name;
  bool long_run;
  void (*body)(const TestRun&);
};

const std::vector<TestCase>& test_cases();

// register, reset and ingress rules (top_rules.cpp)
void test_apb_unmapped_writes(const TestRun& run);
void test_apb_strobes(const TestRun& run);
void test_irq_stage_cfg(const TestRun& run);
void test_event_reset_loss(const TestRun& run);
void test_reset_mid_output(const TestRun& run);
void test_apb_reset_block_start(const TestRun& run);
void test_sync_fill_starts(const TestRun& run);
void test_epoch_wrap(const TestRun& run);
void test_apb_reset_in_transfer(const TestRun& run);
void test_long_gaps(const TestRun& run);

// requests that meet, resets next to traffic, extreme inputs (top_corners.cpp)
void test_commit_bs_gaps(const TestRun& run);
void test_reset_first_access(const TestRun& run);
void test_irq_cfg_timing(const TestRun& run);
void test_event_rows(const TestRun& run);
void test_hard_mix(const TestRun& run);
void test_llr_extremes(const TestRun& run);
void test_long_idle(const TestRun& run);
void test_counter_reads_race(const TestRun& run);
void test_status_event_edge(const TestRun& run);
void test_irq_large_uncorr(const TestRun& run);
void test_valid_in_reset(const TestRun& run);

// constrained-random soak (top_soak.cpp)
void test_soak(const TestRun& run);
void test_soak_resets(const TestRun& run);

}  // namespace top

#endif
