// Memory side testbench harness

#include <verilated.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vtb_memory.h"
#include "Vtb_memory__Dpi.h"
#include "../../tb/coverage/tb_coverage.h"

namespace {

constexpr int NUM_LAYERS = 4;
constexpr int NUM_PLANES = 6;
constexpr int MAX_READS = 128;
constexpr int QOS_NORMAL = 1;
constexpr int LOST_CYCLES = 8192;
constexpr int QOS_URGENT = 9;
constexpr int PLANE_LAYER[NUM_PLANES] = {0, 1, 2, 2, 3, 3};
constexpr bool PLANE_CHROMA[NUM_PLANES] = {false, false, false, true, false, true};

enum Fmt {
  ARGB8888 = 0, ABGR8888, RGBA8888, BGRA8888, RGB888, RGB565, ARGB1555, ARGB4444,
  ARGB2101010, INDEX8, UYVY, YUY2, NV12, NV21, P010
};
enum Owner { OUT0 = 0, OUT1 = 1, WB = 2, NONE = 3 };
enum Fault { FAULT_NONE, FAULT_RESP, FAULT_EARLY, FAULT_LATE };

uint64_t cycle_count = 0;
int error_count = 0;

// Staging queue of eight beats; RREADY is high while it has room for three
constexpr int STAGE_DEPTH = 8;
constexpr int FREE_W = 12;
constexpr int STAGE_MARGIN = 3;

// Occupancy of the staging queue at the clock edge, from the probe bound to its ports
int stage_count = -1;

}  // namespace

void tb_stage_count(int count) { stage_count = count; }

namespace {

#define CHECK(cond, ...)                                                      \
  do {                                                                        \
    if (!(cond)) {                                                            \
      if (error_count < 20) {                                                 \
        std::printf("ERROR cycle %llu: ", (unsigned long long)cycle_count);   \
        std::printf(__VA_ARGS__);                                             \
        std::printf("\n");                                                    \
      }                                                                       \
      error_count++;                                                          \
    }                                                                         \
  } while (0)

// Surface contents: each 32-bit word is a hash of its address
uint32_t hash32(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdULL;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ULL;
  x ^= x >> 33;
  return uint32_t(x);
}

void beat_words(uint32_t beat, uint32_t words[8]) {
  for (int i = 0; i < 8; i++) words[i] = hash32((uint64_t(beat) << 3) | uint64_t(i));
}

bool two_plane(int fmt) { return fmt == NV12 || fmt == NV21 || fmt == P010; }

int packed_bytes(int fmt) {
  switch (fmt) {
    case RGB888: return 3;
    case RGB565: case ARGB1555: case ARGB4444: case P010: return 2;
    case INDEX8: case NV12: case NV21: return 1;
    default: return 4;
  }
}

struct Ring {
  int base = 0, size = 0, low = 0, high = 0, urgent = 0;
};

enum Rotation { ROT_NONE = 0, ROT_90 = 1, ROT_270 = 3 };

// Strip walk of one plane of a rotated layer, as the checker derives it
struct Walk {
  int strip_first = 0, strips = 0, tile_first = 0, tiles = 0;
  int line_first = 0, lines = 0, head = 0, tail = 0;
};

struct LayerCfg {
  int owner = NONE;
  bool vis = false;
  int fmt = ARGB8888;
  bool field_fetch = false;
  uint32_t base[2] = {0, 0};
  uint32_t pitch[2] = {0, 0};
  int crop_x = 0, crop_y = 0, crop_w = 0, crop_h = 0;
  int src_x = 0, src_y = 0, src_w = 0, src_h = 0;
  Ring ring[2];
  int rotation = ROT_NONE;
  Walk walk[2];
};

bool rotated(const LayerCfg& c) { return c.rotation == ROT_90 || c.rotation == ROT_270; }

// Element bytes of a tiled plane (table of Tiled surfaces); a tile column holds
// 64 / e elements
int element_bytes(int fmt, bool chroma) {
  if (chroma) return fmt == P010 ? 4 : 2;
  switch (fmt) {
    case RGB565: case ARGB1555: case ARGB4444: case P010: return 2;
    case INDEX8: case NV12: case NV21: return 1;
    default: return 4;
  }
}

// The rotated image R of a layer: its crop offsets, and the plane column of
// a line and the plane row of a sample position (Rotated image, Strip walk)
struct Rotated {
  bool turn90 = true;
  int n_c = 0, y_b = 0, x_r = 0, c = 0, c_prime = 0, vcrop_x = 0, vcrop_y = 0;
  int f[2] = {}, g[2] = {}, h[2] = {}, e[2] = {};

  explicit Rotated(const LayerCfg& l) {
    turn90 = l.rotation == ROT_90;
    n_c = l.field_fetch ? 2 * l.crop_w : l.crop_w;
    y_b = l.crop_y + l.crop_h - 1;
    x_r = l.crop_x + n_c - 1;
    c = y_b % 2 ? y_b : y_b + 1;
    c_prime = x_r % 2 ? x_r : x_r + 1;
    vcrop_x = turn90 ? c - y_b : l.crop_y % 2;
    vcrop_y = turn90 ? l.crop_x % 2 : c_prime - x_r;
    f[0] = l.crop_x - vcrop_y;
    g[0] = c_prime;
    h[0] = c;
    e[0] = l.crop_y - vcrop_x;
    f[1] = l.crop_x / 2;
    g[1] = (c_prime - 1) / 2;
    h[1] = (c - 1) / 2;
    e[1] = l.crop_y / 2;
  }
  int column(int p, int line) const { return turn90 ? line + f[p] : g[p] - line; }
  int row(int p, int sample) const { return turn90 ? h[p] - sample : sample + e[p]; }
};

// Lines and sample positions of a plane on R (Strip walk, Byte ranges of a row)
struct PlaneRange {
  int l0 = 0, n = 0, k0 = 0, k1 = 0;
};

PlaneRange plane_range(const LayerCfg& c, const Rotated& r, bool chroma) {
  PlaneRange pr;
  if (!chroma) {
    pr.l0 = c.src_y;
    pr.n = c.field_fetch ? 2 * c.src_h : c.src_h;
    pr.k0 = c.src_x;
    pr.k1 = c.src_x + c.src_w - 1;
  } else {
    int cr1 = std::min((c.src_y + c.src_h) / 2, (r.vcrop_y + c.crop_w - 1) / 2);
    pr.l0 = c.src_y / 2;
    pr.n = cr1 - pr.l0 + 1;
    pr.k0 = c.src_x / 2;
    pr.k1 = std::min((c.src_x + c.src_w) / 2, (r.vcrop_x + c.crop_h - 1) / 2);
  }
  return pr;
}

// The checker's walk of each used plane of a rotated layer
void derive_walks(LayerCfg& c) {
  c.walk[0] = Walk();
  c.walk[1] = Walk();
  if (!rotated(c) || c.owner == NONE || !c.vis) return;
  Rotated r(c);
  for (int p = 0; p < 2; p++) {
    if (p == 1 && !two_plane(c.fmt)) continue;
    int e = element_bytes(c.fmt, p == 1);
    int t = 64 / e;
    PlaneRange pr = plane_range(c, r, p == 1);
    int col0 = r.column(p, pr.l0), col1 = r.column(p, pr.l0 + pr.n - 1);
    int y0 = r.row(p, pr.k0), y1 = r.row(p, pr.k1);
    Walk& w = c.walk[p];
    w.strip_first = col0 / 2;
    w.strips = std::abs(col1 / 2 - col0 / 2) + 1;
    w.tile_first = y0 / t;
    w.tiles = std::abs(y1 / t - y0 / t) + 1;
    w.line_first = r.turn90 ? col0 % 2 : 1 - col0 % 2;
    w.lines = pr.n;
    w.head = (r.turn90 ? t - 1 - y0 % t : y0 % t) * e;
    w.tail = (r.turn90 ? y1 % t : t - 1 - y1 % t) * e;
  }
}

// Show the whole rotated crop and derive the walks
void show_whole_rotated(LayerCfg& c) {
  Rotated r(c);
  c.src_x = r.vcrop_x;
  c.src_w = c.crop_h;
  c.src_y = r.vcrop_y;
  c.src_h = c.crop_w;
  derive_walks(c);
}

// Byte of a surface whose 32-bit words are hashes of their addresses
uint8_t surface_byte(uint64_t addr) {
  uint32_t word = hash32(((addr >> 5) << 3) | ((addr >> 2) & 7));
  return uint8_t(word >> (8 * (addr & 3)));
}

// The beats and bursts of one plane for one frame, from the specification
struct Plan {
  bool used = false;
  int urgent = 0;
  std::vector<uint32_t> beats;
  std::vector<std::pair<uint32_t, int>> bursts;
  uint64_t win_lo = 0, win_hi = 0;
  // A tiled plane: the words each pass pushes, and the window's tiles
  bool tiled = false;
  std::vector<std::array<uint32_t, 8>> words;
  uint64_t base = 0, pitch = 0, ring_words = 0;
  int tx0 = 0, tx1 = 0, ty0 = 0, ty1 = 0;
  int passes = 0, skipped = 0, dropped = 0;
  bool skipped_first = false, skipped_last = false;

  // A burst inside the window: one whole tile of it (Fetch)
  bool in_window(uint32_t beat, int len) const {
    uint64_t lo = uint64_t(beat) << 5;
    if (!tiled) return lo >= win_lo && (uint64_t(beat + len) << 5) <= win_hi;
    if (lo < base || len != 4 || pitch == 0) return false;
    uint64_t off = lo - base;
    uint64_t ty = off / pitch, rest = off % pitch;
    uint64_t tx = rest / 128;
    return rest % 128 == 0 && int(tx) >= tx0 && int(tx) <= tx1 && int(ty) >= ty0 && int(ty) <= ty1;
  }
};

// A rotated plane: the fetch walks strips and their tiles, one burst each;
// each needed line is a pass over its strip that pushes the 64 bytes of the
// line's column of every tile, elements in sample order, less a word of head
// or tail (Strip walk, Passes)
Plan make_rotated_plan(const LayerCfg& c, bool chroma, int parity) {
  Plan p;
  p.used = true;
  p.tiled = true;
  int pi = chroma ? 1 : 0;
  p.urgent = c.ring[pi].urgent;
  p.ring_words = uint64_t(c.ring[pi].size) * 64;
  p.base = c.base[pi];
  p.pitch = 128u * c.pitch[pi];
  const Walk& w = c.walk[pi];
  Rotated r(c);
  int e = element_bytes(c.fmt, chroma);
  int t_rows = 64 / e;
  int x_min = c.crop_x, x_max = c.crop_x + r.n_c - 1, y_min = c.crop_y, y_max = r.y_b;
  if (chroma) {
    x_min /= 2;
    x_max /= 2;
    y_min /= 2;
    y_max /= 2;
  }
  p.tx0 = x_min / 2;
  p.tx1 = x_max / 2;
  p.ty0 = y_min / t_rows;
  p.ty1 = y_max / t_rows;
  auto tile_row = [&](int t) { return r.turn90 ? w.tile_first - t : w.tile_first + t; };
  auto strip_column = [&](int s) { return r.turn90 ? w.strip_first + s : w.strip_first - s; };
  for (int s = 0; s < w.strips; s++) {
    for (int t = 0; t < w.tiles; t++) {
      uint64_t addr = p.base + uint64_t(tile_row(t)) * p.pitch + uint64_t(strip_column(s)) * 128;
      p.bursts.push_back({uint32_t(addr >> 5), 4});
    }
  }
  PlaneRange pr = plane_range(c, r, chroma);
  std::vector<bool> strip_read(size_t(w.strips), false);
  for (int i = 0; i < pr.n; i++) {
    if (c.field_fetch && i % 2 != parity) continue;
    int col = r.column(pi, pr.l0 + i);
    int s = std::abs(col / 2 - w.strip_first);
    if (s >= w.strips) {
      std::printf("ERROR: line %d of the walk lies outside its strips\n", i);
      continue;
    }
    strip_read[size_t(s)] = true;
    p.passes++;
    std::vector<uint8_t> bytes;
    for (int t = 0; t < w.tiles; t++) {
      for (int j = 0; j < t_rows; j++) {
        int y = tile_row(t) * t_rows + (r.turn90 ? t_rows - 1 - j : j);
        uint64_t addr = p.base + uint64_t(y / t_rows) * p.pitch + uint64_t(col / 2) * 128 +
                        uint64_t(col % 2) * 64 + uint64_t(y % t_rows) * uint64_t(e);
        for (int b = 0; b < e; b++) bytes.push_back(surface_byte(addr + uint64_t(b)));
      }
    }
    size_t first = w.head >= 32 ? 1 : 0;
    size_t end = bytes.size() / 32 - (w.tail >= 32 ? 1 : 0);
    p.dropped += int(first) + int(bytes.size() / 32 - end);
    for (size_t k = first; k < end; k++) {
      std::array<uint32_t, 8> word;
      std::memcpy(word.data(), &bytes[32 * k], 32);
      p.words.push_back(word);
      p.beats.push_back(uint32_t(p.words.size() - 1));
    }
  }
  for (bool read : strip_read) p.skipped += read ? 0 : 1;
  p.skipped_first = w.strips > 1 && !strip_read.front();
  p.skipped_last = w.strips > 1 && !strip_read.back();
  return p;
}

Plan make_plan(const LayerCfg& c, bool chroma, int parity) {
  Plan p;
  if (c.owner == NONE || !c.vis) return p;
  if (chroma && !two_plane(c.fmt)) return p;
  if (rotated(c)) return make_rotated_plan(c, chroma, parity);
  p.used = true;
  int pi = chroma ? 1 : 0;
  p.urgent = c.ring[pi].urgent;
  uint64_t start = 0, end = 0, crop_end = 0;
  int cs0 = c.src_x / 2;
  int cs1 = std::min((c.src_x + c.src_w) / 2, (c.crop_x + c.crop_w - 1) / 2);
  int cs_max = (c.crop_x + c.crop_w - 1) / 2;
  std::vector<int> rows;
  int first_row = 0, last_row = 0;
  if (chroma) {
    int s = (c.fmt == P010) ? 2 : 1;
    start = uint64_t(cs0) * 2 * s;
    end = uint64_t(cs1 + 1) * 2 * s;
    crop_end = uint64_t(cs_max + 1) * 2 * s;
    int cr0 = c.src_y / 2;
    int cr1 = std::min((c.src_y + c.src_h) / 2, (c.crop_y + c.crop_h - 1) / 2);
    for (int r = cr0; r <= cr1; r++) rows.push_back(r);
    first_row = c.crop_y / 2;
    last_row = (c.crop_y + c.crop_h - 1) / 2;
  } else {
    if (c.fmt == UYVY || c.fmt == YUY2) {
      start = uint64_t(cs0) * 4;
      end = uint64_t(cs1 + 1) * 4;
      crop_end = uint64_t(cs_max + 1) * 4;
    } else {
      int b = packed_bytes(c.fmt);
      start = uint64_t(c.src_x) * b;
      end = uint64_t(c.src_x + c.src_w) * b;
      crop_end = uint64_t(c.crop_x + c.crop_w) * b;
    }
    for (int r = 0; r < c.src_h; r++)
      rows.push_back(c.field_fetch ? c.src_y + 2 * r + parity : c.src_y + r);
    first_row = c.crop_y;
    last_row = c.field_fetch ? c.crop_y + 2 * c.crop_h - 1 : c.crop_y + c.crop_h - 1;
  }
  for (int y : rows) {
    uint64_t row = c.base[pi] + uint64_t(y) * c.pitch[pi];
    uint32_t first = uint32_t((row + start) >> 5);
    uint32_t last = uint32_t((row + end - 1) >> 5);
    for (uint32_t b = first; b <= last;) {
      int n = std::min<int>(4 - int(b & 3), int(last - b + 1));
      p.bursts.push_back({b, n});
      for (int i = 0; i < n; i++) p.beats.push_back(b + i);
      b += n;
    }
  }
  p.win_lo = c.base[pi] + uint64_t(first_row) * c.pitch[pi];
  p.win_hi = (c.base[pi] + uint64_t(last_row) * c.pitch[pi] + crop_end + 31) & ~uint64_t(31);
  return p;
}

// Random numbers of one test
struct Rng {
  std::mt19937_64 gen;
  explicit Rng(uint64_t seed) : gen(seed) {}
  int range(int lo, int hi) { return lo + int(gen() % uint64_t(hi - lo + 1)); }
  bool chance(double p) { return double(gen() % 1000000) < p * 1000000.0; }
};

// Knobs of one test
struct Params {
  double arready = 1.0;
  double r_stall = 0.0;
  int latency_min = 4, latency_max = 40;
  bool interleave = true;
  double resp_error = 0.0, early_last = 0.0, late_last = 0.0;
  double stray = 0.0, stray_foreign = 0.0;
  bool error_on_last = false;
  double lost_last = 0.0;
  double pop = 1.0;
  int fifo_depth = 8;
  // Order of beats of different IDs: 0 any, 1 in the column of the previous
  // beat when one can be, 2 in the column most of the last eight beats used
  int column_order = 0;
  bool rready_rule = false;  // RREADY against the staging queue's occupancy
};

// Burst as the memory serves it
struct MemBurst {
  uint32_t beat = 0;
  int len = 0;
  int sent = 0;
  int fault = FAULT_NONE;
  int fault_beat = 0;
  int resp = 2;
  bool extra = false;
  uint64_t ready = 0;
  int plane = -1;  // plane and index of the first beat in the plane's frame, when known
  int index = 0;
};

// Burst as the specification says the fetch records it; it is outstanding
// from its AR handshake
struct Record {
  int len = 0;
  int epoch = 0;
  bool bad = false;
  bool accepted = false;
};

struct LayerRef {
  std::deque<Record> records;
  int quiet = 0;
  int count = 0;
  bool stray_open = false;
  bool hit = false;
  int epoch = 0;
  int gen = 0;

  // Only the newest record can still wait for its AR handshake
  size_t outstanding() const {
    return records.size() - (!records.empty() && !records.back().accepted ? 1 : 0);
  }
};

struct Consumer {
  bool active = false;
  bool aborted = false;
  Plan plan;
  size_t index = 0;
  int level = 0;
  uint64_t frames = 0;
  uint64_t words = 0;
  uint64_t idle_since = 0;
};

struct Beat {
  bool valid = false;
  int id = 0;
  uint32_t beat = 0;
  bool last = false;
  int resp = 0;
  bool junk = false;
};

class Bench {
 public:
  Bench(Vtb_memory* top, uint64_t seed) : top_(top), rng_(seed) {}

