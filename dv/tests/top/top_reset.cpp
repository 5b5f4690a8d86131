// Domain resets shared by the top-level tests

#include "top_reset.h"

#include <algorithm>
#include <cinttypes>
#include <string>

#include "mdp_regs.h"

namespace tb {

bool capture_running(const Bench& bench) {
  const WbFrame* frame = bench.wb_frame();
  return frame && !frame->ended && frame->issued_all() > 0;
}

// Reset lengths: one cycle first, then short, long, and short again
uint64_t reset_length(Rng& rng, int round, int64_t long_max) {
  switch (round % 3) {
    case 0: return round == 0 ? 1 : uint64_t(rng.range(1, 3));
    case 1: return uint64_t(rng.range(2, 16));
    default: return uint64_t(rng.range(17, long_max));
  }
}

ApbOp first_op(bool write, uint32_t addr, uint32_t data, const char* when, std::function<void(const ApbResult&)> check) {
  ApbOp op;
  op.write = write;
  op.addr = addr;
  op.data = data;
  op.guarded = false;
  std::string label = when;
  op.done = [write, label, check](const ApbOp& done, const ApbResult& result) {
    log().info("%s: APB %s 0x%04x = 0x%08x at cycle %" PRIu64 ", %d wait states%s", label.c_str(),
               write ? "write" : "read", done.addr, write ? done.data : result.rdata, result.cycle, result.waits,
               result.slverr ? ", PSLVERR" : "");
    if (result.waits != 0) log().error("%s: a register access took %d wait states", label.c_str(), result.waits);
    if (check) check(result);
  };
  return op;
}

// Mid-traffic: reads and writes in flight, a capture being written. A port
// to be reset stays clear of the first 40 pairs of its commit line (and of
// its field-1 start line), where the event sent at pair 0 may still be
// crossing to the core. Early keeps it two lines before the end of its
// active area, so that its blender has not yet composed the whole frame.
// An interlaced port is stopped in either field.
bool to_mid_traffic(Bench& bench, int port, bool mid_burst, int reset_port, bool early) {
  const mdp::PortCfg& cfg = bench.sink[port]->cfg();
  int last_line = early ? cfg.vact - 3 : cfg.vact - 1;
  int field_line = cfg.interlaced && bench.rng.chance(0.5) ? cfg.vtotal0 : 0;
  if (!bench.run_to_line(port, field_line + int(bench.rng.range(0, last_line)))) return false;
  bench.run_cycles(uint64_t(bench.rng.range(0, 300)));
  auto near_event = [&] {
    if (reset_port < 0) return false;
    const FrameSink& sink = *bench.sink[reset_port];
    const mdp::PortCfg& reset_cfg = sink.cfg();
    int line = sink.frame_line();
    int end_line = reset_cfg.interlaced ? reset_cfg.vtotal0 + reset_cfg.vact : reset_cfg.vact;
    if (early && (line < 0 || line > end_line - 3)) return true;
    if (reset_cfg.interlaced && line == reset_cfg.commit_line - reset_cfg.vtotal1 && sink.pair() < 40) return true;
    return line == reset_cfg.commit_line && sink.pair() < 40;
  };
  return bench.run_until(
      [&] {
        return bench.apb.idle() && bench.axi.in_flight() > 0 && bench.axi.writes_outstanding() > 0 &&
               capture_running(bench) && (!mid_burst || bench.axi.mid_write_burst()) && !near_event();
      },
      300000, "reads, writes and a capture in flight");
}

// Late: from two lines before the end of the port's active area to the line
// before its commit line, while a capture of its blender is written, so that
// the blender may have composed the whole frame
bool to_late_point(Bench& bench, int port) {
  const mdp::PortCfg& cfg = bench.sink[port]->cfg();
  int end_line = cfg.interlaced ? cfg.vtotal0 + cfg.vact : cfg.vact;
  int last_line = std::max(end_line - 2, cfg.commit_line - 1);
  if (!bench.run_to_line(port, int(bench.rng.range(end_line - 2, last_line)))) return false;
  bench.run_cycles(uint64_t(bench.rng.range(0, 300)));
  return bench.run_until(
      [&] {
        const FrameSink& sink = *bench.sink[port];
        int line = sink.frame_line();
        bool late = line >= end_line - 2 && line < cfg.commit_line;
        const WbFrame* frame = bench.wb_frame();
        return bench.apb.idle() && frame && !frame->ended && late;
      },
      300000, "a capture in flight late in the frame");
}

void log_reset_point(Bench& bench, int round, const char* what, uint64_t cycles) {
  const WbFrame* frame = bench.wb_frame();
  log().info("round %d: %s for %" PRIu64 " cycles at %s and %s, %d reads in flight%s, %d writes outstanding%s, "
             "capture %" PRIu64 " at burst %zu of %zu",
             round, what, cycles, bench.sink[0]->position().c_str(), bench.sink[1]->position().c_str(),
             bench.axi.in_flight(), bench.axi.mid_read_burst() ? " (inside an R burst)" : "",
             bench.axi.writes_outstanding(), bench.axi.mid_write_burst() ? " (inside a W burst)" : "",
             frame ? frame->serial : 0, frame ? frame->issued_all() : 0, frame ? frame->bursts() : 0);
}

// A capture of the port's own blender that the restart's frame start may
// have cut ends in a way that only WB_STATUS tells, so it is read until
// idle. A capture that received its last pixel while the port was held
// ends done, and write-back may then take the restart's frame start.
bool settle_own_capture(Bench& bench, int port, uint64_t released, int round, int polls) {
  if (!bench.run_until([&] { return bench.sink[port]->running(); }, 100000, "the port restart")) return false;
  auto restarted = [&] {
    const WbFrame* frame = bench.wb_frame();
    return frame && !frame->ended && frame->start_lo >= released;
  };
  uint32_t status = MDP_WB_STATUS_BUSY;
  int reads = 0;
  for (; reads < polls && (status & MDP_WB_STATUS_BUSY) && !restarted(); ++reads) {
    bench.run_cycles(100);
    status = bench.read(MDP_WB_STATUS);
  }
  if (reads == 0)
    log().info("round %d: WB_STATUS not read after the restart, busy with a capture taken at the restart", round);
  else
    log().info("round %d: WB_STATUS 0x%02x after the restart%s", round, status,
               restarted() ? ", busy with a capture taken at the restart" : "");
  if ((status & MDP_WB_STATUS_BUSY) && !restarted())
    log().error("round %d: write-back still busy %d cycles after the restart", round, 100 * polls);
  return true;
}

}  // namespace tb
