// Domain resets shared by the top-level tests

#ifndef TOP_RESET_H
#define TOP_RESET_H

#include <array>
#include <cstdint>
#include <functional>

#include "tb_bench.h"

namespace tb {

// Pin checks at every edge: outputs after a core reset and during a port
// reset, and what the bench offers in the first cycle after a core reset
struct ResetWatch {
  Bench& bench;
  bool quiet = false;  // every active bank is disabled, so no request may be issued
  int port = -1;       // the port whose reset is checked

  // First core cycle after the core reset
  bool armed = false;
  bool write_first = false;
  bool offer_read = false;
  int first_cycles = 0;
  std::array<bool, kPorts> port_after_core{};

  // Port reset
  bool port_in_reset = false;
  bool port_released = false;
  uint64_t port_reset_pairs = 0;

  // First requests after a new program
  bool want_ar = false;
  bool want_aw = false;
  uint64_t first_ar = 0;
  uint64_t first_aw = 0;

  bool core_was_reset = false;
  bool after_port = false;
  uint64_t bready_low = 0;

  explicit ResetWatch(Bench& owner) : bench(owner) {
    bench.on_core_edge = [this] { core_edge(); };
    bench.on_port_edge = [this](int p, const PortOut& pins, bool reset) { port_edge(p, pins, reset); };
  }
  ~ResetWatch() {
    bench.on_core_edge = nullptr;
    bench.on_port_edge = nullptr;
  }

  void core_edge() {
    const CoreIn& in = bench.core_in();
    const CoreOut& out = bench.core_out();
    bool reset = !in.rst_n;
    bool first = core_was_reset && !reset;
    core_was_reset = reset;
    if (reset) return;

    // AXI traffic in the core's first cycle after a port reset
    if (after_port) {
      after_port = false;
      log().info("core cycle after the port reset: ARVALID %d ARREADY %d RVALID %d RREADY %d AWVALID %d WVALID %d "
                 "WREADY %d BVALID %d",
                 out.arvalid, in.arready, in.rvalid, out.rready, out.awvalid, out.wvalid, in.wready, in.bvalid);
    }

    // BREADY is high outside a core reset
    if (!out.bready && bready_low++ < 4)
      log().error("BREADY low %s", first ? "in the first cycle after the core reset" : "outside a core reset");

    if (first) {
      for (auto& pending : port_after_core) pending = true;
      log().info("first cycle after the core reset: PSEL %d PENABLE %d PWRITE %d RVALID %d ARREADY %d BVALID %d "
                 "AWREADY %d; the design drives RREADY %d BREADY %d ARVALID %d AWVALID %d WVALID %d",
                 in.psel, in.penable, in.pwrite, in.rvalid, in.arready, in.bvalid, in.awready, out.rready, out.bready,
                 out.arvalid, out.awvalid, out.wvalid);
      if (armed) {
        armed = false;
        ++first_cycles;
        if (!in.psel || in.penable || in.pwrite != write_first)
          log().error("the bench did not present the APB setup phase in the first cycle after the core reset");
        if (!in.bvalid || !in.awready || (offer_read ? !in.rvalid : !in.arready))
          log().error("the bench did not offer a response and ready in the first cycle after the core reset");
      }
    }

    // Every active bank is disabled until the next program
    if (quiet && (out.arvalid || out.awvalid || out.wvalid))
      log().error("ARVALID %d AWVALID %d WVALID %d after a core reset, before any program", out.arvalid, out.awvalid,
                  out.wvalid);
    if (want_ar && out.arvalid) {
      want_ar = false;
      first_ar = bench.cycle();
    }
    if (want_aw && out.awvalid) {
      want_aw = false;
      first_aw = bench.cycle();
    }
  }

  void port_edge(int p, const PortOut& pins, bool reset) {
    bool zero = !pins.hsync && !pins.vsync && !pins.de && !pins.field && pins.data[0] == 0 && pins.data[1] == 0;
    if (port_after_core[size_t(p)]) {
      port_after_core[size_t(p)] = false;
      log().info("port %d: first pair after the core reset at %s, hsync %d vsync %d de %d", p,
                 bench.sink[p]->position().c_str(), pins.hsync, pins.vsync, pins.de);
      if (!bench.sink[p]->running()) log().error("port %d stopped its timing across the core reset", p);
    }
    if (p != port) return;

    // Idle from the first edge of the reset to the first edge after it
    bool first = port_in_reset && !reset;
    if (reset) {
      port_in_reset = true;
      ++port_reset_pairs;
    }
    if ((reset || first) && !zero)
      log().error("port %d %s: hsync %d vsync %d de %d field %d data 0x%08x 0x%08x, all must be 0", p,
                  first ? "in the first cycle after its reset" : "in reset", pins.hsync, pins.vsync, pins.de,
                  pins.field, pins.data[0], pins.data[1]);
    if (first) {
      port_in_reset = false;
      port_released = true;
      after_port = true;
    }
  }
};

// A capture has written some of its bursts and not ended
bool capture_running(const Bench& bench);

// Reset lengths: one cycle first, then short, long, and short again
uint64_t reset_length(Rng& rng, int round, int64_t long_max);

// An APB access for the first cycle after a reset, which must complete without a wait state
ApbOp first_op(bool write, uint32_t addr, uint32_t data, const char* when, std::function<void(const ApbResult&)> check);

// Run to a random point of the port's active area with reads, writes and a
// capture in flight; see the definition for the places a reset must avoid
bool to_mid_traffic(Bench& bench, int port, bool mid_burst, int reset_port = -1, bool early = false);

// Run to a point from two lines before the end of the port's active area to
// its commit line, with a capture of a blender not yet ended
bool to_late_point(Bench& bench, int port);

// Log where a reset lands
void log_reset_point(Bench& bench, int round, const char* what, uint64_t cycles);

// After a port reset that may have cut a capture of its own blender, read
// WB_STATUS until write-back is idle or busy with a frame taken after the release
bool settle_own_capture(Bench& bench, int port, uint64_t released, int round, int polls = 40);

}  // namespace tb

#endif
