// Model self-test: independent rules, field fetch and table read-back

#include "setup.h"

using namespace mdp;

namespace {

// Output 0 with its default timing and one two-plane layer whose second
// plane has no pitch, no ring and zero thresholds
Model nv12_model(int layer) {
  Model m;
  setup::output(m, 0, setup::Timing());
  setup::Layer c;
  c.fmt = MDP_FMT_NV12;
  c.base1 = 0x8000;
  c.pitch1 = 0;
  c.ring1_size = 0;
  setup::layer(m, layer, c);
  setup::write(m, MDP_LAYER_THRESH(layer, 1), 0);
  return m;
}

// Field-fetched ARGB8888 layer G0: crop 16 x 4 from row 2, pitch 64, one row
// above the screen
Model field_model(bool interlaced) {
  Model m;
  setup::Timing t;
  if (interlaced) {
    t.interlaced = true;
    t.vtotal1 = 21;
    t.commit_line = 36;
  }
  setup::output(m, 0, t);
  setup::Layer c;
  c.ctrl_extra = MDP_LAYER_CTRL_FIELD_FETCH;
  c.crop_y = 2;
  c.win_y = -1;
  setup::layer(m, 0, c);
  return m;
}

void expect_known(Model& m, const std::string& what, uint32_t addr, bool known, uint32_t data) {
  const ApbResult r = m.apb_read(addr);
  check::equal(what + " PSLVERR", r.slverr, 0);
  check::equal(what + " known bits", r.known, known ? 0xFFFFFFFFu : 0u);
  if (known) check::equal(what + " data", r.data, data);
}


// Output 0 of hact x vact with a line budget, and one rotated layer alone
Model rotated_model(int layer, const setup::Layer& c, int hact, int vact, int line_budget) {
  Model m;
  setup::Timing t;
  t.hact = hact;
  t.htotal = hact + 176;
  t.hsync_start = hact + 16;
  t.hsync_end = hact + 60;
  t.vact = vact;
  t.vtotal0 = vact + 14;
  t.vsync_start = vact + 4;
  t.vsync_end = vact + 6;
  t.commit_line = vact + 8;
  t.line_budget = line_budget;
  setup::output(m, 0, t);
  setup::layer(m, layer, c);
  return m;
}

// ARGB8888 rotated 90 degrees: crop 4 x 256 from the origin, a strip of 16
// tiles (2 KB), its two strips in a 2-segment ring
setup::Layer strip_layer(int rotation) {
  setup::Layer c;
  c.format_extra = uint32_t(rotation) << MDP_LAYER_FORMAT_ROTATION_SHIFT;
  c.base0 = 0x10000;
  c.pitch0 = 2;
  c.crop_w = 4;
  c.crop_h = 256;
  c.win_w = 256;
  c.win_h = 4;
  c.ring0_size = 2;
  c.low = 8;
  c.high = 8;
  c.urgent = 4;
  c.fetch_budget = 1024;
  return c;
}

}  // namespace

