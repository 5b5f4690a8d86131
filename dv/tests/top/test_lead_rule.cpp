// Lead of a commit line against the rule

#include <algorithm>
#include <cinttypes>
#include <vector>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"

using namespace tb;

namespace {

// Output 0 of 598x4 with 324-pair lines, as in video_commit_lead: two
// graphics layers that stay and an unscaled NV21 V0, brought up. Every ring's
// URGENT level covers the bytes of its layer's first line, as the rule needs.
struct LeadScene {
  OutputSetup out;
  LayerSetup v0;
};

LeadScene bring_up_rule_scene(Bench& bench, int lead) {
  LeadScene scene;
  BenchOptions& opt = bench.opt;
  OutputSetup& out = scene.out;
  out = timing_small(598, 648, 4, 10, 5, opt.core_period_ps, opt.port_period_ps[0]);
  out.vtotal0 = out.vact + std::max(lead, 4);
  out.commit_line = out.vtotal0 - lead;
  out.vsync_start = out.vact + 1;
  out.vsync_end = out.vact + 2;
  out.bg_color = MDP_COLOR(300, 600, 900);
  out.underflow_color = MDP_COLOR(1023, 0, 1023);
  log().info("output 0: %s, line budget %d, %d lines of lead", describe(out).c_str(), out.line_budget, lead);

  scene.v0 = bring_up_lead_scene(bench, out, 4);
  scene.v0.ring[0].urgent = 24;
  return scene;
}

// The rule for the shadow program of output 0 as if it were committed now,
// with no beat owed at the event
LeadRule preview_rule(Bench& bench, int64_t copy_cycles) {
  mdp::Model preview = bench.model();
  preview.commit(0);
  const mdp::PortCfg& cfg = preview.active_output(0).port;
  LeadMemory memory = bench.lead_memory(0, cfg.vtotal0 - cfg.commit_line);
  memory.outstanding_beats = 0;
  memory.old_bursts = {};
  uint64_t period = bench.opt.port_period_ps[0];
  int64_t line = int64_t(uint64_t(cfg.htotal / 2) * period / bench.opt.core_period_ps);
  return lead_rule(preview, 0, 0, copy_cycles, memory, bench.opt.core_period_ps, period, line);
}

// Cycles from a commit-line event at the port to the core's commit point, at most
constexpr uint64_t kEventWindow = 48;

// Fixed memory latency for the rule's figures
void set_latency(Bench& bench, double ns) {
  bench.axi.cfg.latency_min_ns = ns;
  bench.axi.cfg.latency_max_ns = ns;
}

// Commit, then the first frame and three more: underflow pixels of the first
// frame and of the others, and the rule the harness took at the commit
struct CommitResult {
  bool committed = false;
  LeadRule rule;
  uint64_t first = 0;
  uint64_t later = 0;
};

CommitResult commit_and_run(Bench& bench) {
  CommitResult result;
  commit_output(bench, 0);
  result.committed = expect_committed(bench, 0, "the program with the scaled V0 was not taken");
  if (!result.committed) return result;
  result.rule = bench.last_lead(0);
  log().info("harness rule at the commit: %s", result.rule.str().c_str());

  uint64_t before = bench.underflow_pixels(0);
  bench.run_frames(0, 1);
  result.first = bench.underflow_pixels(0) - before;
  log().info("first frame after the commit: %" PRIu64 " underflow pixels", result.first);
  before = bench.underflow_pixels(0);
  bench.run_frames(0, 3);
  result.later = bench.underflow_pixels(0) - before;
  log().info("the three frames after it: %" PRIu64 " underflow pixels, %" PRIu64 " frames compared", result.later,
             bench.frames_checked(0));
  return result;
}

}  // namespace

