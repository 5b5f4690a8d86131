// Model self-test: pixel formats, chroma upsampling and fetch ranges

#include "check.h"
#include "mdp_model.h"

using namespace mdp;

namespace {

void expect_pixel(const std::string& what, const Pixel& got, int a, int c0, int c1, int c2) {
  check::equal(what + " a", got.a, a);
  check::equal(what + " c0", got.c0, c0);
  check::equal(what + " c1", got.c1, c1);
  check::equal(what + " c2", got.c2, c2);
}

// Unscaled layer on output 0 showing its whole crop at the screen origin
LayerCfg video_layer(int fmt, int crop_x, int crop_y, int crop_w, int crop_h) {
  LayerCfg c;
  c.index = 2;
  c.graphics = false;
  c.owner = kOwnerOut0;
  c.fmt = fmt;
  c.crop_x = crop_x;
  c.crop_y = crop_y;
  c.crop_w = crop_w;
  c.crop_h = crop_h;
  c.win_w = crop_w;
  c.win_h = crop_h;
  derive_layer(c, 1920, 1080, false);
  return c;
}

void expect_beats(const std::string& what, const PlaneFetch& plane, const std::vector<uint32_t>& want) {
  check::equal(what + " beat count", int64_t(plane.beats.size()), int64_t(want.size()));
  for (size_t n = 0; n < want.size() && n < plane.beats.size(); ++n) {
    check::equal(what + " beat " + std::to_string(n), plane.beats[n], want[n]);
  }
}

void expect_bursts(const std::string& what, const PlaneFetch& plane, const std::vector<Burst>& want) {
  check::equal(what + " burst count", int64_t(plane.bursts.size()), int64_t(want.size()));
  for (size_t n = 0; n < want.size() && n < plane.bursts.size(); ++n) {
    check::equal(what + " burst " + std::to_string(n) + " address", plane.bursts[n].addr, want[n].addr);
    check::equal(what + " burst " + std::to_string(n) + " beats", plane.bursts[n].beats, want[n].beats);
  }
}


// Rotated layer on output 0 showing its whole rotated image at the screen
// origin, derived on a 1920 x 1080 area
LayerCfg rotated_layer(int fmt, int rotation, int crop_x, int crop_y, int crop_w, int crop_h, bool field_fetch = false) {
  LayerCfg c;
  c.index = 2;
  c.graphics = false;
  c.owner = kOwnerOut0;
  c.fmt = fmt;
  c.rotation = rotation;
  c.field_fetch = field_fetch;
  c.crop_x = crop_x;
  c.crop_y = crop_y;
  c.crop_w = crop_w;
  c.crop_h = crop_h;
  c.win_w = crop_h;
  c.win_h = crop_w;
  derive_layer(c, 1920, 1080, false);
  return c;
}

struct WalkWant {
  int64_t strip_first;
  int64_t strips;
  int64_t tile_first;
  int64_t tiles;
  int64_t line_first;
  int64_t lines;
  int64_t head;
  int64_t tail;
};

void expect_walk(const std::string& what, const StripWalk& got, const WalkWant& want) {
  check::equal(what + " strip_first", got.strip_first, want.strip_first);
  check::equal(what + " strips", got.strips, want.strips);
  check::equal(what + " tile_first", got.tile_first, want.tile_first);
  check::equal(what + " tiles", got.tiles, want.tiles);
  check::equal(what + " line_first", got.line_first, want.line_first);
  check::equal(what + " lines", got.lines, want.lines);
  check::equal(what + " head", got.head, want.head);
  check::equal(what + " tail", got.tail, want.tail);
}

void expect_image_crop(const std::string& what, const LayerCfg& c, int64_t x, int64_t y, int64_t w, int64_t h) {
  check::equal(what + " VCROP_X", c.vcrop_x, x);
  check::equal(what + " VCROP_Y", c.vcrop_y, y);
  check::equal(what + " VCROP_W", c.vcrop_w, w);
  check::equal(what + " VCROP_H", c.vcrop_h, h);
}

// Textbook address of element (x, y) of a tiled plane
uint32_t tile_address(uint32_t base, uint32_t pitch, int e, int x, int y) {
  const int t = 64 / e;
  return base + uint32_t(y / t) * pitch + uint32_t(x / 2) * 128 + uint32_t(x % 2) * 64 + uint32_t(y % t) * uint32_t(e);
}

// A surface of noise written linear at 0x100000 and tiled at 0x200000; the
// rotated layer must show the textbook rotation of the unrotated one
void textbook_rotation(int fmt, int rotation, int crop_x, int crop_y, int crop_w, int crop_h) {
  const int e = format_bytes(fmt);
  const int width = crop_x + crop_w + 3;
  const int height = crop_y + crop_h + 5;
  const uint32_t linear_pitch = uint32_t(width * e + 32) & ~31u;
  const uint32_t tiled_pitch = uint32_t((width + 1) / 2) * 128;
  MemoryImage mem(0x100000, 0x200000);
  uint32_t noise = 0x12345678u ^ uint32_t(fmt * 977 + rotation * 131 + crop_x * 7 + crop_y);
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      for (int b = 0; b < e; ++b) {
        noise = noise * 1664525u + 1013904223u;
        const uint8_t value = uint8_t(noise >> 24);
        mem.write8(0x100000 + uint32_t(y) * linear_pitch + uint32_t(x * e + b), value);
        mem.write8(tile_address(0x200000, tiled_pitch, e, x, y) + uint32_t(b), value);
      }
    }
  }

  LayerCfg linear = video_layer(fmt, crop_x, crop_y, crop_w, crop_h);
  linear.base[0] = 0x100000;
  linear.pitch[0] = linear_pitch;
  LayerCfg rotated = rotated_layer(fmt, rotation, crop_x, crop_y, crop_w, crop_h);
  rotated.base[0] = 0x200000;
  rotated.pitch[0] = tiled_pitch / 128;
  const Image upright = source_image(linear, mem, 0, nullptr);
  const Image turned = source_image(rotated, mem, 0, nullptr);

  const std::string what = std::string("fmt ") + std::to_string(fmt) + (rotation == 1 ? " 90" : " 270") +
                           " crop " + std::to_string(crop_x) + "," + std::to_string(crop_y) + " " +
                           std::to_string(crop_w) + "x" + std::to_string(crop_h);
  check::equal(what + ": width", turned.width, crop_h);
  check::equal(what + ": height", turned.height, crop_w);
  int wrong = 0;
  std::string first;
  for (int y = 0; y < turned.height && turned.width == crop_h && turned.height == crop_w; ++y) {
    for (int x = 0; x < turned.width; ++x) {
      const Pixel& want = rotation == 1 ? upright.at(y, crop_h - 1 - x) : upright.at(crop_w - 1 - y, x);
      if (turned.at(x, y) != want) {
        if (!wrong) first = " first at " + std::to_string(x) + "," + std::to_string(y);
        ++wrong;
      }
    }
  }
  check::truth(what + ": every pixel is the textbook rotation" + first, wrong == 0 && turned.width == crop_h);
}

