// Background, post-processing and port timing without layers

#include <array>
#include <cinttypes>
#include <vector>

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

// Gamma entries that the background color looks up, one per channel
std::array<uint32_t, 3> gamma_entries(int port, const OutputSetup& out) {
  std::array<uint32_t, 32> words{};
  for (const auto& write : output_writes(port, out)) words[(write.first - MDP_OUT_BASE(uint32_t(port))) / 4] = write.second;
  mdp::OutputCfg cfg = mdp::decode_output(words.data());
  mdp::Pixel color;
  color.c0 = mdp::expand((cfg.bg_color >> 20) & 0x3FF, 10);
  color.c1 = mdp::expand((cfg.bg_color >> 10) & 0x3FF, 10);
  color.c2 = mdp::expand(cfg.bg_color & 0x3FF, 10);
  if (cfg.csc_en) color = mdp::apply_csc(cfg.csc, color);
  return {{uint32_t(color.c0 >> 2), uint32_t(color.c1 >> 2), uint32_t(color.c2 >> 2)}};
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
      // Write only the gamma entries that the frames look up, each with the
      // value of a whole random table, since the others carry no check. The
      // model reports any use of an entry never written.
      if (out[port].gamma_en) {
        std::array<uint32_t, 3> entries = gamma_entries(port, out[port]);
        for (int channel = 0; channel < 3; ++channel) {
          std::vector<uint32_t> table = random_gamma(bench.rng);
          bench.write(MDP_GAMMA(uint32_t(port), uint32_t(channel), entries[channel]), table[entries[channel]]);
        }
        log().info("program %d, output %d: gamma entries %u %u %u", index, port, entries[0], entries[1], entries[2]);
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
