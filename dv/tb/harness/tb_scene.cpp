// Random surfaces and programs

#include "tb_scene.h"

#include <algorithm>
#include <cinttypes>
#include <cmath>

#include "mdp_regs.h"

namespace tb {

void fill_surface(Bench& bench, uint32_t base, uint32_t pitch, int row_bytes, int rows, int bytes_per_pixel,
                  int palette) {
  std::vector<std::vector<uint8_t>> colors;
  for (int i = 0; i < palette; ++i) {
    std::vector<uint8_t> color(static_cast<size_t>(bytes_per_pixel), 0);
    for (auto& byte : color) byte = uint8_t(bench.rng.next());
    colors.push_back(color);
  }
  for (int row = 0; row < rows; ++row) {
    uint32_t start = base + uint32_t(row) * pitch;
    if (palette <= 0) {
      bench.axi.mem.fill_random(start, uint32_t(row_bytes), bench.rng);
      continue;
    }
    for (int offset = 0; offset + bytes_per_pixel <= row_bytes; offset += bytes_per_pixel) {
      const auto& color = colors[size_t(bench.rng.range(0, palette - 1))];
      for (int byte = 0; byte < bytes_per_pixel; ++byte) bench.axi.mem.write8(start + uint32_t(offset + byte), color[size_t(byte)]);
    }
  }
}

RingSetup random_ring(Rng& rng, int first, int span, int min_size, int max_size) {
  // Low threshold high enough to cover the memory latency at the test port rates
  RingSetup ring;
  ring.size = int(rng.range(std::min(min_size, span), std::min(span, max_size)));
  ring.base = int(rng.range(first, first + span - ring.size));
  ring.high = std::min(255, 4 * ring.size);
  ring.low = int(rng.range(ring.high * 3 / 4, ring.high));
  ring.urgent = int(rng.range(0, ring.low / 2));
  return ring;
}

void place_window(Rng& rng, LayerSetup& s, const OutputSetup& out, Placement placement, int inside_in_ten) {
  Placement where = placement;
  if (where == Placement::kAny) {
    int pick = int(rng.range(0, 9));
    where = pick < inside_in_ten ? Placement::kInside : pick < 9 ? Placement::kPartly : Placement::kOutside;
  }
  switch (where) {
    case Placement::kInside:
    case Placement::kAny:
      s.win_x = int(rng.range(0, std::max(0, out.hact - s.win_w)));
      s.win_y = int(rng.range(0, std::max(0, out.vact - s.win_h)));
      break;
    case Placement::kPartly:
      s.win_x = int(rng.range(-s.win_w + 1, out.hact - 1));
      s.win_y = int(rng.range(-s.win_h + 1, out.vact - 1));
      break;
    case Placement::kOutside:
      if (rng.chance(0.5)) {
        s.win_x = rng.chance(0.5) ? int(rng.range(-s.win_w - 64, -s.win_w)) : int(rng.range(out.hact, out.hact + 64));
        s.win_y = int(rng.range(-s.win_h, out.vact));
      } else {
        s.win_x = int(rng.range(-s.win_w, out.hact));
        s.win_y = rng.chance(0.5) ? int(rng.range(-s.win_h - 8, -s.win_h)) : int(rng.range(out.vact, out.vact + 8));
      }
      break;
  }
}

// Alpha mode, premultiplication, global alpha and fill color
void random_alpha(Rng& rng, LayerSetup& s, double premult_chance, double opaque_chance) {
  s.alpha_mode = int(rng.range(0, 3));
  s.premult = rng.chance(premult_chance);
  s.global_alpha = rng.chance(opaque_chance) ? 0xFF : int(rng.range(0, 255));
  s.fill_color = MDP_COLOR(rng.range(0, 1023), rng.range(0, 1023), rng.range(0, 1023));
}

namespace {

// Tiles of a plane over rows from to to of the plane
int64_t tiles_over(int fmt, int plane, int64_t from, int64_t to) {
  const int64_t t = mdp::tile_rows(fmt, plane);
  return t ? to / t - from / t + 1 : 0;
}

// Thresholds of a rotated plane by the driver rules over its ring
void strip_thresholds(RingSetup& ring, int64_t strip) {
  ring.high = std::min(255, 4 * ring.size);
  ring.low = ring.high;
  ring.urgent = int(std::min<int64_t>(ring.low, (strip + 511) / 512));
}

// Break one rule of a rotated layer now and then: a ring one segment short of
// two strips, a base off 128 bytes or a pitch one tile short
void break_rotation_rule(Rng& rng, LayerSetup& s) {
  int pick = int(rng.range(0, 2));
  if (pick == 0 && s.ring[0].size > 1) {
    s.ring[0].size -= 1;
    s.ring[0].high = std::min(s.ring[0].high, 4 * s.ring[0].size);
    s.ring[0].low = s.ring[0].high;
    s.ring[0].urgent = std::min(s.ring[0].urgent, s.ring[0].low);
  } else if (pick == 1) {
    s.base0 += 64;
  } else {
    s.pitch0 -= 1;
  }
}

// A rotated graphics layer over a tiled surface of noise
void rotated_graphics_layer(Bench& bench, RandomLayer& result, const OutputSetup& out, RingSetup ring,
                            Placement placement, int min_width) {
  Rng& rng = bench.rng;
  static const std::vector<int> formats = {MDP_FMT_ARGB8888, MDP_FMT_ABGR8888, MDP_FMT_RGBA8888, MDP_FMT_BGRA8888,
                                           MDP_FMT_RGB565,   MDP_FMT_ARGB1555, MDP_FMT_ARGB4444, MDP_FMT_ARGB2101010,
                                           MDP_FMT_INDEX8};
  LayerSetup& s = result.setup;
  s.fmt = rng.pick(formats);
  s.rotation = rng.chance(0.5) ? int(MDP_ROT_90) : int(MDP_ROT_270);
  const int t = mdp::tile_rows(s.fmt, 0);

  // Rotated image within two strips of the ring and the line work
  int cap = std::min({out.hact + 48, 1024, (8 * ring.size - 1) * t, 2 * out.line_budget - 2 * t});
  cap = std::max(1, cap);
  int image_w = int(rng.range(std::min(min_width, cap), cap));
  int image_h = int(rng.range(min_width > 4 ? out.vact : 1, out.vact + 3));
  s.crop_x = int(rng.range(0, 5));
  s.crop_y = int(rng.range(0, 5));
  s.crop_w = image_h;
  s.crop_h = image_w;
  s.win_w = image_w;
  s.win_h = image_h;
  int columns = s.crop_x + s.crop_w + int(rng.range(0, 3));
  int rows = s.crop_y + s.crop_h + int(rng.range(0, 3));
  TiledSurface surface = tiled_surface(bench, s.fmt, columns, rows, Pattern::kNoise, int(rng.range(0, 1)));
  use_tiled(s, surface, s.rotation);
  result.surface_w = columns;
  result.surface_h = rows;

  // Screen position, alpha and keys
  place_window(rng, s, out, placement, 6);
  random_alpha(rng, s, 0.3, 0.3);
  if (rng.chance(0.3)) {
    s.src_key_en = true;
    int row = int(rng.range(s.crop_y, s.crop_y + s.crop_h - 1));
    int column = int(rng.range(s.crop_x, s.crop_x + s.crop_w - 1));
    uint8_t bytes[4] = {};
    uint32_t at = tiled_address(surface, 0, column, row);
    for (int i = 0; i < mdp::format_bytes(s.fmt); ++i) bytes[i] = bench.axi.mem.read8(at + uint32_t(i));
    uint32_t clut[256] = {};
    mdp::Pixel pixel = mdp::decode_rgb(s.fmt, bytes, clut);
    s.src_key = MDP_KEY(pixel.c0 >> 4, pixel.c1 >> 4, pixel.c2 >> 4);
    if (s.fmt == MDP_FMT_INDEX8) s.src_key = uint32_t(rng.next()) & 0xFFFFFF;
  }
  if (rng.chance(0.2)) {
    s.dst_key_en = true;
    s.dst_key = MDP_KEY((out.bg_color >> 22) & 0xFF, (out.bg_color >> 12) & 0xFF, (out.bg_color >> 2) & 0xFF);
  }

  // Ring of the caller with the thresholds of a rotated plane
  s.ring[0] = ring;
  strip_thresholds(s.ring[0], 128 * tiles_over(s.fmt, 0, s.crop_y, s.crop_y + s.crop_h - 1));
  if (rng.chance(1.0 / 16)) break_rotation_rule(rng, s);
}

}  // namespace

RandomLayer random_graphics_layer(Bench& bench, int owner, int zorder, const OutputSetup& out, RingSetup ring,
                                  Placement placement, int min_width, double rotation_chance) {
  Rng& rng = bench.rng;
  RandomLayer result;
  if (rotation_chance > 0.0 && rng.chance(rotation_chance)) {
    result.setup.owner = owner;
    result.setup.zorder = zorder;
    rotated_graphics_layer(bench, result, out, ring, placement, min_width);
    result.text = describe(result.setup);
    return result;
  }
  static const std::vector<int> formats = {MDP_FMT_ARGB8888, MDP_FMT_ABGR8888, MDP_FMT_RGBA8888, MDP_FMT_BGRA8888,
                                           MDP_FMT_RGB888,   MDP_FMT_RGB565,   MDP_FMT_ARGB1555, MDP_FMT_ARGB4444,
                                           MDP_FMT_ARGB2101010, MDP_FMT_INDEX8};
  LayerSetup& s = result.setup;
  s.owner = owner;
  s.zorder = zorder;
  s.fmt = rng.pick(formats);
  int bpp = mdp::format_bytes(s.fmt);

  // Surface and crop
  int surface_w = int(rng.range(std::min(min_width, out.hact), std::min(out.hact + 48, 1024)));
  int surface_h = int(rng.range(min_width > 4 ? out.vact : 1, out.vact + 3));
  s.crop_x = int(rng.range(0, min_width > 4 ? 16 : surface_w - 1));
  s.crop_w = int(rng.range(min_width > 4 ? (surface_w - s.crop_x) / 2 : 1, surface_w - s.crop_x));
  s.crop_y = int(rng.range(0, min_width > 4 ? 0 : surface_h - 1));
  s.crop_h = int(rng.range(min_width > 4 ? (surface_h - s.crop_y + 1) / 2 : 1, surface_h - s.crop_y));
  s.win_w = s.crop_w;
  s.win_h = s.crop_h;
  s.pitch0 = pitch_for(s.fmt, surface_w) + 32u * uint32_t(rng.range(0, 2));
  uint32_t base = bench.alloc(s.pitch0 * uint32_t(surface_h)) + 32u * uint32_t(rng.range(0, 64));
  s.base0 = base;
  result.surface_w = surface_w;
  result.surface_h = surface_h;
  int palette = rng.chance(0.5) ? int(rng.range(2, 6)) : 0;
  fill_surface(bench, base, s.pitch0, surface_w * bpp, surface_h, bpp, palette);

  // Screen position
  place_window(rng, s, out, placement, 6);

  // Alpha and keys
  random_alpha(rng, s, 0.3, 0.3);
  if (rng.chance(0.3)) {
    s.src_key_en = true;
    uint32_t row = uint32_t(rng.range(s.crop_y, s.crop_y + s.crop_h - 1));
    uint32_t column = uint32_t(rng.range(s.crop_x, s.crop_x + s.crop_w - 1));
    uint8_t bytes[4] = {};
    for (int i = 0; i < bpp; ++i) bytes[i] = bench.axi.mem.read8(base + row * s.pitch0 + column * uint32_t(bpp) + uint32_t(i));
    uint32_t clut[256] = {};
    mdp::Pixel pixel = mdp::decode_rgb(s.fmt, bytes, clut);
    s.src_key = MDP_KEY(pixel.c0 >> 4, pixel.c1 >> 4, pixel.c2 >> 4);
    if (s.fmt == MDP_FMT_INDEX8) s.src_key = uint32_t(rng.next()) & 0xFFFFFF;
  }
  if (rng.chance(0.2)) {
    s.dst_key_en = true;
    s.dst_key = MDP_KEY((out.bg_color >> 22) & 0xFF, (out.bg_color >> 12) & 0xFF, (out.bg_color >> 2) & 0xFF);
    if (rng.chance(0.3)) s.dst_key = uint32_t(rng.next()) & 0xFFFFFF;
  }
  s.ring[0] = ring;
  result.text = describe(s);
  return result;
}

OutputSetup random_timing(Rng& rng, int max_hact, int max_vact, uint64_t core_ps, uint64_t port_ps, int min_hact) {
  int hact = 2 * int(rng.range(min_hact / 2, max_hact / 2));
  int blank = 2 * int(rng.range(8, 64));
  int htotal = std::max(hact + blank, 128);
  htotal += htotal & 2;
  int vact = int(rng.range(2, max_vact));
  int lead_min = min_lead_lines(htotal, core_ps, port_ps);
  int vtotal = vact + lead_min + int(rng.range(1, 4));
  int lead = int(rng.range(lead_min, vtotal - vact));
  OutputSetup s = timing_small(hact, htotal, vact, vtotal, lead, core_ps, port_ps);
  s.hsync_pol = rng.chance(0.7);
  s.vsync_pol = rng.chance(0.7);
  s.de_pol = rng.chance(0.8);
  s.vsync_start = int(rng.range(vact, vtotal - 1));
  s.vsync_end = int(rng.range(s.vsync_start + 1, vtotal));
  return s;
}

void random_post(Rng& rng, OutputSetup& out) {
  out.bg_color = MDP_COLOR(rng.range(0, 1023), rng.range(0, 1023), rng.range(0, 1023));
  out.bg_alpha = uint32_t(rng.range(0, 255));
  out.underflow_color = MDP_COLOR(rng.range(0, 1023), rng.range(0, 1023), rng.range(0, 1023));
  out.dither = int(rng.range(0, 3));
  out.csc_en = rng.chance(0.4);
  if (out.csc_en) {
    for (int i = 0; i < 9; ++i) {
      int diagonal = (i % 4 == 0) ? 0x1000 : 0;
      out.csc.coef[i] = int16_t(diagonal + rng.range(-0x600, 0x600));
    }
    for (auto& offset : out.csc.offset) offset = int16_t(rng.range(-512, 511));
  }
  out.gamma_en = rng.chance(0.4);
}

std::vector<uint32_t> random_gamma(Rng& rng) {
  std::vector<uint32_t> entries(1024);
  int64_t value = rng.range(0, 200);
  for (auto& entry : entries) {
    value = std::min<int64_t>(4095, value + rng.range(0, 8));
    entry = uint32_t(rng.chance(0.05) ? rng.range(0, 4095) : value);
  }
  return entries;
}

void write_gamma(Bench& bench, int out, int channel, const std::vector<uint32_t>& entries) {
  for (size_t i = 0; i < entries.size(); ++i)
    bench.write(MDP_GAMMA(uint32_t(out), uint32_t(channel), uint32_t(i)), entries[i]);
}

std::vector<uint32_t> random_clut(Rng& rng) {
  std::vector<uint32_t> entries(256);
  for (auto& entry : entries) entry = rng.u32() & 0xFFFFFF;
  return entries;
}

std::string describe(const LayerSetup& s) {
  return strf("owner %d z %d fmt %d%s crop %d,%d %dx%d win %d,%d alpha %d%s ga %d%s%s ring %d+%d", s.owner, s.zorder,
              s.fmt, s.rotation ? strf(" rotation %d", s.rotation).c_str() : "", s.crop_x, s.crop_y, s.crop_w,
              s.crop_h, s.win_x, s.win_y, s.alpha_mode, s.premult ? " premult" : "", s.global_alpha,
              s.src_key_en ? " srckey" : "", s.dst_key_en ? " dstkey" : "", s.ring[0].base, s.ring[0].size);
}

std::string describe(const OutputSetup& s) {
  return strf("%dx%d total %dx%d%s hsync %d-%d vsync %d-%d pol %d%d%d commit line %d%s csc %d gamma %d dither %d",
              s.hact, s.vact, s.htotal, s.vtotal0, s.interlaced ? strf("+%d interlaced", s.vtotal1).c_str() : "",
              s.hsync_start, s.hsync_end, s.vsync_start, s.vsync_end, s.hsync_pol, s.vsync_pol, s.de_pol,
              s.commit_line, s.enable ? "" : " disabled", s.csc_en, s.gamma_en, s.dither);
}

// Video surfaces and layers

VideoSurface video_surface(Bench& bench, int fmt, int width, int height, Pattern pattern) {
  Rng& rng = bench.rng;
  VideoSurface v;
  v.fmt = fmt;
  v.width = width;
  v.height = height;
  bool two_plane = mdp::format_two_plane(fmt);
  v.pitch0 = video_pitch_for(fmt, 0, width) + 32u * uint32_t(rng.range(0, 1));
  v.pitch1 = two_plane ? video_pitch_for(fmt, 1, width) + 32u * uint32_t(rng.range(0, 1)) : 0u;
  uint32_t chroma_rows = uint32_t(height + 1) / 2u;
  v.base0 = bench.alloc(v.pitch0 * uint32_t(height) + 4096u) + 32u * uint32_t(rng.range(0, 32));
  if (two_plane) v.base1 = bench.alloc(v.pitch1 * chroma_rows + 4096u) + 32u * uint32_t(rng.range(0, 32));

  if (pattern == Pattern::kNoise || !mdp::format_is_yuv(fmt)) {
    for (int y = 0; y < height; ++y)
      bench.axi.mem.fill_random(v.base0 + uint32_t(y) * v.pitch0, video_row_bytes(fmt, 0, width), rng);
    for (uint32_t r = 0; two_plane && r < chroma_rows; ++r)
      bench.axi.mem.fill_random(v.base1 + r * v.pitch1, video_row_bytes(fmt, 1, width), rng);
    return v;
  }

  // Ramps over the whole 8-bit range with a little noise, scaled for P010
  const double kPi = 3.14159265358979323846;
  auto luma = [&](int x, int y) {
    double value = 8.0 + 240.0 * double(x) / double(std::max(1, width - 1)) + 14.0 * std::sin(double(y) * 0.7) +
                   double(rng.range(-6, 6));
    return int(std::clamp(value, 0.0, 255.0) * 4.0 + double(rng.range(0, 3)));
  };
  auto chroma = [&](int s, int r, bool red) {
    double u = double(2 * s) / double(std::max(1, width - 1));
    double w = double(2 * r) / double(std::max(1, height - 1));
    double value = red ? 128.0 + 110.0 * std::sin(kPi * (u + 0.5 * w)) : 128.0 + 110.0 * std::cos(kPi * (1.3 * u - w));
    value += double(rng.range(-5, 5));
    return int(std::clamp(value, 0.0, 255.0) * 4.0 + double(rng.range(0, 3)));
  };
  auto put8 = [&](uint32_t addr, int value10) { bench.axi.mem.write8(addr, uint8_t(value10 >> 2)); };
  auto put16 = [&](uint32_t addr, int value10) {
    bench.axi.mem.write8(addr, uint8_t((value10 << 6) & 0xC0));
    bench.axi.mem.write8(addr + 1, uint8_t(value10 >> 2));
  };
  for (int y = 0; y < height; ++y) {
    uint32_t row = v.base0 + uint32_t(y) * v.pitch0;
    for (int x = 0; x < width; x += 2) {
      int y0 = luma(x, y);
      int y1 = luma(x + 1, y);
      if (fmt == MDP_FMT_UYVY || fmt == MDP_FMT_YUY2) {
        int cb = chroma(x / 2, y / 2, false);
        int cr = chroma(x / 2, y / 2, true);
        uint32_t at = row + 2u * uint32_t(x);
        bool uyvy = fmt == MDP_FMT_UYVY;
        put8(at, uyvy ? cb : y0);
        put8(at + 1, uyvy ? y0 : cb);
        put8(at + 2, uyvy ? cr : y1);
        put8(at + 3, uyvy ? y1 : cr);
      } else if (fmt == MDP_FMT_P010) {
        put16(row + 2u * uint32_t(x), y0);
        if (x + 1 < width) put16(row + 2u * uint32_t(x) + 2u, y1);
      } else {
        put8(row + uint32_t(x), y0);
        if (x + 1 < width) put8(row + uint32_t(x) + 1u, y1);
      }
    }
  }
  for (uint32_t r = 0; two_plane && r < chroma_rows; ++r) {
    uint32_t row = v.base1 + r * v.pitch1;
    for (int s = 0; 2 * s < width; ++s) {
      int cb = chroma(s, int(r), false);
      int cr = chroma(s, int(r), true);
      if (fmt == MDP_FMT_P010) {
        put16(row + 4u * uint32_t(s), cb);
        put16(row + 4u * uint32_t(s) + 2u, cr);
      } else {
        bool nv21 = fmt == MDP_FMT_NV21;
        put8(row + 2u * uint32_t(s), nv21 ? cr : cb);
        put8(row + 2u * uint32_t(s) + 1u, nv21 ? cb : cr);
      }
    }
  }
  return v;
}

int video_luma(const Bench& bench, const VideoSurface& v, int x, int y) {
  uint32_t row = v.base0 + uint32_t(y) * v.pitch0;
  switch (v.fmt) {
    case MDP_FMT_UYVY:
      return bench.axi.mem.read8(row + 4u * uint32_t(x / 2) + 1u + 2u * uint32_t(x & 1));
    case MDP_FMT_YUY2:
      return bench.axi.mem.read8(row + 4u * uint32_t(x / 2) + 2u * uint32_t(x & 1));
    case MDP_FMT_P010:
      return (bench.axi.mem.read8(row + 2u * uint32_t(x)) | (bench.axi.mem.read8(row + 2u * uint32_t(x) + 1u) << 8)) >> 6;
    default:
      return bench.axi.mem.read8(row + uint32_t(x));
  }
}

std::pair<int, int> video_chroma(const Bench& bench, const VideoSurface& v, int r, int s) {
  const SparseMemory& mem = bench.axi.mem;
  if (v.fmt == MDP_FMT_UYVY || v.fmt == MDP_FMT_YUY2) {
    uint32_t at = v.base0 + uint32_t(r) * v.pitch0 + 4u * uint32_t(s) + (v.fmt == MDP_FMT_UYVY ? 0u : 1u);
    return {mem.read8(at), mem.read8(at + 2u)};
  }
  uint32_t row = v.base1 + uint32_t(r) * v.pitch1;
  if (v.fmt == MDP_FMT_P010) {
    uint32_t at = row + 4u * uint32_t(s);
    return {(mem.read8(at) | (mem.read8(at + 1u) << 8)) >> 6, (mem.read8(at + 2u) | (mem.read8(at + 3u) << 8)) >> 6};
  }
  int first = mem.read8(row + 2u * uint32_t(s));
  int second = mem.read8(row + 2u * uint32_t(s) + 1u);
  return v.fmt == MDP_FMT_NV21 ? std::make_pair(second, first) : std::make_pair(first, second);
}

// Use case 1 memory
void use_case1_memory(Bench& bench, double gbps) {
  bench.axi.cfg.bandwidth_gbps = gbps;
  bench.axi.cfg.latency_min_ns = 300.0;
  bench.axi.cfg.latency_max_ns = 1500.0;
  bench.axi.cfg.interleave = true;
}

// Tiled surfaces

TiledSurface tiled_surface(Bench& bench, int fmt, int width, int height, Pattern pattern, int pitch_slack_tiles) {
  Rng& rng = bench.rng;
  TiledSurface t;
  t.fmt = fmt;
  t.width = width;
  t.height = height;
  const int planes = mdp::format_two_plane(fmt) ? 2 : 1;
  for (int p = 0; p < planes; ++p) {
    const int columns = p == 0 ? width : (width + 1) / 2;
    const int rows = p == 0 ? height : (height + 1) / 2;
    const int tile_rows = (rows + mdp::tile_rows(fmt, p) - 1) / mdp::tile_rows(fmt, p);
    t.pitch[p] = uint32_t((columns + 1) / 2 + pitch_slack_tiles);
    const uint32_t bytes = 128u * t.pitch[p] * uint32_t(tile_rows);
    t.base[p] = bench.alloc(bytes + 1024u) + 128u * uint32_t(rng.range(0, 7));
    bench.axi.mem.fill_random(t.base[p], bytes, rng);
  }
  if (pattern == Pattern::kNoise || !mdp::format_is_yuv(fmt)) return t;

  // Copy the smooth ramps of a linear surface element by element
  const VideoSurface linear = video_surface(bench, fmt, width, height, Pattern::kSmooth);
  for (int p = 0; p < planes; ++p) {
    const int e = mdp::tile_element(fmt, p);
    const int columns = p == 0 ? width : (width + 1) / 2;
    const int rows = p == 0 ? height : (height + 1) / 2;
    const uint32_t base = p == 0 ? linear.base0 : linear.base1;
    const uint32_t pitch = p == 0 ? linear.pitch0 : linear.pitch1;
    for (int y = 0; y < rows; ++y) {
      for (int x = 0; x < columns; ++x) {
        const uint32_t from = base + uint32_t(y) * pitch + uint32_t(x * e);
        const uint32_t to = tiled_address(t, p, x, y);
        for (int b = 0; b < e; ++b) bench.axi.mem.write8(to + uint32_t(b), bench.axi.mem.read8(from + uint32_t(b)));
      }
    }
  }
  return t;
}

uint32_t tiled_address(const TiledSurface& surface, int plane, int x, int y) {
  return surface.base[plane] + uint32_t(mdp::tiled_offset(surface.fmt, plane, surface.pitch[plane], x, y));
}

void use_tiled(LayerSetup& setup, const TiledSurface& surface, int rotation) {
  setup.fmt = surface.fmt;
  setup.rotation = rotation;
  setup.base0 = surface.base[0];
  setup.base1 = surface.base[1];
  setup.pitch0 = surface.pitch[0];
  setup.pitch1 = surface.pitch[1];
  if (setup.crop_w == 0 || setup.crop_h == 0) {
    setup.crop_x = 0;
    setup.crop_y = 0;
    setup.crop_w = surface.width;
    setup.crop_h = surface.height;
    setup.win_w = surface.height;
    setup.win_h = surface.width;
  }
}

mdp::LayerCfg preview_layer(int layer, const LayerSetup& setup, int64_t area_w, int64_t area_h) {
  mdp::Model scratch;
  for (const auto& write_op : layer_writes(layer, setup)) scratch.apb_write(write_op.first, write_op.second);
  mdp::LayerCfg cfg = scratch.shadow_layer(layer);
  mdp::derive_layer(cfg, area_w, area_h, false);
  return cfg;
}

int64_t strip_bytes(const mdp::LayerCfg& cfg, int plane) { return 128 * cfg.walk[plane].tiles; }

RingSetup strip_ring(int base, int64_t strip_bytes, int count) {
  RingSetup ring;
  ring.base = base;
  ring.size = int(std::max<int64_t>(1, (int64_t(count) * strip_bytes + 2047) / 2048));
  ring.high = std::min(255, 4 * ring.size);
  ring.low = ring.high;
  ring.urgent = int(std::min<int64_t>(ring.low, (strip_bytes + 511) / 512));
  return ring;
}

int stall_cover_strips(int passes, double stall_ns, double line_ns) {
  return std::max(2, 1 + int(std::ceil(double(passes) * stall_ns / (2.0 * line_ns))));
}

int size_rotated_rings(LayerSetup& setup, int layer, int64_t area_w, int64_t area_h, int first, const int strips[2]) {
  const mdp::LayerCfg cfg = preview_layer(layer, setup, area_w, area_h);

  // Lines of the first output line in either field: rows 0 to m_0 of a scaled layer
  int64_t last = cfg.field_fetch ? 1 : 0;
  if (cfg.scale_en) {
    for (int parity = 0; parity < 2; ++parity) {
      int64_t position = cfg.src_vphase + (parity ? int64_t(cfg.vstep / 2) : 0);
      int64_t n = position >= 0 ? position / 65536 : -((-position + 65535) / 65536);
      last = std::max(last, std::clamp<int64_t>(n + 2, 0, cfg.src_h - 1));
    }
  }
  const int64_t first_lines[2] = {last + 1, (cfg.src_y + last + 1) / 2 - cfg.src_y / 2 + 1};

  // Rings of whole strips, URGENT over the strips of those lines as well
  int at = first;
  for (int p = 0; p < cfg.planes(); ++p) {
    const mdp::StripWalk& walk = cfg.walk[p];
    setup.ring[p] = strip_ring(at, strip_bytes(cfg, p), strips[p]);
    const int64_t held = std::clamp<int64_t>((walk.line_first + first_lines[p] - 1) / 2 + 1, 1, std::max<int64_t>(1, walk.strips));
    setup.ring[p].urgent = int(std::min<int64_t>(setup.ring[p].low, (held * strip_bytes(cfg, p) + 511) / 512));
    at += setup.ring[p].size;
  }
  setup.fetch_budget = uint32_t(mdp::fetch_plan(cfg, 0, false).bytes_per_line);
  return at - first;
}

void write_scaler(Bench& bench, int scaler, const mdp::ScalerTable& table) {
  uint32_t s = uint32_t(scaler);
  for (uint32_t p = 0; p < uint32_t(mdp::kScalePhases); ++p) {
    for (uint32_t t = 0; t < uint32_t(mdp::kScaleHTaps); ++t) bench.write(MDP_SCOEF_H(s, p, t), uint32_t(table.h[p][t]) & 0x3FFu);
    for (uint32_t t = 0; t < uint32_t(mdp::kScaleVTaps); ++t) bench.write(MDP_SCOEF_V(s, p, t), uint32_t(table.v[p][t]) & 0x3FFu);
  }
}

mdp::ScalerTable random_scaler(Rng& rng, std::string* name) {
  int pick = int(rng.range(0, 9));
  if (pick < 5) {
    if (name) *name = "lanczos";
    return scaler_lanczos();
  }
  if (pick < 7) {
    if (name) *name = "linear";
    return scaler_linear();
  }
  if (pick < 8) {
    if (name) *name = "identity";
    return scaler_identity();
  }
  // Coefficients over the whole 10-bit range push sums past both clamps
  if (name) *name = "random";
  mdp::ScalerTable table{};
  for (auto& phase : table.h) {
    for (auto& tap : phase) tap = int16_t(rng.range(-512, 511));
  }
  for (auto& phase : table.v) {
    for (auto& tap : phase) tap = int16_t(rng.range(-512, 511));
  }
  if (pick == 8) {
    for (auto& phase : table.h) phase[2] = int16_t(rng.range(128, 511));
    for (auto& phase : table.v) phase[1] = int16_t(rng.range(128, 511));
  }
  return table;
}

namespace {

// Chroma, range mapping, matrix, alpha and keys of a random video layer
void video_post(Rng& rng, LayerSetup& s, const OutputSetup& out) {
  // Chroma, range mapping and matrix
  s.chroma_interp = rng.chance(0.5);
  s.csc_en = rng.chance(0.7);
  if (s.csc_en) {
    if (mdp::format_is_yuv(s.fmt) && rng.chance(0.6)) {
      s.csc = csc_bt709_limited(s.fmt == MDP_FMT_P010 ? 10 : 8);
    } else {
      for (int i = 0; i < 9; ++i) s.csc.coef[i] = int16_t((i % 4 == 0 ? 0x1000 : 0) + rng.range(-0x900, 0x900));
      for (auto& offset : s.csc.offset) offset = int16_t(rng.range(-2048, 2047));
    }
    if (rng.chance(0.4)) s.range_map = uint32_t(rng.range(0, 255));
  } else if (rng.chance(0.2)) {
    s.range_map = uint32_t(rng.range(0, 255));
  }

  // Alpha and keys
  random_alpha(rng, s, 0.2, 0.4);
  if (rng.chance(0.15)) {
    s.dst_key_en = true;
    s.dst_key = MDP_KEY((out.bg_color >> 22) & 0xFF, (out.bg_color >> 12) & 0xFF, (out.bg_color >> 2) & 0xFF);
  }
  if (rng.chance(0.1)) {
    s.src_key_en = true;
    s.src_key = uint32_t(rng.next()) & 0xFFFFFF;
  }
}

// The tiled surface of a rotated random video layer, whose crop is given in
// the rotated image's terms, and its rings by the driver rules from segment
// first within span, with a spare segment or more now and then
void rotated_video_surface(Bench& bench, LayerSetup& s, int image_w, int image_h, int first, int span) {
  Rng& rng = bench.rng;
  std::swap(s.crop_x, s.crop_y);
  std::swap(s.crop_w, s.crop_h);
  s.rotation = rng.chance(0.5) ? int(MDP_ROT_90) : int(MDP_ROT_270);
  Pattern pattern = rng.chance(0.5) ? Pattern::kNoise : Pattern::kSmooth;
  TiledSurface surface = tiled_surface(bench, s.fmt, image_h, image_w, pattern, int(rng.range(0, 1)));
  use_tiled(s, surface, s.rotation);

  // Rings of two strips of the crop's tile rows, and the spare shared out
  const int planes = mdp::format_two_plane(s.fmt) ? 2 : 1;
  int64_t strips[2] = {0, 0};
  int used = 0;
  for (int p = 0; p < planes; ++p) {
    const int64_t y0 = p == 0 ? s.crop_y : s.crop_y / 2;
    const int64_t y1 = p == 0 ? s.crop_y + s.crop_h - 1 : (s.crop_y + s.crop_h - 1) / 2;
    strips[p] = 128 * tiles_over(s.fmt, p, y0, y1);
    s.ring[p] = strip_ring(0, strips[p], 2);
    used += s.ring[p].size;
  }
  int spare = std::max(0, span - used);
  int at = first;
  for (int p = 0; p < planes; ++p) {
    s.ring[p].base = at;
    s.ring[p].size += int(rng.range(0, spare / 2));
    strip_thresholds(s.ring[p], strips[p]);
    at += s.ring[p].size;
  }
  if (rng.chance(1.0 / 16)) break_rotation_rule(rng, s);
}

}  // namespace

RandomLayer random_video_layer(Bench& bench, int owner, int zorder, const OutputSetup& out, int first, int span,
                               Placement placement, double scale_chance, double rotation_chance) {
  Rng& rng = bench.rng;
  RandomLayer result;
  LayerSetup& s = result.setup;
  static const std::vector<int> formats = {MDP_FMT_NV12, MDP_FMT_NV12, MDP_FMT_NV21,     MDP_FMT_NV21,
                                           MDP_FMT_P010, MDP_FMT_P010, MDP_FMT_UYVY,     MDP_FMT_UYVY,
                                           MDP_FMT_YUY2, MDP_FMT_YUY2, MDP_FMT_ARGB8888, MDP_FMT_RGB565,
                                           MDP_FMT_RGB888, MDP_FMT_ARGB2101010};
  static const std::vector<int> rotatable = {MDP_FMT_NV12, MDP_FMT_NV12,     MDP_FMT_NV21,   MDP_FMT_P010,
                                             MDP_FMT_P010, MDP_FMT_ARGB8888, MDP_FMT_RGB565, MDP_FMT_ARGB2101010};
  s.owner = owner;
  s.zorder = zorder;
  bool rotate = rotation_chance > 0.0 && rng.chance(rotation_chance);
  s.fmt = rng.pick(rotate ? rotatable : formats);
  bool two_plane = mdp::format_two_plane(s.fmt);
  bool scaled = rng.chance(scale_chance);

  // Window, steps and crop
  int win_w = int(rng.range(1, std::min(out.hact + 32, 640)));
  int win_h = int(rng.range(1, out.vact + 2));
  if (rng.chance(0.5)) win_w = int(rng.range(std::max(1, out.hact / 2), out.hact));
  uint32_t hstep = 0x10000;
  uint32_t vstep = 0x10000;
  if (scaled) {
    auto step = [&]() {
      int pick = int(rng.range(0, 5));
      if (pick == 0) return uint32_t(rng.range(0x1000, 0x8000));
      if (pick == 1) return uint32_t(rng.range(0x20000, 0x40000));
      if (pick == 2) return uint32_t(rng.pick(std::vector<int64_t>{0x1000, 0x8000, 0x10000, 0x20000, 0x40000}));
      return uint32_t(rng.range(0x8000, 0x20000));
    };
    hstep = step();
    vstep = step();
  }
  int64_t budget = out.line_budget;
  int rows = int((vstep + 0xFFFF) >> 16);
  int crop_w = std::max(1, int((int64_t(win_w) * hstep) >> 16) + int(rng.range(-2, 2)));
  int crop_h = std::max(1, int((int64_t(win_h) * vstep) >> 16) + int(rng.range(-1, 1)));
  if (!scaled) {
    crop_w = win_w;
    crop_h = win_h;
  }
  // Line work within the output's budget, rows within the ring
  // Formats of three or four bytes per pixel are read at four pixels a cycle.
  const int group = (s.fmt <= 4 || s.fmt == 8) ? 4 : 8;
  int64_t max_src = std::min<int64_t>(960, (budget / rows) * group - group);
  int ring_rows = scaled ? 4 + 2 * rows : 2;
  int max_row_bytes = (span - (two_plane ? 3 : 0)) * 2048 / ring_rows;
  while (crop_w > 1 && (crop_w + 6 > max_src || int(video_row_bytes(s.fmt, 0, crop_w + 6)) > max_row_bytes)) {
    crop_w = std::max(1, crop_w * 3 / 4);
    if (!scaled) win_w = crop_w;
  }
  // Two strips of each plane within the span, and passes within the line work
  if (rotate) {
    auto tiles = [&](int plane, int width) {
      int samples = plane == 0 ? width : (width + 2) / 2;
      return samples / mdp::tile_rows(s.fmt, plane) + 2;
    };
    auto fits = [&](int width) {
      int segments = (2 * 128 * tiles(0, width) + 2047) / 2048;
      if (two_plane) segments += (2 * 128 * tiles(1, width) + 2047) / 2048;
      return segments <= span && tiles(0, width) * mdp::tile_rows(s.fmt, 0) <= max_src;
    };
    while (crop_w > 1 && !fits(crop_w)) {
      crop_w = std::max(1, crop_w * 3 / 4);
      if (!scaled) win_w = crop_w;
    }
  }
  int surface_w = crop_w + int(rng.range(0, 40));
  int surface_h = crop_h + int(rng.range(0, 6));
  s.crop_x = int(rng.range(0, surface_w - crop_w));
  s.crop_y = int(rng.range(0, surface_h - crop_h));
  s.crop_w = crop_w;
  s.crop_h = crop_h;
  s.win_w = scaled ? win_w : crop_w;
  s.win_h = scaled ? win_h : crop_h;
  s.scale_en = scaled;
  s.hstep = hstep;
  s.vstep = vstep;
  if (scaled) {
    s.hphase = int32_t(rng.range(-0x20000, 0x20000));
    s.vphase = int32_t(rng.range(-0x20000, 0x20000));
    if (rng.chance(0.4)) {
      s.hphase = (int32_t(hstep) - 0x10000) / 2;
      s.vphase = (int32_t(vstep) - 0x10000) / 2;
    }
  }

  if (rotate) {
    rotated_video_surface(bench, s, surface_w, surface_h, first, span);
    result.surface_w = surface_h;
    result.surface_h = surface_w;
    place_window(rng, s, out, placement, 5);
    video_post(rng, s, out);
    result.text = describe_video(s);
    return result;
  }

  VideoSurface surface = video_surface(bench, s.fmt, surface_w, surface_h, rng.chance(0.5) ? Pattern::kNoise : Pattern::kSmooth);
  s.base0 = surface.base0;
  s.base1 = surface.base1;
  s.pitch0 = surface.pitch0;
  s.pitch1 = surface.pitch1;
  result.surface_w = surface_w;
  result.surface_h = surface_h;

  // Rings sized for the rows in use
  auto segments = [&](int plane, int count) {
    int bytes = int(video_row_bytes(s.fmt, plane, crop_w + 6)) * count;
    return std::max(1, (bytes + 2047) / 2048);
  };
  int size0 = segments(0, ring_rows);
  int size1 = two_plane ? segments(1, (ring_rows + 1) / 2 + 1) : 0;
  int spare = std::max(0, span - size0 - size1);
  size0 += int(rng.range(0, spare / 2));
  s.ring[0] = ring_of(first, std::min(size0, span - size1));
  s.ring[0].low = int(rng.range(s.ring[0].high * 3 / 4, s.ring[0].high));
  if (two_plane) {
    s.ring[1] = ring_of(first + s.ring[0].size, std::max(1, std::min(size1 + int(rng.range(0, spare / 2)), span - s.ring[0].size)));
    s.ring[1].low = int(rng.range(s.ring[1].high * 3 / 4, s.ring[1].high));
  }

  // Screen position
  place_window(rng, s, out, placement, 5);

  video_post(rng, s, out);
  result.text = describe_video(s);
  return result;
}

std::string describe_video(const LayerSetup& s) {
  return strf("owner %d z %d fmt %d%s%s%s%s crop %d,%d %dx%d win %d,%d %dx%d step 0x%05x 0x%05x phase %d %d range 0x%02x "
              "alpha %d%s ga %d rings %d+%d %d+%d",
              s.owner, s.zorder, s.fmt, s.rotation ? strf(" rotation %d", s.rotation).c_str() : "",
              s.scale_en ? " scaled" : "", s.chroma_interp ? " linear" : " replicate",
              s.csc_en ? " csc" : "", s.crop_x, s.crop_y, s.crop_w, s.crop_h, s.win_x, s.win_y, s.win_w, s.win_h,
              s.hstep, s.vstep, s.hphase, s.vphase, s.range_map, s.alpha_mode, s.premult ? " premult" : "",
              s.global_alpha, s.ring[0].base, s.ring[0].size, s.ring[1].base, s.ring[1].size);
}

// Steps of the video-layer tests

OutputSetup test_output(const Bench& bench, int port, int hact, int htotal, int vact, int vtotal, uint32_t bg_color,
                        uint32_t underflow_color) {
  OutputSetup out = timing_small(hact, htotal, vact, vtotal, 4, bench.opt.core_period_ps,
                                 bench.opt.port_period_ps[size_t(port)]);
  out.bg_color = bg_color;
  out.underflow_color = underflow_color;
  return out;
}

void commit_output(Bench& bench, int port, bool first) {
  if (first) {
    bench.bring_up(MDP_GO_OUT(uint32_t(port)));
    return;
  }
  bench.go(MDP_GO_OUT(uint32_t(port)));
  bench.wait_go_done(port);
}

bool expect_committed(Bench& bench, int port, const std::string& failure) {
  if (bench.last_outcome(port) == mdp::Model::Outcome::kCommitted) return true;
  log().error("%s", failure.c_str());
  return false;
}

uint32_t commit_for_verdict(Bench& bench, int port) {
  commit_output(bench, port);
  bench.run_cycles(200);
  return bench.read(MDP_REJECT_CAUSE(uint32_t(port)));
}

LayerSetup noise_graphics_layer(Bench& bench, int owner, int fmt, int width, int height, RingSetup ring) {
  uint32_t pitch = pitch_for(fmt, width);
  uint32_t base = bench.alloc(pitch * uint32_t(height));
  int bpp = mdp::format_bytes(fmt);
  fill_surface(bench, base, pitch, width * bpp, height, bpp, 0);
  return packed_layer(owner, fmt, base, width, height, 0, 0, ring);
}

void bring_up_both(Bench& bench, const OutputSetup& out0, const OutputSetup& out1,
                   const std::vector<std::pair<int, LayerSetup>>& layers) {
  write_scaler(bench, MDP_SCALER_V0, scaler_lanczos());
  bench.program_output(0, out0);
  bench.program_output(1, out1);
  for (const auto& layer : layers) bench.program_layer(layer.first, layer.second);
  bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));
}