  Vtb_memory* top_;
  Rng rng_;
  Params prm;
  LayerCfg cfg[NUM_LAYERS];
  LayerCfg written[NUM_LAYERS];
  LayerRef ref[NUM_LAYERS];
  std::map<int, Plan> plans[NUM_PLANES];
  size_t plan_next[NUM_PLANES] = {};
  Consumer cons[NUM_PLANES];
  std::deque<MemBurst> mq[8];
  Beat present;
  Beat accepted_prev;
  int in_flight = 0;
  int field[NUM_LAYERS] = {};

  // Cycle inputs chosen by the scenario
  unsigned start_mask = 0;
  std::deque<std::pair<unsigned, uint32_t>> cfg_queue;
  bool reset_now = false;
  bool force_stray_ahead = false;

  // Previous-cycle state used for edge-relative checks
  bool prev_arvalid = false;
  bool prev_ar_fire = false;
  int epoch_begin_prev[NUM_LAYERS] = {};
  int gen_begin_prev[NUM_LAYERS] = {};
  unsigned expect_hit = 0, expect_error = 0;
  uint64_t hits_seen = 0, errors_seen = 0, strays_sent = 0, faults_sent = 0;
  uint64_t r_beats = 0, pushed_words = 0, ar_count = 0;
  uint64_t pushes = 0;
  uint64_t max_in_flight = 0;
  uint64_t dr3_dropped = 0;
  uint64_t lost_sent = 0;
  uint64_t starved_pulses = 0, urgent_cycles = 0, owed_since = 0;
  uint64_t urgent_first = 0, normal_first = 0;

  // Prefill of each plane by the starvation rule: from the layer's start or
  // hit until the plane has taken LOW x 512 bytes and a beat, with the LOW of
  // the start. The monitor sees the count a cycle late and answers a cycle
  // after that, so its flag follows the taken words by two cycles.
  int ring_low[NUM_LAYERS][2] = {};
  int prefill_low[NUM_PLANES] = {};
  uint64_t prefill_taken[NUM_PLANES] = {};
  bool prefill_done[NUM_PLANES] = {};
  unsigned expect_layer_starved = 0;
  uint64_t layer_starve_events[NUM_LAYERS] = {};
  uint64_t prefill_quiet = 0;
  unsigned prev_layer_starved = 0;
  int disabled_layer = -1;
  unsigned last_starved = 0;
  bool last_pushed = false;
  uint64_t trace_from = ~0ULL;

  // Urgency after delivery: planes whose consumer is held without room, the
  // last RLAST handshake of each layer, the sampled urgency and empty rings,
  // and the plane and QoS of the last request
  unsigned hold_room = 0;
  uint64_t rlast_at[NUM_LAYERS] = {};
  bool urgent_now = false;
  unsigned ring_empty_now = 0;
  int request_plane = -1, request_qos = -1;
  uint64_t requests = 0;

  // Staging queue and buffer columns
  size_t plan_beat[NUM_PLANES] = {};
  int ar_plane = -1, ar_index = 0;
  int last_column = -1;
  unsigned recent_columns = 0;
  uint64_t column_beats = 0, column_same = 0;
  uint64_t stage_histogram[STAGE_DEPTH + 2] = {};
  uint64_t backpressure = 0, rready_falls = 0;
  bool prev_rready = false;

  // Queue a bank write; the top takes one field a cycle
  void write_cfg(int layer, const LayerCfg& c) {
    auto put = [&](int field_id, uint32_t value) {
      cfg_queue.push_back({unsigned(layer << 5 | field_id), value});
    };
    put(0, unsigned(c.owner));
    put(1, c.vis);
    put(2, unsigned(c.fmt));
    put(3, c.field_fetch);
    put(4, c.base[0]);
    put(5, c.base[1]);
    put(6, c.pitch[0]);
    put(7, c.pitch[1]);
    put(8, unsigned(c.crop_x));
    put(9, unsigned(c.crop_y));
    put(10, unsigned(c.crop_w));
    put(11, unsigned(c.crop_h));
    put(12, unsigned(c.src_x));
    put(13, unsigned(c.src_y));
    put(14, unsigned(c.src_w));
    put(15, unsigned(c.src_h));
    put(20, unsigned(c.rotation));
    for (int p = 0; p < 2; p++) {
      const Walk& w = c.walk[p];
      put(21 + 4 * p, unsigned(w.strip_first) | unsigned(w.strips) << 16);
      put(22 + 4 * p, unsigned(w.tile_first) | unsigned(w.tiles) << 16);
      put(23 + 4 * p, unsigned(w.lines) | unsigned(w.line_first) << 16);
      put(24 + 4 * p, unsigned(w.head) | unsigned(w.tail) << 8);
    }
    for (int r = 0; r < 2; r++) {
      put(16 + 2 * r, unsigned(c.ring[r].base | c.ring[r].size << 8));
      put(17 + 2 * r, unsigned(c.ring[r].low | c.ring[r].high << 8 | c.ring[r].urgent << 16));
    }
    written[layer] = c;
  }

  void set_data(const uint32_t words[8]) {
    for (int i = 0; i < 8; i++) top_->i_rdata[i] = words[i];
  }

  // One clock cycle
  void step() {
    // Drive this cycle's inputs
    top_->i_rst_n = !reset_now;
    top_->i_layer_start = reset_now ? 0 : start_mask;
    unsigned field_bits = 0;
    for (int l = 0; l < NUM_LAYERS; l++) field_bits |= unsigned(field[l]) << l;
    top_->i_layer_field = field_bits;
    top_->i_qos_normal = QOS_NORMAL;
    top_->i_qos_urgent = QOS_URGENT;
    top_->i_cfg_we = 0;
    if (!cfg_queue.empty()) {
      top_->i_cfg_we = 1;
      top_->i_cfg_layer = cfg_queue.front().first >> 5;
      top_->i_cfg_field = cfg_queue.front().first & 31;
      top_->i_cfg_value = cfg_queue.front().second;
    }
    top_->i_arready = rng_.chance(prm.arready);
    top_->i_rvalid = present.valid;
    top_->i_rid = present.id;
    top_->i_rlast = present.last;
    top_->i_rresp = present.resp;
    uint32_t words[8];
    if (present.junk) {
      for (int i = 0; i < 8; i++) words[i] = 0xdead0000u | unsigned(i);
    } else {
      beat_words(present.beat, words);
    }
    set_data(words);
    unsigned room = 0;
    for (int p = 0; p < NUM_PLANES; p++) {
      if (!(hold_room >> p & 1) && prm.fifo_depth - cons[p].level >= 2) room |= 1u << p;
    }
    top_->i_pb_room = room;

    // Sample the cycle's outputs, then take the clock edge
    top_->i_clk = 0;
    top_->eval();
    bool arvalid = top_->o_arvalid;
    bool ar_fire = arvalid && top_->i_arready;
    int arid = top_->o_arid;
    uint32_t araddr = top_->o_araddr;
    int arlen = top_->o_arlen;
    bool ar_ok = top_->o_arsize == 5 && top_->o_arburst == 1 && top_->o_arlock == 0 &&
                 top_->o_arcache == 3 && top_->o_arprot == 0;
    bool r_fire = present.valid && top_->o_rready;
    bool rready = top_->o_rready;
    unsigned pb_valid = top_->o_pb_valid;
    unsigned pb_wvalid = top_->o_pb_wvalid;
    uint32_t pb_data[16];
    for (int i = 0; i < 16; i++) pb_data[i] = top_->o_pb_data[i];
    unsigned layer_hit = top_->o_layer_hit;
    unsigned bus_error = top_->o_bus_error;
    int arqos = top_->o_arqos;
    bool urgent = top_->o_urgent;
    unsigned starved = top_->o_starved;
    // A ring is empty when all of its space is free
    unsigned ring_empty = 0;
    for (int p = 0; p < NUM_PLANES; p++) {
      uint64_t free = 0;
      for (int b = 0; b < FREE_W; b++) {
        int bit = p * FREE_W + b;
        free |= uint64_t(top_->o_plane_free[bit / 32] >> (bit % 32) & 1) << b;
      }
      if (free == cons[p].plan.ring_words) ring_empty |= 1u << p;
    }
    last_starved = starved;
    last_pushed = pb_valid != 0;
    urgent_now = urgent;
    ring_empty_now = ring_empty;
    unsigned layer_starved = top_->o_layer_starved;
    int low_in_cycle[NUM_LAYERS][2];
    std::memcpy(low_in_cycle, ring_low, sizeof(ring_low));
    stage_count = -1;
    top_->i_clk = 1;
    top_->eval();
    cycle_count++;
    if (!cfg_queue.empty()) {
      unsigned key = cfg_queue.front().first;
      uint32_t value = cfg_queue.front().second;
      cfg_queue.pop_front();
      if ((key & 31) == 19) cfg[key >> 5] = written[key >> 5];
      if ((key & 31) == 17 || (key & 31) == 19) ring_low[key >> 5][(key & 31) == 19] = int(value & 0xFF);
      if (key == 31) std::memset(ring_low, 0, sizeof(ring_low));
    }

    if (reset_now) {
      CHECK(!arvalid && !rready, "AXI handshake enabled in reset");
      reset_models();
      return;
    }

    // Staging queue: never beyond its depth, RREADY low only when nearly full
    if (stage_count >= 0) {
      CHECK(stage_count <= STAGE_DEPTH, "staging queue holds %d beats", stage_count);
      stage_histogram[std::min(stage_count, STAGE_DEPTH + 1)]++;
      if (prm.rready_rule) {
        bool want = STAGE_DEPTH - stage_count >= STAGE_MARGIN;
        CHECK(rready == want, "RREADY %d with %d beats staged", rready, stage_count);
      }
    }
    if (present.valid && !rready) backpressure++;
    if (prev_rready && !rready) rready_falls++;
    prev_rready = rready;

    int epoch_begin[NUM_LAYERS];
    int gen_begin[NUM_LAYERS];
    for (int l = 0; l < NUM_LAYERS; l++) {
      epoch_begin[l] = ref[l].epoch;
      gen_begin[l] = ref[l].gen;
    }

    if (cycle_count >= trace_from) {
      std::printf("[%llu] start %x ar %d/%d id %d %08x len %d r %d/%d id %d last %d resp %d junk %d "
                  "push %x/%x hit %x err %x\n",
                  (unsigned long long)cycle_count, start_mask, arvalid, ar_fire, arid, araddr,
                  arlen + 1, present.valid, r_fire, present.id, present.last, present.resp,
                  present.junk, pb_valid, pb_wvalid, layer_hit, bus_error);
    }

    // A new address is the burst picked in the previous cycle
    if (arvalid && (!prev_arvalid || prev_ar_fire)) {
      CHECK(ar_ok, "AR attributes wrong");
      CHECK(arid < NUM_LAYERS, "ARID %d is not a layer", arid);
      CHECK((araddr & 31) == 0, "ARADDR %08x not beat aligned", araddr);
      CHECK(arlen <= 3 && int(((araddr >> 5) & 3) + arlen) <= 3,
            "burst %08x len %d crosses 128 bytes", araddr, arlen + 1);
      CHECK(arqos == QOS_NORMAL || arqos == QOS_URGENT, "ARQOS %d", arqos);
      if (arid < NUM_LAYERS) {
        check_qos(arid, araddr >> 5, arqos, gen_begin_prev[arid]);
        for (const auto& old : ref[arid].records) {
          CHECK(old.epoch == epoch_begin_prev[arid],
                "layer %d issued while bursts of an older epoch were outstanding", arid);
        }
        Record rec;
        rec.len = arlen + 1;
        rec.epoch = epoch_begin_prev[arid];
        ref[arid].records.push_back(rec);
        check_ar(arid, araddr >> 5, arlen + 1, gen_begin_prev[arid]);
        request_plane = ar_plane;
        request_qos = arqos;
        requests++;
      }
      ar_count++;
    }
    if (ar_fire) {
      MemBurst b;
      b.beat = araddr >> 5;
      b.len = arlen + 1;
      b.ready = cycle_count + rng_.range(prm.latency_min, prm.latency_max);
      b.plane = ar_plane;
      b.index = ar_index;
      pick_fault(b);
      mq[arid & 7].push_back(b);
      in_flight++;
      CHECK(in_flight <= MAX_READS, "%d bursts in flight", in_flight);
      max_in_flight = std::max<uint64_t>(max_in_flight, in_flight);
    }
    prev_arvalid = arvalid;
    prev_ar_fire = ar_fire;

    // Forget the bursts of a quiet ID, then classify last cycle's beat; the
    // burst accepted in this cycle is outstanding from the next
    unsigned hit_next = 0, error_next = 0;
    size_t records_begin[NUM_LAYERS];
    for (int l = 0; l < NUM_LAYERS; l++) records_begin[l] = ref[l].outstanding();
    accept_layer = ar_fire && arid < NUM_LAYERS ? arid : -1;
    forget_lost(hit_next, error_next);
    if (accepted_prev.valid) classify(accepted_prev, hit_next, error_next);
    for (int l = 0; l < NUM_LAYERS; l++) {
      bool beat_of = accepted_prev.valid && accepted_prev.id == l;
      if (records_begin[l] == 0 || beat_of || accept_layer == l || lost_now[l]) {
        ref[l].quiet = 0;
      } else if (ref[l].quiet < LOST_CYCLES - 1) {
        ref[l].quiet++;
      }
    }
    if (accept_layer >= 0) {
      auto& records = ref[accept_layer].records;
      CHECK(!records.empty() && !records.back().accepted,
            "AR handshake of layer %d with no burst waiting", accept_layer);
      if (!records.empty()) records.back().accepted = true;
    }

    // Layer events must match the prediction of the previous cycle
    CHECK(layer_hit == expect_hit, "o_layer_hit %x, expected %x", layer_hit, expect_hit);
    CHECK(bus_error == expect_error, "o_bus_error %x, expected %x", bus_error, expect_error);
    expect_hit = hit_next;
    expect_error = error_next;
    hits_seen += __builtin_popcount(layer_hit);
    errors_seen += __builtin_popcount(bus_error);
    for (int p = 0; p < NUM_PLANES; p++) {
      if (layer_hit >> PLANE_LAYER[p] & 1) cons[p].aborted = true;
    }

    // Check every pushed word against the surface
    CHECK((pb_valid & (pb_valid - 1)) == 0, "push to several planes");
    for (int p = 0; p < NUM_PLANES; p++) {
      if (!(pb_valid >> p & 1)) continue;
      CHECK(!(start_mask >> PLANE_LAYER[p] & 1), "push to plane %d in its start cycle", p);
      CHECK(pb_wvalid & 1, "push without word 0");
      int n = (pb_wvalid & 2) ? 2 : 1;
      pushes++;
      Consumer& c = cons[p];
      for (int w = 0; w < n; w++) {
        if (!c.active || c.index >= c.plan.beats.size()) {
          CHECK(false, "push to plane %d with no word due", p);
          continue;
        }
        uint32_t expect[8];
        if (c.plan.tiled) {
          std::memcpy(expect, c.plan.words[c.index].data(), 32);
          CHECK(std::memcmp(expect, &pb_data[8 * w], 32) == 0,
                "plane %d pass word %zu wrong data %08x %08x, expected %08x %08x", p, c.index,
                pb_data[8 * w], pb_data[8 * w + 7], expect[0], expect[7]);
        } else {
          beat_words(c.plan.beats[c.index], expect);
          CHECK(std::memcmp(expect, &pb_data[8 * w], 32) == 0,
                "plane %d word %zu (beat %08x) wrong data %08x, expected %08x", p, c.index,
                c.plan.beats[c.index] << 5, pb_data[8 * w], expect[0]);
        }
        c.index++;
        c.words++;
        pushed_words++;
      }
      c.level += n;
      CHECK(c.level <= prm.fifo_depth, "plane %d FIFO overflow", p);
      if (c.index == c.plan.beats.size()) c.frames++;
    }

    // Urgency and starvation only while a frame is owed
    bool owed = false;
    for (int p = 0; p < NUM_PLANES; p++) {
      const Consumer& c = cons[p];
      bool plane_owed = c.active && !c.aborted && c.index < c.plan.beats.size();
      // A rotated plane's frame is delivered only when every tile has
      // returned, and a last strip that no line needs comes after its last
      // word: the plane may stay urgent until the buffer has released it, as
      // it releases it once published, within SKIP_CYCLES
      bool skipping = false;
      if (c.active && !c.aborted && c.plan.tiled) {
        bool due = tiles_due(p);
        if (due) tiles_due_at[p] = cycle_count;
        bool empty = ring_empty >> p & 1;
        skipping = due || (c.plan.skipped > 0 && !empty);
        CHECK(!c.plan.skipped || empty || due || cycle_count <= tiles_due_at[p] + SKIP_CYCLES,
              "plane %d keeps a skipped strip %d cycles after its last tile", p, SKIP_CYCLES);
      }
      owed = owed || plane_owed || skipping;
      if (plane_owed) {
        cons[p].idle_since = cycle_count;
      } else if (cycle_count > cons[p].idle_since + 2) {
        CHECK(!(starved >> p & 1), "plane %d starved with no frame owed", p);
      }
      if (starved >> p & 1) starved_pulses++;
    }
    if (owed) owed_since = cycle_count;
    CHECK(!urgent || cycle_count <= owed_since + 2, "o_urgent with no frame owed");
    if (urgent && cycle_count == owed_since + 3 && error_count <= 20) show_planes();
    if (urgent) urgent_cycles++;
    check_prefill(starved, layer_starved, pb_valid, pb_wvalid, layer_hit, low_in_cycle);

    // Consumers read at their own pace
    for (int p = 0; p < NUM_PLANES; p++) {
      if (cons[p].level > 0 && rng_.chance(prm.pop)) cons[p].level--;
    }

    // Starts: new epoch, new frame plan, empty consumer
    for (int l = 0; l < NUM_LAYERS; l++) {
      if (!(start_mask >> l & 1)) continue;
      LayerRef& r = ref[l];
      r.epoch++;
      r.gen++;
      r.hit = false;
      for (int p = 0; p < NUM_PLANES; p++) {
        if (PLANE_LAYER[p] != l) continue;
        Plan plan = make_plan(cfg[l], PLANE_CHROMA[p], field[l]);
        plans[p][r.gen] = plan;
        plans[p].erase(r.gen - 3);
        plan_next[p] = 0;
        plan_beat[p] = 0;
        Consumer& c = cons[p];
        c.active = plan.used && !plan.beats.empty();
        c.aborted = false;
        c.plan = plan;
        c.index = 0;
        c.level = 0;
      }
    }
    start_mask = 0;

    // Read data handshake
    if (r_fire) {
      if (present.last && present.id < NUM_LAYERS) rlast_at[present.id] = cycle_count;
      accepted_prev = present;
      r_beats++;
      present.valid = false;
    } else {
      accepted_prev.valid = false;
    }
    for (int l = 0; l < NUM_LAYERS; l++) {
      epoch_begin_prev[l] = epoch_begin[l];
      gen_begin_prev[l] = gen_begin[l];
    }
    if (!present.valid) next_beat();
  }

