// Write-back unit testbench

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_wb_top.h"
#include "mdp_model.h"
#include "../../tb/coverage/tb_coverage.h"
#include "verilated.h"

namespace {

using mdp::Csc;
using mdp::Image;
using mdp::Pixel;
using mdp::ScalerTable;

constexpr int kArgb8888 = 0;
constexpr int kRgb565 = 5;
constexpr int kUyvy = 10;
constexpr int kYuy2 = 11;
constexpr int kNv12 = 12;
constexpr int kNv21 = 13;
constexpr int kP010 = 14;
const int kFormats[] = {kArgb8888, kRgb565, kUyvy, kYuy2, kNv12, kNv21, kP010};

constexpr int kMaxWrites = 64;
constexpr uint32_t kRespOkay = 0;
constexpr uint32_t kRespSlverr = 2;

// One burst as the specification lays it out
struct Burst {
  uint32_t addr = 0;
  std::vector<std::array<uint8_t, 32>> data;
  std::vector<uint32_t> strb;
};

// Expected result of one frame
struct Expected {
  std::vector<Burst> plane[2];
  std::map<uint32_t, uint8_t> bytes;
};

// What a test varies
struct Knobs {
  bool blend = false;         // observe a blender instead of a layer
  bool interlaced = false;    // blender source in interlaced mode
  int scale = 0;              // 0 off, 1 on, -1 random
  int csc = 0;                // 0 off, 1 on, -1 random
  bool crop = false;          // OUT_SIZE other than the source size without scaling
  int w_min = 1, w_max = 70;  // source width
  int h_min = 1, h_max = 7;   // source rows per field
  double p_valid = 0.8;       // source offers a beat
  double p_blend_ready = 1.0; // post takes the blender's beat
  double p_awready = 0.8, p_wready = 0.8;
  int b_delay_max = 30;
  int idle_max = 0;
  double p_bresp_error = 0.0;  // per frame: one burst answered with an error
  bool stall_memory = false;   // AWREADY low for long stretches
  bool cut = false;            // a frame start while the frame is received
  bool skip = false;           // a frame start while the frame is written
  bool copy_busy = false;      // frame starts during a table copy
  bool start_at_done = false;  // a frame start in the cycle of the done event
  int field_gap_max = 20;      // cycles from field 0's last beat to the field-1 start
  bool fill_writes = false;  // responses slow enough to reach the write limit
  bool reset = false;        // core resets in the middle of frames
  int frames = 40;

  // Set the source's range of widths and rows
  void sizes(int w_lo, int w_hi, int h_lo, int h_hi) {
    w_min = w_lo;
    w_max = w_hi;
    h_min = h_lo;
    h_max = h_hi;
  }
  // Let the memory take every AW and W at once
  void ready_memory() {
    p_awready = 1.0;
    p_wready = 1.0;
  }
};

enum class Outcome { kDone, kError, kOverflow, kSkipCut };

class Bench {
 public:
  Bench(uint64_t seed, const Knobs& knobs) : rng_(seed), knobs_(knobs), top_(new Vtb_wb_top) {}
  bool run();

 private:
  int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  uint32_t rand_bits(int n) { return uint32_t(rng_()) & ((1u << n) - 1); }
  void fail(const std::string& what);

  void cycle();
  void idle_cycles(int n);
  void new_config();
  void drive_config();
  void write_table(int bank, const ScalerTable& table);
  Expected expect(const std::vector<Image>& fields);
  bool run_frame(int frame);
  bool check_frame(const Expected& exp, Outcome outcome, int frame);

  std::mt19937_64 rng_;
  Knobs knobs_;
  std::unique_ptr<Vtb_wb_top> top_;
  uint64_t now_ = 0;
  bool failed_ = false;

  // Frame settings
  int src_ = 2;
  int fmt_ = 0;
  bool csc_en_ = false;
  bool scale_en_ = false;
  Csc csc_{};
  uint32_t base_[2] = {0, 0};
  uint32_t pitch_[2] = {0, 0};
  int out_w_ = 0, out_h_ = 0;
  int src_w_ = 0, src_h_ = 0;
  uint32_t hstep_ = 0x10000, vstep_ = 0x10000;
  int32_t hphase_ = 0, vphase_ = 0;
  int idle_ = 0;
  uint32_t qos_ = 0;
  int bank_ = 0;
  ScalerTable table_{};

  // Source stream
  struct Beat {
    uint16_t pix[2][4];
    int pv = 3;
    bool sol = false, eol = false, eof = false;
  };
  std::deque<Beat> beats_;
  bool offering_ = false;
  bool hold_source_ = false;
  bool frame_start_ = false;
  bool frame_field_ = false;
  bool start_ = false;

