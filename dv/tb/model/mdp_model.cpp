// Murree-DPU reference model: registers, checker and commit

#include "mdp_model.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

namespace mdp {

namespace {

// Global register offsets
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegVersion = 0x004;
constexpr uint32_t kRegGo = 0x008;
constexpr uint32_t kRegCommitStatus = 0x00C;
constexpr uint32_t kRegRejectCause = 0x010;
constexpr uint32_t kRegActiveOwners = 0x01C;
constexpr uint32_t kRegIrqStatus = 0x020;
constexpr uint32_t kRegIrqEnable = 0x024;
constexpr uint32_t kRegQos = 0x028;
constexpr uint32_t kRegWbStatus = 0x060;
constexpr uint32_t kIdValue = 0x4D445055u;
constexpr uint32_t kVersionValue = 0x00010001u;
constexpr uint32_t kIrqMask = 0x03FFFFFFu;

// Bank layout
constexpr uint32_t kOutBase = 0x100;
constexpr uint32_t kLayerBase = 0x200;
constexpr uint32_t kBankStride = 0x80;
constexpr uint32_t kWbBase = 0x400;
constexpr int kOutWords = 23;
constexpr int kGraphicsWords = 17;
constexpr int kVideoWords = 30;
constexpr int kWbWords = 19;
constexpr uint32_t kWbStartOffset = 0x4C;

constexpr uint32_t kFull = 0xFFFFFFFFu;
constexpr uint32_t kCscOffMask = 0x1FFF1FFFu;

// Writable bits of each bank word
const uint32_t kOutMask[kOutWords] = {
    0x0000037F,   // CTRL
    kFull,        // HTIMING0
    kFull,        // HTIMING1
    kFull,        // VTIMING0
    kFull,        // VTIMING1
    0xFFFF,       // VTIMING2
    0xFFFF,       // COMMIT_LINE
    0xFFFF,       // LINE_BUDGET
    0x3FFFFFFF,   // BG_COLOR
    0xFF,         // BG_ALPHA
    0x3FFFFFFF,   // UNDERFLOW_COLOR
    kFull,        // CSC_C0
    kFull,        // CSC_C1
    kFull,        // CSC_C2
    kFull,        // CSC_C3
    0xFFFF,       // CSC_C4
    kCscOffMask,  // CSC_OFF0
    kCscOffMask,  // CSC_OFF1
    kCscOffMask,  // CSC_OFF2
    0xFF07,       // MON_CTRL
    kFull,        // CRC_X
    kFull,        // CRC_Y
    kFull,        // CRC_EXPECT
};

const uint32_t kLayerMask[kVideoWords] = {
    0x00FF03FF,   // CTRL
    0x371F,       // FORMAT, 0x301F on graphics layers
    kFull,        // BASE0
    kFull,        // BASE1
    kFull,        // PITCH
    kFull,        // CROP_POS
    kFull,        // CROP_SIZE
    kFull,        // WIN_POS
    kFull,        // WIN_SIZE
    0xFFFFFF,     // SRC_KEY
    0xFFFFFF,     // DST_KEY
    0x3FFFFFFF,   // FILL_COLOR
    0x3F3F,       // RING0
    0x3F3F,       // RING1
    0xFFFFFF,     // THRESH0
    0xFFFFFF,     // THRESH1
    0xFFFFF,      // FETCH_BUDGET
    0x7FFFF,      // HSTEP
    0x7FFFF,      // VSTEP
    kFull,        // HPHASE
    kFull,        // VPHASE
    kFull,        // CSC_C0
    kFull,        // CSC_C1
    kFull,        // CSC_C2
    kFull,        // CSC_C3
    0xFFFF,       // CSC_C4
    kCscOffMask,  // CSC_OFF0
    kCscOffMask,  // CSC_OFF1
    kCscOffMask,  // CSC_OFF2
    0xFF,         // RANGE_MAP
};

const uint32_t kWbMask[kWbWords] = {
    0x3F,         // CTRL
    0x1F,         // FORMAT
    kFull,        // BASE0
    kFull,        // BASE1
    kFull,        // PITCH
    kFull,        // OUT_SIZE
    0x7FFFF,      // HSTEP
    0x7FFFF,      // VSTEP
    kFull,        // HPHASE
    kFull,        // VPHASE
    kFull,        // CSC_C0
    kFull,        // CSC_C1
    kFull,        // CSC_C2
    kFull,        // CSC_C3
    0xFFFF,       // CSC_C4
    kCscOffMask,  // CSC_OFF0
    kCscOffMask,  // CSC_OFF1
    kCscOffMask,  // CSC_OFF2
    0xFFFF,       // IDLE_CYCLES
};

uint32_t strobe_mask(uint32_t strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; ++b) {
    if ((strb >> b) & 1u) mask |= 0xFFu << (8 * b);
  }
  return mask;
}

int32_t sign_extend(uint32_t value, int bits) {
  const uint32_t m = 1u << (bits - 1);
  value &= (bits == 32) ? kFull : ((1u << bits) - 1);
  return int32_t((value ^ m) - m);
}

Csc decode_csc(const uint32_t* coef, const uint32_t* off) {
  Csc c;
  int32_t list[9];
  for (int n = 0; n < 9; ++n) {
    const uint32_t word = coef[n / 2];
    list[n] = sign_extend((n & 1) ? (word >> 16) : word, 16);
  }
  for (int i = 0; i < 3; ++i) {
    for (int j = 0; j < 3; ++j) c.coef[i][j] = list[3 * i + j];
  }
  int32_t offsets[6];
  for (int n = 0; n < 6; ++n) {
    const uint32_t word = off[n / 2];
    offsets[n] = sign_extend((n & 1) ? (word >> 16) : word, 13);
  }
  for (int i = 0; i < 3; ++i) {
    c.in_off[i] = offsets[i];
    c.out_off[i] = offsets[3 + i];
  }
  return c;
}

// Load the identity matrix words
void reset_csc_words(uint32_t* coef) {
  coef[0] = 0x1000;
  coef[1] = 0;
  coef[2] = 0x1000;
  coef[3] = 0;
  coef[4] = 0x1000;
}

int64_t floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) --q;
  return q;
}

