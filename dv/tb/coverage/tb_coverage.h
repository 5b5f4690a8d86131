// Coverage points of a model

#pragma once

#include <string>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace tb_coverage {

// Write a model's points and drop them while the model still exists, since the
// points are counters inside it. A run may build several models in turn, so
// each write gets its own file, numbered before the extension.
inline void save(VerilatedContext* context) {
#if VM_COVERAGE
  static int count = 0;
  std::string name = context->coverageFilename();
  const size_t dot = name.rfind(".dat");
  const std::string number = "_" + std::to_string(count++);
  name = dot == std::string::npos ? name + number : name.insert(dot, number);
  context->coveragep()->write(name);
  context->coveragep()->clear();
#else
  (void)context;
#endif
}

}  // namespace tb_coverage
