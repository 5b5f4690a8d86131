// Write-back at the top level

#include <cinttypes>
#include <cmath>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"
#include "tb_wb.h"

using namespace tb;

// Stop a test at the first wait that times out, so that a hung capture ends it quickly
#define WB_REQUIRE(condition)                                  \
  do {                                                         \
    if (!(condition)) {                                        \
      log().error("stopped: %s did not complete", #condition); \
      return bench.finish(args.name);                          \
    }                                                          \
  } while (0)

namespace {

// BT.709 limited range, Cr, Y, Cb in to RGB out
CscSetup yuv_to_rgb() {
  CscSetup c;
  const int16_t coef[9] = {7353, 4769, 0, -2186, 4769, -875, 0, 4769, 8663};
  const int16_t offset[6] = {-2048, -256, -2048, 0, 0, 0};
  for (int n = 0; n < 9; ++n) c.coef[n] = coef[n];
  for (int n = 0; n < 6; ++n) c.offset[n] = offset[n];
  return c;
}

// Scaler tables: Lanczos-3 on six horizontal taps and Catmull-Rom on four
// vertical taps, each phase summing to 256; or linear on both
mdp::ScalerTable filter_table(bool linear) {
  mdp::ScalerTable t{};
  for (int p = 0; p < mdp::kScalePhases; ++p) {
    double f = p / 64.0;
    double h[6];
    double v[4];
    for (int k = 0; k < 6; ++k) {
      double x = double(k - 2) - f;
      auto sinc = [](double a) { return a == 0 ? 1.0 : std::sin(M_PI * a) / (M_PI * a); };
      h[k] = linear ? (k == 2 ? 1 - f : k == 3 ? f : 0) : (std::fabs(x) < 3 ? sinc(x) * sinc(x / 3) : 0);
    }
    v[0] = linear ? 0 : (-f * f * f + 2 * f * f - f) / 2;
    v[1] = linear ? 1 - f : (3 * f * f * f - 5 * f * f + 2) / 2;
    v[2] = linear ? f : (-3 * f * f * f + 4 * f * f + f) / 2;
    v[3] = linear ? 0 : (f * f * f - f * f) / 2;
    double hsum = 0;
    for (double w : h) hsum += w;
    int total = 0;
    for (int k = 0; k < 6; ++k) {
      t.h[p][k] = int16_t(std::lround(256.0 * h[k] / hsum));
      total += t.h[p][k];
    }
    t.h[p][f < 0.5 ? 2 : 3] = int16_t(t.h[p][f < 0.5 ? 2 : 3] + 256 - total);
    total = 0;
    for (int k = 0; k < 4; ++k) {
      t.v[p][k] = int16_t(std::lround(256.0 * v[k]));
      total += t.v[p][k];
    }
    t.v[p][f < 0.5 ? 1 : 2] = int16_t(t.v[p][f < 0.5 ? 1 : 2] + 256 - total);
  }
  return t;
}

}  // namespace

// Use case 1 complete: port 0 at 3840 wide with two full-width ARGB8888 layers
// and NV12 upscaled 2x, port 1 at 1920 wide with V1, write-back storing port 0
// as half-size NV12, reads capped at 9 GB/s with 300 to 1,500 ns latency and a
// 4 us stall of reads and writes every 8 lines (DR-17)
TOP_TEST(wb_uc1) {
  BenchOptions opt = args.options();
  opt.port_period_ps = {{3367, 13468}};
  opt.stall_every_lines = 8;
  opt.stall_ns = 4000.0;
  int vact = 16;
  OutputSetup out0 = timing_4k(vact, 8, 4, opt.core_period_ps, opt.port_period_ps[0]);
  OutputSetup out1 = timing_1080(vact, 8, 4, opt.core_period_ps, opt.port_period_ps[1]);
  opt.stall_line = out0.commit_line;
  Bench bench(opt);
  bench.axi.cfg.bandwidth_gbps = 9.0;
  bench.axi.cfg.latency_min_ns = 300.0;
  bench.axi.cfg.latency_max_ns = 1500.0;
  bench.axi.cfg.write_latency_ns = 300.0;
  bench.axi.cfg.write_latency_max_ns = 1500.0;
  bench.axi.cfg.stall_writes = true;

  out0.bg_color = MDP_COLOR(64, 128, 192);
  out0.underflow_color = MDP_COLOR(1023, 0, 1023);
  out1.bg_color = MDP_COLOR(900, 500, 100);
  out1.underflow_color = MDP_COLOR(0, 1023, 1023);
  out1.dither = MDP_DITHER_8;

  // Two full-width ARGB8888 layers on port 0
  LayerSetup g0 = argb_layer(bench, MDP_OWNER_OUT0, 3840, vact, vact, 0, 0, ring_of(0, 12));
  LayerSetup g1 = argb_layer(bench, MDP_OWNER_OUT0, 3840, vact, vact, 0, 0, ring_of(12, 12));
  g1.zorder = 1;
  g1.alpha_mode = MDP_ALPHA_PIXEL;

  // NV12 1920 x 8 upscaled 2x over port 0
  uint32_t v0_luma = bench.alloc(1920 * uint32_t(vact / 2));
  uint32_t v0_chroma = bench.alloc(1920 * uint32_t(vact / 4));
  fill_surface(bench, v0_luma, 1920, 1920, vact / 2, 1, 0);
  fill_surface(bench, v0_chroma, 1920, 1920, vact / 4, 1, 0);
  LayerSetup v0;
  v0.owner = MDP_OWNER_OUT0;
  v0.zorder = 2;
  v0.global_alpha = 0xA0;
  v0.fmt = MDP_FMT_NV12;
  v0.csc_en = true;
  v0.csc = yuv_to_rgb();
  v0.chroma_interp = true;
  v0.scale_en = true;
  v0.base0 = v0_luma;
  v0.base1 = v0_chroma;
  v0.pitch0 = 1920;
  v0.pitch1 = 1920;
  v0.crop_w = 1920;
  v0.crop_h = vact / 2;
  v0.win_w = 3840;
  v0.win_h = vact;
  v0.hstep = 0x8000;
  v0.vstep = 0x8000;
  v0.ring[0] = ring_of(24, 4);
  v0.ring[1] = ring_of(28, 4);

  // V1 on port 1, YUY2 1920 wide
  uint32_t v1_base = bench.alloc(3840 * uint32_t(vact));
  fill_surface(bench, v1_base, 3840, 3840, vact, 2, 0);
  LayerSetup v1;
  v1.owner = MDP_OWNER_OUT1;
  v1.fmt = MDP_FMT_YUY2;
  v1.csc_en = true;
  v1.csc = yuv_to_rgb();
  v1.base0 = v1_base;
  v1.pitch0 = 3840;
  v1.crop_w = 1920;
  v1.crop_h = vact;
  v1.win_w = 1920;
  v1.win_h = vact;
  v1.ring[0] = ring_of(32, 8);

  bench.write(MDP_QOS, 0x00000F82);
  mdp::ScalerTable table = filter_table(false);
  write_scaler(bench, MDP_SCALER_V0, table);
  bench.program_output(0, out0);
  bench.program_output(1, out1);
  bench.program_layer(0, g0);
  bench.program_layer(1, g1);
  bench.program_layer(2, v0);
  bench.program_layer(3, v1);
  WB_REQUIRE(bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1)));
  WB_REQUIRE(bench.run_frames(0, 1));

  // Write-back: port 0 at half size in NV12
  WbSetup wb = half_capture(MDP_FMT_NV12, 3840, vact);
  wb.hphase = 0x8000;
  wb.vphase = 0x8000;
  write_scaler(bench, MDP_SCALER_WB, table);
  WB_REQUIRE(commit_capture(bench, wb, wb.out_h, 0));

  int frames = int(args.get("frames", 4));
  uint64_t done_before = bench.wb_frames_done();
  for (int frame = 0; frame < frames; ++frame) {
    WB_REQUIRE(bench.run_frames(0, 1));
    log().info("use case 1 with write-back: %d of %d frames of port 0, %" PRIu64 " frames of port 1, %" PRIu64
               " captures done",
               frame + 1, frames, bench.frames_checked(1), bench.wb_frames_done());
  }
  WB_REQUIRE(bench.run_until([&] { return !bench.wb_busy(); }, 400000, "the last capture"));
  if (bench.frames_checked(1) < 2) bench.run_frames(1, 1);
  bench.check_status();

  // Targets
  uint64_t captured = bench.wb_frames_done() - done_before;
  uint64_t exact = bench.wb_frames_exact();
  for (int port = 0; port < 2; ++port) {
    uint32_t count = bench.read(MDP_UNDERFLOW_COUNT(port));
    log().info("use case 1: port %d showed %" PRIu64 " underflow pixels in %" PRIu64 " frames, UNDERFLOW_COUNT%d %u",
               port, bench.underflow_pixels(port), bench.frames_checked(port), port, count);
    if (count != 0) log().error("UNDERFLOW_COUNT%d is %u, the target is 0", port, count);
  }
  expect_status(bench, MDP_WB_STATUS_DONE, 0x1E, "use case 1");
  log().info("use case 1: %" PRIu64 " captures written completely, %" PRIu64 " of them bit-exact, %" PRIu64
             " abandoned",
             captured, exact, bench.wb_frames_abandoned());
  if (captured < uint64_t(frames - 1))
    log().error("only %" PRIu64 " captures done in %d frames of port 0", captured, frames);
  if (exact != captured) log().error("%" PRIu64 " of %" PRIu64 " captures bit-exact", exact, captured);
  if (bench.wb_frames_abandoned() != 0 || bench.wb_skips() != 0)
    log().error("%" PRIu64 " captures abandoned, %" PRIu64 " skipped: the target is none", bench.wb_frames_abandoned(),
                bench.wb_skips());
  report_wb(bench, "use case 1");
  return bench.finish(args.name);
}

