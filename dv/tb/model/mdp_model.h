// Murree-DPU reference model

#ifndef MDP_MODEL_H
#define MDP_MODEL_H

#include <array>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

namespace mdp {

// Sizes
constexpr int kOutputs = 2;
constexpr int kLayers = 4;
constexpr int kOwners = 3;
constexpr int kOwnerOut0 = 0;
constexpr int kOwnerOut1 = 1;
constexpr int kOwnerWb = 2;
constexpr int kOwnerNone = 3;
constexpr int kCompMax = 4095;
constexpr int kPbufSegments = 48;
constexpr uint32_t kCheckLatency = 256;
constexpr int kScalePhases = 64;
constexpr int kScaleHTaps = 6;
constexpr int kScaleVTaps = 4;
constexpr int kScalers = 3;  // V0, V1, write-back
constexpr int kClutDepth = 256;
constexpr int kGammaDepth = 1024;

// Pixel formats
enum Format : int {
  kArgb8888 = 0,
  kAbgr8888 = 1,
  kRgba8888 = 2,
  kBgra8888 = 3,
  kRgb888 = 4,
  kRgb565 = 5,
  kArgb1555 = 6,
  kArgb4444 = 7,
  kArgb2101010 = 8,
  kIndex8 = 9,
  kUyvy = 10,
  kYuy2 = 11,
  kNv12 = 12,
  kNv21 = 13,
  kP010 = 14,
};

bool format_defined(int fmt);
bool format_is_yuv(int fmt);
bool format_two_plane(int fmt);
int format_bytes(int fmt);  // bytes per pixel of plane 0 (packed and luma)
// Tiled surfaces: element bytes e and rows per tile T of a plane, 0 for a
// format that cannot be rotated or a plane it does not have
bool format_rotatable(int fmt);
int tile_element(int fmt, int plane);
int tile_rows(int fmt, int plane);
// Byte offset from BASEp of element (x, y) of a tiled plane
int64_t tiled_offset(int fmt, int plane, uint32_t pitch, int64_t x, int64_t y);

// Pixel between the stages: alpha and c0, c1, c2 of 12 bits (c0 R or Cr,
// c1 G or Y, c2 B or Cb)
struct Pixel {
  uint16_t a = 0;
  uint16_t c0 = 0;
  uint16_t c1 = 0;
  uint16_t c2 = 0;
  bool premult = false;
  bool operator==(const Pixel& other) const;
  bool operator!=(const Pixel& other) const { return !(*this == other); }
  std::string str() const;
};

// Port value {c0, c1, c2} of 10 bits each
inline uint32_t port_value(int c0, int c1, int c2) {
  return (uint32_t(c0 & 0x3FF) << 20) | (uint32_t(c1 & 0x3FF) << 10) | uint32_t(c2 & 0x3FF);
}

// A rectangle of pixels in raster order
struct Image {
  int width = 0;
  int height = 0;
  std::vector<Pixel> pixels;
  Image() = default;
  Image(int w, int h) : width(w), height(h), pixels(size_t(w) * size_t(h)) {}
  Pixel& at(int x, int y) { return pixels[size_t(y) * size_t(width) + size_t(x)]; }
  const Pixel& at(int x, int y) const { return pixels[size_t(y) * size_t(width) + size_t(x)]; }
};

// A port frame or field: HACT x VACT port values
struct Frame {
  int width = 0;
  int height = 0;
  std::vector<uint32_t> pixels;
  Frame() = default;
  Frame(int w, int h) : width(w), height(h), pixels(size_t(w) * size_t(h)) {}
  uint32_t& at(int x, int y) { return pixels[size_t(y) * size_t(width) + size_t(x)]; }
  uint32_t at(int x, int y) const { return pixels[size_t(y) * size_t(width) + size_t(x)]; }
};

// Memory that the fetch reads, one byte at a time
class Memory {
 public:
  virtual ~Memory() = default;
  virtual uint8_t read8(uint32_t addr) const = 0;
};

// Memory image of one contiguous range; bytes outside it read as 0
class MemoryImage : public Memory {
 public:
  MemoryImage(uint32_t base, size_t size) : base_(base), bytes_(size, 0) {}
  uint8_t read8(uint32_t addr) const override;
  void write8(uint32_t addr, uint8_t value);
  void write16(uint32_t addr, uint16_t value);
  void write32(uint32_t addr, uint32_t value);
  uint32_t base() const { return base_; }
  size_t size() const { return bytes_.size(); }
  uint8_t* data() { return bytes_.data(); }

