// APB4 driver

#ifndef TB_APB_H
#define TB_APB_H

#include <cstdint>
#include <deque>
#include <functional>
#include <string>

#include "tb_pins.h"

namespace tb {

struct ApbResult {
  uint32_t rdata = 0;
  bool slverr = false;
  int waits = 0;       // access cycles with PREADY low
  uint64_t cycle = 0;  // core cycle of the completing edge
};

struct ApbOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint32_t strb = 0xF;
  uint64_t not_before = 0;  // earliest core cycle of the setup phase
  bool guarded = true;      // may be held back by the driver's guard
  std::function<void(const ApbOp&, const ApbResult&)> done;
};

class ApbDriver {
 public:
  // Called before a setup phase with the cycle at which the access would
  // complete without wait states; false holds the access back
  std::function<bool(const ApbOp&, uint64_t)> may_start;
  int wait_bound = 2200;

  void push(ApbOp op) { queue_.push_back(std::move(op)); }
  bool idle() const { return queue_.empty() && state_ == State::kIdle; }
  size_t pending() const { return queue_.size() + (state_ == State::kIdle ? 0 : 1); }

  // Before the rising edge of cycle: note a completing access
  void pre_edge(const CoreOut& out, uint64_t cycle);
  // After the rising edge of cycle: report a completion and drive the next phase
  void post_edge(CoreIn& in, uint64_t cycle);
  // Core reset: the access in progress is dropped, queued ones stay
  void abandon(CoreIn& in);

 private:
  enum class State { kIdle, kSetup, kAccess };
  State state_ = State::kIdle;
  ApbOp current_;
  int waits_ = 0;
  bool completed_ = false;
  ApbResult result_;
  std::deque<ApbOp> queue_;
};

}  // namespace tb

#endif
