// Monitor results and CRC_RESULT reads

#include "tb_mon.h"

#include <algorithm>

#include "tb_log.h"

namespace tb {

namespace {

struct CrcTable {
  std::array<uint32_t, 256> entry{};
  CrcTable() {
    for (uint32_t n = 0; n < 256; ++n) {
      uint32_t value = n;
      for (int bit = 0; bit < 8; ++bit) value = (value & 1u) ? (value >> 1) ^ 0xEDB88320u : value >> 1;
      entry[n] = value;
    }
  }
};

const CrcTable& crc_table() {
  static const CrcTable table;
  return table;
}

}  // namespace

uint32_t crc32_bytes(const uint8_t* bytes, size_t count, uint32_t crc) {
  const CrcTable& table = crc_table();
  for (size_t i = 0; i < count; ++i) crc = table.entry[(crc ^ bytes[i]) & 0xFFu] ^ (crc >> 8);
  return crc;
}

uint32_t crc32_pixels(const mdp::Frame& frame, int x0, int x1, int y0, int y1) {
  x1 = std::min(x1, frame.width);
  y1 = std::min(y1, frame.height);
  uint32_t crc = 0xFFFFFFFFu;
  for (int y = y0; y < y1; ++y) {
    for (int x = x0; x < x1; ++x) {
      uint32_t value = frame.at(x, y) & 0x3FFFFFFFu;
      uint8_t bytes[4] = {uint8_t(value), uint8_t(value >> 8), uint8_t(value >> 16), uint8_t(value >> 24)};
      crc = crc32_bytes(bytes, 4, crc);
    }
  }
  return ~crc;
}

const MonEntry* MonTracker::frame(int port, int parity, const mdp::Frame& frame, const mdp::PortCfg& cfg,
                                  uint64_t cycle, uint64_t latest) {
  ++frames_[port];
  mdp::MonitorResult result = state_[port].frame(frame, cfg, parity);
  if (!result.valid) return nullptr;

  // The model's CRC against the independent one
  uint32_t own = crc32_pixels(frame, cfg.crc_x0, cfg.crc_x1, cfg.crc_y0, cfg.crc_y1);
  if (own != result.crc)
    log().error("port %d: the model's CRC 0x%08x differs from the harness's 0x%08x", port, result.crc, own);

  MonEntry entry;
  entry.value = result.crc;
  entry.earliest = cycle > 2 ? cycle - 2 : 0;
  entry.latest = latest;
  entry.may_be_lost = core_in_reset_ || entry.earliest < core_release_ + recovery;
  entry.parity = parity;
  entry.result = result;
  entry.frame = frames_[port];
  entries_[port].push_back(entry);
  if (result.mismatch) ++mismatches_[port];
  if (result.frozen) ++frozen_[port];
  log().info("port %d monitor: result 0x%08x%s, run %d%s%s%s", port, result.crc, parity ? " (field 1)" : "", result.run,
             result.mismatch ? ", mismatch" : "", result.frozen ? ", frozen" : "",
             entry.may_be_lost ? ", may be lost to a core reset" : "");
  return &entries_[port].back();
}

void MonTracker::port_reset(int port, uint64_t cycle) {
  state_[port].clear();
  for (auto& entry : entries_[port]) {
    if (!entry.reset && entry.latest >= cycle) entry.may_be_lost = true;
  }
}

void MonTracker::core_reset(uint64_t cycle) {
  core_in_reset_ = true;
  for (int port = 0; port < kPorts; ++port) {
    for (auto& entry : entries_[port]) {
      if (!entry.reset && entry.latest >= cycle) entry.may_be_lost = true;
    }
    MonEntry zero;
    zero.reset = true;
    zero.earliest = cycle;
    zero.latest = cycle;
    entries_[port].push_back(zero);
  }
}

void MonTracker::core_release(uint64_t cycle) {
  core_in_reset_ = false;
  core_release_ = cycle;
}

std::vector<const MonEntry*> MonTracker::results(int port) const {
  std::vector<const MonEntry*> list;
  for (const auto& entry : entries_[port]) {
    if (!entry.reset) list.push_back(&entry);
  }
  return list;
}

bool MonTracker::check_read(int port, uint32_t value, uint64_t cycle, std::string* expected, bool* strict) {
  // Values from the newest certainly written one on, and any that may have been written
  std::vector<uint32_t> values;
  MonEntry* newest_certain = nullptr;
  auto& list = entries_[port];
  for (auto it = list.rbegin(); it != list.rend(); ++it) {
    if (it->earliest > cycle) continue;
    if (std::find(values.begin(), values.end(), it->value) == values.end()) values.push_back(it->value);
    if (!it->may_be_lost && it->latest < cycle) {
      newest_certain = &*it;
      break;
    }
  }
  if (!newest_certain && std::find(values.begin(), values.end(), 0u) == values.end()) values.push_back(0);
  *strict = values.size() == 1;
  expected->clear();
  for (uint32_t v : values) *expected += strf("%s0x%08x", expected->empty() ? "" : " or ", v);
  bool ok = std::find(values.begin(), values.end(), value) != values.end();
  (*strict ? strict_reads_ : loose_reads_)[port]++;
  if (ok && *strict && newest_certain) newest_certain->confirmed = true;
  return ok;
}

int MonTracker::unconfirmed(int port) const {
  int count = 0;
  for (const auto& entry : entries_[port]) {
    if (!entry.reset && !entry.may_be_lost && !entry.confirmed) ++count;
  }
  return count;
}

}  // namespace tb