// A scaled V0 and its scaler table committed on a lead that meets the rule by
// a small margin: the memory latency is the largest that keeps the margin
// non-negative, in steps of 10 ns. The first frame and the ones after it must
// show no underflow pixel.
TOP_TEST(lead_rule_met) {
  BenchOptions opt = args.options();
  Bench bench(opt);
  set_latency(bench, 300.0);
  bench.axi.cfg.bandwidth_gbps = 16.0;
  bench.axi.cfg.arready_probability = 0.8;
  bench.axi.cfg.rgap_probability = 0.1;
  LeadScene scene = bring_up_rule_scene(bench, int(args.get("lead", 6)));

  // Stage the program and the table
  write_scaler(bench, MDP_SCALER_V0, scaler_lanczos());
  bench.program_layer(2, scene.v0);
  bench.flush();
  int64_t copy = int64_t(mdp::Model::copy_length(2));

  // Largest latency whose margin is not negative
  double latency = args.get_double("latency_ns", -1.0);
  if (latency < 0) {
    latency = -1.0;
    for (double ns = 3000.0; ns >= 50.0; ns -= 10.0) {
      set_latency(bench, ns);
      if (preview_rule(bench, copy).margin >= int64_t(args.get("target", 0))) {
        latency = ns;
        break;
      }
    }
    if (latency < 0) {
      log().error("no memory latency from 50 to 3,000 ns meets the rule with %d lines of lead", int(args.get("lead", 6)));
      return bench.finish(args.name);
    }
  }
  set_latency(bench, latency);
  log().info("memory latency %.0f ns; preview %s", latency, preview_rule(bench, copy).str().c_str());

  CommitResult result = commit_and_run(bench);
  if (result.committed) {
    if (!result.rule.valid || !result.rule.holds)
      log().error("the harness found the lead short of the rule at the commit (margin %" PRId64 "), the setup missed it",
                  result.rule.margin);
    if (result.rule.margin > result.rule.lead / 8)
      log().error("margin %" PRId64 " of a lead of %" PRId64 " cycles is not small", result.rule.margin,
                  result.rule.lead);
    if (result.first != 0) log().error("the first frame after the commit shows %" PRIu64 " underflow pixels", result.first);
    if (result.later != 0) log().error("the frames after the first show %" PRIu64 " underflow pixels", result.later);
    log().info("lead %" PRId64 " cycles, rule needs %" PRId64 ", margin %+" PRId64 " at %.0f ns", result.rule.lead,
               result.rule.need, result.rule.margin, latency);
  }
  uint32_t count = bench.read(MDP_UNDERFLOW_COUNT(0));
  if (count != 0) log().error("UNDERFLOW_COUNT0 is %u, the target is 0", count);
  bench.check_status();
  return bench.finish(args.name);
}

// The same program with a gamma copy on a lead shorter than the rule: the
// first frame must show underflow, with exact timing and pixel counts, and
// every frame after it must be exact without underflow
TOP_TEST(lead_rule_short) {
  BenchOptions opt = args.options();
  Bench bench(opt);
  double latency = args.get_double("latency_ns", 800.0);
  set_latency(bench, latency);
  bench.axi.cfg.bandwidth_gbps = 16.0;
  bench.axi.cfg.arready_probability = 0.8;
  bench.axi.cfg.rgap_probability = 0.1;
  int lead = int(args.get("lead", 5));
  LeadScene scene = bring_up_rule_scene(bench, lead);

  // Stage the program, the scaler table and one gamma entry
  write_scaler(bench, MDP_SCALER_V0, scaler_lanczos());
  bench.write(MDP_GAMMA(0u, 1u, 512u), 2048);
  bench.program_layer(2, scene.v0);
  bench.flush();
  LeadRule preview = preview_rule(bench, int64_t(mdp::kGammaDepth));
  log().info("memory latency %.0f ns; preview %s", latency, preview.str().c_str());

  CommitResult result = commit_and_run(bench);
  if (result.committed) {
    if (!result.rule.valid || result.rule.holds)
      log().error("the harness found the lead meets the rule at the commit (margin %+" PRId64 "), the setup missed it",
                  result.rule.margin);
    if (result.first == 0)
      log().error("the first frame after the commit shows no underflow, %" PRId64 " cycles short of the rule",
                  -result.rule.margin);
    if (result.later != 0) log().error("the frames after the first show %" PRIu64 " underflow pixels", result.later);
    log().info("lead %" PRId64 " cycles, rule needs %" PRId64 ", margin %+" PRId64 " at %.0f ns: %" PRIu64
               " underflow pixels in the first frame",
               result.rule.lead, result.rule.need, result.rule.margin, latency, result.first);
  }
  if (bench.lead_stats().accepted != 1)
    log().error("%" PRIu64 " frames had their underflow accepted, expected the first frame only",
                bench.lead_stats().accepted);
  bench.check_status();
  return bench.finish(args.name);
}

