// Containment of bus errors, mid-frame writes and rejected programs

#include <cinttypes>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"

using namespace tb;

namespace {

struct Program {
  OutputSetup out[2];
  LayerSetup layer[4];
  std::string text[4];
};

Program make_program(Bench& bench, const Program* previous, double scale_chance) {
  Rng& rng = bench.rng;
  Program program;
  for (int port = 0; port < 2; ++port) {
    if (previous) {
      program.out[port] = previous->out[port];
    } else {
      program.out[port] = random_timing(rng, port == 0 ? 640 : 320, port == 0 ? 8 : 6, bench.opt.core_period_ps,
                                        bench.opt.port_period_ps[port], port == 0 ? 320 : 160);
    }
    random_post(rng, program.out[port]);
    program.out[port].gamma_en = false;
  }
  // G0 and V0 on output 0, G1 and V1 on either output
  int g1_owner = int(rng.range(0, 1));
  int v1_owner = int(rng.range(0, 1));
  for (int layer = 0; layer < 4; ++layer) {
    int owner = layer % 2 == 0 ? 0 : (layer == 1 ? g1_owner : v1_owner);
    if (previous && previous->layer[layer].owner != owner && previous->layer[layer].owner != MDP_OWNER_NONE)
      owner = previous->layer[layer].owner;
    RandomLayer random;
    if (layer < 2) {
      random = random_graphics_layer(bench, owner, layer, program.out[owner], random_ring(rng, layer * 12, 12, 1, 2),
                                     Placement::kAny, program.out[owner].hact / 2);
      if (random.setup.fmt == MDP_FMT_INDEX8) bench.write_clut(layer, random_clut(rng));
    } else {
      random = random_video_layer(bench, owner, layer, program.out[owner], layer * 12, 12, Placement::kAny, scale_chance);
      if (random.setup.scale_en) write_scaler(bench, layer - 2, random_scaler(rng));
    }
    program.layer[layer] = random.setup;
    program.text[layer] = random.text;
  }
  return program;
}

void write_program(Bench& bench, const Program& program) {
  for (int port = 0; port < 2; ++port) bench.program_output(port, program.out[port]);
  for (int layer = 0; layer < 4; ++layer) bench.program_layer(layer, program.layer[layer]);
}

// One program that breaks a checker rule
std::string write_bad_program(Bench& bench, const Program& good, int* owner) {
  Rng& rng = bench.rng;
  Program bad = good;
  int layer = int(rng.range(0, 3));
  LayerSetup& s = bad.layer[layer];
  *owner = s.owner;
  std::string what;
  int pick = int(rng.range(0, 9));
  if (layer >= 2 && rng.chance(0.5)) pick = 10 + int(rng.range(0, 4));
  switch (pick) {
    case 0:
      s.pitch0 = (uint32_t(s.crop_x + s.crop_w) * uint32_t(mdp::format_bytes(s.fmt)) - 1u) & ~31u;
      what = "pitch below the row";
      break;
    case 1:
      s.base0 += 16;
      what = "base not a multiple of 32";
      break;
    case 2:
      s.fetch_budget = 16;
      what = "fetch budget";
      break;
    case 3:
      s.ring[0].base = 47;
      s.ring[0].size = 4;
      what = "ring past the buffer";
      break;
    case 4:
      s.ring[0].high = 4 * s.ring[0].size + 1;
      what = "threshold above the ring";
      break;
    case 5:
      bad.out[*owner].commit_line = bad.out[*owner].vtotal0 - 2;
      what = "commit line too late";
      break;
    case 6:
      bad.out[*owner].hact += 1;
      what = "odd HACT";
      break;
    case 7:
      s.win_w = 0;
      what = "empty window";
      break;
    case 8:
      s.fmt = layer < 2 ? MDP_FMT_NV12 : MDP_FMT_INDEX8;
      what = layer < 2 ? "video format on a graphics layer" : "INDEX8 on a video layer";
      break;
    case 10:
      s.scale_en = true;
      s.hstep = rng.chance(0.5) ? 0xFFF : 0x40001;
      what = "step out of range";
      break;
    case 11:
      s.fmt = MDP_FMT_NV21;
      s.field_fetch = true;
      what = "FIELD_FETCH with a 4:2:0 format";
      break;
    case 12:
      s.fmt = MDP_FMT_P010;
      s.base1 = (s.base0 + 0x100000u) | 16u;
      s.pitch1 = 32;
      s.ring[1] = ring_of(s.ring[0].base, 1);
      what = "a chroma plane with a bad base, pitch and ring";
      break;
    case 13:
      s.scale_en = false;
      s.win_w = s.crop_w + 1;
      what = "window larger than the crop without scaling";
      break;
    default:
      bad.out[*owner].line_budget = 1;
      what = "line budget";
      break;
  }
  write_program(bench, bad);
  return what;
}

}  // namespace

