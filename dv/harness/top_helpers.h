// Helpers shared by the top-level test files

#ifndef TOP_HELPERS_H
#define TOP_HELPERS_H

#include <map>
#include <memory>
#include <string>
#include <vector>

#include "top_bench.h"
#include "top_tests.h"

namespace top {

void note(const char* format, ...);

std::unique_ptr<Bench> make_bench(const TestRun& run, BenchOptions options = BenchOptions());

// profiles
cyb::Profile default_profile(const TestRun& run);
cyb::Profile uniform_profile(const TestRun& run, int tp);
cyb::Profile random_profile(const TestRun& run, Rng& rng, double bypass_chance);
void set_profile_now(Bench& bench, const cyb::Profile& profile);
// commits plan[id] while the block before it arrives, so block id decodes under it
void commit_ahead(Bench& bench, const std::map<uint64_t, cyb::Profile>& plan);

// stream checks and reports
void check_full_rate(const Bench& bench);
void check_delivered(const Bench& bench, const std::vector<TxBlockPtr>& sent);
int payload_errors(const Bench& bench);
void report_stream(const Bench& bench, const char* what);
bool same_outputs(const std::vector<RxBlock>& a, const std::vector<RxBlock>& b,
                  std::string* difference);
void stream_test(const TestRun& run, const cyb::Profile& profile, int blocks, const char* what,
                 double gap_probability = 0.0, std::vector<RxBlock>* outputs = nullptr,
                 bool random_init = false);

// stimulus pieces
void flip_llr(TxBlock& block, int row, int column, int magnitude);
Beat junk_beat(Rng& rng, bool block_start);
void push_partial(Bench& bench, const TxBlockPtr& block, int rows);

// finishes the run and checks the ingress counters against the tracker
void check_sync_counters(Bench& bench);

}  // namespace top

#endif
