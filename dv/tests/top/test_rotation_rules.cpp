// Checker rules of rotated layers

#include <algorithm>
#include <cinttypes>
#include <string>
#include <vector>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"
#include "test_rotation_common.h"

using namespace tb;

namespace {

// Fill color of the layers of these tests
constexpr uint32_t kFillColor = MDP_COLOR(900, 100, 500);

int64_t floor_div(int64_t value, int64_t divisor) {
  return value >= 0 ? value / divisor : -((-value + divisor - 1) / divisor);
}

int64_t ceil_div(int64_t value, int64_t divisor) { return (value + divisor - 1) / divisor; }

// Thresholds by the driver rule, urgent over the first two strips
RingSetup ring_of_strips(int base, int size, int64_t strip_bytes) {
  RingSetup ring;
  ring.base = base;
  ring.size = size;
  ring.high = std::min(255, 4 * size);
  ring.low = ring.high;
  ring.urgent = std::min<int>(ring.low, int(ceil_div(2 * strip_bytes, 512)));
  return ring;
}

std::string describe_rotated(const LayerSetup& s) {
  return strf("fmt %d rotation %d%s%s crop %d,%d %dx%d win %d,%d %dx%d step 0x%05x 0x%05x base 0x%08x 0x%08x pitch "
              "%u %u rings %d+%d %d+%d budget %u",
              s.fmt, s.rotation, s.field_fetch ? " field fetch" : "", s.scale_en ? " scaled" : "", s.crop_x, s.crop_y,
              s.crop_w, s.crop_h, s.win_x, s.win_y, s.win_w, s.win_h, s.hstep, s.vstep, s.base0, s.base1, s.pitch0,
              s.pitch1, s.ring[0].base, s.ring[0].size, s.ring[1].base, s.ring[1].size, s.fetch_budget);
}

// Strip walk of one plane
struct Walk {
  bool used = false;
  int e = 0;
  int rows_per_tile = 0;
  int64_t strip_first = 0;
  int64_t strips = 0;
  int64_t tile_first = 0;
  int64_t tiles = 0;
};

// The rotated image, its derived values and the rule figures of a rotated layer
struct Rotated {
  int64_t n_c = 0;
  int64_t vcrop_x = 0, vcrop_y = 0, vcrop_w = 0, vcrop_h = 0;
  bool vis = false;
  int64_t vis_w = 0;
  int64_t src_x = 0, src_y = 0, src_w = 0, src_h = 0;
  Walk walk[2];
  int64_t fetch_bytes = 0;
  int64_t line_work = 0;
};

Rotated rotate(const LayerSetup& s, bool graphics, int hact, int vact) {
  Rotated r;
  bool quarter = s.rotation == MDP_ROT_90;
  r.n_c = s.field_fetch ? 2 * int64_t(s.crop_w) : s.crop_w;
  int64_t c90 = 0, c270 = 0;
  if (quarter) {
    int64_t y_b = int64_t(s.crop_y) + s.crop_h - 1;
    c90 = y_b | 1;
    r.vcrop_x = c90 - y_b;
    r.vcrop_y = s.crop_x % 2;
  } else {
    int64_t x_r = int64_t(s.crop_x) + r.n_c - 1;
    c270 = x_r | 1;
    r.vcrop_x = s.crop_y % 2;
    r.vcrop_y = c270 - x_r;
  }
  r.vcrop_w = s.crop_h;
  r.vcrop_h = s.crop_w;

  // Visible window and source rectangle on the rotated image
  int64_t x0 = std::max<int64_t>(s.win_x, 0);
  int64_t x1 = std::min<int64_t>(int64_t(s.win_x) + s.win_w, hact);
  int64_t y0 = std::max<int64_t>(s.win_y, 0);
  int64_t y1 = std::min<int64_t>(int64_t(s.win_y) + s.win_h, vact);
  if (x0 >= x1 || y0 >= y1) return r;
  int64_t j0 = x0 - s.win_x, j1 = x1 - s.win_x - 1;
  int64_t i0 = y0 - s.win_y, i1 = y1 - s.win_y - 1;
  if (s.scale_en) {
    int64_t a = std::max<int64_t>(0, floor_div(s.hphase + j0 * int64_t(s.hstep), 65536) - 2);
    int64_t b = std::min<int64_t>(r.vcrop_w - 1, floor_div(s.hphase + j1 * int64_t(s.hstep), 65536) + 3);
    int64_t av = std::max<int64_t>(0, floor_div(s.vphase + i0 * int64_t(s.vstep), 65536) - 1);
    int64_t bv = std::min<int64_t>(r.vcrop_h - 1, floor_div(s.vphase + i1 * int64_t(s.vstep), 65536) + 2);
    if (a > b || av > bv) return r;
    r.src_x = r.vcrop_x + a;
    r.src_w = b - a + 1;
    r.src_y = r.vcrop_y + av;
    r.src_h = bv - av + 1;
  } else {
    r.src_x = r.vcrop_x + j0;
    r.src_w = j1 - j0 + 1;
    r.src_y = r.vcrop_y + (s.field_fetch ? 2 * i0 : i0);
    r.src_h = i1 - i0 + 1;
  }
  r.vis = true;
  r.vis_w = x1 - x0;

  // Lines and sample positions of each plane, and their columns and rows
  for (int plane = 0; plane < 2; ++plane) {
    Walk& w = r.walk[plane];
    w.e = element_bytes(s.fmt, plane);
    if (w.e == 0) continue;
    w.used = true;
    w.rows_per_tile = 64 / w.e;
    int64_t l0, l1, k0, k1, f, g, h, e;
    if (plane == 0) {
      l0 = r.src_y;
      l1 = r.src_y + (s.field_fetch ? 2 * r.src_h : r.src_h) - 1;
      k0 = r.src_x;
      k1 = r.src_x + r.src_w - 1;
      f = s.crop_x - r.vcrop_y;
      g = c270;
      h = c90;
      e = s.crop_y - r.vcrop_x;
    } else {
      k0 = r.src_x / 2;
      k1 = std::min((r.src_x + r.src_w) / 2, (r.vcrop_x + r.vcrop_w - 1) / 2);
      l0 = r.src_y / 2;
      l1 = std::min((r.src_y + r.src_h) / 2, (r.vcrop_y + r.vcrop_h - 1) / 2);
      f = s.crop_x / 2;
      g = (c270 - 1) / 2;
      h = (c90 - 1) / 2;
      e = s.crop_y / 2;
    }
    auto column = [&](int64_t line) { return quarter ? line + f : g - line; };
    auto row = [&](int64_t sample) { return quarter ? h - sample : sample + e; };
    w.strip_first = column(l0) / 2;
    w.strips = std::abs(column(l1) / 2 - w.strip_first) + 1;
    w.tile_first = row(k0) / w.rows_per_tile;
    w.tiles = std::abs(row(k1) / w.rows_per_tile - w.tile_first) + 1;
  }

  // Fetch budget and line work figures
  int64_t r0 = s.scale_en ? ceil_div(s.vstep, 65536) : 1;
  int64_t r1 = ceil_div(r0, 2);
  if (s.field_fetch) {
    r.fetch_bytes = 128 * r.walk[0].tiles;
  } else {
    r.fetch_bytes = 64 * (r.walk[0].tiles * r0 + (r.walk[1].used ? r.walk[1].tiles * r1 : 0));
  }
  int64_t pass = r.walk[0].tiles * r.walk[0].rows_per_tile;
  if (graphics) {
    r.line_work = ceil_div(pass, 2);
  } else {
    int group = (s.fmt <= int(MDP_FMT_RGB888) || s.fmt == int(MDP_FMT_ARGB2101010)) ? 4 : 8;
    r.line_work = std::max(ceil_div(pass, group) * r0, ceil_div(r.vis_w, 2));
  }
  return r;
}

// Rules 4 to 8, 12 and 13 of a rotated layer against the output it is shown on
uint32_t rotated_rules(const LayerSetup& s, bool graphics, const OutputSetup& out) {
  uint32_t rules = 0;
  if (s.rotation == int(MDP_ROT_180)) rules |= MDP_RULE_ROTATION;
  bool rotated = s.rotation == int(MDP_ROT_90) || s.rotation == int(MDP_ROT_270);
  if (!rotated) return rules;
  bool rotatable = !(s.fmt == MDP_FMT_RGB888 || s.fmt == MDP_FMT_UYVY || s.fmt == MDP_FMT_YUY2);
  if (!rotatable) rules |= MDP_RULE_ROTATION;

  // A format that cannot be rotated has no strips: rules 6, 7 and 13 hold
  Rotated r = rotate(s, graphics, out.hact, out.vact);
  bool strips = rotatable && r.vis;
  uint32_t base[2] = {s.base0, s.base1};
  uint32_t pitch[2] = {s.pitch0, s.pitch1};
  int64_t x_max[2] = {s.crop_x + r.n_c - 1, (s.crop_x + r.n_c - 1) / 2};
  for (int plane = 0; plane < 2; ++plane) {
    if (plane == 1 && !mdp::format_two_plane(s.fmt)) continue;
    if (int64_t(pitch[plane]) < x_max[plane] / 2 + 1) rules |= MDP_RULE_PITCH;
    if (base[plane] % 128 != 0) rules |= MDP_RULE_ALIGN;
    if (strips && int64_t(s.ring[plane].size) * 2048 < 2 * 128 * r.walk[plane].tiles) rules |= MDP_RULE_STRIPS;
  }
  if (strips && r.fetch_bytes > int64_t(s.fetch_budget)) rules |= MDP_RULE_FETCH_BUDGET;
  if (strips && r.line_work > out.line_budget) rules |= MDP_RULE_LINE_WORK;
  int64_t rows = s.field_fetch ? 2 * int64_t(s.crop_h) : s.crop_h;
  if (s.crop_w < 1 || s.crop_h < 1 || s.win_w < 1 || s.win_h < 1 || s.crop_h > 3840 ||
      int64_t(s.crop_x) + r.n_c > 65535 || int64_t(s.crop_y) + rows > 65535 ||
      int64_t(s.win_x) + s.win_w > 32767 || int64_t(s.win_y) + s.win_h > 32767)
    rules |= MDP_RULE_WINDOW;
  return rules;
}

// Rings of a rotated layer from segment first, each of the given strips
void size_rings(LayerSetup& s, bool graphics, const OutputSetup& out, int first, int strips = 3) {
  Rotated r = rotate(s, graphics, out.hact, out.vact);
  int segment = first;
  for (int plane = 0; plane < 2; ++plane) {
    if (!r.walk[plane].used) continue;
    int64_t strip_bytes = 128 * std::max<int64_t>(1, r.walk[plane].tiles);
    int size = int(std::max<int64_t>(1, ceil_div(strips * strip_bytes, 2048)));
    s.ring[plane] = ring_of_strips(segment, size, strip_bytes);
    segment += size;
  }
}

std::string rule_names(uint32_t cause) {
  static const char* names[14] = {"timing",       "commit line", "format",    "scale",     "pitch",
                                  "alignment",    "fetch budget", "line work", "window",    "ownership",
                                  "rings",        "thresholds",  "rotation",  "strips"};
  std::string text;
  for (int bit = 0; bit < 14; ++bit) {
    if (!(cause & (1u << bit))) continue;
    if (!text.empty()) text += ", ";
    text += names[bit];
  }
  for (int layer = 0; layer < 4; ++layer) {
    if (cause & (1u << (MDP_REJECT_LAYERS_SHIFT + layer))) text += strf(" L%d", layer);
  }
  return text.empty() ? "none" : text;
}

// Output 0 on its own, every layer released
struct Scene {
  Bench& bench;
  OutputSetup out;
  int shown = -1;  // layer of the last program taken

