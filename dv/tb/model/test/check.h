// Model self-test checks

#ifndef MDP_MODEL_TEST_CHECK_H
#define MDP_MODEL_TEST_CHECK_H

#include <cinttypes>
#include <cstdio>
#include <string>

namespace check {

inline int failures = 0;
inline int count = 0;

// Compare one value and print the comparison
inline bool equal(const std::string& what, int64_t got, int64_t want) {
  ++count;
  const bool ok = got == want;
  if (ok) {
    std::printf("ok    %s: %" PRId64 " (0x%" PRIx64 ")\n", what.c_str(), got, got);
  } else {
    ++failures;
    std::printf("FAIL  %s: got %" PRId64 " (0x%" PRIx64 "), expected %" PRId64 " (0x%" PRIx64 ")\n", what.c_str(), got,
                got, want, want);
  }
  return ok;
}

inline bool truth(const std::string& what, bool condition) {
  ++count;
  if (!condition) ++failures;
  std::printf("%s  %s\n", condition ? "ok  " : "FAIL", what.c_str());
  return condition;
}

inline void section(const char* name) { std::printf("-- %s\n", name); }

// Print the verdict line and give the exit code
inline int finish(const char* name) {
  std::printf("%s: %d checks, %d failed\n", name, count, failures);
  std::printf("%s\n", failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}

}  // namespace check

#endif
