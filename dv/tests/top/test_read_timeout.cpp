// Quiet time of outstanding reads

#include <cinttypes>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"

using namespace tb;

namespace {

constexpr uint64_t kQuietCycles = 8192;

// First G0 request after a cycle: ARVALID rising and the handshake
struct ArWatch {
  uint64_t from = UINT64_MAX;
  uint64_t valid = 0;
  uint64_t accepted = 0;
  uint64_t count = 0;

  void arm(uint64_t cycle) {
    from = cycle;
    valid = 0;
    accepted = 0;
    count = 0;
  }
  void edge(const Bench& bench) {
    const CoreOut& out = bench.core_out();
    if (bench.cycle() <= from || !out.arvalid || out.arid != 0) return;
    if (valid == 0) valid = bench.cycle();
    if (!bench.core_in().arready) return;
    if (accepted == 0) accepted = bench.cycle();
    ++count;
  }
};

// Frames of port 0 that started at or after a cycle, against the model at their start
struct ExactFrames {
  uint64_t from = UINT64_MAX;
  uint64_t checked = 0;

  void frame(int port, const FrameExpect& expect, const mdp::Frame& frame, const SparseMemory& mem) {
    if (port != 0 || expect.start_cycle < from || expect.all_underflow || expect.models.empty()) return;
    ++checked;
    mdp::Frame want = expect.models.front().second.compose(0, expect.parity, mem);
    int64_t differ = 0;
    int first_x = -1;
    int first_y = -1;
    for (int y = 0; y < frame.height; ++y) {
      for (int x = 0; x < frame.width; ++x) {
        if (frame.at(x, y) == want.at(x, y)) continue;
        if (differ++ == 0) {
          first_x = x;
          first_y = y;
        }
      }
    }
    if (differ == 0) {
      log().info("frame %" PRIu64 " (start at cycle %" PRIu64 ") equals the model", expect.serial, expect.start_cycle);
      return;
    }
    log().error("frame %" PRIu64 " (start at cycle %" PRIu64 "): %" PRId64
                " pixels differ from the model, first (%d, %d) 0x%08x, expected 0x%08x",
                expect.serial, expect.start_cycle, differ, first_x, first_y, frame.at(first_x, first_y),
                want.at(first_x, first_y));
  }
};

// Count and interrupt of G0's read errors, against none
void expect_no_bus_error(Bench& bench, const char* what) {
  uint32_t count = bench.read(MDP_BUS_ERROR_COUNT(0));
  uint32_t status = bench.read(MDP_IRQ_STATUS);
  log().info("%s: BUS_ERROR_COUNT0 %u, BUS_ERROR0 %d", what, count, (status & MDP_IRQ_BUS_ERROR(0)) != 0);
  if (count != 0) log().error("%s: BUS_ERROR_COUNT0 is %u, expected 0", what, count);
  if (status & MDP_IRQ_BUS_ERROR(0)) log().error("%s: BUS_ERROR0 is set in IRQ_STATUS", what);
}

}  // namespace

