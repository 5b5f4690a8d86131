// One starvation event per unbroken wait

#include <cinttypes>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"

using namespace tb;

// G0 reads a 128 x 24 frame through a ring of one segment (LOW 1, HIGH 2,
// URGENT 1) from a memory of 20 cycles' latency. At line 10 the memory stops
// accepting requests and returning beats until after the next frame start.
// The ring runs dry after the prefill and nothing arrives before the frame
// start ends the run, so STARVE_COUNT0 counts exactly one event.
TOP_TEST(starve_one_event) {
  BenchOptions opt = args.options();
  opt.allow_underflow = {{true, false}};
  opt.strict_fetch = false;
  Bench bench(opt);
  double latency_ns = 20.0 * double(opt.core_period_ps) / 1000.0;
  bench.axi.cfg.latency_min_ns = latency_ns;
  bench.axi.cfg.latency_max_ns = latency_ns;

  OutputSetup out = timing_small(128, 256, 24, 24, 4, opt.core_period_ps, opt.port_period_ps[0]);
  out.bg_color = MDP_COLOR(512, 256, 128);
  out.underflow_color = MDP_COLOR(1023, 0, 1023);
  RingSetup ring;
  ring.base = 0;
  ring.size = 1;
  ring.low = 1;
  ring.high = 2;
  ring.urgent = 1;
  LayerSetup g0 = noise_graphics_layer(bench, MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 128, 24, ring);
  bench.program_output(0, out);
  bench.program_layer(0, g0);
  bench.bring_up(MDP_GO_OUT(0));
  bench.run_frames(0, 1);

  // No event without a stall
  bench.write(MDP_STARVE_COUNT(0), 0);
  bench.flush();
  bench.run_frames(0, 2);
  uint32_t count = bench.read(MDP_STARVE_COUNT(0));
  log().info("two frames without a stall: STARVE_COUNT0 %u", count);
  if (count != 0) log().error("STARVE_COUNT0 is %u without a stall, the case needs 0", count);

  // Stall from line 10 to the line after the next commit line
  bench.run_to_line(0, 9);
  bench.write(MDP_STARVE_COUNT(0), 0);
  bench.write(MDP_IRQ_STATUS, MDP_IRQ_STARVE(0));
  bench.flush();
  bench.run_to_line(0, 10);
  int lines = out.commit_line + 1 - 10;
  uint64_t stall_ps = uint64_t(lines) * uint64_t(out.htotal / 2) * opt.port_period_ps[0];
  uint64_t stall_start = bench.cycle();
  uint64_t starts = bench.frame_starts(0);
  bench.axi.stall(bench.now_ps(), stall_ps);
  log().info("memory stalled at cycle %" PRIu64 " for %d lines, through the frame start at line %d", stall_start, lines,
             out.commit_line);

  // Read the counter back to back through the stall
  uint32_t last = 0;
  while (bench.axi.stalled(bench.now_ps())) {
    uint32_t value = bench.read(MDP_STARVE_COUNT(0));
    if (value != last) {
      log().info("STARVE_COUNT0 %u at cycle %" PRIu64 ", %" PRIu64 " cycles into the stall", value, bench.cycle(),
                 bench.cycle() - stall_start);
      last = value;
    }
  }
  if (bench.frame_starts(0) == starts) log().error("the stall ended before the next frame start");
  bench.opt.allow_underflow[0] = false;

  // Count once the memory has resumed and the new frame runs
  bench.run_to_line(0, out.vact / 2);
  count = bench.read(MDP_STARVE_COUNT(0));
  uint32_t status = bench.read(MDP_IRQ_STATUS);
  log().info("after the stall: STARVE_COUNT0 %u, STARVE0 %d", count, (status & MDP_IRQ_STARVE(0)) != 0);
  if (count != 1) log().error("STARVE_COUNT0 is %u after one unbroken wait for data, expected 1", count);
  if (!(status & MDP_IRQ_STARVE(0))) log().error("STARVE0 is clear after a starvation event");

  // Frames after the stall in full
  bench.run_frames(0, 2);
  bench.check_status();
  return bench.finish(args.name);
}
