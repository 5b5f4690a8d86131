// Output and layer programs

#include "tb_setup.h"

#include <algorithm>
#include <cmath>

#include "mdp_model.h"
#include "mdp_regs.h"

namespace tb {

namespace {

void csc_writes(std::vector<std::pair<uint32_t, uint32_t>>& writes, uint32_t coef_base, uint32_t offset_base,
                const CscSetup& csc) {
  for (int n = 0; n < 5; ++n) {
    uint32_t low = uint16_t(csc.coef[2 * n]);
    uint32_t high = n < 4 ? uint16_t(csc.coef[2 * n + 1]) : 0;
    writes.push_back({coef_base + 4u * uint32_t(n), MDP_PAIR(low, high)});
  }
  for (int n = 0; n < 3; ++n) {
    writes.push_back({offset_base + 4u * uint32_t(n), MDP_OFFSETS(csc.offset[2 * n], csc.offset[2 * n + 1])});
  }
}

}  // namespace

std::vector<std::pair<uint32_t, uint32_t>> output_writes(int out, const OutputSetup& s) {
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  uint32_t k = uint32_t(out);
  uint32_t ctrl = (s.enable ? MDP_OUT_CTRL_ENABLE : 0) | (s.interlaced ? MDP_OUT_CTRL_INTERLACED : 0) |
                  (s.hsync_pol ? MDP_OUT_CTRL_HSYNC_POL : 0) | (s.vsync_pol ? MDP_OUT_CTRL_VSYNC_POL : 0) |
                  (s.de_pol ? MDP_OUT_CTRL_DE_POL : 0) | (s.csc_en ? MDP_OUT_CTRL_CSC_EN : 0) |
                  (s.gamma_en ? MDP_OUT_CTRL_GAMMA_EN : 0) | (uint32_t(s.dither & 3) << MDP_OUT_CTRL_DITHER_SHIFT);
  writes.push_back({MDP_OUT_HTIMING0(k), MDP_PAIR(s.hact, s.htotal)});
  writes.push_back({MDP_OUT_HTIMING1(k), MDP_PAIR(s.hsync_start, s.hsync_end)});
  writes.push_back({MDP_OUT_VTIMING0(k), MDP_PAIR(s.vact, s.vtotal0)});
  writes.push_back({MDP_OUT_VTIMING1(k), MDP_PAIR(s.vsync_start, s.vsync_end)});
  writes.push_back({MDP_OUT_VTIMING2(k), MDP_PAIR(s.vtotal1, 0)});
  writes.push_back({MDP_OUT_COMMIT_LINE(k), MDP_PAIR(s.commit_line, 0)});
  writes.push_back({MDP_OUT_LINE_BUDGET(k), MDP_PAIR(s.line_budget, 0)});
  writes.push_back({MDP_OUT_BG_COLOR(k), s.bg_color});
  writes.push_back({MDP_OUT_BG_ALPHA(k), s.bg_alpha & 0xFF});
  writes.push_back({MDP_OUT_UNDERFLOW_COLOR(k), s.underflow_color});
  csc_writes(writes, MDP_OUT_CSC_C(k, 0), MDP_OUT_CSC_OFF(k, 0), s.csc);
  writes.push_back({MDP_OUT_MON_CTRL(k), s.mon_ctrl});
  writes.push_back({MDP_OUT_CTRL(k), ctrl});
  return writes;
}

std::vector<std::pair<uint32_t, uint32_t>> layer_writes(int layer, const LayerSetup& s) {
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  uint32_t l = uint32_t(layer);
  bool video = layer >= 2;
  uint32_t ctrl = (uint32_t(s.owner & 3) << MDP_LAYER_CTRL_OWNER_SHIFT) |
                  (uint32_t(s.zorder & 3) << MDP_LAYER_CTRL_ZORDER_SHIFT) |
                  (s.field_fetch ? MDP_LAYER_CTRL_FIELD_FETCH : 0) |
                  (uint32_t(s.alpha_mode & 3) << MDP_LAYER_CTRL_ALPHA_SHIFT) |
                  (s.premult ? MDP_LAYER_CTRL_PREMULT : 0) | (s.src_key_en ? MDP_LAYER_CTRL_SRC_KEY_EN : 0) |
                  (s.dst_key_en ? MDP_LAYER_CTRL_DST_KEY_EN : 0) |
                  (uint32_t(s.global_alpha & 0xFF) << MDP_LAYER_CTRL_GALPHA_SHIFT);
  uint32_t format = uint32_t(s.fmt & 0x1F);
  if (video) {
    format |= (s.csc_en ? MDP_LAYER_FORMAT_CSC_EN : 0) | (s.chroma_interp ? MDP_LAYER_FORMAT_CHROMA_INTERP : 0) |
              (s.scale_en ? MDP_LAYER_FORMAT_SCALE_EN : 0);
  }
  format |= (uint32_t(s.rotation) << MDP_LAYER_FORMAT_ROTATION_SHIFT) & MDP_LAYER_FORMAT_ROTATION_MASK;
  writes.push_back({MDP_LAYER_FORMAT(l), format});
  writes.push_back({MDP_LAYER_BASE0(l), s.base0});
  writes.push_back({MDP_LAYER_BASE1(l), s.base1});
  writes.push_back({MDP_LAYER_PITCH(l), MDP_PAIR(s.pitch0, s.pitch1)});
  writes.push_back({MDP_LAYER_CROP_POS(l), MDP_PAIR(s.crop_x, s.crop_y)});
  writes.push_back({MDP_LAYER_CROP_SIZE(l), MDP_PAIR(s.crop_w, s.crop_h)});
  writes.push_back({MDP_LAYER_WIN_POS(l), MDP_PAIR(uint16_t(s.win_x), uint16_t(s.win_y))});
  writes.push_back({MDP_LAYER_WIN_SIZE(l), MDP_PAIR(s.win_w, s.win_h)});
  writes.push_back({MDP_LAYER_SRC_KEY(l), s.src_key & 0xFFFFFF});
  writes.push_back({MDP_LAYER_DST_KEY(l), s.dst_key & 0xFFFFFF});
  writes.push_back({MDP_LAYER_FILL_COLOR(l), s.fill_color & 0x3FFFFFFF});
  for (uint32_t n = 0; n < 2; ++n) {
    const RingSetup& r = s.ring[n];
    writes.push_back({MDP_LAYER_RING(l, n), MDP_RING(r.base, r.size)});
    writes.push_back({MDP_LAYER_THRESH(l, n), MDP_THRESH(r.low, r.high, r.urgent)});
  }
  writes.push_back({MDP_LAYER_FETCH_BUDGET(l), s.fetch_budget & 0xFFFFF});
  if (video) {
    writes.push_back({MDP_LAYER_HSTEP(l), s.hstep});
    writes.push_back({MDP_LAYER_VSTEP(l), s.vstep});
    writes.push_back({MDP_LAYER_HPHASE(l), uint32_t(s.hphase)});
    writes.push_back({MDP_LAYER_VPHASE(l), uint32_t(s.vphase)});
    csc_writes(writes, MDP_LAYER_CSC_C(l, 0), MDP_LAYER_CSC_OFF(l, 0), s.csc);
    writes.push_back({MDP_LAYER_RANGE_MAP(l), s.range_map});
  }
  writes.push_back({MDP_LAYER_CTRL(l), ctrl});
  return writes;
}

int line_budget_for(int htotal, uint64_t core_ps, uint64_t port_ps) {
  return int(uint64_t(htotal / 2) * port_ps / core_ps);
}

int min_lead_lines(int htotal, uint64_t core_ps, uint64_t port_ps) {
  int line_cycles = std::max(1, line_budget_for(htotal, core_ps, port_ps));
  return std::max(4, (kLeadCycles + line_cycles - 1) / line_cycles);
}

static OutputSetup timing_cea(int hact, int htotal, int front, int sync, int vact, int vblank, int lead,
                              uint64_t core_ps, uint64_t port_ps) {
  lead = std::max(lead, min_lead_lines(htotal, core_ps, port_ps));
  vblank = std::max(vblank, lead);
  OutputSetup s;
  s.hact = hact;
  s.htotal = htotal;
  s.hsync_start = hact + front;
  s.hsync_end = hact + front + sync;
  s.vact = vact;
  s.vtotal0 = vact + vblank;
  s.vsync_start = vact + 1;
  s.vsync_end = vact + 2;
  s.commit_line = s.vtotal0 - lead;
  s.line_budget = std::max(line_budget_for(htotal, core_ps, port_ps), hact / 2);
  return s;
}

OutputSetup timing_4k(int vact, int vblank, int lead, uint64_t core_ps, uint64_t port_ps) {
  return timing_cea(3840, 4400, 176, 88, vact, vblank, lead, core_ps, port_ps);
}

OutputSetup timing_1080(int vact, int vblank, int lead, uint64_t core_ps, uint64_t port_ps) {
  return timing_cea(1920, 2200, 88, 44, vact, vblank, lead, core_ps, port_ps);
}

OutputSetup timing_small(int hact, int htotal, int vact, int vtotal, int lead, uint64_t core_ps, uint64_t port_ps) {
  int blank = htotal - hact;
  int front = std::max(2, (blank / 8) & ~1);
  int sync = std::max(2, (blank / 4) & ~1);
  return timing_cea(hact, htotal, front, sync, vact, vtotal - vact, lead, core_ps, port_ps);
}

RingSetup ring_of(int base, int size) {
  RingSetup r;
  r.base = base;
  r.size = size;
  r.high = std::min(255, 4 * size);
  r.low = r.high * 3 / 4;
  r.urgent = r.high / 4;
  return r;
}

uint32_t pitch_for(int fmt, int width) {
  uint32_t bytes = uint32_t(width) * uint32_t(mdp::format_bytes(fmt));
  return (bytes + 31u) & ~31u;
}

LayerSetup packed_layer(int owner, int fmt, uint32_t base, int width, int height, int win_x, int win_y,
                        RingSetup ring) {
  LayerSetup s;
  s.owner = owner;
  s.fmt = fmt;
  s.base0 = base;
  s.pitch0 = pitch_for(fmt, width);
  s.crop_w = width;
  s.crop_h = height;
  s.win_x = win_x;
  s.win_y = win_y;
  s.win_w = width;
  s.win_h = height;
  s.ring[0] = ring;
  return s;
}

// Video surfaces and programs

uint32_t video_row_bytes(int fmt, int plane, int width) {
  uint32_t pairs = uint32_t(width + 1) / 2u;
  uint32_t sample = fmt == MDP_FMT_P010 ? 2u : 1u;
  if (plane == 1) return mdp::format_two_plane(fmt) ? pairs * 2u * sample : 0u;
  if (fmt == MDP_FMT_UYVY || fmt == MDP_FMT_YUY2) return pairs * 4u;
  return uint32_t(width) * uint32_t(mdp::format_bytes(fmt));
}

uint32_t video_pitch_for(int fmt, int plane, int width) { return (video_row_bytes(fmt, plane, width) + 31u) & ~31u; }

void scale_to_window(LayerSetup& s) {
  s.scale_en = true;
  s.hstep = uint32_t((int64_t(s.crop_w) * 65536 + s.win_w / 2) / s.win_w);
  s.vstep = uint32_t((int64_t(s.crop_h) * 65536 + s.win_h / 2) / s.win_h);
  s.hstep = std::clamp<uint32_t>(s.hstep, 0x1000, 0x40000);
  s.vstep = std::clamp<uint32_t>(s.vstep, 0x1000, 0x40000);
  // Pixel centres line up: P(j) = (j + 1/2) step - 1/2
  s.hphase = (int32_t(s.hstep) - 0x10000) / 2;
  s.vphase = (int32_t(s.vstep) - 0x10000) / 2;
}

LayerSetup video_layer(int owner, const VideoSurface& surface, int crop_x, int crop_y, int crop_w, int crop_h,
                       int win_x, int win_y, int win_w, int win_h, RingSetup ring0, RingSetup ring1) {
  LayerSetup s;
  s.owner = owner;
  s.fmt = surface.fmt;
  s.base0 = surface.base0;
  s.base1 = surface.base1;
  s.pitch0 = surface.pitch0;
  s.pitch1 = surface.pitch1;
  s.crop_x = crop_x;
  s.crop_y = crop_y;
  s.crop_w = crop_w;
  s.crop_h = crop_h;
  s.win_x = win_x;
  s.win_y = win_y;
  s.win_w = win_w;
  s.win_h = win_h;
  s.ring[0] = ring0;
  if (mdp::format_two_plane(surface.fmt)) s.ring[1] = ring1;
  if (win_w != crop_w || win_h != crop_h) scale_to_window(s);
  return s;
}

CscSetup csc_bt709_limited(int bits) {
  const double kr = 0.2126;
  const double kb = 0.0722;
  const double kg = 1.0 - kr - kb;
  const double top = double((1 << bits) - 1);
  const double unit = double(1 << (bits - 8));
  // Samples reach 12 bits by replication, close to v * 4095 / top
  const double to12 = 4095.0 / top;
  const double luma_gain = top / (219.0 * unit);
  const double chroma_gain = top / (224.0 * unit);
  auto fixed = [](double value) { return int16_t(std::lround(value * 4096.0)); };
  CscSetup csc;
  // c0 = Cr, c1 = Y, c2 = Cb in; R, G, B out
  const double matrix[9] = {2.0 * (1.0 - kr) * chroma_gain,
                            luma_gain,
                            0.0,
                            -2.0 * kr * (1.0 - kr) / kg * chroma_gain,
                            luma_gain,
                            -2.0 * kb * (1.0 - kb) / kg * chroma_gain,
                            0.0,
                            luma_gain,
                            2.0 * (1.0 - kb) * chroma_gain};
  for (int i = 0; i < 9; ++i) csc.coef[i] = fixed(matrix[i]);
  const int16_t chroma_offset = int16_t(-std::lround(128.0 * unit * to12));
  const int16_t luma_offset = int16_t(-std::lround(16.0 * unit * to12));
  csc.offset[0] = chroma_offset;
  csc.offset[1] = luma_offset;
  csc.offset[2] = chroma_offset;
  csc.offset[3] = csc.offset[4] = csc.offset[5] = 0;
  return csc;
}

mdp::ScalerTable scaler_identity() {
  mdp::ScalerTable table{};
  for (int p = 0; p < mdp::kScalePhases; ++p) {
    table.h[p][2] = 256;
    table.v[p][1] = 256;
  }
  return table;
}

mdp::ScalerTable scaler_linear() {
  mdp::ScalerTable table{};
  for (int p = 0; p < mdp::kScalePhases; ++p) {
    table.h[p][2] = int16_t(256 - 4 * p);
    table.h[p][3] = int16_t(4 * p);
    table.v[p][1] = int16_t(256 - 4 * p);
    table.v[p][2] = int16_t(4 * p);
  }
  return table;
}

namespace {

double lanczos(double x, double lobes) {
  const double pi = 3.14159265358979323846;
  if (std::fabs(x) < 1e-9) return 1.0;
  if (std::fabs(x) >= lobes) return 0.0;
  return lobes * std::sin(pi * x) * std::sin(pi * x / lobes) / (pi * pi * x * x);
}

// Taps at offsets first, first + 1, ... from the position, rounded to sum to 256
template <int N>
void lanczos_phase(int16_t (&taps)[N], int first, double fraction, double lobes) {
  double weight[N];
  double sum = 0.0;
  for (int t = 0; t < N; ++t) {
    weight[t] = lanczos(double(first + t) - fraction, lobes);
    sum += weight[t];
  }
  int total = 0;
  int largest = 0;
  for (int t = 0; t < N; ++t) {
    taps[t] = int16_t(std::lround(256.0 * weight[t] / sum));
    total += taps[t];
    if (taps[t] > taps[largest]) largest = t;
  }
  taps[largest] = int16_t(taps[largest] + 256 - total);
}

}  // namespace

mdp::ScalerTable scaler_lanczos() {
  mdp::ScalerTable table{};
  for (int p = 0; p < mdp::kScalePhases; ++p) {
    const double fraction = double(p) / double(mdp::kScalePhases);
    lanczos_phase(table.h[p], -2, fraction, 3.0);
    lanczos_phase(table.v[p], -1, fraction, 2.0);
  }
  return table;
}

}  // namespace tb
