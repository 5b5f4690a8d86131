// Corner cases of rotated layers

#include <algorithm>
#include <array>
#include <cinttypes>
#include <functional>
#include <string>
#include <vector>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"
#include "test_rotation_common.h"

using namespace tb;

namespace {

// Fill color of the layers of these tests
constexpr uint32_t kFillColor = MDP_COLOR(1000, 20, 600);

int64_t ceil_div(int64_t value, int64_t divisor) { return (value + divisor - 1) / divisor; }

int64_t floor16(int64_t value) { return value >= 0 ? value >> 16 : -((-value + 0xFFFF) >> 16); }

// Geometry of the rotated image
struct Image {
  bool quarter = false;
  int64_t n_c = 0;
  int64_t c = 0;  // C for 90 degrees, C' for 270
  int64_t vcrop_x = 0, vcrop_y = 0, vcrop_w = 0, vcrop_h = 0;
};

Image rotated_image(const LayerSetup& s) {
  Image r;
  r.quarter = s.rotation == int(MDP_ROT_90);
  r.n_c = s.field_fetch ? 2 * int64_t(s.crop_w) : s.crop_w;
  if (r.quarter) {
    int64_t y_b = int64_t(s.crop_y) + s.crop_h - 1;
    r.c = y_b | 1;
    r.vcrop_x = r.c - y_b;
    r.vcrop_y = s.crop_x % 2;
  } else {
    int64_t x_r = int64_t(s.crop_x) + r.n_c - 1;
    r.c = x_r | 1;
    r.vcrop_x = s.crop_y % 2;
    r.vcrop_y = r.c - x_r;
  }
  r.vcrop_w = s.crop_h;
  r.vcrop_h = s.crop_w;
  return r;
}

// Byte of element (x, y) of a tiled plane, whose pitch counts tiles
uint32_t tile_byte(uint32_t base, uint32_t pitch, int e, int64_t x, int64_t y) {
  int64_t rows = 64 / e;
  return uint32_t(base + (y / rows) * 128 * int64_t(pitch) + (x / 2) * 128 + (x % 2) * 64 + (y % rows) * e);
}

// Derived source rectangle of a layer on its rotated image
struct Derived {
  bool vis = false;
  int64_t src_x = 0, src_y = 0, src_w = 0, src_h = 0;
};

Derived derive_rotated(const LayerSetup& s, int hact, int vact) {
  Derived d;
  Image r = rotated_image(s);
  int64_t x0 = std::max<int64_t>(s.win_x, 0);
  int64_t x1 = std::min<int64_t>(int64_t(s.win_x) + s.win_w, hact);
  int64_t y0 = std::max<int64_t>(s.win_y, 0);
  int64_t y1 = std::min<int64_t>(int64_t(s.win_y) + s.win_h, vact);
  if (x0 >= x1 || y0 >= y1) return d;
  int64_t j0 = x0 - s.win_x, j1 = x1 - s.win_x - 1;
  int64_t i0 = y0 - s.win_y, i1 = y1 - s.win_y - 1;
  if (!s.scale_en) {
    d.vis = true;
    d.src_x = r.vcrop_x + j0;
    d.src_w = j1 - j0 + 1;
    d.src_y = r.vcrop_y + (s.field_fetch ? 2 * i0 : i0);
    d.src_h = i1 - i0 + 1;
    return d;
  }
  int64_t a = std::max<int64_t>(0, floor16(s.hphase + j0 * int64_t(s.hstep)) - 2);
  int64_t b = std::min<int64_t>(r.vcrop_w - 1, floor16(s.hphase + j1 * int64_t(s.hstep)) + 3);
  int64_t av = std::max<int64_t>(0, floor16(s.vphase + i0 * int64_t(s.vstep)) - 1);
  int64_t bv = std::min<int64_t>(r.vcrop_h - 1, floor16(s.vphase + i1 * int64_t(s.vstep)) + 2);
  if (a > b || av > bv) return d;
  d.vis = true;
  d.src_x = r.vcrop_x + a;
  d.src_w = b - a + 1;
  d.src_y = r.vcrop_y + av;
  d.src_h = bv - av + 1;
  return d;
}

// Tiles of a strip of each plane, for ring sizes
int64_t strip_tiles(const LayerSetup& s, int plane, int hact, int vact) {
  Derived d = derive_rotated(s, hact, vact);
  int e = element_bytes(s.fmt, plane);
  if (!d.vis || e == 0) return 1;
  Image r = rotated_image(s);
  int64_t k0 = d.src_x, k1 = d.src_x + d.src_w - 1;
  int64_t h = r.c, shift = int64_t(s.crop_y) - r.vcrop_x;
  if (plane == 1) {
    k0 = d.src_x / 2;
    k1 = std::min((d.src_x + d.src_w) / 2, (r.vcrop_x + r.vcrop_w - 1) / 2);
    h = (r.c - 1) / 2;
    shift = s.crop_y / 2;
  }
  auto row = [&](int64_t k) { return r.quarter ? h - k : k + shift; };
  int64_t rows = 64 / e;
  return std::abs(row(k1) / rows - row(k0) / rows) + 1;
}

// Rings from segment first, each of the given strips, thresholds by the driver rule
int set_rings(LayerSetup& s, const OutputSetup& out, int first, int strips = 3) {
  int segment = first;
  for (int plane = 0; plane < 2; ++plane) {
    if (element_bytes(s.fmt, plane) == 0) continue;
    int64_t strip_bytes = 128 * strip_tiles(s, plane, out.hact, out.vact);
    RingSetup& ring = s.ring[plane];
    ring.base = segment;
    ring.size = int(std::max<int64_t>(1, ceil_div(strips * strip_bytes, 2048)));
    ring.high = std::min(255, 4 * ring.size);
    ring.low = ring.high;
    ring.urgent = std::min<int>(ring.low, int(ceil_div(2 * strip_bytes, 512)));
    segment += ring.size;
  }
  return segment;
}

// Steps and phases that fit the rotated image to the window, centres lined up
void scale_rotated(LayerSetup& s) {
  s.scale_en = true;
  s.hstep = std::clamp<uint32_t>(uint32_t((int64_t(s.crop_h) * 65536 + s.win_w / 2) / s.win_w), 0x1000, 0x40000);
  s.vstep = std::clamp<uint32_t>(uint32_t((int64_t(s.crop_w) * 65536 + s.win_h / 2) / s.win_h), 0x1000, 0x40000);
  s.hphase = (int32_t(s.hstep) - 0x10000) / 2;
  s.vphase = (int32_t(s.vstep) - 0x10000) / 2;
}

std::string describe_rotated(const LayerSetup& s) {
  return strf("fmt %d rotation %d%s%s%s crop %d,%d %dx%d win %d,%d %dx%d step 0x%05x 0x%05x phase %d %d alpha %d ga %d "
              "rings %d+%d %d+%d",
              s.fmt, s.rotation, s.field_fetch ? " field fetch" : "", s.scale_en ? " scaled" : "",
              s.chroma_interp ? " linear" : "", s.crop_x, s.crop_y, s.crop_w, s.crop_h, s.win_x, s.win_y, s.win_w,
              s.win_h, s.hstep, s.vstep, s.hphase, s.vphase, s.alpha_mode, s.global_alpha, s.ring[0].base,
              s.ring[0].size, s.ring[1].base, s.ring[1].size);
}

// Every read burst of a rotated layer must be one whole tile of its plane's
// window. Windows of earlier programs stay accepted, since their bursts may
// still be issued until the commit point.
class TileWatch {
 public:
  void attach(Bench& bench) {
    auto inner = bench.axi.on_ar;
    bench.axi.on_ar = [this, inner](const ReadBurst& burst) {
      see(burst);
      return inner(burst);
    };
  }