int64_t ceil_div(int64_t a, int64_t b) { return -floor_div(-a, b); }

bool rings_overlap(const RingCfg& a, const RingCfg& b) {
  if (a.size == 0 || b.size == 0) return false;
  return a.base < b.base + b.size && b.base < a.base + a.size;
}

// End of the bytes that the whole crop needs in a row of a plane
int64_t crop_row_end(const LayerCfg& c, int plane) {
  const int64_t smax = floor_div(c.crop_x + c.crop_w - 1, 2);
  const int s = (c.fmt == kP010) ? 2 : 1;
  if (plane == 1) return (smax + 1) * 2 * s;
  if (c.fmt == kUyvy || c.fmt == kYuy2) return (smax + 1) * 4;
  return (c.crop_x + c.crop_w) * format_bytes(c.fmt);
}

}  // namespace

bool wb_format_valid(int fmt) {
  return fmt == kArgb8888 || fmt == kRgb565 || fmt == kUyvy || fmt == kYuy2 || fmt == kNv12 || fmt == kNv21 ||
         fmt == kP010;
}

int64_t wb_row_bytes(int fmt, int plane, int64_t width) {
  const int64_t pairs = (width + 1) / 2;
  switch (fmt) {
    case kArgb8888: return plane == 0 ? 4 * width : 0;
    case kRgb565: return plane == 0 ? 2 * width : 0;
    case kUyvy:
    case kYuy2: return plane == 0 ? 4 * pairs : 0;
    case kNv12:
    case kNv21: return plane == 0 ? width : 2 * pairs;
    case kP010: return plane == 0 ? 2 * width : 4 * pairs;
    default: return 0;
  }
}

// Formats

bool format_defined(int fmt) { return fmt >= 0 && fmt <= kP010; }

bool format_is_yuv(int fmt) { return fmt >= kUyvy && fmt <= kP010; }

bool format_two_plane(int fmt) { return fmt == kNv12 || fmt == kNv21 || fmt == kP010; }

int format_bytes(int fmt) {
  switch (fmt) {
    case kArgb8888:
    case kAbgr8888:
    case kRgba8888:
    case kBgra8888:
    case kArgb2101010:
      return 4;
    case kRgb888:
      return 3;
    case kRgb565:
    case kArgb1555:
    case kArgb4444:
    case kUyvy:
    case kYuy2:
    case kP010:
      return 2;
    default:
      return 1;
  }
}

bool format_rotatable(int fmt) { return format_defined(fmt) && fmt != kRgb888 && fmt != kUyvy && fmt != kYuy2; }

int tile_element(int fmt, int plane) {
  if (!format_rotatable(fmt)) return 0;
  if (plane == 1) {
    if (!format_two_plane(fmt)) return 0;
    return fmt == kP010 ? 4 : 2;
  }
  return format_bytes(fmt);
}

int tile_rows(int fmt, int plane) {
  const int e = tile_element(fmt, plane);
  return e ? 64 / e : 0;
}

int64_t tiled_offset(int fmt, int plane, uint32_t pitch, int64_t x, int64_t y) {
  const int64_t e = tile_element(fmt, plane);
  const int64_t t = tile_rows(fmt, plane);
  if (!e) return 0;
  return floor_div(y, t) * 128 * int64_t(pitch) + floor_div(x, 2) * 128 + (x & 1) * 64 + (y - floor_div(y, t) * t) * e;
}

int64_t LayerCfg::rotation_constant() const {
  const int64_t edge = rotation == 1 ? crop_y + crop_h - 1 : crop_x + crop_columns() - 1;
  return edge | 1;
}

int LayerCfg::planes() const {
  if (!format_defined(fmt)) return 0;
  return format_two_plane(fmt) ? 2 : 1;
}

// Bank decoding

OutputCfg decode_output(const uint32_t* w) {
  OutputCfg o;
  PortCfg& p = o.port;
  p.enable = w[0] & 1u;
  p.interlaced = (w[0] >> 1) & 1u;
  p.hsync_pol = (w[0] >> 2) & 1u;
  p.vsync_pol = (w[0] >> 3) & 1u;
  p.de_pol = (w[0] >> 4) & 1u;
  o.csc_en = (w[0] >> 5) & 1u;
  o.gamma_en = (w[0] >> 6) & 1u;
  o.dither = (w[0] >> 8) & 3u;
  p.hact = w[1] & 0xFFFF;
  p.htotal = w[1] >> 16;
  p.hsync_start = w[2] & 0xFFFF;
  p.hsync_end = w[2] >> 16;
  p.vact = w[3] & 0xFFFF;
  p.vtotal0 = w[3] >> 16;
  p.vsync_start = w[4] & 0xFFFF;
  p.vsync_end = w[4] >> 16;
  p.vtotal1 = w[5] & 0xFFFF;
  p.commit_line = w[6] & 0xFFFF;
  o.line_budget = w[7] & 0xFFFF;
  o.bg_color = w[8] & 0x3FFFFFFF;
  o.bg_alpha = w[9] & 0xFF;
  p.underflow_color = w[10] & 0x3FFFFFFF;
  o.csc = decode_csc(&w[11], &w[16]);
  p.crc_en = w[19] & 1u;
  p.crc_check_en = (w[19] >> 1) & 1u;
  p.freeze_en = (w[19] >> 2) & 1u;
  p.freeze_frames = (w[19] >> 8) & 0xFF;
  p.crc_x0 = w[20] & 0xFFFF;
  p.crc_x1 = w[20] >> 16;
  p.crc_y0 = w[21] & 0xFFFF;
  p.crc_y1 = w[21] >> 16;
  p.crc_expect = w[22];
  return o;
}

