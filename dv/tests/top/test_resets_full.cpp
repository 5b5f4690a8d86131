// Domain resets under full traffic

#include <cinttypes>
#include <functional>
#include <string>
#include <vector>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"
#include "top_reset.h"

using namespace tb;

// Stop a test at the first wait that times out
#define FULL_REQUIRE(condition)                                \
  do {                                                         \
    if (!(condition)) {                                        \
      log().error("stopped: %s did not complete", #condition); \
      return bench.finish(args.name);                          \
    }                                                          \
  } while (0)

namespace {

constexpr uint32_t kMonCtrl =
    MDP_MON_CRC_EN | MDP_MON_CRC_CHECK_EN | MDP_MON_FREEZE_EN | (2u << MDP_MON_FREEZE_FRAMES_SHIFT);
constexpr uint32_t kMismatchBits = MDP_IRQ_CRC_MISMATCH(0) | MDP_IRQ_CRC_MISMATCH(1);

struct Region {
  int x0, x1, y0, y1;
};

struct FullScene {
  OutputSetup out[2];
  LayerSetup layer[4];
  Region region[2];
  WbSetup capture;  // a blender at half size in NV12
};

// An interlaced port: fields of the same active lines with odd and even
// totals, the commit line in field 1's blanking
void make_interlaced(OutputSetup& out, uint64_t core_ps, uint64_t port_ps) {
  int lead = min_lead_lines(out.htotal, core_ps, port_ps);
  out.interlaced = true;
  out.vtotal0 = out.vact + lead + 1;
  out.vtotal0 += 1 - out.vtotal0 % 2;
  out.vtotal1 = out.vtotal0 + 1;
  out.vsync_start = out.vact + 1;
  out.vsync_end = out.vact + 2;
  out.commit_line = out.vtotal0 + out.vtotal1 - lead;
}

// Both outputs with all four layers: G0 and the upscaled V0, cut by the right
// edge, on port 0; G1 and the downscaled V1 on port 1
FullScene make_scene(Bench& bench, int capture_source, int interlaced_mask = 0) {
  const BenchOptions& opt = bench.opt;
  FullScene scene;
  OutputSetup& out0 = scene.out[0];
  out0 = timing_small(320, 480, 16, 26, 4, opt.core_period_ps, opt.port_period_ps[0]);
  out0.bg_color = MDP_COLOR(120, 340, 560);
  out0.underflow_color = MDP_COLOR(1023, 0, 1023);
  out0.mon_ctrl = kMonCtrl;
  OutputSetup& out1 = scene.out[1];
  out1 = timing_small(192, 320, 12, 26, 4, opt.core_period_ps, opt.port_period_ps[1]);
  out1.bg_color = MDP_COLOR(40, 80, 900);
  out1.underflow_color = MDP_COLOR(0, 1023, 1023);
  out1.mon_ctrl = kMonCtrl;
  scene.region[0] = {6, 301, 1, 15};
  scene.region[1] = {0, 0xFFFF, 2, 11};

  // Field 1 starts the scaled video layers half a step lower, so the CRC
  // region of an interlaced port leaves them out and both fields match
  for (int port = 0; port < 2; ++port) {
    if (!((interlaced_mask >> port) & 1)) continue;
    make_interlaced(scene.out[port], opt.core_period_ps, opt.port_period_ps[size_t(port)]);
    scene.region[port].x1 = port == 0 ? 230 : 40;
  }

  // Graphics layers with rings of one segment, so that reads go on through the active lines
  uint32_t g0_pitch = pitch_for(MDP_FMT_ARGB8888, 288);
  uint32_t g0_base = bench.alloc(g0_pitch * 14u);
  fill_surface(bench, g0_base, g0_pitch, 288 * 4, 14, 4, 0);
  scene.layer[0] = packed_layer(MDP_OWNER_OUT0, MDP_FMT_ARGB8888, g0_base, 288, 14, 16, 1, ring_of(0, 1));
  scene.layer[0].alpha_mode = MDP_ALPHA_PIXEL;
  uint32_t g1_pitch = pitch_for(MDP_FMT_ARGB1555, 160);
  uint32_t g1_base = bench.alloc(g1_pitch * 10u);
  fill_surface(bench, g1_base, g1_pitch, 160 * 2, 10, 2, 0);
  scene.layer[1] = packed_layer(MDP_OWNER_OUT1, MDP_FMT_ARGB1555, g1_base, 160, 10, 16, 1, ring_of(2, 1));
  scene.layer[1].alpha_mode = MDP_ALPHA_PIXEL;

  // Video layers
  VideoSurface nv12 = video_surface(bench, MDP_FMT_NV12, 120, 10, Pattern::kSmooth);
  LayerSetup& v0 = scene.layer[2];
  v0 = video_layer(MDP_OWNER_OUT0, nv12, 4, 1, 100, 8, 230, 2, 170, 13, ring_of(4, 2), ring_of(6, 1));
  v0.zorder = 1;
  v0.global_alpha = 0xC0;
  v0.csc_en = true;
  v0.csc = csc_bt709_limited(8);
  v0.chroma_interp = true;
  VideoSurface yuy2 = video_surface(bench, MDP_FMT_YUY2, 160, 12, Pattern::kSmooth);
  LayerSetup& v1 = scene.layer[3];
  v1 = video_layer(MDP_OWNER_OUT1, yuy2, 0, 0, 160, 12, 40, 2, 120, 9, ring_of(8, 2));
  v1.zorder = 1;
  v1.csc_en = true;
  v1.csc = csc_bt709_limited(8);

  // Write-back surface
  WbSetup& capture = scene.capture;
  capture.source = MDP_WB_SRC_BLEND(capture_source);
  capture.fmt = MDP_FMT_NV12;
  capture.csc_en = true;
  capture.scale_en = true;
  capture.hstep = 0x20000;
  capture.vstep = 0x20000;
  capture.hphase = 0x8000;
  capture.vphase = 0x8000;
  capture.csc = rgb_to_yuv();
  capture.out_w = scene.out[capture_source].hact / 2;
  capture.out_h = scene.out[capture_source].vact / 2;
  for (int plane = 0; plane < 2; ++plane) {
    int64_t bytes = mdp::wb_row_bytes(MDP_FMT_NV12, plane, capture.out_w);
    uint32_t pitch = uint32_t((bytes + 31) & ~int64_t(31));
    uint32_t rows = plane == 0 ? uint32_t(capture.out_h) : uint32_t(capture.out_h + 1) / 2u;
    if (scene.out[capture_source].interlaced) rows *= 2;
    (plane == 0 ? capture.base0 : capture.base1) = bench.alloc(pitch * rows);
    (plane == 0 ? capture.pitch0 : capture.pitch1) = pitch;
  }
  return scene;
}

// The CRC the model gives for the port's next frame from the shadow banks
uint32_t predicted_crc(Bench& bench, int port) {
  bench.flush();
  mdp::Model next = bench.model();
  next.commit(port);
  mdp::Frame frame = next.compose(port, 0, bench.axi.mem);
  return mdp::crc_region(frame, next.active_output(port).port);
}

void program_scene(Bench& bench, const FullScene& scene) {
  for (int port = 0; port < 2; ++port) {
    bench.program_output(port, scene.out[port]);
    const Region& region = scene.region[port];
    bench.write(MDP_OUT_CRC_X(port), MDP_PAIR(region.x0, region.x1));
    bench.write(MDP_OUT_CRC_Y(port), MDP_PAIR(region.y0, region.y1));
  }
  for (int layer = 0; layer < 4; ++layer) bench.program_layer(layer, scene.layer[layer]);
  for (int port = 0; port < 2; ++port) bench.write(MDP_OUT_CRC_EXPECT(port), predicted_crc(bench, port));
}

// GO for write-back just after the source's commit line, so that its table
// copy ends long before the next frame start
bool commit_capture(Bench& bench, int source) {
  bench.flush();
  if (!bench.run_to_line(source, bench.model().active_output(source).port.commit_line + 1)) return false;
  bench.go(MDP_GO_WB);
  if (!bench.wait_go_done(mdp::kOwnerWb)) return false;
  if (bench.last_outcome(mdp::kOwnerWb) != mdp::Model::Outcome::kCommitted) {
    log().error("write-back program rejected, cause 0x%05x", bench.model().apb_read(MDP_REJECT_CAUSE(2)).data);
    return false;
  }
  return true;
}

// Registers of the map, read back after a core reset against the model's reset values
std::vector<uint32_t> register_sweep() {
  std::vector<uint32_t> addrs;
  for (uint32_t addr = 0x000; addr < 0x100; addr += 4) addrs.push_back(addr);
  for (int out = 0; out < 2; ++out) {
    for (uint32_t offset = 0; offset < 0x80; offset += 4) addrs.push_back(MDP_OUT_BASE(out) + offset);
  }
  for (int layer = 0; layer < 4; ++layer) {
    for (uint32_t offset = 0; offset < 0x80; offset += 4) addrs.push_back(MDP_LAYER_BASE(layer) + offset);
  }
  for (uint32_t offset = 0; offset < 0x80; offset += 4) addrs.push_back(MDP_WB_CTRL + offset);
  return addrs;
}

BenchOptions full_options(const TestArgs& args) {
  BenchOptions opt = args.options();
  opt.port_period_ps = {{uint64_t(args.get("port0_ps", 3367)), uint64_t(args.get("port1_ps", 3367))}};
  return opt;
}

void memory_traffic(Bench& bench) {
  bench.axi.cfg.latency_min_ns = 150.0;
  bench.axi.cfg.latency_max_ns = 700.0;
  bench.axi.cfg.arready_probability = 0.9;
  bench.axi.cfg.rgap_probability = 0.05;
  bench.axi.cfg.write_latency_ns = 250.0;
  bench.axi.cfg.write_latency_max_ns = 1200.0;
  bench.axi.cfg.awready_probability = 0.8;
  bench.axi.cfg.wready_probability = 0.7;
}

// Program the scene and the capture, and wait for a whole capture
bool start_scene(Bench& bench, const FullScene& scene, bool first) {
  if (first) {
    write_scaler(bench, MDP_SCALER_V0, scaler_lanczos());
    write_scaler(bench, MDP_SCALER_V1, scaler_lanczos());
    write_scaler(bench, MDP_SCALER_WB, scaler_lanczos());
  }
  program_scene(bench, scene);
  if (first) {
    if (!bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1))) return false;
  } else {
    bench.commit_each(MDP_GO_OUT(0) | MDP_GO_OUT(1));
  }
  for (int port = 0; port < 2; ++port) {
    if (bench.last_outcome(port) != mdp::Model::Outcome::kCommitted) {
      log().error("output %d program not committed", port);
      return false;
    }
  }
  program_wb(bench, scene.capture);
  if (!commit_capture(bench, scene.capture.source)) return false;
  uint64_t exact = bench.wb_frames_exact();
  return bench.run_until([&] { return bench.wb_frames_exact() > exact || log().errors > 200; }, 400000,
                         "a bit-exact capture");
}

}  // namespace

