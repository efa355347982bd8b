// Runs one top-level test: +test=NAME [+name=LABEL] [+seed=N] [+scale=N]; +list names them

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <memory>
#include <string>

#include "top_bench.h"
#include "top_tests.h"

#ifndef TP_LANES
#error "TP_LANES must match the Verilated build"
#endif

namespace {

const char* plus_arg(int argc, char** argv, const char* name) {
  const size_t length = std::strlen(name);
  for (int i = 1; i < argc; i++) {
    if (argv[i][0] == '+' && std::strncmp(argv[i] + 1, name, length) == 0 &&
        argv[i][1 + length] == '=') {
      return argv[i] + 2 + length;
    }
  }
  return nullptr;
}

}  // namespace

int main(int argc, char** argv) {
  for (int i = 1; i < argc; i++) {
    if (std::strcmp(argv[i], "+list") == 0) {
      for (const top::TestCase& test : top::test_cases()) {
        std::printf("%s%s\n", test.name, test.long_run ? " long" : "");
      }
      return 0;
    }
  }
  const char* name = plus_arg(argc, argv, "test");
  if (!name) {
    std::fprintf(stderr, "usage: %s +test=NAME [+seed=N] [+scale=N] | +list\n", argv[0]);
    return 2;
  }
  const top::TestCase* test = nullptr;
  for (const top::TestCase& candidate : top::test_cases()) {
    if (std::strcmp(candidate.name, name) == 0) test = &candidate;
  }
  if (!test) {
    std::printf("FAIL %s\n  no such test\n", name);
    return 1;
  }

  top::TestRun run;
  run.tp_lanes = TP_LANES;
  const char* seed = plus_arg(argc, argv, "seed");
  run.seed = seed ? std::strtoull(seed, nullptr, 0) : 1;
  const char* scale = plus_arg(argc, argv, "scale");
  run.scale = scale ? std::atoi(scale) : 1;

  const char* label = plus_arg(argc, argv, "name");
  if (!label) label = test->name;
  std::printf("%s: TP_LANES %d, seed %llu\n", label, run.tp_lanes,
              static_cast<unsigned long long>(run.seed));
  std::fflush(stdout);
  const auto start = std::chrono::steady_clock::now();
  bool passed = false;
  try {
    test->body(run);
    passed = true;
  } catch (const std::exception& error) {
    std::printf("  %s\n", error.what());
  }
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("  run time %.1f s, %llu cycles\n", seconds,
              static_cast<unsigned long long>(top::Bench::total_cycles()));
  std::printf("%s %s\n", passed ? "PASS" : "FAIL", label);
  return passed ? 0 : 1;
}