namespace {

// The strip program of a 7680-wide surface: source columns a to b of the
// whole frame and the phase that lands output column i0 where the whole frame has it
struct Strip {
  int a = 0;
  int width = 0;
  int32_t hphase = 0;
};

Strip strip_of(int k, int strips, int out_w, int src_w, int64_t hphase0, uint32_t hstep) {
  int per = out_w / strips;
  int64_t i0 = int64_t(k) * per;
  int64_t i1 = i0 + per - 1;
  int64_t p0 = hphase0 + i0 * hstep;
  int64_t p1 = hphase0 + i1 * hstep;
  int64_t a = std::max<int64_t>(0, (p0 >> 16) - 2);
  int64_t b = std::min<int64_t>(src_w - 1, (p1 >> 16) + 3);
  Strip s;
  s.a = int(a);
  s.width = int(b - a + 1);
  s.hphase = int32_t(p0 - a * 65536);
  return s;
}

// Everything for strips of a surface through V0 owned by write-back
struct StripRun {
  int src_w = 7680;
  int src_h = 16;
  int out_w = 3840;
  int out_h = 8;
  int strips = 4;
  uint32_t hstep = 0x20000;
  uint32_t vstep = 0x20000;
  int32_t hphase = 0x8000;
  int32_t vphase = 0x8000;
  uint32_t src_base = 0;
  uint32_t src_pitch = 0;
  WbSetup wb;
  LayerSetup layer;
};

StripRun strip_run(Bench& bench, int idle_cycles) {
  StripRun run;
  run.src_pitch = uint32_t(run.src_w * 4);
  run.src_base = bench.alloc(run.src_pitch * uint32_t(run.src_h));
  fill_surface(bench, run.src_base, run.src_pitch, run.src_w * 4, run.src_h, 4, 0);
  run.layer.owner = MDP_OWNER_WB;
  run.layer.fmt = MDP_FMT_ARGB8888;
  run.layer.base0 = run.src_base;
  run.layer.pitch0 = run.src_pitch;
  run.layer.crop_h = run.src_h;
  run.layer.win_h = run.src_h;
  run.layer.ring[0] = ring_of(0, 16);
  run.wb.source = int(MDP_WB_SRC_LAYER(2));
  run.wb.fmt = MDP_FMT_ARGB8888;
  run.wb.scale_en = true;
  run.wb.hstep = run.hstep;
  run.wb.vstep = run.vstep;
  run.wb.vphase = run.vphase;
  run.wb.out_w = run.out_w / run.strips;
  run.wb.out_h = run.out_h;
  run.wb.pitch0 = uint32_t(run.out_w * 4);
  run.wb.base0 = bench.alloc(run.wb.pitch0 * uint32_t(run.out_h));
  run.wb.idle_cycles = idle_cycles;
  return run;
}

// Program strip k: the layer's crop with the overlap its taps need, and the
// strip's phase and place in the destination
void program_strip(Bench& bench, StripRun& run, int k, uint32_t dest_base) {
  Strip s = strip_of(k, run.strips, run.out_w, run.src_w, run.hphase, run.hstep);
  run.layer.crop_x = s.a;
  run.layer.crop_w = s.width;
  run.layer.win_w = s.width;
  bench.program_layer(2, run.layer);
  WbSetup wb = run.wb;
  wb.hphase = s.hphase;
  wb.base0 = dest_base + uint32_t(k * run.wb.out_w * 4);
  program_wb(bench, wb);
  log().info("strip %d: source columns %d to %d, HPHASE 0x%x, destination 0x%08x", k, s.a, s.a + s.width - 1,
             uint32_t(s.hphase), wb.base0);
}

// The whole frame through the model's scaler, packed as ARGB8888
std::vector<uint8_t> whole_frame(Bench& bench, const StripRun& run, const mdp::ScalerTable& table) {
  mdp::Image src(run.src_w, run.src_h);
  for (int y = 0; y < run.src_h; ++y) {
    for (int x = 0; x < run.src_w; ++x) {
      uint8_t bytes[4];
      for (int n = 0; n < 4; ++n)
        bytes[n] = bench.axi.mem.read8(run.src_base + uint32_t(y) * run.src_pitch + uint32_t(4 * x + n));
      src.at(x, y) = mdp::decode_rgb(mdp::kArgb8888, bytes, nullptr);
    }
  }
  mdp::Image out = mdp::scale_image(src, run.out_w, run.out_h, run.hphase, run.vphase, run.hstep, run.vstep, table);
  std::vector<uint8_t> bytes;
  for (const mdp::Pixel& p : out.pixels) {
    bytes.push_back(uint8_t(p.c2 >> 4));
    bytes.push_back(uint8_t(p.c1 >> 4));
    bytes.push_back(uint8_t(p.c0 >> 4));
    bytes.push_back(uint8_t(p.a >> 4));
  }
  return bytes;
}

void compare_whole(Bench& bench, const StripRun& run, const std::vector<uint8_t>& want, uint32_t base) {
  uint64_t wrong = 0;
  for (int y = 0; y < run.out_h; ++y) {
    for (int x = 0; x < run.out_w * 4; ++x) {
      uint8_t got = bench.axi.mem.read8(base + uint32_t(y) * run.wb.pitch0 + uint32_t(x));
      uint8_t expected = want[size_t(y) * size_t(run.out_w * 4) + size_t(x)];
      if (got != expected && wrong++ < 4)
        log().error("assembled frame: row %d byte %d is 0x%02x, the whole-frame model gives 0x%02x", y, x, got,
                    expected);
    }
  }
  log().info("assembled %dx%d frame: %" PRIu64 " of %d bytes differ from the whole-frame model", run.out_w, run.out_h,
             wrong, run.out_w * run.out_h * 4);
  if (wrong) log().error("assembled frame differs from the whole-frame model in %" PRIu64 " bytes", wrong);
}

}  // namespace

