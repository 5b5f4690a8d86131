// Video port unit testbench

#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <tuple>
#include <vector>

#include "Vtb_vp.h"
#include "../../tb/coverage/tb_coverage.h"
#include "verilated.h"

namespace {

constexpr uint64_t NEVER = UINT64_MAX / 4;
constexpr uint32_t PIX_MASK = (1u << 30) - 1;

// Port settings as the specification's output registers hold them
struct PortCfg {
  bool enable = false;
  bool interlaced = false;
  bool hsync_pol = true;
  bool vsync_pol = true;
  bool de_pol = true;
  uint32_t hact = 0, htotal = 0, hsync_start = 0, hsync_end = 0;
  uint32_t vact = 0, vtotal0 = 0, vtotal1 = 0, vsync_start = 0, vsync_end = 0;
  uint32_t commit_line = 0;
  uint32_t underflow_color = 0;
  uint32_t crc_expect = 0;

  auto key() const {
    return std::make_tuple(enable, interlaced, hsync_pol, vsync_pol, de_pol, hact, htotal, hsync_start,
                           hsync_end, vact, vtotal0, vtotal1, vsync_start, vsync_end, commit_line,
                           underflow_color, crc_expect);
  }
  bool operator==(const PortCfg& other) const { return key() == other.key(); }
  bool operator!=(const PortCfg& other) const { return !(*this == other); }
  uint32_t pairs_per_line() const { return htotal / 2; }
  uint32_t frame_lines() const { return vtotal0 + (interlaced ? vtotal1 : 0); }
};

// Checker rules 0 (timing) and 1 (commit line) of the specification
bool cfg_legal(const PortCfg& c, std::string& why) {
  auto fail = [&](const char* text) {
    why = text;
    return false;
  };
  if ((c.hact | c.htotal | c.hsync_start | c.hsync_end) & 1) return fail("odd horizontal value");
  if (c.hact < 2 || c.hact > 3840) return fail("HACT out of range");
  if (c.htotal < std::max(c.hact + 2, 128u)) return fail("HTOTAL too small");
  if (!(c.hact <= c.hsync_start && c.hsync_start < c.hsync_end && c.hsync_end <= c.htotal))
    return fail("hsync range");
  if (!(c.vact >= 1 && c.vact < c.vtotal0)) return fail("VACT range");
  if (!(c.vsync_start < c.vsync_end && c.vsync_end <= c.vtotal0)) return fail("vsync range");
  if (c.interlaced && !(c.vact < c.vtotal1 && c.htotal % 4 == 0)) return fail("interlaced totals");
  if (c.interlaced) {
    uint32_t lo = c.vtotal0 + c.vact, hi = c.vtotal0 + c.vtotal1 - 4;
    if (c.commit_line < lo || c.commit_line > hi || c.commit_line < c.vtotal1 + c.vact)
      return fail("commit line");
  } else if (c.commit_line < c.vact || c.commit_line + 4 > c.vtotal0) {
    return fail("commit line");
  }
  return true;
}

// Expected position functions, written from the Timing section
struct Pos {
  int field = 0;
  uint32_t v = 0, h = 0;
};

bool pos_active(const PortCfg& c, const Pos& p) { return p.h < c.hact / 2 && p.v < c.vact; }

bool pos_hsync(const PortCfg& c, const Pos& p) {
  return p.h >= c.hsync_start / 2 && p.h < c.hsync_end / 2;
}

bool pos_vsync(const PortCfg& c, const Pos& p) {
  int64_t ht2 = c.htotal / 2;
  auto shift = [&](int field) { return int64_t(c.hsync_start / 2) + (field == 1 ? c.htotal / 4 : 0); };
  auto inside = [&](int64_t q, int field) {
    int64_t s = shift(field);
    return int64_t(c.vsync_start) * ht2 + s <= q && q < int64_t(c.vsync_end) * ht2 + s;
  };
  int64_t q = int64_t(p.v) * ht2 + p.h;
  int prev = c.interlaced ? 1 - p.field : 0;
  int64_t prev_len = int64_t(prev == 1 ? c.vtotal1 : c.vtotal0) * ht2;
  return inside(q, p.field) || inside(q + prev_len, prev);
}

uint64_t mix64(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdULL;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ULL;
  x ^= x >> 33;
  return x;
}

struct Window {
  uint64_t from, to;
};

struct Commit {
  uint64_t at;
  PortCfg cfg;
};

struct CoreReset {
  uint64_t at;
  uint32_t cycles;
  bool after_send = false;      // start this many cycles after the next settings send
  uint32_t send_delay = 0;
  bool send_after = false;      // send enabled settings in the first cycle after the reset
  bool stray_start = false;     // frame start and beats in the first cycle after the reset
  PortCfg after_cfg;
};

struct PortReset {
  uint64_t at;
  uint32_t cycles;
  bool send_after = false;      // settings send in the first core cycle after the release
  bool stray_start = false;     // frame start and beats in that cycle too
};

struct Scenario {
  std::string name;
  uint64_t core_period = 2222, port_period = 3367;
  uint64_t duration = 0;
  std::vector<Commit> commits;
  std::vector<CoreReset> core_resets;
  std::vector<PortReset> port_resets;
  double rate = 1.0;
  std::vector<Window> stalls;
  uint32_t start_delay_min = 2, start_delay_max = 40;
  uint32_t start_sweep_from = 0, start_sweep_step = 0;  // delay grows by a step per event
  // Port resets that begin at the port edge after every restart_every-th commit-line event reaches the
  // core, so that the frame start of that event is still waiting (for table copies, in the
  // specification's terms) when the reset begins and comes after it, restart_delay_from core cycles
  // after the event and one more per reset
  uint32_t restart_every = 0, restart_cycles = 1;
  uint32_t restart_delay_from = 0;
  uint64_t whole_after = NEVER;
  std::vector<Window> exempt;
  uint64_t min_whole_lines = 0;
  uint64_t min_partial_lines = 0;
  uint64_t min_disabled_beats = 0;
  std::vector<uint32_t> underflow_colors;
};

// Settings transfer with the window in which it may take effect at the port
struct Transfer {
  PortCfg cfg;
  uint64_t earliest, latest;
  bool optional = false;
  uint64_t cutoff = NEVER;
  const char* what;
};

struct DutEvent {
  uint64_t time;
  int kind;  // 0 commit line, 1 field-1 start
  int serial = -1;
  uint64_t start_time = NEVER;
};

// The blender composes every frame, also of disabled settings, whose lines the port never shows
struct Frame {
  uint32_t lines, pairs;
  bool field;
  bool enabled;
};

struct PortSample {
  bool hsync, vsync, de, field, frame_pulse, active;
  uint32_t data[2];
  uint32_t line, pair;
  PortCfg cfg;
};

class Bench;

// One reading of the port's state that the outputs have not ruled out yet
struct Hyp {
  bool running = false;
  PortCfg cfg;
  Pos pos;
  bool pend = false;
  PortCfg pend_cfg;
  size_t next_transfer = 0;
  int evt_kind = -1;
  uint64_t evt_time = 0;
  bool line_open = false;
  int line_serial = -1;
  bool line_short = false;
  uint32_t line_missing = 0;
  uint64_t line_start = 0;
  uint64_t last_run_change = 0;
  // Results
  uint64_t lines_whole = 0, lines_partial = 0, lines_empty = 0;
  uint64_t missing_total = 0;
  std::vector<std::pair<uint64_t, uint64_t>> missing_log;
  std::vector<std::string> violations;
  std::string death;

  auto key() const {
    return std::make_tuple(running, cfg.key(), pos.field, pos.v, pos.h, pend, pend_cfg.key(), next_transfer,
                           evt_kind, evt_time, line_open, line_serial, line_missing);
  }

  uint32_t frame_line() const { return pos.field ? cfg.vtotal0 + pos.v : pos.v; }

  void set_frame_line(uint32_t line) {
    if (cfg.interlaced && line >= cfg.vtotal0) {
      pos.field = 1;
      pos.v = line - cfg.vtotal0;
    } else {
      pos.field = 0;
      pos.v = line;
    }
  }