  uint64_t tiles_due_at[NUM_PLANES] = {};
  static constexpr uint64_t SKIP_CYCLES = 100;

  // Each plane's frame and walk, after a failed check
  void show_planes() {
    for (int p = 0; p < NUM_PLANES; p++) {
      const Consumer& c = cons[p];
      const LayerCfg& l = cfg[PLANE_LAYER[p]];
      const Walk& w = l.walk[PLANE_CHROMA[p]];
      std::printf("  plane %d: urgent %d, active %d aborted %d, word %zu of %zu, tiles due %d at %llu, "
                  "format %d rotation %d field %d/%d walk %d+%d %d+%d %d %d %d %d\n",
                  p, int(top_->o_plane_urgent >> p & 1), c.active, c.aborted, c.index,
                  c.plan.beats.size(), tiles_due(p),
                  (unsigned long long)tiles_due_at[p], l.fmt, l.rotation, l.field_fetch,
                  field[PLANE_LAYER[p]], w.strip_first, w.strips, w.tile_first, w.tiles,
                  w.line_first, w.lines, w.head, w.tail);
    }
  }

  // Tiles of a plane's frame not yet issued or still in flight
  bool tiles_due(int p) {
    auto it = plans[p].find(ref[PLANE_LAYER[p]].gen);
    if (it != plans[p].end() && plan_next[p] < it->second.bursts.size()) return true;
    for (const auto& b : mq[PLANE_LAYER[p]]) {
      if (b.plane == p) return true;
    }
    // A burst whose last beat was lost stays outstanding until it is forgotten
    for (const auto& rec : ref[PLANE_LAYER[p]].records) {
      if (rec.epoch == ref[PLANE_LAYER[p]].epoch) return true;
    }
    return false;
  }

  // Starvation after the prefill, every cycle
  void check_prefill(unsigned starved, unsigned layer_starved, unsigned pb_valid, unsigned pb_wvalid,
                     unsigned layer_hit, const int low_in_cycle[NUM_LAYERS][2]) {
    CHECK(layer_starved == expect_layer_starved, "layer starvation %x, expected %x", layer_starved,
          expect_layer_starved);
    for (int l = 0; l < NUM_LAYERS; l++) {
      if ((layer_starved >> l & 1) && !(prev_layer_starved >> l & 1)) layer_starve_events[l]++;
    }
    prev_layer_starved = layer_starved;

    // Flag the planes starved past their prefill
    expect_layer_starved = 0;
    for (int p = 0; p < NUM_PLANES; p++) {
      if (!(starved >> p & 1)) continue;
      if (prefill_done[p]) {
        expect_layer_starved |= 1u << PLANE_LAYER[p];
      } else {
        prefill_quiet++;
      }
    }

    // Count the words taken since the start or hit
    for (int p = 0; p < NUM_PLANES; p++) {
      int l = PLANE_LAYER[p];
      if ((start_mask >> l & 1) || (layer_hit >> l & 1)) {
        if (start_mask >> l & 1) prefill_low[p] = low_in_cycle[l][PLANE_CHROMA[p]];
        prefill_taken[p] = 0;
        prefill_done[p] = false;
        continue;
      }
      bool reached = prefill_taken[p] != 0 && prefill_taken[p] >= uint64_t(prefill_low[p]) * 16;
      if (!prefill_done[p]) {
        unsigned words = (pb_valid >> p & 1) ? unsigned(__builtin_popcount(pb_wvalid)) : 0;
        prefill_taken[p] += words;
      }
      prefill_done[p] = prefill_done[p] || reached;
    }
  }

  // Address checks: the next burst of one of the layer's planes, in window
  void check_ar(int layer, uint32_t beat, int len, int gen) {
    bool matched = false;
    ar_plane = -1;
    for (int p = 0; p < NUM_PLANES && !matched; p++) {
      if (PLANE_LAYER[p] != layer) continue;
      auto it = plans[p].find(gen);
      if (it == plans[p].end() || !it->second.used) continue;
      const Plan& plan = it->second;
      bool in_window = plan.in_window(beat, len);
      if (gen == ref[layer].gen) {
        size_t k = plan_next[p];
        if (k < plan.bursts.size() && plan.bursts[k].first == beat) {
          CHECK(plan.bursts[k].second == len, "layer %d burst %08x has %d beats, expected %d",
                layer, beat << 5, len, plan.bursts[k].second);
          CHECK(in_window, "burst %08x outside the window of plane %d", beat << 5, p);
          plan_next[p]++;
          ar_plane = p;
          ar_index = int(plan_beat[p]);
          plan_beat[p] += size_t(len);
          matched = true;
        }
      } else if (in_window) {
        matched = true;
      }
    }
    CHECK(matched, "layer %d burst %08x len %d is not its next burst", layer, beat << 5, len);
  }

  // The first burst of a plane's frame finds its ring empty, so it is urgent
  // exactly when the plane's URGENT threshold is above zero
  void check_qos(int layer, uint32_t beat, int qos, int gen) {
    if (gen != ref[layer].gen) return;
    for (int p = 0; p < NUM_PLANES; p++) {
      if (PLANE_LAYER[p] != layer) continue;
      auto it = plans[p].find(ref[layer].gen);
      if (it == plans[p].end() || it->second.bursts.empty()) continue;
      if (plan_next[p] != 0 || it->second.bursts[0].first != beat) continue;
      bool want = it->second.urgent > 0;
      CHECK(qos == (want ? QOS_URGENT : QOS_NORMAL), "plane %d first burst ARQOS %d", p, qos);
      if (want) urgent_first++; else normal_first++;
    }
  }

  // Faults injected into a burst at its acceptance
  void pick_fault(MemBurst& b) {
    b.fault = FAULT_NONE;
    b.resp = rng_.chance(0.5) ? 2 : 3;
    if (rng_.chance(prm.resp_error)) {
      b.fault = FAULT_RESP;
      b.fault_beat = prm.error_on_last ? b.len - 1 : rng_.range(0, b.len - 1);
    } else if (b.len > 1 && rng_.chance(prm.early_last)) {
      b.fault = FAULT_EARLY;
      b.fault_beat = rng_.range(0, b.len - 2);
    } else if (rng_.chance(prm.late_last)) {
      b.fault = FAULT_LATE;
    }
    if (b.fault != FAULT_NONE) faults_sent++;
  }

  // The memory chooses the next beat to present
  void next_beat() {
    present = Beat();
    if (rng_.chance(prm.r_stall)) return;

    // Stray beats: an ID with nothing outstanding, or an ID of no layer
    if (rng_.chance(prm.stray_foreign)) {
      present.valid = true;
      present.id = rng_.range(NUM_LAYERS, 7);
      present.last = true;
      present.junk = true;
      strays_sent++;
      return;
    }
    if (force_stray_ahead || rng_.chance(prm.stray)) {
      int l = rng_.range(0, NUM_LAYERS - 1);
      bool ahead = force_stray_ahead;
      if (ahead) {
        for (int k = 0; k < NUM_LAYERS; k++) {
          if (!mq[k].empty() && mq[k].front().sent == 0 && ref[k].count == 0) {
            l = k;
            break;
          }
        }
      }
      // Without RLAST a stray is caught even if a burst of that ID is
      // outstanding, unless that burst also ends early: the two faults
      // cancel. Otherwise only an ID that cannot issue is safe.
      bool idle = mq[l].empty() && ref[l].records.empty() && !prev_arvalid;
      bool quiet = idle && (ref[l].hit || !layer_fetching(l));
      if (ahead || quiet || (idle && prm.early_last == 0.0)) {
        present.valid = true;
        present.id = l;
        present.last = quiet && !ahead && rng_.chance(0.5);
        present.junk = true;
        strays_sent++;
        force_stray_ahead = false;
        return;
      }
    }

    std::vector<int> ready;
    for (int id = 0; id < 8; id++) {
      if (!mq[id].empty() && mq[id].front().ready <= cycle_count) ready.push_back(id);
    }
    if (ready.empty()) return;
    int id = ready[prm.interleave ? rng_.range(0, int(ready.size()) - 1) : 0];
    if (prm.column_order != 0) id = column_order_id(ready);
    MemBurst& b = mq[id].front();
    present.valid = true;
    present.id = id;
    if (b.extra) {
      present.junk = true;
      present.last = true;
      present.resp = 0;
      mq[id].pop_front();
      in_flight--;
      return;
    }
    present.beat = b.beat + b.sent;
    if (b.plane >= 0) {
      int column = (b.index + b.sent) & 1;
      column_beats++;
      if (column == last_column) column_same++;
      last_column = column;
      recent_columns = recent_columns << 1 | unsigned(column);
    }
    present.resp = rng_.chance(0.1) ? 1 : 0;
    bool last = b.sent == b.len - 1;

    // The last beat of a layer's final burst comes back with another ID,
    // one whose layer has nothing outstanding and cannot issue
    if (last && b.fault == FAULT_NONE && mq[id].size() == 1 && id < NUM_LAYERS &&
        !layer_fetching(id) && rng_.chance(prm.lost_last)) {
      for (int other = 0; other < NUM_LAYERS; other++) {
        if (other == id || !mq[other].empty() || !ref[other].records.empty()) continue;
        if (!ref[other].hit && layer_fetching(other)) continue;
        present.id = other;
        present.last = true;
        present.junk = true;
        mq[id].pop_front();
        in_flight--;
        faults_sent++;
        lost_sent++;
        return;
      }
    }
    if (b.fault == FAULT_RESP && b.sent == b.fault_beat) present.resp = b.resp;
    if (b.fault == FAULT_EARLY && b.sent == b.fault_beat) last = true;
    present.last = last;
    b.sent++;
    if (b.fault == FAULT_LATE && b.sent == b.len) {
      present.last = false;
      b.extra = true;
      return;
    }
    if (present.last) {
      mq[id].pop_front();
      in_flight--;
    }
  }

  // An ID whose next beat falls in the chosen column, when there is one.
  // Every plane writes its ring in order from an even word (see the staging
  // test), and a read grant takes two consecutive words of a ring in one
  // cycle, so the columns hold the even and the odd words.
  int column_order_id(const std::vector<int>& ready) {
    int target = last_column;
    if (prm.column_order == 2) target = __builtin_popcount(recent_columns & 0xFFu) >= 4 ? 1 : 0;
    std::vector<int> same;
    for (int id : ready) {
      const MemBurst& b = mq[id].front();
      if (b.plane >= 0 && !b.extra && ((b.index + b.sent) & 1) == target) same.push_back(id);
    }
    const std::vector<int>& pool = same.empty() ? ready : same;
    return pool[size_t(rng_.range(0, int(pool.size()) - 1))];
  }

  bool layer_fetching(int l) {
    for (int p = 0; p < NUM_PLANES; p++) {
      if (PLANE_LAYER[p] != l) continue;
      auto it = plans[p].find(ref[l].gen);
      if (it != plans[p].end() && plan_next[p] < it->second.bursts.size()) return true;
    }
    return false;
  }

  // Outstanding bursts of an ID that neither returns a beat nor has a burst
  // accepted for LOST_CYCLES are forgotten, one layer per cycle; a lost burst
  // of the current epoch hits the layer. A burst still waiting for ARREADY
  // is not outstanding, and its handshake starts the time again, even in the
  // last cycle. In a frame start the lost bursts belong to the epoch that
  // ends.
  bool lost_now[NUM_LAYERS] = {};
  uint64_t lost_events = 0;
  uint64_t time_outs_held = 0;
  int accept_layer = -1;

  void forget_lost(unsigned& hit_next, unsigned& error_next) {
    bool taken = false;
    for (int l = 0; l < NUM_LAYERS; l++) {
      LayerRef& r = ref[l];
      bool beat_of = accepted_prev.valid && accepted_prev.id == l;
      bool starting = start_mask >> l & 1;
      bool due = r.quiet == LOST_CYCLES - 1 && !beat_of && accept_layer != l;
      lost_now[l] = due && !taken;
      if (due && taken) time_outs_held++;
      if (!lost_now[l]) continue;
      taken = true;
      lost_events++;
      bool current = false;
      for (const auto& rec : r.records) {
        current = current || (rec.accepted && rec.epoch == r.epoch && !starting);
      }
      if (current) {
        error_next |= 1u << l;
        if (!r.hit) {
          hit_next |= 1u << l;
          r.hit = true;
          r.epoch++;
        }
      }
      CHECK(mq[l].empty() && !(present.valid && present.id == l),
            "layer %d forgot bursts the memory still holds", l);
      while (!r.records.empty() && r.records.front().accepted) r.records.pop_front();
      r.count = 0;
    }
  }

  // The response rules of the specification, one beat at a time
  void classify(const Beat& b, unsigned& hit_next, unsigned& error_next) {
    if (b.id >= NUM_LAYERS) return;
    int l = b.id;
    LayerRef& r = ref[l];
    bool starting = start_mask >> l & 1;
    bool error = b.resp >= 2;
    bool event = false, cause = false;
    if (r.outstanding() == 0) {
      event = !r.stray_open;
      cause = true;
      r.stray_open = !b.last;
    } else {
      r.stray_open = false;
      Record& h = r.records.front();
      int number = r.count + 1;
      bool stale = h.epoch != r.epoch || starting;
      bool early = b.last && number < h.len;
      bool late = !b.last && number == h.len;
      bool beyond = number > h.len;
      if (error || early || late || beyond) {
        event = !h.bad;
        h.bad = true;
        cause = !stale;
      }
      if (stale && disabled_layer == l) dr3_dropped++;
      if (b.last) {
        r.records.pop_front();
        r.count = 0;
      } else {
        r.count = std::min(r.count + 1, 5);
      }
    }
    if (event) error_next |= 1u << l;
    if (cause && !r.hit && !starting) {
      hit_next |= 1u << l;
      r.hit = true;
      r.epoch++;
    }
  }

  void reset_models() {
    for (auto& q : mq) q.clear();
    present = Beat();
    accepted_prev = Beat();
    in_flight = 0;
    for (int l = 0; l < NUM_LAYERS; l++) {
      ref[l].records.clear();
      ref[l].quiet = 0;
      ref[l].count = 0;
      ref[l].stray_open = false;
      ref[l].hit = false;
      epoch_begin_prev[l] = ref[l].epoch;
      gen_begin_prev[l] = ref[l].gen;
    }
    for (auto& c : cons) {
      c.active = false;
      c.level = 0;
    }
    for (int p = 0; p < NUM_PLANES; p++) {
      prefill_low[p] = 0;
      prefill_taken[p] = 0;
      prefill_done[p] = false;
    }
    expect_layer_starved = 0;
    prev_layer_starved = 0;
    prev_arvalid = false;
    prev_ar_fire = false;
    expect_hit = 0;
    expect_error = 0;
    start_mask = 0;
  }

  // Frames still owed to a consumer
  bool frames_done() const {
    for (const auto& c : cons) {
      if (c.active && !c.aborted && c.index < c.plan.beats.size()) return false;
    }
    return true;
  }

  bool wait_frames(uint64_t limit) {
    uint64_t end = cycle_count + limit;
    while (cycle_count < end) {
      if (frames_done() && cfg_queue.empty()) return true;
      step();
    }
    CHECK(false, "frames not delivered within %llu cycles", (unsigned long long)limit);
    for (int p = 0; p < NUM_PLANES; p++) {
      if (cons[p].active && !cons[p].aborted && cons[p].index < cons[p].plan.beats.size()) {
        std::printf("  plane %d: %zu of %zu words\n", p, cons[p].index, cons[p].plan.beats.size());
      }
    }
    return false;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) step();
  }

  void apply_cfg() {
    while (!cfg_queue.empty()) step();
  }

  void start(unsigned mask) {
    // A stray beat waiting for RREADY must not meet the new frame's bursts
    while (present.valid && present.junk && present.id < NUM_LAYERS &&
           (mask >> present.id & 1)) {
      step();
    }
    for (int l = 0; l < NUM_LAYERS; l++) {
      if (mask >> l & 1) field[l] = cfg[l].field_fetch ? rng_.range(0, 1) : 0;
    }
    start_mask = mask;
    step();
  }

  // Let all bursts in flight return and the fetch go quiet
  void drain(uint64_t limit) {
    uint64_t end = cycle_count + limit;
    int quiet = 0;
    while (cycle_count < end && quiet < 16) {
      step();
      quiet = (in_flight == 0 && !present.valid && !prev_arvalid) ? quiet + 1 : 0;
    }
    CHECK(in_flight == 0, "%d bursts never returned", in_flight);
    if (in_flight != 0) {
      for (int id = 0; id < 8; id++) {
        for (const auto& b : mq[id]) {
          std::printf("  ID %d burst %08x len %d sent %d fault %d\n", id, b.beat << 5, b.len,
                      b.sent, b.fault);
        }
      }
      std::printf("  presenting %d ID %d, RREADY %d\n", present.valid, present.id,
                  top_->o_rready);
    }
  }
};

// Thresholds as the checker allows them: URGENT <= LOW <= HIGH <= 4 SIZE
Ring random_ring(Rng& rng, int base, int size) {
  Ring r;
  r.base = base;
  r.size = size;
  r.high = rng.chance(0.5) ? 4 * size : rng.range(1, 4 * size);
  r.low = rng.chance(0.5) ? r.high : rng.range(1, r.high);
  r.urgent = rng.range(0, std::min(r.low, 4));
  return r;
}

