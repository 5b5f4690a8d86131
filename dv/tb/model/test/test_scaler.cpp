// Model self-test: scaler

#include "check.h"
#include "mdp_model.h"

using namespace mdp;

namespace {

// Unity on the tap at the source position
ScalerTable identity_table() {
  ScalerTable t{};
  for (int p = 0; p < kScalePhases; ++p) {
    t.h[p][2] = 256;
    t.v[p][1] = 256;
  }
  return t;
}

// Linear interpolation between the taps at n and n + 1
ScalerTable linear_table() {
  ScalerTable t{};
  for (int p = 0; p < kScalePhases; ++p) {
    t.h[p][2] = int16_t(256 - 4 * p);
    t.h[p][3] = int16_t(4 * p);
    t.v[p][1] = int16_t(256 - 4 * p);
    t.v[p][2] = int16_t(4 * p);
  }
  return t;
}

Image row_image(const std::vector<int>& c1) {
  Image img(int(c1.size()), 1);
  for (size_t x = 0; x < c1.size(); ++x) {
    img.at(int(x), 0).a = 4095;
    img.at(int(x), 0).c1 = uint16_t(c1[x]);
  }
  return img;
}

}  // namespace

int main() {
  // Identity
  check::section("identity");
  Image in(5, 3);
  for (int y = 0; y < 3; ++y) {
    for (int x = 0; x < 5; ++x) {
      Pixel& p = in.at(x, y);
      p.a = uint16_t(4095 - 100 * x);
      p.c0 = uint16_t(1000 * y + x);
      p.c1 = uint16_t(37 * x + 11 * y);
      p.c2 = uint16_t(4095 * (x & 1));
    }
  }
  Image out = scale_image(in, 5, 3, 0, 0, 0x10000, 0x10000, identity_table());
  int mismatches = 0;
  for (int y = 0; y < 3; ++y) {
    for (int x = 0; x < 5; ++x) mismatches += out.at(x, y) != in.at(x, y);
  }
  check::equal("identity: pixels that differ from the input", mismatches, 0);

  // 2x horizontally, linear
  check::section("2x horizontal");
  out = scale_image(row_image({100, 200, 400, 1000}), 8, 1, 0, 0, 0x8000, 0x10000, linear_table());
  const int expect_h[8] = {100, 150, 200, 300, 400, 700, 1000, 1000};
  for (int i = 0; i < 8; ++i) check::equal("2x column " + std::to_string(i), out.at(i, 0).c1, expect_h[i]);
  check::equal("2x column 1 alpha", out.at(1, 0).a, 4095);

  // Negative initial phase clamps the taps at the left edge
  out = scale_image(row_image({100, 200, 400, 1000}), 2, 1, -0x8000, 0, 0x8000, 0x10000, linear_table());
  check::equal("2x, phase -1/2, column 0", out.at(0, 0).c1, 100);
  check::equal("2x, phase -1/2, column 1", out.at(1, 0).c1, 100);

  // 2x vertically, linear
  check::section("2x vertical");
  Image column(1, 3);
  const int rows[3] = {0, 1000, 4000};
  for (int y = 0; y < 3; ++y) column.at(0, y).c0 = uint16_t(rows[y]);
  out = scale_image(column, 1, 6, 0, 0, 0x10000, 0x8000, linear_table());
  const int expect_v[6] = {0, 500, 1000, 2500, 4000, 4000};
  for (int j = 0; j < 6; ++j) check::equal("2x row " + std::to_string(j), out.at(0, j).c0, expect_v[j]);

  // 1/2 horizontally, averaging pairs
  check::section("1/2 horizontal");
  ScalerTable average{};
  for (int p = 0; p < kScalePhases; ++p) {
    average.h[p][2] = 128;
    average.h[p][3] = 128;
    average.v[p][1] = 256;
  }
  out = scale_image(row_image({10, 20, 30, 50, 100, 300, 1000, 4095}), 4, 1, 0, 0, 0x20000, 0x10000, average);
  const int expect_half[4] = {15, 40, 200, 2548};
  for (int i = 0; i < 4; ++i) check::equal("1/2 column " + std::to_string(i), out.at(i, 0).c1, expect_half[i]);

  // Saturation of both passes
  check::section("saturation");
  ScalerTable negative{};
  ScalerTable gain{};
  for (int p = 0; p < kScalePhases; ++p) {
    negative.v[p][0] = -256;
    negative.h[p][2] = 256;
    gain.v[p][1] = 511;
    gain.h[p][2] = 256;
  }
  out = scale_image(row_image({4095}), 1, 1, 0, 0, 0x10000, 0x10000, negative);
  check::equal("negative sum clamps to 0", out.at(0, 0).c1, 0);
  out = scale_image(row_image({4095}), 1, 1, 0, 0, 0x10000, 0x10000, gain);
  check::equal("gain of 2 clamps to 4095", out.at(0, 0).c1, 4095);
  out = scale_image(row_image({1000}), 1, 1, 0, 0, 0x10000, 0x10000, gain);
  check::equal("gain of 511/256 on 1000", out.at(0, 0).c1, 1996);

  // Phase index from bits 15:10 of the position
  check::section("phase selection");
  ScalerTable marker{};
  for (int p = 0; p < kScalePhases; ++p) {
    marker.h[p][2] = int16_t(4 * p);
    marker.v[p][1] = 256;
  }
  out = scale_image(row_image({1024}), 3, 1, 0x0400, 0, 0x0C00, 0x10000, marker);
  check::equal("position 0x0400 takes phase 1", out.at(0, 0).c1, 16);
  check::equal("position 0x1000 takes phase 4", out.at(1, 0).c1, 64);
  check::equal("position 0x1C00 takes phase 7", out.at(2, 0).c1, 112);

  return check::finish("test_scaler");
}
