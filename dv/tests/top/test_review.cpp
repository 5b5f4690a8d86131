// Design-review findings and review cases on the graphics path

#include <cinttypes>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"

using namespace tb;

// Port settings take effect in the frame they were committed with: a width
// change from 1920 to 1280 at a commit, whose first frame is correct
TOP_TEST(review_width_change) {
  Bench bench(args.options());
  const BenchOptions& opt = bench.opt;
  OutputSetup wide = timing_1080(8, 6, 4, opt.core_period_ps, opt.port_period_ps[0]);
  wide.bg_color = MDP_COLOR(100, 100, 900);
  wide.underflow_color = MDP_COLOR(1023, 0, 1023);
  fill_surface(bench, 0x10000000, pitch_for(MDP_FMT_ARGB8888, 1920), 1920 * 4, 8, 4, 0);
  LayerSetup g0 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 0x10000000, 1920, 8, 0, 0, ring_of(0, 12));
  bench.program_output(0, wide);
  bench.program_layer(0, g0);
  bench.bring_up(MDP_GO_OUT(0));
  bench.run_frames(0, 2);

  // 1280 wide on the 1,650-pixel line, the layer cropped to match
  OutputSetup narrow = timing_small(1280, 1650, 8, 14, 4, opt.core_period_ps, opt.port_period_ps[0]);
  narrow.hsync_start = 1280 + 110;
  narrow.hsync_end = 1280 + 150;
  narrow.bg_color = wide.bg_color;
  narrow.underflow_color = wide.underflow_color;
  LayerSetup cropped = g0;
  cropped.crop_x = 320;
  cropped.crop_w = 1280;
  cropped.win_w = 1280;
  for (int round = 0; round < 2; ++round) {
    bench.program_output(0, round == 0 ? narrow : wide);
    bench.program_layer(0, round == 0 ? cropped : g0);
    bench.go(MDP_GO_OUT(0));
    bench.wait_go_done(0);
    bench.run_frames(0, 2);
  }
  bench.check_status();
  return bench.finish(args.name);
}

// DR-1: staging-table writes in the cycles after a commit wait for the copy,
// so the committed frame uses the old table and the next commit the new one
TOP_TEST(dr1_table_copy) {
  Bench bench(args.options());
  const BenchOptions& opt = bench.opt;
  OutputSetup out = timing_small(256, 400, 6, 12, 4, opt.core_period_ps, opt.port_period_ps[0]);
  out.gamma_en = true;
  out.underflow_color = MDP_COLOR(1023, 0, 1023);
  fill_surface(bench, 0x10000000, pitch_for(MDP_FMT_INDEX8, 256), 256, 6, 1, 0);
  LayerSetup g0 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_INDEX8, 0x10000000, 256, 6, 0, 0, ring_of(0, 2));
  for (int channel = 0; channel < 3; ++channel) write_gamma(bench, 0, channel, random_gamma(bench.rng));
  bench.write_clut(0, random_clut(bench.rng));
  bench.program_output(0, out);
  bench.program_layer(0, g0);
  bench.bring_up(MDP_GO_OUT(0));
  bench.run_frames(0, 1);

  for (int round = 0; round < int(args.get("rounds", 3)); ++round) {
    // Commit, then rewrite both tables from the commit-line event on; the
    // guard holds the first write until the commit point has passed
    std::vector<uint32_t> gamma = random_gamma(bench.rng);
    std::vector<uint32_t> clut = random_clut(bench.rng);
    log().info("round %d: staged c0 entry 1023 is 0x%03x, the rewrite makes it 0x%03x", round,
               bench.model().apb_read(MDP_GAMMA(0u, 0u, 1023u)).data, gamma[1023]);
    bench.write(MDP_OUT_BG_COLOR(0), MDP_COLOR(round * 200, 300, 400));
    bench.go(MDP_GO_OUT(0));
    bench.flush();
    int held = 0;
    bool armed = true;
    bench.on_event = [&](int port, bool commit_line, int) {
      if (port != 0 || !commit_line || !armed || bench.model().go_pending(0)) return;
      armed = false;
      for (int i = 1023; i >= 0; --i) {
        ApbOp op;
        op.write = true;
        op.addr = MDP_GAMMA(0u, uint32_t(i % 3), uint32_t(i));
        op.data = gamma[size_t(i)];
        op.done = [&held, i](const ApbOp&, const ApbResult& result) {
          if (result.waits > 0) ++held;
          if (i == 1023) log().info("first table write completed after %d wait states", result.waits);
        };
        bench.push(op);
        if (i < 256) bench.write(MDP_CLUT(0u, uint32_t(i)), clut[size_t(i)]);
      }
    };
    bench.wait_go_done(0);
    bench.flush();
    bench.on_event = nullptr;
    log().info("round %d: %d gamma writes waited for the copy", round, held);
    bench.run_frames(0, 2);
    bench.go(MDP_GO_OUT(0));
    bench.wait_go_done(0);
    bench.run_frames(0, 2);
  }
  bench.check_status();
  return bench.finish(args.name);
}

