// Video layers at the top level

#include <cinttypes>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"

using namespace tb;

namespace {

// Derived source rectangle and phases by the formulas of the specification
struct Derived {
  bool vis = false;
  int64_t src_x = 0, src_y = 0, src_w = 0, src_h = 0, hphase = 0, vphase = 0;
};

int64_t floor16(int64_t value) { return value >= 0 ? value >> 16 : -((-value + 0xFFFF) >> 16); }

Derived derive(const LayerSetup& s, int hact, int vact) {
  Derived d;
  int64_t x0 = std::max<int64_t>(s.win_x, 0);
  int64_t x1 = std::min<int64_t>(int64_t(s.win_x) + s.win_w, hact);
  int64_t y0 = std::max<int64_t>(s.win_y, 0);
  int64_t y1 = std::min<int64_t>(int64_t(s.win_y) + s.win_h, vact);
  if (x0 >= x1 || y0 >= y1) return d;
  int64_t j0 = x0 - s.win_x, j1 = x1 - s.win_x - 1;
  int64_t i0 = y0 - s.win_y, i1 = y1 - s.win_y - 1;
  if (!s.scale_en) {
    d.vis = true;
    d.src_x = s.crop_x + j0;
    d.src_w = j1 - j0 + 1;
    d.src_y = s.crop_y + i0;
    d.src_h = i1 - i0 + 1;
    return d;
  }
  int64_t p0 = s.hphase + j0 * int64_t(s.hstep);
  int64_t p1 = s.hphase + j1 * int64_t(s.hstep);
  int64_t a = std::max<int64_t>(0, floor16(p0) - 2);
  int64_t b = std::min<int64_t>(s.crop_w - 1, floor16(p1) + 3);
  int64_t q0 = s.vphase + i0 * int64_t(s.vstep);
  int64_t q1 = s.vphase + i1 * int64_t(s.vstep);
  int64_t av = std::max<int64_t>(0, floor16(q0) - 1);
  int64_t bv = std::min<int64_t>(s.crop_h - 1, floor16(q1) + 2);
  if (a > b || av > bv) return d;
  d.vis = true;
  d.src_x = s.crop_x + a;
  d.src_w = b - a + 1;
  d.hphase = p0 - a * 65536;
  d.src_y = s.crop_y + av;
  d.src_h = bv - av + 1;
  d.vphase = q0 - av * 65536;
  return d;
}

// The model's derived values of an active layer against the formulas
void check_derived(Bench& bench, int layer, const LayerSetup& s, int hact, int vact) {
  Derived want = derive(s, hact, vact);
  const mdp::LayerCfg& got = bench.model().active_layer(layer);
  log().info("V%d derived: src %" PRId64 ",%" PRId64 " %" PRId64 "x%" PRId64 " phases 0x%" PRIx64 " 0x%" PRIx64
             " (window %d,%d %dx%d)",
             layer - 2, got.src_x, got.src_y, got.src_w, got.src_h, uint64_t(got.src_hphase), uint64_t(got.src_vphase),
             s.win_x, s.win_y, s.win_w, s.win_h);
  if (got.vis != want.vis || (want.vis && (got.src_x != want.src_x || got.src_y != want.src_y ||
                                           got.src_w != want.src_w || got.src_h != want.src_h ||
                                           got.src_hphase != want.hphase || got.src_vphase != want.vphase))) {
    log().error("V%d: the model derives src %" PRId64 ",%" PRId64 " %" PRId64 "x%" PRId64 " phases %" PRId64
                " %" PRId64 ", the formulas give %" PRId64 ",%" PRId64 " %" PRId64 "x%" PRId64 " phases %" PRId64
                " %" PRId64,
                layer - 2, got.src_x, got.src_y, got.src_w, got.src_h, got.src_hphase, got.src_vphase, want.src_x,
                want.src_y, want.src_w, want.src_h, want.hphase, want.vphase);
  }
}

}  // namespace