// Each seed mixes read errors on random beats, stray IDs, random shadow writes
// in mid-frame, rejected programs and new programs, with layers partly or
// wholly off screen; every frame is checked under the containment rules
TOP_TEST(errors) {
  BenchOptions opt = args.options();
  Bench bench(opt);
  Rng& rng = bench.rng;
  bench.axi.cfg.latency_min_ns = 100.0;
  bench.axi.cfg.latency_max_ns = 800.0;
  bench.axi.cfg.bandwidth_gbps = 16.0;
  bench.axi.cfg.arready_probability = 0.8;
  bench.axi.cfg.rgap_probability = 0.1;
  bench.write(MDP_QOS, 0x00000F31);

  double scale_chance = args.get_double("video_scale", 0.6);
  Program program = make_program(bench, nullptr, scale_chance);
  for (int layer = 0; layer < 4; ++layer)
    log().info("%s%d: %s", layer < 2 ? "G" : "V", layer % 2, program.text[layer].c_str());
  write_program(bench, program);
  bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));
  if (!bench.model().active_output(0).port.enable || !bench.model().active_output(1).port.enable) {
    log().error("the first program was not taken");
    return bench.finish(args.name);
  }
  bench.run_frames(0, 1);

  bench.faults.burst_probability = args.get_double("fault_rate", 0.1);
  int rounds = int(args.get("rounds", 8));
  for (int round = 0; round < rounds; ++round) {
    int action = int(rng.range(0, 5));
    uint64_t frame_cycles = uint64_t(program.out[0].vtotal0) * uint64_t(program.out[0].htotal / 2) *
                            bench.opt.port_period_ps[0] / bench.opt.core_period_ps;
    bench.run_cycles(uint64_t(rng.range(0, int64_t(frame_cycles))));
    switch (action) {
      case 0: {
        // Shadow writes that no GO follows, then the good program again
        int count = int(rng.range(1, 6));
        for (int i = 0; i < count; ++i) {
          uint32_t layer = uint32_t(rng.range(0, 3));
          bool on_layer = rng.chance(0.5);
          uint32_t bank = on_layer ? MDP_LAYER_BASE(layer) : MDP_OUT_BASE(uint32_t(rng.range(0, 1)));
          uint32_t offset = 4u * uint32_t(rng.range(0, on_layer && layer >= 2 ? 29 : 16));
          bench.write(bank + offset, rng.u32());
        }
        log().info("round %d: %d shadow writes without GO", round, count);
        bench.flush();
        bench.run_cycles(uint64_t(rng.range(0, int64_t(frame_cycles))));
        write_program(bench, program);
        break;
      }
      case 1: {
        int owner = 0;
        std::string what = write_bad_program(bench, program, &owner);
        log().info("round %d: program with %s for output %d", round, what.c_str(), owner);
        bench.go(MDP_GO_OUT(uint32_t(owner)));
        bench.wait_go_done(owner);
        if (bench.last_outcome(owner) != mdp::Model::Outcome::kRejected)
          log().info("round %d: the model took the program", round);
        write_program(bench, program);
        break;
      }
      case 2: {
        program = make_program(bench, &program, scale_chance);
        for (int layer = 0; layer < 4; ++layer)
          log().info("round %d: new %s%d: %s", round, layer < 2 ? "G" : "V", layer % 2, program.text[layer].c_str());
        write_program(bench, program);
        bench.commit_each(MDP_GO_OUT(0) | MDP_GO_OUT(1));
        break;
      }
      case 3: {
        uint32_t id = uint32_t(rng.range(0, 7));
        log().info("round %d: stray beat with ID %u", round, id);
        bench.axi.request_stray(id);
        break;
      }
      default:
        log().info("round %d: errors only", round);
        break;
    }
    bench.run_frames(0, 1);
  }

  // Clean frames after the last error
  bench.faults.burst_probability = 0.0;
  bench.run_frames(0, 3);
  if (bench.sink[1]->running()) bench.run_frames(1, 1);
  bench.check_status();
  log().info("errors: %" PRIu64 " faults injected", bench.faults_injected());
  return bench.finish(args.name);
}