 private:
  uint32_t base_;
  std::vector<uint8_t> bytes_;
};

// Memory given by a callback
class MemoryFunction : public Memory {
 public:
  explicit MemoryFunction(std::function<uint8_t(uint32_t)> read) : read_(std::move(read)) {}
  uint8_t read8(uint32_t addr) const override { return read_(addr); }

 private:
  std::function<uint8_t(uint32_t)> read_;
};

// Decoded banks

struct Csc {
  int32_t coef[3][3];  // 16-bit signed, 12 fraction bits
  int32_t in_off[3];   // 13-bit signed
  int32_t out_off[3];
};

struct RingCfg {
  int base = 0;  // 2 KB segments
  int size = 0;
  int low = 0;  // 512-byte units
  int high = 0;
  int urgent = 0;
};

struct PortCfg {
  bool enable = false;
  bool interlaced = false;
  bool hsync_pol = false;
  bool vsync_pol = false;
  bool de_pol = false;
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
  uint32_t underflow_color = 0;
  bool crc_en = false;
  bool crc_check_en = false;
  bool freeze_en = false;
  int freeze_frames = 0;
  int crc_x0 = 0;
  int crc_x1 = 0;
  int crc_y0 = 0;
  int crc_y1 = 0;
  uint32_t crc_expect = 0;
};

struct OutputCfg {
  PortCfg port;
  bool csc_en = false;
  bool gamma_en = false;
  int dither = 0;  // 0 none, 1 to 6 bits, 2 to 8 bits, 3 to 10 bits
  int line_budget = 0;
  uint32_t bg_color = 0;
  int bg_alpha = 0;
  Csc csc;
};

// Strip walk of one plane of a rotated layer
struct StripWalk {
  int64_t strip_first = 0;  // tile column of the first strip walked
  int64_t strips = 0;
  int64_t tile_first = 0;  // tile row of the first tile walked in each strip
  int64_t tiles = 0;
  int64_t line_first = 0;  // 1 when the first line is the second column of its strip in walk order
  int64_t lines = 0;
  int64_t head = 0;  // bytes skipped before the first sample of a pass
  int64_t tail = 0;  // and after its last one
};

struct LayerCfg {
  int index = 0;
  bool graphics = true;
  int owner = kOwnerNone;
  int zorder = 0;
  bool field_fetch = false;
  int alpha_mode = 0;
  bool premult = false;
  bool src_key_en = false;
  bool dst_key_en = false;
  int global_alpha = 0;
  int fmt = 0;
  bool csc_en = false;
  bool chroma_interp = false;
  bool scale_en = false;
  int rotation = 0;  // FORMAT.ROTATION code
  uint32_t base[2] = {0, 0};
  uint32_t pitch[2] = {0, 0};
  int64_t crop_x = 0;
  int64_t crop_y = 0;
  int64_t crop_w = 0;
  int64_t crop_h = 0;
  int64_t win_x = 0;  // signed
  int64_t win_y = 0;
  int64_t win_w = 0;
  int64_t win_h = 0;
  uint32_t src_key = 0;
  uint32_t dst_key = 0;
  uint32_t fill_color = 0;
  RingCfg ring[2];
  uint32_t fetch_budget = 0;
  uint32_t hstep = 0;
  uint32_t vstep = 0;
  int64_t hphase = 0;  // signed, 16 fraction bits
  int64_t vphase = 0;
  Csc csc;
  bool y_range_en = false;
  int y_range = 0;
  bool uv_range_en = false;
  int uv_range = 0;