  void reset(uint64_t t) {
    if (running) last_run_change = t;
    running = false;
    cfg = PortCfg();
    pos = Pos();
    pend = false;
    line_open = false;
  }

  // Advance one port clock by the Timing section
  void advance(uint64_t t) {
    if (running) {
      if (pos.h + 1 >= cfg.pairs_per_line()) {
        if (pend) {
          cfg = pend_cfg;
          pend = false;
          pos.h = 0;
          if (!cfg.enable) {
            running = false;
            last_run_change = t;
            pos = Pos();
          } else {
            set_frame_line(cfg.commit_line + 1);
          }
          return;
        }
        pos.h = 0;
        pos.v++;
        uint32_t total = pos.field ? cfg.vtotal1 : cfg.vtotal0;
        if (pos.v >= total) {
          pos.v = 0;
          pos.field = cfg.interlaced ? 1 - pos.field : 0;
        }
      } else {
        pos.h++;
      }
    } else if (pend) {
      cfg = pend_cfg;
      pend = false;
      if (cfg.enable) {
        running = true;
        last_run_change = t;
        pos = Pos();
        set_frame_line(cfg.commit_line);
      }
    }
  }

  void note_events(uint64_t t) {
    if (!running || pos.h != 0) return;
    if (frame_line() == cfg.commit_line) {
      evt_kind = 0;
      evt_time = t;
    }
    if (cfg.interlaced && pos.field == 0 && pos.v + cfg.vtotal1 == cfg.commit_line) {
      evt_kind = 1;
      evt_time = t;
    }
  }

  bool check(const PortSample& s, uint64_t t, Bench& bench);
};

class Bench {
 public:
  Bench(const Scenario& scenario, uint64_t seed, VerilatedContext* context)
      : sc(scenario), rng(seed), ctx(context) {
    dut = std::make_unique<Vtb_vp>(ctx, "tb");
    std::uniform_int_distribution<uint64_t> phase_core(0, sc.core_period - 1);
    std::uniform_int_distribution<uint64_t> phase_port(0, sc.port_period - 1);
    core_next = 1000 + phase_core(rng);
    port_next = 1000 + phase_port(rng);
    hyps.emplace_back();
    for (const auto& c : sc.commits) {
      std::string why;
      if (c.cfg.enable && !cfg_legal(c.cfg, why)) {
        std::printf("ERROR: scenario %s programs illegal settings (%s)\n", sc.name.c_str(), why.c_str());
        std::exit(2);
      }
    }
  }

  int run();
  bool verbose = false;

  void trace(const char* what) const {
    if (verbose) std::printf("  [%.3f us] %s\n", now / 1e6, what);
  }

  // Shared with the hypotheses
  const Scenario& sc;
  std::vector<Transfer> transfers;
  std::vector<DutEvent> dut_events;
  std::vector<Frame> frames;
  std::vector<Window> core_reset_times;
  uint64_t now = 0;

  uint32_t pixel(int serial, uint32_t line, uint32_t index) const {
    uint64_t x = mix64((uint64_t(serial) << 40) ^ (uint64_t(line) << 20) ^ index ^ 0x5bd1e995ULL);
    uint32_t value = uint32_t(x) & PIX_MASK;
    while (std::find(sc.underflow_colors.begin(), sc.underflow_colors.end(), value) !=
           sc.underflow_colors.end()) {
      value = (value + 1) & PIX_MASK;
    }
    return value;
  }

  uint64_t event_bound() const { return 16 * sc.port_period + 16 * sc.core_period; }

  bool core_reset_near(uint64_t t) const {
    uint64_t margin = event_bound() + 8 * sc.port_period;
    for (const auto& w : core_reset_times) {
      if (w.from <= t + margin && t <= w.to + margin) return true;
    }
    return false;
  }

  // Frame that the port should show after an event seen at the pins at time te
  int frame_after(int kind, uint64_t te, uint64_t line_time, std::string& problem) const {
    uint64_t lo = te > 3 * sc.port_period ? te - 3 * sc.port_period : 0;
    for (const auto& e : dut_events) {
      if (e.kind == kind && e.time >= lo && e.time <= te + event_bound()) {
        return (e.serial >= 0 && e.start_time <= line_time) ? e.serial : -1;
      }
    }
    if (!core_reset_near(te)) {
      char text[160];
      std::snprintf(text, sizeof text, "%s event of %.3f us never reached the core",
                    kind ? "field-1" : "commit-line", te / 1e6);
      problem = text;
    }
    return -1;
  }

  bool whole_required(uint64_t t) const {
    if (t < sc.whole_after) return false;
    for (const auto& w : sc.exempt) {
      if (t >= w.from && t < w.to) return false;
    }
    for (const auto& w : restart_exempt) {
      if (t >= w.from && t < w.to) return false;
    }
    return true;
  }

 private:
  void core_edge_pre();
  void core_edge_post();
  void port_edge_post();
  void drive_cfg(const PortCfg& c);
  void add_transfer(const PortCfg& c, uint64_t earliest, uint64_t latest, bool optional, const char* what);
  void do_commit(const PortCfg& c);
  Frame composed(const PortCfg& c, bool field) const;
  void schedule_start(size_t event_index, bool field, int64_t fixed_delay = -1);
  void step_hyps(const PortSample& s, bool reset);
  void check_running();
  int finish();

  std::mt19937_64 rng;
  VerilatedContext* ctx;
  std::unique_ptr<Vtb_vp> dut;
  uint64_t core_next, port_next;
  uint64_t core_cycle = 0, port_cycle = 0;

  // Core-side state sampled before an edge
  bool pre_ready = false, pre_valid = false, pre_start = false, pre_commit_evt = false, pre_field_evt = false;
  bool pre_running = false, pre_uf_valid = false, pre_core_reset = false;
  uint32_t pre_uf_pixels = 0;

  // Register file stand-in
  PortCfg active;
  size_t commit_index = 0;
  bool commit_pending = false;
  PortCfg commit_cfg;
  bool send_next = false;
  struct PendingStart {
    uint64_t cycle;
    size_t event_index;
    bool field;
    bool held = false;  // held past a port reset (restart_every)
  };
  std::deque<PendingStart> starts;
  bool stray_next = false;

  // Pixel source standing in for the blender and post
  bool src_active = false;
  int src_serial = -1;
  uint32_t src_line = 0, src_pair = 0;
  bool src_valid = false;
  uint64_t src_ready_at = 0;

  // Resets
  size_t core_reset_index = 0;
  uint32_t core_reset_left = 0;
  bool core_after_reset = false;
  const CoreReset* core_reset_current = nullptr;
  int64_t send_reset_countdown = -1;
  const CoreReset* send_reset = nullptr;
  size_t port_reset_index = 0;
  uint32_t port_reset_left = 0;
  const PortReset* port_reset_current = nullptr;
  bool port_rst_driven = false;
  bool port_send_after = false;
  bool port_stray_after = false;
  uint64_t last_core_reset_end = 0;
  uint64_t last_port_release = 0;

  // Port resets after events (restart_every)
  uint32_t restart_events = 0;
  uint32_t restarts = 0;
  bool restart_due = false;
  PortReset restart_reset{0, 1};
  std::vector<Window> restart_exempt;