// Use case 4: a 7680-wide surface downscaled to 3840 through write-back in
// four strips, one commit and one START each, assembled bit for bit into the
// model's whole-frame result
TOP_TEST(wb_uc4) {
  Bench bench(args.options());
  bench.axi.cfg.latency_min_ns = 300.0;
  bench.axi.cfg.latency_max_ns = 1500.0;
  bench.axi.cfg.write_latency_ns = 300.0;
  bench.axi.cfg.write_latency_max_ns = 1500.0;
  StripRun run = strip_run(bench, 0);
  run.vstep = uint32_t(args.get("vstep", run.vstep));
  run.vphase = int32_t(args.get("vphase", run.vphase));
  run.out_h = int(args.get("out_h", run.out_h));
  run.wb.vstep = run.vstep;
  run.wb.vphase = run.vphase;
  run.wb.out_h = run.out_h;
  mdp::ScalerTable table = filter_table(false);
  write_scaler(bench, MDP_SCALER_WB, table);
  uint32_t dest = run.wb.base0;
  for (int k = 0; k < run.strips; ++k) {
    program_strip(bench, run, k, dest);
    WB_REQUIRE(wb_commit(bench, -1));
    WB_REQUIRE(wb_start_frame(bench));
    log().info("use case 4: strip %d of %d done, %" PRIu64 " frames done", k + 1, run.strips, bench.wb_frames_done());
  }
  compare_whole(bench, run, whole_frame(bench, run, table), dest);
  bench.run_cycles(300);
  expect_status(bench, MDP_WB_STATUS_DONE, 0x1F, "use case 4");
  if (bench.wb_frames_done() != uint64_t(run.strips))
    log().error("%" PRIu64 " of %d strips done", bench.wb_frames_done(), run.strips);
  return finish_wb(bench, args.name, "use case 4");
}

