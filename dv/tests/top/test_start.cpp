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