  Scene(Bench& b, int hact, int htotal, int vact, int vtotal) : bench(b) {
    out = test_output(bench, 0, hact, htotal, vact, vtotal, MDP_COLOR(300, 500, 700));
    write_scaler(bench, MDP_SCALER_V0, scaler_lanczos());
    write_scaler(bench, MDP_SCALER_V1, scaler_lanczos());
    bench.program_output(0, out);
    for (int layer = 0; layer < 4; ++layer) bench.program_layer(layer, LayerSetup());
    bench.bring_up(MDP_GO_OUT(0));
    bench.run_frames(0, 1);
  }

  // An output already brought up
  Scene(Bench& b, const OutputSetup& running) : bench(b), out(running) {}

  // A new line budget, committed with the next program
  void line_budget(int cycles) {
    out.line_budget = cycles;
    bench.program_output(0, out);
  }

  // The layer under test alone in output 0's set
  void program(int layer, const LayerSetup& setup) {
    for (int other = 0; other < 4; ++other) {
      if (other != layer) bench.program_layer(other, LayerSetup());
    }
    bench.program_layer(layer, setup);
  }

  // The model's verdict and figures against the rule text, before GO
  void compare_model(int layer, const LayerSetup& setup, uint32_t want, const char* what) {
    bench.flush();
    mdp::Verdict verdict = bench.model().check(0);
    if (verdict.reject_cause() != want)
      log().error("%s: the model's verdict gives 0x%05x (%s), the rules 0x%05x (%s)", what, verdict.reject_cause(),
                  rule_names(verdict.reject_cause()).c_str(), want, rule_names(want).c_str());
    Rotated r = rotate(setup, layer < 2, out.hact, out.vact);
    bool rotatable = !(rotated_rules(setup, layer < 2, out) & MDP_RULE_ROTATION);
    if (!r.vis || !rotatable || setup.rotation == 0) return;
    if (verdict.fetch_bytes[layer] != r.fetch_bytes || verdict.line_work[layer] != r.line_work)
      log().error("%s: the model charges %" PRId64 " bytes and %" PRId64 " cycles per line, the rules %" PRId64
                  " and %" PRId64,
                  what, verdict.fetch_bytes[layer], verdict.line_work[layer], r.fetch_bytes, r.line_work);
  }