// Random layer geometry within the given ring
LayerCfg random_layer(Rng& rng, int layer, int owner, int ring_base, int ring_size, bool video,
                      int max_w, bool odd) {
  LayerCfg c;
  c.owner = owner;
  c.vis = true;
  static const int gfx_fmts[] = {ARGB8888, ABGR8888, RGBA8888, BGRA8888, RGB888,
                                 RGB565, ARGB1555, ARGB4444, ARGB2101010, INDEX8};
  static const int vid_fmts[] = {ARGB8888, RGB888, RGB565, ARGB2101010, UYVY, YUY2, NV12,
                                 NV21, P010, NV12, NV21, P010};
  c.fmt = video ? vid_fmts[rng.range(0, 11)] : gfx_fmts[rng.range(0, 9)];
  c.field_fetch = !two_plane(c.fmt) && rng.chance(0.15);
  int surf_w = rng.range(8, max_w);
  int surf_h = rng.range(4, 24);
  c.crop_x = rng.range(0, surf_w / 3);
  c.crop_w = rng.range(1, surf_w - c.crop_x);
  c.crop_y = rng.range(0, surf_h / 3);
  int rows_avail = surf_h - c.crop_y;
  c.crop_h = c.field_fetch ? rng.range(1, std::max(1, rows_avail / 2)) : rng.range(1, rows_avail);
  if (!odd) {
    c.crop_x &= ~1;
    c.crop_w = std::max(2, c.crop_w & ~1);
  }
  c.src_x = c.crop_x + rng.range(0, c.crop_w - 1);
  c.src_w = rng.range(1, c.crop_x + c.crop_w - c.src_x);
  int i0 = rng.range(0, c.crop_h - 1);
  c.src_y = c.field_fetch ? c.crop_y + 2 * i0 : c.crop_y + i0;
  c.src_h = rng.range(1, c.crop_h - i0);
  int bpp = (c.fmt == UYVY || c.fmt == YUY2) ? 2 : packed_bytes(c.fmt);
  int row_bytes = (c.crop_x + c.crop_w + 1) * bpp;
  c.pitch[0] = uint32_t((row_bytes + 31) & ~31) + 32u * uint32_t(rng.range(0, 3));
  int chroma_bytes = ((c.crop_x + c.crop_w - 1) / 2 + 1) * 2 * (c.fmt == P010 ? 2 : 1);
  c.pitch[1] = uint32_t((chroma_bytes + 31) & ~31) + 32u * uint32_t(rng.range(0, 2));
  int rows = c.field_fetch ? c.crop_y + 2 * c.crop_h + 1 : surf_h;
  // Surfaces of different layers never overlap
  uint32_t area = 0x100000u * uint32_t(layer + 1);
  c.base[0] = area + 32u * uint32_t(rng.range(0, 64));
  c.base[1] = (c.base[0] + c.pitch[0] * uint32_t(rows) + 4095u) & ~4095u;
  int half = std::max(1, ring_size / 2);
  int size0 = two_plane(c.fmt) ? ring_size - half : ring_size;
  c.ring[0] = random_ring(rng, ring_base, size0);
  if (two_plane(c.fmt)) c.ring[1] = random_ring(rng, ring_base + size0, half);
  return c;
}


// Random rotated layer within the given ring: a tiled surface, a crop and a
// source rectangle on R, and the checker's walk
int formats_seen[16][4] = {};

LayerCfg random_rot_layer(Rng& rng, int layer, int owner, int ring_base, int ring_size, bool video,
                          int max_rows, double field_chance, int fmt = -1, int rotation = 0) {
  LayerCfg c;
  c.owner = owner;
  c.vis = true;
  static const int gfx_fmts[] = {ARGB8888, ABGR8888, RGBA8888, BGRA8888, RGB565,
                                 ARGB1555, ARGB4444, ARGB2101010, INDEX8};
  static const int vid_fmts[] = {ARGB8888, RGB565, ARGB2101010, INDEX8, NV12,
                                 NV21, P010, NV12, NV21, P010};
  c.fmt = fmt >= 0 ? fmt : (video ? vid_fmts[rng.range(0, 9)] : gfx_fmts[rng.range(0, 8)]);
  c.rotation = rotation != 0 ? rotation : (rng.chance(0.5) ? ROT_90 : ROT_270);
  c.field_fetch = !two_plane(c.fmt) && rng.chance(field_chance);
  int surf_w = rng.range(4, 48);
  int surf_h = rng.range(4, max_rows);
  c.crop_x = rng.range(0, surf_w / 3);
  int cols = surf_w - c.crop_x;
  c.crop_w = c.field_fetch ? rng.range(1, std::max(1, cols / 2)) : rng.range(1, cols);
  c.crop_y = rng.range(0, surf_h / 3);
  c.crop_h = rng.range(1, surf_h - c.crop_y);
  Rotated r(c);
  c.src_x = r.vcrop_x + rng.range(0, c.crop_h - 1);
  c.src_w = rng.range(1, r.vcrop_x + c.crop_h - c.src_x);
  // With FIELD_FETCH the checker starts at an even line of R's crop
  int i0 = rng.range(0, c.crop_w - 1);
  c.src_y = r.vcrop_y + (c.field_fetch ? 2 * i0 : i0);
  c.src_h = rng.range(1, c.crop_w - i0);

  // Surface: base on a tile and pitch in tiles, planes in separate areas
  int x_max = c.crop_x + r.n_c - 1;
  int t0 = 64 / element_bytes(c.fmt, false);
  c.pitch[0] = uint32_t(x_max / 2 + 1 + rng.range(0, 2));
  c.pitch[1] = uint32_t(x_max / 4 + 1 + rng.range(0, 1));
  uint32_t area = 0x100000u * uint32_t(layer + 1);
  c.base[0] = area + 128u * uint32_t(rng.range(0, 32));
  c.base[1] = (c.base[0] + 128u * c.pitch[0] * uint32_t(r.y_b / t0 + 1) + 4095u) & ~4095u;
  derive_walks(c);

  // Rings of two strips at least, thresholds by the driver rules of rotation
  int half = std::max(1, ring_size / 2);
  int size0 = two_plane(c.fmt) ? ring_size - half : ring_size;
  for (int p = 0; p < (two_plane(c.fmt) ? 2 : 1); p++) {
    Ring& ring = c.ring[p];
    ring.base = p == 0 ? ring_base : ring_base + size0;
    ring.size = p == 0 ? size0 : half;
    int strip_bytes = c.walk[p].tiles * 128;
    if (2 * strip_bytes > ring.size * 2048) {
      std::printf("ERROR: ring of %d segments below two strips of %d bytes\n", ring.size,
                  strip_bytes);
    }
    ring.high = 4 * ring.size;
    ring.low = ring.high;
    ring.urgent = std::min(ring.low, (strip_bytes + 511) / 512 + rng.range(0, 1));
  }
  formats_seen[c.fmt][c.rotation] += 1;
  return c;
}

// G0 alone on output 0, the other layers off
void only_g0(Bench& tb, const LayerCfg& g0) {
  LayerCfg off;
  off.owner = NONE;
  tb.write_cfg(0, g0);
  for (int l = 1; l < NUM_LAYERS; l++) tb.write_cfg(l, off);
  tb.apply_cfg();
}

// Start G0's frame and hold ARREADY low once a few of its bursts, drawn
// into target, are accepted; returns the number accepted
int accept_then_hold(Bench& tb, Rng& rng, int& target) {
  tb.prm.arready = 1.0;
  tb.start(0x1);
  target = rng.range(4, 12);
  int accepted = 0;
  uint64_t until = cycle_count + 20000;
  while (accepted < target && cycle_count < until) {
    tb.step();
    if (tb.prev_ar_fire) accepted++;
  }
  tb.prm.arready = 0.0;
  return accepted;
}

// Send G0's presented beat with an ID of no layer when it is the RLAST of the
// last burst in G0's queue
bool lose_last_beat(Bench& tb, Rng& rng) {
  if (!tb.present.valid || tb.present.id != 0 || !tb.present.last || tb.present.junk ||
      !tb.mq[0].empty()) {
    return false;
  }
  tb.present.id = rng.range(4, 7);
  tb.present.junk = true;
  return true;
}

// One memory stall in mid-frame counts one starvation event. G0 shows 128
// pixels of ARGB8888 on 24 lines from a ring of one segment (LOW 1, HIGH 2,
// URGENT 1), with a memory latency of 20 cycles. Its layer takes a word in
// one cycle of ten on average, so its input is full most of the time, as it
// is when the port is slower than the core. From line 10 on the memory
// accepts no address and returns no beat until after the next frame start.
void run_starve_one_stall(Bench& tb, int scale, int& frames) {
  const size_t LINE_WORDS = 16;
  const size_t STALL_LINE = 10;
  const size_t LOW_WORDS = 16;
  const int STALL_CYCLES = 1000;
  const int STALL_AFTER_START = 40;
  tb.prm.latency_min = 20;
  tb.prm.latency_max = 20;
  tb.prm.pop = 0.1;
  tb.prm.fifo_depth = 8;
  uint64_t expected_total = 0, counted_total = 0;
  for (int round = 0; round < 2 * scale && error_count == 0; round++) {
    LayerCfg g0;
    g0.owner = OUT0;
    g0.vis = true;
    g0.fmt = ARGB8888;
    g0.crop_w = g0.src_w = 128;
    g0.crop_h = g0.src_h = 24;
    g0.pitch[0] = 512;
    g0.base[0] = 0x100000u + 0x4000u * uint32_t(round % 4);
    g0.ring[0] = Ring{0, 1, 1, 2, 1};
    only_g0(tb, g0);
    tb.start(0x1);

    // Count the words of the frame's completed bursts, which alone are readable
    uint64_t completed = 0, partial = 0;
    auto step_counting = [&]() {
      bool last = tb.present.last;
      uint64_t beats = tb.r_beats;
      tb.step();
      if (tb.r_beats != beats) {
        partial++;
        if (last) {
          completed += partial;
          partial = 0;
        }
      }
    };

    // Run to line 10
    uint64_t until = cycle_count + 20000;
    while (tb.cons[0].index < STALL_LINE * LINE_WORDS && cycle_count < until) step_counting();
    CHECK(tb.cons[0].index >= STALL_LINE * LINE_WORDS, "round %d: line %zu never reached", round,
          STALL_LINE);

    // Step one cycle, judging the plane by the starvation rule at the ports.
    // The ring holds data until the layer's input has taken every readable
    // word, since words read for the layer are its own from the read, and the
    // layer has room for no more until they have been pushed.
    uint64_t stall_at = cycle_count;
    uint64_t events_before = tb.layer_starve_events[0];
    int expected = 0;
    bool was_starved = false;
    uint64_t expected_at = 0;
    std::vector<uint64_t> counted_at;
    auto judge_and_step = [&](bool starting) {
      const Consumer& c = tb.cons[0];
      bool empty = completed == uint64_t(c.index);
      bool room = !(tb.hold_room & 1) && tb.prm.fifo_depth - c.level >= 2;
      bool owed = c.active && tb.tiles_due(0);
      bool fed = c.index > 0 && c.index >= LOW_WORDS;
      bool starved = !starting && empty && room && owed && fed;
      if (starved && !was_starved) {
        if (expected == 0) expected_at = cycle_count - stall_at;
        expected++;
      }
      was_starved = starved;
      uint64_t events = tb.layer_starve_events[0];
      if (starting) {
        tb.start(0x1);
      } else {
        step_counting();
      }
      if (tb.layer_starve_events[0] != events) counted_at.push_back(cycle_count - stall_at);
    };

    // Stall the memory past the next frame start
    tb.prm.arready = 0.0;
    tb.prm.r_stall = 1.0;
    for (int i = 0; i < STALL_CYCLES; i++) judge_and_step(false);
    CHECK(tb.cons[0].level == 0 && tb.cons[0].index < tb.cons[0].plan.beats.size(),
          "round %d: the layer did not run dry in the stall", round);
    judge_and_step(true);
    completed = 0;
    partial = 0;
    for (int i = 0; i < STALL_AFTER_START; i++) judge_and_step(false);
    tb.prm.arready = 1.0;
    tb.prm.r_stall = 0.0;

    // Exactly the events of the rule, and one of them
    uint64_t counted = tb.layer_starve_events[0] - events_before;
    std::string cycles;
    for (uint64_t at : counted_at) cycles += " " + std::to_string(at);
    CHECK(expected == 1, "round %d: the rule gives %d starvation events in the stall, not one",
          round, expected);
    CHECK(counted == uint64_t(expected),
          "round %d: %llu starvation events in one stall (at cycles%s of it), expected %d from "
          "cycle %llu",
          round, (unsigned long long)counted, cycles.c_str(), expected,
          (unsigned long long)expected_at);
    std::printf("memory: round %d, starved from cycle %llu of the stall, %llu events at cycles%s\n",
                round, (unsigned long long)expected_at, (unsigned long long)counted,
                cycles.c_str());
    expected_total += uint64_t(expected);
    counted_total += counted;
    frames++;

    // Finish the new frame
    tb.wait_frames(200000);
    frames++;
    tb.drain(20000);
  }
  std::printf("memory: %llu starvation events over the stalls, expected %llu\n",
              (unsigned long long)counted_total, (unsigned long long)expected_total);
}

// Frames of G0 (ARGB8888 60 x 4) start every FRAME_CYCLES, far less than the
// time-out. Its rows start one beat into a 128-byte block, so every frame
// ends with a one-beat burst, and in one frame that beat comes back with RID
// 4 to 7. From the next frame start the lost burst belongs to an older
// epoch: it must be forgotten 8,192 cycles after G0's last beat with no
// event and no hit, and G0 must fetch its whole frame from the next start.
int test_lost_short_frames(Bench& tb, Rng& rng, int scale) {
  const uint64_t FRAME_CYCLES = 1350;
  const uint64_t FIRST_AR_CYCLES = 64;
  LayerCfg g0;
  g0.owner = OUT0;
  g0.vis = true;
  g0.fmt = ARGB8888;
  g0.crop_w = g0.src_w = 60;
  g0.crop_h = g0.src_h = 4;
  g0.pitch[0] = 256;
  g0.base[0] = 0x100020u;
  g0.ring[0] = Ring{0, 2, 8, 8, 2};
  Plan plan = make_plan(g0, false, 0);
  CHECK(!plan.bursts.empty() && plan.bursts.back().second == 1,
        "G0's frame does not end with a one-beat burst");
  only_g0(tb, g0);
  tb.prm.latency_min = 5;
  tb.prm.latency_max = 50;
  int frames = 0;
  for (int round = 0; round < scale && error_count == 0; round++) {
    uint64_t errors = tb.errors_seen, hits = tb.hits_seen, lost = tb.lost_events;
    int lose_in = rng.range(1, 3);
    bool dropped = false, forgotten = false, checked = false;
    uint64_t last_beat = 0, forgot_at = 0, first_ar = 0;
    int starts_outstanding = 0;
    for (int f = 0; f < 40 && !checked && error_count == 0; f++) {
      bool resume = forgotten;
      if (dropped && !forgotten) starts_outstanding++;
      tb.start(0x1);
      frames++;
      uint64_t started = cycle_count, requests = tb.requests;
      while (cycle_count < started + FRAME_CYCLES) {
        tb.step();

        // Send the frame's last beat with an ID of no layer
        if (f == lose_in && !dropped && tb.plan_next[0] == plan.bursts.size() &&
            lose_last_beat(tb, rng)) {
          dropped = true;
          last_beat = tb.rlast_at[0];
        }
        if (dropped && !forgotten && tb.lost_events != lost) {
          forgotten = true;
          forgot_at = cycle_count;
        }
        if (resume && first_ar == 0 && tb.requests != requests) first_ar = cycle_count - started;
      }
      if (f < lose_in || (f == lose_in && !dropped) || resume) {
        CHECK(tb.cons[0].index == tb.cons[0].plan.beats.size(),
              "round %d: G0 delivered %zu of %zu words in frame %d", round, tb.cons[0].index,
              tb.cons[0].plan.beats.size(), f);
      }
      if (resume) {
        CHECK(first_ar != 0 && first_ar <= FIRST_AR_CYCLES,
              "round %d: G0 issued no AR within %llu cycles of the first frame start after its "
              "lost burst was forgotten", round, (unsigned long long)FIRST_AR_CYCLES);
        checked = true;
      }
    }
    CHECK(dropped, "round %d: G0's last beat was never sent with another ID", round);
    CHECK(forgotten && forgot_at >= last_beat + LOST_CYCLES &&
              forgot_at <= last_beat + LOST_CYCLES + 2,
          "round %d: lost burst forgotten %llu cycles after G0's last beat", round,
          (unsigned long long)(forgot_at - last_beat));
    CHECK(starts_outstanding >= int(LOST_CYCLES / FRAME_CYCLES),
          "round %d: only %d frame starts while the lost burst was outstanding", round,
          starts_outstanding);
    CHECK(tb.errors_seen == errors && tb.hits_seen == hits,
          "round %d: %llu bus error events and %llu hits for a burst of an older epoch", round,
          (unsigned long long)(tb.errors_seen - errors), (unsigned long long)(tb.hits_seen - hits));
    CHECK(checked, "round %d: G0 never fetched again after the lost burst", round);
    std::printf("memory: round %d, lost burst forgotten %llu cycles after the last beat, after %d "
                "frame starts; first AR %llu cycles after the next start\n", round,
                (unsigned long long)(forgot_at - last_beat), starts_outstanding,
                (unsigned long long)first_ar);
    tb.drain(20000);
  }
  return frames;
}

// G0 (ARGB8888 1024 x 8 on a ring of 8 segments) fetches alone
LayerCfg wide_g0() {
  LayerCfg c;
  c.owner = OUT0;
  c.vis = true;
  c.fmt = ARGB8888;
  c.crop_w = c.src_w = 1024;
  c.crop_h = c.src_h = 8;
  c.pitch[0] = 4096;
  c.base[0] = 0x100000u;
  c.ring[0] = Ring{0, 8, 16, 32, 8};
  return c;
}

// At a frame start with nothing outstanding the memory holds ARREADY low for
// HOLD_CYCLES, longer than the time-out. G0's first AR waits and no burst is
// outstanding, so nothing times out: no event, no hit, and G0 fetches its
// whole frame once ARREADY returns. In every other round the next frame
// starts while the AR waits, so the burst is of an older epoch when it is
// accepted, and G0 must not issue again until it has returned.
int test_arready_held(Bench& tb, int scale) {
  const uint64_t HOLD_CYCLES = 12000;
  only_g0(tb, wide_g0());
  tb.prm.latency_min = 5;
  tb.prm.latency_max = 50;
  int frames = 0;
  for (int round = 0; round < scale && error_count == 0; round++) {
    tb.drain(20000);
    uint64_t errors = tb.errors_seen, hits = tb.hits_seen;

    // Hold ARREADY low from the frame start
    bool restart = round % 2 == 1;
    tb.prm.arready = 0.0;
    tb.start(0x1);
    uint64_t held = cycle_count, waiting = 0;
    while (cycle_count < held + HOLD_CYCLES) {
      if (restart && cycle_count == held + HOLD_CYCLES / 2) {
        tb.start(0x1);
      } else {
        tb.step();
      }
      if (tb.prev_arvalid) waiting++;
      CHECK(!tb.present.valid, "round %d: read data with no AR accepted", round);
    }
    CHECK(waiting + 16 >= HOLD_CYCLES, "round %d: G0's first AR waited %llu of %llu cycles",
          round, (unsigned long long)waiting, (unsigned long long)HOLD_CYCLES);
    CHECK(tb.errors_seen == errors && tb.hits_seen == hits,
          "round %d: %llu bus error events and %llu hits while an AR waited for ARREADY", round,
          (unsigned long long)(tb.errors_seen - errors), (unsigned long long)(tb.hits_seen - hits));

    // Let it go; the whole frame must arrive
    tb.prm.arready = 1.0;
    tb.wait_frames(200000);
    frames++;
    CHECK(!tb.cons[0].aborted && tb.cons[0].index == tb.cons[0].plan.beats.size(),
          "round %d: G0 delivered %zu of %zu words after ARREADY returned", round,
          tb.cons[0].index, tb.cons[0].plan.beats.size());
    CHECK(tb.errors_seen == errors && tb.hits_seen == hits,
          "round %d: %llu bus error events and %llu hits after ARREADY returned", round,
          (unsigned long long)(tb.errors_seen - errors), (unsigned long long)(tb.hits_seen - hits));
    std::printf("memory: round %d, first AR waited %llu cycles%s, frame of %zu words delivered\n",
                round, (unsigned long long)waiting, restart ? " across a frame start" : "",
                tb.cons[0].index);
  }
  return frames;
}

