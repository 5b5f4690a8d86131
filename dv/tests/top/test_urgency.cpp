// Urgency after a frame is delivered

#include <cinttypes>
#include <deque>

#include "mdp_regs.h"
#include "test_rotation_common.h"
#include "tb_test.h"

using namespace tb;

namespace {

constexpr uint32_t kNormal = 0x3;
constexpr uint32_t kUrgent = 0xC;

// o_urgent follows the planes' state at most 8 core cycles after the beat
// that fully delivers a frame
constexpr uint64_t kSettleCycles = 8;

// One frame of layer 0 as seen at the AXI pins and at o_urgent
struct UrgencyWatch {
  uint32_t last_addr = 0;
  int vact = 0;
  std::deque<uint32_t> outstanding;
  bool fetching = false;
  uint64_t first_ar_cycle = 0;
  uint64_t urgent_while_fetching = 0;
  bool delivered = false;
  uint64_t delivered_cycle = 0;
  int delivered_line = 0;
  uint64_t watched = 0;
  uint64_t urgent_after = 0;
  uint64_t first_urgent_after = 0;
  uint64_t last_urgent_after = 0;
  bool next_seen = false;
  uint32_t next_id = 0;
  uint32_t next_qos = 0;
  uint32_t next_addr = 0;
  uint64_t next_cycle = 0;
  int frames = 0;
  int frames_passed = 0;
  uint64_t wrong_qos = 0;

  void restart() {
    fetching = false;
    urgent_while_fetching = 0;
    delivered = false;
    watched = 0;
    urgent_after = 0;
    first_urgent_after = 0;
    last_urgent_after = 0;
    next_seen = false;
  }
};

// Judge one frame at the commit-line event that ends it
void judge_frame(UrgencyWatch& w, const char* what) {
  if (!w.fetching) return;
  ++w.frames;
  if (!w.delivered) {
    log().error("%s frame %d: layer 0 still had %zu bursts outstanding at the next commit-line event", what, w.frames,
                w.outstanding.size());
    w.restart();
    return;
  }
  bool good = true;
  log().info("%s frame %d: last burst returned at cycle %" PRIu64 " (frame line %d), o_urgent high %" PRIu64
             " of %" PRIu64 " cycles before it and %" PRIu64 " of %" PRIu64 " cycles after it",
             what, w.frames, w.delivered_cycle, w.delivered_line, w.urgent_while_fetching,
             w.delivered_cycle - w.first_ar_cycle, w.urgent_after, w.watched);

  // The scene holds frame data in the ring after the last burst
  if (w.delivered_line < w.vact) {
    log().error("%s frame %d: the last burst returned in active line %d, so the ring may already be empty", what,
                w.frames, w.delivered_line);
    good = false;
  }
  if (w.urgent_while_fetching == 0) {
    log().error("%s frame %d: o_urgent never rose while layer 0 fetched a frame below its URGENT level", what,
                w.frames);
    good = false;
  }

  // Not urgent once the frame is delivered
  if (w.urgent_after != 0) {
    log().error("%s frame %d: o_urgent high in %" PRIu64 " cycles from %" PRIu64 " to %" PRIu64
                " after layer 0's frame was fully delivered at cycle %" PRIu64 "; no plane of an enabled layer is "
                "urgent then",
                what, w.frames, w.urgent_after, w.first_urgent_after, w.last_urgent_after, w.delivered_cycle);
    good = false;
  }

  // The next request comes from G1, which is never urgent
  if (!w.next_seen) {
    log().error("%s frame %d: no read request between the last burst and the next commit-line event", what,
                w.frames);
    good = false;
  } else {
    log().info("%s frame %d: next request at cycle %" PRIu64 ", %" PRIu64 " cycles after the last burst, layer %u "
               "at 0x%08x, ARQOS %u",
               what, w.frames, w.next_cycle, w.next_cycle - w.delivered_cycle, w.next_id, w.next_addr, w.next_qos);
    if (w.next_id != 1) {
      log().error("%s frame %d: the next request came from layer %u, the scene expects G1's", what, w.frames,
                  w.next_id);
      good = false;
    }
    if (w.next_qos != kNormal) {
      log().error("%s frame %d: ARQOS %u on the first request after the frame was delivered, QOS.NORMAL is %u", what,
                  w.frames, w.next_qos, kNormal);
      good = false;
    }
  }
  if (good) ++w.frames_passed;
  w.restart();
}

}  // namespace