  // A program outside a rule, rejected with exactly these bits
  void rejected(int layer, const LayerSetup& setup, uint32_t rules, const char* what) {
    uint32_t computed = rotated_rules(setup, layer < 2, out);
    if (computed != rules)
      log().error("%s: the case breaks %s by the rule text, not %s", what, rule_names(computed).c_str(),
                  rule_names(rules).c_str());
    uint32_t want = rules | (1u << (MDP_REJECT_LAYERS_SHIFT + layer));
    program(layer, setup);
    compare_model(layer, setup, want, what);
    uint32_t cause = commit_for_verdict(bench, 0);
    log().info("%s: %s, REJECT_CAUSE0 0x%05x (%s)", what,
               bench.last_outcome(0) == mdp::Model::Outcome::kRejected ? "rejected" : "taken", cause,
               rule_names(cause).c_str());
    if (cause != want)
      log().error("%s: REJECT_CAUSE0 reads 0x%05x (%s), expected 0x%05x (%s)", what, cause, rule_names(cause).c_str(),
                  want, rule_names(want).c_str());
    bench.run_frames(0, 1);
  }

  // One step inside the rule: committed and shown
  void taken(int layer, const LayerSetup& setup, const char* what, int frames = 2) {
    uint32_t computed = rotated_rules(setup, layer < 2, out);
    if (computed != 0) log().error("%s: the case breaks %s by the rule text", what, rule_names(computed).c_str());
    program(layer, setup);
    compare_model(layer, setup, 0, what);
    commit_output(bench, 0);
    log().info("%s: %s", what, bench.last_outcome(0) == mdp::Model::Outcome::kCommitted ? "committed" : "not committed");
    if (bench.last_outcome(0) != mdp::Model::Outcome::kCommitted) {
      uint32_t cause = bench.read(MDP_REJECT_CAUSE(0));
      log().error("%s: not committed, REJECT_CAUSE0 0x%05x (%s)", what, cause, rule_names(cause).c_str());
      return;
    }
    shown = layer;
    bench.run_frames(0, frames);
  }
};

}  // namespace