  void watch(int layer, const LayerSetup& s) {
    Image r = rotated_image(s);
    uint32_t base[2] = {s.base0, s.base1};
    uint32_t pitch[2] = {s.pitch0, s.pitch1};
    int64_t x_min = s.crop_x, x_max = s.crop_x + r.n_c - 1;
    int64_t y_min = s.crop_y, y_max = int64_t(s.crop_y) + s.crop_h - 1;
    for (int plane = 0; plane < 2; ++plane) {
      int e = element_bytes(s.fmt, plane);
      if (e == 0) continue;
      int64_t shift = plane;
      int64_t rows = 64 / e;
      windows_[size_t(layer)].push_back({base[plane], pitch[plane], (x_min >> shift) / 2, (x_max >> shift) / 2,
                                         (y_min >> shift) / rows, (y_max >> shift) / rows});
    }
    tiled_[size_t(layer)] = true;
  }
  void forget(int layer) {
    windows_[size_t(layer)].clear();
    tiled_[size_t(layer)] = false;
  }

  uint64_t bursts(int layer) const { return bursts_[size_t(layer)]; }
  uint64_t outside() const { return outside_; }

 private:
  struct Window {
    uint32_t base, pitch;
    int64_t tx0, tx1, ty0, ty1;
  };

  void see(const ReadBurst& burst) {
    if (burst.id >= 4) return;
    size_t layer = burst.id;
    ++bursts_[layer];
    if (!tiled_[layer]) return;
    bool whole = burst.beats == 4 && burst.addr % 128 == 0;
    bool inside = false;
    for (const Window& w : windows_[layer]) {
      if (burst.addr < w.base || w.pitch == 0) continue;
      int64_t offset = int64_t(burst.addr) - w.base;
      int64_t ty = offset / (128 * int64_t(w.pitch));
      int64_t tx = (offset % (128 * int64_t(w.pitch))) / 128;
      if (tx >= w.tx0 && tx <= w.tx1 && ty >= w.ty0 && ty <= w.ty1) inside = true;
    }
    if (whole && inside) return;
    if (++outside_ <= 10)
      log().error("layer %zu: burst of %d beats at 0x%08x is not a whole tile of its window", layer, burst.beats,
                  burst.addr);
  }

  std::array<std::vector<Window>, 4> windows_;
  std::array<bool, 4> tiled_{};
  std::array<uint64_t, 4> bursts_{};
  uint64_t outside_ = 0;
};

// The rotated image of each rotated layer written out as a linear surface,
// shown by an unrotated copy of the layer in a model of its own: frames of
// the design must equal that model's too
class Reference {
 public:
  explicit Reference(Bench& bench)
      : bench_(bench), memory_([this](uint32_t addr) { return read(addr); }) {}

  void output(int out, const OutputSetup& s) {
    for (const auto& w : output_writes(out, s)) model_.apb_write(w.first, w.second);
  }
  void clut(int layer, const std::vector<uint32_t>& entries) {
    bench_.write_clut(layer, entries);
    for (size_t i = 0; i < entries.size(); ++i)
      model_.apb_write(MDP_CLUT(uint32_t(layer), uint32_t(i)), entries[i]);
  }
  void scaler(int index, const mdp::ScalerTable& table) {
    write_scaler(bench_, index, table);
    uint32_t scaler = uint32_t(index);
    for (uint32_t phase = 0; phase < uint32_t(mdp::kScalePhases); ++phase) {
      for (uint32_t tap = 0; tap < uint32_t(mdp::kScaleHTaps); ++tap)
        model_.apb_write(MDP_SCOEF_H(scaler, phase, tap), uint32_t(table.h[phase][tap]) & 0x3FFu);
      for (uint32_t tap = 0; tap < uint32_t(mdp::kScaleVTaps); ++tap)
        model_.apb_write(MDP_SCOEF_V(scaler, phase, tap), uint32_t(table.v[phase][tap]) & 0x3FFu);
    }
  }

  // The layer's program on the design, and its linear twin here
  void layer(int index, const LayerSetup& s) {
    bench_.program_layer(index, s);
    LayerSetup twin = s;
    if (s.owner != MDP_OWNER_NONE && (s.rotation == int(MDP_ROT_90) || s.rotation == int(MDP_ROT_270)))
      twin = linear_twin(s);
    for (const auto& w : layer_writes(index, twin)) model_.apb_write(w.first, w.second);
  }

  // Compare frames of port 0 from the next frame start on
  void commit(int owner) {
    model_.commit(owner);
    armed_ = false;
  }
  void arm() {
    armed_ = true;
    armed_cycle_ = bench_.cycle();
  }
  void disarm() { armed_ = false; }

  void frame(int port, const FrameExpect& expect, const mdp::Frame& frame) {
    if (!armed_ || port != 0 || expect.start_cycle < armed_cycle_ || !expect.hits.empty() || expect.all_underflow)
      return;
    mdp::Frame want = model_.compose(0, expect.parity, memory_);
    ++compared_;
    for (int y = 0; y < frame.height; ++y) {
      for (int x = 0; x < frame.width; ++x) {
        if (frame.at(x, y) == want.at(x, y)) continue;
        ++differing_;
        if (differing_ <= 5)
          log().error("frame %" PRIu64 " parity %d: pixel (%d, %d) is 0x%08x, the unrotated twin shows 0x%08x",
                      expect.serial, expect.parity, x, y, frame.at(x, y), want.at(x, y));
        return;
      }
    }
  }
  mdp::Frame compose(int out, int parity) const { return model_.compose(out, parity, memory_); }
  uint64_t compared() const { return compared_; }
  uint64_t differing() const { return differing_; }

 private:
  static constexpr uint32_t kArena = 0xC0000000u;

  uint8_t read(uint32_t addr) const {
    if (addr >= kArena && addr - kArena < arena_.size()) return arena_[addr - kArena];
    return bench_.axi.mem.read8(addr);
  }

  uint32_t take(size_t bytes) {
    size_t start = (arena_.size() + 4095) & ~size_t(4095);
    arena_.resize(start + bytes, 0);
    return kArena + uint32_t(start);
  }

