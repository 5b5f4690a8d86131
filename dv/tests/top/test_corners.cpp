// Corner cases of the requirements

#include <algorithm>
#include <cinttypes>
#include <vector>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"

using namespace tb;

namespace {

// Output 0 with one layer, output 1 with another
void basic_scene(Bench& bench, OutputSetup& out0, OutputSetup& out1, LayerSetup& g0, LayerSetup& g1) {
  const BenchOptions& opt = bench.opt;
  out0 = timing_small(256, 400, 6, 12, 4, opt.core_period_ps, opt.port_period_ps[0]);
  out0.bg_color = MDP_COLOR(300, 600, 900);
  out0.underflow_color = MDP_COLOR(1023, 0, 1023);
  out1 = timing_small(128, 200, 4, 10, 4, opt.core_period_ps, opt.port_period_ps[1]);
  out1.bg_color = MDP_COLOR(30, 60, 90);
  out1.underflow_color = MDP_COLOR(0, 1023, 0);
  fill_surface(bench, 0x10000000, pitch_for(MDP_FMT_ARGB8888, 256), 256 * 4, 6, 4, 0);
  fill_surface(bench, 0x30000000, pitch_for(MDP_FMT_RGB565, 128), 128 * 2, 4, 2, 0);
  // Rings of one segment, so that reads go on through the active lines
  g0 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 0x10000000, 256, 6, 0, 0, ring_of(0, 1));
  g0.alpha_mode = MDP_ALPHA_PIXEL;
  g1 = packed_layer(MDP_OWNER_OUT1, MDP_FMT_RGB565, 0x30000000, 128, 4, 0, 0, ring_of(8, 1));
  g1.fill_color = MDP_COLOR(1023, 1023, 0);
  g0.fill_color = MDP_COLOR(0, 0, 1023);
  bench.program_output(0, out0);
  bench.program_output(1, out1);
  bench.program_layer(0, g0);
  bench.program_layer(1, g1);
}

// Commit-line events of output 0 placed by its frame interrupt: the frame
// start follows the event by two cycles and raises FRAME0 in the cycle after
struct EventClock {
  Bench& bench;
  uint64_t last = 0;
  uint64_t period = 0;

  explicit EventClock(Bench& b) : bench(b) {}
  // Run to the next placed event
  uint64_t next() {
    uint64_t before = bench.placed_event(0).event;
    bench.run_until([&] { return bench.placed_event(0).valid && bench.placed_event(0).event != before; }, 400000,
                    "a commit-line event of output 0");
    uint64_t event = bench.placed_event(0).event;
    if (!bench.placed_event(0).exact) log().error("commit-line event of output 0 not placed exactly");
    last = event;
    return event;
  }
  void start() {
    bench.watch_irq(MDP_IRQ_FRAME(0));
    uint64_t first = next();
    period = next() - first;
  }
};

// Offsets from the event reached so far, and the ones still missing
struct Offsets {
  std::vector<int> seen;
  bool has(int offset) const { return std::find(seen.begin(), seen.end(), offset) != seen.end(); }
  std::vector<int> missing(int low, int high) const {
    std::vector<int> out;
    for (int offset = low; offset <= high; ++offset) {
      if (!has(offset)) out.push_back(offset);
    }
    return out;
  }
};

// One access aimed at a cycle of the next commit-line event, after a program
// whose GO is ready well before that event; returns the offset reached
int access_at_event(Bench& bench, EventClock& clock, int target, uint32_t addr, uint32_t data, const char* what,
                    uint32_t* committed_color) {
  clock.next();
  uint32_t color = MDP_COLOR(bench.rng.range(0, 1023), bench.rng.range(0, 1023), 512);
  bench.write(MDP_OUT_BG_COLOR(0), color);
  bench.go(MDP_GO_OUT(0));
  bench.flush();
  uint64_t ready = bench.model().verdict_ready_cycle();
  uint64_t expected = clock.last + clock.period;
  if (ready + 64 > expected) log().error("%s: GO ready at cycle %" PRIu64 ", too close to the event", what, ready);
  uint64_t completed = 0;
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  op.guarded = false;
  op.not_before = uint64_t(int64_t(expected) + target - 1);
  op.done = [&completed](const ApbOp&, const ApbResult& result) { completed = result.cycle; };
  bench.push(op);
  uint64_t event = clock.next();
  bench.flush();
  int offset = int(int64_t(completed) - int64_t(event));
  bool committed = bench.placed_event(0).committed;
  log().info("%s completed at cycle %" PRIu64 ", commit-line event at cycle %" PRIu64 " (frame start %" PRIu64
             "), offset %+d, GO %s at the event",
             what, completed, event, bench.placed_event(0).frame_start, offset,
             committed ? "committed" : "not committed");
  // A GO ready at the event commits there unless a write before it restarted the checker
  if (committed != (offset >= 0))
    log().error("%s at offset %+d: the harness %s the GO at the event", what, offset,
                committed ? "committed" : "did not commit");
  if (committed_color) *committed_color = color;
  bench.run_frames(0, 2);
  return offset;
}

