// Monitor: CRC regions, expected values, frozen frames, underflow and resets

#include <cinttypes>
#include <cstring>
#include <set>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"

using namespace tb;

namespace {

struct Region {
  int x0, x1, y0, y1;
  const char* name;
};

struct MonScene {
  OutputSetup out[2];
  LayerSetup layer[2];
  uint32_t surface[2] = {0x10000000, 0x30000000};
};

// Port 0 progressive with G0, port 1 interlaced with a field-fetched G1
MonScene make_scene(Bench& bench) {
  const BenchOptions& opt = bench.opt;
  MonScene scene;
  OutputSetup& out0 = scene.out[0];
  out0 = timing_small(256, 400, 8, 16, 4, opt.core_period_ps, opt.port_period_ps[0]);
  out0.bg_color = MDP_COLOR(100, 200, 300);
  out0.underflow_color = MDP_COLOR(1023, 0, 1023);

  OutputSetup& out1 = scene.out[1];
  out1 = timing_small(192, 320, 5, 12, 4, opt.core_period_ps, opt.port_period_ps[1]);
  int lead = min_lead_lines(out1.htotal, opt.core_period_ps, opt.port_period_ps[1]);
  out1.interlaced = true;
  out1.vtotal0 = out1.vact + lead + 1;
  out1.vtotal1 = out1.vtotal0 + 1;
  out1.vsync_start = out1.vact + 1;
  out1.vsync_end = out1.vact + 2;
  out1.commit_line = out1.vtotal0 + out1.vtotal1 - lead;
  out1.bg_color = MDP_COLOR(20, 40, 60);
  out1.underflow_color = MDP_COLOR(0, 1023, 1023);

  fill_surface(bench, scene.surface[0], pitch_for(MDP_FMT_ARGB8888, 200), 200 * 4, 8, 4, 0);
  fill_surface(bench, scene.surface[1], pitch_for(MDP_FMT_RGB888, 120), 120 * 3, 10, 3, 0);
  scene.layer[0] = packed_layer(MDP_OWNER_OUT0, MDP_FMT_ARGB8888, scene.surface[0], 200, 8, 30, 0, ring_of(0, 4));
  scene.layer[0].alpha_mode = MDP_ALPHA_PIXEL;
  scene.layer[1] = packed_layer(MDP_OWNER_OUT1, MDP_FMT_RGB888, scene.surface[1], 120, 5, 20, 0, ring_of(8, 4));
  scene.layer[1].field_fetch = true;
  return scene;
}

void program(Bench& bench, const MonScene& scene, int port) {
  bench.program_output(port, scene.out[port]);
  bench.program_layer(port, scene.layer[port]);
}

void set_region(Bench& bench, int port, const Region& region) {
  bench.write(MDP_OUT_CRC_X(port), MDP_PAIR(region.x0, region.x1));
  bench.write(MDP_OUT_CRC_Y(port), MDP_PAIR(region.y0, region.y1));
}

uint32_t mon_ctrl(bool crc, bool check, bool freeze, int frames) {
  return (crc ? MDP_MON_CRC_EN : 0) | (check ? MDP_MON_CRC_CHECK_EN : 0) | (freeze ? MDP_MON_FREEZE_EN : 0) |
         (uint32_t(frames & 0xFF) << MDP_MON_FREEZE_FRAMES_SHIFT);
}

// New content: background and window position
void vary(Bench& bench, MonScene& scene, int port, int step) {
  scene.out[port].bg_color = MDP_COLOR(37 * step + 5 * port, 1000 - 29 * step, 61 * step);
  scene.layer[port].win_x = port == 0 ? 30 + 3 * (step % 9) : 20 + 5 * (step % 7);
  bench.write(MDP_OUT_BG_COLOR(port), scene.out[port].bg_color);
  bench.write(MDP_LAYER_WIN_POS(port), MDP_PAIR(uint16_t(scene.layer[port].win_x), 0));
}

// Core cycle by which the newest result of a port has surely reached CRC_RESULT
uint64_t newest_latest(Bench& bench, int port) {
  const auto& entries = bench.mon.entries(port);
  for (auto it = entries.rbegin(); it != entries.rend(); ++it) {
    if (!it->reset) return it->latest;
  }
  return 0;
}

// Run until the port has given count more results and the last has been written
void run_results(Bench& bench, int port, int count) {
  size_t target = bench.mon.results(port).size() + size_t(count);
  bench.run_until([&] { return bench.mon.results(port).size() >= target || log().errors > 200; },
                  uint64_t(count + 2) * 400000, strf("%d results of port %d", count, port).c_str());
  uint64_t latest = newest_latest(bench, port);
  bench.run_until([&] { return bench.cycle() > latest; }, 100000, "the result to reach CRC_RESULT");
}

// Every result that no reset can have lost was read back exactly
void require_confirmed(Bench& bench, int port, size_t min_results) {
  size_t results = bench.mon.results(port).size();
  int open = bench.mon.unconfirmed(port);
  log().info("port %d: %zu monitor results, %" PRIu64 " strict and %" PRIu64 " loose CRC_RESULT reads, %d unconfirmed",
             port, results, bench.mon.strict_reads(port), bench.mon.loose_reads(port), open);
  if (open != 0) log().error("port %d: %d monitor results were never read back alone", port, open);
  if (results < min_results) log().error("port %d: %zu monitor results, at least %zu expected", port, results, min_results);
}

uint32_t irq_status(Bench& bench) { return bench.read(MDP_IRQ_STATUS); }

// The CRC the model predicts for a port's next frame or field from the shadow banks
uint32_t predicted_crc(Bench& bench, int port, int parity = 0) {
  bench.flush();
  mdp::Model next = bench.model();
  next.commit(port);
  mdp::Frame frame = next.compose(port, parity, bench.axi.mem);
  bench.check_table_use(next);
  return mdp::crc_region(frame, next.active_output(port).port);
}

bool check_value_ok() {
  const char* text = "123456789";
  uint32_t crc = ~crc32_bytes(reinterpret_cast<const uint8_t*>(text), std::strlen(text));
  if (crc != 0xCBF43926u) {
    log().error("CRC-32 check value 0x%08x, the standard's is 0xCBF43926", crc);
    return false;
  }
  return true;
}

}  // namespace