LayerCfg decode_layer(const uint32_t* w, int index) {
  LayerCfg c;
  c.index = index;
  c.graphics = index < 2;
  c.owner = w[0] & 3u;
  c.zorder = (w[0] >> 2) & 3u;
  c.field_fetch = (w[0] >> 4) & 1u;
  c.alpha_mode = (w[0] >> 5) & 3u;
  c.premult = (w[0] >> 7) & 1u;
  c.src_key_en = (w[0] >> 8) & 1u;
  c.dst_key_en = (w[0] >> 9) & 1u;
  c.global_alpha = (w[0] >> 16) & 0xFF;
  c.fmt = w[1] & 0x1F;
  c.rotation = (w[1] >> 12) & 3u;
  if (!c.graphics) {
    c.csc_en = (w[1] >> 8) & 1u;
    c.chroma_interp = (w[1] >> 9) & 1u;
    c.scale_en = (w[1] >> 10) & 1u;
  }
  c.base[0] = w[2];
  c.base[1] = w[3];
  c.pitch[0] = w[4] & 0xFFFF;
  c.pitch[1] = w[4] >> 16;
  c.crop_x = w[5] & 0xFFFF;
  c.crop_y = w[5] >> 16;
  c.crop_w = w[6] & 0xFFFF;
  c.crop_h = w[6] >> 16;
  c.win_x = sign_extend(w[7], 16);
  c.win_y = sign_extend(w[7] >> 16, 16);
  c.win_w = w[8] & 0xFFFF;
  c.win_h = w[8] >> 16;
  c.src_key = w[9] & 0xFFFFFF;
  c.dst_key = w[10] & 0xFFFFFF;
  c.fill_color = w[11] & 0x3FFFFFFF;
  for (int n = 0; n < 2; ++n) {
    c.ring[n].base = w[12 + n] & 0x3F;
    c.ring[n].size = (w[12 + n] >> 8) & 0x3F;
    c.ring[n].low = w[14 + n] & 0xFF;
    c.ring[n].high = (w[14 + n] >> 8) & 0xFF;
    c.ring[n].urgent = (w[14 + n] >> 16) & 0xFF;
  }
  c.fetch_budget = w[16] & 0xFFFFF;
  if (c.graphics) {
    c.hstep = 0x10000;
    c.vstep = 0x10000;
    c.csc = identity_csc();
  } else {
    c.hstep = w[17] & 0x7FFFF;
    c.vstep = w[18] & 0x7FFFF;
    c.hphase = sign_extend(w[19], 32);
    c.vphase = sign_extend(w[20], 32);
    c.csc = decode_csc(&w[21], &w[26]);
    c.y_range_en = w[29] & 1u;
    c.y_range = (w[29] >> 1) & 7u;
    c.uv_range_en = (w[29] >> 4) & 1u;
    c.uv_range = (w[29] >> 5) & 7u;
  }
  derive_image_crop(c);
  return c;
}

WbCfg decode_wb(const uint32_t* w) {
  WbCfg b;
  b.enable = w[0] & 1u;
  b.source = (w[0] >> 1) & 7u;
  b.csc_en = (w[0] >> 4) & 1u;
  b.scale_en = (w[0] >> 5) & 1u;
  b.fmt = w[1] & 0x1F;
  b.base[0] = w[2];
  b.base[1] = w[3];
  b.pitch[0] = w[4] & 0xFFFF;
  b.pitch[1] = w[4] >> 16;
  b.out_w = w[5] & 0xFFFF;
  b.out_h = w[5] >> 16;
  b.hstep = w[6] & 0x7FFFF;
  b.vstep = w[7] & 0x7FFFF;
  b.hphase = sign_extend(w[8], 32);
  b.vphase = sign_extend(w[9], 32);
  b.csc = decode_csc(&w[10], &w[15]);
  b.idle_cycles = w[18] & 0xFFFF;
  return b;
}

// Derived values

void derive_image_crop(LayerCfg& c) {
  if (!c.rotated()) {
    c.vcrop_x = c.crop_x;
    c.vcrop_y = c.crop_y;
    c.vcrop_w = c.crop_w;
    c.vcrop_h = c.crop_h;
    return;
  }
  const int64_t constant = c.rotation_constant();
  c.vcrop_w = c.crop_h;
  c.vcrop_h = c.crop_w;
  if (c.rotation == 1) {
    c.vcrop_x = constant - (c.crop_y + c.crop_h - 1);
    c.vcrop_y = c.crop_x & 1;
  } else {
    c.vcrop_x = c.crop_y & 1;
    c.vcrop_y = constant - (c.crop_x + c.crop_columns() - 1);
  }
}

namespace {

// Column and row offsets of a plane's lines and sample positions: line l is
// column l + F (90 degrees) or G - l (270 degrees), sample position k is row
// H - k or k + E
struct WalkTerms {
  int64_t f;
  int64_t g;
  int64_t h;
  int64_t e;
};

WalkTerms walk_terms(const LayerCfg& c, int plane) {
  const int64_t constant = c.rotation_constant();
  if (plane == 0) return {c.crop_x - c.vcrop_y, constant, constant, c.crop_y - c.vcrop_x};
  return {floor_div(c.crop_x, 2), (constant - 1) / 2, (constant - 1) / 2, floor_div(c.crop_y, 2)};
}

int64_t plane_column(const LayerCfg& c, const WalkTerms& w, int64_t line) {
  return c.rotation == 1 ? line + w.f : w.g - line;
}

int64_t plane_row(const LayerCfg& c, const WalkTerms& w, int64_t sample) {
  return c.rotation == 1 ? w.h - sample : sample + w.e;
}

// Strip walk of a used plane of a visible rotated layer
StripWalk strip_walk(const LayerCfg& c, int plane) {
  StripWalk walk;
  const int64_t e = tile_element(c.fmt, plane);
  const int64_t t = tile_rows(c.fmt, plane);
  if (!e || !c.vis || c.src_w <= 0 || c.src_h <= 0) return walk;

  // Find the first and last line and sample position of the plane
  int64_t l0;
  int64_t l1;
  int64_t k0;
  int64_t k1;
  if (plane == 0) {
    l0 = c.src_y;
    l1 = c.src_y + (c.field_fetch ? 2 * c.src_h : c.src_h) - 1;
    k0 = c.src_x;
    k1 = c.src_x + c.src_w - 1;
  } else {
    l0 = floor_div(c.src_y, 2);
    l1 = std::min(floor_div(c.src_y + c.src_h, 2), floor_div(c.vcrop_y + c.vcrop_h - 1, 2));
    k0 = floor_div(c.src_x, 2);
    k1 = std::min(floor_div(c.src_x + c.src_w, 2), floor_div(c.vcrop_x + c.vcrop_w - 1, 2));
  }

  // Map them to the plane's columns and rows
  const WalkTerms w = walk_terms(c, plane);
  const int64_t column0 = plane_column(c, w, l0);
  const int64_t column1 = plane_column(c, w, l1);
  const int64_t row0 = plane_row(c, w, k0);
  const int64_t row1 = plane_row(c, w, k1);
  const bool r90 = c.rotation == 1;
  walk.strip_first = floor_div(column0, 2);
  walk.strips = std::abs(floor_div(column1, 2) - walk.strip_first) + 1;
  walk.tile_first = floor_div(row0, t);
  walk.tiles = std::abs(floor_div(row1, t) - walk.tile_first) + 1;
  walk.line_first = r90 ? (column0 & 1) : 1 - (column0 & 1);
  walk.lines = l1 - l0 + 1;
  const int64_t in0 = row0 - floor_div(row0, t) * t;
  const int64_t in1 = row1 - floor_div(row1, t) * t;
  walk.head = (r90 ? t - 1 - in0 : in0) * e;
  walk.tail = (r90 ? in1 : t - 1 - in1) * e;
  return walk;
}

}  // namespace

