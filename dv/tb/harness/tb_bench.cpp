// Top-level testbench

#include "tb_bench.h"

#include <algorithm>
#include <cinttypes>
#include <cmath>

#include "mdp_regs.h"

namespace tb {

namespace {

constexpr uint64_t kCommitLatency = 8;      // port event to the core's commit point, estimated
constexpr uint64_t kGuard = 48;             // cycles around an uncertain commit point kept free of accesses
constexpr uint64_t kUnsure = 16;            // a verdict turning ready this close to a commit point cannot be told
constexpr uint64_t kResetAck = 160;         // core cycles after a core reset in which port events may be lost
constexpr uint64_t kEventSlack = 0;         // event without a commit to its frame start, as reads follow it
constexpr uint64_t kStopSlack = 48;         // reads already on their way when a layer is hit
constexpr uint64_t kIrqLatency = 64;
constexpr uint64_t kCommitIrqLatency = 1300;
constexpr uint64_t kTagValid = 1ull << 63;
constexpr uint64_t kIdleCommitMargin = 16;
// A commit point placed only to within the event's crossing
constexpr uint64_t kCopyEndMargin = 64;
// Transfer latencies, in port clocks plus core clocks: settings from a commit
// to an idle port, settings resent after a port reset, events to the core
constexpr uint64_t kSettingsPortClocks = 16;
constexpr uint64_t kSettingsCoreClocks = 16;
constexpr uint64_t kResendPortClocks = 48;
constexpr uint64_t kResendCoreClocks = 48;
constexpr uint64_t kEventPortClocks = 16;
constexpr uint64_t kEventCoreClocks = 16;
// A port starts on the clock after its settings arrive; the harness sees the
// commit and the reset edge a few cycles off the design
constexpr uint64_t kStartMarginPort = 4;
constexpr uint64_t kStartMarginCore = 8;
// A monitor result reaches CRC_RESULT within this after the field's last pair
constexpr uint64_t kResultPortClocks = 16;
constexpr uint64_t kResultCoreClocks = 8;
constexpr uint64_t kResultMargin = 3;
// Quiet cycles after which a layer's outstanding bursts are forgotten, and
// the cycles by which the design may place that point after the harness's
constexpr uint64_t kLostCycles = 8192;
constexpr uint64_t kLostSlack = 16;

uint64_t encode_tag(int layer, uint64_t serial, int plane, size_t index) {
  return kTagValid | (uint64_t(layer & 7) << 56) | (uint64_t(plane & 1) << 55) | ((uint64_t(index) & 0xFFFFFF) << 31) |
         (serial & 0x7FFFFFFF);
}
int tag_layer(uint64_t tag) { return int((tag >> 56) & 7); }
int tag_plane(uint64_t tag) { return int((tag >> 55) & 1); }
size_t tag_index(uint64_t tag) { return size_t((tag >> 31) & 0xFFFFFF); }
uint64_t tag_serial(uint64_t tag) { return tag & 0x7FFFFFFF; }

bool same_port(const mdp::PortCfg& a, const mdp::PortCfg& b) {
  return a.enable == b.enable && a.interlaced == b.interlaced && a.hsync_pol == b.hsync_pol &&
         a.vsync_pol == b.vsync_pol && a.de_pol == b.de_pol && a.hact == b.hact && a.htotal == b.htotal &&
         a.hsync_start == b.hsync_start && a.hsync_end == b.hsync_end && a.vact == b.vact && a.vtotal0 == b.vtotal0 &&
         a.vtotal1 == b.vtotal1 && a.vsync_start == b.vsync_start && a.vsync_end == b.vsync_end &&
         a.commit_line == b.commit_line && a.underflow_color == b.underflow_color;
}

// Surface window of a packed layer: from the start of the crop's first row to
// the end of the crop's bytes in its last row, rounded up to 32 bytes; with
// FIELD_FETCH the crop spans twice CROP_H rows
bool packed_window(const mdp::LayerCfg& cfg, uint32_t* low, uint32_t* high) {
  if (mdp::format_is_yuv(cfg.fmt) || mdp::format_two_plane(cfg.fmt) || cfg.rotated()) return false;
  int64_t rows = cfg.field_fetch ? 2 * cfg.crop_h : cfg.crop_h;
  int64_t bpp = mdp::format_bytes(cfg.fmt);
  int64_t start = int64_t(cfg.base[0]) + cfg.crop_y * int64_t(cfg.pitch[0]);
  int64_t end = start + (rows - 1) * int64_t(cfg.pitch[0]) + (cfg.crop_x + cfg.crop_w) * bpp;
  *low = uint32_t(start);
  *high = uint32_t((end + 31) & ~int64_t(31));
  return true;
}

bool restarts_checker(uint32_t addr) {
  return addr == MDP_GO || (addr >= MDP_OUT_BASE(0) && addr < MDP_WB_START) ;
}

}  // namespace

Bench::Bench(const BenchOptions& options) : opt(options), rng(options.seed), axi(rng) {
  log().verbose = opt.verbose;
  axi.mem.set_seed(opt.seed * 7919 + 13);

  // Verilator arguments
  std::vector<std::string> args = {"tb"};
  for (const auto& arg : opt.plusargs) args.push_back(arg);
  std::vector<char*> argv;
  for (auto& arg : args) argv.push_back(&arg[0]);
  dut_ = make_dut(int(argv.size()), argv.data());

  // Clocks with random phases
  clock_[kDomainCore].period = opt.core_period_ps;
  for (int port = 0; port < kPorts; ++port) clock_[port_domain(port)].period = opt.port_period_ps[port];
  for (auto& clock : clock_) clock.next = uint64_t(rng.range(0, int64_t(clock.period) - 1));

  for (int port = 0; port < kPorts; ++port) {
    sink[port].reset(new FrameSink(port, *this));
    sink[port]->set_trace(opt.trace_pairs);
  }

  alts_.push_back(Alt());
  alts_.front().model.reset(0);
  mon.recovery = kResetAck;

  apb.may_start = [this](const ApbOp& op, uint64_t completion) { return apb_may_start(op, completion); };
  axi.on_ar = [this](const ReadBurst& burst) { return on_ar(burst); };
  axi.on_burst_done = [this](const ReadBurst& burst, bool ok) { on_burst_done(burst, ok); };
  axi.on_fault = [this](const ReadBurst* burst, Fault kind, uint32_t id, uint64_t cycle) {
    on_fault(burst, kind, id, cycle);
  };
  axi.choose_fault = [this](const ReadBurst& burst) { return choose_fault(burst); };
  // Write-back checks
  axi.on_aw = [this](WriteBurst& burst) { wb_on_aw(burst); };
  axi.on_w = [this](const WriteBurst& burst, int beat, const BeatData& data, uint32_t strobes, uint64_t cycle) {
    wb_on_w(burst, beat, data, strobes, cycle);
  };
  axi.on_b = [this](const WriteBurst& burst, uint64_t cycle) { wb_on_b(burst, cycle); };

  // Every domain starts in reset
  log().info("seed %" PRIu64 ", core %" PRIu64 " ps, ports %" PRIu64 " and %" PRIu64 " ps", opt.seed,
             opt.core_period_ps, opt.port_period_ps[0], opt.port_period_ps[1]);
  // Assertions see random state until the first reset edges have been applied
  dut_->set_assertions(false);
  in_.rst_n = false;
  dut_->drive_core(in_);
  for (int port = 0; port < kPorts; ++port) dut_->set_port_reset(port, false);
  dut_->eval();
  core_reset(16);
  for (int port = 0; port < kPorts; ++port) {
    port_reset(port, 8);
    port_reset_driven_[port] = true;
  }
  core_reset_driven_ = true;
  run_until([this] { return cycle_ >= 3 && port_reset_left_[0] < 6 && port_reset_left_[1] < 6; }, 100000,
            "the first reset edges");
  dut_->set_assertions(true);
  run_until([this] { return !core_reset_active_ && cycle_ > 24 && port_reset_left_[0] == 0 && port_reset_left_[1] == 0; },
            100000, "the initial resets");
  run_cycles(16);
}

Bench::~Bench() { dut_->finish(); }

// Event loop

void Bench::step() {
  uint64_t time = UINT64_MAX;
  for (const auto& clock : clock_) time = std::min(time, clock.next);
  now_ps_ = time;
  log().time_ps = time;
  dut_->set_time(time);

  std::array<bool, kDomains> toggled{};
  std::array<bool, kDomains> rise{};
  for (int d = 0; d < kDomains; ++d) {
    if (clock_[d].next != time) continue;
    toggled[d] = true;
    rise[d] = !clock_[d].level;
  }
  if (rise[kDomainCore]) {
    ++cycle_;
    log().cycle = cycle_;
    core_pre_edge();
  }
  for (int d = 0; d < kDomains; ++d) {
    if (!toggled[d]) continue;
    clock_[d].level = !clock_[d].level;
    dut_->set_clock(d, clock_[d].level);
  }
  dut_->eval();

  bool driven = false;
  if (rise[kDomainCore]) {
    core_post_edge();
    driven = true;
  }
  for (int port = 0; port < kPorts; ++port) {
    if (!rise[port_domain(port)]) continue;
    port_post_edge(port);
    driven = true;
  }
  if (driven) dut_->eval();

  for (int d = 0; d < kDomains; ++d) {
    if (!toggled[d]) continue;
    uint64_t high = clock_[d].period / 2;
    clock_[d].next += clock_[d].level ? high : clock_[d].period - high;
  }
}

void Bench::run_cycles(uint64_t cycles) {
  uint64_t end = cycle_ + cycles;
  while (cycle_ < end) step();
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t max_cycles, const char* what) {
  uint64_t end = cycle_ + max_cycles;
  while (!done()) {
    if (cycle_ >= end) {
      log().error("timed out after %" PRIu64 " cycles waiting for %s", max_cycles, what);
      return false;
    }
    step();
  }
  return true;
}

bool Bench::run_frames(int port, int count, uint64_t max_cycles) {
  uint64_t target = sink[port]->frames_captured() + uint64_t(count);
  if (max_cycles == 0) max_cycles = 600000ull * uint64_t(count);
  return run_until([&] { return sink[port]->frames_captured() >= target || log().errors > 20000; }, max_cycles,
                   strf("%d frames of port %d", count, port).c_str());
}

bool Bench::run_to_line(int port, int frame_line, uint64_t max_cycles) {
  if (max_cycles == 0) max_cycles = 4000000;
  uint64_t seen = lines_seen_[port];
  return run_until(
      [&] { return lines_seen_[port] != seen && sink[port]->frame_line() == frame_line && sink[port]->pair() <= 1; },
      max_cycles, strf("line %d of port %d", frame_line, port).c_str());
}

// Core domain

void Bench::core_pre_edge() {
  dut_->sample_core(out_);
  irq_pre_edge();
  if (on_core_edge) on_core_edge();

  // Nothing may be accepted or issued in reset
  bool busy = out_.pready || out_.rready || out_.bready || out_.arvalid || out_.awvalid || out_.wvalid;
  if (core_reset_active_ && core_reset_driven_ && busy) {
    log().error("core reset: PREADY %d RREADY %d BREADY %d ARVALID %d AWVALID %d WVALID %d, all must be low",
                out_.pready, out_.rready, out_.bready, out_.arvalid, out_.awvalid, out_.wvalid);
  }
  apb.pre_edge(out_, cycle_);
  if (!core_reset_driven_) axi.pre_edge(out_, now_ps_, cycle_);
  if (!core_reset_driven_) wb_pre_edge();
  if (!lost_.empty()) lost_pre_edge();
  // No enabled layer, so no urgent plane
  if (out_.urgent && !core_reset_active_ && !urgent_reported_ && cycle_ > last_commit_cycle_ + kIrqLatency &&
      cycle_ > core_release_cycle_ + kIrqLatency && model().active_owners() == 0xFF) {
    urgent_reported_ = true;
    log().error("o_urgent high with no layer enabled");
  }
  if (!core_reset_active_ && !wb_ever_enabled_ && (out_.awvalid || out_.wvalid))
    log().error("write channel active (AWVALID %d WVALID %d) with write-back never enabled", out_.awvalid,
                out_.wvalid);
}

void Bench::core_post_edge() {
  // Reset sampled at this edge
  if (core_reset_driven_ && !core_reset_active_) {
    core_reset_active_ = true;
    log().info("core reset");
    release_held(UINT64_MAX);
    for (auto& wait : waiting_) wait = Waiting();
    for (auto& unraised : commit_unraised_) unraised.clear();
    apb.abandon(in_);
    axi.reset(in_);
    for (auto& alt : alts_) {
      alt.model.reset(cycle_);
      alt.deferred.clear();
    }
    for (int layer = 0; layer < 4; ++layer) {
      current_[layer] = FetchSeq();
      pending_[layer] = FetchSeq();
      history_[layer].clear();
      released_[layer] = false;
    }
    for (int port = 0; port < kPorts; ++port) {
      for (auto& expect : expects_[port]) expect->tolerant = true;
      frame_events_[port].clear();
      reset_start_[port] = HeldStart();
      underflow_since_clear_[port] = 0;
      underflow_unknown_[port] = 0;
    }
    for (auto& bit : irq_) bit = IrqBit();
    for (auto& events : bus_errors_) events.clear();
    // Monitor interrupts on their way may still land
    for (int port = 0; port < kPorts; ++port) {
      for (const auto& entry : mon.entries(port)) {
        if (entry.reset || entry.latest < cycle_) continue;
        if (entry.result.mismatch) irq_event(18 + port, cycle_, 0, false);
        if (entry.result.frozen) irq_event(20 + port, cycle_, 0, false);
      }
    }
    mon.core_reset(cycle_);
    directed_.clear();
    lost_.clear();
    wb_reset();
    // A settings transfer cut by the reset may or may not reach the port
    for (int port = 0; port < kPorts; ++port) sink[port]->make_load_optional();
    if (on_core_reset) on_core_reset();
  } else if (!core_reset_driven_ && core_reset_active_) {
    core_reset_active_ = false;
    core_release_cycle_ = cycle_;
    mon.core_release(cycle_);
    for (auto& alt : alts_) alt.model.reset(cycle_);
    log().info("core reset released");
    if (on_release) on_release(kDomainCore);
  }

  // Drive the reset for the next edge
  if (core_reset_left_ > 0) {
    --core_reset_left_;
    in_.rst_n = false;
  } else {
    in_.rst_n = true;
  }
  core_reset_driven_ = !in_.rst_n;

  if (in_.rst_n) apb.post_edge(in_, cycle_);
  if (in_.rst_n) axi.post_edge(in_, now_ps_, cycle_);
  else axi.hold_idle(in_);
  if (!core_reset_active_) idle_commits();
  dut_->drive_core(in_);
}

// Port domains

void Bench::port_post_edge(int port) {
  bool sampled_low = port_reset_driven_[port];
  if (sampled_low && !port_reset_active_[port]) {
    port_reset_active_[port] = true;
    port_ever_reset_[port] = true;
    log().info("port %d reset", port);
    sink[port]->reset_asserted(4);
    mon.port_reset(port, cycle_);
    start_[port].armed = false;
    if (waiting_[port].active) {
      log().info("port %d reset while its commit-line event waits to be placed", port);
      waiting_[port] = Waiting();
      release_held(UINT64_MAX);
    }
    expects_[port].clear();
    for (int layer = 0; layer < 4; ++layer) {
      if (current_[layer].valid && current_[layer].owner == port) current_[layer].excused = true;
      if (pending_[layer].valid && pending_[layer].owner == port) pending_[layer].excused = true;
    }
    port_reset_frames(port);
    wb_port_reset(port);
  } else if (!sampled_low && port_reset_active_[port]) {
    port_reset_active_[port] = false;
    log().info("port %d reset released", port);
    const mdp::PortCfg& cfg = model().active_output(port).port;
    if (cfg.enable && !core_reset_active_) arm_start(port, cfg, kResendPortClocks, kResendCoreClocks);
    if (on_release) on_release(port_domain(port));
  }

  PortOut pins;
  dut_->sample_port(port, pins);
  if (on_port_edge) on_port_edge(port, pins, sampled_low);
  if (port_ever_reset_[port]) sink[port]->on_pair(pins, now_ps_);

  if (port_reset_left_[port] > 0) {
    --port_reset_left_[port];
    port_reset_driven_[port] = true;
  } else {
    port_reset_driven_[port] = false;
  }
  dut_->set_port_reset(port, !port_reset_driven_[port]);
}

void Bench::core_reset(uint64_t cycles) { core_reset_left_ = cycles; }

void Bench::port_reset(int port, uint64_t port_cycles) { port_reset_left_[port] = port_cycles; }

// Register accesses

void Bench::write(uint32_t addr, uint32_t data, uint32_t strb) {
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  op.strb = strb;
  op.done = [this](const ApbOp& done, const ApbResult& result) { apb_done(done, result); };
  enqueue(op);
}

void Bench::write_at(uint32_t addr, uint32_t data, uint64_t not_before, bool guarded) {
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  op.not_before = not_before;
  op.guarded = guarded;
  op.done = [this](const ApbOp& done, const ApbResult& result) { apb_done(done, result); };
  enqueue(op);
}

void Bench::write_racing_commit(int owner, uint32_t addr, uint32_t data, uint64_t not_before) {
  racing_ = Racing();
  racing_.active = true;
  racing_.owner = owner;
  racing_.addr = addr;
  racing_.data = data;
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  op.not_before = not_before;
  op.guarded = false;
  op.done = [this, owner](const ApbOp& done, const ApbResult& result) {
    racing_.active = false;
    if (racing_.point_seen) {
      // The commit point came first: alternatives that took the write before it have it already
      for (auto& alt : alts_) {
        if (std::find(racing_.applied.begin(), racing_.applied.end(), alt.id) != racing_.applied.end()) continue;
        mdp::ApbResult want = alt.model.apb_write(done.addr, done.data, done.strb, result.cycle);
        if (want.slverr != result.slverr) log().error("racing write 0x%04x: PSLVERR %d", done.addr, result.slverr);
      }
      return;
    }
    // The write came first: the commit point may still come before it
    std::vector<Alt> forks;
    for (auto& alt : alts_) {
      Alt late = alt;
      late.id = next_alt_id_++;
      late.lineage.insert(late.lineage.begin(), late.id);
      late.deferred.push_back({owner, done.addr, done.data});
      late.label = "commit point first";
      forks.push_back(std::move(late));
    }
    apb_done(done, result);
    for (auto& alt : alts_) alt.label = "write first";
    for (auto& fork : forks) alts_.push_back(std::move(fork));
    log().info("write 0x%04x = 0x%08x races the commit point of owner %d: %zu alternatives", done.addr, done.data,
               owner, alts_.size());
  };
  enqueue(op);
}

void Bench::push(ApbOp op) {
  auto user = op.done;
  op.done = [this, user](const ApbOp& done, const ApbResult& result) {
    apb_done(done, result);
    if (user) user(done, result);
  };
  enqueue(op);
}

ApbResult Bench::access(const ApbOp& request) {
  ApbOp op = request;
  apb_waiting_ = true;
  op.done = [this](const ApbOp& done, const ApbResult& result) {
    apb_done(done, result);
    apb_result_ = result;
    apb_waiting_ = false;
  };
  enqueue(op);
  run_until([this] { return !apb_waiting_; }, 400000, "an APB access");
  return apb_result_;
}

ApbResult Bench::read_raw(uint32_t addr) {
  ApbOp op;
  op.addr = addr;
  return access(op);
}

uint32_t Bench::read(uint32_t addr) { return read_raw(addr).rdata; }

void Bench::flush() {
  run_until([this] { return apb.idle() && held_.empty(); }, 1000000, "the APB queue to drain");
}

void Bench::prune(const std::vector<int>& keep_ids, const char* reason) {
  if (keep_ids.size() == alts_.size()) return;
  std::vector<Alt> kept;
  for (auto& alt : alts_) {
    if (std::find(keep_ids.begin(), keep_ids.end(), alt.id) != keep_ids.end()) kept.push_back(std::move(alt));
  }
  log().info("%s leaves %zu of %zu alternatives", reason, kept.size(), alts_.size());
  alts_ = std::move(kept);
}

void Bench::apb_done(const ApbOp& op, const ApbResult& result) {
  log().debug("APB %s 0x%04x data 0x%08x strobes %x%s, %d waits", op.write ? "write" : "read", op.addr,
              op.write ? op.data : result.rdata, op.strb, result.slverr ? " PSLVERR" : "", result.waits);
  if (op.write) {
    bool mismatch = false;
    mdp::ApbResult want;
    for (auto& alt : alts_) {
      want = alt.model.apb_write(op.addr, op.data, op.strb, result.cycle);
      if (want.slverr != result.slverr) mismatch = true;
    }
    if (mismatch)
      log().error("APB write 0x%04x = 0x%08x strobes %x: PSLVERR %d, model %d", op.addr, op.data, op.strb,
                  result.slverr, want.slverr);
    if (!result.slverr) {
      // Counters clear on any write
      if (op.addr == MDP_UNDERFLOW_COUNT(0) || op.addr == MDP_UNDERFLOW_COUNT(1)) {
        int port = op.addr == MDP_UNDERFLOW_COUNT(0) ? 0 : 1;
        underflow_since_clear_[port] = 0;
        underflow_unknown_[port] = 0;
      }
      for (int layer = 0; layer < 4; ++layer) {
        if (op.addr != MDP_BUS_ERROR_COUNT(layer)) continue;
        auto& events = bus_errors_[layer];
        std::vector<CountEvent> kept;
        for (auto event : events) {
          if (event.cycle + kIrqLatency > result.cycle) kept.push_back({event.cycle, false});
        }
        events = kept;
      }
      if (op.addr == MDP_WB_STATUS) wb_cleared(op.data & (op.strb & 1u ? 0xFFu : 0u), result.cycle);
      if (op.addr == MDP_IRQ_STATUS && (op.data & MDP_IRQ_WB_DONE) && (op.strb & 2u)) wb_clear_cycle_ = result.cycle;
      if (op.addr == MDP_WB_START && (op.data & op.strb & 1u)) wb_start_layers(result.cycle);
      if (op.addr == MDP_IRQ_STATUS) {
        for (int bit = 0; bit < 32; ++bit) {
          if (!((op.data >> bit) & 1u) || !(op.strb & (1u << (bit / 8)))) continue;
          IrqBit& state = irq_[bit];
          bool recent = state.any && state.last_event + kCommitIrqLatency > result.cycle;
          state = IrqBit();
          if (recent) {
            state.any = true;
            state.possible = true;
            state.last_event = result.cycle;
          }
        }
      }
    }
    return;
  }

  // Reads: keep the alternatives whose model agrees
  std::vector<int> agree;
  mdp::ApbResult first;
  for (size_t i = 0; i < alts_.size(); ++i) {
    mdp::ApbResult want = alts_[i].model.apb_read(op.addr);
    if (i == 0) first = want;
    if (want.slverr == result.slverr && ((want.data ^ result.rdata) & want.known) == 0) agree.push_back(alts_[i].id);
  }
  if (agree.empty()) {
    log().error("APB read 0x%04x: 0x%08x PSLVERR %d, model 0x%08x (bits 0x%08x known) PSLVERR %d", op.addr,
                result.rdata, result.slverr, first.data, first.known, first.slverr);
  } else {
    prune(agree, strf("read of 0x%04x", op.addr).c_str());
  }
  if (!result.slverr) check_read(op.addr, result);
}

bool Bench::apb_may_start(const ApbOp& op, uint64_t completion) {
  if (core_reset_active_ || cycle_ < core_release_cycle_ + kResetAck) return false;

  // Until a commit point has surely passed, so that the model sees accesses in
  // the design's order (table writes decide what a copy takes)
  if (cycle_ < idle_commit_cycle_ + kIdleCommitMargin) return false;
  if (cycle_ < event_commit_until_) return false;

  // Global registers other than GO never meet a commit
  if (op.write && op.addr < MDP_OUT_BASE(0) && op.addr != MDP_GO) return true;
  bool go_write = op.write && op.addr == MDP_GO;

  // Owners that commit as soon as their verdict is ready
  for (int owner = 0; owner < 3; ++owner) {
    if (commits_at_events(owner)) continue;
    for (auto& alt : alts_) {
      if (alt.model.go_pending(owner)) return false;
    }
  }

  // Commit points of running ports
  for (int port = 0; port < kPorts; ++port) {
    if (!commits_at_events(port)) continue;
    int64_t point = predicted_commit_cycle(port);
    if (point < 0) continue;
    bool pending = false;
    for (auto& alt : alts_) pending |= alt.model.go_pending(port);
    bool own_go = go_write && ((op.data >> port) & 1u);
    int64_t distance = int64_t(completion) - point;
    if ((pending || own_go) && std::llabs(distance) <= int64_t(kGuard)) return false;
    if ((pending || own_go) && std::llabs(distance + int64_t(mdp::kCheckLatency)) <= int64_t(kGuard)) return false;
  }
  return true;
}

int64_t Bench::predicted_commit_cycle(int port) const {
  int64_t pairs = sink[port]->pairs_to_commit_event();
  if (pairs < 0) return -1;
  return int64_t(cycle_) + pairs * int64_t(clock_[port_domain(port)].period) / int64_t(opt.core_period_ps) +
         int64_t(kCommitLatency);
}

// An output commits only at its commit-line events while its active bank is
// enabled, also while its port starts or is held in reset, and while its port
// runs, as after a core reset
bool Bench::commits_at_events(int owner) const {
  if (owner >= kPorts) return false;
  return sink[owner]->running() || start_[owner].armed || alts_.front().model.active_output(owner).port.enable;
}

// Commits

void Bench::idle_commits() {
  uint32_t mask = 0;
  const mdp::Model& first = model();

  // Every cycle is a commit point of a disabled output, and of write-back once
  // idle, whether or not the owner's table copies still run
  for (int owner = 0; owner < 3; ++owner) {
    if (commits_at_events(owner) || !first.go_pending(owner)) continue;
    if (owner == mdp::kOwnerWb && wb_busy()) continue;
    if (cycle_ >= first.verdict_ready_cycle()) mask |= 1u << owner;
  }
  if (!mask) return;
  if (!held_.empty())
    log().error("commit point of owners 0x%x at cycle %" PRIu64 " while %zu accesses wait for a commit-line event: "
                "order not followed",
                mask, cycle_, held_.size());
  idle_commit_cycle_ = cycle_;
  point_cycle_ = cycle_;
  point_exact_ = true;
  mdp::Model before = first;
  std::array<mdp::Model::Outcome, mdp::kOwners> outcomes{};
  for (size_t i = 0; i < alts_.size(); ++i) {
    auto result = alts_[i].model.commit_points(mask, cycle_);
    if (i == 0) outcomes = result;
    auto& deferred = alts_[i].deferred;
    for (size_t n = 0; n < deferred.size();) {
      if (mask & (1u << deferred[n].owner)) {
        alts_[i].model.apb_write(deferred[n].addr, deferred[n].data, 0xF, cycle_);
        deferred.erase(deferred.begin() + long(n));
      } else {
        ++n;
      }
    }
  }
  for (int owner = 0; owner < 3; ++owner) {
    if (!(mask & (1u << owner))) continue;
    outcome_[size_t(owner)] = outcomes[size_t(owner)];
    if (outcomes[owner] == mdp::Model::Outcome::kCommitted) {
      log().info("owner %d committed (no commit line)", owner);
      after_commit(owner, before, model(), false);
    } else if (outcomes[owner] == mdp::Model::Outcome::kRejected) {
      log().info("owner %d rejected, cause 0x%05x", owner, model().apb_read(MDP_REJECT_CAUSE(owner)).data);
      last_commit_cycle_ = cycle_;
      irq_event(3 + owner, cycle_, kIrqLatency, true);
    }
  }
}

void Bench::commit_point(int owner, uint64_t cycle, bool at_event) {
  bool any_go = false;
  for (auto& alt : alts_) any_go |= alt.model.go_pending(owner);
  if (core_reset_active_ || cycle_ < core_release_cycle_ + kResetAck) {
    if (any_go) log().error("commit point of owner %d too close to a core reset to predict", owner);
    return;
  }
  bool deferred_any = false;
  for (auto& alt : alts_) deferred_any |= !alt.deferred.empty();
  if (!any_go && !deferred_any) return;
  // The verdict turns ready too close to this point to tell (the estimate of
  // the commit point is good to a few cycles; the guard keeps accesses further away)
  int64_t ready = int64_t(model().verdict_ready_cycle());
  if (any_go && !placing_exact_ && std::llabs(ready - int64_t(cycle)) < int64_t(kUnsure)) {
    log().error("commit point of owner %d %" PRId64 " cycles from its verdict turning ready: outcome unpredictable",
                owner, int64_t(cycle) - ready);
  }

  // A racing write not yet completed may still land before this commit point
  if (racing_.active && racing_.owner == owner && !racing_.point_seen) {
    racing_.point_seen = true;
    std::vector<Alt> forks;
    for (auto& alt : alts_) {
      Alt early = alt;
      early.id = next_alt_id_++;
      early.lineage.insert(early.lineage.begin(), early.id);
      early.model.apb_write(racing_.addr, racing_.data, 0xF, cycle - 1);
      early.label = "write first";
      alt.label = "commit point first";
      racing_.applied.push_back(early.id);
      forks.push_back(std::move(early));
    }
    for (auto& fork : forks) alts_.push_back(std::move(fork));
    log().info("write 0x%04x races the commit point of owner %d: %zu alternatives", racing_.addr, owner,
               alts_.size());
  }

  mdp::Model before = model();
  event_commit_until_ = cycle + kGuard;
  point_cycle_ = cycle;
  point_exact_ = placing_exact_;
  mdp::Model::Outcome first_outcome = mdp::Model::Outcome::kNoGo;
  mdp::Verdict verdict;
  bool port_differs = false;
  for (size_t i = 0; i < alts_.size(); ++i) {
    // A verdict not ready at the commit point leaves GO pending
    mdp::Verdict v;
    auto outcome = mdp::Model::Outcome::kNoGo;
    if (alts_[i].model.go_pending(owner) && cycle >= alts_[i].model.verdict_ready_cycle())
      outcome = alts_[i].model.commit_point(owner, cycle, &v);
    auto& deferred = alts_[i].deferred;
    for (size_t n = 0; n < deferred.size();) {
      if (deferred[n].owner == owner) {
        alts_[i].model.apb_write(deferred[n].addr, deferred[n].data, 0xF, cycle);
        deferred.erase(deferred.begin() + long(n));
      } else {
        ++n;
      }
    }
    if (i == 0) {
      first_outcome = outcome;
      verdict = v;
    } else if (owner < kPorts) {
      if (!same_port(alts_[0].model.active_output(owner).port, alts_[i].model.active_output(owner).port))
        port_differs = true;
    }
  }
  if (port_differs) log().error("alternatives disagree on the port settings of output %d", owner);
  if (first_outcome != mdp::Model::Outcome::kNoGo) outcome_[size_t(owner)] = first_outcome;

  if (first_outcome == mdp::Model::Outcome::kCommitted) {
    log().info("output %d committed at its commit line", owner);
    after_commit(owner, before, model(), at_event);
  } else if (first_outcome == mdp::Model::Outcome::kRejected) {
    log().info("output %d rejected at its commit line: %s", owner, verdict.str().c_str());
    irq_event(3 + owner, cycle, kIrqLatency, true);
    last_commit_cycle_ = cycle;
  } else if (any_go) {
    log().info("output %d: verdict not ready at its commit line, GO stays pending", owner);
  }
}

void Bench::after_commit(int owner, const mdp::Model& before, const mdp::Model& after, bool at_event) {
  last_commit_cycle_ = cycle_;
  ++commits_seen_;
  // The copies end exactly when the commit cycle is known
  uint64_t copies_idle = after.copies_idle(owner, point_cycle_);
  copy_end_[size_t(owner)] = copies_idle + (point_exact_ ? 0 : kCopyEndMargin);
  copy_end_lo_[size_t(owner)] = point_exact_ ? copies_idle : copies_idle - std::min(copies_idle, kCopyEndMargin);
  copy_start_[size_t(owner)] = point_cycle_;
  commit_unraised_[size_t(owner)].push_back(point_cycle_);
  // A commit that meets the owner's running copies shares their COMMIT, which
  // comes only once the restarted copies end
  if (before.copy_running(owner, point_cycle_)) irq_[size_t(owner)].certain_at = UINT64_MAX;
  uint64_t idle = after.copies_idle(owner, point_cycle_);
  irq_event(owner, cycle_, std::max(kCommitIrqLatency, idle > cycle_ ? idle - cycle_ + kIrqLatency : 0), true);
  if (owner == mdp::kOwnerWb && after.active_wb().enable) wb_ever_enabled_ = true;
  if (owner < kPorts) {
    const mdp::PortCfg& cfg = after.active_output(owner).port;
    bool same = same_port(before.active_output(owner).port, cfg);
    if (at_event && start_[owner].armed) {
      // First event of a starting port, placed before its first levels
      start_load_pending_[owner] = !same;
      start_load_[owner] = cfg;
    } else if (at_event && sink[owner]->running() && placing_exact_ && same) {
      // Nothing to load, and the commit line may have ended by the placement
    } else if (at_event && sink[owner]->running()) {
      if (placing_exact_ && sink[owner]->frame_line() != sink[owner]->cfg().commit_line)
        log().error("output %d: new port settings committed at an event placed after its commit line ended", owner);
      sink[owner]->load_at_line_end(cfg);
    } else if (!sink[owner]->running() && cfg.enable) {
      arm_start(owner, cfg, kSettingsPortClocks, kSettingsCoreClocks);
    } else if (sink[owner]->running()) {
      log().error("output %d committed outside its commit line while its port runs", owner);
    }
  }

  // Layers that left their owner stop fetching
  for (int layer = 0; layer < 4; ++layer) {
    const mdp::LayerCfg& old_cfg = before.active_layer(layer);
    const mdp::LayerCfg& new_cfg = after.active_layer(layer);
    if (old_cfg.owner == new_cfg.owner) continue;
    if (new_cfg.owner == mdp::kOwnerNone || old_cfg.owner != mdp::kOwnerNone) {
      released_[layer] = true;
      released_cycle_[layer] = cycle_;
      pending_[layer] = FetchSeq();
    }
  }
}

// Frame starts and frames

void Bench::sink_event(int port, bool commit_line, int parity, uint64_t time_ps) {
  if (commit_line && start_[port].armed) {
    place_start(port, time_ps);
    if (on_event) on_event(port, commit_line, parity);
    return;
  }
  uint64_t commits = commits_seen_;
  log().debug("port %d %s", port, commit_line ? "commit-line event" : "field-1 start");
  // Placed at its frame start by the frame interrupt. An earlier event still
  // waiting for its frame start shares this event's, so it is placed now.
  if (commit_line && (irq_watch_ & (1u << (6 + port)))) {
    Waiting& wait = waiting_[port];
    if (wait.active && wait.by_irq && !wait.start) {
      place_event(port, wait.since, std::min(wait.hi, cycle_), -1);
      merge_start(port, cycle_ + kCommitLatency);
    }
    wait = Waiting();
    wait.active = true;
    wait.by_irq = true;
    wait.since = cycle_ + 1;
    wait.hi = cycle_ + port_to_core(port, kEventPortClocks + kStartMarginPort) + kEventCoreClocks + kStartMarginCore;
    wait.parity = parity;
    if (on_event) on_event(port, commit_line, parity);
    return;
  }
  merge_start(port, cycle_ + kCommitLatency);
  if (commit_line) commit_point(port, cycle_ + kCommitLatency, true);
  committed_at_event_[port] = commits_seen_ != commits;
  // The frame start after a commit comes by the cycle after the output's
  // table copies end, and that bound holds for every consumer of the start
  uint64_t slack = kEventSlack;
  if (committed_at_event_[port]) slack = std::max(copy_end_[size_t(port)], cycle_) + 1 - cycle_;
  frame_start(port, parity, cycle_, slack, true, int64_t(cycle_ + kCommitLatency));
  if (on_event) on_event(port, commit_line, parity);
}

uint64_t Bench::port_to_core(int port, uint64_t port_clocks) const {
  uint64_t period = clock_[port_domain(port)].period;
  return (port_clocks * period + opt.core_period_ps - 1) / opt.core_period_ps;
}

// Start the first frame of an idle port that may now receive enabled
// settings. Its commit-line event comes once the settings have arrived, and
// its frame start once that event has reached the core and the table copies
// have ended; the frame is placed exactly when the port's first levels show.
void Bench::arm_start(int port, const mdp::PortCfg& cfg, uint64_t port_clocks, uint64_t core_clocks) {
  sink[port]->expect_start(cfg);
  PortStart& start = start_[port];
  start.armed = true;
  start.armed_cycle = cycle_;
  start.latest_cycle =
      cycle_ + port_to_core(port, port_clocks + kStartMarginPort) + core_clocks + kStartMarginCore;
  start.serial = 0;
  start.unsure_reported = false;
  start_load_pending_[port] = false;
  if (core_reset_active_) return;

  // The first event waits to be placed
  Waiting& wait = waiting_[port];
  wait = Waiting();
  wait.active = true;
  wait.start = true;
  wait.by_irq = (irq_watch_ & (1u << (6 + port))) != 0;
  wait.since = cycle_ + 2;
  wait.hi = start.latest_cycle + port_to_core(port, kEventPortClocks) + kEventCoreClocks;

  // Frame start at the latest
  uint64_t event_latest = start.latest_cycle + port_to_core(port, kEventPortClocks) + kEventCoreClocks;
  uint64_t latest = std::max(event_latest, copy_end_[size_t(port)]);
  lead_starting_[port] = true;
  frame_start(port, 0, cycle_, latest - cycle_, false);
  start.serial = frame_serial_[port];
}

// First commit-line event of a starting port, at pair 0 of its commit line
void Bench::place_start(int port, uint64_t time_ps) {
  PortStart& start = start_[port];
  start.armed = false;
  uint64_t behind = now_ps_ > time_ps ? (now_ps_ - time_ps) / opt.core_period_ps : 0;
  uint64_t event_cycle = cycle_ > behind ? cycle_ - behind : 0;
  log().info("port %d: first commit-line event placed at cycle %" PRIu64 ", %" PRIu64 " cycles after its settings",
             port, event_cycle, event_cycle - std::min(event_cycle, start.armed_cycle));
  if (event_cycle > start.latest_cycle)
    log().error("port %d started its commit line at cycle %" PRIu64 ", its settings were sent at cycle %" PRIu64
                " and arrive by cycle %" PRIu64,
                port, event_cycle, start.armed_cycle, start.latest_cycle);

  start.event_cycle = event_cycle;
  start.seen_cycle = cycle_;

  // The GO pending at the first event commits there when its verdict is
  // ready; the frame interrupt may have placed the event already
  if (waiting_[port].active) {
    uint64_t lo = std::max(waiting_[port].since, event_cycle + 1);
    uint64_t hi = event_cycle + port_to_core(port, kEventPortClocks) + kEventCoreClocks;
    place_event(port, lo, hi, -1);
  }
  const PlacedEvent& placed = placed_[port];
  bool restarted = placed.valid && placed.start && placed.restarted;
  committed_at_event_[port] = placed.valid && placed.start && placed.committed && !restarted;
  if (placed.valid && placed.start && placed.exact) {
    start.event_cycle = placed.event;
    log().info("port %d: first commit-line event at cycle %" PRIu64 " by its frame start", port, placed.event);
  }
  if (start_load_pending_[port]) {
    start_load_pending_[port] = false;
    sink[port]->load_at_line_end(start_load_[port]);
  }
  bool go_pending = false;
  for (auto& alt : alts_) go_pending |= alt.model.go_pending(port);
  if (go_pending)
    log().info("port %d: GO pending after its first commit line, verdict ready at cycle %" PRIu64, port,
               model().verdict_ready_cycle());
  uint64_t event_latest = event_cycle + port_to_core(port, kEventPortClocks) + kEventCoreClocks;
  uint64_t slack = std::max(event_latest, copy_end_[size_t(port)]) - event_cycle;

  // Share a frame start that has waited for table copies since before the
  // reset when this event reaches the core while they still run
  HeldStart held = reset_start_[port];
  reset_start_[port] = HeldStart();
  bool shared = held.valid && event_latest + 2 <= held.copy_lo;
  if (held.valid && !shared && event_cycle <= held.copy_hi + 1) {
    std::string text = strf("port %d: its first commit-line event reaches the core at cycles %" PRIu64 " to %" PRIu64
                            ", around the end of the table copies (cycles %" PRIu64 " to %" PRIu64
                            ") for which frame %" PRIu64 " waits: sharing unpredictable",
                            port, event_cycle, event_latest, held.copy_lo, held.copy_hi, held.serial);
    if (opt.held_start_either)
      log().info("%s", text.c_str());
    else
      log().error("%s", text.c_str());
  }
  if (shared) {
    ++shared_starts_[size_t(port)];
    log().info("port %d: its first commit-line event shares the frame start of frame %" PRIu64
               ", which waits for table copies until cycle %" PRIu64,
               port, held.serial, held.copy_hi);
    if ((committed_at_event_[port] || restarted) && !opt.held_start_either)
      log().error("port %d: a commit at its first commit-line event changes the banks of frame %" PRIu64
                  ", taken before the reset: not followed",
                  port, held.serial);
  }
  if (committed_at_event_[port] || start.serial == 0) {
    // The frame starts from the banks of this commit, not from the ones taken at the start
    for (int layer = 0; layer < 4; ++layer) {
      for (FetchSeq* seq : {&current_[layer], &pending_[layer]}) {
        if (seq->valid && seq->owner == port && seq->serial == start.serial) seq->excused = true;
      }
    }
    auto& expects = expects_[port];
    for (auto it = expects.begin(); it != expects.end(); ++it) {
      if ((*it)->serial == start.serial) {
        expects.erase(it);
        break;
      }
    }
    lead_starting_[port] = true;
    frame_start(port, 0, event_cycle, slack, true, int64_t(event_cycle + kCommitLatency));
    return;
  }

  // Reads of the frame follow its start
  restart_frames(port, start.serial, event_cycle);
  for (auto& expect : expects_[port]) {
    if (expect->serial == start.serial) expect->start_cycle = event_cycle;
  }
  for (int layer = 0; layer < 4; ++layer) {
    std::vector<FetchSeq*> seqs = {&current_[layer], &pending_[layer]};
    for (auto& old : history_[layer]) seqs.push_back(&old);
    for (FetchSeq* seq : seqs) {
      if (!seq->valid || seq->owner != port || seq->serial != start.serial) continue;
      seq->start_cycle = event_cycle;
      seq->start_slack = slack;
      if (seq->read_any && seq->first_read_cycle + 2 < event_cycle)
        log().error("layer %d read frame %" PRIu64 " at cycle %" PRIu64 ", before its commit-line event at cycle %" PRIu64,
                    layer, seq->serial, seq->first_read_cycle, event_cycle);
    }
  }

  // One frame start, already counted and captured before the reset
  if (shared) {
    auto& events = frame_events_[port];
    for (auto it = events.begin(); it != events.end(); ++it) {
      if (it->cycle == start.armed_cycle && !it->certain) {
        events.erase(it);
        break;
      }
    }
    wb_shared_start(port, held.serial, start.serial, event_cycle);
    return;
  }

  // The frame counter now surely counts this start
  bool lost = core_reset_active_ || event_cycle < core_release_cycle_ + kResetAck;
  if (lost || restarted) return;
  for (auto& event : frame_events_[port]) {
    if (event.cycle == start.armed_cycle && !event.certain) {
      event.cycle = event_cycle;
      event.certain = true;
      break;
    }
  }
  irq_event(6 + port, event_cycle, kCommitIrqLatency, true);

  // Write-back takes this frame start like any other of its source
  wb_source_start(port, event_cycle, slack);
}

// A commit-line event still crossing to the core when its port is reset may
// be lost with the crossing. Its frame start and count become uncertain, and
// a frame it started keeps fetching until the next frame start.
void Bench::port_reset_frames(int port) {
  uint64_t window = port_to_core(port, kEventPortClocks + kStartMarginPort) + kEventCoreClocks + kStartMarginCore;
  uint64_t earliest = UINT64_MAX;
  for (auto& event : frame_events_[port]) {
    if (!event.certain || event.cycle + window < cycle_) continue;
    event.certain = false;
    earliest = std::min(earliest, event.cycle);
  }

  // An event that has reached the core keeps its frame start, which still
  // waits for the table copies of the output when they run
  reset_start_[port] = HeldStart();
  const auto& events = frame_events_[port];
  bool since_commit = !events.empty() && events.back().cycle + window + kCommitLatency >= copy_start_[size_t(port)];
  if (cycle_ < copy_end_[size_t(port)] && since_commit && events.back().certain) {
    HeldStart& held = reset_start_[port];
    held.valid = true;
    held.serial = frame_serial_[port];
    held.copy_lo = copy_end_lo_[size_t(port)];
    held.copy_hi = copy_end_[size_t(port)];
    log().info("port %d reset while frame %" PRIu64 " waits for table copies that end at cycles %" PRIu64 " to %" PRIu64,
               port, held.serial, held.copy_lo, held.copy_hi);
  }
  if (earliest != UINT64_MAX) {
    IrqBit& bit = irq_[size_t(6 + port)];
    if (bit.certain_at >= earliest) {
      bit.certain_at = UINT64_MAX;
      bit.possible = true;
    }
    log().info("port %d reset %" PRIu64 " cycles after a commit-line event, which may not reach the core", port,
               cycle_ - earliest);
  }
  for (int layer = 0; layer < 4; ++layer) {
    FetchSeq& started = pending_[layer];
    if (!started.valid || started.owner != port) continue;
    started.before_reset = true;
    if (current_[layer].valid) {
      history_[layer].push_back(current_[layer]);
      if (history_[layer].size() > 4) history_[layer].pop_front();
    }
    current_[layer] = started;
    pending_[layer] = FetchSeq();
  }
}

// At the first commit-line event after a port reset: a frame started just
// before the reset that read nothing before this event never started, so the
// reads taken for it belong to the new frame, whose plan is the same
void Bench::restart_frames(int port, uint64_t serial, uint64_t event_cycle) {
  for (int layer = 0; layer < 4; ++layer) {
    FetchSeq& old = current_[layer];
    FetchSeq& next = pending_[layer];
    if (!old.valid || old.owner != port || !old.before_reset) continue;
    old.before_reset = false;
    if (old.read_any && old.first_read_cycle + 2 < event_cycle) continue;
    if (!next.valid || next.serial != serial || next.read_any) continue;
    bool same = true;
    for (int p = 0; p < 2; ++p) {
      const auto& a = old.plan.plane[p].bursts;
      const auto& b = next.plan.plane[p].bursts;
      same &= a.size() == b.size() && (a.empty() || (a[0].addr == b[0].addr && a.back().addr == b.back().addr));
    }
    if (!same) continue;
    log().info("layer %d: frame %" PRIu64 " never started, its %zu bursts belong to frame %" PRIu64, layer, old.serial,
               old.issued[0] + old.issued[1], next.serial);
    next.issued = old.issued;
    next.done = old.done;
    next.read_any = old.read_any;
    next.first_read_cycle = old.first_read_cycle;
    history_[layer].push_back(old);
    if (history_[layer].size() > 4) history_[layer].pop_front();
    current_[layer] = next;
    pending_[layer] = FetchSeq();
  }
}

void Bench::frame_start(int port, int parity, uint64_t cycle, uint64_t slack, bool certain, int64_t event) {
  auto expect = std::make_shared<FrameExpect>();
  expect->serial = ++frame_serial_[port];
  expect->parity = parity;
  expect->start_cycle = cycle;
  bool lost = core_reset_active_ || cycle < core_release_cycle_ + kResetAck;
  if (lost || !model().active_output(port).port.enable) {
    expect->all_underflow = true;
  } else {
    for (auto& alt : alts_) expect->models.push_back({alt.id, alt.model});
  }
  expects_[port].push_back(expect);
  if (expects_[port].size() > 4) expects_[port].pop_front();
  uint64_t event_cycle = event >= 0 ? uint64_t(event) : cycle;
  uint64_t due = lost ? 0 : std::max(event_cycle + 2, model().copies_idle(port, event_cycle) + 1);
  if (!core_reset_active_) {
    frame_events_[port].push_back({cycle, certain && !lost});
    uint64_t latency = std::max(kCommitIrqLatency, due > cycle ? due - cycle + kIrqLatency : 0);
    irq_event(6 + port, cycle, latency, certain && !lost);
  }
  if (lost) return;
  due_start_[port] = {due, expect->serial, cycle};
  if (!expect->all_underflow) lead_check(port, *expect, event_cycle);

  // Fetch plans of the layers the output owns; a frame start that follows a
  // commit disabling the output still starts them, though no port shows it
  bool shown = model().active_output(port).port.enable;
  for (int layer = 0; layer < 4; ++layer) {
    const mdp::LayerCfg& cfg = model().active_layer(layer);
    if (cfg.owner != port) continue;
    FetchSeq seq;
    seq.valid = true;
    seq.layer = layer;
    seq.owner = port;
    seq.serial = expect->serial;
    seq.parity = parity;
    seq.start_cycle = cycle;
    seq.start_slack = slack;
    seq.plan = model().fetch(layer, parity);
    seq.cfg = cfg;
    seq.excused = !shown;
    uint32_t low = 0;
    uint32_t high = 0;
    if (seq.plan.plane[0].used && packed_window(cfg, &low, &high)) {
      if ((low != seq.plan.plane[0].window_lo || high != seq.plan.plane[0].window_hi) && !window_noted_) {
        window_noted_ = true;
        log().info("note: the model's surface window 0x%08x-0x%08x of layer %d differs from 0x%08x-0x%08x",
                   seq.plan.plane[0].window_lo, seq.plan.plane[0].window_hi, layer, low, high);
      }
      seq.plan.plane[0].window_lo = low;
      seq.plan.plane[0].window_hi = high;
    }
    if (pending_[layer].valid && !pending_[layer].hit && !pending_[layer].excused &&
        !pending_[layer].plan.plane[0].bursts.empty() && opt.strict_fetch)
      log().error("layer %d fetched nothing of frame %" PRIu64, layer, pending_[layer].serial);
    pending_[layer] = seq;
    released_[layer] = false;
    for (auto& lost : lost_) {
      if (lost.layer == layer && lost.serial < seq.serial && lost.next_start == 0) lost.next_start = cycle + slack;
    }
  }

  // Write-back takes a blender's frame at its start with parity 0
  if (certain && parity == 0) wb_source_start(port, cycle, slack);
}

// Memory side of the lead rule from the AXI model: its longest latency, the
// stalls that can fall in the lead, its R rate and ARREADY rate with their
// random gaps counted twice over, and the bursts owed at the event
LeadMemory Bench::lead_memory(int port, int64_t lead_lines) const {
  LeadMemory memory;
  const AxiConfig& cfg = axi.cfg;
  double extra = 0.0;
  for (int id = 0; id < 4; ++id) extra = std::max(extra, cfg.extra_latency_ns[size_t(id)]);
  memory.latency_ns = std::max(cfg.latency_min_ns, cfg.latency_max_ns) + extra;

  // Stalls that can start inside the lead
  const mdp::PortCfg& shown = alts_.front().model.active_output(port).port;
  double lead_ns = double(lead_lines) * double(shown.htotal / 2) * double(clock_[port_domain(port)].period) / 1000.0;
  if (cfg.stall_ns > 0 && cfg.stall_period_ns > 0)
    memory.stall_ns += cfg.stall_ns * (1.0 + std::floor(lead_ns / cfg.stall_period_ns));
  if (opt.stall_every_lines > 0 && opt.stall_ns > 0) {
    const mdp::PortCfg& first = alts_.front().model.active_output(0).port;
    double every_ns = double(opt.stall_every_lines) * double(std::max(first.htotal / 2, 1)) *
                      double(clock_[port_domain(0)].period) / 1000.0;
    memory.stall_ns += opt.stall_ns * (1.0 + std::floor(lead_ns / every_ns));
  }

  double beats = cfg.bandwidth_gbps > 0 ? std::min(1.0, cfg.bandwidth_gbps * double(opt.core_period_ps) / 32000.0) : 1.0;
  memory.beats_per_cycle = beats * std::max(0.05, 1.0 - 2.0 * cfg.rgap_probability);
  memory.ars_per_cycle =
      cfg.arready_probability >= 1.0 ? 1.0 : std::max(0.1, 2.0 * cfg.arready_probability - 1.0);
  memory.outstanding_beats = axi.beats_owed();
  memory.outstanding_bursts = uint64_t(axi.in_flight());
  for (int layer = 0; layer < 4; ++layer) memory.old_bursts[size_t(layer)] = axi.id_in_flight(uint32_t(layer));
  return memory;
}

// The lead rule of a frame start. The frame a commit starts (or a port start,
// or one that waited for copies) may show underflow only where its lead
// breaks the rule; a frame with no copy is noted when it breaks it.
void Bench::lead_check(int port, FrameExpect& expect, uint64_t event) {
  const mdp::Model& now = model();
  int64_t copy = int64_t(now.copies_idle(port, event)) - 1 - int64_t(event);
  bool first = committed_at_event_[port] || lead_starting_[port] || copy > 0;
  lead_starting_[port] = false;
  if (expect.parity == 1) first = first || lead_first_[port];
  else lead_first_[port] = first;

  const mdp::PortCfg& cfg = now.active_output(port).port;
  const mdp::PortCfg& shown = sink[port]->running() ? sink[port]->cfg() : cfg;
  uint64_t period = clock_[port_domain(port)].period;
  int64_t old_line = int64_t(uint64_t(shown.htotal / 2) * period / opt.core_period_ps);
  int64_t lines = cfg.interlaced ? int64_t(cfg.vtotal0) + cfg.vtotal1 - cfg.commit_line
                                 : int64_t(cfg.vtotal0) - cfg.commit_line;
  LeadRule rule = lead_rule(now, port, expect.parity, copy, lead_memory(port, lines), opt.core_period_ps, period,
                            old_line);
  expect.first = first;
  expect.lead = rule;
  last_lead_[port] = rule;
  if (!rule.valid) return;

  if (first) {
    expect.lead_short = !rule.holds;
    if (rule.holds) {
      ++lead_stats_.met;
      lead_stats_.least_margin = std::min(lead_stats_.least_margin, rule.margin);
    } else {
      ++lead_stats_.broken;
    }
    steady_noted_[port] = false;
    log().info("output %d frame %" PRIu64 "%s after a commit: lead rule %s, %s", port, expect.serial,
               expect.parity ? " field 1" : "", rule.holds ? "met" : "broken", rule.str().c_str());
  } else if (!rule.holds) {
    ++lead_stats_.steady_broken;
    if (!steady_noted_[port])
      log().info("output %d: a frame start with no copy breaks the lead rule, %s", port, rule.str().c_str());
    steady_noted_[port] = true;
  }
}

// An event that comes while the previous event's frame start still waits for
// the output's copies: both frame starts come in one cycle once the copies
// end, so the earlier frame is never composed and shows the underflow color
void Bench::merge_start(int port, uint64_t event) {
  DueStart& due = due_start_[port];
  if (due.serial == 0) return;
  int64_t gap = int64_t(due.cycle) - int64_t(event + 1);
  if (gap > -int64_t(kUnsure) && gap < int64_t(kUnsure))
    log().error("output %d: an event at cycle %" PRIu64 " comes %" PRId64
                " cycles from the frame start it would share, too close to predict",
                port, event, gap);
  if (gap <= 0) return;
  for (auto& expect : expects_[port]) {
    if (expect->serial != due.serial) continue;
    if (expect->first && expect->lead.valid) --(expect->lead_short ? lead_stats_.broken : lead_stats_.met);
    expect->all_underflow = true;
    expect->models.clear();
    expect->hits.clear();
  }
  for (int layer = 0; layer < 4; ++layer) {
    for (FetchSeq* seq : {&current_[layer], &pending_[layer]}) {
      if (seq->valid && seq->owner == port && seq->serial == due.serial) seq->excused = true;
    }
  }
  auto& events = frame_events_[port];
  for (auto it = events.begin(); it != events.end(); ++it) {
    if (it->cycle == due.noted) {
      events.erase(it);
      break;
    }
  }
  IrqBit& bit = irq_[size_t(6 + port)];
  bit.certain_at = UINT64_MAX;
  bit.possible = true;
  ++lead_stats_.merged;
  log().info("output %d: the event at cycle %" PRIu64 " comes before frame %" PRIu64
             " has started (at cycle %" PRIu64 " after the copies), so the two share one frame start",
             port, event, due.serial, due.cycle);
  due.serial = 0;
}

void Bench::sink_frame(int port, int parity, const mdp::Frame& frame, const mdp::PortCfg& cfg) {
  mon_frame(port, parity, frame, cfg);
  if (!opt.check_frames) {
    FrameExpect expect;
    if (!expects_[port].empty()) {
      expect = *expects_[port].front();
      expects_[port].pop_front();
    }
    ++frames_checked_[port];
    if (on_frame) on_frame(port, expect, frame);
    return;
  }
  if (expects_[port].empty()) {
    log().error("port %d: a frame was shown without a frame start", port);
    return;
  }
  auto expect = expects_[port].front();
  expects_[port].pop_front();
  if (expect->parity != parity)
    log().error("port %d: field %d shown where field %d was started", port, parity, expect->parity);
  check_frame(port, *expect, frame, cfg);
  if (on_frame) on_frame(port, *expect, frame);
}

// Result of a frame displayed whole, its interrupts and a read of CRC_RESULT
// once it has surely been written
void Bench::mon_frame(int port, int parity, const mdp::Frame& frame, const mdp::PortCfg& cfg) {
  uint64_t latest = cycle_ + port_to_core(port, kResultPortClocks + 1) + kResultCoreClocks + kResultMargin;
  const MonEntry* entry = mon.frame(port, parity, frame, cfg, cycle_, latest);
  if (!entry) return;
  bool certain = !entry->may_be_lost;
  if (entry->result.mismatch) irq_event(18 + port, cycle_, latest - cycle_, certain);
  if (entry->result.frozen) irq_event(20 + port, cycle_, latest - cycle_, certain);
  if (!opt.mon_reads) return;
  ApbOp op;
  op.addr = MDP_CRC_RESULT(port);
  op.not_before = latest + 1;
  op.done = [this](const ApbOp& done, const ApbResult& result) { apb_done(done, result); };
  enqueue(op);
}

void Bench::sink_line(int port, int frame_line, uint64_t time_ps) {
  ++lines_seen_[port];
  wb_source_line(port, frame_line);
  if (port == 0 && opt.stall_every_lines > 0 && opt.stall_ns > 0 &&
      frame_line % opt.stall_every_lines == opt.stall_line % opt.stall_every_lines) {
    axi.stall(time_ps, uint64_t(opt.stall_ns * 1000.0));
  }
}

void Bench::sink_state(int port, bool running, uint64_t /*time_ps*/) {
  port_running_[port] = running;
  if (!running) expects_[port].clear();
  port_state_cycle_[port] = cycle_;
}

void Bench::check_frame(int port, FrameExpect& expect, const mdp::Frame& frame, const mdp::PortCfg& cfg) {
  ++frames_checked_[port];
  uint32_t underflow_color = cfg.underflow_color & 0x3FFFFFFF;
  int64_t underflow = 0;
  std::string why;
  bool ok = true;

  bool blank = true;
  for (size_t i = 0; i < frame.pixels.size() && blank; ++i) blank = frame.pixels[i] == underflow_color;
  if (expect.tolerant && blank) {
    underflow = int64_t(frame.width) * frame.height;
  } else if (expect.all_underflow) {
    for (int y = 0; y < frame.height && ok; ++y) {
      for (int x = 0; x < frame.width; ++x) {
        if (frame.at(x, y) != underflow_color) {
          why = strf("pixel (%d, %d) is 0x%08x, expected the underflow color 0x%08x", x, y, frame.at(x, y),
                     underflow_color);
          ok = false;
          break;
        }
      }
    }
    underflow = int64_t(frame.width) * frame.height;
  } else {
    // Each live alternative is judged by its own model at the frame start,
    // or by the one it was forked from after the frame started
    std::vector<int> passing;
    std::vector<int> failing;
    std::string first_why;
    int64_t first_underflow = 0;
    for (auto& candidate : expect.models) {
      int64_t count = 0;
      std::string reason;
      if (check_against(candidate.second, port, expect, frame, underflow_color, &count, &reason)) {
        if (passing.empty()) underflow = count;
        passing.push_back(candidate.first);
      } else {
        failing.push_back(candidate.first);
        if (first_why.empty()) {
          first_why = reason;
          first_underflow = count;
        }
      }
      if (alts_.size() == 1 && expect.models.size() == 1) break;
    }
    std::vector<int> keep;
    for (const auto& alt : alts_) {
      for (int id : alt.lineage) {
        if (std::find(passing.begin(), passing.end(), id) != passing.end()) {
          keep.push_back(alt.id);
          break;
        }
        if (std::find(failing.begin(), failing.end(), id) != failing.end()) break;
      }
    }
    if (keep.empty()) {
      ok = false;
      why = first_why.empty() ? "no alternative matches" : first_why;
      underflow = first_underflow;
    } else if (keep.size() < alts_.size()) {
      prune(keep, strf("frame %" PRIu64 " of port %d", expect.serial, port).c_str());
    }
  }

  // Underflow pixels are known only in a frame that matched. A frame cut by a
  // core reset showed some of them while the core was in reset, so they bound
  // UNDERFLOW_COUNT from above only and need not raise UNDERFLOW.
  if (ok) {
    underflow_total_[port] += uint64_t(underflow);
    (expect.tolerant ? underflow_unknown_ : underflow_since_clear_)[port] += uint64_t(underflow);
    if (underflow > 0) irq_event(8 + port, cycle_, kIrqLatency, !expect.tolerant);
  } else {
    underflow_unknown_[port] += uint64_t(frame.width) * uint64_t(frame.height);
    irq_event(8 + port, cycle_, kIrqLatency, false);
  }
  if (ok && underflow > 0 && !expect.all_underflow && !expect.tolerant && !opt.allow_underflow[port]) {
    if (expect.lead_short) {
      ++lead_stats_.accepted;
      log().info("port %d frame %" PRIu64 ": %" PRId64 " underflow pixels accepted, its lead breaks the rule",
                 port, expect.serial, underflow);
    } else {
      ok = false;
      why = strf("%" PRId64 " underflow pixels", underflow);
      if (expect.first && expect.lead.valid)
        why += strf(" in the first frame after a commit, whose lead meets the rule by %" PRId64 " cycles",
                    expect.lead.margin);
    }
  }

  std::string hits;
  for (const auto& hit : expect.hits) hits += strf(" L%d%s", hit.layer, hit.certain ? "" : "?");
  if (!ok) {
    ++frames_bad_[port];
    log().error("port %d frame %" PRIu64 " (field %d): %s", port, expect.serial, expect.parity, why.c_str());
  } else {
    log().info("port %d frame %" PRIu64 "%s ok%s%s%s", port, expect.serial, expect.parity ? " field 1" : "",
               expect.all_underflow ? " (underflow color)" : "",
               underflow && !expect.all_underflow ? strf(", %" PRId64 " underflow pixels", underflow).c_str() : "",
               hits.empty() ? "" : (", hits:" + hits).c_str());
  }
}

// Where a frame differs from the expected one, and which layers cover it
std::string Bench::describe_difference(const mdp::Model& model, int port, const mdp::Frame& want,
                                       const mdp::Frame& frame) const {
  if (want.width != frame.width || want.height != frame.height)
    return strf(" (frame %dx%d, expected %dx%d)", frame.width, frame.height, want.width, want.height);
  int64_t count = 0;
  int x0 = frame.width, y0 = frame.height, x1 = -1, y1 = -1;
  for (int y = 0; y < frame.height; ++y) {
    for (int x = 0; x < frame.width; ++x) {
      if (frame.at(x, y) == want.at(x, y)) continue;
      ++count;
      x0 = std::min(x0, x);
      y0 = std::min(y0, y);
      x1 = std::max(x1, x);
      y1 = std::max(y1, y);
    }
  }
  std::string text = strf(" (%" PRId64 " pixels differ in columns %d-%d, lines %d-%d", count, x0, x1, y0, y1);
  for (int layer = 0; layer < 4; ++layer) {
    const mdp::LayerCfg& cfg = model.active_layer(layer);
    if (cfg.owner != port || !cfg.vis) continue;
    text += strf("; layer %d covers %" PRId64 "-%" PRId64 ", %" PRId64 "-%" PRId64, layer, cfg.vis_x0, cfg.vis_x1 - 1,
                 cfg.vis_y0, cfg.vis_y1 - 1);
  }
  return text + ")";
}

bool Bench::check_against(const mdp::Model& model, int port, FrameExpect& expect, const mdp::Frame& frame,
                          uint32_t underflow_color, int64_t* underflow, std::string* why) {
  const SparseMemory& mem = axi.mem;

  // Forget table uses of evaluations made before this check, such as a test's preview
  model.clear_unwritten_use();

  // Layers hit in this frame that the output shows
  std::vector<int> layers;
  std::vector<bool> certain;
  std::vector<int64_t> limit;
  for (const auto& hit : expect.hits) {
    const mdp::LayerCfg& cfg = model.active_layer(hit.layer);
    if (cfg.owner != port || !cfg.vis) continue;
    auto found = std::find(layers.begin(), layers.end(), hit.layer);
    size_t index = size_t(found - layers.begin());
    if (found == layers.end()) {
      layers.push_back(hit.layer);
      certain.push_back(false);
      limit.push_back(cfg.vis_w() * cfg.vis_h());
    }
    if (hit.certain) {
      certain[index] = true;
      limit[index] = std::min(limit[index], hit.limit);
    }
  }

  if (layers.empty()) {
    mdp::Frame want = model.compose(port, expect.parity, mem);
    check_table_use(model);
    mdp::FrameCheck result = mdp::check_frame(want, frame, underflow_color);
    *underflow = result.underflow_pixels;
    if (!result.ok) *why = result.message + describe_difference(model, port, want, frame);
    return result.ok;
  }

  // Compose every combination of hit layers shown as fill from their first pixel
  size_t count = layers.size();
  size_t combos = size_t(1) << count;
  std::vector<mdp::Frame> wants(combos);
  for (size_t combo = 0; combo < combos; ++combo) {
    mdp::Hits hits;
    for (size_t i = 0; i < count; ++i) {
      if (combo & (size_t(1) << i)) hits.from[size_t(layers[i])] = 0;
    }
    wants[combo] = model.compose(port, expect.parity, mem, hits);
  }
  check_table_use(model);
  std::vector<uint32_t> with_layer(count, 0);
  for (size_t i = 0; i < count; ++i) {
    for (size_t combo = 0; combo < combos; ++combo) {
      if (combo & (size_t(1) << i)) with_layer[i] |= 1u << combo;
    }
  }
  std::vector<int64_t> low(count, 0);
  std::vector<int64_t> high(count, INT64_MAX);

  *underflow = 0;
  int width = frame.width;
  for (int y = 0; y < frame.height; ++y) {
    int tail = width;
    while (tail > 0 && frame.at(tail - 1, y) == underflow_color) --tail;
    bool starved = false;
    for (int x = 0; x < width; ++x) {
      if (starved) {
        ++*underflow;
        continue;
      }
      uint32_t value = frame.at(x, y);
      uint32_t match = 0;
      for (size_t combo = 0; combo < combos; ++combo) {
        if (wants[combo].at(x, y) == value) match |= 1u << combo;
      }
      if (!match) {
        if (x >= tail) {
          starved = true;
          ++*underflow;
          continue;
        }
        *why = strf("pixel (%d, %d) is 0x%08x, expected 0x%08x, or 0x%08x with every hit layer filled", x, y, value,
                    wants[0].at(x, y), wants[combos - 1].at(x, y));
        return false;
      }
      for (size_t i = 0; i < count; ++i) {
        const mdp::LayerCfg& cfg = model.active_layer(layers[i]);
        if (x < cfg.vis_x0 || x >= cfg.vis_x1 || y < cfg.vis_y0 || y >= cfg.vis_y1) continue;
        int64_t index = (y - cfg.vis_y0) * cfg.vis_w() + (x - cfg.vis_x0);
        if ((match & ~with_layer[i]) == 0) high[i] = std::min(high[i], index);
        if ((match & with_layer[i]) == 0) low[i] = std::max(low[i], index + 1);
      }
    }
  }

  for (size_t i = 0; i < count; ++i) {
    if (low[i] > high[i]) {
      *why = strf("layer %d shows its own pixel %" PRId64 " after fill at pixel %" PRId64, layers[i], low[i] - 1,
                  high[i]);
      return false;
    }
    if (certain[i] && low[i] > limit[i]) {
      *why = strf("layer %d shows pixel %" PRId64 " from memory, but its data from pixel %" PRId64
                  " on was lost to a bus error",
                  layers[i], low[i] - 1, limit[i]);
      return false;
    }
    log().debug("layer %d fill from pixel %" PRId64 " to %" PRId64, layers[i], low[i], high[i]);
  }
  return true;
}

// Fetch tracking

bool Bench::first_read(int layer, uint64_t serial, uint64_t* cycle) const {
  std::vector<const FetchSeq*> seqs = {&current_[size_t(layer)], &pending_[size_t(layer)]};
  for (const auto& old : history_[size_t(layer)]) seqs.push_back(&old);
  for (const FetchSeq* seq : seqs) {
    if (!seq->valid || seq->serial != serial || !seq->read_any) continue;
    *cycle = seq->first_read_cycle;
    return true;
  }
  return false;
}

FetchSeq* Bench::find_seq(int layer, uint64_t serial) {
  if (current_[layer].valid && current_[layer].serial == serial) return &current_[layer];
  for (auto& seq : history_[layer]) {
    if (seq.serial == serial) return &seq;
  }
  return nullptr;
}

uint64_t Bench::on_ar(const ReadBurst& burst) {
  int layer = int(burst.id);
  if (layer > 3) return 0;

  // ARQOS is one of the two programmed read values
  uint32_t qos = model().apb_read(MDP_QOS).data;
  if (burst.qos != (qos & 0xF) && burst.qos != ((qos >> 4) & 0xF))
    log().error("AR 0x%08x: ARQOS %u, programmed normal %u and urgent %u", burst.addr, burst.qos, qos & 0xF,
                (qos >> 4) & 0xF);

  auto next_burst = [&](FetchSeq& seq, int* plane) {
    if (!seq.valid) return false;
    for (int p = 0; p < 2; ++p) {
      const auto& list = seq.plan.plane[p].bursts;
      size_t at = seq.issued[size_t(p)];
      if (at < list.size() && list[at].addr == burst.addr && list[at].beats == burst.beats) {
        *plane = p;
        return true;
      }
    }
    return false;
  };
  int plane_current = 0;
  int plane_pending = 0;
  bool match_current = next_burst(current_[layer], &plane_current);
  bool match_pending = next_burst(pending_[layer], &plane_pending);
  bool pending_due = pending_[layer].valid && cycle_ > pending_[layer].start_cycle + pending_[layer].start_slack + 100;

  FetchSeq* seq = nullptr;
  int plane = 0;
  if (match_pending && (pending_due || !match_current)) {
    FetchSeq& old = current_[layer];
    if (old.valid) {
      if (!old.complete() && !old.hit && !old.excused && opt.strict_fetch) {
        log().error("layer %d fetched %zu of %zu bursts of frame %" PRIu64 " before the next frame started", layer,
                    old.issued[0] + old.issued[1], old.plan.plane[0].bursts.size() + old.plan.plane[1].bursts.size(),
                    old.serial);
      }
      history_[layer].push_back(old);
      if (history_[layer].size() > 4) history_[layer].pop_front();
    }
    current_[layer] = pending_[layer];
    pending_[layer] = FetchSeq();
    seq = &current_[layer];
    plane = plane_pending;
  } else if (match_current) {
    seq = &current_[layer];
    plane = plane_current;
  }

  if (!seq) {
    std::string expected;
    for (FetchSeq* candidate : {&current_[layer], &pending_[layer]}) {
      if (!candidate->valid) continue;
      for (int p = 0; p < 2; ++p) {
        const auto& list = candidate->plan.plane[p].bursts;
        size_t at = candidate->issued[size_t(p)];
        if (at < list.size())
          expected += strf(" frame %" PRIu64 " plane %d burst %zu at 0x%08x (%d beats);", candidate->serial, p, at,
                           list[at].addr, list[at].beats);
        const auto& plan = candidate->plan.plane[p];
        if (plan.used && !mdp::burst_in_window(plan, burst.addr, burst.beats))
          expected += strf(" outside the %swindow 0x%08x-0x%08x of frame %" PRIu64 " plane %d;",
                           plan.tiled ? "tiled " : "", plan.window_lo, plan.window_hi, candidate->serial, p);
      }
    }
    log().error("AR 0x%08x (%d beats) of layer %d is not the next burst of its plane:%s", burst.addr, burst.beats,
                layer, expected.empty() ? " no frame of this layer is being fetched" : expected.c_str());
    return 0;
  }

  if (released_[layer] && cycle_ > released_cycle_[layer] + kStopSlack)
    log().error("AR 0x%08x of layer %d after a commit released the layer", burst.addr, layer);
  if (seq->hit && !seq->hit_unsure && cycle_ > seq->hit_cycle + kStopSlack)
    log().error("AR 0x%08x of layer %d %" PRIu64 " cycles after a bus error hit it", burst.addr, layer,
                cycle_ - seq->hit_cycle);
  const auto& window = seq->plan.plane[plane];
  if ((burst.addr & 0xFFFu) + 32u * uint32_t(burst.beats) > 0x1000u)
    log().error("AR 0x%08x (%d beats) of layer %d crosses a 4 KB boundary", burst.addr, burst.beats, layer);
  if (!mdp::burst_in_window(window, burst.addr, burst.beats)) {
    if (window.tiled) {
      log().error("AR 0x%08x (%d beats) of layer %d is not a whole tile of its window, tiles %" PRId64 " to %" PRId64
                  " by rows %" PRId64 " to %" PRId64 " from 0x%08x, pitch %u",
                  burst.addr, burst.beats, layer, window.tile_x0, window.tile_x1, window.tile_y0, window.tile_y1,
                  window.base, window.pitch);
    } else {
      log().error("AR 0x%08x of layer %d outside its surface window 0x%08x-0x%08x", burst.addr, layer,
                  window.window_lo, window.window_hi);
    }
  }
  if (!seq->read_any) {
    seq->read_any = true;
    seq->first_read_cycle = burst.accept_cycle;
  }
  size_t index = seq->issued[size_t(plane)]++;
  log().debug("AR 0x%08x (%d beats) layer %d frame %" PRIu64 " plane %d burst %zu", burst.addr, burst.beats, layer,
              seq->serial, plane, index);
  return encode_tag(layer, seq->serial, plane, index);
}

void Bench::on_burst_done(const ReadBurst& burst, bool ok) {
  log().debug("burst 0x%08x of ID %u retired%s", burst.addr, burst.id, ok ? "" : " with its fault");
  if (!(burst.tag & kTagValid) || !ok) return;
  FetchSeq* seq = find_seq(tag_layer(burst.tag), tag_serial(burst.tag));
  if (!seq) return;
  size_t& done = seq->done[size_t(tag_plane(burst.tag))];
  done = std::max(done, tag_index(burst.tag) + 1);
}

int64_t Bench::first_missing_pixel(const FetchSeq& seq) const {
  const mdp::LayerCfg& cfg = seq.cfg;
  int64_t pixels = cfg.vis_w() * cfg.vis_h();
  if (!cfg.vis || mdp::format_is_yuv(cfg.fmt) || cfg.scale_en) return pixels;
  const auto& bursts = seq.plan.plane[0].bursts;
  if (seq.done[0] >= bursts.size()) return pixels;

  // A rotated window row is a line: the first row whose strip lacks the
  // burst, from the first sample of the missing tile
  if (cfg.rotated()) {
    const mdp::StripWalk& walk = cfg.walk[0];
    if (cfg.field_fetch || walk.tiles <= 0) return pixels;
    const int64_t strip = int64_t(seq.done[0]) / walk.tiles;
    const int64_t tile = int64_t(seq.done[0]) % walk.tiles;
    const int64_t row = std::max<int64_t>(0, 2 * strip - walk.line_first);
    if (row >= cfg.vis_h()) return pixels;
    const int64_t t = mdp::tile_rows(cfg.fmt, 0);
    const int64_t column = tile == 0 ? 0 : tile * t - walk.head / mdp::tile_element(cfg.fmt, 0);
    return row * cfg.vis_w() + std::min(column, cfg.vis_w());
  }
  int64_t addr = bursts[seq.done[0]].addr;
  int64_t bpp = mdp::format_bytes(cfg.fmt);
  for (int64_t row = 0; row < cfg.vis_h(); ++row) {
    int64_t surface_row = cfg.src_y + (cfg.field_fetch ? 2 * row + seq.parity : row);
    int64_t row_start = int64_t(cfg.base[0]) + surface_row * int64_t(cfg.pitch[0]);
    int64_t first = row_start + cfg.src_x * bpp;
    int64_t end = first + cfg.vis_w() * bpp;
    if (end <= addr) continue;
    int64_t column = addr <= first ? 0 : (addr - row_start) / bpp - cfg.src_x;
    return row * cfg.vis_w() + std::max<int64_t>(0, column);
  }
  return pixels;
}

void Bench::record_hit(int port, uint64_t serial, const HitRecord& hit) {
  wb_record_hit(port, serial, hit);
  for (auto& expect : expects_[port]) {
    if (expect->serial == serial) {
      expect->hits.push_back(hit);
      return;
    }
  }
  log().debug("hit of layer %d in frame %" PRIu64 " of port %d after the frame was shown", hit.layer, serial, port);
}

void Bench::on_fault(const ReadBurst* burst, Fault kind, uint32_t id, uint64_t cycle) {
  ++faults_injected_;
  int layer = int(id);
  if (layer > 3) {
    log().info("%s with ID %d, which names no layer", fault_name(kind), layer);
    return;
  }

  // Nothing is counted when the beat comes: the design drops it and waits
  if (kind == Fault::kOtherId) {
    if (burst->fault.rid < 4 || burst->fault.rid > 7)
      log().error("the harness follows a lost last beat only with an RID of 4 to 7, not %u", burst->fault.rid);
    uint64_t serial = (burst->tag & kTagValid) ? tag_serial(burst->tag) : 0;
    lost_.push_back({layer, serial, std::max(axi.last_beat_cycle(id), axi.last_ar_cycle(id)), 0});
    log().info("last beat of the burst at 0x%08x of layer %d, frame %" PRIu64 ", returned with RID %u", burst->addr,
               layer, serial, burst->fault.rid);
    return;
  }

  // The frame the fault belongs to
  FetchSeq* seq = nullptr;
  if (burst && (burst->tag & kTagValid)) {
    seq = find_seq(layer, tag_serial(burst->tag));
  } else if (!burst) {
    // A layer of write-back has no port frame for the stray to fall in
    bool wb_pending = pending_[layer].valid && pending_[layer].owner >= kPorts;
    if (pending_[layer].valid &&
        (wb_pending ||
         cycle > pending_[layer].start_cycle + std::max(pending_[layer].start_slack, kCommitLatency + kUnsure)))
      seq = &pending_[layer];
    else if (current_[layer].valid) seq = &current_[layer];
    else if (pending_[layer].valid) seq = &pending_[layer];
  }

  bool count_certain = true;
  // A burst whose layer started its next frame well before the fault came
  // back belongs to an older epoch: counted, but it hits no frame
  FetchSeq* next = nullptr;
  if (burst && seq) {
    next = find_seq(layer, seq->serial + 1);
    if (!next && pending_[layer].valid && pending_[layer].serial == seq->serial + 1) next = &pending_[layer];
  }
  if (next && cycle > next->start_cycle + next->start_slack + kCommitLatency + kUnsure) {
    log().info("%s on layer %d for frame %" PRIu64 " came back after frame %" PRIu64 " started: counted, no hit",
               fault_name(kind), layer, seq->serial, next->serial);
  } else if (!seq) {
    log().info("%s hits layer %d, which fetches no frame now", fault_name(kind), layer);
  } else if (seq->owner >= kPorts) {
    // Write-back's layers are not shown on a port
    log().info("%s hits layer %d, owned by write-back", fault_name(kind), layer);
    HitRecord hit;
    hit.layer = layer;
    hit.why = fault_name(kind);
    uint64_t issued = burst ? burst->accept_cycle : cycle;
    hit.certain = burst && issued > seq->start_cycle + seq->start_slack;
    hit.limit = first_missing_pixel(*seq);
    wb_layer_hit(*seq, hit);
    seq->hit = true;
    seq->hit_cycle = cycle;
  } else {
    int port = seq->owner;
    uint64_t newest = frame_serial_[port];
    HitRecord hit;
    hit.layer = layer;
    hit.why = fault_name(kind);
    // Certain only once the design's frame start has surely passed, for the
    // burst's issue as well as for the fault
    // A stray beat races the design's frame start, which lags the port event
    uint64_t issued = burst ? burst->accept_cycle : cycle;
    uint64_t slack = burst ? seq->start_slack : std::max(seq->start_slack, kCommitLatency + kUnsure);
    if (seq->serial == newest && issued > seq->start_cycle + slack) {
      hit.certain = true;
      hit.limit = first_missing_pixel(*seq);
      seq->hit = true;
      seq->hit_unsure = false;
      seq->hit_cycle = cycle;
      record_hit(port, seq->serial, hit);
      log().info("%s hits layer %d in frame %" PRIu64 " of port %d, fill from pixel %" PRId64 " at the latest",
                 fault_name(kind), layer, seq->serial, port, hit.limit);
    } else {
      // Near or after the next frame start: either frame may take it
      hit.certain = false;
      count_certain = false;
      record_hit(port, seq->serial, hit);
      record_hit(port, newest, hit);
      // Mark the newest frame as possibly hit
      // A frame's first burst may go out right after its start (the interface
      // specification, section Fetch, Frame start), so when the burst's own
      // frame is already the newest, that frame may have taken the hit
      FetchSeq* newest_seq = seq->serial == newest ? seq : &pending_[layer];
      if (newest_seq->valid && !newest_seq->hit) {
        newest_seq->hit = true;
        newest_seq->hit_unsure = true;
        newest_seq->hit_cycle = cycle;
      }
      log().info("%s on layer %d near the start of frame %" PRIu64 " of port %d: the hit may fall in either frame",
                 fault_name(kind), layer, newest, port);
    }
  }
  bus_errors_[size_t(layer)].push_back({cycle, count_certain});
  irq_event(10 + layer, cycle, kIrqLatency, count_certain);
}

// A burst whose last beat was lost is forgotten once its layer has had
// neither a beat nor an AR handshake for kLostCycles. It belongs to an older
// epoch when a frame start of the layer came before that; otherwise it is a
// counted error and a hit, which the harness takes as possible only.
void Bench::lost_pre_edge() {
  for (auto it = lost_.begin(); it != lost_.end();) {
    // Restart the time at each beat or handshake of the layer until it runs
    // out. A layer held by an older epoch issues within a few cycles of the
    // time-out, and that request must not start it again.
    uint32_t id = uint32_t(it->layer);
    uint64_t latest = std::max(axi.last_beat_cycle(id), axi.last_ar_cycle(id));
    if (latest > it->quiet_from && latest <= it->quiet_from + kLostCycles) it->quiet_from = latest;
    uint64_t quiet_from = it->quiet_from;
    if (cycle_ <= quiet_from + kLostCycles + kLostSlack) {
      ++it;
      continue;
    }
    ++lost_forgotten_;
    uint64_t forget = quiet_from + kLostCycles;
    if (it->serial != 0 && it->next_start != 0 && it->next_start + kCommitLatency + kUnsure < forget) {
      ++lost_older_epoch_;
      log().info("lost burst of layer %d, frame %" PRIu64 ", forgotten at about cycle %" PRIu64
                 " after the next frame started by cycle %" PRIu64 ": no count, no hit",
                 it->layer, it->serial, forget, it->next_start);
    } else {
      log().info("lost burst of layer %d, frame %" PRIu64 ", forgotten at about cycle %" PRIu64
                 ": a count and a hit may follow",
                 it->layer, it->serial, forget);
      bus_errors_[size_t(it->layer)].push_back({forget, false});
      irq_event(10 + it->layer, forget, kIrqLatency, false);
      FetchSeq* seq = it->serial != 0 ? find_seq(it->layer, it->serial) : nullptr;
      if (seq && seq->owner < kPorts) {
        HitRecord hit;
        hit.layer = it->layer;
        hit.why = "lost burst";
        record_hit(seq->owner, seq->serial, hit);
        record_hit(seq->owner, frame_serial_[seq->owner], hit);
        seq->hit = true;
        seq->hit_unsure = true;
        seq->hit_cycle = forget;
      }
    }
    it = lost_.erase(it);
  }
}

FaultPlan Bench::choose_fault(const ReadBurst& burst) {
  FaultPlan plan;
  int layer = int(burst.id);
  if (layer > 3 || !(burst.tag & kTagValid)) return plan;
  uint64_t serial = tag_serial(burst.tag);
  FetchSeq* seq = find_seq(layer, serial);
  if (!seq || seq->hit || last_fault_serial_[size_t(layer)] == serial + 1) return plan;
  if (seq->owner < kPorts && serial != frame_serial_[seq->owner]) return plan;
  if (!wb_fault_allowed(*seq)) return plan;

  bool take = false;
  for (auto it = directed_.begin(); it != directed_.end(); ++it) {
    if (it->layer != layer || cycle_ < it->after) continue;
    if (it->plane >= 0 && it->plane != tag_plane(burst.tag)) continue;
    if (it->plan.kind == Fault::kEarlyLast && burst.beats < 2) continue;
    if (it->last_burst && tag_index(burst.tag) + 1 != seq->plan.plane[tag_plane(burst.tag)].bursts.size()) continue;
    plan = it->plan;
    directed_.erase(it);
    take = true;
    break;
  }
  // Random faults only where the frame they hit is known
  bool settled = burst.accept_cycle > seq->start_cycle + seq->start_slack;
  if (!take && settled && faults.burst_probability > 0 && faults.layers[size_t(layer)] &&
      rng.chance(faults.burst_probability)) {
    std::vector<Fault> kinds;
    if (faults.slverr) kinds.push_back(Fault::kSlverr);
    if (faults.decerr) kinds.push_back(Fault::kDecerr);
    if (faults.early_last && burst.beats >= 2) kinds.push_back(Fault::kEarlyLast);
    if (faults.late_last) kinds.push_back(Fault::kLateLast);
    if (!kinds.empty()) {
      plan.kind = rng.pick(kinds);
      plan.beat = faults.last_beat_only ? burst.beats - 1 : int(rng.range(0, burst.beats - 1));
      plan.extra = int(rng.range(1, 2));
      take = true;
    }
  }
  if (!take) return plan;
  if (plan.kind == Fault::kEarlyLast) plan.beat = std::min(plan.beat, burst.beats - 2);
  if (plan.kind == Fault::kSlverr || plan.kind == Fault::kDecerr) plan.beat = std::min(plan.beat, burst.beats - 1);
  if (plan.kind == Fault::kLateLast && plan.extra < 1) plan.extra = 1;
  if (plan.kind == Fault::kOtherId) plan.beat = burst.beats - 1;
  last_fault_serial_[size_t(layer)] = serial + 1;
  log().info("fault planned: %s on beat %d of the burst at 0x%08x (%d beats) of layer %d, frame %" PRIu64,
             fault_name(plan.kind), plan.beat, burst.addr, burst.beats, layer, serial);
  return plan;
}

void Bench::inject_fault(int layer, FaultPlan plan, uint64_t after_cycle, int plane, bool last_burst) {
  directed_.push_back({layer, plan, after_cycle, plane, last_burst});
}

// Status registers

void Bench::irq_event(int bit, uint64_t cycle, uint64_t latency, bool certain) {
  IrqBit& state = irq_[size_t(bit)];
  state.any = true;
  state.last_event = std::max(state.last_event, cycle);
  if (certain) state.certain_at = std::min(state.certain_at, cycle + latency);
  else state.possible = true;
}

void Bench::check_read(uint32_t addr, const ApbResult& result) {
  uint64_t now = result.cycle;
  uint32_t value = result.rdata;

  if (addr == MDP_IRQ_STATUS) {
    // STARVE bits follow the buffer's state, which the harness does not model
    for (int bit = 0; bit < 22; ++bit) {
      bool set = (value >> bit) & 1u;
      const IrqBit& state = irq_[size_t(bit)];
      bool underflow_bit = bit == 8 || bit == 9;
      if (!set && state.certain_at <= now) log().error("IRQ_STATUS bit %d clear, its event happened", bit);
      if (set && !state.any && !state.possible && !underflow_bit)
        log().error("IRQ_STATUS bit %d set without its event", bit);
    }
    if (value >> 26) log().error("IRQ_STATUS reserved bits set: 0x%08x", value);
    return;
  }
  for (int port = 0; port < kPorts; ++port) {
    if (addr == MDP_UNDERFLOW_COUNT(port)) {
      uint64_t low = underflow_since_clear_[port];
      uint64_t high = low + underflow_unknown_[port] +
                      (port_running_[port] ? uint64_t(sink[port]->cfg().hact) * uint64_t(sink[port]->cfg().vact) : 0);
      if (value < low || value > high)
        log().error("UNDERFLOW_COUNT%d reads %u, the port showed %" PRIu64 " underflow pixels", port, value, low);
      return;
    }
    if (addr == MDP_FRAME_COUNT(port)) {
      uint64_t low = 0;
      uint64_t high = 0;
      for (auto event : frame_events_[port]) {
        ++high;
        if (event.certain && event.cycle + kCommitIrqLatency <= now) ++low;
      }
      if (value < uint32_t(low) || value > uint32_t(high))
        log().error("FRAME_COUNT%d reads %u, expected %" PRIu64 " to %" PRIu64, port, value, low, high);
      return;
    }
    if (addr == MDP_CRC_RESULT(port)) {
      std::string expected;
      bool strict = false;
      if (!mon.check_read(port, value, now, &expected, &strict))
        log().error("CRC_RESULT%d reads 0x%08x, expected %s", port, value, expected.c_str());
      return;
    }
  }
  for (int layer = 0; layer < 4; ++layer) {
    if (addr != MDP_BUS_ERROR_COUNT(layer)) continue;
    uint64_t low = 0;
    uint64_t high = 0;
    for (auto event : bus_errors_[size_t(layer)]) {
      ++high;
      if (event.certain && event.cycle + kIrqLatency <= now) ++low;
    }
    if (value < low || value > high)
      log().error("BUS_ERROR_COUNT%d reads %u, expected %" PRIu64 " to %" PRIu64, layer, value, low, high);
    return;
  }
  if (addr == MDP_WB_STATUS) wb_check_read(addr, result);
  if (addr == MDP_COMMIT_STATUS) {
    for (int port = 0; port < kPorts; ++port) {
      bool bit = (value & MDP_COMMIT_STATUS_RUNNING(port)) != 0;
      if (cycle_ < port_state_cycle_[port] + 3000 || core_reset_active_) continue;
      if (bit != port_running_[port])
        log().error("COMMIT_STATUS port %d running bit %d, the port is %s", port, bit,
                    port_running_[port] ? "running" : "idle");
    }
    wb_check_read(addr, result);
  }
}

void Bench::check_status() {
  read(MDP_IRQ_STATUS);
  read(MDP_COMMIT_STATUS);
  read(MDP_GO);
  read(MDP_ACTIVE_OWNERS);
  for (int owner = 0; owner < 3; ++owner) read(MDP_REJECT_CAUSE(owner));
  for (int port = 0; port < kPorts; ++port) {
    read(MDP_UNDERFLOW_COUNT(port));
    read(MDP_FRAME_COUNT(port));
    read(MDP_CRC_RESULT(port));
  }
  for (int layer = 0; layer < 4; ++layer) read(MDP_BUS_ERROR_COUNT(layer));
  read(MDP_WB_STATUS);
}

// Programs

uint32_t Bench::alloc(uint32_t bytes) {
  uint32_t base = next_surface_;
  next_surface_ += ((bytes + 4095u) & ~4095u) + 4096u;
  return base;
}

void Bench::program_output(int out, const OutputSetup& setup) {
  for (const auto& write_op : output_writes(out, setup)) write(write_op.first, write_op.second);
}

void Bench::program_layer(int layer, const LayerSetup& setup) {
  for (const auto& write_op : layer_writes(layer, setup)) write(write_op.first, write_op.second);
}

void Bench::write_clut(int layer, const std::vector<uint32_t>& entries) {
  for (size_t i = 0; i < entries.size() && i < 256; ++i) write(MDP_CLUT(uint32_t(layer), uint32_t(i)), entries[i]);
}

void Bench::go(uint32_t mask) { write(MDP_GO, mask); }

void Bench::check_table_use(const mdp::Model& model) {
  const std::string& entry = model.unwritten_use();
  if (entry.empty()) return;
  if (std::find(unwritten_reported_.begin(), unwritten_reported_.end(), entry) != unwritten_reported_.end()) return;
  unwritten_reported_.push_back(entry);
  log().error("the test used an unwritten table entry: %s, whose contents are undefined", entry.c_str());
}

bool Bench::wait_go_done(int owner, uint64_t max_cycles) {
  flush();
  return run_until([&] { return !model().go_pending(owner) && cycle_ >= copy_end_[size_t(owner)]; }, max_cycles,
                   strf("the GO of owner %d to complete", owner).c_str());
}

void Bench::commit_each(uint32_t mask) {
  for (int owner = 0; owner < 3; ++owner) {
    if (!(mask & (1u << owner))) continue;
    go(1u << owner);
    wait_go_done(owner);
  }
}

bool Bench::bring_up(uint32_t go_mask, uint64_t max_cycles) {
  go(go_mask);
  flush();
  uint64_t starts[kPorts] = {frame_serial_[0], frame_serial_[1]};
  return run_until(
      [&] {
        for (int port = 0; port < kPorts; ++port) {
          if (!(go_mask & (1u << port))) continue;
          if (model().go_pending(port)) return false;
          if (model().active_output(port).port.enable && frame_serial_[port] == starts[port]) return false;
          if (start_[port].armed) return false;
        }
        return true;
      },
      max_cycles, "the outputs to start");
}

int Bench::finish(const std::string& test_name) {
  flush();
  wb_finish();
  for (int port = 0; port < kPorts; ++port) {
    log().info("port %d: %" PRIu64 " frames checked, %" PRIu64 " bad, %" PRIu64 " underflow pixels, %" PRIu64
               " timing errors",
               port, frames_checked_[port], frames_bad_[port], underflow_total_[port], sink[port]->timing_errors());
  }
  log().info("memory: %" PRIu64 " bursts, %" PRIu64 " beats, at most %d in flight, %" PRIu64 " faults", axi.ars_accepted(),
             axi.beats_delivered(), axi.max_in_flight(), faults_injected_);
  int errors = log().errors;
  if (errors > 0) {
    std::printf("errors by kind:\n");
    log().summary();
  }
  if (errors == 0) {
    std::printf("PASS %s seed %" PRIu64 "\n", test_name.c_str(), opt.seed);
  } else {
    std::printf("FAIL %s seed %" PRIu64 ": %d errors\n", test_name.c_str(), opt.seed, errors);
  }
  std::fflush(stdout);
  return errors == 0 ? 0 : 1;
}

// Placement of commit-line events

void Bench::enqueue(ApbOp op) {
  auto body = op.done;
  op.done = [this, body](const ApbOp& done, const ApbResult& result) {
    if (holding()) {
      held_.push_back({done, result, body});
      return;
    }
    // A commit point in the cycle of a shadow or GO write takes the values from before it
    if (done.write && restarts_checker(done.addr) && result.cycle == cycle_ && !core_reset_active_) idle_commits();
    if (body) body(done, result);
  };
  apb.push(op);
}

// Accesses wait while an event placed by the frame interrupt is on its way,
// and while a starting port's GO may commit at its first event
bool Bench::holding() const {
  if (!held_.empty()) return true;
  for (int port = 0; port < kPorts; ++port) {
    const Waiting& wait = waiting_[port];
    if (!wait.active) continue;
    if (wait.by_irq) return true;
    for (const auto& alt : alts_) {
      if (alt.model.go_pending(port)) return true;
    }
  }
  return false;
}

void Bench::release_held(uint64_t before) {
  while (!held_.empty() && held_.front().result.cycle < before) {
    Held access = std::move(held_.front());
    held_.erase(held_.begin());
    if (access.body) access.body(access.op, access.result);
  }
}

void Bench::watch_irq(uint32_t bits) {
  irq_watch_ = bits;
  for (auto& unraised : commit_unraised_) unraised.clear();
  write(MDP_IRQ_STATUS, bits);
  write(MDP_IRQ_ENABLE, bits);
  flush();
  log().info("o_irq watched for IRQ_STATUS bits 0x%08x", bits);
}

// Take the event of output port at the cycle in [lo, hi] whose frame start
// falls in cycle start_at (any cycle when it is negative), carry out its
// commit point there, and release the held accesses around it
void Bench::place_event(int port, uint64_t lo, uint64_t hi, int64_t start_at) {
  Waiting wait = waiting_[port];
  waiting_[port] = Waiting();
  if (hi < lo) hi = lo;

  // Outcome at every cycle that fits, from the first alternative
  struct Fit {
    uint64_t cycle;
    bool committed;
  };
  std::vector<Fit> fits;
  for (uint64_t e = lo; e <= hi; ++e) {
    mdp::Model trial = model();
    for (const auto& access : held_) {
      if (access.result.cycle >= e) break;
      if (access.op.write && !access.result.slverr)
        trial.apb_write(access.op.addr, access.op.data, access.op.strb, access.result.cycle);
    }
    bool commit = trial.go_pending(port) && e >= trial.verdict_ready_cycle() && trial.check(port).good;
    if (trial.go_pending(port) && e >= trial.verdict_ready_cycle()) trial.commit_point(port, e);
    if (start_at >= 0 && int64_t(trial.copies_idle(port, e) + 1) != start_at) continue;
    fits.push_back({e, commit});
  }

  PlacedEvent placed;
  placed.valid = true;
  placed.start = wait.start;
  placed.frame_start = start_at >= 0 ? uint64_t(start_at) : 0;
  if (fits.empty()) {
    log().error("output %d: frame start at cycle %" PRId64 " fits no cycle %" PRIu64 " to %" PRIu64
                " of its commit-line event",
                port, start_at, lo, hi);
    fits.push_back({hi, false});
  }
  placed.lo = fits.front().cycle;
  placed.hi = fits.back().cycle;
  placed.exact = fits.size() == 1;
  bool mixed = false;
  for (const auto& fit : fits) mixed |= fit.committed != fits.front().committed;
  if (mixed)
    log().error("output %d: its GO commits at some cycles %" PRIu64 " to %" PRIu64
                " of its commit-line event and not at others, and the harness cannot tell which",
                port, placed.lo, placed.hi);
  placed.event = fits.back().cycle;

  // Carry out the commit point in order with the held accesses
  release_held(placed.event);
  uint64_t commits = commits_seen_;
  placing_exact_ = placed.exact;
  commit_point(port, placed.event, true);
  placing_exact_ = false;
  placed.committed = commits_seen_ != commits;
  placed_[port] = placed;
  log().info("output %d: commit-line event at cycle %" PRIu64 "%s, frame start at cycle %" PRId64 "%s", port,
             placed.event, placed.exact ? "" : strf(" (fits %" PRIu64 " to %" PRIu64 ")", placed.lo, placed.hi).c_str(),
             start_at, placed.committed ? ", GO committed" : "");
  if (wait.start && placed.committed && start_at >= 0 && start_[port].armed) {
    // The first frame starts from this commit's banks, before its reads come
    uint64_t serial = start_[port].serial;
    for (int layer = 0; layer < 4; ++layer) {
      for (FetchSeq* seq : {&current_[layer], &pending_[layer]}) {
        if (seq->valid && seq->owner == port && seq->serial == serial) seq->excused = true;
      }
    }
    auto& expects = expects_[port];
    for (auto it = expects.begin(); it != expects.end(); ++it) {
      if ((*it)->serial == serial) {
        expects.erase(it);
        break;
      }
    }
    lead_starting_[port] = true;
    frame_start(port, 0, uint64_t(start_at), 0, true, int64_t(placed.event));
    start_[port].serial = frame_serial_[port];
    placed_[port].restarted = true;
  }
  if (!wait.start) {
    committed_at_event_[port] = placed.committed;
    uint64_t start_cycle = start_at >= 0 ? uint64_t(start_at) : cycle_;
    frame_start(port, wait.parity, start_cycle, 0, true, int64_t(placed.event));
  }
  release_held(UINT64_MAX);
}

// o_irq before the edge of this cycle, with only the watched bits enabled
void Bench::irq_pre_edge() {
  bool level = out_.irq;
  bool rise = level && !irq_level_;
  irq_level_ = level;
  if (!irq_watch_ || core_reset_active_ || cycle_ < core_release_cycle_ + kResetAck) return;

  // Events that waited too long for their frame start
  for (int port = 0; port < kPorts; ++port) {
    Waiting& wait = waiting_[port];
    if (!wait.active || !wait.by_irq || wait.start) continue;
    if (cycle_ <= wait.hi + mdp::kGammaDepth + 16) continue;
    log().error("output %d: no frame interrupt by cycle %" PRIu64 " for the commit-line event of cycle %" PRIu64
                " at the latest",
                port, cycle_, wait.hi);
    place_event(port, wait.since, wait.hi, -1);
  }

  // COMMIT raised in the cycle after the owner's copies have ended
  bool raised = false;
  for (int owner = 0; owner < 3; ++owner) {
    if (!(irq_watch_ & (1u << owner))) continue;
    auto& unraised = commit_unraised_[size_t(owner)];
    if (unraised.empty()) continue;
    uint64_t due = UINT64_MAX;
    for (uint64_t commit : unraised) due = std::min(due, model().copies_idle(owner, commit) + 1);
    if (cycle_ < due) continue;
    if (cycle_ == due) {
      raised = true;
      ++commits_raised_[size_t(owner)];
      if (!level) log().error("COMMIT of owner %d not raised in cycle %" PRIu64, owner, due);
      else log().info("COMMIT of owner %d raised in cycle %" PRIu64 "%s", owner, due, rise ? "" : " (o_irq already high)");
    }
    std::vector<uint64_t> kept;
    for (uint64_t commit : unraised) {
      if (model().copies_idle(owner, commit) + 1 > cycle_) kept.push_back(commit);
    }
    unraised = kept;
  }
  if (!rise && !raised) return;

  // Place the event whose frame start set FRAME
  bool explained = raised;
  uint64_t start = cycle_ - 1;
  for (int port = 0; port < kPorts && rise; ++port) {
    if (!(irq_watch_ & (1u << (6 + port)))) continue;
    Waiting& wait = waiting_[port];
    if (!wait.active || !wait.by_irq) continue;
    explained = true;
    uint64_t hi = std::min(wait.hi, start >= 2 ? start - 2 : 0);
    place_event(port, wait.since, hi, int64_t(start));
  }
  if (rise && !explained && (irq_watch_ & 7u)) log().error("o_irq rose in cycle %" PRIu64 " with no COMMIT due", cycle_);

  // Clear the watched bits
  ApbOp op;
  op.write = true;
  op.addr = MDP_IRQ_STATUS;
  op.data = irq_watch_;
  op.guarded = false;
  op.done = [this](const ApbOp& done, const ApbResult& result) { apb_done(done, result); };
  enqueue(op);
}

}  // namespace tb
