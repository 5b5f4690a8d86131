// Blender unit testbench

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_blend_top.h"
#include "blend_model.h"
#include "../../tb/coverage/tb_coverage.h"
#include "verilated.h"

using blend_model::Frame;
using blend_model::Layer;
using blend_model::Pixel;

namespace {

struct Beat {
  Pixel pix[2];
  unsigned pv = 0;
  bool premult = false, sol = false, eol = false, eof = false;
};

// What a test varies
struct Knobs {
  int alpha_mode = -1;  // -1 random
  int premult = -1;     // -1 random per layer
  bool beat_premult = false;  // premultiplied flag changes from beat to beat
  bool undefined_mode = false;  // alpha mode 3 among the random modes
  int src_key = 0;      // 0 off, 1 on, -1 random
  int dst_key = 0;
  bool palette = false;       // colors from a few values, so that keys hit
  int layers_max = 4;         // layers owned by the output under test
  bool other_owners = false;  // some layers belong elsewhere or are invisible
  bool edge_windows = false;  // windows from a list of odd and even edges
  int hact_min = 2, hact_max = 48;
  double p_odd_hact = 0.0;    // odd HACT of a disabled output, with a layer at its right edge
  int vact_min = 1, vact_max = 10;
  double p_valid = 1.0, p_ready = 1.0;
  bool restart = false;       // frame starts in the middle of frames
  bool reset = false;         // core resets in the middle of frames
  bool full_rate = false;     // one beat per cycle once the output starts
  int frames = 160;
  bool verbose = false;
};

class Bench {
 public:
  Bench(int output, uint64_t seed, const Knobs &knobs)
      : output_(output), rng_(seed), knobs_(knobs), top_(new Vtb_blend_top) {}

  bool run();

 private:
  int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  uint32_t rand_bits(int n) { return uint32_t(rng_()) & ((1u << n) - 1); }

  Pixel random_pixel(const std::vector<uint32_t> &palette);
  Frame make_frame();
  void make_window(Layer &l, int hact, int vact);
  std::vector<Beat> layer_beats(const Layer &l);
  std::vector<Beat> expected_beats(const Frame &f);
  void apply_config(const Frame &f);
  void drive_inputs();
  void cycle();
  bool fail(const char *what);

  int output_;
  std::mt19937_64 rng_;
  Knobs knobs_;
  std::unique_ptr<Vtb_blend_top> top_;
  uint64_t cycle_ = 0;
  bool failed_ = false;

  // Stimulus state
  std::vector<Beat> source_[4];
  size_t source_at_[4] = {0, 0, 0, 0};
  bool streaming_[4] = {false, false, false, false};
  bool live_on_[4] = {false, false, false, false};
  bool offering_[4] = {false, false, false, false};
  bool junk_valid_[4] = {false, false, false, false};
  bool frame_start_ = false;
  bool ready_ = false;

