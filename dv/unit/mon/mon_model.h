// Monitor reference model

#ifndef MON_MODEL_H
#define MON_MODEL_H

#include <algorithm>
#include <array>
#include <cstdint>

namespace mon_model {

// Port settings that the monitor and the port timing use
struct Settings {
  bool enable = false, interlaced = false;
  bool hsync_pol = false, vsync_pol = false, de_pol = true;
  uint32_t hact = 0, htotal = 0, hsync_start = 0, hsync_end = 0;
  uint32_t vact = 0, vtotal0 = 0, vtotal1 = 0, vsync_start = 0, vsync_end = 0;
  uint32_t commit_line = 0, underflow_color = 0;
  bool crc_en = false, check_en = false, freeze_en = false;
  uint32_t freeze_frames = 0;
  uint32_t x0 = 0, x1 = 0, y0 = 0, y1 = 0;
  uint32_t expect = 0;
};

// CRC-32 of IEEE 802.3, one byte at a time
class Crc {
 public:
  Crc() {
    for (uint32_t n = 0; n < 256; n++) {
      uint32_t value = n;
      for (int bit = 0; bit < 8; bit++) value = (value & 1) ? (value >> 1) ^ 0xEDB88320u : value >> 1;
      table_[n] = value;
    }
  }

  // Add one pixel as four bytes, least significant first
  uint32_t pixel(uint32_t state, uint32_t value) const {
    value &= 0x3FFFFFFFu;
    for (int byte = 0; byte < 4; byte++) state = table_[(state ^ (value >> (8 * byte))) & 0xFF] ^ (state >> 8);
    return state;
  }

  static constexpr uint32_t kStart = 0xFFFFFFFFu;
  static uint32_t finish(uint32_t state) { return ~state; }

 private:
  std::array<uint32_t, 256> table_{};
};

inline bool in_region(const Settings& s, uint32_t x, uint32_t y) {
  return s.x0 <= x && x < s.x1 && s.y0 <= y && y < s.y1;
}

// One pair as the monitor's inputs show it
struct Pair {
  bool running = false, pulse = false, active = false, field = false;
  uint32_t line = 0, pair = 0;
  uint32_t data[2] = {0, 0};
  Settings cfg;
};

struct Result {
  uint32_t crc = 0;
  bool mismatch = false, frozen = false;
  int parity = 0, run = 0;
};

// Port side of the monitor: frames, CRC, check and freeze run
class Monitor {
 public:
  static constexpr int kRunMax = 255;

  // Take one pair; returns true with a result at a frame's last active pair
  bool take(const Pair& p, Result& out) {
    if (!p.running) {
      if (open_) cut();
      return false;
    }
    if (p.pulse) {
      if (open_) cut();
      frame_ = p.cfg;
      parity_ = (frame_.interlaced && p.field) ? 1 : 0;
      state_ = Crc::kStart;
      open_ = frame_.crc_en;
      // A frame without CRC_EN gives no result
      if (!frame_.crc_en) clear();
    }
    if (!open_ || !p.active) return false;

    // Region pixels of the pair
    for (int k = 0; k < 2; k++) {
      uint32_t x = 2 * p.pair + k;
      if (in_region(frame_, x, p.line)) state_ = crc_.pixel(state_, p.data[k]);
    }
    if (p.line + 1 != frame_.vact || p.pair + 1 != frame_.hact / 2) return false;
    open_ = false;
    out = result(Crc::finish(state_));
    return true;
  }

  // Port reset: the open frame gives no result and the run is cleared
  void reset() {
    open_ = false;
    clear();
  }

  int run() const { return run_; }
  bool open() const { return open_; }
  uint64_t cuts() const { return cuts_; }

 private:
  void cut() {
    open_ = false;
    cuts_++;
    clear();
  }

  void clear() {
    have_[0] = have_[1] = false;
    run_ = 0;
    raised_ = false;
  }

  Result result(uint32_t crc) {
    Result r;
    r.crc = crc;
    r.parity = parity_;
    bool repeated = have_[parity_] && last_[parity_] == crc;
    run_ = repeated ? std::min(run_ + 1, kRunMax) : 0;
    if (!repeated) raised_ = false;
    r.run = run_;
    r.frozen = frame_.freeze_en && frame_.freeze_frames != 0 && run_ >= int(frame_.freeze_frames) && !raised_;
    if (r.frozen) raised_ = true;
    r.mismatch = frame_.check_en && crc != frame_.expect;
    have_[parity_] = true;
    last_[parity_] = crc;
    return r;
  }

  Crc crc_;
  Settings frame_;
  bool open_ = false;
  int parity_ = 0;
  uint32_t state_ = Crc::kStart;
  bool have_[2] = {false, false};
  uint32_t last_[2] = {0, 0};
  int run_ = 0;
  bool raised_ = false;
  uint64_t cuts_ = 0;
};

}  // namespace mon_model

#endif