// The commit line on the first blank line while a half-size capture drains:
// the capture finishes with its bank, the frame start that meets the drain
// is skipped and reported, and the next frame is captured with the new
// output and write-back programs (DR-9)
TOP_TEST(wb_dr9) {
  Bench bench(args.options());
  bench.axi.cfg.write_latency_ns = 6000.0;
  SmallScene scene = small_scene(bench, 256, 16, 40);
  scene.out.commit_line = scene.out.vact;
  WB_REQUIRE(show_scene(bench, scene));

  WbSetup wb = half_capture(MDP_FMT_NV12, scene.out.hact, scene.out.vact);
  write_scaler(bench, MDP_SCALER_WB, filter_table(false));
  WB_REQUIRE(commit_capture(bench, wb, wb.out_h, 0));

  int rounds = int(args.get("rounds", 3));
  for (int round = 0; round < rounds; ++round) {
    // A capture runs; new output content and a new destination wait for the first blank line
    WB_REQUIRE(bench.run_until([&] { return bench.wb_busy(); }, 400000, "a capture"));
    WB_REQUIRE(bench.run_to_line(0, scene.out.vact / 2));
    uint64_t skips = bench.wb_skips();
    uint64_t done = bench.wb_frames_done();
    scene.out.bg_color = MDP_COLOR(100 + 200 * round, 500, 900 - 200 * round);
    scene.layer.global_alpha = 0x40 + 0x30 * round;
    scene.layer.alpha_mode = MDP_ALPHA_COMBINED;
    bench.program_output(0, scene.out);
    bench.program_layer(0, scene.layer);
    wb_surface(bench, wb, wb.out_w, wb.out_h);
    program_wb(bench, wb);
    bench.go(MDP_GO_OUT(0) | MDP_GO_WB);
    bench.flush();
    WB_REQUIRE(bench.run_until([&] { return bench.wb_frames_done() > done; }, 400000, "the draining capture"));
    const WbFrame* drained = bench.wb_frame();
    WB_REQUIRE(bench.run_until([&] { return !bench.model().go_pending(2); }, 400000, "the write-back commit"));
    WB_REQUIRE(bench.run_wb_frames(1, 600000));
    WB_REQUIRE(bench.run_frames(0, 1));
    log().info("round %d: capture drained to cycle %" PRIu64 ", %" PRIu64 " skipped frame starts, next capture %s",
               round, drained ? drained->end_lo : 0, bench.wb_skips() - skips,
               bench.wb_frame() && bench.wb_frame()->done ? "done" : "not done");
    if (bench.wb_skips() == skips) log().error("round %d: no frame start met the drain", round);
    expect_status(bench, MDP_WB_STATUS_DONE | MDP_WB_STATUS_SKIPPED, 0x1E, "after the drain");
    clear_status(bench);
  }
  return finish_wb(bench, args.name, "DR-9");
}

// A commit that changes write-back's coefficients while a strip runs: the
// strip finishes with its copy and the next strip uses the new one; strip 1
// is programmed and its GO written while strip 0 runs, and the commit waits (DR-15)
TOP_TEST(wb_dr15) {
  Bench bench(args.options());
  bench.axi.cfg.write_latency_ns = 2000.0;
  StripRun run = strip_run(bench, 48);
  run.strips = 4;
  mdp::ScalerTable first = filter_table(false);
  mdp::ScalerTable second = filter_table(true);
  uint32_t dest = run.wb.base0;

  for (int pair = 0; pair < 2; ++pair) {
    const mdp::ScalerTable& now = pair == 0 ? first : second;
    const mdp::ScalerTable& next = pair == 0 ? second : first;
    int k = 2 * pair;
    write_scaler(bench, MDP_SCALER_WB, now);
    program_strip(bench, run, k, dest);
    WB_REQUIRE(wb_commit(bench, -1));

    // Strip k runs; the next copy, strip k + 1 and its GO go in meanwhile
    bench.write(MDP_WB_START, 1);
    bench.flush();
    WB_REQUIRE(bench.run_until([&] { return bench.axi.aw_count() > 0 && bench.wb_busy(); }, 200000, "strip writes"));
    uint64_t aws_before = bench.axi.aw_count();
    write_scaler(bench, MDP_SCALER_WB, next);
    program_strip(bench, run, k + 1, dest);
    bench.go(MDP_GO_WB);
    bench.flush();
    const WbFrame* running = bench.wb_frame();
    uint64_t serial = running ? running->serial : 0;
    bool ran_through = running && !running->ended;
    log().info("strip %d: table, program and GO written while it runs (%" PRIu64 " AWs taken before)", k,
               aws_before);
    if (!ran_through) log().error("strip %d ended before the next program was written: lengthen it", k);
    WB_REQUIRE(bench.run_until([&] { return bench.wb_frames_done() + bench.wb_frames_abandoned() >= serial; }, 600000,
                    "the running strip"));
    WB_REQUIRE(bench.wait_go_done(mdp::kOwnerWb));
    WB_REQUIRE(wb_start_frame(bench));

    // The two copies must give different strips, or the test shows nothing
    mdp::Model with_old = bench.model();
    for (int p = 0; p < mdp::kScalePhases; ++p) {
      for (int t = 0; t < mdp::kScaleHTaps; ++t)
        with_old.apb_write(MDP_SCOEF_H(MDP_SCALER_WB, uint32_t(p), uint32_t(t)), uint32_t(now.h[p][t]) & 0x3FFu);
      for (int t = 0; t < mdp::kScaleVTaps; ++t)
        with_old.apb_write(MDP_SCOEF_V(MDP_SCALER_WB, uint32_t(p), uint32_t(t)), uint32_t(now.v[p][t]) & 0x3FFu);
    }
    with_old.commit(mdp::kOwnerWb);
    with_old.wb_frame_start();
    mdp::WbResult old_copy = with_old.writeback(bench.axi.mem);
    bench.check_table_use(with_old);
    const WbFrame* frame = bench.wb_frame();
    if (frame && old_copy.bytes.size() == frame->want.bytes.size()) {
      size_t differ = 0;
      for (size_t n = 0; n < old_copy.bytes.size(); ++n)
        differ += old_copy.bytes[n].value != frame->want.bytes[n].value;
      log().info("strip %d: %zu of %zu bytes differ between the two coefficient copies", k + 1, differ,
                 old_copy.bytes.size());
      if (differ == 0) log().error("strip %d: the two coefficient copies give the same bytes", k + 1);
    } else {
      log().error("strip %d: no frame to compare the coefficient copies on", k + 1);
    }
  }
  bench.run_cycles(300);
  expect_status(bench, MDP_WB_STATUS_DONE, 0x1F, "DR-15");
  if (bench.wb_frames_done() != 4) log().error("%" PRIu64 " of 4 strips done", bench.wb_frames_done());
  return finish_wb(bench, args.name, "DR-15");
}