  // Checking state
  blend_model::Stats stats_;
  std::vector<Beat> expected_;
  size_t expected_at_ = 0;
  bool checking_ = false;
  uint64_t first_beat_cycle_ = 0;
  uint64_t last_progress_ = 0;
  int odd_edge_frames_ = 0;
};

bool Bench::fail(const char *what) {
  if (!failed_) std::printf("FAIL: cycle %llu: %s\n", (unsigned long long)cycle_, what);
  failed_ = true;
  return false;
}

Pixel Bench::random_pixel(const std::vector<uint32_t> &palette) {
  Pixel p;
  int pick = rand_int(0, 9);
  p.a = pick == 0 ? 0 : pick == 1 ? 4095 : rand_bits(12);
  if (knobs_.palette && chance(0.6)) {
    uint32_t key = palette[rand_int(0, int(palette.size()) - 1)];
    p.c0 = (((key >> 16) & 0xff) << 4) | rand_bits(4);
    p.c1 = (((key >> 8) & 0xff) << 4) | rand_bits(4);
    p.c2 = ((key & 0xff) << 4) | rand_bits(4);
  } else {
    p.c0 = rand_bits(12);
    p.c1 = rand_bits(12);
    p.c2 = rand_bits(12);
  }
  return p;
}

void Bench::make_window(Layer &l, int hact, int vact) {
  if (knobs_.edge_windows) {
    const int widths[] = {1, 2, 3, 4, 5, 7, 8, hact - 1, hact, hact + 3};
    const int starts[] = {0, 1, 2, 3, -1, -2, -3, hact - 1, hact - 2, hact - 3, hact / 2 - 1, hact / 2};
    l.win_w = std::max(1, widths[rand_int(0, 9)]);
    l.win_x = starts[rand_int(0, 11)];
    if (chance(0.2)) l.win_x = -l.win_w + rand_int(-1, 1);
  } else {
    l.win_w = rand_int(1, hact + 4);
    l.win_x = rand_int(-l.win_w - 1, hact + 1);
  }
  l.win_h = rand_int(1, vact + 2);
  l.win_y = rand_int(-l.win_h, vact);
  blend_model::derive_window(l, hact, vact);
}

Frame Bench::make_frame() {
  Frame f;
  f.hact = 2 * rand_int(knobs_.hact_min / 2, knobs_.hact_max / 2);
  if (chance(knobs_.p_odd_hact)) f.hact = chance(0.3) ? 39 : 2 * rand_int(0, knobs_.hact_max / 2) + 1;
  f.vact = rand_int(knobs_.vact_min, knobs_.vact_max);
  f.bg_color = rand_bits(30);
  f.bg_alpha = chance(0.3) ? 255 : rand_bits(8);

  std::vector<uint32_t> palette;
  for (int i = 0; i < 3; i++) palette.push_back(rand_bits(24));
  if (knobs_.palette) {
    // Let the background match a key now and then
    if (chance(0.5)) {
      uint32_t key = palette[0];
      f.bg_color = (((key >> 16) & 0xff) << 22) | (rand_bits(2) << 20) | (((key >> 8) & 0xff) << 12) |
                   (rand_bits(2) << 10) | ((key & 0xff) << 2) | rand_bits(2);
    }
  }

  // Owners first, then unique z-orders among each owner's layers
  int owned = 0;
  int order[4] = {0, 1, 2, 3};
  std::shuffle(order, order + 4, rng_);
  for (int i = 0; i < 4; i++) {
    Layer &l = f.layers[order[i]];
    if (owned < knobs_.layers_max && (!knobs_.other_owners || chance(0.6))) {
      l.owner = output_;
      owned++;
    } else {
      const int others[] = {1 - output_, 2, 3};
      l.owner = others[rand_int(0, 2)];
    }
  }
  for (int owner = 0; owner < 4; owner++) {
    int z[4] = {0, 1, 2, 3};
    std::shuffle(z, z + 4, rng_);
    int n = 0;
    for (int i = 0; i < 4; i++) {
      if (f.layers[i].owner == owner) f.layers[i].zorder = z[n++];
    }
  }

  for (int i = 0; i < 4; i++) {
    Layer &l = f.layers[i];
    l.alpha_mode = knobs_.alpha_mode >= 0 ? knobs_.alpha_mode : rand_int(0, knobs_.undefined_mode ? 3 : 2);
    bool premult = knobs_.premult >= 0 ? knobs_.premult != 0 : chance(0.5);
    l.src_key_en = knobs_.src_key >= 0 ? knobs_.src_key != 0 : chance(0.5);
    l.dst_key_en = knobs_.dst_key >= 0 ? knobs_.dst_key != 0 : chance(0.5);
    int pick = rand_int(0, 5);
    l.global_alpha = pick == 0 ? 0 : pick == 1 ? 255 : rand_bits(8);
    l.src_key = knobs_.palette ? palette[rand_int(0, 2)] : rand_bits(24);
    l.dst_key = knobs_.palette ? palette[rand_int(0, 2)] : rand_bits(24);
    make_window(l, f.hact, f.vact);
    if ((f.hact & 1) && l.owner == output_ && chance(0.7)) {
      // Reach the right edge, which ends on the half pair
      l.win_x = rand_int(-2, f.hact - 1);
      l.win_w = f.hact - l.win_x + rand_int(0, 3);
      blend_model::derive_window(l, f.hact, f.vact);
    }
    if (knobs_.other_owners && l.owner == output_ && chance(0.15)) {
      // Owned but not visible: the derived fields carry junk
      l.vis = false;
      l.vis_x0 = rand_bits(16);
      l.vis_x1 = rand_bits(16);
      l.vis_y0 = rand_bits(16);
      l.vis_y1 = rand_bits(16);
    }
    if (l.vis) {
      int w = l.vis_w(), h = l.vis_h();
      l.pixels.resize(size_t(w) * h);
      l.premult.resize(size_t(w) * h);
      for (auto &p : l.pixels) p = random_pixel(palette);
      // One flag per beat, as the layer carries it
      for (int y = 0; y < h; y++) {
        bool flag = premult;
        for (int x = 0; x < w; x++) {
          int column = l.vis_x0 + x;
          if (knobs_.beat_premult && (x == 0 || (column & 1) == 0)) flag = chance(0.5);
          l.premult[size_t(y) * w + x] = flag;
        }
      }
    }
  }
  return f;
}

// Beats of a layer aligned to screen pairs
std::vector<Beat> Bench::layer_beats(const Layer &l) {
  std::vector<Beat> beats;
  if (l.owner != output_ || !l.vis) return beats;
  int first = l.vis_x0 / 2, last = (l.vis_x1 - 1) / 2;
  for (int y = l.vis_y0; y < l.vis_y1; y++) {
    for (int pair = first; pair <= last; pair++) {
      Beat b;
      b.premult = chance(0.5);
      for (int p = 0; p < 2; p++) {
        int x = 2 * pair + p;
        if (x >= l.vis_x0 && x < l.vis_x1) {
          size_t at = size_t(y - l.vis_y0) * l.vis_w() + (x - l.vis_x0);
          b.pix[p] = l.pixels[at];
          b.premult = l.premult[at];
          b.pv |= 1u << p;
        } else {
          b.pix[p] = Pixel{rand_bits(12), rand_bits(12), rand_bits(12), rand_bits(12)};
        }
      }
      b.sol = pair == first;
      b.eol = pair == last;
      b.eof = b.eol && y == l.vis_y1 - 1;
      beats.push_back(b);
    }
  }
  return beats;
}

// A row of an odd HACT ends on a half pair whose second pixel is the background
std::vector<Beat> Bench::expected_beats(const Frame &f) {
  std::vector<Pixel> image = blend_model::compose(f, output_, stats_);
  std::vector<Beat> beats;
  int pairs = (f.hact + 1) / 2;
  for (int y = 0; y < f.vact; y++) {
    for (int pair = 0; pair < pairs; pair++) {
      Beat b;
      for (int p = 0; p < 2; p++) {
        int x = 2 * pair + p;
        b.pix[p] = x < f.hact ? image[size_t(y) * f.hact + x] : blend_model::background(f);
      }
      b.pv = 3;
      b.sol = pair == 0;
      b.eol = pair == pairs - 1;
      b.eof = b.eol && y == f.vact - 1;
      beats.push_back(b);
    }
  }
  return beats;
}

void Bench::apply_config(const Frame &f) {
  top_->i_bank_junk = uint32_t(rng_());
  top_->i_hact = f.hact;
  top_->i_vact = f.vact;
  top_->i_bg_color = f.bg_color;
  top_->i_bg_alpha = f.bg_alpha;
  for (int i = 0; i < 4; i++) {
    const Layer &l = f.layers[i];
    top_->i_owner[i] = l.owner;
    top_->i_zorder[i] = l.zorder;
    top_->i_alpha_mode[i] = l.alpha_mode;
    top_->i_vis[i] = l.vis;
    top_->i_src_key_en[i] = l.src_key_en;
    top_->i_dst_key_en[i] = l.dst_key_en;
    top_->i_global_alpha[i] = l.global_alpha;
    top_->i_src_key[i] = l.src_key;
    top_->i_dst_key[i] = l.dst_key;
    top_->i_vis_x0[i] = l.vis_x0 & 0xffff;
    top_->i_vis_x1[i] = l.vis_x1 & 0xffff;
    top_->i_vis_y0[i] = l.vis_y0 & 0xffff;
    top_->i_vis_y1[i] = l.vis_y1 & 0xffff;
    live_on_[i] = l.owner == output_ && l.vis;
  }
}

// Offer layer beats, junk on layers that must never be taken
void Bench::drive_inputs() {
  top_->i_junk = uint32_t(rng_());
  for (int i = 0; i < 4; i++) {
    bool have = streaming_[i] && source_at_[i] < source_[i].size();
    if (have) {
      if (!offering_[i]) offering_[i] = chance(knobs_.p_valid);
    } else {
      offering_[i] = false;
    }
    Beat b;
    if (have) {
      b = source_[i][source_at_[i]];
    } else {
      junk_valid_[i] = chance(0.7);
      for (auto &p : b.pix) p = Pixel{rand_bits(12), rand_bits(12), rand_bits(12), rand_bits(12)};
      b.pv = rand_bits(2);
      b.sol = chance(0.5);
      b.eol = chance(0.5);
      b.eof = chance(0.5);
    }
    top_->i_layer_valid[i] = have ? offering_[i] : junk_valid_[i];
    for (int p = 0; p < 2; p++) {
      top_->i_layer_pix[i][p][0] = b.pix[p].a;
      top_->i_layer_pix[i][p][1] = b.pix[p].c0;
      top_->i_layer_pix[i][p][2] = b.pix[p].c1;
      top_->i_layer_pix[i][p][3] = b.pix[p].c2;
    }
    top_->i_layer_pv[i] = b.pv;
    top_->i_layer_premult[i] = b.premult;
    top_->i_layer_sol[i] = b.sol;
    top_->i_layer_eol[i] = b.eol;
    top_->i_layer_eof[i] = b.eof;
  }
  top_->i_frame_start = frame_start_;
  ready_ = chance(knobs_.p_ready);
  top_->i_ready = ready_;
}

// One core clock: drive, sample the handshakes, then the edge
void Bench::cycle() {
  top_->i_clk = 0;
  drive_inputs();
  top_->eval();

  bool taken[4];
  for (int i = 0; i < 4; i++) {
    taken[i] = top_->i_layer_valid[i] && top_->o_layer_ready[i];
    if (top_->o_layer_ready[i] && !live_on_[i]) fail("ready raised for a layer of another owner or not visible");
    if (taken[i] && frame_start_) fail("layer beat taken in a frame start cycle");
    if (top_->o_layer_ready[i] && !top_->i_rst_n) fail("layer ready during reset");
  }
  if (top_->o_valid && !top_->i_rst_n) fail("output valid during reset");
  bool out = top_->o_valid && ready_;
  if (top_->o_valid && frame_start_) fail("output valid in a frame start cycle");
  if (out && checking_) {
    if (expected_at_ >= expected_.size()) {
      fail("beat after the end of the frame");
    } else {
      const Beat &e = expected_[expected_at_];
      bool same = top_->o_pv == 3 && !top_->o_premult && bool(top_->o_sol) == e.sol &&
                  bool(top_->o_eol) == e.eol && bool(top_->o_eof) == e.eof;
      for (int p = 0; p < 2; p++) {
        Pixel got{top_->o_pix[p][0], top_->o_pix[p][1], top_->o_pix[p][2], top_->o_pix[p][3]};
        same = same && got == e.pix[p];
      }
      if (!same) {
        char text[512];
        std::snprintf(text, sizeof text,
                      "beat %zu: got {%03x %03x %03x %03x | %03x %03x %03x %03x} pv %u flags %d%d%d, "
                      "expected {%03x %03x %03x %03x | %03x %03x %03x %03x} flags %d%d%d",
                      expected_at_, top_->o_pix[0][0], top_->o_pix[0][1], top_->o_pix[0][2],
                      top_->o_pix[0][3], top_->o_pix[1][0], top_->o_pix[1][1], top_->o_pix[1][2],
                      top_->o_pix[1][3], unsigned(top_->o_pv), top_->o_sol, top_->o_eol, top_->o_eof,
                      e.pix[0].a, e.pix[0].c0, e.pix[0].c1, e.pix[0].c2, e.pix[1].a, e.pix[1].c0,
                      e.pix[1].c1, e.pix[1].c2, e.sol, e.eol, e.eof);
        fail(text);
      }
      if (expected_at_ == 0) first_beat_cycle_ = cycle_;
      if (knobs_.full_rate && cycle_ - first_beat_cycle_ != expected_at_) fail("output below one beat per cycle");
      expected_at_++;
      last_progress_ = cycle_;
    }
  }

  top_->i_clk = 1;
  top_->eval();
  cycle_++;

  for (int i = 0; i < 4; i++) {
    if (taken[i]) {
      source_at_[i]++;
      offering_[i] = false;
    }
  }
}

bool Bench::run() {
  // Reset from random state
  top_->i_rst_n = 0;
  Frame idle;
  for (auto &l : idle.layers) l.owner = 3;
  apply_config(idle);
  for (int i = 0; i < 8; i++) cycle();
  top_->i_rst_n = 1;
  for (int i = 0; i < 4; i++) cycle();

  int restarts = 0, resets = 0;
  bool after_reset = false;
  for (int n = 0; n < knobs_.frames && !failed_; n++) {
    Frame f = make_frame();
    if (f.hact & 1) {
      for (const Layer &l : f.layers) {
        if (l.owner == output_ && l.vis && l.vis_x1 == f.hact) {
          odd_edge_frames_++;
          break;
        }
      }
    }
    if (knobs_.verbose) {
      std::printf("frame %d: %dx%d bg %08x alpha %02x\n", n, f.hact, f.vact, f.bg_color, f.bg_alpha);
      for (int i = 0; i < 4; i++) {
        const Layer &l = f.layers[i];
        std::printf("  layer %d: owner %d z %d mode %d keys %d%d global %02x src %06x dst %06x "
                    "win %d,%d %dx%d vis %d [%d,%d)x[%d,%d)\n",
                    i, l.owner, l.zorder, l.alpha_mode, l.src_key_en, l.dst_key_en, l.global_alpha, l.src_key,
                    l.dst_key, l.win_x, l.win_y, l.win_w, l.win_h, l.vis, l.vis_x0, l.vis_x1, l.vis_y0,
                    l.vis_y1);
      }
    }

    // Commit the bank a few cycles ahead of the frame start, or in the first
    // cycle after a reset
    int lead = after_reset ? rand_int(0, 2) : rand_int(1, 6);
    after_reset = false;
    apply_config(f);
    checking_ = false;
    for (int i = 0; i < lead; i++) cycle();

    frame_start_ = true;
    cycle();
    frame_start_ = false;
    for (int i = 0; i < 4; i++) {
      source_[i] = layer_beats(f.layers[i]);
      source_at_[i] = 0;
      streaming_[i] = f.layers[i].owner == output_ && f.layers[i].vis;
      offering_[i] = false;
    }
    expected_ = expected_beats(f);
    expected_at_ = 0;
    checking_ = true;
    last_progress_ = cycle_;

    // Cut the frame short now and then
    size_t stop_at = expected_.size();
    if ((knobs_.restart || knobs_.reset) && chance(0.6)) stop_at = size_t(rand_int(0, int(expected_.size())));

    while (!failed_ && expected_at_ < stop_at) {
      cycle();
      if (cycle_ - last_progress_ > 2000) fail("no output progress");
    }
    if (failed_) break;
    if (stop_at < expected_.size() && knobs_.reset) {
      // Reset in the middle of traffic
      checking_ = false;
      top_->i_rst_n = 0;
      int length = rand_int(1, 4);
      for (int i = 0; i < length; i++) cycle();
      top_->i_rst_n = 1;
      for (int i = 0; i < 4; i++) {
        streaming_[i] = false;
        source_[i].clear();
      }
      after_reset = true;
      resets++;
      std::printf("frame %d: %dx%d reset for %d cycles after %zu of %zu beats\n", n, f.hact, f.vact, length,
                  expected_at_, expected_.size());
    } else if (stop_at < expected_.size()) {
      restarts++;
      std::printf("frame %d: %dx%d cut after %zu of %zu beats\n", n, f.hact, f.vact, expected_at_,
                  expected_.size());
    } else {
      // Idle a little with the output still checked
      int gap = rand_int(0, 20);
      for (int i = 0; i < gap && !failed_; i++) cycle();
      if (knobs_.verbose || n % 10 == 0)
        std::printf("frame %d: %dx%d, %zu beats match\n", n, f.hact, f.vact, expected_.size());
    }
  }
  if (knobs_.restart && restarts == 0 && !failed_) fail("no frame was cut");
  if (knobs_.reset && resets == 0 && !failed_) fail("no reset in the middle of a frame");
  if (knobs_.p_odd_hact > 0.0) {
    std::printf("frames with an odd HACT and a layer at the right edge: %d\n", odd_edge_frames_);
    if (odd_edge_frames_ == 0 && !failed_) fail("no odd HACT frame had a layer at the right edge");
  }

  // Require the cases the test is about
  const blend_model::Stats &st = stats_;
  std::printf("pixels blended %llu (global %llu, per pixel %llu, combined %llu, mode 3 %llu; straight %llu, "
              "premultiplied %llu), saturated %llu, source keyed %llu, destination keyed %llu\n",
              (unsigned long long)st.applied, (unsigned long long)st.mode[0], (unsigned long long)st.mode[1],
              (unsigned long long)st.mode[2], (unsigned long long)st.mode[3], (unsigned long long)st.straight, (unsigned long long)st.premult,
              (unsigned long long)st.saturated, (unsigned long long)st.src_keyed,
              (unsigned long long)st.dst_keyed);
  // The few long frames of the rate test need not cover every mode
  bool many = knobs_.layers_max > 0 && knobs_.frames >= 40;
  if (many && knobs_.premult != 1 && st.straight == 0) fail("no straight pixel was blended");
  if (many && knobs_.premult != 0 && st.premult == 0) fail("no premultiplied pixel was blended");
  if (many && knobs_.alpha_mode < 0 && (st.mode[0] == 0 || st.mode[1] == 0 || st.mode[2] == 0))
    fail("an alpha mode never blended");
  if (knobs_.undefined_mode && st.mode[3] == 0) fail("alpha mode 3 never blended");
  if (knobs_.alpha_mode >= 0 && st.mode[knobs_.alpha_mode] == 0) fail("the alpha mode under test never blended");
  if (knobs_.src_key == 1 && st.src_keyed == 0) fail("no pixel matched the source key");
  if (knobs_.dst_key == 1 && st.dst_keyed == 0) fail("no pixel missed the destination key");
  if (knobs_.dst_key == 1 && knobs_.palette && st.applied == 0) fail("no pixel matched the destination key");
  if (knobs_.layers_max == 0 && st.applied != 0) fail("a layer was blended in a background test");
  return !failed_;
}

bool make_knobs(const std::string &test, Knobs &k) {
  if (test == "alpha_global") {
    k.alpha_mode = 0;
  } else if (test == "alpha_pixel") {
    k.alpha_mode = 1;
  } else if (test == "alpha_combined") {
    k.alpha_mode = 2;
  } else if (test == "alpha_straight") {
    k.premult = 0;
  } else if (test == "alpha_premult") {
    k.premult = 1;
  } else if (test == "alpha_beat_premult") {
    k.beat_premult = true;
  } else if (test == "key_src") {
    k.src_key = 1;
    k.palette = true;
  } else if (test == "key_dst") {
    k.dst_key = 1;
    k.palette = true;
  } else if (test == "key_both") {
    k.src_key = 1;
    k.dst_key = 1;
    k.palette = true;
  } else if (test == "zorder") {
    k.edge_windows = false;
    k.hact_max = 16;
    k.vact_max = 4;
    k.frames = 480;
  } else if (test == "windows") {
    k.edge_windows = true;
    k.hact_min = 2;
    k.hact_max = 24;
    k.frames = 600;
  } else if (test == "other_owners") {
    k.other_owners = true;
    k.frames = 320;
  } else if (test == "background") {
    k.layers_max = 0;
    k.other_owners = true;
    k.frames = 80;
  } else if (test == "random") {
    k.undefined_mode = true;
    k.src_key = -1;
    k.dst_key = -1;
    k.palette = true;
    k.other_owners = true;
    k.beat_premult = true;
    k.frames = 240;
  } else if (test == "backpressure") {
    k.src_key = -1;
    k.dst_key = -1;
    k.palette = true;
    k.other_owners = true;
    k.p_valid = 0.6;
    k.p_ready = 0.5;
    k.frames = 240;
  } else if (test == "restart") {
    k.other_owners = true;
    k.restart = true;
    k.p_valid = 0.8;
    k.p_ready = 0.7;
    k.frames = 240;
  } else if (test == "reset") {
    k.other_owners = true;
    k.reset = true;
    k.p_valid = 0.8;
    k.p_ready = 0.7;
    k.frames = 120;
  } else if (test == "odd_hact") {
    k.p_odd_hact = 0.7;
    k.hact_min = 0;
    k.vact_min = 0;
    k.edge_windows = true;
    k.other_owners = true;
    k.restart = true;
    k.p_valid = 0.8;
    k.p_ready = 0.7;
    k.frames = 300;
  } else if (test == "full_rate") {
    k.full_rate = true;
    k.hact_min = 3840;
    k.hact_max = 3840;
    k.vact_min = 2;
    k.vact_max = 3;
    k.frames = 4;
  } else {
    return false;
  }
  return true;
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::string test;
  uint64_t seed = 1;
  int output = 0;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+test=", 6)) test = argv[i] + 6;
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (!std::strncmp(argv[i], "+output=", 8)) output = std::atoi(argv[i] + 8);
  }
  Knobs knobs;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "+verbose")) knobs.verbose = true;
  }
  if (!make_knobs(test, knobs)) {
    std::printf("FAIL: unknown test '%s'\n", test.c_str());
    return 2;
  }
  std::printf("blend test %s, output %d, seed %llu\n", test.c_str(), output, (unsigned long long)seed);
  Bench bench(output, seed, knobs);
  bool ok = bench.run();
  tb_coverage::save(Verilated::threadContextp());
  std::printf("%s: blend %s seed %llu\n", ok ? "PASS" : "FAIL", test.c_str(), (unsigned long long)seed);
  return ok ? 0 : 1;
}
