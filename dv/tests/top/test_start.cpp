// Port start with GO pending

#include <cinttypes>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"

using namespace tb;

namespace {

struct Landed {
  uint64_t go = 0;
  std::vector<uint64_t> writes;
};

// Write with its completion cycle recorded
void write_noting(Bench& bench, uint32_t addr, uint32_t data, uint64_t not_before, uint64_t* completion) {
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  op.not_before = not_before;
  op.done = [completion](const ApbOp&, const ApbResult& result) { *completion = result.cycle; };
  bench.push(op);
}

// Check where the accesses of a start landed: GO before the first commit
// line when required, the other writes between that line and the first sync
void check_landing(Bench& bench, const char* what, const Landed& landed, bool go_before_event) {
  uint64_t event = bench.start_event_cycle(0);
  uint64_t seen = bench.start_seen_cycle(0);
  log().info("%s: first commit line at cycle %" PRIu64 ", first sync seen at cycle %" PRIu64 ", GO at cycle %" PRIu64,
             what, event, seen, landed.go);
  if (landed.go < event) {
    log().info("%s: GO was pending at the first commit line", what);
  } else if (go_before_event) {
    log().error("%s: GO completed at cycle %" PRIu64 ", after the first commit line", what, landed.go);
  } else {
    log().info("%s: GO completed after the first commit line", what);
  }
  for (uint64_t cycle : landed.writes) {
    if (cycle <= event + 8 || cycle >= seen)
      log().error("%s: a write completed at cycle %" PRIu64 ", not between the first commit line and the first sync",
                  what, cycle);
  }
  if (!bench.model().go_pending(0)) log().error("%s: GO no longer pending when the first sync showed", what);
  bench.read(MDP_GO);
}

}  // namespace

// A GO pending at a starting port's first commit line, with shadow writes
// landing after that line and before the port's first sync. The verdict
// cannot be ready at the first line, so the GO and the writes commit together
// at the next commit line, and every frame is checked against the model.
TOP_TEST(start_go_pending) {
  Bench bench(args.options());
  const BenchOptions& opt = bench.opt;

  // 1080p line whose first sync comes 1,004 pairs into the commit line
  OutputSetup out = timing_1080(8, 8, 4, opt.core_period_ps, opt.port_period_ps[0]);
  out.bg_color = MDP_COLOR(100, 200, 300);
  out.underflow_color = MDP_COLOR(1023, 0, 1023);
  fill_surface(bench, 0x10000000, pitch_for(MDP_FMT_ARGB8888, 256), 256 * 4, 8, 4, 0);
  LayerSetup g0 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 0x10000000, 256, 8, 64, 0, ring_of(0, 4));
  bench.program_output(0, out);
  bench.program_layer(0, g0);

  // Start by a commit, then GO and writes while the port starts
  bench.go(MDP_GO_OUT(0));
  bench.flush();
  bench.run_until([&] { return !bench.model().go_pending(0); }, 400000, "the first commit of output 0");
  if (!bench.port_starting(0)) log().error("port 0 started before the test could write its GO");
  uint64_t commit = bench.cycle();
  Landed landed;
  landed.writes.resize(2);
  bench.write(MDP_OUT_BG_COLOR(0), MDP_COLOR(600, 500, 400));
  write_noting(bench, MDP_GO, MDP_GO_OUT(0), 0, &landed.go);
  write_noting(bench, MDP_OUT_BG_COLOR(0), MDP_COLOR(900, 100, 50), commit + 300, &landed.writes[0]);
  write_noting(bench, MDP_LAYER_WIN_POS(0), MDP_PAIR(512, 2), commit + 600, &landed.writes[1]);
  bench.run_until([&] { return !bench.port_starting(0); }, 200000, "the first sync of port 0");
  bench.flush();
  check_landing(bench, "start by a commit", landed, false);
  bench.wait_go_done(0);
  bench.run_frames(0, 3);

  // Start after a port reset, with GO written during the reset
  log().info("port reset");
  uint64_t released = 0;
  bench.on_release = [&](int domain) {
    if (domain == port_domain(0)) released = bench.cycle();
  };
  uint64_t reset_clocks = 2000;
  uint64_t estimate = bench.cycle() + reset_clocks * opt.port_period_ps[0] / opt.core_period_ps;
  bench.port_reset(0, reset_clocks);
  landed = Landed();
  landed.writes.resize(2);
  bench.write(MDP_OUT_BG_COLOR(0), MDP_COLOR(20, 700, 20));
  write_noting(bench, MDP_GO, MDP_GO_OUT(0), estimate - 20, &landed.go);
  bench.run_until([&] { return released != 0; }, 200000, "the release of port 0");
  write_noting(bench, MDP_OUT_BG_COLOR(0), MDP_COLOR(40, 40, 1000), released + 400, &landed.writes[0]);
  write_noting(bench, MDP_LAYER_WIN_POS(0), MDP_PAIR(1000, 5), released + 800, &landed.writes[1]);
  bench.run_until([&] { return !bench.port_starting(0); }, 200000, "the first sync of port 0");
  bench.flush();
  if (landed.go >= released) log().error("GO completed at cycle %" PRIu64 ", after the port reset", landed.go);
  check_landing(bench, "start after a port reset", landed, true);
  bench.wait_go_done(0);
  bench.run_frames(0, 3);

  if (bench.frames_checked(0) < 6) log().error("only %" PRIu64 " frames checked", bench.frames_checked(0));
  bench.check_status();
  return bench.finish(args.name);
}

