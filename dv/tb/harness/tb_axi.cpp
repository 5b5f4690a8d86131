// AXI4 memory model

#include "tb_axi.h"

#include "tb_log.h"

namespace tb {

namespace {

constexpr uint32_t kMaxReads = 128;
constexpr int kMaxWrites = 64;
constexpr uint32_t kBurstBytes = 128;
constexpr uint32_t kBeatBytes = 32;

uint64_t mix(uint64_t value) {
  value ^= value >> 33;
  value *= 0xff51afd7ed558ccdULL;
  value ^= value >> 33;
  value *= 0xc4ceb9fe1a85ec53ULL;
  value ^= value >> 33;
  return value;
}

}  // namespace

// Sparse memory

uint8_t SparseMemory::background(uint32_t addr) const { return uint8_t(mix(seed_ * 0x9E3779B97F4A7C15ULL + addr)); }

uint8_t SparseMemory::read8(uint32_t addr) const {
  auto page = pages_.find(addr >> kPageBits);
  if (page == pages_.end()) return background(addr);
  return page->second[addr & ((1u << kPageBits) - 1)];
}

void SparseMemory::write8(uint32_t addr, uint8_t value) {
  auto& page = pages_[addr >> kPageBits];
  if (!page) {
    page.reset(new uint8_t[1u << kPageBits]);
    uint32_t first = addr & ~((1u << kPageBits) - 1);
    for (uint32_t i = 0; i < (1u << kPageBits); ++i) page[i] = background(first + i);
  }
  page[addr & ((1u << kPageBits) - 1)] = value;
}

void SparseMemory::write32(uint32_t addr, uint32_t value) {
  for (int i = 0; i < 4; ++i) write8(addr + uint32_t(i), uint8_t(value >> (8 * i)));
}

void SparseMemory::fill_random(uint32_t addr, uint32_t bytes, Rng& rng) {
  for (uint32_t i = 0; i < bytes; ++i) write8(addr + i, uint8_t(rng.next()));
}

const char* fault_name(Fault fault) {
  switch (fault) {
    case Fault::kNone: return "none";
    case Fault::kSlverr: return "SLVERR";
    case Fault::kDecerr: return "DECERR";
    case Fault::kEarlyLast: return "early RLAST";
    case Fault::kLateLast: return "late RLAST";
    case Fault::kStray: return "stray RID";
    case Fault::kOtherId: return "beat with another RID";
  }
  return "?";
}

int ReadBurst::beats_to_send() const {
  if (fault.kind == Fault::kEarlyLast) return fault.beat + 1;
  if (fault.kind == Fault::kLateLast) return beats + fault.extra;
  return beats;
}

// Read channels

void AxiMemory::check_ar(const CoreOut& out) {
  uint32_t beats = out.arlen + 1;
  if (out.arsize != 5) log().error("AR 0x%08x: ARSIZE %u, expected 5", out.araddr, out.arsize);
  if (out.arburst != 1) log().error("AR 0x%08x: ARBURST %u, expected INCR", out.araddr, out.arburst);
  if (out.arlen > 3) log().error("AR 0x%08x: ARLEN %u, more than 4 beats", out.araddr, out.arlen);
  if (out.araddr % kBeatBytes) log().error("AR 0x%08x: address not a multiple of 32", out.araddr);
  if ((out.araddr % kBurstBytes) + beats * kBeatBytes > kBurstBytes)
    log().error("AR 0x%08x, %u beats: crosses a 128-byte boundary", out.araddr, beats);
  if (out.arlock != 0 || out.arcache != 3 || out.arprot != 0)
    log().error("AR 0x%08x: ARLOCK %u ARCACHE %u ARPROT %u, expected 0, 3, 0", out.araddr, out.arlock, out.arcache,
                out.arprot);
  if (out.arid > 3) log().error("AR 0x%08x: ARID %u names no layer", out.araddr, out.arid);
  if (uint32_t(in_flight_) >= kMaxReads) log().error("AR 0x%08x: more than 128 bursts in flight", out.araddr);
}

void AxiMemory::check_aw(const CoreOut& out) {
  uint32_t beats = out.awlen + 1;
  if (out.awid != 4) log().error("AW 0x%08x: AWID %u, expected 4", out.awaddr, out.awid);
  if (out.awsize != 5) log().error("AW 0x%08x: AWSIZE %u, expected 5", out.awaddr, out.awsize);
  if (out.awburst != 1) log().error("AW 0x%08x: AWBURST %u, expected INCR", out.awaddr, out.awburst);
  if (out.awlen > 3) log().error("AW 0x%08x: AWLEN %u, more than 4 beats", out.awaddr, out.awlen);
  if (out.awaddr % kBeatBytes) log().error("AW 0x%08x: address not a multiple of 32", out.awaddr);
  if ((out.awaddr % kBurstBytes) + beats * kBeatBytes > kBurstBytes)
    log().error("AW 0x%08x, %u beats: crosses a 128-byte boundary", out.awaddr, beats);
  if (out.awlock != 0 || out.awcache != 3 || out.awprot != 0)
    log().error("AW 0x%08x: AWLOCK %u AWCACHE %u AWPROT %u, expected 0, 3, 0", out.awaddr, out.awlock, out.awcache,
                out.awprot);
  if (int(aw_queue_.size() + b_queue_.size()) >= kMaxWrites)
    log().error("AW 0x%08x: more than 64 write bursts outstanding", out.awaddr);
}

// AW and W hold their values until the handshake
void AxiMemory::check_held(const CoreOut& out) {
  if (aw_held_) {
    if (!out.awvalid) {
      log().error("AWVALID fell without a handshake (AW 0x%08x)", held_.awaddr);
    } else if (out.awaddr != held_.awaddr || out.awlen != held_.awlen || out.awid != held_.awid ||
               out.awsize != held_.awsize || out.awburst != held_.awburst || out.awqos != held_.awqos ||
               out.awcache != held_.awcache || out.awprot != held_.awprot || out.awlock != held_.awlock) {
      log().error("AW changed before its handshake: 0x%08x len %u qos %u, then 0x%08x len %u qos %u", held_.awaddr,
                  held_.awlen, held_.awqos, out.awaddr, out.awlen, out.awqos);
    }
  }
  if (w_held_) {
    if (!out.wvalid) {
      log().error("WVALID fell without a handshake");
    } else if (out.wdata != held_.wdata || out.wstrb != held_.wstrb || out.wlast != held_.wlast) {
      log().error("W beat changed before its handshake");
    }
  }
}

void AxiMemory::pre_edge(const CoreOut& out, uint64_t now_ps, uint64_t cycle) {
  sampled_ = out;

  // R beat taken
  r_taken_ = drive_.rvalid && out.rready;
  if (r_taken_) {
    presented_ = false;
    ++beats_delivered_;
    last_beat_cycle_[drive_.rid & 7] = cycle;
    if (presented_stray_) {
      presented_stray_ = false;
      if (on_fault) on_fault(nullptr, Fault::kStray, presented_id_, cycle);
    } else {
      auto& queue = queues_[presented_id_];
      ReadBurst& burst = queue.front();
      int beat = burst.sent++;
      const FaultPlan& fault = burst.fault;
      bool faulty = false;
      if ((fault.kind == Fault::kSlverr || fault.kind == Fault::kDecerr) && beat == fault.beat) faulty = true;
      if (fault.kind == Fault::kEarlyLast && beat == fault.beat) faulty = true;
      if (fault.kind == Fault::kLateLast && beat == burst.beats - 1) faulty = true;
      if (fault.kind == Fault::kOtherId && beat == fault.beat) faulty = true;
      if (faulty && on_fault) on_fault(&burst, fault.kind, burst.id, cycle);
      if (beat == burst.last_beat()) {
        ReadBurst done = burst;
        queue.pop_front();
        --in_flight_;
        if (current_id_ == int(done.id)) current_id_ = -1;
        if (on_burst_done) on_burst_done(done, done.fault.kind == Fault::kNone);
      }
    }
  }

  // AR taken
  ar_taken_ = out.arvalid && drive_.arready;
  if (ar_taken_) {
    check_ar(out);
    ReadBurst burst;
    burst.id = out.arid & 7;
    burst.addr = out.araddr;
    burst.beats = int(out.arlen) + 1;
    burst.qos = out.arqos;
    burst.accept_ps = now_ps;
    burst.accept_cycle = cycle;
    last_ar_cycle_[burst.id] = cycle;
    burst.ready_ps = now_ps + uint64_t((rng_.uniform(cfg.latency_min_ns, cfg.latency_max_ns) +
                                        cfg.extra_latency_ns[burst.id & 7]) * 1000.0);
    if (burst.beats > 4) burst.beats = 4;
    if (on_ar) burst.tag = on_ar(burst);
    if (choose_fault) burst.fault = choose_fault(burst);
    ++ars_accepted_;
    ++in_flight_;
    if (in_flight_ > max_in_flight_) max_in_flight_ = in_flight_;
    queues_[burst.id].push_back(burst);
  }

  // Write channels
  check_held(out);
  if (out.awvalid && !aw_was_valid_) aw_valid_cycle_ = cycle;
  aw_was_valid_ = out.awvalid;
  aw_taken_ = out.awvalid && drive_.awready;
  bool w_first_ok = !aw_queue_.empty() || aw_taken_;
  if (out.wvalid && !w_first_ok) log().error("WVALID before the AW handshake of its burst");
  if (aw_taken_) {
    check_aw(out);
    WriteBurst burst;
    burst.id = out.awid;
    burst.addr = out.awaddr;
    burst.beats = int(out.awlen) + 1;
    burst.qos = out.awqos;
    burst.valid_cycle = aw_valid_cycle_;
    burst.accept_cycle = cycle;
    burst.index = aw_count_;
    if (on_aw) on_aw(burst);
    aw_queue_.push_back(burst);
    ++aw_count_;
    aw_was_valid_ = false;
  }
  w_taken_ = out.wvalid && drive_.wready;
  if (w_taken_) {
    ++write_beats_;
    if (aw_queue_.empty()) {
      log().error("W beat before its AW");
    } else {
      WriteBurst& burst = aw_queue_.front();
      uint32_t addr = burst.addr + uint32_t(burst.received) * kBeatBytes;
      if (on_w) on_w(burst, burst.received, out.wdata, out.wstrb, cycle);
      for (int byte = 0; byte < 32; ++byte) {
        if ((out.wstrb >> byte) & 1u) mem.write8(addr + uint32_t(byte), uint8_t(out.wdata[byte / 4] >> (8 * (byte % 4))));
      }
      ++burst.received;
      bool last = burst.received == burst.beats;
      if (out.wlast != last) log().error("AW 0x%08x: WLAST %d on beat %d of %d", burst.addr, out.wlast, burst.received, burst.beats);
      if (last) {
        double latency = cfg.write_latency_ns;
        if (cfg.write_latency_max_ns > latency) latency = rng_.uniform(latency, cfg.write_latency_max_ns);
        if (!burst.early_b) b_queue_.push_back({now_ps + uint64_t(latency * 1000.0), burst});
        if (on_write) on_write(burst);
        aw_queue_.pop_front();
      }
    }
    // Beat time under the cap
    double gbps = cfg.shared_bandwidth ? cfg.bandwidth_gbps : cfg.write_bandwidth_gbps;
    if (gbps > 0) {
      uint64_t& next = cfg.shared_bandwidth ? next_beat_ps_ : next_w_ps_;
      next = std::max(next, now_ps) + uint64_t(32000.0 / gbps);
    }
  }
  int outstanding = int(aw_queue_.size() + b_queue_.size());
  if (outstanding > max_writes_) max_writes_ = outstanding;
  b_taken_ = drive_.bvalid && out.bready;
  if (b_taken_) {
    if (b_stray_presented_) {
      b_stray_presented_ = false;
    } else if (b_early_presented_) {
      b_early_presented_ = false;
      auto burst = std::find_if(aw_queue_.begin(), aw_queue_.end(), [](const WriteBurst& b) { return !b.early_b; });
      if (burst != aw_queue_.end()) {
        burst->early_b = true;
        ++b_count_;
        if (on_b) on_b(*burst, cycle);
      }
    } else if (!b_queue_.empty()) {
      ++b_count_;
      WriteBurst done = b_queue_.front().second;
      b_queue_.pop_front();
      if (on_b) on_b(done, cycle);
    }
  }

  // Held for the next cycle
  aw_held_ = out.awvalid && !drive_.awready;
  w_held_ = out.wvalid && !drive_.wready;
  held_ = out;
}

bool AxiMemory::stalled(uint64_t now_ps) const {
  if (now_ps < stall_until_ps_) return true;
  if (cfg.stall_ns > 0 && cfg.stall_period_ns > 0) {
    double t = double(now_ps) * 1e-3 - cfg.stall_phase_ns;
    if (t >= 0) {
      double in_period = t - cfg.stall_period_ns * double(uint64_t(t / cfg.stall_period_ns));
      if (in_period < cfg.stall_ns) return true;
    }
  }
  return false;
}

void AxiMemory::stall(uint64_t now_ps, uint64_t duration_ps) {
  stall_until_ps_ = std::max(stall_until_ps_, now_ps + duration_ps);
}

bool AxiMemory::pick_beat(uint64_t now_ps, CoreIn& in) {
  if (stalled(now_ps) || now_ps < next_beat_ps_) return false;
  if (cfg.rgap_probability > 0 && rng_.chance(cfg.rgap_probability)) return false;

  // Stray beat of an ID with nothing outstanding
  if (!stray_requests_.empty()) {
    uint32_t id = stray_requests_.front();
    bool ar_now = sampled_.arvalid && (sampled_.arid & 7) == id;
    if (queues_[id].empty() && !ar_now) {
      stray_requests_.pop_front();
      presented_ = true;
      presented_stray_ = true;
      presented_id_ = id;
      in.rvalid = true;
      in.rid = id;
      for (auto& word : in.rdata) word = rng_.u32();
      in.rresp = 0;
      in.rlast = true;
      return true;
    }
  }

  // Choose an ID whose oldest burst is ready
  int chosen = -1;
  if (!cfg.interleave && current_id_ >= 0) {
    chosen = current_id_;
  } else {
    int candidates[8];
    int count = 0;
    for (int id = 0; id < 8; ++id) {
      if (!queues_[id].empty() && queues_[id].front().ready_ps <= now_ps) candidates[count++] = id;
    }
    if (count == 0) return false;
    chosen = candidates[rng_.range(0, count - 1)];
  }
  ReadBurst& burst = queues_[chosen].front();
  if (burst.ready_ps > now_ps) return false;
  current_id_ = chosen;

  // Beat contents
  int beat = burst.sent;
  in.rvalid = true;
  in.rid = burst.id;
  in.rresp = 0;
  if (beat < burst.beats) {
    uint32_t addr = burst.addr + uint32_t(beat) * kBeatBytes;
    for (int word = 0; word < kBeatWords; ++word) {
      uint32_t value = 0;
      for (int byte = 0; byte < 4; ++byte) value |= uint32_t(mem.read8(addr + uint32_t(word * 4 + byte))) << (8 * byte);
      in.rdata[word] = value;
    }
  } else {
    for (auto& word : in.rdata) word = rng_.u32();
  }
  const FaultPlan& fault = burst.fault;
  if ((fault.kind == Fault::kSlverr || fault.kind == Fault::kDecerr) && beat == fault.beat) {
    in.rresp = fault.kind == Fault::kSlverr ? 2 : 3;
    for (auto& word : in.rdata) word = rng_.u32();
  }
  if (fault.kind == Fault::kOtherId && beat == fault.beat) in.rid = fault.rid & 7;
  in.rlast = beat == burst.last_beat();
  presented_ = true;
  presented_stray_ = false;
  presented_id_ = burst.id;
  return true;
}

void AxiMemory::post_edge(CoreIn& in, uint64_t now_ps, uint64_t /*cycle*/) {
  // R channel: a beat stays until it is taken
  if (!presented_) {
    in.rvalid = false;
    in.rlast = false;
    if (pick_beat(now_ps, in) && cfg.bandwidth_gbps > 0)
      next_beat_ps_ = now_ps + uint64_t(32000.0 / cfg.bandwidth_gbps);
  }

  // AR acceptance
  in.arready = !stalled(now_ps) && now_ps >= arready_hold_until_ps_ && in_flight_ < cfg.max_outstanding &&
               !presented_stray_ &&
               (cfg.arready_probability >= 1.0 || rng_.chance(cfg.arready_probability));

  // Write channels, held by a stall
  bool write_stall = (cfg.stall_writes && stalled(now_ps)) || now_ps < write_stall_until_ps_;
  double gbps = cfg.shared_bandwidth ? cfg.bandwidth_gbps : cfg.write_bandwidth_gbps;
  uint64_t next_w = cfg.shared_bandwidth ? next_beat_ps_ : next_w_ps_;
  in.awready = !write_stall && (cfg.awready_probability >= 1.0 || rng_.chance(cfg.awready_probability));
  in.wready = !write_stall && !aw_queue_.empty() && (gbps <= 0 || now_ps >= next_w) &&
              (cfg.wready_probability >= 1.0 || rng_.chance(cfg.wready_probability));
  // A presented B stays until it is taken
  if (!(drive_.bvalid && !b_taken_)) {
    b_stray_presented_ = false;
    b_early_presented_ = false;
    auto early = std::find_if(aw_queue_.begin(), aw_queue_.end(), [](const WriteBurst& b) { return !b.early_b; });
    if (stray_b_ && aw_queue_.empty() && b_queue_.empty()) {
      stray_b_ = false;
      b_stray_presented_ = true;
      in.bvalid = true;
      in.bid = 4;
      in.bresp = 0;
    } else if (early_b_ && !write_stall && b_queue_.empty() && early != aw_queue_.end()) {
      early_b_ = false;
      b_early_presented_ = true;
      in.bvalid = true;
      in.bid = early->id;
      in.bresp = 0;
    } else {
      in.bvalid = !write_stall && !b_queue_.empty() && b_queue_.front().first <= now_ps;
      in.bid = in.bvalid ? b_queue_.front().second.id : 0;
      in.bresp = in.bvalid ? b_queue_.front().second.bresp & 3 : 0;
    }
  }
  // Keep the last beat of the early burst behind its response
  if (b_early_presented_) in.wready = false;

  drive_ = in;
}

void AxiMemory::hold_idle(CoreIn& in) {
  presented_ = false;
  presented_stray_ = false;
  in.arready = false;
  in.rvalid = false;
  in.rlast = false;
  in.awready = false;
  in.wready = false;
  in.bvalid = false;
  aw_held_ = false;
  w_held_ = false;
  drive_ = in;
}

void AxiMemory::reset(CoreIn& in) {
  // Forget the levels sampled before the reset, so that a stray beat may be offered at once
  sampled_ = CoreOut();
  for (auto& queue : queues_) queue.clear();
  in_flight_ = 0;
  current_id_ = -1;
  presented_ = false;
  presented_stray_ = false;
  stray_requests_.clear();
  aw_queue_.clear();
  b_queue_.clear();
  aw_held_ = false;
  w_held_ = false;
  aw_was_valid_ = false;
  stray_b_ = false;
  b_stray_presented_ = false;
  early_b_ = false;
  b_early_presented_ = false;
  in.arready = false;
  in.rvalid = false;
  in.rlast = false;
  in.awready = false;
  in.wready = false;
  in.bvalid = false;
  drive_ = in;
}

}  // namespace tb