// Regions over a progressive port and an interlaced one: the whole frame, a
// small odd region, regions touching and crossing each edge, and empty ones.
// Every result is read back from CRC_RESULT and compared with the CRC of the
// port data the harness captured.
TOP_TEST(mon_crc) {
  BenchOptions opt = args.options();
  opt.port_period_ps = {{uint64_t(args.get("port0_ps", 3367)), uint64_t(args.get("port1_ps", 3367))}};
  Bench bench(opt);
  check_value_ok();
  MonScene scene = make_scene(bench);
  for (int port = 0; port < 2; ++port) {
    scene.out[port].mon_ctrl = mon_ctrl(true, false, false, 0);
    program(bench, scene, port);
    set_region(bench, port, {0, 0xFFFF, 0, 0xFFFF, "everything"});
  }
  bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));
  run_results(bench, 0, 2);
  run_results(bench, 1, 2);

  const Region regions0[] = {
      {0, 256, 0, 8, "whole frame"},         {37, 101, 3, 6, "small odd region"},
      {0, 1, 0, 8, "left column"},           {255, 256, 7, 8, "bottom-right pixel"},
      {201, 0xFFFF, 5, 9999, "right and bottom edges"}, {0, 40, 0, 1, "top-left corner"},
      {50, 50, 0, 8, "empty columns"},       {100, 20, 2, 6, "inverted"},
      {300, 400, 0, 8, "right of the active area"},     {0, 256, 8, 12, "below the active area"},
      {1, 255, 1, 7, "inner frame"}};
  const Region regions1[] = {
      {0, 192, 0, 5, "whole field"},          {13, 77, 1, 4, "small odd region"},
      {191, 192, 0, 5, "right column"},       {0, 192, 4, 5, "bottom line"},
      {150, 0xFFFF, 2, 0xFFFF, "right and bottom edges"}, {0, 2, 0, 1, "top-left corner"},
      {0, 192, 3, 3, "empty lines"},          {9, 8, 0, 5, "inverted"},
      {0, 192, 5, 50, "below the active area"}, {192, 500, 0, 5, "right of the active area"},
      {1, 191, 1, 4, "inner field"}};

  std::set<uint32_t> values[2];
  int step = 0;
  for (size_t n = 0; n < sizeof(regions0) / sizeof(regions0[0]); ++n) {
    log().info("region %zu: port 0 %s, port 1 %s", n, regions0[n].name, regions1[n].name);
    for (int port = 0; port < 2; ++port) {
      vary(bench, scene, port, ++step);
      set_region(bench, port, port ? regions1[n] : regions0[n]);
    }
    bench.commit_each(MDP_GO_OUT(0) | MDP_GO_OUT(1));
    run_results(bench, 0, 3);
    run_results(bench, 1, 4);
    for (int port = 0; port < 2; ++port) values[port].insert(bench.mon.results(port).back()->value);
  }

  // Reads in the last active line still return the previous frame's result
  log().info("reads in the last active line");
  for (int frame = 0; frame < 4; ++frame) {
    bench.run_to_line(0, scene.out[0].vact - 1);
    bench.run_cycles(uint64_t(bench.rng.range(0, 100)) * uint64_t(frame));
    size_t count = bench.mon.results(0).size();
    bench.read(MDP_CRC_RESULT(0));
    if (bench.mon.results(0).size() != count) log().error("the read in the last line came after the frame's end");
  }

  // New timing and region in one commit
  log().info("new timing with the region");
  scene.out[0].hact = 240;
  scene.out[0].vact = 7;
  bench.write(MDP_OUT_HTIMING0(0), MDP_PAIR(scene.out[0].hact, scene.out[0].htotal));
  bench.write(MDP_OUT_VTIMING0(0), MDP_PAIR(scene.out[0].vact, scene.out[0].vtotal0));
  set_region(bench, 0, {33, 0xFFFF, 2, 0xFFFF, "right part"});
  bench.commit_each(MDP_GO_OUT(0));
  run_results(bench, 0, 3);

  // CRC_EN off: no result, CRC_RESULT keeps its value
  log().info("monitor off for one program");
  for (int port = 0; port < 2; ++port) {
    bench.write(MDP_OUT_MON_CTRL(port), mon_ctrl(false, false, false, 0));
    vary(bench, scene, port, ++step);
  }
  bench.commit_each(MDP_GO_OUT(0) | MDP_GO_OUT(1));
  size_t before[2] = {bench.mon.results(0).size(), bench.mon.results(1).size()};
  bench.run_frames(0, 3);
  bench.run_frames(1, 4);
  for (int port = 0; port < 2; ++port) {
    bench.read(MDP_CRC_RESULT(port));
    if (bench.mon.results(port).size() != before[port])
      log().error("port %d gave a result with CRC_EN off", port);
  }
  for (int port = 0; port < 2; ++port) {
    bench.write(MDP_OUT_MON_CTRL(port), mon_ctrl(true, false, false, 0));
    set_region(bench, port, {3, 99, 1, 4, "again"});
  }
  bench.commit_each(MDP_GO_OUT(0) | MDP_GO_OUT(1));
  run_results(bench, 0, 2);
  run_results(bench, 1, 3);

  bench.check_status();
  for (int port = 0; port < 2; ++port) {
    require_confirmed(bench, port, 30);
    log().info("port %d: %zu distinct results over the regions", port, values[port].size());
    // Two empty regions give 0; the others differ
    if (values[port].size() < 7) log().error("port %d: only %zu distinct results", port, values[port].size());
    if (!values[port].count(0)) log().error("port %d: no empty region gave 0", port);
  }
  return bench.finish(args.name);
}