// One pixel of a rotated 4:2:0 layer against its hand-found surface elements:
// luma at BASE0 + luma_offset, chroma at BASE1 + chroma_offset, image
// position (x, y) from the crop's corner, chroma by replication
void rotated_chroma_sample(const std::string& what, int fmt, int rotation, int crop_x, int crop_y, int crop_w,
                           int crop_h, int x, int y, uint32_t luma_offset, uint32_t chroma_offset) {
  MemoryImage mem(0x10000, 0x20000);
  LayerCfg c = rotated_layer(fmt, rotation, crop_x, crop_y, crop_w, crop_h);
  c.base[0] = 0x10000;
  c.base[1] = 0x20000;
  c.pitch[0] = 1024;
  c.pitch[1] = 1024;
  if (fmt == kP010) {
    mem.write16(0x10000 + luma_offset, 0x2A5u << 6);
    mem.write16(0x20000 + chroma_offset, 0x13Cu << 6);
    mem.write16(0x20000 + chroma_offset + 2, 0x3C1u << 6);
  } else {
    mem.write8(0x10000 + luma_offset, 0xA5);
    mem.write8(0x20000 + chroma_offset, 0x3C);
    mem.write8(0x20000 + chroma_offset + 1, 0xC3);
  }
  const Image img = source_image(c, mem, 0, nullptr);
  if (!check::truth(what + ": image covers the sample", x < img.width && y < img.height)) return;
  if (fmt == kP010) {
    expect_pixel(what, img.at(x, y), 0xFFF, expand(0x3C1, 10), expand(0x2A5, 10), expand(0x13C, 10));
  } else if (fmt == kNv21) {
    expect_pixel(what, img.at(x, y), 0xFFF, 0x3C3, 0xA5A, 0xC3C);
  } else {
    expect_pixel(what, img.at(x, y), 0xFFF, 0xC3C, 0xA5A, 0x3C3);
  }
}