  LayerSetup linear_twin(const LayerSetup& s) {
    Image r = rotated_image(s);
    LayerSetup twin = s;
    twin.rotation = 0;
    twin.crop_x = int(r.vcrop_x);
    twin.crop_y = int(r.vcrop_y);
    twin.crop_w = int(r.vcrop_w);
    twin.crop_h = int(r.vcrop_h);
    int64_t columns = r.vcrop_x + r.vcrop_w + 1;
    int64_t rows = r.vcrop_y + r.n_c + 1;

    // Luma or packed plane
    int e0 = element_bytes(s.fmt, 0);
    uint32_t pitch0 = uint32_t((columns * e0 + 31) / 32 * 32);
    uint32_t base0 = take(size_t(pitch0) * size_t(rows));
    for (int64_t y = 0; y < rows; ++y) {
      for (int64_t x = 0; x < columns; ++x) {
        int64_t sx = r.quarter ? y + s.crop_x - r.vcrop_y : r.c - y;
        int64_t sy = r.quarter ? r.c - x : x + s.crop_y - r.vcrop_x;
        uint32_t from = tile_byte(s.base0, s.pitch0, e0, sx, sy);
        for (int byte = 0; byte < e0; ++byte)
          arena_[base0 - kArena + size_t(y) * pitch0 + size_t(x * e0 + byte)] = bench_.axi.mem.read8(from + uint32_t(byte));
      }
    }
    twin.base0 = base0;
    twin.pitch0 = pitch0;

    // Chroma plane
    int e1 = element_bytes(s.fmt, 1);
    if (e1) {
      int64_t samples = (columns + 1) / 2;
      int64_t chroma_rows = (rows + 1) / 2;
      uint32_t pitch1 = uint32_t((samples * e1 + 31) / 32 * 32);
      uint32_t base1 = take(size_t(pitch1) * size_t(chroma_rows));
      for (int64_t q = 0; q < chroma_rows; ++q) {
        for (int64_t k = 0; k < samples; ++k) {
          int64_t column = r.quarter ? s.crop_x / 2 + q : (r.c - 1) / 2 - q;
          int64_t row = r.quarter ? (r.c - 1) / 2 - k : s.crop_y / 2 + k;
          uint32_t from = tile_byte(s.base1, s.pitch1, e1, column, row);
          for (int byte = 0; byte < e1; ++byte)
            arena_[base1 - kArena + size_t(q) * pitch1 + size_t(k * e1 + byte)] =
                bench_.axi.mem.read8(from + uint32_t(byte));
        }
      }
      twin.base1 = base1;
      twin.pitch1 = pitch1;
    }
    return twin;
  }

  Bench& bench_;
  mdp::Model model_;
  mdp::MemoryFunction memory_;
  std::vector<uint8_t> arena_;
  bool armed_ = false;
  uint64_t armed_cycle_ = 0;
  uint64_t compared_ = 0;
  uint64_t differing_ = 0;
};

// Output 0 with rotated layers, checked by the harness, the tile watch and
// the unrotated twins
struct Scene {
  Bench& bench;
  OutputSetup out;
  TileWatch tiles;
  Reference reference;

  Scene(Bench& b, const OutputSetup& o) : bench(b), out(o), reference(b) {
    tiles.attach(bench);
    bench.on_frame = [this](int port, const FrameExpect& expect, const mdp::Frame& frame) {
      reference.frame(port, expect, frame);
    };
    bench.program_output(0, out);
    reference.output(0, out);
  }
  ~Scene() { bench.on_frame = nullptr; }

  void layer(int index, const LayerSetup& s) {
    reference.layer(index, s);
    bool rotated = s.owner != MDP_OWNER_NONE && s.rotation != 0;
    if (rotated) {
      tiles.watch(index, s);
    } else {
      tiles.forget(index);
    }
  }

  // Commit output 0 and compare from the frame after the commit's; false
  // when the program does not run, which ends the test
  bool commit(bool first, int frames) {
    bool done = false;
    if (first) {
      done = bench.bring_up(MDP_GO_OUT(0), 400000);
    } else {
      bench.go(MDP_GO_OUT(0));
      done = bench.wait_go_done(0);
    }
    if (!done || !expect_committed(bench, 0, "the program was not committed")) return false;
    reference.commit(0);
    compare_model();
    if (!bench.run_frames(0, 1)) return false;
    reference.arm();
    return bench.run_frames(0, frames);
  }

  // The model's own frame against the unrotated twins, at the commit
  void compare_model() {
    const mdp::Model& model = bench.model();
    for (int parity = 0; parity < (out.interlaced ? 2 : 1); ++parity) {
      mdp::Frame want = reference.compose(0, parity);
      mdp::Frame got = model.compose(0, parity, bench.axi.mem);
      for (size_t i = 0; i < got.pixels.size(); ++i) {
        if (got.pixels[i] == want.pixels[i]) continue;
        log().error("the model's frame (parity %d) differs from the unrotated twins at (%zu, %zu): 0x%08x, not 0x%08x",
                    parity, i % size_t(got.width), i / size_t(got.width), got.pixels[i], want.pixels[i]);
        break;
      }
    }
  }

  int finish(const std::string& name, const char* what, bool underflow_target = true) {
    bench.on_frame = nullptr;
    log().info("%s: %" PRIu64 " frames equal to the unrotated twins, %" PRIu64 " differ; bursts G0 %" PRIu64
               " G1 %" PRIu64 " V0 %" PRIu64 " V1 %" PRIu64 ", %" PRIu64 " outside their tile windows",
               what, reference.compared() - reference.differing(), reference.differing(), tiles.bursts(0),
               tiles.bursts(1), tiles.bursts(2), tiles.bursts(3), tiles.outside());
    if (reference.compared() == 0) log().error("%s: no frame was compared with the unrotated twins", what);
    if (underflow_target) return finish_without_underflow(bench, name, what);
    bench.check_status();
    return bench.finish(name);
  }
};

int odd(Rng& rng, int low, int high) { return 2 * int(rng.range(low / 2, (high - 1) / 2)) + 1; }

}  // namespace

// Odd CROP_X and odd CROP_W, whose first and last strips are read by one pass,
// at 90 degrees on one layer and 270 on the other, then swapped
TOP_TEST(rot_odd_edges) {
  Bench bench(args.options());
  Rng& rng = bench.rng;
  Scene scene(bench, test_output(bench, 0, 320, 480, 24, 32, MDP_COLOR(400, 500, 600)));
  int rounds = int(args.get("rounds", 6));
  for (int round = 0; round < rounds; ++round) {
    int first = round % 2 == 0 ? int(MDP_ROT_90) : int(MDP_ROT_270);
    int second = first == int(MDP_ROT_90) ? int(MDP_ROT_270) : int(MDP_ROT_90);
    const int formats[2][2] = {{MDP_FMT_ARGB8888, MDP_FMT_RGB565}, {MDP_FMT_ARGB2101010, MDP_FMT_ARGB1555}};
    int g_fmt = formats[round / 2 % 2][0];
    int v_fmt = formats[round / 2 % 2][1];

    TiledSurface g_surface = tiled_surface(bench, g_fmt, 40, 160, Pattern::kNoise, int(rng.range(0, 1)));
    int crop_x = odd(rng, 1, 15);
    int crop_w = odd(rng, 3, 23);
    LayerSetup g0 = rotated_layer(MDP_OWNER_OUT0, g_surface, first, crop_x, int(rng.range(0, 20)), crop_w,
                                  int(rng.range(40, 140)), int(rng.range(0, 20)), 24 - crop_w, kFillColor);
    set_rings(g0, scene.out, 0);
    TiledSurface v_surface = tiled_surface(bench, v_fmt, 40, 200);
    crop_x = odd(rng, 1, 15);
    crop_w = odd(rng, 3, 23);
    LayerSetup v1 = rotated_layer(MDP_OWNER_OUT0, v_surface, second, crop_x, int(rng.range(0, 15)), crop_w,
                                  int(rng.range(100, 180)), 140, int(rng.range(0, 24 - crop_w)), kFillColor);
    v1.zorder = 1;
    v1.alpha_mode = MDP_ALPHA_COMBINED;
    v1.global_alpha = 0xC0;
    set_rings(v1, scene.out, 36);
    log().info("round %d G0: %s", round, describe_rotated(g0).c_str());
    log().info("round %d V1: %s", round, describe_rotated(v1).c_str());
    scene.layer(0, g0);
    scene.layer(3, v1);
    if (!scene.commit(round == 0, 2)) return scene.finish(args.name, "odd edges");
  }
  return scene.finish(args.name, "odd edges");
}

