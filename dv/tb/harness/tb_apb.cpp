// APB4 driver

#include "tb_apb.h"

#include "tb_log.h"

namespace tb {

void ApbDriver::pre_edge(const CoreOut& out, uint64_t cycle) {
  completed_ = false;
  if (state_ != State::kAccess) return;
  if (out.pready) {
    completed_ = true;
    result_.rdata = out.prdata;
    result_.slverr = out.pslverr;
    result_.waits = waits_;
    result_.cycle = cycle;
    return;
  }
  ++waits_;
  if (waits_ == wait_bound) {
    log().error("APB %s of 0x%04x: PREADY low for %d access cycles", current_.write ? "write" : "read",
                current_.addr, waits_);
  }
}

void ApbDriver::post_edge(CoreIn& in, uint64_t cycle) {
  // Report the completed access
  if (completed_) {
    completed_ = false;
    state_ = State::kIdle;
    ApbOp op = std::move(current_);
    if (op.done) op.done(op, result_);
  }

  // Setup phase done, enter access
  if (state_ == State::kSetup) {
    state_ = State::kAccess;
    in.penable = true;
    return;
  }
  if (state_ == State::kAccess) return;

  // Start the next access if its time has come
  in.psel = false;
  in.penable = false;
  if (queue_.empty()) return;
  const ApbOp& next = queue_.front();
  if (next.not_before > cycle + 1) return;
  if (next.guarded && may_start && !may_start(next, cycle + 2)) return;
  current_ = std::move(queue_.front());
  queue_.pop_front();
  state_ = State::kSetup;
  waits_ = 0;
  in.psel = true;
  in.penable = false;
  in.pwrite = current_.write;
  in.paddr = current_.addr;
  in.pwdata = current_.write ? current_.data : 0;
  in.pstrb = current_.write ? current_.strb : 0;
  in.pprot = 0;
}

void ApbDriver::abandon(CoreIn& in) {
  completed_ = false;
  if (state_ != State::kIdle) {
    log().info("APB %s of 0x%04x abandoned by the core reset", current_.write ? "write" : "read", current_.addr);
  }
  state_ = State::kIdle;
  in.psel = false;
  in.penable = false;
}

}  // namespace tb
