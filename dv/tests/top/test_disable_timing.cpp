// Disabling commits with timings outside rules 0 and 1

#include <cinttypes>
#include <functional>
#include <string>
#include <vector>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"

using namespace tb;

namespace {

struct Scene {
  OutputSetup out[2];
  std::vector<std::pair<int, LayerSetup>> layers;
};

// A disabling program of one output: the running program with ENABLE 0 and
// timing fields that rule 0 or rule 1 rejects on an enabled output
struct DisableCase {
  const char* name;
  int port;
  std::function<void(OutputSetup&)> timing;
  // Layer changes carried by the same commit
  std::function<void(Scene&)> layers;
};

void set_line(OutputSetup& out, int hact, int htotal) {
  out.hact = hact;
  out.htotal = htotal;
  out.hsync_start = hact + 20;
  out.hsync_end = hact + 60;
}

std::vector<DisableCase> disable_cases() {
  std::vector<DisableCase> cases;
  // Output 0 on a 4,000-pixel line
  cases.push_back({"odd_hact_htotal", 0,
                   [](OutputSetup& o) {
                     set_line(o, 3839, 3999);
                     o.hsync_start = 3861;
                     o.hsync_end = 3901;
                   },
                   nullptr});
  cases.push_back({"interlaced_bad", 0,
                   [](OutputSetup& o) {
                     o.interlaced = true;
                     o.htotal += 2;
                     o.vtotal1 = 0;
                   },
                   nullptr});
  cases.push_back({"all_zero", 0,
                   [](OutputSetup& o) {
                     o.hact = o.htotal = o.hsync_start = o.hsync_end = 0;
                     o.vact = o.vtotal0 = o.vtotal1 = o.vsync_start = o.vsync_end = 0;
                     o.commit_line = 0;
                   },
                   nullptr});

  // Output 1 on an 800-pixel line
  cases.push_back({"out1_hact_8190", 1, [](OutputSetup& o) { set_line(o, 8190, 8400); }, nullptr});
  cases.push_back({"out1_odd_hact_htotal", 1, [](OutputSetup& o) { set_line(o, 639, 801); }, nullptr});
  cases.push_back({"out1_hact_1", 1, [](OutputSetup& o) { set_line(o, 1, 3); }, nullptr});
  cases.push_back({"out1_vact_0", 1, [](OutputSetup& o) { o.vact = 0; }, nullptr});
  cases.push_back({"out1_vact_over_vtotal", 1, [](OutputSetup& o) { o.vact = o.vtotal0 + 6; }, nullptr});
  cases.push_back({"out1_syncs_outside", 1,
                   [](OutputSetup& o) {
                     o.hsync_start = o.htotal + 100;
                     o.hsync_end = o.hact - 2;
                     o.vsync_start = o.vtotal0 + 3;
                     o.vsync_end = 1;
                   },
                   nullptr});
  cases.push_back({"out1_commit_line_active", 1, [](OutputSetup& o) { o.commit_line = 1; }, nullptr});
  cases.push_back({"out1_commit_line_past_vtotal", 1, [](OutputSetup& o) { o.commit_line = 65535; }, nullptr});

  // Output 0 wider than 3840 after its 4,000-pixel line
  cases.push_back({"hact_4096", 0, [](OutputSetup& o) { set_line(o, 4096, 4400); }, nullptr});
  cases.push_back({"hact_8190", 0, [](OutputSetup& o) { set_line(o, 8190, 8400); }, nullptr});
  cases.push_back({"hact_8190_windows_past_3840", 0, [](OutputSetup& o) { set_line(o, 8190, 8400); },
                   [](Scene& s) {
                     for (auto& layer : s.layers) {
                       if (layer.second.owner == MDP_OWNER_OUT0) layer.second.win_x += 4000;
                     }
                   }});
  cases.push_back({"hact_8190_background_only", 0, [](OutputSetup& o) { set_line(o, 8190, 8400); },
                   [](Scene& s) {
                     for (auto& layer : s.layers) {
                       if (layer.second.owner == MDP_OWNER_OUT0) layer.second.owner = MDP_OWNER_NONE;
                     }
                   }});
  return cases;
}

// Both outputs with two layers each; V0 is scaled and V1 reaches the right edge
Scene make_scene(Bench& bench) {
  const BenchOptions& opt = bench.opt;
  Scene scene;
  scene.out[0] = timing_small(3840, 4000, 2, 6, 4, opt.core_period_ps, opt.port_period_ps[0]);
  scene.out[0].bg_color = MDP_COLOR(120, 340, 560);
  scene.out[0].underflow_color = MDP_COLOR(1023, 0, 1023);
  scene.out[1] = timing_small(640, 800, 4, 8, 4, opt.core_period_ps, opt.port_period_ps[1]);
  scene.out[1].bg_color = MDP_COLOR(700, 80, 300);
  scene.out[1].underflow_color = MDP_COLOR(0, 1023, 0);

  LayerSetup g0 = noise_graphics_layer(bench, MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 512, 2, ring_of(0, 4));
  g0.win_x = 64;
  g0.alpha_mode = MDP_ALPHA_PIXEL;
  VideoSurface nv12 = video_surface(bench, MDP_FMT_NV12, 128, 2);
  LayerSetup v0 = video_layer(MDP_OWNER_OUT0, nv12, 0, 0, 128, 2, 3840 - 256, 0, 256, 2, ring_of(4, 2), ring_of(6, 2));
  v0.zorder = 1;
  v0.csc = csc_bt709_limited(8);
  v0.csc_en = true;

  LayerSetup g1 = noise_graphics_layer(bench, MDP_OWNER_OUT1, MDP_FMT_RGB565, 400, 4, ring_of(8, 2));
  g1.win_x = 10;
  VideoSurface yuy2 = video_surface(bench, MDP_FMT_YUY2, 320, 4);
  LayerSetup v1 = video_layer(MDP_OWNER_OUT1, yuy2, 0, 0, 320, 4, 640 - 320, 0, 320, 4, ring_of(10, 2));
  v1.zorder = 1;
  v1.csc = csc_bt709_limited(8);
  v1.csc_en = true;

  scene.layers = {{0, g0}, {2, v0}, {1, g1}, {3, v1}};
  return scene;
}

uint64_t frame_cycles(const Bench& bench, int port, const OutputSetup& out) {
  return uint64_t(out.vtotal0) * uint64_t(out.htotal / 2) * bench.opt.port_period_ps[port] / bench.opt.core_period_ps;
}

struct PortTally {
  uint64_t checked = 0;
  uint64_t bad = 0;
  uint64_t underflow = 0;
  uint64_t timing = 0;
};

PortTally tally(const Bench& bench, int port) {
  return {bench.frames_checked(port), bench.frames_bad(port), bench.underflow_pixels(port),
          bench.sink[port]->timing_errors()};
}

// Run one case and give the errors it added
int run_case(Bench& bench, Scene& scene, const DisableCase& c, int frames_off) {
  int errors = bench.errors();
  int port = c.port;
  int other = 1 - port;
  PortTally other_before = tally(bench, other);
  uint64_t start_cycle = bench.cycle();

  // Disable the output, its layers still owned by it unless the case says otherwise
  Scene off = scene;
  off.out[port].enable = false;
  c.timing(off.out[port]);
  if (c.layers) c.layers(off);
  log().info("case %s: output %d disabled with %s", c.name, port, describe(off.out[port]).c_str());
  bench.program_output(port, off.out[port]);
  for (size_t n = 0; n < off.layers.size(); ++n) {
    if (c.layers && (scene.layers[n].second.owner == port || off.layers[n].second.owner == port))
      bench.program_layer(off.layers[n].first, off.layers[n].second);
  }
  bench.go(MDP_GO_OUT(uint32_t(port)));
  bench.wait_go_done(port);
  if (bench.last_outcome(port) != mdp::Model::Outcome::kCommitted)
    log().error("case %s: the disabling program of output %d was not committed", c.name, port);

  // Run on with the output disabled
  bench.run_cycles(uint64_t(frames_off) * frame_cycles(bench, port, scene.out[port]));
  if (!bench.sink[port]->idle()) log().error("case %s: port %d still runs after its disabling commit", c.name, port);
  uint32_t status = bench.read(MDP_COMMIT_STATUS);
  if (status & MDP_COMMIT_STATUS_RUNNING(uint32_t(port)))
    log().error("case %s: COMMIT_STATUS 0x%08x shows port %d running while it is idle", c.name, status, port);

  // Enable it again with the running program
  PortTally own_before = tally(bench, port);
  log().info("case %s: output %d enabled again", c.name, port);
  bench.program_output(port, scene.out[port]);
  for (size_t n = 0; n < scene.layers.size(); ++n) {
    if (c.layers && (scene.layers[n].second.owner == port || off.layers[n].second.owner == port))
      bench.program_layer(scene.layers[n].first, scene.layers[n].second);
  }
  bench.bring_up(MDP_GO_OUT(uint32_t(port)));
  if (bench.last_outcome(port) != mdp::Model::Outcome::kCommitted)
    log().error("case %s: the enabling program of output %d was not committed", c.name, port);
  bench.run_frames(port, 2);

  // Frames of both outputs against the model
  PortTally own_after = tally(bench, port);
  PortTally other_after = tally(bench, other);
  if (own_after.checked < own_before.checked + 2 || own_after.bad != own_before.bad)
    log().error("case %s: output %d showed %" PRIu64 " frames equal to the model after its enabling commit, %" PRIu64
                " bad",
                c.name, port, own_after.checked - own_before.checked - (own_after.bad - own_before.bad),
                own_after.bad - own_before.bad);
  // The other output shows every frame whose time lies inside the case
  uint64_t other_frames = (bench.cycle() - start_cycle) / frame_cycles(bench, other, scene.out[other]);
  uint64_t other_checked = other_after.checked - other_before.checked;
  if (other_checked + 1 < other_frames || other_after.bad != other_before.bad ||
      other_after.underflow != other_before.underflow || other_after.timing != other_before.timing ||
      !bench.sink[other]->running())
    log().error("case %s: output %d disturbed: %" PRIu64 " frames checked in %" PRIu64 " frame times, %" PRIu64
                " bad, %" PRIu64 " underflow pixels, %" PRIu64 " timing errors, port %s",
                c.name, other, other_checked, other_frames, other_after.bad - other_before.bad,
                other_after.underflow - other_before.underflow, other_after.timing - other_before.timing,
                bench.sink[other]->running() ? "running" : "idle");
  int added = bench.errors() - errors;
  log().info("case %s: %s", c.name, added ? "FAILED" : "passed");
  return added;
}

}  // namespace