// Crops whose first and last rows lie inside their tiles, so that passes skip
// the head and tail of each strip, for elements of 4, 2 and 1 bytes
TOP_TEST(rot_tile_rows) {
  Bench bench(args.options());
  Rng& rng = bench.rng;
  Scene scene(bench, test_output(bench, 0, 320, 480, 10, 18, MDP_COLOR(100, 900, 300)));
  scene.reference.clut(1, random_clut(rng));
  const int formats[3] = {MDP_FMT_BGRA8888, MDP_FMT_ARGB4444, MDP_FMT_INDEX8};
  int round = 0;
  for (int fmt : formats) {
    int rows_per_tile = 64 / element_bytes(fmt, 0);
    for (int rotation : {int(MDP_ROT_90), int(MDP_ROT_270)}) {
      TiledSurface surface = tiled_surface(bench, fmt, 24, 3 * rows_per_tile + 300);
      int crop_y = rows_per_tile * int(rng.range(0, 2)) + int(rng.range(1, rows_per_tile - 1));
      int crop_h = rows_per_tile * int(rng.range(1, 3)) + int(rng.range(1, rows_per_tile - 2));
      if ((crop_y + crop_h) % rows_per_tile == 0) ++crop_h;
      crop_h = std::min(crop_h, 300);
      LayerSetup g1 = rotated_layer(MDP_OWNER_OUT0, surface, rotation, int(rng.range(0, 8)), crop_y,
                                    int(rng.range(2, 10)), crop_h, int(rng.range(0, 320 - crop_h)), 0, kFillColor);
      g1.alpha_mode = MDP_ALPHA_PIXEL;
      set_rings(g1, scene.out, 12);
      log().info("round %d G1: %s, rows %d to %d in tiles of %d", round, describe_rotated(g1).c_str(), crop_y,
                 crop_y + crop_h - 1, rows_per_tile);
      scene.layer(1, g1);
      if (!scene.commit(round == 0, 2)) return scene.finish(args.name, "tile rows");
      ++round;
    }
  }
  return scene.finish(args.name, "tile rows");
}

// NV12, NV21 or P010 with odd crop origins and widths in both directions,
// replicated chroma on V0 and linear on V1, unscaled and then scaled
TOP_TEST(rot_yuv_odd) {
  Bench bench(args.options());
  Rng& rng = bench.rng;
  int fmt = int(args.get("fmt", MDP_FMT_NV12));
  Scene scene(bench, test_output(bench, 0, 320, 480, 12, 20, MDP_COLOR(512, 512, 512)));
  scene.reference.scaler(MDP_SCALER_V0, scaler_lanczos());
  scene.reference.scaler(MDP_SCALER_V1, scaler_linear());
  int rounds = int(args.get("rounds", 8));
  for (int round = 0; round < rounds; ++round) {
    bool scaled = round >= rounds / 2;
    TiledSurface surface = tiled_surface(bench, fmt, 40, 200, Pattern::kNoise, int(rng.range(0, 1)));
    for (int layer = 2; layer < 4; ++layer) {
      int rotation = (round + layer) % 2 == 0 ? int(MDP_ROT_90) : int(MDP_ROT_270);
      int crop_x = odd(rng, 1, 15);
      int crop_y = odd(rng, 1, 31);
      int crop_w = odd(rng, 3, scaled ? 23 : 11);
      int crop_h = odd(rng, 9, 151);
      LayerSetup v = rotated_layer(MDP_OWNER_OUT0, surface, rotation, crop_x, crop_y, crop_w, crop_h, 0, 0, kFillColor);
      if (scaled) {
        v.scale_en = true;
        v.win_w = odd(rng, 41, 151);
        v.win_h = int(rng.range(3, 12));
        scale_rotated(v);
        v.hphase = int32_t(rng.range(-0x18000, 0x18000));
        v.vphase = int32_t(rng.range(-0x18000, 0x18000));
      }
      v.win_x = layer == 2 ? int(rng.range(-3, 7)) : 161 + int(rng.range(0, 8));
      v.win_y = int(rng.range(-1, 12 - std::min(v.win_h, 11)));
      v.zorder = layer - 2;
      v.chroma_interp = layer == 3;
      v.csc_en = true;
      v.csc = csc_bt709_limited(fmt == MDP_FMT_P010 ? 10 : 8);
      v.global_alpha = layer == 3 ? 0xC0 : 0xFF;
      set_rings(v, scene.out, layer == 2 ? 0 : 24, scaled ? 4 : 3);
      log().info("round %d V%d: %s", round, layer - 2, describe_rotated(v).c_str());
      scene.layer(layer, v);
    }
    if (!scene.commit(round == 0, 2)) return scene.finish(args.name, "rotated 4:2:0 with odd crops");
  }
  return scene.finish(args.name, "rotated 4:2:0 with odd crops");
}

// A rotated, scaled layer ending exactly at the right and bottom edges, in
// both directions, with the derived source rectangle checked
TOP_TEST(rot_scaled_edge) {
  Bench bench(args.options());
  Scene scene(bench, test_output(bench, 0, 320, 480, 16, 24, MDP_COLOR(300, 600, 900)));
  scene.reference.scaler(MDP_SCALER_V0, scaler_lanczos());
  scene.reference.scaler(MDP_SCALER_V1, scaler_lanczos());
  TiledSurface nv12 = tiled_surface(bench, MDP_FMT_NV12, 24, 140);
  TiledSurface argb = tiled_surface(bench, MDP_FMT_ARGB8888, 24, 160);
  int round = 0;
  for (int rotation : {int(MDP_ROT_90), int(MDP_ROT_270)}) {
    // V0 up 1.6x, V1 down 0.75x, both against the bottom-right corner
    LayerSetup v0 = rotated_layer(MDP_OWNER_OUT0, nv12, rotation, 3, 1, 9, 125, 0, 0, kFillColor);
    v0.scale_en = true;
    v0.win_w = 200;
    v0.win_h = 14;
    scale_rotated(v0);
    v0.win_x = scene.out.hact - v0.win_w;
    v0.win_y = scene.out.vact - v0.win_h;
    v0.chroma_interp = round == 0;
    set_rings(v0, scene.out, 0, 4);
    int other = rotation == int(MDP_ROT_90) ? int(MDP_ROT_270) : int(MDP_ROT_90);
    LayerSetup v1 = rotated_layer(MDP_OWNER_OUT0, argb, other, 1, 0, 12, 116, 0, 0, kFillColor);
    v1.scale_en = true;
    v1.win_w = 87;
    v1.win_h = 9;
    scale_rotated(v1);
    v1.win_x = scene.out.hact - v1.win_w;
    v1.win_y = scene.out.vact - v1.win_h;
    v1.zorder = 1;
    v1.alpha_mode = MDP_ALPHA_PIXEL;
    set_rings(v1, scene.out, 24, 4);
    log().info("round %d V0: %s", round, describe_rotated(v0).c_str());
    log().info("round %d V1: %s", round, describe_rotated(v1).c_str());
    scene.layer(2, v0);
    scene.layer(3, v1);
    if (!scene.commit(round == 0, 2)) return scene.finish(args.name, "rotated and scaled at the screen edge");

    for (int layer : {2, 3}) {
      const LayerSetup& s = layer == 2 ? v0 : v1;
      Derived want = derive_rotated(s, scene.out.hact, scene.out.vact);
      const mdp::LayerCfg& got = bench.model().active_layer(layer);
      log().info("V%d derived: src %" PRId64 ",%" PRId64 " %" PRId64 "x%" PRId64 ", the rotated image gives %" PRId64
                 ",%" PRId64 " %" PRId64 "x%" PRId64,
                 layer - 2, got.src_x, got.src_y, got.src_w, got.src_h, want.src_x, want.src_y, want.src_w, want.src_h);
      if (got.vis != want.vis || got.src_x != want.src_x || got.src_y != want.src_y || got.src_w != want.src_w ||
          got.src_h != want.src_h)
        log().error("V%d: the model's source rectangle differs from the rotated image's", layer - 2);
      if (got.vis_x1 != scene.out.hact || got.vis_y1 != scene.out.vact)
        log().error("V%d: the visible window ends at %" PRId64 ",%" PRId64 ", not at the screen's corner", layer - 2,
                    got.vis_x1, got.vis_y1);
    }
    ++round;
  }
  return scene.finish(args.name, "rotated and scaled at the screen edge");
}