// DR-14: content and CRC_EXPECT committed together never mismatch on the
// first frame of the new program; a changed pixel and a wrong expected value
// raise CRC_MISMATCH, in IRQ_STATUS and on o_irq
TOP_TEST(mon_dr14) {
  Bench bench(args.options());
  MonScene scene = make_scene(bench);
  const int port = 0;
  const Region region = {20, 230, 1, 7, "region"};
  scene.out[port].mon_ctrl = mon_ctrl(true, true, false, 0);
  program(bench, scene, port);
  set_region(bench, port, region);
  bench.write(MDP_OUT_CRC_EXPECT(port), predicted_crc(bench, port));
  bench.write(MDP_IRQ_ENABLE, MDP_IRQ_CRC_MISMATCH(port));
  bench.bring_up(MDP_GO_OUT(port));
  run_results(bench, port, 2);

  // A second surface to switch to
  uint32_t other = bench.alloc(200 * 4 * 8);
  fill_surface(bench, other, pitch_for(MDP_FMT_ARGB8888, 200), 200 * 4, 8, 4, 0);

  auto expect_bit = [&](bool want, const char* when) {
    uint32_t status = irq_status(bench);
    bool bit = (status & MDP_IRQ_CRC_MISMATCH(port)) != 0;
    bench.run_cycles(4);
    if (bit != want) log().error("%s: CRC_MISMATCH%d is %d, expected %d", when, port, bit, want);
    if (bench.irq_pin() != want) log().error("%s: o_irq is %d, expected %d", when, bench.irq_pin(), want);
  };
  auto clear_bit = [&] {
    bench.write(MDP_IRQ_STATUS, MDP_IRQ_CRC_MISMATCH(port));
    bench.flush();
    bench.run_cycles(4);
  };
  expect_bit(false, "first program");

  // New content with its expected value, GO at random points of the frame
  uint32_t base_now = scene.surface[0];
  int rounds = int(args.get("rounds", 12));
  for (int round = 0; round < rounds; ++round) {
    bench.run_cycles(uint64_t(bench.rng.range(0, 6000)));
    vary(bench, scene, port, round + 1);
    if (round % 3 == 1) {
      base_now = base_now == other ? scene.surface[0] : other;
      bench.write(MDP_LAYER_BASE0(port), base_now);
    }
    uint32_t expect = predicted_crc(bench, port);
    bench.write(MDP_OUT_CRC_EXPECT(port), expect);
    bench.go(MDP_GO_OUT(port));
    bench.wait_go_done(port);
    run_results(bench, port, 2);
    auto results = bench.mon.results(port);
    log().info("round %d: expected 0x%08x, results 0x%08x 0x%08x", round, expect, results[results.size() - 2]->value,
               results.back()->value);
    expect_bit(false, strf("round %d", round).c_str());
  }

  // One changed pixel in memory, changed back after one frame
  log().info("one pixel changed for one frame");
  uint32_t pixel_addr = base_now + 3 * pitch_for(MDP_FMT_ARGB8888, 200) + 4 * 100;
  uint32_t old_value = 0;
  for (int b = 0; b < 4; ++b) old_value |= uint32_t(bench.axi.mem.read8(pixel_addr + uint32_t(b))) << (8 * b);
  int changes = 0;
  bench.on_frame = [&](int p, const FrameExpect&, const mdp::Frame&) {
    if (p != port) return;
    if (changes == 0) bench.axi.mem.write32(pixel_addr, old_value ^ 0xFF000001u);
    if (changes == 1) bench.axi.mem.write32(pixel_addr, old_value);
    ++changes;
  };
  run_results(bench, port, 3);
  bench.on_frame = nullptr;
  uint64_t mismatches = bench.mon.mismatches(port);
  expect_bit(true, "changed pixel");
  clear_bit();
  expect_bit(false, "after the clear");
  run_results(bench, port, 2);
  expect_bit(false, "pixel restored");
  if (mismatches != 1) log().error("%" PRIu64 " mismatching results for one changed frame", mismatches);

  // A wrong expected value mismatches on every frame
  log().info("wrong expected value");
  uint32_t expect = predicted_crc(bench, port);
  bench.write(MDP_OUT_CRC_EXPECT(port), expect ^ 0x80000000u);
  bench.go(MDP_GO_OUT(port));
  bench.wait_go_done(port);
  for (int frame = 0; frame < 3; ++frame) {
    run_results(bench, port, 1);
    expect_bit(true, strf("wrong expected value, frame %d", frame).c_str());
    clear_bit();
    expect_bit(false, "after the clear");
  }

  // CRC_CHECK_EN off with the wrong value: no mismatch
  bench.write(MDP_OUT_MON_CTRL(port), mon_ctrl(true, false, false, 0));
  bench.go(MDP_GO_OUT(port));
  bench.wait_go_done(port);
  clear_bit();
  run_results(bench, port, 3);
  expect_bit(false, "check disabled");

  // Interlaced: the expected value of field 0 with new content, so every
  // field 1 mismatches and no field 0 does, from the first field on
  const int field_port = 1;
  scene.out[field_port].mon_ctrl = mon_ctrl(true, true, false, 0);
  program(bench, scene, field_port);
  set_region(bench, field_port, {10, 170, 0, 5, "region"});
  bench.write(MDP_OUT_CRC_EXPECT(field_port), predicted_crc(bench, field_port, 0));
  bench.write(MDP_IRQ_ENABLE, MDP_IRQ_CRC_MISMATCH(field_port));
  bench.bring_up(MDP_GO_OUT(field_port));
  auto field_bit = [&](bool want, const char* when) {
    uint32_t status = irq_status(bench);
    bool bit = (status & MDP_IRQ_CRC_MISMATCH(field_port)) != 0;
    bench.run_cycles(4);
    if (bit != want) log().error("%s: CRC_MISMATCH%d is %d, expected %d", when, field_port, bit, want);
    if (bench.irq_pin() != want) log().error("%s: o_irq is %d, expected %d", when, bench.irq_pin(), want);
    if (bit) {
      bench.write(MDP_IRQ_STATUS, MDP_IRQ_CRC_MISMATCH(field_port));
      bench.flush();
    }
  };
  for (int round = 0; round < 4; ++round) {
    for (int field = 0; field < 4; ++field) {
      run_results(bench, field_port, 1);
      int parity = bench.mon.results(field_port).back()->parity;
      field_bit(parity == 1, strf("round %d, field %d", round, parity).c_str());
    }
    bench.run_cycles(uint64_t(bench.rng.range(0, 8000)));
    vary(bench, scene, field_port, 20 + round);
    bench.write(MDP_OUT_CRC_EXPECT(field_port), predicted_crc(bench, field_port, 0));
    bench.go(MDP_GO_OUT(field_port));
    bench.wait_go_done(field_port);
    bench.write(MDP_IRQ_STATUS, MDP_IRQ_CRC_MISMATCH(field_port));
    bench.flush();
  }

  bench.check_status();
  require_confirmed(bench, port, 30);
  require_confirmed(bench, field_port, 16);
  return bench.finish(args.name);
}