// ARREADY falls right after one of G0's bursts is accepted, and that burst's
// last beat comes back with RID 4 to 7. G0's next AR waits through the
// time-out. The lost burst is of the current epoch, so it is forgotten with
// one event and a hit, and the waiting AR keeps its record: once accepted,
// its beats are dropped as an older epoch's, with no stray event.
int test_arready_held_lost(Bench& tb, Rng& rng, int scale) {
  const uint64_t HOLD_CYCLES = 12000;
  only_g0(tb, wide_g0());
  tb.prm.latency_min = 5;
  tb.prm.latency_max = 50;
  int frames = 0;
  for (int round = 0; round < scale && error_count == 0; round++) {
    tb.drain(20000);
    uint64_t errors = tb.errors_seen, hits = tb.hits_seen, lost = tb.lost_events;

    // Stop accepting ARs after a few of the frame's bursts
    int target = 0;
    int accepted = accept_then_hold(tb, rng, target);
    CHECK(accepted == target, "round %d: only %d of G0's bursts accepted", round, accepted);

    // Lose the last beat of the last accepted burst and wait through the time-out
    uint64_t held = cycle_count, last_beat = 0, forgot_at = 0;
    bool dropped = false, forgotten = false, waiting = false;
    while (cycle_count < held + HOLD_CYCLES) {
      tb.step();
      if (tb.accepted_prev.valid && tb.accepted_prev.id == 0) last_beat = cycle_count;
      if (!dropped && lose_last_beat(tb, rng)) dropped = true;
      if (!forgotten && tb.lost_events != lost) {
        forgotten = true;
        forgot_at = cycle_count;
        waiting = tb.prev_arvalid;
      }
    }
    CHECK(dropped && forgotten, "round %d: no burst was lost and forgotten", round);
    CHECK(waiting, "round %d: no AR of G0 waited at the time-out", round);
    CHECK(tb.errors_seen == errors + 1 && tb.hits_seen == hits + 1,
          "round %d: %llu bus error events and %llu hits at the time-out, expected one each", round,
          (unsigned long long)(tb.errors_seen - errors), (unsigned long long)(tb.hits_seen - hits));

    // The waiting burst returns without an event, and the next frame is whole
    tb.prm.arready = 1.0;
    tb.wait_frames(200000);
    tb.drain(20000);
    CHECK(tb.errors_seen == errors + 1 && tb.hits_seen == hits + 1,
          "round %d: %llu bus error events and %llu hits once the waiting AR was accepted, "
          "expected one each", round, (unsigned long long)(tb.errors_seen - errors),
          (unsigned long long)(tb.hits_seen - hits));
    tb.start(0x1);
    tb.wait_frames(200000);
    frames += 2;
    CHECK(!tb.cons[0].aborted && tb.cons[0].index == tb.cons[0].plan.beats.size(),
          "round %d: G0 delivered %zu of %zu words in the frame after the time-out", round,
          tb.cons[0].index, tb.cons[0].plan.beats.size());
    std::printf("memory: round %d, burst %d lost and forgotten %llu cycles after G0's last beat "
                "with an AR waiting\n", round, target, (unsigned long long)(forgot_at - last_beat));
  }
  return frames;
}

// G0's next AR waits for ARREADY while its last accepted burst, whose last
// beat came back with RID 4 to 7, runs into the time-out. ARREADY returns
// for one cycle at an offset of -2 to 2 cycles from the time-out, one offset
// per round. A handshake up to the time-out cycle starts the quiet time
// again, so nothing is forgotten then. The waiting burst's first beat is
// taken as the lost burst's last one, a late RLAST, which counts one event and
// hits G0, and its later beats belong to the same bad burst. Its own record
// is then of an older epoch and is forgotten a quiet time later without an
// event. A handshake after the time-out finds the lost burst forgotten with
// one event and a hit, and the waiting burst, now of an older epoch, returns
// with no event. Every offset costs exactly one event and one hit.
int test_arready_at_time_out(Bench& tb, Rng& rng, int scale) {
  const int LEAD = 8;
  const int OFFSETS[] = {-2, -1, 0, 1, 2};
  const int NONE = 1000;
  only_g0(tb, wide_g0());
  tb.prm.latency_min = 5;
  tb.prm.latency_max = 50;
  int frames = 0;
  for (int round = 0; round < scale; round++) {
    for (int offset : OFFSETS) {
      tb.drain(20000);
      int errors_before = error_count;
      uint64_t errors = tb.errors_seen, hits = tb.hits_seen, forgets = tb.lost_events;

      // Stop accepting ARs after a few of the frame's bursts
      int target = 0;
      int accepted = accept_then_hold(tb, rng, target);
      CHECK(accepted == target, "offset %d: only %d of G0's bursts accepted", offset, accepted);

      // Lose the last beat of the last accepted burst
      bool dropped = false;
      uint64_t until = cycle_count + 2000;
      while (!dropped && cycle_count < until) {
        tb.step();
        dropped = lose_last_beat(tb, rng);
      }
      CHECK(dropped, "offset %d: G0's last beat was never sent with another ID", offset);

      // Step, noting in offsets from the time-out the handshake, the forget,
      // the waiting burst's first beat and the layer's event and hit
      int i = 0, accepted_at = NONE, forgot_at = NONE, first_beat_at = NONE;
      int error_at = NONE, hit_at = NONE;
      auto watch = [&]() {
        uint64_t errors_then = tb.errors_seen, hits_then = tb.hits_seen;
        tb.step();
        int now = i - LEAD;
        if (tb.accept_layer == 0 && accepted_at == NONE) accepted_at = now;
        if (tb.lost_now[0] && forgot_at == NONE) forgot_at = now;
        if (accepted_at != NONE && first_beat_at == NONE && tb.accepted_prev.valid &&
            tb.accepted_prev.id == 0) {
          first_beat_at = now;
        }
        if (tb.errors_seen != errors_then && error_at == NONE) error_at = now;
        if (tb.hits_seen != hits_then && hit_at == NONE) hit_at = now;
        i++;
      };

      // Run to LEAD cycles before the time-out, then let one AR through
      until = cycle_count + 2 * LOST_CYCLES;
      while (tb.ref[0].quiet < LOST_CYCLES - 1 - LEAD && cycle_count < until) tb.step();
      bool waiting = false;
      while (i <= LEAD + 4) {
        bool release = i == LEAD + offset;
        if (release) waiting = tb.prev_arvalid;
        tb.prm.arready = release ? 1.0 : 0.0;
        watch();
      }
      CHECK(waiting && accepted_at == offset,
            "offset %d: G0's waiting AR was accepted at offset %d", offset, accepted_at);

      // Keep ARREADY low until the layer is hit
      until = cycle_count + 2000;
      while (hit_at == NONE && cycle_count < until) watch();

      // Expected by the quiet-time rule
      auto text = [&](int at) { return at == NONE ? std::string("none") : std::to_string(at); };
      bool restarted = offset <= 0;
      int want_forgot = restarted ? NONE : 0;
      int want_hit = !restarted ? 1 : first_beat_at == NONE ? NONE : first_beat_at + 2;
      const char* cause = restarted ? "late RLAST" : "time-out";
      CHECK(forgot_at == want_forgot, "offset %d: the time-out came at offset %s, expected %s",
            offset, text(forgot_at).c_str(), text(want_forgot).c_str());
      CHECK(!restarted || first_beat_at != NONE,
            "offset %d: the waiting burst returned no beat before the hit", offset);
      CHECK(hit_at == want_hit && error_at == want_hit,
            "offset %d: event at offset %s and hit at offset %s, expected both at %s (%s)", offset,
            text(error_at).c_str(), text(hit_at).c_str(), text(want_hit).c_str(), cause);

      // The remaining burst returns and is forgotten; the next frame is whole
      tb.prm.arready = 1.0;
      tb.wait_frames(200000);
      tb.drain(20000);
      tb.start(0x1);
      tb.wait_frames(200000);
      frames += 2;
      CHECK(!tb.cons[0].aborted && tb.cons[0].index == tb.cons[0].plan.beats.size(),
            "offset %d: G0 delivered %zu of %zu words in the frame after the time-out", offset,
            tb.cons[0].index, tb.cons[0].plan.beats.size());
      CHECK(tb.errors_seen == errors + 1 && tb.hits_seen == hits + 1 &&
                tb.lost_events == forgets + 1,
            "offset %d: %llu bus error events, %llu hits and %llu time-outs, expected one each",
            offset, (unsigned long long)(tb.errors_seen - errors),
            (unsigned long long)(tb.hits_seen - hits),
            (unsigned long long)(tb.lost_events - forgets));
      std::printf("memory: round %d, AR accepted at offset %d from the time-out, time-out at %s, "
                  "hit at %s, expected by %s at %s, %llu bus error events, %llu hits, %s\n", round,
                  offset, text(forgot_at).c_str(), text(hit_at).c_str(), cause,
                  text(want_hit).c_str(), (unsigned long long)(tb.errors_seen - errors),
                  (unsigned long long)(tb.hits_seen - hits),
                  error_count == errors_before ? "as expected" : "failed");
    }
  }
  return frames;
}

