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

  // Two graphics layers that stay and an unscaled V0, then the scaled V0
  LayerSetup v0 = bring_up_lead_scene(bench, out, 2);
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
