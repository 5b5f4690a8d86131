// Model self-test: checker rules and derived values

#include "setup.h"

using namespace mdp;

namespace {

// Output 0 with its default timing and G0 on it
Model base_model() {
  Model m;
  setup::output(m, 0, setup::Timing());
  setup::layer(m, 0, setup::Layer());
  return m;
}

void timing_case(const std::string& what, const setup::Timing& t, bool timing_ok, bool line_ok) {
  Model m;
  setup::output(m, 0, t);
  const Verdict v = m.check(0);
  setup::rule(what, v, 0, !timing_ok);
  setup::rule(what, v, 1, !line_ok);
}

// Downscaling NV12 layer V0 on an output 48 pixels wide
Model video_model(int line_budget, uint32_t fetch_budget) {
  Model m;
  setup::Timing t;
  t.hact = 48;
  t.hsync_start = 48;
  t.hsync_end = 60;
  t.line_budget = line_budget;
  setup::output(m, 0, t);
  setup::Layer c;
  c.fmt = MDP_FMT_NV12;
  c.format_extra = MDP_LAYER_FORMAT_SCALE_EN;
  c.base1 = 0x8000;
  c.pitch0 = 64;
  c.pitch1 = 64;
  c.crop_w = 64;
  c.crop_h = 16;
  c.ring1_base = 2;
  c.ring1_size = 2;
  c.fetch_budget = fetch_budget;
  setup::layer(m, 2, c);
  setup::write(m, MDP_LAYER_HSTEP(2), 0x40000);
  setup::write(m, MDP_LAYER_VSTEP(2), 0x40000);
  return m;
}

void expect_window(const std::string& what, const LayerCfg& c, int64_t x0, int64_t x1, int64_t y0, int64_t y1) {
  check::equal(what + " vis", c.vis, 1);
  check::equal(what + " vis_x0", c.vis_x0, x0);
  check::equal(what + " vis_x1", c.vis_x1, x1);
  check::equal(what + " vis_y0", c.vis_y0, y0);
  check::equal(what + " vis_y1", c.vis_y1, y1);
}

void expect_source(const std::string& what, const LayerCfg& c, int64_t x, int64_t w, int64_t y, int64_t h) {
  check::equal(what + " src_x", c.src_x, x);
  check::equal(what + " src_w", c.src_w, w);
  check::equal(what + " src_y", c.src_y, y);
  check::equal(what + " src_h", c.src_h, h);
}

}  // namespace

