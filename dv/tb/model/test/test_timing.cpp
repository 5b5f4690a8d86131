// Model self-test: port timing

#include "check.h"
#include "mdp_model.h"

using namespace mdp;

namespace {

// 1080i: 2200 x 1125 in fields of vtotal0 and vtotal1 lines
PortCfg interlaced_1080(int vtotal0, int vtotal1) {
  PortCfg p;
  p.enable = true;
  p.interlaced = true;
  p.hsync_pol = true;
  p.vsync_pol = true;
  p.de_pol = true;
  p.hact = 1920;
  p.htotal = 2200;
  p.hsync_start = 2008;
  p.hsync_end = 2052;
  p.vact = 540;
  p.vtotal0 = vtotal0;
  p.vtotal1 = vtotal1;
  p.vsync_start = 2;
  p.vsync_end = 7;
  p.commit_line = 1110;
  return p;
}

void expect_vsync(const PortTiming& t, int field, int line, int pair, bool asserted) {
  check::equal(
      "field " + std::to_string(field) + " line " + std::to_string(line) + " pair " + std::to_string(pair) + " vsync",
      t.at(field, line, pair).vsync, asserted);
}

}  // namespace

int main() {
  // Horizontal timing and data enable
  check::section("1080i, fields of 562 and 563");
  PortTiming t(interlaced_1080(562, 563));
  check::equal("pairs per line", t.pairs_per_line(), 1100);
  check::equal("frame lines", t.frame_lines(), 1125);
  PortPair p = t.at(0, 0, 0);
  check::equal("first pair de", p.de, 1);
  check::equal("first pair x", p.x, 0);
  check::equal("first pair y", p.y, 0);
  check::equal("first pair hsync", p.hsync, 0);
  check::equal("first pair field", p.field, 0);
  p = t.at(0, 17, 959);
  check::equal("pair 959 de", p.de, 1);
  check::equal("pair 959 x", p.x, 1918);
  check::equal("pair 959 y", p.y, 17);
  check::equal("pair 960 de", t.at(0, 17, 960).de, 0);
  check::equal("pair 1003 hsync", t.at(0, 17, 1003).hsync, 0);
  check::equal("pair 1004 hsync", t.at(0, 17, 1004).hsync, 1);
  check::equal("pair 1025 hsync", t.at(0, 17, 1025).hsync, 1);
  check::equal("pair 1026 hsync", t.at(0, 17, 1026).hsync, 0);
  check::equal("field 0 line 539 de", t.at(0, 539, 0).de, 1);
  check::equal("field 0 line 540 de", t.at(0, 540, 0).de, 0);
  check::equal("field 1 line 539 de", t.at(1, 539, 100).de, 1);
  check::equal("field 1 line 539 y", t.at(1, 539, 100).y, 539);
  check::equal("field 1 line 540 de", t.at(1, 540, 100).de, 0);
  check::equal("field 1 flag", t.at(1, 0, 0).field, 1);
  check::equal("field 1 flag in blanking", t.at(1, 562, 1099).field, 1);
  check::equal("field 0 flag in blanking", t.at(0, 561, 1099).field, 0);

  // Vertical sync, with the half-line offset in field 1
  expect_vsync(t, 0, 2, 1003, false);
  expect_vsync(t, 0, 2, 1004, true);
  expect_vsync(t, 0, 7, 1003, true);
  expect_vsync(t, 0, 7, 1004, false);
  expect_vsync(t, 1, 3, 453, false);
  expect_vsync(t, 1, 3, 454, true);
  expect_vsync(t, 1, 8, 453, true);
  expect_vsync(t, 1, 8, 454, false);
  expect_vsync(t, 1, 2, 1004, false);

  // Events and frame lines
  int field = -1;
  int line = -1;
  t.frame_line_position(561, &field, &line);
  check::equal("frame line 561 field", field, 0);
  check::equal("frame line 561 line", line, 561);
  t.frame_line_position(562, &field, &line);
  check::equal("frame line 562 field", field, 1);
  check::equal("frame line 562 line", line, 0);
  t.frame_line_position(1124, &field, &line);
  check::equal("frame line 1124 field", field, 1);
  check::equal("frame line 1124 line", line, 562);
  t.frame_line_position(t.commit_frame_line(), &field, &line);
  check::equal("commit line 1110 field", field, 1);
  check::equal("commit line 1110 line", line, 548);
  check::equal("field-1 start frame line", t.field1_start_frame_line(), 547);

  check::section("1080i, fields of 563 and 562");
  PortTiming swapped(interlaced_1080(563, 562));
  swapped.frame_line_position(swapped.commit_frame_line(), &field, &line);
  check::equal("commit line 1110 field", field, 1);
  check::equal("commit line 1110 line", line, 547);
  check::equal("field-1 start frame line", swapped.field1_start_frame_line(), 548);
  check::equal("lines from commit line to frame end", 562 - line, 15);
  check::equal("lines from field-1 start to field 1", 563 - swapped.field1_start_frame_line(), 15);
  expect_vsync(swapped, 1, 3, 454, true);
  expect_vsync(swapped, 1, 8, 454, false);

  // Polarity
  check::section("polarity");
  PortCfg low = interlaced_1080(562, 563);
  low.hsync_pol = false;
  low.vsync_pol = false;
  low.de_pol = false;
  PortTiming inverted(low);
  check::equal("active-low hsync asserted", inverted.at(0, 17, 1004).hsync, 0);
  check::equal("active-low hsync idle", inverted.at(0, 17, 0).hsync, 1);
  check::equal("active-low vsync asserted", inverted.at(0, 3, 0).vsync, 0);
  check::equal("active-low vsync idle", inverted.at(0, 10, 0).vsync, 1);
  check::equal("active-low de on an active pair", inverted.at(0, 0, 0).de, 0);
  check::equal("active-low de in blanking", inverted.at(0, 0, 960).de, 1);
  check::equal("active pair still reported active", inverted.at(0, 0, 0).active, 1);

  // Vertical sync wrapping past the end of a progressive frame
  check::section("progressive wrap");
  PortCfg prog;
  prog.hact = 64;
  prog.htotal = 128;
  prog.hsync_start = 100;
  prog.hsync_end = 120;
  prog.vact = 8;
  prog.vtotal0 = 20;
  prog.vsync_start = 18;
  prog.vsync_end = 20;
  prog.hsync_pol = prog.vsync_pol = prog.de_pol = true;
  PortTiming wrap(prog);
  expect_vsync(wrap, 0, 18, 49, false);
  expect_vsync(wrap, 0, 18, 50, true);
  expect_vsync(wrap, 0, 19, 63, true);
  expect_vsync(wrap, 0, 0, 49, true);
  expect_vsync(wrap, 0, 0, 50, false);

  // Interlaced wrap between fields of different length
  check::section("interlaced wrap");
  PortCfg odd = prog;
  odd.interlaced = true;
  odd.vact = 4;
  odd.vtotal0 = 11;
  odd.vtotal1 = 10;
  odd.vsync_start = 8;
  odd.vsync_end = 11;
  PortTiming fields(odd);
  expect_vsync(fields, 0, 8, 49, false);
  expect_vsync(fields, 0, 8, 50, true);
  expect_vsync(fields, 1, 0, 49, true);
  expect_vsync(fields, 1, 0, 50, false);
  expect_vsync(fields, 1, 9, 17, false);
  expect_vsync(fields, 1, 9, 18, true);
  expect_vsync(fields, 0, 2, 17, true);
  expect_vsync(fields, 0, 2, 18, false);

  return check::finish("test_timing");
}