// The core reset alone while both ports show all four layers, write-back
// captures blender 0 and both monitors check CRCs. The ports must keep their
// timing in the underflow color until software programs again, and then show
// exact frames and CRC results.
TOP_TEST(reset_core_full) {
  Bench bench(full_options(args));
  memory_traffic(bench);
  FullScene scene = make_scene(bench, 0, int(args.get("interlaced", 0)));
  ResetWatch watch(bench);
  FULL_REQUIRE(start_scene(bench, scene, true));
  bench.write(MDP_IRQ_ENABLE, MDP_IRQ_FROZEN(0) | MDP_IRQ_FROZEN(1) | kMismatchBits | MDP_IRQ_WB_DONE);
  const std::vector<uint32_t> sweep = register_sweep();

  int rounds = int(args.get("rounds", 8));
  for (int round = 0; round < rounds; ++round) {
    uint64_t cycles = reset_length(bench.rng, round, 400);
    bool at_commit = round % 4 == 3;
    if (at_commit) {
      // Output 0 commits its program again, and the reset meets the copy of its tables
      FULL_REQUIRE(bench.run_to_line(0, 0));
      bench.go(MDP_GO_OUT(0));
      bench.flush();
      FULL_REQUIRE(bench.run_until([&] { return !bench.model().go_pending(0); }, 400000, "the commit of output 0"));
      uint64_t delay = uint64_t(bench.rng.range(1, 700));
      bench.run_cycles(delay);
      FULL_REQUIRE(bench.run_until([&] { return bench.apb.idle(); }, 10000, "the APB queue to drain"));
      log_reset_point(bench, round, strf("core reset %" PRIu64 " cycles after a commit of output 0", delay).c_str(), cycles);
    } else {
      bool mid_burst = bench.rng.chance(0.5);
      FULL_REQUIRE(to_mid_traffic(bench, 0, mid_burst));
      log_reset_point(bench, round, "core reset", cycles);
    }
    std::array<uint64_t, kPorts> timing_errors{};
    for (int port = 0; port < 2; ++port) timing_errors[size_t(port)] = bench.sink[port]->timing_errors();
    uint64_t abandoned = bench.wb_frames_abandoned() + (bench.wb_frame() && !bench.wb_frame()->ended ? 1 : 0);

    // APB accesses from the first cycle after the reset
    watch.armed = true;
    watch.write_first = round % 2 == 1;
    watch.offer_read = round % 2 == 0;
    const uint32_t reads[] = {MDP_CRC_RESULT(0), MDP_CRC_RESULT(1), MDP_WB_STATUS, MDP_OUT_CTRL(1)};
    uint32_t read_addr = reads[round % 4];
    uint32_t color = uint32_t(bench.rng.range(0, 0x3FFFFFFF));
    // The reset is driven from the next edge, and the bench drives it high
    // and the APB setup phase after edge drive_high
    uint64_t drive_high = bench.cycle() + 1 + cycles;
    uint64_t release = drive_high + 1;
    std::vector<ApbOp> ops;
    ops.push_back(first_op(true, MDP_OUT_BG_COLOR(0), color, "after the core reset", nullptr));
    ops.push_back(first_op(false, read_addr, 0, "after the core reset", [read_addr](const ApbResult& result) {
      if (read_addr != MDP_OUT_CTRL(1) && result.rdata != 0)
        log().error("register 0x%04x reads 0x%08x after a core reset, its reset value is 0", read_addr, result.rdata);
    }));
    if (!watch.write_first) std::swap(ops[0], ops[1]);
    for (size_t n = 0; n < ops.size(); ++n) {
      uint64_t want = release + 1 + 2 * n;
      auto user = ops[n].done;
      ops[n].done = [&bench, want, user](const ApbOp& done, const ApbResult& result) {
        if (result.cycle != want)
          log().error("APB access of 0x%04x completed at cycle %" PRIu64 ", %" PRIu64 " after the core reset released",
                      done.addr, result.cycle, result.cycle - bench.core_release_cycle());
        if (user) user(done, result);
      };
      ops[n].not_before = drive_high;
      bench.push(ops[n]);
    }

    // Reset, with a stray R beat or a free AR channel and a stray B in the first cycle after it
    AxiConfig traffic = bench.axi.cfg;
    bench.axi.cfg.rgap_probability = 0.0;
    bench.axi.cfg.arready_probability = 1.0;
    bench.axi.cfg.awready_probability = 1.0;
    uint32_t stray_id = uint32_t(bench.rng.range(0, 3));
    bench.on_core_reset = [&] {
      if (watch.offer_read) bench.axi.request_stray(stray_id);
      bench.axi.request_stray_b();
      watch.quiet = true;
    };
    bench.opt.mon_reads = false;
    bench.core_reset(cycles);
    FULL_REQUIRE(bench.run_until([&] { return bench.core_in_reset(); }, 1000, "the core reset"));
    FULL_REQUIRE(bench.run_until([&] { return !bench.core_in_reset(); }, 2000, "the core reset release"));
    bench.flush();
    bench.on_core_reset = nullptr;
    bench.opt.mon_reads = true;
    bench.axi.cfg = traffic;
    if (bench.core_release_cycle() != release)
      log().error("core reset released at cycle %" PRIu64 ", driven for release at %" PRIu64,
                  bench.core_release_cycle(), release);
    if (watch.first_cycles != round + 1) log().error("round %d: the first cycle after the reset was not checked", round);
    if (bench.wb_frames_abandoned() != abandoned)
      log().error("round %d: the capture in progress was not abandoned by the core reset", round);

    // Reset values, and the write of the first cycle
    int known = 0;
    for (uint32_t addr : sweep) {
      if (bench.model().apb_read(addr).known == 0xFFFFFFFFu) ++known;
      bench.read(addr);
    }
    log().info("round %d: %zu addresses read after the reset, %d with every bit known to the model", round,
               sweep.size(), known);
    uint32_t status = bench.read(MDP_WB_STATUS);
    if (status != 0) log().error("WB_STATUS 0x%08x after a core reset", status);

    // The ports run on with their kept settings and show the underflow color
    FULL_REQUIRE(bench.run_frames(0, 2));
    FULL_REQUIRE(bench.run_frames(1, 1));
    for (int port = 0; port < 2; ++port) {
      if (!bench.sink[port]->running()) log().error("port %d stopped after the core reset", port);
      if (bench.sink[port]->timing_errors() != timing_errors[size_t(port)])
        log().error("port %d lost its timing across the core reset", port);
    }
    bench.check_status();

    // A new program: the first requests follow it, and output, CRCs and captures are exact again
    watch.quiet = false;
    watch.want_ar = true;
    watch.want_aw = true;
    uint64_t programmed = bench.cycle();
    uint64_t exact = bench.wb_frames_exact();
    FULL_REQUIRE(start_scene(bench, scene, false));
    bench.write(MDP_IRQ_ENABLE, MDP_IRQ_FROZEN(0) | MDP_IRQ_FROZEN(1) | kMismatchBits | MDP_IRQ_WB_DONE);
    if (watch.want_ar || watch.want_aw) log().error("round %d: no read or no write request after the new program", round);
    log().info("round %d: first AR at cycle %" PRIu64 " and first AW at cycle %" PRIu64 ", %" PRIu64
               " and %" PRIu64 " cycles after programming began",
               round, watch.first_ar, watch.first_aw, watch.first_ar - programmed, watch.first_aw - programmed);
    FULL_REQUIRE(bench.run_frames(0, 1));
    FULL_REQUIRE(bench.run_frames(1, 1));
    bench.write(MDP_IRQ_STATUS, kMismatchBits);
    std::array<uint64_t, kPorts> mismatches{{bench.mon.mismatches(0), bench.mon.mismatches(1)}};
    std::array<uint64_t, kPorts> bad{{bench.frames_bad(0), bench.frames_bad(1)}};
    FULL_REQUIRE(bench.run_frames(0, 3));
    FULL_REQUIRE(bench.run_frames(1, 2));
    FULL_REQUIRE(bench.run_until([&] { return bench.wb_frames_exact() >= exact + 3 || log().errors > 200; }, 400000,
                                 "three bit-exact captures"));
    uint32_t irq = bench.read(MDP_IRQ_STATUS);
    for (int port = 0; port < 2; ++port) {
      if (bench.mon.mismatches(port) != mismatches[size_t(port)])
        log().error("round %d: port %d gave %" PRIu64 " CRC mismatches after the new program", round, port,
                    bench.mon.mismatches(port) - mismatches[size_t(port)]);
      if (irq & MDP_IRQ_CRC_MISMATCH(port)) log().error("round %d: CRC_MISMATCH%d raised after the new program", round, port);
      if (bench.frames_bad(port) != bad[size_t(port)]) log().error("round %d: port %d frames wrong after the new program", round, port);
    }
    bench.check_status();
    log().info("round %d: %" PRIu64 " and %" PRIu64 " frames checked, %" PRIu64 " captures exact, %" PRIu64 " abandoned",
               round, bench.frames_checked(0), bench.frames_checked(1), bench.wb_frames_exact(),
               bench.wb_frames_abandoned());
  }
  return bench.finish(args.name);
}