// A full-size 4K capture in RGB565 through a 4 us stall of the write channels
// in the middle of every eighth line's active area: no overflow (DR-17)
TOP_TEST(wb_dr17) {
  BenchOptions opt = args.options();
  OutputSetup out = timing_4k(16, 8, 4, opt.core_period_ps, opt.port_period_ps[0]);
  Bench bench(opt);
  bench.axi.cfg.latency_min_ns = 300.0;
  bench.axi.cfg.latency_max_ns = 1500.0;
  bench.axi.cfg.write_latency_ns = 300.0;
  bench.axi.cfg.write_latency_max_ns = 1500.0;
  out.bg_color = MDP_COLOR(64, 128, 192);
  out.underflow_color = MDP_COLOR(1023, 0, 1023);
  LayerSetup g0 = argb_layer(bench, MDP_OWNER_OUT0, 3840, 16, 16, 0, 0, ring_of(0, 16));
  bench.program_output(0, out);
  bench.program_layer(0, g0);
  WB_REQUIRE(bench.bring_up(MDP_GO_OUT(0)));
  WB_REQUIRE(bench.run_frames(0, 1));

  WbSetup wb;
  wb.source = int(MDP_WB_SRC_BLEND(0));
  wb.fmt = MDP_FMT_RGB565;
  wb.out_w = 3840;
  wb.out_h = 16;
  WB_REQUIRE(commit_capture(bench, wb, wb.out_h, 0));

  int frames = int(args.get("frames", 3));
  uint64_t stalls = 0;
  WB_REQUIRE(bench.run_until([&] { return bench.wb_frames_started() > 0; }, 400000, "the first capture"));
  for (int frame = 0; frame < frames; ++frame) {
    for (int line : {3, 11}) {
      WB_REQUIRE(bench.run_to_line(0, line));
      bench.run_cycles(800);
      bench.axi.stall_writes(bench.now_ps(), 4000000);
      ++stalls;
    }
    WB_REQUIRE(bench.run_to_line(0, out.commit_line - 1));
  }
  WB_REQUIRE(bench.run_until([&] { return !bench.wb_busy(); }, 400000, "the last capture"));
  log().info("DR-17: %" PRIu64 " write stalls of 4 us in active lines, %" PRIu64 " captures done, %" PRIu64
             " bit-exact, %" PRIu64 " abandoned",
             stalls, bench.wb_frames_done(), bench.wb_frames_exact(), bench.wb_frames_abandoned());
  expect_status(bench, MDP_WB_STATUS_DONE, 0x1E, "DR-17");
  if (bench.wb_frames_done() < uint64_t(frames))
    log().error("%" PRIu64 " captures done in %d frames", bench.wb_frames_done(), frames);
  return finish_wb(bench, args.name, "DR-17");
}

// A B response with SLVERR, then one with DECERR on the chroma plane: the
// frame is abandoned and reported, the display is untouched, and the next
// frame is captured bit-exact
TOP_TEST(wb_bresp) {
  Bench bench(args.options());
  SmallScene scene = small_scene(bench, 320, 12, 30);
  WB_REQUIRE(show_scene(bench, scene));

  struct Case {
    int fmt;
    int plane;
    size_t burst;
    uint32_t bresp;
  };
  const Case cases[2] = {{MDP_FMT_ARGB8888, 0, 7, 2}, {MDP_FMT_NV12, 1, 2, 3}};
  for (const Case& c : cases) {
    WbSetup wb = scene_capture(scene, c.fmt);
    WB_REQUIRE(commit_capture(bench, wb, wb.out_h, 0));
    uint64_t abandoned = bench.wb_frames_abandoned();
    uint64_t done = bench.wb_frames_done();
    bench.wb_inject_bresp(c.plane, c.burst, c.bresp);
    WB_REQUIRE(expect_bus_error(bench, abandoned, MDP_WB_STATUS_ERROR | MDP_WB_STATUS_OVERFLOW, "after the bus error"));
    WB_REQUIRE(expect_next_capture(bench, done, 1));
  }
  return finish_wb(bench, args.name, "bus error");
}

