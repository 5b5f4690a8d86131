// Self-test of the memory model's write side, without the design

#include <cinttypes>

#include "mdp_regs.h"
#include "tb_bench.h"
#include "tb_test.h"
#include "tb_wb.h"

using namespace tb;

namespace {

// Mistakes the writer makes on purpose
enum class Mistake { kNone, kCross128, kWlast, kDropAw, kWBeforeAw, kQosChange, kTooMany };

const char* mistake_name(Mistake m) {
  switch (m) {
    case Mistake::kNone: return "none";
    case Mistake::kCross128: return "AW across a 128-byte boundary";
    case Mistake::kWlast: return "WLAST on the wrong beat";
    case Mistake::kDropAw: return "AWVALID dropped before its handshake";
    case Mistake::kWBeforeAw: return "W beat before its AW";
    case Mistake::kQosChange: return "AWQOS changed before the handshake";
    case Mistake::kTooMany: return "65 writes outstanding";
  }
  return "?";
}

// A write-back result of the model: G0 owned by write-back, 41 x 5, written
// as fmt at a base that is not 128-byte aligned
mdp::WbResult model_frame(const mdp::Memory& mem, int fmt) {
  mdp::Model m;
  auto write = [&](uint32_t addr, uint32_t data) { m.apb_write(addr, data); };
  program_g0_for_wb(m);
  write(MDP_WB_CTRL, MDP_WB_CTRL_ENABLE | (MDP_WB_SRC_LAYER(0) << MDP_WB_CTRL_SOURCE_SHIFT));
  write(MDP_WB_FORMAT, uint32_t(fmt));
  write(MDP_WB_BASE0, 0x20060);
  write(MDP_WB_BASE1, 0x30020);
  write(MDP_WB_PITCH, MDP_PAIR(224, 96));
  write(MDP_WB_OUT_SIZE, MDP_PAIR(41, 5));
  write(MDP_GO, MDP_GO_WB);
  if (m.commit_point(mdp::kOwnerWb) != mdp::Model::Outcome::kCommitted) log().error("self-test program rejected");
  m.wb_frame_start();
  return m.writeback(mem);
}

// G0 owned by write-back, 41 x 5, captured as fmt, scaled to 30 x 4 when asked
mdp::Model fill_model(int fmt, bool scaled) {
  mdp::Model m;
  auto write = [&](uint32_t addr, uint32_t data) { m.apb_write(addr, data); };
  program_g0_for_wb(m);
  write(MDP_LAYER_FILL_COLOR(0), MDP_COLOR(900, 100, 500));
  mdp::ScalerTable table = scaler_linear();
  for (uint32_t p = 0; p < uint32_t(mdp::kScalePhases); ++p) {
    for (uint32_t t = 0; t < uint32_t(mdp::kScaleHTaps); ++t)
      write(MDP_SCOEF_H(MDP_SCALER_WB, p, t), uint32_t(table.h[p][t]) & 0x3FFu);
    for (uint32_t t = 0; t < uint32_t(mdp::kScaleVTaps); ++t)
      write(MDP_SCOEF_V(MDP_SCALER_WB, p, t), uint32_t(table.v[p][t]) & 0x3FFu);
  }
  write(MDP_WB_CTRL, MDP_WB_CTRL_ENABLE | (MDP_WB_SRC_LAYER(0) << MDP_WB_CTRL_SOURCE_SHIFT) |
                         (scaled ? MDP_WB_CTRL_SCALE_EN : 0u));
  write(MDP_WB_FORMAT, uint32_t(fmt));
  write(MDP_WB_BASE0, 0x20000);
  write(MDP_WB_BASE1, 0x30000);
  write(MDP_WB_PITCH, MDP_PAIR(192, 64));
  write(MDP_WB_OUT_SIZE, scaled ? MDP_PAIR(30, 4) : MDP_PAIR(41, 5));
  write(MDP_WB_HSTEP, scaled ? 0x15DDDu : 0x10000u);
  write(MDP_WB_VSTEP, scaled ? 0x14000u : 0x10000u);
  write(MDP_GO, MDP_GO_WB);
  if (m.commit_point(mdp::kOwnerWb) != mdp::Model::Outcome::kCommitted) log().error("self-test program rejected");
  m.wb_frame_start();
  return m;
}

// The search for a hit layer's fill pixel finds a single transition within
// its bound, and refuses a corrupted byte, a late transition and fill that ends
int check_fill_matcher(const mdp::Memory& mem) {
  int errors_before = log().errors;
  for (int fmt : {int(MDP_FMT_ARGB8888), int(MDP_FMT_NV12), int(MDP_FMT_UYVY)}) {
    for (bool scaled : {false, true}) {
      mdp::Model m = fill_model(fmt, scaled);
      mdp::WbResult own = m.writeback(mem);
      std::vector<uint32_t> addrs;
      for (const auto& byte : own.bytes) addrs.push_back(byte.addr);
      auto bytes = [&](int64_t from) {
        mdp::Hits hits;
        hits.from[0] = from;
        mdp::WbResult result = m.writeback(mem, hits);
        std::vector<uint8_t> values;
        for (const auto& byte : result.bytes) values.push_back(byte.value);
        return values;
      };
      std::string name = strf("format %d%s", fmt, scaled ? " scaled" : "");
      const int64_t pixels = 41 * 5;
      const int64_t truth = 97;

      // Clean: the truth within the bound is found
      std::vector<uint8_t> got = bytes(truth);
      FillMatch clean = match_fill(m, mem, addrs, got, {{0, pixels, 120}});
      if (!clean.found) log().error("self-test %s: fill from pixel %" PRId64 " not matched", name.c_str(), truth);
      log().info("self-test %s: fill from pixel %" PRId64 " matched at %" PRId64 " in %" PRIu64 " captures",
                 name.c_str(), truth, clean.from.empty() ? -1 : clean.from[0], clean.evaluations);

      // Wrong: one byte changed, fill later than the bound, own pixels after fill
      std::vector<uint8_t> corrupt = got;
      corrupt[corrupt.size() / 3] ^= 0x10;
      std::vector<uint8_t> resumed = bytes(truth);
      std::vector<uint8_t> late = bytes(truth + 40);
      std::vector<uint8_t> unfilled = bytes(pixels);
      for (size_t n = resumed.size() * 3 / 4; n < resumed.size(); ++n) resumed[n] = unfilled[n];
      struct Wrong {
        const char* what;
        const std::vector<uint8_t>* values;
      };
      for (const Wrong& wrong : {Wrong{"a changed byte", &corrupt}, Wrong{"fill later than the bound", &late},
                                 Wrong{"own pixels after the fill", &resumed}}) {
        FillMatch match = match_fill(m, mem, addrs, *wrong.values, {{0, pixels, 120}});
        if (match.found)
          log().error("self-test %s: %s matched with fill from pixel %" PRId64, name.c_str(), wrong.what, match.from[0]);
      }
    }
  }
  return log().errors - errors_before;
}

// Drive the bursts of a frame into the memory model as a design would, with one mistake
int run_writer(const mdp::WbResult& frame, Mistake mistake, uint64_t seed) {
  Rng rng(seed);
  AxiMemory axi(rng);
  axi.cfg.write_latency_ns = 50.0;
  axi.cfg.write_latency_max_ns = 400.0;
  axi.cfg.awready_probability = mistake == Mistake::kDropAw || mistake == Mistake::kQosChange ? 0.3 : 0.7;
  axi.cfg.wready_probability = 0.8;
  if (mistake == Mistake::kTooMany) {
    axi.cfg.write_latency_ns = 100000.0;
    axi.cfg.write_latency_max_ns = 0.0;
  }
  int errors_before = log().errors;

  // The bursts of both planes, interleaved
  std::vector<mdp::WbBurst> bursts;
  size_t at[2] = {0, 0};
  while (at[0] < frame.plane[0].bursts.size() || at[1] < frame.plane[1].bursts.size()) {
    int p = at[1] >= frame.plane[1].bursts.size()   ? 0
            : at[0] >= frame.plane[0].bursts.size() ? 1
                                                    : int(rng.range(0, 1));
    bursts.push_back(frame.plane[size_t(p)].bursts[at[p]++]);
  }
  if (mistake == Mistake::kTooMany) {
    while (bursts.size() < 70) bursts.insert(bursts.end(), bursts.begin(), bursts.end());
  }

  CoreIn in;
  CoreOut out;
  out.bready = true;
  size_t next_aw = 0;
  std::deque<size_t> w_queue;
  int beat = 0;
  bool mistake_done = false;
  uint64_t now_ps = 0;
  for (uint64_t cycle = 1; cycle < 200000; ++cycle) {
    now_ps += 2222;
    // AW channel
    if (!out.awvalid && next_aw < bursts.size()) {
      const mdp::WbBurst& b = bursts[next_aw];
      out.awvalid = true;
      out.awid = 4;
      out.awaddr = b.addr;
      out.awlen = uint32_t(b.beats - 1);
      out.awsize = 5;
      out.awburst = 1;
      out.awcache = 3;
      out.awqos = 0xF;
      if (mistake == Mistake::kCross128 && !mistake_done && (b.addr & 127u) == 0x60) {
        out.awlen = 1;
        mistake_done = true;
      }
    } else if (out.awvalid && !in.awready && !mistake_done) {
      if (mistake == Mistake::kDropAw) {
        out.awvalid = false;
        mistake_done = true;
      } else if (mistake == Mistake::kQosChange) {
        out.awqos = 0xE;
        mistake_done = true;
      }
    }
    // W channel
    out.wvalid = false;
    bool early = mistake == Mistake::kWBeforeAw && !mistake_done && w_queue.empty() && out.awvalid;
    if (!w_queue.empty() || early) {
      const mdp::WbBurst& b = bursts[early ? next_aw : w_queue.front()];
      uint32_t addr = b.addr + 32u * uint32_t(beat);
      bool last = beat == b.beats - 1;
      out.wvalid = true;
      out.wstrb = last ? b.last_strobe : 0xFFFFFFFFu;
      out.wlast = last;
      if (mistake == Mistake::kWlast && !mistake_done && b.beats > 1 && beat == 0) {
        out.wlast = true;
        mistake_done = true;
      }
      for (int word = 0; word < kBeatWords; ++word) {
        uint32_t value = 0;
        for (int byte = 0; byte < 4; ++byte) {
          uint8_t v = 0;
          frame.byte_at(addr + uint32_t(4 * word + byte), &v);
          value |= uint32_t(v) << (8 * byte);
        }
        out.wdata[size_t(word)] = value;
      }
      if (early) mistake_done = true;
    }

    // The edge: handshakes use what the memory drove in this cycle
    bool aw_done = out.awvalid && in.awready;
    bool w_done = out.wvalid && in.wready;
    axi.pre_edge(out, now_ps, cycle);
    axi.post_edge(in, now_ps, cycle);
    if (aw_done) {
      w_queue.push_back(next_aw++);
      out.awvalid = false;
    }
    if (w_done && !w_queue.empty()) {
      if (beat == bursts[w_queue.front()].beats - 1) {
        beat = 0;
        w_queue.pop_front();
      } else {
        ++beat;
      }
    }
    if (next_aw == bursts.size() && w_queue.empty() && axi.writes_quiet()) break;
  }

  // Memory holds the frame's bytes
  if (mistake == Mistake::kNone) {
    uint64_t wrong = 0;
    for (const auto& byte : frame.bytes) wrong += axi.mem.read8(byte.addr) != byte.value;
    if (wrong) log().error("self-test: %" PRIu64 " of %zu bytes wrong after a clean frame", wrong, frame.bytes.size());
    if (axi.aw_count() != bursts.size() || axi.b_count() != bursts.size())
      log().error("self-test: %" PRIu64 " AWs and %" PRIu64 " B responses for %zu bursts", axi.aw_count(),
                  axi.b_count(), bursts.size());
  }
  return log().errors - errors_before;
}

}  // namespace

