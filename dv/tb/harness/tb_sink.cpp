// Video port frame sink

#include "tb_sink.h"

#include "tb_log.h"

namespace tb {

namespace {
constexpr size_t kRecentTimes = 1 << 16;
constexpr uint32_t kPixelMask = (1u << 30) - 1;
constexpr uint64_t kLostAfter = 20000;
}  // namespace

FrameSink::FrameSink(int port, SinkListener& listener)
    : port_(port), listener_(listener), recent_times_(kRecentTimes, 0) {}

int FrameSink::frame_line() const {
  if (!timing_) return -1;
  return field_ ? cfg_.vtotal0 + line_ : line_;
}

bool FrameSink::in_active_line() const { return running() && line_ < cfg_.vact; }

std::string FrameSink::position() const {
  if (!running()) return strf("port %d idle", port_);
  return strf("port %d field %d line %d pair %d", port_, field_, line_, pair_);
}

int64_t FrameSink::first_nonzero_pair(const mdp::PortCfg& cfg) {
  mdp::PortTiming timing(cfg);
  int64_t pairs = timing.pairs_per_line();
  int frame_line = cfg.commit_line;
  for (int64_t index = 0; index < 2 * pairs; ++index) {
    int line_index = int((frame_line + index / pairs) % timing.frame_lines());
    int field = 0;
    int line = 0;
    timing.frame_line_position(line_index, &field, &line);
    mdp::PortPair want = timing.at(field, line, int(index % pairs));
    if (want.hsync || want.vsync || want.de || want.field) return index;
  }
  return 2 * pairs;
}

void FrameSink::expect_start(const mdp::PortCfg& cfg) {
  start_armed_ = true;
  start_cfg_ = cfg;
  start_offset_ = first_nonzero_pair(cfg);
  zero_run_ = 0;
}

void FrameSink::load_at_line_end(const mdp::PortCfg& cfg) {
  if (!running()) {
    log().error("port %d: settings load requested while the port is idle", port_);
    return;
  }
  load_pending_ = true;
  load_optional_ = false;
  load_cfg_ = cfg;
}

void FrameSink::reset_asserted(int grace) {
  grace_ = grace;
  start_armed_ = false;
  load_pending_ = false;
}

void FrameSink::mismatch(const std::string& why) {
  ++timing_errors_;
  if (timing_errors_ <= 8) log().error("port %d timing: %s at %s", port_, why.c_str(), position().c_str());
  if (timing_errors_ >= kLostAfter && !lost_) {
    lost_ = true;
    log().error("port %d: too many timing errors, checking of this port stopped", port_);
  }
}

bool FrameSink::compare(const PortOut& out, const mdp::PortPair& want, std::string& why) const {
  if (out.hsync != want.hsync || out.vsync != want.vsync || out.de != want.de || out.field != want.field) {
    why = strf("hsync %d vsync %d de %d field %d, expected %d %d %d %d", out.hsync, out.vsync, out.de, out.field,
               want.hsync, want.vsync, want.de, want.field);
    return false;
  }
  if (!want.active && (out.data[0] != 0 || out.data[1] != 0)) {
    why = strf("data 0x%08x 0x%08x on an inactive pair", out.data[0], out.data[1]);
    return false;
  }
  return true;
}

void FrameSink::start(uint64_t time_ps, uint64_t zero_pairs) {
  state_ = State::kRunning;
  cfg_ = start_cfg_;
  timing_.reset(new mdp::PortTiming(cfg_));
  timing_->frame_line_position(cfg_.commit_line, &field_, &line_);
  pair_ = 0;
  start_armed_ = false;
  load_pending_ = false;
  capturing_ = false;
  uint64_t start_time = time_ps;
  if (zero_pairs > 0 && zero_pairs < kRecentTimes)
    start_time = recent_times_[(pairs_seen_ - 1 - zero_pairs) % kRecentTimes];
  log().info("port %d started: %dx%d, line %d pairs, %d lines%s", port_, cfg_.hact, cfg_.vact, cfg_.htotal / 2,
             timing_->frame_lines(), cfg_.interlaced ? ", interlaced" : "");
  listener_.sink_state(port_, true, start_time);
  line_start(start_time);
  pair_ = int(zero_pairs);
}

void FrameSink::line_start(uint64_t time_ps) {
  int line = frame_line();
  listener_.sink_line(port_, line, time_ps);
  if (line == cfg_.commit_line) listener_.sink_event(port_, true, 0, time_ps);
  if (cfg_.interlaced && line == cfg_.commit_line - cfg_.vtotal1) listener_.sink_event(port_, false, 1, time_ps);
}

void FrameSink::advance(uint64_t /*time_ps*/) {
  if (++pair_ < timing_->pairs_per_line()) return;
  pair_ = 0;

  // Settings committed at this line take over at its end
  if (load_pending_) {
    load_pending_ = false;
    capturing_ = false;
    if (load_optional_) {
      load_optional_ = false;
      branch_.active = true;
      branch_.cfg = cfg_;
      branch_.timing.reset(new mdp::PortTiming(cfg_));
      branch_.field = field_;
      branch_.line = line_ + 1;
      branch_.pair = 0;
      if (branch_.line == branch_.timing->lines(field_)) {
        branch_.line = 0;
        branch_.field = cfg_.interlaced ? field_ ^ 1 : 0;
      }
    }
    cfg_ = load_cfg_;
    if (!cfg_.enable) {
      branch_.active = false;
      state_ = State::kIdle;
      timing_.reset();
      zero_run_ = 0;
      log().info("port %d: disabled settings loaded, port idle", port_);
      listener_.sink_state(port_, false, log().time_ps);
      return;
    }
    timing_.reset(new mdp::PortTiming(cfg_));
    timing_->frame_line_position(cfg_.commit_line + 1, &field_, &line_);
    trace_left_ = trace_length_;
    log().info("port %d: settings loaded, %dx%d, line %d pairs, %d lines%s", port_, cfg_.hact, cfg_.vact,
               cfg_.htotal / 2, timing_->frame_lines(), cfg_.interlaced ? ", interlaced" : "");
    return;
  }

  if (++line_ < timing_->lines(field_)) return;
  line_ = 0;
  field_ = cfg_.interlaced ? field_ ^ 1 : 0;
}

void FrameSink::on_pair(const PortOut& out, uint64_t time_ps) {
  recent_times_[pairs_seen_ % kRecentTimes] = time_ps;
  ++pairs_seen_;
  if (lost_) return;
  bool zero = !out.hsync && !out.vsync && !out.de && !out.field && out.data[0] == 0 && out.data[1] == 0;

  // Reset grace: outputs settle to idle, events are lost
  if (grace_ > 0) {
    --grace_;
    if (state_ == State::kRunning) {
      state_ = State::kIdle;
      timing_.reset();
      capturing_ = false;
      listener_.sink_state(port_, false, time_ps);
    }
    zero_run_ = 0;
    return;
  }

  if (state_ == State::kIdle) {
    if (zero) {
      ++zero_run_;
      return;
    }
    if (!start_armed_) {
      mismatch(strf("idle port drove hsync %d vsync %d de %d field %d data 0x%x 0x%x", out.hsync, out.vsync, out.de,
                    out.field, out.data[0], out.data[1]));
      return;
    }
    if (int64_t(zero_run_) < start_offset_) {
      mismatch(strf("port left idle %llu pairs after its settings, too early for a start at the commit line",
                    (unsigned long long)zero_run_));
      return;
    }
    start(time_ps, uint64_t(start_offset_));
  } else if (pair_ == 0) {
    line_start(time_ps);
  }

  // Running: compare with the timing of the loaded settings
  mdp::PortPair want = timing_->at(field_, line_, pair_);
  std::string why;
  bool ok = compare(out, want, why);
  if (trace_left_ > 0) {
    --trace_left_;
    uint32_t levels = uint32_t(out.hsync) | uint32_t(out.vsync) << 1 | uint32_t(out.de) << 2 | uint32_t(out.field) << 3 |
                      uint32_t(want.hsync) << 4 | uint32_t(want.vsync) << 5 | uint32_t(want.de) << 6 |
                      uint32_t(want.field) << 7;
    if (levels != trace_last_) {
      log().info("port %d trace: field %d line %d pair %d: seen h%d v%d d%d f%d, expected h%d v%d d%d f%d", port_,
                 field_, line_, pair_, out.hsync, out.vsync, out.de, out.field, want.hsync, want.vsync, want.de,
                 want.field);
      trace_last_ = levels;
    }
  }
  if (branch_.active) {
    std::string branch_why;
    mdp::PortPair kept = branch_.timing->at(branch_.field, branch_.line, branch_.pair);
    bool branch_ok = compare(out, kept, branch_why);
    if (!ok && branch_ok) {
      // The load did not happen: continue on the kept settings
      log().info("port %d: the settings load was cut by the core reset, old timing kept", port_);
      cfg_ = branch_.cfg;
      timing_ = std::move(branch_.timing);
      field_ = branch_.field;
      line_ = branch_.line;
      pair_ = branch_.pair;
      branch_.active = false;
      want = kept;
      ok = true;
    } else if (!branch_ok || ++branch_.pair >= branch_.timing->pairs_per_line()) {
      if (branch_ok) log().info("port %d: optional settings load not told apart within a line", port_);
      branch_.active = false;
    }
  }
  if (!ok) mismatch(why);
  if (want.active) {
    if (want.x == 0 && want.y == 0) {
      capturing_ = true;
      capture_parity_ = field_;
      capture_ = mdp::Frame(cfg_.hact, cfg_.vact);
    }
    if (capturing_ && want.x >= 0 && want.y >= 0 && want.x + 1 < capture_.width + 1) {
      capture_.at(want.x, want.y) = out.data[0] & kPixelMask;
      if (want.x + 1 < capture_.width) capture_.at(want.x + 1, want.y) = out.data[1] & kPixelMask;
      if (want.y == cfg_.vact - 1 && want.x + 2 >= cfg_.hact) {
        capturing_ = false;
        ++frames_;
        listener_.sink_frame(port_, capture_parity_, capture_, cfg_);
      }
    }
  }
  advance(time_ps);
}

int64_t FrameSink::pairs_to_commit_event() const {
  if (!running()) return -1;
  int64_t pairs = timing_->pairs_per_line();
  int64_t lines = timing_->frame_lines();
  int64_t line = frame_line();
  int64_t commit = cfg_.commit_line;
  if (load_pending_) {
    if (!load_cfg_.enable) return -1;
    mdp::PortTiming next(load_cfg_);
    int64_t rest = pairs - pair_;
    int64_t next_lines = next.frame_lines();
    int64_t next_commit = load_cfg_.commit_line;
    return rest + (next_lines - (next_commit + 1) + next_commit) * next.pairs_per_line();
  }
  if (line < commit) return (commit - line) * pairs - pair_;
  if (line == commit && pair_ == 0) return 0;
  return (lines - line + commit) * pairs - pair_;
}

}  // namespace tb
