// Rotation at the top level

#include <cinttypes>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"
#include "tb_wb.h"

using namespace tb;

namespace {

// A rotated layer over a fresh tiled surface: the crop's columns are the
// image's lines, so lines x samples of the image come from a crop of
// lines columns and samples rows at (crop_x, crop_y)
LayerSetup rotated_layer(Bench& bench, int owner, int fmt, int rotation, int crop_x, int crop_y, int lines,
                         int samples, Pattern pattern = Pattern::kNoise) {
  TiledSurface surface = tiled_surface(bench, fmt, crop_x + lines + 3, crop_y + samples + 5, pattern);
  LayerSetup s;
  s.owner = owner;
  s.crop_x = crop_x;
  s.crop_y = crop_y;
  s.crop_w = lines;
  s.crop_h = samples;
  s.win_w = samples;
  s.win_h = lines;
  use_tiled(s, surface, rotation);
  return s;
}

// Upscale a layer's image 2x in both directions, centred
void upscale_2x(LayerSetup& s) {
  s.scale_en = true;
  s.win_w = 2 * s.crop_h;
  s.win_h = 2 * s.crop_w;
  s.hstep = 0x8000;
  s.vstep = 0x8000;
  s.hphase = -0x4000;
  s.vphase = -0x4000;
}

// YUV layer through the BT.709 matrix with linear chroma
void video_look(LayerSetup& s) {
  s.chroma_interp = true;
  s.csc_en = true;
  s.csc = csc_bt709_limited(s.fmt == MDP_FMT_P010 ? 10 : 8);
}

void log_layer(const char* name, int layer, const LayerSetup& s, int64_t area_w, int64_t area_h) {
  mdp::LayerCfg cfg = preview_layer(layer, s, area_w, area_h);
  log().info("%s: %s", name, describe_video(s).c_str());
  for (int p = 0; p < cfg.planes(); ++p) {
    const mdp::StripWalk& w = cfg.walk[p];
    log().info("%s plane %d: %" PRId64 " strips of %" PRId64 " tiles from tile column %" PRId64
               ", first line %" PRId64 ", ring %d+%d thresholds %d %d %d, budget %u",
               name, p, w.strips, w.tiles, w.strip_first, w.line_first, s.ring[p].base, s.ring[p].size,
               s.ring[p].low, s.ring[p].high, s.ring[p].urgent, s.fetch_budget);
  }
}

// Run frames of port 0 and report each
bool run_reported(Bench& bench, int frames, const char* what) {
  for (int frame = 0; frame < frames; ++frame) {
    if (!bench.run_frames(0, 1)) return false;
    log().info("%s: %d of %d frames of port 0, %" PRIu64 " frames of port 1", what, frame + 1, frames,
               bench.frames_checked(1));
  }
  return true;
}

// Frames compared and the underflow target, then the verdict
int finish_frames(Bench& bench, const std::string& test_name, const char* what, int port, uint64_t frames) {
  if (bench.frames_checked(port) < frames)
    log().error("%s: only %" PRIu64 " of %" PRIu64 " frames of port %d compared", what, bench.frames_checked(port),
                frames, port);
  return finish_without_underflow(bench, test_name, what);
}

// Use case 1 with rotation: port 0 on the 3840-wide line with a full-width
// ARGB8888 G0 (3,840 source rows) and NV12 V0 of 1,920 source rows upscaled
// 2x, port 1 on a 1920-wide line with RGB565 G1 of 1,920 source rows. Every
// ring holds two strips, 92 KB in all, and every fetch budget is the
// layer's bytes per line.
int rotated_use_case1(const TestArgs& args, bool swapped, int g0_crop_x) {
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
  const int turn = swapped ? int(MDP_ROT_270) : int(MDP_ROT_90);
  const int back = swapped ? int(MDP_ROT_90) : int(MDP_ROT_270);
  const int two[2] = {2, 2};

  // Full-width ARGB8888 G0
  LayerSetup g0 = rotated_layer(bench, MDP_OWNER_OUT0, MDP_FMT_ARGB8888, turn, g0_crop_x, 0, vact, 3840);
  int used = size_rotated_rings(g0, 0, out0.hact, out0.vact, 0, two);

  // NV12 V0 upscaled 2x over it
  LayerSetup v0 = rotated_layer(bench, MDP_OWNER_OUT0, MDP_FMT_NV12, back, 4, 0, vact / 2, 1920, Pattern::kSmooth);
  upscale_2x(v0);
  video_look(v0);
  v0.zorder = 2;
  v0.alpha_mode = MDP_ALPHA_COMBINED;
  v0.global_alpha = 0xE0;
  used += size_rotated_rings(v0, 2, out0.hact, out0.vact, used, two);

  // RGB565 G1 on port 1
  LayerSetup g1 = rotated_layer(bench, MDP_OWNER_OUT1, MDP_FMT_RGB565, back, 2, 0, vact, 1920);
  g1.zorder = 1;
  used += size_rotated_rings(g1, 1, out1.hact, out1.vact, used, two);
  log().info("rings take %d of 48 segments", used);
  log_layer("G0", 0, g0, out0.hact, out0.vact);
  log_layer("V0", 2, v0, out0.hact, out0.vact);
  log_layer("G1", 1, g1, out1.hact, out1.vact);
  if (used > 48) log().error("the rings take %d segments, more than the buffer's 48", used);

  bench.write(MDP_QOS, 0x00000F82);
  write_scaler(bench, MDP_SCALER_V0, scaler_lanczos());
  bench.program_output(0, out0);
  bench.program_output(1, out1);
  bench.program_layer(0, g0);
  bench.program_layer(1, g1);
  bench.program_layer(2, v0);
  if (!bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1))) {
    log().error("the rotated use case 1 did not come up");
    return bench.finish(args.name);
  }
  expect_committed(bench, 0, "output 0 rejected the rotated use case 1");
  expect_committed(bench, 1, "output 1 rejected the rotated use case 1");

  int frames = int(args.get("frames", 4));
  run_reported(bench, frames, "rotated use case 1");
  if (bench.frames_checked(1) < 2) bench.run_frames(1, 1);
  return finish_frames(bench, args.name, "rotated use case 1", 0, uint64_t(frames));
}

}  // namespace