// Both outputs run enabled programs with two layers each. Each case commits,
// on one output, a disabling program whose timing breaks rule 0 or 1 with
// the output's layers still enabled, runs several frame times, and enables
// the output again. Every frame of both outputs is compared with the model,
// and any assertion of the design ends the test.
TOP_TEST(disable_timing) {
  BenchOptions opt = args.options();
  Bench bench(opt);
  Scene scene = make_scene(bench);
  int frames_off = int(args.get("frames_off", 3));
  std::string only = args.params.count("case") ? args.params.at("case") : "";

  log().info("output 0: %s", describe(scene.out[0]).c_str());
  log().info("output 1: %s", describe(scene.out[1]).c_str());
  bring_up_both(bench, scene.out[0], scene.out[1], scene.layers);
  bench.run_frames(0, 1);
  bench.run_frames(1, 1);

  std::vector<std::string> failed;
  int run = 0;
  for (const DisableCase& c : disable_cases()) {
    if (!only.empty() && only != c.name) continue;
    ++run;
    if (run_case(bench, scene, c, frames_off) > 0) failed.push_back(c.name);
  }
  if (run == 0) log().error("no case named '%s'", only.c_str());
  std::string list;
  for (const auto& name : failed) list += " " + name;
  log().info("%d cases run, failing cases:%s", run, failed.empty() ? " none" : list.c_str());
  bench.check_status();
  return bench.finish(args.name);
}