int main() {
  // Plane 1 of a two-plane format is used on any enabled layer, so rules 4
  // and 10 apply to it on a graphics layer as well as on a video layer
  check::section("second plane on a graphics layer");
  Model m = nv12_model(0);
  setup::verdict("G0 NV12, PITCH1 0, RING1 empty", m.check(0),
                 MDP_RULE_FORMAT | MDP_RULE_PITCH | MDP_RULE_RINGS, 0x1);
  m = nv12_model(2);
  setup::verdict("V0 NV12, PITCH1 0, RING1 empty", m.check(0), MDP_RULE_PITCH | MDP_RULE_RINGS, 0x4);

  // Thresholds, alignment and fetch budget of plane 1 despite the format rule
  m = nv12_model(0);
  setup::write(m, MDP_LAYER_PITCH(0), MDP_PAIR(64, 32));
  setup::write(m, MDP_LAYER_RING(0, 1), MDP_RING(2, 1));
  setup::verdict("G0 NV12 with plane 1 set up", m.check(0), MDP_RULE_FORMAT, 0x1);
  setup::write(m, MDP_LAYER_THRESH(0, 1), MDP_THRESH(2, 5, 1));
  setup::verdict("G0 NV12, HIGH 5 over a 1-segment ring", m.check(0), MDP_RULE_FORMAT | MDP_RULE_THRESHOLDS, 0x1);
  setup::write(m, MDP_LAYER_THRESH(0, 1), 0);
  setup::write(m, MDP_LAYER_BASE1(0), 0x8010);
  setup::verdict("G0 NV12, BASE1 off 32 bytes", m.check(0), MDP_RULE_FORMAT | MDP_RULE_ALIGN, 0x1);
  setup::write(m, MDP_LAYER_BASE1(0), 0x8000);
  setup::write(m, MDP_LAYER_FETCH_BUDGET(0), 63);
  setup::verdict("G0 NV12, 64 bytes per line over a budget of 63", m.check(0),
                 MDP_RULE_FORMAT | MDP_RULE_FETCH_BUDGET, 0x1);

  // Line work of a graphics layer whatever its format: ceil(64 / 2) = 32. On
  // an enabled output rule 0 fails with it, and a disabled output skips rule 0.
  m = nv12_model(0);
  setup::write(m, MDP_LAYER_PITCH(0), MDP_PAIR(64, 64));
  setup::write(m, MDP_LAYER_RING(0, 1), MDP_RING(2, 1));
  setup::write(m, MDP_LAYER_CROP_SIZE(0), MDP_PAIR(64, 4));
  setup::write(m, MDP_LAYER_WIN_SIZE(0), MDP_PAIR(64, 4));
  setup::write(m, MDP_LAYER_FETCH_BUDGET(0), 1000);
  setup::write(m, MDP_OUT_LINE_BUDGET(0), 31);
  setup::verdict("G0 NV12 on an enabled output, budget 31", m.check(0),
                 MDP_RULE_TIMING | MDP_RULE_FORMAT | MDP_RULE_LINE_WORK, 0x1);
  setup::write(m, MDP_OUT_CTRL(0), 0);
  setup::verdict("G0 NV12 on a disabled output, line work 32 over 31", m.check(0),
                 MDP_RULE_FORMAT | MDP_RULE_LINE_WORK, 0x1);

  // A code outside the format table uses no plane, so bad planes add nothing to rule 2
  check::section("undefined format codes");
  m = nv12_model(0);
  setup::write(m, MDP_LAYER_FORMAT(0), 15);
  setup::write(m, MDP_LAYER_BASE0(0), 0x1010);
  setup::verdict("G0 code 15, BASE0 off 32 bytes", m.check(0), MDP_RULE_FORMAT, 0x1);
  setup::write(m, MDP_LAYER_PITCH(0), MDP_PAIR(8, 0));
  setup::write(m, MDP_LAYER_RING(0, 0), MDP_RING(47, 4));
  setup::write(m, MDP_LAYER_THRESH(0, 0), MDP_THRESH(9, 3, 10));
  setup::verdict("G0 code 15, pitch 8, ring 47 + 4, LOW over HIGH", m.check(0), MDP_RULE_FORMAT, 0x1);
  setup::write(m, MDP_LAYER_FETCH_BUDGET(0), 0);
  setup::verdict("G0 code 15, fetch budget 0", m.check(0), MDP_RULE_FORMAT, 0x1);
  setup::write(m, MDP_LAYER_FORMAT(0), MDP_FMT_ARGB8888);
  setup::verdict("G0 ARGB8888 with the same planes", m.check(0),
                 MDP_RULE_PITCH | MDP_RULE_ALIGN | MDP_RULE_FETCH_BUDGET | MDP_RULE_RINGS | MDP_RULE_THRESHOLDS, 0x1);

  // A video layer with code 31 on G0's ring: only V0 fails, on rule 2
  m = Model();
  setup::output(m, 0, setup::Timing());
  setup::layer(m, 0, setup::Layer());
  setup::Layer undefined;
  undefined.zorder = 1;
  undefined.fmt = 31;
  undefined.base0 = 0x2004;
  undefined.pitch0 = 4;
  undefined.ring0_base = 1;
  undefined.ring0_size = 2;
  setup::layer(m, 2, undefined);
  setup::verdict("V0 code 31 on G0's ring, BASE0 and pitch 4", m.check(0), MDP_RULE_FORMAT, 0x4);
  setup::write(m, MDP_LAYER_FORMAT(2), MDP_FMT_YUY2);
  setup::verdict("V0 YUY2 on the same planes", m.check(0), MDP_RULE_PITCH | MDP_RULE_ALIGN | MDP_RULE_RINGS, 0x5);


  // Rotated rules at their boundaries
  check::section("rotation, strips and alignment");
  m = rotated_model(0, strip_layer(MDP_ROT_90), 256, 8, 200);
  Verdict turned = m.check(0);
  setup::verdict("G0 4 x 256 rotated 90, ring of two strips", turned, 0, 0);
  check::equal("G0 4 x 256 rotated 90, tiles", turned.layer[0].walk[0].tiles, 16);
  check::equal("G0 4 x 256 rotated 90, bytes per line", turned.fetch_bytes[0], 1024);
  check::equal("G0 4 x 256 rotated 90, line work of 16 tiles of 16 rows", turned.line_work[0], 128);
  setup::write(m, MDP_LAYER_RING(0, 0), MDP_RING(0, 1));
  setup::write(m, MDP_LAYER_THRESH(0, 0), MDP_THRESH(4, 4, 2));
  setup::verdict("G0 ring one segment short of two strips", m.check(0), MDP_RULE_STRIPS, 0x1);
  m = rotated_model(0, strip_layer(MDP_ROT_270), 256, 8, 200);
  setup::verdict("G0 rotated 270, ring of two strips", m.check(0), 0, 0);
  setup::write(m, MDP_LAYER_RING(0, 0), MDP_RING(0, 1));
  setup::write(m, MDP_LAYER_THRESH(0, 0), MDP_THRESH(4, 4, 2));
  setup::verdict("G0 rotated 270, ring one segment short", m.check(0), MDP_RULE_STRIPS, 0x1);
  setup::write(m, MDP_LAYER_WIN_POS(0), MDP_PAIR(300, 0));
  setup::write(m, MDP_LAYER_FETCH_BUDGET(0), 0);
  setup::verdict("G0 off screen: no strips, so rules 6, 7 and 13 pass", m.check(0), 0, 0);

  m = rotated_model(0, strip_layer(MDP_ROT_90), 256, 8, 200);
  setup::write(m, MDP_LAYER_PITCH(0), MDP_PAIR(1, 0));
  setup::verdict("G0 pitch one tile short of the crop's two tile columns", m.check(0), MDP_RULE_PITCH, 0x1);
  setup::write(m, MDP_LAYER_PITCH(0), MDP_PAIR(3, 0));
  setup::verdict("G0 pitch of 3 tiles, which has no alignment rule", m.check(0), 0, 0);
  setup::write(m, MDP_LAYER_BASE0(0), 0x10040);
  setup::verdict("G0 base 0x10040", m.check(0), MDP_RULE_ALIGN, 0x1);
  setup::write(m, MDP_LAYER_BASE0(0), 0x10080);
  setup::verdict("G0 base 0x10080", m.check(0), 0, 0);
  setup::write(m, MDP_LAYER_FETCH_BUDGET(0), 1023);
  setup::verdict("G0 fetch budget one byte short of 64 x 16", m.check(0), MDP_RULE_FETCH_BUDGET, 0x1);
  setup::write(m, MDP_LAYER_WIN_SIZE(0), MDP_PAIR(4, 256));
  setup::write(m, MDP_LAYER_FETCH_BUDGET(0), 1024);
  setup::verdict("G0 window of the crop's size, not the rotated image's", m.check(0), MDP_RULE_SCALE, 0x1);

  // Rotation codes and formats that cannot be rotated
  check::section("rotation codes and formats");
  m = rotated_model(0, strip_layer(MDP_ROT_90), 256, 8, 200);
  setup::write(m, MDP_LAYER_FORMAT(0), MDP_FMT_RGB888 | (MDP_ROT_90 << MDP_LAYER_FORMAT_ROTATION_SHIFT));
  setup::verdict("G0 RGB888 rotated 90", m.check(0), MDP_RULE_ROTATION, 0x1);
  setup::write(m, MDP_LAYER_FORMAT(0), MDP_FMT_RGB888);
  setup::write(m, MDP_LAYER_PITCH(0), MDP_PAIR(256, 0));
  setup::verdict("G0 RGB888 unrotated on the crop of 4 x 256", m.check(0), MDP_RULE_SCALE, 0x1);
  for (int fmt : {MDP_FMT_UYVY, MDP_FMT_YUY2}) {
    setup::Layer packed = strip_layer(MDP_ROT_270);
    packed.fmt = fmt;
    m = rotated_model(2, packed, 256, 8, 200);
    setup::verdict(std::string("V0 ") + (fmt == MDP_FMT_UYVY ? "UYVY" : "YUY2") + " rotated 270", m.check(0),
                   MDP_RULE_ROTATION, 0x4);
    packed.fmt = MDP_FMT_RGB565;
    m = rotated_model(2, packed, 256, 8, 200);
    setup::verdict("V0 RGB565 rotated 270 on the same planes", m.check(0), 0, 0);
  }
  setup::Layer square = strip_layer(MDP_ROT_180);
  square.pitch0 = 1024;
  square.crop_w = 16;
  square.crop_h = 16;
  square.win_w = 16;
  square.win_h = 16;
  m = rotated_model(0, square, 256, 16, 200);
  setup::verdict("G0 16 x 16 with code 2", m.check(0), MDP_RULE_ROTATION, 0x1);
  setup::write(m, MDP_LAYER_FORMAT(0), MDP_FMT_ARGB8888 | (MDP_ROT_90 << MDP_LAYER_FORMAT_ROTATION_SHIFT));
  setup::verdict("G0 16 x 16 with code 1", m.check(0), 0, 0);

  // Rotated window rule on CROP_H, and the full-width budget with an odd CROP_X
  check::section("rotated crop height and full-width budget");
  setup::Layer tall = strip_layer(MDP_ROT_90);
  tall.pitch0 = 1;
  tall.crop_w = 2;
  tall.crop_h = 3840;
  tall.win_w = 3840;
  tall.win_h = 2;
  tall.ring0_size = 31;
  tall.low = 124;
  tall.high = 124;
  tall.urgent = 60;
  tall.fetch_budget = 0xFFFFF;
  m = rotated_model(0, tall, 3840, 4, 2200);
  setup::verdict("G0 rotated CROP_H 3840", m.check(0), 0, 0);
  setup::write(m, MDP_LAYER_CROP_SIZE(0), MDP_PAIR(2, 3841));
  setup::write(m, MDP_LAYER_WIN_SIZE(0), MDP_PAIR(3841, 2));
  turned = m.check(0);
  setup::verdict("G0 rotated CROP_H 3841", turned, MDP_RULE_WINDOW, 0x1);
  check::equal("G0 rotated CROP_H 3841, tiles of the 3840 visible samples", turned.layer[0].walk[0].tiles, 241);
  setup::write(m, MDP_LAYER_CROP_SIZE(0), MDP_PAIR(3841, 2));
  setup::write(m, MDP_LAYER_WIN_SIZE(0), MDP_PAIR(2, 3841));
  setup::write(m, MDP_LAYER_PITCH(0), MDP_PAIR(0xFFFF, 0));
  setup::rule("G0 rotated CROP_W 3841 is not limited", m.check(0), 8, false);

  setup::Layer wide = tall;
  wide.crop_x = 1;
  wide.crop_w = 16;
  wide.win_h = 16;
  wide.pitch0 = 9;
  wide.ring0_size = 30;
  wide.low = 120;
  wide.high = 120;
  wide.fetch_budget = 15360;
  m = rotated_model(0, wide, 3840, 16, 2200);
  turned = m.check(0);
  setup::verdict("G0 3840 rows rotated 90, CROP_X 1, budget 15360", turned, 0, 0);
  check::equal("G0 CROP_X 1, strips", turned.layer[0].walk[0].strips, 9);
  check::equal("G0 CROP_X 1, first line in the second column", turned.layer[0].walk[0].line_first, 1);
  check::equal("G0 CROP_X 1, tiles", turned.layer[0].walk[0].tiles, 240);
  setup::write(m, MDP_LAYER_FETCH_BUDGET(0), 15359);
  setup::verdict("G0 CROP_X 1, budget one byte short", m.check(0), MDP_RULE_FETCH_BUDGET, 0x1);
  setup::write(m, MDP_LAYER_FETCH_BUDGET(0), 15360);
  setup::write(m, MDP_LAYER_RING(0, 0), MDP_RING(0, 29));
  setup::write(m, MDP_LAYER_THRESH(0, 0), MDP_THRESH(116, 116, 60));
  setup::verdict("G0 CROP_X 1, 29 segments for two 30 KB strips", m.check(0), MDP_RULE_STRIPS, 0x1);
  setup::write(m, MDP_LAYER_RING(0, 0), MDP_RING(0, 30));
  setup::write(m, MDP_LAYER_PITCH(0), MDP_PAIR(8, 0));
  setup::verdict("G0 CROP_X 1, pitch one tile short of columns 1 to 16", m.check(0), MDP_RULE_PITCH, 0x1);

  // Both planes of NV12: 16 luma and 16 chroma tiles per strip
  check::section("rotated NV12 planes");
  setup::Layer nv12 = strip_layer(MDP_ROT_90);
  nv12.fmt = MDP_FMT_NV12;
  nv12.base0 = 0x100000;
  nv12.base1 = 0x200000;
  nv12.pitch0 = 2;
  nv12.pitch1 = 1;
  nv12.crop_h = 1024;
  nv12.win_w = 1024;
  nv12.ring1_base = 2;
  nv12.ring1_size = 2;
  nv12.fetch_budget = 2048;
  m = rotated_model(2, nv12, 1024, 8, 600);
  turned = m.check(0);
  setup::verdict("V0 NV12 4 x 1024 rotated 90", turned, 0, 0);
  check::equal("V0 luma tiles", turned.layer[2].walk[0].tiles, 16);
  check::equal("V0 chroma tiles", turned.layer[2].walk[1].tiles, 16);
  check::equal("V0 line work", turned.line_work[2], 512);
  setup::write(m, MDP_LAYER_FETCH_BUDGET(2), 2047);
  setup::verdict("V0 budget one byte short of 64 x (16 + 16)", m.check(0), MDP_RULE_FETCH_BUDGET, 0x4);
  setup::write(m, MDP_LAYER_FETCH_BUDGET(2), 2048);
  setup::write(m, MDP_LAYER_RING(2, 1), MDP_RING(2, 1));
  setup::write(m, MDP_LAYER_THRESH(2, 1), MDP_THRESH(4, 4, 2));
  setup::verdict("V0 chroma ring one segment short", m.check(0), MDP_RULE_STRIPS, 0x4);
  setup::write(m, MDP_LAYER_RING(2, 1), MDP_RING(2, 2));
  setup::write(m, MDP_LAYER_PITCH(2), MDP_PAIR(2, 0));
  setup::verdict("V0 PITCH1 one tile short", m.check(0), MDP_RULE_PITCH, 0x4);
  setup::write(m, MDP_LAYER_PITCH(2), MDP_PAIR(2, 1));
  setup::write(m, MDP_LAYER_BASE1(2), 0x200020);
  setup::verdict("V0 BASE1 off 128 bytes", m.check(0), MDP_RULE_ALIGN, 0x4);

  // FIELD_FETCH charges a strip to one line
  check::section("rotated FIELD_FETCH budget");
  setup::Layer fields;
  fields.fmt = MDP_FMT_RGB565;
  fields.format_extra = MDP_ROT_270 << MDP_LAYER_FORMAT_ROTATION_SHIFT;
  fields.ctrl_extra = MDP_LAYER_CTRL_FIELD_FETCH;
  fields.base0 = 0x8000;
  fields.pitch0 = 4;
  fields.crop_x = 2;
  fields.crop_y = 33;
  fields.crop_w = 3;
  fields.crop_h = 10;
  fields.win_w = 10;
  fields.win_h = 3;
  fields.fetch_budget = 128;
  m = rotated_model(0, fields, 64, 8, 200);
  setup::verdict("G0 RGB565 270 with FIELD_FETCH, budget 128", m.check(0), 0, 0);
  setup::write(m, MDP_LAYER_FETCH_BUDGET(0), 127);
  setup::verdict("G0 RGB565 270 with FIELD_FETCH, budget 127", m.check(0), MDP_RULE_FETCH_BUDGET, 0x1);
  setup::write(m, MDP_LAYER_FETCH_BUDGET(0), 128);
  setup::write(m, MDP_LAYER_PITCH(0), MDP_PAIR(3, 0));
  setup::verdict("G0 FIELD_FETCH pitch one tile short of columns 2 to 7", m.check(0), MDP_RULE_PITCH, 0x1);
  setup::write(m, MDP_LAYER_PITCH(0), MDP_PAIR(4, 0));
  setup::write(m, MDP_LAYER_CROP_POS(0), MDP_PAIR(2, 65515));
  setup::rule("G0 FIELD_FETCH rotated, CROP_Y + 2 x CROP_H = 65535", m.check(0), 8, false);
  setup::write(m, MDP_LAYER_CROP_POS(0), MDP_PAIR(2, 65516));
  setup::rule("G0 FIELD_FETCH rotated, CROP_Y + 2 x CROP_H = 65536", m.check(0), 8, true);

  // Write-back's size and alignment rules hold apart from its source and format rules
  check::section("write-back rules apart");
  m = Model();
  setup::Layer free_layer;
  free_layer.owner = MDP_OWNER_NONE;
  setup::layer(m, 2, free_layer);
  setup::write(m, MDP_WB_CTRL, MDP_WB_CTRL_ENABLE | (MDP_WB_SRC_LAYER(2) << MDP_WB_CTRL_SOURCE_SHIFT));
  setup::write(m, MDP_WB_FORMAT, MDP_FMT_NV12);
  setup::write(m, MDP_WB_OUT_SIZE, MDP_PAIR(16, 4));
  setup::write(m, MDP_WB_PITCH, MDP_PAIR(64, 64));
  setup::write(m, MDP_WB_BASE0, 0x20000);
  setup::write(m, MDP_WB_BASE1, 0x30000);
  setup::verdict("V0 not owned by write-back, OUT_SIZE its window", m.check(kOwnerWb), MDP_RULE_TIMING, 0);
  setup::write(m, MDP_WB_OUT_SIZE, MDP_PAIR(16, 5));
  setup::verdict("V0 not owned by write-back, OUT_SIZE 16 x 5", m.check(kOwnerWb), MDP_RULE_TIMING | MDP_RULE_SCALE,
                 0);
  setup::write(m, MDP_WB_OUT_SIZE, MDP_PAIR(16, 4));
  setup::write(m, MDP_WB_FORMAT, MDP_FMT_ABGR8888);
  setup::write(m, MDP_WB_BASE0, 0x20010);
  setup::verdict("ABGR8888 with BASE0 off 32 bytes", m.check(kOwnerWb),
                 MDP_RULE_TIMING | MDP_RULE_FORMAT | MDP_RULE_ALIGN, 0);
  setup::write(m, MDP_WB_CTRL, MDP_WB_SRC_LAYER(2) << MDP_WB_CTRL_SOURCE_SHIFT);
  setup::verdict("the same with write-back disabled", m.check(kOwnerWb), 0, 0);

  // Rule 2 forbids FIELD_FETCH on the 4:2:0 formats
  check::section("field fetch and the format rule");
  m = nv12_model(2);
  setup::write(m, MDP_LAYER_PITCH(2), MDP_PAIR(64, 32));
  setup::write(m, MDP_LAYER_RING(2, 1), MDP_RING(2, 1));
  setup::verdict("V0 NV12 set up", m.check(0), 0, 0);
  setup::write(m, MDP_LAYER_CTRL(2), MDP_OWNER_OUT0 | MDP_LAYER_CTRL_FIELD_FETCH | (0xFFu << 16));
  setup::verdict("V0 NV12 with FIELD_FETCH", m.check(0), MDP_RULE_FORMAT, 0x4);
  setup::write(m, MDP_LAYER_FORMAT(2), MDP_FMT_YUY2);
  setup::verdict("V0 YUY2 with FIELD_FETCH", m.check(0), 0, 0);

  // Derived rows: src_y = CROP_Y + 2 i0 = 2 + 2, three rows visible
  check::section("field fetch rows and surface window");
  m = field_model(false);
  Verdict v = m.check(0);
  setup::verdict("G0 field-fetched", v, 0, 0);
  check::equal("src_y", v.layer[0].src_y, 4);
  check::equal("src_h", v.layer[0].src_h, 3);
  m.commit(0);

  // Window: 0x1000 + 2 x 64 to the end of row 2 + 2 x 4 - 1 = 9, so 0x1280
  for (int parity = 0; parity < 2; ++parity) {
    const std::string field = " parity " + std::to_string(parity);
    const FetchPlan plan = m.fetch(0, parity);
    check::equal("window start" + field, plan.plane[0].window_lo, 0x1080);
    check::equal("window end" + field, plan.plane[0].window_hi, 0x1280);
    check::equal("beats" + field, int64_t(plan.plane[0].beats.size()), 6);
    if (plan.plane[0].beats.size() == 6) {
      check::equal("first beat" + field, plan.plane[0].beats[0], 0x1000 + (4 + parity) * 64);
      check::equal("last beat" + field, plan.plane[0].beats[5], 0x1000 + (8 + parity) * 64 + 32);
    }
    bool inside = true;
    for (uint32_t beat : plan.plane[0].beats) {
      inside = inside && beat >= plan.plane[0].window_lo && beat + 32 <= plan.plane[0].window_hi;
    }
    check::truth("every beat inside the window" + field, inside);
  }

  // The same crop on an interlaced output, whole window on screen
  m = field_model(true);
  setup::write(m, MDP_LAYER_WIN_POS(0), 0);
  v = m.check(0);
  setup::verdict("G0 field-fetched, interlaced", v, 0, 0);
  check::equal("src_y at i0 0", v.layer[0].src_y, 2);
  m.commit(0);
  const FetchPlan plan = m.fetch(0, 1);
  check::equal("window end, interlaced", plan.plane[0].window_hi, 0x1280);
  check::equal("last beat of field 1", plan.plane[0].beats.back(), 0x1000 + 9 * 64 + 32);

  // Neither commit call checks whether the verdict is ready
  check::section("commit point before the verdict is ready");
  m = Model();
  setup::output(m, 0, setup::Timing());
  setup::layer(m, 0, setup::Layer());
  m.apb_write(MDP_GO, MDP_GO_OUT(0), 0xF, 1000);
  check::equal("verdict ready cycle", int64_t(m.verdict_ready_cycle()), 1256);
  check::equal("commit point at cycle 1001", int(m.commit_point(0, 1001)), int(Model::Outcome::kCommitted));
  check::equal("a commit restarts the checker", int64_t(m.verdict_ready_cycle()), 1257);
  check::equal("output 0 active HACT", m.active_output(0).port.hact, 64);

  // Tables are undefined from power-up until written, and a reset keeps them
  check::section("table read-back");
  m = Model();
  expect_known(m, "G0 CLUT 5 at power-up", MDP_CLUT(0, 5), false, 0);
  expect_known(m, "V0 scaler h phase 7 tap 2 at power-up", MDP_SCOEF_H(MDP_SCALER_V0, 7, 2), false, 0);
  expect_known(m, "WB scaler v phase 63 tap 3 at power-up", MDP_SCOEF_V(MDP_SCALER_WB, 63, 3), false, 0);
  expect_known(m, "output 1 gamma c1 1000 at power-up", MDP_GAMMA(1, 1, 1000), false, 0);
  setup::write(m, MDP_CLUT(0, 5), 0x12345678);
  setup::write(m, MDP_SCOEF_H(MDP_SCALER_V0, 7, 2), 0xFFFFFF80);
  setup::write(m, MDP_SCOEF_V(MDP_SCALER_WB, 63, 3), 0x100);
  setup::write(m, MDP_GAMMA(1, 1, 1000), 0xABCD);
  expect_known(m, "G0 CLUT 5 written", MDP_CLUT(0, 5), true, 0x345678);
  expect_known(m, "V0 scaler h phase 7 tap 2 written", MDP_SCOEF_H(MDP_SCALER_V0, 7, 2), true, 0x380);
  expect_known(m, "WB scaler v phase 63 tap 3 written", MDP_SCOEF_V(MDP_SCALER_WB, 63, 3), true, 0x100);
  expect_known(m, "output 1 gamma c1 1000 written", MDP_GAMMA(1, 1, 1000), true, 0xBCD);
  expect_known(m, "G0 CLUT 6 still unwritten", MDP_CLUT(0, 6), false, 0);
  expect_known(m, "V0 scaler v phase 7 tap 2 still unwritten", MDP_SCOEF_V(MDP_SCALER_V0, 7, 2), false, 0);
  const ApbResult partial = m.apb_write(MDP_CLUT(1, 0), 0x11, 0x1);
  check::equal("CLUT write with strobes 0001 PSLVERR", partial.slverr, 1);
  expect_known(m, "G1 CLUT 0 after a refused write", MDP_CLUT(1, 0), false, 0);
  m.reset(5000);
  expect_known(m, "G0 CLUT 5 after a reset", MDP_CLUT(0, 5), true, 0x345678);
  expect_known(m, "output 1 gamma c1 1000 after a reset", MDP_GAMMA(1, 1, 1000), true, 0xBCD);
  expect_known(m, "G0 CLUT 6 after a reset", MDP_CLUT(0, 6), false, 0);

  // START reads 0, and a counter clears whatever the strobes
  check::section("START and counters");
  expect_known(m, "START", MDP_WB_START, true, 0);
  check::equal("write of UNDERFLOW_COUNT0 with strobes 0001 PSLVERR",
               m.apb_write(MDP_UNDERFLOW_COUNT(0), 0, 0x1).slverr, 0);
  check::equal("write of BUS_ERROR_COUNT3 with strobes 0000 PSLVERR", m.apb_write(0x04C, 0, 0x0).slverr, 0);

  return check::finish("test_rules");
}
