// Write-back of a layer it owns, per element size

#include <cinttypes>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"
#include "tb_wb.h"

using namespace tb;

namespace {

// One crop of the source and how it is stored
struct WalkCrop {
  int x;
  int y;
  int w;
  int h;
  bool scaled;
  const char* what;
};

// Requests of the layer during one capture, against the model's walk
struct WalkRequests {
  int layer = 0;
  mdp::FetchPlan plan;
  uint64_t requests = 0;
  uint64_t outside = 0;
};

// A fresh source surface of the format and the layer that shows a crop of it
LayerSetup source_layer(Bench& bench, int fmt, int layer, int width, int height) {
  if (mdp::format_two_plane(fmt)) {
    VideoSurface surface = video_surface(bench, fmt, width, height, Pattern::kSmooth);
    return video_layer(MDP_OWNER_WB, surface, 0, 0, width, height, 0, 0, width, height, ring_of(0, 2),
                       ring_of(2, 2));
  }

  // Pitch one beat longer than the row, so that rows do not follow each other
  uint32_t pitch = pitch_for(fmt, width) + 32u;
  uint32_t base = bench.alloc(pitch * uint32_t(height)) + 32u * uint32_t(bench.rng.range(0, 3));
  int bytes = mdp::format_bytes(fmt);
  fill_surface(bench, base, pitch, width * bytes, height, bytes, 0);
  LayerSetup s = packed_layer(MDP_OWNER_WB, fmt, base, width, height, 0, 0, ring_of(layer * 4, 2));
  s.pitch0 = pitch;
  s.alpha_mode = MDP_ALPHA_PIXEL;
  return s;
}

}  // namespace

// A layer owned by write-back walks crops of its surface and write-back stores
// each one: whole rows from the origin, an odd crop whose rows start and end
// inside a beat, and a scaled crop through the matrix into the other family.
// The bench compares every written byte with the model and every AR with the
// model's walk; the test also counts the layer's requests against the walk.
TOP_TEST(wb_layer_walk) {
  Bench bench(args.options());
  bench.axi.cfg.write_latency_ns = 100.0;
  bench.axi.cfg.write_latency_max_ns = 600.0;
  bench.axi.cfg.wready_probability = 0.8;
  const int fmt = int(args.get("fmt", MDP_FMT_RGB888));
  const bool yuv = mdp::format_is_yuv(fmt);
  const int layer = int(args.get("layer", yuv ? 2 : 0));
  write_scaler(bench, MDP_SCALER_WB, scaler_lanczos());

  // Source surface and layer
  const int width = 96;
  const int height = 20;
  LayerSetup source = source_layer(bench, fmt, layer, width, height);
  if (fmt == MDP_FMT_INDEX8) bench.write_clut(layer, random_clut(bench.rng));
  log().info("source: format %d on layer %d, %dx%d, pitch %u, base 0x%08x", fmt, layer, width, height,
             source.pitch0, source.base0);

  // Count the layer's requests at the AXI pins
  WalkRequests requests;
  requests.layer = layer;
  bench.on_core_edge = [&] {
    const CoreOut& pins = bench.core_out();
    if (!pins.arvalid || !bench.core_in().arready || int(pins.arid) != requests.layer) return;
    ++requests.requests;
    bool inside = false;
    for (const mdp::PlaneFetch& plane : requests.plan.plane) {
      if (plane.used && mdp::burst_in_window(plane, pins.araddr, int(pins.arlen) + 1)) inside = true;
    }
    if (!inside && requests.outside++ < 4)
      log().error("AR 0x%08x (%u beats) of layer %d outside the surface window of its crop", pins.araddr,
                  pins.arlen + 1, requests.layer);
  };

  const WalkCrop crops[3] = {{0, 0, 64, 8, false, "rows from the origin"},
                             {13, 3, 45, 9, false, "odd crop"},
                             {5, 1, 53, 11, true, "scaled crop"}};
  int exact = 0;
  for (const WalkCrop& crop : crops) {
    LayerSetup s = source;
    s.crop_x = crop.x;
    s.crop_y = crop.y;
    s.crop_w = crop.w;
    s.crop_h = crop.h;
    s.win_w = crop.w;
    s.win_h = crop.h;
    bench.program_layer(layer, s);

    // Unscaled in the source's family, scaled into the other one
    WbSetup wb;
    wb.source = int(MDP_WB_SRC_LAYER(uint32_t(layer)));
    wb.fmt = yuv ? MDP_FMT_NV12 : MDP_FMT_ARGB8888;
    wb.out_w = crop.w;
    wb.out_h = crop.h;
    if (crop.scaled) {
      wb.fmt = yuv ? MDP_FMT_ARGB8888 : MDP_FMT_NV12;
      wb.scale_en = true;
      wb.csc_en = !yuv;
      wb.csc = rgb_to_yuv();
      wb.out_w = 37;
      wb.out_h = 7;
      wb.hstep = uint32_t((int64_t(crop.w) << 16) / wb.out_w);
      wb.vstep = uint32_t((int64_t(crop.h) << 16) / wb.out_h);
      wb.hphase = 0x1800;
      wb.vphase = -0x0800;
    }

    // Commit, then take the model's walk before START
    uint64_t exact_before = bench.wb_frames_exact();
    if (!commit_capture(bench, wb, wb.out_h, -1)) break;
    requests.plan = bench.model().fetch(layer, 0);
    requests.requests = 0;
    size_t bursts = requests.plan.plane[0].bursts.size() + requests.plan.plane[1].bursts.size();
    if (!wb_start_frame(bench)) break;
    if (!bench.run_until([&] { return !bench.wb_busy(); }, 400000, crop.what)) break;

    log().info("%s: crop %d,%d %dx%d stored %dx%d in format %d, %" PRIu64 " of %zu requests, %" PRIu64
               " captures exact",
               crop.what, crop.x, crop.y, crop.w, crop.h, wb.out_w, wb.out_h, wb.fmt, requests.requests, bursts,
               bench.wb_frames_exact());
    if (requests.requests != bursts)
      log().error("%s: layer %d made %" PRIu64 " requests, the model's walk has %zu bursts", crop.what, layer,
                  requests.requests, bursts);
    if (bench.wb_frames_exact() != exact_before + 1)
      log().error("%s: the capture was not bit-exact to the model", crop.what);
    else
      ++exact;
  }
  bench.on_core_edge = nullptr;
  if (exact != 3) log().error("%d of 3 captures bit-exact", exact);
  return finish_wb(bench, args.name, "layer walk");
}