// Rule 13: each ring of a rotated layer holds two strips; exactly two strips
// commit and one segment less is rejected, for a graphics plane, a luma plane
// and a chroma plane
TOP_TEST(rot_rule_strips) {
  Bench bench(args.options());
  Scene scene(bench, 640, 800, 12, 20);

  // G0 ARGB8888 at 90 degrees, 256 rows in 16 tiles
  TiledSurface argb = tiled_surface(bench, MDP_FMT_ARGB8888, 16, 256);
  LayerSetup g0 = rotated_layer(MDP_OWNER_OUT0, argb, MDP_ROT_90, 2, 0, 12, 256, 20, 0, kFillColor);
  g0.ring[0] = ring_of_strips(0, 2, 16 * 128);
  log().info("G0: %s", describe_rotated(g0).c_str());
  LayerSetup short_g0 = g0;
  short_g0.ring[0] = ring_of_strips(0, 1, 16 * 128);
  scene.rejected(0, short_g0, MDP_RULE_STRIPS, "G0 ring of one segment for strips of 2 KB");
  scene.taken(0, g0, "G0 ring of two segments for strips of 2 KB");

  // V0 NV12 at 270 degrees, 1,024 luma rows halved into a window of 512
  TiledSurface nv12 = tiled_surface(bench, MDP_FMT_NV12, 16, 1024);
  LayerSetup v0 = rotated_layer(MDP_OWNER_OUT0, nv12, MDP_ROT_270, 2, 0, 12, 1024, 40, 0, kFillColor);
  v0.scale_en = true;
  v0.win_w = 512;
  v0.win_h = 12;
  v0.hstep = 0x20000;
  v0.vstep = 0x10000;
  v0.ring[0] = ring_of_strips(24, 2, 16 * 128);
  v0.ring[1] = ring_of_strips(26, 2, 16 * 128);
  log().info("V0: %s", describe_rotated(v0).c_str());
  Rotated r = rotate(v0, false, scene.out.hact, scene.out.vact);
  log().info("V0 strips: luma %" PRId64 " tiles, chroma %" PRId64 " tiles", r.walk[0].tiles, r.walk[1].tiles);
  if (r.walk[0].tiles != 16 || r.walk[1].tiles != 16) log().error("V0 does not span 16 tiles in each plane");
  for (int plane = 0; plane < 2; ++plane) {
    LayerSetup short_v0 = v0;
    short_v0.ring[plane] = ring_of_strips(short_v0.ring[plane].base, 1, 16 * 128);
    scene.rejected(2, short_v0, MDP_RULE_STRIPS, plane ? "V0 chroma ring of one segment" : "V0 luma ring of one segment");
  }
  scene.taken(2, v0, "V0 rings of two segments each");
  return finish_without_underflow(bench, args.name, "rule 13");
}