// Step an access one cycle at a time across the event, from -10 to +10,
// and again for every offset in -8 to +8 not reached
template <typename Step>
void step_across(Offsets& offsets, Step step) {
  for (int target = -10; target <= 10; ++target) offsets.seen.push_back(step(target));
  for (int round = 0; round < 3; ++round) {
    for (int target : offsets.missing(-8, 8)) offsets.seen.push_back(step(target));
  }
  std::vector<int> missing = offsets.missing(-8, 8);
  for (int offset : missing) log().error("no access landed at offset %+d from the commit-line event", offset);
  if (offsets.has(0)) log().info("an access landed in the cycle of the commit-line event");
}

}  // namespace

// GO written in every cycle from ten before to ten after the commit-line
// event, while an earlier GO is ready. A GO before the event restarts the
// checker, so nothing commits there. A GO in the event's cycle is not part of
// the commit, which takes place and leaves the new GO pending, as does a GO
// after it. Every frame is checked against the model.
TOP_TEST(corner_go_commit_line) {
  Bench bench(args.options());
  OutputSetup out0, out1;
  LayerSetup g0, g1;
  basic_scene(bench, out0, out1, g0, g1);
  bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));
  bench.run_frames(0, 1);
  EventClock clock(bench);
  clock.start();
  log().info("commit-line events of output 0 every %" PRIu64 " cycles", clock.period);

  Offsets offsets;
  step_across(offsets, [&](int target) {
    int offset = access_at_event(bench, clock, target, MDP_GO, MDP_GO_OUT(0), "GO", nullptr);
    bench.wait_go_done(0);
    bench.read(MDP_GO);
    return offset;
  });
  bench.run_frames(0, 2);
  bench.check_status();
  return bench.finish(args.name);
}

// A shadow write in every cycle from ten before to ten after the commit-line
// event while GO is ready. Before the event the write restarts the checker
// and commits with the program at the next event. In the event's cycle and
// after it the commit takes the old value and the write stays in the shadow.
TOP_TEST(corner_write_commit_line) {
  Bench bench(args.options());
  OutputSetup out0, out1;
  LayerSetup g0, g1;
  basic_scene(bench, out0, out1, g0, g1);
  bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));
  bench.run_frames(0, 1);
  EventClock clock(bench);
  clock.start();

  Offsets offsets;
  step_across(offsets, [&](int target) {
    uint32_t color = MDP_COLOR(bench.rng.range(0, 1023), 700, 800);
    uint32_t committed = 0;
    int offset = access_at_event(bench, clock, target, MDP_OUT_BG_COLOR(0), color, "shadow write", &committed);
    uint32_t shadow = bench.read(MDP_OUT_BG_COLOR(0));
    if (shadow != color) log().error("BG_COLOR0 shadow reads 0x%08x after the write of 0x%08x", shadow, color);
    bench.wait_go_done(0);
    // Commit what stayed in the shadow before the next step
    bench.go(MDP_GO_OUT(0));
    bench.wait_go_done(0);
    bench.run_frames(0, 1);
    return offset;
  });
  bench.check_status();
  return bench.finish(args.name);
}

// SLVERR and DECERR on bursts' last beats (DR-2); frames after each hit are bit-exact
TOP_TEST(corner_last_beat) {
  Bench bench(args.options());
  OutputSetup out0, out1;
  LayerSetup g0, g1;
  basic_scene(bench, out0, out1, g0, g1);
  bench.axi.cfg.latency_min_ns = 100;
  bench.axi.cfg.latency_max_ns = 500;
  bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));
  bench.faults.burst_probability = 0.05;
  bench.faults.early_last = false;
  bench.faults.late_last = false;
  bench.faults.last_beat_only = true;
  bench.run_frames(0, int(args.get("frames", 8)));
  bench.faults.burst_probability = 0.0;
  bench.run_frames(0, 2);
  bench.run_frames(1, 1);
  bench.check_status();
  if (bench.faults_injected() == 0) log().error("no fault was injected");
  return bench.finish(args.name);
}

// Early and late RLAST (DR-2); the next burst is aligned again by RLAST
TOP_TEST(corner_rlast) {
  Bench bench(args.options());
  OutputSetup out0, out1;
  LayerSetup g0, g1;
  basic_scene(bench, out0, out1, g0, g1);
  bench.axi.cfg.latency_min_ns = 100;
  bench.axi.cfg.latency_max_ns = 500;
  bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));
  bench.faults.burst_probability = 0.05;
  bench.faults.slverr = false;
  bench.faults.decerr = false;
  bench.run_frames(0, int(args.get("frames", 8)));
  bench.faults.burst_probability = 0.0;
  bench.run_frames(0, 2);
  bench.run_frames(1, 1);
  bench.check_status();
  if (bench.faults_injected() == 0) log().error("no fault was injected");
  return bench.finish(args.name);
}