TOP_TEST(rot_uc1) { return rotated_use_case1(args, false, 0); }

TOP_TEST(rot_uc1_swapped) { return rotated_use_case1(args, true, 0); }

// DR-31: the mix with CROP_X 1 on G0, whose first and last strips are read by
// one pass, accepted at the real fetch budget of 64 bytes per tile
TOP_TEST(rot_uc1_odd_crop) { return rotated_use_case1(args, false, 1); }

// DR-32: NV12 of 1,024 source rows rotated 270 degrees and downscaled by 1/4
// vertically on the 3840-wide line, four passes per output line, its rings
// sized by the stall-cover rule for the use case 1 memory
TOP_TEST(rot_quarter) {
  BenchOptions opt = args.options();
  opt.stall_every_lines = 8;
  opt.stall_ns = args.get_double("stall_ns", 4000.0);
  int vact = int(args.get("vact", 16));
  OutputSetup out = timing_4k(vact, 8, 4, opt.core_period_ps, opt.port_period_ps[0]);
  opt.stall_line = out.commit_line;
  Bench bench(opt);
  use_case1_memory(bench, args.get_double("gbps", 9.0));
  out.bg_color = MDP_COLOR(100, 200, 300);
  out.underflow_color = MDP_COLOR(1023, 0, 1023);

  LayerSetup v0 = rotated_layer(bench, MDP_OWNER_OUT0, MDP_FMT_NV12, MDP_ROT_270, 0, 0, 4 * vact, 1024,
                                Pattern::kSmooth);
  video_look(v0);
  v0.scale_en = true;
  v0.win_w = 1024;
  v0.win_h = vact;
  v0.hstep = 0x10000;
  v0.vstep = 0x40000;
  v0.vphase = 0x18000;
  v0.win_x = 1400;

  // Stall plus latency against the line time, four luma and two chroma passes
  double line_ns = double(out.htotal / 2) * double(opt.port_period_ps[0]) / 1000.0;
  double stall_ns = opt.stall_ns + bench.axi.cfg.latency_max_ns;
  const int strips[2] = {stall_cover_strips(4, stall_ns, line_ns), stall_cover_strips(2, stall_ns, line_ns)};
  int used = size_rotated_rings(v0, 2, out.hact, out.vact, 0, strips);
  log().info("stall cover: line %.0f ns, stall and latency %.0f ns, %d luma and %d chroma strips, %d segments",
             line_ns, stall_ns, strips[0], strips[1], used);
  log_layer("V0", 2, v0, out.hact, out.vact);
  if (strips[0] != 3 || strips[1] != 2)
    log().error("the stall-cover rule gives %d and %d strips, the worked example 3 and 2", strips[0], strips[1]);

  bench.write(MDP_QOS, 0x00000F82);
  bring_up_v0(bench, out, v0);
  expect_committed(bench, 0, "output 0 rejected the 1/4 downscale");
  int frames = int(args.get("frames", 4));
  run_reported(bench, frames, "rotated 1/4 downscale");
  return finish_frames(bench, args.name, "rotated 1/4 downscale", 0, uint64_t(frames));
}