// Rule 5: the base of each plane of a rotated layer on the 128-byte grid, and
// no alignment of its pitch, which counts tiles
TOP_TEST(rot_rule_alignment) {
  Bench bench(args.options());
  Scene scene(bench, 320, 480, 12, 20);

  TiledSurface argb = tiled_surface(bench, MDP_FMT_ARGB8888, 24, 96);
  LayerSetup g0 = rotated_layer(MDP_OWNER_OUT0, argb, MDP_ROT_270, 1, 3, 11, 90, 7, 0, kFillColor);
  g0.ring[0] = ring_of_strips(0, 4, 6 * 128);
  TiledSurface nv12 = tiled_surface(bench, MDP_FMT_NV12, 40, 200);
  LayerSetup v0 = rotated_layer(MDP_OWNER_OUT0, nv12, MDP_ROT_90, 3, 1, 9, 191, 100, 2, kFillColor);
  v0.ring[0] = ring_of_strips(24, 2, 4 * 128);
  v0.ring[1] = ring_of_strips(26, 2, 4 * 128);
  log().info("G0: %s", describe_rotated(g0).c_str());
  log().info("V0: %s", describe_rotated(v0).c_str());

  // Each base off the grid by 64 bytes, then moved by a whole tile
  struct Move {
    int layer;
    int plane;
  };
  const Move moves[] = {{0, 0}, {2, 0}, {2, 1}};
  for (const Move& move : moves) {
    const char* name = move.layer == 0 ? "G0" : "V0";
    for (uint32_t step : {64u, 128u}) {
      LayerSetup s = move.layer == 0 ? g0 : v0;
      (move.plane ? s.base1 : s.base0) += step;
      std::string what = strf("%s BASE%d + %u", name, move.plane, step);
      if (step % 128 != 0) {
        scene.rejected(move.layer, s, MDP_RULE_ALIGN, what.c_str());
      } else {
        scene.taken(move.layer, s, what.c_str(), 1);
      }
    }
  }

  // A pitch counts tiles, so an odd count and one that is no multiple of 32 commit
  for (const Move& move : moves) {
    for (uint32_t extra : {1u, 5u}) {
      LayerSetup s = move.layer == 0 ? g0 : v0;
      uint32_t& pitch = move.plane ? s.pitch1 : s.pitch0;
      pitch += extra;
      std::string what = strf("%s PITCH%d of %u tiles", move.layer == 0 ? "G0" : "V0", move.plane, pitch);
      scene.taken(move.layer, s, what.c_str(), 1);
    }
  }
  return finish_without_underflow(bench, args.name, "rule 5");
}

// Rule 12: RGB888, UYVY and YUY2 cannot be rotated, and ROTATION 2 is rejected
TOP_TEST(rot_rule_rotation) {
  Bench bench(args.options());
  Scene scene(bench, 320, 480, 12, 20);

  // Square crops on surfaces that fit any element size, so that only rule 12 can fail
  struct Case {
    int layer;
    int fmt;
    int rotation;
    int inside_fmt;
  };
  const Case cases[] = {{0, MDP_FMT_RGB888, MDP_ROT_90, MDP_FMT_ARGB8888},
                        {1, MDP_FMT_RGB888, MDP_ROT_270, MDP_FMT_RGB565},
                        {2, MDP_FMT_UYVY, MDP_ROT_270, MDP_FMT_RGB565},
                        {3, MDP_FMT_UYVY, MDP_ROT_90, MDP_FMT_NV21},
                        {2, MDP_FMT_YUY2, MDP_ROT_90, MDP_FMT_NV12},
                        {3, MDP_FMT_YUY2, MDP_ROT_270, MDP_FMT_ARGB1555}};
  for (const Case& c : cases) {
    TiledSurface surface = tiled_surface(bench, MDP_FMT_ARGB8888, 32, 64);
    TiledSurface chroma = tiled_surface(bench, MDP_FMT_NV12, 32, 64);
    LayerSetup s = rotated_layer(MDP_OWNER_OUT0, surface, c.rotation, 3, 5, 12, 12, 30, 0, kFillColor);
    s.fmt = c.fmt;
    s.ring[0] = ring_of_strips(c.layer * 12, 4, 4 * 128);
    std::string what = strf("%s%d format %d at %s", c.layer < 2 ? "G" : "V", c.layer % 2, c.fmt,
                            c.rotation == int(MDP_ROT_90) ? "90 degrees" : "270 degrees");
    scene.rejected(c.layer, s, MDP_RULE_ROTATION, what.c_str());
    s.fmt = c.inside_fmt;
    if (mdp::format_two_plane(c.inside_fmt)) {
      s.base1 = chroma.base[1];
      s.pitch1 = chroma.pitch[1];
      s.ring[1] = ring_of_strips(c.layer * 12 + 4, 4, 4 * 128);
    }
    what = strf("%s%d format %d at %s", c.layer < 2 ? "G" : "V", c.layer % 2, c.inside_fmt,
                c.rotation == int(MDP_ROT_90) ? "90 degrees" : "270 degrees");
    scene.taken(c.layer, s, what.c_str(), 1);
  }

  // ROTATION 2 on a square crop of a linear surface, checked as unrotated
  for (int layer : {0, 2}) {
    LayerSetup s = noise_graphics_layer(bench, MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 192, 12, ring_of(layer * 12, 4));
    s.crop_w = 12;
    s.win_w = 12;
    s.win_x = 40;
    s.rotation = int(MDP_ROT_180);
    std::string what = strf("%s ROTATION 2 on a linear surface", layer ? "V0" : "G0");
    scene.rejected(layer, s, MDP_RULE_ROTATION, what.c_str());
    s.rotation = int(MDP_ROT_NONE);
    what = strf("%s ROTATION 0 on a linear surface", layer ? "V0" : "G0");
    scene.taken(layer, s, what.c_str(), 1);
  }
  return finish_without_underflow(bench, args.name, "rule 12");
}