void bring_up_v0(Bench& bench, const OutputSetup& out, const LayerSetup& v0) {
  log().info("V0: %s", describe_video(v0).c_str());
  write_scaler(bench, MDP_SCALER_V0, scaler_lanczos());
  bench.program_output(0, out);
  bench.program_layer(2, v0);
  bench.bring_up(MDP_GO_OUT(0));
}

LayerSetup bring_up_lead_scene(Bench& bench, const OutputSetup& out, int g1_ring_size) {
  // Graphics layers and the unscaled V0
  fill_surface(bench, 0x10000000, pitch_for(MDP_FMT_ARGB1555, 400), 400 * 2, 4, 2, 0);
  fill_surface(bench, 0x11000000, pitch_for(MDP_FMT_BGRA8888, 420), 420 * 4, 3, 4, 0);
  LayerSetup g0 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_ARGB1555, 0x10000000, 400, 4, 11, 0, ring_of(9, 2));
  g0.crop_x = 11;
  g0.crop_w = 374;
  g0.win_w = 374;
  g0.alpha_mode = MDP_ALPHA_COMBINED;
  g0.global_alpha = 69;
  LayerSetup g1 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_BGRA8888, 0x11000000, 420, 3, 36, 0, ring_of(20, g1_ring_size));
  g1.zorder = 1;
  g1.crop_x = 10;
  g1.crop_w = 408;
  g1.win_w = 408;
  g1.alpha_mode = MDP_ALPHA_COMBINED;
  VideoSurface small = video_surface(bench, MDP_FMT_NV21, 560, 4, Pattern::kNoise);
  LayerSetup before = video_layer(MDP_OWNER_OUT0, small, 5, 1, 533, 2, 30, 1, 533, 2, ring_of(24, 6), ring_of(30, 2));
  before.zorder = 2;

  // Bring up
  bench.program_output(0, out);
  bench.program_layer(0, g0);
  bench.program_layer(1, g1);
  bench.program_layer(2, before);
  bench.bring_up(MDP_GO_OUT(0));
  bench.run_frames(0, 2);

  // Scaled V0
  VideoSurface argb = video_surface(bench, MDP_FMT_ARGB8888, 960, 3, Pattern::kNoise);
  LayerSetup v0 = video_layer(MDP_OWNER_OUT0, argb, 22, 0, 921, 3, 0, 0, 622, 5, ring_of(24, 11));
  v0.zorder = 2;
  v0.hstep = 0x3835A;
  v0.vstep = 0x0B29A;
  v0.hphase = 115092;
  v0.vphase = 123418;
  v0.chroma_interp = true;
  v0.csc_en = true;
  for (int i = 0; i < 9; ++i) v0.csc.coef[i] = int16_t(i % 4 == 0 ? 0x0E00 : 0x0100);
  v0.alpha_mode = MDP_ALPHA_COMBINED;
  v0.global_alpha = 154;
  return v0;
}

