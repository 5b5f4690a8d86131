// Each clock domain reset alone in mid-traffic

#include <cinttypes>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"
#include "tb_wb.h"
#include "top_reset.h"

using namespace tb;

namespace {

struct Scene {
  OutputSetup out[2];
  LayerSetup layer[2];
};

Scene make_scene(Bench& bench) {
  const BenchOptions& opt = bench.opt;
  Scene scene;
  scene.out[0] = timing_small(320, 480, 6, 12, 4, opt.core_period_ps, opt.port_period_ps[0]);
  scene.out[0].bg_color = MDP_COLOR(200, 400, 600);
  scene.out[0].underflow_color = MDP_COLOR(1023, 0, 1023);
  scene.out[1] = timing_small(192, 320, 4, 10, 4, opt.core_period_ps, opt.port_period_ps[1]);
  scene.out[1].bg_color = MDP_COLOR(20, 40, 60);
  scene.out[1].underflow_color = MDP_COLOR(0, 1023, 1023);
  fill_surface(bench, 0x10000000, pitch_for(MDP_FMT_ARGB8888, 320), 320 * 4, 6, 4, 0);
  fill_surface(bench, 0x30000000, pitch_for(MDP_FMT_ARGB1555, 160), 160 * 2, 4, 2, 0);
  // Rings of one segment, so that reads go on through the active lines
  scene.layer[0] = packed_layer(MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 0x10000000, 320, 6, 0, 0, ring_of(0, 1));
  scene.layer[1] = packed_layer(MDP_OWNER_OUT1, MDP_FMT_ARGB1555, 0x30000000, 160, 4, 16, 0, ring_of(8, 1));
  scene.layer[1].alpha_mode = MDP_ALPHA_PIXEL;
  return scene;
}

void program(Bench& bench, const Scene& scene) {
  for (int port = 0; port < 2; ++port) bench.program_output(port, scene.out[port]);
  for (int layer = 0; layer < 2; ++layer) bench.program_layer(layer, scene.layer[layer]);
}

// Run until port 0 is in the middle of its active lines with reads in flight
void to_mid_frame(Bench& bench, const Scene& scene) {
  bench.run_to_line(0, scene.out[0].vact / 2);
  bench.run_cycles(uint64_t(bench.rng.range(10, 150)));
  bench.run_until([&] { return bench.axi.in_flight() > 0; }, 20000, "reads in flight");
}

// An APB read in the first cycle after a reset ends: for the core its setup
// phase meets the first edge out of reset, for a port the next core edge
ApbOp first_access() {
  ApbOp op;
  op.addr = MDP_ID;
  op.guarded = false;
  op.done = [](const ApbOp&, const ApbResult& result) {
    log().info("first access after the reset: ID 0x%08x, %d wait states", result.rdata, result.waits);
  };
  return op;
}

void core_reset_with_access(Bench& bench, uint64_t cycles) {
  bench.flush();
  ApbOp op = first_access();
  op.not_before = bench.cycle() + 1 + cycles;
  bench.push(op);
  bench.core_reset(cycles);
}

void access_after_port_reset(Bench& bench, int port) {
  bench.on_release = [&bench, port](int released) {
    if (released != port_domain(port)) return;
    ApbOp op = first_access();
    op.not_before = bench.cycle();
    bench.push(op);
    bench.on_release = nullptr;
  };
}

}  // namespace

// Core reset alone in mid-frame with reads in flight: the ports keep their
// timing and show the underflow color; an APB access and a stray R beat meet
// the first cycle after the reset; a new program restores the frames (DR-4)
TOP_TEST(reset_core) {
  BenchOptions opt = args.options();
  Bench bench(opt);
  bench.axi.cfg.latency_min_ns = 200;
  bench.axi.cfg.latency_max_ns = 900;
  Scene scene = make_scene(bench);
  program(bench, scene);
  bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));
  bench.run_frames(0, 1);

  for (int round = 0; round < int(args.get("rounds", 3)); ++round) {
    to_mid_frame(bench, scene);
    uint64_t cycles = uint64_t(bench.rng.range(1, 20));
    log().info("round %d: core reset for %" PRIu64 " cycles with %d bursts in flight", round, cycles,
               bench.axi.in_flight());
    core_reset_with_access(bench, cycles);
    bench.run_until([&] { return bench.core_in_reset(); }, 1000, "the core reset");
    bench.axi.request_stray(1);
    bench.run_until([&] { return !bench.core_in_reset(); }, 1000, "the core reset release");
    bench.flush();

    // Timing runs on with the underflow color until a new program
    bench.run_frames(0, 2);
    bench.read(MDP_BUS_ERROR_COUNT(1));
    bench.check_status();
    program(bench, scene);
    bench.commit_each(MDP_GO_OUT(0) | MDP_GO_OUT(1));
    bench.run_frames(0, 2);
    bench.run_frames(1, 1);
  }
  bench.check_status();
  return bench.finish(args.name);
}