// A B response, OKAY, before the last W beat of its burst: it answers that
// burst and counts as a bus error, so the frame is abandoned and reported,
// the bursts presented are written in full, no other burst is written, and
// the next frame is captured bit-exact. Once on the first burst of a frame,
// once in the middle of an NV12 frame.
TOP_TEST(wb_early_b) {
  Bench bench(args.options());
  SmallScene scene = small_scene(bench, 320, 12, 30);
  WB_REQUIRE(show_scene(bench, scene));

  // Bursts never presented keep the surface's old bytes
  uint64_t untouched = 0;
  bench.on_wb_frame = [&](const WbFrame& frame) {
    if (frame.done || !frame.error) return;
    for (int p = 0; p < 2; ++p) {
      const auto& list = frame.want.plane[size_t(p)].bursts;
      for (size_t n = frame.issued[size_t(p)]; n < list.size(); ++n) {
        for (uint32_t byte = 0; byte < 32u * uint32_t(list[n].beats); ++byte) {
          uint32_t addr = list[n].addr + byte;
          ++untouched;
          if (bench.axi.mem.read8(addr) != bench.axi.mem.background(addr))
            log().error("write-back frame %" PRIu64 ": byte 0x%08x of plane %d burst %zu, never presented, was written",
                        frame.serial, addr, p, n);
        }
      }
    }
  };

  struct Case {
    int fmt;
    uint64_t after_aws;
  };
  const Case cases[2] = {{MDP_FMT_ARGB8888, 0}, {MDP_FMT_NV12, 9}};
  for (const Case& c : cases) {
    WbSetup wb = scene_capture(scene, c.fmt);
    WB_REQUIRE(commit_capture(bench, wb, wb.out_h, 0));
    uint64_t abandoned = bench.wb_frames_abandoned();
    uint64_t done = bench.wb_frames_done();
    uint64_t started = bench.wb_frames_started();
    uint64_t aws = bench.axi.aw_count();
    // The frames of the last program may have raised done, so clear it once this capture runs
    if (c.after_aws > 0) {
      WB_REQUIRE(bench.run_until([&] { return bench.wb_frames_started() > started; }, 500000, "a capture"));
      clear_status(bench);
      WB_REQUIRE(bench.run_until([&] { return bench.axi.aw_count() >= aws + c.after_aws; }, 500000, "the bursts"));
    }
    log().info("early B after %" PRIu64 " AWs", bench.axi.aw_count() - aws);
    bench.axi.request_early_b();
    WB_REQUIRE(expect_bus_error(bench, abandoned, MDP_WB_STATUS_DONE | MDP_WB_STATUS_ERROR | MDP_WB_STATUS_OVERFLOW,
                                "after the early B"));
    const WbFrame* frame = bench.wb_frame();
    if (!frame || !frame->error) log().error("the capture was not abandoned for a bus error");
    WB_REQUIRE(expect_next_capture(bench, done, 1));
  }
  log().info("early B: %" PRIu64 " bytes of bursts never presented unchanged, %" PRIu64 " captures exact",
             untouched, bench.wb_frames_exact());
  if (untouched == 0) log().error("no burst was left unpresented, so the abandon was not exercised");
  if (bench.wb_frames_exact() < 2) log().error("%" PRIu64 " of 2 captures after an early B exact", bench.wb_frames_exact());
  return finish_wb(bench, args.name, "early B");
}

// The write channels stalled for 30 us from a frame start, so the write FIFO
// fills and the capture overflows: the frame is abandoned and reported, the
// display is untouched, and the next frame is captured bit-exact
TOP_TEST(wb_overflow) {
  Bench bench(args.options());
  SmallScene scene = small_scene(bench, 640, 24, 60);
  WB_REQUIRE(show_scene(bench, scene));

  WbSetup wb = scene_capture(scene, MDP_FMT_ARGB8888);
  WB_REQUIRE(commit_capture(bench, wb, wb.out_h, 0));

  int rounds = int(args.get("rounds", 2));
  for (int round = 0; round < rounds; ++round) {
    uint64_t started = bench.wb_frames_started();
    WB_REQUIRE(bench.run_until([&] { return bench.wb_frames_started() > started; }, 500000, "a capture"));
    bench.axi.stall_writes(bench.now_ps(), 30000000);
    bench.wb_expect_overflow();
    bench.run_us(31.0);

    // Poll until write-back is idle, which settles the frame
    uint32_t status = 0;
    for (int poll = 0; poll < 200; ++poll) {
      status = bench.read(MDP_WB_STATUS);
      if (!(status & MDP_WB_STATUS_BUSY)) break;
      bench.run_cycles(200);
    }
    log().info("round %d: WB_STATUS 0x%02x after the stall, %" PRIu64 " abandoned", round, status,
               bench.wb_frames_abandoned());
    if (!(status & MDP_WB_STATUS_OVERFLOW)) log().error("round %d: no overflow after a 30 us write stall", round);
    if (bench.wb_frames_abandoned() <= uint64_t(round)) log().error("round %d: the capture was not abandoned", round);
    expect_irq(bench, MDP_IRQ_WB_OVERFLOW, "WB_OVERFLOW");
    clear_status(bench);
    WB_REQUIRE(expect_next_capture(bench, bench.wb_frames_done()));
  }
  WB_REQUIRE(bench.run_frames(0, 1));
  return finish_wb(bench, args.name, "overflow");
}