namespace {

// Output 0 with one layer on small timing, output 1 disabled
OutputSetup window_scene(Bench& bench) {
  const BenchOptions& opt = bench.opt;
  OutputSetup out = timing_small(256, 400, 6, 12, 4, opt.core_period_ps, opt.port_period_ps[0]);
  out.bg_color = MDP_COLOR(300, 600, 900);
  out.underflow_color = MDP_COLOR(1023, 0, 1023);
  fill_surface(bench, 0x10000000, pitch_for(MDP_FMT_ARGB8888, 256), 256 * 4, 6, 4, 0);
  LayerSetup g0 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 0x10000000, 256, 6, 0, 0, ring_of(0, 1));
  g0.alpha_mode = MDP_ALPHA_PIXEL;
  bench.program_output(0, out);
  bench.program_layer(0, g0);
  return out;
}

// Write at a cycle, its completion noted
void write_at_cycle(Bench& bench, uint32_t addr, uint32_t data, uint64_t cycle, uint64_t* completion) {
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  op.guarded = false;
  op.not_before = cycle - 1;
  op.done = [completion](const ApbOp&, const ApbResult& result) { *completion = result.cycle; };
  bench.push(op);
}

}  // namespace

// GO and a shadow write at cycles from just before the commit that starts an
// idle port to past its first commit-line event. The enabling commit restarts
// the checker, so the GO commits at the second commit line, and the first
// frame shows the enabling program. Events are placed by the frame interrupt.
TOP_TEST(start_go_window) {
  Bench bench(args.options());
  window_scene(bench);
  bench.bring_up(MDP_GO_OUT(0));
  bench.run_frames(0, 1);
  bench.watch_irq(MDP_IRQ_FRAME(0));
  uint32_t ctrl = bench.read(MDP_OUT_CTRL(0));

  const int offsets[] = {-2, -1, 0, 1, 2, 3, 5, 8, 12, 16, 20, 24, 28, 32, 36, 40, 44, 48, 52, 56, 60, 64, 72, 80, 96, 128, 160};
  int before_event = 0;
  int after_event = 0;
  int step = 0;
  for (int offset : offsets) {
    // Stop the port
    bench.write(MDP_OUT_CTRL(0), ctrl & ~MDP_OUT_CTRL_ENABLE);
    bench.go(MDP_GO_OUT(0));
    bench.wait_go_done(0);
    bench.run_until([&] { return bench.sink[0]->idle(); }, 400000, "port 0 to go idle");
    bench.run_cycles(200);

    // Enabling commit in cycle commit, then GO and a shadow write around it
    bench.write(MDP_OUT_CTRL(0), ctrl);
    bench.go(MDP_GO_OUT(0));
    bench.flush();
    uint64_t commit = bench.model().verdict_ready_cycle();
    uint64_t go_done = 0;
    uint64_t write_done = 0;
    uint32_t color = MDP_COLOR(bench.rng.range(0, 1023), bench.rng.range(0, 1023), 100);
    uint64_t first = uint64_t(int64_t(commit) + offset);
    if (step % 2 == 0) {
      write_at_cycle(bench, MDP_GO, MDP_GO_OUT(0), first, &go_done);
      write_at_cycle(bench, MDP_OUT_BG_COLOR(0), color, first + 2, &write_done);
    } else {
      write_at_cycle(bench, MDP_OUT_BG_COLOR(0), color, first, &write_done);
      write_at_cycle(bench, MDP_GO, MDP_GO_OUT(0), first + 2, &go_done);
    }
    ++step;
    bench.run_until([&] { return bench.port_starting(0); }, 400000, "the enabling commit of output 0");
    bench.run_until([&] { return !bench.port_starting(0); }, 400000, "the start of port 0");
    bench.flush();
    const Bench::PlacedEvent& placed = bench.placed_event(0);
    uint64_t event = placed.event;
    log().info("offset %+d: GO at cycle %" PRIu64 ", write at cycle %" PRIu64 ", commit due at cycle %" PRIu64
               ", first commit line at cycle %" PRIu64 " (%s), GO %s there",
               offset, go_done, write_done, commit, event, placed.exact ? "exact" : "not exact",
               placed.committed ? "committed" : "not committed");
    if (!placed.valid || !placed.start || !placed.exact) log().error("offset %+d: first event not placed exactly", offset);
    if (placed.committed) log().error("offset %+d: a GO committed at the first commit line", offset);
    if (go_done > commit && go_done < event) ++before_event;
    if (go_done >= event) ++after_event;
    bench.wait_go_done(0);
    bench.run_frames(0, 2);
  }
  log().info("GO between the enabling commit and the first commit line %d times, after it %d times", before_event,
             after_event);
  if (before_event < 4 || after_event < 2) log().error("the GO writes did not cover the start window");
  bench.check_status();
  return bench.finish(args.name);
}