namespace {

// Frozen-frame phases on one port. Results are counted from a state with no
// previous result; FROZEN must appear exactly after result first_frozen.
struct FreezeCheck {
  Bench& bench;
  int port;
  bool interlaced;

  bool bit() {
    bool set = (irq_status(bench) & MDP_IRQ_FROZEN(port)) != 0;
    bench.run_cycles(4);
    if (set != bench.irq_pin()) log().error("port %d: FROZEN %d but o_irq %d", port, set, bench.irq_pin());
    return set;
  }
  void clear() {
    bench.write(MDP_IRQ_STATUS, MDP_IRQ_FROZEN(port));
    bench.flush();
  }
  // Results 1 to count, FROZEN expected from result first_frozen on (0: never)
  void expect(const char* phase, int count, int first_frozen) {
    for (int k = 1; k <= count; ++k) {
      run_results(bench, port, 1);
      bool want = first_frozen > 0 && k >= first_frozen;
      bool set = bit();
      log().info("port %d %s: result %d 0x%08x, run %d, FROZEN %d", port, phase, k,
                 bench.mon.results(port).back()->value, bench.mon.run(port), set);
      if (set != want) log().error("port %d %s: FROZEN %d after result %d, expected %d", port, phase, set, k, want);
    }
  }
  // Results that a repeated run needs before FROZEN: fields repeat their own parity
  int at(int frames) const { return frames + (interlaced ? 2 : 1); }
  void commit(uint32_t ctrl) {
    bench.write(MDP_OUT_MON_CTRL(port), ctrl);
    bench.go(MDP_GO_OUT(port));
    bench.wait_go_done(port);
  }
};

}  // namespace

// A static image raises FROZEN after exactly FREEZE_FRAMES repeated results,
// once per run; new content starts a new run; content changing every frame,
// FREEZE_FRAMES 0 and a frame without a result never freeze. Port 0 is
// progressive, port 1 interlaced with fields that differ from each other.
TOP_TEST(mon_frozen) {
  Bench bench(args.options());
  MonScene scene = make_scene(bench);
  const int frames = int(args.get("freeze_frames", 3));
  bench.write(MDP_IRQ_ENABLE, MDP_IRQ_FROZEN(0) | MDP_IRQ_FROZEN(1));

  for (int port = 0; port < 2; ++port) {
    log().info("port %d: %s", port, port ? "interlaced" : "progressive");
    FreezeCheck check{bench, port, port == 1};
    scene.out[port].mon_ctrl = mon_ctrl(true, false, true, frames);
    program(bench, scene, port);
    set_region(bench, port, {0, 0xFFFF, 0, 0xFFFF, "all"});
    bench.bring_up(MDP_GO_OUT(port));

    // Static image from the first whole frame
    check.expect("static", check.at(frames) + 2, check.at(frames));
    if (port == 1) {
      auto results = bench.mon.results(port);
      if (results[results.size() - 1]->value == results[results.size() - 2]->value)
        log().error("port 1: the two fields give the same CRC, so parity is not exercised");
    }
    check.clear();
    check.expect("static after the clear", 3, 0);

    // New content: a new run
    vary(bench, scene, port, 7);
    check.commit(mon_ctrl(true, false, true, frames));
    check.expect("new content", check.at(frames) + 1, check.at(frames));
    check.clear();

    // Content changing in every frame and field
    uint32_t pitch = port ? pitch_for(MDP_FMT_RGB888, 120) : pitch_for(MDP_FMT_ARGB8888, 200);
    uint32_t counter = 0;
    bench.on_frame = [&](int p, const FrameExpect&, const mdp::Frame&) {
      if (p != port) return;
      ++counter;
      for (uint32_t row = 2; row < 4; ++row) {
        uint32_t addr = scene.surface[port] + row * pitch + 40;
        bench.axi.mem.write8(addr, uint8_t(counter * 37 + row));
        bench.axi.mem.write8(addr + 1, uint8_t(counter * 91 + row));
      }
    };
    check.expect("changing content", 8, 0);
    bench.on_frame = nullptr;
    check.clear();

    // FREEZE_FRAMES 1: at the first repeated result
    vary(bench, scene, port, 9);
    check.commit(mon_ctrl(true, false, true, 1));
    check.expect("one frame", check.at(1) + 1, check.at(1));
    check.clear();

    // A frame without a result clears the run and the stored results
    check.commit(mon_ctrl(false, false, true, frames));
    bench.run_frames(port, 3);
    check.commit(mon_ctrl(true, false, true, frames));
    check.expect("after frames without a result", check.at(frames) + 1, check.at(frames));
    check.clear();

    // FREEZE_FRAMES 0 never raises it, nor does FREEZE_EN 0
    vary(bench, scene, port, 11);
    check.commit(mon_ctrl(true, false, true, 0));
    check.expect("FREEZE_FRAMES 0", check.at(frames) + 1, 0);
    vary(bench, scene, port, 12);
    check.commit(mon_ctrl(true, false, false, frames));
    check.expect("FREEZE_EN 0", check.at(frames) + 1, 0);

    // Enabled in the middle of a long run: raised at its first result
    check.commit(mon_ctrl(true, false, true, frames));
    check.expect("enabled in a long run", 2, 1);
    check.clear();
  }
  bench.check_status();
  require_confirmed(bench, 0, 20);
  require_confirmed(bench, 1, 20);
  return bench.finish(args.name);
}