// Use case 1 with the video layers: port 0 at 3840 wide with two full-width
// ARGB8888 layers and NV12 upscaled 2x on V0, port 1 at 1920 wide with YUY2
// scaled from 1440 on V1, under the use-case-1 memory with its stalls
TOP_TEST(uc1_video) {
  BenchOptions opt = args.options();
  opt.port_period_ps = {{3367, uint64_t(args.get("port1_ps", 13468))}};
  opt.stall_every_lines = 8;
  opt.stall_ns = args.get_double("stall_ns", 4000.0);
  int vact = int(args.get("vact", 16));
  OutputSetup out0 = timing_4k(vact, 8, 4, opt.core_period_ps, opt.port_period_ps[0]);
  OutputSetup out1 = timing_1080(vact, 8, 4, opt.core_period_ps, opt.port_period_ps[1]);
  opt.stall_line = out0.commit_line;
  Bench bench(opt);
  use_case1_memory(bench, args.get_double("gbps", 9.0));
  out0.bg_color = MDP_COLOR(64, 128, 192);
  out0.underflow_color = MDP_COLOR(1023, 0, 1023);
  out1.bg_color = MDP_COLOR(900, 500, 100);
  out1.underflow_color = MDP_COLOR(0, 1023, 1023);
  out1.dither = MDP_DITHER_8;

  // Two full-width graphics layers on port 0
  LayerSetup g0 = noise_graphics_layer(bench, MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 3840, vact, ring_of(0, 12));
  LayerSetup g1 = noise_graphics_layer(bench, MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 3840, vact, ring_of(12, 12));
  g1.zorder = 1;
  g1.alpha_mode = MDP_ALPHA_PIXEL;

  // NV12 960 wide upscaled 2x on top of them
  VideoSurface nv12 = video_surface(bench, MDP_FMT_NV12, 1000, vact / 2 + 4, Pattern::kSmooth);
  LayerSetup v0 = video_layer(MDP_OWNER_OUT0, nv12, 20, 1, 960, vact / 2, 1000, 0, 1920, vact, ring_of(24, 6),
                              ring_of(30, 4));
  v0.zorder = 2;
  v0.alpha_mode = MDP_ALPHA_COMBINED;
  v0.global_alpha = 0xE0;
  v0.chroma_interp = true;
  v0.csc_en = true;
  v0.csc = csc_bt709_limited(8);

  // YUY2 1440 wide scaled to the whole 1920 of port 1
  VideoSurface yuy2 = video_surface(bench, MDP_FMT_YUY2, 1440, vact, Pattern::kNoise);
  LayerSetup v1 = video_layer(MDP_OWNER_OUT1, yuy2, 0, 0, 1440, vact, 0, 0, 1920, vact, ring_of(34, 8));
  v1.csc_en = true;
  v1.csc = csc_bt709_limited(8);
  v1.range_map = 1u | (5u << 1) | (1u << 4) | (6u << 5);

  bench.write(MDP_QOS, 0x00000F82);
  write_scaler(bench, MDP_SCALER_V0, scaler_lanczos());
  write_scaler(bench, MDP_SCALER_V1, scaler_lanczos());
  bench.program_output(0, out0);
  bench.program_output(1, out1);
  bench.program_layer(0, g0);
  bench.program_layer(1, g1);
  bench.program_layer(2, v0);
  bench.program_layer(3, v1);
  log().info("V0: %s", describe_video(v0).c_str());
  log().info("V1: %s", describe_video(v1).c_str());
  bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));

  int frames = int(args.get("frames", 10));
  for (int frame = 0; frame < frames; ++frame) {
    bench.run_frames(0, 1);
    log().info("use case 1 with video: %d of %d frames of port 0, %" PRIu64 " frames of port 1", frame + 1, frames,
               bench.frames_checked(1));
  }
  if (bench.frames_checked(1) < 2) bench.run_frames(1, 1);
  bench.check_status();
  expect_no_underflow(bench, "use case 1 with video");
  if (bench.frames_checked(0) < uint64_t(frames)) log().error("only %" PRIu64 " frames of port 0", bench.frames_checked(0));
  return bench.finish(args.name);
}

// DR-7: a 3840-wide NV12 surface downscaled by 1/2 and displayed on a 4K60
// line, within the line budget, without underflow
TOP_TEST(dr7_downscale_half) {
  BenchOptions opt = args.options();
  Bench bench(opt);
  use_case1_memory(bench, args.get_double("gbps", 9.0));
  int vact = int(args.get("vact", 6));
  OutputSetup out = timing_4k(vact, 8, 4, opt.core_period_ps, opt.port_period_ps[0]);
  out.bg_color = MDP_COLOR(100, 200, 300);
  out.underflow_color = MDP_COLOR(1023, 0, 1023);
  VideoSurface nv12 = video_surface(bench, MDP_FMT_NV12, 3840, 2 * vact, Pattern::kNoise);
  LayerSetup v0 = video_layer(MDP_OWNER_OUT0, nv12, 0, 0, 3840, 2 * vact, 960, 0, 1920, vact, ring_of(0, 16),
                              ring_of(16, 8));
  v0.chroma_interp = true;
  v0.csc_en = true;
  v0.csc = csc_bt709_limited(8);
  bring_up_v0(bench, out, v0);
  check_derived(bench, 2, v0, out.hact, out.vact);
  log().info("line budget %d cycles, V0 needs %" PRId64, out.line_budget,
             bench.model().check(0).line_work[2]);
  bench.run_frames(0, int(args.get("frames", 3)));

  // The whole output width, 1/2 horizontally only
  LayerSetup wide = video_layer(MDP_OWNER_OUT0, nv12, 0, 0, 3840, 2 * vact, 0, 0, 1920, 2 * vact, ring_of(0, 16),
                                ring_of(16, 8));
  wide.win_w = 1920;
  wide.win_h = vact;
  scale_to_window(wide);
  wide.hstep = 0x20000;
  wide.hphase = 0x8000;
  wide.win_x = 1920;
  wide.chroma_interp = false;
  log().info("V0: %s", describe_video(wide).c_str());
  bench.program_layer(2, wide);
  commit_output(bench, 0);
  check_derived(bench, 2, wide, out.hact, out.vact);
  bench.run_frames(0, int(args.get("frames", 3)));
  return finish_without_underflow(bench, args.name, "DR-7");
}