// DR-3 on the graphics layers: output 1 releases G1 while its late bursts are
// in flight, output 0 commits G0 into G1's old ring, and no late beat lands there
TOP_TEST(dr3_ring_reuse) {
  BenchOptions opt = args.options();
  opt.allow_underflow = {{false, true}};
  opt.strict_fetch = false;
  Bench bench(opt);
  OutputSetup out0 = timing_small(256, 400, 6, 12, 4, opt.core_period_ps, opt.port_period_ps[0]);
  OutputSetup out1 = timing_small(320, 400, 4, 8, 4, opt.core_period_ps, opt.port_period_ps[1]);
  out0.underflow_color = MDP_COLOR(1023, 0, 1023);
  out1.underflow_color = MDP_COLOR(0, 1023, 0);
  fill_surface(bench, 0x10000000, pitch_for(MDP_FMT_ARGB8888, 256), 256 * 4, 6, 4, 0);
  fill_surface(bench, 0x30000000, pitch_for(MDP_FMT_ARGB8888, 320), 320 * 4, 4, 4, 0);
  LayerSetup g0 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 0x10000000, 256, 6, 0, 0, ring_of(0, 4));
  LayerSetup g1 = packed_layer(MDP_OWNER_OUT1, MDP_FMT_ARGB8888, 0x30000000, 320, 4, 0, 0, ring_of(16, 4));
  bench.program_output(0, out0);
  bench.program_output(1, out1);
  bench.program_layer(0, g0);
  bench.program_layer(1, g1);
  bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));
  bench.run_frames(1, 1);

  for (int round = 0; round < int(args.get("rounds", 2)); ++round) {
    // G1 falls behind, then output 1 releases it
    bench.axi.cfg.extra_latency_ns[1] = 10000;
    bench.run_frames(1, 1);
    LayerSetup off = g1;
    off.owner = MDP_OWNER_NONE;
    bench.program_layer(1, off);
    bench.go(MDP_GO_OUT(1));
    bench.wait_go_done(1);
    log().info("round %d: G1 released with %d bursts in flight", round, bench.axi.in_flight());
    if (bench.axi.in_flight() == 0) log().error("round %d: no burst of G1 in flight at its release", round);
    bench.axi.cfg.extra_latency_ns[1] = 0;

    // G0 takes G1's ring at once
    LayerSetup moved = g0;
    moved.ring[0] = ring_of(16, 4);
    bench.program_layer(0, moved);
    bench.go(MDP_GO_OUT(0));
    bench.wait_go_done(0);
    bench.run_frames(0, 3);

    // Back to the first rings
    bench.program_layer(0, g0);
    bench.go(MDP_GO_OUT(0));
    bench.wait_go_done(0);
    bench.program_layer(1, g1);
    bench.go(MDP_GO_OUT(1));
    bench.wait_go_done(1);
    bench.run_frames(1, 2);
  }
  bench.check_status();
  return bench.finish(args.name);
}

// DR-12: every read stays inside its plane's surface window, with crops whose
// rows start and end inside beats; a base off the 32-byte grid is rejected
TOP_TEST(dr12_surface_window) {
  Bench bench(args.options());
  const BenchOptions& opt = bench.opt;
  OutputSetup out = timing_small(320, 480, 6, 12, 4, opt.core_period_ps, opt.port_period_ps[0]);
  out.underflow_color = MDP_COLOR(1023, 0, 1023);
  bench.program_output(0, out);
  const int formats[] = {MDP_FMT_RGB888, MDP_FMT_RGB565, MDP_FMT_INDEX8, MDP_FMT_ARGB4444, MDP_FMT_BGRA8888};
  bench.write_clut(0, random_clut(bench.rng));
  bool first = true;
  for (int fmt : formats) {
    for (int round = 0; round < 2; ++round) {
      int bpp = mdp::format_bytes(fmt);
      int surface_w = int(bench.rng.range(40, 300));
      LayerSetup g0 = packed_layer(MDP_OWNER_OUT0, fmt, 0x10000000 + 0x100000u * uint32_t(round), surface_w, 9, 0, 0,
                                   ring_of(0, 8));
      g0.crop_x = int(bench.rng.range(1, 31));
      g0.crop_w = int(bench.rng.range(1, surface_w - g0.crop_x));
      g0.crop_y = 2;
      g0.crop_h = 6;
      g0.win_w = g0.crop_w;
      g0.win_h = g0.crop_h;
      g0.win_x = int(bench.rng.range(-10, 300));
      g0.pitch0 = uint32_t((g0.crop_x + g0.crop_w) * bpp + 31) & ~31u;
      fill_surface(bench, g0.base0, g0.pitch0, int(g0.pitch0), 9, 1, 0);
      log().info("format %d crop %d,%d %dx%d pitch %u", fmt, g0.crop_x, g0.crop_y, g0.crop_w, g0.crop_h, g0.pitch0);
      bench.program_layer(0, g0);
      if (first) {
        bench.bring_up(MDP_GO_OUT(0));
        first = false;
      } else {
        bench.go(MDP_GO_OUT(0));
        bench.wait_go_done(0);
      }
      bench.run_frames(0, 2);
    }
  }

  // Base off the grid
  LayerSetup bad = packed_layer(MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 0x10000010, 64, 4, 0, 0, ring_of(0, 4));
  bench.program_layer(0, bad);
  bench.go(MDP_GO_OUT(0));
  bench.wait_go_done(0);
  if (bench.last_outcome(0) != mdp::Model::Outcome::kRejected) log().error("a base off the 32-byte grid was taken");
  bench.read(MDP_REJECT_CAUSE(0));
  bench.run_frames(0, 2);
  bench.check_status();
  return bench.finish(args.name);
}