// A rotated layer across each screen edge, then wholly off screen, where it
// must not fetch
TOP_TEST(rot_clipped) {
  Bench bench(args.options());
  Scene scene(bench, test_output(bench, 0, 256, 400, 12, 20, MDP_COLOR(700, 200, 400)));
  TiledSurface argb = tiled_surface(bench, MDP_FMT_ABGR8888, 20, 200);
  TiledSurface rgb565 = tiled_surface(bench, MDP_FMT_RGB565, 20, 200);
  struct Place {
    int x, y;
    const char* name;
  };
  const int w = 150;
  const int h = 9;
  const Place places[] = {{-97, 1, "across the left edge"}, {180, 2, "across the right edge"},
                          {40, -5, "across the top edge"},  {60, 8, "across the bottom edge"},
                          {-140, -8, "one row at the top left"}, {256, 0, "wholly right"},
                          {10, -9, "wholly above"}};
  int round = 0;
  for (const Place& place : places) {
    int rotation = round % 2 == 0 ? int(MDP_ROT_90) : int(MDP_ROT_270);
    LayerSetup g0 = rotated_layer(MDP_OWNER_OUT0, argb, rotation, 3, 5, h, w, place.x, place.y, kFillColor);
    g0.alpha_mode = MDP_ALPHA_COMBINED;
    g0.global_alpha = 0xE0;
    LayerSetup g1 = rotated_layer(MDP_OWNER_OUT0, rgb565, rotation ^ 2, 2, 7, 7, 100, 200 - place.x / 2, 3, kFillColor);
    g1.zorder = 1;
    set_rings(g0, scene.out, 0);
    set_rings(g1, scene.out, 12);
    log().info("G0 %s: %s", place.name, describe_rotated(g0).c_str());
    scene.layer(0, g0);
    scene.layer(1, g1);
    bool visible = derive_rotated(g0, scene.out.hact, scene.out.vact).vis;
    bool done = false;
    if (round == 0) {
      done = bench.bring_up(MDP_GO_OUT(0), 400000);
    } else {
      bench.go(MDP_GO_OUT(0));
      done = bench.wait_go_done(0);
    }
    if (!done || !expect_committed(bench, 0, strf("G0 %s: not committed", place.name)))
      return scene.finish(args.name, "rotated and clipped");
    scene.reference.commit(0);
    scene.compare_model();
    bench.run_frames(0, 1);
    scene.reference.arm();
    uint64_t before = scene.tiles.bursts(0);
    bench.run_frames(0, 2);
    uint64_t fetched = scene.tiles.bursts(0) - before;
    log().info("G0 %s: %" PRIu64 " bursts in two frames", place.name, fetched);
    if (!visible && fetched != 0) log().error("G0 %s: not visible, yet %" PRIu64 " bursts", place.name, fetched);
    if (visible && fetched == 0) log().error("G0 %s: visible, yet no burst", place.name);
    ++round;
  }
  return scene.finish(args.name, "rotated and clipped");
}

// INDEX8 rotated through its CLUT on both graphics layers, with a new CLUT at
// every other commit
TOP_TEST(rot_index8) {
  Bench bench(args.options());
  Rng& rng = bench.rng;
  Scene scene(bench, test_output(bench, 0, 320, 480, 12, 20, MDP_COLOR(30, 60, 90)));
  int rounds = int(args.get("rounds", 4));
  for (int round = 0; round < rounds; ++round) {
    if (round % 2 == 0) {
      scene.reference.clut(0, random_clut(rng));
      scene.reference.clut(1, random_clut(rng));
    }
    TiledSurface surface = tiled_surface(bench, MDP_FMT_INDEX8, 32, 300);
    for (int layer = 0; layer < 2; ++layer) {
      int rotation = (round + layer) % 2 == 0 ? int(MDP_ROT_90) : int(MDP_ROT_270);
      int crop_h = int(rng.range(60, 150));
      LayerSetup g = rotated_layer(MDP_OWNER_OUT0, surface, rotation, int(rng.range(0, 13)), int(rng.range(0, 120)),
                                   int(rng.range(3, 12)), crop_h, layer * 160 + int(rng.range(0, 160 - crop_h / 2)),
                                   int(rng.range(0, 2)), kFillColor);
      g.zorder = layer;
      g.global_alpha = layer ? 0x90 : 0xFF;
      set_rings(g, scene.out, layer * 12);
      log().info("round %d G%d: %s", round, layer, describe_rotated(g).c_str());
      scene.layer(layer, g);
    }
    if (!scene.commit(round == 0, 2)) return scene.finish(args.name, "INDEX8 rotated");
  }
  return scene.finish(args.name, "INDEX8 rotated");
}

// FIELD_FETCH of rotated layers on an interlaced output with odd crop
// origins: one field has no line in the first strip, and with an odd right
// edge the other has none in the last
TOP_TEST(rot_field_fetch) {
  Bench bench(args.options());
  const BenchOptions& opt = bench.opt;
  OutputSetup out = timing_small(256, 400, 6, 12, 4, opt.core_period_ps, opt.port_period_ps[0]);
  int lead = min_lead_lines(out.htotal, opt.core_period_ps, opt.port_period_ps[0]);
  out.interlaced = true;
  out.vtotal0 = out.vact + lead + 1;
  out.vtotal0 += 1 - out.vtotal0 % 2;
  out.vtotal1 = out.vtotal0 + 1;
  out.vsync_start = out.vact + 1;
  out.vsync_end = out.vact + 3;
  out.commit_line = out.vtotal0 + out.vtotal1 - lead;
  out.bg_color = MDP_COLOR(200, 700, 100);
  out.underflow_color = MDP_COLOR(1023, 0, 1023);
  Scene scene(bench, out);
  log().info("output: %s", describe(out).c_str());

  TiledSurface argb = tiled_surface(bench, MDP_FMT_ARGB8888, 32, 160);
  TiledSurface rgb565 = tiled_surface(bench, MDP_FMT_RGB565, 32, 160);
  struct Shape {
    int crop_x, crop_w;
    const char* what;
  };
  const Shape shapes[] = {{3, 6, "odd origin, even right edge"}, {5, 5, "odd origin"}, {4, 6, "even origin"}};
  int round = 0;
  for (const Shape& shape : shapes) {
    for (int rotation : {int(MDP_ROT_90), int(MDP_ROT_270)}) {
      LayerSetup g0 = rotated_layer(MDP_OWNER_OUT0, argb, rotation, shape.crop_x, 3, shape.crop_w, 117, 10, 0, kFillColor);
      g0.field_fetch = true;
      g0.alpha_mode = MDP_ALPHA_COMBINED;
      g0.global_alpha = 0xC0;
      set_rings(g0, out, 0);
      int other = rotation == int(MDP_ROT_90) ? int(MDP_ROT_270) : int(MDP_ROT_90);
      LayerSetup v1 = rotated_layer(MDP_OWNER_OUT0, rgb565, other, shape.crop_x + 2, 1, 5, 93, 140, 1, kFillColor);
      v1.field_fetch = true;
      v1.zorder = 1;
      set_rings(v1, out, 24);
      log().info("round %d %s G0: %s", round, shape.what, describe_rotated(g0).c_str());
      log().info("round %d %s V1: %s", round, shape.what, describe_rotated(v1).c_str());
      scene.layer(0, g0);
      scene.layer(3, v1);
      if (!scene.commit(round == 0, int(args.get("fields", 4)))) return scene.finish(args.name, "rotated by field");
      ++round;
    }
  }
  return scene.finish(args.name, "rotated by field");
}