// DR-18: a 3840-wide surface downscaled by 1/4 needs 1,920 cycles per output
// line; it runs at LINE_BUDGET 1,920 and is rejected at 1,919
TOP_TEST(dr18_quarter_budget) {
  BenchOptions opt = args.options();
  Bench bench(opt);
  use_case1_memory(bench, args.get_double("gbps", 9.0));
  int vact = int(args.get("vact", 4));
  OutputSetup out = timing_4k(vact, 8, 4, opt.core_period_ps, opt.port_period_ps[0]);
  out.line_budget = 1920;
  out.bg_color = MDP_COLOR(10, 500, 900);
  out.underflow_color = MDP_COLOR(1023, 0, 1023);
  VideoSurface nv12 = video_surface(bench, MDP_FMT_NV12, 3840, 4 * vact, Pattern::kNoise);
  LayerSetup v0 = video_layer(MDP_OWNER_OUT0, nv12, 0, 0, 3840, 4 * vact, 1000, 0, 960, vact, ring_of(0, 24),
                              ring_of(24, 12));
  v0.csc_en = true;
  v0.csc = csc_bt709_limited(8);
  bring_up_v0(bench, out, v0);
  mdp::Verdict verdict = bench.model().check(0);
  log().info("line budget %d cycles, V0 needs %" PRId64 " (src_w %" PRId64 ")", out.line_budget, verdict.line_work[2],
             bench.model().active_layer(2).src_w);
  if (verdict.line_work[2] != 1920) log().error("the model gives V0 %" PRId64 " cycles of line work, not 1,920", verdict.line_work[2]);
  if (!bench.model().active_output(0).port.enable) log().error("the program at LINE_BUDGET 1,920 was not taken");
  bench.run_frames(0, int(args.get("frames", 4)));
  expect_no_underflow(bench, "DR-18 at 1,920");

  // One cycle less: rejected, the shown program stays
  struct Case {
    int hact;
    uint32_t rules;
    const char* what;
  };
  const Case cases[] = {{3840, (1u << 0) | (1u << 7), "3840 wide, which also breaks HACT/2 <= LINE_BUDGET"},
                        {3836, 1u << 7, "3836 wide, line work alone"}};
  for (const Case& c : cases) {
    OutputSetup tight = out;
    tight.hact = c.hact;
    tight.line_budget = 1919;
    bench.program_output(0, tight);
    uint32_t cause = commit_for_verdict(bench, 0);
    uint32_t want = c.rules | (1u << (MDP_REJECT_LAYERS_SHIFT + 2));
    log().info("LINE_BUDGET 1,919 at %s: %s, REJECT_CAUSE0 0x%05x", c.what,
               bench.last_outcome(0) == mdp::Model::Outcome::kRejected ? "rejected" : "taken", cause);
    if (bench.last_outcome(0) != mdp::Model::Outcome::kRejected) log().error("the program at 1,919 was not rejected");
    if (cause != want) log().error("REJECT_CAUSE0 0x%05x, expected 0x%05x", cause, want);
    uint32_t status = bench.read(MDP_IRQ_STATUS);
    if (!(status & MDP_IRQ_REJECT(0))) log().error("REJECT0 not raised (IRQ_STATUS 0x%08x)", status);
    bench.write(MDP_IRQ_STATUS, MDP_IRQ_REJECT(0));
    bench.run_frames(0, 2);
  }
  bench.program_output(0, out);
  return finish_without_underflow(bench, args.name, "DR-18");
}