// Two commits of output 0 back to back: the first shortens the frame to 830
// cycles and copies a gamma table (1,024 cycles), so the next commit line
// comes while that copy runs, and the second commit there restores the long
// frame and changes the background and the CLUT. The two commits share one
// COMMIT, the gamma copy restarts from entry 0, the frame between the two
// events is never started and shows the underflow color, and the frame that
// the shared start composes comes from the second commit's set, without
// underflow since its lead meets the rule.
TOP_TEST(lead_commit_during_copy) {
  Bench bench(args.options());
  Rng& rng = bench.rng;
  const BenchOptions& opt = bench.opt;
  set_latency(bench, 300.0);

  // Long frame: 100-pair lines, 4 active lines and 18 of lead
  OutputSetup slow = timing_small(64, 200, 4, 22, 18, opt.core_period_ps, opt.port_period_ps[0]);
  slow.gamma_en = true;
  slow.bg_color = MDP_COLOR(100, 200, 300);
  slow.underflow_color = MDP_COLOR(1023, 0, 1023);
  // Short frame: 64-pair lines, 2 active lines and 4 of lead
  OutputSetup fast = timing_small(64, 128, 2, 8, 4, opt.core_period_ps, opt.port_period_ps[0]);
  fast.vtotal0 = 8;
  fast.commit_line = 4;
  fast.vsync_start = 3;
  fast.vsync_end = 4;
  fast.gamma_en = true;
  fast.bg_color = MDP_COLOR(700, 100, 400);
  fast.underflow_color = slow.underflow_color;
  log().info("long frame %s, short frame %s", describe(slow).c_str(), describe(fast).c_str());

  std::vector<uint32_t> clut = random_clut(rng);
  for (int channel = 0; channel < 3; ++channel) write_gamma(bench, 0, channel, random_gamma(rng));
  bench.write_clut(0, clut);
  fill_surface(bench, 0x10000000, pitch_for(MDP_FMT_INDEX8, 64), 64, 4, 1, 0);
  LayerSetup g0 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_INDEX8, 0x10000000, 64, 4, 0, 0, ring_of(0, 2));
  g0.alpha_mode = MDP_ALPHA_GLOBAL;
  g0.global_alpha = 0xC0;
  bench.program_output(0, slow);
  bench.program_layer(0, g0);
  bench.bring_up(MDP_GO_OUT(0));
  bench.run_frames(0, 2);

  for (int round = 0; round < int(args.get("rounds", 2)); ++round) {
    // First commit, a frame ahead: the short frame and one gamma entry, with COMMIT0 cleared
    bench.run_to_line(0, slow.commit_line + 1);
    bench.write(MDP_IRQ_STATUS, MDP_IRQ_COMMIT(0));
    bench.write(MDP_GAMMA(0u, uint32_t(round % 3), uint32_t(rng.range(0, 1023))), uint32_t(rng.range(0, 4095)));
    bench.program_output(0, fast);
    bench.go(MDP_GO_OUT(0));
    bench.flush();

    // Second commit, written from 150 cycles after the first commit-line
    // event: the long frame, a new background and 16 CLUT entries
    uint64_t merged = bench.lead_stats().merged;
    OutputSetup back = slow;
    back.bg_color = MDP_COLOR(rng.range(0, 1023), rng.range(0, 1023), rng.range(0, 1023));
    uint64_t first_event = 0;
    uint64_t between = 0;
    bool armed = true;
    bench.on_event = [&](int port, bool commit_line, int) {
      if (port != 0 || !commit_line || !armed || bench.model().go_pending(0)) return;
      armed = false;
      first_event = bench.cycle();
      between = bench.frame_starts(0);
      uint64_t at = bench.cycle() + 150;
      std::vector<std::pair<uint32_t, uint32_t>> writes = output_writes(0, back);
      for (int i = 0; i < 16; ++i) {
        uint32_t index = uint32_t(rng.range(0, 255));
        clut[index] = rng.u32() & 0xFFFFFFu;
        writes.push_back({MDP_CLUT(0u, index), clut[index]});
      }
      writes.push_back({MDP_GO, MDP_GO_OUT(0)});
      for (const auto& write : writes) bench.write_at(write.first, write.second, at, false);
    };
    // The frame between the events shows no composed pixel
    int64_t composed = -1;
    bench.on_frame = [&](int port, const FrameExpect& expect, const mdp::Frame& frame) {
      if (port != 0 || between == 0 || expect.serial != between) return;
      composed = 0;
      for (uint32_t pixel : frame.pixels) composed += pixel != (fast.underflow_color & 0x3FFFFFFFu);
    };
    bench.run_until([&] { return !armed; }, 400000, "the first commit");
    bench.on_event = nullptr;
    if (bench.last_outcome(0) != mdp::Model::Outcome::kCommitted) log().error("round %d: first commit not taken", round);

    // COMMIT0 is still clear 1,300 cycles after the first event, after the
    // first commit's own copy would have ended
    ApbOp op;
    op.addr = MDP_IRQ_STATUS;
    op.not_before = first_event + 1300;
    op.guarded = false;
    ApbResult early = bench.access(op);
    log().info("round %d: IRQ_STATUS 0x%08x at cycle %" PRIu64 ", %" PRIu64 " cycles after the first event", round,
               early.rdata, early.cycle, early.cycle - first_event);
    if (early.rdata & MDP_IRQ_COMMIT(0))
      log().error("round %d: COMMIT0 raised before the second commit's copies ended", round);

    // The copies end, restarted by the second commit
    bench.wait_go_done(0);
    if (bench.last_outcome(0) != mdp::Model::Outcome::kCommitted) log().error("round %d: second commit not taken", round);
    if (bench.lead_stats().merged != merged + 1)
      log().error("round %d: %" PRIu64 " frame starts shared, expected one", round, bench.lead_stats().merged - merged);
    uint64_t serial = bench.frame_starts(0);
    const mdp::Model::CopyRun* gamma = nullptr;
    for (const auto& run : bench.model().copy_runs()) {
      if (run.table == 5) gamma = &run;
    }
    if (!gamma || gamma->last + 1 - gamma->first != uint64_t(mdp::kGammaDepth) || gamma->first < first_event + 700) {
      log().error("round %d: the model does not restart the gamma copy at the second commit", round);
      break;
    }

    // The frame's first read follows the shared frame start, once the restarted copy has ended
    uint64_t start = gamma->last + 2;
    uint64_t read = 0;
    bench.run_until([&] { return bench.first_read(0, serial, &read); }, 20000, "the shared frame's first read");
    int64_t offset = int64_t(read) - int64_t(start);
    log().info("round %d: gamma copy restarted at cycle %" PRIu64 ", frame start at cycle %" PRIu64
               " by the model, first read of frame %" PRIu64 " at %+" PRId64,
               round, gamma->first, start, serial, offset);
    if (offset < -int64_t(kEventWindow) || offset > 64)
      log().error("round %d: frame %" PRIu64 " read first at cycle %" PRIu64 ", %+" PRId64
                  " from its frame start after the restarted copy",
                  round, serial, read, offset);

    bench.on_frame = nullptr;
    if (composed != 0)
      log().error("round %d: frame %" PRIu64 " between the events %s", round, between,
                  composed < 0 ? "was not shown" : strf("shows %" PRId64 " composed pixels", composed).c_str());

    // COMMIT0 set, once
    uint32_t status = bench.read(MDP_IRQ_STATUS);
    if (!(status & MDP_IRQ_COMMIT(0))) log().error("round %d: COMMIT0 not raised after the shared copies", round);

    // Frames of the second set, the first one within its lead
    uint64_t before = bench.underflow_pixels(0);
    bench.run_frames(0, 3);
    if (bench.underflow_pixels(0) != before)
      log().error("round %d: %" PRIu64 " underflow pixels after the shared frame start", round,
                  bench.underflow_pixels(0) - before);
    slow = back;
  }
  bench.check_status();
  return bench.finish(args.name);
}