// Rule 4: the pitch of each plane holds the tiles up to the crop's last column
TOP_TEST(rot_rule_pitch) {
  Bench bench(args.options());
  Scene scene(bench, 320, 480, 12, 20);

  struct Case {
    int layer;
    int fmt;
    int rotation;
    bool field_fetch;
    int crop_x, crop_w;
    int plane;
    int64_t tiles;  // tiles of the plane's row up to the crop's last column
  };
  const Case cases[] = {{0, MDP_FMT_ARGB8888, MDP_ROT_90, false, 3, 10, 0, 7},
                        {0, MDP_FMT_ARGB8888, MDP_ROT_270, false, 4, 9, 0, 7},
                        {1, MDP_FMT_RGB565, MDP_ROT_270, true, 2, 5, 0, 6},
                        {1, MDP_FMT_INDEX8, MDP_ROT_90, true, 3, 4, 0, 6},
                        {2, MDP_FMT_NV12, MDP_ROT_90, false, 5, 9, 0, 7},
                        {2, MDP_FMT_NV12, MDP_ROT_90, false, 5, 9, 1, 4},
                        {3, MDP_FMT_P010, MDP_ROT_270, false, 6, 11, 0, 9},
                        {3, MDP_FMT_P010, MDP_ROT_270, false, 6, 11, 1, 5}};
  std::vector<uint32_t> clut = random_clut(bench.rng);
  bench.write_clut(1, clut);
  for (const Case& c : cases) {
    TiledSurface surface = tiled_surface(bench, c.fmt, 24, 48);
    LayerSetup s = rotated_layer(MDP_OWNER_OUT0, surface, c.rotation, c.crop_x, 2, c.crop_w, 40, 10, 0, kFillColor);
    s.field_fetch = c.field_fetch;
    s.ring[0] = ring_of_strips(c.layer * 12, 3, 3 * 128);
    if (mdp::format_two_plane(c.fmt)) s.ring[1] = ring_of_strips(c.layer * 12 + 4, 3, 3 * 128);
    int64_t x_max = c.crop_x + (c.field_fetch ? 2 * c.crop_w : c.crop_w) - 1;
    if (c.plane == 1) x_max /= 2;
    if (x_max / 2 + 1 != c.tiles) log().error("case table: %" PRId64 " tiles, the rule gives %" PRId64, c.tiles, x_max / 2 + 1);
    uint32_t& pitch = c.plane ? s.pitch1 : s.pitch0;
    std::string name = strf("%s%d format %d%s at %s, crop x %d w %d", c.layer < 2 ? "G" : "V", c.layer % 2, c.fmt,
                            c.field_fetch ? " field fetch" : "",
                            c.rotation == int(MDP_ROT_90) ? "90 degrees" : "270 degrees", c.crop_x, c.crop_w);
    pitch = uint32_t(c.tiles - 1);
    std::string what = strf("%s, PITCH%d of %u tiles, one short", name.c_str(), c.plane, pitch);
    scene.rejected(c.layer, s, MDP_RULE_PITCH, what.c_str());
    pitch = uint32_t(c.tiles);
    what = strf("%s, PITCH%d of %u tiles", name.c_str(), c.plane, pitch);
    scene.taken(c.layer, s, what.c_str(), 1);
  }
  return finish_without_underflow(bench, args.name, "rule 4");
}

