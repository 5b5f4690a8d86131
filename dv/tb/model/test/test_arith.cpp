// Model self-test: stage arithmetic

#include "check.h"
#include "mdp_model.h"

using namespace mdp;

namespace {

Pixel pixel(int a, int c0, int c1, int c2, bool premult = false) {
  Pixel p;
  p.a = uint16_t(a);
  p.c0 = uint16_t(c0);
  p.c1 = uint16_t(c1);
  p.c2 = uint16_t(c2);
  p.premult = premult;
  return p;
}

void expect_pixel(const std::string& what, const Pixel& got, int a, int c0, int c1, int c2) {
  check::equal(what + " a", got.a, a);
  check::equal(what + " c0", got.c0, c0);
  check::equal(what + " c1", got.c1, c1);
  check::equal(what + " c2", got.c2, c2);
}

LayerCfg blend_layer(int alpha_mode, int global_alpha) {
  LayerCfg c;
  c.alpha_mode = alpha_mode;
  c.global_alpha = global_alpha;
  return c;
}

}  // namespace

int main() {
  // Multiply at the corners and a few inner values
  check::section("mul");
  check::equal("mul(0, 0)", mul(0, 0), 0);
  check::equal("mul(0, 4095)", mul(0, 4095), 0);
  check::equal("mul(4095, 0)", mul(4095, 0), 0);
  check::equal("mul(4095, 4095)", mul(4095, 4095), 4095);
  check::equal("mul(2048, 4095)", mul(2048, 4095), 2048);
  check::equal("mul(4095, 2048)", mul(4095, 2048), 2048);
  check::equal("mul(2048, 2048)", mul(2048, 2048), 1024);
  check::equal("mul(1, 4095)", mul(1, 4095), 1);
  check::equal("mul(100, 200)", mul(100, 200), 5);
  check::equal("mul(2000, 2056)", mul(2000, 2056), 1004);

  // MSB replication
  check::section("expand");
  check::equal("expand 8-bit 0xAB", expand(0xAB, 8), 0xABA);
  check::equal("expand 10-bit 0x2CD", expand(0x2CD, 10), 0xB36);
  check::equal("expand 5-bit 10110", expand(0x16, 5), 0xB5A);
  check::equal("expand 6-bit 110010", expand(0x32, 6), 0xCB2);
  check::equal("expand 4-bit 9", expand(0x9, 4), 0x999);
  check::equal("expand 2-bit 10", expand(0x2, 2), 0xAAA);
  check::equal("expand 2-bit 01", expand(0x1, 2), 0x555);
  check::equal("expand 1-bit 1", expand(1, 1), 0xFFF);
  check::equal("expand 1-bit 0", expand(0, 1), 0);

  // Color matrix with negative terms, offsets and saturation
  check::section("matrix");
  Csc csc{};
  csc.coef[0][0] = -0x800;
  csc.coef[0][1] = 0x1000;
  csc.coef[1][1] = 0x2000;
  csc.coef[2][2] = -0x1000;
  csc.in_off[0] = -16;
  csc.out_off[1] = -100;
  csc.out_off[2] = 10;
  const Pixel m = apply_csc(csc, pixel(77, 1000, 3000, 7));
  expect_pixel("matrix", m, 77, 2508, 4095, 3);
  expect_pixel("identity", apply_csc(identity_csc(), pixel(5, 100, 200, 300)), 5, 100, 200, 300);

  // Range mapping
  check::section("range map");
  check::equal("range 7 of 3000", range_map(3000, 7), 31616);
  check::equal("range 0 of 100", range_map(100, 0), 0);
  check::equal("range 0 of 1000", range_map(1000, 0), 6952);
  check::equal("range 3 of 2048", range_map(2048, 3), 16384);
  check::equal("range 7 of 4095", range_map(4095, 7), 32760);

  // Dither at a few positions
  check::section("dither");
  check::equal("none 4095", dither(0, 4095, 0, 0), 1023);
  check::equal("none 1234", dither(0, 1234, 3, 1), 308);
  check::equal("6-bit 1000 at (0,0)", dither(1, 1000, 0, 0), 240);
  check::equal("6-bit 1000 at (1,0)", dither(1, 1000, 1, 0), 256);
  check::equal("6-bit 1000 at (3,3)", dither(1, 1000, 3, 3), 240);
  check::equal("6-bit 1000 at (2,1)", dither(1, 1000, 2, 1), 256);
  check::equal("6-bit 4095 at (0,3) saturates", dither(1, 4095, 0, 3), 1008);
  check::equal("8-bit 1000 at (0,0)", dither(2, 1000, 0, 0), 248);
  check::equal("8-bit 1000 at (1,1)", dither(2, 1000, 1, 1), 248);
  check::equal("8-bit 1000 at (2,1)", dither(2, 1000, 2, 1), 252);
  check::equal("8-bit 1000 at (0,3)", dither(2, 1000, 0, 3), 252);
  check::equal("8-bit 1000 at (5,6)", dither(2, 1000, 5, 6), 252);
  check::equal("8-bit 4095 at (0,3) saturates", dither(2, 4095, 0, 3), 1020);
  check::equal("10-bit 1001 at (0,0)", dither(3, 1001, 0, 0), 250);
  check::equal("10-bit 1001 at (3,0)", dither(3, 1001, 3, 0), 250);
  check::equal("10-bit 1001 at (2,1)", dither(3, 1001, 2, 1), 251);
  check::equal("10-bit 4095 at (2,1) saturates", dither(3, 4095, 2, 1), 1023);

  // Every entry of the dither matrix: to 8 bits, 176 - t rounds up to 11 and 175 - t stays at 10
  const int bayer[4][4] = {{0, 8, 2, 10}, {12, 4, 14, 6}, {3, 11, 1, 9}, {15, 7, 13, 5}};
  for (int y = 0; y < 4; ++y) {
    for (int x = 0; x < 4; ++x) {
      const int t = bayer[y][x];
      const std::string at = " at (" + std::to_string(x + 4) + "," + std::to_string(y + 8) + ")";
      check::equal("8-bit " + std::to_string(176 - t) + at, dither(2, uint16_t(176 - t), x + 4, y + 8), 44);
      check::equal("8-bit " + std::to_string(175 - t) + at, dither(2, uint16_t(175 - t), x + 4, y + 8), 40);
    }
  }

  // Alpha modes
  check::section("blend");
  expect_pixel("global 0x80 straight",
               blend_pixel(blend_layer(0, 0x80), pixel(0, 4095, 0, 2000), pixel(4095, 0, 4095, 1000)), 4095, 2056, 2039,
               1502);
  expect_pixel("per pixel straight", blend_pixel(blend_layer(1, 0x80), pixel(1024, 4000, 0, 0), pixel(0, 0, 0, 4095)),
               1024, 1000, 0, 3071);
  expect_pixel("combined straight", blend_pixel(blend_layer(2, 0x80), pixel(2048, 4095, 0, 0), pixel(4095, 1000, 0, 0)),
               4095, 1777, 0, 0);
  expect_pixel("per pixel premultiplied",
               blend_pixel(blend_layer(1, 0), pixel(2048, 1500, 0, 0, true), pixel(0, 1000, 0, 0)), 2048, 2000, 0, 0);
  expect_pixel("combined premultiplied",
               blend_pixel(blend_layer(2, 0x80), pixel(2048, 2000, 0, 0, true), pixel(4095, 1000, 0, 0)), 4095, 1753, 0,
               0);
  expect_pixel("premultiplied saturates",
               blend_pixel(blend_layer(1, 0), pixel(100, 4000, 0, 0, true), pixel(0, 4095, 0, 0)), 100, 4095, 0, 0);

  // Source and destination keys
  check::section("keys");
  LayerCfg keyed = blend_layer(0, 0xFF);
  keyed.src_key_en = true;
  keyed.src_key = 0x12AB34;
  const Pixel below = pixel(4095, 10, 20, 30);
  expect_pixel("source key match is transparent", blend_pixel(keyed, pixel(4095, 0x12F, 0xAB0, 0x345), below), 4095, 10,
               20, 30);
  expect_pixel("source key mismatch blends", blend_pixel(keyed, pixel(4095, 0x12F, 0xAB0, 0x355), below), 4095, 0x12F,
               0xAB0, 0x355);
  LayerCfg dest = blend_layer(0, 0xFF);
  dest.dst_key_en = true;
  dest.dst_key = 0;
  expect_pixel("destination key match shows", blend_pixel(dest, pixel(4095, 7, 8, 9), pixel(4095, 0, 0xF, 0)), 4095, 7,
               8, 9);
  expect_pixel("destination key mismatch hides", blend_pixel(dest, pixel(4095, 7, 8, 9), pixel(4095, 0, 0x10, 0)), 4095,
               0, 0x10, 0);

  return check::finish("test_arith");
}
