// AXI4 memory model

#ifndef TB_AXI_H
#define TB_AXI_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <unordered_map>
#include <vector>

#include "mdp_model.h"
#include "tb_pins.h"
#include "tb_rng.h"

namespace tb {

// Byte memory with a pseudo-random default for bytes never written
class SparseMemory : public mdp::Memory {
 public:
  explicit SparseMemory(uint64_t seed = 1) : seed_(seed) {}
  void set_seed(uint64_t seed) { seed_ = seed; }
  uint8_t read8(uint32_t addr) const override;
  void write8(uint32_t addr, uint8_t value);
  void write32(uint32_t addr, uint32_t value);
  void fill_random(uint32_t addr, uint32_t bytes, Rng& rng);
  uint8_t background(uint32_t addr) const;

 private:
  static constexpr uint32_t kPageBits = 12;
  uint64_t seed_;
  std::unordered_map<uint32_t, std::unique_ptr<uint8_t[]>> pages_;
};

enum class Fault { kNone, kSlverr, kDecerr, kEarlyLast, kLateLast, kStray, kOtherId };
const char* fault_name(Fault fault);

struct FaultPlan {
  Fault kind = Fault::kNone;
  int beat = 0;   // beat with the error response, or carrying the early RLAST
  int extra = 0;  // beats after the expected last one, late RLAST
  uint32_t rid = 4;  // RID carried by the beat, other ID
};

struct ReadBurst {
  uint32_t id = 0;
  uint32_t addr = 0;
  int beats = 0;  // ARLEN + 1
  uint32_t qos = 0;
  uint64_t accept_ps = 0;
  uint64_t ready_ps = 0;
  uint64_t accept_cycle = 0;
  int sent = 0;
  FaultPlan fault;
  uint64_t tag = 0;
  int beats_to_send() const;
  int last_beat() const { return beats_to_send() - 1; }
};

struct AxiConfig {
  double latency_min_ns = 100.0;
  double latency_max_ns = 300.0;
  std::array<double, 8> extra_latency_ns{};  // added for bursts of one ID
  double bandwidth_gbps = 0.0;  // 0: one beat per core cycle
  double stall_ns = 0.0;        // periodic stall, time based
  double stall_period_ns = 0.0;
  double stall_phase_ns = 0.0;
  double arready_probability = 1.0;
  double rgap_probability = 0.0;  // random cycles without a new R beat
  bool interleave = true;         // beat-by-beat interleaving of IDs
  int max_outstanding = 1024;     // bursts the memory accepts before holding ARREADY low
  double write_latency_ns = 200.0;      // AW or last W beat to B, at least
  double write_latency_max_ns = 0.0;    // above write_latency_ns: uniform between the two
  double write_bandwidth_gbps = 0.0;    // own cap of W beats, 0: one beat per core cycle
  bool shared_bandwidth = false;        // W beats take their time from the read cap instead
  double awready_probability = 1.0;
  double wready_probability = 1.0;
  bool stall_writes = true;             // stalls hold AWREADY, WREADY and B too
};

struct WriteBurst {
  uint32_t id = 0;
  uint32_t addr = 0;
  int beats = 0;
  int received = 0;
  bool bad = false;
  uint32_t qos = 0;
  uint32_t bresp = 0;          // response the memory will give
  uint64_t valid_cycle = 0;    // cycle in which AWVALID rose for it
  uint64_t accept_cycle = 0;
  uint64_t index = 0;          // AW count at acceptance
  uint64_t tag = 0;            // the bench's
  bool early_b = false;        // answered before its last W beat
};

class AxiMemory {
 public:
  explicit AxiMemory(Rng& rng) : rng_(rng) {}

  AxiConfig cfg;
  SparseMemory mem;

  // On every accepted AR (after the protocol checks); returns the bench's tag
  std::function<uint64_t(const ReadBurst&)> on_ar;
  // The fault of a burst, chosen when its AR is accepted
  std::function<FaultPlan(const ReadBurst&)> choose_fault;
  // A burst retired by RLAST (ok when it carried no fault)
  std::function<void(const ReadBurst&, bool)> on_burst_done;
  // A faulty beat taken by the design; burst is null for a stray beat
  std::function<void(const ReadBurst*, Fault, uint32_t id, uint64_t cycle)> on_fault;
  // Every completed write burst, bytes with their strobes applied
  std::function<void(const WriteBurst&)> on_write;
  // Every accepted AW (after the protocol checks); may set bresp and tag
  std::function<void(WriteBurst&)> on_aw;
  // Every accepted W beat, before memory is written; beat counts from 0
  std::function<void(const WriteBurst&, int beat, const BeatData& data, uint32_t strobes, uint64_t cycle)> on_w;
  // Every B response taken by the design
  std::function<void(const WriteBurst&, uint64_t cycle)> on_b;