// DR-8: NV12 or NV21 with odd crop origins, widths and heights, replicated
// chroma on V0 and linear on V1, the first half of the rounds unscaled and
// the second half scaled
TOP_TEST(dr8_odd) {
  Bench bench(args.options());
  Rng& rng = bench.rng;
  int fmt = int(args.get("fmt", MDP_FMT_NV12));
  OutputSetup out = test_output(bench, 0, 320, 480, 12, 20, MDP_COLOR(512, 512, 512));
  write_scaler(bench, MDP_SCALER_V0, scaler_lanczos());
  write_scaler(bench, MDP_SCALER_V1, scaler_linear());
  bench.program_output(0, out);

  int rounds = int(args.get("rounds", 8));
  for (int round = 0; round < rounds; ++round) {
    bool scaled = round >= rounds / 2;
    VideoSurface surface = video_surface(bench, fmt, 160 + int(rng.range(0, 31)), 24, Pattern::kNoise);
    for (int layer = 2; layer < 4; ++layer) {
      int crop_x = 2 * int(rng.range(0, 14)) + 1;
      int crop_y = 2 * int(rng.range(0, 3)) + 1;
      int crop_w = 2 * int(rng.range(4, 60)) + 1;
      int crop_h = 2 * int(rng.range(1, 4)) + 1;
      int win_w = scaled ? 2 * int(rng.range(20, 75)) + 1 : crop_w;
      int win_h = scaled ? int(rng.range(3, 12)) : crop_h;
      int win_x = layer == 2 ? int(rng.range(-3, 7)) : 161 + int(rng.range(0, 8));
      int win_y = int(rng.range(-1, 12 - std::min(win_h, 11)));
      LayerSetup v = video_layer(MDP_OWNER_OUT0, surface, crop_x, crop_y, crop_w, crop_h, win_x, win_y, win_w, win_h,
                                 ring_of(layer == 2 ? 0 : 16, 4), ring_of(layer == 2 ? 8 : 24, 4));
      v.zorder = layer - 2;
      v.chroma_interp = layer == 3;
      if (scaled) {
        v.hphase = int32_t(rng.range(-0x18000, 0x18000));
        v.vphase = int32_t(rng.range(-0x18000, 0x18000));
      }
      v.global_alpha = layer == 3 ? 0xC0 : 0xFF;
      log().info("round %d V%d %s: %s", round, layer - 2, v.chroma_interp ? "linear" : "replicate",
                 describe_video(v).c_str());
      bench.program_layer(layer, v);
    }
    commit_output(bench, 0, round == 0);
    expect_committed(bench, 0, strf("round %d: program not taken", round));
    bench.run_frames(0, 2);
  }
  return finish_without_underflow(bench, args.name, "DR-8");
}

// A scaled layer ending exactly at the right and bottom edges, then across
// each edge, with the derived source rectangle and phases checked
TOP_TEST(video_corner_edges) {
  Bench bench(args.options());
  OutputSetup out = test_output(bench, 0, 320, 480, 16, 24, MDP_COLOR(300, 600, 900));
  VideoSurface nv12 = video_surface(bench, MDP_FMT_NV12, 200, 16, Pattern::kNoise);
  VideoSurface p010 = video_surface(bench, MDP_FMT_P010, 120, 12, Pattern::kSmooth);
  write_scaler(bench, MDP_SCALER_V0, scaler_lanczos());
  write_scaler(bench, MDP_SCALER_V1, scaler_lanczos());
  bench.program_output(0, out);

  struct Place {
    int dx, dy;
    const char* name;
  };
  const Place places[] = {{0, 0, "ending at the right and bottom edges"},
                          {-150, 0, "across the left edge"},
                          {37, 0, "across the right edge"},
                          {0, -5, "across the top edge"},
                          {0, 3, "across the bottom edge"},
                          {-199, -7, "one column past the left, rows past the top"},
                          {131, 6, "a corner past the bottom right"}};
  int round = 0;
  for (const Place& place : places) {
    // V0 upscaled 1.6x and V1 downscaled 0.75x, both placed against the
    // bottom-right corner and then moved
    LayerSetup v0 = video_layer(MDP_OWNER_OUT0, nv12, 3, 1, 125, 9, 0, 0, 200, 14, ring_of(0, 4), ring_of(4, 2));
    LayerSetup v1 = video_layer(MDP_OWNER_OUT0, p010, 1, 0, 116, 12, 0, 0, 87, 9, ring_of(8, 4), ring_of(12, 2));
    v0.win_x = out.hact - v0.win_w + place.dx;
    v0.win_y = out.vact - v0.win_h + place.dy;
    v1.win_x = place.dx < 0 ? place.dx / 2 : out.hact - v1.win_w + place.dx;
    v1.win_y = place.dy < 0 ? place.dy : out.vact - v1.win_h + place.dy / 2;
    v0.chroma_interp = round % 2 == 0;
    v1.chroma_interp = round % 2 == 1;
    v1.zorder = 1;
    v1.alpha_mode = MDP_ALPHA_GLOBAL;
    v1.global_alpha = 0xA0;
    v1.csc_en = true;
    v1.csc = csc_bt709_limited(10);
    log().info("%s: V0 %s", place.name, describe_video(v0).c_str());
    log().info("%s: V1 %s", place.name, describe_video(v1).c_str());
    bench.program_layer(2, v0);
    bench.program_layer(3, v1);
    commit_output(bench, 0, round == 0);
    check_derived(bench, 2, v0, out.hact, out.vact);
    check_derived(bench, 3, v1, out.hact, out.vact);
    bench.run_frames(0, 2);
    ++round;
  }
  return finish_without_underflow(bench, args.name, "edges");
}

