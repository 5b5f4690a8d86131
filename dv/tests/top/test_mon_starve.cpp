// Starvation events and counters per layer

#include <cinttypes>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"

using namespace tb;

namespace {

struct Counts {
  uint32_t value[4] = {0, 0, 0, 0};
  uint32_t status = 0;
};

Counts read_counts(Bench& bench) {
  Counts counts;
  for (int layer = 0; layer < 4; ++layer) counts.value[layer] = bench.read(MDP_STARVE_COUNT(layer));
  counts.status = bench.read(MDP_IRQ_STATUS);
  bench.run_cycles(4);
  return counts;
}

void clear_counts(Bench& bench) {
  for (int layer = 0; layer < 4; ++layer) bench.write(MDP_STARVE_COUNT(layer), 0);
  bench.write(MDP_IRQ_STATUS, MDP_IRQ_STARVE(0) | MDP_IRQ_STARVE(1) | MDP_IRQ_STARVE(2) | MDP_IRQ_STARVE(3));
  bench.flush();
}

// Counters and bits against the layers that may starve in a phase: at least
// one event each, at most one per burst the memory returned and frame start,
// none elsewhere; every bit agrees with its counter and o_irq with the bits
void check_phase(Bench& bench, const char* phase, uint32_t starving, uint64_t bursts, uint64_t starts) {
  Counts counts = read_counts(bench);
  for (int layer = 0; layer < 4; ++layer) {
    uint32_t count = counts.value[layer];
    bool bit = (counts.status & MDP_IRQ_STARVE(layer)) != 0;
    bool want = (starving >> layer) & 1u;
    log().info("%s: STARVE_COUNT%d %u, STARVE%d %d", phase, layer, count, layer, bit);
    if (want && count == 0) log().error("%s: STARVE_COUNT%d is 0, layer %d was starved", phase, layer, layer);
    if (!want && count != 0) log().error("%s: STARVE_COUNT%d is %u, layer %d was never starved", phase, layer, count, layer);
    if (count > bursts + starts + 1)
      log().error("%s: STARVE_COUNT%d is %u, more than the %" PRIu64 " bursts and %" PRIu64 " frame starts", phase, layer,
                  count, bursts, starts);
    if (bit != (count != 0)) log().error("%s: STARVE%d is %d with STARVE_COUNT%d %u", phase, layer, bit, layer, count);
  }
  bool any = (counts.status & (MDP_IRQ_STARVE(0) | MDP_IRQ_STARVE(1) | MDP_IRQ_STARVE(2) | MDP_IRQ_STARVE(3))) != 0;
  if (bench.irq_pin() != any) log().error("%s: o_irq %d with STARVE bits 0x%x enabled", phase, bench.irq_pin(), counts.status >> 22);
}

}  // namespace