  // AXI slave
  struct Aw {
    uint32_t addr;
    int len;
  };
  std::deque<Aw> aw_queue_;
  int w_beat_ = 0;
  Burst w_burst_;
  std::vector<Burst> issued_;
  struct Resp {
    uint64_t at;
    uint32_t resp;
  };
  std::deque<Resp> b_queue_;
  int outstanding_ = 0;
  int max_outstanding_ = 0;
  int error_burst_ = -1;
  int bursts_seen_ = 0;
  uint64_t idle_until_ = 0;
  bool stall_aw_ = false;
  std::map<uint32_t, uint8_t> memory_;

  // Events
  int done_ = 0, error_ = 0, overflow_ = 0, skip_ = 0;
  int starts_at_done_ = 0;
};

void Bench::fail(const std::string& what) {
  if (!failed_) std::printf("ERROR at cycle %llu: %s\n", (unsigned long long)now_, what.c_str());
  failed_ = true;
}

// Clock one cycle with the slave and the source acting on the outputs
void Bench::cycle() {
  Vtb_wb_top* t = top_.get();

  // Source offer, never in a start cycle
  if (beats_.empty() || hold_source_ || frame_start_ || start_) {
    offering_ = false;
  } else if (!offering_) {
    offering_ = chance(knobs_.p_valid);
  }
  Beat b{};
  if (offering_) b = beats_.front();
  for (int p = 0; p < 2; ++p)
    for (int c = 0; c < 4; ++c) t->i_pix[p][c] = offering_ ? b.pix[p][c] : rand_bits(12);
  t->i_pv = b.pv;
  t->i_sol = b.sol;
  t->i_eol = b.eol;
  t->i_eof = b.eof;
  t->i_valid = offering_;
  t->i_blend_ready = knobs_.blend ? chance(knobs_.p_blend_ready) : 0;
  t->i_frame_start = frame_start_ ? (1u << (src_ & 1)) : 0;
  t->i_frame_field = frame_field_ ? (1u << (src_ & 1)) : 0;
  t->i_start = start_;
  frame_start_ = false;
  frame_field_ = false;
  start_ = false;

  // Slave handshakes
  if (knobs_.stall_memory && chance(0.002)) stall_aw_ = !stall_aw_;
  t->i_awready = !stall_aw_ && chance(knobs_.p_awready);
  t->i_wready = chance(knobs_.p_wready);
  bool b_ready = !b_queue_.empty() && b_queue_.front().at <= now_;
  t->i_bvalid = b_ready;
  t->i_bresp = b_ready ? b_queue_.front().resp : rand_bits(2);
  t->i_bid = 4;

  t->i_clk = 0;
  t->eval();
  Verilated::threadContextp()->timeInc(1);

  // Nothing moves in reset
  if (!t->i_rst_n && (t->o_awvalid || t->o_wvalid || t->o_bready || t->o_layer_ready)) {
    fail("a handshake signal is high in reset");
  }

  // Protocol rules of every cycle
  if (t->o_wvalid && now_ < idle_until_) fail("WVALID inside the idle gap after a burst");
  if (t->o_awvalid) {
    if (t->o_awid != 4) fail("AWID is not 4");
    if (t->o_awsize != 5 || t->o_awburst != 1) fail("AWSIZE or AWBURST wrong");
    if (t->o_awlock != 0 || t->o_awcache != 3 || t->o_awprot != 0) fail("AWLOCK, AWCACHE or AWPROT wrong");
    if (t->o_awqos != qos_) fail("AWQOS is not QOS.WRITE");
    if (t->o_awaddr & 31) fail("AWADDR not a multiple of 32");
    if (t->o_awlen > 3) fail("AWLEN above 3");
    if (((t->o_awaddr & 127) >> 5) + t->o_awlen > 3) fail("burst crosses a 128-byte boundary");
  }
  if (t->i_rst_n && !t->o_bready) fail("BREADY low outside reset");

  // Source handshake
  const bool took = offering_ && (knobs_.blend ? t->i_blend_ready : t->o_layer_ready);

  // AW
  if (t->o_awvalid && t->i_awready) {
    aw_queue_.push_back({t->o_awaddr, int(t->o_awlen)});
    ++outstanding_;
    max_outstanding_ = std::max(max_outstanding_, outstanding_);
    if (outstanding_ > kMaxWrites) fail("more than 64 writes outstanding");
  }

  // W, only for an address already taken
  if (t->o_wvalid && t->i_wready) {
    if (aw_queue_.empty()) {
      fail("W beat without a burst address");
    } else {
      const Aw& aw = aw_queue_.front();
      if (w_beat_ == 0) {
        w_burst_ = Burst();
        w_burst_.addr = aw.addr;
      }
      std::array<uint8_t, 32> data{};
      for (int i = 0; i < 32; ++i) data[i] = uint8_t(t->o_wdata[i / 4] >> (8 * (i % 4)));
      w_burst_.data.push_back(data);
      w_burst_.strb.push_back(t->o_wstrb);
      const uint32_t beat_addr = aw.addr + 32 * w_beat_;
      for (int i = 0; i < 32; ++i) {
        if ((t->o_wstrb >> i) & 1) {
          if (memory_.count(beat_addr + i)) fail("byte written twice");
          memory_[beat_addr + i] = data[i];
        }
      }
      const bool last = w_beat_ == aw.len;
      if (bool(t->o_wlast) != last) fail("WLAST not on the burst's last beat");
      if (last) {
        issued_.push_back(w_burst_);
        aw_queue_.pop_front();
        w_beat_ = 0;
        idle_until_ = now_ + 1 + idle_;
        const bool error = bursts_seen_ == error_burst_;
        ++bursts_seen_;
        b_queue_.push_back({now_ + 1 + uint64_t(rand_int(0, knobs_.b_delay_max)), error ? kRespSlverr : kRespOkay});
      } else {
        ++w_beat_;
      }
    }
  }

  // B
  if (b_ready && t->o_bready) {
    b_queue_.pop_front();
    --outstanding_;
  }

  // Events
  done_ += t->o_done;
  error_ += t->o_error;
  overflow_ += t->o_overflow;
  skip_ += t->o_skip;

  t->i_clk = 1;
  t->eval();
  Verilated::threadContextp()->timeInc(1);
  ++now_;
  if (took) {
    beats_.pop_front();
    offering_ = false;
  }
}

void Bench::idle_cycles(int n) {
  for (int i = 0; i < n; ++i) cycle();
}

// Draw the settings of the next frame
void Bench::new_config() {
  src_ = knobs_.blend ? rand_int(0, 1) : rand_int(2, 5);
  fmt_ = kFormats[rand_int(0, 6)];
  csc_en_ = knobs_.csc < 0 ? chance(0.5) : knobs_.csc != 0;
  scale_en_ = knobs_.scale < 0 ? chance(0.5) : knobs_.scale != 0;
  src_w_ = rand_int(knobs_.w_min, knobs_.w_max);
  if (knobs_.blend) src_w_ = std::max(2, src_w_ & ~1);
  src_h_ = rand_int(knobs_.h_min, knobs_.h_max);
  if (scale_en_) {
    out_w_ = rand_int(1, knobs_.w_max);
    out_h_ = rand_int(1, knobs_.h_max);
    if (knobs_.blend) {
      // A blender is observed at full rate, so only shrink it
      out_w_ = rand_int(1, src_w_);
      out_h_ = rand_int(1, src_h_);
    }
    hstep_ = uint32_t(rand_int(0x1000, 0x40000));
    vstep_ = uint32_t(rand_int(0x1000, 0x40000));
    hphase_ = rand_int(-0x30000, 0x30000);
    vphase_ = rand_int(-0x30000, 0x30000);
    for (auto& ph : table_.h)
      for (auto& c : ph) c = int16_t(rand_int(-512, 511));
    for (auto& ph : table_.v)
      for (auto& c : ph) c = int16_t(rand_int(-512, 511));
  } else if (knobs_.crop) {
    out_w_ = rand_int(1, knobs_.w_max + 4);
    out_h_ = rand_int(1, knobs_.h_max + 2);
  } else {
    out_w_ = src_w_;
    out_h_ = src_h_;
  }
  for (int i = 0; i < 3; ++i) {
    for (int j = 0; j < 3; ++j) csc_.coef[i][j] = rand_int(-0x8000, 0x7FFF) / (i == j ? 4 : 8);
    csc_.in_off[i] = rand_int(-4096, 4095);
    csc_.out_off[i] = rand_int(-4096, 4095);
  }
  const int w = std::min(out_w_, 3840);
  for (int p = 0; p < 2; ++p) {
    base_[p] = 0x100000u * uint32_t(p + 1) + 32u * uint32_t(rand_int(0, 200));
    pitch_[p] = 32u * uint32_t((4 * w + 31) / 32 + rand_int(0, 3));
  }
  idle_ = rand_int(0, knobs_.idle_max);
  qos_ = rand_bits(4);
}

void Bench::drive_config() {
  Vtb_wb_top* t = top_.get();
  t->i_enable = 1;
  t->i_src = src_;
  t->i_fmt = fmt_;
  t->i_csc_en = csc_en_;
  t->i_scale_en = scale_en_;
  t->i_base0 = base_[0];
  t->i_base1 = base_[1];
  t->i_pitch0 = pitch_[0];
  t->i_pitch1 = pitch_[1];
  t->i_out_w = out_w_;
  t->i_out_h = out_h_;
  t->i_hstep = hstep_;
  t->i_vstep = vstep_;
  t->i_hphase = uint32_t(hphase_);
  t->i_vphase = uint32_t(vphase_);
  for (int i = 0; i < 3; ++i) {
    for (int j = 0; j < 3; ++j) t->i_coef[i][j] = uint16_t(csc_.coef[i][j]);
    t->i_in_off[i] = uint16_t(csc_.in_off[i]) & 0x1FFF;
    t->i_out_off[i] = uint16_t(csc_.out_off[i]) & 0x1FFF;
  }
  t->i_idle_cycles = idle_;
  t->i_out_enable = 3;
  t->i_out_interlaced = knobs_.interlaced ? 3 : 0;
  t->i_hact = src_w_;
  t->i_vact = src_h_;
  t->i_layer_wb = 0xF;
  t->i_layer_vis = 0xF;
  t->i_win_w = src_w_;
  t->i_win_h = src_h_;
  t->i_qos = qos_;
}

// Fill one coefficient copy, one phase per write
void Bench::write_table(int bank, const ScalerTable& table) {
  Vtb_wb_top* t = top_.get();
  t->i_copy_busy = 1;
  for (int p = 0; p < 64; ++p) {
    t->i_coef_we = 1;
    t->i_coef_bank = bank;
    t->i_coef_phase = p;
    for (int k = 0; k < 4; ++k) t->i_vcoef[k] = uint16_t(table.v[p][k]) & 0x3FF;
    for (int k = 0; k < 6; ++k) t->i_hcoef[k] = uint16_t(table.h[p][k]) & 0x3FF;
    cycle();
    t->i_coef_we = 0;
    idle_cycles(rand_int(0, 3));
  }
  t->i_copy_busy = 0;
}

// The frame's bytes and bursts by the rules of the specification
Expected Bench::expect(const std::vector<Image>& fields) {
  Expected exp;
  const int nf = int(fields.size());
  const int W = fields[0].width;
  const int H = fields[0].height;
  const bool two_plane = fmt_ == kNv12 || fmt_ == kNv21 || fmt_ == kP010;
  auto b8 = [](int v) { return uint8_t(v >> 4); };
  for (int f = 0; f < nf; ++f) {
    const Image& img = fields[f];
    auto y_of = [&](int x, int y) { return int(img.at(std::min(x, W - 1), y).c1); };
    for (int r = 0; r < H; ++r) {
      const int row = nf == 2 ? 2 * r + f : r;
      std::vector<uint8_t> bytes;
      for (int x = 0; x < W; ++x) {
        const Pixel& p = img.at(x, r);
        switch (fmt_) {
          case kArgb8888:
            bytes.insert(bytes.end(), {b8(p.c2), b8(p.c1), b8(p.c0), b8(p.a)});
            break;
          case kRgb565: {
            const int v = ((p.c0 >> 7) << 11) | ((p.c1 >> 6) << 5) | (p.c2 >> 7);
            bytes.insert(bytes.end(), {uint8_t(v), uint8_t(v >> 8)});
            break;
          }
          case kUyvy:
          case kYuy2:
            if (x % 2 == 0) {
              const Pixel& q = img.at(std::min(x + 1, W - 1), r);
              const uint8_t cb = b8((p.c2 + q.c2 + 1) >> 1);
              const uint8_t cr = b8((p.c0 + q.c0 + 1) >> 1);
              const uint8_t y0 = b8(y_of(x, r)), y1 = b8(y_of(x + 1, r));
              if (fmt_ == kUyvy) bytes.insert(bytes.end(), {cb, y0, cr, y1});
              else bytes.insert(bytes.end(), {y0, cb, y1, cr});
            }
            break;
          case kP010: {
            const int v = (p.c1 >> 2) << 6;
            bytes.insert(bytes.end(), {uint8_t(v), uint8_t(v >> 8)});
            break;
          }
          default:
            bytes.push_back(b8(p.c1));
            break;
        }
      }
      std::vector<std::vector<uint8_t>> rows = {bytes};
      std::vector<uint32_t> starts = {base_[0] + uint32_t(row) * pitch_[0]};
      std::vector<int> planes = {0};

      // Chroma row of a 4:2:0 field
      if (two_plane && (r % 2 == 1 || r == H - 1)) {
        const int r0 = r - (r % 2);
        const int r1 = std::min(r0 + 1, H - 1);
        std::vector<uint8_t> chroma;
        for (int x = 0; x < W; x += 2) {
          const int x1 = std::min(x + 1, W - 1);
          const Pixel* q[4] = {&img.at(x, r0), &img.at(x1, r0), &img.at(x, r1), &img.at(x1, r1)};
          const int cb = (q[0]->c2 + q[1]->c2 + q[2]->c2 + q[3]->c2 + 2) >> 2;
          const int cr = (q[0]->c0 + q[1]->c0 + q[2]->c0 + q[3]->c0 + 2) >> 2;
          if (fmt_ == kP010) {
            const int vb = (cb >> 2) << 6, vr = (cr >> 2) << 6;
            chroma.insert(chroma.end(), {uint8_t(vb), uint8_t(vb >> 8), uint8_t(vr), uint8_t(vr >> 8)});
          } else if (fmt_ == kNv12) {
            chroma.insert(chroma.end(), {b8(cb), b8(cr)});
          } else {
            chroma.insert(chroma.end(), {b8(cr), b8(cb)});
          }
        }
        const int crow = nf == 2 ? 2 * (r0 / 2) + f : r0 / 2;
        rows.push_back(chroma);
        starts.push_back(base_[1] + uint32_t(crow) * pitch_[1]);
        planes.push_back(1);
      }

      // Cut each row into beats and bursts
      for (size_t n = 0; n < rows.size(); ++n) {
        const std::vector<uint8_t>& rb = rows[n];
        const uint32_t start = starts[n];
        Burst burst;
        for (size_t off = 0; off < rb.size(); off += 32) {
          const uint32_t addr = start + uint32_t(off);
          if (burst.data.empty()) burst.addr = addr;
          std::array<uint8_t, 32> data{};
          uint32_t strb = 0;
          for (size_t i = 0; i < 32 && off + i < rb.size(); ++i) {
            data[i] = rb[off + i];
            strb |= 1u << i;
            exp.bytes[addr + uint32_t(i)] = rb[off + i];
          }
          burst.data.push_back(data);
          burst.strb.push_back(strb);
          if (((addr >> 5) & 3) == 3 || off + 32 >= rb.size()) {
            exp.plane[planes[n]].push_back(burst);
            burst = Burst();
          }
        }
      }
    }
  }
  return exp;
}

// Compare the bursts written with the expected ones, a prefix of each plane
// when the frame was abandoned
bool Bench::check_frame(const Expected& exp, Outcome outcome, int frame) {
  const bool whole = outcome == Outcome::kDone;
  size_t next[2] = {0, 0};
  for (const Burst& got : issued_) {
    int plane = -1;
    for (int p = 0; p < 2 && plane < 0; ++p) {
      if (next[p] < exp.plane[p].size() && exp.plane[p][next[p]].addr == got.addr) plane = p;
    }
    if (plane < 0) {
      char msg[128];
      std::snprintf(msg, sizeof msg, "frame %d: burst at 0x%08x is not the next burst of either plane", frame,
                    got.addr);
      fail(msg);
      return false;
    }
    const Burst& want = exp.plane[plane][next[plane]++];
    if (want.data.size() != got.data.size()) {
      fail("frame " + std::to_string(frame) + ": burst length differs");
      return false;
    }
    for (size_t k = 0; k < want.data.size(); ++k) {
      if (want.strb[k] != got.strb[k]) {
        char msg[160];
        std::snprintf(msg, sizeof msg, "frame %d: burst 0x%08x beat %zu strobes 0x%08x, expected 0x%08x", frame,
                      got.addr, k, got.strb[k], want.strb[k]);
        fail(msg);
        return false;
      }
      for (int i = 0; i < 32; ++i) {
        if (((want.strb[k] >> i) & 1) && want.data[k][i] != got.data[k][i]) {
          char msg[160];
          std::snprintf(msg, sizeof msg, "frame %d: plane %d burst %zu byte 0x%08x is 0x%02x, expected 0x%02x",
                        frame, plane, next[plane] - 1, got.addr + uint32_t(32 * k + i), got.data[k][i],
                        want.data[k][i]);
          fail(msg);
          return false;
        }
      }
    }
  }
  if (whole) {
    for (int p = 0; p < 2; ++p) {
      if (next[p] != exp.plane[p].size()) {
        fail("frame " + std::to_string(frame) + ": plane " + std::to_string(p) + " has " +
             std::to_string(next[p]) + " of " + std::to_string(exp.plane[p].size()) + " bursts");
        return false;
      }
    }
    if (memory_.size() != exp.bytes.size()) {
      fail("frame " + std::to_string(frame) + ": byte count differs");
      return false;
    }
  }
  return true;
}

bool Bench::run_frame(int frame) {
  new_config();
  drive_config();
  const bool interlaced = knobs_.blend && knobs_.interlaced;
  const int nf = interlaced ? 2 : 1;

  std::printf("frame %d: src %d fmt %d %dx%d to %dx%d%s%s%s\n", frame, src_, fmt_, src_w_, src_h_ * nf, out_w_,
              out_h_ * nf, scale_en_ ? " scaled" : "", csc_en_ ? " csc" : "", interlaced ? " interlaced" : "");

  // Fill the coefficient copy that this frame will use
  if (scale_en_) {
    bank_ ^= 1;
    write_table(bank_, table_);
  }
  idle_cycles(rand_int(1, 5));

  // Source fields
  std::vector<Image> source(nf);
  for (int f = 0; f < nf; ++f) {
    source[f] = Image(src_w_, src_h_);
    for (Pixel& p : source[f].pixels) {
      p.a = uint16_t(rand_bits(12));
      p.c0 = uint16_t(rand_bits(12));
      p.c1 = uint16_t(rand_bits(12));
      p.c2 = uint16_t(rand_bits(12));
    }
  }

  // Expected fields
  const int W = std::min(out_w_, 3840);
  std::vector<Image> written(nf);
  for (int f = 0; f < nf; ++f) {
    if (scale_en_) {
      const int64_t v = vphase_ + (f ? int64_t(vstep_ / 2) - 0x8000 : 0);
      written[f] = mdp::scale_image(source[f], W, out_h_, hphase_, v, hstep_, vstep_, table_);
    } else {
      const int w = std::min(W, src_w_), h = std::min(out_h_, src_h_);
      written[f] = Image(w, h);
      for (int y = 0; y < h; ++y)
        for (int x = 0; x < w; ++x) written[f].at(x, y) = source[f].at(x, y);
    }
    if (csc_en_)
      for (Pixel& p : written[f].pixels) p = mdp::apply_csc(csc_, p);
  }
  const Expected exp = expect(written);

  // Reset the slave's record
  issued_.clear();
  memory_.clear();
  bursts_seen_ = 0;
  const size_t total = exp.plane[0].size() + exp.plane[1].size();
  error_burst_ = (total > 0 && chance(knobs_.p_bresp_error)) ? rand_int(0, int(total) - 1) : -1;
  done_ = error_ = overflow_ = skip_ = 0;

  // Queue the source beats of every field
  auto queue_field = [&](const Image& img) {
    for (int y = 0; y < img.height; ++y) {
      for (int x = 0; x < img.width; x += 2) {
        Beat b{};
        for (int p = 0; p < 2; ++p) {
          const Pixel& q = img.at(std::min(x + p, img.width - 1), y);
          b.pix[p][0] = q.a;
          b.pix[p][1] = q.c0;
          b.pix[p][2] = q.c1;
          b.pix[p][3] = q.c2;
        }
        b.pv = x + 1 < img.width ? 3 : 1;
        b.sol = x == 0;
        b.eol = x + 2 >= img.width;
        b.eof = b.eol && y == img.height - 1;
        beats_.push_back(b);
      }
    }
  };
  beats_.clear();
  for (int f = 0; f < nf; ++f) queue_field(source[f]);
  const size_t field0_beats = beats_.size() / size_t(nf);

  // A frame start during a table copy is not taken
  hold_source_ = true;
  if (knobs_.copy_busy && chance(0.5)) {
    top_->i_copy_busy = 1;
    if (knobs_.blend) frame_start_ = true;
    else start_ = true;
    idle_cycles(3);
    top_->i_copy_busy = 0;
    if (top_->o_busy) {
      fail("a frame start during a table copy was taken");
      return false;
    }
    idle_cycles(2);
  }

  // Start the frame
  if (knobs_.blend) frame_start_ = true;
  else start_ = true;
  cycle();
  hold_source_ = false;
  if (!top_->o_busy) {
    fail("frame start not taken");
    return false;
  }

  // Feed the source, with field 1 after its start
  bool cut = knobs_.cut && chance(0.5);
  const bool reset_now = knobs_.reset && chance(0.5);
  const size_t cut_at = (cut || reset_now) ? size_t(rand_int(0, int(beats_.size()) - 1)) : 0;
  bool skipped = false;
  bool field1_started = false;
  const size_t all = beats_.size();
  uint64_t limit = now_ + 400000;
  while (!beats_.empty() && now_ < limit && !failed_) {
    const size_t taken = all - beats_.size();
    if (interlaced && taken == field0_beats && !field1_started) {
      hold_source_ = true;
      idle_cycles(rand_int(1, knobs_.field_gap_max));
      frame_start_ = true;
      frame_field_ = true;
      cycle();
      hold_source_ = false;
      field1_started = true;
      continue;
    }
    if (reset_now && taken >= cut_at) {
      // Reset the block and the bus models together
      top_->i_rst_n = 0;
      idle_cycles(rand_int(1, 5));
      aw_queue_.clear();
      b_queue_.clear();
      outstanding_ = 0;
      w_beat_ = 0;
      idle_until_ = 0;
      top_->i_rst_n = 1;
      beats_.clear();
      cycle();
      if (top_->o_busy || done_ || error_ || overflow_) fail("write-back not idle and quiet after a reset");
      std::printf("frame %d: reset after %zu beats\n", frame, taken);
      idle_cycles(rand_int(2, 10));
      return !failed_;
    }
    if (cut && taken >= cut_at) {
      if (knobs_.blend) frame_start_ = true;
      else start_ = true;
      cut = false;
      skipped = true;
      cycle();
      if (error_ || overflow_) skipped = false;
      break;
    }
    cycle();
    if (overflow_ || error_) break;
  }
  const bool received = beats_.empty();
  beats_.clear();

  // A frame start while the frame is written
  if (knobs_.skip && !skipped && received && top_->o_busy && chance(0.7)) {
    idle_cycles(rand_int(0, 10));
    if (top_->o_busy) {
      if (knobs_.blend) frame_start_ = true;
      else start_ = true;
      cycle();
      if (!top_->o_busy && done_ == 0 && error_ == 0) {
        fail("write-back idle after a frame start without an outcome");
      }
    }
  }

  // A frame start in the cycle of the done event, in which write-back still reads busy
  if (knobs_.start_at_done && !skipped && received) {
    limit = now_ + 400000;
    while (top_->o_busy && !top_->o_done && now_ < limit) cycle();
    if (top_->o_done) {
      if (!top_->o_busy) fail("write-back reads idle in the cycle of its done event");
      if (knobs_.blend) frame_start_ = true;
      else start_ = true;
      cycle();
      cycle();
      ++starts_at_done_;
      if (top_->o_busy) fail("a frame start in the cycle of the done event was taken");
      if (skip_ != 1) fail("a frame start in the cycle of the done event raised no skip");
    }
  }

  // Wait for the end of the frame
  limit = now_ + 400000;
  while (top_->o_busy && now_ < limit) cycle();
  stall_aw_ = false;
  if (top_->o_busy) {
    fail("frame " + std::to_string(frame) + " never ended");
    return false;
  }
  idle_cycles(rand_int(2, 6));
  if (outstanding_ != 0 || !b_queue_.empty()) fail("responses left after the frame");

  // Decide the outcome and check memory
  Outcome outcome = Outcome::kDone;
  if (error_) outcome = Outcome::kError;
  else if (overflow_) outcome = Outcome::kOverflow;
  else if (skipped) outcome = Outcome::kSkipCut;
  std::printf("frame %d: %zu of %zu bursts written, done %d, bus error %d, overflow %d, skip %d\n", frame,
              issued_.size(), total, done_, error_, overflow_, skip_);
  const int outcomes = done_ + error_ + overflow_;
  if (outcome == Outcome::kSkipCut ? outcomes != 0 : outcomes != 1) {
    fail("frame " + std::to_string(frame) + ": not exactly one outcome");
    return false;
  }
  if (outcome == Outcome::kDone && error_burst_ >= 0) fail("an error response did not abandon the frame");
  if (outcome == Outcome::kError && error_burst_ < 0) fail("bus error without an error response");
  if (outcome == Outcome::kOverflow && !knobs_.blend) fail("overflow on a layer source");
  if (skipped && skip_ == 0) fail("cut frame raised no skip");
  if (!skipped && !knobs_.skip && !knobs_.start_at_done && skip_ != 0) fail("skip without a frame start while busy");
  return check_frame(exp, outcome, frame) && !failed_;
}

bool Bench::run() {
  Vtb_wb_top* t = top_.get();
  t->i_rst_n = 0;
  t->i_copy_busy = 0;
  t->i_coef_we = 0;
  new_config();
  drive_config();
  t->i_enable = 0;

  // Assertions start after two reset edges, once random initial state is gone
  Verilated::assertOn(false);
  idle_cycles(2);
  Verilated::assertOn(true);
  idle_cycles(2);
  t->i_rst_n = 1;
  idle_cycles(4);
  int counts[4] = {0, 0, 0, 0};
  for (int f = 0; f < knobs_.frames && !failed_; ++f) {
    if (!run_frame(f)) break;
    counts[error_ ? 1 : overflow_ ? 2 : done_ ? 0 : 3]++;
  }
  std::printf("frames done %d, bus error %d, overflow %d, cut or reset %d, most writes outstanding %d\n", counts[0],
              counts[1], counts[2], counts[3], max_outstanding_);
  if (knobs_.fill_writes && max_outstanding_ != kMaxWrites) fail("the write limit was never reached");
  if (knobs_.start_at_done) std::printf("frame starts in the cycle of a done event %d\n", starts_at_done_);
  if (knobs_.start_at_done && starts_at_done_ == 0) fail("no frame start met a done event");
  return !failed_;
}

bool make_knobs(const std::string& test, Knobs& k) {
  if (test == "formats") {
    k.frames = 300;
  } else if (test == "odd") {
    k.sizes(1, 9, 1, 5);
    k.frames = 300;
  } else if (test == "wide") {
    k.sizes(200, 700, 2, 4);
    k.frames = 40;
  } else if (test == "crop") {
    k.crop = true;
    k.frames = 200;
  } else if (test == "csc") {
    k.csc = 1;
    k.frames = 150;
  } else if (test == "blend") {
    k.blend = true;
    k.p_awready = 0.9;
    k.p_wready = 0.9;
    k.frames = 150;
  } else if (test == "blend_full_rate") {
    k.blend = true;
    k.p_valid = 1.0;
    k.ready_memory();
    k.sizes(100, 600, 2, 6);
    k.frames = 60;
  } else if (test == "interlaced") {
    k.blend = true;
    k.interlaced = true;
    k.frames = 120;
  } else if (test == "scale") {
    k.scale = 1;
    k.sizes(1, 40, 1, 6);
    k.frames = 150;
  } else if (test == "scale_interlaced") {
    k.scale = 1;
    k.blend = true;
    k.interlaced = true;
    k.p_valid = 0.25;
    k.field_gap_max = 400;
    k.sizes(1, 40, 1, 6);
    k.frames = 80;
  } else if (test == "scale_blend") {
    k.scale = 1;
    k.blend = true;
    k.p_valid = 1.0;
    k.ready_memory();
    k.sizes(64, 400, 4, 8);
    k.frames = 60;
  } else if (test == "max_width") {
    k.sizes(3700, 3840, 1, 4);
    k.frames = 14;
  } else if (test == "outstanding") {
    k.sizes(1000, 2000, 2, 4);
    k.ready_memory();
    k.b_delay_max = 3000;
    k.fill_writes = true;
    k.frames = 6;
  } else if (test == "reset" || test == "reset_blend") {
    k.reset = true;
    k.blend = test == "reset_blend";
    k.p_awready = 0.5;
    k.frames = 150;
  } else if (test == "idle") {
    k.idle_max = 9;
    k.frames = 150;
  } else if (test == "bus_error") {
    k.p_bresp_error = 0.7;
    k.frames = 200;
  } else if (test == "overflow") {
    k.blend = true;
    k.stall_memory = true;
    k.p_valid = 1.0;
    k.sizes(400, 800, 8, 16);
    k.frames = 30;
  } else if (test == "cut" || test == "cut_blend") {
    k.cut = true;
    k.blend = test == "cut_blend";
    k.frames = test == "cut" ? 200 : 150;
  } else if (test == "skip") {
    k.skip = true;
    k.p_awready = 0.3;
    k.frames = 150;
  } else if (test == "start_at_done" || test == "start_at_done_blend") {
    k.start_at_done = true;
    k.blend = test == "start_at_done_blend";
    k.frames = 80;
  } else if (test == "copy_busy") {
    k.copy_busy = true;
    k.scale = -1;
    k.frames = 80;
  } else {
    return false;
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string test;
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+test=", 6)) test = argv[i] + 6;
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 0);
  }
  Knobs knobs;
  if (!make_knobs(test, knobs)) {
    std::printf("FAIL: unknown test '%s'\n", test.c_str());
    return 2;
  }
  std::printf("write-back test %s, seed %llu\n", test.c_str(), (unsigned long long)seed);
  Bench bench(seed, knobs);
  const bool ok = bench.run();
  tb_coverage::save(Verilated::threadContextp());
  std::printf("%s: write-back %s seed %llu\n", ok ? "PASS" : "FAIL", test.c_str(), (unsigned long long)seed);
  return ok ? 0 : 1;
}