// A scaled layer on an interlaced output whose fields have an odd total:
// field 1 starts half a vertical step lower
TOP_TEST(video_corner_interlaced) {
  Bench bench(args.options());
  const BenchOptions& opt = bench.opt;
  OutputSetup out = timing_small(256, 400, 6, 12, 4, opt.core_period_ps, opt.port_period_ps[0]);
  int lead = min_lead_lines(out.htotal, opt.core_period_ps, opt.port_period_ps[0]);
  out.interlaced = true;
  out.vtotal0 = int(args.get("vtotal0", out.vact + lead + 1));
  out.vtotal0 += 1 - out.vtotal0 % 2;
  out.vtotal1 = out.vtotal0 + 1;
  out.vsync_start = out.vact + 1;
  out.vsync_end = out.vact + 3;
  out.commit_line = out.vtotal0 + out.vtotal1 - lead;
  out.bg_color = MDP_COLOR(100, 800, 300);
  out.underflow_color = MDP_COLOR(1023, 0, 1023);
  log().info("output: %s", describe(out).c_str());
  VideoSurface uyvy = video_surface(bench, MDP_FMT_UYVY, 180, 12, Pattern::kSmooth);
  VideoSurface nv21 = video_surface(bench, MDP_FMT_NV21, 96, 24, Pattern::kNoise);
  write_scaler(bench, MDP_SCALER_V0, scaler_lanczos());
  write_scaler(bench, MDP_SCALER_V1, scaler_linear());
  bench.program_output(0, out);

  struct Shape {
    int crop_w, crop_h, win_w, win_h;
  };
  const Shape shapes[] = {{180, 12, 240, 6}, {171, 11, 90, 5}, {64, 3, 250, 6}};
  int round = 0;
  for (const Shape& shape : shapes) {
    // A frame of crop_h rows shown as two fields of win_h lines, field 1
    // half a step lower
    LayerSetup v0 = video_layer(MDP_OWNER_OUT0, uyvy, 180 - shape.crop_w, 0, shape.crop_w, shape.crop_h, 8, 0,
                                shape.win_w, shape.win_h, ring_of(0, 6));
    v0.chroma_interp = round % 2 == 0;
    v0.csc_en = true;
    v0.csc = csc_bt709_limited(8);
    LayerSetup v1 = video_layer(MDP_OWNER_OUT0, nv21, 1, 3, 93, 19, 150, 1, 70, 4, ring_of(8, 4), ring_of(12, 2));
    v1.zorder = 1;
    v1.global_alpha = 0x90;
    v1.vphase = 0x3000 * round - 0x8000;
    v1.chroma_interp = round % 2 == 1;
    log().info("round %d V0: %s", round, describe_video(v0).c_str());
    log().info("round %d V1: %s", round, describe_video(v1).c_str());
    bench.program_layer(2, v0);
    bench.program_layer(3, v1);
    commit_output(bench, 0, round == 0);
    bench.run_frames(0, int(args.get("fields", 4)));
    ++round;
  }
  return finish_without_underflow(bench, args.name, "interlaced");
}

