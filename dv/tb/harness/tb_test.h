// Test registry and arguments

#ifndef TB_TEST_H
#define TB_TEST_H

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "tb_bench.h"

namespace tb {

struct TestArgs {
  std::string name;
  uint64_t seed = 1;
  bool verbose = false;
  std::map<std::string, std::string> params;
  std::vector<std::string> plusargs;
  int64_t get(const std::string& key, int64_t fallback) const;
  double get_double(const std::string& key, double fallback) const;
  // Bench options with the seed, verbosity and Verilator arguments filled in
  BenchOptions options() const;
};

using TestFunction = int (*)(const TestArgs&);

struct TestRegistration {
  TestRegistration(const char* name, TestFunction function);
};

std::map<std::string, TestFunction>& test_registry();

}  // namespace tb

#define TOP_TEST(name)                                                 \
  static int test_##name(const tb::TestArgs& args);                    \
  static tb::TestRegistration registration_##name(#name, test_##name); \
  static int test_##name(const tb::TestArgs& args)

#endif
