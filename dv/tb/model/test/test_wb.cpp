// Model self-test: write-back

#include "setup.h"

using namespace mdp;

namespace {

void expect_bytes(const std::string& what, const WbResult& r, const std::vector<WbByte>& want) {
  check::equal(what + " valid", r.valid, 1);
  check::equal(what + " byte count", int64_t(r.bytes.size()), int64_t(want.size()));
  for (size_t n = 0; n < want.size() && n < r.bytes.size(); ++n) {
    check::equal(what + " byte " + std::to_string(n) + " address", r.bytes[n].addr, want[n].addr);
    check::equal(what + " byte " + std::to_string(n) + " value", r.bytes[n].value, want[n].value);
  }
}


// Scaler tables for write-back
void write_table(Model& m, const int16_t h[6], const int16_t v[4], int only_phase = -1,
                 const int16_t* v_only = nullptr) {
  for (int p = 0; p < kScalePhases; ++p) {
    for (int t = 0; t < kScaleHTaps; ++t) setup::write(m, MDP_SCOEF_H(MDP_SCALER_WB, p, t), uint32_t(h[t]) & 0x3FF);
    const int16_t* taps = p == only_phase ? v_only : v;
    for (int t = 0; t < kScaleVTaps; ++t) setup::write(m, MDP_SCOEF_V(MDP_SCALER_WB, p, t), uint32_t(taps[t]) & 0x3FF);
  }
}

void expect_row(const std::string& what, const WbResult& r, uint32_t addr, const std::vector<int>& want) {
  for (size_t n = 0; n < want.size(); ++n) {
    uint8_t value = 0;
    const bool written = r.byte_at(addr + uint32_t(n), &value);
    check::equal(what + " byte " + std::to_string(n) + " written", written, 1);
    check::equal(what + " byte " + std::to_string(n), value, want[n]);
  }
}

void commit_wb(Model& m, const std::string& what) {
  setup::write(m, MDP_GO, MDP_GO_WB);
  Verdict v;
  check::equal(what + ": write-back commit", int(m.commit_point(kOwnerWb, 0, &v)), int(Model::Outcome::kCommitted));
  if (!v.good) std::printf("      cause 0x%05x\n", v.reject_cause());
}

}  // namespace