  // Derived by the checker (positions in the owner's active area). The crop
  // of the image is the rotated image's for a rotated layer, else the crop.
  int64_t vcrop_x = 0;
  int64_t vcrop_y = 0;
  int64_t vcrop_w = 0;
  int64_t vcrop_h = 0;
  bool vis = false;
  int64_t vis_x0 = 0;
  int64_t vis_x1 = 0;
  int64_t vis_y0 = 0;
  int64_t vis_y1 = 0;
  int64_t src_x = 0;
  int64_t src_y = 0;
  int64_t src_w = 0;
  int64_t src_h = 0;
  int64_t src_hphase = 0;
  int64_t src_vphase = 0;
  StripWalk walk[2];  // used planes of a visible rotated layer

  bool enabled() const { return owner != kOwnerNone; }
  bool rotated() const { return rotation == 1 || rotation == 3; }
  // Surface columns of the crop (n_c), and the odd constant C (90 degrees) or C' (270 degrees)
  int64_t crop_columns() const { return field_fetch ? 2 * crop_w : crop_w; }
  int64_t rotation_constant() const;
  int planes() const;  // used planes of an enabled layer: 1 or 2
  int64_t vis_w() const { return vis ? vis_x1 - vis_x0 : 0; }
  int64_t vis_h() const { return vis ? vis_y1 - vis_y0 : 0; }
};

struct WbCfg {
  bool enable = false;
  int source = 0;  // 0 blender 0, 1 blender 1, 2 to 5 layer 0 to 3
  int fmt = 0;
  bool csc_en = false;
  bool scale_en = false;
  uint32_t base[2] = {0, 0};
  uint32_t pitch[2] = {0, 0};
  int out_w = 0;
  int out_h = 0;
  uint32_t hstep = 0;
  uint32_t vstep = 0;
  int64_t hphase = 0;
  int64_t vphase = 0;
  Csc csc;
  int idle_cycles = 0;
};

// Scaler coefficients of one instance, 10-bit signed, 8 fraction bits
struct ScalerTable {
  int16_t h[kScalePhases][kScaleHTaps];
  int16_t v[kScalePhases][kScaleVTaps];
};
// Entries of one scaler instance written since power-up: the horizontal taps, then the vertical ones
using ScalerWritten = std::array<std::array<bool, kScaleHTaps + kScaleVTaps>, kScalePhases>;
// First entry that a scaled image of out_w x out_h takes from an unwritten
// phase, described, or an empty string
std::string unwritten_scaler_entry(const ScalerWritten& written, int out_w, int out_h, int64_t hphase, int64_t vphase,
                                   uint32_t hstep, uint32_t vstep);

// Stage arithmetic

// n-bit value to 12 bits by MSB replication
uint16_t expand(uint32_t value, int bits);
// round(x * y / 4095)
uint16_t mul(uint32_t x, uint32_t y);
// Pixel of a packed RGB format from its little-endian bytes; INDEX8 uses clut
Pixel decode_rgb(int fmt, const uint8_t* bytes, const uint32_t* clut);
// Color matrix with offsets and saturation; alpha passes
Pixel apply_csc(const Csc& csc, const Pixel& in);
Csc identity_csc();
// VC-1 range mapping of one 12-bit component, in eighths
uint16_t range_map(uint16_t value, int range);
// Layer matrix on inputs in eighths
Pixel apply_csc_eighths(const Csc& csc, const Pixel& in, const int64_t x8[3]);
// One layer pixel s over the composition d (keys and alpha)
Pixel blend_pixel(const LayerCfg& layer, const Pixel& s, const Pixel& d);
// Dither of a 12-bit value to the port's 10 bits (mode as OUT_CTRL.DITHER)
uint16_t dither(int mode, uint16_t value, int x, int y);
// Scaler: vertical then horizontal, taps clamped to the input rectangle
Image scale_image(const Image& in, int out_w, int out_h, int64_t hphase, int64_t vphase, uint32_t hstep, uint32_t vstep,
                  const ScalerTable& table);
// Source rectangle of a layer after unpacking and chroma upsampling
Image source_image(const LayerCfg& layer, const Memory& mem, int parity, const uint32_t* clut);
// Derived values for an area of area_w x area_h; whole_window for
// write-back's layers, whose area is the window itself
void derive_layer(LayerCfg& layer, int64_t area_w, int64_t area_h, bool whole_window);
// Crop of the image (VCROP) of a layer from its registers
void derive_image_crop(LayerCfg& layer);
// Surface element (x, y) of plane p that gives element (X, Y) of the rotated
// image: pixel (X, Y) for plane 0, chroma sample X of chroma row Y for plane 1
void rotated_source(const LayerCfg& layer, int plane, int64_t image_x, int64_t image_y, int64_t* x, int64_t* y);

// The rotated image of a layer as a linear surface: the view is the layer
// with R's crop, no rotation and bases and pitches of a linear layout of R,
// and the memory maps that layout's bytes to the tiled surface
LayerCfg rotated_view(const LayerCfg& layer);
class RotatedMemory : public Memory {
 public:
  RotatedMemory(const LayerCfg& layer, const Memory& surface);
  uint8_t read8(uint32_t addr) const override;