void rotated_source(const LayerCfg& c, int plane, int64_t image_x, int64_t image_y, int64_t* x, int64_t* y) {
  const WalkTerms w = walk_terms(c, plane);
  *x = plane_column(c, w, image_y);
  *y = plane_row(c, w, image_x);
}

void derive_layer(LayerCfg& c, int64_t area_w, int64_t area_h, bool whole_window) {
  derive_image_crop(c);
  if (whole_window) {
    c.vis_x0 = 0;
    c.vis_x1 = c.win_w;
    c.vis_y0 = 0;
    c.vis_y1 = c.win_h;
  } else {
    c.vis_x0 = std::max<int64_t>(c.win_x, 0);
    c.vis_x1 = std::min<int64_t>(c.win_x + c.win_w, area_w);
    c.vis_y0 = std::max<int64_t>(c.win_y, 0);
    c.vis_y1 = std::min<int64_t>(c.win_y + c.win_h, area_h);
  }
  c.vis = c.vis_x0 < c.vis_x1 && c.vis_y0 < c.vis_y1;
  c.src_x = c.src_y = c.src_w = c.src_h = 0;
  c.src_hphase = c.src_vphase = 0;
  c.walk[0] = c.walk[1] = StripWalk();
  if (!c.vis) return;

  // Find the visible window columns and rows
  const int64_t origin_x = whole_window ? 0 : c.win_x;
  const int64_t origin_y = whole_window ? 0 : c.win_y;
  const int64_t j0 = c.vis_x0 - origin_x;
  const int64_t j1 = c.vis_x1 - origin_x - 1;
  const int64_t i0 = c.vis_y0 - origin_y;
  const int64_t i1 = c.vis_y1 - origin_y - 1;

  if (!c.scale_en) {
    c.src_x = c.vcrop_x + j0;
    c.src_w = j1 - j0 + 1;
    c.src_y = c.vcrop_y + (c.field_fetch ? 2 * i0 : i0);
    c.src_h = i1 - i0 + 1;
  } else {
    // Reach every source column and row that the visible pixels' taps use
    const int64_t p0 = c.hphase + j0 * int64_t(c.hstep);
    const int64_t p1 = c.hphase + j1 * int64_t(c.hstep);
    const int64_t a = std::max<int64_t>(0, (p0 >> 16) - 2);
    const int64_t b = std::min<int64_t>(c.vcrop_w - 1, (p1 >> 16) + 3);
    const int64_t q0 = c.vphase + i0 * int64_t(c.vstep);
    const int64_t q1 = c.vphase + i1 * int64_t(c.vstep);
    const int64_t av = std::max<int64_t>(0, (q0 >> 16) - 1);
    const int64_t bv = std::min<int64_t>(c.vcrop_h - 1, (q1 >> 16) + 2);
    if (a > b || av > bv) {
      c.vis = false;
      return;
    }
    c.src_x = c.vcrop_x + a;
    c.src_w = b - a + 1;
    c.src_hphase = p0 - a * 65536;
    c.src_y = c.vcrop_y + av;
    c.src_h = bv - av + 1;
    c.src_vphase = q0 - av * 65536;
  }

  // Walk the strips of each used plane of a rotated layer
  if (c.rotated()) {
    for (int n = 0; n < c.planes(); ++n) c.walk[n] = strip_walk(c, n);
  }
}

std::string Verdict::str() const {
  char text[96];
  std::snprintf(text, sizeof(text), "%s cause 0x%05x", good ? "good" : "bad", reject_cause());
  return text;
}

// Model state

Model::Model() { reset(0); }

void Model::reset(uint64_t cycle) {
  for (auto& bank : shadow_.out) {
    bank.fill(0);
    bank[9] = 0xFF;
    reset_csc_words(&bank[11]);
  }
  for (auto& bank : shadow_.layer) {
    bank.fill(0);
    bank[0] = 0x00FF0003;
    bank[17] = 0x10000;
    bank[18] = 0x10000;
    reset_csc_words(&bank[21]);
  }
  shadow_.wb.fill(0);
  shadow_.wb[6] = 0x10000;
  shadow_.wb[7] = 0x10000;
  reset_csc_words(&shadow_.wb[10]);

  go_ = 0;
  reject_cause_.fill(0);
  irq_enable_ = 0;
  qos_ = 0xF00;
  last_event_cycle_ = cycle;

  // Active banks take the reset values, so every one is disabled
  for (int k = 0; k < kOutputs; ++k) active_out_[k] = decode_output(shadow_.out[k].data());
  for (int l = 0; l < kLayers; ++l) active_layer_[l] = decode_layer(shadow_.layer[l].data(), l);
  active_wb_ = decode_wb(shadow_.wb.data());
  wb_running_ = wb_filled_;

  // No table has been copied since the reset
  copy_written_.fill(true);
  copy_runs_.clear();
}

OutputCfg Model::shadow_output(int k) const { return decode_output(shadow_.out[k].data()); }

LayerCfg Model::shadow_layer(int l) const { return decode_layer(shadow_.layer[l].data(), l); }

WbCfg Model::shadow_wb() const { return decode_wb(shadow_.wb.data()); }