namespace {

// DR-30: rotated NV12 on an interlaced output of 15 + 16 lines, each field
// reading every line of the image, unscaled or upscaled 2x (field 1 half a
// step lower)
int rotated_interlaced(const TestArgs& args, bool scaled) {
  BenchOptions opt = args.options();
  Bench bench(opt);
  bench.axi.cfg.latency_min_ns = 200.0;
  bench.axi.cfg.latency_max_ns = 900.0;
  int vact = 8;
  OutputSetup out = timing_small(480, 640, vact, 30, 4, opt.core_period_ps, opt.port_period_ps[0]);
  int lead = min_lead_lines(out.htotal, opt.core_period_ps, opt.port_period_ps[0]);
  out.interlaced = true;
  out.vtotal0 = vact + lead + 2;
  out.vtotal1 = out.vtotal0 + 1;
  out.vsync_start = vact + 1;
  out.vsync_end = vact + 2;
  out.commit_line = out.vtotal0 + out.vtotal1 - lead;
  out.bg_color = MDP_COLOR(300, 700, 100);
  out.underflow_color = MDP_COLOR(0, 1023, 1023);

  LayerSetup v0;
  if (scaled) {
    v0 = rotated_layer(bench, MDP_OWNER_OUT0, MDP_FMT_NV12, MDP_ROT_270, 2, 7, vact / 2, 240, Pattern::kSmooth);
    upscale_2x(v0);
  } else {
    v0 = rotated_layer(bench, MDP_OWNER_OUT0, MDP_FMT_NV12, MDP_ROT_90, 3, 5, vact, 480, Pattern::kSmooth);
  }
  video_look(v0);
  const int three[2] = {3, 3};
  size_rotated_rings(v0, 2, out.hact, out.vact, 0, three);
  log().info("output: %s", describe(out).c_str());
  log_layer("V0", 2, v0, out.hact, out.vact);

  bring_up_v0(bench, out, v0);
  expect_committed(bench, 0, "output 0 rejected the interlaced rotated layer");
  int fields = int(args.get("fields", 6));
  for (int field = 0; field < fields; ++field) {
    if (!bench.run_frames(0, 1)) break;
    log().info("interlaced rotation%s: %d of %d fields", scaled ? ", scaled" : "", field + 1, fields);
  }
  return finish_frames(bench, args.name, "interlaced rotation", 0, uint64_t(fields));
}

// Write-back of a layer source: a fresh surface, the program and START, then
// the frame, bit-exact to the model
bool capture_layer(Bench& bench, WbSetup wb, const char* what) {
  uint64_t exact = bench.wb_frames_exact();
  if (!commit_capture(bench, wb, wb.out_h, -1)) return false;
  if (!wb_start_frame(bench)) return false;
  if (!bench.run_until([&] { return !bench.wb_busy(); }, 400000, what)) return false;
  log().info("%s: %dx%d in format %d, %" PRIu64 " captures exact", what, wb.out_w, wb.out_h, wb.fmt,
             bench.wb_frames_exact());
  if (bench.wb_frames_exact() != exact + 1) {
    log().error("%s: the capture was not bit-exact to the model", what);
    return false;
  }
  return true;
}

// Write-back storing a rotated layer in each direction: as it is and scaled
// to another size and format
int rotated_capture(const TestArgs& args, int fmt) {
  BenchOptions opt = args.options();
  Bench bench(opt);
  bench.axi.cfg.write_latency_ns = 100.0;
  bench.axi.cfg.write_latency_max_ns = 900.0;
  bench.axi.cfg.wready_probability = 0.8;
  write_scaler(bench, MDP_SCALER_WB, scaler_lanczos());
  write_scaler(bench, MDP_SCALER_V0, scaler_lanczos());
  const int three[2] = {3, 3};
  const bool yuv = mdp::format_is_yuv(fmt);
  const int layer = yuv ? 2 : 0;
  int captures = 0;
  int wanted = 0;

  for (int rotation : {int(MDP_ROT_90), int(MDP_ROT_270)}) {
    LayerSetup s = rotated_layer(bench, MDP_OWNER_WB, fmt, rotation, rotation == 1 ? 3 : 2, rotation == 1 ? 5 : 18,
                                 37, 70, yuv ? Pattern::kSmooth : Pattern::kNoise);
    if (yuv) {
      s.chroma_interp = rotation == 1;
    } else {
      s.alpha_mode = MDP_ALPHA_PIXEL;
    }
    size_rotated_rings(s, layer, s.win_w, s.win_h, 0, three);
    log_layer(yuv ? "V0" : "G0", layer, s, s.win_w, s.win_h);
    bench.program_layer(layer, s);

    // As it is, in the source's own format
    WbSetup same;
    same.source = int(MDP_WB_SRC_LAYER(uint32_t(layer)));
    same.fmt = yuv ? MDP_FMT_NV12 : MDP_FMT_ARGB8888;
    same.out_w = s.win_w;
    same.out_h = s.win_h;
    ++wanted;
    captures += capture_layer(bench, same, rotation == 1 ? "rotated 90, unscaled" : "rotated 270, unscaled");

    // Scaled to 45 x 29 through the matrix into the other family
    WbSetup other;
    other.source = same.source;
    other.fmt = yuv ? MDP_FMT_ARGB8888 : MDP_FMT_NV12;
    other.scale_en = true;
    other.csc_en = !yuv;
    other.csc = rgb_to_yuv();
    other.out_w = 45;
    other.out_h = 29;
    other.hstep = uint32_t((int64_t(s.win_w) << 16) / other.out_w);
    other.vstep = uint32_t((int64_t(s.win_h) << 16) / other.out_h);
    other.hphase = 0x2000;
    other.vphase = -0x1000;
    ++wanted;
    captures += capture_layer(bench, other, rotation == 1 ? "rotated 90, scaled" : "rotated 270, scaled");
  }
  if (captures != wanted) log().error("%d of %d captures bit-exact", captures, wanted);
  return finish_wb(bench, args.name, "rotated capture");
}

}  // namespace