// Linear chroma on R's own samples: NV12 rotated 90 degrees, crop 4 x 6 at
// (2, 1), C 7, R's crop (1, 0) 6 x 4 with smax 3 and rmax 1. Pixel (3, 1) of R
// interpolates R's chroma rows 0 and 1 and samples 1 and 2, which are the
// surface's chroma elements (1, 2), (2, 2), (1, 1) and (2, 1).
void rotated_linear_chroma() {
  MemoryImage mem(0x10000, 0x20000);
  LayerCfg c = rotated_layer(kNv12, 1, 2, 1, 4, 6);
  c.chroma_interp = true;
  c.base[0] = 0x10000;
  c.base[1] = 0x20000;
  c.pitch[0] = 1024;
  c.pitch[1] = 1024;
  mem.write8(0x10000 + 196, 0x77);
  const uint32_t elements[4] = {68, 132, 66, 130};
  const uint8_t cb[4] = {0x10, 0x30, 0x50, 0x71};
  const uint8_t cr[4] = {0x80, 0x90, 0xA0, 0xB1};
  for (int n = 0; n < 4; ++n) {
    mem.write8(0x20000 + elements[n], cb[n]);
    mem.write8(0x20000 + elements[n] + 1, cr[n]);
  }
  const Image img = source_image(c, mem, 0, nullptr);
  // Cb: V[1] = (0x101 + 0x303 + 1) >> 1 = 514, V[2] = (0x505 + 0x717 + 1) >> 1 = 1550, (514 + 1550 + 1) >> 1 = 1032
  // Cr: V[1] = (0x808 + 0x909 + 1) >> 1 = 2185, V[2] = (0xA0A + 0xB1B + 1) >> 1 = 2707, (2185 + 2707 + 1) >> 1 = 2446
  if (check::truth("NV12 90 linear: image covers (2, 1)", img.width > 2 && img.height > 1))
    expect_pixel("NV12 90 linear (3, 1) of R", img.at(2, 1), 0xFFF, 2446, 0x777, 1032);
}

}  // namespace