 private:
  LayerCfg layer_;
  LayerCfg view_;
  const Memory& surface_;
};

// Memory side of one layer
struct Burst {
  uint32_t addr;
  int beats;
};
struct PlaneFetch {
  bool used = false;
  uint32_t window_lo = 0;  // surface window, end exclusive; for a tiled plane the span of its tiles
  uint32_t window_hi = 0;
  // Tiled plane: its window is the tiles (tx, ty) of these ranges
  bool tiled = false;
  uint32_t base = 0;
  uint32_t pitch = 0;
  int64_t tile_x0 = 0;
  int64_t tile_x1 = -1;
  int64_t tile_y0 = 0;
  int64_t tile_y1 = -1;
  std::vector<uint32_t> beats;  // 32-byte beat addresses of a frame, in order
  std::vector<Burst> bursts;    // the same beats as bursts
  int64_t row_beats = 0;        // largest beat count of a row
  int64_t rows_per_line = 0;    // source rows per output line
};
struct FetchPlan {
  PlaneFetch plane[2];
  int64_t bytes_per_line = 0;  // the fetch-budget figure
};
// With list false only the row figures and bytes_per_line are filled in
FetchPlan fetch_plan(const LayerCfg& layer, int parity, bool list = true);
// A burst lies in the plane's surface window: within the bytes of a linear
// plane, or one whole tile of a tiled plane's window
bool burst_in_window(const PlaneFetch& plane, uint32_t addr, int beats);

// Checker verdict for one owner
struct Verdict {
  bool good = false;
  uint32_t rules = 0;   // REJECT_CAUSE [13:0]
  uint32_t layers = 0;  // REJECT_CAUSE [19:16]
  std::array<bool, kLayers> in_set{};
  std::array<LayerCfg, kLayers> layer{};  // shadow layers with derived values
  std::array<int64_t, kLayers> fetch_bytes{};
  std::array<int64_t, kLayers> line_work{};
  uint32_t reject_cause() const { return rules | (layers << 16); }
  std::string str() const;
};

// APB access result. known marks the bits of data that the model predicts. It
// is 0 for the registers that follow hardware events (COMMIT_STATUS,
// IRQ_STATUS, WB_STATUS, the counters, CRC_RESULT and FRAME_COUNT) and for a
// table entry not written since power-up.
struct ApbResult {
  uint32_t data = 0;
  bool slverr = false;
  uint32_t known = 0xFFFFFFFFu;
};

// Port timing of one field line pair
struct PortPair {
  bool hsync = false;  // levels at the port, polarity applied
  bool vsync = false;
  bool de = false;
  bool field = false;
  bool active = false;  // de asserted
  int x = -1;           // left pixel's column, when active
  int y = -1;           // line in the frame or field, when active
};

class PortTiming {
 public:
  explicit PortTiming(const PortCfg& cfg) : cfg_(cfg) {}
  int fields() const { return cfg_.interlaced ? 2 : 1; }
  int pairs_per_line() const { return cfg_.htotal / 2; }
  int lines(int field) const { return field ? cfg_.vtotal1 : cfg_.vtotal0; }
  int frame_lines() const { return cfg_.interlaced ? cfg_.vtotal0 + cfg_.vtotal1 : cfg_.vtotal0; }
  // Outputs at pair h of line v of a field, in a steady run of these settings
  PortPair at(int field, int line, int pair) const;
  // Field and field line of a frame line
  void frame_line_position(int frame_line, int* field, int* line) const;
  int commit_frame_line() const { return cfg_.commit_line; }
  // Frame line of the field-1 start event, or -1 in progressive mode
  int field1_start_frame_line() const;