// Read errors on the last beat of a tile of rotated layers, luma and chroma:
// the hit layer shows its fill color to the end of the frame, and the next
// frame is whole
TOP_TEST(rot_last_beat) {
  Bench bench(args.options());
  const BenchOptions& opt = bench.opt;
  Rng& rng = bench.rng;
  bench.axi.cfg.latency_min_ns = 100.0;
  bench.axi.cfg.latency_max_ns = 600.0;
  OutputSetup out = test_output(bench, 0, 320, 480, 10, 18, MDP_COLOR(200, 400, 600));
  TileWatch tiles;
  tiles.attach(bench);

  // Rings of about two strips keep reads going through the active lines
  TiledSurface argb = tiled_surface(bench, MDP_FMT_ARGB8888, 24, 300);
  LayerSetup g0 = rotated_layer(MDP_OWNER_OUT0, argb, MDP_ROT_90, 1, 3, 10, 290, 0, 0, kFillColor);
  g0.fill_color = MDP_COLOR(0, 0, 1023);
  set_rings(g0, out, 0, 2);
  TiledSurface nv12 = tiled_surface(bench, MDP_FMT_NV12, 24, 300);
  LayerSetup v0 = rotated_layer(MDP_OWNER_OUT0, nv12, MDP_ROT_270, 3, 1, 9, 251, 30, 0, kFillColor);
  v0.zorder = 1;
  v0.chroma_interp = true;
  v0.global_alpha = 0xB0;
  v0.fill_color = MDP_COLOR(1023, 1, 1022);
  set_rings(v0, out, 24, 2);
  log().info("G0: %s", describe_rotated(g0).c_str());
  log().info("V0: %s", describe_rotated(v0).c_str());
  tiles.watch(0, g0);
  tiles.watch(2, v0);
  bring_up_both(bench, out, test_output(bench, 1, 160, 240, 6, 12, MDP_COLOR(600, 400, 200)), {{0, g0}, {2, v0}});
  if (!bench.run_frames(0, 1)) return bench.finish(args.name);

  // A certain hit leaves the window's last pixel filled
  int filled_checked = 0;
  bench.on_frame = [&](int port, const FrameExpect& expect, const mdp::Frame& frame) {
    if (port != 0 || expect.models.empty()) return;
    for (const HitRecord& hit : expect.hits) {
      if (!hit.certain) continue;
      const mdp::Model& model = expect.models.front().second;
      const mdp::LayerCfg& cfg = model.active_layer(hit.layer);
      if (!cfg.vis) continue;
      mdp::Hits hits;
      hits.from[size_t(hit.layer)] = cfg.vis_w() * cfg.vis_h() - 1;
      mdp::Frame want = model.compose(0, expect.parity, bench.axi.mem, hits);
      bench.check_table_use(model);
      int x = int(cfg.vis_x1 - 1);
      int y = int(cfg.vis_y1 - 1);
      ++filled_checked;
      if (frame.at(x, y) != want.at(x, y))
        log().error("frame %" PRIu64 ": layer %d was hit (%s) but its last pixel (%d, %d) is 0x%08x, filled 0x%08x",
                    expect.serial, hit.layer, hit.why.c_str(), x, y, frame.at(x, y), want.at(x, y));
    }
  };

  const Fault kinds[] = {Fault::kSlverr, Fault::kDecerr, Fault::kLateLast};
  int rounds = int(args.get("rounds", 12));
  uint64_t frame_cycles = uint64_t(out.vtotal0) * uint64_t(out.htotal / 2) * opt.port_period_ps[0] / opt.core_period_ps;
  for (int round = 0; round < rounds; ++round) {
    int layer = round % 3 == 0 ? 0 : 2;
    int plane = layer == 0 ? 0 : round % 3 - 1;
    FaultPlan plan;
    plan.kind = kinds[size_t(rng.range(0, 2))];
    plan.beat = 3;
    plan.extra = int(rng.range(1, 2));
    bench.run_to_line(0, out.commit_line + 1);
    uint64_t after = bench.cycle() + uint64_t(rng.range(int64_t(frame_cycles / 8), int64_t(frame_cycles / 2)));
    log().info("round %d: %s on the last beat of a %s tile of %s after cycle %" PRIu64, round, fault_name(plan.kind),
               plane ? "chroma" : "luma", layer ? "V0" : "G0", after);
    bench.inject_fault(layer, plan, after, plane);
    bench.run_frames(0, 3);
  }
  bench.on_frame = nullptr;
  bench.run_frames(0, 2);
  log().info("last beats: %" PRIu64 " faults injected, %d hit frames had their last window pixel checked, %" PRIu64
             " bursts outside their tile windows",
             bench.faults_injected(), filled_checked, tiles.outside());
  if (bench.faults_injected() < uint64_t(rounds / 2))
    log().error("only %" PRIu64 " of %d faults were injected", bench.faults_injected(), rounds);
  if (filled_checked == 0) log().error("no hit frame was checked");
  bench.check_status();
  return bench.finish(args.name);
}