int main() {
  // Packed RGB formats on hand-made bytes
  check::section("packed RGB");
  const uint8_t word[4] = {0x44, 0x33, 0x22, 0x11};
  expect_pixel("ARGB8888", decode_rgb(kArgb8888, word, nullptr), 0x111, 0x222, 0x333, 0x444);
  expect_pixel("ABGR8888", decode_rgb(kAbgr8888, word, nullptr), 0x111, 0x444, 0x333, 0x222);
  expect_pixel("RGBA8888", decode_rgb(kRgba8888, word, nullptr), 0x444, 0x111, 0x222, 0x333);
  expect_pixel("BGRA8888", decode_rgb(kBgra8888, word, nullptr), 0x444, 0x333, 0x222, 0x111);
  const uint8_t rgb888[3] = {0x56, 0x34, 0x12};
  expect_pixel("RGB888", decode_rgb(kRgb888, rgb888, nullptr), 0xFFF, 0x121, 0x343, 0x565);
  const uint8_t magenta[2] = {0x1F, 0xF8};
  expect_pixel("RGB565 0xF81F", decode_rgb(kRgb565, magenta, nullptr), 0xFFF, 0xFFF, 0, 0xFFF);
  const uint8_t grey565[2] = {0x10, 0x84};
  expect_pixel("RGB565 0x8410", decode_rgb(kRgb565, grey565, nullptr), 0xFFF, 0x842, 0x820, 0x842);
  const uint8_t red1555[2] = {0x00, 0x7C};
  expect_pixel("ARGB1555 0x7C00", decode_rgb(kArgb1555, red1555, nullptr), 0, 0xFFF, 0, 0);
  const uint8_t green1555[2] = {0xE0, 0x83};
  expect_pixel("ARGB1555 0x83E0", decode_rgb(kArgb1555, green1555, nullptr), 0xFFF, 0, 0xFFF, 0);
  const uint8_t argb4444[2] = {0x34, 0x12};
  expect_pixel("ARGB4444 0x1234", decode_rgb(kArgb4444, argb4444, nullptr), 0x111, 0x222, 0x333, 0x444);
  const uint8_t argb2101010[4] = {0x00, 0x06, 0xF0, 0xBF};
  expect_pixel("ARGB2101010 0xBFF00600", decode_rgb(kArgb2101010, argb2101010, nullptr), 0xAAA, 0xFFF, 0x004, 0x802);
  uint32_t clut[256] = {};
  clut[7] = 0x123456;
  const uint8_t index[1] = {7};
  expect_pixel("INDEX8 entry 7", decode_rgb(kIndex8, index, clut), 0xFFF, 0x121, 0x343, 0x565);

  // 4:2:2 packed formats, replicated and interpolated chroma
  check::section("UYVY and YUY2");
  MemoryImage mem(0, 0x10000);
  const uint8_t uyvy[8] = {0x10, 0x20, 0x30, 0x40, 0x50, 0x60, 0x70, 0x80};
  const uint8_t yuy2[8] = {0x20, 0x10, 0x40, 0x30, 0x60, 0x50, 0x80, 0x70};
  for (int n = 0; n < 8; ++n) {
    mem.write8(0x100 + n, uyvy[n]);
    mem.write8(0x200 + n, yuy2[n]);
  }
  for (int fmt : {kUyvy, kYuy2}) {
    const std::string name = fmt == kUyvy ? "UYVY" : "YUY2";
    LayerCfg c = video_layer(fmt, 0, 0, 4, 1);
    c.base[0] = fmt == kUyvy ? 0x100 : 0x200;
    c.pitch[0] = 64;
    Image img = source_image(c, mem, 0, nullptr);
    expect_pixel(name + " replicate pixel 0", img.at(0, 0), 0xFFF, 0x303, 0x202, 0x101);
    expect_pixel(name + " replicate pixel 1", img.at(1, 0), 0xFFF, 0x303, 0x404, 0x101);
    expect_pixel(name + " replicate pixel 2", img.at(2, 0), 0xFFF, 0x707, 0x606, 0x505);
    expect_pixel(name + " replicate pixel 3", img.at(3, 0), 0xFFF, 0x707, 0x808, 0x505);
    c.chroma_interp = true;
    img = source_image(c, mem, 0, nullptr);
    expect_pixel(name + " linear pixel 1", img.at(1, 0), 0xFFF, 0x505, 0x404, 0x303);
    expect_pixel(name + " linear pixel 2", img.at(2, 0), 0xFFF, 0x707, 0x606, 0x505);
    expect_pixel(name + " linear pixel 3 at the crop edge", img.at(3, 0), 0xFFF, 0x707, 0x808, 0x505);
  }

  // NV12 and NV21 with an odd crop origin and odd width
  check::section("NV12 and NV21, odd crop");
  for (int y = 0; y < 4; ++y) {
    for (int x = 0; x < 8; ++x) mem.write8(0x1000 + 64 * y + x, uint8_t(16 * y + x + 1));
  }
  for (int r = 0; r < 2; ++r) {
    for (int s = 0; s < 4; ++s) {
      const int n = 4 * r + s;
      mem.write8(0x2000 + 64 * r + 2 * s, uint8_t(10 * n + 10));
      mem.write8(0x2000 + 64 * r + 2 * s + 1, uint8_t(200 - 10 * n));
      mem.write8(0x3000 + 64 * r + 2 * s, uint8_t(200 - 10 * n));
      mem.write8(0x3000 + 64 * r + 2 * s + 1, uint8_t(10 * n + 10));
    }
  }
  for (int fmt : {kNv12, kNv21}) {
    const std::string name = fmt == kNv12 ? "NV12" : "NV21";
    LayerCfg c = video_layer(fmt, 1, 1, 5, 3);
    c.base[0] = 0x1000;
    c.base[1] = fmt == kNv12 ? 0x2000 : 0x3000;
    c.pitch[0] = 64;
    c.pitch[1] = 64;
    check::equal(name + " src_w", c.src_w, 5);
    check::equal(name + " src_h", c.src_h, 3);
    Image img = source_image(c, mem, 0, nullptr);
    expect_pixel(name + " replicate (1,1)", img.at(0, 0), 0xFFF, 3212, 289, 160);
    expect_pixel(name + " replicate (5,3)", img.at(4, 2), 0xFFF, expand(140, 8), expand(16 * 3 + 6, 8), 1124);
    c.chroma_interp = true;
    img = source_image(c, mem, 0, nullptr);
    expect_pixel(name + " linear (1,1)", img.at(0, 0), 0xFFF, 2811, 289, 562);
    check::equal(name + " linear (2,1) Cb", img.at(1, 0).c2, 642);
    check::equal(name + " linear (5,1) Cb at the last sample", img.at(4, 0).c2, 803);
    check::equal(name + " linear (1,2) Cb", img.at(0, 1).c2, 883);
    check::equal(name + " linear (1,3) Cb at the last chroma row", img.at(0, 2).c2, 883);
  }

  // P010 samples in the upper ten bits
  check::section("P010");
  mem.write16(0x4000, uint16_t(0x2CD << 6));
  mem.write16(0x4002, uint16_t(0x001 << 6));
  mem.write16(0x5000, uint16_t(0x155 << 6));
  mem.write16(0x5002, uint16_t(0x2AA << 6));
  LayerCfg p010 = video_layer(kP010, 0, 0, 2, 2);
  p010.base[0] = 0x4000;
  p010.base[1] = 0x5000;
  p010.pitch[0] = 64;
  p010.pitch[1] = 64;
  Image img = source_image(p010, mem, 0, nullptr);
  expect_pixel("P010 pixel 0", img.at(0, 0), 0xFFF, 0xAAA, 0xB36, 0x555);
  expect_pixel("P010 pixel 1", img.at(1, 0), 0xFFF, 0xAAA, 0x004, 0x555);

  // Fetch of the odd NV12 crop
  check::section("fetch, NV12 odd crop");
  LayerCfg nv12 = video_layer(kNv12, 1, 1, 5, 3);
  nv12.base[0] = 0x1000;
  nv12.base[1] = 0x2000;
  nv12.pitch[0] = 64;
  nv12.pitch[1] = 64;
  FetchPlan plan = fetch_plan(nv12, 0);
  expect_beats("luma", plan.plane[0], {0x1040, 0x1080, 0x10C0});
  expect_beats("chroma", plan.plane[1], {0x2000, 0x2040});
  check::equal("luma window low", plan.plane[0].window_lo, 0x1040);
  check::equal("luma window high", plan.plane[0].window_hi, 0x10E0);
  check::equal("chroma window low", plan.plane[1].window_lo, 0x2000);
  check::equal("chroma window high", plan.plane[1].window_hi, 0x2060);
  check::equal("bytes per output line", plan.bytes_per_line, 64);

  // Bursts split at 128-byte boundaries
  check::section("fetch, ARGB8888 bursts");
  LayerCfg argb = video_layer(kArgb8888, 9, 0, 70, 2);
  argb.base[0] = 0x10000;
  argb.pitch[0] = 0x400;
  plan = fetch_plan(argb, 0);
  expect_beats("row 0 and 1", plan.plane[0],
               {0x10020, 0x10040, 0x10060, 0x10080, 0x100A0, 0x100C0, 0x100E0, 0x10100, 0x10120, 0x10420, 0x10440,
                0x10460, 0x10480, 0x104A0, 0x104C0, 0x104E0, 0x10500, 0x10520});
  expect_bursts("row 0 and 1", plan.plane[0],
                {{0x10020, 3}, {0x10080, 4}, {0x10100, 2}, {0x10420, 3}, {0x10480, 4}, {0x10500, 2}});
  check::equal("bytes per output line", plan.bytes_per_line, 288);

  // UYVY takes whole pairs, and the sample after the last pixel when it lies in the crop
  check::section("fetch, UYVY odd crop");
  LayerCfg pairs = video_layer(kUyvy, 31, 0, 35, 1);
  pairs.base[0] = 0x8000;
  pairs.pitch[0] = 0x100;
  pairs.src_w = 33;
  plan = fetch_plan(pairs, 0);
  expect_beats("pixels 31 to 63 of crop 31 to 65", plan.plane[0], {0x8020, 0x8040, 0x8060, 0x8080});
  pairs = video_layer(kUyvy, 31, 0, 33, 1);
  pairs.base[0] = 0x8000;
  pairs.pitch[0] = 0x100;
  plan = fetch_plan(pairs, 0);
  expect_beats("pixels 31 to 63 of crop 31 to 63", plan.plane[0], {0x8020, 0x8040, 0x8060});


  // Tiled addressing, one element size at a time
  check::section("tiled addressing");
  check::equal("ARGB8888 (3, 17), pitch 4 tiles", tiled_offset(kArgb8888, 0, 4, 3, 17), 708);
  check::equal("RGB565 (4, 33), pitch 2 tiles", tiled_offset(kRgb565, 0, 2, 4, 33), 514);
  check::equal("INDEX8 (1, 63), pitch 1 tile", tiled_offset(kIndex8, 0, 1, 1, 63), 127);
  check::equal("P010 luma (0, 32), pitch 5 tiles", tiled_offset(kP010, 0, 5, 0, 32), 640);
  check::equal("NV12 chroma (5, 31), pitch 3 tiles", tiled_offset(kNv12, 1, 3, 5, 31), 382);
  check::equal("P010 chroma (2, 16), pitch 2 tiles", tiled_offset(kP010, 1, 2, 2, 16), 384);
  check::equal("RGB888 cannot be tiled", tile_element(kRgb888, 0), 0);
  check::equal("UYVY cannot be tiled", tile_element(kUyvy, 0), 0);
  check::equal("ARGB8888 has no tiled plane 1", tile_element(kArgb8888, 1), 0);

  // Textbook rotation of unscaled layers, odd and even origins and sizes
  check::section("rotation against the textbook");
  for (int rotation : {1, 3}) {
    textbook_rotation(kArgb8888, rotation, 0, 0, 6, 20);
    textbook_rotation(kArgb8888, rotation, 3, 5, 7, 33);
    textbook_rotation(kArgb8888, rotation, 2, 17, 5, 16);
    textbook_rotation(kRgb565, rotation, 1, 30, 9, 40);
    textbook_rotation(kArgb2101010, rotation, 4, 1, 4, 15);
  }

  // Strip walk of ARGB8888 with odd origins: C 25 for 90 degrees, C' 9 for 270
  check::section("strip walk, ARGB8888 odd origin");
  LayerCfg walk = rotated_layer(kArgb8888, 1, 3, 5, 6, 20);
  expect_image_crop("90", walk, 1, 1, 20, 6);
  check::equal("90 src_x", walk.src_x, 1);
  check::equal("90 src_y", walk.src_y, 1);
  expect_walk("90", walk.walk[0], {1, 4, 1, 2, 1, 6, 28, 20});
  walk.base[0] = 0x10000;
  walk.pitch[0] = 5;
  plan = fetch_plan(walk, 0);
  expect_bursts("90", plan.plane[0],
                {{0x10300, 4}, {0x10080, 4}, {0x10380, 4}, {0x10100, 4}, {0x10400, 4}, {0x10180, 4}, {0x10480, 4},
                 {0x10200, 4}});
  check::equal("90 bytes per output line", plan.bytes_per_line, 128);
  check::equal("90 window tile columns from", plan.plane[0].tile_x0, 1);
  check::equal("90 window tile columns to", plan.plane[0].tile_x1, 4);
  check::equal("90 window tile rows from", plan.plane[0].tile_y0, 0);
  check::equal("90 window tile rows to", plan.plane[0].tile_y1, 1);
  check::truth("90 tile (1, 0) in the window", burst_in_window(plan.plane[0], 0x10080, 4));
  check::truth("90 tile (4, 1) in the window", burst_in_window(plan.plane[0], 0x10480, 4));
  check::truth("90 tile (0, 0) outside the window", !burst_in_window(plan.plane[0], 0x10000, 4));
  check::truth("90 tile (5, 0) outside the window", !burst_in_window(plan.plane[0], 0x10280, 4));
  check::truth("90 tile (1, 2) outside the window", !burst_in_window(plan.plane[0], 0x10580, 4));
  check::truth("90 half a tile is not a tile", !burst_in_window(plan.plane[0], 0x10080, 2));
  check::truth("90 a tile off 128 bytes is not a tile", !burst_in_window(plan.plane[0], 0x100A0, 4));
  walk = rotated_layer(kArgb8888, 3, 3, 5, 6, 20);
  expect_image_crop("270", walk, 1, 1, 20, 6);
  expect_walk("270", walk.walk[0], {4, 4, 0, 2, 1, 6, 20, 28});
  walk.base[0] = 0x10000;
  walk.pitch[0] = 5;
  plan = fetch_plan(walk, 0);
  expect_bursts("270", plan.plane[0],
                {{0x10200, 4}, {0x10480, 4}, {0x10180, 4}, {0x10400, 4}, {0x10100, 4}, {0x10380, 4}, {0x10080, 4},
                 {0x10300, 4}});

  // Both planes of NV12, even origin (C 69) and odd origin and sizes (C' 7)
  check::section("strip walk, NV12");
  walk = rotated_layer(kNv12, 1, 4, 0, 8, 70);
  expect_image_crop("90 even", walk, 0, 0, 70, 8);
  expect_walk("90 even luma", walk.walk[0], {2, 4, 1, 2, 0, 8, 58, 0});
  expect_walk("90 even chroma", walk.walk[1], {1, 2, 1, 2, 0, 4, 58, 0});
  walk.base[0] = 0x40000;
  walk.base[1] = 0x50000;
  walk.pitch[0] = 6;
  walk.pitch[1] = 3;
  plan = fetch_plan(walk, 0);
  check::equal("90 even bytes per output line", plan.bytes_per_line, 256);
  expect_bursts("90 even chroma", plan.plane[1], {{0x50200, 4}, {0x50080, 4}, {0x50280, 4}, {0x50100, 4}});
  check::equal("90 even chroma window tile columns from", plan.plane[1].tile_x0, 1);
  check::equal("90 even chroma window tile columns to", plan.plane[1].tile_x1, 2);
  check::equal("90 even chroma window tile rows to", plan.plane[1].tile_y1, 1);
  walk = rotated_layer(kNv12, 3, 3, 7, 5, 9);
  expect_image_crop("270 odd", walk, 1, 0, 9, 5);
  expect_walk("270 odd luma", walk.walk[0], {3, 3, 0, 1, 0, 5, 7, 48});
  expect_walk("270 odd chroma", walk.walk[1], {1, 2, 0, 1, 0, 3, 6, 48});

  // P010, 4-byte chroma elements, odd CROP_X (C 41)
  check::section("strip walk, P010");
  walk = rotated_layer(kP010, 1, 5, 2, 4, 40);
  expect_image_crop("90", walk, 0, 1, 40, 4);
  expect_walk("90 luma", walk.walk[0], {2, 3, 1, 2, 1, 4, 44, 4});
  expect_walk("90 chroma", walk.walk[1], {1, 2, 1, 2, 0, 3, 44, 4});

  // INDEX8, one strip of two tiles (C 67)
  check::section("strip walk, INDEX8");
  walk = rotated_layer(kIndex8, 1, 0, 60, 2, 8);
  expect_image_crop("90", walk, 0, 0, 8, 2);
  expect_walk("90", walk.walk[0], {0, 1, 1, 2, 0, 2, 60, 60});

  // FIELD_FETCH spans 2 CROP_W columns (C' 7) and charges a strip per line
  check::section("strip walk, RGB565 with FIELD_FETCH");
  walk = rotated_layer(kRgb565, 3, 2, 33, 3, 10, true);
  expect_image_crop("270", walk, 1, 0, 10, 3);
  check::equal("270 src_h", walk.src_h, 3);
  expect_walk("270", walk.walk[0], {3, 3, 1, 1, 0, 6, 2, 42});
  walk.base[0] = 0x8000;
  walk.pitch[0] = 4;
  for (int parity : {0, 1}) {
    plan = fetch_plan(walk, parity);
    const std::string field = parity ? " field 1" : " field 0";
    expect_bursts("270" + field, plan.plane[0], {{0x8380, 4}, {0x8300, 4}, {0x8280, 4}});
    check::equal("270 bytes per output line" + field, plan.bytes_per_line, 128);
  }

  // Chroma of R by replication, hand-found elements
  check::section("chroma of the rotated image");
  rotated_chroma_sample("NV12 90 (1, 2) of C 7", kNv12, 1, 2, 1, 4, 6, 0, 2, 262, 134);
  rotated_chroma_sample("NV12 270 (2, 2) of C' 5", kNv12, 3, 0, 3, 6, 5, 2, 2, 197, 68);
  rotated_chroma_sample("P010 90 (1, 2) of C 3", kP010, 1, 3, 0, 4, 3, 1, 2, 322, 128);
  rotated_chroma_sample("P010 270 (2, 3) of C' 5", kP010, 3, 1, 2, 5, 4, 2, 3, 136, 72);
  rotated_chroma_sample("NV21 90 (1, 2) of C 7", kNv21, 1, 2, 1, 4, 6, 0, 2, 262, 134);
  rotated_linear_chroma();

  return check::finish("test_formats");
}
