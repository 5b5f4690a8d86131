// Random surfaces and programs

#ifndef TB_SCENE_H
#define TB_SCENE_H

#include <cstdint>
#include <string>
#include <vector>

#include "tb_bench.h"

namespace tb {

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

// A graphics-layer program over a fresh surface
RandomLayer random_graphics_layer(Bench& bench, int owner, int zorder, const OutputSetup& out, RingSetup ring,
                                  Placement placement, int min_width = 4);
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

void write_scaler(Bench& bench, int scaler, const mdp::ScalerTable& table);
// Lanczos, linear, identity or random coefficients (which may overflow)
mdp::ScalerTable random_scaler(Rng& rng, std::string* name = nullptr);

// A video-layer program over a fresh surface: every video format and a few
// packed RGB ones, scaled or not, both chroma modes, range mapping and
// matrices; the rings come from segments [first, first + span)
RandomLayer random_video_layer(Bench& bench, int owner, int zorder, const OutputSetup& out, int first, int span,
                               Placement placement);
std::string describe_video(const LayerSetup& setup);

}  // namespace tb

#endif