// Underflow pixels enter the CRC as driven: a memory stall in the middle of
// every frame, and UNDERFLOW_COUNT and the UNDERFLOW interrupt against the
// pixels the harness saw in the underflow color
TOP_TEST(mon_underflow) {
  BenchOptions opt = args.options();
  opt.allow_underflow = {{true, false}};
  opt.strict_fetch = false;
  Bench bench(opt);
  MonScene scene = make_scene(bench);
  const int port = 0;
  // A one-segment ring: a stall of a few microseconds empties it. A long
  // blanking lets every stall end before the next commit line.
  scene.layer[port].ring[0] = ring_of(0, 1);
  OutputSetup tall = timing_small(256, 400, 8, 40, 4, opt.core_period_ps, opt.port_period_ps[port]);
  tall.bg_color = scene.out[port].bg_color;
  tall.underflow_color = scene.out[port].underflow_color;
  scene.out[port] = tall;
  scene.out[port].mon_ctrl = mon_ctrl(true, false, false, 0);
  program(bench, scene, port);
  set_region(bench, port, {16, 240, 2, 8, "region"});
  bench.write(MDP_IRQ_ENABLE, MDP_IRQ_UNDERFLOW(port));
  bench.bring_up(MDP_GO_OUT(port));
  run_results(bench, port, 1);
  if (bench.read(MDP_UNDERFLOW_COUNT(port)) != 0 || bench.underflow_pixels(port) != 0)
    log().error("underflow before any stall");
  if (irq_status(bench) & MDP_IRQ_UNDERFLOW(port)) log().error("UNDERFLOW%d set before any stall", port);

  uint32_t underflow = scene.out[port].underflow_color;
  int frames = int(args.get("frames", 10));
  int with_underflow = 0;
  bench.on_frame = [&](int p, const FrameExpect&, const mdp::Frame& frame) {
    if (p != port) return;
    int count = 0;
    for (int y = 2; y < 8; ++y) {
      for (int x = 16; x < 240; ++x) count += frame.at(x, y) == underflow;
    }
    if (count > 0) ++with_underflow;
  };
  for (int frame = 0; frame < frames; ++frame) {
    // Stall from one of the first lines, so that the buffers run out before the last line
    int line = int(bench.rng.range(0, 2));
    bench.run_to_line(port, line);
    bench.run_cycles(uint64_t(bench.rng.range(0, 300)));
    double stall_us = 8.0 + double(bench.rng.range(0, 60)) / 10.0;
    log().info("frame %d: memory stall of %.1f us at line %d", frame, stall_us, line);
    bench.axi.stall(bench.now_ps(), uint64_t(stall_us * 1e6));
    run_results(bench, port, 1);

    // In blanking the count is settled
    bench.run_to_line(port, scene.out[port].vact + 2);
    uint32_t count = bench.read(MDP_UNDERFLOW_COUNT(port));
    uint64_t seen = bench.underflow_pixels(port);
    log().info("frame %d: UNDERFLOW_COUNT%d %u, the harness saw %" PRIu64, frame, port, count, seen);
    if (count != seen) log().error("UNDERFLOW_COUNT%d is %u, the port showed %" PRIu64 " underflow pixels", port, count, seen);
    uint32_t status = irq_status(bench);
    bench.run_cycles(4);
    bool bit = (status & MDP_IRQ_UNDERFLOW(port)) != 0;
    if (bit != (seen > 0)) log().error("UNDERFLOW%d is %d with %" PRIu64 " underflow pixels", port, bit, seen);
    if (bench.irq_pin() != bit) log().error("o_irq %d with UNDERFLOW%d %d enabled", bench.irq_pin(), port, bit);
  }
  bench.on_frame = nullptr;

  // Clearing the counter and the bit
  bench.write(MDP_UNDERFLOW_COUNT(port), 0);
  bench.write(MDP_IRQ_STATUS, MDP_IRQ_UNDERFLOW(port));
  run_results(bench, port, 2);
  bench.run_to_line(port, scene.out[port].vact + 2);
  if (bench.read(MDP_UNDERFLOW_COUNT(port)) != 0) log().error("UNDERFLOW_COUNT%d not cleared", port);
  bench.run_cycles(4);
  if (bench.irq_pin()) log().error("o_irq high after UNDERFLOW%d was cleared without new underflow", port);

  log().info("%d of %d frames had underflow pixels in the region, %" PRIu64 " underflow pixels in all",
             with_underflow, frames, bench.underflow_pixels(port));
  if (with_underflow < frames / 2) log().error("only %d frames had underflow pixels in the region", with_underflow);
  bench.check_status();
  require_confirmed(bench, port, size_t(frames));
  return bench.finish(args.name);
}

namespace {

// An APB read of CRC_RESULT in the first cycle it can start after a reset.
// After a core reset it reads 0: no result can cross while the crossing recovers.
void read_crc_at(Bench& bench, int port, uint64_t cycle, bool zero) {
  ApbOp op;
  op.addr = MDP_CRC_RESULT(port);
  op.not_before = cycle;
  op.guarded = false;
  op.done = [port, zero](const ApbOp&, const ApbResult& result) {
    log().info("CRC_RESULT%d right after the reset: 0x%08x, %d wait states, cycle %" PRIu64, port, result.rdata,
               result.waits, result.cycle);
    if (zero && result.rdata != 0) log().error("CRC_RESULT%d reads 0x%08x right after a core reset", port, result.rdata);
  };
  bench.push(op);
}

}  // namespace