// G0 alone on a 64 x 4 output whose frames start every 1,350 cycles. The last
// burst of a frame has one beat, and that beat comes back with RID 4, which
// names no layer. The next frame start advances G0's epoch, so the burst is
// forgotten 8,192 cycles after G0's last beat without count or hit. G0 issues
// nothing before that, and every frame that starts after it equals the model.
TOP_TEST(lost_old_epoch) {
  BenchOptions opt = args.options();
  opt.allow_underflow = {{true, false}};
  opt.strict_fetch = false;
  Bench bench(opt);

  // Output 0 of 64 x 4 in 128 x 14, commit line 6
  OutputSetup out;
  out.hact = 64;
  out.htotal = 128;
  out.hsync_start = 80;
  out.hsync_end = 96;
  out.vact = 4;
  out.vtotal0 = 14;
  out.vsync_start = 5;
  out.vsync_end = 6;
  out.commit_line = 6;
  out.line_budget = line_budget_for(out.htotal, opt.core_period_ps, opt.port_period_ps[0]);
  out.bg_color = MDP_COLOR(200, 400, 600);
  out.underflow_color = MDP_COLOR(1023, 0, 1023);

  // Rows start 32 bytes into a 128-byte block, so each row ends in a one-beat burst
  const uint32_t pitch = 384;
  const uint32_t base = bench.alloc(pitch * 4);
  fill_surface(bench, base, pitch, int(pitch), 4, 4, 0);
  LayerSetup g0 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_ARGB8888, base, 60, 4, 0, 0, ring_of(0, 1));
  g0.pitch0 = pitch;
  g0.crop_x = 8;
  g0.fill_color = MDP_COLOR(0, 1023, 0);
  bench.program_output(0, out);
  bench.program_layer(0, g0);
  bench.bring_up(MDP_GO_OUT(0));
  bench.run_frames(0, 2);

  const mdp::FetchPlan plan = bench.model().fetch(0, 0);
  const mdp::Burst last = plan.plane[0].bursts.back();
  log().info("G0 fetches %zu bursts a frame, the last at 0x%08x with %d beat(s)", plan.plane[0].bursts.size(),
             last.addr, last.beats);
  if (last.beats != 1) log().error("the last burst of G0's frame has %d beats, the case needs one", last.beats);

  ArWatch watch;
  ExactFrames exact;
  bench.on_core_edge = [&] { watch.edge(bench); };
  bench.on_frame = [&](int port, const FrameExpect& expect, const mdp::Frame& frame) {
    exact.frame(port, expect, frame, bench.axi.mem);
  };

  // Return the last beat of the next frame with RID 4
  FaultPlan fault;
  fault.kind = Fault::kOtherId;
  fault.rid = 4;
  bench.inject_fault(0, fault, bench.cycle(), 0, true);
  uint64_t faults = bench.faults_injected();
  bench.run_until([&] { return bench.faults_injected() != faults; }, 100000, "the lost beat");
  uint64_t lost = bench.cycle();
  uint64_t quiet_from = bench.axi.last_beat_cycle(0);
  uint64_t forget = quiet_from + kQuietCycles;
  uint64_t frame_cycles = uint64_t(out.vtotal0) * uint64_t(out.line_budget);
  log().info("last beat lost at cycle %" PRIu64 ", G0's last beat at cycle %" PRIu64 ", forgotten at cycle %" PRIu64,
             lost, quiet_from, forget);
  watch.arm(lost);
  exact.from = forget + 64;

  // No request while the burst is outstanding, requests again after it is forgotten
  uint64_t starts = bench.frame_starts(0);
  uint64_t limit = forget + 2 * frame_cycles + 400;
  bench.run_until([&] { return watch.accepted != 0 || bench.cycle() > limit; }, limit + 100 - bench.cycle(),
                  "G0's next request");
  log().info("%" PRIu64 " frame starts of port 0 since the lost beat", bench.frame_starts(0) - starts);
  if (bench.frame_starts(0) == starts) log().error("no frame start came while the burst was outstanding");
  if (watch.accepted == 0) {
    log().error("G0 issued no request for %" PRIu64 " cycles after its lost beat, %" PRIu64
                " cycles past the quiet time",
                bench.cycle() - lost, bench.cycle() - forget);
  } else {
    log().info("G0's first request after the lost beat at cycle %" PRIu64 ", %+" PRId64 " cycles from the quiet time",
               watch.accepted, int64_t(watch.accepted) - int64_t(forget));
    if (watch.accepted + 16 < forget)
      log().error("G0 requested at cycle %" PRIu64 " while its burst of an older epoch was still outstanding",
                  watch.accepted);
  }

  // Frames that start after the burst is forgotten, in full
  bench.run_until([&] { return exact.checked >= 3; }, 8 * frame_cycles, "three frames after the quiet time");
  if (bench.lost_forgotten() != 1 || bench.lost_older_epoch() != 1)
    log().error("the harness took %" PRIu64 " forgotten bursts, %" PRIu64 " of an older epoch, expected one of each",
                bench.lost_forgotten(), bench.lost_older_epoch());
  expect_no_bus_error(bench, "after the quiet time");
  log().info("%" PRIu64 " G0 requests after the lost beat, %" PRIu64 " frames compared in full", watch.count,
             exact.checked);
  bench.on_core_edge = nullptr;
  bench.on_frame = nullptr;
  bench.check_status();
  return bench.finish(args.name);
}

