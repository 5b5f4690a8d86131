// Post-processing reference model

#pragma once

#include <cstdint>

namespace post_model {

struct Config {
  bool csc_en = false;
  bool gamma_en = false;
  int dither = 0;  // 0 none, 1 to 6 bits, 2 to 8 bits, 3 to 10 bits
  int coef[3][3] = {{4096, 0, 0}, {0, 4096, 0}, {0, 0, 4096}};
  int in_off[3] = {0, 0, 0};
  int out_off[3] = {0, 0, 0};
};

struct Tables {
  uint32_t entry[3][1024];
};

// Counts of the cases the frames exercised
struct Stats {
  uint64_t pixels = 0, clamped_low = 0, clamped_high = 0, dither_saturated = 0;
  uint64_t position[4][4] = {};
};

inline int64_t floor_shift12(int64_t v) { return v >= 0 ? v / 4096 : -((-v + 4095) / 4096); }

// Port value of one pixel at screen column x of line y
inline void process(const Config &cfg, const Tables &tables, const uint32_t in[3], int x, int y, uint32_t out[3],
                    Stats &stats) {
  static const int bayer[4][4] = {{0, 8, 2, 10}, {12, 4, 14, 6}, {3, 11, 1, 9}, {15, 7, 13, 5}};
  uint32_t v[3] = {in[0], in[1], in[2]};
  stats.pixels++;
  stats.position[y & 3][x & 3]++;

  // Matrix
  if (cfg.csc_en) {
    for (int i = 0; i < 3; i++) {
      int64_t sum = 0;
      for (int j = 0; j < 3; j++) sum += int64_t(cfg.coef[i][j]) * (int64_t(in[j]) + cfg.in_off[j]);
      int64_t r = floor_shift12(sum + 2048) + cfg.out_off[i];
      if (r < 0) {
        stats.clamped_low++;
        r = 0;
      } else if (r > 4095) {
        stats.clamped_high++;
        r = 4095;
      }
      v[i] = uint32_t(r);
    }
  }

  // Gamma
  if (cfg.gamma_en) {
    for (int i = 0; i < 3; i++) v[i] = tables.entry[i][v[i] >> 2];
  }

  // Dither
  for (int i = 0; i < 3; i++) {
    if (cfg.dither == 0) {
      out[i] = v[i] >> 2;
      continue;
    }
    int n = cfg.dither == 1 ? 6 : cfg.dither == 2 ? 8 : 10;
    int d = 12 - n;
    uint32_t t = bayer[y & 3][x & 3];
    uint32_t add = d >= 4 ? t << (d - 4) : t >> (4 - d);
    uint32_t q = (v[i] + add) >> d;
    if (q > (1u << n) - 1) {
      q = (1u << n) - 1;
      stats.dither_saturated++;
    }
    out[i] = q << (10 - n);
  }
}

}  // namespace post_model