// One port reset alone in mid-frame: the port goes idle, restarts from its
// commit line with the active settings and shows correct frames; the other
// port never misses a pixel; an APB access follows the reset at once (DR-4)
TOP_TEST(reset_port) {
  int port = int(args.get("port", 0));
  Bench bench(args.options());
  Scene scene = make_scene(bench);
  program(bench, scene);
  bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));
  bench.run_frames(port, 1);

  for (int round = 0; round < int(args.get("rounds", 3)); ++round) {
    bench.run_to_line(port, scene.out[port].vact / 2);
    bench.run_cycles(uint64_t(bench.rng.range(10, 150)));
    bench.run_until([&] { return bench.axi.in_flight() > 0; }, 20000, "reads in flight");
    uint64_t cycles = uint64_t(bench.rng.range(1, 40));
    log().info("round %d: port %d reset for %" PRIu64 " port cycles", round, port, cycles);
    access_after_port_reset(bench, port);
    bench.port_reset(port, cycles);
    bench.run_frames(port, 3);
    bench.run_frames(1 - port, 1);
    bench.check_status();
  }
  return bench.finish(args.name);
}

// A one-cycle core reset with a port clock 18 times slower than the core:
// the port still sees it and keeps its settings (DR-4)
TOP_TEST(reset_core_short) {
  BenchOptions opt = args.options();
  opt.port_period_ps = {{40000, 3367}};
  Bench bench(opt);
  Scene scene = make_scene(bench);
  scene.out[0] = timing_small(128, 160, 4, 9, 4, opt.core_period_ps, opt.port_period_ps[0]);
  scene.out[0].underflow_color = MDP_COLOR(1023, 0, 1023);
  scene.layer[0] = packed_layer(MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 0x10000000, 128, 4, 0, 0, ring_of(0, 1));
  program(bench, scene);
  bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));
  bench.run_frames(0, 1);

  for (int round = 0; round < int(args.get("rounds", 3)); ++round) {
    bench.run_to_line(0, int(bench.rng.range(0, scene.out[0].vtotal0 - 1)));
    bench.run_cycles(uint64_t(bench.rng.range(0, 40)));
    log().info("round %d: one-cycle core reset at port 0 line %d", round, bench.sink[0]->frame_line());
    core_reset_with_access(bench, 1);
    bench.run_cycles(4);
    bench.flush();
    bench.run_frames(0, 1);
    program(bench, scene);
    bench.commit_each(MDP_GO_OUT(0) | MDP_GO_OUT(1));
    bench.run_frames(0, 2);
  }
  bench.check_status();
  return bench.finish(args.name);
}

// A core reset a few cycles after a commit that sends new port settings: the
// port loads the new settings or keeps the old ones, never a mix (DR-4)
TOP_TEST(reset_core_commit) {
  Bench bench(args.options());
  Scene scene = make_scene(bench);
  program(bench, scene);
  bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));
  bench.run_frames(0, 1);

  for (int delay = 1; delay <= 31; delay += 6) {
    // New timing on port 0
    Scene next = scene;
    next.out[0].htotal = scene.out[0].htotal + 8 * int(bench.rng.range(1, 8));
    next.out[0].hsync_start = scene.out[0].hsync_start + 4;
    next.out[0].hsync_end = scene.out[0].hsync_end + 6;
    next.out[0].line_budget = line_budget_for(next.out[0].htotal, bench.opt.core_period_ps, bench.opt.port_period_ps[0]);
    program(bench, next);
    bench.go(MDP_GO_OUT(0));
    bench.flush();
    bench.run_until([&] { return !bench.model().go_pending(0); }, 2000000, "the commit");
    bench.run_cycles(uint64_t(delay));
    log().info("core reset %d cycles after the commit-line event", delay);
    bench.core_reset(2);
    bench.run_cycles(10);
    bench.run_frames(0, 2);
    program(bench, scene);
    bench.commit_each(MDP_GO_OUT(0) | MDP_GO_OUT(1));
    bench.run_frames(0, 2);
  }
  bench.check_status();
  return bench.finish(args.name);
}