  // Results
  std::vector<Hyp> hyps;
  uint64_t dut_underflow_total = 0;
  uint64_t dut_underflow_since_mark = 0;
  uint64_t beats_accepted = 0;
  uint64_t disabled_beats = 0;
  uint64_t errors = 0;
  uint64_t progress_next = 0;
};

bool Hyp::check(const PortSample& s, uint64_t t, Bench& bench) {
  char text[256];
  auto dead = [&](const char* what) {
    char where[96];
    std::snprintf(where, sizeof where, " at %.3f us (field %d line %u pair %u, %s)", t / 1e6, pos.field, pos.v,
                  pos.h, running ? "running" : "idle");
    death = std::string(what) + where;
    return false;
  };
  if (!running) {
    if (s.hsync || s.vsync || s.de || s.field || s.data[0] || s.data[1]) return dead("pins not idle");
    return true;
  }
  bool act = pos_active(cfg, pos);
  if (s.hsync != (pos_hsync(cfg, pos) == cfg.hsync_pol)) return dead("HSYNC mismatch");
  if (s.vsync != (pos_vsync(cfg, pos) == cfg.vsync_pol)) return dead("VSYNC mismatch");
  if (s.de != (act == cfg.de_pol)) return dead("DE mismatch");
  if (s.field != (pos.field == 1)) return dead("FIELD mismatch");
  if (s.active != act || s.line != pos.v || s.pair != pos.h) return dead("position outputs mismatch");
  if (s.frame_pulse != (pos.v == 0 && pos.h == 0)) return dead("frame pulse mismatch");
  if (s.cfg != cfg) return dead("loaded settings differ from the last settings sent");
  if (!act) {
    if (s.data[0] || s.data[1]) return dead("data not zero outside the active area");
    return true;
  }

  // Find the frame of this line at its first pair
  if (pos.h == 0) {
    std::string problem;
    line_open = true;
    line_missing = 0;
    line_short = false;
    line_start = t;
    line_serial = evt_kind < 0 ? -1 : bench.frame_after(evt_kind, evt_time, t, problem);
    if (!problem.empty()) violations.push_back(problem);
  }
  if (!line_open) return true;

  // Check the line is a prefix of its composed pixels, then the underflow color
  for (int k = 0; k < 2; k++) {
    uint32_t index = 2 * pos.h + k;
    uint32_t got = s.data[k];
    bool known = false;
    uint32_t want = 0;
    if (line_serial >= 0) {
      const Frame& f = bench.frames[line_serial];
      if (f.enabled && pos.v < f.lines && index < 2 * f.pairs) {
        known = true;
        want = bench.pixel(line_serial, pos.v, index);
      }
    }
    if (!line_short && known && got == want) continue;
    if (got != cfg.underflow_color) {
      std::snprintf(text, sizeof text, "pixel %u is %08x, expected %s%08x or the underflow color %08x", index,
                    got, known ? "" : "no data: ", want, cfg.underflow_color);
      return dead(text);
    }
    line_short = true;
    line_missing++;
  }

  if (pos.h + 1 == cfg.hact / 2) {
    line_open = false;
    missing_total += line_missing;
    if (line_missing) missing_log.emplace_back(t, missing_total);
    if (line_missing == 0) {
      lines_whole++;
    } else if (line_missing < cfg.hact) {
      lines_partial++;
    } else {
      lines_empty++;
    }
    if (line_missing && bench.whole_required(line_start)) {
      std::snprintf(text, sizeof text, "line %u of field %d at %.3f us lost %u of %u pixels", pos.v, pos.field,
                    line_start / 1e6, line_missing, cfg.hact);
      violations.push_back(text);
    }
  }
  return true;
}

void Bench::drive_cfg(const PortCfg& c) {
  dut->i_cfg_enable = c.enable;
  dut->i_cfg_interlaced = c.interlaced;
  dut->i_cfg_hsync_pol = c.hsync_pol;
  dut->i_cfg_vsync_pol = c.vsync_pol;
  dut->i_cfg_de_pol = c.de_pol;
  dut->i_cfg_hact = c.hact;
  dut->i_cfg_htotal = c.htotal;
  dut->i_cfg_hsync_start = c.hsync_start;
  dut->i_cfg_hsync_end = c.hsync_end;
  dut->i_cfg_vact = c.vact;
  dut->i_cfg_vtotal0 = c.vtotal0;
  dut->i_cfg_vtotal1 = c.vtotal1;
  dut->i_cfg_vsync_start = c.vsync_start;
  dut->i_cfg_vsync_end = c.vsync_end;
  dut->i_cfg_commit_line = c.commit_line;
  dut->i_cfg_underflow_color = c.underflow_color;
  dut->i_cfg_crc_expect = c.crc_expect;
  dut->i_cfg_filler = uint32_t(rng());
}

void Bench::add_transfer(const PortCfg& c, uint64_t earliest, uint64_t latest, bool optional, const char* what) {
  if (verbose) {
    char text[160];
    std::snprintf(text, sizeof text, "transfer %zu: %s, %s, window to %.3f us%s", transfers.size(), what,
                  c.enable ? "enabled" : "disabled", latest / 1e6, optional ? ", optional" : "");
    trace(text);
  }
  Transfer x;
  x.cfg = c;
  x.earliest = earliest;
  x.latest = latest;
  x.optional = optional;
  x.what = what;
  transfers.push_back(x);
}

// Commit the pending program, which sends its settings in the next cycle
void Bench::do_commit(const PortCfg& c) {
  trace(c.enable ? "commit" : "commit of disabled settings");
  active = c;
  commit_pending = false;
  send_next = true;
}

// A frame as the blender composes it, ceil(HACT / 2) pairs per line
Frame Bench::composed(const PortCfg& c, bool field) const {
  return {c.vact, (c.hact + 1) / 2, field, c.enable};
}

void Bench::schedule_start(size_t event_index, bool field, int64_t fixed_delay) {
  std::uniform_int_distribution<uint32_t> delay(sc.start_delay_min, sc.start_delay_max);
  uint64_t at = core_cycle + delay(rng) + sc.start_sweep_from + sc.start_sweep_step * event_index;
  if (fixed_delay >= 0) at = core_cycle + uint64_t(fixed_delay);
  if (!starts.empty()) at = std::max(at, starts.back().cycle + 1);
  starts.push_back({at, event_index, field, fixed_delay >= 0});
}

void Bench::core_edge_pre() {
  pre_ready = dut->o_ready;
  pre_valid = dut->i_valid;
  pre_start = dut->i_frame_start;
  pre_commit_evt = dut->o_commit_evt;
  pre_field_evt = dut->o_field_evt;
  pre_running = dut->o_port_running;
  pre_uf_valid = dut->o_underflow_valid;
  pre_uf_pixels = dut->o_underflow_pixels;
  pre_core_reset = !dut->i_rst_n;
}

void Bench::core_edge_post() {
  core_cycle++;
  bool in_reset = pre_core_reset;

  // Count what the DUT reports
  if (!in_reset && pre_uf_valid) {
    dut_underflow_total += pre_uf_pixels;
    dut_underflow_since_mark += pre_uf_pixels;
  }
  if (!in_reset && pre_valid && !pre_ready && !pre_start && src_serial >= 0 && !frames[src_serial].enabled) {
    std::printf("ERROR: a beat of frame %d, of disabled settings, was refused at %.3f us\n", src_serial,
                now / 1e6);
    errors++;
  }
  if (!in_reset && pre_valid && pre_ready && !pre_start) {
    beats_accepted++;
    if (!frames[src_serial].enabled) disabled_beats++;
    if (++src_pair == frames[src_serial].pairs) {
      src_pair = 0;
      if (++src_line == frames[src_serial].lines) src_active = false;
    }
    src_valid = false;
  }

  dut->i_port_cfg_send = 0;
  dut->i_frame_start = 0;
  dut->i_frame_field = 0;

  // Core reset control
  if (core_reset_left > 0) {
    if (--core_reset_left == 0) {
      dut->i_rst_n = 1;
      trace("core reset released");
      core_after_reset = true;
      core_reset_times.back().to = now;
      last_core_reset_end = now;
    }
  }
  bool start_reset = false;
  if (send_reset_countdown >= 0 && send_reset_countdown-- == 0) start_reset = true;
  if (core_reset_index < sc.core_resets.size() && core_reset_left == 0 && send_reset_countdown < 0) {
    const CoreReset& r = sc.core_resets[core_reset_index];
    if (now >= r.at) {
      if (r.after_send) {
        if (send_next) {
          send_reset = &r;
          send_reset_countdown = r.send_delay;
          core_reset_index++;
        }
      } else {
        core_reset_current = &r;
        core_reset_index++;
        start_reset = true;
      }
    }
  }
  if (start_reset) {
    if (send_reset) core_reset_current = send_reset;
    send_reset = nullptr;
    send_reset_countdown = -1;
    core_reset_left = core_reset_current->cycles;
    dut->i_rst_n = 0;
    trace("core reset");
    core_reset_times.push_back({now + sc.core_period, NEVER});
    uint64_t edge = now + sc.core_period;
    for (auto& x : transfers) {
      if (x.earliest <= edge && x.latest >= edge && x.cutoff == NEVER) {
        x.optional = true;
        x.cutoff = edge + 10 * sc.port_period + 4 * sc.core_period;
      }
    }
    // The register file and the pixel pipeline restart empty
    active = PortCfg();
    commit_pending = false;
    send_next = false;
    starts.clear();
    src_active = false;
    src_valid = false;
    drive_cfg(active);
    dut->i_valid = 0;
    return;
  }
  if (core_reset_left > 0) return;

  // First cycle after a reset
  if (core_after_reset) {
    core_after_reset = false;
    dut_underflow_since_mark = 0;
    if (core_reset_current && core_reset_current->send_after) {
      active = core_reset_current->after_cfg;
      drive_cfg(active);
      dut->i_port_cfg_send = 1;
      add_transfer(active, now + sc.core_period, now + 48 * (sc.core_period + sc.port_period), false,
                   "send in the first cycle after a core reset");
    }
    if (core_reset_current && core_reset_current->stray_start) stray_next = true;
  }
  if (port_stray_after) {
    port_stray_after = false;
    stray_next = true;
  }
  if (port_send_after) {
    port_send_after = false;
    dut->i_port_cfg_send = 1;
    add_transfer(active, now + sc.core_period, now + 48 * (sc.core_period + sc.port_period), true,
                 "send in the first cycle after a port reset");
  }

  // Register file: GO, commit points, frame starts
  while (commit_index < sc.commits.size() && sc.commits[commit_index].at <= now) {
    commit_pending = true;
    commit_cfg = sc.commits[commit_index].cfg;
    commit_index++;
  }
  if (send_next) {
    send_next = false;
    drive_cfg(active);
    dut->i_port_cfg_send = 1;
    // A send while the port is held merges with the resend that follows the reset
    uint64_t resend_bound = 48 * (sc.core_period + sc.port_period);
    if (port_reset_left > 0) {
      add_transfer(active, now, now, true, "settings of a commit during a port reset");
    } else if (now < last_port_release + resend_bound) {
      add_transfer(active, now + sc.core_period, now + resend_bound, true,
                   "settings of a commit just after a port reset");
    } else {
      add_transfer(active, now + sc.core_period, now + sc.core_period + 16 * (sc.core_period + sc.port_period),
                   false, "settings of a commit");
    }
  }
  if (pre_commit_evt || pre_field_evt) {
    int kind = pre_field_evt ? 1 : 0;
    dut_events.push_back({now, kind});
    trace(kind ? "field-1 event at the core" : "commit-line event at the core");
    bool matched = false;
    for (const auto& h : hyps) {
      if (h.evt_kind == kind && h.evt_time + event_bound() >= now && h.evt_time <= now) matched = true;
    }
    if (!matched) {
      std::printf("ERROR: %s event at the core at %.3f us without an event at the port\n",
                  kind ? "field-1" : "commit-line", now / 1e6);
      errors++;
    }
    if (kind == 0 && commit_pending && pre_running) do_commit(commit_cfg);
    if (kind == 0 && sc.restart_every && ++restart_events == sc.restart_every && !port_reset_left) {
      // Reset the port at its next edge and hold this event's frame start past the restart
      restart_events = 0;
      restart_due = true;
      uint32_t held = sc.restart_delay_from + restarts++;
      char text[96];
      std::snprintf(text, sizeof text, "port reset after this event, its frame start in %u cycles", held);
      trace(text);
      schedule_start(dut_events.size() - 1, false, held);
    } else {
      schedule_start(dut_events.size() - 1, kind == 1);
    }
  }
  if (commit_pending && !pre_running) do_commit(commit_cfg);

  // Issue a due frame start
  bool start_now = false;
  bool stray = false;
  if (stray_next) {
    stray_next = false;
    stray = true;
    frames.push_back(composed(active, false));
    start_now = true;
  } else if (!starts.empty() && starts.front().cycle <= core_cycle) {
    PendingStart p = starts.front();
    starts.pop_front();
    frames.push_back(composed(active, p.field));
    dut_events[p.event_index].serial = int(frames.size() - 1);
    dut_events[p.event_index].start_time = now + sc.core_period;
    dut->i_frame_field = p.field;
    start_now = true;
    // A frame start held past a port reset is shared with every event that reached the core two or more
    // cycles before it, that is at an earlier edge than this one (the interface specification, section
    // Port reset)
    while (p.held && !starts.empty() && dut_events[starts.front().event_index].time < now) {
      PendingStart q = starts.front();
      starts.pop_front();
      dut_events[q.event_index].serial = int(frames.size() - 1);
      dut_events[q.event_index].start_time = now + sc.core_period;
      trace("the next event shares the held frame start");
    }
    if (verbose) {
      char text[96];
      std::snprintf(text, sizeof text, "%sframe start of frame %zu, pixel 0 of line 0 %08x",
                    p.held ? "held " : "", frames.size() - 1, pixel(int(frames.size() - 1), 0, 0));
      trace(text);
    }
  }
  if (start_now) {
    dut->i_frame_start = 1;
    src_serial = int(frames.size() - 1);
    src_active = frames.back().lines > 0 && frames.back().pairs > 0;
    src_line = 0;
    src_pair = 0;
    src_valid = false;
    std::uniform_int_distribution<uint32_t> lead(0, 20);
    src_ready_at = now + lead(rng) * sc.core_period;
  }

  // Offer the next beat
  if (!src_valid && src_active && !start_now && now >= src_ready_at) {
    bool stalled = false;
    for (const auto& w : sc.stalls) {
      if (now >= w.from && now < w.to) stalled = true;
    }
    std::uniform_real_distribution<double> coin(0.0, 1.0);
    if (!stalled && coin(rng) < sc.rate) src_valid = true;
  }
  if (stray && src_active) {
    src_valid = true;  // a beat in the very first cycle after the reset
  }
  dut->i_valid = src_valid;
  if (src_valid) {
    const Frame& f = frames[src_serial];
    dut->i_pix0 = pixel(src_serial, src_line, 2 * src_pair);
    dut->i_pix1 = pixel(src_serial, src_line, 2 * src_pair + 1);
    dut->i_sol = src_pair == 0;
    dut->i_eol = src_pair + 1 == f.pairs;
    dut->i_eof = src_pair + 1 == f.pairs && src_line + 1 == f.lines;
  } else {
    dut->i_pix0 = uint32_t(rng()) & PIX_MASK;
    dut->i_pix1 = uint32_t(rng()) & PIX_MASK;
    dut->i_sol = rng() & 1;
    dut->i_eol = rng() & 1;
    dut->i_eof = 0;
  }
  check_running();
}

// The core must see the port's running level once it has settled
void Bench::check_running() {
  if (hyps.size() != 1) return;
  const Hyp& h = hyps[0];
  uint64_t settle = 6 * sc.port_period + 6 * sc.core_period;
  if (now < h.last_run_change + settle || core_reset_near(now)) return;
  if (port_reset_left > 0) return;
  if (pre_running != h.running) {
    std::printf("ERROR: o_port_running is %d at %.3f us, the port has been %s since %.3f us\n", pre_running,
                now / 1e6, h.running ? "running" : "idle", h.last_run_change / 1e6);
    errors++;
  }
}

void Bench::port_edge_post() {
  port_cycle++;
  bool reset = port_rst_driven;
  PortSample s;
  s.hsync = dut->o_hsync;
  s.vsync = dut->o_vsync;
  s.de = dut->o_de;
  s.field = dut->o_field;
  s.frame_pulse = dut->o_frame_pulse;
  s.active = dut->o_active;
  s.data[0] = dut->o_data0;
  s.data[1] = dut->o_data1;
  s.line = dut->o_line;
  s.pair = dut->o_pair;
  s.cfg.enable = dut->o_pc_enable;
  s.cfg.interlaced = dut->o_pc_interlaced;
  s.cfg.hsync_pol = dut->o_pc_hsync_pol;
  s.cfg.vsync_pol = dut->o_pc_vsync_pol;
  s.cfg.de_pol = dut->o_pc_de_pol;
  s.cfg.hact = dut->o_pc_hact;
  s.cfg.htotal = dut->o_pc_htotal;
  s.cfg.hsync_start = dut->o_pc_hsync_start;
  s.cfg.hsync_end = dut->o_pc_hsync_end;
  s.cfg.vact = dut->o_pc_vact;
  s.cfg.vtotal0 = dut->o_pc_vtotal0;
  s.cfg.vtotal1 = dut->o_pc_vtotal1;
  s.cfg.vsync_start = dut->o_pc_vsync_start;
  s.cfg.vsync_end = dut->o_pc_vsync_end;
  s.cfg.commit_line = dut->o_pc_commit_line;
  s.cfg.underflow_color = dut->o_pc_underflow_color;
  s.cfg.crc_expect = dut->o_pc_crc_expect;
  step_hyps(s, reset);

  // Port reset control
  if (port_reset_left > 0) {
    if (--port_reset_left == 0) {
      port_rst_driven = false;
      dut->i_vp_rst_n = 1;
      trace("port reset released");
      if (port_reset_current) last_port_release = now;
      if (active.enable) {
        add_transfer(active, now, now + 48 * (sc.core_period + sc.port_period), false,
                     "resend after a port reset");
      }
      if (port_reset_current && port_reset_current->send_after) port_send_after = true;
      if (port_reset_current && port_reset_current->stray_start) port_stray_after = true;
    }
  } else if (restart_due ||
             (port_reset_index < sc.port_resets.size() && now >= sc.port_resets[port_reset_index].at)) {
    if (restart_due) {
      restart_due = false;
      restart_reset.at = now;
      restart_reset.cycles = sc.restart_cycles;
      port_reset_current = &restart_reset;
      uint64_t line = uint64_t(active.pairs_per_line()) * sc.port_period;
      uint64_t frame = uint64_t(active.frame_lines()) * line;
      restart_exempt.push_back({now - line, now + 3 * frame});
    } else {
      port_reset_current = &sc.port_resets[port_reset_index];
      port_reset_index++;
    }
    port_reset_left = port_reset_current->cycles;
    port_rst_driven = true;
    dut->i_vp_rst_n = 0;
    trace("port reset");
    uint64_t edge = now + sc.port_period;
    for (auto& x : transfers) {
      if (x.earliest <= edge && x.cutoff > edge) {
        x.optional = true;
        x.cutoff = edge;
      }
    }
  }
}

void Bench::step_hyps(const PortSample& s, bool reset) {
  std::vector<Hyp> next;
  std::vector<std::string> deaths;
  for (Hyp h : hyps) {
    if (reset) {
      h.reset(now);
    } else {
      h.advance(now);
      h.note_events(now);
    }

    // Drop transfers that can no longer arrive
    while (h.next_transfer < transfers.size()) {
      const Transfer& x = transfers[h.next_transfer];
      if (x.optional && now >= std::min(x.latest + 1, x.cutoff)) {
        h.next_transfer++;
      } else {
        break;
      }
    }

    std::vector<Hyp> branches;
    if (h.next_transfer < transfers.size()) {
      const Transfer& x = transfers[h.next_transfer];
      bool open = !reset && now >= x.earliest && now <= x.latest && now < x.cutoff;
      if (open) {
        Hyp arrived = h;
        arrived.pend = true;
        arrived.pend_cfg = x.cfg;
        arrived.next_transfer++;
        branches.push_back(arrived);
      }
      if (now < x.latest || x.optional) {
        branches.push_back(h);
      } else {
        h.death = std::string("settings (") + x.what + ") never took effect";
        deaths.push_back(h.death);
      }
    } else {
      branches.push_back(h);
    }

    for (auto& b : branches) {
      if (b.check(s, now, *this)) {
        next.push_back(std::move(b));
      } else {
        deaths.push_back(b.death);
      }
    }
  }

  // Merge readings that have become the same
  std::vector<Hyp> merged;
  for (auto& h : next) {
    bool same = false;
    for (const auto& m : merged) {
      if (m.key() == h.key()) same = true;
    }
    if (!same) merged.push_back(std::move(h));
  }
  hyps = std::move(merged);
  if (hyps.empty()) {
    std::printf("ERROR: port outputs match no reading of the specification at %.3f us\n", now / 1e6);
    size_t shown = 0;
    for (const auto& d : deaths) {
      if (shown++ < 6) std::printf("  %s\n", d.c_str());
    }
    std::printf("  pins: hsync %d vsync %d de %d field %d data %08x %08x line %u pair %u\n", s.hsync, s.vsync,
                s.de, s.field, s.data[0], s.data[1], s.line, s.pair);
    errors++;
  }
}

int Bench::run() {
  dut->i_clk = 0;
  dut->i_vp_clk = 0;
  dut->i_rst_n = 0;
  dut->i_vp_rst_n = 0;
  drive_cfg(active);
  dut->i_port_cfg_send = 0;
  dut->i_frame_start = 0;
  dut->i_frame_field = 0;
  dut->i_valid = 0;
  dut->eval();

  // Hold both resets for a few cycles of each clock
  core_reset_left = 8;
  core_reset_times.push_back({0, NEVER});
  port_reset_left = 8;
  port_rst_driven = true;

  uint64_t core_fall = NEVER, port_fall = NEVER;
  progress_next = sc.duration / 8;
  while (now < sc.duration && errors == 0 && !hyps.empty()) {
    uint64_t t = std::min({core_next, port_next, core_fall, port_fall});
    now = t;
    bool core_rise = core_next == t, port_rise = port_next == t;
    if (core_fall == t) {
      dut->i_clk = 0;
      core_fall = NEVER;
    }
    if (port_fall == t) {
      dut->i_vp_clk = 0;
      port_fall = NEVER;
    }
    if (core_rise) core_edge_pre();
    if (core_rise) {
      dut->i_clk = 1;
      core_fall = t + sc.core_period / 2;
      core_next = t + sc.core_period;
    }
    if (port_rise) {
      dut->i_vp_clk = 1;
      port_fall = t + sc.port_period / 2;
      port_next = t + sc.port_period;
    }
    dut->eval();
    if (core_rise) core_edge_post();
    if (port_rise) port_edge_post();
    dut->eval();
    if (ctx->gotFinish()) {
      std::printf("ERROR: simulation stopped at %.3f us\n", now / 1e6);
      errors++;
    }
    if (now >= progress_next) {
      const Hyp& h = hyps.empty() ? Hyp() : hyps[0];
      std::printf("  %7.1f us: %" PRIu64 " whole, %" PRIu64 " partial, %" PRIu64 " empty lines, %zu events,"
                  " %zu frames, %" PRIu64 " beats\n",
                  now / 1e6, h.lines_whole, h.lines_partial, h.lines_empty, dut_events.size(), frames.size(),
                  beats_accepted);
      std::fflush(stdout);
      progress_next += sc.duration / 8;
    }
  }
  return finish();
}

int Bench::finish() {
  if (hyps.empty() || errors) {
    std::printf("FAIL %s\n", sc.name.c_str());
    return 1;
  }
  const Hyp& h = hyps[0];
  uint64_t fails = 0;
  for (const auto& v : h.violations) {
    if (fails++ < 10) std::printf("ERROR: %s\n", v.c_str());
  }
  if (hyps.size() > 1) {
    std::printf("ERROR: %zu readings of the port state remain at the end\n", hyps.size());
    fails++;
  }

  // Reported underflow pixels against those seen at the pins
  uint64_t margin = 64 * (sc.port_period + sc.core_period);
  uint64_t seen_upper = h.missing_total;
  uint64_t mark = last_core_reset_end + margin;
  auto seen_at = [&](uint64_t t) {
    uint64_t total = 0;
    for (const auto& e : h.missing_log) {
      if (e.first <= t) total = e.second;
    }
    return total;
  };
  uint64_t seen_lower = seen_at(now > margin ? now - margin : 0);
  if (mark > 0 && last_core_reset_end > 0) {
    seen_lower = seen_lower > seen_at(mark) ? seen_lower - seen_at(mark) : 0;
  }
  std::printf("  underflow pixels: %" PRIu64 " reported, %" PRIu64 " seen (%" PRIu64 " settled)\n",
              dut_underflow_total, seen_upper, seen_lower);
  if (dut_underflow_total > seen_upper || dut_underflow_since_mark < seen_lower) {
    std::printf("ERROR: reported underflow count is outside what the pins showed\n");
    fails++;
  }
  std::printf("  lines: %" PRIu64 " whole, %" PRIu64 " partial, %" PRIu64 " empty; %zu events, %zu frames,"
              " %zu transfers; %" PRIu64 " beats of disabled frames\n",
              h.lines_whole, h.lines_partial, h.lines_empty, dut_events.size(), frames.size(), transfers.size(),
              disabled_beats);
  if (h.lines_whole < sc.min_whole_lines) {
    std::printf("ERROR: only %" PRIu64 " whole lines, at least %" PRIu64 " expected\n", h.lines_whole,
                sc.min_whole_lines);
    fails++;
  }
  if (disabled_beats < sc.min_disabled_beats) {
    std::printf("ERROR: only %" PRIu64 " beats of disabled frames taken, %" PRIu64 " composed\n", disabled_beats,
                sc.min_disabled_beats);
    fails++;
  }
  if (h.lines_partial + h.lines_empty < sc.min_partial_lines) {
    std::printf("ERROR: only %" PRIu64 " lines with underflow, at least %" PRIu64 " expected\n",
                h.lines_partial + h.lines_empty, sc.min_partial_lines);
    fails++;
  }
  if (fails) {
    std::printf("FAIL %s\n", sc.name.c_str());
    return 1;
  }
  std::printf("PASS %s\n", sc.name.c_str());
  return 0;
}

// Scenario building

PortCfg progressive(uint32_t hact, uint32_t htotal, uint32_t hs, uint32_t he, uint32_t vact, uint32_t vtotal,
                    uint32_t vs, uint32_t ve, uint32_t commit) {
  PortCfg c;
  c.enable = true;
  c.hact = hact;
  c.htotal = htotal;
  c.hsync_start = hs;
  c.hsync_end = he;
  c.vact = vact;
  c.vtotal0 = vtotal;
  c.vsync_start = vs;
  c.vsync_end = ve;
  c.commit_line = commit;
  return c;
}

PortCfg interlaced(uint32_t hact, uint32_t htotal, uint32_t hs, uint32_t he, uint32_t vact, uint32_t vt0,
                   uint32_t vt1, uint32_t vs, uint32_t ve, uint32_t commit) {
  PortCfg c = progressive(hact, htotal, hs, he, vact, vt0, vs, ve, commit);
  c.interlaced = true;
  c.vtotal1 = vt1;
  return c;
}

uint64_t frame_time(const Scenario& sc, const PortCfg& c) {
  return uint64_t(c.frame_lines()) * c.pairs_per_line() * sc.port_period;
}

uint64_t line_time(const Scenario& sc, const PortCfg& c) { return uint64_t(c.pairs_per_line()) * sc.port_period; }

// The core falls one port line behind per line of stall and, composing a line per
// core_line, gains back (port_line - core_line) / core_line lines per port line.
// Lines are exempt from the first stalled one until it has caught up, plus three.
void stall_exempt(Scenario& sc, const PortCfg& c) {
  double port_line = double(line_time(sc, c));
  double core_line = double(c.hact / 2) * double(sc.core_period);
  double gain = (port_line - core_line) / core_line;
  double lag = 0.0;
  uint64_t last = 0;
  for (const auto& w : sc.stalls) {
    lag = std::max(0.0, lag - gain * double(w.from - last) / port_line);
    lag += double(w.to - w.from) / port_line;
    last = w.to;
    uint64_t catch_up = uint64_t(lag / gain * port_line);
    sc.exempt.push_back({w.from - uint64_t(port_line), w.to + catch_up + 3 * uint64_t(port_line)});
  }
}

void finish_scenario(Scenario& sc) {
  for (auto& c : sc.commits) {
    c.cfg.crc_expect = uint32_t(mix64(c.at + c.cfg.hact));
    if (std::find(sc.underflow_colors.begin(), sc.underflow_colors.end(), c.cfg.underflow_color) ==
        sc.underflow_colors.end()) {
      sc.underflow_colors.push_back(c.cfg.underflow_color);
    }
  }
  for (auto& r : sc.core_resets) {
    if (r.send_after) sc.underflow_colors.push_back(r.after_cfg.underflow_color);
  }
  sc.underflow_colors.push_back(0);
}

PortCfg base_cfg() {
  PortCfg c = progressive(128, 200, 140, 160, 24, 32, 26, 29, 27);
  c.underflow_color = 0x2AB3C4D5 & PIX_MASK;
  return c;
}

bool make_scenario(const std::string& name, uint64_t seed, Scenario& sc) {
  std::mt19937_64 rng(seed * 7919 + 17);
  auto uni = [&](uint64_t lo, uint64_t hi) { return std::uniform_int_distribution<uint64_t>(lo, hi)(rng); };
  sc.name = name;
  const uint64_t t0 = 2'000'000;
  PortCfg a = base_cfg();

  if (name == "prog_basic" || name == "ratio_slow_port" || name == "ratio_fast_port" || name == "ratio_equal") {
    if (name == "ratio_slow_port") sc.port_period = 16 * sc.core_period;
    if (name == "ratio_fast_port") {
      sc.core_period = 4444;
      sc.port_period = 2222;
      a = progressive(32, 128, 40, 60, 12, 18, 13, 15, 14);
      a.underflow_color = 0x1F00FF;
    }
    if (name == "ratio_equal") sc.port_period = sc.core_period;
    sc.commits.push_back({t0, a});
    uint64_t frame = frame_time(sc, a);
    uint32_t frames = name == "ratio_slow_port" ? 8 : 30;
    sc.duration = t0 + frames * frame;
    sc.whole_after = t0 + frame + 200'000;
    sc.min_whole_lines = (frames - 2) * a.vact;
  } else if (name == "prog_polarity") {
    PortCfg c = progressive(96, 128, 124, 128, 20, 27, 22, 27, 22);
    c.hsync_pol = false;
    c.vsync_pol = false;
    c.de_pol = false;
    c.underflow_color = 0x3FFFFFFF;
    PortCfg d = progressive(64, 140, 64, 80, 16, 21, 0, 3, 17);
    d.hsync_pol = true;
    d.vsync_pol = false;
    d.de_pol = false;
    d.underflow_color = 0x155;
    sc.rate = 0.85;
    sc.commits.push_back({t0, c});
    uint64_t frame_c = frame_time(sc, c);
    sc.commits.push_back({t0 + 6 * frame_c, d});
    sc.duration = t0 + 6 * frame_c + 7 * frame_time(sc, d);
    sc.whole_after = t0 + frame_c + 200'000;
    sc.min_whole_lines = 4 * c.vact + 5 * d.vact;
  } else if (name == "interlaced_1125" || name == "interlaced_563") {
    // Fields of 562 and 563 lines, and the other order, with half-line vsync
    PortCfg c = name == "interlaced_1125" ? interlaced(32, 128, 64, 96, 540, 562, 563, 545, 550, 1110)
                                          : interlaced(40, 136, 60, 80, 540, 563, 562, 556, 563, 1112);
    c.underflow_color = 0x0ABCDEF;
    sc.commits.push_back({t0, c});
    uint64_t frame = frame_time(sc, c);
    sc.duration = t0 + frame * 9 / 2;
    sc.whole_after = t0 + frame / 2;
    sc.min_whole_lines = 7 * c.vact;
  } else if (name == "underflow_stalls") {
    PortCfg c = progressive(256, 320, 280, 300, 20, 26, 22, 24, 22);
    c.underflow_color = 0x00C0FFEE & PIX_MASK;
    sc.commits.push_back({t0, c});
    uint64_t frame = frame_time(sc, c), line = line_time(sc, c);
    sc.duration = t0 + 30 * frame;
    sc.whole_after = t0 + frame + 200'000;
    for (uint64_t t = t0 + frame + uni(0, 3 * line); t + 4 * line < sc.duration; t += uni(3 * line, 6 * line)) {
      uint64_t length = uni(line / 4, 3 * line);
      sc.stalls.push_back({t, t + length});
    }
    stall_exempt(sc, c);
    sc.min_whole_lines = 2 * c.vact;
    sc.min_partial_lines = 20;
  } else if (name == "underflow_short_blank") {
    // Eight blanking pairs per line leave no time to flush a missed line from the FIFO
    PortCfg c = progressive(240, 256, 240, 250, 40, 46, 42, 44, 42);
    c.underflow_color = 0x0A0A0A0;
    sc.commits.push_back({t0, c});
    uint64_t frame = frame_time(sc, c), line = line_time(sc, c);
    sc.duration = t0 + 14 * frame;
    sc.whole_after = t0 + frame + 200'000;
    for (uint64_t t = t0 + frame + uni(0, 3 * line); t + 4 * line < sc.duration; t += uni(6 * line, 12 * line)) {
      sc.stalls.push_back({t, t + uni(line, 4 * line)});
    }
    stall_exempt(sc, c);
    sc.min_whole_lines = 4 * c.vact;
    sc.min_partial_lines = 20;
  } else if (name == "late_start") {
    // Frame starts that come later every frame, across the deadline of line 0
    PortCfg c = progressive(32, 128, 40, 60, 4, 10, 5, 7, 6);
    c.underflow_color = 0x0D0D0D0;
    sc.commits.push_back({t0, c});
    uint64_t frame = frame_time(sc, c);
    uint32_t frames = 220;
    sc.duration = t0 + frames * frame;
    sc.start_delay_min = 0;
    sc.start_delay_max = 0;
    sc.start_sweep_from = 250;
    sc.start_sweep_step = 1;
    sc.min_whole_lines = frames;
    sc.min_partial_lines = frames / 2;
  } else if (name == "underflow_slow") {
    PortCfg c = progressive(256, 320, 280, 300, 20, 26, 22, 24, 22);
    c.underflow_color = 0x0000FACE;
    sc.commits.push_back({t0, c});
    sc.rate = 0.35;
    sc.duration = t0 + 6 * frame_time(sc, c);
    sc.min_partial_lines = 4 * c.vact;
  } else if (name == "underflow_fast_port") {
    // A core clock slower than the port runs the FIFO dry within lines
    sc.core_period = 4444;
    sc.port_period = 2222;
    PortCfg c = progressive(256, 600, 300, 340, 20, 26, 22, 24, 22);
    c.underflow_color = 0x0BADBAD;
    sc.commits.push_back({t0, c});
    sc.rate = 0.97;
    sc.duration = t0 + 10 * frame_time(sc, c);
    sc.min_partial_lines = 3 * c.vact;
  } else if (name == "reset_mix") {
    // Core and port resets of random lengths at random points
    PortCfg b = a;
    b.underflow_color = 0x2468ACE;
    sc.commits.push_back({t0, a});
    uint64_t frame = frame_time(sc, a), line = line_time(sc, a);
    uint64_t t = t0 + frame + uni(0, frame);
    for (int i = 0; i < 8; i++) {
      if (uni(0, 1)) {
        sc.core_resets.push_back({t, uint32_t(uni(1, 50))});
        sc.commits.push_back({t + uni(frame / 4, frame), i % 2 ? a : b});
      } else {
        sc.port_resets.push_back({t, uint32_t(uni(1, 200))});
      }
      sc.exempt.push_back({t - line, t + 3 * frame});
      t += uni(frame / 2, 3 * frame);
    }
    sc.duration = t + 2 * frame;
    sc.whole_after = t0 + frame + 200'000;
    sc.min_whole_lines = 4 * a.vact;
  } else if (name == "drop_frames" || name == "drop_tall") {
    // Stalls of several lines, some over the frame end, so lines are dropped and line 0 must come back.
    // The tall frame has more active lines than the port's 8-bit line count can tell apart.
    PortCfg c = a;
    if (name == "drop_tall") {
      c = progressive(240, 256, 240, 250, 600, 612, 602, 605, 603);
      c.underflow_color = 0x0F0F0F0;
    }
    sc.commits.push_back({t0, c});
    uint64_t frame = frame_time(sc, c), line = line_time(sc, c);
    uint32_t frames = name == "drop_tall" ? 6 : 30;
    sc.duration = t0 + frames * frame;
    sc.whole_after = t0 + frame + 200'000;
    for (uint32_t f = 2; f + 1 < frames; f += (name == "drop_tall" ? 1 : 2)) {
      uint64_t t = t0 + f * frame + uni(0, frame);
      uint64_t length = uni(4 * line, 9 * line);
      if (name == "drop_tall") {
        // Three stalls per frame, the last after the line count has wrapped since the frame start
        for (uint64_t at : {uni(20, 150), uni(170, 280), uni(300, 580)}) {
          sc.stalls.push_back({t0 + f * frame + at * line, t0 + f * frame + at * line + length});
        }
        continue;
      }
      sc.stalls.push_back({t, t + length});
    }
    stall_exempt(sc, c);
    sc.min_whole_lines = (name == "drop_tall" ? 3 : 8) * c.vact;
    sc.min_partial_lines = 10;
  } else if (name == "stall_wrap") {
    // One-pair lines in a tall frame, with a stall of more lines than half the port's line count
    PortCfg c = progressive(2, 128, 40, 60, 600, 612, 602, 605, 603);
    c.underflow_color = 0x0E0E0E0;
    sc.commits.push_back({t0, c});
    uint64_t frame = frame_time(sc, c), line = line_time(sc, c);
    uint32_t frames = 5;
    sc.duration = t0 + frames * frame;
    sc.whole_after = t0 + frame + 200'000;
    uint64_t at = t0 + 2 * frame + 100 * line;
    sc.stalls.push_back({at, at + 200 * line});
    stall_exempt(sc, c);
    sc.min_whole_lines = 3 * c.vact;
    sc.min_partial_lines = 10;
  } else if (name == "stall_field") {
    // Two-pair lines of interlaced fields, with a stall of 300 lines over the field-1 start
    PortCfg c = interlaced(4, 128, 40, 60, 540, 562, 563, 545, 550, 1110);
    c.underflow_color = 0x0C0C0C0;
    sc.commits.push_back({t0, c});
    uint64_t frame = frame_time(sc, c), line = line_time(sc, c);
    sc.duration = t0 + 4 * frame;
    sc.whole_after = t0 + frame / 2;
    uint64_t at = t0 + frame + 400 * line;
    sc.stalls.push_back({at, at + 300 * line});
    stall_exempt(sc, c);
    sc.min_whole_lines = 5 * c.vact;
    sc.min_partial_lines = 10;
  } else if (name == "stall_tall") {
    // One-pair lines in a frame of 40,000 lines, with a stall of more than 32,768 lines
    PortCfg c = progressive(2, 128, 40, 60, 40000, 40012, 40002, 40005, 40003);
    c.underflow_color = 0x0D0E0F0;
    sc.commits.push_back({t0, c});
    uint64_t frame = frame_time(sc, c), line = line_time(sc, c);
    sc.duration = t0 + frame + 2000 * line;
    sc.whole_after = t0 + 200'000;
    uint64_t at = t0 + 200 * line;
    sc.stalls.push_back({at, at + 34000 * line});
    stall_exempt(sc, c);
    sc.min_whole_lines = 6000;
    sc.min_partial_lines = 10;
  } else if (name == "restart_start") {
    // One-pair lines. The port is reset after every third commit-line event, and the frame start of
    // that event comes after the restart, 30 cycles after the event at the first reset and one cycle
    // later at each further reset (54 resets, up to 83 cycles), so that it sweeps across the arrival of
    // the restarted port's first event, about 45 cycles after the event, and that event's own frame
    // start two cycles later. A held start that comes two
    // or more cycles after the restarted port's event shares it. One that comes earlier shows nothing
    // at the port, and the event has a frame start of its own, which the port shows.
    PortCfg c = progressive(2, 128, 40, 60, 4, 10, 5, 7, 6);
    c.underflow_color = 0x0B0B0B0;
    sc.commits.push_back({t0, c});
    uint64_t frame = frame_time(sc, c);
    uint32_t resets = 24;
    sc.restart_every = 3;
    sc.restart_cycles = 1;
    sc.restart_delay_from = 30;
    sc.start_delay_min = 2;
    sc.start_delay_max = 2;
    sc.duration = t0 + 4 * frame + 3 * resets * (frame + frame / 2);
    sc.whole_after = t0 + frame + 200'000;
    sc.min_whole_lines = resets * c.vact;
  } else if (name == "settings_change") {
    PortCfg b = progressive(200, 260, 210, 230, 30, 38, 31, 33, 32);
    b.underflow_color = 0x1234567;
    b.hsync_pol = false;
    PortCfg c = interlaced(64, 128, 100, 120, 10, 14, 15, 11, 13, 25);
    c.underflow_color = 0x7654321;
    PortCfg off = c;
    off.enable = false;
    PortCfg d = progressive(80, 150, 90, 110, 18, 25, 19, 21, 20);
    d.de_pol = false;
    d.underflow_color = 0x3C3C3C3;
    uint64_t t = t0;
    sc.commits.push_back({t, a});
    t += 3 * frame_time(sc, a);
    sc.commits.push_back({t, b});
    t += 3 * frame_time(sc, b);
    sc.commits.push_back({t, c});
    t += 4 * frame_time(sc, c);
    sc.commits.push_back({t, d});
    t += 3 * frame_time(sc, d);
    sc.commits.push_back({t, off});
    t += 2 * frame_time(sc, d);
    sc.commits.push_back({t, a});
    t += 3 * frame_time(sc, a);
    sc.duration = t;
    sc.whole_after = t0 + frame_time(sc, a) + 200'000;
    sc.min_whole_lines = 2 * a.vact + 2 * b.vact + 4 * c.vact + 2 * d.vact;
  } else if (name == "disable_long_line") {
    // Disabling commits with HACT 4096 and 8190 while the port runs out a 4,000-pixel line, each followed by
    // an enabling commit. The disabled frames are composed at full rate while the commit line runs out and
    // are never shown.
    PortCfg c = progressive(3840, 4000, 3860, 3900, 4, 10, 5, 7, 6);
    c.underflow_color = 0x13579BD;
    PortCfg off_short = progressive(4096, 4400, 4100, 4200, 4, 10, 5, 7, 6);
    off_short.enable = false;
    PortCfg off_long = progressive(8190, 8400, 8200, 8300, 6, 12, 7, 9, 8);
    off_long.enable = false;
    uint64_t frame = frame_time(sc, c);
    uint64_t t = t0;
    for (const PortCfg& off : {off_short, off_long}) {
      sc.commits.push_back({t, c});
      t += 3 * frame;
      sc.commits.push_back({t, off});
      t += 2 * frame;
    }
    sc.commits.push_back({t, c});
    t += 3 * frame;
    sc.duration = t;
    sc.whole_after = t0 + frame + 200'000;
    sc.min_whole_lines = 8 * c.vact;
    sc.min_disabled_beats = uint64_t(off_short.vact) * off_short.hact / 2;
    sc.min_disabled_beats += uint64_t(off_long.vact) * off_long.hact / 2;
  } else if (name == "core_reset" || name == "core_reset_slow_port") {
    if (name == "core_reset_slow_port") sc.port_period = 16 * sc.core_period;
    PortCfg b = a;
    b.underflow_color = 0x2222222;
    sc.commits.push_back({t0, a});
    uint64_t frame = frame_time(sc, a), line = line_time(sc, a);
    uint64_t t = t0 + frame + uni(0, frame);
    // One-cycle resets at random points, a longer one, and one two cycles after a settings send
    std::vector<CoreReset> plan;
    for (int i = 0; i < 3; i++) {
      plan.push_back({t, 1});
      sc.exempt.push_back({t - line, t + 2 * frame + 3 * line});
      sc.commits.push_back({t + frame / 2, i % 2 ? a : b});
      t += 2 * frame + uni(0, frame);
    }
    plan.push_back({t, 40});
    sc.exempt.push_back({t - line, t + 2 * frame + 3 * line});
    sc.commits.push_back({t + frame / 2, a});
    t += 2 * frame + uni(0, frame);
    uint32_t long_cycles = uint32_t(frame * 3 / 2 / sc.core_period);
    plan.push_back({t, long_cycles});
    sc.exempt.push_back({t - line, t + 4 * frame});
    sc.commits.push_back({t + 2 * frame, b});
    t += 4 * frame + uni(0, frame);
    CoreReset after_send{t, 1};
    after_send.after_send = true;
    after_send.send_delay = 1;
    sc.commits.push_back({t, b});
    plan.push_back(after_send);
    sc.exempt.push_back({t - line, t + 3 * frame + 3 * line});
    sc.commits.push_back({t + frame + frame / 2, b});
    t += 3 * frame;
    sc.core_resets = plan;
    sc.duration = t + 2 * frame;
    sc.whole_after = t0 + frame + 200'000;
    sc.min_whole_lines = 6 * a.vact;
  } else if (name == "port_reset") {
    sc.commits.push_back({t0, a});
    uint64_t frame = frame_time(sc, a), line = line_time(sc, a);
    uint64_t t = t0 + frame + uni(0, frame);
    for (uint32_t cycles : {1u, 3u, 120u, 1u}) {
      sc.port_resets.push_back({t, cycles});
      sc.exempt.push_back({t - line, t + 3 * frame});
      t += 3 * frame + uni(0, frame);
    }
    sc.duration = t + frame;
    sc.whole_after = t0 + frame + 200'000;
    sc.min_whole_lines = 6 * a.vact;
  } else if (name == "first_cycle") {
    // Traffic in the first cycle after each reset
    PortCfg b = a;
    b.underflow_color = 0x3333333;
    b.hact = 100;
    sc.commits.push_back({t0, a});
    uint64_t frame = frame_time(sc, a), line = line_time(sc, a);
    uint64_t t = t0 + frame + uni(0, frame);
    CoreReset r{t, 1};
    r.send_after = true;
    r.stray_start = true;
    r.after_cfg = b;
    sc.core_resets.push_back(r);
    sc.exempt.push_back({t - line, t + 3 * frame});
    t += 3 * frame + uni(0, frame);
    CoreReset r2{t, 5};
    r2.stray_start = true;
    sc.core_resets.push_back(r2);
    sc.commits.push_back({t + frame / 2, a});
    sc.exempt.push_back({t - line, t + 3 * frame});
    t += 3 * frame + uni(0, frame);
    PortReset p{t, 2};
    p.send_after = true;
    p.stray_start = true;
    sc.port_resets.push_back(p);
    sc.exempt.push_back({t - line, t + 3 * frame});
    t += 3 * frame;
    sc.duration = t + frame;
    sc.whole_after = t0 + frame + 200'000;
    sc.min_whole_lines = 5 * a.vact;
  } else {
    return false;
  }
  finish_scenario(sc);
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  std::string name;
  uint64_t seed = 1;
  bool verbose = false;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--verbose")) {
      verbose = true;
    } else if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) {
      seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (argv[i][0] != '+') {
      name = argv[i];
    }
  }
  Scenario sc;
  if (!make_scenario(name, seed, sc)) {
    std::printf("ERROR: unknown test '%s'\nFAIL\n", name.c_str());
    return 2;
  }
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->randReset(2);
  ctx->randSeed(int(seed % 1000003) + 1);
  ctx->commandArgs(argc, argv);
  std::printf("vp test %s, seed %" PRIu64 ", core %" PRIu64 " ps, port %" PRIu64 " ps, %.1f us\n", name.c_str(),
              seed, sc.core_period, sc.port_period, sc.duration / 1e6);
  if (verbose) {
    for (const auto& w : sc.stalls) std::printf("  stall %.3f to %.3f us\n", w.from / 1e6, w.to / 1e6);
    for (const auto& w : sc.exempt) std::printf("  exempt %.3f to %.3f us\n", w.from / 1e6, w.to / 1e6);
  }
  Bench bench(sc, seed, ctx.get());
  bench.verbose = verbose;
  int rc = bench.run();
  tb_coverage::save(ctx.get());
  return rc;
}