// Rule 8: a rotated layer bounds CROP_H by 3840 in place of CROP_W, and
// CROP_Y + CROP_H, or CROP_Y + 2 x CROP_H with FIELD_FETCH, by 65535
TOP_TEST(rot_rule_window) {
  Bench bench(args.options());
  Scene scene(bench, 640, 800, 12, 20);

  // CROP_H 3841 and 3840 at 90 degrees, the window as wide as the crop is tall
  TiledSurface tall = tiled_surface(bench, MDP_FMT_ARGB8888, 10, 3841);
  LayerSetup g0 = rotated_layer(MDP_OWNER_OUT0, tall, MDP_ROT_90, 1, 0, 8, 3841, 0, 0, kFillColor);
  size_rings(g0, true, scene.out, 0);
  log().info("G0: %s", describe_rotated(g0).c_str());
  scene.rejected(0, g0, MDP_RULE_WINDOW, "G0 CROP_H 3841");
  g0.crop_h = 3840;
  g0.win_w = 3840;
  scene.taken(0, g0, "G0 CROP_H 3840");

  // The same at 270 degrees on V1, ending at the screen's right edge
  TiledSurface tall565 = tiled_surface(bench, MDP_FMT_RGB565, 12, 3845);
  LayerSetup v1 = rotated_layer(MDP_OWNER_OUT0, tall565, MDP_ROT_270, 3, 4, 7, 3841, 640 - 3841, 2, kFillColor);
  size_rings(v1, false, scene.out, 36);
  scene.rejected(3, v1, MDP_RULE_WINDOW, "V1 CROP_H 3841 at 270 degrees");
  v1.crop_h = 3840;
  v1.win_w = 3840;
  v1.win_x = 640 - 3840;
  scene.taken(3, v1, "V1 CROP_H 3840 at 270 degrees");

  // CROP_Y + CROP_H one past 65535 and at it
  TiledSurface deep = tiled_surface(bench, MDP_FMT_ARGB8888, 10, 65536);
  LayerSetup low = rotated_layer(MDP_OWNER_OUT0, deep, MDP_ROT_270, 2, 65535 - 600, 6, 601, 20, 3, kFillColor);
  size_rings(low, true, scene.out, 0);
  scene.rejected(0, low, MDP_RULE_WINDOW, "G0 CROP_Y + CROP_H 65536");
  low.crop_h = 600;
  low.win_w = 600;
  scene.taken(0, low, "G0 CROP_Y + CROP_H 65535");

  // CROP_Y + 2 x CROP_H with FIELD_FETCH, one past 65535 and at it
  LayerSetup fielded = rotated_layer(MDP_OWNER_OUT0, deep, MDP_ROT_90, 2, 65535 - 1200 + 1, 3, 600, 30, 2, kFillColor);
  fielded.field_fetch = true;
  size_rings(fielded, true, scene.out, 0);
  scene.rejected(0, fielded, MDP_RULE_WINDOW, "G0 by field, CROP_Y + 2 x CROP_H 65536");
  fielded.crop_y -= 1;
  scene.taken(0, fielded, "G0 by field, CROP_Y + 2 x CROP_H 65535");
  return finish_without_underflow(bench, args.name, "rule 8");
}

// Rule 6: a rotated layer is charged half a strip per line read, or a strip
// per line with FIELD_FETCH; the budget at the charge commits, one byte less
// is rejected
TOP_TEST(rot_rule_fetch_budget) {
  Bench bench(args.options());
  Scene scene(bench, 640, 800, 12, 20);

  struct Case {
    int layer;
    LayerSetup setup;
    const char* what;
  };
  std::vector<Case> cases;

  // G0 ARGB8888 at 270 degrees with an odd crop
  TiledSurface argb = tiled_surface(bench, MDP_FMT_ARGB8888, 12, 310);
  LayerSetup g0 = rotated_layer(MDP_OWNER_OUT0, argb, MDP_ROT_270, 3, 5, 7, 300, 17, 2, kFillColor);
  cases.push_back({0, g0, "G0 ARGB8888 at 270 degrees"});

  // G1 RGB565 fetched by field at 90 degrees
  TiledSurface rgb565 = tiled_surface(bench, MDP_FMT_RGB565, 16, 210);
  LayerSetup g1 = rotated_layer(MDP_OWNER_OUT0, rgb565, MDP_ROT_90, 1, 3, 6, 200, 100, 1, kFillColor);
  g1.field_fetch = true;
  cases.push_back({1, g1, "G1 RGB565 by field at 90 degrees"});

  // V0 NV12 at 90 degrees scaled over two lines a step, chroma over one
  TiledSurface nv12 = tiled_surface(bench, MDP_FMT_NV12, 28, 340);
  LayerSetup v0 = rotated_layer(MDP_OWNER_OUT0, nv12, MDP_ROT_90, 1, 3, 21, 333, 30, 0, kFillColor);
  v0.scale_en = true;
  v0.win_w = 200;
  v0.win_h = 12;
  v0.hstep = 0x1AA3D;
  v0.vstep = 0x18000;
  cases.push_back({2, v0, "V0 NV12 at 90 degrees, VSTEP 1.5"});

  // V1 P010 at 270 degrees, unscaled and partly off the left edge
  TiledSurface p010 = tiled_surface(bench, MDP_FMT_P010, 20, 170);
  LayerSetup v1 = rotated_layer(MDP_OWNER_OUT0, p010, MDP_ROT_270, 5, 1, 9, 161, -40, 1, kFillColor);
  cases.push_back({3, v1, "V1 P010 at 270 degrees"});

  for (Case& c : cases) {
    size_rings(c.setup, c.layer < 2, scene.out, c.layer * 12);
    Rotated r = rotate(c.setup, c.layer < 2, scene.out.hact, scene.out.vact);
    log().info("%s: %s, %" PRId64 " and %" PRId64 " tiles a strip, %" PRId64 " bytes per line", c.what,
               describe_rotated(c.setup).c_str(), r.walk[0].tiles, r.walk[1].tiles, r.fetch_bytes);
    c.setup.fetch_budget = uint32_t(r.fetch_bytes - 1);
    scene.rejected(c.layer, c.setup, MDP_RULE_FETCH_BUDGET, strf("%s, budget one byte short", c.what).c_str());
    c.setup.fetch_budget = uint32_t(r.fetch_bytes);
    scene.taken(c.layer, c.setup, strf("%s, budget exact", c.what).c_str());
  }
  return finish_without_underflow(bench, args.name, "rule 6");
}