uint32_t Model::active_owners() const {
  uint32_t value = 0;
  for (int l = 0; l < kLayers; ++l) value |= uint32_t(active_layer_[l].owner) << (2 * l);
  return value;
}

// APB

ApbResult Model::apb_write(uint32_t addr, uint32_t data, uint32_t strb, uint64_t cycle) {
  ApbResult r;
  r.data = 0;
  addr &= 0xFFFC;
  const uint32_t lanes = strobe_mask(strb);

  // Merge the strobed bytes into a shadow word
  auto shadow_write = [&](uint32_t& word, uint32_t mask) {
    const uint32_t m = mask & lanes;
    word = (word & ~m) | (data & m);
    last_event_cycle_ = cycle;
  };

  // Write a staging table entry, whole words only
  if (addr >= 0x1000) {
    bool mapped = false;
    if (addr < 0x1800) {
      mapped = true;
      if (strb != 0xF) {
        r.slverr = true;
        return r;
      }
      staging_clut_[(addr - 0x1000) >> 10][(addr & 0x3FF) >> 2] = data & 0xFFFFFF;
      copy_written_[(addr - 0x1000) >> 10] = true;
      clut_written_[(addr - 0x1000) >> 10][(addr & 0x3FF) >> 2] = true;
    } else if (addr >= 0x2000 && addr < 0x5000) {
      const int s = int((addr - 0x2000) >> 12);
      const int phase = int((addr >> 6) & 63);
      const uint32_t off = addr & 0x3F;
      const int16_t coef = int16_t(sign_extend(data, 10));
      if (off < 0x18) {
        mapped = true;
        if (strb != 0xF) {
          r.slverr = true;
          return r;
        }
        staging_scaler_[s].h[phase][off >> 2] = coef;
        copy_written_[size_t(2 + s)] = true;
        scaler_written_[s][phase][off >> 2] = true;
      } else if (off >= 0x20 && off < 0x30) {
        mapped = true;
        if (strb != 0xF) {
          r.slverr = true;
          return r;
        }
        staging_scaler_[s].v[phase][(off - 0x20) >> 2] = coef;
        copy_written_[size_t(2 + s)] = true;
        scaler_written_[s][phase][kScaleHTaps + ((off - 0x20) >> 2)] = true;
      }
    } else if ((addr >= 0x8000 && addr < 0xB000) || (addr >= 0xC000 && addr < 0xF000)) {
      mapped = true;
      if (strb != 0xF) {
        r.slverr = true;
        return r;
      }
      const int k = addr >= 0xC000 ? 1 : 0;
      const int channel = int(((addr - (k ? 0xC000 : 0x8000)) >> 12) & 3);
      staging_gamma_[k][channel][(addr & 0xFFF) >> 2] = uint16_t(data & 0xFFF);
      copy_written_[size_t(5 + k)] = true;
      gamma_written_[k][channel][(addr & 0xFFF) >> 2] = true;
    }
    if (!mapped) r.slverr = true;
    return r;
  }

  // Output banks
  if (addr >= kOutBase && addr < kLayerBase) {
    const int k = int((addr - kOutBase) / kBankStride);
    const int word = int((addr - kOutBase) % kBankStride) / 4;
    if (word >= kOutWords) {
      r.slverr = true;
      return r;
    }
    shadow_write(shadow_.out[k][word], kOutMask[word]);
    return r;
  }

  // Layer banks
  if (addr >= kLayerBase && addr < kWbBase) {
    const int l = int((addr - kLayerBase) / kBankStride);
    const int word = int((addr - kLayerBase) % kBankStride) / 4;
    const int words = l < 2 ? kGraphicsWords : kVideoWords;
    if (word >= words) {
      r.slverr = true;
      return r;
    }
    uint32_t mask = kLayerMask[word];
    if (word == 1 && l < 2) mask = 0x301F;
    shadow_write(shadow_.layer[l][word], mask);
    return r;
  }

  // Write-back bank
  if (addr >= kWbBase && addr < kWbBase + kBankStride) {
    const uint32_t off = addr - kWbBase;
    if (off == kWbStartOffset) return r;
    if (off / 4 >= uint32_t(kWbWords)) {
      r.slverr = true;
      return r;
    }
    shadow_write(shadow_.wb[off / 4], kWbMask[off / 4]);
    return r;
  }

  // Global registers
  switch (addr) {
    case kRegGo:
      go_ |= data & lanes & 7u;
      last_event_cycle_ = cycle;
      return r;
    case kRegIrqStatus:
    case kRegWbStatus:
      return r;
    case kRegIrqEnable:
      irq_enable_ = (irq_enable_ & ~(lanes & kIrqMask)) | (data & lanes & kIrqMask);
      return r;
    case kRegQos:
      qos_ = (qos_ & ~(lanes & 0xFFF)) | (data & lanes & 0xFFF);
      return r;
    case 0x030:
    case 0x034:
    case 0x040:
    case 0x044:
    case 0x048:
    case 0x04C:
    case 0x070:
    case 0x074:
    case 0x078:
    case 0x07C:
      return r;
    case kRegId:
    case kRegVersion:
    case kRegCommitStatus:
    case 0x010:
    case 0x014:
    case 0x018:
    case kRegActiveOwners:
    case 0x050:
    case 0x054:
    case 0x058:
    case 0x05C:
    default:
      r.slverr = true;
      return r;
  }
}