// Read errors on the luma and chroma planes of the video layers, on random
// beats and on a burst's last beat: the layer shows its fill color to the
// end of the frame, the others stay bit-exact and the next frame is whole
TOP_TEST(video_bus_errors) {
  Bench bench(args.options());
  const BenchOptions& opt = bench.opt;
  Rng& rng = bench.rng;
  bench.axi.cfg.latency_min_ns = 100.0;
  bench.axi.cfg.latency_max_ns = 600.0;
  OutputSetup out0 = test_output(bench, 0, 320, 480, 10, 18, MDP_COLOR(200, 400, 600));
  OutputSetup out1 = test_output(bench, 1, 160, 240, 6, 12, MDP_COLOR(600, 400, 200), MDP_COLOR(0, 1023, 0));
  LayerSetup g0 = noise_graphics_layer(bench, MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 320, 10, ring_of(0, 2));
  g0.alpha_mode = MDP_ALPHA_PIXEL;
  LayerSetup g1 = noise_graphics_layer(bench, MDP_OWNER_OUT1, MDP_FMT_RGB565, 160, 6, ring_of(2, 2));

  // Small rings keep reads going through the active lines
  VideoSurface nv12 = video_surface(bench, MDP_FMT_NV12, 240, 16, Pattern::kNoise);
  VideoSurface p010 = video_surface(bench, MDP_FMT_P010, 140, 10, Pattern::kNoise);
  bool scaled = args.get("scaled", 1) != 0;
  LayerSetup v0 = video_layer(MDP_OWNER_OUT0, nv12, 3, 1, 233, 13, 10, 0, scaled ? 150 : 233, scaled ? 10 : 13,
                              ring_of(8, 1), ring_of(9, 1));
  v0.zorder = 2;
  v0.chroma_interp = true;
  v0.fill_color = MDP_COLOR(1023, 1, 1022);
  LayerSetup v1 = video_layer(MDP_OWNER_OUT0, p010, 1, 0, 139, 10, 170, 0, 139, 10, ring_of(12, 1), ring_of(13, 1));
  v1.zorder = 1;
  v1.csc_en = true;
  v1.csc = csc_bt709_limited(10);
  v1.fill_color = MDP_COLOR(3, 1020, 7);
  bring_up_both(bench, out0, out1, {{0, g0}, {1, g1}, {2, v0}, {3, v1}});
  bench.run_frames(0, 1);

  // A certain hit leaves the window's last pixel filled
  int filled_checked = 0;
  bench.on_frame = [&](int port, const FrameExpect& expect, const mdp::Frame& frame) {
    if (port != 0 || expect.models.empty()) return;
    for (const HitRecord& hit : expect.hits) {
      if (!hit.certain || hit.layer < 2) continue;
      const mdp::Model& model = expect.models.front().second;
      const mdp::LayerCfg& cfg = model.active_layer(hit.layer);
      if (!cfg.vis) continue;
      mdp::Hits hits;
      hits.from[size_t(hit.layer)] = cfg.vis_w() * cfg.vis_h() - 1;
      mdp::Frame want = model.compose(0, expect.parity, bench.axi.mem, hits);
      bench.check_table_use(model);
      int x = int(cfg.vis_x1 - 1);
      int y = int(cfg.vis_y1 - 1);
      ++filled_checked;
      if (frame.at(x, y) != want.at(x, y))
        log().error("frame %" PRIu64 ": V%d was hit (%s) but its last pixel (%d, %d) is 0x%08x, filled 0x%08x",
                    expect.serial, hit.layer - 2, hit.why.c_str(), x, y, frame.at(x, y), want.at(x, y));
    }
  };

  const Fault kinds[] = {Fault::kSlverr, Fault::kDecerr, Fault::kEarlyLast, Fault::kLateLast};
  int rounds = int(args.get("rounds", 16));
  uint64_t frame_cycles = uint64_t(out0.vtotal0) * uint64_t(out0.htotal / 2) * opt.port_period_ps[0] / opt.core_period_ps;
  for (int round = 0; round < rounds; ++round) {
    int layer = 2 + (round / 4) % 2;
    int plane = round % 2;
    bool last = (round / 2) % 2 == 1;
    FaultPlan plan;
    plan.kind = kinds[size_t(rng.range(0, 3))];
    if (last && plan.kind == Fault::kEarlyLast) plan.kind = Fault::kSlverr;
    plan.beat = last ? 3 : int(rng.range(0, 3));
    plan.extra = int(rng.range(1, 2));
    bench.run_to_line(0, out0.commit_line + 1);
    uint64_t after = bench.cycle() + uint64_t(rng.range(int64_t(frame_cycles / 8), int64_t(frame_cycles / 2)));
    log().info("round %d: %s on %s beat of a %s burst of V%d after cycle %" PRIu64, round, fault_name(plan.kind),
               last ? "the last" : "a random", plane ? "chroma" : "luma", layer - 2, after);
    bench.inject_fault(layer, plan, after, plane);
    bench.run_frames(0, 3);
  }
  bench.on_frame = nullptr;
  bench.run_frames(0, 2);
  log().info("bus errors: %" PRIu64 " faults injected, %d hit frames had their last window pixel checked",
             bench.faults_injected(), filled_checked);
  if (bench.faults_injected() < uint64_t(rounds / 2)) log().error("only %" PRIu64 " of %d faults were injected", bench.faults_injected(), rounds);
  bench.check_status();
  return bench.finish(args.name);
}

