// Self-test of the frame sink and the memory model, without the design

#include <cinttypes>
#include <map>

#include "tb_test.h"

using namespace tb;

namespace {

struct Recorder : SinkListener {
  std::vector<mdp::Frame> frames;
  std::vector<std::pair<bool, int>> events;
  FrameSink* sink = nullptr;
  bool load_next = false;
  mdp::PortCfg next;
  void sink_event(int, bool commit_line, int parity, uint64_t) override {
    events.push_back({commit_line, parity});
    if (commit_line && load_next) {
      sink->load_at_line_end(next);
      load_next = false;
    }
  }
  void sink_frame(int, int, const mdp::Frame& frame, const mdp::PortCfg&) override { frames.push_back(frame); }
  void sink_line(int, int, uint64_t) override {}
  void sink_state(int, bool, uint64_t) override {}
};

mdp::PortCfg small_cfg(bool interlaced) {
  mdp::PortCfg cfg;
  cfg.enable = true;
  cfg.interlaced = interlaced;
  cfg.hsync_pol = true;
  cfg.vsync_pol = false;
  cfg.de_pol = true;
  cfg.hact = 16;
  cfg.htotal = 40;
  cfg.hsync_start = 20;
  cfg.hsync_end = 26;
  cfg.vact = 3;
  cfg.vtotal0 = 7;
  cfg.vtotal1 = 8;
  cfg.vsync_start = 4;
  cfg.vsync_end = 5;
  cfg.commit_line = interlaced ? 11 : 4;
  return cfg;
}

uint32_t pixel_value(int frame, int x, int y) { return uint32_t((frame * 7919 + x * 31 + y * 1009) & 0x3FFFFFFF); }

// Drive a sink with the timing of cfg from its commit line for a number of pairs
struct Generator {
  mdp::PortCfg cfg;
  int field = 0, line = 0, pair = 0, frame = 0;
  explicit Generator(const mdp::PortCfg& c) : cfg(c) { mdp::PortTiming(cfg).frame_line_position(cfg.commit_line, &field, &line); }
  PortOut next() {
    mdp::PortTiming timing(cfg);
    mdp::PortPair want = timing.at(field, line, pair);
    PortOut out;
    out.hsync = want.hsync;
    out.vsync = want.vsync;
    out.de = want.de;
    out.field = want.field;
    if (want.active) {
      out.data[0] = pixel_value(frame, want.x, want.y);
      out.data[1] = pixel_value(frame, want.x + 1, want.y);
    }
    if (++pair == timing.pairs_per_line()) {
      pair = 0;
      if (++line == timing.lines(field)) {
        line = 0;
        field = cfg.interlaced ? field ^ 1 : 0;
        if (field == 0) ++frame;
      }
    }
    return out;
  }
  void load(const mdp::PortCfg& c) {
    cfg = c;
    mdp::PortTiming(cfg).frame_line_position(cfg.commit_line + 1, &field, &line);
    pair = 0;
  }
};

int check_sink(bool interlaced) {
  int errors_before = log().errors;
  Recorder recorder;
  FrameSink sink(0, recorder);
  recorder.sink = &sink;
  mdp::PortCfg cfg = small_cfg(interlaced);
  uint64_t time = 0;
  PortOut zero;
  for (int i = 0; i < 30; ++i) sink.on_pair(zero, time += 3367);
  sink.expect_start(cfg);
  for (int i = 0; i < 17; ++i) sink.on_pair(zero, time += 3367);
  Generator generator(cfg);
  for (int i = 0; i < 2000; ++i) sink.on_pair(generator.next(), time += 3367);
  if (log().errors != errors_before) log().error("sink: errors on a clean stream");
  if (recorder.frames.size() < 4) log().error("sink: %zu frames captured", recorder.frames.size());
  for (const auto& frame : recorder.frames) {
    if (frame.width != cfg.hact || frame.height != cfg.vact) log().error("sink: frame of %dx%d", frame.width, frame.height);
  }
  if (!recorder.frames.empty() && recorder.frames[0].at(3, 1) != pixel_value(1, 3, 1))
    log().error("sink: captured pixel 0x%08x", recorder.frames[0].at(3, 1));

  // A settings load at the commit line
  mdp::PortCfg wider = cfg;
  wider.htotal = 48;
  wider.hact = 20;
  wider.hsync_start = 24;
  wider.hsync_end = 30;
  recorder.next = wider;
  recorder.load_next = true;
  bool switched = false;
  for (int i = 0; i < 3000; ++i) {
    int frame_line = generator.field ? generator.cfg.vtotal0 + generator.line : generator.line;
    bool last = frame_line == generator.cfg.commit_line && generator.pair == generator.cfg.htotal / 2 - 1;
    sink.on_pair(generator.next(), time += 3367);
    if (last && !switched) {
      generator.load(wider);
      switched = true;
    }
  }
  if (log().errors != errors_before) log().error("sink: errors around a settings load");
  int good_errors = log().errors;

  // Faults the sink must report
  log().info("sink: two timing errors follow on purpose");
  PortOut glitch = generator.next();
  glitch.hsync = !glitch.hsync;
  sink.on_pair(glitch, time += 3367);
  if (sink.timing_errors() != 1) log().error("sink: a flipped hsync went unnoticed");
  for (int i = 0; i < 200; ++i) {
    PortOut out = generator.next();
    if (!out.de) out.data[1] = 5;
    sink.on_pair(out, time += 3367);
    if (!out.de) break;
  }
  if (sink.timing_errors() != 2) log().error("sink: data on an inactive pair went unnoticed");
  log().errors = good_errors;
  return log().errors - errors_before;
}

int check_memory() {
  int errors_before = log().errors;
  Rng rng(5);
  AxiMemory memory(rng);
  memory.cfg.latency_min_ns = 300;
  memory.cfg.latency_max_ns = 1500;
  memory.cfg.bandwidth_gbps = 9.0;
  memory.cfg.stall_ns = 4000;
  memory.cfg.stall_period_ns = 30000;
  memory.cfg.stall_phase_ns = 10000;
  memory.cfg.arready_probability = 0.9;

  // Bursts issued by a simple master
  struct Issued {
    uint32_t addr;
    int beats;
    uint64_t accept_ps;
    FaultPlan fault;
  };
  std::map<uint32_t, std::deque<Issued>> outstanding;
  std::vector<uint64_t> beat_times;
  int faults_seen = 0;
  int faults_planned = 0;
  int strays = 0;
  uint64_t bursts = 0;
  memory.choose_fault = [&](const ReadBurst& burst) {
    FaultPlan plan;
    if (burst.beats >= 2 && (bursts % 17) == 5) {
      plan.kind = Fault(1 + (bursts / 17) % 4);
      plan.beat = burst.beats - 1;
      if (plan.kind == Fault::kEarlyLast) plan.beat = 0;
      plan.extra = 2;
      ++faults_planned;
    }
    return plan;
  };
  memory.on_fault = [&](const ReadBurst*, Fault, uint32_t, uint64_t) { ++faults_seen; };

  CoreOut out;
  CoreIn in;
  uint64_t time = 0;
  uint32_t next_addr = 0x1000;
  std::map<uint32_t, int> beat_in_burst;
  for (uint64_t cycle = 1; cycle < 40000; ++cycle) {
    time += 2222;
    // Master outputs for this edge
    if (!out.arvalid && memory.in_flight() < 100 && rng.chance(0.5)) {
      out.arvalid = true;
      out.arid = uint32_t(rng.range(0, 3));
      out.arlen = uint32_t(rng.range(0, 3));
      out.araddr = next_addr + 32u * uint32_t(rng.range(0, 3 - int(out.arlen)));
      out.arsize = 5;
      out.arburst = 1;
      out.arcache = 3;
      next_addr += 128;
    }
    out.rready = rng.chance(0.9);
    bool ar = out.arvalid && in.arready;
    bool r = in.rvalid && out.rready;
    if (ar) {
      if (memory.stalled(time - 2222) && memory.stalled(time)) log().error("memory: AR accepted in a stall");
      ++bursts;
    }
    if (r) {
      if (memory.stalled(time) && beat_times.size() && beat_times.back() + 2222 < time) {
        // A beat offered before the stall may complete in it
      }
      beat_times.push_back(time);
      if (in.rid > 3) {
        ++strays;
      } else {
        auto& queue = outstanding[in.rid];
        if (queue.empty()) {
          log().error("memory: beat of ID %u with nothing outstanding", in.rid);
        } else {
          Issued& head = queue.front();
          int beat = beat_in_burst[in.rid]++;
          if (beat == 0 && time < head.accept_ps + 300000) log().error("memory: first beat after %" PRIu64 " ps", time - head.accept_ps);
          if (beat < head.beats && in.rresp == 0) {
            uint32_t addr = head.addr + 32u * uint32_t(beat);
            uint32_t want = 0;
            for (int byte = 0; byte < 4; ++byte) want |= uint32_t(memory.mem.read8(addr + uint32_t(byte))) << (8 * byte);
            if (in.rdata[0] != want) log().error("memory: data of 0x%08x out of order", addr);
          }
          if (in.rlast) {
            queue.pop_front();
            beat_in_burst[in.rid] = 0;
          }
        }
      }
    }
    memory.pre_edge(out, time, cycle);
    if (ar) {
      outstanding[out.arid].push_back({out.araddr, int(out.arlen) + 1, time, FaultPlan()});
      out.arvalid = false;
    }
    if (cycle == 20000) memory.request_stray(6);
    memory.post_edge(in, time, cycle);
  }

  // Rate cap over every 2 us window
  for (size_t i = 0, j = 0; i < beat_times.size(); ++i) {
    while (beat_times[i] - beat_times[j] > 2000000) ++j;
    double gbps = double(i - j) * 32.0 / 2000.0;
    if (gbps > 9.0 + 0.02) {
      log().error("memory: %.2f GB/s over 2 us", gbps);
      break;
    }
  }
  if (faults_seen > faults_planned || faults_seen < faults_planned - 4) log().error("memory: %d faults planned, %d delivered", faults_planned, faults_seen);
  if (strays != 1) log().error("memory: %d stray beats", strays);
  log().info("memory: %zu beats, %" PRIu64 " bursts, %d faults, at most %d in flight", beat_times.size(), bursts,
             faults_seen, memory.max_in_flight());
  return log().errors - errors_before;
}

}  // namespace

TOP_TEST(harness_selftest) {
  (void)args;
  check_sink(false);
  check_sink(true);
  check_memory();
  std::printf("%s harness_selftest: %d errors\n", log().errors ? "FAIL" : "PASS", log().errors);
  return log().errors ? 1 : 0;
}
