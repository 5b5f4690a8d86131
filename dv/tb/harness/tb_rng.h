// Seeded random numbers

#ifndef TB_RNG_H
#define TB_RNG_H

#include <cstdint>
#include <random>
#include <vector>

namespace tb {

class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : gen_(seed) {}
  void seed(uint64_t value) { gen_.seed(value); }
  uint64_t next() { return gen_(); }
  uint32_t u32() { return uint32_t(gen_()); }
  // Integer in [lo, hi]
  int64_t range(int64_t lo, int64_t hi) {
    if (hi <= lo) return lo;
    return lo + int64_t(gen_() % uint64_t(hi - lo + 1));
  }
  double uniform(double lo, double hi) { return lo + (hi - lo) * (double(gen_() >> 11) * 0x1.0p-53); }
  bool chance(double probability) { return uniform(0.0, 1.0) < probability; }
  template <typename T>
  const T& pick(const std::vector<T>& items) {
    return items[size_t(range(0, int64_t(items.size()) - 1))];
  }

 private:
  std::mt19937_64 gen_;
};

}  // namespace tb

#endif
