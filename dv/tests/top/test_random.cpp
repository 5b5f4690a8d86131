// Seeded random programs of the graphics path

#include <array>
#include <cinttypes>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"

using namespace tb;

namespace {

struct Program {
  OutputSetup out[2];
  RandomLayer layer[4];
  bool clut[2] = {false, false};
  bool gamma[2] = {false, false};
  bool gamma_loaded[2] = {false, false};
  bool scaler[2] = {false, false};  // new coefficients for V0, V1
  bool scaler_loaded[2] = {false, false};
};

// Owners and layers of one random program
Program make_program(Bench& bench, const Program* previous, double scale_chance, double rotation_chance) {
  Rng& rng = bench.rng;
  Program program;
  for (int port = 0; port < 2; ++port) {
    bool new_timing = previous == nullptr || rng.chance(0.3);
    if (new_timing) {
      program.out[port] = random_timing(rng, port == 0 ? 512 : 320, port == 0 ? 8 : 6, bench.opt.core_period_ps,
                                        bench.opt.port_period_ps[port]);
    } else {
      program.out[port] = previous->out[port];
    }
    random_post(rng, program.out[port]);
    // Gamma tables hold random values until written
    bool written = previous && (previous->gamma[port] || previous->gamma_loaded[port]);
    program.gamma[port] = program.out[port].gamma_en && (!written || rng.chance(0.5));
    program.gamma_loaded[port] = written || program.gamma[port];
  }

  // Every layer with an owner among the two outputs and none, a ZORDER of
  // its own and a quarter of the buffer
  int owner[4];
  int zorder[4] = {0, 1, 2, 3};
  for (int layer = 0; layer < 4; ++layer) {
    owner[layer] = int(rng.range(0, 4)) < 4 ? int(rng.range(0, 1)) : MDP_OWNER_NONE;
    std::swap(zorder[layer], zorder[rng.range(0, layer)]);
  }
  for (int layer = 0; layer < 4; ++layer) {
    int out = owner[layer] == MDP_OWNER_NONE ? 0 : owner[layer];
    if (layer < 2) {
      RingSetup ring = random_ring(rng, layer * 12, 12, 2);
      program.layer[layer] =
          random_graphics_layer(bench, owner[layer], zorder[layer], program.out[out], ring, Placement::kAny, 4, rotation_chance);
      program.clut[layer] = program.layer[layer].setup.fmt == MDP_FMT_INDEX8;
      continue;
    }
    int v = layer - 2;
    program.layer[layer] =
        random_video_layer(bench, owner[layer], zorder[layer], program.out[out], layer * 12, 12, Placement::kAny, scale_chance,
                           rotation_chance);
    bool loaded = previous && previous->scaler_loaded[v];
    program.scaler[v] = program.layer[layer].setup.scale_en && (!loaded || rng.chance(0.25));
    program.scaler_loaded[v] = loaded || program.scaler[v];
  }
  return program;
}

void write_program(Bench& bench, const Program& program) {
  for (int port = 0; port < 2; ++port) {
    if (program.gamma[port]) {
      for (int channel = 0; channel < 3; ++channel) write_gamma(bench, port, channel, random_gamma(bench.rng));
    }
    bench.program_output(port, program.out[port]);
  }
  for (int layer = 0; layer < 4; ++layer) {
    if (layer < 2 && program.clut[layer]) bench.write_clut(layer, random_clut(bench.rng));
    if (layer >= 2 && program.scaler[layer - 2]) {
      std::string name;
      write_scaler(bench, layer - 2, random_scaler(bench.rng, &name));
      log().info("  V%d coefficients: %s", layer - 2, name.c_str());
    }
    bench.program_layer(layer, program.layer[layer].setup);
  }
}

}  // namespace

// Formats, crops, positions (partly and wholly off screen), keys, alpha modes,
// output matrix, gamma and dither, with new timings at some commits; the
// video layers add scaling, chroma modes, range mapping and layer matrices,
// and any layer may be rotated over a tiled surface
TOP_TEST(random) {
  BenchOptions opt = args.options();
  Rng setup_rng(opt.seed * 31 + 7);
  opt.port_period_ps = {{uint64_t(setup_rng.range(2500, 6000)), uint64_t(setup_rng.range(2500, 9000))}};
  Bench bench(opt);
  bench.axi.cfg.latency_min_ns = 80.0;
  bench.axi.cfg.latency_max_ns = 400.0;
  bench.axi.cfg.arready_probability = 0.9;
  bench.axi.cfg.rgap_probability = 0.05;
  bench.write(MDP_QOS, uint32_t(bench.rng.range(0, 0xFF)) | 0xF00);

  int programs = int(args.get("programs", 4));
  int frames = int(args.get("frames", 2));
  double scale_chance = args.get_double("video_scale", 0.6);
  double rotation_chance = args.get_double("rotation", 0.25);
  Program program = make_program(bench, nullptr, scale_chance, rotation_chance);
  for (int index = 0; index < programs; ++index) {
    if (index > 0) program = make_program(bench, &program, scale_chance, rotation_chance);
    log().info("program %d of %d", index + 1, programs);
    for (int port = 0; port < 2; ++port) log().info("  output %d: %s", port, describe(program.out[port]).c_str());
    for (int layer = 0; layer < 4; ++layer)
      log().info("  %s%d: %s", layer < 2 ? "G" : "V", layer % 2, program.layer[layer].text.c_str());
    write_program(bench, program);

    // Commit both outputs; a layer that changes owner commits on the second try
    if (index == 0) {
      bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));
    } else {
      bench.commit_each(MDP_GO_OUT(0) | MDP_GO_OUT(1));
    }
    uint32_t rejected = 0;
    for (int owner = 0; owner < 2; ++owner) {
      if (bench.last_outcome(owner) == mdp::Model::Outcome::kRejected) rejected |= 1u << owner;
    }
    if (rejected) bench.commit_each(rejected);

    // Run the program's frames on both ports at once, counted from the same
    // cycle, since a port counted after the other only repeats its frames
    std::array<uint64_t, 2> target{};
    for (int port = 0; port < 2; ++port) {
      if (bench.sink[port]->running()) target[port] = bench.sink[port]->frames_captured() + uint64_t(frames);
    }
    bench.run_until(
        [&] {
          return (bench.sink[0]->frames_captured() >= target[0] && bench.sink[1]->frames_captured() >= target[1]) ||
                 log().errors > 20000;
        },
        600000ull * uint64_t(frames), strf("%d frames of each port", frames).c_str());
  }
  bench.check_status();
  return bench.finish(args.name);
}