ApbResult Model::apb_read(uint32_t addr) const {
  ApbResult r;
  addr &= 0xFFFC;

  // Tables
  if (addr >= 0x1000) {
    if (addr < 0x1800) {
      r.data = staging_clut_[(addr - 0x1000) >> 10][(addr & 0x3FF) >> 2];
      if (!clut_written_[(addr - 0x1000) >> 10][(addr & 0x3FF) >> 2]) r.known = 0;
      return r;
    }
    if (addr >= 0x2000 && addr < 0x5000) {
      const int s = int((addr - 0x2000) >> 12);
      const int phase = int((addr >> 6) & 63);
      const uint32_t off = addr & 0x3F;
      if (off < 0x18) {
        r.data = uint32_t(staging_scaler_[s].h[phase][off >> 2]) & 0x3FF;
        if (!scaler_written_[s][phase][off >> 2]) r.known = 0;
        return r;
      }
      if (off >= 0x20 && off < 0x30) {
        r.data = uint32_t(staging_scaler_[s].v[phase][(off - 0x20) >> 2]) & 0x3FF;
        if (!scaler_written_[s][phase][kScaleHTaps + ((off - 0x20) >> 2)]) r.known = 0;
        return r;
      }
    } else if ((addr >= 0x8000 && addr < 0xB000) || (addr >= 0xC000 && addr < 0xF000)) {
      const int k = addr >= 0xC000 ? 1 : 0;
      const int channel = int(((addr - (k ? 0xC000 : 0x8000)) >> 12) & 3);
      r.data = staging_gamma_[k][channel][(addr & 0xFFF) >> 2];
      if (!gamma_written_[k][channel][(addr & 0xFFF) >> 2]) r.known = 0;
      return r;
    }
    r.slverr = true;
    return r;
  }

  // Banks
  if (addr >= kOutBase && addr < kLayerBase) {
    const int k = int((addr - kOutBase) / kBankStride);
    const int word = int((addr - kOutBase) % kBankStride) / 4;
    if (word >= kOutWords) {
      r.slverr = true;
      return r;
    }
    r.data = shadow_.out[k][word];
    return r;
  }
  if (addr >= kLayerBase && addr < kWbBase) {
    const int l = int((addr - kLayerBase) / kBankStride);
    const int word = int((addr - kLayerBase) % kBankStride) / 4;
    if (word >= (l < 2 ? kGraphicsWords : kVideoWords)) {
      r.slverr = true;
      return r;
    }
    r.data = shadow_.layer[l][word];
    return r;
  }
  if (addr >= kWbBase && addr < kWbBase + kBankStride) {
    const uint32_t off = addr - kWbBase;
    if (off == kWbStartOffset) return r;
    if (off / 4 >= uint32_t(kWbWords)) {
      r.slverr = true;
      return r;
    }
    r.data = shadow_.wb[off / 4];
    return r;
  }

  // Leave the registers that count hardware events unpredicted
  switch (addr) {
    case kRegId:
      r.data = kIdValue;
      return r;
    case kRegVersion:
      r.data = kVersionValue;
      return r;
    case kRegGo:
      r.data = go_;
      return r;
    case kRegRejectCause:
    case kRegRejectCause + 4:
    case kRegRejectCause + 8:
      r.data = reject_cause_[(addr - kRegRejectCause) / 4];
      return r;
    case kRegActiveOwners:
      r.data = active_owners();
      return r;
    case kRegIrqEnable:
      r.data = irq_enable_;
      return r;
    case kRegQos:
      r.data = qos_;
      return r;
    case kRegCommitStatus:
    case kRegIrqStatus:
    case kRegWbStatus:
    case 0x030:
    case 0x034:
    case 0x040:
    case 0x044:
    case 0x048:
    case 0x04C:
    case 0x050:
    case 0x054:
    case 0x058:
    case 0x05C:
    case 0x070:
    case 0x074:
    case 0x078:
    case 0x07C:
      r.known = 0;
      return r;
    default:
      r.slverr = true;
      return r;
  }
}

// Checker

void Model::check_layers(int owner, Verdict& v) const {
  const bool output_owner = owner < kOwnerWb;
  const OutputCfg out = output_owner ? shadow_output(owner) : OutputCfg();

  // Collect the used rings of the other owners' active and pending sets
  std::vector<RingCfg> others;
  for (int j = 0; j < kOwners; ++j) {
    if (j == owner) continue;
    for (int m = 0; m < kLayers; ++m) {
      const LayerCfg& act = active_layer_[m];
      if (act.owner == j) {
        for (int n = 0; n < act.planes(); ++n) others.push_back(act.ring[n]);
      }
      if (go_pending(j)) {
        const LayerCfg sh = shadow_layer(m);
        if (sh.owner == j) {
          for (int n = 0; n < sh.planes(); ++n) others.push_back(sh.ring[n]);
        }
      }
    }
  }

  auto fail = [&](int l, int rule) {
    v.rules |= 1u << rule;
    v.layers |= 1u << l;
  };

  for (int l = 0; l < kLayers; ++l) {
    if (!v.in_set[l]) continue;
    const LayerCfg& c = v.layer[l];
    const bool allowed = c.graphics ? (c.fmt <= kIndex8) : (format_defined(c.fmt) && c.fmt != kIndex8);
    const bool two_plane_420 = format_two_plane(c.fmt);

    // Format
    if (!allowed || (c.field_fetch && two_plane_420)) fail(l, 2);

    // Scale
    if (c.scale_en) {
      const bool steps_ok = c.hstep >= 0x1000 && c.hstep <= 0x40000 && c.vstep >= 0x1000 && c.vstep <= 0x40000;
      if (c.graphics || !steps_ok || c.field_fetch) fail(l, 3);
    } else if (c.win_w != c.vcrop_w || c.win_h != c.vcrop_h) {
      fail(l, 3);
    }

    // Check the used planes of any defined format, even one the layer may not
    // take. An undefined code uses no plane, so it fetches nothing and fails
    // rule 2 alone among the plane rules.
    const bool rotated = c.rotated();
    const uint32_t align = rotated ? 127u : 31u;
    for (int n = 0; n < c.planes(); ++n) {
      if (rotated) {
        const int64_t x_max = c.crop_x + c.crop_columns() - 1;
        const int64_t plane_x_max = n == 0 ? x_max : floor_div(x_max, 2);
        if (int64_t(c.pitch[n]) < floor_div(plane_x_max, 2) + 1) fail(l, 4);
      } else if (crop_row_end(c, n) > int64_t(c.pitch[n])) {
        fail(l, 4);
      }
      // The pitch of a tiled plane counts 128-byte units
      if ((c.base[n] & align) != 0 || (!rotated && (c.pitch[n] & align) != 0)) fail(l, 5);
    }

    // Rotation. A rotated layer of a format that cannot be rotated has no
    // strips, so it fails rule 12 and none of the rules that count strips.
    if (c.rotation == 2 || (rotated && c.planes() > 0 && !format_rotatable(c.fmt))) fail(l, 12);
    const bool strips = rotated && format_rotatable(c.fmt);

    // Fetch budget and line work of a visible layer
    if (c.vis && c.planes() > 0 && (!rotated || strips)) {
      const FetchPlan plan = fetch_plan(c, 0, false);
      v.fetch_bytes[l] = plan.bytes_per_line;
      if (plan.bytes_per_line > int64_t(c.fetch_budget)) fail(l, 6);
      const int64_t pass = rotated ? c.walk[0].tiles * tile_rows(c.fmt, 0) : c.src_w;
      int64_t work;
      if (c.graphics) {
        work = ceil_div(pass, 2);
      } else {
        const int64_t rows = c.scale_en ? ceil_div(c.vstep, 65536) : 1;
        const int64_t group = (c.fmt <= 4 || c.fmt == 8) ? 4 : 8;
        work = std::max(ceil_div(pass, group) * rows, ceil_div(c.vis_w(), 2));
      }
      v.line_work[l] = work;
      if (output_owner && work > out.line_budget) fail(l, 7);
    }

    // Window
    const int64_t crop_span = rotated ? c.crop_h : c.crop_w;
    const int64_t crop_right = rotated ? c.crop_x + c.crop_columns() : c.crop_x + c.crop_w;
    if (c.crop_w < 1 || c.crop_h < 1 || c.win_w < 1 || c.win_h < 1 || crop_span > 3840 || crop_right > 65535 ||
        c.crop_y + (c.field_fetch ? 2 : 1) * c.crop_h > 65535 || c.win_x + c.win_w > 32767 || c.win_y + c.win_h > 32767) {
      fail(l, 8);
    }

    // Strips
    if (strips && c.vis) {
      for (int n = 0; n < c.planes(); ++n) {
        if (int64_t(c.ring[n].size) * 2048 < 2 * 128 * c.walk[n].tiles) fail(l, 13);
      }
    }

    // Ownership
    const int active_owner = active_layer_[l].owner;
    if (active_owner != owner && active_owner != kOwnerNone) fail(l, 9);
    for (int m = 0; m < kLayers; ++m) {
      if (m != l && v.in_set[m] && v.layer[m].zorder == c.zorder) fail(l, 9);
    }

    // Rings and thresholds
    for (int n = 0; n < c.planes(); ++n) {
      const RingCfg& ring = c.ring[n];
      if (ring.size < 1 || ring.base + ring.size > kPbufSegments) fail(l, 10);
      for (int m = 0; m < kLayers; ++m) {
        if (!v.in_set[m]) continue;
        for (int p = 0; p < v.layer[m].planes(); ++p) {
          if (m == l && p == n) continue;
          if (rings_overlap(ring, v.layer[m].ring[p])) fail(l, 10);
        }
      }
      for (const RingCfg& other : others) {
        if (rings_overlap(ring, other)) fail(l, 10);
      }
      if (ring.low > ring.high || ring.high > 4 * ring.size || ring.urgent > ring.low) fail(l, 11);
    }
  }
}