// GO whose verdict turns ready across a port reset, its release and the
// first commit line after it, with output 0 enabled. A verdict ready by that
// event commits there, a later one at the next commit line.
TOP_TEST(start_reset_window) {
  Bench bench(args.options());
  const BenchOptions& opt = bench.opt;
  window_scene(bench);
  bench.bring_up(MDP_GO_OUT(0));
  bench.run_frames(0, 1);
  bench.watch_irq(MDP_IRQ_FRAME(0));

  uint64_t released = 0;
  bench.on_release = [&](int domain) {
    if (domain == port_domain(0)) released = bench.cycle();
  };
  const int targets[] = {-900, -300, -10, 0, 10, 20, 30, 40, 50, 60, 70, 80, 90, 100, 110, 120, 130, 140, 160, 200, 260};
  int before = 0;
  int after = 0;
  for (int target : targets) {
    // Reset in the active lines, far from the commit line
    bench.run_frames(0, 1);
    bench.run_to_line(0, 2);
    uint64_t reset_clocks = 800;
    uint64_t release = bench.cycle() + reset_clocks * opt.port_period_ps[0] / opt.core_period_ps;
    released = 0;
    bench.port_reset(0, reset_clocks);
    uint64_t write_done = 0;
    uint64_t go_done = 0;
    uint64_t go_at = uint64_t(int64_t(release) + target - int64_t(mdp::kCheckLatency));
    write_at_cycle(bench, MDP_OUT_BG_COLOR(0), MDP_COLOR(bench.rng.range(0, 1023), 500, 500), go_at - 2, &write_done);
    write_at_cycle(bench, MDP_GO, MDP_GO_OUT(0), go_at, &go_done);
    bench.run_until([&] { return released != 0; }, 400000, "the release of port 0");
    bench.run_until([&] { return !bench.port_starting(0); }, 400000, "the restart of port 0");
    bench.flush();
    const Bench::PlacedEvent& placed = bench.placed_event(0);
    int64_t ready = int64_t(go_done) + int64_t(mdp::kCheckLatency);
    log().info("target %+d: GO ready at cycle %" PRId64 ", released at cycle %" PRIu64 ", first commit line at cycle %" PRIu64
               " (%s), ready %+" PRId64 " from it, GO %s there",
               target, ready, released, placed.event, placed.exact ? "exact" : "not exact",
               ready - int64_t(placed.event), placed.committed ? "committed" : "not committed");
    if (!placed.valid || !placed.start || !placed.exact) log().error("target %+d: first event not placed exactly", target);
    if (placed.committed != (ready <= int64_t(placed.event)))
      log().error("target %+d: GO ready %+" PRId64 " from the first event %s there", target, ready - int64_t(placed.event),
                  placed.committed ? "committed" : "did not commit");
    int64_t distance = ready - int64_t(placed.event);
    if (distance <= 0 && distance >= -12) ++before;
    if (distance > 0 && distance <= 12) ++after;
    bench.wait_go_done(0);
    bench.run_frames(0, 2);
  }
  log().info("verdicts ready within 12 cycles before the first event %d times, after it %d times", before, after);
  if (before < 1 || after < 1) log().error("the verdicts did not land on both sides of the first commit-line event");
  bench.on_release = nullptr;
  bench.check_status();
  return bench.finish(args.name);
}