// A commit that turns rotation on and moves the rings while the layer's old
// bursts are still in flight, and the commit that turns it off again
TOP_TEST(rot_commit_in_flight) {
  BenchOptions opt = args.options();
  opt.allow_underflow = {{true, false}};
  opt.strict_fetch = false;
  Bench bench(opt);
  OutputSetup out = test_output(bench, 0, 320, 480, 12, 20, MDP_COLOR(500, 100, 800));
  TileWatch tiles;
  tiles.attach(bench);

  // Linear G0 and V0 first, reading through the frame from rings of one segment
  LayerSetup g0_linear = noise_graphics_layer(bench, MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 320, 12, ring_of(0, 1));
  VideoSurface nv12_linear = video_surface(bench, MDP_FMT_NV12, 300, 12, Pattern::kNoise);
  LayerSetup v0_linear = video_layer(MDP_OWNER_OUT0, nv12_linear, 1, 0, 299, 12, 10, 0, 299, 12, ring_of(4, 1),
                                     ring_of(6, 1));
  v0_linear.zorder = 1;
  v0_linear.global_alpha = 0xA0;

  // Rotated programs in other rings
  TiledSurface argb = tiled_surface(bench, MDP_FMT_ARGB8888, 24, 320);
  LayerSetup g0_rotated = rotated_layer(MDP_OWNER_OUT0, argb, MDP_ROT_270, 1, 2, 11, 310, 5, 0, kFillColor);
  set_rings(g0_rotated, out, 20);
  TiledSurface nv12 = tiled_surface(bench, MDP_FMT_NV12, 24, 300);
  LayerSetup v0_rotated = rotated_layer(MDP_OWNER_OUT0, nv12, MDP_ROT_90, 3, 1, 11, 281, 20, 1, kFillColor);
  v0_rotated.zorder = 1;
  v0_rotated.global_alpha = 0xA0;
  set_rings(v0_rotated, out, 32);
  bring_up_both(bench, out, test_output(bench, 1, 160, 240, 6, 12, MDP_COLOR(10, 20, 30)),
                {{0, g0_linear}, {2, v0_linear}});
  if (!bench.run_frames(0, 1)) return bench.finish(args.name);

  auto switch_at_commit_line = [&](const LayerSetup& g0, const LayerSetup& v0, const char* what) {
    // Slow the layers down by more than the lines from their last fetch to
    // the commit line, so that the commit meets their bursts in flight
    bench.axi.cfg.extra_latency_ns[0] = 12000;
    bench.axi.cfg.extra_latency_ns[2] = 12000;
    bench.run_frames(0, 1);
    bench.run_to_line(0, 1);
    bench.program_layer(0, g0);
    bench.program_layer(2, v0);
    tiles.forget(0);
    tiles.forget(2);
    bench.go(MDP_GO_OUT(0));
    bench.flush();
    int in_flight = -1;
    bench.on_event = [&](int port, bool commit_line, int) {
      if (port == 0 && commit_line && in_flight < 0)
        in_flight = int(bench.axi.id_in_flight(0)) + int(bench.axi.id_in_flight(2));
    };
    bench.wait_go_done(0);
    bench.on_event = nullptr;
    bench.axi.cfg.extra_latency_ns[0] = 0;
    bench.axi.cfg.extra_latency_ns[2] = 0;
    expect_committed(bench, 0, strf("%s: not committed", what));

    // Watch the tiles from the commit on, since the old program fetched until then
    if (g0.rotation) {
      tiles.watch(0, g0);
      tiles.watch(2, v0);
    }
    log().info("%s: %d of G0 and V0 had bursts in flight at the commit line", what, in_flight);
    if (in_flight <= 0) log().error("%s: no burst of G0 or V0 in flight at the commit", what);

    // The memory is back to normal; the frames after the commit's are whole
    bench.run_frames(0, 1);
    uint64_t underflow = bench.underflow_pixels(0);
    uint64_t bad = bench.frames_bad(0);
    bench.run_frames(0, 3);
    uint64_t shown = bench.underflow_pixels(0) - underflow;
    log().info("%s: %" PRIu64 " underflow pixels in the 3 frames after", what, shown);
    if (shown != 0) log().error("%s: %" PRIu64 " underflow pixels after the commit", what, shown);
    if (bench.frames_bad(0) != bad) log().error("%s: frames after the commit differ from the model", what);
  };

  for (int round = 0; round < int(args.get("rounds", 2)); ++round) {
    switch_at_commit_line(g0_rotated, v0_rotated, "rotation on, rings moved");
    switch_at_commit_line(g0_linear, v0_linear, "rotation off, rings back");
  }
  log().info("commits in flight: %" PRIu64 " bursts outside their tile windows", tiles.outside());
  bench.check_status();
  return bench.finish(args.name);
}

// A memory stall that leaves a strip half read at the frame start: the frame
// in the stall may underflow, the ones after it are whole
TOP_TEST(rot_stall_mid_strip) {
  BenchOptions opt = args.options();
  opt.allow_underflow = {{true, false}};
  opt.strict_fetch = false;
  Bench bench(opt);
  Rng& rng = bench.rng;
  OutputSetup out = test_output(bench, 0, 320, 480, 12, 20, MDP_COLOR(250, 250, 750));
  TileWatch tiles;
  tiles.attach(bench);

  // Strips of 19 tiles reach the frame's last line
  TiledSurface argb = tiled_surface(bench, MDP_FMT_ARGB8888, 40, 310);
  LayerSetup g0 = rotated_layer(MDP_OWNER_OUT0, argb, MDP_ROT_90, 1, 1, 24, 300, 10, -12, kFillColor);
  set_rings(g0, out, 0, 2);
  TiledSurface nv12 = tiled_surface(bench, MDP_FMT_NV12, 40, 310);
  LayerSetup v1 = rotated_layer(MDP_OWNER_OUT0, nv12, MDP_ROT_270, 3, 0, 13, 301, 15, 0, kFillColor);
  v1.zorder = 1;
  v1.global_alpha = 0x80;
  set_rings(v1, out, 24, 2);
  log().info("G0: %s", describe_rotated(g0).c_str());
  log().info("V1: %s", describe_rotated(v1).c_str());
  tiles.watch(0, g0);
  tiles.watch(3, v1);
  bring_up_both(bench, out, test_output(bench, 1, 160, 240, 6, 12, MDP_COLOR(10, 20, 30)), {{0, g0}, {3, v1}});
  if (!bench.run_frames(0, 1)) return bench.finish(args.name);

  int mid_strip = 0;
  int rounds = int(args.get("rounds", 6));
  uint64_t line_ps = uint64_t(out.htotal / 2) * opt.port_period_ps[0];
  for (int round = 0; round < rounds; ++round) {
    // Stall a strip's returns from a burst late in the frame to just past
    // the next frame start, which leaves most of the lead for the new frame
    int line = int(rng.range(3, 6));
    bench.run_to_line(0, line);
    uint64_t issued = tiles.bursts(0) + tiles.bursts(3);
    bench.run_until([&] { return tiles.bursts(0) + tiles.bursts(3) > issued; }, 20000, "a burst of G0 or V1");
    bench.run_cycles(uint64_t(rng.range(60, 200)));
    uint64_t stall_ps = line_ps * uint64_t(out.commit_line - line) + uint64_t(rng.range(200, 1500)) * 1000;
    bench.axi.stall(bench.now_ps(), stall_ps);
    bool seen = false;
    bench.on_event = [&](int port, bool commit_line, int) {
      if (port != 0 || !commit_line || seen) return;
      seen = true;
      if (bench.axi.id_in_flight(0) || bench.axi.id_in_flight(3)) ++mid_strip;
      log().info("round %d: at the commit line G0 %s and V1 %s bursts in flight", round,
                 bench.axi.id_in_flight(0) ? "has" : "has no", bench.axi.id_in_flight(3) ? "has" : "has no");
    };
    log().info("round %d: stall of %.1f us from frame line %d", round, double(stall_ps) / 1e6, line);
    bench.run_frames(0, 2);
    bench.on_event = nullptr;

    // The frame after the stall's frame is whole
    uint64_t underflow = bench.underflow_pixels(0);
    uint64_t bad = bench.frames_bad(0);
    bench.run_frames(0, 2);
    uint64_t shown = bench.underflow_pixels(0) - underflow;
    if (shown != 0) log().error("round %d: %" PRIu64 " underflow pixels in the frames after the stall", round, shown);
    if (bench.frames_bad(0) != bad) log().error("round %d: frames after the stall differ from the model", round);
  }
  log().info("stalls: %d of %d frame starts met bursts of a strip in flight, %" PRIu64
             " bursts outside their tile windows",
             mid_strip, rounds, tiles.outside());
  if (mid_strip == 0) log().error("no frame start met a strip in flight");
  bench.check_status();
  return bench.finish(args.name);
}