// A port reset in mid-frame with the monitor running: the cut frame gives no
// result, CRC_RESULT keeps the last one, results resume with the first whole
// frame after the restart, and the freeze run starts again
TOP_TEST(mon_reset_port) {
  int port = int(args.get("port", 0));
  Bench bench(args.options());
  MonScene scene = make_scene(bench);
  const int frames = 2;
  // The fields of port 1 differ, so only port 0 checks an expected value
  for (int p = 0; p < 2; ++p) {
    scene.out[p].mon_ctrl = mon_ctrl(true, p == 0, true, frames);
    program(bench, scene, p);
    set_region(bench, p, {4, 180, 0, 0xFFFF, "region"});
    bench.write(MDP_OUT_CRC_EXPECT(p), predicted_crc(bench, p));
  }
  bench.write(MDP_IRQ_ENABLE, MDP_IRQ_FROZEN(port) | MDP_IRQ_CRC_MISMATCH(port));
  bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));
  FreezeCheck check{bench, port, port == 1};

  for (int round = 0; round < int(args.get("rounds", 3)); ++round) {
    run_results(bench, port, check.at(frames) + 1);
    check.clear();
    if (check.bit()) log().error("round %d: FROZEN%d set again in the same run", round, port);

    // Reset in the middle of the active lines
    bench.run_to_line(port, scene.out[port].vact / 2);
    bench.run_cycles(uint64_t(bench.rng.range(10, 150)));
    size_t before = bench.mon.results(port).size();
    uint64_t cycles = uint64_t(bench.rng.range(1, 40));
    log().info("round %d: port %d reset for %" PRIu64 " port cycles at line %d", round, port, cycles,
               bench.sink[port]->frame_line());
    bench.on_release = [&bench, port](int released) {
      if (released != port_domain(port)) return;
      read_crc_at(bench, port, bench.cycle(), false);
      bench.on_release = nullptr;
    };
    bench.port_reset(port, cycles);

    // The first whole frame after the restart gives the first result, and
    // FROZEN needs a whole new run
    check.expect("after the port reset", check.at(frames) + 1, check.at(frames));
    size_t after = bench.mon.results(port).size();
    if (after != before + size_t(check.at(frames) + 1))
      log().error("round %d: %zu results after the reset", round, after - before);
    if (bench.mon.mismatches(port) != 0) log().error("a mismatch with the expected value committed");
    bench.run_frames(1 - port, 1);
  }
  bench.check_status();
  require_confirmed(bench, 0, 10);
  require_confirmed(bench, 1, 10);
  return bench.finish(args.name);
}

// A core reset in mid-frame with the monitor running: CRC_RESULT reads 0 in
// the first cycle after the reset, the ports keep their monitor settings and
// give results of the underflow color, and the freeze run of a port whose
// image does not change goes on across the reset
TOP_TEST(mon_reset_core) {
  BenchOptions opt = args.options();
  opt.allow_underflow = {{true, true}};
  opt.strict_fetch = false;
  Bench bench(opt);
  MonScene scene = make_scene(bench);
  const int frames = 2;
  // Port 1 shows only its background, in the underflow color
  scene.out[1].bg_color = scene.out[1].underflow_color;
  scene.layer[1].owner = MDP_OWNER_NONE;
  for (int p = 0; p < 2; ++p) {
    scene.out[p].mon_ctrl = mon_ctrl(true, false, true, frames);
    program(bench, scene, p);
    set_region(bench, p, {0, 0xFFFF, 1, 0xFFFF, "region"});
  }
  bench.write(MDP_IRQ_ENABLE, MDP_IRQ_FROZEN(1));
  bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));
  FreezeCheck check1{bench, 1, true};
  run_results(bench, 0, 2);
  run_results(bench, 1, check1.at(frames) + 1);

  for (int round = 0; round < int(args.get("rounds", 3)); ++round) {
    check1.clear();
    bench.run_to_line(0, scene.out[0].vact / 2);
    bench.run_cycles(uint64_t(bench.rng.range(10, 150)));
    uint64_t cycles = uint64_t(bench.rng.range(1, 20));
    log().info("round %d: core reset for %" PRIu64 " cycles at port 0 line %d", round, cycles,
               bench.sink[0]->frame_line());
    bench.flush();
    read_crc_at(bench, 0, bench.cycle() + 1 + cycles, true);
    read_crc_at(bench, 1, bench.cycle() + 1 + cycles, true);
    bench.core_reset(cycles);
    bench.run_until([&] { return bench.core_in_reset(); }, 1000, "the core reset");
    bench.run_until([&] { return !bench.core_in_reset(); }, 1000, "the core reset release");
    bench.flush();
    bench.write(MDP_IRQ_ENABLE, MDP_IRQ_FROZEN(1));

    // Results go on with the kept settings; port 1's run was never broken
    run_results(bench, 0, 3);
    run_results(bench, 1, 4);
    if (check1.bit()) log().error("round %d: FROZEN1 raised again in a run that went on across the core reset", round);
    int run = bench.mon.run(1);
    if (run < 4) log().error("round %d: port 1 run count %d, the image never changed", round, run);

    // A new program restores the frames
    for (int p = 0; p < 2; ++p) {
      program(bench, scene, p);
      set_region(bench, p, {0, 0xFFFF, 1, 0xFFFF, "region"});
    }
    bench.commit_each(MDP_GO_OUT(0) | MDP_GO_OUT(1));
    run_results(bench, 0, 2);
    run_results(bench, 1, 2);
  }
  bench.check_status();
  require_confirmed(bench, 0, 10);
  require_confirmed(bench, 1, 10);
  return bench.finish(args.name);
}