// Rings move between planes at commits while their old holder still has
// bursts in flight, some of them failing: G1's ring becomes V0's chroma ring,
// then V0's rings go to G1 and V1
TOP_TEST(video_realloc) {
  BenchOptions opt = args.options();
  opt.allow_underflow = {{true, true}};
  opt.strict_fetch = false;
  Bench bench(opt);
  OutputSetup out0 = timing_small(256, 400, 16, 24, 4, opt.core_period_ps, opt.port_period_ps[0]);
  OutputSetup out1 = timing_small(320, 400, 6, 12, 4, opt.core_period_ps, opt.port_period_ps[1]);
  out0.underflow_color = MDP_COLOR(1023, 0, 1023);
  out1.underflow_color = MDP_COLOR(0, 1023, 0);
  LayerSetup g1 = noise_graphics_layer(bench, MDP_OWNER_OUT1, MDP_FMT_ARGB8888, 320, 6, ring_of(16, 4));
  // V0's rings hold less than its frame, so it reads through the frame
  VideoSurface nv12 = video_surface(bench, MDP_FMT_NV12, 256, 32, Pattern::kNoise);
  VideoSurface uyvy = video_surface(bench, MDP_FMT_UYVY, 200, 6, Pattern::kNoise);
  bool scaled = args.get("scaled", 1) != 0;
  LayerSetup v0 = video_layer(MDP_OWNER_OUT0, nv12, 1, 1, 250, scaled ? 30 : 16, 3, 0, scaled ? 240 : 250, 16,
                              ring_of(0, 1), ring_of(4, 1));
  v0.chroma_interp = true;
  LayerSetup v1 = video_layer(MDP_OWNER_OUT1, uyvy, 0, 0, 200, 6, 60, 0, 200, 6, ring_of(24, 4));
  v1.zorder = 1;
  bring_up_both(bench, out0, out1, {{1, g1}, {2, v0}, {3, v1}});
  bench.run_frames(1, 1);

  auto receiving_frames = [&](int port, const char* what) {
    // The memory is back to normal; every frame after the commit is whole
    uint64_t before = bench.underflow_pixels(port);
    uint64_t bad = bench.frames_bad(port);
    bench.run_frames(port, 3);
    uint64_t shown = bench.underflow_pixels(port) - before;
    log().info("%s: %" PRIu64 " underflow pixels on port %d in the 3 frames after the commit", what, shown, port);
    if (shown != 0) log().error("%s: %" PRIu64 " underflow pixels after the commit", what, shown);
    if (bench.frames_bad(port) != bad) log().error("%s: frames after the commit differ from the model", what);
  };

  // A slow layer with a failing burst in each frame, released at the next
  // commit line of its port with GO written early; returns the bursts in
  // flight at the commit line. G1's bursts return after the end of their
  // frame, so a failing burst of the last frame fails after the release.
  // V0 reads through its longer frame and is hit by such a burst, so its
  // failing burst is one issued in the last 4,000 cycles before the release.
  const Fault kinds[] = {Fault::kSlverr, Fault::kDecerr, Fault::kEarlyLast, Fault::kLateLast};
  auto slow = [&](int port, int layer) {
    bench.axi.cfg.extra_latency_ns[size_t(layer)] = 10000;
    bench.faults.layers = {{layer == 0, layer == 1, layer == 2, layer == 3}};
    bench.faults.burst_probability = 1.0;
    bench.run_frames(port, 1);
    if (layer == 2) bench.faults.burst_probability = 0.0;
  };
  auto release = [&](int port, int layer, const LayerSetup& off) {
    bench.run_to_line(port, 1);
    bench.program_layer(layer, off);
    bench.go(MDP_GO_OUT(uint32_t(port)));
    bench.flush();
    FaultPlan plan;
    plan.kind = kinds[size_t(bench.rng.range(0, 3))];
    plan.beat = int(bench.rng.range(0, 3));
    plan.extra = 1;
    int64_t point = bench.predicted_commit_cycle(port);
    if (layer == 2)
      bench.inject_fault(layer, plan, uint64_t(std::max<int64_t>(point - 4000, int64_t(bench.cycle()))),
                         int(bench.rng.range(-1, 1)));
    int in_flight = -1;
    bench.on_event = [&](int event_port, bool commit_line, int) {
      if (event_port == port && commit_line && in_flight < 0) in_flight = bench.axi.in_flight();
    };
    bench.wait_go_done(port);
    bench.on_event = nullptr;
    bench.faults.burst_probability = 0.0;
    bench.axi.cfg.extra_latency_ns[size_t(layer)] = 0;
    return in_flight;
  };

  for (int round = 0; round < int(args.get("rounds", 2)); ++round) {
    // G1 falls behind, then output 1 releases it
    uint64_t faults = bench.faults_injected();
    slow(1, 1);
    LayerSetup off = g1;
    off.owner = MDP_OWNER_NONE;
    int in_flight = release(1, 1, off);
    log().info("round %d: G1 released with %d bursts in flight", round, in_flight);
    if (in_flight <= 0) log().error("round %d: no burst in flight at G1's release", round);

    // V0's chroma takes G1's ring at once
    LayerSetup moved = v0;
    moved.ring[1] = ring_of(16, 4);
    bench.program_layer(2, moved);
    commit_output(bench, 0);
    receiving_frames(0, "V0 chroma in G1's ring");

    // V0 falls behind and is released; G1 takes V0's luma ring and V1 its
    // chroma ring
    slow(0, 2);
    LayerSetup v0_off = moved;
    v0_off.owner = MDP_OWNER_NONE;
    in_flight = release(0, 2, v0_off);
    log().info("round %d: V0 released with %d bursts in flight", round, in_flight);
    if (in_flight <= 0) log().error("round %d: no burst in flight at V0's release", round);
    LayerSetup g1_moved = g1;
    g1_moved.ring[0] = ring_of(0, 4);
    LayerSetup v1_moved = v1;
    v1_moved.ring[0] = ring_of(16, 4);
    bench.program_layer(1, g1_moved);
    bench.program_layer(3, v1_moved);
    commit_output(bench, 1);
    receiving_frames(1, "G1 in V0's luma ring, V1 in G1's old ring");
    log().info("round %d: %" PRIu64 " faults of the released layers", round, bench.faults_injected() - faults);
    if (bench.faults_injected() - faults < 2) log().error("round %d: fewer than two faults on the released layers", round);

    // Back to the first rings
    bench.program_layer(1, off);
    bench.program_layer(3, v1);
    commit_output(bench, 1);
    bench.program_layer(1, g1);
    commit_output(bench, 1);
    bench.program_layer(2, v0);
    commit_output(bench, 0);
    bench.run_frames(0, 2);
    bench.run_frames(1, 1);
  }
  bench.check_status();
  return bench.finish(args.name);
}