// Beats of IDs with nothing outstanding (DR-2): the named layer is hit, IDs
// 4 to 7 name no layer
TOP_TEST(corner_stray) {
  Bench bench(args.options());
  OutputSetup out0, out1;
  LayerSetup g0, g1;
  basic_scene(bench, out0, out1, g0, g1);
  bench.axi.cfg.latency_min_ns = 100;
  bench.axi.cfg.latency_max_ns = 400;
  bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));
  for (int round = 0; round < 8; ++round) {
    bench.run_cycles(uint64_t(bench.rng.range(100, 4000)));
    uint32_t id = uint32_t(round < 4 ? round : bench.rng.range(0, 7));
    log().info("stray beat with ID %u", id);
    bench.axi.request_stray(id);
    bench.run_frames(0, 1);
  }
  bench.run_frames(0, 2);
  bench.run_frames(1, 1);
  bench.check_status();
  return bench.finish(args.name);
}

// Interlaced output with an odd line total (fields of an odd and an even count) and a
// commit on every frame (DR-5), one layer fetching by field
TOP_TEST(corner_interlaced) {
  Bench bench(args.options());
  const BenchOptions& opt = bench.opt;
  OutputSetup out = timing_small(256, 400, 6, 12, 4, opt.core_period_ps, opt.port_period_ps[0]);
  int lead = min_lead_lines(out.htotal, opt.core_period_ps, opt.port_period_ps[0]);
  out.interlaced = true;
  out.vtotal0 = out.vact + lead + 1;
  out.vtotal0 += 1 - out.vtotal0 % 2;
  out.vtotal1 = out.vtotal0 + 1;
  out.vsync_start = 7;
  out.vsync_end = 9;
  out.commit_line = out.vtotal0 + out.vtotal1 - lead;
  out.underflow_color = MDP_COLOR(1023, 0, 1023);
  fill_surface(bench, 0x10000000, pitch_for(MDP_FMT_ARGB8888, 200), 200 * 4, 12, 4, 0);
  fill_surface(bench, 0x30000000, pitch_for(MDP_FMT_RGB888, 100), 100 * 3, 6, 3, 0);
  LayerSetup g0 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 0x10000000, 200, 6, 10, 0, ring_of(0, 4));
  g0.field_fetch = true;
  g0.alpha_mode = MDP_ALPHA_COMBINED;
  g0.global_alpha = 0xC0;
  LayerSetup g1 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_RGB888, 0x30000000, 100, 6, 120, 1, ring_of(8, 4));
  g1.zorder = 1;
  g1.global_alpha = 0x80;
  bench.program_output(0, out);
  bench.program_layer(0, g0);
  bench.program_layer(1, g1);
  bench.bring_up(MDP_GO_OUT(0));
  bench.run_frames(0, 2);

  int frames = int(args.get("frames", 6));
  for (int frame = 0; frame < frames; ++frame) {
    bench.write(MDP_OUT_BG_COLOR(0), MDP_COLOR(frame * 100, 1023 - frame * 100, 512));
    bench.write(MDP_LAYER_WIN_POS(1), MDP_PAIR(uint16_t(120 + 10 * frame), uint16_t(frame % 3)));
    bench.go(MDP_GO_OUT(0));
    bench.wait_go_done(0);
    bench.run_frames(0, 2);
  }
  bench.check_status();
  return bench.finish(args.name);
}

// Layers wholly off each edge fetch nothing; layers across each edge and corner are clipped
TOP_TEST(corner_offscreen) {
  Bench bench(args.options());
  OutputSetup out0, out1;
  LayerSetup g0, g1;
  basic_scene(bench, out0, out1, g0, g1);
  bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));
  struct Place {
    int x, y;
    const char* name;
  };
  const int w = g0.win_w;
  const int h = g0.win_h;
  const int screen_w = out0.hact;
  const int screen_h = out0.vact;
  const Place places[] = {
      {-w, 0, "wholly left"},          {screen_w, 0, "wholly right"},        {0, -h, "wholly above"},
      {0, screen_h, "wholly below"},   {-w - 100, -h - 3, "far above left"}, {-w / 2 - 1, 0, "across the left edge"},
      {screen_w - 37, 2, "across the right edge"}, {5, -3, "across the top"}, {7, screen_h - 2, "across the bottom"},
      {-33, -2, "across the top left"}, {screen_w - 65, screen_h - 1, "across the bottom right"},
      {-w + 1, screen_h - 1, "one pixel at the bottom left"}};
  for (const Place& place : places) {
    log().info("G0 %s at %d,%d", place.name, place.x, place.y);
    bench.write(MDP_LAYER_WIN_POS(0), MDP_PAIR(uint16_t(place.x), uint16_t(place.y)));
    bench.write(MDP_LAYER_WIN_POS(1), MDP_PAIR(uint16_t(-place.x / 2), uint16_t(place.y > 0 ? 3 : -2)));
    bench.commit_each(MDP_GO_OUT(0) | MDP_GO_OUT(1));
    bench.run_frames(0, 2);
  }
  bench.check_status();
  return bench.finish(args.name);
}