void expect_no_underflow(Bench& bench, const char* what) {
  for (int port = 0; port < 2; ++port) {
    uint32_t count = bench.read(MDP_UNDERFLOW_COUNT(port));
    log().info("%s: port %d showed %" PRIu64 " underflow pixels, UNDERFLOW_COUNT%d %u, %" PRIu64 " frames compared",
               what, port, bench.underflow_pixels(port), port, count, bench.frames_checked(port));
    if (count != 0) log().error("UNDERFLOW_COUNT%d is %u, the target is 0", port, count);
  }
}

int finish_without_underflow(Bench& bench, const std::string& test_name, const char* what) {
  bench.check_status();
  expect_no_underflow(bench, what);
  return bench.finish(test_name);
}

void program_wb(Bench& bench, const WbSetup& s) {
  bench.write(MDP_WB_FORMAT, uint32_t(s.fmt));
  bench.write(MDP_WB_BASE0, s.base0);
  bench.write(MDP_WB_BASE1, s.base1);
  bench.write(MDP_WB_PITCH, MDP_PAIR(s.pitch0, s.pitch1));
  bench.write(MDP_WB_OUT_SIZE, MDP_PAIR(s.out_w, s.out_h));
  bench.write(MDP_WB_HSTEP, s.hstep);
  bench.write(MDP_WB_VSTEP, s.vstep);
  bench.write(MDP_WB_HPHASE, uint32_t(s.hphase));
  bench.write(MDP_WB_VPHASE, uint32_t(s.vphase));
  for (uint32_t n = 0; n < 5; ++n) {
    uint32_t low = uint16_t(s.csc.coef[2 * n]);
    uint32_t high = n < 4 ? uint16_t(s.csc.coef[2 * n + 1]) : 0u;
    bench.write(MDP_WB_CSC_C(n), MDP_PAIR(low, high));
  }
  for (uint32_t n = 0; n < 3; ++n)
    bench.write(MDP_WB_CSC_OFF(n), MDP_OFFSETS(s.csc.offset[2 * n], s.csc.offset[2 * n + 1]));
  bench.write(MDP_WB_IDLE_CYCLES, uint32_t(s.idle_cycles));
  bench.write(MDP_WB_CTRL, (s.enable ? MDP_WB_CTRL_ENABLE : 0u) | (uint32_t(s.source) << MDP_WB_CTRL_SOURCE_SHIFT) |
                               (s.csc_en ? MDP_WB_CTRL_CSC_EN : 0u) | (s.scale_en ? MDP_WB_CTRL_SCALE_EN : 0u));
}

CscSetup rgb_to_yuv() {
  CscSetup c;
  const int16_t coef[9] = {1799, -1634, -165, 748, 2516, 254, -412, -1387, 1799};
  const int16_t offset[6] = {0, 0, 0, 2048, 256, 2048};
  for (int n = 0; n < 9; ++n) c.coef[n] = coef[n];
  for (int n = 0; n < 6; ++n) c.offset[n] = offset[n];
  return c;
}

}  // namespace tb