// Every shadow register of output 0 and of both graphics layers written with a
// random value in mid-frame, with no GO: the frames must not change
TOP_TEST(shadow_writes) {
  Bench bench(args.options());
  Rng& rng = bench.rng;
  const BenchOptions& opt = bench.opt;
  OutputSetup out = timing_small(320, 480, 6, 12, 4, opt.core_period_ps, opt.port_period_ps[0]);
  out.csc_en = true;
  out.dither = MDP_DITHER_8;
  out.bg_color = MDP_COLOR(200, 300, 400);
  out.underflow_color = MDP_COLOR(1023, 0, 1023);
  fill_surface(bench, 0x10000000, pitch_for(MDP_FMT_RGBA8888, 200), 200 * 4, 6, 4, 0);
  fill_surface(bench, 0x30000000, pitch_for(MDP_FMT_RGB565, 100), 100 * 2, 6, 2, 3);
  LayerSetup g0 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_RGBA8888, 0x10000000, 200, 4, 60, 1, ring_of(0, 8));
  g0.crop_y = 1;
  g0.alpha_mode = MDP_ALPHA_COMBINED;
  g0.global_alpha = 0x7F;
  g0.dst_key_en = true;
  g0.dst_key = MDP_KEY(200 >> 2, 300 >> 2, 400 >> 2);
  LayerSetup g1 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_RGB565, 0x30000000, 100, 6, 10, 0, ring_of(16, 4));
  g1.zorder = 1;
  g1.global_alpha = 0xA0;
  bench.program_output(0, out);
  bench.program_layer(0, g0);
  bench.program_layer(1, g1);
  bench.bring_up(MDP_GO_OUT(0));
  bench.run_frames(0, 1);

  std::vector<uint32_t> registers;
  for (uint32_t offset = 0; offset < 0x5C; offset += 4) registers.push_back(MDP_OUT_BASE(0) + offset);
  for (uint32_t layer = 0; layer < 2; ++layer) {
    for (uint32_t offset = 0; offset <= 0x40; offset += 4) registers.push_back(MDP_LAYER_BASE(layer) + offset);
  }
  uint64_t frame_cycles = uint64_t(out.vtotal0) * uint64_t(out.htotal / 2) * opt.port_period_ps[0] / opt.core_period_ps;
  for (uint32_t addr : registers) {
    uint64_t bad = bench.frames_bad(0);
    bench.run_to_line(0, out.commit_line + 1);
    bench.run_cycles(uint64_t(rng.range(0, int64_t(frame_cycles) / 2)));
    bench.write(addr, rng.u32());
    bench.flush();
    bench.run_frames(0, 2);
    if (bench.frames_bad(0) != bad) log().error("a write of shadow register 0x%03x without GO changed the frames", addr);
  }

  // Programs that the checker rejects, written with GO in mid-frame
  for (int round = 0; round < int(args.get("rejects", 6)); ++round) {
    LayerSetup bad = g0;
    bad.crop_x = int(rng.range(0, 100));
    bad.crop_y = int(rng.range(0, 2));
    bad.crop_w = int(rng.range(1, 100));
    bad.win_w = bad.crop_w;
    bad.win_x = int(rng.range(-20, 300));
    bad.win_y = int(rng.range(-2, 5));
    bad.global_alpha = int(rng.range(0, 255));
    bad.fmt = MDP_FMT_ARGB8888;
    bad.base0 += 8;
    bench.run_to_line(0, out.commit_line + 1);
    bench.run_cycles(uint64_t(rng.range(0, int64_t(frame_cycles) / 2)));
    log().info("round %d: rejected program for G0 with GO in mid-frame", round);
    bench.program_layer(0, bad);
    bench.go(MDP_GO_OUT(0));
    bench.wait_go_done(0);
    bench.run_frames(0, 2);
  }

  // The program written back whole still matches the active banks
  bench.program_output(0, out);
  bench.program_layer(0, g0);
  bench.program_layer(1, g1);
  bench.go(MDP_GO_OUT(0));
  bench.wait_go_done(0);
  bench.run_frames(0, 2);
  bench.check_status();
  return bench.finish(args.name);
}
