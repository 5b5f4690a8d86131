// Use case 1 on the graphics path

#include <cinttypes>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"

using namespace tb;

// Port 0 at 3840 wide and port 1 at 1920 wide, each with a full-width
// ARGB8888 layer, against a memory capped at 9 GB/s with latency from 300 to
// 1,500 ns and a 4 us stall every 8 lines. The stalls fall on the commit line
// (DR-10) and the target is zero underflow pixels, frame after frame (DR-6).
TOP_TEST(uc1) {
  BenchOptions opt = args.options();
  opt.port_period_ps = {{3367, uint64_t(args.get("port1_ps", 13468))}};
  opt.stall_every_lines = 8;
  opt.stall_ns = args.get_double("stall_ns", 4000.0);
  int vact = int(args.get("vact", 16));
  OutputSetup out0 = timing_4k(vact, 8, 4, opt.core_period_ps, opt.port_period_ps[0]);
  OutputSetup out1 = timing_1080(vact, 8, 4, opt.core_period_ps, opt.port_period_ps[1]);
  opt.stall_line = out0.commit_line;
  Bench bench(opt);

  bench.axi.cfg.bandwidth_gbps = args.get_double("gbps", 9.0);
  bench.axi.cfg.latency_min_ns = 300.0;
  bench.axi.cfg.latency_max_ns = 1500.0;
  bench.axi.cfg.interleave = true;

  out0.bg_color = MDP_COLOR(64, 128, 192);
  out0.underflow_color = MDP_COLOR(1023, 0, 1023);
  out1.bg_color = MDP_COLOR(900, 500, 100);
  out1.underflow_color = MDP_COLOR(0, 1023, 1023);
  out1.dither = MDP_DITHER_8;

  // Surfaces and layers
  fill_surface(bench, 0x10000000, pitch_for(MDP_FMT_ARGB8888, 3840), 3840 * 4, vact, 4, 0);
  fill_surface(bench, 0x20000000, pitch_for(MDP_FMT_ARGB8888, 1920), 1920 * 4, vact, 4, 0);
  LayerSetup g0 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 0x10000000, 3840, vact, 0, 0, ring_of(0, 12));
  LayerSetup g1 = packed_layer(MDP_OWNER_OUT1, MDP_FMT_ARGB8888, 0x20000000, 1920, vact, 0, 0, ring_of(12, 8));
  g1.alpha_mode = MDP_ALPHA_PIXEL;
  g1.zorder = 1;

  bench.write(MDP_QOS, 0x00000F82);
  bench.program_output(0, out0);
  bench.program_output(1, out1);
  bench.program_layer(0, g0);
  bench.program_layer(1, g1);
  bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));

  int frames = int(args.get("frames", 10));
  for (int frame = 0; frame < frames; ++frame) {
    bench.run_frames(0, 1);
    log().info("use case 1: %d of %d frames of port 0, %" PRIu64 " frames of port 1", frame + 1, frames,
               bench.frames_checked(1));
  }
  if (bench.frames_checked(1) < 2) bench.run_frames(1, 1);
  bench.check_status();

  // Both counters read zero
  for (int port = 0; port < 2; ++port) {
    uint32_t count = bench.read(MDP_UNDERFLOW_COUNT(port));
    log().info("use case 1: port %d showed %" PRIu64 " underflow pixels, UNDERFLOW_COUNT%d %u", port,
               bench.underflow_pixels(port), port, count);
    if (count != 0) log().error("UNDERFLOW_COUNT%d is %u, the target is 0", port, count);
  }
  if (bench.frames_checked(0) < uint64_t(frames)) log().error("only %" PRIu64 " frames of port 0", bench.frames_checked(0));
  return bench.finish(args.name);
}