// Rotated programs in banks that the commit does not show: a rotated layer
// with no owner, one of the other output, and a rotated layer released
TOP_TEST(rot_unshown) {
  Bench bench(args.options());
  OutputSetup out0 = test_output(bench, 0, 320, 480, 12, 20, MDP_COLOR(300, 300, 300));
  OutputSetup out1 = test_output(bench, 1, 160, 240, 6, 12, MDP_COLOR(600, 200, 100), MDP_COLOR(0, 1023, 0));
  LayerSetup g0 = noise_graphics_layer(bench, MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 200, 12, ring_of(0, 4));
  TiledSurface nv12 = tiled_surface(bench, MDP_FMT_NV12, 24, 200);
  TiledSurface argb = tiled_surface(bench, MDP_FMT_ARGB8888, 24, 200);
  LayerSetup v0 = rotated_layer(MDP_OWNER_NONE, nv12, MDP_ROT_90, 1, 3, 9, 151, 20, 1, kFillColor);
  v0.zorder = 2;
  set_rings(v0, out0, 24);
  LayerSetup v1 = rotated_layer(MDP_OWNER_OUT1, argb, MDP_ROT_270, 2, 1, 5, 131, 10, 0, kFillColor);
  v1.zorder = 1;
  set_rings(v1, out1, 36);
  bring_up_both(bench, out0, out1, {{0, g0}, {2, v0}, {3, v1}});
  if (!bench.run_frames(0, 1)) return bench.finish(args.name);

  struct Step {
    const char* what;
    int layer;
    int owner;
    uint32_t go;
  };
  const Step steps[] = {{"V0 rotated with no owner, output 0 commits", 2, MDP_OWNER_NONE, MDP_GO_OUT(0)},
                        {"V1 rotated on output 1, output 0 commits", 3, MDP_OWNER_OUT1, MDP_GO_OUT(0)},
                        {"V0 rotated on output 0", 2, MDP_OWNER_OUT0, MDP_GO_OUT(0)},
                        {"V0 released by output 0", 2, MDP_OWNER_NONE, MDP_GO_OUT(0)},
                        {"V1 released by output 1", 3, MDP_OWNER_NONE, MDP_GO_OUT(1)},
                        {"V1 rotated with no owner, output 1 commits", 3, MDP_OWNER_NONE, MDP_GO_OUT(1)}};
  for (const Step& step : steps) {
    LayerSetup s = step.layer == 2 ? v0 : v1;
    s.owner = step.owner;
    bench.program_layer(step.layer, s);
    bench.write(MDP_OUT_BG_COLOR(step.go == MDP_GO_OUT(0) ? 0 : 1), MDP_COLOR(bench.rng.range(0, 1023), 500, 500));
    log().info("%s", step.what);
    bench.commit_each(step.go);
    int port = step.go == MDP_GO_OUT(0) ? 0 : 1;
    if (!expect_committed(bench, port, strf("%s: not committed", step.what))) break;
    if (!bench.run_frames(port, 2)) break;
  }

  // Reject output 0 with rotated V0 pending or shown, then GO output 1, which
  // shows a linear V1, at once
  VideoSurface uyvy = video_surface(bench, MDP_FMT_UYVY, 100, 6, Pattern::kNoise);
  LayerSetup linear = video_layer(MDP_OWNER_OUT1, uyvy, 0, 0, 100, 6, 30, 0, 100, 6, ring_of(36, 4));
  linear.zorder = 1;
  bench.program_layer(3, linear);
  bench.commit_each(MDP_GO_OUT(1));
  bench.run_frames(1, 1);
  for (int round = 0; round < 4; ++round) {
    LayerSetup shown = v0;
    shown.owner = MDP_OWNER_OUT0;
    if (round >= 2) shown.win_x = -140;
    bench.program_layer(2, shown);
    if (round % 2 == 1) {
      bench.go(MDP_GO_OUT(0));
      bench.wait_go_done(0);
      bench.run_frames(0, 1);
    }
    LayerSetup bad = g0;
    bad.base0 += 8;
    bench.program_layer(0, bad);
    bench.go(MDP_GO_OUT(0));
    bench.wait_go_done(0);
    log().info("round %d: G0 off the 32-byte grid %s, GO of output 1 follows", round,
               bench.last_outcome(0) == mdp::Model::Outcome::kRejected ? "rejected" : "taken");
    bench.write(MDP_OUT_BG_COLOR(1), MDP_COLOR(100 * round, 700, 100));
    bench.go(MDP_GO_OUT(1));
    bench.wait_go_done(1);
    expect_committed(bench, 1, strf("round %d: output 1 not committed", round));
    bench.program_layer(0, g0);
    bench.program_layer(2, v0);
    bench.run_frames(1, 2);
  }

  bench.check_status();
  return bench.finish(args.name);
}

// A layer moved between the outputs beside a rotated layer: GO of output 0
// comes first, so each move back is rejected once, until output 1 releases it
TOP_TEST(rot_move_beside) {
  Bench bench(args.options());
  OutputSetup out0 = test_output(bench, 0, 320, 480, 12, 20, MDP_COLOR(300, 300, 300));
  OutputSetup out1 = test_output(bench, 1, 160, 240, 6, 12, MDP_COLOR(600, 200, 100), MDP_COLOR(0, 1023, 0));
  LayerSetup g0 = noise_graphics_layer(bench, MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 200, 12, ring_of(0, 4));
  TiledSurface argb = tiled_surface(bench, MDP_FMT_ARGB8888, 24, 200);
  LayerSetup g1 = rotated_layer(MDP_OWNER_OUT0, argb, MDP_ROT_90, 1, 2, 7, 120, 150, 2, kFillColor);
  g1.zorder = 3;
  set_rings(g1, out0, 12);
  VideoSurface uyvy = video_surface(bench, MDP_FMT_UYVY, 100, 6, Pattern::kNoise);
  LayerSetup v1 = video_layer(MDP_OWNER_OUT1, uyvy, 0, 0, 100, 6, 30, 0, 100, 6, ring_of(36, 4));
  v1.zorder = 1;
  bring_up_both(bench, out0, out1, {{0, g0}, {1, g1}, {3, v1}});
  if (!bench.run_frames(0, 1)) return bench.finish(args.name);

  for (int round = 0; round < int(args.get("rounds", 4)); ++round) {
    LayerSetup moved = g0;
    moved.owner = round % 2 == 0 ? MDP_OWNER_OUT1 : MDP_OWNER_OUT0;
    bench.program_layer(0, moved);
    bench.commit_each(MDP_GO_OUT(0) | MDP_GO_OUT(1));
    uint32_t rejected = 0;
    for (int owner = 0; owner < 2; ++owner) {
      if (bench.last_outcome(owner) == mdp::Model::Outcome::kRejected) rejected |= 1u << owner;
    }
    log().info("round %d: G0 to output %d, GO rejected for mask 0x%x", round, moved.owner, rejected);
    if (rejected) bench.commit_each(rejected);
    if (!expect_committed(bench, moved.owner, strf("round %d: G0 not taken by output %d", round, moved.owner))) break;
    if (!bench.run_frames(0, 2)) break;
  }
  bench.check_status();
  return bench.finish(args.name);
}