// One port reset alone while both ports show all four layers, write-back
// captures the other port's blender and both monitors check CRCs. The other
// port and the captures must never miss a pixel or a byte.
TOP_TEST(reset_port_full) {
  int port = int(args.get("port", 0));
  int other = 1 - port;
  Bench bench(full_options(args));
  memory_traffic(bench);
  int source = args.get("own_capture", 0) ? port : other;
  bool late = source == port && args.get("late", 0) != 0;
  FullScene scene = make_scene(bench, source, int(args.get("interlaced", 0)));
  ResetWatch watch(bench);
  watch.port = port;
  FULL_REQUIRE(start_scene(bench, scene, true));
  bench.write(MDP_IRQ_ENABLE, MDP_IRQ_FROZEN(port) | kMismatchBits);

  // Both ports well into their first freeze run
  FULL_REQUIRE(bench.run_frames(0, 3));
  FULL_REQUIRE(bench.run_frames(1, 3));

  int rounds = int(args.get("rounds", 8));
  for (int round = 0; round < rounds; ++round) {
    uint64_t cycles = reset_length(bench.rng, round, 600);
    if (round % 4 == 3 && source != port) {
      // Around the commit-line event, which the reset may cut or let through
      const mdp::PortCfg& cfg = bench.sink[port]->cfg();
      FULL_REQUIRE(bench.run_to_line(port, cfg.commit_line));
      uint64_t pairs = uint64_t(bench.rng.range(0, 12));
      bench.run_cycles(pairs * bench.opt.port_period_ps[size_t(port)] / bench.opt.core_period_ps);
      FULL_REQUIRE(bench.run_until([&] { return bench.apb.idle(); }, 10000, "the APB queue to drain"));
      log_reset_point(bench, round, strf("port %d reset about %" PRIu64 " pairs after its commit line", port, pairs).c_str(),
                cycles);
    } else if (late && round % 2 == 1) {
      // After the blender may have composed the whole frame that write-back captures
      FULL_REQUIRE(to_late_point(bench, port));
      log_reset_point(bench, round, strf("port %d reset late in its frame", port).c_str(), cycles);
    } else {
      bool mid_burst = bench.rng.chance(0.3);
      FULL_REQUIRE(to_mid_traffic(bench, port, mid_burst, port, source == port));
      log_reset_point(bench, round, strf("port %d reset", port).c_str(), cycles);
    }
    uint64_t skips = bench.wb_skips();
    uint64_t abandoned = bench.wb_frames_abandoned();
    uint64_t exact = bench.wb_frames_exact();
    uint64_t other_bad = bench.frames_bad(other);
    uint64_t other_checked = bench.frames_checked(other);
    uint64_t other_timing = bench.sink[other]->timing_errors();
    std::array<uint64_t, kPorts> frozen{{bench.mon.frozen(0), bench.mon.frozen(1)}};

    // APB accesses in the core's first cycle after the reset
    const uint32_t reads[] = {MDP_ID, MDP_CRC_RESULT(port), MDP_OUT_CTRL(port), MDP_IRQ_ENABLE};
    uint32_t read_addr = reads[round % 4];
    uint32_t enable = MDP_IRQ_FROZEN(port) | kMismatchBits | (uint32_t(bench.rng.range(0, 1)) * MDP_IRQ_FRAME(port));
    bool write_first = round % 2 == 1;
    watch.port_released = false;
    watch.port_reset_pairs = 0;
    uint64_t access_cycle = 0;
    bool pending = true;
    bench.on_release = [&](int domain) {
      if (domain != port_domain(port) || !pending) return;
      pending = false;
      access_cycle = bench.cycle() + 3;
      std::vector<ApbOp> ops;
      ops.push_back(first_op(true, MDP_IRQ_ENABLE, enable, "after the port reset", nullptr));
      ops.push_back(first_op(false, read_addr, 0, "after the port reset", nullptr));
      if (!write_first) std::swap(ops[0], ops[1]);
      auto user = ops[0].done;
      ops[0].done = [&access_cycle, user](const ApbOp& done, const ApbResult& result) {
        if (result.cycle != access_cycle)
          log().error("the first access after the port reset completed at cycle %" PRIu64 ", expected %" PRIu64,
                      result.cycle, access_cycle);
        if (user) user(done, result);
      };
      for (auto& op : ops) {
        op.not_before = bench.cycle();
        bench.push(op);
      }
    };

    bench.opt.mon_reads = false;
    bench.port_reset(port, cycles);
    FULL_REQUIRE(bench.run_until([&] { return watch.port_released; }, 100000, "the port reset release"));
    uint64_t released = bench.cycle();
    bench.flush();
    bench.on_release = nullptr;
    bench.opt.mon_reads = true;
    log().info("round %d: port %d held idle for %" PRIu64 " pairs of its reset; %d reads in flight at its release",
               round, port, watch.port_reset_pairs, bench.axi.in_flight());
    if (watch.port_reset_pairs != cycles)
      log().error("round %d: the port sampled its reset on %" PRIu64 " edges, driven for %" PRIu64, round,
                  watch.port_reset_pairs, cycles);

    if (source == port) FULL_REQUIRE(settle_own_capture(bench, port, released, round));

    // The port restarts and shows exact frames; the other port and the captures go on
    // Two fields of each parity start the new freeze run on an interlaced port
    FULL_REQUIRE(bench.run_frames(port, bench.sink[port]->cfg().interlaced ? 5 : 3));
    FULL_REQUIRE(bench.run_frames(other, 1));
    FULL_REQUIRE(bench.run_until([&] { return bench.wb_frames_exact() >= exact + 2 || log().errors > 200; }, 400000,
                                 "two bit-exact captures"));
    if (!bench.sink[port]->running()) log().error("round %d: port %d did not restart", round, port);
    if (bench.frames_bad(other) != other_bad || bench.sink[other]->timing_errors() != other_timing)
      log().error("round %d: port %d, never reset, showed a wrong frame or timing", round, other);
    if (bench.frames_checked(other) <= other_checked) log().error("round %d: port %d showed no frame", round, other);
    // The reset cleared the port's freeze run, so FROZEN is raised once in the new one
    if (bench.mon.frozen(port) != frozen[size_t(port)] + 1)
      log().error("round %d: port %d raised FROZEN %" PRIu64 " times after its reset, once expected", round, port,
                  bench.mon.frozen(port) - frozen[size_t(port)]);
    if (bench.mon.frozen(other) != frozen[size_t(other)])
      log().error("round %d: port %d, never reset, started a new freeze run", round, other);
    if (source == port)
      log().info("round %d: %" PRIu64 " frame starts skipped and %" PRIu64 " captures abandoned across the reset", round,
                 bench.wb_skips() - skips, bench.wb_frames_abandoned() - abandoned);
    else if (bench.wb_skips() != skips || bench.wb_frames_abandoned() != abandoned)
      log().error("round %d: captures of blender %d skipped %" PRIu64 " or abandoned %" PRIu64 " across the reset of port %d",
                  round, other, bench.wb_skips() - skips, bench.wb_frames_abandoned() - abandoned, port);
    bench.check_status();
  }

  // No mismatch at all: every displayed frame matched its expected value
  for (int p = 0; p < 2; ++p) {
    log().info("port %d: %" PRIu64 " monitor frames, %" PRIu64 " mismatches, %" PRIu64 " FROZEN results", p,
               bench.mon.frames(p), bench.mon.mismatches(p), bench.mon.frozen(p));
    if (bench.mon.mismatches(p) != 0) log().error("port %d gave %" PRIu64 " CRC mismatches", p, bench.mon.mismatches(p));
  }
  if (bench.read(MDP_IRQ_STATUS) & kMismatchBits) log().error("CRC_MISMATCH raised");
  log().info("captures: %" PRIu64 " exact, %" PRIu64 " abandoned, %" PRIu64 " skipped", bench.wb_frames_exact(),
             bench.wb_frames_abandoned(), bench.wb_skips());
  return bench.finish(args.name);
}
