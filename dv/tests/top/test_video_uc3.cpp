// Use case 3: surfaces and port frames for the comparison with ffmpeg

#include <cinttypes>
#include <cstdio>
#include <string>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"

using namespace tb;

namespace {

struct Uc3Format {
  int fmt;
  const char* name;
};

const Uc3Format kUc3Formats[] = {{MDP_FMT_NV12, "nv12"},
                                 {MDP_FMT_NV21, "nv21"},
                                 {MDP_FMT_UYVY, "uyvy"},
                                 {MDP_FMT_YUY2, "yuy2"},
                                 {MDP_FMT_P010, "p010"}};

bool write_file(const std::string& path, const std::vector<uint8_t>& bytes) {
  FILE* file = std::fopen(path.c_str(), "wb");
  if (!file) return false;
  bool ok = std::fwrite(bytes.data(), 1, bytes.size(), file) == bytes.size();
  return std::fclose(file) == 0 && ok;
}

// The surface in ffmpeg's rawvideo layout: planes packed without padding
std::vector<uint8_t> rawvideo(const Bench& bench, const VideoSurface& v) {
  std::vector<uint8_t> bytes;
  for (int plane = 0; plane < 2; ++plane) {
    uint32_t row_bytes = video_row_bytes(v.fmt, plane, v.width);
    int rows = plane == 0 ? v.height : (v.height + 1) / 2;
    uint32_t base = plane == 0 ? v.base0 : v.base1;
    uint32_t pitch = plane == 0 ? v.pitch0 : v.pitch1;
    for (int row = 0; row_bytes && row < rows; ++row) {
      for (uint32_t n = 0; n < row_bytes; ++n) bytes.push_back(bench.axi.mem.read8(base + uint32_t(row) * pitch + n));
    }
  }
  return bytes;
}

std::vector<uint8_t> frame_bytes(const mdp::Frame& frame) {
  std::vector<uint8_t> bytes;
  for (uint32_t value : frame.pixels) {
    for (int n = 0; n < 4; ++n) bytes.push_back(uint8_t(value >> (8 * n)));
  }
  return bytes;
}

}  // namespace

// Each format on V0, unscaled over the whole output with linear chroma and
// the BT.709 limited-range matrix, output without matrix, gamma or dither;
// with +dump=DIR the surface, the port frame and the model's frame are written
// there for the ffmpeg comparison
TOP_TEST(uc3_capture) {
  Bench bench(args.options());
  const BenchOptions& opt = bench.opt;
  int width = int(args.get("width", 256));
  int height = int(args.get("height", 16));
  auto dump = args.params.find("dump");
  OutputSetup out = timing_small(width, width + 128, height, height + 8, 4, opt.core_period_ps, opt.port_period_ps[0]);
  out.underflow_color = MDP_COLOR(1023, 0, 1023);
  bench.program_output(0, out);

  mdp::Frame captured;
  bool have_frame = false;
  bench.on_frame = [&](int port, const FrameExpect& expect, const mdp::Frame& frame) {
    if (port != 0 || expect.models.empty()) return;
    captured = frame;
    have_frame = true;
  };

  bool first = true;
  std::string manifest;
  for (const Uc3Format& format : kUc3Formats) {
    VideoSurface surface = video_surface(bench, format.fmt, width, height, Pattern::kSmooth);
    LayerSetup v0 = video_layer(MDP_OWNER_OUT0, surface, 0, 0, width, height, 0, 0, width, height,
                                ring_of(0, 8), ring_of(8, 4));
    v0.chroma_interp = true;
    v0.csc_en = true;
    v0.csc = csc_bt709_limited(format.fmt == MDP_FMT_P010 ? 10 : 8);
    log().info("%s: %s", format.name, describe_video(v0).c_str());
    bench.program_layer(2, v0);
    commit_output(bench, 0, first);
    first = false;
    expect_committed(bench, 0, strf("%s: program not taken", format.name));
    bench.run_frames(0, 1);
    have_frame = false;
    uint64_t bad = bench.frames_bad(0);
    bench.run_frames(0, 1);
    if (!have_frame) {
      log().error("%s: no frame captured", format.name);
      continue;
    }
    if (bench.frames_bad(0) != bad) log().error("%s: the captured frame differs from the model", format.name);
    if (dump == args.params.end()) continue;

    // Surface, port frame and the model's frame
    std::string stem = dump->second + "/" + format.name;
    mdp::Frame model_frame = bench.model().compose(0, 0, bench.axi.mem);
    bench.check_table_use(bench.model());
    bool ok = write_file(stem + ".yuv", rawvideo(bench, surface)) && write_file(stem + ".port", frame_bytes(captured)) &&
              write_file(stem + ".model", frame_bytes(model_frame));
    if (!ok) {
      log().error("could not write %s files", stem.c_str());
      continue;
    }
    manifest += strf("%s %d %d\n", format.name, width, height);
    log().info("%s: wrote %s.yuv, .port and .model", format.name, stem.c_str());
  }
  if (dump != args.params.end()) {
    std::vector<uint8_t> text(manifest.begin(), manifest.end());
    if (!write_file(dump->second + "/manifest.txt", text)) log().error("could not write the manifest");
  }
  bench.on_frame = nullptr;
  bench.check_status();
  return bench.finish(args.name);
}
