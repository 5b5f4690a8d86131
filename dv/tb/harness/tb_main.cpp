// Top-level test runner

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "tb_test.h"

namespace tb {

std::map<std::string, TestFunction>& test_registry() {
  static std::map<std::string, TestFunction> registry;
  return registry;
}

TestRegistration::TestRegistration(const char* name, TestFunction function) { test_registry()[name] = function; }

int64_t TestArgs::get(const std::string& key, int64_t fallback) const {
  auto found = params.find(key);
  return found == params.end() ? fallback : std::strtoll(found->second.c_str(), nullptr, 0);
}

double TestArgs::get_double(const std::string& key, double fallback) const {
  auto found = params.find(key);
  return found == params.end() ? fallback : std::strtod(found->second.c_str(), nullptr);
}

BenchOptions TestArgs::options() const {
  BenchOptions options;
  options.seed = seed;
  options.verbose = verbose;
  options.plusargs = plusargs;
  options.trace_pairs = uint64_t(get("trace", 0));
  options.plusargs.push_back("+verilator+seed+" + std::to_string(1 + seed % 2000000000ull));
  return options;
}

}  // namespace tb

int main(int argc, char** argv) {
  tb::TestArgs args;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--list") {
      for (const auto& entry : tb::test_registry()) std::printf("%s\n", entry.first.c_str());
      return 0;
    }
    if (arg.rfind("+verilator", 0) == 0) {
      args.plusargs.push_back(arg);
    } else if (arg == "+verbose") {
      args.verbose = true;
    } else if (arg.rfind("+seed=", 0) == 0) {
      args.seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
    } else if (arg[0] == '+') {
      size_t equal = arg.find('=');
      if (equal == std::string::npos) args.params[arg.substr(1)] = "1";
      else args.params[arg.substr(1, equal - 1)] = arg.substr(equal + 1);
    } else if (args.name.empty()) {
      args.name = arg;
    } else {
      std::printf("FAIL: unexpected argument %s\n", arg.c_str());
      return 2;
    }
  }
  auto found = tb::test_registry().find(args.name);
  if (found == tb::test_registry().end()) {
    std::printf("FAIL: no test named '%s' (use --list)\n", args.name.c_str());
    return 2;
  }
  // One seed, or every seed of a range given as +seeds=FIRST..LAST
  auto range = args.params.find("seeds");
  if (range == args.params.end() && args.params.count("except")) {
    std::printf("FAIL: +except needs a range of +seeds\n");
    return 2;
  }
  if (range == args.params.end()) {
    std::printf("test %s, seed %llu\n", args.name.c_str(), (unsigned long long)args.seed);
    std::fflush(stdout);
    return found->second(args);
  }
  uint64_t first = std::strtoull(range->second.c_str(), nullptr, 0);
  size_t dots = range->second.find("..");
  uint64_t last = dots == std::string::npos ? first : std::strtoull(range->second.c_str() + dots + 2, nullptr, 0);
  // Leave out the seeds of +except=A,B,..., which the test list runs as entries of their own
  std::vector<uint64_t> excepted;
  auto except = args.params.find("except");
  if (except != args.params.end()) {
    const char* text = except->second.c_str();
    while (*text) {
      char* end = nullptr;
      excepted.push_back(std::strtoull(text, &end, 0));
      if (end == text) {
        std::printf("FAIL: cannot read +except=%s\n", except->second.c_str());
        return 2;
      }
      text = *end == ',' ? end + 1 : end;
    }
  }
  // Reject a left-out seed outside the range, which would leave it run twice or never
  for (uint64_t seed : excepted) {
    if (seed < first || seed > last) {
      std::printf("FAIL: +except seed %llu is not in the range %llu..%llu\n", (unsigned long long)seed,
                  (unsigned long long)first, (unsigned long long)last);
      return 2;
    }
  }

  // List the seeds without running them when asked
  if (args.params.count("dry")) {
    uint64_t count = 0;
    std::printf("seeds of %s:", args.name.c_str());
    for (uint64_t seed = first; seed <= last; ++seed) {
      if (std::find(excepted.begin(), excepted.end(), seed) != excepted.end()) continue;
      std::printf(" %llu", (unsigned long long)seed);
      ++count;
    }
    std::printf("\n%llu seeds, none run\n", (unsigned long long)count);
    return 0;
  }

  std::vector<uint64_t> failing;
  uint64_t run = 0;
  for (uint64_t seed = first; seed <= last; ++seed) {
    if (std::find(excepted.begin(), excepted.end(), seed) != excepted.end()) {
      std::printf("seed %llu is run by its own entry\n", (unsigned long long)seed);
      continue;
    }
    ++run;
    args.seed = seed;
    tb::log().errors = 0;
    tb::log().kinds.clear();
    std::printf("test %s, seed %llu\n", args.name.c_str(), (unsigned long long)seed);
    std::fflush(stdout);
    if (found->second(args) != 0) failing.push_back(seed);
  }
  std::string list;
  for (uint64_t seed : failing) list += " " + std::to_string(seed);
  std::printf("%llu seeds run, failing seeds:%s\n", (unsigned long long)run,
              failing.empty() ? " none" : list.c_str());
  std::printf("%s %s seeds %llu..%llu\n", failing.empty() ? "PASS" : "FAIL", args.name.c_str(),
              (unsigned long long)first, (unsigned long long)last);
  return failing.empty() ? 0 : 1;
}
