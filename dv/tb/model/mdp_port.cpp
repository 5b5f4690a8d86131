// Murree-DPU reference model: port timing, fetch and output checks

#include <algorithm>
#include <cstdio>

#include "mdp_model.h"

namespace mdp {

namespace {

int64_t floor_half(int64_t a) { return a >= 0 ? a / 2 : -((1 - a) / 2); }

int64_t ceil_div(int64_t a, int64_t b) { return (a + b - 1) / b; }

int64_t floor_div(int64_t a, int64_t b) { return a >= 0 ? a / b : -((-a + b - 1) / b); }

// Walk the strips of a tiled plane, one burst of four beats per tile
void add_strips(PlaneFetch& plane, const LayerCfg& c, const StripWalk& walk, bool list) {
  if (!list) return;
  const int64_t strip_step = c.rotation == 1 ? 1 : -1;
  const int64_t tile_step = c.rotation == 1 ? -1 : 1;
  for (int64_t s = 0; s < walk.strips; ++s) {
    const int64_t tx = walk.strip_first + s * strip_step;
    for (int64_t t = 0; t < walk.tiles; ++t) {
      const int64_t ty = walk.tile_first + t * tile_step;
      const uint32_t addr = uint32_t(int64_t(plane.base) + ty * int64_t(plane.pitch) + tx * 128);
      for (int b = 0; b < 4; ++b) plane.beats.push_back(addr + 32u * uint32_t(b));
      plane.bursts.push_back({addr, 4});
    }
  }
}

// Fetch of a rotated layer: strips instead of rows, and the window as tiles
FetchPlan rotated_fetch_plan(const LayerCfg& c, bool list) {
  FetchPlan plan;
  const int64_t x_max = c.crop_x + c.crop_columns() - 1;
  const int64_t y_max = c.crop_y + c.crop_h - 1;
  const int64_t rows0 = c.scale_en ? ceil_div(c.vstep, 65536) : 1;
  for (int n = 0; n < c.planes(); ++n) {
    PlaneFetch& p = plan.plane[n];
    const StripWalk& walk = c.walk[n];
    const int64_t t = tile_rows(c.fmt, n);
    p.used = true;
    p.tiled = true;
    p.base = c.base[n];
    p.pitch = 128 * c.pitch[n];
    const int64_t x0 = n == 0 ? c.crop_x : floor_div(c.crop_x, 2);
    const int64_t x1 = n == 0 ? x_max : floor_div(x_max, 2);
    const int64_t y0 = n == 0 ? c.crop_y : floor_div(c.crop_y, 2);
    const int64_t y1 = n == 0 ? y_max : floor_div(y_max, 2);
    p.tile_x0 = floor_div(x0, 2);
    p.tile_x1 = floor_div(x1, 2);
    p.tile_y0 = floor_div(y0, t);
    p.tile_y1 = floor_div(y1, t);
    p.window_lo = uint32_t(int64_t(p.base) + p.tile_y0 * int64_t(p.pitch) + p.tile_x0 * 128);
    p.window_hi = uint32_t(int64_t(p.base) + p.tile_y1 * int64_t(p.pitch) + (p.tile_x1 + 1) * 128);
    add_strips(p, c, walk, list);

    // Charge each strip over the two lines it serves, or one with FIELD_FETCH
    p.rows_per_line = n == 0 ? rows0 : ceil_div(rows0, 2);
    p.row_beats = (c.field_fetch ? 4 : 2) * walk.tiles;
    plan.bytes_per_line += 32 * p.row_beats * p.rows_per_line;
  }
  return plan;
}

// Add the beats of one row, split into bursts
void add_row(PlaneFetch& plane, int64_t row_addr, int64_t start, int64_t end, bool list) {
  if (end <= start) return;
  const int64_t first = (row_addr + start) & ~int64_t(31);
  const int64_t last = (row_addr + end - 1) & ~int64_t(31);
  plane.row_beats = std::max(plane.row_beats, (last - first) / 32 + 1);
  if (!list) return;
  for (int64_t beat = first; beat <= last; beat += 32) {
    plane.beats.push_back(uint32_t(beat));
    const bool joins = !plane.bursts.empty() && beat != first && (beat % 128) != 0 && plane.bursts.back().beats < 4;
    if (joins) {
      ++plane.bursts.back().beats;
    } else {
      plane.bursts.push_back({uint32_t(beat), 1});
    }
  }
}

}  // namespace

// Port timing

bool PortTiming::vsync_asserted(int field, int64_t q) const {
  const int64_t half = cfg_.htotal / 2;
  auto range_hit = [&](int f, int64_t position) {
    const int64_t offset = cfg_.hsync_start / 2 + (f == 1 ? cfg_.htotal / 4 : 0);
    const int64_t start = int64_t(cfg_.vsync_start) * half + offset;
    const int64_t end = int64_t(cfg_.vsync_end) * half + offset;
    return start <= position && position < end;
  };
  if (range_hit(field, q)) return true;

  // Take the part of the previous field's range that wraps into this one
  const int previous = cfg_.interlaced ? 1 - field : 0;
  const int64_t previous_length = int64_t(lines(previous)) * half;
  return range_hit(previous, q + previous_length);
}

PortPair PortTiming::at(int field, int line, int pair) const {
  PortPair out;
  const bool active = pair < cfg_.hact / 2 && line < cfg_.vact;
  const bool hsync = cfg_.hsync_start / 2 <= pair && pair < cfg_.hsync_end / 2;
  const int64_t position = int64_t(line) * (cfg_.htotal / 2) + pair;
  const bool vsync = vsync_asserted(field, position);
  out.hsync = hsync == cfg_.hsync_pol;
  out.vsync = vsync == cfg_.vsync_pol;
  out.de = active == cfg_.de_pol;
  out.field = cfg_.interlaced && field == 1;
  out.active = active;
  if (active) {
    out.x = 2 * pair;
    out.y = line;
  }
  return out;
}

void PortTiming::frame_line_position(int frame_line, int* field, int* line) const {
  if (cfg_.interlaced && frame_line >= cfg_.vtotal0) {
    *field = 1;
    *line = frame_line - cfg_.vtotal0;
  } else {
    *field = 0;
    *line = frame_line;
  }
}

int PortTiming::field1_start_frame_line() const { return cfg_.interlaced ? cfg_.commit_line - cfg_.vtotal1 : -1; }

// Fetch

bool burst_in_window(const PlaneFetch& plane, uint32_t addr, int beats) {
  if (!plane.tiled) return addr >= plane.window_lo && uint64_t(addr) + 32u * uint32_t(beats) <= plane.window_hi;
  if (beats != 4 || addr < plane.base) return false;
  const int64_t offset = int64_t(addr) - int64_t(plane.base);
  const int64_t ty = plane.pitch ? offset / int64_t(plane.pitch) : 0;
  const int64_t in_row = offset - ty * int64_t(plane.pitch);
  if (in_row % 128 != 0) return false;
  const int64_t tx = in_row / 128;
  return plane.tile_x0 <= tx && tx <= plane.tile_x1 && plane.tile_y0 <= ty && ty <= plane.tile_y1;
}

FetchPlan fetch_plan(const LayerCfg& c, int parity, bool list) {
  FetchPlan plan;
  if (!c.enabled() || !c.vis || !format_defined(c.fmt) || c.src_w <= 0 || c.src_h <= 0) return plan;
  if (c.rotated()) {
    if (!format_rotatable(c.fmt)) return plan;
    return rotated_fetch_plan(c, list);
  }
  const int s = c.fmt == kP010 ? 2 : 1;
  const int64_t smax = floor_half(c.crop_x + c.crop_w - 1);
  const int64_t rmax = floor_half(c.crop_y + c.crop_h - 1);
  const int64_t cs0 = floor_half(c.src_x);
  const int64_t cs1 = std::min(floor_half(c.src_x + c.src_w), smax);

  // Find the needed bytes of a row and of the whole crop
  int64_t start0;
  int64_t end0;
  int64_t crop_end0;
  if (c.fmt == kUyvy || c.fmt == kYuy2) {
    start0 = 4 * cs0;
    end0 = 4 * (cs1 + 1);
    crop_end0 = 4 * (smax + 1);
  } else {
    const int bpp = format_bytes(c.fmt);
    start0 = c.src_x * bpp;
    end0 = (c.src_x + c.src_w) * bpp;
    crop_end0 = (c.crop_x + c.crop_w) * bpp;
  }

  // Walk the rows of plane 0
  PlaneFetch& p0 = plan.plane[0];
  p0.used = true;
  p0.window_lo = uint32_t(int64_t(c.base[0]) + c.crop_y * c.pitch[0]);
  const int64_t crop_rows = c.field_fetch ? 2 * c.crop_h : c.crop_h;
  p0.window_hi =
      uint32_t(int64_t(c.base[0]) + (c.crop_y + crop_rows - 1) * c.pitch[0] + ((crop_end0 + 31) & ~int64_t(31)));
  int64_t first_row = -1;
  int64_t last_row = -1;
  for (int64_t r = 0; r < c.src_h; ++r) {
    const int64_t y = c.field_fetch ? c.src_y + 2 * r + parity : c.src_y + r;
    if (first_row < 0) first_row = y;
    last_row = y;
    add_row(p0, int64_t(c.base[0]) + y * c.pitch[0], start0, end0, list);
  }
  p0.rows_per_line = c.scale_en ? ceil_div(c.vstep, 65536) : 1;
  plan.bytes_per_line = 32 * p0.row_beats * p0.rows_per_line;

  // Walk the chroma rows of 4:2:0 formats
  if (format_two_plane(c.fmt)) {
    PlaneFetch& p1 = plan.plane[1];
    p1.used = true;
    const int64_t crop_end1 = (smax + 1) * 2 * s;
    p1.window_lo = uint32_t(int64_t(c.base[1]) + floor_half(c.crop_y) * c.pitch[1]);
    p1.window_hi = uint32_t(int64_t(c.base[1]) + rmax * c.pitch[1] + ((crop_end1 + 31) & ~int64_t(31)));
    const int64_t cr0 = floor_half(first_row);
    const int64_t cr1 = std::min(floor_half(last_row + 1), rmax);
    for (int64_t r = cr0; r <= cr1; ++r) {
      add_row(p1, int64_t(c.base[1]) + r * c.pitch[1], cs0 * 2 * s, (cs1 + 1) * 2 * s, list);
    }
    p1.rows_per_line = ceil_div(p0.rows_per_line, 2);
    plan.bytes_per_line += 32 * p1.row_beats * p1.rows_per_line;
  }
  return plan;
}

// Output checks

FrameCheck check_frame(const Frame& expected, const Frame& captured, uint32_t underflow_color) {
  FrameCheck result;
  char text[160];
  if (expected.width != captured.width || expected.height != captured.height) {
    result.ok = false;
    std::snprintf(text, sizeof(text), "size %dx%d, expected %dx%d", captured.width, captured.height, expected.width,
                  expected.height);
    result.message = text;
    return result;
  }
  for (int y = 0; y < expected.height; ++y) {
    int x = 0;
    while (x < expected.width && captured.at(x, y) == expected.at(x, y)) ++x;
    const int prefix = x;
    for (; x < expected.width; ++x) {
      if (captured.at(x, y) != underflow_color) {
        if (result.ok) {
          result.ok = false;
          result.first_bad_line = y;
          result.first_bad_x = x;
          std::snprintf(text, sizeof(text), "line %d pixel %d: 0x%08x, expected 0x%08x or underflow after %d pixels", y,
                        x, captured.at(x, y), expected.at(x, y), prefix);
          result.message = text;
        }
        break;
      }
    }
    result.underflow_pixels += expected.width - prefix;
  }
  return result;
}

uint32_t crc_region(const Frame& frame, const PortCfg& port) {
  uint32_t crc = 0xFFFFFFFFu;
  const int y1 = std::min(port.crc_y1, frame.height);
  const int x1 = std::min(port.crc_x1, frame.width);
  for (int y = port.crc_y0; y < y1; ++y) {
    for (int x = port.crc_x0; x < x1; ++x) {
      const uint32_t value = frame.at(x, y);
      for (int b = 0; b < 4; ++b) {
        crc ^= (value >> (8 * b)) & 0xFFu;
        for (int bit = 0; bit < 8; ++bit) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
      }
    }
  }
  return ~crc;
}

MonitorResult MonitorState::frame(const Frame& frame, const PortCfg& port, int parity) {
  MonitorResult result;
  if (!port.crc_en) {
    clear();
    return result;
  }
  const int field = port.interlaced ? (parity & 1) : 0;
  result.valid = true;
  result.crc = crc_region(frame, port);
  result.repeated = has_last_[field] && last_[field] == result.crc;
  has_last_[field] = true;
  last_[field] = result.crc;

  // Run of repeated results, FROZEN once per run
  if (result.repeated) {
    run_ = std::min(run_ + 1, 255);
  } else {
    run_ = 0;
    raised_ = false;
  }
  result.run = run_;
  if (port.freeze_en && port.freeze_frames != 0 && run_ >= port.freeze_frames && !raised_) {
    result.frozen = true;
    raised_ = true;
  }
  result.mismatch = port.crc_check_en && result.crc != port.crc_expect;
  return result;
}

void MonitorState::clear() {
  has_last_ = {};
  run_ = 0;
  raised_ = false;
}

}  // namespace mdp
