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

  return check::finish("test_formats");
}
