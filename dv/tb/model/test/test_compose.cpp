// Model self-test: frame composition and output checks

#include "setup.h"

using namespace mdp;

namespace {

// 8 x 4 output with a program that blends nothing but its background
setup::Timing small_timing() {
  setup::Timing t;
  t.hact = 8;
  t.hsync_start = 8;
  t.hsync_end = 20;
  t.vact = 4;
  return t;
}

// G0 pixel (x, y): A 0xFF, R 0x10 (x + 1) + y, G 0x80, B 0x40 + x
void fill_g0_surface(MemoryImage& mem, int rows) {
  for (int y = 0; y < rows; ++y) {
    for (int x = 0; x < 4; ++x) {
      const uint32_t r = 0x10u * uint32_t(x + 1) + uint32_t(y);
      mem.write32(0x1000 + 64 * y + 4 * x, 0xFF000000u | (r << 16) | 0x8000u | (0x40u + uint32_t(x)));
    }
  }
}

// Port value of an opaque 8-bit component: (v << 4 | v >> 4) >> 2
int port8(int v) { return (v << 2) | (v >> 6); }

uint32_t g0_port(int x, int y) { return port_value(port8(0x10 * (x + 1) + y), port8(0x80), port8(0x40 + x)); }

int count_differences(const Frame& a, const Frame& b) {
  if (a.width != b.width || a.height != b.height) return -1;
  int differences = 0;
  for (size_t n = 0; n < a.pixels.size(); ++n) differences += a.pixels[n] != b.pixels[n];
  return differences;
}

}  // namespace

