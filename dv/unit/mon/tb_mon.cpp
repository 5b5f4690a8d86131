// Monitor testbench

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../../tb/coverage/tb_coverage.h"
#include "Vtb_mon_top.h"
#include "mon_model.h"
#include "verilated.h"

using mon_model::Crc;
using mon_model::Settings;

namespace {

// Knobs of a test
struct Knobs {
  uint64_t core_ps = 2222, port_ps = 3367;
  int frames = 200;
  double p_interlaced = 0.0;
  double p_commit = 0.5;
  double p_new_timing = 0.3;
  double p_wide = 0.0;
  double p_crc_off = 0.1;
  double p_check = 0.5;
  double p_expect_right = 0.6;
  double p_freeze = 0.5;
  int freeze_max = 6;
  double p_freeze_large = 0.0;
  double p_static = 0.3;
  double p_outside_only = 0.0;
  double p_underflow = 0.1;
  double p_late_load = 0.0;
  double p_late_last = 0.0;
  double p_tight = 0.0;
  bool saturate_script = false;
  bool mode_switch = false;
  double p_idle = 0.0;
  double p_port_reset = 0.0;
  double p_core_reset = 0.0;
  double p_core_reset_at_result = 0.0;
  int region_modes = 6;
  int vact_max = 10;
  int hact_max = 160;
  // Figures a run must reach to pass
  int min_results = 50, min_frozen = 0, min_mismatch = 0, min_cuts = 0, min_near_reset = 0;
  int min_port_resets = 0, min_core_resets = 0, min_field1 = 0, min_empty = 0, min_saturated = 0;
  bool verbose = false;
};

bool make_knobs(const std::string& test, Knobs& k) {
  if (test == "crc_progressive") {
    k.frames = 1600;
    k.p_commit = 0.6;
    k.p_new_timing = 0.5;
    k.p_wide = 0.02;
    k.min_results = 750;
    k.min_mismatch = 60;
    k.min_empty = 15;
  } else if (test == "crc_interlaced") {
    k.frames = 2000;
    k.p_interlaced = 1.0;
    k.p_commit = 0.6;
    k.p_new_timing = 0.5;
    k.p_wide = 0.02;
    k.min_results = 900;
    k.min_field1 = 450;
    k.min_mismatch = 60;
    k.min_empty = 15;
  } else if (test == "check") {
    k.frames = 1600;
    k.p_interlaced = 0.3;
    k.p_commit = 0.8;
    k.p_crc_off = 0.05;
    k.p_check = 0.85;
    k.p_expect_right = 0.6;
    k.p_static = 0.5;
    k.p_late_load = 0.005;
    k.p_late_last = 0.15;
    k.p_tight = 0.5;
    k.min_results = 900;
    k.min_mismatch = 180;
  } else if (test == "frozen") {
    k.frames = 2400;
    k.p_interlaced = 0.5;
    k.mode_switch = true;
    k.p_commit = 0.15;
    k.p_new_timing = 0.1;
    k.p_crc_off = 0.15;
    k.p_check = 0.2;
    k.p_freeze = 0.85;
    k.freeze_max = 5;
    k.p_static = 0.93;
    k.p_outside_only = 0.3;
    k.p_late_load = 0.01;
    k.p_late_last = 0.08;
    k.p_tight = 0.3;
    k.p_idle = 0.03;
    k.min_results = 1200;
    k.min_frozen = 36;
    k.min_cuts = 3;
    k.min_field1 = 180;
  } else if (test == "frozen_saturate") {
    k.frames = 800;
    k.saturate_script = true;
    k.p_static = 1.0;
    k.vact_max = 2;
    k.hact_max = 20;
    k.min_results = 790;
    k.min_frozen = 4;
    k.min_saturated = 150;
  } else if (test == "regions") {
    k.frames = 2000;
    k.p_interlaced = 0.3;
    k.p_commit = 0.9;
    k.p_new_timing = 0.6;
    k.p_wide = 0.03;
    k.p_crc_off = 0.02;
    k.p_check = 0.3;
    k.p_freeze = 0.7;
    k.freeze_max = 3;
    k.p_static = 0.5;
    k.p_outside_only = 0.8;
    k.vact_max = 6;
    k.region_modes = 7;
    k.min_results = 1200;
    k.min_frozen = 30;
    k.min_empty = 60;
  } else if (test == "reset_port") {
    k.frames = 2000;
    k.p_interlaced = 0.4;
    k.p_commit = 0.2;
    k.p_crc_off = 0.05;
    k.p_freeze = 0.8;
    k.freeze_max = 3;
    k.p_static = 0.85;
    k.p_port_reset = 0.07;
    k.min_results = 900;
    k.min_frozen = 30;
    k.min_port_resets = 75;
    k.min_near_reset = 10;
  } else if (test == "reset_core") {
    k.frames = 2000;
    k.p_interlaced = 0.4;
    k.p_commit = 0.2;
    k.p_crc_off = 0.05;
    k.p_freeze = 0.8;
    k.freeze_max = 3;
    k.p_static = 0.85;
    k.p_core_reset = 0.04;
    k.p_core_reset_at_result = 0.06;
    k.min_results = 1050;
    k.min_frozen = 30;
    k.min_core_resets = 60;
    k.min_near_reset = 30;
  } else if (test == "mix") {
    k.frames = 2000;
    k.p_interlaced = 0.4;
    k.mode_switch = true;
    k.p_commit = 0.4;
    k.p_new_timing = 0.3;
    k.p_freeze = 0.7;
    k.freeze_max = 4;
    k.p_static = 0.7;
    k.p_outside_only = 0.2;
    k.p_late_load = 0.005;
    k.p_late_last = 0.03;
    k.p_tight = 0.2;
    k.p_idle = 0.02;
    k.p_port_reset = 0.02;
    k.p_core_reset = 0.02;
    k.p_core_reset_at_result = 0.02;
    k.min_results = 900;
    k.min_frozen = 15;
    k.min_port_resets = 9;
    k.min_core_resets = 15;
  } else {
    return false;
  }
  return true;
}

// Pixel content of one frame or field
struct Content {
  uint64_t inside = 1, outside = 2;
  int64_t underflow_line = -1;
  uint32_t underflow_x = 0;
};

uint64_t mix64(uint64_t z) {
  z += 0x9E3779B97F4A7C15ull;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

uint32_t pixel(const Content& c, const Settings& s, uint32_t x, uint32_t y) {
  if (int64_t(y) == c.underflow_line && x >= c.underflow_x) return s.underflow_color;
  uint64_t seed = mon_model::in_region(s, x, y) ? c.inside : c.outside;
  return uint32_t(mix64(seed ^ (uint64_t(x) << 20) ^ (uint64_t(y) << 40))) & 0x3FFFFFFFu;
}

// CRC of a frame's region as the settings define it, for CRC_EXPECT
uint32_t predict(const Crc& crc, const Content& c, const Settings& s) {
  uint32_t state = Crc::kStart;
  for (uint32_t y = 0; y < s.vact; y++) {
    for (uint32_t x = 0; x < s.hact; x++) {
      if (mon_model::in_region(s, x, y)) state = crc.pixel(state, pixel(c, s, x, y));
    }
  }
  return Crc::finish(state);
}

// Port timing generator: position, settings in force and loads
struct Port {
  bool running = false;
  Settings cfg;
  int field = 0;
  uint32_t v = 0, h = 0;

  uint32_t pairs() const { return cfg.htotal / 2; }
  uint32_t field_lines() const { return field ? cfg.vtotal1 : cfg.vtotal0; }
  uint32_t frame_line() const { return field ? cfg.vtotal0 + v : v; }
  bool active() const { return running && v < cfg.vact && h < cfg.hact / 2; }
  bool line_end() const { return running && h + 1 == pairs(); }
  bool pulse() const { return running && v == 0 && h == 0; }

  void place(uint32_t line) {
    h = 0;
    field = 0;
    v = line;
    if (cfg.interlaced && line >= cfg.vtotal0) {
      field = 1;
      v = line - cfg.vtotal0;
    }
  }

  void step() {
    if (!running) return;
    if (++h < pairs()) return;
    h = 0;
    if (++v < field_lines()) return;
    v = 0;
    field = cfg.interlaced ? field ^ 1 : 0;
  }

  // Settings loaded at the end of a line
  void load(const Settings& s) {
    cfg = s;
    running = s.enable;
    if (running) {
      place(s.commit_line + 1);
    } else {
      field = 0;
      v = h = 0;
    }
  }

  // Enabled settings reaching an idle port
  void start(const Settings& s) {
    cfg = s;
    running = true;
    place(s.commit_line);
  }

  void idle() {
    running = false;
    cfg = Settings{};
    field = 0;
    v = h = 0;
  }
};

// A result the model gave, waiting for the core side
struct Expected {
  mon_model::Result r;
  uint64_t t_last = 0;
  uint64_t serial = 0;
};

struct Span {
  uint64_t begin, end;
};

class Bench {
 public:
  Bench(const Knobs& k, uint64_t seed) : k_(k), rng_(seed), top_(new Vtb_mon_top) {}
  ~Bench() { top_->final(); }

  bool run();

 private:
  int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  uint64_t rand64() { return rng_(); }

  bool fail(const char* fmt, ...) {
    if (failed_) return false;
    char text[512];
    va_list ap;
    va_start(ap, fmt);
    std::vsnprintf(text, sizeof text, fmt, ap);
    va_end(ap);
    std::printf("FAIL: %.3f us: %s\n", now_ / 1e6, text);
    failed_ = true;
    return false;
  }

  void note(const char* fmt, ...) {
    if (!k_.verbose) return;
    va_list ap;
    va_start(ap, fmt);
    std::printf("  %.3f us: ", now_ / 1e6);
    std::vprintf(fmt, ap);
    std::printf("\n");
    va_end(ap);
  }

  // Settings
  void make_timing(Settings& s, bool interlaced);
  void make_region(Settings& s);
  void make_mon(Settings& s);
  Settings new_settings(const Settings& from, bool allow_mode_switch);
  void force_content(const Settings& s);
  bool saturate_step();

  // Port side
  void port_edge();
  void port_line_end();
  void frame_pulse();
  void drive_taps();
  void drive_cfg(const Settings& s);

  // Core side
  void core_edge();
  bool lossy(const Expected& e) const;
  void deliver(uint32_t value, bool mismatch, bool frozen);
  void check_deadlines();

  bool load_allowed() const { return core_rst_left_ == 0 && now_ >= core_quiet_until_; }

  Knobs k_;
  std::mt19937_64 rng_;
  std::unique_ptr<Vtb_mon_top> top_;
  Crc crc_;
  mon_model::Monitor model_;
  Port port_;
  uint64_t now_ = 0;
  bool failed_ = false;

  // Scenario state
  Settings committed_;
  Content content_[2];
  bool forced_[2] = {false, false};
  Content forced_content_[2];
  int pulses_ = 0;
  size_t script_step_ = 0;
  bool stopping_ = false;
  int64_t idle_left_ = -1;
  int64_t port_reset_countdown_ = -1;
  int64_t core_reset_countdown_ = -1;
  int port_rst_left_ = 0, core_rst_left_ = 0;
  bool port_rst_seen_ = false;
  int64_t resend_left_ = -1;
  uint64_t core_quiet_until_ = 0;
  uint64_t core_edges_in_reset_ = 0;

  // Results
  std::deque<Expected> pending_;
  std::vector<Span> resets_;
  size_t core_span_ = 0, port_span_ = 0;
  uint64_t serial_ = 0;
  uint64_t deadline_ = 0, grace_ = 0;

  // Figures
  int n_results_ = 0, n_delivered_ = 0, n_lost_ = 0, n_frozen_ = 0, n_mismatch_ = 0, n_field1_ = 0;
  int n_empty_ = 0, n_saturated_ = 0, n_port_resets_ = 0, n_core_resets_ = 0, n_idle_ = 0, n_late_ = 0;
  int n_no_result_ = 0, n_near_reset_ = 0;
  uint64_t max_latency_ = 0;
};

void Bench::make_timing(Settings& s, bool interlaced) {
  s.interlaced = interlaced;
  bool wide = chance(k_.p_wide);
  bool tight = chance(k_.p_tight);
  s.hact = wide ? 3840 : 2 * uint32_t(rand_int(1, k_.hact_max / 2));
  // One or two blanking pairs after the active pairs
  if (tight) s.hact = 2 * uint32_t(rand_int(63, 80));
  uint32_t htotal = std::max(s.hact + 2, 128u) + (tight ? 0 : 2 * uint32_t(rand_int(0, 24)));
  if (interlaced) htotal = (htotal + 3) & ~3u;
  s.htotal = htotal;
  s.hsync_start = s.hact + 2 * uint32_t(rand_int(0, int(s.htotal - s.hact) / 2 - 1));
  s.hsync_end = s.hsync_start + 2 * uint32_t(rand_int(1, int(s.htotal - s.hsync_start) / 2));
  s.vact = uint32_t(rand_int(1, wide ? 2 : k_.vact_max));
  if (!interlaced) {
    s.vtotal0 = s.vact + 4 + uint32_t(rand_int(0, 5));
    s.vtotal1 = uint32_t(rand_int(0, 3));
    s.commit_line = uint32_t(rand_int(int(s.vact), int(s.vtotal0) - 4));
  } else {
    // Odd totals that differ by one line, or any pair
    s.vtotal0 = s.vact + 4 + uint32_t(rand_int(0, 5));
    s.vtotal1 = chance(0.5) ? s.vtotal0 + (chance(0.5) ? 1 : uint32_t(-1)) : s.vact + 4 + uint32_t(rand_int(0, 5));
    s.vtotal1 = std::max(s.vtotal1, s.vact + 4);
    uint32_t lo = std::max(s.vtotal0 + s.vact, s.vtotal1 + s.vact);
    uint32_t hi = s.vtotal0 + s.vtotal1 - 4;
    s.commit_line = uint32_t(rand_int(int(lo), int(hi)));
  }
  s.vsync_start = uint32_t(rand_int(0, int(s.vtotal0) - 1));
  s.vsync_end = uint32_t(rand_int(int(s.vsync_start) + 1, int(s.vtotal0)));
  s.hsync_pol = chance(0.5);
  s.vsync_pol = chance(0.5);
  s.de_pol = chance(0.8);
  s.underflow_color = uint32_t(rand64()) & 0x3FFFFFFFu;
}

void Bench::make_region(Settings& s) {
  auto any16 = [&] { return uint32_t(rand_int(0, 0xFFFF)); };
  switch (rand_int(0, k_.region_modes - 1)) {
    case 0:
      // Whole range
      s.x0 = 0, s.x1 = 0xFFFF, s.y0 = 0, s.y1 = 0xFFFF;
      break;
    case 1:
      // Exactly the active area
      s.x0 = 0, s.x1 = s.hact, s.y0 = 0, s.y1 = s.vact;
      break;
    case 2:
    case 3: {
      // Any bounds near the active area, odd ones included
      s.x0 = uint32_t(rand_int(0, int(s.hact)));
      s.x1 = uint32_t(rand_int(int(s.x0), int(s.hact) + 3));
      s.y0 = uint32_t(rand_int(0, int(s.vact)));
      s.y1 = uint32_t(rand_int(int(s.y0), int(s.vact) + 2));
      break;
    }
    case 4: {
      // One off the edges of the active area
      const int dx[3] = {-1, 0, 1};
      s.x0 = uint32_t(std::max(0, rand_int(0, 2) - 1 + (chance(0.5) ? 0 : 1)));
      s.x1 = uint32_t(std::max(0, int(s.hact) + dx[rand_int(0, 2)]));
      s.y0 = uint32_t(rand_int(0, 1));
      s.y1 = uint32_t(std::max(0, int(s.vact) + dx[rand_int(0, 2)]));
      break;
    }
    case 5:
      // Empty: reversed, equal or outside the active area
      switch (rand_int(0, 4)) {
        case 0:
          s.x0 = uint32_t(rand_int(1, int(s.hact))), s.x1 = s.x0 - 1, s.y0 = 0, s.y1 = 0xFFFF;
          break;
        case 1:
          s.x0 = s.x1 = uint32_t(rand_int(0, int(s.hact))), s.y0 = 0, s.y1 = 0xFFFF;
          break;
        case 2:
          s.x0 = 0, s.x1 = 0xFFFF, s.y0 = s.vact, s.y1 = uint32_t(rand_int(int(s.vact), 0xFFFF));
          break;
        case 3:
          s.x0 = s.hact + uint32_t(rand_int(0, 3)), s.x1 = 0xFFFF, s.y0 = 0, s.y1 = 0xFFFF;
          break;
        default:
          s.x0 = 0xFFFF, s.x1 = 0, s.y0 = 0xFFFF, s.y1 = 0;
          break;
      }
      break;
    default:
      // Any 16-bit values
      s.x0 = chance(0.5) ? any16() : uint32_t(rand_int(0, int(s.hact)));
      s.x1 = any16();
      s.y0 = chance(0.5) ? any16() : uint32_t(rand_int(0, int(s.vact)));
      s.y1 = any16();
      break;
  }
}

void Bench::make_mon(Settings& s) {
  s.crc_en = !chance(k_.p_crc_off);
  s.check_en = chance(k_.p_check);
  s.freeze_en = chance(k_.p_freeze);
  s.freeze_frames = chance(k_.p_freeze_large) ? uint32_t(rand_int(200, 255)) : uint32_t(rand_int(0, k_.freeze_max));
  if (s.freeze_frames == 0 && chance(0.7)) s.freeze_frames = 1;
  s.expect = uint32_t(rand64());
}

// Settings of a commit: new monitor settings, sometimes new timing and region
Settings Bench::new_settings(const Settings& from, bool allow_mode_switch) {
  Settings s = from;
  s.enable = true;
  bool interlaced = from.interlaced;
  if (allow_mode_switch) interlaced = chance(k_.p_interlaced);
  if (interlaced != from.interlaced || from.hact == 0 || chance(k_.p_new_timing)) {
    make_timing(s, interlaced);
    make_region(s);
  } else if (chance(k_.p_new_timing)) {
    make_region(s);
  }
  make_mon(s);
  return s;
}

// Fix the content of the next frame so that CRC_EXPECT can be predicted
void Bench::force_content(const Settings& s) {
  for (int parity = 0; parity < 2; parity++) {
    Content& c = forced_content_[parity];
    c = content_[parity];
    if (!chance(k_.p_static)) {
      c.inside = rand64();
      c.outside = rand64();
      c.underflow_line = -1;
    }
    forced_[parity] = true;
  }
  if (s.check_en && chance(k_.p_expect_right)) {
    uint32_t want = predict(crc_, forced_content_[0], s);
    // A single wrong bit now and then
    committed_.expect = chance(0.15) ? want ^ (1u << rand_int(0, 31)) : want;
  }
}

void Bench::drive_cfg(const Settings& s) {
  Vtb_mon_top* t = top_.get();
  t->i_cfg_enable = s.enable;
  t->i_cfg_interlaced = s.interlaced;
  t->i_cfg_hsync_pol = s.hsync_pol;
  t->i_cfg_vsync_pol = s.vsync_pol;
  t->i_cfg_de_pol = s.de_pol;
  t->i_cfg_hact = s.hact;
  t->i_cfg_htotal = s.htotal;
  t->i_cfg_hsync_start = s.hsync_start;
  t->i_cfg_hsync_end = s.hsync_end;
  t->i_cfg_vact = s.vact;
  t->i_cfg_vtotal0 = s.vtotal0;
  t->i_cfg_vtotal1 = s.vtotal1;
  t->i_cfg_vsync_start = s.vsync_start;
  t->i_cfg_vsync_end = s.vsync_end;
  t->i_cfg_commit_line = s.commit_line;
  t->i_cfg_underflow_color = s.underflow_color;
  t->i_cfg_crc_en = s.crc_en;
  t->i_cfg_crc_check_en = s.check_en;
  t->i_cfg_freeze_en = s.freeze_en;
  t->i_cfg_freeze_frames = s.freeze_frames;
  t->i_cfg_crc_x0 = s.x0;
  t->i_cfg_crc_x1 = s.x1;
  t->i_cfg_crc_y0 = s.y0;
  t->i_cfg_crc_y1 = s.y1;
  t->i_cfg_crc_expect = s.expect;
}

// Commits of the saturation test, by the results seen so far
bool Bench::saturate_step() {
  struct Step {
    int at;
    bool freeze_en;
    uint32_t frames;
    bool crc_en, new_content;
  };
  static const Step steps[] = {
      // The run is at 255, past where a count without saturation wraps
      {300, true, 255, true, false},
      // Raised already in this run
      {320, true, 10, true, false},
      // A new run, raised at its tenth repeat
      {340, true, 10, true, true},
      // A frame without a result, then a run raised at its first repeat
      {380, true, 1, false, false},
      {380, true, 1, true, false},
      // A long run without FREEZE_EN, enabled once saturated
      {400, false, 1, true, true},
      {700, true, 200, true, false},
      // FREEZE_FRAMES 0 never raises
      {740, true, 0, true, true},
  };
  if (script_step_ >= sizeof steps / sizeof steps[0] || n_results_ < steps[script_step_].at) return false;
  const Step& step = steps[script_step_++];
  committed_.freeze_en = step.freeze_en;
  committed_.freeze_frames = step.frames;
  committed_.crc_en = step.crc_en;
  if (step.new_content) {
    for (int parity = 0; parity < 2; parity++) {
      forced_content_[parity].inside = rand64();
      forced_content_[parity].outside = rand64();
      forced_content_[parity].underflow_line = -1;
      forced_[parity] = true;
    }
  }
  port_.load(committed_);
  note("script step %zu: CRC %d freeze %d/%u%s", script_step_, step.crc_en, step.freeze_en, step.frames,
       step.new_content ? ", new content" : "");
  return true;
}

// Content of a new frame or field
void Bench::frame_pulse() {
  pulses_++;
  int parity = port_.cfg.interlaced ? port_.field : 0;
  if (forced_[parity]) {
    content_[parity] = forced_content_[parity];
    forced_[parity] = false;
  } else if (content_[parity].inside != 0 && chance(k_.p_static)) {
    if (chance(k_.p_outside_only)) content_[parity].outside = rand64();
  } else {
    content_[parity].inside = rand64();
    content_[parity].outside = rand64();
    content_[parity].underflow_line = -1;
    if (chance(k_.p_underflow)) {
      content_[parity].underflow_line = rand_int(0, int(port_.cfg.vact) - 1);
      content_[parity].underflow_x = uint32_t(rand_int(0, int(port_.cfg.hact)));
    }
  }

  // Port and core resets somewhere in this frame or close to its last pair
  uint32_t frame_pairs = port_.pairs() * port_.field_lines();
  uint32_t last = (port_.cfg.vact - 1) * port_.pairs() + port_.cfg.hact / 2 - 1;
  if (!stopping_ && port_reset_countdown_ < 0 && port_rst_left_ == 0 && chance(k_.p_port_reset)) {
    port_reset_countdown_ = chance(0.4) ? std::max(0, int(last) + rand_int(-3, 3)) : rand_int(0, int(frame_pairs));
  }
  if (!stopping_ && core_reset_countdown_ < 0 && core_rst_left_ == 0 && chance(k_.p_core_reset)) {
    core_reset_countdown_ = int64_t(uint64_t(rand_int(0, int(frame_pairs))) * k_.port_ps / k_.core_ps);
  }
}

// Line end: commit-line loads, late loads and idle settings
void Bench::port_line_end() {
  bool commit_line = port_.frame_line() == port_.cfg.commit_line;
  if (k_.saturate_script) {
    if (!commit_line || !saturate_step()) port_.step();
    return;
  }
  if (commit_line && !stopping_ && load_allowed() && chance(k_.p_commit)) {
    if (chance(k_.p_idle)) {
      // Disable, and start again later
      committed_.enable = false;
      port_.load(committed_);
      idle_left_ = rand_int(1, 3000);
      n_idle_++;
      note("settings with ENABLE 0 loaded at the commit line");
      return;
    }
    committed_ = new_settings(committed_, false);
    force_content(committed_);
    port_.load(committed_);
    note("commit: %s %ux%u total %ux%u/%u, commit line %u, CRC %d check %d freeze %d/%u, region x %u..%u y %u..%u",
         committed_.interlaced ? "interlaced" : "progressive", committed_.hact, committed_.vact, committed_.htotal,
         committed_.vtotal0, committed_.vtotal1, committed_.commit_line, committed_.crc_en, committed_.check_en,
         committed_.freeze_en, committed_.freeze_frames, committed_.x0, committed_.x1, committed_.y0, committed_.y1);
    return;
  }
  bool last_active_line = port_.v + 1 == port_.cfg.vact;
  double p_late = last_active_line ? k_.p_late_last : k_.p_late_load;
  if (!commit_line && !stopping_ && load_allowed() && chance(p_late)) {
    // Settings that arrive late load at the end of any line, after a frame's
    // last active pair or cutting the frame
    bool switch_ok = k_.mode_switch && port_.v + 1 < port_.cfg.vact;
    Settings frame = port_.cfg;
    committed_ = new_settings(committed_, switch_ok);
    if (last_active_line) {
      // Turn the check's outcome around for settings read after the last pair
      uint32_t crc = predict(crc_, content_[frame.interlaced ? port_.field : 0], frame);
      committed_.check_en = chance(0.7) ? true : !frame.check_en;
      committed_.expect = frame.expect == crc ? ~crc : crc;
      committed_.freeze_frames = (chance(0.5) ? frame.freeze_frames + 1 : frame.freeze_frames ^ 1) & 0xFF;
      committed_.freeze_en = chance(0.7) ? true : !frame.freeze_en;
    }
    if (chance(0.2)) {
      committed_.enable = false;
      idle_left_ = rand_int(1, 2000);
      n_idle_++;
    }
    port_.load(committed_);
    n_late_++;
    note("late settings%s loaded at the end of field %d line %u", committed_.enable ? "" : " with ENABLE 0",
         port_.field, port_.v);
    return;
  }
  port_.step();
}

void Bench::drive_taps() {
  Vtb_mon_top* t = top_.get();
  drive_cfg(port_.cfg);
  t->i_frame_pulse = port_.pulse();
  t->i_active = port_.active();
  t->i_line = port_.running ? port_.v : 0;
  t->i_pair = port_.running ? port_.h : 0;
  t->i_field = port_.running && port_.field;
  t->i_data_left = 0;
  t->i_data_right = 0;
  if (port_.active()) {
    const Content& c = content_[port_.cfg.interlaced ? port_.field : 0];
    t->i_data_left = pixel(c, port_.cfg, 2 * port_.h, port_.v);
    t->i_data_right = pixel(c, port_.cfg, 2 * port_.h + 1, port_.v);
  }
}

// After a port clock edge: the model takes the sampled pair, then the port moves on
void Bench::port_edge() {
  Vtb_mon_top* t = top_.get();
  if (!t->i_vp_rst_n) {
    if (!port_rst_seen_) model_.reset();
    port_rst_seen_ = true;
  } else {
    mon_model::Pair p;
    p.running = port_.running;
    p.pulse = t->i_frame_pulse;
    p.active = t->i_active;
    p.field = t->i_field;
    p.line = t->i_line;
    p.pair = t->i_pair;
    p.data[0] = t->i_data_left;
    p.data[1] = t->i_data_right;
    p.cfg = port_.cfg;
    mon_model::Result r;
    if (model_.take(p, r)) {
      Expected e;
      e.r = r;
      e.t_last = now_;
      e.serial = ++serial_;
      pending_.push_back(e);
      n_results_++;
      if (r.frozen) n_frozen_++;
      if (r.mismatch) n_mismatch_++;
      if (r.parity) n_field1_++;
      if (r.crc == 0) n_empty_++;
      if (r.run == mon_model::Monitor::kRunMax) n_saturated_++;
      note("result %" PRIu64 ": 0x%08x parity %d run %d%s%s", e.serial, r.crc, r.parity, r.run,
           r.mismatch ? " mismatch" : "", r.frozen ? " frozen" : "");
      if (!stopping_ && core_reset_countdown_ < 0 && core_rst_left_ == 0 && chance(k_.p_core_reset_at_result)) {
        core_reset_countdown_ = rand_int(0, 24);
      }
    } else if (model_.cuts() != uint64_t(n_no_result_)) {
      n_no_result_ = int(model_.cuts());
      note("frame cut, no result");
    }
  }

  // Port reset and release
  if (port_rst_left_ > 0) {
    if (--port_rst_left_ == 0) {
      t->i_vp_rst_n = 1;
      resets_[port_span_].end = now_;
      // The core resends the active settings
      uint64_t most = 48 * k_.port_ps + 48 * k_.core_ps;
      resend_left_ = int64_t(uint64_t(rand_int(1, 1000)) * most / 1000 / k_.port_ps);
    }
  } else if (port_reset_countdown_ >= 0 && port_reset_countdown_-- == 0) {
    int choice = rand_int(0, 3);
    port_rst_left_ = choice == 0 ? 1 : choice == 1 ? rand_int(2, 16) : choice == 2 ? rand_int(17, 600) : rand_int(1, 3);
    t->i_vp_rst_n = 0;
    port_rst_seen_ = false;
    port_.idle();
    if (committed_.enable) idle_left_ = -1;
    resend_left_ = -1;
    port_span_ = resets_.size();
    resets_.push_back({now_, UINT64_MAX});
    n_port_resets_++;
    note("port reset for %d cycles", port_rst_left_);
  }

  // Next pair
  if (port_rst_left_ > 0) {
    port_.idle();
  } else if (!port_.running) {
    if (resend_left_ > 0) {
      resend_left_--;
    } else if (resend_left_ == 0) {
      // The core resends its active settings once it is out of reset
      if (load_allowed()) {
        resend_left_ = -1;
        if (committed_.enable) port_.start(committed_);
      }
    } else if (idle_left_ >= 0 && load_allowed() && idle_left_-- == 0) {
      committed_ = new_settings(committed_, k_.mode_switch);
      force_content(committed_);
      port_.start(committed_);
      note("enabled settings start the idle port");
    }
  } else if (port_.line_end()) {
    port_line_end();
  } else {
    port_.step();
  }
  if (port_.pulse()) frame_pulse();
  drive_taps();
}

bool Bench::lossy(const Expected& e) const {
  uint64_t window_end = e.t_last + deadline_;
  for (const Span& span : resets_) {
    uint64_t end = span.end == UINT64_MAX ? UINT64_MAX : span.end + grace_;
    if (span.begin <= window_end && end >= e.t_last) return true;
  }
  return false;
}

// A result on the core side: the oldest pending one, after any that may be lost
void Bench::deliver(uint32_t value, bool mismatch, bool frozen) {
  const uint64_t written = now_ + k_.core_ps;
  for (size_t i = 0; i < pending_.size(); i++) {
    const Expected& e = pending_[i];
    bool may_lose = lossy(e);
    bool in_time = written <= e.t_last + deadline_ + (may_lose ? grace_ : 0);
    if (e.r.crc == value && in_time) {
      if (e.r.mismatch != mismatch || e.r.frozen != frozen) {
        fail("result %" PRIu64 " 0x%08x came with mismatch %d frozen %d, the model has mismatch %d frozen %d (run %d)",
             e.serial, value, mismatch, frozen, e.r.mismatch, e.r.frozen, e.r.run);
        return;
      }
      note("delivered result %" PRIu64 " 0x%08x after %.1f ns", e.serial, value, (written - e.t_last) / 1e3);
      if (!may_lose) max_latency_ = std::max(max_latency_, written - e.t_last);
      n_delivered_++;
      n_near_reset_ += int(i) + (may_lose ? 1 : 0);
      n_lost_ += int(i);
      pending_.erase(pending_.begin(), pending_.begin() + i + 1);
      return;
    }
    if (!may_lose) {
      fail("result 0x%08x mismatch %d frozen %d delivered, the model expects 0x%08x (result %" PRIu64
           ", parity %d, last pair at %.3f us)",
           value, mismatch, frozen, e.r.crc, e.serial, e.r.parity, e.t_last / 1e6);
      return;
    }
  }
  fail("result 0x%08x mismatch %d frozen %d delivered with no result pending in the model", value, mismatch, frozen);
}

void Bench::check_deadlines() {
  const uint64_t next_write = now_ + 2 * k_.core_ps;
  while (!pending_.empty()) {
    const Expected& e = pending_.front();
    bool may_lose = lossy(e);
    uint64_t limit = e.t_last + deadline_ + (may_lose ? grace_ : 0);
    if (next_write <= limit) return;
    if (!may_lose) {
      fail("result %" PRIu64 " 0x%08x (parity %d, last pair at %.3f us) was not written within 16 port clocks "
           "plus 8 core clocks",
           e.serial, e.r.crc, e.r.parity, e.t_last / 1e6);
      return;
    }
    note("result %" PRIu64 " lost to a reset", e.serial);
    n_lost_++;
    n_near_reset_++;
    pending_.pop_front();
  }
}

// After a core clock edge: outputs, then the next reset state
void Bench::core_edge() {
  Vtb_mon_top* t = top_.get();
  core_edges_in_reset_ = t->i_rst_n ? 0 : core_edges_in_reset_ + 1;
  if (core_edges_in_reset_ > 0 && t->o_crc_valid) fail("result valid during a core reset");
  if (!t->o_crc_valid && (t->o_crc_mismatch || t->o_frozen)) fail("mismatch or frozen flag without a result");
  if (t->i_rst_n && t->o_crc_valid) deliver(t->o_crc_result, t->o_crc_mismatch, t->o_frozen);
  check_deadlines();

  if (core_rst_left_ > 0) {
    if (--core_rst_left_ == 0) {
      t->i_rst_n = 1;
      resets_[core_span_].end = now_;
      core_quiet_until_ = now_ + 200 * k_.core_ps;
    }
  } else if (core_reset_countdown_ >= 0 && core_reset_countdown_-- == 0) {
    int choice = rand_int(0, 3);
    core_rst_left_ = choice == 0 ? 1 : choice == 1 ? rand_int(2, 16) : choice == 2 ? rand_int(17, 700) : rand_int(1, 3);
    t->i_rst_n = 0;
    core_span_ = resets_.size();
    resets_.push_back({now_, UINT64_MAX});
    n_core_resets_++;
    note("core reset for %d cycles", core_rst_left_);
  }
}

bool Bench::run() {
  Vtb_mon_top* t = top_.get();
  deadline_ = 16 * k_.port_ps + 8 * k_.core_ps;
  grace_ = 64 * k_.port_ps + 64 * k_.core_ps;
  std::printf("mon: core clock %" PRIu64 " ps, port clock %" PRIu64 " ps, %d frames\n", k_.core_ps, k_.port_ps,
              k_.frames);

  // Both domains in reset from random state, then released apart
  t->i_clk = 0;
  t->i_vp_clk = 0;
  t->i_rst_n = 0;
  t->i_vp_rst_n = 0;
  port_.idle();
  drive_taps();
  t->eval();
  core_rst_left_ = 8;
  port_rst_left_ = 8 + rand_int(0, 8);
  core_span_ = 0;
  port_span_ = 1;
  resets_.push_back({0, UINT64_MAX});
  resets_.push_back({0, UINT64_MAX});

  // First program
  committed_ = new_settings(Settings{}, true);
  force_content(committed_);
  if (k_.saturate_script) {
    make_timing(committed_, false);
    committed_.x0 = committed_.y0 = 0;
    committed_.x1 = committed_.y1 = 0xFFFF;
    committed_.crc_en = true;
    committed_.check_en = false;
    committed_.freeze_en = false;
    committed_.freeze_frames = 255;
  }
  resend_left_ = -1;
  idle_left_ = -1;

  uint64_t next_core = k_.core_ps / 2 + uint64_t(rand_int(0, int(k_.core_ps) - 1));
  uint64_t next_port = k_.port_ps / 2 + uint64_t(rand_int(0, int(k_.port_ps) - 1));
  uint64_t stop_at = 0;
  int progress = 0;
  const uint64_t limit_ps = uint64_t(k_.frames) * 20000 * k_.port_ps + 1000000000ull;
  while (!failed_) {
    now_ = std::min(next_core, next_port);
    bool core = next_core == now_, port = next_port == now_;
    if (core) t->i_clk = 1;
    if (port) t->i_vp_clk = 1;
    t->eval();
    if (port) {
      port_edge();
      next_port += k_.port_ps;
    }
    if (core) {
      core_edge();
      next_core += k_.core_ps;
    }
    t->i_clk = 0;
    t->i_vp_clk = 0;
    t->eval();

    if (pulses_ >= (progress + 1) * (k_.frames / 5)) {
      progress++;
      std::printf("mon: %d frames, %d results, %d delivered, %d lost, %d frozen, %d mismatches, %d cut\n", pulses_,
                  n_results_, n_delivered_, n_lost_, n_frozen_, n_mismatch_, n_no_result_);
    }
    if (!stopping_ && pulses_ >= k_.frames) {
      stopping_ = true;
      port_reset_countdown_ = core_reset_countdown_ = -1;
    }
    if (stopping_ && stop_at == 0 && port_rst_left_ == 0 && core_rst_left_ == 0) {
      stop_at = now_ + 2 * (deadline_ + grace_);
    }
    if (stop_at && now_ >= stop_at) break;
    if (now_ > limit_ps) {
      fail("the run did not reach %d frames", k_.frames);
      break;
    }
  }
  if (failed_) return false;

  std::printf("mon: %d results (%d field 1, %d empty), %d delivered, %d lost to resets, %d frozen, %d mismatches\n",
              n_results_, n_field1_, n_empty_, n_delivered_, n_lost_, n_frozen_, n_mismatch_);
  std::printf("mon: %d results near a reset, which may be lost\n", n_near_reset_);
  std::printf("mon: %d frames cut, %d late loads, %d idle periods, %d port resets, %d core resets, %d saturated runs\n",
              n_no_result_, n_late_, n_idle_, n_port_resets_, n_core_resets_, n_saturated_);
  std::printf("mon: latest result write %.1f ns after its last pair (limit %.1f ns)\n", max_latency_ / 1e3,
              deadline_ / 1e3);

  // Figures the test needs to mean something
  struct Need {
    const char* what;
    int got, need;
  } needs[] = {
      {"results", n_results_, k_.min_results},       {"frozen results", n_frozen_, k_.min_frozen},
      {"mismatches", n_mismatch_, k_.min_mismatch},  {"cut frames", n_no_result_, k_.min_cuts},
      {"results near a reset", n_near_reset_, k_.min_near_reset},        {"port resets", n_port_resets_, k_.min_port_resets},
      {"core resets", n_core_resets_, k_.min_core_resets}, {"field 1 results", n_field1_, k_.min_field1},
      {"empty regions", n_empty_, k_.min_empty},     {"saturated runs", n_saturated_, k_.min_saturated},
  };
  for (const Need& n : needs) {
    if (n.got < n.need) return fail("only %d %s, the test needs %d", n.got, n.what, n.need);
  }
  if (n_delivered_ + n_lost_ + int(pending_.size()) != n_results_) {
    return fail("%d results delivered, %d lost and %zu pending of %d", n_delivered_, n_lost_, pending_.size(),
                n_results_);
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string test;
  uint64_t seed = 1;
  bool verbose = false;
  uint64_t core_ps = 0, port_ps = 0;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+test=", 6)) test = argv[i] + 6;
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (!std::strncmp(argv[i], "+core_ps=", 9)) core_ps = std::strtoull(argv[i] + 9, nullptr, 0);
    if (!std::strncmp(argv[i], "+port_ps=", 9)) port_ps = std::strtoull(argv[i] + 9, nullptr, 0);
    if (!std::strcmp(argv[i], "+verbose")) verbose = true;
  }
  Knobs knobs;
  if (!make_knobs(test, knobs)) {
    std::printf("FAIL: unknown test '%s'\n", test.c_str());
    return 1;
  }
  knobs.verbose = verbose;
  if (core_ps) knobs.core_ps = core_ps;
  if (port_ps) knobs.port_ps = port_ps;

  bool ok;
  {
    Bench bench(knobs, seed);
    ok = bench.run();
    tb_coverage::save(Verilated::threadContextp());
  }
  std::printf("%s: mon %s seed %" PRIu64 "\n", ok ? "PASS" : "FAIL", test.c_str(), seed);
  return ok ? 0 : 1;
}