 private:
  bool vsync_asserted(int field, int64_t position) const;
  PortCfg cfg_;
};

// Captured port output against the expected frame under the underflow rule
struct FrameCheck {
  bool ok = true;
  int64_t underflow_pixels = 0;
  int first_bad_line = -1;
  int first_bad_x = -1;
  std::string message;
};
FrameCheck check_frame(const Frame& expected, const Frame& captured, uint32_t underflow_color);
// CRC-32 of the monitor over the region of the port settings
uint32_t crc_region(const Frame& frame, const PortCfg& port);

// Monitor of one port: the result of a frame or field and its checks
struct MonitorResult {
  bool valid = false;  // CRC_EN was set, so the frame gave a result
  uint32_t crc = 0;
  bool repeated = false;
  int run = 0;  // run count after this result
  bool mismatch = false;
  bool frozen = false;
};

class MonitorState {
 public:
  // A frame or field displayed whole, with the settings of its first pair
  MonitorResult frame(const Frame& frame, const PortCfg& port, int parity);
  // A port reset, or a frame or field that gave no result
  void clear();
  int run() const { return run_; }

 private:
  std::array<bool, 2> has_last_{};
  std::array<uint32_t, 2> last_{};
  int run_ = 0;
  bool raised_ = false;
};

// Write-back result: every byte written, in address order
struct WbByte {
  uint32_t addr;
  uint8_t value;
};
// One write burst: 32-byte beats from addr, strobes all ones except on the
// last beat of a row, whose strobes are last_strobe
struct WbBurst {
  uint32_t addr = 0;
  int beats = 0;
  uint32_t last_strobe = 0xFFFFFFFFu;
  int row = 0;  // surface row of the plane
};
// One plane of the surface: its bursts in issue order and its window
// (from BASE to the last row's last byte, end exclusive)
struct WbPlane {
  bool used = false;
  uint32_t window_lo = 0;
  uint32_t window_hi = 0;
  int rows = 0;
  int64_t row_bytes = 0;
  std::vector<WbBurst> bursts;
};
struct WbResult {
  bool valid = false;  // the frame writes at least one byte
  int width = 0;       // W and H of a frame or field
  int height = 0;
  int fields = 1;      // 2 for an interlaced source
  std::vector<WbByte> bytes;
  std::array<WbPlane, 2> plane{};
  // Expected value of a written byte; false for a byte the frame does not write
  bool byte_at(uint32_t addr, uint8_t* value) const;
};
// Bytes of a plane row of a write-back format at width W (0 for no plane)
int64_t wb_row_bytes(int fmt, int plane, int64_t width);
bool wb_format_valid(int fmt);

// Pixel index of a layer's visible window (raster order) from which it shows
// its fill color, or -1 when the layer is not hit
struct Hits {
  std::array<int64_t, kLayers> from{{-1, -1, -1, -1}};
};

// The model is a value: copy it to keep the state a frame started with
class Model {
 public:
  Model();

