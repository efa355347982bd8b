// Runner of one carrier recovery top-level test

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>

#include "cpr_tests.h"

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
  using cpr::top::TestCase;
  for (int i = 1; i < argc; i++) {
    if (std::strcmp(argv[i], "+list") == 0) {
      for (const TestCase& test : cpr::top::test_cases()) std::printf("%s\n", test.name);
      return 0;
    }
  }
  const char* name = plus_arg(argc, argv, "test");
  if (!name) {
    std::fprintf(
        stderr,
        "usage: %s +test=NAME [+name=LABEL] [+seed=N] [+init=random] [+verbose=1] | +list\n",
        argv[0]);
    return 2;
  }
  const TestCase* test = nullptr;
  for (const TestCase& candidate : cpr::top::test_cases()) {
    if (std::strcmp(candidate.name, name) == 0) test = &candidate;
  }
  const char* label = plus_arg(argc, argv, "name");
  if (!label) label = name;
  if (!test) {
    std::printf("FAIL %s\n  no such test\n", label);
    return 1;
  }

  cpr::top::TestRun run;
  const char* seed = plus_arg(argc, argv, "seed");
  run.seed = seed ? std::strtoull(seed, nullptr, 0) : 1;
  const char* init = plus_arg(argc, argv, "init");
  run.random_init = init && std::strcmp(init, "random") == 0;
  const char* verbose = plus_arg(argc, argv, "verbose");
  run.verbose = verbose && std::strcmp(verbose, "0") != 0;

  std::printf("%s: against %s, seed %llu%s\n", label, cpr::top::Dut::kind(),
              static_cast<unsigned long long>(run.seed), run.random_init ? ", random start" : "");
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
              static_cast<unsigned long long>(cpr::top::Bench::total_cycles()));
  std::printf("%s %s\n", passed ? "PASS" : "FAIL", label);
  std::fflush(stdout);
  return passed ? 0 : 1;
}