// Every write-back format at odd sizes, unscaled and scaled with the matrix,
// from a layer (START) and from an interlaced blender
TOP_TEST(wb_formats) {
  BenchOptions opt = args.options();
  Bench bench(opt);
  bench.axi.cfg.write_latency_ns = 100.0;
  bench.axi.cfg.write_latency_max_ns = 900.0;
  bench.axi.cfg.awready_probability = 0.7;
  bench.axi.cfg.wready_probability = 0.8;
  const int formats[7] = {MDP_FMT_ARGB8888, MDP_FMT_RGB565, MDP_FMT_UYVY, MDP_FMT_YUY2,
                          MDP_FMT_NV12,     MDP_FMT_NV21,   MDP_FMT_P010};
  mdp::ScalerTable table = filter_table(false);
  write_scaler(bench, MDP_SCALER_WB, table);

  // G0 owned by write-back, 37 x 11
  LayerSetup g0 = argb_layer(bench, MDP_OWNER_WB, 37, 11, 11, 0, 0, ring_of(0, 2));
  bench.program_layer(0, g0);
  struct Variant {
    bool scale;
    int w;
    int h;
    int32_t hphase;
    int32_t vphase;
  };
  const Variant variants[3] = {{false, 37, 11, 0, 0}, {true, 29, 7, 0x3000, -0x2000}, {true, 53, 15, -0x1800, 0x4400}};
  int index = 0;
  for (int fmt : formats) {
    for (const Variant& v : variants) {
      WbSetup wb;
      wb.source = int(MDP_WB_SRC_LAYER(0));
      wb.fmt = fmt;
      wb.scale_en = v.scale;
      wb.csc_en = v.scale || mdp::format_is_yuv(fmt);
      wb.csc = rgb_to_yuv();
      if (wb.csc_en && !mdp::format_is_yuv(fmt)) wb.csc = yuv_to_rgb();
      wb.out_w = v.w;
      wb.out_h = v.h;
      wb.hstep = uint32_t((int64_t(37) << 16) / v.w);
      wb.vstep = uint32_t((int64_t(11) << 16) / v.h);
      wb.hphase = v.hphase;
      wb.vphase = v.vphase;
      wb.idle_cycles = index % 3;
      WB_REQUIRE(commit_capture(bench, wb, wb.out_h, -1));
      WB_REQUIRE(wb_start_frame(bench));
      log().info("layer source: format %d, %dx%d%s, done %" PRIu64, fmt, v.w, v.h, v.scale ? " scaled" : "",
                 bench.wb_frames_done());
      ++index;
    }
  }

  // Interlaced blender 1: 7 lines per field from a surface fetched by field
  OutputSetup out = timing_small(96, 256, 7, 30, 4, opt.core_period_ps, opt.port_period_ps[1]);
  int lead = min_lead_lines(out.htotal, opt.core_period_ps, opt.port_period_ps[1]);
  // Field 1 has twelve blank lines before the commit line, so that a write-back
  // commit waiting for the capture to end has its table copy done before the next frame start
  out.interlaced = true;
  out.vtotal0 = out.vact + lead + 1;
  out.vtotal1 = out.vact + lead + 12;
  out.vsync_start = out.vact + 1;
  out.vsync_end = out.vact + 2;
  out.commit_line = out.vtotal0 + out.vtotal1 - lead;
  out.bg_color = MDP_COLOR(300, 700, 100);
  out.underflow_color = MDP_COLOR(0, 1023, 1023);
  LayerSetup g1 = argb_layer(bench, MDP_OWNER_OUT1, 80, 7, 14, 6, 0, ring_of(8, 2));
  g1.field_fetch = true;
  g1.alpha_mode = MDP_ALPHA_PIXEL;
  bench.program_output(1, out);
  bench.program_layer(1, g1);
  WB_REQUIRE(bench.bring_up(MDP_GO_OUT(1)));
  WB_REQUIRE(bench.run_frames(1, 2));
  const Variant field_variants[2] = {{false, 96, 7, 0, 0}, {true, 45, 5, 0x2000, 0x1000}};
  for (int fmt : formats) {
    for (const Variant& v : field_variants) {
      WbSetup wb;
      wb.source = int(MDP_WB_SRC_BLEND(1));
      wb.fmt = fmt;
      wb.scale_en = v.scale;
      wb.csc_en = mdp::format_is_yuv(fmt);
      wb.csc = rgb_to_yuv();
      wb.out_w = v.w;
      wb.out_h = v.h;
      wb.hstep = uint32_t((int64_t(96) << 16) / v.w);
      wb.vstep = uint32_t((int64_t(7) << 16) / v.h);
      wb.hphase = v.hphase;
      wb.vphase = v.vphase;
      WB_REQUIRE(commit_capture(bench, wb, 2 * wb.out_h, 1));
      WB_REQUIRE(bench.run_wb_frames(1, 600000));
      log().info("interlaced source: format %d, %dx%d per field%s, done %" PRIu64, fmt, v.w, v.h,
                 v.scale ? " scaled" : "", bench.wb_frames_done());
    }
  }
  WB_REQUIRE(bench.run_until([&] { return !bench.wb_busy(); }, 400000, "the last capture"));
  uint64_t want = 7 * 3 + 7 * 2;
  if (bench.wb_frames_done() < want)
    log().error("%" PRIu64 " of %" PRIu64 " captures done", bench.wb_frames_done(), want);
  return finish_wb(bench, args.name, "formats");
}

