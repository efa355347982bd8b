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

}  // namespace top

#endif