Verdict Model::check_output_owner(int owner) const {
  Verdict v;
  const OutputCfg out = shadow_output(owner);
  const PortCfg& p = out.port;
  for (int l = 0; l < kLayers; ++l) {
    v.layer[l] = shadow_layer(l);
    v.in_set[l] = v.layer[l].owner == owner;
    if (v.in_set[l]) derive_layer(v.layer[l], p.hact, p.vact, false);
  }

  // Timing
  bool timing = (p.hact % 2 == 0) && (p.htotal % 2 == 0) && (p.hsync_start % 2 == 0) && (p.hsync_end % 2 == 0);
  timing = timing && p.hact >= 2 && p.hact <= 3840;
  timing = timing && p.htotal >= std::max(p.hact + 2, 128);
  timing = timing && p.hact <= p.hsync_start && p.hsync_start < p.hsync_end && p.hsync_end <= p.htotal;
  timing = timing && p.vact >= 1 && p.vact < p.vtotal0;
  timing = timing && p.vsync_start < p.vsync_end && p.vsync_end <= p.vtotal0;
  if (p.interlaced) timing = timing && p.vact < p.vtotal1 && p.htotal % 4 == 0;
  timing = timing && p.hact / 2 <= out.line_budget;
  if (!timing) v.rules |= 1u << 0;

  // Commit line
  const int c = p.commit_line;
  bool line_ok;
  if (p.interlaced) {
    line_ok = p.vtotal0 + p.vact <= c && c <= p.vtotal0 + p.vtotal1 - 4 && c - p.vtotal1 >= p.vact;
  } else {
    line_ok = p.vact <= c && c <= p.vtotal0 - 4;
  }
  if (!line_ok) v.rules |= 1u << 1;

  // The output's own rules apply only while it is enabled
  if (!p.enable) v.rules = 0;

  check_layers(owner, v);
  v.good = v.reject_cause() == 0;
  return v;
}

Verdict Model::check_wb_owner() const {
  Verdict v;
  const WbCfg wb = shadow_wb();
  for (int l = 0; l < kLayers; ++l) {
    v.layer[l] = shadow_layer(l);
    v.in_set[l] = v.layer[l].owner == kOwnerWb;
    if (v.in_set[l]) derive_layer(v.layer[l], 0, 0, true);
  }

  // Find the source and the size it delivers
  int64_t source_w = -1;
  int64_t source_h = -1;
  bool source_ok = false;
  if (wb.source <= 1) {
    // An output with GO pending is judged on its shadow bank
    const OutputCfg out = go_pending(wb.source) ? shadow_output(wb.source) : active_out_[wb.source];
    source_ok = out.port.enable;
    source_w = out.port.hact;
    source_h = out.port.vact;
  } else if (wb.source <= 5) {
    const LayerCfg& layer = v.layer[wb.source - 2];
    source_ok = layer.owner == kOwnerWb;
    source_w = layer.win_w;
    source_h = layer.win_h;
  }
  if (!source_ok) v.rules |= 1u << 0;

  // Format
  if (!wb_format_valid(wb.fmt)) v.rules |= 1u << 2;

  // Steps or size; the scaler and the packer hold rows of 3840 pixels at most
  if (wb.out_w > 3840) v.rules |= 1u << 3;
  if (wb.scale_en) {
    if (wb.hstep < 0x1000 || wb.hstep > 0x40000 || wb.vstep < 0x1000 || wb.vstep > 0x40000) v.rules |= 1u << 3;
    if (source_w > 3840) v.rules |= 1u << 3;
  } else if (source_w < 0 || wb.out_w != source_w || wb.out_h != source_h) {
    v.rules |= 1u << 3;
  }

  // Check the row against the pitch. A format that write-back does not take
  // has no write-back row, so only the alignment is checked for it.
  if (wb_format_valid(wb.fmt)) {
    for (int n = 0; n < 2; ++n) {
      if (wb_row_bytes(wb.fmt, n, wb.out_w) > int64_t(wb.pitch[n])) v.rules |= 1u << 4;
    }
  }
  const int planes = format_two_plane(wb.fmt) ? 2 : 1;
  for (int n = 0; n < planes; ++n) {
    if ((wb.base[n] & 31u) != 0 || (wb.pitch[n] & 31u) != 0) v.rules |= 1u << 5;
  }

  // Write-back's own rules apply only while it is enabled
  if (!wb.enable) v.rules = 0;

  check_layers(kOwnerWb, v);
  v.good = v.reject_cause() == 0;
  return v;
}