// G0's and G1's time-outs fall in the same cycle, and the fetch forgets one
// layer per cycle. G0 (ARGB8888 60 x 4) ends its frame with a one-beat burst
// whose beat comes back with RID 4 to 7, so its time runs from its last
// beat before it. G1's first AR waits for ARREADY, which returns for one
// cycle at an offset of 0 to 4 cycles from the presentation of G0's last
// beat, one offset per round, and the memory loses that burst of G1, so
// G1's time runs from its handshake. Both lost bursts are of the current
// epoch, so each layer has one event and one hit, and both fetch whole
// frames afterwards.
int test_lost_two_layers(Bench& tb, Rng& rng, int scale) {
  const int OFFSETS = 5;
  const uint64_t HOLD_CYCLES = LOST_CYCLES + 200;
  LayerCfg g0;
  g0.owner = OUT0;
  g0.vis = true;
  g0.fmt = ARGB8888;
  g0.crop_w = g0.src_w = 60;
  g0.crop_h = g0.src_h = 4;
  g0.pitch[0] = 256;
  g0.base[0] = 0x100020u;
  g0.ring[0] = Ring{0, 2, 8, 8, 2};
  LayerCfg g1 = wide_g0();
  g1.owner = OUT1;
  g1.base[0] = 0x200000u;
  g1.ring[0] = Ring{2, 8, 16, 32, 8};
  LayerCfg off;
  off.owner = NONE;
  Plan plan = make_plan(g0, false, 0);
  CHECK(!plan.bursts.empty() && plan.bursts.back().second == 1,
        "G0's frame does not end with a one-beat burst");
  tb.write_cfg(0, g0);
  tb.write_cfg(1, g1);
  tb.write_cfg(2, off);
  tb.write_cfg(3, off);
  tb.apply_cfg();
  tb.prm.latency_min = 5;
  tb.prm.latency_max = 50;
  uint64_t held_before = tb.time_outs_held;
  int frames = 0;
  for (int round = 0; round < scale; round++) {
    for (int offset = 0; offset < OFFSETS; offset++) {
      tb.drain(20000);
      int errors_before = error_count;
      uint64_t errors = tb.errors_seen, hits = tb.hits_seen, held = tb.time_outs_held;

      // Issue G0's whole frame while the memory holds its data
      tb.prm.arready = 1.0;
      tb.prm.r_stall = 1.0;
      tb.start(0x1);
      uint64_t until = cycle_count + 2000;
      while ((tb.plan_next[0] < plan.bursts.size() ||
              tb.ref[0].outstanding() != tb.ref[0].records.size()) &&
             cycle_count < until) {
        tb.step();
      }
      CHECK(tb.plan_next[0] == plan.bursts.size(), "offset %d: G0 issued %zu of %zu bursts",
            offset, tb.plan_next[0], plan.bursts.size());

      // Start G1 with ARREADY low, so its first AR waits
      tb.prm.arready = 0.0;
      tb.start(0x2);
      until = cycle_count + 200;
      while (!tb.prev_arvalid && cycle_count < until) tb.step();
      CHECK(tb.prev_arvalid, "offset %d: G1 raised no AR", offset);
      tb.prm.r_stall = 0.0;

      // Return G0's frame, losing its last beat, and accept G1's AR at the offset
      int countdown = -1;
      bool dropped = false;
      uint64_t last_beat = 0, accepted_at = 0, forgot_at[2] = {0, 0};
      until = cycle_count + HOLD_CYCLES + 2000;
      while (cycle_count < until && (forgot_at[0] == 0 || forgot_at[1] == 0)) {
        tb.prm.arready = countdown == 0 ? 1.0 : 0.0;
        tb.step();
        if (countdown == 0) {
          CHECK(tb.accept_layer == 1, "offset %d: G1's AR was not accepted", offset);
          if (tb.accept_layer == 1) {
            tb.mq[1].pop_back();
            tb.in_flight--;
            accepted_at = cycle_count;
          }
        }
        if (countdown >= 0) countdown--;
        for (int l = 0; l < 2; l++) {
          if (tb.lost_now[l] && forgot_at[l] == 0) forgot_at[l] = cycle_count;
        }
        if (!tb.present.valid || tb.present.id != 0 || !tb.present.last || tb.present.junk) {
          continue;
        }
        if (tb.mq[0].size() == 1 && tb.mq[0].front().sent == 0 && countdown < 0 &&
            accepted_at == 0) {
          countdown = offset;
        } else if (!dropped && lose_last_beat(tb, rng)) {
          last_beat = tb.rlast_at[0];
          dropped = true;
        }
      }
      // Wait for the registered events of the second time-out
      tb.idle(2);
      CHECK(dropped && accepted_at != 0, "offset %d: G0's last beat was not lost or G1 not "
            "accepted", offset);
      CHECK(forgot_at[0] >= last_beat + LOST_CYCLES && forgot_at[0] <= last_beat + LOST_CYCLES + 2,
            "offset %d: G0's burst forgotten %lld cycles after its last beat", offset,
            (long long)(forgot_at[0] - last_beat));
      CHECK(forgot_at[1] >= accepted_at + LOST_CYCLES &&
                forgot_at[1] <= accepted_at + LOST_CYCLES + 2,
            "offset %d: G1's burst forgotten %lld cycles after its handshake", offset,
            (long long)(forgot_at[1] - accepted_at));
      CHECK(tb.errors_seen == errors + 2 && tb.hits_seen == hits + 2,
            "offset %d: %llu bus error events and %llu hits at the time-outs, expected two each",
            offset, (unsigned long long)(tb.errors_seen - errors),
            (unsigned long long)(tb.hits_seen - hits));

      // G1's waiting AR returns without an event, and the next frames are whole
      tb.prm.arready = 1.0;
      tb.wait_frames(200000);
      tb.drain(20000);
      tb.start(0x3);
      tb.wait_frames(200000);
      frames += 2;
      for (int l = 0; l < 2; l++) {
        CHECK(!tb.cons[l].aborted && tb.cons[l].index == tb.cons[l].plan.beats.size(),
              "offset %d: G%d delivered %zu of %zu words in the frame after the time-out", offset,
              l, tb.cons[l].index, tb.cons[l].plan.beats.size());
      }
      CHECK(tb.errors_seen == errors + 2 && tb.hits_seen == hits + 2,
            "offset %d: %llu bus error events and %llu hits after the time-outs, expected two each",
            offset, (unsigned long long)(tb.errors_seen - errors),
            (unsigned long long)(tb.hits_seen - hits));
      std::printf("memory: round %d, offset %d, G0 forgotten %llu cycles after its last beat, G1 "
                  "%llu after its handshake, %s time-out held, %s\n", round, offset,
                  (unsigned long long)(forgot_at[0] - last_beat),
                  (unsigned long long)(forgot_at[1] - accepted_at),
                  tb.time_outs_held != held ? "one" : "no",
                  error_count == errors_before ? "as expected" : "failed");
    }
  }
  CHECK(tb.time_outs_held != held_before, "the two time-outs never fell in the same cycle");
  return frames;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string test = "random";
  uint64_t seed = 1;
  if (const char* a = Verilated::commandArgsPlusMatch("test=")) {
    if (*a) test = std::string(a).substr(std::strlen("+test="));
  }
  if (const char* a = Verilated::commandArgsPlusMatch("seed=")) {
    if (*a) seed = std::strtoull(a + std::strlen("+seed="), nullptr, 10);
  }
  int scale = 8;
  if (const char* a = Verilated::commandArgsPlusMatch("scale=")) {
    if (*a) scale = std::atoi(a + std::strlen("+scale="));
  }
  auto* top = new Vtb_memory;
  Bench tb(top, seed * 7919 + 17);
  if (const char* a = Verilated::commandArgsPlusMatch("trace_from=")) {
    if (*a) tb.trace_from = std::strtoull(a + std::strlen("+trace_from="), nullptr, 10);
  }
  Rng& rng = tb.rng_;
  std::printf("memory: test %s seed %llu\n", test.c_str(), (unsigned long long)seed);

  // Reset from random state, clearing the banks
  tb.reset_now = true;
  tb.idle(4);
  tb.reset_now = false;
  tb.cfg_queue.push_back({31, 0});
  tb.idle(2);

  int frames = 0;
  const unsigned ALL = 0xf;

  // Four layers with rings that share the buffer; owners split over outputs
  auto setup_all = [&](bool odd, int max_w) {
    int seg = 0;
    const int sizes[NUM_LAYERS] = {12, 12, 12, 12};
    for (int l = 0; l < NUM_LAYERS; l++) {
      tb.write_cfg(l, random_layer(rng, l, l % 2, seg, sizes[l], l >= 2, max_w, odd));
      seg += sizes[l];
    }
    tb.apply_cfg();
  };

  // Run frames, each started per output, and require every one complete
  auto run_frames = [&](int count, uint64_t limit) {
    for (int f = 0; f < count; f++) {
      tb.start(ALL);
      if (!tb.wait_frames(limit)) return false;
      frames++;
      if (frames % 100 == 0) {
        std::printf("memory: %d frames, %llu cycles\n", frames, (unsigned long long)cycle_count);
      }
    }
    return true;
  };

  if (test == "basic") {
    for (int round = 0; round < 100 * scale && error_count == 0; round++) {
      setup_all(false, 96);
      run_frames(4, 200000);
    }
  } else if (test == "formats") {
    tb.prm.latency_min = 2;
    tb.prm.latency_max = 60;
    tb.prm.pop = 0.5;
    tb.prm.arready = 0.7;
    tb.prm.r_stall = 0.2;
    for (int round = 0; round < 200 * scale && error_count == 0; round++) {
      setup_all(true, 160);
      run_frames(3, 200000);
    }
  } else if (test == "dr2_stray_id" || test == "dr2_early_rlast" || test == "dr2_late_rlast" ||
             test == "dr2_error_last_beat") {
    // Faults in every other frame; the frame after a fault must be exact
    for (int round = 0; round < 150 * scale && error_count == 0; round++) {
      setup_all(true, 128);
      bool faulty = round % 2 == 0;
      tb.prm.stray = (faulty && test == "dr2_stray_id") ? 0.02 : 0.0;
      tb.prm.stray_foreign = (faulty && test == "dr2_stray_id") ? 0.01 : 0.0;
      tb.prm.early_last = (faulty && test == "dr2_early_rlast") ? 0.2 : 0.0;
      tb.prm.late_last = (faulty && test == "dr2_late_rlast") ? 0.2 : 0.0;
      tb.prm.resp_error = 0.0;
      if (faulty && test == "dr2_error_last_beat") tb.prm.resp_error = 0.2;
      tb.prm.error_on_last = true;
      run_frames(1, 200000);
      tb.prm.stray = tb.prm.stray_foreign = tb.prm.early_last = tb.prm.late_last = 0.0;
      tb.prm.resp_error = 0.0;
      tb.drain(20000);
      run_frames(2, 200000);
    }
    if (test == "dr2_error_last_beat") {
      CHECK(tb.hits_seen > 0, "no layer was hit");
    } else {
      CHECK(tb.hits_seen > 0 && tb.faults_sent + tb.strays_sent > 0, "no fault reached a layer");
    }
  } else if (test == "dr3_two_outputs") {
    // G1 on output 1 is behind, output 1 releases it, output 0 gives its
    // range to V0 while G1's bursts are still in flight
    tb.prm.latency_min = 300;
    tb.prm.latency_max = 700;
    tb.prm.pop = 0.3;
    for (int round = 0; round < 40 * scale && error_count == 0; round++) {
      LayerCfg g1 = random_layer(rng, 1, OUT1, 0, 16, false, 480, true);
      g1.fmt = ARGB8888;
      g1.ring[0] = Ring{0, 16, 64, 64, 2};
      g1.field_fetch = false;
      g1.crop_x = g1.src_x = rng.range(0, 7);
      g1.crop_y = g1.src_y = 0;
      g1.crop_w = g1.src_w = rng.range(300, 480);
      g1.crop_h = g1.src_h = 8;
      g1.pitch[0] = uint32_t(((g1.crop_x + g1.crop_w) * 4 + 31) & ~31);
      LayerCfg v0 = random_layer(rng, 2, OUT0, 16, 16, true, 200, true);
      tb.write_cfg(1, g1);
      tb.write_cfg(2, v0);
      tb.apply_cfg();
      tb.start(0x2);
      tb.start(0x4);
      uint64_t until = cycle_count + 20000;
      while (tb.ref[1].records.size() < 8 && cycle_count < until) tb.step();
      CHECK(tb.ref[1].records.size() >= 8, "G1 never had 8 bursts in flight");
      // Output 1 commits G1 disabled
      LayerCfg off = g1;
      off.owner = NONE;
      tb.write_cfg(1, off);
      tb.apply_cfg();
      tb.disabled_layer = 1;
      tb.start(0x2);
      // Output 0 commits V0 onto G1's old range and starts its frame
      LayerCfg moved = v0;
      moved.ring[0].base = 0;
      if (two_plane(moved.fmt)) moved.ring[1].base = moved.ring[0].size;
      tb.write_cfg(2, moved);
      tb.apply_cfg();
      tb.start(0x4);
      tb.wait_frames(400000);
      frames++;
      tb.drain(20000);
      tb.disabled_layer = -1;
      std::printf("memory: round %d, %llu late G1 beats dropped\n", round,
                  (unsigned long long)tb.dr3_dropped);
    }
    CHECK(tb.dr3_dropped > 0, "no late beat of the released layer came back");
    CHECK(tb.starved_pulses > 0, "slow memory never starved a plane");
  } else if (test == "dr11_rate") {
    // Four planes, interleaved read data at full rate, consumers always ready
    tb.prm.latency_min = 20;
    tb.prm.latency_max = 20;
    tb.prm.fifo_depth = 16;
    for (int l = 0; l < NUM_LAYERS; l++) {
      LayerCfg c;
      c.owner = l % 2;
      c.vis = true;
      c.fmt = ARGB8888;
      c.crop_w = c.src_w = 1920;
      c.crop_h = c.src_h = 16;
      c.pitch[0] = 1920 * 4;
      c.base[0] = 0x1000000u * uint32_t(l + 1);
      c.ring[0] = Ring{12 * l, 12, 48, 48, 2};
      tb.write_cfg(l, c);
    }
    tb.apply_cfg();
    tb.start(ALL);
    tb.idle(2000);
    uint64_t c0 = cycle_count, r0 = tb.r_beats, w0 = tb.pushed_words;
    tb.idle(8000);
    double in_rate = double(tb.r_beats - r0) / double(cycle_count - c0);
    double out_rate = double(tb.pushed_words - w0) / double(cycle_count - c0);
    std::printf("memory: read data %.3f beats per cycle (%.1f bytes), push %.3f words per cycle "
                "(%.1f bytes)\n", in_rate, in_rate * 32, out_rate, out_rate * 32);
    CHECK(in_rate >= 0.97, "read data rate %.3f below 32 bytes per clock", in_rate);
    CHECK(out_rate >= 0.97, "push rate %.3f below 32 bytes per clock", out_rate);
    tb.wait_frames(200000);
    frames++;
  } else if (test == "two_beat_rate") {
    // Every row covers exactly two beats, so every burst publishes two words
    // and a ring never holds an odd word count. A read slot must then always
    // carry 64 bytes.
    tb.prm.latency_min = 20;
    tb.prm.latency_max = 20;
    tb.prm.fifo_depth = 16;
    auto two_beat_layer = [&](int layer, int fmt, int rows, int ring_base) {
      LayerCfg c;
      c.owner = layer % 2;
      c.vis = true;
      c.fmt = fmt;
      c.crop_w = c.src_w = 64 / packed_bytes(fmt);
      c.crop_h = c.src_h = rows;
      c.pitch[0] = c.pitch[1] = 64;
      c.base[0] = 0x1000000u * uint32_t(layer + 1);
      c.base[1] = c.base[0] + 0x800000u;
      c.ring[0] = Ring{ring_base, 6, 24, 24, 0};
      c.ring[1] = Ring{ring_base + 6, 6, 24, 24, 0};
      return c;
    };
    auto configure = [&](const LayerCfg* layers) {
      for (int l = 0; l < NUM_LAYERS; l++) {
        tb.write_cfg(l, layers[l]);
        for (int chroma = 0; chroma < 2; chroma++) {
          Plan plan = make_plan(layers[l], chroma == 1, 0);
          for (const auto& burst : plan.bursts) {
            CHECK(burst.second == 2, "layer %d burst %08x has %d beats, not two", l,
                  burst.first << 5, burst.second);
          }
        }
      }
      tb.apply_cfg();
    };

    // Measure pushed words per cycle and per read slot
    struct Rate {
      double words_per_cycle = 0.0;
      double words_per_push = 0.0;
      uint64_t cycles = 0, words = 0, pushes = 0;
    };
    auto measure = [&](const char* name, int warm, int cycles) {
      tb.idle(warm);
      uint64_t c0 = cycle_count, w0 = tb.pushed_words, p0 = tb.pushes, r0 = tb.r_beats;
      tb.idle(cycles);
      Rate r;
      r.cycles = cycle_count - c0;
      r.words = tb.pushed_words - w0;
      r.pushes = tb.pushes - p0;
      r.words_per_cycle = double(r.words) / double(r.cycles);
      r.words_per_push = r.pushes ? double(r.words) / double(r.pushes) : 0.0;
      double in_rate = double(tb.r_beats - r0) / double(r.cycles);
      std::printf("memory: %s: read data %.3f beats per cycle, push %.3f words per cycle "
                  "(%.1f bytes), %.1f bytes per read slot\n",
                  name, in_rate, r.words_per_cycle, r.words_per_cycle * 32,
                  r.words_per_push * 32);
      CHECK(r.pushes > 0, "%s: nothing pushed", name);
      CHECK(r.words == 2 * r.pushes, "%s: %llu of %llu read slots carried one word", name,
            (unsigned long long)(2 * r.pushes - r.words), (unsigned long long)r.pushes);
      return r;
    };
    LayerCfg off;
    off.owner = NONE;

    // Check six planes at full read data rate against 32 bytes per clock, with
    // the 3% allowance of dr11_rate for randomly interleaved beats
    std::printf("memory: six planes, rows of two beats\n");
    LayerCfg six[NUM_LAYERS] = {two_beat_layer(0, ARGB8888, 3000, 0),
                                two_beat_layer(1, RGB565, 3000, 12),
                                two_beat_layer(2, NV12, 3000, 24),
                                two_beat_layer(3, NV21, 3000, 36)};
    configure(six);
    tb.start(ALL);
    Rate all = measure("six planes", 1000, 8000);
    CHECK(all.words_per_cycle >= 0.97, "six planes: push rate %.3f below 32 bytes per clock",
          all.words_per_cycle);
    tb.wait_frames(200000);
    frames++;
    tb.drain(20000);

    // Check one plane alone, fed faster than it drains, against one grant of
    // 64 bytes every 4 cycles. The window can lose one grant at each end.
    std::printf("memory: one plane, rows of two beats, full read data rate\n");
    LayerCfg one[NUM_LAYERS] = {two_beat_layer(0, ARGB8888, 2000, 0), off, off, off};
    configure(one);
    tb.start(ALL);
    Rate alone = measure("one plane", 1000, 4000);
    double alone_bound = 2.0 * (double(alone.cycles) / 4.0 - 2.0) / double(alone.cycles);
    CHECK(alone.words_per_cycle >= alone_bound,
          "one plane: push rate %.3f below 64 bytes per 4 cycles (%.3f)", alone.words_per_cycle,
          alone_bound);
    tb.wait_frames(200000);
    frames++;
    tb.drain(20000);

    // Feed one plane slower than it drains, so that each burst finds its ring
    // empty and must leave in a single read slot
    std::printf("memory: one plane, rows of two beats, read data trickling in\n");
    tb.prm.r_stall = 0.9;
    configure(one);
    tb.start(ALL);
    measure("one plane, slow memory", 200, 16000);
    tb.wait_frames(200000);
    frames++;
    tb.prm.r_stall = 0.0;
  } else if (test == "staging_margin") {
    // Read data faster than the buffer writes it: RVALID in every cycle, the
    // IDs interleaved beat by beat so that consecutive beats share a buffer
    // column as often as they can, and every consumer always ready, so that
    // read grants take the buffer in as many cycles as they can. Every plane
    // fetches an even number of beats per frame, so each frame starts on an
    // even word of its ring and the column of every beat is known. Rounds
    // take turns at three orders of the IDs: the column of the previous beat,
    // the column of most recent beats (which fills the queue most often, so
    // it has every other round) and a random one.
    tb.prm.fifo_depth = 16;
    tb.prm.pop = 1.0;
    tb.prm.rready_rule = true;
    const int fmts[NUM_LAYERS] = {ARGB8888, RGB565, NV12, NV21};
    for (int round = 0; round < 10 * scale && error_count == 0; round++) {
      tb.prm.latency_min = rng.range(4, 40);
      tb.prm.latency_max = tb.prm.latency_min + rng.range(0, 40);
      const int orders[4] = {2, 1, 2, 0};
      tb.prm.column_order = orders[round % 4];
      for (int l = 0; l < NUM_LAYERS; l++) {
        LayerCfg c;
        c.owner = l % 2;
        c.vis = true;
        c.fmt = fmts[l];
        int bpp = packed_bytes(c.fmt);
        int row_beats = rng.range(1, 4);
        c.crop_x = c.src_x = 32 * rng.range(0, 3) / bpp;
        c.crop_w = c.src_w = 32 * row_beats / bpp;
        c.crop_h = c.src_h = 4 * rng.range(40, 100);
        c.pitch[0] = c.pitch[1] = 256;
        c.base[0] = 0x1000000u * uint32_t(l + 1);
        c.base[1] = c.base[0] + 0x800000u;
        int planes = two_plane(c.fmt) ? 2 : 1;
        int first = l < 2 ? 8 * l : 16 + 16 * (l - 2);
        for (int p = 0; p < planes; p++) c.ring[p] = Ring{first + 8 * p, 8, 32, 32, 2};
        for (int p = 0; p < planes; p++) {
          Plan plan = make_plan(c, p == 1, 0);
          CHECK(plan.beats.size() % 2 == 0, "layer %d plane %d fetches %zu beats, an odd count", l, p,
                plan.beats.size());
        }
        tb.write_cfg(l, c);
      }
      tb.apply_cfg();
      run_frames(2, 400000);
      if (round % 10 == 9) {
        std::printf("memory: round %d, %llu cycles, RREADY fell %llu times\n", round + 1,
                    (unsigned long long)cycle_count, (unsigned long long)tb.rready_falls);
      }
    }
    double same = tb.column_beats ? double(tb.column_same) / double(tb.column_beats) : 0.0;
    std::printf("memory: %.1f%% of %llu beats in the column of the beat before, RREADY low with a beat "
                "waiting in %llu cycles, %llu times\n",
                100.0 * same, (unsigned long long)tb.column_beats, (unsigned long long)tb.backpressure,
                (unsigned long long)tb.rready_falls);
    std::printf("memory: staging queue occupancy at the clock edges:");
    for (int n = 0; n <= STAGE_DEPTH; n++) {
      std::printf(" %d:%llu", n, (unsigned long long)tb.stage_histogram[n]);
    }
    std::printf("\n");
    uint64_t near_full = 0;
    for (int n = STAGE_DEPTH - STAGE_MARGIN + 1; n <= STAGE_DEPTH; n++) near_full += tb.stage_histogram[n];
    CHECK(near_full >= 100, "the staging queue was past its RREADY threshold in only %llu cycles",
          (unsigned long long)near_full);
    CHECK(tb.rready_falls >= 100, "RREADY fell only %llu times", (unsigned long long)tb.rready_falls);
  } else if (test == "dr12_window") {
    // Odd crops at the ends of the surface, every format, field fetch
    tb.prm.pop = 0.7;
    for (int round = 0; round < 300 * scale && error_count == 0; round++) {
      for (int l = 0; l < NUM_LAYERS; l++) {
        LayerCfg c = random_layer(rng, l, l % 2, 12 * l, 12, l >= 2, 200, true);
        if (rng.chance(0.5)) {
          c.src_x = c.crop_x;
          c.src_w = c.crop_w;
        }
        if (rng.chance(0.5)) {
          int i0 = c.crop_h - 1;
          c.src_y = c.field_fetch ? c.crop_y + 2 * i0 : c.crop_y + i0;
          c.src_h = 1;
        }
        tb.write_cfg(l, c);
      }
      tb.apply_cfg();
      run_frames(2, 200000);
    }
  } else if (test == "cex_far_rows") {
    // Rows whose offset from the base passes 128 MB, on a wide pitch
    for (int round = 0; round < 20 * scale && error_count == 0; round++) {
      for (int l = 0; l < NUM_LAYERS; l++) {
        LayerCfg c = random_layer(rng, l, l % 2, 12 * l, 12, l >= 2, 96, true);
        int rows = 4096 + rng.range(0, 64);
        c.crop_y += rows;
        c.src_y += rows;
        c.pitch[0] = 32768u - 32u * uint32_t(rng.range(0, 1));
        c.pitch[1] = c.pitch[0];
        c.base[0] = 0x10000000u * uint32_t(l + 1) + 32u * uint32_t(rng.range(0, 64));
        c.base[1] = c.base[0] + 0x8800000u;
        tb.write_cfg(l, c);
      }
      tb.apply_cfg();
      run_frames(2, 200000);
    }
  } else if (test == "cex_stray_ahead_of_burst") {
    // A stray beat without RLAST reaches an ID whose burst is outstanding
    tb.prm.latency_min = 40;
    tb.prm.latency_max = 80;
    for (int round = 0; round < 150 * scale && error_count == 0; round++) {
      setup_all(true, 128);
      tb.start(ALL);
      tb.idle(rng.range(10, 30));
      tb.force_stray_ahead = true;
      tb.wait_frames(200000);
      tb.drain(20000);
      run_frames(1, 200000);
    }
    CHECK(tb.hits_seen > 0, "no layer was hit");
  } else if (test == "cex_start_with_beats_in_pipeline") {
    // Restart layers at every offset while their beats are on the way in
    tb.prm.latency_min = 1;
    tb.prm.latency_max = 6;
    tb.prm.pop = 0.8;
    for (int round = 0; round < 200 * scale && error_count == 0; round++) {
      setup_all(true, 128);
      tb.start(ALL);
      for (int k = 0; k < 30; k++) {
        tb.idle(rng.range(0, 12));
        tb.start(1u << rng.range(0, 3));
      }
      tb.wait_frames(200000);
      frames++;
    }
  } else if (test == "cex_rings_swapped_in_flight") {
    // Two layers of one output exchange rings at a frame start
    tb.prm.latency_min = 10;
    tb.prm.latency_max = 200;
    for (int round = 0; round < 150 * scale && error_count == 0; round++) {
      LayerCfg a = random_layer(rng, 0, OUT0, 0, 12, false, 160, true);
      LayerCfg b = random_layer(rng, 2, OUT0, 12, 12, true, 160, true);
      tb.write_cfg(0, a);
      tb.write_cfg(2, b);
      tb.apply_cfg();
      tb.start(0x5);
      tb.idle(rng.range(20, 200));
      std::swap(a.ring[0].base, b.ring[0].base);
      if (two_plane(b.fmt)) b.ring[1].base = b.ring[0].base + b.ring[0].size;
      tb.write_cfg(0, a);
      tb.write_cfg(2, b);
      tb.apply_cfg();
      tb.start(0x5);
      tb.wait_frames(200000);
      frames++;
    }
  } else if (test == "cex_hit_then_start") {
    // A start in the cycles right after a hit, and on the hit's own cycle
    tb.prm.resp_error = 0.05;
    tb.prm.latency_min = 2;
    tb.prm.latency_max = 20;
    for (int round = 0; round < 150 * scale && error_count == 0; round++) {
      setup_all(true, 128);
      tb.start(ALL);
      for (int k = 0; k < 2000 && !tb.frames_done(); k++) {
        // Start in the cycle the error beat is classified, in the cycle of
        // the hit pulse, or in the cycle after it
        const Beat& b = tb.accepted_prev;
        int choice = rng.range(0, 2);
        if (b.valid && b.resp >= 2 && b.id < NUM_LAYERS && choice == 0) {
          tb.start(1u << b.id);
        } else if (tb.expect_hit && choice == 1) {
          tb.start(tb.expect_hit);
        } else if (tb.expect_hit) {
          unsigned hits = tb.expect_hit;
          tb.step();
          tb.start(hits);
        } else {
          tb.step();
        }
      }
      tb.prm.resp_error = 0.0;
      tb.drain(20000);
      run_frames(1, 200000);
      tb.prm.resp_error = 0.05;
    }
  } else if (test == "cex_one_grant_fifo") {
    // Consumers that hold one grant: room only when empty
    tb.prm.fifo_depth = 2;
    tb.prm.pop = 0.4;
    for (int round = 0; round < 100 * scale && error_count == 0; round++) {
      setup_all(true, 128);
      run_frames(3, 200000);
    }
  } else if (test == "cex_partner_oldest_of_plane") {
    // Short rows of many planes, read data interleaved beat by beat
    tb.prm.latency_min = 1;
    tb.prm.latency_max = 3;
    for (int round = 0; round < 300 * scale && error_count == 0; round++) {
      for (int l = 0; l < NUM_LAYERS; l++) {
        LayerCfg c = random_layer(rng, l, l % 2, 12 * l, 12, l >= 2, 40, true);
        tb.write_cfg(l, c);
      }
      tb.apply_cfg();
      run_frames(3, 200000);
    }
  } else if (test == "cex_lost_rlast") {
    // The last beat of a frame's last burst comes back with another ID. The
    // layer is hit once the ID has been quiet long enough, or its next frame
    // waits until then, and the frame after the loss is exact.
    tb.prm.latency_min = 5;
    tb.prm.latency_max = 50;
    for (int round = 0; round < 2 * scale && error_count == 0; round++) {
      setup_all(true, 128);
      tb.prm.lost_last = 1.0;
      tb.start(ALL);
      if (round % 2 == 0) {
        tb.wait_frames(3 * LOST_CYCLES);
      } else {
        tb.idle(rng.range(200, 2000));
      }
      tb.prm.lost_last = 0.0;
      run_frames(1, 4 * LOST_CYCLES);
      tb.drain(4 * LOST_CYCLES);
    }
    CHECK(tb.lost_sent > 0 && tb.lost_events > 0, "no last beat was lost");
    std::printf("memory: %llu last beats lost, %llu times bursts forgotten\n",
                (unsigned long long)tb.lost_sent, (unsigned long long)tb.lost_events);
  } else if (test == "lost_short_frames") {
    frames += test_lost_short_frames(tb, rng, scale);
  } else if (test == "arready_held") {
    frames += test_arready_held(tb, scale);
  } else if (test == "arready_held_lost") {
    frames += test_arready_held_lost(tb, rng, scale);
  } else if (test == "arready_at_time_out") {
    frames += test_arready_at_time_out(tb, rng, scale);
  } else if (test == "lost_two_layers") {
    frames += test_lost_two_layers(tb, rng, scale);
  } else if (test == "reset_mid_traffic") {
    tb.prm.latency_min = 2;
    tb.prm.latency_max = 60;
    tb.prm.pop = 0.6;
    for (int round = 0; round < 150 * scale && error_count == 0; round++) {
      setup_all(true, 160);
      tb.start(ALL);
      tb.idle(rng.range(1, 400));
      tb.reset_now = true;
      tb.idle(rng.range(1, 8));
      tb.reset_now = false;
      // Start in the first cycle after the reset
      run_frames(2, 200000);
    }
  } else if (test == "starve_low_commit") {
    // A commit that lowers LOW to 1 in the middle of a frame: the frame keeps
    // the LOW of its start (16, more than the frame's 192 beats), so it never
    // leaves its prefill and a read stall starves nothing, while the next
    // frame starts with LOW 1 and the same stall starves it
    tb.prm.latency_min = 20;
    tb.prm.latency_max = 200;
    uint64_t quiet_after = 0;
    auto stall_reads = [&](size_t words) {
      uint64_t until = cycle_count + 20000;
      while (tb.cons[0].index < words && cycle_count < until) tb.step();
      CHECK(tb.cons[0].index >= words && tb.cons[0].index < tb.cons[0].plan.beats.size(),
            "%zu of %zu words taken before the read stall", tb.cons[0].index, tb.cons[0].plan.beats.size());
      tb.prm.r_stall = 1.0;
      tb.idle(400);
      tb.prm.r_stall = 0.0;
    };
    for (int round = 0; round < 2 * scale && error_count == 0; round++) {
      LayerCfg g0;
      g0.owner = OUT0;
      g0.vis = true;
      g0.fmt = ARGB8888;
      g0.crop_w = g0.src_w = 256;
      g0.crop_h = g0.src_h = 6;
      g0.pitch[0] = 1024;
      g0.base[0] = 0x100000u + 0x2000u * uint32_t(round % 4);
      g0.ring[0] = Ring{0, 4, 16, 16, 0};
      tb.write_cfg(0, g0);
      tb.apply_cfg();
      uint64_t events = tb.layer_starve_events[0];
      tb.start(0x1);

      // Commit LOW 1 once the first words are taken, then stall past 16 words
      uint64_t until = cycle_count + 20000;
      while (tb.cons[0].index < 4 && cycle_count < until) tb.step();
      tb.cfg_queue.push_back({17u, 1u | 16u << 8});
      tb.apply_cfg();
      tb.cfg[0].ring[0].low = 1;
      tb.written[0].ring[0].low = 1;
      uint64_t quiet = tb.prefill_quiet;
      stall_reads(32);
      tb.wait_frames(200000);
      quiet_after += tb.prefill_quiet - quiet;
      CHECK(tb.layer_starve_events[0] == events,
            "round %d: %llu starvation events in a frame that keeps the LOW of its start", round,
            (unsigned long long)(tb.layer_starve_events[0] - events));
      frames++;

      // The next frame takes LOW 1 at its start
      tb.start(0x1);
      stall_reads(32);
      tb.wait_frames(200000);
      frames++;
      CHECK(tb.layer_starve_events[0] > events, "round %d: no starvation event with LOW 1", round);
      std::printf("memory: round %d, %llu starvation events with LOW 1\n", round,
                  (unsigned long long)(tb.layer_starve_events[0] - events));
      tb.drain(20000);
    }
    CHECK(quiet_after > 0, "the ring never ran dry after the commit, so the rule was not exercised");
    std::printf("memory: %llu cycles starved in the buffer inside a prefill after the commit\n",
                (unsigned long long)quiet_after);
  } else if (test == "rot_formats" || test == "rot_field") {
    // Rotated layers of every rotatable format in both directions; with
    // FIELD_FETCH a strip's first or last column may be unneeded
    bool field = test == "rot_field";
    tb.prm.latency_min = 2;
    tb.prm.latency_max = 80;
    tb.prm.pop = 0.6;
    tb.prm.arready = 0.8;
    tb.prm.r_stall = 0.1;
    int passes = 0, skipped = 0, dropped = 0, edge = 0, parities[2] = {0, 0};
    int skipped_first = 0, skipped_last = 0;
    for (int round = 0; round < 60 * scale && error_count == 0; round++) {
      for (int l = 0; l < NUM_LAYERS; l++) {
        tb.write_cfg(l, random_rot_layer(rng, l, l % 2, 12 * l, 12, l >= 2, 160, field ? 1.0 : 0.0));
      }
      tb.apply_cfg();
      for (int f = 0; f < 3 && error_count == 0; f++) {
        tb.start(ALL);
        for (int p = 0; p < NUM_PLANES; p++) {
          const Plan& plan = tb.cons[p].plan;
          if (!plan.tiled) continue;
          passes += plan.passes;
          skipped += plan.skipped;
          skipped_first += plan.skipped_first;
          skipped_last += plan.skipped_last;
          dropped += plan.dropped;
          const Walk& w = tb.cfg[PLANE_LAYER[p]].walk[PLANE_CHROMA[p]];
          if (w.line_first == 1 || (w.line_first + w.lines) % 2 == 1) edge++;
          if (tb.cfg[PLANE_LAYER[p]].field_fetch) parities[tb.field[PLANE_LAYER[p]]]++;
        }
        tb.wait_frames(400000);
        frames++;
      }
    }
    std::printf("memory: %d passes, %d skipped strips (%d first, %d last), %d words dropped, %d "
                "walks with one-pass edge strips, field parities %d and %d\n", passes, skipped,
                skipped_first, skipped_last, dropped, edge, parities[0], parities[1]);
    for (int fmt : {ARGB8888, RGB565, INDEX8, P010}) {
      CHECK(formats_seen[fmt][ROT_90] > 0 && formats_seen[fmt][ROT_270] > 0,
            "format %d not run in both directions", fmt);
    }
    if (!field) {
      CHECK(formats_seen[NV12][ROT_90] + formats_seen[NV21][ROT_90] > 0 &&
            formats_seen[NV12][ROT_270] + formats_seen[NV21][ROT_270] > 0,
            "NV12 not run in both directions");
    }
    CHECK(dropped > 0 && edge > 0, "no head or tail word dropped, or no one-pass edge strip");
    if (field) {
      CHECK(skipped_first > 0 && skipped_last > 0 && parities[0] > 0 && parities[1] > 0,
            "no skipped first or last strip, or a field parity never run");
    }
  } else if (test == "rot_two_strips") {
    // Rings of exactly two strips: a strip's second pass reads it while the
    // next one fills the other half
    tb.prm.latency_min = 2;
    tb.prm.latency_max = 100;
    tb.prm.pop = 0.7;
    for (int round = 0; round < 20 * scale && error_count == 0; round++) {
      LayerCfg c;
      c.owner = OUT0;
      c.vis = true;
      c.fmt = rng.chance(0.5) ? ARGB8888 : RGB565;
      c.rotation = rng.chance(0.5) ? ROT_90 : ROT_270;
      int t_rows = 64 / element_bytes(c.fmt, false);
      c.crop_x = rng.range(0, 3);
      c.crop_w = rng.range(2, 12);
      c.crop_y = t_rows * rng.range(0, 2);
      c.crop_h = 8 * t_rows;
      c.pitch[0] = uint32_t((c.crop_x + c.crop_w - 1) / 2 + 1);
      c.base[0] = 0x100000u;
      show_whole_rotated(c);
      c.ring[0] = Ring{0, 1, 4, 4, 2};
      CHECK(c.walk[0].tiles == 8, "walk of %d tiles, not 8", c.walk[0].tiles);
      tb.write_cfg(0, c);
      tb.apply_cfg();
      run_frames(2, 400000);
    }
  } else if (test == "rot_start_mid_strip") {
    // A frame starts while passes are inside a strip
    tb.prm.latency_min = 2;
    tb.prm.latency_max = 60;
    tb.prm.pop = 0.5;
    for (int round = 0; round < 60 * scale && error_count == 0; round++) {
      for (int l = 0; l < NUM_LAYERS; l++) {
        tb.write_cfg(l, random_rot_layer(rng, l, l % 2, 12 * l, 12, l >= 2, 200, 0.3));
      }
      tb.apply_cfg();
      tb.start(ALL);
      tb.idle(rng.range(20, 600));
      run_frames(2, 400000);
    }
  } else if (test == "rot_hit_last_beat") {
    // A bad response on a tile's last beat hits the layer; the next frame is exact
    for (int round = 0; round < 60 * scale && error_count == 0; round++) {
      for (int l = 0; l < NUM_LAYERS; l++) {
        tb.write_cfg(l, random_rot_layer(rng, l, l % 2, 12 * l, 12, l >= 2, 160, 0.2));
      }
      tb.apply_cfg();
      tb.prm.resp_error = 0.2;
      tb.prm.error_on_last = true;
      run_frames(1, 200000);
      tb.prm.resp_error = 0.0;
      tb.drain(20000);
      run_frames(2, 200000);
    }
    CHECK(tb.hits_seen > 0, "no layer was hit");
  } else if (test == "rot_commit_in_flight") {
    // A commit turns rotation on and moves the rings while bursts of the old
    // epoch are in flight, and the next one turns it off again
    tb.prm.latency_min = 10;
    tb.prm.latency_max = 300;
    for (int round = 0; round < 60 * scale && error_count == 0; round++) {
      LayerCfg a = random_layer(rng, 0, OUT0, 0, 12, false, 160, true);
      LayerCfg b = random_layer(rng, 2, OUT0, 12, 12, true, 160, true);
      tb.write_cfg(0, a);
      tb.write_cfg(2, b);
      tb.apply_cfg();
      tb.start(0x5);
      tb.idle(rng.range(20, 200));
      LayerCfg ra = random_rot_layer(rng, 0, OUT0, 12, 12, false, 160, 0.2);
      LayerCfg rb = random_rot_layer(rng, 2, OUT0, 0, 12, true, 160, 0.0);
      tb.write_cfg(0, ra);
      tb.write_cfg(2, rb);
      tb.apply_cfg();
      tb.start(0x5);
      tb.idle(rng.range(20, 200));
      tb.write_cfg(0, a);
      tb.write_cfg(2, b);
      tb.apply_cfg();
      tb.start(0x5);
      tb.wait_frames(400000);
      tb.write_cfg(0, ra);
      tb.write_cfg(2, rb);
      tb.apply_cfg();
      tb.start(0x5);
      tb.wait_frames(400000);
      frames += 4;
    }
  } else if (test == "rot_rate") {
    // Four rotated planes, interleaved read data at full rate, consumers
    // always ready
    tb.prm.latency_min = 20;
    tb.prm.latency_max = 20;
    tb.prm.fifo_depth = 16;
    for (int round = 0; round < scale && error_count == 0; round++) {
      for (int l = 0; l < NUM_LAYERS; l++) {
        LayerCfg c;
        c.owner = l % 2;
        c.vis = true;
        c.fmt = ARGB8888;
        c.rotation = l % 2 ? ROT_270 : ROT_90;
        c.crop_w = 160;
        c.crop_h = 256;
        c.pitch[0] = 80u;
        c.base[0] = 0x1000000u * uint32_t(l + 1);
        show_whole_rotated(c);
        c.ring[0] = Ring{12 * l, 12, 48, 48, 4};
        tb.write_cfg(l, c);
      }
      tb.apply_cfg();
      tb.start(ALL);
      tb.idle(2000);
      uint64_t c0 = cycle_count, r0 = tb.r_beats, w0 = tb.pushed_words;
      uint64_t s0 = tb.starved_pulses, b0 = tb.backpressure, a0 = tb.ar_count;
      tb.idle(8000);
      double in_rate = double(tb.r_beats - r0) / double(cycle_count - c0);
      double out_rate = double(tb.pushed_words - w0) / double(cycle_count - c0);
      std::printf("memory: read data %.3f beats per cycle, push %.3f words per cycle, %llu starved "
                  "plane cycles, %llu cycles of R backpressure, %.3f bursts per cycle\n", in_rate,
                  out_rate, (unsigned long long)(tb.starved_pulses - s0),
                  (unsigned long long)(tb.backpressure - b0),
                  double(tb.ar_count - a0) / double(cycle_count - c0));
      // Two passes read the two halves of every tile, so the planes take as
      // many words as arrive, at 32 bytes per clock
      CHECK(in_rate >= 0.97, "read data rate %.3f below 32 bytes per clock", in_rate);
      CHECK(out_rate >= 0.97, "push rate %.3f below 32 bytes per clock", out_rate);
      tb.wait_frames(400000);
      frames++;
    }
  } else if (test == "urgent_delivered") {
    // G0 fetches a frame smaller than its URGENT level into a ring that its
    // consumer never drains, linear and rotated by turns. While the frame is
    // owed every request of G0 is urgent. Once its last burst has returned
    // the frame is fully delivered, so o_urgent must fall, within the
    // buffer's pipeline from the R handshake to the flag, and stay low while
    // the ring still holds the frame below URGENT. The next request, G1's
    // with URGENT 0, is normal, and G0's next frame is urgent again.
    const uint64_t URGENT_LATENCY = 8;
    const int HOLD_CYCLES = 200;
    tb.prm.latency_min = 4;
    tb.prm.latency_max = 60;
    LayerCfg off;
    off.owner = NONE;
    int rounds[2] = {0, 0};
    uint64_t worst[2] = {0, 0};
    uint64_t held_cycles = 0;

    // Step until a request of the plane, checking its QoS
    auto next_request = [&](int plane, int qos, const char* what) {
      uint64_t seen = tb.requests, until = cycle_count + 20000;
      while (cycle_count < until) {
        tb.step();
        if (tb.requests != seen && tb.request_plane == plane) {
          CHECK(tb.request_qos == qos, "%s: ARQOS %d, expected %d", what, tb.request_qos, qos);
          return;
        }
        seen = tb.requests;
      }
      CHECK(false, "%s: no request of plane %d", what, plane);
    };

    for (int round = 0; round < 10 * scale && error_count == 0; round++) {
      bool rot = round % 2 == 1;
      LayerCfg g0;
      g0.owner = OUT0;
      g0.vis = true;
      g0.fmt = ARGB8888;
      g0.base[0] = 0x100000u + 0x1000u * uint32_t(rng.range(0, 15));
      if (rot) {
        // Up to three strips of up to three tiles of 128 bytes
        int t_rows = 64 / element_bytes(g0.fmt, false);
        g0.rotation = rng.chance(0.5) ? ROT_90 : ROT_270;
        g0.crop_x = rng.range(0, 3);
        g0.crop_w = rng.range(1, 4);
        g0.crop_y = t_rows * rng.range(0, 2);
        g0.crop_h = t_rows * rng.range(1, 3);
        g0.pitch[0] = uint32_t((g0.crop_x + g0.crop_w - 1) / 2 + 1);
        show_whole_rotated(g0);
      } else {
        // Up to four rows of up to 316 bytes
        g0.crop_x = g0.src_x = rng.range(0, 15);
        g0.crop_w = g0.src_w = rng.range(1, 64);
        g0.crop_y = g0.src_y = rng.range(0, 3);
        g0.crop_h = g0.src_h = rng.range(1, 4);
        g0.pitch[0] = 512;
      }
      g0.ring[0] = Ring{0, 1, 4, 4, 4};
      Plan plan = make_plan(g0, false, 0);
      uint64_t frame_bytes = 0;
      for (const auto& burst : plan.bursts) frame_bytes += 32u * uint64_t(burst.second);
      CHECK(frame_bytes > 0 && frame_bytes < uint64_t(g0.ring[0].urgent) * 512 &&
                frame_bytes <= uint64_t(g0.ring[0].size) * 2048,
            "round %d: frame of %llu bytes does not fit below URGENT", round,
            (unsigned long long)frame_bytes);
      LayerCfg g1 = random_layer(rng, 1, OUT1, 2, 2, false, 96, true);
      g1.ring[0].urgent = 0;
      tb.write_cfg(0, g0);
      tb.write_cfg(1, g1);
      tb.write_cfg(2, off);
      tb.write_cfg(3, off);
      tb.apply_cfg();

      // Fetch G0's frame with its consumer held; every request is urgent
      tb.hold_room = 1u << 0;
      tb.start(0x1);
      bool urgent_seen = false;
      uint64_t seen = tb.requests, until = cycle_count + 20000;
      auto returned = [&]() {
        return tb.plan_next[0] == tb.cons[0].plan.bursts.size() && tb.mq[0].empty() &&
               !(tb.present.valid && tb.present.id == 0);
      };
      while (!returned() && cycle_count < until) {
        tb.step();
        urgent_seen = urgent_seen || tb.urgent_now;
        if (tb.requests != seen && tb.request_plane == 0) {
          CHECK(tb.request_qos == QOS_URGENT, "round %d: G0 request while owed with ARQOS %d",
                round, tb.request_qos);
        }
        seen = tb.requests;
      }
      CHECK(returned(), "round %d: G0's frame never returned", round);
      CHECK(urgent_seen, "round %d: o_urgent never high while G0's frame was owed", round);

      // o_urgent falls after the last RLAST and stays low with the ring holding the frame
      uint64_t last = tb.rlast_at[0];
      until = last + 100;
      while (tb.urgent_now && cycle_count < until) tb.step();
      uint64_t delay = cycle_count - last;
      worst[rot] = std::max(worst[rot], delay);
      CHECK(!tb.urgent_now && delay <= URGENT_LATENCY,
            "round %d: %s plane still urgent %llu cycles after its last RLAST", round,
            rot ? "rotated" : "linear", (unsigned long long)delay);
      for (int i = 0; i < HOLD_CYCLES && error_count == 0; i++) {
        tb.step();
        CHECK(!tb.urgent_now, "round %d: o_urgent with G0's frame delivered", round);
        CHECK(!(tb.ring_empty_now & 1) && tb.cons[0].index == 0,
              "round %d: G0's ring was drained while held", round);
        held_cycles++;
      }

      // The next request is G1's, never urgent, and G0's next frame is urgent again
      tb.start(0x2);
      next_request(1, QOS_NORMAL, "G1's first request after G0's frame");
      CHECK(!tb.urgent_now, "round %d: o_urgent with G0 delivered and G1 never urgent", round);
      tb.start(0x1);
      next_request(0, QOS_URGENT, "G0's first request of its next frame");
      tb.hold_room = 0;
      tb.wait_frames(200000);
      frames += 3;
      rounds[rot]++;
      tb.drain(20000);
    }
    std::printf("memory: %d linear and %d rotated frames, o_urgent fell at most %llu and %llu "
                "cycles after the last RLAST, low for %llu cycles with the ring held\n",
                rounds[0], rounds[1], (unsigned long long)worst[0], (unsigned long long)worst[1],
                (unsigned long long)held_cycles);
    CHECK(rounds[0] > 0 && rounds[1] > 0, "linear or rotated plane never run");
  } else if (test == "starve_delivered") {
    // G0's last burst is held back after the prefill, linear and rotated by
    // 90 or 270 degrees in turn, so the layer empties the ring, or the pass
    // waits for the last tile, while the frame is still owed: the plane is
    // starved. The RLAST handshake of that burst fully delivers the frame, and
    // from the next cycle on the plane is never starved, although its last
    // words have yet to cross the buffer. The flag is registered and shows
    // the plane's state of the cycle before.
    const int QUIET_CYCLES = 32;
    int rounds[2] = {0, 0};
    uint64_t held_starved = 0, late_flags = 0;
    for (int round = 0; round < 3 * scale; round++) {
      int kind = round % 3;
      bool rot = kind != 0;
      LayerCfg g0;
      g0.owner = OUT0;
      g0.vis = true;
      g0.fmt = ARGB8888;
      g0.base[0] = 0x100000u + 0x1000u * uint32_t(rng.range(0, 15));
      if (rot) {
        g0.rotation = kind == 1 ? ROT_90 : ROT_270;
        g0.crop_w = 2 * rng.range(4, 12);
        g0.crop_h = 16 * rng.range(4, 8);
        g0.pitch[0] = 16u;
        show_whole_rotated(g0);
        g0.ring[0] = Ring{0, 2, 2, 8, 2};
      } else {
        g0.crop_x = g0.src_x = rng.range(0, 15);
        g0.crop_w = g0.src_w = rng.range(32, 64);
        g0.crop_y = g0.src_y = 0;
        g0.crop_h = g0.src_h = rng.range(16, 32);
        g0.pitch[0] = 512;
        g0.ring[0] = Ring{0, 2, 4, 8, 0};
      }
      only_g0(tb, g0);
      tb.start(0x1);

      // Hold the frame's last burst from its issue
      size_t bursts = tb.cons[0].plan.bursts.size();
      int hold = rng.range(600, 900);
      bool held = false;
      uint64_t until = cycle_count + 40000;
      while (!held && cycle_count < until) {
        tb.step();
        if (tb.plan_next[0] == bursts && !tb.mq[0].empty() && tb.mq[0].back().plane == 0 &&
            tb.mq[0].back().sent == 0) {
          tb.mq[0].back().ready = cycle_count + uint64_t(hold);
          held = true;
        }
      }
      CHECK(held, "round %d: G0's last burst was never issued", round);

      // The layer takes what has arrived and then waits with room; it is
      // starved until the held burst returns
      auto returned = [&]() {
        return tb.mq[0].empty() && !(tb.present.valid && tb.present.id == 0);
      };
      int quiet = 0;
      uint64_t starved_round = 0;
      until = cycle_count + uint64_t(hold) + 1000;
      while (!returned() && cycle_count < until) {
        tb.step();
        quiet = tb.last_pushed ? 0 : quiet + 1;
        if (quiet == QUIET_CYCLES) {
          CHECK(tb.prefill_done[0], "round %d: prefill not over when the ring ran dry", round);
        }
        if (quiet >= QUIET_CYCLES) {
          CHECK(tb.last_starved & 1, "round %d: %s plane waits with room and its frame owed, "
                "not starved", round, rot ? "rotated" : "linear");
          starved_round++;
        }
      }
      CHECK(returned(), "round %d: held burst never returned", round);
      CHECK(starved_round > 0, "round %d: the ring never ran dry while the last burst was held",
            round);
      held_starved += starved_round;

      // Never starved from the cycle after the last RLAST until the frame is read
      uint64_t last = tb.rlast_at[0];
      CHECK(cycle_count == last, "round %d: last RLAST at %llu, not in the last step", round,
            (unsigned long long)last);
      CHECK(tb.last_starved & 1, "round %d: not starved in the cycle before the last RLAST", round);
      tb.step();
      int late = 0;
      uint64_t late_first = 0, late_end = 0;
      until = cycle_count + 40000;
      while ((!tb.frames_done() || cycle_count < last + 100) && cycle_count < until) {
        tb.step();
        if (tb.last_starved & 1) {
          if (late == 0) late_first = cycle_count - last;
          late_end = cycle_count - last;
          late++;
        }
      }
      CHECK(tb.frames_done(), "round %d: G0's frame never read", round);
      CHECK(late == 0, "round %d: %s plane starved in %d cycles after its frame was fully "
            "delivered, %llu to %llu cycles after the last RLAST", round,
            rot ? "rotated" : "linear", late, (unsigned long long)late_first,
            (unsigned long long)late_end);
      std::printf("memory: round %d, %s, %llu cycles starved with the last burst held, %d after "
                  "the last RLAST\n", round, rot ? "rotated" : "linear",
                  (unsigned long long)starved_round, late);
      late_flags += uint64_t(late);
      frames++;
      rounds[rot]++;
      tb.drain(20000);
    }
    std::printf("memory: %d linear and %d rotated frames, %llu starved cycles with the last burst "
                "held, %llu starved cycles after full delivery\n",
                rounds[0], rounds[1], (unsigned long long)held_starved,
                (unsigned long long)late_flags);
    CHECK(rounds[0] > 0 && rounds[1] > 0, "linear or rotated plane never run");
  } else if (test == "starve_one_stall") {
    run_starve_one_stall(tb, scale, frames);
  } else if (test == "rot_starve") {
    // After the prefill a memory stall leaves the pass waiting for a tile
    // that has not been published, which starves the plane
    tb.prm.latency_min = 20;
    tb.prm.latency_max = 100;
    for (int round = 0; round < 2 * scale && error_count == 0; round++) {
      LayerCfg c;
      c.owner = OUT0;
      c.vis = true;
      c.fmt = ARGB8888;
      c.rotation = round % 2 ? ROT_270 : ROT_90;
      c.crop_w = 24;
      c.crop_h = 256;
      c.pitch[0] = 16u;
      c.base[0] = 0x100000u;
      show_whole_rotated(c);
      c.ring[0] = Ring{0, 2, 8, 8, 4};
      tb.write_cfg(0, c);
      tb.apply_cfg();
      uint64_t events = tb.layer_starve_events[0];
      tb.start(0x1);
      uint64_t until = cycle_count + 40000;
      while (!tb.prefill_done[0] && cycle_count < until) tb.step();
      CHECK(tb.prefill_done[0], "round %d: prefill never ended", round);
      tb.prm.r_stall = 1.0;
      int quiet = 0, starved = 0;
      for (int i = 0; i < 600; i++) {
        tb.step();
        quiet = tb.last_pushed ? 0 : quiet + 1;
        if (quiet > 64 && tb.cons[0].level == 0 && (tb.last_starved & 1)) starved++;
        if (quiet == 64) {
          CHECK(tb.last_starved & 1, "round %d: pass waits with room, plane not starved", round);
        }
      }
      tb.prm.r_stall = 0.0;
      CHECK(starved > 0, "round %d: no starved cycle in the stall", round);
      tb.wait_frames(400000);
      frames++;
      CHECK(tb.layer_starve_events[0] > events, "round %d: no starvation event", round);
      tb.drain(20000);
    }
  } else if (test == "rot_random") {
    // Rotated and linear layers with faults, early frame ends and resets
    tb.prm.latency_min = rng.range(1, 20);
    tb.prm.latency_max = tb.prm.latency_min + rng.range(0, 300);
    tb.prm.arready = 0.5 + 0.5 * rng.range(0, 100) / 100.0;
    tb.prm.r_stall = rng.range(0, 30) / 100.0;
    tb.prm.pop = 0.3 + rng.range(0, 70) / 100.0;
    tb.prm.fifo_depth = 2 * rng.range(1, 6);
    tb.prm.resp_error = 0.004;
    tb.prm.early_last = 0.004;
    tb.prm.late_last = 0.004;
    tb.prm.stray = 0.002;
    tb.prm.stray_foreign = 0.001;
    tb.prm.lost_last = 0.002;
    for (int round = 0; round < 200 * scale && error_count == 0; round++) {
      for (int l = 0; l < NUM_LAYERS; l++) {
        if (rng.chance(0.6)) {
          tb.write_cfg(l, random_rot_layer(rng, l, l % 2, 12 * l, 12, l >= 2, 200, 0.2));
        } else {
          tb.write_cfg(l, random_layer(rng, l, l % 2, 12 * l, 12, l >= 2, 200, true));
        }
      }
      tb.apply_cfg();
      int n = rng.range(1, 3);
      for (int f = 0; f < n; f++) {
        tb.start(ALL);
        if (rng.chance(0.3)) {
          tb.idle(rng.range(1, 300));
        } else {
          tb.wait_frames(400000);
        }
        frames++;
      }
      if (rng.chance(0.2)) {
        tb.reset_now = true;
        tb.idle(rng.range(1, 4));
        tb.reset_now = false;
      }
    }
    tb.prm.resp_error = tb.prm.early_last = tb.prm.late_last = 0.0;
    tb.prm.stray = tb.prm.stray_foreign = tb.prm.lost_last = 0.0;
    tb.drain(40000);
    run_frames(2, 400000);
  } else if (test == "wb_owner") {
    // Layers lent to write-back, linear and rotated, walk on write-back's
    // start alone; the outputs' starts leave them idle
    tb.prm.latency_min = 2;
    tb.prm.latency_max = 80;
    tb.prm.pop = 0.5;
    tb.prm.arready = 0.7;
    tb.prm.r_stall = 0.2;
    uint64_t lent_frames = 0;
    uint64_t lent_words = 0;
    for (int round = 0; round < 10 * scale && error_count == 0; round++) {
      unsigned lent = 0;
      for (int l = 0; l < NUM_LAYERS; l++) {
        bool to_wb = l == round % NUM_LAYERS || rng.chance(0.3);
        int owner = to_wb ? WB : l % 2;
        if (to_wb) lent |= 1u << l;
        if (rng.chance(0.4)) {
          tb.write_cfg(l, random_rot_layer(rng, l, owner, 12 * l, 12, l >= 2, 200, 0.2));
        } else {
          tb.write_cfg(l, random_layer(rng, l, owner, 12 * l, 12, l >= 2, 200, true));
        }
      }
      tb.apply_cfg();

      // Start write-back's layers alone and count what they deliver
      uint64_t words_before[NUM_PLANES];
      for (int p = 0; p < NUM_PLANES; p++) words_before[p] = tb.cons[p].words;
      tb.start(lent);
      if (!tb.wait_frames(400000)) break;
      for (int p = 0; p < NUM_PLANES; p++) {
        if (!(lent >> PLANE_LAYER[p] & 1)) continue;
        uint64_t words = tb.cons[p].words - words_before[p];
        size_t due = tb.cons[p].active ? tb.cons[p].plan.beats.size() : 0;
        CHECK(words == due,
              "round %d: plane %d of a lent layer delivered %llu of %zu words", round, p,
              (unsigned long long)words, due);
        lent_words += words;
      }
      lent_frames++;

      // Then the outputs' layers, then every layer together
      if (lent != ALL) {
        tb.start(ALL & ~lent);
        if (!tb.wait_frames(400000)) break;
      }
      tb.start(ALL);
      if (!tb.wait_frames(400000)) break;
      frames += 3;
    }
    std::printf("memory: %llu frames of lent layers, %llu words\n",
                (unsigned long long)lent_frames, (unsigned long long)lent_words);
    CHECK(lent_words > 0, "no lent layer delivered a word");
  } else if (test == "random") {
    tb.prm.latency_min = rng.range(1, 20);
    tb.prm.latency_max = tb.prm.latency_min + rng.range(0, 300);
    tb.prm.arready = 0.5 + 0.5 * rng.range(0, 100) / 100.0;
    tb.prm.r_stall = rng.range(0, 30) / 100.0;
    tb.prm.pop = 0.3 + rng.range(0, 70) / 100.0;
    tb.prm.fifo_depth = 2 * rng.range(1, 6);
    tb.prm.resp_error = 0.004;
    tb.prm.early_last = 0.004;
    tb.prm.late_last = 0.004;
    tb.prm.stray = 0.002;
    tb.prm.stray_foreign = 0.001;
    tb.prm.lost_last = 0.002;
    for (int round = 0; round < 400 * scale && error_count == 0; round++) {
      setup_all(true, 200);
      int n = rng.range(1, 3);
      for (int f = 0; f < n; f++) {
        tb.start(ALL);
        // Frames often end early, as when an output falls behind
        if (rng.chance(0.3)) {
          tb.idle(rng.range(1, 300));
        } else {
          tb.wait_frames(400000);
        }
        frames++;
      }
      if (rng.chance(0.2)) {
        tb.reset_now = true;
        tb.idle(rng.range(1, 4));
        tb.reset_now = false;
      }
      if (round % 50 == 49) {
        std::printf("memory: round %d, %llu cycles, %llu hits\n", round + 1,
                    (unsigned long long)cycle_count, (unsigned long long)tb.hits_seen);
      }
    }
    tb.prm.resp_error = tb.prm.early_last = tb.prm.late_last = 0.0;
    tb.prm.stray = tb.prm.stray_foreign = tb.prm.lost_last = 0.0;
    tb.drain(40000);
    run_frames(2, 400000);
    CHECK(tb.urgent_first > 0 && tb.normal_first > 0, "first bursts of one QoS class only");
    CHECK(tb.urgent_cycles > 0 && tb.starved_pulses > 0, "never urgent or never starved");
  } else {
    std::printf("FAIL: unknown test %s\n", test.c_str());
    return 1;
  }

  tb.drain(100000);
  std::printf("memory: %llu cycles, %d frames, %llu bursts, %llu beats, %llu words pushed, "
              "%llu most in flight\n",
              (unsigned long long)cycle_count, frames, (unsigned long long)tb.ar_count,
              (unsigned long long)tb.r_beats, (unsigned long long)tb.pushed_words,
              (unsigned long long)tb.max_in_flight);
  std::printf("memory: %llu first bursts urgent, %llu normal, %llu urgent cycles, "
              "%llu starved pulses\n",
              (unsigned long long)tb.urgent_first, (unsigned long long)tb.normal_first,
              (unsigned long long)tb.urgent_cycles, (unsigned long long)tb.starved_pulses);
  std::printf("memory: %llu faults, %llu strays, %llu bus errors, %llu hits\n",
              (unsigned long long)tb.faults_sent, (unsigned long long)tb.strays_sent,
              (unsigned long long)tb.errors_seen, (unsigned long long)tb.hits_seen);
  top->final();
  tb_coverage::save(Verilated::threadContextp());
  delete top;
  if (error_count != 0) {
    std::printf("FAIL: %s, %d errors\n", test.c_str(), error_count);
    return 1;
  }
  std::printf("PASS: %s\n", test.c_str());
  return 0;
}
