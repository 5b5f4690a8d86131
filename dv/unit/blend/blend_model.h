// Blender reference model

#pragma once

#include <algorithm>
#include <cstdint>
#include <vector>

namespace blend_model {

struct Pixel {
  uint32_t a, c0, c1, c2;
  bool operator==(const Pixel &o) const { return a == o.a && c0 == o.c0 && c1 == o.c1 && c2 == o.c2; }
};

struct Layer {
  int owner = 3;
  int zorder = 0;
  int alpha_mode = 0;  // 0 global, 1 per pixel, 2 combined, 3 undefined
  bool src_key_en = false;
  bool dst_key_en = false;
  uint32_t global_alpha = 255;
  uint32_t src_key = 0;
  uint32_t dst_key = 0;
  // Window as programmed and the visible part derived from it
  int win_x = 0, win_y = 0, win_w = 1, win_h = 1;
  bool vis = false;
  int vis_x0 = 0, vis_x1 = 0, vis_y0 = 0, vis_y1 = 0;
  // Pixels of the visible window, row by row, and the premultiplied flag each arrived with
  std::vector<Pixel> pixels;
  std::vector<uint8_t> premult;

  int vis_w() const { return vis_x1 - vis_x0; }
  int vis_h() const { return vis_y1 - vis_y0; }
};

struct Frame {
  int hact = 2, vact = 1;
  uint32_t bg_color = 0;
  uint32_t bg_alpha = 255;
  Layer layers[4];
};

// Counts of the cases a frame exercised
struct Stats {
  uint64_t applied = 0, src_keyed = 0, dst_keyed = 0, straight = 0, premult = 0;
  uint64_t mode[4] = {0, 0, 0, 0};
  uint64_t saturated = 0;
};

// Round x y / 4095
inline uint32_t mul(uint32_t x, uint32_t y) {
  uint32_t t = x * y + 2048;
  return (t + (t >> 12)) >> 12;
}

inline uint32_t expand8(uint32_t v) { return ((v & 0xff) << 4) | ((v & 0xff) >> 4); }
inline uint32_t expand10(uint32_t v) { return ((v & 0x3ff) << 2) | ((v & 0x3ff) >> 8); }

inline uint32_t key_of(const Pixel &p) { return ((p.c0 >> 4) << 16) | ((p.c1 >> 4) << 8) | (p.c2 >> 4); }

// Visible window on a screen of hact x vact
inline void derive_window(Layer &l, int hact, int vact) {
  l.vis_x0 = std::max(l.win_x, 0);
  l.vis_x1 = std::min(l.win_x + l.win_w, hact);
  l.vis_y0 = std::max(l.win_y, 0);
  l.vis_y1 = std::min(l.win_y + l.win_h, vact);
  l.vis = l.vis_x0 < l.vis_x1 && l.vis_y0 < l.vis_y1;
}

// Background pixel of a frame
inline Pixel background(const Frame &f) {
  return Pixel{expand8(f.bg_alpha), expand10(f.bg_color >> 20), expand10(f.bg_color >> 10), expand10(f.bg_color)};
}

// Compose the active area of output k, raster order
inline std::vector<Pixel> compose(const Frame &f, int k, Stats &stats) {
  std::vector<Pixel> out(size_t(f.hact) * f.vact);
  Pixel bg = background(f);
  for (int y = 0; y < f.vact; y++) {
    for (int x = 0; x < f.hact; x++) {
      Pixel d = bg;
      for (int z = 0; z < 4; z++) {
        for (int i = 0; i < 4; i++) {
          const Layer &l = f.layers[i];
          if (l.owner != k || !l.vis || l.zorder != z) continue;
          if (x < l.vis_x0 || x >= l.vis_x1 || y < l.vis_y0 || y >= l.vis_y1) continue;
          size_t at = size_t(y - l.vis_y0) * l.vis_w() + (x - l.vis_x0);
          const Pixel &s = l.pixels[at];
          bool premult = l.premult[at];
          if (l.src_key_en && key_of(s) == l.src_key) {
            stats.src_keyed++;
            continue;
          }
          if (l.dst_key_en && key_of(d) != l.dst_key) {
            stats.dst_keyed++;
            continue;
          }
          stats.applied++;
          stats.mode[l.alpha_mode]++;
          (premult ? stats.premult : stats.straight)++;
          uint32_t g = expand8(l.global_alpha);
          // Mode 3 is undefined and acts as global
          uint32_t a = l.alpha_mode == 1 ? s.a : l.alpha_mode == 2 ? mul(s.a, g) : g;
          auto term = [&](uint32_t c) {
            if (!premult) return mul(c, a);
            return l.alpha_mode == 1 ? c : mul(c, g);
          };
          uint32_t inv = 4095 - a;
          if (term(s.c0) + mul(d.c0, inv) > 4095 || term(s.c1) + mul(d.c1, inv) > 4095 ||
              term(s.c2) + mul(d.c2, inv) > 4095 || a + mul(d.a, inv) > 4095)
            stats.saturated++;
          d.c0 = std::min<uint32_t>(4095, term(s.c0) + mul(d.c0, inv));
          d.c1 = std::min<uint32_t>(4095, term(s.c1) + mul(d.c1, inv));
          d.c2 = std::min<uint32_t>(4095, term(s.c2) + mul(d.c2, inv));
          d.a = std::min<uint32_t>(4095, a + mul(d.a, inv));
        }
      }
      out[size_t(y) * f.hact + x] = d;
    }
  }
  return out;
}

}  // namespace blend_model
