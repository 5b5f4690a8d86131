// Random surfaces and programs

#include "tb_scene.h"

#include <algorithm>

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

RandomLayer random_graphics_layer(Bench& bench, int owner, int zorder, const OutputSetup& out, RingSetup ring,
                                  Placement placement, int min_width) {
  Rng& rng = bench.rng;
  RandomLayer result;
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
  Placement where = placement;
  if (where == Placement::kAny) {
    int pick = int(rng.range(0, 9));
    where = pick < 6 ? Placement::kInside : pick < 9 ? Placement::kPartly : Placement::kOutside;
  }
  int max_x = std::max(0, out.hact - s.win_w);
  int max_y = std::max(0, out.vact - s.win_h);
  switch (where) {
    case Placement::kInside:
    case Placement::kAny:
      s.win_x = int(rng.range(0, max_x));
      s.win_y = int(rng.range(0, max_y));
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

  // Alpha and keys
  s.alpha_mode = int(rng.range(0, 3));
  s.premult = rng.chance(0.3);
  s.global_alpha = rng.chance(0.3) ? 0xFF : int(rng.range(0, 255));
  s.fill_color = MDP_COLOR(rng.range(0, 1023), rng.range(0, 1023), rng.range(0, 1023));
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
  return strf("owner %d z %d fmt %d crop %d,%d %dx%d win %d,%d alpha %d%s ga %d%s%s ring %d+%d", s.owner, s.zorder,
              s.fmt, s.crop_x, s.crop_y, s.crop_w, s.crop_h, s.win_x, s.win_y, s.alpha_mode,
              s.premult ? " premult" : "", s.global_alpha, s.src_key_en ? " srckey" : "", s.dst_key_en ? " dstkey" : "",
              s.ring[0].base, s.ring[0].size);
}

std::string describe(const OutputSetup& s) {
  return strf("%dx%d total %dx%d%s hsync %d-%d vsync %d-%d pol %d%d%d commit line %d%s csc %d gamma %d dither %d",
              s.hact, s.vact, s.htotal, s.vtotal0, s.interlaced ? strf("+%d interlaced", s.vtotal1).c_str() : "",
              s.hsync_start, s.hsync_end, s.vsync_start, s.vsync_end, s.hsync_pol, s.vsync_pol, s.de_pol,
              s.commit_line, s.enable ? "" : " disabled", s.csc_en, s.gamma_en, s.dither);
}

}  // namespace tb
