// Register map and checker at the top

#include <cinttypes>
#include <set>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"

using namespace tb;

namespace {

bool is_table(uint32_t addr) { return addr >= 0x1000; }

// An access checked against the model, with the wait states of the specification
ApbResult checked(Bench& bench, bool write, uint32_t addr, uint32_t data = 0, uint32_t strb = 0xF) {
  ApbOp op;
  op.write = write;
  op.addr = addr;
  op.data = data;
  op.strb = strb;
  ApbResult result = bench.access(op);
  mdp::ApbResult want = write ? mdp::ApbResult() : bench.model().apb_read(addr);
  if (!want.slverr && !result.slverr) {
    int waits = (!write && is_table(addr)) ? 1 : 0;
    if (!is_table(addr) || !write) {
      if (result.waits != waits)
        log().error("%s of 0x%04x took %d wait states, expected %d", write ? "write" : "read", addr, result.waits, waits);
    }
  }
  return result;
}

// Offsets of the register map
std::vector<uint32_t> register_addresses() {
  std::vector<uint32_t> list;
  for (uint32_t addr = 0; addr < 0x500; addr += 4) list.push_back(addr);
  return list;
}

std::vector<uint32_t> table_addresses(Rng& rng) {
  std::vector<uint32_t> list;
  for (uint32_t layer = 0; layer < 2; ++layer) {
    for (uint32_t i : {0u, 1u, 2u, 127u, 254u, 255u}) list.push_back(MDP_CLUT(layer, i));
  }
  for (uint32_t scaler = 0; scaler < 3; ++scaler) {
    for (uint32_t phase : {0u, 1u, 31u, 63u}) {
      for (uint32_t word = 0; word < 16; ++word) list.push_back(MDP_SCOEF_BASE(scaler) + 0x40u * phase + 4u * word);
    }
  }
  for (uint32_t out = 0; out < 2; ++out) {
    for (uint32_t channel = 0; channel < 4; ++channel) {
      for (uint32_t i : {0u, 1u, 511u, 1023u}) list.push_back(MDP_GAMMA(out, channel, i));
    }
  }
  for (int i = 0; i < 64; ++i) list.push_back(uint32_t(rng.range(0x500, 0xFFFF)) & ~3u);
  return list;
}

}  // namespace

// Reset values, holes, read-only registers, strobes, tables, counters and a
// random storm of accesses, every one against the model
TOP_TEST(regs_map) {
  Bench bench(args.options());
  Rng& rng = bench.rng;

  log().info("reset values of the register map");
  for (uint32_t addr : register_addresses()) checked(bench, false, addr);
  // Table entries hold random values until written, so each is written first
  log().info("tables and holes");
  std::vector<uint32_t> tables = table_addresses(rng);
  for (uint32_t addr : tables) {
    checked(bench, true, addr, rng.u32());
    checked(bench, false, addr);
    checked(bench, true, addr, rng.u32(), uint32_t(rng.range(1, 14)));
    checked(bench, false, addr);
  }

  log().info("read-only registers and counters");
  const uint32_t read_only[] = {MDP_ID, MDP_VERSION, MDP_COMMIT_STATUS, MDP_REJECT_CAUSE(0), MDP_REJECT_CAUSE(1),
                                MDP_REJECT_CAUSE(2), MDP_ACTIVE_OWNERS, MDP_CRC_RESULT(0), MDP_CRC_RESULT(1),
                                MDP_FRAME_COUNT(0), MDP_FRAME_COUNT(1)};
  for (uint32_t addr : read_only) {
    checked(bench, true, addr, rng.u32());
    checked(bench, false, addr);
  }
  for (uint32_t addr : {MDP_UNDERFLOW_COUNT(0), MDP_UNDERFLOW_COUNT(1), MDP_BUS_ERROR_COUNT(0), MDP_BUS_ERROR_COUNT(3)}) {
    checked(bench, true, addr, rng.u32(), uint32_t(rng.range(0, 15)));
    checked(bench, false, addr);
  }

  log().info("byte strobes");
  for (uint32_t addr : register_addresses()) {
    if (addr == MDP_GO || addr == MDP_WB_START || addr == MDP_IRQ_STATUS) continue;
    for (uint32_t strb = 0; strb < 16; strb += uint32_t(rng.range(1, 5))) {
      checked(bench, true, addr, rng.u32(), strb);
      checked(bench, false, addr);
    }
  }

  log().info("random accesses");
  std::vector<uint32_t> all = register_addresses();
  for (uint32_t addr : tables) {
    if (!bench.model().apb_read(addr).slverr) all.push_back(addr);
  }
  int count = int(args.get("accesses", 3000));
  std::set<uint32_t> written(tables.begin(), tables.end());
  for (int i = 0; i < count; ++i) {
    uint32_t addr = (rng.chance(0.9) ? rng.pick(all) : uint32_t(rng.range(0, 0xFFFF))) & ~3u;
    if (addr == MDP_GO || addr == MDP_WB_START) continue;
    bool write = rng.chance(0.5);
    uint32_t strb = rng.chance(0.8) ? 0xF : uint32_t(rng.range(0, 15));
    bool table = is_table(addr) && !bench.model().apb_read(addr).slverr;
    if (table && write && strb == 0xF) written.insert(addr);
    if (table && !write && !written.count(addr)) continue;
    checked(bench, write, addr, rng.u32(), strb);
  }
  bench.check_status();
  return bench.finish(args.name);
}