int main() {
  // A good program, then the output rules at their limits and just past
  check::section("good program");
  Model m = base_model();
  setup::verdict("output 0 with G0", m.check(0), 0, 0);

  check::section("timing");
  setup::Timing t;
  timing_case("default", t, true, true);
  t = setup::Timing();
  t.hact = 3840;
  t.htotal = 4400;
  t.hsync_start = 3840;
  t.hsync_end = 4400;
  t.line_budget = 1920;
  timing_case("HACT 3840", t, true, true);
  t.hact = 3842;
  t.hsync_start = 3842;
  t.line_budget = 1921;
  timing_case("HACT 3842", t, false, true);
  t = setup::Timing();
  t.hact = 2;
  timing_case("HACT 2", t, true, true);
  t.hact = 0;
  timing_case("HACT 0", t, false, true);
  t = setup::Timing();
  t.hact = 63;
  timing_case("HACT odd", t, false, true);
  t = setup::Timing();
  t.hsync_start = 81;
  timing_case("HSYNC_START odd", t, false, true);
  t = setup::Timing();
  t.htotal = 126;
  t.hsync_end = 126;
  timing_case("HTOTAL 126", t, false, true);
  t = setup::Timing();
  t.hact = 128;
  t.htotal = 130;
  t.hsync_start = 128;
  t.hsync_end = 130;
  timing_case("HTOTAL = HACT + 2", t, true, true);
  t.htotal = 128;
  t.hsync_start = 128;
  t.hsync_end = 128;
  timing_case("HTOTAL = HACT", t, false, true);
  t = setup::Timing();
  t.hsync_start = 64;
  timing_case("HSYNC_START = HACT", t, true, true);
  t.hsync_start = 62;
  timing_case("HSYNC_START in the active area", t, false, true);
  t = setup::Timing();
  t.hsync_end = 128;
  timing_case("HSYNC_END = HTOTAL", t, true, true);
  t.hsync_end = 130;
  timing_case("HSYNC_END past HTOTAL", t, false, true);
  t = setup::Timing();
  t.hsync_end = 80;
  timing_case("HSYNC_END = HSYNC_START", t, false, true);
  t = setup::Timing();
  t.vact = 0;
  t.commit_line = 0;
  timing_case("VACT 0", t, false, true);
  t = setup::Timing();
  t.vsync_end = 20;
  timing_case("VSYNC_END = VTOTAL0", t, true, true);
  t.vsync_end = 21;
  timing_case("VSYNC_END past VTOTAL0", t, false, true);
  t = setup::Timing();
  t.vsync_end = 10;
  timing_case("VSYNC_END = VSYNC_START", t, false, true);
  t = setup::Timing();
  t.line_budget = 32;
  timing_case("LINE_BUDGET = HACT/2", t, true, true);
  t.line_budget = 31;
  timing_case("LINE_BUDGET below HACT/2", t, false, true);

  check::section("commit line, progressive");
  t = setup::Timing();
  t.commit_line = 8;
  timing_case("commit line = VACT", t, true, true);
  t.commit_line = 7;
  timing_case("commit line = VACT - 1", t, true, false);
  t.commit_line = 16;
  timing_case("commit line = VTOTAL0 - 4", t, true, true);
  t.commit_line = 17;
  timing_case("commit line = VTOTAL0 - 3", t, true, false);

  check::section("commit line, interlaced 562 + 563");
  t = setup::Timing();
  t.interlaced = true;
  t.vact = 540;
  t.vtotal0 = 562;
  t.vtotal1 = 563;
  t.vsync_start = 2;
  t.vsync_end = 7;
  t.commit_line = 1103;
  timing_case("commit line 1103", t, true, true);
  t.commit_line = 1102;
  timing_case("commit line 1102, 539 lines into field 1's count", t, true, false);
  t.commit_line = 1121;
  timing_case("commit line 1121", t, true, true);
  t.commit_line = 1122;
  timing_case("commit line 1122", t, true, false);
  t.commit_line = 1110;
  t.htotal = 130;
  t.hsync_end = 130;
  timing_case("HTOTAL 130 interlaced", t, false, true);
  t.interlaced = false;
  t.commit_line = 500;
  t.vact = 400;
  timing_case("HTOTAL 130 progressive", t, true, true);
  t = setup::Timing();
  t.interlaced = true;
  t.vact = 10;
  t.vtotal0 = 20;
  t.vtotal1 = 10;
  t.commit_line = 26;
  timing_case("VTOTAL1 = VACT, no commit line possible", t, false, false);

  // Layer rules at their limits and just past
  check::section("pitch and alignment");
  m = base_model();
  setup::write(m, MDP_LAYER_PITCH(0), 32);
  setup::verdict("pitch below the row", m.check(0), MDP_RULE_PITCH, 0x1);
  m = base_model();
  setup::write(m, MDP_LAYER_BASE0(0), 0x1010);
  setup::verdict("base 0x1010", m.check(0), MDP_RULE_ALIGN | MDP_RULE_FETCH_BUDGET, 0x1);
  m = base_model();
  setup::write(m, MDP_LAYER_PITCH(0), 80);
  setup::verdict("pitch 80", m.check(0), MDP_RULE_ALIGN | MDP_RULE_FETCH_BUDGET, 0x1);

  check::section("fetch budget and line work");
  m = base_model();
  setup::write(m, MDP_LAYER_FETCH_BUDGET(0), 63);
  setup::verdict("G0 fetch budget 63 for 64 bytes", m.check(0), MDP_RULE_FETCH_BUDGET, 0x1);
  m = video_model(32, 384);
  Verdict v = m.check(0);
  setup::verdict("V0 1/4 downscale at its budgets", v, 0, 0);
  check::equal("V0 fetched bytes per line", v.fetch_bytes[2], 384);
  check::equal("V0 work per line", v.line_work[2], 32);
  m = video_model(32, 383);
  setup::verdict("V0 fetch budget 383", m.check(0), MDP_RULE_FETCH_BUDGET, 0x4);
  m = video_model(31, 384);
  setup::verdict("V0 line budget 31", m.check(0), MDP_RULE_LINE_WORK, 0x4);

  check::section("scale");
  m = video_model(32, 384);
  setup::write(m, MDP_LAYER_HSTEP(2), 0x1000);
  setup::verdict("HSTEP 0x1000", m.check(0), 0, 0);
  setup::write(m, MDP_LAYER_HSTEP(2), 0xFFF);
  setup::verdict("HSTEP 0xFFF", m.check(0), MDP_RULE_SCALE, 0x4);
  setup::write(m, MDP_LAYER_HSTEP(2), 0x40001);
  setup::verdict("HSTEP 0x40001", m.check(0), MDP_RULE_SCALE, 0x4);
  setup::write(m, MDP_LAYER_HSTEP(2), 0x40000);
  setup::write(m, MDP_LAYER_VSTEP(2), 0x40001);
  setup::rule("VSTEP 0x40001", m.check(0), 3, true);
  setup::write(m, MDP_LAYER_VSTEP(2), 0x40000);
  setup::write(m, MDP_LAYER_CTRL(2), MDP_OWNER_OUT0 | MDP_LAYER_CTRL_FIELD_FETCH);
  setup::verdict("FIELD_FETCH with SCALE_EN on NV12", m.check(0), MDP_RULE_FORMAT | MDP_RULE_SCALE, 0x4);
  setup::write(m, MDP_LAYER_FORMAT(2), MDP_FMT_YUY2 | MDP_LAYER_FORMAT_SCALE_EN);
  setup::write(m, MDP_LAYER_PITCH(2), MDP_PAIR(128, 64));
  setup::write(m, MDP_LAYER_FETCH_BUDGET(2), 512);
  setup::verdict("FIELD_FETCH with SCALE_EN on YUY2", m.check(0), MDP_RULE_SCALE, 0x4);
  m = base_model();
  setup::write(m, MDP_LAYER_WIN_SIZE(0), MDP_PAIR(16, 5));
  setup::verdict("unscaled window taller than the crop", m.check(0), MDP_RULE_SCALE, 0x1);

  check::section("window");
  m = base_model();
  setup::write(m, MDP_LAYER_CROP_POS(0), MDP_PAIR(65519, 0));
  setup::rule("CROP_X + CROP_W = 65535", m.check(0), 8, false);
  setup::write(m, MDP_LAYER_CROP_POS(0), MDP_PAIR(65520, 0));
  setup::rule("CROP_X + CROP_W = 65536", m.check(0), 8, true);
  m = base_model();
  setup::write(m, MDP_LAYER_CROP_POS(0), MDP_PAIR(0, 65531));
  setup::rule("CROP_Y + CROP_H = 65535", m.check(0), 8, false);
  setup::write(m, MDP_LAYER_CROP_POS(0), MDP_PAIR(0, 65532));
  setup::rule("CROP_Y + CROP_H = 65536", m.check(0), 8, true);
  m = base_model();
  setup::write(m, MDP_LAYER_WIN_POS(0), MDP_PAIR(32751, 0));
  setup::rule("WIN_X + WIN_W = 32767", m.check(0), 8, false);
  setup::write(m, MDP_LAYER_WIN_POS(0), MDP_PAIR(32752, 0));
  setup::rule("WIN_X + WIN_W = 32768", m.check(0), 8, true);
  m = base_model();
  setup::write(m, MDP_LAYER_CROP_SIZE(0), MDP_PAIR(3840, 4));
  setup::write(m, MDP_LAYER_WIN_SIZE(0), MDP_PAIR(3840, 4));
  setup::rule("CROP_W 3840", m.check(0), 8, false);
  setup::write(m, MDP_LAYER_CROP_SIZE(0), MDP_PAIR(3841, 4));
  setup::write(m, MDP_LAYER_WIN_SIZE(0), MDP_PAIR(3841, 4));
  setup::rule("CROP_W 3841", m.check(0), 8, true);
  m = base_model();
  setup::write(m, MDP_LAYER_CROP_SIZE(0), MDP_PAIR(16, 0));
  setup::write(m, MDP_LAYER_WIN_SIZE(0), MDP_PAIR(16, 0));
  setup::rule("CROP_H 0", m.check(0), 8, true);

  check::section("format");
  m = base_model();
  setup::write(m, MDP_LAYER_FORMAT(0), MDP_FMT_INDEX8);
  setup::rule("G0 INDEX8", m.check(0), 2, false);
  setup::write(m, MDP_LAYER_FORMAT(0), MDP_FMT_NV12);
  setup::rule("G0 NV12", m.check(0), 2, true);
  setup::write(m, MDP_LAYER_FORMAT(0), 15);
  setup::rule("G0 code 15", m.check(0), 2, true);
  m = video_model(32, 384);
  setup::write(m, MDP_LAYER_FORMAT(2), MDP_FMT_INDEX8 | MDP_LAYER_FORMAT_SCALE_EN);
  setup::rule("V0 INDEX8", m.check(0), 2, true);

  // Ownership and rings
  check::section("ownership");
  m = base_model();
  setup::Layer g1;
  g1.ring0_base = 2;
  setup::layer(m, 1, g1);
  setup::verdict("G0 and G1 at one ZORDER", m.check(0), MDP_RULE_OWNERSHIP, 0x3);
  setup::write(m, MDP_LAYER_CTRL(1), MDP_OWNER_OUT0 | (1u << MDP_LAYER_CTRL_ZORDER_SHIFT) | (0xFFu << 16));
  setup::verdict("G0 and G1 at ZORDER 0 and 1", m.check(0), 0, 0);

  m = Model();
  setup::output(m, 1, setup::Timing());
  setup::Layer on1;
  on1.owner = MDP_OWNER_OUT1;
  on1.ring0_base = 10;
  setup::layer(m, 1, on1);
  m.commit(1);
  check::equal("ACTIVE_OWNERS after output 1 takes G1", m.apb_read(MDP_ACTIVE_OWNERS).data, 0xF7);
  setup::output(m, 0, setup::Timing());
  setup::write(m, MDP_LAYER_CTRL(1), MDP_OWNER_OUT0 | (0xFFu << 16));
  setup::verdict("output 0 takes G1 while output 1 holds it", m.check(0), MDP_RULE_OWNERSHIP | MDP_RULE_RINGS, 0x2);

  check::section("rings");
  m = base_model();
  setup::write(m, MDP_LAYER_RING(0, 0), MDP_RING(46, 2));
  setup::verdict("ring 46 + 2", m.check(0), 0, 0);
  setup::write(m, MDP_LAYER_RING(0, 0), MDP_RING(47, 2));
  setup::verdict("ring 47 + 2", m.check(0), MDP_RULE_RINGS, 0x1);
  setup::write(m, MDP_LAYER_RING(0, 0), MDP_RING(0, 0));
  setup::rule("ring size 0", m.check(0), 10, true);

  m = base_model();
  g1 = setup::Layer();
  g1.zorder = 1;
  g1.ring0_base = 1;
  setup::layer(m, 1, g1);
  setup::verdict("G1 ring overlaps G0's", m.check(0), MDP_RULE_RINGS, 0x3);
  g1.ring0_base = 2;
  setup::layer(m, 1, g1);
  setup::verdict("G1 ring next to G0's", m.check(0), 0, 0);

  // Against the other owners' active and pending sets
  m = Model();
  setup::output(m, 1, setup::Timing());
  on1 = setup::Layer();
  on1.owner = MDP_OWNER_OUT1;
  on1.ring0_base = 4;
  setup::layer(m, 1, on1);
  m.commit(1);
  setup::output(m, 0, setup::Timing());
  setup::Layer g0;
  g0.ring0_base = 5;
  setup::layer(m, 0, g0);
  setup::verdict("G0 ring overlaps output 1's active G1", m.check(0), MDP_RULE_RINGS, 0x1);
  g0.ring0_base = 6;
  setup::layer(m, 0, g0);
  setup::verdict("G0 ring next to output 1's active G1", m.check(0), 0, 0);

  // Output 1 moves G1 onto G0's range in its shadow
  setup::write(m, MDP_LAYER_RING(1, 0), MDP_RING(6, 2));
  setup::verdict("overlap with output 1's shadow, GO1 not pending", m.check(0), 0, 0);
  setup::write(m, MDP_GO, MDP_GO_OUT(1));
  setup::verdict("overlap with output 1's pending set", m.check(0), MDP_RULE_RINGS, 0x1);
  setup::write(m, MDP_GO, MDP_GO_OUT(0));
  setup::verdict("and output 1 against output 0's pending set", m.check(1), MDP_RULE_RINGS, 0x2);

  // Both pending commits meet in one cycle: both rejected
  auto outcome = m.commit_points(0x3, 5000);
  check::equal("same-cycle commit of output 0 rejected", int(outcome[0]), int(Model::Outcome::kRejected));
  check::equal("same-cycle commit of output 1 rejected", int(outcome[1]), int(Model::Outcome::kRejected));
  check::equal("REJECT_CAUSE0", m.apb_read(MDP_REJECT_CAUSE(0)).data, MDP_RULE_RINGS | (0x1u << 16));
  check::equal("REJECT_CAUSE1", m.apb_read(MDP_REJECT_CAUSE(1)).data, MDP_RULE_RINGS | (0x2u << 16));
  check::equal("GO after the rejections", m.apb_read(MDP_GO).data, 0);
  check::equal("output 0 still disabled", m.active_output(0).port.enable, 0);
  check::equal("G1 keeps its active ring", m.active_layer(1).ring[0].base, 4);
  check::equal("checker restarts at the commit point", int64_t(m.verdict_ready_cycle()), 5256);

  check::section("thresholds");
  m = base_model();
  setup::write(m, MDP_LAYER_THRESH(0, 0), MDP_THRESH(8, 8, 8));
  setup::verdict("LOW = HIGH = URGENT = 4 x SIZE", m.check(0), 0, 0);
  setup::write(m, MDP_LAYER_THRESH(0, 0), MDP_THRESH(8, 9, 8));
  setup::verdict("HIGH = 4 x SIZE + 1", m.check(0), MDP_RULE_THRESHOLDS, 0x1);
  setup::write(m, MDP_LAYER_THRESH(0, 0), MDP_THRESH(4, 8, 5));
  setup::verdict("URGENT = LOW + 1", m.check(0), MDP_RULE_THRESHOLDS, 0x1);
  setup::write(m, MDP_LAYER_THRESH(0, 0), MDP_THRESH(5, 4, 1));
  setup::verdict("LOW = HIGH + 1", m.check(0), MDP_RULE_THRESHOLDS, 0x1);

  // Derived windows of layers off screen on each side
  check::section("derived windows");
  m = base_model();
  setup::write(m, MDP_LAYER_CROP_POS(0), MDP_PAIR(2, 1));
  setup::write(m, MDP_LAYER_PITCH(0), 96);
  setup::write(m, MDP_LAYER_WIN_POS(0), MDP_PAIR(-5, 0));
  v = m.check(0);
  expect_window("off left", v.layer[0], 0, 11, 0, 4);
  expect_source("off left", v.layer[0], 7, 11, 1, 4);
  setup::write(m, MDP_LAYER_WIN_POS(0), MDP_PAIR(60, 0));
  v = m.check(0);
  expect_window("off right", v.layer[0], 60, 64, 0, 4);
  expect_source("off right", v.layer[0], 2, 4, 1, 4);
  setup::write(m, MDP_LAYER_WIN_POS(0), MDP_PAIR(0, -3));
  v = m.check(0);
  expect_window("off top", v.layer[0], 0, 16, 0, 1);
  expect_source("off top", v.layer[0], 2, 16, 4, 1);
  setup::write(m, MDP_LAYER_WIN_POS(0), MDP_PAIR(0, 6));
  v = m.check(0);
  expect_window("off bottom", v.layer[0], 0, 16, 6, 8);
  expect_source("off bottom", v.layer[0], 2, 16, 1, 2);
  setup::write(m, MDP_LAYER_WIN_POS(0), MDP_PAIR(64, 0));
  check::equal("wholly off right: vis", m.check(0).layer[0].vis, 0);
  setup::write(m, MDP_LAYER_WIN_POS(0), MDP_PAIR(-16, 0));
  check::equal("wholly off left: vis", m.check(0).layer[0].vis, 0);
  setup::write(m, MDP_LAYER_WIN_POS(0), MDP_PAIR(0, -4));
  check::equal("wholly off top: vis", m.check(0).layer[0].vis, 0);
  setup::write(m, MDP_LAYER_WIN_POS(0), MDP_PAIR(0, 8));
  check::equal("wholly off bottom: vis", m.check(0).layer[0].vis, 0);
  setup::write(m, MDP_LAYER_FETCH_BUDGET(0), 0);
  setup::verdict("an invisible layer fetches nothing", m.check(0), 0, 0);

  // Scaled layer, 2x, clipped at the edges
  check::section("derived windows, scaled");
  m = Model();
  setup::output(m, 0, setup::Timing());
  setup::Layer big;
  big.fmt = MDP_FMT_NV12;
  big.format_extra = MDP_LAYER_FORMAT_SCALE_EN;
  big.base1 = 0x8000;
  big.pitch1 = 64;
  big.crop_w = 32;
  big.crop_h = 16;
  big.win_x = -10;
  big.win_y = 4;
  big.win_w = 64;
  big.win_h = 16;
  big.ring1_base = 2;
  big.ring1_size = 2;
  big.fetch_budget = 1000;
  setup::layer(m, 2, big);
  setup::write(m, MDP_LAYER_HSTEP(2), 0x8000);
  setup::write(m, MDP_LAYER_VSTEP(2), 0x8000);
  v = m.check(0);
  setup::verdict("2x layer", v, 0, 0);
  expect_window("2x off left", v.layer[2], 0, 54, 4, 8);
  expect_source("2x off left", v.layer[2], 3, 29, 0, 4);
  check::equal("2x off left src_hphase", v.layer[2].src_hphase, 0x20000);
  check::equal("2x off left src_vphase", v.layer[2].src_vphase, 0);
  setup::write(m, MDP_LAYER_HPHASE(2), 0x4000);
  check::equal("2x off left, HPHASE 1/4, src_hphase", m.check(0).layer[2].src_hphase, 0x24000);
  setup::write(m, MDP_LAYER_HPHASE(2), 0);
  setup::write(m, MDP_LAYER_WIN_POS(2), MDP_PAIR(0, -6));
  v = m.check(0);
  expect_window("2x off top, ending at the right edge", v.layer[2], 0, 64, 0, 8);
  expect_source("2x off top, ending at the right edge", v.layer[2], 0, 32, 2, 7);
  check::equal("2x off top src_vphase", v.layer[2].src_vphase, 0x10000);
  setup::write(m, MDP_LAYER_HPHASE(2), 0x300000);
  check::equal("taps past the crop: vis", m.check(0).layer[2].vis, 0);

  // Write-back owner rules
  check::section("write-back rules");
  m = Model();
  setup::write(m, MDP_WB_CTRL, MDP_WB_CTRL_ENABLE | (MDP_WB_SRC_BLEND(0) << MDP_WB_CTRL_SOURCE_SHIFT));
  setup::write(m, MDP_WB_FORMAT, MDP_FMT_NV12);
  setup::write(m, MDP_WB_OUT_SIZE, MDP_PAIR(64, 8));
  setup::write(m, MDP_WB_PITCH, MDP_PAIR(64, 64));
  setup::write(m, MDP_WB_BASE0, 0x20000);
  setup::write(m, MDP_WB_BASE1, 0x30000);
  setup::verdict("blender 0 of a disabled output", m.check(kOwnerWb), 1u << 0 | 1u << 3, 0);
  setup::output(m, 0, setup::Timing());
  m.commit(0);
  setup::verdict("blender 0 of output 0, 64 x 8", m.check(kOwnerWb), 0, 0);
  setup::write(m, MDP_WB_OUT_SIZE, MDP_PAIR(32, 4));
  setup::verdict("half size without scaling", m.check(kOwnerWb), 1u << 3, 0);
  setup::write(m, MDP_WB_CTRL, MDP_WB_CTRL_ENABLE | MDP_WB_CTRL_SCALE_EN);
  setup::write(m, MDP_WB_HSTEP, 0x20000);
  setup::write(m, MDP_WB_VSTEP, 0x20000);
  setup::verdict("half size with scaling", m.check(kOwnerWb), 0, 0);
  setup::write(m, MDP_WB_FORMAT, MDP_FMT_ARGB2101010);
  setup::verdict("ARGB2101010 is no write-back format", m.check(kOwnerWb), 1u << 2, 0);
  setup::write(m, MDP_WB_FORMAT, MDP_FMT_ARGB8888);
  setup::write(m, MDP_WB_PITCH, MDP_PAIR(96, 0));
  setup::verdict("ARGB8888 row of 128 bytes in a pitch of 96", m.check(kOwnerWb), 1u << 4, 0);
  setup::write(m, MDP_WB_PITCH, MDP_PAIR(128, 0));
  setup::write(m, MDP_WB_BASE0, 0x20010);
  setup::verdict("base 0x20010", m.check(kOwnerWb), 1u << 5, 0);

  return check::finish("test_checker");
}