  void pre_edge(const CoreOut& out, uint64_t now_ps, uint64_t cycle);
  void post_edge(CoreIn& in, uint64_t now_ps, uint64_t cycle);
  void reset(CoreIn& in);
  // Outputs idle while the core reset is applied; requested stray beats stay
  void hold_idle(CoreIn& in);
  // A stall of R beats and AR acceptance, starting now
  void stall(uint64_t now_ps, uint64_t duration_ps);
  bool stalled(uint64_t now_ps) const;
  // ARREADY low from now on, while R beats flow
  void hold_arready(uint64_t now_ps, uint64_t duration_ps) {
    arready_hold_until_ps_ = std::max(arready_hold_until_ps_, now_ps + duration_ps);
  }
  // A stall of the write channels only (AWREADY, WREADY and B), starting now
  void stall_writes(uint64_t now_ps, uint64_t duration_ps) {
    write_stall_until_ps_ = std::max(write_stall_until_ps_, now_ps + duration_ps);
  }
  // A beat with this ID once no burst of it is outstanding
  void request_stray(uint32_t id) { stray_requests_.push_back(id); }

  int in_flight() const { return in_flight_; }
  // R beats still owed, and whether an ID has a burst in flight
  uint64_t beats_owed() const {
    uint64_t beats = 0;
    for (const auto& queue : queues_) {
      for (const auto& burst : queue) beats += uint64_t(burst.beats_to_send() - burst.sent);
    }
    return beats;
  }
  bool id_in_flight(uint32_t id) const { return id < 8 && !queues_[id].empty(); }
  // Cycle of the latest R handshake whose beat carried this RID
  uint64_t last_beat_cycle(uint32_t rid) const { return last_beat_cycle_[rid & 7]; }
  // Cycle of the latest AR handshake with this ARID
  uint64_t last_ar_cycle(uint32_t arid) const { return last_ar_cycle_[arid & 7]; }
  bool quiet() const { return in_flight_ == 0 && !presented_ && stray_requests_.empty(); }
  uint64_t beats_delivered() const { return beats_delivered_; }
  uint64_t ars_accepted() const { return ars_accepted_; }
  int max_in_flight() const { return max_in_flight_; }
  uint64_t write_beats() const { return write_beats_; }
  uint64_t aw_count() const { return aw_count_; }
  uint64_t b_count() const { return b_count_; }
  int writes_outstanding() const { return int(aw_queue_.size() + b_queue_.size()); }
  int max_writes_outstanding() const { return max_writes_; }
  bool writes_quiet() const { return aw_queue_.empty() && b_queue_.empty(); }
  bool mid_write_burst() const { return !aw_queue_.empty() && aw_queue_.front().received > 0; }
  // A read burst of more than one beat has returned some of its beats, not all
  bool mid_read_burst() const {
    for (const auto& queue : queues_) {
      for (const auto& burst : queue) {
        if (burst.sent > 0 && burst.sent < burst.beats_to_send()) return true;
      }
    }
    return false;
  }
  // A B response with no write outstanding, as soon as the channel is free
  void request_stray_b() { stray_b_ = true; }
  // An OKAY B response for the oldest write past its AW but not its last W
  // beat, once no write waits for its B; WREADY is low while it is presented
  void request_early_b() { early_b_ = true; }

 private:
  bool pick_beat(uint64_t now_ps, CoreIn& in);
  void check_ar(const CoreOut& out);
  void check_aw(const CoreOut& out);
  void check_held(const CoreOut& out);

  Rng& rng_;
  std::vector<std::deque<ReadBurst>> queues_ = std::vector<std::deque<ReadBurst>>(8);
  int in_flight_ = 0;
  int max_in_flight_ = 0;
  uint64_t stall_until_ps_ = 0;
  uint64_t arready_hold_until_ps_ = 0;
  uint64_t next_beat_ps_ = 0;
  std::array<uint64_t, 8> last_beat_cycle_{};
  std::array<uint64_t, 8> last_ar_cycle_{};
  int current_id_ = -1;  // burst being returned when not interleaving
  std::deque<uint32_t> stray_requests_;

  // Beat on the R channel
  bool presented_ = false;
  bool presented_stray_ = false;
  uint32_t presented_id_ = 0;
  bool r_taken_ = false;
  bool ar_taken_ = false;

  // Write channels
  std::deque<WriteBurst> aw_queue_;
  std::deque<std::pair<uint64_t, WriteBurst>> b_queue_;
  bool aw_taken_ = false;
  bool w_taken_ = false;
  bool b_taken_ = false;
  CoreOut sampled_;
  // AW and W held since an earlier cycle, for the stability checks
  bool aw_held_ = false;
  bool w_held_ = false;
  CoreOut held_;
  uint64_t aw_valid_cycle_ = 0;
  bool aw_was_valid_ = false;
  uint64_t next_w_ps_ = 0;
  uint64_t write_stall_until_ps_ = 0;
  bool stray_b_ = false;
  bool b_stray_presented_ = false;
  bool early_b_ = false;
  bool b_early_presented_ = false;
  uint64_t b_count_ = 0;
  int max_writes_ = 0;

  uint64_t beats_delivered_ = 0;
  uint64_t ars_accepted_ = 0;
  uint64_t write_beats_ = 0;
  uint64_t aw_count_ = 0;
  CoreIn drive_;
};

}  // namespace tb

#endif