// The memory model takes clean write traffic built from the model's bursts,
// and flags each protocol mistake
TOP_TEST(wb_harness_selftest) {
  mdp::MemoryFunction mem([](uint32_t addr) { return uint8_t(addr * 37u + (addr >> 8)); });
  for (int fmt : {int(MDP_FMT_ARGB8888), int(MDP_FMT_UYVY), int(MDP_FMT_NV12), int(MDP_FMT_P010)}) {
    mdp::WbResult frame = model_frame(mem, fmt);
    log().info("format %d: %zu + %zu bursts, %zu bytes", fmt, frame.plane[0].bursts.size(),
               frame.plane[1].bursts.size(), frame.bytes.size());
    if (!frame.valid || frame.bytes.empty()) log().error("format %d: the model wrote nothing", fmt);
    int errors = run_writer(frame, Mistake::kNone, args.seed + uint64_t(fmt));
    if (errors) log().error("format %d: %d errors on clean traffic", fmt, errors);
  }

  mdp::WbResult frame = model_frame(mem, MDP_FMT_ARGB8888);
  for (Mistake m : {Mistake::kCross128, Mistake::kWlast, Mistake::kDropAw, Mistake::kWBeforeAw, Mistake::kQosChange,
                    Mistake::kTooMany}) {
    int good = log().errors;
    log().info("self-test: %s follows on purpose", mistake_name(m));
    int errors = run_writer(frame, m, args.seed);
    log().errors = good;
    if (errors == 0) log().error("self-test: %s went unnoticed", mistake_name(m));
  }
  int fill_errors = check_fill_matcher(mem);
  if (fill_errors) log().error("self-test: the fill search made %d errors", fill_errors);
  std::printf("%s wb_harness_selftest: %d errors\n", log().errors ? "FAIL" : "PASS", log().errors);
  return log().errors ? 1 : 0;
}