TOP_TEST(rot_interlaced) { return rotated_interlaced(args, false); }

TOP_TEST(rot_interlaced_scaled) { return rotated_interlaced(args, true); }

TOP_TEST(rot_wb_argb) { return rotated_capture(args, MDP_FMT_ARGB8888); }

TOP_TEST(rot_wb_nv12) { return rotated_capture(args, MDP_FMT_NV12); }

// The random layers with every draw rotated: programs of rotated graphics
// and video layers on two small outputs, each shown bit-exact for two frames
// of each port; a program that the model rejects keeps the previous one
TOP_TEST(rot_random_layers) {
  BenchOptions opt = args.options();
  Bench bench(opt);
  bench.axi.cfg.latency_min_ns = 80.0;
  bench.axi.cfg.latency_max_ns = 400.0;
  bench.axi.cfg.arready_probability = 0.9;
  Rng& rng = bench.rng;
  write_scaler(bench, MDP_SCALER_V0, scaler_lanczos());
  write_scaler(bench, MDP_SCALER_V1, scaler_lanczos());
  bench.write_clut(0, random_clut(rng));
  bench.write_clut(1, random_clut(rng));

  int programs = int(args.get("programs", 4));
  int committed = 0;
  for (int index = 0; index < programs; ++index) {
    OutputSetup out[2];
    for (int port = 0; port < 2; ++port) {
      out[port] = random_timing(rng, port ? 320 : 480, 6, opt.core_period_ps, opt.port_period_ps[size_t(port)]);
      out[port].bg_color = MDP_COLOR(rng.range(0, 1023), rng.range(0, 1023), rng.range(0, 1023));
      out[port].underflow_color = MDP_COLOR(1023, 0, 1023);
    }
    RandomLayer layers[4];
    for (int layer = 0; layer < 2; ++layer) {
      layers[layer] = random_graphics_layer(bench, layer, layer, out[layer], random_ring(rng, layer * 12, 12, 2),
                                            Placement::kAny, 4, 1.0);
    }
    for (int layer = 2; layer < 4; ++layer) {
      layers[layer] = random_video_layer(bench, layer - 2, layer, out[layer - 2], layer * 12, 12, Placement::kAny,
                                         0.5, 1.0);
    }
    log().info("program %d of %d", index + 1, programs);
    for (int port = 0; port < 2; ++port) {
      log().info("  output %d: %s", port, describe(out[port]).c_str());
      bench.program_output(port, out[port]);
    }
    for (int layer = 0; layer < 4; ++layer) {
      log().info("  %s%d: %s", layer < 2 ? "G" : "V", layer % 2, layers[layer].text.c_str());
      bench.program_layer(layer, layers[layer].setup);
    }

    // Commit both outputs and show two frames of each
    if (index == 0) {
      bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));
    } else {
      bench.commit_each(MDP_GO_OUT(0) | MDP_GO_OUT(1));
    }
    for (int port = 0; port < 2; ++port) {
      if (bench.last_outcome(port) == mdp::Model::Outcome::kCommitted) {
        ++committed;
      } else {
        log().info("  output %d rejected, cause 0x%05x", port, bench.model().apb_read(MDP_REJECT_CAUSE(port)).data);
      }
    }
    std::array<uint64_t, 2> target{};
    for (int port = 0; port < 2; ++port) {
      if (bench.sink[port]->running()) target[port] = bench.sink[port]->frames_captured() + 2;
    }
    bench.run_until(
        [&] { return bench.sink[0]->frames_captured() >= target[0] && bench.sink[1]->frames_captured() >= target[1]; },
        1200000, "two frames of each port");
  }
  log().info("rotated random layers: %d of %d output programs committed, %" PRIu64 " and %" PRIu64
             " frames compared",
             committed, 2 * programs, bench.frames_checked(0), bench.frames_checked(1));
  if (committed == 0) log().error("no rotated program was committed");
  bench.check_status();
  return bench.finish(args.name);
}