// GO of random programs, some breaking one checker rule, against the model's
// verdicts; accepted programs run and their frames are checked
TOP_TEST(regs_checker) {
  Bench bench(args.options());
  Rng& rng = bench.rng;
  const BenchOptions& opt = bench.opt;
  int programs = int(args.get("programs", 24));
  for (int index = 0; index < programs; ++index) {
    int owner = int(rng.range(0, 1));
    OutputSetup out = random_timing(rng, 256, 5, opt.core_period_ps, opt.port_period_ps[owner]);
    random_post(rng, out);
    out.gamma_en = false;
    out.enable = rng.chance(0.8);
    RandomLayer layer = random_graphics_layer(bench, owner, 0, out, random_ring(rng, owner * 24, 24, 1), Placement::kAny);
    if (layer.setup.fmt == MDP_FMT_INDEX8) bench.write_clut(owner, random_clut(rng));
    LayerSetup& s = layer.setup;

    // One broken rule in most programs
    int rule = int(rng.range(0, 14));
    switch (rule) {
      case 0: out.hact += 1; break;
      case 1: out.htotal = out.hact; break;
      case 2: out.commit_line = out.vact - 1; break;
      case 3: out.commit_line = out.vtotal0 - 3; break;
      case 4: s.fmt = int(rng.range(15, 31)); break;
      case 5: s.pitch0 = 0; break;
      case 6: s.base0 |= 8; break;
      case 7: s.fetch_budget = uint32_t(rng.range(0, 64)); break;
      case 8: out.line_budget = out.hact / 2 - 1; break;
      case 9: s.crop_w = 0; break;
      case 10: s.ring[0].size = 0; break;
      case 11: s.ring[0].urgent = s.ring[0].low + 1; break;
      case 12: s.win_x = 32767; break;
      default: break;
    }
    log().info("program %d: output %d %s, rule %d, G%d %s", index, owner, describe(out).c_str(), rule, owner,
               describe(s).c_str());
    bench.program_output(owner, out);
    bench.program_layer(owner, s);
    bench.go(MDP_GO_OUT(uint32_t(owner)));
    bench.wait_go_done(owner, 3000000);
    for (uint32_t addr : {MDP_GO, MDP_REJECT_CAUSE(0), MDP_REJECT_CAUSE(1), MDP_ACTIVE_OWNERS, MDP_COMMIT_STATUS})
      bench.read(addr);
    if (bench.model().active_output(owner).port.enable) bench.run_frames(owner, 1);
  }

  // Undefined format codes use no plane: with every plane rule broken
  // besides, REJECT_CAUSE shows rule 2 and the layer alone
  log().info("undefined format codes over bad planes");
  OutputSetup out = random_timing(rng, 256, 5, opt.core_period_ps, opt.port_period_ps[0]);
  out.gamma_en = false;
  bench.program_output(0, out);
  LayerSetup none;
  bench.program_layer(0, none);
  for (int layer : {0, 2}) {
    LayerSetup s = packed_layer(MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 0x10000000, 64, 4, 0, 0, ring_of(0, 2));
    s.fmt = int(rng.range(15, 31));
    s.base0 |= 8;
    s.pitch0 = 8;
    s.ring[0].base = 47;
    s.ring[0].size = 4;
    s.ring[0].low = s.ring[0].high + 1;
    s.fetch_budget = 0;
    log().info("%s with code %d, BASE0 0x%08x, pitch 8, ring 47 + 4, LOW over HIGH, fetch budget 0",
               layer == 0 ? "G0" : "V0", s.fmt, s.base0);
    bench.program_layer(layer, s);
    bench.go(MDP_GO_OUT(0));
    bench.wait_go_done(0, 3000000);
    uint32_t cause = bench.read(MDP_REJECT_CAUSE(0));
    uint32_t want = MDP_RULE_FORMAT | (1u << (16 + layer));
    if (cause != want) log().error("REJECT_CAUSE0 reads 0x%05x, expected 0x%05x", cause, want);
    bench.program_layer(layer, none);
  }
  bench.check_status();
  return bench.finish(args.name);
}