// The run count saturates at 255: FREEZE_EN set after 300 repeated results
// with FREEZE_FRAMES 200 raises FROZEN at the first result, where a count
// that wrapped would stand at 44
TOP_TEST(mon_frozen_saturate) {
  Bench bench(args.options());
  const BenchOptions& opt = bench.opt;
  const int port = 0;
  OutputSetup out = timing_small(64, 128, 4, 8, 4, opt.core_period_ps, opt.port_period_ps[port]);
  out.bg_color = MDP_COLOR(300, 600, 900);
  out.mon_ctrl = mon_ctrl(true, false, false, 200);
  bench.program_output(port, out);
  set_region(bench, port, {0, 0xFFFF, 0, 0xFFFF, "all"});
  bench.write(MDP_IRQ_ENABLE, MDP_IRQ_FROZEN(port));
  bench.bring_up(MDP_GO_OUT(port));
  FreezeCheck check{bench, port, false};

  int repeats = int(args.get("repeats", 300));
  for (int done = 0; done < repeats; done += 50) {
    run_results(bench, port, 50);
    log().info("%zu results, run count %d", bench.mon.results(port).size(), bench.mon.run(port));
  }
  if (check.bit()) log().error("FROZEN%d set with FREEZE_EN 0", port);
  if (bench.mon.run(port) != 255) log().error("the model's run count is %d, not 255", bench.mon.run(port));
  check.commit(mon_ctrl(true, false, true, 200));
  check.expect("enabled after a saturated run", 2, 1);
  bench.check_status();
  require_confirmed(bench, port, size_t(repeats));
  return bench.finish(args.name);
}

namespace {

int selftest_errors = 0;

void expect_equal(const char* what, uint64_t got, uint64_t want) {
  if (got == want) return;
  ++selftest_errors;
  log().error("%s: %" PRIu64 " (0x%" PRIx64 "), expected %" PRIu64 " (0x%" PRIx64 ")", what, got, got, want, want);
}

mdp::Frame flat_frame(int width, int height, uint32_t value) {
  mdp::Frame frame(width, height);
  for (auto& pixel : frame.pixels) pixel = value;
  return frame;
}

mdp::PortCfg monitor_cfg(bool interlaced, bool freeze, int frames) {
  mdp::PortCfg cfg;
  cfg.enable = true;
  cfg.interlaced = interlaced;
  cfg.crc_en = true;
  cfg.freeze_en = freeze;
  cfg.freeze_frames = frames;
  cfg.crc_x1 = 0xFFFF;
  cfg.crc_y1 = 0xFFFF;
  return cfg;
}

}  // namespace