// DR-13: a layer owned by write-back cannot be committed onto an output
TOP_TEST(dr13_wb_owner) {
  Bench bench(args.options());
  const BenchOptions& opt = bench.opt;
  OutputSetup out = timing_small(256, 400, 6, 12, 4, opt.core_period_ps, opt.port_period_ps[0]);
  out.underflow_color = MDP_COLOR(1023, 0, 1023);
  fill_surface(bench, 0x10000000, pitch_for(MDP_FMT_ARGB8888, 256), 256 * 4, 6, 4, 0);
  fill_surface(bench, 0x30000000, pitch_for(MDP_FMT_ARGB8888, 100), 100 * 4, 4, 4, 0);
  LayerSetup g0 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 0x10000000, 256, 6, 0, 0, ring_of(0, 4));
  LayerSetup g1 = packed_layer(MDP_OWNER_WB, MDP_FMT_ARGB8888, 0x30000000, 100, 4, 20, 1, ring_of(8, 4));
  g1.zorder = 1;
  bench.program_output(0, out);
  bench.program_layer(0, g0);
  bench.program_layer(1, g1);
  bench.go(MDP_GO_WB);
  bench.wait_go_done(2);
  bench.read(MDP_ACTIVE_OWNERS);
  bench.bring_up(MDP_GO_OUT(0));
  bench.run_frames(0, 1);

  // Output 0 takes G1 while write-back owns it
  g1.owner = MDP_OWNER_OUT0;
  bench.program_layer(1, g1);
  bench.go(MDP_GO_OUT(0));
  bench.wait_go_done(0);
  if (bench.last_outcome(0) != mdp::Model::Outcome::kRejected)
    log().error("output 0 took a layer that write-back owns");
  bench.read(MDP_REJECT_CAUSE(0));
  bench.read(MDP_ACTIVE_OWNERS);
  bench.run_frames(0, 2);

  // Write-back releases it, then output 0 takes it
  g1.owner = MDP_OWNER_NONE;
  bench.program_layer(1, g1);
  bench.go(MDP_GO_WB);
  bench.wait_go_done(2);
  g1.owner = MDP_OWNER_OUT0;
  bench.program_layer(1, g1);
  bench.go(MDP_GO_OUT(0));
  bench.wait_go_done(0);
  bench.read(MDP_ACTIVE_OWNERS);
  bench.run_frames(0, 2);
  bench.check_status();
  return bench.finish(args.name);
}

// DR-11: read data of two layers interleaved beat by beat at the full AXI
// rate, with two full-width ARGB8888 layers on a 3840-wide output
TOP_TEST(dr11_interleave) {
  BenchOptions opt = args.options();
  Bench bench(opt);
  bench.axi.cfg.latency_min_ns = 100;
  bench.axi.cfg.latency_max_ns = 250;
  bench.axi.cfg.bandwidth_gbps = 0.0;
  bench.axi.cfg.interleave = true;
  int vact = int(args.get("vact", 6));
  OutputSetup out = timing_4k(vact, 6, 4, opt.core_period_ps, opt.port_period_ps[0]);
  out.underflow_color = MDP_COLOR(1023, 0, 1023);
  fill_surface(bench, 0x10000000, pitch_for(MDP_FMT_ARGB8888, 3840), 3840 * 4, vact, 4, 0);
  fill_surface(bench, 0x30000000, pitch_for(MDP_FMT_ABGR8888, 3840), 3840 * 4, vact, 4, 0);
  LayerSetup g0 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 0x10000000, 3840, vact, 0, 0, ring_of(0, 16));
  LayerSetup g1 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_ABGR8888, 0x30000000, 3840, vact, 0, 0, ring_of(16, 16));
  g1.zorder = 1;
  g1.alpha_mode = MDP_ALPHA_PIXEL;
  bench.program_output(0, out);
  bench.program_layer(0, g0);
  bench.program_layer(1, g1);
  bench.bring_up(MDP_GO_OUT(0));
  bench.run_frames(0, int(args.get("frames", 3)));
  bench.check_status();
  return bench.finish(args.name);
}
