// Bring-up of one graphics layer on each port

#include "mdp_regs.h"
#include "tb_test.h"

using namespace tb;

TOP_TEST(smoke) {
  Bench bench(args.options());
  const BenchOptions& opt = bench.opt;
  int frames = int(args.get("frames", 3));

  // Port 0: one full-screen ARGB8888 layer, port 1: a smaller one
  OutputSetup out0 = timing_small(256, 400, 8, 16, 4, opt.core_period_ps, opt.port_period_ps[0]);
  out0.bg_color = MDP_COLOR(100, 200, 300);
  out0.underflow_color = MDP_COLOR(1023, 0, 1023);
  OutputSetup out1 = timing_small(128, 256, 6, 12, 4, opt.core_period_ps, opt.port_period_ps[1]);
  out1.bg_color = MDP_COLOR(10, 20, 30);
  out1.underflow_color = MDP_COLOR(0, 1023, 0);

  bench.axi.mem.fill_random(0x10000000, 256 * 4 * 8, bench.rng);
  bench.axi.mem.fill_random(0x20000000, 64 * 4 * 4, bench.rng);
  LayerSetup g0 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 0x10000000, 256, 8, 0, 0, ring_of(0, 4));
  LayerSetup g1 = packed_layer(MDP_OWNER_OUT1, MDP_FMT_ARGB8888, 0x20000000, 64, 4, 16, 1, ring_of(8, 2));
  g1.alpha_mode = MDP_ALPHA_PIXEL;

  bench.write(MDP_QOS, 0x00000F21);
  bench.program_output(0, out0);
  bench.program_output(1, out1);
  bench.program_layer(0, g0);
  bench.program_layer(1, g1);
  bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));
  bench.run_frames(0, frames);
  bench.run_frames(1, 1);
  bench.check_status();
  return bench.finish(args.name);
}