// The harness's CRC, the model's monitor rules and the CRC_RESULT check,
// without the design: known answers, and checks that must fire
TOP_TEST(mon_selftest) {
  Rng rng(args.seed);

  // Known answers of CRC-32
  log().info("CRC-32 known answers");
  check_value_ok();
  const uint8_t zeros[4] = {0, 0, 0, 0};
  expect_equal("CRC of four zero bytes", ~crc32_bytes(zeros, 4), 0x2144DF1Cu);
  expect_equal("CRC of no bytes", ~crc32_bytes(zeros, 0), 0);
  expect_equal("one black pixel", crc32_pixels(flat_frame(1, 1, 0), 0, 1, 0, 1), 0x2144DF1Cu);
  mdp::PortCfg cfg = monitor_cfg(false, false, 0);
  expect_equal("model, one black pixel", mdp::crc_region(flat_frame(1, 1, 0), cfg), 0x2144DF1Cu);

  // The model's region CRC against the harness's on random frames and regions
  log().info("model and harness CRC over random regions");
  for (int n = 0; n < 200; ++n) {
    mdp::Frame frame(int(rng.range(1, 40)), int(rng.range(1, 12)));
    for (auto& pixel : frame.pixels) pixel = rng.u32() & 0x3FFFFFFFu;
    cfg.crc_x0 = int(rng.range(0, 45));
    cfg.crc_x1 = rng.chance(0.2) ? 0xFFFF : int(rng.range(0, 45));
    cfg.crc_y0 = int(rng.range(0, 14));
    cfg.crc_y1 = rng.chance(0.2) ? 0xFFFF : int(rng.range(0, 14));
    uint32_t model = mdp::crc_region(frame, cfg);
    uint32_t own = crc32_pixels(frame, cfg.crc_x0, cfg.crc_x1, cfg.crc_y0, cfg.crc_y1);
    expect_equal("model against harness CRC", model, own);
    bool empty = cfg.crc_x0 >= std::min(cfg.crc_x1, frame.width) || cfg.crc_y0 >= std::min(cfg.crc_y1, frame.height);
    if (empty) expect_equal("empty region", model, 0);
  }

  // Freeze runs: progressive
  log().info("freeze runs");
  mdp::Frame a = flat_frame(4, 2, 1);
  mdp::Frame b = flat_frame(4, 2, 2);
  {
    mdp::MonitorState state;
    mdp::PortCfg prog = monitor_cfg(false, true, 2);
    const mdp::Frame* seq[] = {&a, &a, &a, &a, &b, &b, &b};
    const int runs[] = {0, 1, 2, 3, 0, 1, 2};
    const bool frozen[] = {false, false, true, false, false, false, true};
    for (int n = 0; n < 7; ++n) {
      mdp::MonitorResult result = state.frame(*seq[n], prog, 0);
      expect_equal(strf("progressive result %d run", n).c_str(), uint64_t(result.run), uint64_t(runs[n]));
      expect_equal(strf("progressive result %d frozen", n).c_str(), result.frozen, frozen[n]);
    }
    // A frame without a result clears the run; FREEZE_FRAMES 0 never freezes
    mdp::PortCfg off = prog;
    off.crc_en = false;
    expect_equal("no result", state.frame(b, off, 0).valid, false);
    expect_equal("after no result", uint64_t(state.frame(b, prog, 0).run), 0);
    mdp::PortCfg zero = monitor_cfg(false, true, 0);
    for (int n = 0; n < 4; ++n) expect_equal("FREEZE_FRAMES 0", state.frame(b, zero, 0).frozen, false);
    // Saturation at 255, and FREEZE_EN set in a long run
    mdp::PortCfg quiet = monitor_cfg(false, false, 200);
    for (int n = 0; n < 300; ++n) state.frame(b, quiet, 0);
    expect_equal("saturated run", uint64_t(state.run()), 255);
    expect_equal("enabled in a saturated run", state.frame(b, monitor_cfg(false, true, 200), 0).frozen, true);
    // Mismatch
    mdp::PortCfg check = prog;
    check.crc_check_en = true;
    check.crc_expect = state.frame(a, prog, 0).crc;
    expect_equal("expected value met", state.frame(a, check, 0).mismatch, false);
    expect_equal("expected value missed", state.frame(b, check, 0).mismatch, true);
  }

  // Freeze runs: interlaced fields compare with their own parity
  {
    mdp::MonitorState state;
    mdp::PortCfg fields = monitor_cfg(true, true, 2);
    const int runs[] = {0, 0, 1, 2, 3, 4};
    const bool frozen[] = {false, false, false, true, false, false};
    for (int n = 0; n < 6; ++n) {
      mdp::MonitorResult result = state.frame(n % 2 ? b : a, fields, n % 2);
      expect_equal(strf("interlaced result %d run", n).c_str(), uint64_t(result.run), uint64_t(runs[n]));
      expect_equal(strf("interlaced result %d frozen", n).c_str(), result.frozen, frozen[n]);
    }
    state.clear();
    expect_equal("after a port reset", uint64_t(state.frame(a, fields, 0).run), 0);
  }

  // CRC_RESULT reads against results in flight, lost and reset
  log().info("CRC_RESULT read checks");
  {
    MonTracker tracker;
    std::string expected;
    bool strict = false;
    tracker.core_reset(10);
    tracker.core_release(20);
    expect_equal("power-up value", tracker.check_read(0, 0, 300, &expected, &strict) && strict, true);
    mdp::PortCfg on = monitor_cfg(false, false, 0);
    uint32_t first = tracker.frame(0, 0, a, on, 1000, 1040)->value;
    uint32_t second = crc32_pixels(b, 0, 0xFFFF, 0, 0xFFFF);
    expect_equal("result in flight, old value", tracker.check_read(0, 0, 1020, &expected, &strict), true);
    expect_equal("result in flight, loose", strict, false);
    expect_equal("result in flight, new value", tracker.check_read(0, first, 1020, &expected, &strict), true);
    expect_equal("result written, old value refused", tracker.check_read(0, 0, 1041, &expected, &strict), false);
    expect_equal("result written, new value", tracker.check_read(0, first, 1041, &expected, &strict) && strict, true);
    expect_equal("another value refused", tracker.check_read(0, second, 1041, &expected, &strict), false);
    expect_equal("confirmed", uint64_t(tracker.unconfirmed(0)), 0);
    // A core reset sets 0; a result in the recovery may be lost
    tracker.core_reset(2000);
    expect_equal("after a core reset, 0", tracker.check_read(0, 0, 2002, &expected, &strict) && strict, true);
    expect_equal("after a core reset, old value refused", tracker.check_read(0, first, 2002, &expected, &strict), false);
    tracker.core_release(2005);
    tracker.frame(0, 0, b, on, 2100, 2140);
    expect_equal("result in the recovery, lost", tracker.check_read(0, 0, 3000, &expected, &strict), true);
    expect_equal("result in the recovery, written", tracker.check_read(0, second, 3000, &expected, &strict), true);
    tracker.frame(0, 0, a, on, 5000, 5040);
    expect_equal("next result", tracker.check_read(0, first, 6000, &expected, &strict) && strict, true);
    expect_equal("port 1 untouched by port 0", tracker.check_read(1, 0, 6000, &expected, &strict) && strict, true);
    // A port reset while a result is in flight
    tracker.frame(0, 0, b, on, 7000, 7040);
    tracker.port_reset(0, 7010);
    expect_equal("result cut by a port reset, kept", tracker.check_read(0, first, 8000, &expected, &strict), true);
    expect_equal("result cut by a port reset, written", tracker.check_read(0, second, 8000, &expected, &strict), true);
  }

  log().info("monitor self-test: %d errors", selftest_errors);
  std::printf("%s %s seed %" PRIu64 "\n", log().errors == 0 ? "PASS" : "FAIL", args.name.c_str(), args.seed);
  return log().errors == 0 ? 0 : 1;
}

// A port disabled at its commit line and enabled again cuts no frame, so no
// frame goes without a result: the stored result and the run survive, and
// the same image after the restart continues the run
TOP_TEST(mon_frozen_idle) {
  Bench bench(args.options());
  MonScene scene = make_scene(bench);
  const int port = 0;
  const int frames = 2;
  scene.out[port].mon_ctrl = mon_ctrl(true, false, true, frames);
  program(bench, scene, port);
  set_region(bench, port, {0, 0xFFFF, 0, 0xFFFF, "all"});
  bench.write(MDP_IRQ_ENABLE, MDP_IRQ_FROZEN(port));
  bench.bring_up(MDP_GO_OUT(port));
  FreezeCheck check{bench, port, false};
  check.expect("static", frames + 2, frames + 1);
  check.clear();

  for (int round = 0; round < 2; ++round) {
    // Disabled, then enabled with the same program
    log().info("round %d: port disabled and enabled again", round);
    OutputSetup off = scene.out[port];
    off.enable = false;
    bench.program_output(port, off);
    bench.commit_each(MDP_GO_OUT(port));
    bench.run_us(30.0);
    program(bench, scene, port);
    bench.bring_up(MDP_GO_OUT(port));
    int run = bench.mon.run(port);
    check.expect("after the restart", 3, 0);
    if (bench.mon.run(port) != run + 3) log().error("the model's run went from %d to %d", run, bench.mon.run(port));
  }
  bench.check_status();
  require_confirmed(bench, port, 10);
  return bench.finish(args.name);
}
