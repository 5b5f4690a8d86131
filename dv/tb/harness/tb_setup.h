// Output and layer programs

#ifndef TB_SETUP_H
#define TB_SETUP_H

#include <cstdint>
#include <utility>
#include <vector>

#include "mdp_model.h"

namespace tb {

struct CscSetup {
  int16_t coef[9] = {0x1000, 0, 0, 0, 0x1000, 0, 0, 0, 0x1000};
  int16_t offset[6] = {0, 0, 0, 0, 0, 0};  // IN0, IN1, IN2, OUT0, OUT1, OUT2
};

struct OutputSetup {
  bool enable = true;
  bool interlaced = false;
  bool hsync_pol = true;
  bool vsync_pol = true;
  bool de_pol = true;
  bool csc_en = false;
  bool gamma_en = false;
  int dither = 0;
  int hact = 0;
  int htotal = 0;
  int hsync_start = 0;
  int hsync_end = 0;
  int vact = 0;
  int vtotal0 = 0;
  int vtotal1 = 0;
  int vsync_start = 0;
  int vsync_end = 0;
  int commit_line = 0;
  int line_budget = 0;
  uint32_t bg_color = 0;
  uint32_t bg_alpha = 0xFF;
  uint32_t underflow_color = 0;
  CscSetup csc;
  uint32_t mon_ctrl = 0;
};

struct RingSetup {
  int base = 0;
  int size = 0;
  int low = 0;
  int high = 0;
  int urgent = 0;
};

struct LayerSetup {
  int owner = 3;
  int zorder = 0;
  bool field_fetch = false;
  int alpha_mode = 0;
  bool premult = false;
  bool src_key_en = false;
  bool dst_key_en = false;
  int global_alpha = 0xFF;
  int fmt = 0;
  bool csc_en = false;
  bool chroma_interp = false;
  bool scale_en = false;
  int rotation = 0;  // FORMAT.ROTATION code
  uint32_t base0 = 0;
  uint32_t base1 = 0;
  uint32_t pitch0 = 0;
  uint32_t pitch1 = 0;
  int crop_x = 0;
  int crop_y = 0;
  int crop_w = 0;
  int crop_h = 0;
  int win_x = 0;
  int win_y = 0;
  int win_w = 0;
  int win_h = 0;
  uint32_t src_key = 0;
  uint32_t dst_key = 0;
  uint32_t fill_color = 0;
  RingSetup ring[2];
  uint32_t fetch_budget = 0xFFFFF;
  uint32_t hstep = 0x10000;
  uint32_t vstep = 0x10000;
  int32_t hphase = 0;
  int32_t vphase = 0;
  CscSetup csc;
  uint32_t range_map = 0;
};

// Register writes of a program, in order
std::vector<std::pair<uint32_t, uint32_t>> output_writes(int out, const OutputSetup& setup);
std::vector<std::pair<uint32_t, uint32_t>> layer_writes(int layer, const LayerSetup& setup);

// CEA-861 4K line (4,400 pixels) with a short frame
OutputSetup timing_4k(int vact, int vblank, int lead, uint64_t core_ps, uint64_t port_ps);
// CEA-861 1080p line (2,200 pixels) with a short frame
OutputSetup timing_1080(int vact, int vblank, int lead, uint64_t core_ps, uint64_t port_ps);
// Any small progressive timing
OutputSetup timing_small(int hact, int htotal, int vact, int vtotal, int lead, uint64_t core_ps, uint64_t port_ps);
// Core cycles in one port line
int line_budget_for(int htotal, uint64_t core_ps, uint64_t port_ps);
// Lines from the commit line to the first active line that cover a table copy
// and the first data at the memory's longest latency; the timing presets
// never use fewer
constexpr int kLeadCycles = 2400;
int min_lead_lines(int htotal, uint64_t core_ps, uint64_t port_ps);

// A ring of size segments with thresholds at 3/4, all and 1/4 of it
RingSetup ring_of(int base, int size);

// A packed layer showing a whole surface at a screen position
LayerSetup packed_layer(int owner, int fmt, uint32_t base, int width, int height, int win_x, int win_y, RingSetup ring);
uint32_t pitch_for(int fmt, int width);

// Video surfaces: plane 1 is the chroma plane of NV12, NV21 and P010
struct VideoSurface {
  int fmt = 0;
  int width = 0;
  int height = 0;
  uint32_t base0 = 0;
  uint32_t base1 = 0;
  uint32_t pitch0 = 0;
  uint32_t pitch1 = 0;
};
uint32_t video_row_bytes(int fmt, int plane, int width);
uint32_t video_pitch_for(int fmt, int plane, int width);

// A video layer showing a crop of a surface; a window of another size than
// the crop turns the scaler on with steps and phases that centre the crop
LayerSetup video_layer(int owner, const VideoSurface& surface, int crop_x, int crop_y, int crop_w, int crop_h,
                       int win_x, int win_y, int win_w, int win_h, RingSetup ring0, RingSetup ring1 = RingSetup());
void scale_to_window(LayerSetup& setup);

// BT.709 limited-range YUV to full-range RGB for samples of 8 or 10 bits
CscSetup csc_bt709_limited(int bits);

// Scaler coefficient tables
mdp::ScalerTable scaler_identity();
mdp::ScalerTable scaler_linear();
// Windowed sinc, 3 lobes over the six horizontal taps and 2 over the four
// vertical ones, each phase summing to 256
mdp::ScalerTable scaler_lanczos();

}  // namespace tb

#endif