int main() {
  // G0 in memory-to-memory mode, 2 x 2 ARGB8888
  MemoryImage mem(0, 0x40000);
  const uint32_t pixels[4] = {0xFF112110, 0xFF122220, 0xFF132330, 0xFF142483};
  for (int n = 0; n < 4; ++n) mem.write32(0x1000 + 64 * (n / 2) + 4 * (n % 2), pixels[n]);

  Model m;
  setup::Layer g0;
  g0.owner = MDP_OWNER_WB;
  g0.crop_w = 2;
  g0.crop_h = 2;
  g0.win_w = 2;
  g0.win_h = 2;
  setup::layer(m, 0, g0);
  setup::write(m, MDP_WB_CTRL, MDP_WB_CTRL_ENABLE | (MDP_WB_SRC_LAYER(0) << MDP_WB_CTRL_SOURCE_SHIFT));
  setup::write(m, MDP_WB_FORMAT, MDP_FMT_NV12);
  setup::write(m, MDP_WB_BASE0, 0x20000);
  setup::write(m, MDP_WB_BASE1, 0x30000);
  setup::write(m, MDP_WB_PITCH, MDP_PAIR(64, 64));
  setup::write(m, MDP_WB_OUT_SIZE, MDP_PAIR(2, 2));
  setup::write(m, MDP_GO, MDP_GO_WB);
  Verdict v;
  check::equal("write-back commit", int(m.commit_point(kOwnerWb, 0, &v)), int(Model::Outcome::kCommitted));
  check::equal("G0 active owner", m.active_layer(0).owner, MDP_OWNER_WB);
  check::equal("G0 visible window width", m.active_layer(0).vis_w(), 2);

  // NV12: luma bytes and one 2 x 2 chroma average
  m.wb_frame_start();
  check::section("NV12");
  expect_bytes("NV12", m.writeback(mem),
               {{0x20000, 0x21}, {0x20001, 0x22}, {0x20040, 0x23}, {0x20041, 0x24}, {0x30000, 0x39}, {0x30001, 0x12}});

  // UYVY: pair averages per row
  check::section("UYVY");
  setup::write(m, MDP_WB_FORMAT, MDP_FMT_UYVY);
  setup::write(m, MDP_GO, MDP_GO_WB);
  check::equal("write-back commit", int(m.commit_point(kOwnerWb)), int(Model::Outcome::kCommitted));
  expect_bytes("UYVY", m.writeback(mem),
               {{0x20000, 0x18},
                {0x20001, 0x21},
                {0x20002, 0x11},
                {0x20003, 0x22},
                {0x20040, 0x59},
                {0x20041, 0x23},
                {0x20042, 0x13},
                {0x20043, 0x24}});

  // ARGB8888 keeps alpha; a hit layer writes its fill
  check::section("ARGB8888 with fill");
  setup::write(m, MDP_WB_FORMAT, MDP_FMT_ARGB8888);
  setup::write(m, MDP_LAYER_FILL_COLOR(0), MDP_COLOR(0x3FF, 0, 0x155));
  setup::write(m, MDP_GO, MDP_GO_WB);
  m.commit_point(kOwnerWb);
  Hits hits;
  hits.from[0] = 3;
  const WbResult argb = m.writeback(mem, hits);
  expect_bytes("ARGB8888", argb,
               {{0x20000, 0x10},
                {0x20001, 0x21},
                {0x20002, 0x11},
                {0x20003, 0xFF},
                {0x20004, 0x20},
                {0x20005, 0x22},
                {0x20006, 0x12},
                {0x20007, 0xFF},
                {0x20040, 0x30},
                {0x20041, 0x23},
                {0x20042, 0x13},
                {0x20043, 0xFF},
                {0x20044, 0x55},
                {0x20045, 0x00},
                {0x20046, 0xFF},
                {0x20047, 0xFF}});


  // Byte counts of odd widths and bursts split at 128-byte blocks
  check::section("row bytes and bursts");
  check::equal("UYVY row at W 5", wb_row_bytes(kUyvy, 0, 5), 12);
  check::equal("NV12 chroma row at W 5", wb_row_bytes(kNv12, 1, 5), 6);
  check::equal("P010 luma row at W 5", wb_row_bytes(kP010, 0, 5), 10);
  check::equal("P010 chroma row at W 5", wb_row_bytes(kP010, 1, 5), 12);
  check::equal("RGB565 row at W 5", wb_row_bytes(kRgb565, 0, 5), 10);
  {
    // G0 41 x 1 to ARGB8888 at 0x20060: 164 bytes, beats at 0x60, 0x80..0xE0, 0x100
    Model b;
    setup::Layer g;
    g.owner = MDP_OWNER_WB;
    g.crop_w = 41;
    g.crop_h = 1;
    g.win_w = 41;
    g.win_h = 1;
    g.pitch0 = 192;
    g.fetch_budget = 0xFFFFF;
    setup::layer(b, 0, g);
    setup::write(b, MDP_WB_CTRL, MDP_WB_CTRL_ENABLE | (MDP_WB_SRC_LAYER(0) << MDP_WB_CTRL_SOURCE_SHIFT));
    setup::write(b, MDP_WB_FORMAT, MDP_FMT_ARGB8888);
    setup::write(b, MDP_WB_BASE0, 0x20060);
    setup::write(b, MDP_WB_PITCH, MDP_PAIR(192, 0));
    setup::write(b, MDP_WB_OUT_SIZE, MDP_PAIR(41, 1));
    commit_wb(b, "41 wide");
    b.wb_frame_start();
    const WbResult r = b.writeback(mem);
    const auto& bursts = r.plane[0].bursts;
    check::equal("41 wide: bursts", int64_t(bursts.size()), 3);
    if (bursts.size() == 3) {
      check::equal("burst 0 address", bursts[0].addr, 0x20060);
      check::equal("burst 0 beats", bursts[0].beats, 1);
      check::equal("burst 0 strobes", bursts[0].last_strobe, 0xFFFFFFFFu);
      check::equal("burst 1 address", bursts[1].addr, 0x20080);
      check::equal("burst 1 beats", bursts[1].beats, 4);
      check::equal("burst 2 address", bursts[2].addr, 0x20100);
      check::equal("burst 2 beats", bursts[2].beats, 1);
      check::equal("burst 2 last strobes", bursts[2].last_strobe, 0xF);
    }
    check::equal("41 wide: bytes", int64_t(r.bytes.size()), 164);
    check::equal("41 wide: window low", r.plane[0].window_lo, 0x20060);
    check::equal("41 wide: window high", r.plane[0].window_hi, 0x20120);
  }

  // Odd sizes: the last pair repeats the last Y, chroma repeats the last column and row
  check::section("odd sizes");
  {
    // 3 x 3 ARGB8888 with c0 = R 0x10 * (x + 1), c1 = G 0x20 * y + x, c2 = B 0x40 + 0x10 * x
    Model o;
    MemoryImage src(0, 0x40000);
    for (int y = 0; y < 3; ++y) {
      for (int x = 0; x < 3; ++x)
        src.write32(0x1000 + 64 * uint32_t(y) + 4 * uint32_t(x),
                    0xFF000000u | (uint32_t(0x10 * (x + 1)) << 16) | (uint32_t(0x20 * y + x) << 8) |
                        uint32_t(0x40 + 0x10 * x));
    }
    setup::Layer g;
    g.owner = MDP_OWNER_WB;
    g.crop_w = 3;
    g.crop_h = 3;
    g.win_w = 3;
    g.win_h = 3;
    setup::layer(o, 0, g);
    setup::write(o, MDP_WB_CTRL, MDP_WB_CTRL_ENABLE | (MDP_WB_SRC_LAYER(0) << MDP_WB_CTRL_SOURCE_SHIFT));
    setup::write(o, MDP_WB_FORMAT, MDP_FMT_YUY2);
    setup::write(o, MDP_WB_BASE0, 0x20000);
    setup::write(o, MDP_WB_BASE1, 0x30000);
    setup::write(o, MDP_WB_PITCH, MDP_PAIR(64, 64));
    setup::write(o, MDP_WB_OUT_SIZE, MDP_PAIR(3, 3));
    commit_wb(o, "YUY2 3 x 3");
    o.wb_frame_start();
    // Row 1: Y 0x20 0x21 0x22; pair 0 Cb (0x404 + 0x505 + 1) >> 1 = 0x485 -> 0x48, Cr (0x101 + 0x202 + 1) >> 1 -> 0x18;
    // pair 1 Y0 0x22, Y1 repeats 0x22, Cb 0x60, Cr 0x30
    WbResult r = o.writeback(src);
    check::equal("YUY2 bytes", int64_t(r.bytes.size()), 3 * 8);
    expect_row("YUY2 row 1", r, 0x20040, {0x20, 0x48, 0x21, 0x18, 0x22, 0x60, 0x22, 0x30});

    setup::write(o, MDP_WB_FORMAT, MDP_FMT_NV21);
    commit_wb(o, "NV21 3 x 3");
    o.wb_frame_start();
    r = o.writeback(src);
    // Chroma row 1 from luma row 2 alone; sample 1 from column 2 alone: Cr 0x30, Cb 0x60.
    // Chroma row 0, sample 0: Cr (0x101 + 0x202) * 2 + 2 >> 2 = 0x182 -> 0x18, Cb 0x48
    check::equal("NV21 bytes", int64_t(r.bytes.size()), 9 + 2 * 4);
    expect_row("NV21 chroma row 0", r, 0x30000, {0x18, 0x48, 0x30, 0x60});
    expect_row("NV21 chroma row 1", r, 0x30040, {0x18, 0x48, 0x30, 0x60});
    expect_row("NV21 luma row 2", r, 0x20080, {0x40, 0x41, 0x42});

    setup::write(o, MDP_WB_FORMAT, MDP_FMT_P010);
    setup::write(o, MDP_WB_PITCH, MDP_PAIR(64, 64));
    commit_wb(o, "P010 3 x 3");
    o.wb_frame_start();
    r = o.writeback(src);
    // Y 0x41 = 12-bit 0x414 -> 10-bit 0x105 -> 0x4140; Cb of sample 1: 0x606 -> 0x181 -> 0x6040
    check::equal("P010 bytes", int64_t(r.bytes.size()), 3 * 6 + 2 * 8);
    expect_row("P010 luma row 2", r, 0x20080, {0x40, 0x40, 0x40, 0x41, 0x40, 0x42});
    expect_row("P010 chroma row 1", r, 0x30040, {0x40, 0x48, 0x00, 0x18, 0x40, 0x60, 0x00, 0x30});

    setup::write(o, MDP_WB_FORMAT, MDP_FMT_RGB565);
    commit_wb(o, "RGB565 3 x 3");
    o.wb_frame_start();
    r = o.writeback(src);
    // Pixel (2, 1): R 0x30 -> 6, G 0x22 -> 8, B 0x60 -> 12: 0x310C
    check::equal("RGB565 bytes", int64_t(r.bytes.size()), 3 * 6);
    expect_row("RGB565 pixel (2, 1)", r, 0x20044, {0x0C, 0x31});

    // Matrix: swap c0 and c2, add 0x100 to c1 (offsets in 12 bits)
    setup::write(o, MDP_WB_FORMAT, MDP_FMT_ARGB8888);
    setup::write(o, MDP_WB_CTRL,
                 MDP_WB_CTRL_ENABLE | MDP_WB_CTRL_CSC_EN | (MDP_WB_SRC_LAYER(0) << MDP_WB_CTRL_SOURCE_SHIFT));
    setup::write(o, MDP_WB_CSC_C(0), MDP_PAIR(0, 0));
    setup::write(o, MDP_WB_CSC_C(1), MDP_PAIR(0x1000, 0));
    setup::write(o, MDP_WB_CSC_C(2), MDP_PAIR(0x1000, 0));
    setup::write(o, MDP_WB_CSC_C(3), MDP_PAIR(0x1000, 0));
    setup::write(o, MDP_WB_CSC_C(4), 0);
    setup::write(o, MDP_WB_CSC_OFF(2), MDP_PAIR(0x100, 0));
    commit_wb(o, "matrix");
    o.wb_frame_start();
    r = o.writeback(src);
    // Pixel (1, 2): R 0x20, G 0x41, B 0x50 -> B 0x20, G 0x51, R 0x50, A 0xFF
    expect_row("matrix pixel (1, 2)", r, 0x20084, {0x20, 0x51, 0x50, 0xFF});
  }

  // Two coefficient copies and the field-1 vertical start
  check::section("scaler copies and interlaced weave");
  {
    // G0 with FIELD_FETCH over a 2 x 4 surface on an interlaced output of 2 x 2
    // per field: field 0 shows surface rows 0 and 2, field 1 rows 1 and 3
    Model s;
    MemoryImage src(0, 0x40000);
    for (int y = 0; y < 4; ++y) {
      for (int x = 0; x < 2; ++x)
        src.write32(0x1000 + 64 * uint32_t(y) + 4 * uint32_t(x), 0xFF000000u | uint32_t(0x08 + 0x20 * y + 0x80 * x) << 8);
    }
    setup::Timing t;
    t.hact = 2;
    t.htotal = 128;
    t.hsync_start = 4;
    t.hsync_end = 8;
    t.vact = 2;
    t.vtotal0 = 10;
    t.vtotal1 = 11;
    t.vsync_start = 4;
    t.vsync_end = 5;
    t.commit_line = 15;
    t.interlaced = true;
    setup::output(s, 0, t);
    setup::Layer g;
    g.crop_w = 2;
    g.crop_h = 2;
    g.win_w = 2;
    g.win_h = 2;
    g.ctrl_extra = MDP_LAYER_CTRL_FIELD_FETCH;
    setup::layer(s, 0, g);
    setup::write(s, MDP_GO, MDP_GO_OUT(0));
    check::equal("output 0 commit", int(s.commit_point(kOwnerOut0)), int(Model::Outcome::kCommitted));

    // Woven copy: surface row r of field f is row 2r + f, so the source returns
    setup::write(s, MDP_WB_CTRL, MDP_WB_CTRL_ENABLE | (MDP_WB_SRC_BLEND(0) << MDP_WB_CTRL_SOURCE_SHIFT));
    setup::write(s, MDP_WB_FORMAT, MDP_FMT_ARGB8888);
    setup::write(s, MDP_WB_BASE0, 0x20000);
    setup::write(s, MDP_WB_PITCH, MDP_PAIR(32, 0));
    setup::write(s, MDP_WB_OUT_SIZE, MDP_PAIR(2, 2));
    commit_wb(s, "woven");
    s.wb_frame_start();
    WbResult r = s.writeback(src);
    check::equal("woven fields", r.fields, 2);
    check::equal("woven rows", r.plane[0].rows, 4);
    for (int y = 0; y < 4; ++y) {
      expect_row("woven row " + std::to_string(y), r, 0x20000 + 32 * uint32_t(y),
                 {0, 0x08 + 0x20 * y, 0, 0xFF, 0, 0x88 + 0x20 * y, 0, 0xFF});
    }
    check::equal("woven burst 1 row", r.plane[0].bursts.size() > 1 ? r.plane[0].bursts[1].row : -1, 2);

    // NV12: chroma row c of field f is row 2c + f
    setup::write(s, MDP_WB_FORMAT, MDP_FMT_NV12);
    setup::write(s, MDP_WB_BASE1, 0x30000);
    setup::write(s, MDP_WB_PITCH, MDP_PAIR(32, 32));
    commit_wb(s, "woven NV12");
    s.wb_frame_start();
    r = s.writeback(src);
    check::equal("woven NV12 chroma rows", r.plane[1].rows, 2);
    check::equal("woven NV12 bursts", int64_t(r.plane[0].bursts.size() + r.plane[1].bursts.size()), 6);
    check::equal("woven NV12 chroma burst 1 address", r.plane[1].bursts.size() > 1 ? r.plane[1].bursts[1].addr : 0,
                 0x30020);

    // Copy A passes the source row and column, copy B averages columns n and n + 1
    const int16_t h_a[6] = {0, 0, 256, 0, 0, 0};
    const int16_t h_b[6] = {0, 0, 128, 128, 0, 0};
    const int16_t v_a[4] = {0, 256, 0, 0};
    const int16_t v_next[4] = {0, 0, 256, 0};
    write_table(s, h_a, v_a, 32, v_next);
    setup::write(s, MDP_WB_FORMAT, MDP_FMT_ARGB8888);
    setup::write(s, MDP_WB_PITCH, MDP_PAIR(32, 0));
    setup::write(s, MDP_WB_CTRL,
                 MDP_WB_CTRL_ENABLE | MDP_WB_CTRL_SCALE_EN | (MDP_WB_SRC_BLEND(0) << MDP_WB_CTRL_SOURCE_SHIFT));
    setup::write(s, MDP_WB_HSTEP, 0x10000);
    setup::write(s, MDP_WB_VSTEP, 0x20000);
    setup::write(s, MDP_WB_OUT_SIZE, MDP_PAIR(2, 1));
    commit_wb(s, "copy A");
    s.wb_frame_start();
    // Field 0 at 0: source row 0 of the field (surface row 0). Field 1 at
    // 0x20000 / 2 - 0x8000 = 0x8000, phase 32, whose taps take row n + 1 (surface row 3)
    r = s.writeback(src);
    check::equal("copy A rows", r.plane[0].rows, 2);
    expect_row("copy A row 0", r, 0x20000, {0, 0x08, 0, 0xFF, 0, 0x88, 0, 0xFF});
    expect_row("copy A row 1", r, 0x20020, {0, 0x68, 0, 0xFF, 0, 0xE8, 0, 0xFF});

    // Copy B committed: the running frame keeps A until the next frame start
    write_table(s, h_b, v_a);
    commit_wb(s, "copy B");
    r = s.writeback(src);
    expect_row("copy B committed, running frame on A", r, 0x20000, {0, 0x08, 0, 0xFF, 0, 0x88, 0, 0xFF});
    s.wb_frame_start();
    r = s.writeback(src);
    // Column 0: (0x080 + 0x888 + 1) >> 1 = 0x484 -> 0x48. Column 1 clamps to itself
    expect_row("copy B row 0", r, 0x20000, {0, 0x48, 0, 0xFF, 0, 0x88, 0, 0xFF});
    // Field 1 takes phase 32 of copy B, which passes row n (surface row 1):
    // (0x282 + 0xA8A + 1) >> 1 = 0x686 -> 0x68
    expect_row("copy B row 1", r, 0x20020, {0, 0x68, 0, 0xFF, 0, 0xA8, 0, 0xFF});
    // A third commit refills the copy the running frame does not use
    write_table(s, h_a, v_a);
    commit_wb(s, "copy A again");
    r = s.writeback(src);
    expect_row("copy A again, running frame on B", r, 0x20000, {0, 0x48, 0, 0xFF, 0, 0x88, 0, 0xFF});
    check::truth("every scaler entry written", s.unwritten_use().empty());
  }

  // A write-back frame names an unwritten entry of its running copy only
  check::section("unwritten scaler entries");
  {
    Model u;
    setup::layer(u, 0, g0);
    for (int p = 0; p < kScalePhases; ++p) {
      for (int t = 0; t < kScaleHTaps; ++t) setup::write(u, MDP_SCOEF_H(MDP_SCALER_WB, p, t), t == 2 ? 256 : 0);
      for (int t = 0; t < kScaleVTaps; ++t) {
        if (!(p == 0 && t == 3)) setup::write(u, MDP_SCOEF_V(MDP_SCALER_WB, p, t), t == 1 ? 256 : 0);
      }
    }
    setup::write(u, MDP_WB_CTRL,
                 MDP_WB_CTRL_ENABLE | MDP_WB_CTRL_SCALE_EN | (MDP_WB_SRC_LAYER(0) << MDP_WB_CTRL_SOURCE_SHIFT));
    setup::write(u, MDP_WB_FORMAT, MDP_FMT_ARGB8888);
    setup::write(u, MDP_WB_BASE0, 0x20000);
    setup::write(u, MDP_WB_PITCH, MDP_PAIR(32, 0));
    setup::write(u, MDP_WB_OUT_SIZE, MDP_PAIR(2, 2));
    commit_wb(u, "phase 0 vertical tap 3 unwritten");
    u.wb_frame_start();
    Model copy = u;
    copy.writeback(mem);
    check::truth("vertical phase 0 tap 3 named: " + copy.unwritten_use(),
                 copy.unwritten_use() == "write-back scaler vertical phase 0 tap 3");
    setup::write(u, MDP_SCOEF_V(MDP_SCALER_WB, 0, 3), 0);
    commit_wb(u, "every entry written");
    copy = u;
    copy.writeback(mem);
    check::truth("running frame still on the copy without it", !copy.unwritten_use().empty());
    u.wb_frame_start();
    copy = u;
    copy.writeback(mem);
    check::truth("next frame on the full copy", copy.unwritten_use().empty());
  }

  // Written size without scaling when the source output changed size
  check::section("written size");
  {
    Model z;
    MemoryImage src(0, 0x40000);
    setup::Timing t;
    t.hact = 8;
    setup::output(z, 0, t);
    setup::write(z, MDP_OUT_BG_COLOR(0), MDP_COLOR(0x100, 0x200, 0x300));
    setup::write(z, MDP_GO, MDP_GO_OUT(0));
    check::equal("output 0 commit", int(z.commit_point(kOwnerOut0)), int(Model::Outcome::kCommitted));
    setup::write(z, MDP_WB_CTRL, MDP_WB_CTRL_ENABLE | (MDP_WB_SRC_BLEND(0) << MDP_WB_CTRL_SOURCE_SHIFT));
    setup::write(z, MDP_WB_FORMAT, MDP_FMT_RGB565);
    setup::write(z, MDP_WB_BASE0, 0x20000);
    setup::write(z, MDP_WB_PITCH, MDP_PAIR(32, 0));
    setup::write(z, MDP_WB_OUT_SIZE, MDP_PAIR(8, 8));
    commit_wb(z, "8 x 8");
    t.hact = 6;
    t.vact = 10;
    setup::output(z, 0, t);
    setup::write(z, MDP_GO, MDP_GO_OUT(0));
    check::equal("output 0 recommit", int(z.commit_point(kOwnerOut0)), int(Model::Outcome::kCommitted));
    z.wb_frame_start();
    const WbResult r = z.writeback(src);
    // min(8, 6) x min(8, 10); background R 0x400 -> 8, G 0x800 -> 0x20, B 0xC00 -> 0x18
    check::equal("written width", r.width, 6);
    check::equal("written height", r.height, 8);
    check::equal("written bytes", int64_t(r.bytes.size()), 6 * 8 * 2);
    expect_row("row 7", r, 0x200E0, {0x18, 0x44, 0x18, 0x44});
    // A disabled source output writes nothing
    setup::write(z, MDP_OUT_CTRL(0), 0);
    setup::write(z, MDP_GO, MDP_GO_OUT(0));
    z.commit_point(kOwnerOut0);
    check::equal("disabled source writes nothing", z.writeback(src).valid, 0);
  }

  // The source output is judged on its shadow bank while its GO is pending
  check::section("source rule");
  {
    Model q;
    setup::write(q, MDP_WB_CTRL, MDP_WB_CTRL_ENABLE | (MDP_WB_SRC_BLEND(1) << MDP_WB_CTRL_SOURCE_SHIFT));
    setup::write(q, MDP_WB_FORMAT, MDP_FMT_ARGB8888);
    setup::write(q, MDP_WB_PITCH, MDP_PAIR(256, 0));
    setup::write(q, MDP_WB_OUT_SIZE, MDP_PAIR(64, 8));
    setup::rule("output 1 disabled", q.check(kOwnerWb), 0, true);
    setup::output(q, 1, setup::Timing());
    setup::rule("output 1 enabled in its shadow bank only", q.check(kOwnerWb), 0, true);
    setup::write(q, MDP_GO, MDP_GO_OUT(1));
    setup::verdict("output 1 enabled with GO pending", q.check(kOwnerWb), 0, 0);
    check::equal("output 1 commit", int(q.commit_point(kOwnerOut1)), int(Model::Outcome::kCommitted));
    setup::write(q, MDP_OUT_CTRL(1), 0);
    setup::verdict("output 1 active, shadow disabled without GO", q.check(kOwnerWb), 0, 0);
    setup::write(q, MDP_GO, MDP_GO_OUT(1));
    setup::rule("output 1 shadow disabled with GO pending", q.check(kOwnerWb), 0, true);
  }

  // OUT_W, and with scaling the source width, are limited to 3840
  check::section("row limit");
  {
    Model w;
    setup::Timing t;
    t.hact = 3840;
    t.htotal = 4400;
    t.hsync_start = 3900;
    t.hsync_end = 3950;
    t.line_budget = 2000;
    setup::output(w, 1, t);
    setup::write(w, MDP_GO, MDP_GO_OUT(1));
    setup::write(w, MDP_WB_CTRL, MDP_WB_CTRL_ENABLE | (MDP_WB_SRC_BLEND(1) << MDP_WB_CTRL_SOURCE_SHIFT));
    setup::write(w, MDP_WB_FORMAT, MDP_FMT_ARGB8888);
    setup::write(w, MDP_WB_PITCH, MDP_PAIR(16384, 0));
    setup::write(w, MDP_WB_OUT_SIZE, MDP_PAIR(3840, 8));
    setup::verdict("3840 wide, unscaled", w.check(kOwnerWb), 0, 0);
    setup::write(w, MDP_WB_CTRL,
                 MDP_WB_CTRL_ENABLE | MDP_WB_CTRL_SCALE_EN | (MDP_WB_SRC_BLEND(1) << MDP_WB_CTRL_SOURCE_SHIFT));
    setup::verdict("3840 wide from 3840, scaled", w.check(kOwnerWb), 0, 0);
    setup::write(w, MDP_WB_OUT_SIZE, MDP_PAIR(3842, 8));
    setup::verdict("OUT_W 3842 from 3840, scaled", w.check(kOwnerWb), MDP_RULE_SCALE, 0);
    setup::write(w, MDP_WB_OUT_SIZE, MDP_PAIR(1920, 4));
    setup::write(w, MDP_OUT_HTIMING0(1), MDP_PAIR(3842, 4400));
    setup::verdict("1920 wide from a shadow HACT of 3842, scaled", w.check(kOwnerWb), MDP_RULE_SCALE, 0);
    setup::write(w, MDP_WB_CTRL, MDP_WB_CTRL_ENABLE | (MDP_WB_SRC_BLEND(1) << MDP_WB_CTRL_SOURCE_SHIFT));
    setup::write(w, MDP_WB_OUT_SIZE, MDP_PAIR(3842, 8));
    setup::verdict("3842 wide from 3842, unscaled", w.check(kOwnerWb), MDP_RULE_SCALE, 0);
  }

  return check::finish("test_wb");
}
