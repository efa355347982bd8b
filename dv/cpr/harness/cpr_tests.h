// Test table and shared helpers of the cyb_cpr top-level tests

#ifndef CPR_TESTS_H
#define CPR_TESTS_H

#include <cstdint>
#include <functional>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "cpr_bench.h"

namespace cpr {
namespace top {

struct TestRun {
  uint64_t seed = 1;
  bool random_init = false;
  bool verbose = false;  // the soak lists its actions
};

struct TestCase {
  const char* name;
  void (*body)(const TestRun&);
};

const std::vector<TestCase>& test_cases();

void note(const char* format, ...);

// a bench out of both resets with its input held, on quiet_channel() unless
// told otherwise
std::unique_ptr<Bench> make_bench(const TestRun& run, const BenchOptions& options);
std::unique_ptr<Bench> make_bench(const TestRun& run);
// 25 dB with laser phase noise and a small frequency offset, so no symbol errors
ChannelConfig quiet_channel();
// the same at a fixed phase of 0.3 rad, so a derotated symbol never equals
// its input, as it can when the estimate passes zero
ChannelConfig steady_channel();

// shadow writes and a COMMIT during the frame before channel frame `frame`,
// so that frame takes the set
void commit_for_frame(Bench& bench, const Settings& settings, int64_t frame);
// settings committed before any frame start, for frame 0 on
void commit_now(Bench& bench, const Settings& settings);
// a COMMIT whose access phase is `offset` cycles after the taken cycle of
// channel frame `frame`'s frame start (offset 0 or 1)
using XferSlot = std::shared_ptr<ApbXferPtr>;
XferSlot commit_at_start(Bench& bench, int64_t frame, int offset);
// runs until the frame start of channel frame `frame` has been taken
void run_to_frame(Bench& bench, int64_t frame, uint64_t limit = 100000);

// outcome checks against what was sent
using Select = std::function<bool(const OutCycle&)>;
uint64_t turned(const Bench& bench, const Select& select, int pol_mask = 3);
void require_no_turned(const Bench& bench, const std::string& what, const Select& select);
void check_full_rate(const Bench& bench);
void check_throughput(const Bench& bench);
// out_frame_start_o on exactly the channel's frame boundaries
void check_frame_starts(const Bench& bench, const Select& select);
// every output of the listed channel frames equals its input, and no other
// does. It needs steady_channel().
void check_bypass_frames(const Bench& bench, const std::set<int64_t>& frames);
// at most `limit` turned data symbols near each jump, a slip near each, and
// none elsewhere after `from`
struct Jump {
  uint64_t position;  // channel symbol position
  double radians;
  int mask;   // polarizations
  int limit;  // turned data symbols allowed per polarization
};
void check_jumps(const Bench& bench, const std::vector<Jump>& jumps, uint64_t from);
void schedule_jumps(Bench& bench, const std::vector<Jump>& jumps);
void report_stream(const Bench& bench);
uint64_t position_of(const OutCycle& out, int lane);

// stream tests
void test_full_rate(const TestRun& run);
void test_random_gaps(const TestRun& run);
void test_jump_pilot(const TestRun& run);
void test_jump_boundary(const TestRun& run);
void test_jump_double(const TestRun& run);
void test_slip_start_t7(const TestRun& run);
void test_slip_start_t8(const TestRun& run);
void test_jump_random_p28(const TestRun& run);
void test_slip_second_jump(const TestRun& run);
void test_slip_after_acquisition(const TestRun& run);
void test_slip_gap(const TestRun& run);
void test_frequency_steps(const TestRun& run);
void test_zero_input(const TestRun& run);
void test_saturated_input(const TestRun& run);
void test_zero_queue(const TestRun& run);
void test_frame_missing(const TestRun& run);
void test_frame_stray(const TestRun& run);
void test_frame_moved(const TestRun& run);
void test_acquire_quadrants(const TestRun& run);
void test_slip_every_cycle(const TestRun& run);

// settings tests
void test_commit_frame_start(const TestRun& run);
void test_commit_pending(const TestRun& run);
void test_settings_midstream(const TestRun& run);
void test_commit_random(const TestRun& run);
void test_bypass_toggle(const TestRun& run);
void test_correction_off_jump(const TestRun& run);
void test_restart_meets_slip(const TestRun& run);
void test_events_one_cycle(const TestRun& run);
void test_soak(const TestRun& run);

// register and reset tests
void test_apb_map(const TestRun& run);
void test_apb_strobes(const TestRun& run);
void test_apb_errors(const TestRun& run);
void test_epoch_wrap(const TestRun& run);
void test_counter_latch(const TestRun& run);
void test_counter_clear_race(const TestRun& run);
void test_irq_clear_race(const TestRun& run);
void test_reset_datapath(const TestRun& run);
void test_reset_apb(const TestRun& run);

}  // namespace top
}  // namespace cpr

#endif