  // Core reset: registers, banks and GO to their reset values. Table
  // contents are kept. A table entry is undefined from power-up until it is
  // written, so apb_read() gives it known = 0 until then.
  void reset(uint64_t cycle = 0);

  // APB accesses as they complete, so a staging-table write held during a copy
  // is passed in after the commit. cycle is the core cycle of completion and
  // is used only for verdict_ready_cycle().
  ApbResult apb_write(uint32_t addr, uint32_t data, uint32_t strb = 0xF, uint64_t cycle = 0);
  ApbResult apb_read(uint32_t addr) const;

  // Checker verdict on the current shadow contents of an owner, against the
  // other owners' active sets and the shadow sets of those with GO pending
  Verdict check(int owner) const;
  bool go_pending(int owner) const { return (go_ >> owner) & 1u; }
  // Cycle from which a verdict is ready, after the latest event that restarts the checker
  uint64_t verdict_ready_cycle() const { return last_event_cycle_ + kCheckLatency; }

  // A commit point of an owner with GO pending as the hardware carried it out:
  // the model applies its own verdict and returns it. Call it in the order the
  // commit point falls among the APB accesses. Neither call checks whether the
  // verdict is ready: the caller compares the cycle with verdict_ready_cycle()
  // and leaves GO pending by not calling them while it is not.
  enum class Outcome { kNoGo, kCommitted, kRejected };
  Outcome commit_point(int owner, uint64_t cycle = 0, Verdict* verdict = nullptr);
  // Commit points of several owners (bit mask) in one cycle: every verdict is
  // taken before any bank is copied
  std::array<Outcome, kOwners> commit_points(uint32_t owners, uint64_t cycle = 0);
  // Copy the shadow banks and tables of an owner to the active copies and
  // release its layers that moved away, without a check
  void commit(int owner);

  // Table copies of the commits made through commit_point() and
  // commit_points(), in core cycles. Tables 0 and 1 are the CLUTs, 2 to 4 the
  // scalers of V0, V1 and write-back, 5 and 6 the gamma tables.
  struct CopyRun {
    int table = 0;
    int owner = 0;
    uint64_t first = 0;
    uint64_t last = 0;
  };
  static uint64_t copy_length(int table);
  // First cycle after cycle from in which no copy belonging to the owner runs
  uint64_t copies_idle(int owner, uint64_t from) const;
  // A copy belonging to the owner runs in this cycle
  bool copy_running(int owner, uint64_t cycle) const;
  const std::vector<CopyRun>& copy_runs() const { return copy_runs_; }

  // Active banks and tables
  const OutputCfg& active_output(int k) const { return active_out_[k]; }
  const LayerCfg& active_layer(int l) const { return active_layer_[l]; }
  const WbCfg& active_wb() const { return active_wb_; }
  uint32_t active_owners() const;
  OutputCfg shadow_output(int k) const;
  LayerCfg shadow_layer(int l) const;
  WbCfg shadow_wb() const;
  const ScalerTable& active_scaler(int s) const { return active_scaler_[s]; }
  PortTiming timing(int k) const { return PortTiming(active_out_[k].port); }

  // Frame composition from the active banks (parity 0 in progressive mode)
  Image layer_output(int layer, int parity, const Memory& mem, int64_t hit_from = -1) const;
  Image blend(int out, int parity, const Memory& mem, const Hits& hits = Hits()) const;
  uint32_t post_pixel(int out, const Pixel& p, int x, int y) const;
  Frame compose(int out, int parity, const Memory& mem, const Hits& hits = Hits()) const;
  Pixel fill_pixel(int layer) const;

  // Memory side of an active layer
  FetchPlan fetch(int layer, int parity) const { return fetch_plan(active_layer_[layer], parity); }

  // A table entry undefined since power-up that a composition or write-back
  // result above depended on, described, or an empty string. Only the first
  // is kept. The result is not defined, so the caller reports it as an error
  // of the test.
  const std::string& unwritten_use() const { return unwritten_; }
  void clear_unwritten_use() const { unwritten_.clear(); }