int main() {
  MemoryImage mem(0, 0x10000);
  fill_g0_surface(mem, 4);

  // One opaque graphics layer over the background
  check::section("graphics layer over background");
  Model m;
  setup::output(m, 0, small_timing());
  setup::write(m, MDP_OUT_BG_COLOR(0), MDP_COLOR(0x100, 0x200, 0x3FF));
  setup::Layer g0;
  g0.crop_w = 4;
  g0.crop_h = 2;
  g0.win_x = 2;
  g0.win_y = 1;
  g0.win_w = 4;
  g0.win_h = 2;
  setup::layer(m, 0, g0);
  setup::write(m, MDP_LAYER_FILL_COLOR(0), MDP_COLOR(0x155, 0x2AA, 0x3FF));
  setup::write(m, MDP_GO, MDP_GO_OUT(0));
  check::equal("commit", int(m.commit_point(0)), int(Model::Outcome::kCommitted));

  Frame expected(8, 4);
  for (int y = 0; y < 4; ++y) {
    for (int x = 0; x < 8; ++x) expected.at(x, y) = port_value(0x100, 0x200, 0x3FF);
  }
  for (int y = 0; y < 2; ++y) {
    for (int x = 0; x < 4; ++x) expected.at(2 + x, 1 + y) = g0_port(x, y);
  }
  Frame frame = m.compose(0, 0, mem);
  check::equal("frame width", frame.width, 8);
  check::equal("frame height", frame.height, 4);
  check::equal("pixels that differ from the hand-built frame", count_differences(frame, expected), 0);
  check::equal("pixel (2,1)", frame.at(2, 1), port_value(0x40, 0x202, 0x101));
  check::equal("pixel (5,2)", frame.at(5, 2), port_value(0x105, 0x202, 0x10D));

  // Fill from window pixel 5 on
  check::section("fill after a hit");
  Hits hits;
  hits.from[0] = 5;
  Frame filled = m.compose(0, 0, mem, hits);
  Frame expected_fill = expected;
  for (int x = 3; x < 6; ++x) expected_fill.at(x, 2) = port_value(0x155, 0x2AA, 0x3FF);
  check::equal("pixels that differ from the filled frame", count_differences(filled, expected_fill), 0);
  check::equal("pixel (2,2) before the hit", filled.at(2, 2), g0_port(0, 1));
  check::equal("pixel (3,2) filled", filled.at(3, 2), port_value(0x155, 0x2AA, 0x3FF));

  // Underflow rule on captured frames
  check::section("underflow rule");
  const uint32_t underflow = port_value(1, 2, 3);
  Frame captured = expected;
  for (int x = 5; x < 8; ++x) captured.at(x, 2) = underflow;
  for (int x = 0; x < 8; ++x) captured.at(x, 3) = underflow;
  FrameCheck result = check_frame(expected, captured, underflow);
  check::truth("prefix then underflow is accepted", result.ok);
  check::equal("underflow pixels", result.underflow_pixels, 11);
  captured.at(7, 2) = expected.at(7, 2);
  result = check_frame(expected, captured, underflow);
  check::truth("a pixel after the underflow is rejected: " + result.message, !result.ok);
  check::equal("first bad line", result.first_bad_line, 2);
  check::equal("first bad pixel", result.first_bad_x, 7);
  captured = expected;
  captured.at(1, 0) ^= 1;
  check::truth("a wrong pixel is rejected", !check_frame(expected, captured, underflow).ok);
  check::truth("a short frame is rejected", !check_frame(expected, Frame(8, 3), underflow).ok);

  // Monitor CRC
  check::section("CRC");
  PortCfg region;
  region.crc_x0 = 1;
  region.crc_x1 = 3;
  region.crc_y0 = 2;
  region.crc_y1 = 3;
  Frame crc_frame(4, 4);
  check::equal("CRC of one zero pixel",
               crc_region(crc_frame,
                          [] {
                            PortCfg one;
                            one.crc_x1 = 1;
                            one.crc_y1 = 1;
                            return one;
                          }()),
               0x2144DF1C);
  crc_frame.at(1, 2) = 0x3FFFFFFF;
  crc_frame.at(2, 2) = 0x00100200;
  crc_frame.at(0, 2) = 0x12345678;
  check::equal("CRC of two pixels in the region", crc_region(crc_frame, region), 0x5FACD11B);

  // Gamma: the active table changes only at a commit
  check::section("gamma table copy");
  setup::write(m, MDP_OUT_CTRL(0), MDP_OUT_CTRL_ENABLE | MDP_OUT_CTRL_GAMMA_EN);
  for (int c = 0; c < 3; ++c) {
    for (int i = 0; i < 1024; ++i) setup::write(m, MDP_GAMMA(0, c, i), uint32_t(4095 - 4 * i));
  }
  check::equal("background before the commit", m.compose(0, 0, mem).at(0, 0), port_value(0x100, 0x200, 0x3FF));
  setup::write(m, MDP_GO, MDP_GO_OUT(0));
  m.commit_point(0);
  check::equal("background through the gamma table", m.compose(0, 0, mem).at(0, 0), port_value(767, 511, 0));
  setup::write(m, MDP_GAMMA(0, 0, 256), 0);
  check::equal("staging write after the commit", m.compose(0, 0, mem).at(0, 0), port_value(767, 511, 0));
  setup::write(m, MDP_GO, MDP_GO_OUT(0));
  m.commit_point(0);
  check::equal("after the next commit", m.compose(0, 0, mem).at(0, 0), port_value(0, 511, 0));

  // Video layer: NV12 upscaled 2x, range mapped, on output 1
  check::section("NV12 2x with range mapping");
  const uint8_t luma[2][4] = {{0x10, 0x20, 0x30, 0x40}, {0x50, 0x60, 0x70, 0x80}};
  for (int y = 0; y < 2; ++y) {
    for (int x = 0; x < 4; ++x) mem.write8(0x4000 + 64 * y + x, luma[y][x]);
  }
  for (int n = 0; n < 4; ++n) mem.write8(0x5000 + n, 0x80);
  setup::output(m, 1, small_timing());
  setup::Layer v0;
  v0.owner = MDP_OWNER_OUT1;
  v0.fmt = MDP_FMT_NV12;
  v0.format_extra = MDP_LAYER_FORMAT_SCALE_EN | MDP_LAYER_FORMAT_CSC_EN;
  v0.base0 = 0x4000;
  v0.base1 = 0x5000;
  v0.pitch1 = 64;
  v0.crop_w = 4;
  v0.crop_h = 2;
  v0.win_w = 8;
  v0.win_h = 4;
  v0.ring0_base = 10;
  v0.ring1_base = 12;
  v0.ring1_size = 2;
  setup::layer(m, 2, v0);
  setup::write(m, MDP_LAYER_HSTEP(2), 0x8000);
  setup::write(m, MDP_LAYER_VSTEP(2), 0x8000);
  setup::write(m, MDP_LAYER_RANGE_MAP(2), 1);
  for (int p = 0; p < 64; ++p) {
    for (int t = 0; t < kScaleHTaps; ++t) setup::write(m, MDP_SCOEF_H(MDP_SCALER_V0, p, t), 0);
    for (int t = 0; t < kScaleVTaps; ++t) setup::write(m, MDP_SCOEF_V(MDP_SCALER_V0, p, t), 0);
    setup::write(m, MDP_SCOEF_H(MDP_SCALER_V0, p, 2), uint32_t(256 - 4 * p));
    setup::write(m, MDP_SCOEF_H(MDP_SCALER_V0, p, 3), uint32_t(4 * p));
    setup::write(m, MDP_SCOEF_V(MDP_SCALER_V0, p, 1), uint32_t(256 - 4 * p));
    setup::write(m, MDP_SCOEF_V(MDP_SCALER_V0, p, 2), uint32_t(4 * p));
  }
  setup::write(m, MDP_GO, MDP_GO_OUT(1));
  Verdict v;
  check::equal("commit of output 1", int(m.commit_point(1, 0, &v)), int(Model::Outcome::kCommitted));
  Frame video = m.compose(1, 0, mem);
  check::equal("pixel (0,0)", video.at(0, 0), port_value(514, 8, 514));
  check::equal("pixel (1,0)", video.at(1, 0), port_value(514, 44, 514));
  check::equal("pixel (1,1)", video.at(1, 1), port_value(514, 189, 514));
  check::equal("output 0 still shows G0", m.compose(0, 0, mem).at(2, 1), port_value(959, 509, 766));

  // Field 1 starts half a step lower: phase 16 between rows 0 and 1
  setup::Timing interlaced = small_timing();
  interlaced.interlaced = true;
  interlaced.vtotal0 = 10;
  interlaced.vtotal1 = 11;
  interlaced.vsync_start = 5;
  interlaced.vsync_end = 6;
  interlaced.commit_line = 16;
  setup::output(m, 1, interlaced);
  setup::write(m, MDP_GO, MDP_GO_OUT(1));
  check::equal("interlaced commit of output 1", int(m.commit_point(1)), int(Model::Outcome::kCommitted));
  check::equal("field 0 pixel (0,0)", m.compose(1, 0, mem).at(0, 0), port_value(514, 8, 514));
  check::equal("field 1 pixel (0,0)", m.compose(1, 1, mem).at(0, 0), port_value(514, 80, 514));

  // Field fetch on an interlaced output
  check::section("field fetch");
  Model field_model;
  setup::Timing ti = small_timing();
  ti.interlaced = true;
  ti.vact = 2;
  ti.vtotal0 = 10;
  ti.vtotal1 = 11;
  ti.vsync_start = 5;
  ti.vsync_end = 6;
  ti.commit_line = 14;
  setup::output(field_model, 0, ti);
  setup::Layer ff;
  ff.ctrl_extra = MDP_LAYER_CTRL_FIELD_FETCH;
  ff.crop_w = 4;
  ff.win_w = 4;
  setup::layer(field_model, 0, ff);
  setup::write(field_model, MDP_GO, MDP_GO_OUT(0));
  check::equal("interlaced commit", int(field_model.commit_point(0)), int(Model::Outcome::kCommitted));
  const Frame field0 = field_model.compose(0, 0, mem);
  const Frame field1 = field_model.compose(0, 1, mem);
  check::equal("field height", field0.height, 2);
  check::equal("field 0 line 0 from row 0", field0.at(1, 0), g0_port(1, 0));
  check::equal("field 0 line 1 from row 2", field0.at(1, 1), g0_port(1, 2));
  check::equal("field 1 line 0 from row 1", field1.at(1, 0), g0_port(1, 1));
  check::equal("field 1 line 1 from row 3", field1.at(1, 1), g0_port(1, 3));
  check::equal("no unwritten table entry used so far", m.unwritten_use().empty() && field_model.unwritten_use().empty(), 1);

  // Tables are undefined until written: a frame that needs an unwritten
  // active entry names it, and a staging write counts from the next commit
  check::section("table entries never written");
  MemoryImage indices(0, 0x10000);
  for (int y = 0; y < 2; ++y) {
    for (int x = 0; x < 4; ++x) indices.write8(0x1000 + 64 * y + x, uint8_t(x == 3 && y == 1 ? 7 : x));
  }
  Model table_model;
  setup::output(table_model, 0, small_timing());
  setup::Layer index_layer;
  index_layer.fmt = MDP_FMT_INDEX8;
  index_layer.crop_w = 4;
  index_layer.crop_h = 2;
  index_layer.win_w = 4;
  index_layer.win_h = 2;
  setup::layer(table_model, 0, index_layer);
  for (int i = 0; i < 4; ++i) setup::write(table_model, MDP_CLUT(0, i), 0x102030u * uint32_t(i));
  setup::write(table_model, MDP_GO, MDP_GO_OUT(0));
  check::equal("INDEX8 commit", int(table_model.commit_point(0)), int(Model::Outcome::kCommitted));
  Model copy = table_model;
  copy.compose(0, 0, indices);
  check::truth("CLUT entry 7 named: " + copy.unwritten_use(), copy.unwritten_use() == "CLUT entry 7 of G0");
  setup::write(table_model, MDP_CLUT(0, 7), 0x405060);
  copy = table_model;
  copy.compose(0, 0, indices);
  check::truth("staging entry 7 not yet active: " + copy.unwritten_use(), copy.unwritten_use() == "CLUT entry 7 of G0");
  setup::write(table_model, MDP_GO, MDP_GO_OUT(0));
  table_model.commit_point(0);
  copy = table_model;
  copy.compose(0, 0, indices);
  check::truth("CLUT entry 7 committed", copy.unwritten_use().empty());

  // Gamma: the background 0x100 of c0 needs entry 0x100 << 2 >> 2 = 256
  setup::write(table_model, MDP_OUT_CTRL(0), MDP_OUT_CTRL_ENABLE | MDP_OUT_CTRL_GAMMA_EN);
  setup::write(table_model, MDP_OUT_BG_COLOR(0), MDP_COLOR(0x100, 0x200, 0x3FF));
  for (int c = 0; c < 3; ++c) {
    for (int i = 0; i < 1024; ++i) {
      if (!(c == 0 && i == 256)) setup::write(table_model, MDP_GAMMA(0, c, i), uint32_t(i));
    }
  }
  setup::write(table_model, MDP_GO, MDP_GO_OUT(0));
  table_model.commit_point(0);
  copy = table_model;
  copy.compose(0, 0, indices);
  check::truth("gamma entry 256 of c0 named: " + copy.unwritten_use(),
               copy.unwritten_use() == "gamma entry 256 of c0 of output 0");
  setup::write(table_model, MDP_GAMMA(0, 0, 256), 256);
  setup::write(table_model, MDP_GO, MDP_GO_OUT(0));
  table_model.commit_point(0);
  copy = table_model;
  copy.compose(0, 0, indices);
  check::truth("every gamma entry written", copy.unwritten_use().empty());

  // V0 scaled 2x from phase 0 takes phases 0 and 32 only, so phase 5 may stay unwritten
  Model fresh;
  for (int p = 0; p < 64; ++p) {
    for (int t = 0; t < kScaleHTaps; ++t) {
      if (p != 5 && !(p == 32 && t == 5)) setup::write(fresh, MDP_SCOEF_H(MDP_SCALER_V0, p, t), 0);
    }
    for (int t = 0; t < kScaleVTaps; ++t) setup::write(fresh, MDP_SCOEF_V(MDP_SCALER_V0, p, t), 64);
  }
  setup::output(fresh, 1, small_timing());
  setup::layer(fresh, 2, v0);
  setup::write(fresh, MDP_LAYER_HSTEP(2), 0x8000);
  setup::write(fresh, MDP_LAYER_VSTEP(2), 0x8000);
  setup::write(fresh, MDP_GO, MDP_GO_OUT(1));
  check::equal("V0 commit with horizontal phase 32 tap 5 unwritten", int(fresh.commit_point(1)),
               int(Model::Outcome::kCommitted));
  fresh.compose(1, 0, mem);
  check::truth("V0 phase 32 tap 5 named: " + fresh.unwritten_use(),
               fresh.unwritten_use() == "V0 scaler horizontal phase 32 tap 5");

  return check::finish("test_compose");
}