// G0 fetches a whole frame that is smaller than its URGENT level, then drains
// it a line at a time; G1 beside it is never urgent (URGENT 0) and keeps
// fetching. After G0's last burst has returned, o_urgent must be low and the
// next request, G1's, must carry QOS.NORMAL. With +rotated=1 G0 reads a tiled
// surface rotated by 90 degrees.
TOP_TEST(urgent_delivered) {
  Bench bench(args.options());
  const bool rotated = args.get("rotated", 0) != 0;
  const int frames = int(args.get("frames", 3));
  const char* what = rotated ? "rotated G0" : "linear G0";

  // Fixed latency, so that the returns keep their issue order across IDs
  bench.axi.cfg.latency_min_ns = 200.0;
  bench.axi.cfg.latency_max_ns = 200.0;

  // Port 0: two 64 x 32 ARGB8888 layers side by side
  OutputSetup out = test_output(bench, 0, 128, 256, 32, 40, MDP_COLOR(100, 200, 300));

  // G0 over 8 KB in a ring of 8 KB, URGENT at the whole ring
  RingSetup ring0;
  ring0.base = 0;
  ring0.size = 4;
  ring0.high = 16;
  ring0.low = 16;
  ring0.urgent = 16;
  LayerSetup g0;
  if (rotated) {
    TiledSurface surface = tiled_surface(bench, MDP_FMT_ARGB8888, 32, 64);
    g0 = rotated_layer(MDP_OWNER_OUT0, surface, MDP_ROT_90, 0, 0, 32, 64, 0, 0, MDP_COLOR(1023, 1023, 0));
  } else {
    g0 = noise_graphics_layer(bench, MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 64, 32, ring0);
  }
  g0.ring[0] = ring0;

  // G1 never urgent
  RingSetup ring1;
  ring1.base = 8;
  ring1.size = 2;
  ring1.high = 8;
  ring1.low = 6;
  ring1.urgent = 0;
  LayerSetup g1 = noise_graphics_layer(bench, MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 64, 32, ring1);
  g1.win_x = 64;
  g1.zorder = 1;

  // Last burst of G0's frame from the model's walk
  mdp::FetchPlan plan = mdp::fetch_plan(preview_layer(0, g0, out.hact, out.vact), 0);
  if (plan.plane[0].bursts.empty() || plan.plane[1].used) {
    log().error("%s: the model gives no single-plane walk for G0", what);
    return bench.finish(args.name);
  }
  UrgencyWatch watch;
  watch.last_addr = plan.plane[0].bursts.back().addr;
  watch.vact = out.vact;
  log().info("%s: %zu bursts per frame, last at 0x%08x; output %s", what, plan.plane[0].bursts.size(),
             watch.last_addr, describe(out).c_str());

  // Watch the pins at every core edge
  bench.on_core_edge = [&] {
    const CoreOut& pins = bench.core_out();
    const CoreIn& drive = bench.core_in();
    const uint64_t cycle = bench.cycle();
    if (pins.arvalid && drive.arready) {
      if (watch.delivered && !watch.next_seen) {
        watch.next_seen = true;
        watch.next_id = pins.arid;
        watch.next_qos = pins.arqos;
        watch.next_addr = pins.araddr;
        watch.next_cycle = cycle;
      }
      if (pins.arid == 0) {
        if (!watch.fetching) watch.first_ar_cycle = cycle;
        watch.fetching = true;
        watch.outstanding.push_back(pins.araddr);
        if (pins.arqos != kUrgent && watch.wrong_qos++ < 4)
          log().error("%s: G0 request at 0x%08x with ARQOS %u while its level is below URGENT, QOS.URGENT is %u", what,
                      pins.araddr, pins.arqos, kUrgent);
      }
    }
    if (drive.rvalid && pins.rready && drive.rlast && drive.rid == 0 && !watch.outstanding.empty()) {
      uint32_t addr = watch.outstanding.front();
      watch.outstanding.pop_front();
      if (addr == watch.last_addr && watch.outstanding.empty() && watch.fetching) {
        watch.delivered = true;
        watch.delivered_cycle = cycle;
        watch.delivered_line = bench.sink[0]->frame_line();
      }
    }
    if (watch.fetching && !watch.delivered && pins.urgent) ++watch.urgent_while_fetching;
    if (watch.delivered && cycle >= watch.delivered_cycle + kSettleCycles) {
      ++watch.watched;
      if (pins.urgent) {
        if (watch.urgent_after++ == 0) watch.first_urgent_after = cycle;
        watch.last_urgent_after = cycle;
      }
    }
  };
  bench.on_event = [&](int port, bool commit_line, int) {
    if (port == 0 && commit_line) judge_frame(watch, what);
  };

  // Bring the port up and watch the frames
  bench.write(MDP_QOS, (kNormal << MDP_QOS_NORMAL_SHIFT) | (kUrgent << MDP_QOS_URGENT_SHIFT) |
                           (0xFu << MDP_QOS_WRITE_SHIFT));
  bench.program_output(0, out);
  bench.program_layer(0, g0);
  bench.program_layer(1, g1);
  log().info("G0: %s", describe(g0).c_str());
  log().info("G1: %s", describe(g1).c_str());
  if (!bench.bring_up(MDP_GO_OUT(0)) || !expect_committed(bench, 0, "output 0 rejected the scene"))
    return bench.finish(args.name);
  for (int frame = 0; frame < frames; ++frame) {
    if (!bench.run_frames(0, 1)) break;
    log().info("%s: %d of %d frames shown, %d judged, %d as specified", what, frame + 1, frames, watch.frames,
               watch.frames_passed);
  }
  bench.on_core_edge = nullptr;
  bench.on_event = nullptr;
  if (watch.frames < frames - 1)
    log().error("%s: only %d frames of G0 judged, %d wanted", what, watch.frames, frames - 1);
  return bench.finish(args.name);
}