Verdict Model::check(int owner) const { return owner == kOwnerWb ? check_wb_owner() : check_output_owner(owner); }

// Commit

void Model::commit(int owner) {
  Verdict v = check(owner);
  if (owner < kOwnerWb) {
    active_out_[owner] = shadow_output(owner);
    active_gamma_[owner] = staging_gamma_[owner];
    active_gamma_written_[owner] = gamma_written_[owner];
  } else {
    active_wb_ = shadow_wb();
    active_scaler_[2] = staging_scaler_[2];
    wb_filled_ = 1 - wb_running_;
    wb_copy_[size_t(wb_filled_)] = staging_scaler_[2];
    wb_copy_written_[size_t(wb_filled_)] = scaler_written_[2];
  }
  for (int l = 0; l < kLayers; ++l) {
    if (v.in_set[l]) {
      active_layer_[l] = v.layer[l];
      if (l < 2) {
        active_clut_[l] = staging_clut_[l];
        active_clut_written_[l] = clut_written_[l];
      } else {
        active_scaler_[l - 2] = staging_scaler_[l - 2];
        active_scaler_written_[l - 2] = scaler_written_[l - 2];
      }
    } else if (active_layer_[l].owner == owner) {
      active_layer_[l].owner = kOwnerNone;
    }
  }
}

Model::Outcome Model::commit_point(int owner, uint64_t cycle, Verdict* verdict) {
  if (!go_pending(owner)) return Outcome::kNoGo;
  const Verdict v = check(owner);
  if (verdict) *verdict = v;
  go_ &= ~(1u << owner);
  last_event_cycle_ = cycle;
  if (v.good) {
    start_copies(owner, cycle, v);
    commit(owner);
    return Outcome::kCommitted;
  }
  reject_cause_[owner] = v.reject_cause();
  return Outcome::kRejected;
}

std::array<Model::Outcome, kOwners> Model::commit_points(uint32_t owners, uint64_t cycle) {
  std::array<Outcome, kOwners> result{};
  std::array<Verdict, kOwners> verdicts{};
  for (int o = 0; o < kOwners; ++o) {
    result[o] = Outcome::kNoGo;
    if (((owners >> o) & 1u) && go_pending(o)) verdicts[o] = check(o);
  }
  for (int o = 0; o < kOwners; ++o) {
    if (!((owners >> o) & 1u) || !go_pending(o)) continue;
    if (verdicts[o].good) {
      start_copies(o, cycle, verdicts[o]);
      commit(o);
      result[o] = Outcome::kCommitted;
    } else {
      reject_cause_[o] = verdicts[o].reject_cause();
      result[o] = Outcome::kRejected;
    }
  }
  for (int o = 0; o < kOwners; ++o) {
    if (result[o] != Outcome::kNoGo) go_ &= ~(1u << o);
  }
  if (owners) last_event_cycle_ = cycle;
  return result;
}

// Table copies

uint64_t Model::copy_length(int table) {
  if (table < 2) return uint64_t(kClutDepth);
  if (table < 5) return 641;
  return uint64_t(kGammaDepth);
}

// Copies of a commit in cycle c run in cycles c + 1 to c + L. A table is
// copied when written since its last copy started, when its copy still runs
// (which restarts it), and write-back's scaler at every write-back commit.
void Model::start_copies(int owner, uint64_t cycle, const Verdict& v) {
  std::array<bool, 7> in_set{};
  in_set[size_t(owner == kOwnerWb ? 4 : 5 + owner)] = true;
  for (int l = 0; l < kLayers; ++l) {
    if (v.in_set[l]) in_set[size_t(l)] = true;
  }
  for (int t = 0; t < 7; ++t) {
    if (!in_set[size_t(t)]) continue;
    CopyRun* running = nullptr;
    for (auto& run : copy_runs_) {
      if (run.table == t && run.first <= cycle && cycle <= run.last) running = &run;
    }
    if (!copy_written_[size_t(t)] && !running && t != 4) continue;
    copy_written_[size_t(t)] = false;
    if (running) running->last = cycle;
    CopyRun run;
    run.table = t;
    run.owner = owner;
    run.first = cycle + 1;
    run.last = cycle + copy_length(t);
    copy_runs_.push_back(run);
  }

  // Forget runs long over
  std::vector<CopyRun> kept;
  for (const auto& run : copy_runs_) {
    if (run.last + 4 * kGammaDepth >= cycle) kept.push_back(run);
  }
  copy_runs_ = std::move(kept);
}

bool Model::copy_running(int owner, uint64_t cycle) const {
  for (const auto& run : copy_runs_) {
    if (run.owner == owner && run.first <= cycle && cycle <= run.last) return true;
  }
  return false;
}

uint64_t Model::copies_idle(int owner, uint64_t from) const {
  uint64_t d = from + 1;
  bool moved = true;
  while (moved) {
    moved = false;
    for (const auto& run : copy_runs_) {
      if (run.owner == owner && run.first <= d && d <= run.last) {
        d = run.last + 1;
        moved = true;
      }
    }
  }
  return d;
}

}  // namespace mdp
