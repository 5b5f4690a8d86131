// Use case 3: surfaces and port frames for the comparison with ffmpeg

#include <cinttypes>
#include <cstdio>
#include <string>
#include <vector>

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
                                 {MDP_FMT_P010, "p010"},
                                 {MDP_FMT_ARGB8888, "argb8888"},
                                 {MDP_FMT_ABGR8888, "abgr8888"},
                                 {MDP_FMT_RGBA8888, "rgba8888"},
                                 {MDP_FMT_BGRA8888, "bgra8888"},
                                 {MDP_FMT_RGB888, "rgb888"},
                                 {MDP_FMT_RGB565, "rgb565"},
                                 {MDP_FMT_ARGB1555, "argb1555"},
                                 {MDP_FMT_ARGB4444, "argb4444"},
                                 {MDP_FMT_ARGB2101010, "argb2101010"},
                                 {MDP_FMT_INDEX8, "index8"}};

const char* const kUc3Default = "nv12,nv21,uyvy,yuy2,p010";

// One capture: a format on G0 (layer 0) or V0 (layer 2)
struct Uc3Case {
  Uc3Format format;
  int layer;
};

// Each named format on V0 where a video layer reads it and on G0 where a
// graphics layer does; an unknown name is an error
bool uc3_cases(const std::string& list, std::vector<Uc3Case>& cases) {
  size_t start = 0;
  while (start <= list.size()) {
    size_t end = list.find(',', start);
    if (end == std::string::npos) end = list.size();
    std::string name = list.substr(start, end - start);
    start = end + 1;
    if (name.empty()) continue;
    const Uc3Format* found = nullptr;
    for (const Uc3Format& format : kUc3Formats) {
      if (name == format.name) found = &format;
    }
    if (!found) {
      log().error("unknown format %s", name.c_str());
      return false;
    }
    if (found->fmt != MDP_FMT_INDEX8) cases.push_back({*found, 2});
    if (!mdp::format_is_yuv(found->fmt)) cases.push_back({*found, 0});
  }
  return !cases.empty();
}

bool write_file(const std::string& path, const std::vector<uint8_t>& bytes) {
  FILE* file = std::fopen(path.c_str(), "wb");
  if (!file) return false;
  bool ok = std::fwrite(bytes.data(), 1, bytes.size(), file) == bytes.size();
  return std::fclose(file) == 0 && ok;
}

// The surface in ffmpeg's rawvideo layout: planes packed without padding, and
// for INDEX8 the CLUT after the indices as 32-bit words 0xAARRGGBB
std::vector<uint8_t> rawvideo(const Bench& bench, const VideoSurface& v, const std::vector<uint32_t>& clut) {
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
  for (uint32_t entry : clut) {
    uint32_t word = 0xFF000000u | (entry & 0xFFFFFFu);
    for (int n = 0; n < 4; ++n) bytes.push_back(uint8_t(word >> (8 * n)));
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

// Each format of +formats (default the YUV ones) unscaled over the whole
// output, YUV on V0 with linear chroma and the BT.709 limited-range matrix,
// RGB on V0 and G0 and INDEX8 on G0 with a random CLUT; the output has no
// matrix, gamma or dither. With +dump=DIR the surface, the port frame and the
// model's frame of each case are written there for the ffmpeg comparison.
TOP_TEST(uc3_capture) {
  Bench bench(args.options());
  const BenchOptions& opt = bench.opt;
  int width = int(args.get("width", 256));
  int height = int(args.get("height", 16));
  auto dump = args.params.find("dump");
  auto formats = args.params.find("formats");
  std::vector<Uc3Case> cases;
  if (!uc3_cases(formats == args.params.end() ? kUc3Default : formats->second, cases)) {
    log().error("no format to capture");
    return bench.finish(args.name);
  }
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
  int shown = -1;
  LayerSetup programs[4];
  std::string manifest;
  for (const Uc3Case& test : cases) {
    const Uc3Format& format = test.format;
    std::string name = strf("%s_%s", format.name, test.layer == 0 ? "g0" : "v0");
    bool yuv = mdp::format_is_yuv(format.fmt);
    VideoSurface surface =
        video_surface(bench, format.fmt, width, height, yuv ? Pattern::kSmooth : Pattern::kNoise);

    // Program the layer of the case
    LayerSetup layer;
    std::vector<uint32_t> clut;
    if (test.layer == 2) {
      layer = video_layer(MDP_OWNER_OUT0, surface, 0, 0, width, height, 0, 0, width, height, ring_of(0, 8),
                          ring_of(8, 4));
      layer.chroma_interp = yuv;
      layer.csc_en = yuv;
      if (yuv) layer.csc = csc_bt709_limited(format.fmt == MDP_FMT_P010 ? 10 : 8);
      log().info("%s: %s", name.c_str(), describe_video(layer).c_str());
    } else {
      layer = packed_layer(MDP_OWNER_OUT0, format.fmt, surface.base0, width, height, 0, 0, ring_of(12, 4));
      layer.pitch0 = surface.pitch0;
      if (format.fmt == MDP_FMT_INDEX8) {
        clut = random_clut(bench.rng);
        bench.write_clut(0, clut);
      }
      log().info("%s: %s", name.c_str(), describe(layer).c_str());
    }

    // Show the layer's color alone, since global alpha 255 passes no pixel alpha and nothing from below
    layer.alpha_mode = MDP_ALPHA_GLOBAL;
    layer.global_alpha = 0xFF;
    layer.premult = false;
    if (shown >= 0 && shown != test.layer) {
      programs[shown].owner = MDP_OWNER_NONE;
      bench.program_layer(shown, programs[shown]);
    }
    programs[test.layer] = layer;
    shown = test.layer;
    bench.program_layer(test.layer, layer);
    commit_output(bench, 0, first);
    first = false;
    expect_committed(bench, 0, strf("%s: program not taken", name.c_str()));

    // Capture the second frame of the program
    bench.run_frames(0, 1);
    have_frame = false;
    uint64_t bad = bench.frames_bad(0);
    bench.run_frames(0, 1);
    if (!have_frame) {
      log().error("%s: no frame captured", name.c_str());
      continue;
    }
    if (bench.frames_bad(0) != bad) log().error("%s: the captured frame differs from the model", name.c_str());
    if (dump == args.params.end()) continue;

    // Write the surface, port frame and the model's frame
    std::string stem = dump->second + "/" + name;
    mdp::Frame model_frame = bench.model().compose(0, 0, bench.axi.mem);
    bench.check_table_use(bench.model());
    bool ok = write_file(stem + ".raw", rawvideo(bench, surface, clut)) &&
              write_file(stem + ".port", frame_bytes(captured)) && write_file(stem + ".model", frame_bytes(model_frame));
    if (!ok) {
      log().error("could not write %s files", stem.c_str());
      continue;
    }
    manifest += strf("%s %s %d %d\n", name.c_str(), format.name, width, height);
    log().info("%s: wrote %s.raw, .port and .model", name.c_str(), stem.c_str());
  }
  if (dump != args.params.end()) {
    std::vector<uint8_t> text(manifest.begin(), manifest.end());
    if (!write_file(dump->second + "/manifest.txt", text)) log().error("could not write the manifest");
  }
  bench.on_frame = nullptr;
  bench.check_status();
  return bench.finish(args.name);
}
