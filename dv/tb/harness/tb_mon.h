// Monitor results and CRC_RESULT reads

#ifndef TB_MON_H
#define TB_MON_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "mdp_model.h"
#include "tb_pins.h"

namespace tb {

// Table-driven CRC-32 of IEEE 802.3, kept apart from the model's bitwise one
uint32_t crc32_bytes(const uint8_t* bytes, size_t count, uint32_t crc = 0xFFFFFFFFu);
uint32_t crc32_pixels(const mdp::Frame& frame, int x0, int x1, int y0, int y1);

// One value that CRC_RESULTk takes: a result, or 0 at a core reset
struct MonEntry {
  uint32_t value = 0;
  bool reset = false;
  uint64_t earliest = 0;  // core cycles in which the register may change to it
  uint64_t latest = 0;
  bool may_be_lost = false;
  bool confirmed = false;  // a read could return only this value, and did
  int parity = 0;
  mdp::MonitorResult result;
  uint64_t frame = 0;  // frames displayed whole by the port before this one
};

class MonTracker {
 public:
  // A frame or field displayed whole; returns the model's result
  const MonEntry* frame(int port, int parity, const mdp::Frame& frame, const mdp::PortCfg& cfg, uint64_t cycle,
                        uint64_t latest);
  void port_reset(int port, uint64_t cycle);
  void core_reset(uint64_t cycle);
  void core_release(uint64_t cycle);

  // A read of CRC_RESULTk completing in a cycle: true when the value is one
  // the register can hold, strict when it could hold only one
  bool check_read(int port, uint32_t value, uint64_t cycle, std::string* expected, bool* strict);

  const std::vector<MonEntry>& entries(int port) const { return entries_[port]; }
  std::vector<const MonEntry*> results(int port) const;
  // Results that no reset can have lost and no strict read confirmed
  int unconfirmed(int port) const;
  uint64_t strict_reads(int port) const { return strict_reads_[port]; }
  uint64_t loose_reads(int port) const { return loose_reads_[port]; }
  uint64_t frames(int port) const { return frames_[port]; }
  uint64_t mismatches(int port) const { return mismatches_[port]; }
  uint64_t frozen(int port) const { return frozen_[port]; }
  int run(int port) const { return state_[port].run(); }

  // Core cycles of recovery after a core reset in which results may be lost
  uint64_t recovery = 160;

 private:
  std::array<mdp::MonitorState, kPorts> state_;
  std::array<std::vector<MonEntry>, kPorts> entries_;
  std::array<uint64_t, kPorts> frames_{};
  std::array<uint64_t, kPorts> strict_reads_{};
  std::array<uint64_t, kPorts> loose_reads_{};
  std::array<uint64_t, kPorts> mismatches_{};
  std::array<uint64_t, kPorts> frozen_{};
  bool core_in_reset_ = false;
  uint64_t core_release_ = 0;
};

}  // namespace tb

#endif