// A reset of port 0 while its frame start waits for the gamma table copy of
// a commit, with blender 0 captured at every frame start. A short reset
// early in the copy restarts the port before the copy ends, so its first
// commit-line event shares the waiting frame start: the capture taken there
// is done and bit-exact, nothing is skipped and FRAME_COUNT0 counts one
// start. A reset that outlasts the copy lets the start come while the port
// is held, and the restart's own frame start follows.
TOP_TEST(reset_port_copy) {
  Bench bench(args.options());
  Rng& rng = bench.rng;
  const BenchOptions& opt = bench.opt;
  SmallScene scene = small_scene(bench, 320, 12, 30);
  WbSetup capture = scene_capture(scene, MDP_FMT_ARGB8888);
  if (!show_scene(bench, scene) || !commit_capture(bench, capture, capture.out_h, 0)) {
    log().error("stopped: the scene or its capture was not committed");
    return bench.finish(args.name);
  }
  ResetWatch watch(bench);
  const mdp::PortCfg& cfg = bench.model().active_output(0).port;
  auto clear = [&] {
    const FrameSink& sink = *bench.sink[0];
    return !(sink.frame_line() == cfg.commit_line && sink.pair() < 40);
  };

  int rounds = int(args.get("rounds", 8));
  int short_rounds = 0;
  for (int round = 0; round < rounds; ++round) {
    bool outlast = round % 2 == 1;
    short_rounds += outlast ? 0 : 1;
    if (!bench.run_frames(0, 1)) break;
    uint64_t skips = bench.wb_skips();
    uint64_t done = bench.wb_frames_done();

    // Commit one new gamma entry at the next commit line
    bench.write(MDP_GAMMA(0, uint32_t(rng.range(0, 2)), uint32_t(rng.range(0, 1023))), uint32_t(rng.range(0, 4095)));
    bench.go(MDP_GO_OUT(0));
    bench.flush();
    if (!bench.run_until([&] { return !bench.model().go_pending(0); }, 400000, "the commit")) break;
    bench.run_cycles(uint64_t(rng.range(80, 300)));
    bench.run_until([&] { return bench.apb.idle() && clear(); }, 10000, "the reset point");

    // Reset for a few port clocks, or until past the end of the copy
    uint64_t port_clocks = uint64_t(rng.range(1, 16));
    if (outlast) {
      uint64_t left = bench.copy_end_hi(0) + 64 - bench.cycle();
      port_clocks = left * opt.core_period_ps / opt.port_period_ps[0] + uint64_t(rng.range(10, 300));
    }
    log().info("round %d: port 0 reset for %" PRIu64 " port clocks at cycle %" PRIu64 ", copy ends at cycles %" PRIu64
               " to %" PRIu64,
               round, port_clocks, bench.cycle(), bench.copy_end_lo(0), bench.copy_end_hi(0));
    watch.port = 0;
    watch.port_released = false;
    bench.port_reset(0, port_clocks);
    if (!bench.run_until([&] { return watch.port_released; }, 100000, "the port reset release")) break;
    uint64_t released = bench.cycle();
    watch.port = -1;
    settle_own_capture(bench, 0, released, round, 800);
    if (!bench.run_frames(0, 2)) break;
    bench.read(MDP_FRAME_COUNT(0));
    uint32_t status = bench.read(MDP_WB_STATUS);
    log().info("round %d: WB_STATUS 0x%02x, %" PRIu64 " frame starts skipped, %" PRIu64 " captures done", round, status,
               bench.wb_skips() - skips, bench.wb_frames_done() - done);
    if (!outlast && bench.wb_skips() != skips)
      log().error("round %d: a frame start was skipped around a reset that the shared frame start covers", round);
    clear_status(bench);
  }

  log().info("%" PRIu64 " of %d short resets shared the waiting frame start", bench.shared_starts(0), short_rounds);
  if (bench.shared_starts(0) != uint64_t(short_rounds))
    log().error("%" PRIu64 " first commit-line events shared a waiting frame start, expected %d", bench.shared_starts(0),
                short_rounds);
  if (bench.wb_frames_done() != bench.wb_frames_exact())
    log().error("%" PRIu64 " of %" PRIu64 " captures done are not bit-exact",
                bench.wb_frames_done() - bench.wb_frames_exact(), bench.wb_frames_done());
  return finish_wb(bench, args.name, "reset_port_copy");
}