// GO whose verdict turns ready in every cycle from six before to six after
// the end of an owner's table copies: output 1 disabled with its gamma table
// written, and write-back disabled, whose scaler is copied at every commit.
// A commit while the copy runs restarts it and shares its COMMIT; the harness
// checks the cycle in which every COMMIT is raised on o_irq.
TOP_TEST(start_copy_window) {
  Bench bench(args.options());
  window_scene(bench);
  bench.bring_up(MDP_GO_OUT(0));
  bench.run_frames(0, 1);

  struct Owner {
    int owner;
    uint64_t length;
  };
  const Owner owners[] = {{1, mdp::kGammaDepth}, {mdp::kOwnerWb, 641}};
  for (const Owner& item : owners) {
    int owner = item.owner;
    bench.watch_irq(MDP_IRQ_COMMIT(uint32_t(owner)));
    for (int offset = -6; offset <= 6; ++offset) {
      uint64_t raised = bench.commits_raised(owner);
      // First commit: output 1's gamma written, write-back's scaler always copied
      if (owner == 1) {
        for (int channel = 0; channel < 3; ++channel)
          bench.write(MDP_GAMMA(1u, uint32_t(channel), uint32_t(bench.rng.range(0, 1023))), uint32_t(bench.rng.range(0, 4095)));
        bench.write(MDP_OUT_BG_COLOR(1), MDP_COLOR(bench.rng.range(0, 1023), 0, 0));
      } else {
        bench.write(MDP_WB_CTRL, 0);
      }
      bench.go(1u << owner);
      bench.flush();
      uint64_t commit = bench.model().verdict_ready_cycle();
      uint64_t end = commit + item.length;
      // Second GO ready at end + offset, the copy's last cycle being end
      uint64_t done = 0;
      uint64_t write_done = 0;
      uint64_t at = uint64_t(int64_t(end) + offset) - mdp::kCheckLatency;
      if (owner == 1) write_at_cycle(bench, MDP_OUT_BG_COLOR(1), MDP_COLOR(0, bench.rng.range(0, 1023), 0), at - 2, &write_done);
      else write_at_cycle(bench, MDP_WB_CTRL, 0, at - 2, &write_done);
      write_at_cycle(bench, MDP_GO, 1u << owner, at, &done);
      bench.flush();
      bench.wait_go_done(owner);
      bench.run_cycles(8);
      uint64_t count = bench.commits_raised(owner) - raised;
      int64_t ready = int64_t(done) + int64_t(mdp::kCheckLatency);
      log().info("owner %d: commit at cycle %" PRIu64 ", copy ends at cycle %" PRIu64 ", second GO ready at %+" PRId64
                 ", %" PRIu64 " COMMIT raised",
                 owner, commit, end, ready - int64_t(end), count);
      uint64_t want = ready <= int64_t(end) ? 1 : 2;
      if (count != want)
        log().error("owner %d: second GO ready at %+" PRId64 " from the copy's last cycle raised COMMIT %" PRIu64
                    " times, expected %" PRIu64,
                    owner, ready - int64_t(end), count, want);
      bench.run_cycles(200);
    }
  }
  bench.watch_irq(0);
  bench.run_frames(0, 2);
  bench.check_status();
  return bench.finish(args.name);
}
