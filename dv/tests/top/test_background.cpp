// Background, post-processing and port timing without layers

#include <cinttypes>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"

using namespace tb;

namespace {

OutputSetup random_output(Bench& bench, int port) {
  Rng& rng = bench.rng;
  OutputSetup out = random_timing(rng, port == 0 ? 512 : 256, 6, bench.opt.core_period_ps, bench.opt.port_period_ps[port]);
  if (rng.chance(0.3)) {
    // Interlaced, field totals of both parities
    out.interlaced = true;
    out.htotal += out.htotal % 4;
    out.line_budget = std::max(line_budget_for(out.htotal, bench.opt.core_period_ps, bench.opt.port_period_ps[port]),
                               out.hact / 2);
    int lead = min_lead_lines(out.htotal, bench.opt.core_period_ps, bench.opt.port_period_ps[port]);
    out.vtotal0 = std::max(out.vtotal0, out.vact + lead);
    out.vtotal1 = std::max(out.vtotal0 + int(rng.range(-1, 1)), out.vact + lead);
    out.vsync_end = std::min(out.vsync_end, out.vtotal0);
    int low = std::max(out.vtotal0 + out.vact, out.vtotal1 + out.vact);
    out.commit_line = int(rng.range(low, out.vtotal0 + out.vtotal1 - lead));
  }
  random_post(rng, out);
  return out;
}

}  // namespace

// Programs of both outputs with the background only: timings, interlacing,
// matrix, gamma and dither, with a core reset and port resets in between
TOP_TEST(background) {
  BenchOptions opt = args.options();
  Rng setup_rng(opt.seed * 17 + 3);
  opt.port_period_ps = {{uint64_t(setup_rng.range(2500, 7000)), uint64_t(setup_rng.range(2500, 12000))}};
  Bench bench(opt);
  int programs = int(args.get("programs", 6));
  OutputSetup out[2];
  for (int index = 0; index < programs; ++index) {
    for (int port = 0; port < 2; ++port) {
      out[port] = random_output(bench, port);
      log().info("program %d, output %d: %s", index, port, describe(out[port]).c_str());
      if (out[port].gamma_en) {
        for (int channel = 0; channel < 3; ++channel) write_gamma(bench, port, channel, random_gamma(bench.rng));
      }
      bench.program_output(port, out[port]);
    }
    if (index == 0) {
      bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));
    } else {
      bench.commit_each(MDP_GO_OUT(0) | MDP_GO_OUT(1));
    }
    bench.run_frames(0, 2);
    bench.run_frames(1, 2);

    // A reset of one domain every other program
    if (index % 2 == 1) {
      int domain = int(bench.rng.range(0, 2));
      if (domain == 0) {
        log().info("core reset");
        bench.core_reset(uint64_t(bench.rng.range(1, 30)));
        bench.run_cycles(40);
        bench.run_frames(0, 1);
      } else {
        log().info("port %d reset", domain - 1);
        bench.port_reset(domain - 1, uint64_t(bench.rng.range(1, 30)));
        bench.run_frames(domain - 1, 2);
      }
    }
  }
  bench.check_status();
  return bench.finish(args.name);
}
