// Video port frame sink

#ifndef TB_SINK_H
#define TB_SINK_H

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "mdp_model.h"
#include "tb_pins.h"

namespace tb {

class SinkListener {
 public:
  virtual ~SinkListener() = default;
  // Commit-line event (parity 0) or field-1 start (parity 1) at pair 0 of its line
  virtual void sink_event(int port, bool commit_line, int parity, uint64_t time_ps) = 0;
  // A field or progressive frame whose active area was captured whole
  virtual void sink_frame(int port, int parity, const mdp::Frame& frame, const mdp::PortCfg& cfg) = 0;
  // Start of every line of a running port
  virtual void sink_line(int port, int frame_line, uint64_t time_ps) = 0;
  // The port started timing or went idle
  virtual void sink_state(int port, bool running, uint64_t time_ps) = 0;
};

class FrameSink {
 public:
  FrameSink(int port, SinkListener& listener);

  // Every rising edge of the port clock, after the outputs changed
  void on_pair(const PortOut& out, uint64_t time_ps);

  // The port reset starts; the outputs must go idle within grace pairs
  void reset_asserted(int grace = 3);
  // An idle port may receive these enabled settings from now on
  void expect_start(const mdp::PortCfg& cfg);
  // Stop expecting a start
  void cancel_start() { start_armed_ = false; }
  // Settings committed at the current commit line, loaded at its end
  void load_at_line_end(const mdp::PortCfg& cfg);
  // A pending load may not happen: both timings are followed until one fails
  void make_load_optional() { load_optional_ = load_pending_; }

  bool running() const { return state_ == State::kRunning; }
  bool idle() const { return state_ == State::kIdle; }
  const mdp::PortCfg& cfg() const { return cfg_; }
  int frame_line() const;
  int pair() const { return pair_; }
  bool in_active_line() const;
  // Port pairs until the next commit-line event, or -1
  int64_t pairs_to_commit_event() const;
  uint64_t pairs_seen() const { return pairs_seen_; }
  uint64_t frames_captured() const { return frames_; }
  uint64_t timing_errors() const { return timing_errors_; }
  // Stop checking after a loss of lock
  bool lost() const { return lost_; }
  // Log every change of the port's levels for this many pairs after each settings load
  void set_trace(uint64_t pairs) { trace_length_ = pairs; }
  std::string position() const;

 private:
  enum class State { kIdle, kRunning };
  struct Expect {
    bool hsync, vsync, de, field;
  };
  void start(uint64_t time_ps, uint64_t zero_pairs);
  bool compare(const PortOut& out, const mdp::PortPair& want, std::string& why) const;
  void advance(uint64_t time_ps);
  void line_start(uint64_t time_ps);
  void mismatch(const std::string& why);
  static int64_t first_nonzero_pair(const mdp::PortCfg& cfg);

  int port_;
  SinkListener& listener_;
  State state_ = State::kIdle;
  mdp::PortCfg cfg_;
  std::unique_ptr<mdp::PortTiming> timing_;
  int field_ = 0;
  int line_ = 0;
  int pair_ = 0;
  bool load_pending_ = false;
  bool load_optional_ = false;
  mdp::PortCfg load_cfg_;

  // The timing kept when an optional load did not happen, followed for one line
  struct Branch {
    bool active = false;
    mdp::PortCfg cfg;
    std::unique_ptr<mdp::PortTiming> timing;
    int field = 0;
    int line = 0;
    int pair = 0;
  } branch_;

  // Start of an idle port
  bool start_armed_ = false;
  mdp::PortCfg start_cfg_;
  int64_t start_offset_ = 0;  // pairs from the commit line's pair 0 to the first non-idle pair
  uint64_t zero_run_ = 0;
  std::vector<uint64_t> recent_times_;

  // Reset grace
  int grace_ = 0;

  // Capture
  bool capturing_ = false;
  int capture_parity_ = 0;
  mdp::Frame capture_;

  uint64_t trace_length_ = 0;
  uint64_t trace_left_ = 0;
  uint32_t trace_last_ = ~0u;

  uint64_t pairs_seen_ = 0;
  uint64_t frames_ = 0;
  uint64_t timing_errors_ = 0;
  bool lost_ = false;
};

}  // namespace tb

#endif
