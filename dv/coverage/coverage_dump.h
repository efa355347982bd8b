// Coverage data of one simulator context, for coverage builds only

#ifndef COVERAGE_DUMP_H
#define COVERAGE_DUMP_H

#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// Each context writes its own file, <CYB_COVERAGE_PREFIX>.<n>.dat, because a
// test may build several benches one after another. Without the variable
// nothing is written, and the coverage report fails on the missing file.
inline void coverage_dump(VerilatedContext* context) {
  static int count = 0;
  const char* prefix = std::getenv("CYB_COVERAGE_PREFIX");
  if (!prefix) return;
  context->coveragep()->write(std::string(prefix) + "." + std::to_string(count++) + ".dat");
}

#endif
