// Murree-DPU reference model: pixel stages

#include <algorithm>
#include <cstdio>

#include "mdp_model.h"

namespace mdp {

namespace {

int64_t floor_div2(int64_t a) { return a >= 0 ? a / 2 : -((1 - a) / 2); }

uint16_t clamp12(int64_t value) { return uint16_t(std::clamp<int64_t>(value, 0, kCompMax)); }

uint32_t le16(const uint8_t* b) { return uint32_t(b[0]) | (uint32_t(b[1]) << 8); }

uint32_t le24(const uint8_t* b) { return le16(b) | (uint32_t(b[2]) << 16); }

uint32_t le32(const uint8_t* b) { return le24(b) | (uint32_t(b[3]) << 24); }

// Read bytes at a 64-bit address, wrapping at 4 GB
uint8_t read8(const Memory& mem, int64_t addr) { return mem.read8(uint32_t(addr)); }

uint32_t read16(const Memory& mem, int64_t addr) {
  return uint32_t(read8(mem, addr)) | (uint32_t(read8(mem, addr + 1)) << 8);
}

// Expand a 30-bit port color to 12-bit components
Pixel expand_color(uint32_t color) {
  Pixel p;
  p.c0 = expand((color >> 20) & 0x3FF, 10);
  p.c1 = expand((color >> 10) & 0x3FF, 10);
  p.c2 = expand(color & 0x3FF, 10);
  return p;
}

// Chroma sample pair (Cb, Cr) of chroma row r and sample s, 12 bits
struct Chroma {
  int64_t cb;
  int64_t cr;
};

}  // namespace

bool Pixel::operator==(const Pixel& o) const {
  return a == o.a && c0 == o.c0 && c1 == o.c1 && c2 == o.c2 && premult == o.premult;
}

std::string Pixel::str() const {
  char text[64];
  std::snprintf(text, sizeof(text), "{a %u c0 %u c1 %u c2 %u%s}", a, c0, c1, c2, premult ? " pm" : "");
  return text;
}

// Memory images

uint8_t MemoryImage::read8(uint32_t addr) const {
  const uint64_t off = uint64_t(addr) - base_;
  if (addr < base_ || off >= bytes_.size()) return 0;
  return bytes_[off];
}

void MemoryImage::write8(uint32_t addr, uint8_t value) {
  const uint64_t off = uint64_t(addr) - base_;
  if (addr >= base_ && off < bytes_.size()) bytes_[off] = value;
}

void MemoryImage::write16(uint32_t addr, uint16_t value) {
  write8(addr, uint8_t(value));
  write8(addr + 1, uint8_t(value >> 8));
}

void MemoryImage::write32(uint32_t addr, uint32_t value) {
  write16(addr, uint16_t(value));
  write16(addr + 2, uint16_t(value >> 16));
}

// Arithmetic

uint16_t expand(uint32_t value, int bits) {
  value &= (1u << bits) - 1;
  uint32_t result = 0;
  int filled = 0;
  while (filled < 12) {
    result = (result << bits) | value;
    filled += bits;
  }
  return uint16_t(result >> (filled - 12));
}

uint16_t mul(uint32_t x, uint32_t y) {
  const uint32_t t = x * y + 2048;
  return uint16_t((t + (t >> 12)) >> 12);
}

Csc identity_csc() {
  Csc c{};
  for (int i = 0; i < 3; ++i) c.coef[i][i] = 0x1000;
  return c;
}

Pixel apply_csc(const Csc& csc, const Pixel& in) {
  const int64_t x[3] = {in.c0, in.c1, in.c2};
  int64_t y[3];
  for (int i = 0; i < 3; ++i) {
    int64_t sum = 0;
    for (int j = 0; j < 3; ++j) sum += int64_t(csc.coef[i][j]) * (x[j] + csc.in_off[j]);
    y[i] = ((sum + 2048) >> 12) + csc.out_off[i];
  }
  Pixel out = in;
  out.c0 = clamp12(y[0]);
  out.c1 = clamp12(y[1]);
  out.c2 = clamp12(y[2]);
  return out;
}

uint16_t range_map(uint16_t value, int range) {
  const int64_t centred = int64_t(value) - 2048;
  return uint16_t(std::clamp<int64_t>(centred * (range + 9) + 16384, 0, 8 * kCompMax));
}

Pixel apply_csc_eighths(const Csc& csc, const Pixel& in, const int64_t x8[3]) {
  int64_t y[3];
  for (int i = 0; i < 3; ++i) {
    int64_t sum = 0;
    for (int j = 0; j < 3; ++j) sum += int64_t(csc.coef[i][j]) * (x8[j] + 8 * int64_t(csc.in_off[j]));
    y[i] = ((sum + 16384) >> 15) + csc.out_off[i];
  }
  Pixel out = in;
  out.c0 = clamp12(y[0]);
  out.c1 = clamp12(y[1]);
  out.c2 = clamp12(y[2]);
  return out;
}

uint16_t dither(int mode, uint16_t value, int x, int y) {
  static const int kBayer[4][4] = {{0, 8, 2, 10}, {12, 4, 14, 6}, {3, 11, 1, 9}, {15, 7, 13, 5}};
  if (mode == 0) return uint16_t(value >> 2);
  const int bits = mode == 1 ? 6 : (mode == 2 ? 8 : 10);
  const int drop = 12 - bits;
  const int t = kBayer[y & 3][x & 3];
  const int add = drop >= 4 ? (t << (drop - 4)) : (t >> (4 - drop));
  const int q = std::min((int(value) + add) >> drop, (1 << bits) - 1);
  return uint16_t(q << (10 - bits));
}

Pixel decode_rgb(int fmt, const uint8_t* b, const uint32_t* clut) {
  Pixel p;
  p.a = kCompMax;
  uint32_t w;
  switch (fmt) {
    case kArgb8888:
      w = le32(b);
      p.a = expand(w >> 24, 8);
      p.c0 = expand(w >> 16, 8);
      p.c1 = expand(w >> 8, 8);
      p.c2 = expand(w, 8);
      break;
    case kAbgr8888:
      w = le32(b);
      p.a = expand(w >> 24, 8);
      p.c2 = expand(w >> 16, 8);
      p.c1 = expand(w >> 8, 8);
      p.c0 = expand(w, 8);
      break;
    case kRgba8888:
      w = le32(b);
      p.c0 = expand(w >> 24, 8);
      p.c1 = expand(w >> 16, 8);
      p.c2 = expand(w >> 8, 8);
      p.a = expand(w, 8);
      break;
    case kBgra8888:
      w = le32(b);
      p.c2 = expand(w >> 24, 8);
      p.c1 = expand(w >> 16, 8);
      p.c0 = expand(w >> 8, 8);
      p.a = expand(w, 8);
      break;
    case kRgb888:
      w = le24(b);
      p.c0 = expand(w >> 16, 8);
      p.c1 = expand(w >> 8, 8);
      p.c2 = expand(w, 8);
      break;
    case kRgb565:
      w = le16(b);
      p.c0 = expand(w >> 11, 5);
      p.c1 = expand(w >> 5, 6);
      p.c2 = expand(w, 5);
      break;
    case kArgb1555:
      w = le16(b);
      p.a = expand(w >> 15, 1);
      p.c0 = expand(w >> 10, 5);
      p.c1 = expand(w >> 5, 5);
      p.c2 = expand(w, 5);
      break;
    case kArgb4444:
      w = le16(b);
      p.a = expand(w >> 12, 4);
      p.c0 = expand(w >> 8, 4);
      p.c1 = expand(w >> 4, 4);
      p.c2 = expand(w, 4);
      break;
    case kArgb2101010:
      w = le32(b);
      p.a = expand(w >> 30, 2);
      p.c0 = expand(w >> 20, 10);
      p.c1 = expand(w >> 10, 10);
      p.c2 = expand(w, 10);
      break;
    case kIndex8:
      w = clut ? clut[b[0]] : 0;
      p.c0 = expand(w >> 16, 8);
      p.c1 = expand(w >> 8, 8);
      p.c2 = expand(w, 8);
      break;
    default:
      break;
  }
  return p;
}

// Rotated image

namespace {

constexpr uint32_t kViewChroma = 0x80000000u;

}  // namespace

LayerCfg rotated_view(const LayerCfg& c) {
  LayerCfg view = c;
  view.rotation = 0;
  view.crop_x = c.vcrop_x;
  view.crop_y = c.vcrop_y;
  view.crop_w = c.vcrop_w;
  view.crop_h = c.vcrop_h;
  view.walk[0] = view.walk[1] = StripWalk();
  derive_image_crop(view);
  view.base[0] = 0;
  view.base[1] = kViewChroma;
  view.pitch[0] = uint32_t((c.vcrop_x + c.vcrop_w) * tile_element(c.fmt, 0));
  view.pitch[1] = uint32_t((floor_div2(c.vcrop_x + c.vcrop_w - 1) + 1) * tile_element(c.fmt, 1));
  return view;
}

RotatedMemory::RotatedMemory(const LayerCfg& layer, const Memory& surface)
    : layer_(layer), view_(rotated_view(layer)), surface_(surface) {}

uint8_t RotatedMemory::read8(uint32_t addr) const {
  const int plane = (addr >= kViewChroma && format_two_plane(layer_.fmt)) ? 1 : 0;
  const int64_t e = tile_element(layer_.fmt, plane);
  const int64_t pitch = view_.pitch[plane];
  if (!e || !pitch) return 0;

  // Find element (X, Y) of R and the byte within it
  const int64_t offset = int64_t(addr) - int64_t(view_.base[plane]);
  const int64_t image_y = offset / pitch;
  const int64_t image_x = (offset % pitch) / e;
  const int64_t byte = (offset % pitch) % e;

  // Read the same byte of the surface element
  int64_t x;
  int64_t y;
  rotated_source(layer_, plane, image_x, image_y, &x, &y);
  const int64_t at = int64_t(layer_.base[plane]) + tiled_offset(layer_.fmt, plane, layer_.pitch[plane], x, y) + byte;
  return surface_.read8(uint32_t(at));
}

// Unpacking and chroma upsampling

Image source_image(const LayerCfg& c, const Memory& mem, int parity, const uint32_t* clut) {
  if (!c.vis || c.src_w <= 0 || c.src_h <= 0) return Image();
  if (c.rotated()) {
    if (!format_rotatable(c.fmt)) return Image();
    return source_image(rotated_view(c), RotatedMemory(c, mem), parity, clut);
  }
  Image img(int(c.src_w), int(c.src_h));
  const bool yuv = format_is_yuv(c.fmt);
  const bool packed422 = c.fmt == kUyvy || c.fmt == kYuy2;
  const int64_t smax = floor_div2(c.crop_x + c.crop_w - 1);
  const int64_t rmax = floor_div2(c.crop_y + c.crop_h - 1);
  const int64_t base0 = c.base[0];
  const int64_t base1 = c.base[1];
  const int64_t pitch0 = c.pitch[0];
  const int64_t pitch1 = c.pitch[1];

  // Read chroma sample s of chroma row r
  auto chroma = [&](int64_t r, int64_t s) -> Chroma {
    if (packed422) {
      const int64_t at = base0 + r * pitch0 + 4 * s;
      const int cb_off = c.fmt == kUyvy ? 0 : 1;
      return {expand(read8(mem, at + cb_off), 8), expand(read8(mem, at + cb_off + 2), 8)};
    }
    if (c.fmt == kP010) {
      const int64_t at = base1 + r * pitch1 + 4 * s;
      return {expand(read16(mem, at) >> 6, 10), expand(read16(mem, at + 2) >> 6, 10)};
    }
    const int64_t at = base1 + r * pitch1 + 2 * s;
    const int64_t first = expand(read8(mem, at), 8);
    const int64_t second = expand(read8(mem, at + 1), 8);
    return c.fmt == kNv21 ? Chroma{second, first} : Chroma{first, second};
  };

  // Interpolate sample s vertically at surface row y
  auto vertical = [&](int64_t y, int64_t s) -> Chroma {
    if (packed422) return chroma(y, s);
    if (!c.chroma_interp || y % 2 == 0) return chroma(y / 2, s);
    const Chroma upper = chroma((y - 1) / 2, s);
    const Chroma lower = chroma(std::min((y + 1) / 2, rmax), s);
    return {(upper.cb + lower.cb + 1) >> 1, (upper.cr + lower.cr + 1) >> 1};
  };

  for (int r = 0; r < img.height; ++r) {
    const int64_t y = c.field_fetch ? c.src_y + 2 * r + parity : c.src_y + r;
    for (int i = 0; i < img.width; ++i) {
      const int64_t x = c.src_x + i;
      Pixel& p = img.at(i, r);
      if (!yuv) {
        uint8_t bytes[4];
        const int bpp = format_bytes(c.fmt);
        for (int n = 0; n < bpp; ++n) bytes[n] = read8(mem, base0 + y * pitch0 + x * bpp + n);
        p = decode_rgb(c.fmt, bytes, clut);
        p.premult = c.premult;
        continue;
      }

      // Read luma
      int64_t luma;
      if (packed422) {
        const int64_t at = base0 + y * pitch0 + 4 * (x / 2);
        const int y_off = (c.fmt == kUyvy ? 1 : 0) + 2 * int(x & 1);
        luma = expand(read8(mem, at + y_off), 8);
      } else if (c.fmt == kP010) {
        luma = expand(read16(mem, base0 + y * pitch0 + 2 * x) >> 6, 10);
      } else {
        luma = expand(read8(mem, base0 + y * pitch0 + x), 8);
      }

      // Upsample chroma, vertically then horizontally
      Chroma value;
      if (!c.chroma_interp || x % 2 == 0) {
        value = vertical(y, x / 2);
      } else {
        const Chroma left = vertical(y, (x - 1) / 2);
        const Chroma right = vertical(y, std::min((x + 1) / 2, smax));
        value = {(left.cb + right.cb + 1) >> 1, (left.cr + right.cr + 1) >> 1};
      }
      p.a = kCompMax;
      p.c0 = uint16_t(value.cr);
      p.c1 = uint16_t(luma);
      p.c2 = uint16_t(value.cb);
      p.premult = c.premult;
    }
  }
  return img;
}

// Scaler

Image scale_image(const Image& in, int out_w, int out_h, int64_t hphase, int64_t vphase, uint32_t hstep, uint32_t vstep,
                  const ScalerTable& table) {
  Image out(out_w, out_h);
  if (in.width <= 0 || in.height <= 0) return out;
  std::vector<int64_t> row(size_t(in.width) * 4);
  auto component = [](const Pixel& p, int n) -> int64_t {
    return n == 0 ? p.a : (n == 1 ? p.c0 : (n == 2 ? p.c1 : p.c2));
  };
  for (int j = 0; j < out_h; ++j) {
    // Filter vertically, keeping four fraction bits and the sign
    const int64_t pv = vphase + int64_t(j) * vstep;
    const int64_t nv = pv >> 16;
    const int phase_v = int((pv >> 10) & 63);
    for (int x = 0; x < in.width; ++x) {
      for (int n = 0; n < 4; ++n) {
        int64_t sum = 0;
        for (int t = 0; t < kScaleVTaps; ++t) {
          const int64_t src_row = std::clamp<int64_t>(nv - 1 + t, 0, in.height - 1);
          sum += int64_t(table.v[phase_v][t]) * component(in.at(x, int(src_row)), n);
        }
        row[size_t(x) * 4 + n] = (sum + 8) >> 4;
      }
    }

    // Filter horizontally
    for (int i = 0; i < out_w; ++i) {
      const int64_t ph = hphase + int64_t(i) * hstep;
      const int64_t nh = ph >> 16;
      const int phase_h = int((ph >> 10) & 63);
      int64_t result[4];
      for (int n = 0; n < 4; ++n) {
        int64_t sum = 0;
        for (int t = 0; t < kScaleHTaps; ++t) {
          const int64_t col = std::clamp<int64_t>(nh - 2 + t, 0, in.width - 1);
          sum += int64_t(table.h[phase_h][t]) * row[size_t(col) * 4 + n];
        }
        result[n] = std::clamp<int64_t>((sum + 2048) >> 12, 0, kCompMax);
      }
      Pixel& p = out.at(i, j);
      p.a = uint16_t(result[0]);
      p.c0 = uint16_t(result[1]);
      p.c1 = uint16_t(result[2]);
      p.c2 = uint16_t(result[3]);
      p.premult = in.pixels[0].premult;
    }
  }
  return out;
}

std::string unwritten_scaler_entry(const ScalerWritten& written, int out_w, int out_h, int64_t hphase, int64_t vphase,
                                   uint32_t hstep, uint32_t vstep) {
  for (int j = 0; j < out_h; ++j) {
    const int phase = int(((vphase + int64_t(j) * vstep) >> 10) & 63);
    for (int t = 0; t < kScaleVTaps; ++t) {
      if (!written[size_t(phase)][size_t(kScaleHTaps + t)])
        return "vertical phase " + std::to_string(phase) + " tap " + std::to_string(t);
    }
  }
  for (int i = 0; i < out_w; ++i) {
    const int phase = int(((hphase + int64_t(i) * hstep) >> 10) & 63);
    for (int t = 0; t < kScaleHTaps; ++t) {
      if (!written[size_t(phase)][size_t(t)])
        return "horizontal phase " + std::to_string(phase) + " tap " + std::to_string(t);
    }
  }
  return std::string();
}

// Blending

Pixel blend_pixel(const LayerCfg& layer, const Pixel& s, const Pixel& d) {
  // Drop the pixel on a source key match
  const uint32_t s_key = (uint32_t(s.c0 >> 4) << 16) | (uint32_t(s.c1 >> 4) << 8) | uint32_t(s.c2 >> 4);
  if (layer.src_key_en && s_key == layer.src_key) return d;

  // Show the layer only where the destination key matches
  const uint32_t d_key = (uint32_t(d.c0 >> 4) << 16) | (uint32_t(d.c1 >> 4) << 8) | uint32_t(d.c2 >> 4);
  if (layer.dst_key_en && d_key != layer.dst_key) return d;

  // Pick the effective alpha (ALPHA_MODE 3 acts as global)
  const uint32_t g = expand(uint32_t(layer.global_alpha), 8);
  uint32_t a;
  if (layer.alpha_mode == 1) {
    a = s.a;
  } else if (layer.alpha_mode == 2) {
    a = mul(s.a, g);
  } else {
    a = g;
  }

  auto source = [&](uint32_t value) -> uint32_t {
    if (!s.premult) return mul(value, a);
    return layer.alpha_mode == 1 ? value : mul(value, g);
  };
  Pixel out;
  out.c0 = uint16_t(std::min<uint32_t>(kCompMax, source(s.c0) + mul(d.c0, kCompMax - a)));
  out.c1 = uint16_t(std::min<uint32_t>(kCompMax, source(s.c1) + mul(d.c1, kCompMax - a)));
  out.c2 = uint16_t(std::min<uint32_t>(kCompMax, source(s.c2) + mul(d.c2, kCompMax - a)));
  out.a = uint16_t(std::min<uint32_t>(kCompMax, a + mul(d.a, kCompMax - a)));
  return out;
}

// Layer pipeline

Pixel Model::fill_pixel(int layer) const {
  Pixel p = expand_color(active_layer_[layer].fill_color);
  p.a = kCompMax;
  p.premult = false;
  return p;
}

Image Model::layer_output(int layer, int parity, const Memory& mem, int64_t hit_from) const {
  const LayerCfg& c = active_layer_[layer];
  if (!c.vis || !c.enabled()) return Image();
  const int vis_w = int(c.vis_w());
  const int vis_h = int(c.vis_h());
  const uint32_t* clut = c.graphics ? active_clut_[layer].data() : nullptr;
  Image src = source_image(c, mem, parity, clut);

  // Check that every CLUT entry the source rectangle names was written
  if (clut && c.fmt == kIndex8) {
    const bool rotated = c.rotated();
    const LayerCfg linear = rotated ? rotated_view(c) : c;
    const RotatedMemory rotated_mem(c, mem);
    const Memory& source = rotated ? static_cast<const Memory&>(rotated_mem) : mem;
    for (int64_t r = 0; r < src.height && unwritten_.empty(); ++r) {
      const int64_t y = c.field_fetch ? c.src_y + 2 * r + parity : c.src_y + r;
      for (int64_t i = 0; i < src.width; ++i) {
        const uint8_t index = read8(source, int64_t(linear.base[0]) + y * int64_t(linear.pitch[0]) + c.src_x + i);
        if (active_clut_written_[size_t(layer)][index]) continue;
        note_unwritten("CLUT entry " + std::to_string(index) + " of G" + std::to_string(layer));
        break;
      }
    }
  }

  Image out;
  if (c.scale_en) {
    // Field 1 starts half a step lower
    const int64_t vphase = c.src_vphase + (parity ? int64_t(c.vstep / 2) : 0);
    if (src.width > 0 && src.height > 0) {
      const std::string entry = unwritten_scaler_entry(active_scaler_written_[size_t(layer - 2)], vis_w, vis_h,
                                                       c.src_hphase, vphase, c.hstep, c.vstep);
      if (!entry.empty()) note_unwritten("V" + std::to_string(layer - 2) + " scaler " + entry);
    }
    out = scale_image(src, vis_w, vis_h, c.src_hphase, vphase, c.hstep, c.vstep, active_scaler_[layer - 2]);
  } else {
    out = std::move(src);
  }

  // Apply range mapping and the matrix
  if (c.csc_en) {
    const bool yuv = format_is_yuv(c.fmt);
    for (Pixel& p : out.pixels) {
      // Range mapping hands the matrix its result in eighths
      int64_t x8[3] = {8 * int64_t(p.c0), 8 * int64_t(p.c1), 8 * int64_t(p.c2)};
      if (yuv && c.y_range_en) x8[1] = range_map(p.c1, c.y_range);
      if (yuv && c.uv_range_en) {
        x8[0] = range_map(p.c0, c.uv_range);
        x8[2] = range_map(p.c2, c.uv_range);
      }
      p = apply_csc_eighths(c.csc, p, x8);
    }
  }

  // Replace the rest of the window by the fill pixel
  if (hit_from >= 0) {
    const Pixel fill = fill_pixel(layer);
    for (size_t n = size_t(hit_from); n < out.pixels.size(); ++n) out.pixels[n] = fill;
  }
  return out;
}

// Composition

Image Model::blend(int out, int parity, const Memory& mem, const Hits& hits) const {
  const OutputCfg& o = active_out_[out];
  Image comp(o.port.hact, o.port.vact);
  Pixel bg = expand_color(o.bg_color);
  bg.a = expand(uint32_t(o.bg_alpha), 8);
  std::fill(comp.pixels.begin(), comp.pixels.end(), bg);

  // Order the output's layers from the lowest ZORDER up
  std::vector<int> order;
  for (int l = 0; l < kLayers; ++l) {
    if (active_layer_[l].owner == out && active_layer_[l].vis) order.push_back(l);
  }
  std::stable_sort(order.begin(), order.end(),
                   [&](int a, int b) { return active_layer_[a].zorder < active_layer_[b].zorder; });

  for (int l : order) {
    const LayerCfg& c = active_layer_[l];
    const Image img = layer_output(l, parity, mem, hits.from[l]);
    for (int64_t y = c.vis_y0; y < c.vis_y1 && y < comp.height; ++y) {
      for (int64_t x = c.vis_x0; x < c.vis_x1 && x < comp.width; ++x) {
        const Pixel& s = img.at(int(x - c.vis_x0), int(y - c.vis_y0));
        comp.at(int(x), int(y)) = blend_pixel(c, s, comp.at(int(x), int(y)));
      }
    }
  }
  return comp;
}

uint32_t Model::post_pixel(int out, const Pixel& p, int x, int y) const {
  const OutputCfg& o = active_out_[out];
  Pixel v = p;
  if (o.csc_en) v = apply_csc(o.csc, v);
  if (o.gamma_en) {
    const uint16_t index[3] = {uint16_t(v.c0 >> 2), uint16_t(v.c1 >> 2), uint16_t(v.c2 >> 2)};
    for (int channel = 0; channel < 3 && unwritten_.empty(); ++channel) {
      if (!active_gamma_written_[size_t(out)][size_t(channel)][index[channel]])
        note_unwritten("gamma entry " + std::to_string(index[channel]) + " of c" + std::to_string(channel) +
                       " of output " + std::to_string(out));
    }
    v.c0 = active_gamma_[out][0][v.c0 >> 2];
    v.c1 = active_gamma_[out][1][v.c1 >> 2];
    v.c2 = active_gamma_[out][2][v.c2 >> 2];
  }
  return port_value(dither(o.dither, v.c0, x, y), dither(o.dither, v.c1, x, y), dither(o.dither, v.c2, x, y));
}

Frame Model::compose(int out, int parity, const Memory& mem, const Hits& hits) const {
  const OutputCfg& o = active_out_[out];
  if (!o.port.enable) return Frame();
  const Image comp = blend(out, parity, mem, hits);
  Frame frame(comp.width, comp.height);
  for (int y = 0; y < comp.height; ++y) {
    for (int x = 0; x < comp.width; ++x) frame.at(x, y) = post_pixel(out, comp.at(x, y), x, y);
  }
  return frame;
}

// Write-back

bool WbResult::byte_at(uint32_t addr, uint8_t* value) const {
  auto it = std::lower_bound(bytes.begin(), bytes.end(), addr,
                             [](const WbByte& b, uint32_t a) { return b.addr < a; });
  if (it == bytes.end() || it->addr != addr) return false;
  *value = it->value;
  return true;
}

bool Model::wb_source_size(int64_t* width, int64_t* height, bool* interlaced) const {
  const WbCfg& w = active_wb_;
  *width = 0;
  *height = 0;
  *interlaced = false;
  if (w.source <= 1) {
    const PortCfg& port = active_out_[w.source].port;
    if (!port.enable) return false;
    *width = port.hact;
    *height = port.vact;
    *interlaced = port.interlaced;
    return true;
  }
  if (w.source <= 5) {
    const LayerCfg& c = active_layer_[w.source - 2];
    if (c.owner != kOwnerWb) return false;
    // An empty scaled source gives no pixels at all
    if (c.vis) {
      *width = c.win_w;
      *height = c.win_h;
    }
    return true;
  }
  return false;
}

Image Model::writeback_pixels(int field, const Memory& mem, const Hits& hits) const {
  const WbCfg& w = active_wb_;
  int64_t source_w = 0;
  int64_t source_h = 0;
  bool interlaced = false;
  if (!w.enable || !wb_source_size(&source_w, &source_h, &interlaced)) return Image();
  if (source_w <= 0 || source_h <= 0) return Image();

  // Take the source pixels
  Image src;
  if (w.source <= 1) {
    src = blend(w.source, interlaced ? field : 0, mem, hits);
  } else {
    const int l = w.source - 2;
    src = layer_output(l, 0, mem, hits.from[l]);
  }
  if (src.width <= 0 || src.height <= 0) return Image();

  // Scale, or drop the columns and rows beyond OUT_SIZE
  Image img;
  if (w.scale_en) {
    if (w.out_w <= 0 || w.out_h <= 0) return Image();
    // Field 1 starts half a step lower, less half a source row
    const int64_t vphase = w.vphase + (field ? int64_t(w.vstep / 2) - 32768 : 0);
    const std::string entry = unwritten_scaler_entry(wb_copy_written_[size_t(wb_running_)], w.out_w, w.out_h,
                                                     w.hphase, vphase, w.hstep, w.vstep);
    if (!entry.empty()) note_unwritten("write-back scaler " + entry);
    img = scale_image(src, w.out_w, w.out_h, w.hphase, vphase, w.hstep, w.vstep, wb_copy_[size_t(wb_running_)]);
  } else {
    const int width = std::min(w.out_w, src.width);
    const int height = std::min(w.out_h, src.height);
    if (width <= 0 || height <= 0) return Image();
    img = Image(width, height);
    for (int y = 0; y < height; ++y) {
      for (int x = 0; x < width; ++x) img.at(x, y) = src.at(x, y);
    }
  }
  if (w.csc_en) {
    for (Pixel& p : img.pixels) p = apply_csc(w.csc, p);
  }
  return img;
}

namespace {

// Packed bytes of plane 0 row y of a field image
std::vector<uint8_t> wb_luma_row(int fmt, const Image& img, int y) {
  std::vector<uint8_t> row;
  const int w = img.width;
  auto to8 = [](uint32_t v) { return uint8_t(v >> 4); };
  auto put16 = [&](uint32_t v) {
    row.push_back(uint8_t(v));
    row.push_back(uint8_t(v >> 8));
  };
  switch (fmt) {
    case kArgb8888:
      for (int x = 0; x < w; ++x) {
        const Pixel& p = img.at(x, y);
        row.push_back(to8(p.c2));
        row.push_back(to8(p.c1));
        row.push_back(to8(p.c0));
        row.push_back(to8(p.a));
      }
      break;
    case kRgb565:
      for (int x = 0; x < w; ++x) {
        const Pixel& p = img.at(x, y);
        put16((uint32_t(p.c0 >> 7) << 11) | (uint32_t(p.c1 >> 6) << 5) | uint32_t(p.c2 >> 7));
      }
      break;
    case kUyvy:
    case kYuy2:
      for (int x = 0; x < w; x += 2) {
        const Pixel& p0 = img.at(x, y);
        const Pixel& p1 = img.at(std::min(x + 1, w - 1), y);
        const uint8_t cb = to8((uint32_t(p0.c2) + p1.c2 + 1) >> 1);
        const uint8_t cr = to8((uint32_t(p0.c0) + p1.c0 + 1) >> 1);
        if (fmt == kUyvy) {
          row.insert(row.end(), {cb, to8(p0.c1), cr, to8(p1.c1)});
        } else {
          row.insert(row.end(), {to8(p0.c1), cb, to8(p1.c1), cr});
        }
      }
      break;
    case kNv12:
    case kNv21:
      for (int x = 0; x < w; ++x) row.push_back(to8(img.at(x, y).c1));
      break;
    case kP010:
      for (int x = 0; x < w; ++x) put16(uint32_t(img.at(x, y).c1 >> 2) << 6);
      break;
    default:
      break;
  }
  return row;
}

// Packed bytes of chroma row c of a field image (4:2:0 formats)
std::vector<uint8_t> wb_chroma_row(int fmt, const Image& img, int c) {
  std::vector<uint8_t> row;
  const int w = img.width;
  const int y0 = 2 * c;
  const int y1 = std::min(y0 + 1, img.height - 1);
  for (int x0 = 0; x0 < w; x0 += 2) {
    const int x1 = std::min(x0 + 1, w - 1);
    const Pixel* q[4] = {&img.at(x0, y0), &img.at(x1, y0), &img.at(x0, y1), &img.at(x1, y1)};
    const uint32_t cb = (uint32_t(q[0]->c2) + q[1]->c2 + q[2]->c2 + q[3]->c2 + 2) >> 2;
    const uint32_t cr = (uint32_t(q[0]->c0) + q[1]->c0 + q[2]->c0 + q[3]->c0 + 2) >> 2;
    if (fmt == kP010) {
      for (uint32_t v : {cb, cr}) {
        const uint32_t word = (v >> 2) << 6;
        row.push_back(uint8_t(word));
        row.push_back(uint8_t(word >> 8));
      }
    } else {
      row.push_back(uint8_t((fmt == kNv12 ? cb : cr) >> 4));
      row.push_back(uint8_t((fmt == kNv12 ? cr : cb) >> 4));
    }
  }
  return row;
}

// Beats of a row from its start, split at 128-byte blocks
void wb_row_bursts(WbPlane& plane, uint32_t start, int64_t bytes, int row) {
  const int64_t beats = (bytes + 31) / 32;
  const int64_t tail = bytes - 32 * (beats - 1);
  const uint32_t last_strobe = tail >= 32 ? 0xFFFFFFFFu : uint32_t((uint64_t(1) << tail) - 1);
  int64_t beat = 0;
  while (beat < beats) {
    const uint32_t addr = start + uint32_t(32 * beat);
    const int64_t room = (128 - (addr & 127u)) / 32;
    const int64_t count = std::min(room, beats - beat);
    WbBurst burst;
    burst.addr = addr;
    burst.beats = int(count);
    burst.row = row;
    burst.last_strobe = beat + count == beats ? last_strobe : 0xFFFFFFFFu;
    plane.bursts.push_back(burst);
    beat += count;
  }
}

}  // namespace

WbResult Model::writeback(const Memory& mem, const Hits& hits) const {
  WbResult result;
  const WbCfg& w = active_wb_;
  int64_t source_w = 0;
  int64_t source_h = 0;
  bool interlaced = false;
  if (!w.enable || !wb_format_valid(w.fmt) || !wb_source_size(&source_w, &source_h, &interlaced)) return result;
  result.fields = interlaced ? 2 : 1;

  // Convert every field
  std::vector<Image> fields;
  for (int f = 0; f < result.fields; ++f) fields.push_back(writeback_pixels(f, mem, hits));
  const Image& first = fields.front();
  if (first.width <= 0 || first.height <= 0) return result;
  result.valid = true;
  result.width = first.width;
  result.height = first.height;

  // Weave the fields and lay out each plane's rows and bursts
  const int planes = format_two_plane(w.fmt) ? 2 : 1;
  for (int n = 0; n < planes; ++n) {
    WbPlane& plane = result.plane[size_t(n)];
    const int field_rows = n == 0 ? result.height : (result.height + 1) / 2;
    plane.used = true;
    plane.rows = field_rows * result.fields;
    plane.row_bytes = wb_row_bytes(w.fmt, n, result.width);
    plane.window_lo = w.base[n];
    const int64_t end = int64_t(w.base[n]) + int64_t(plane.rows - 1) * int64_t(w.pitch[n]) + plane.row_bytes;
    plane.window_hi = uint32_t((end + 31) & ~int64_t(31));
    for (int f = 0; f < result.fields; ++f) {
      for (int r = 0; r < field_rows; ++r) {
        const int row = result.fields == 2 ? 2 * r + f : r;
        const uint32_t start = w.base[n] + uint32_t(int64_t(row) * int64_t(w.pitch[n]));
        const std::vector<uint8_t> bytes =
            n == 0 ? wb_luma_row(w.fmt, fields[size_t(f)], r) : wb_chroma_row(w.fmt, fields[size_t(f)], r);
        for (size_t b = 0; b < bytes.size(); ++b) result.bytes.push_back({start + uint32_t(b), bytes[b]});
        wb_row_bursts(plane, start, int64_t(bytes.size()), row);
      }
    }
  }
  std::sort(result.bytes.begin(), result.bytes.end(), [](const WbByte& a, const WbByte& b) { return a.addr < b.addr; });
  return result;
}

}  // namespace mdp
