// First frame of a scaled video layer after a commit on a short line

#include <cinttypes>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"

using namespace tb;

// A program change at the commit line of a 598x4 output with 324-pair lines
// and five lines of lead: V0 becomes ARGB8888 921x3 scaled to 622x5, whose
// first output row needs every source row. The memory answers at 800 ns, the
// top of the error tests' latency range. The first frame after the commit must
// show no underflow pixel.
TOP_TEST(video_commit_lead) {
  BenchOptions opt = args.options();
  Bench bench(opt);
  bench.axi.cfg.latency_min_ns = args.get_double("latency_ns", 800.0);
  bench.axi.cfg.latency_max_ns = bench.axi.cfg.latency_min_ns;
  bench.axi.cfg.bandwidth_gbps = 16.0;
  bench.axi.cfg.arready_probability = 0.8;
  bench.axi.cfg.rgap_probability = 0.1;

  // Output 0 with the commit line five lines before the end of the frame
  int lead = int(args.get("lead", 5));
  OutputSetup out = timing_small(598, 648, 4, 10, lead, opt.core_period_ps, opt.port_period_ps[0]);
  out.bg_color = MDP_COLOR(300, 600, 900);
  out.underflow_color = MDP_COLOR(1023, 0, 1023);
  log().info("output 0: %s, line budget %d", describe(out).c_str(), out.line_budget);

  // Two graphics layers that stay, and an unscaled V0 before the change
  fill_surface(bench, 0x10000000, pitch_for(MDP_FMT_ARGB1555, 400), 400 * 2, 4, 2, 0);
  fill_surface(bench, 0x11000000, pitch_for(MDP_FMT_BGRA8888, 420), 420 * 4, 3, 4, 0);
  LayerSetup g0 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_ARGB1555, 0x10000000, 400, 4, 11, 0, ring_of(9, 2));
  g0.crop_x = 11;
  g0.crop_w = 374;
  g0.win_w = 374;
  g0.alpha_mode = MDP_ALPHA_COMBINED;
  g0.global_alpha = 69;
  LayerSetup g1 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_BGRA8888, 0x11000000, 420, 3, 36, 0, ring_of(20, 2));
  g1.zorder = 1;
  g1.crop_x = 10;
  g1.crop_w = 408;
  g1.win_w = 408;
  g1.alpha_mode = MDP_ALPHA_COMBINED;
  VideoSurface small = video_surface(bench, MDP_FMT_NV21, 560, 4, Pattern::kNoise);
  LayerSetup before = video_layer(MDP_OWNER_OUT0, small, 5, 1, 533, 2, 30, 1, 533, 2, ring_of(24, 6), ring_of(30, 2));
  before.zorder = 2;
  bench.program_output(0, out);
  bench.program_layer(0, g0);
  bench.program_layer(1, g1);
  bench.program_layer(2, before);
  bench.bring_up(MDP_GO_OUT(0));
  bench.run_frames(0, 2);

  // V0 scaled from every row of a three-row ARGB8888 crop
  VideoSurface argb = video_surface(bench, MDP_FMT_ARGB8888, 960, 3, Pattern::kNoise);
  LayerSetup v0 = video_layer(MDP_OWNER_OUT0, argb, 22, 0, 921, 3, 0, 0, 622, 5, ring_of(24, 11));
  v0.zorder = 2;
  v0.hstep = 0x3835A;
  v0.vstep = 0x0B29A;
  v0.hphase = 115092;
  v0.vphase = 123418;
  v0.chroma_interp = true;
  v0.csc_en = true;
  for (int i = 0; i < 9; ++i) v0.csc.coef[i] = int16_t(i % 4 == 0 ? 0x0E00 : 0x0100);
  v0.alpha_mode = MDP_ALPHA_COMBINED;
  v0.global_alpha = 154;
  log().info("V0: %s", describe_video(v0).c_str());
  write_scaler(bench, MDP_SCALER_V0, scaler_lanczos());
  bench.program_layer(2, v0);
  commit_output(bench, 0);
  if (!expect_committed(bench, 0, "the program with the scaled V0 was not taken")) return bench.finish(args.name);
  log().info("line budget %d cycles, V0 needs %" PRId64 " per line", out.line_budget,
             bench.model().check(0).line_work[2]);

  // The first frame after the commit, then a few more
  uint64_t before_pixels = bench.underflow_pixels(0);
  bench.run_frames(0, 1);
  uint64_t first = bench.underflow_pixels(0) - before_pixels;
  log().info("first frame after the commit: %" PRIu64 " underflow pixels", first);
  if (first != 0) log().error("the first frame after the commit shows %" PRIu64 " underflow pixels", first);
  bench.run_frames(0, 3);
  uint32_t count = bench.read(MDP_UNDERFLOW_COUNT(0));
  log().info("UNDERFLOW_COUNT0 %u, %" PRIu64 " frames compared", count, bench.frames_checked(0));
  if (count != 0) log().error("UNDERFLOW_COUNT0 is %u, the target is 0", count);
  bench.check_status();
  return bench.finish(args.name);
}