// A START of a video layer owned by write-back whose scaled source is empty
// (its first tap lies past the crop, so the layer is not visible): write-back
// takes the frame, writes nothing and raises done. The same layer unscaled is
// then captured in full by the next START.
TOP_TEST(wb_empty_layer) {
  Bench bench(args.options());
  write_scaler(bench, MDP_SCALER_WB, filter_table(false));
  write_scaler(bench, MDP_SCALER_V0, filter_table(false));

  // V0 owned by write-back, 37 x 11, its window scaled from past the crop's last column
  LayerSetup v0 = argb_layer(bench, MDP_OWNER_WB, 37, 11, 11, 0, 0, ring_of(0, 2));
  v0.scale_en = true;
  v0.win_w = 16;
  v0.win_h = 8;
  v0.hphase = int32_t((v0.crop_w + 2) << 16);
  bench.program_layer(2, v0);
  WbSetup wb;
  wb.source = int(MDP_WB_SRC_LAYER(2));
  wb.fmt = MDP_FMT_ARGB8888;
  wb.scale_en = true;
  wb.out_w = 16;
  wb.out_h = 8;
  WB_REQUIRE(commit_capture(bench, wb, wb.out_h, -1));
  if (bench.model().active_layer(2).vis) log().error("V0 with HPHASE 0x%x is visible", uint32_t(v0.hphase));

  // START: done without an AW, and idle again
  clear_status(bench);
  uint64_t aws = bench.axi.aw_count();
  uint64_t done = bench.wb_frames_done();
  bench.write(MDP_WB_START, 1);
  bench.flush();
  WB_REQUIRE(bench.run_until([&] { return bench.wb_frames_done() > done && !bench.wb_busy(); }, 2000,
                             "the empty capture"));
  bench.run_cycles(200);
  if (bench.wb_frames_done() != done + 1) log().error("the empty capture did not end done");
  if (bench.axi.aw_count() != aws) log().error("the empty capture presented %" PRIu64 " AWs", bench.axi.aw_count() - aws);
  expect_status(bench, MDP_WB_STATUS_DONE, 0x1F, "after the empty capture");
  expect_irq(bench, MDP_IRQ_WB_DONE, "WB_DONE");
  clear_status(bench);

  // The layer unscaled: the next START captures every byte
  v0.scale_en = false;
  v0.hphase = 0;
  v0.win_w = v0.crop_w;
  v0.win_h = v0.crop_h;
  bench.program_layer(2, v0);
  wb.hstep = uint32_t((int64_t(v0.crop_w) << 16) / wb.out_w);
  wb.vstep = uint32_t((int64_t(v0.crop_h) << 16) / wb.out_h);
  WB_REQUIRE(commit_capture(bench, wb, wb.out_h, -1));
  aws = bench.axi.aw_count();
  uint64_t exact = bench.wb_frames_exact();
  WB_REQUIRE(wb_start_frame(bench));
  WB_REQUIRE(bench.run_until([&] { return !bench.wb_busy(); }, 200000, "the capture"));
  if (bench.wb_frames_exact() != exact + 1) log().error("the capture of the visible layer is not exact");
  if (bench.axi.aw_count() == aws) log().error("the capture of the visible layer presented no AW");
  expect_status(bench, MDP_WB_STATUS_DONE, 0x1F, "after the capture");
  return finish_wb(bench, args.name, "empty layer");
}

// A core reset in the middle of a write burst, then an APB access, a stray B
// response and a stray R beat in the first cycle after it; a new program then
// captures bit-exact
TOP_TEST(wb_reset) {
  Bench bench(args.options());
  bench.axi.cfg.wready_probability = 0.5;
  SmallScene scene = small_scene(bench, 320, 12, 30);
  WbSetup wb = scene_capture(scene, MDP_FMT_ARGB8888);
  wb_surface(bench, wb, wb.out_w, wb.out_h);

  int rounds = int(args.get("rounds", 2));
  for (int round = 0; round < rounds; ++round) {
    WB_REQUIRE(show_scene(bench, scene));
    program_wb(bench, wb);
    WB_REQUIRE(wb_commit(bench, 0));
    uint64_t done = bench.wb_frames_done();
    WB_REQUIRE(bench.run_until([&] { return bench.wb_frames_done() > done; }, 500000, "a capture"));

    // Reset in the middle of a burst of the next capture
    WB_REQUIRE(bench.run_until([&] { return bench.axi.mid_write_burst(); }, 500000, "a burst in progress"));
    uint64_t cycles = uint64_t(1 + 7 * round);
    log().info("round %d: core reset of %" PRIu64 " cycles in the middle of a write burst", round, cycles);
    bench.flush();
    ApbOp op;
    op.addr = MDP_WB_STATUS;
    op.guarded = false;
    op.not_before = bench.cycle() + 1 + cycles;
    op.done = [](const ApbOp&, const ApbResult& result) {
      log().info("first access after the reset: WB_STATUS 0x%08x, %d wait states", result.rdata, result.waits);
      if (result.rdata != 0) log().error("WB_STATUS 0x%08x after a core reset", result.rdata);
    };
    bench.on_release = [&bench](int domain) {
      if (domain != kDomainCore) return;
      bench.axi.request_stray_b();
      bench.axi.request_stray(0);
      bench.on_release = nullptr;
    };
    bench.push(op);
    bench.core_reset(cycles);
    WB_REQUIRE(bench.run_until([&] { return bench.core_in_reset(); }, 1000, "the core reset"));
    WB_REQUIRE(bench.run_until([&] { return !bench.core_in_reset(); }, 1000, "the core reset release"));
    bench.flush();
    bench.run_cycles(200);
    expect_status(bench, 0, 0x1F, "after the reset");
    WB_REQUIRE(bench.run_frames(0, 1));
  }

  // A new program captures bit-exact
  WB_REQUIRE(show_scene(bench, scene));
  WB_REQUIRE(commit_capture(bench, wb, wb.out_h, 0));
  uint64_t done = bench.wb_frames_done();
  WB_REQUIRE(bench.run_until([&] { return bench.wb_frames_done() > done + 1; }, 500000, "two captures"));
  expect_status(bench, MDP_WB_STATUS_DONE, 0x0E, "after the new program");
  return finish_wb(bench, args.name, "reset");
}