// No event with ample bandwidth (the use-case-1 memory with one layer);
// events on the starved layer only, for a long stall in mid-frame and for a
// bandwidth cap below the layer's rate, on each graphics layer in turn
TOP_TEST(starve) {
  BenchOptions opt = args.options();
  opt.port_period_ps = {{3367, 13468}};
  opt.stall_every_lines = 8;
  opt.stall_ns = 4000.0;
  opt.allow_underflow = {{true, true}};
  opt.strict_fetch = false;
  int vact = int(args.get("vact", 16));
  OutputSetup out0 = timing_4k(vact, 8, 4, opt.core_period_ps, opt.port_period_ps[0]);
  OutputSetup out1 = timing_1080(vact, 8, 4, opt.core_period_ps, opt.port_period_ps[1]);
  opt.stall_line = out0.commit_line;
  Bench bench(opt);
  bench.axi.cfg.bandwidth_gbps = 9.0;
  bench.axi.cfg.latency_min_ns = 300.0;
  bench.axi.cfg.latency_max_ns = 1500.0;
  bench.axi.cfg.interleave = true;
  out0.underflow_color = MDP_COLOR(1023, 0, 1023);
  out1.underflow_color = MDP_COLOR(0, 1023, 1023);
  out1.enable = false;

  fill_surface(bench, 0x10000000, pitch_for(MDP_FMT_ARGB8888, 3840), 3840 * 4, vact, 4, 0);
  fill_surface(bench, 0x20000000, pitch_for(MDP_FMT_ARGB8888, 1920), 1920 * 4, vact, 4, 0);
  LayerSetup g0 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 0x10000000, 3840, vact, 0, 0, ring_of(0, 12));
  // Two segments hold about half a line of port 1, so a stall shorter than
  // the fetch's 8,192-cycle loss timeout can empty them
  LayerSetup g1 = packed_layer(MDP_OWNER_OUT1, MDP_FMT_ARGB8888, 0x20000000, 1920, vact, 0, 0, ring_of(12, 2));
  LayerSetup off = g1;
  off.owner = MDP_OWNER_NONE;

  bench.write(MDP_QOS, 0x00000F82);
  bench.write(MDP_IRQ_ENABLE, MDP_IRQ_STARVE(0) | MDP_IRQ_STARVE(1) | MDP_IRQ_STARVE(2) | MDP_IRQ_STARVE(3));
  bench.program_output(0, out0);
  bench.program_layer(0, g0);
  bench.bring_up(MDP_GO_OUT(0));
  int frames = int(args.get("frames", 4));

  // Ample bandwidth: the use-case-1 memory with one layer
  log().info("phase 1: one 3840-wide layer, use-case-1 memory");
  clear_counts(bench);
  uint64_t bursts = bench.axi.ars_accepted();
  uint64_t starts = bench.frame_starts(0);
  bench.run_frames(0, frames);
  check_phase(bench, "ample bandwidth", 0, bench.axi.ars_accepted() - bursts, bench.frame_starts(0) - starts);
  if (bench.underflow_pixels(0) != 0)
    log().error("%" PRIu64 " underflow pixels with ample bandwidth", bench.underflow_pixels(0));

  // A stall in the middle of the active area, kept below the 8,192 cycles
  // after which outstanding bursts count as lost
  auto stall_phase = [&](int port, const char* phase, uint32_t starving, double stall_us) {
    clear_counts(bench);
    bench.run_frames(port, 1);
    uint64_t first_bursts = bench.axi.ars_accepted();
    uint64_t first_starts = bench.frame_starts(port);
    uint64_t underflow = bench.underflow_pixels(port);
    bench.run_to_line(port, vact / 2);
    log().info("%s: memory stall of %.0f us at line %d", phase, stall_us, vact / 2);
    bench.axi.stall(bench.now_ps(), uint64_t(stall_us * 1e6));
    bench.run_frames(port, 2);
    log().info("%s: %" PRIu64 " underflow pixels", phase, bench.underflow_pixels(port) - underflow);
    check_phase(bench, phase, starving, bench.axi.ars_accepted() - first_bursts, bench.frame_starts(port) - first_starts);
  };
  bench.opt.stall_every_lines = 0;
  log().info("phase 2: long stall, layer 0");
  stall_phase(0, "long stall on layer 0", 0x1, 14.0);

  // A bandwidth cap at half the layer's rate
  log().info("phase 3: 1 GB/s cap, layer 0");
  clear_counts(bench);
  bench.axi.cfg.bandwidth_gbps = 1.0;
  bursts = bench.axi.ars_accepted();
  starts = bench.frame_starts(0);
  bench.run_frames(0, 2);
  bench.axi.cfg.bandwidth_gbps = 9.0;
  bench.run_frames(0, 1);
  check_phase(bench, "bandwidth cap on layer 0", 0x1, bench.axi.ars_accepted() - bursts, bench.frame_starts(0) - starts);

  // The same on layer 1 of port 1, with layer 0 released
  log().info("phase 4: layer 1 on port 1 alone");
  out0.enable = false;
  out1.enable = true;
  bench.program_layer(0, off);
  bench.program_output(0, out0);
  bench.commit_each(MDP_GO_OUT(0));
  bench.program_output(1, out1);
  bench.program_layer(1, g1);
  bench.bring_up(MDP_GO_OUT(1));
  clear_counts(bench);
  bursts = bench.axi.ars_accepted();
  starts = bench.frame_starts(1);
  bench.run_frames(1, 2);
  check_phase(bench, "ample bandwidth on layer 1", 0, bench.axi.ars_accepted() - bursts, bench.frame_starts(1) - starts);
  stall_phase(1, "long stall on layer 1", 0x2, 14.0);
  log().info("phase 5: 0.2 GB/s cap, layer 1");
  clear_counts(bench);
  bench.axi.cfg.bandwidth_gbps = 0.2;
  bursts = bench.axi.ars_accepted();
  starts = bench.frame_starts(1);
  bench.run_frames(1, 2);
  bench.axi.cfg.bandwidth_gbps = 9.0;
  bench.run_frames(1, 1);
  check_phase(bench, "bandwidth cap on layer 1", 0x2, bench.axi.ars_accepted() - bursts, bench.frame_starts(1) - starts);

  bench.check_status();
  return bench.finish(args.name);
}