// The verdict is ready exactly CHECK_LATENCY cycles after the last shadow or
// GO write: COMMIT_STATUS is polled while GO waits for the commit line. Read
// data shows the state before the completing edge, so a read completing N
// cycles after the write sees the verdict ready for N > CHECK_LATENCY only.
TOP_TEST(regs_check_latency) {
  Bench bench(args.options());
  const BenchOptions& opt = bench.opt;
  OutputSetup out = timing_small(512, 1024, 4, 40, 20, opt.core_period_ps, opt.port_period_ps[0]);
  out.bg_color = MDP_COLOR(1, 2, 3);
  bench.program_output(0, out);
  bench.bring_up(MDP_GO_OUT(0));
  bench.run_frames(0, 1);

  uint64_t earliest = UINT64_MAX;
  uint64_t latest_busy = 0;
  for (int trial = 0; trial < int(args.get("trials", 6)); ++trial) {
    // Far from the commit point on both sides
    while (bench.predicted_commit_cycle(0) - int64_t(bench.cycle()) < 2500) bench.run_cycles(500);
    bench.run_cycles(uint64_t(trial % 2));
    ApbOp op;
    op.write = true;
    op.addr = trial % 2 ? MDP_GO : MDP_OUT_BG_COLOR(0);
    op.data = trial % 2 ? MDP_GO_OUT(0) : MDP_COLOR(trial, 2, 3);
    if (trial % 2 == 0) bench.go(MDP_GO_OUT(0));
    bench.flush();
    uint64_t event = bench.access(op).cycle;
    uint64_t first_ready = 0;
    uint64_t last_busy = event;
    ApbOp poll;
    poll.addr = MDP_COMMIT_STATUS;
    poll.not_before = event + 248 + uint64_t(trial % 3);
    while (bench.cycle() < event + 300) {
      ApbResult status = bench.access(poll);
      poll.not_before = 0;
      if (status.rdata & MDP_COMMIT_STATUS_READY(0)) {
        first_ready = status.cycle;
        break;
      }
      last_busy = status.cycle;
    }
    log().info("trial %d: verdict not ready %" PRIu64 " cycles after the write, ready after %" PRIu64, trial,
               last_busy - event, first_ready - event);
    if (first_ready == 0 || first_ready - event <= mdp::kCheckLatency || last_busy - event > mdp::kCheckLatency)
      log().error("verdict readiness does not follow the checker latency of %u cycles", mdp::kCheckLatency);
    earliest = std::min(earliest, first_ready - event);
    latest_busy = std::max(latest_busy, last_busy - event);
    bench.wait_go_done(0);
  }
  log().info("verdict ready from %" PRIu64 " cycles after the write, not ready at %" PRIu64, earliest, latest_busy);
  bench.check_status();
  return bench.finish(args.name);
}