// Programs that break a video-layer rule are rejected with the model's
// REJECT_CAUSE, and the running video layers stay bit-exact
TOP_TEST(video_reject) {
  Bench bench(args.options());
  OutputSetup out = test_output(bench, 0, 320, 480, 10, 18, MDP_COLOR(100, 300, 500));
  VideoSurface nv21 = video_surface(bench, MDP_FMT_NV21, 200, 12, Pattern::kNoise);
  VideoSurface uyvy = video_surface(bench, MDP_FMT_UYVY, 100, 10, Pattern::kNoise);
  LayerSetup v0 = video_layer(MDP_OWNER_OUT0, nv21, 5, 1, 190, 10, 2, 0, 190, 10, ring_of(24, 2), ring_of(26, 6));
  v0.chroma_interp = true;
  v0.csc_en = true;
  v0.csc = csc_bt709_limited(8);
  LayerSetup v1 = video_layer(MDP_OWNER_OUT0, uyvy, 0, 0, 100, 10, 210, 0, 100, 10, ring_of(36, 4));
  v1.zorder = 1;
  write_scaler(bench, MDP_SCALER_V0, scaler_lanczos());
  bench.program_output(0, out);
  bench.program_layer(2, v0);
  bench.program_layer(3, v1);
  bench.bring_up(MDP_GO_OUT(0));
  bench.run_frames(0, 1);

  struct Bad {
    const char* what;
    std::function<void(LayerSetup&)> change;
  };
  const Bad cases[] = {
      {"FIELD_FETCH with NV21", [](LayerSetup& s) { s.field_fetch = true; }},
      {"FIELD_FETCH with SCALE_EN", [](LayerSetup& s) {
         s.fmt = MDP_FMT_UYVY;
         s.field_fetch = true;
         s.scale_en = true;
       }},
      {"HSTEP below 0x1000", [](LayerSetup& s) {
         s.scale_en = true;
         s.hstep = 0xFFF;
       }},
      {"VSTEP above 0x40000", [](LayerSetup& s) {
         s.scale_en = true;
         s.vstep = 0x40001;
       }},
      {"INDEX8", [](LayerSetup& s) { s.fmt = MDP_FMT_INDEX8; }},
      {"window other than the crop without scaling", [](LayerSetup& s) { s.win_h = s.crop_h - 1; }},
      {"chroma pitch below the row", [](LayerSetup& s) { s.pitch1 = 64; }},
      {"chroma base off the 32-byte grid", [](LayerSetup& s) { s.base1 += 8; }},
      {"chroma ring over the luma ring", [](LayerSetup& s) { s.ring[1] = ring_of(25, 2); }},
      {"chroma ring past the buffer", [](LayerSetup& s) { s.ring[1] = ring_of(44, 5); }},
      {"chroma thresholds above the ring", [](LayerSetup& s) { s.ring[1].high = 4 * s.ring[1].size + 1; }},
      {"fetch budget", [](LayerSetup& s) { s.fetch_budget = 100; }},
  };
  for (const Bad& c : cases) {
    LayerSetup bad = v0;
    c.change(bad);
    bench.program_layer(2, bad);
    uint32_t cause = commit_for_verdict(bench, 0);
    log().info("%s: %s, REJECT_CAUSE0 0x%05x, the model 0x%05x", c.what,
               bench.last_outcome(0) == mdp::Model::Outcome::kRejected ? "rejected" : "taken", cause,
               bench.model().apb_read(MDP_REJECT_CAUSE(0)).data);
    if (bench.last_outcome(0) != mdp::Model::Outcome::kRejected) log().error("%s: the model took the program", c.what);
    bench.program_layer(2, v0);
    bench.run_frames(0, 2);
  }
  bench.check_status();
  return bench.finish(args.name);
}
