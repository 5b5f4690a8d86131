// Random surfaces and programs

#ifndef TB_SCENE_H
#define TB_SCENE_H

#include <cstdint>
#include <string>
#include <vector>

#include "mdp_regs.h"
#include "tb_bench.h"

namespace tb {

// Use case 1 memory: reads capped at gbps, latency from 300 to 1,500 ns, IDs interleaved
void use_case1_memory(Bench& bench, double gbps);

// Fill rows of a surface; with a palette, pixels repeat that many colors so keys match
void fill_surface(Bench& bench, uint32_t base, uint32_t pitch, int row_bytes, int rows, int bytes_per_pixel,
                  int palette);

// Screen position classes
enum class Placement { kInside, kPartly, kOutside, kAny };

struct RandomLayer {
  LayerSetup setup;
  int surface_w = 0;
  int surface_h = 0;
  std::string text;
};

// Window position of a layer; with kAny the window lies inside in inside_in_ten
// draws of ten, partly off screen in the next ones up to nine, else outside
void place_window(Rng& rng, LayerSetup& setup, const OutputSetup& out, Placement placement, int inside_in_ten);

// A graphics-layer program over a fresh surface. With rotation_chance a
// draw may give a rotated layer over a tiled surface instead, with the crop
// sized so that two strips fit the ring, which keeps its base and size.
RandomLayer random_graphics_layer(Bench& bench, int owner, int zorder, const OutputSetup& out, RingSetup ring,
                                  Placement placement, int min_width = 4, double rotation_chance = 0.0);
// A progressive timing no wider than max_hact
OutputSetup random_timing(Rng& rng, int max_hact, int max_vact, uint64_t core_ps, uint64_t port_ps, int min_hact = 16);
// Background, matrix and dither of an output
void random_post(Rng& rng, OutputSetup& out);
// A ring inside segments [first, first + span) with valid thresholds
RingSetup random_ring(Rng& rng, int first, int span, int min_size, int max_size = 48);

// Tables
std::vector<uint32_t> random_gamma(Rng& rng);
void write_gamma(Bench& bench, int out, int channel, const std::vector<uint32_t>& entries);
std::vector<uint32_t> random_clut(Rng& rng);

std::string describe(const LayerSetup& setup);
std::string describe(const OutputSetup& setup);

// Video surfaces: noise in every byte, or smooth ramps with a little noise
enum class Pattern { kNoise, kSmooth };
VideoSurface video_surface(Bench& bench, int fmt, int width, int height, Pattern pattern = Pattern::kNoise);
// Sample of a surface: luma at (x, y), or the chroma pair of chroma row r and
// sample s (Cb in first, Cr in second), at the format's own depth
int video_luma(const Bench& bench, const VideoSurface& surface, int x, int y);
std::pair<int, int> video_chroma(const Bench& bench, const VideoSurface& surface, int r, int s);

// Tiled surfaces: base and pitch of each plane are multiples of 128, and
// the pitch holds the surface's tiles and pitch_slack_tiles more
struct TiledSurface {
  int fmt = 0;
  int width = 0;
  int height = 0;
  uint32_t base[2] = {0, 0};
  uint32_t pitch[2] = {0, 0};
};
TiledSurface tiled_surface(Bench& bench, int fmt, int width, int height, Pattern pattern = Pattern::kNoise,
                           int pitch_slack_tiles = 0);
// Point a layer at a tiled surface with a rotation code. A layer without a
// crop gets the whole surface and a window of the rotated image's size.
void use_tiled(LayerSetup& setup, const TiledSurface& surface, int rotation);
// Address of element (x, y) of a plane of a tiled surface
uint32_t tiled_address(const TiledSurface& surface, int plane, int x, int y);

// A layer program as the checker derives it on an active area of
// area_w x area_h (the crop of its image, its strip walk)
mdp::LayerCfg preview_layer(int layer, const LayerSetup& setup, int64_t area_w, int64_t area_h);
// Bytes of one strip of a plane of a rotated layer, or 0
int64_t strip_bytes(const mdp::LayerCfg& cfg, int plane);
// The ring of a rotated plane by the driver rules: whole segments for count
// strips, HIGH = 4 x SIZE, LOW = HIGH and URGENT one strip
RingSetup strip_ring(int base, int64_t strip_bytes, int count);
// Strips that cover a stall: 2 + ceil(P x t_stall / (2 x t_line))
int stall_cover_strips(int passes, double stall_ns, double line_ns);
// Size the rings of a rotated layer from segment first on, strips[p] strips
// for plane p, with URGENT over the strips of the first output line, and its
// fetch budget to its bytes per line; gives the segments used
int size_rotated_rings(LayerSetup& setup, int layer, int64_t area_w, int64_t area_h, int first,
                       const int strips[2]);

void write_scaler(Bench& bench, int scaler, const mdp::ScalerTable& table);
// Lanczos, linear, identity or random coefficients (which may overflow)
mdp::ScalerTable random_scaler(Rng& rng, std::string* name = nullptr);

// A video-layer program over a fresh surface: every video format and a few
// packed RGB ones, scaled or not, both chroma modes, range mapping and
// matrices; the rings come from segments [first, first + span)
// A rotated draw (rotation_chance) reads a tiled surface with rings of two
// strips or more.
RandomLayer random_video_layer(Bench& bench, int owner, int zorder, const OutputSetup& out, int first, int span,
                               Placement placement, double scale_chance = 0.6, double rotation_chance = 0.0);
std::string describe_video(const LayerSetup& setup);

// Steps of the video-layer tests

// A progressive output of port's clock with four lines of lead, its
// background and underflow colors
OutputSetup test_output(const Bench& bench, int port, int hact, int htotal, int vact, int vtotal, uint32_t bg_color,
                        uint32_t underflow_color = MDP_COLOR(1023, 0, 1023));
// GO for an output and wait for its commit, or bring the outputs up with the
// first program
void commit_output(Bench& bench, int port, bool first = false);
// Report a program that the model did not commit on an output
bool expect_committed(Bench& bench, int port, const std::string& failure);
// GO for an output, wait for the verdict, and read REJECT_CAUSE once the
// checker has settled
uint32_t commit_for_verdict(Bench& bench, int port);
// A graphics layer at the screen origin over a fresh surface of random bytes
LayerSetup noise_graphics_layer(Bench& bench, int owner, int fmt, int width, int height, RingSetup ring);
// Both outputs with the given layers (index and program), V0 scaled through
// the Lanczos table, brought up
void bring_up_both(Bench& bench, const OutputSetup& out0, const OutputSetup& out1,
                   const std::vector<std::pair<int, LayerSetup>>& layers);
// Output 0 with V0 alone, scaled through the Lanczos table, brought up
void bring_up_v0(Bench& bench, const OutputSetup& out, const LayerSetup& v0);
// Output 0 of a 598x4 timing with two graphics layers that stay and an
// unscaled NV21 V0, brought up and run two frames, and the V0 program that
// follows, scaled from every row of a three-row ARGB8888 crop
LayerSetup bring_up_lead_scene(Bench& bench, const OutputSetup& out, int g1_ring_size);
// Underflow counters of both ports against the target of zero
void expect_no_underflow(Bench& bench, const char* what);
// The status check, the underflow target and the verdict of a test
int finish_without_underflow(Bench& bench, const std::string& test_name, const char* what);

// A write-back program
struct WbSetup {
  bool enable = true;
  int source = 0;
  int fmt = MDP_FMT_ARGB8888;
  bool csc_en = false;
  bool scale_en = false;
  uint32_t base0 = 0;
  uint32_t base1 = 0;
  uint32_t pitch0 = 0;
  uint32_t pitch1 = 0;
  int out_w = 0;
  int out_h = 0;
  uint32_t hstep = 0x10000;
  uint32_t vstep = 0x10000;
  int32_t hphase = 0;
  int32_t vphase = 0;
  CscSetup csc;
  int idle_cycles = 0;
};

// Write-back's shadow bank, with CTRL last
void program_wb(Bench& bench, const WbSetup& s);
// BT.709 limited range, R, G, B in to Cr, Y, Cb out
CscSetup rgb_to_yuv();

}  // namespace tb

#endif