// G0 reads a 1024 x 8 frame through a ring of 8 segments. At a frame start,
// with every earlier burst returned, the memory holds ARREADY low for 12,000
// cycles, so G0's first request waits with ARVALID high. A burst is outstanding
// only from its AR handshake, so nothing times out: no count, no interrupt and
// no fill. The lines whose data has not arrived show the underflow color, and
// the frames after it equal the model.
TOP_TEST(arready_hold) {
  BenchOptions opt = args.options();
  opt.allow_underflow = {{true, false}};
  opt.strict_fetch = false;
  Bench bench(opt);

  // 1024 x 8 in 1304 x 20, eight lines of lead
  OutputSetup out = timing_small(1024, 1304, 8, 20, 8, opt.core_period_ps, opt.port_period_ps[0]);
  out.bg_color = MDP_COLOR(100, 200, 300);
  out.underflow_color = MDP_COLOR(1023, 0, 1023);
  RingSetup ring;
  ring.base = 0;
  ring.size = 8;
  ring.low = 16;
  ring.high = 32;
  ring.urgent = 8;
  LayerSetup g0 = noise_graphics_layer(bench, MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 1024, 8, ring);
  g0.fill_color = MDP_COLOR(0, 1023, 0);
  bench.program_output(0, out);
  bench.program_layer(0, g0);
  bench.bring_up(MDP_GO_OUT(0));
  bench.run_frames(0, 2);

  // Every burst returned before the frame start
  bench.write(MDP_BUS_ERROR_COUNT(0), 0);
  bench.write(MDP_IRQ_STATUS, MDP_IRQ_BUS_ERROR(0));
  bench.run_to_line(0, out.commit_line - 1);
  bench.run_until([&] { return bench.axi.in_flight() == 0; }, 20000, "every burst to return");
  if (!bench.axi.quiet()) log().error("bursts still outstanding before the hold");

  ArWatch watch;
  bool held_shown = false;
  uint64_t held_frame = bench.frame_starts(0) + 1;
  bench.on_core_edge = [&] { watch.edge(bench); };
  bench.on_frame = [&](int port, const FrameExpect& expect, const mdp::Frame&) {
    if (port == 0 && expect.serial >= held_frame) held_shown = true;
  };
  watch.arm(bench.cycle());
  uint64_t hold_cycles = 12000 + uint64_t(out.line_budget);
  uint64_t hold_start = bench.cycle();
  bench.axi.hold_arready(bench.now_ps(), hold_cycles * opt.core_period_ps);
  log().info("ARREADY low from cycle %" PRIu64 " for %" PRIu64 " cycles, one line before frame %" PRIu64, hold_start,
             hold_cycles, held_frame);

  bench.run_until([&] { return watch.accepted != 0; }, hold_cycles + 4000, "G0's first request after the hold");
  log().info("ARVALID of G0 high from cycle %" PRIu64 ", accepted at cycle %" PRIu64 ", %" PRIu64 " cycles later",
             watch.valid, watch.accepted, watch.accepted - watch.valid);
  if (watch.valid == 0 || watch.accepted < watch.valid + kQuietCycles + 1000)
    log().error("G0's request waited %" PRIu64 " cycles for ARREADY, the case needs more than %" PRIu64,
                watch.valid ? watch.accepted - watch.valid : 0, kQuietCycles + 1000);

  // The held frame shown, then the next ones without underflow
  bench.run_until([&] { return held_shown; }, 80000, "the held frame");
  bench.opt.allow_underflow[0] = false;
  uint64_t underflow = bench.underflow_pixels(0);
  log().info("the held frame showed %" PRIu64 " underflow pixels", underflow);
  if (underflow == 0) log().error("the held frame showed no underflow pixel, the hold did not starve it");
  uint64_t bad = bench.frames_bad(0);
  bench.run_frames(0, 3);
  if (bench.underflow_pixels(0) != underflow)
    log().error("%" PRIu64 " underflow pixels in the frames after the held one", bench.underflow_pixels(0) - underflow);
  if (bench.frames_bad(0) != bad) log().error("%" PRIu64 " frames after the held one differ", bench.frames_bad(0) - bad);
  expect_no_bus_error(bench, "after the hold");
  bench.on_core_edge = nullptr;
  bench.on_frame = nullptr;
  bench.check_status();
  return bench.finish(args.name);
}