// Rule 6 at full width: ARGB8888 from 3,840 surface rows rotated 90 degrees
// with CROP_X 1 onto a 3840-wide line is charged 15,360 bytes per line, the
// one-pass edge strips included
TOP_TEST(rot_rule_fetch_budget_full) {
  BenchOptions opt = args.options();
  Bench bench(opt);
  OutputSetup out = timing_4k(4, 8, 4, opt.core_period_ps, opt.port_period_ps[0]);
  out.bg_color = MDP_COLOR(100, 200, 300);
  out.underflow_color = MDP_COLOR(1023, 0, 1023);
  bench.program_output(0, out);
  bench.bring_up(MDP_GO_OUT(0));

  Scene scene(bench, out);
  TiledSurface argb = tiled_surface(bench, MDP_FMT_ARGB8888, 8, 3840);
  LayerSetup g0 = rotated_layer(MDP_OWNER_OUT0, argb, MDP_ROT_90, 1, 0, 4, 3840, 0, 0, kFillColor);
  g0.ring[0] = ring_of_strips(0, 30, 240 * 128);
  Rotated r = rotate(g0, true, out.hact, out.vact);
  log().info("G0: %s, %" PRId64 " strips of %" PRId64 " tiles, %" PRId64 " bytes per line, %" PRId64
             " cycles of line work",
             describe_rotated(g0).c_str(), r.walk[0].strips, r.walk[0].tiles, r.fetch_bytes, r.line_work);
  if (r.fetch_bytes != 15360) log().error("the rule text charges %" PRId64 " bytes, not 15,360", r.fetch_bytes);
  g0.fetch_budget = 15359;
  scene.rejected(0, g0, MDP_RULE_FETCH_BUDGET, "full-width G0, budget 15,359");
  g0.fetch_budget = 15360;
  scene.taken(0, g0, "full-width G0, budget 15,360", int(args.get("frames", 2)));
  return finish_without_underflow(bench, args.name, "rule 6 at full width");
}

// Rule 7: a pass of a rotated layer reads the tiles x T pixels of a strip,
// against LINE_BUDGET at its value and one cycle less
TOP_TEST(rot_rule_line_work) {
  Bench bench(args.options());
  Scene scene(bench, 640, 800, 12, 20);

  // G0 at 270 degrees: 640 samples from surface row 5 span 41 tiles
  TiledSurface argb = tiled_surface(bench, MDP_FMT_ARGB8888, 12, 650);
  LayerSetup g0 = rotated_layer(MDP_OWNER_OUT0, argb, MDP_ROT_270, 1, 5, 8, 640, 0, 0, kFillColor);
  size_rings(g0, true, scene.out, 0);

  // V1 at 90 degrees: a quarter in each direction, four passes per line
  TiledSurface wide = tiled_surface(bench, MDP_FMT_ARGB8888, 20, 410);
  LayerSetup v1 = rotated_layer(MDP_OWNER_OUT0, wide, MDP_ROT_90, 2, 0, 16, 410, 300, 0, kFillColor);
  v1.scale_en = true;
  v1.win_w = 100;
  v1.win_h = 3;
  v1.hstep = 0x40000;
  v1.vstep = 0x40000;
  size_rings(v1, false, scene.out, 36, 4);

  struct Case {
    int layer;
    LayerSetup setup;
    const char* what;
  };
  const Case cases[] = {{0, g0, "G0 ARGB8888 at 270 degrees"}, {3, v1, "V1 ARGB8888 at 90 degrees, 1/4 each way"}};
  int line = line_budget_for(scene.out.htotal, bench.opt.core_period_ps, bench.opt.port_period_ps[0]);
  for (const Case& c : cases) {
    Rotated r = rotate(c.setup, c.layer < 2, scene.out.hact, scene.out.vact);
    log().info("%s: %s, %" PRId64 " tiles a pass, %" PRId64 " cycles of line work", c.what,
               describe_rotated(c.setup).c_str(), r.walk[0].tiles, r.line_work);
    if (r.line_work <= scene.out.hact / 2 || r.line_work > line)
      log().error("%s: line work %" PRId64 " does not lie between HACT/2 and the line", c.what, r.line_work);
    scene.line_budget(int(r.line_work - 1));
    scene.rejected(c.layer, c.setup, MDP_RULE_LINE_WORK, strf("%s, LINE_BUDGET one short", c.what).c_str());
    scene.line_budget(int(r.line_work));
    scene.taken(c.layer, c.setup, strf("%s, LINE_BUDGET at the work", c.what).c_str());
  }
  return finish_without_underflow(bench, args.name, "rule 7");
}