  // Write-back frame start accepted: the frame takes the scaler copy filled
  // by the latest write-back commit
  void wb_frame_start() { wb_running_ = wb_filled_; }
  // Coefficients of the running write-back frame and of the next one
  const ScalerTable& wb_running_scaler() const { return wb_copy_[wb_running_]; }
  const ScalerTable& wb_next_scaler() const { return wb_copy_[wb_filled_]; }
  // Source size that write-back latches at a frame start: false when the
  // source is not valid
  bool wb_source_size(int64_t* width, int64_t* height, bool* interlaced) const;
  // One write-back frame (both fields of an interlaced source) from the active
  // write-back bank and the running coefficient copy
  WbResult writeback(const Memory& mem, const Hits& hits = Hits()) const;
  // Pixels of one field after the scaler and matrix, W x H
  Image writeback_pixels(int field, const Memory& mem, const Hits& hits = Hits()) const;

 private:
  struct Shadow {
    std::array<std::array<uint32_t, 32>, kOutputs> out;
    std::array<std::array<uint32_t, 32>, kLayers> layer;
    std::array<uint32_t, 20> wb;
  };
  Verdict check_output_owner(int owner) const;
  Verdict check_wb_owner() const;
  void check_layers(int owner, Verdict& v) const;

  Shadow shadow_;
  uint32_t go_ = 0;
  std::array<uint32_t, kOwners> reject_cause_{};
  uint32_t irq_enable_ = 0;
  uint32_t qos_ = 0;
  uint64_t last_event_cycle_ = 0;

  std::array<OutputCfg, kOutputs> active_out_;
  std::array<LayerCfg, kLayers> active_layer_;
  WbCfg active_wb_;

  std::array<std::array<uint32_t, kClutDepth>, 2> staging_clut_{};
  std::array<std::array<uint32_t, kClutDepth>, 2> active_clut_{};
  std::array<ScalerTable, kScalers> staging_scaler_{};
  std::array<ScalerTable, kScalers> active_scaler_{};
  // Write-back's two active copies: a commit fills the one the running frame
  // does not use
  std::array<ScalerTable, 2> wb_copy_{};
  int wb_filled_ = 0;
  int wb_running_ = 0;
  std::array<std::array<std::array<uint16_t, kGammaDepth>, 3>, kOutputs> staging_gamma_{};
  std::array<std::array<std::array<uint16_t, kGammaDepth>, 3>, kOutputs> active_gamma_{};

  // Staging entries written since power-up; the others read back unknown
  std::array<std::array<bool, kClutDepth>, 2> clut_written_{};
  std::array<std::array<std::array<bool, kScaleHTaps + kScaleVTaps>, kScalePhases>, kScalers> scaler_written_{};
  std::array<std::array<std::array<bool, kGammaDepth>, 3>, kOutputs> gamma_written_{};
  // The same marks carried into the active copies
  std::array<std::array<bool, kClutDepth>, 2> active_clut_written_{};
  std::array<ScalerWritten, 2> active_scaler_written_{};
  std::array<ScalerWritten, 2> wb_copy_written_{};
  std::array<std::array<std::array<bool, kGammaDepth>, 3>, kOutputs> active_gamma_written_{};
  // Copy state: tables written since their last copy started, and the runs
  void start_copies(int owner, uint64_t cycle, const Verdict& v);
  std::array<bool, 7> copy_written_{};
  std::vector<CopyRun> copy_runs_;

  mutable std::string unwritten_;
  void note_unwritten(const std::string& what) const {
    if (unwritten_.empty()) unwritten_ = what;
  }
};

// Bank decoding from register words (offset / 4)
OutputCfg decode_output(const uint32_t* words);
LayerCfg decode_layer(const uint32_t* words, int index);
WbCfg decode_wb(const uint32_t* words);

}  // namespace mdp

#endif
