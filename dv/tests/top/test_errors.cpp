// Containment of bus errors, mid-frame writes and rejected programs

#include <algorithm>
#include <cinttypes>
#include <memory>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"
#include "top_reset.h"

using namespace tb;

namespace {

struct Program {
  OutputSetup out[2];
  LayerSetup layer[4];
  std::string text[4];
  // Tables in use, written again after a core reset
  std::vector<uint32_t> clut[2];
  mdp::ScalerTable scaler[2];
  bool has_scaler[2] = {false, false};
};

Program make_program(Bench& bench, const Program* previous, double scale_chance, double rotation_chance) {
  Rng& rng = bench.rng;
  Program program;
  for (int port = 0; port < 2; ++port) {
    if (previous) {
      program.out[port] = previous->out[port];
    } else {
      program.out[port] = random_timing(rng, port == 0 ? 640 : 320, port == 0 ? 8 : 6, bench.opt.core_period_ps,
                                        bench.opt.port_period_ps[port], port == 0 ? 320 : 160);
      // The commit line right after the active area, the earliest that rule 1 allows
      if (rng.chance(0.3)) program.out[port].commit_line = program.out[port].vact;
    }
    random_post(rng, program.out[port]);
    program.out[port].gamma_en = false;
  }
  // G0 and V0 on output 0, G1 and V1 on either output
  int g1_owner = int(rng.range(0, 1));
  int v1_owner = int(rng.range(0, 1));
  for (int layer = 0; layer < 4; ++layer) {
    int owner = layer % 2 == 0 ? 0 : (layer == 1 ? g1_owner : v1_owner);
    if (previous && previous->layer[layer].owner != owner && previous->layer[layer].owner != MDP_OWNER_NONE)
      owner = previous->layer[layer].owner;
    RandomLayer random;
    if (layer < 2) {
      random = random_graphics_layer(bench, owner, layer, program.out[owner], random_ring(rng, layer * 12, 12, 1, 2),
                                     Placement::kAny, program.out[owner].hact / 2, rotation_chance);
      if (random.setup.fmt == MDP_FMT_INDEX8) {
        program.clut[layer] = random_clut(rng);
        bench.write_clut(layer, program.clut[layer]);
      } else if (previous) {
        program.clut[layer] = previous->clut[layer];
      }
    } else {
      random = random_video_layer(bench, owner, layer, program.out[owner], layer * 12, 12, Placement::kAny, scale_chance,
                                  rotation_chance);
      if (random.setup.scale_en) {
        program.scaler[layer - 2] = random_scaler(rng);
        program.has_scaler[layer - 2] = true;
        write_scaler(bench, layer - 2, program.scaler[layer - 2]);
      } else if (previous) {
        program.scaler[layer - 2] = previous->scaler[layer - 2];
        program.has_scaler[layer - 2] = previous->has_scaler[layer - 2];
      }
    }
    program.layer[layer] = random.setup;
    program.text[layer] = random.text;
  }
  return program;
}

// A rotated draw that the checker rejects: the harness's rotated layers break
// rule 4, 5 or 13 of their first plane now and then
bool breaks_rotation_rule(const LayerSetup& s, int layer, const OutputSetup& out) {
  if (s.rotation != int(MDP_ROT_90) && s.rotation != int(MDP_ROT_270)) return false;
  mdp::LayerCfg cfg = preview_layer(layer, s, out.hact, out.vact);
  int64_t x_max = s.crop_x + cfg.crop_columns() - 1;
  if (s.base0 % 128 != 0 || int64_t(s.pitch0) < x_max / 2 + 1) return true;
  return cfg.vis && int64_t(s.ring[0].size) * 2048 < 2 * strip_bytes(cfg, 0);
}

// Draw again while a rotated layer breaks a rule, since the first program and
// every new one must commit here; rejected programs come from their own round
Program draw_program(Bench& bench, const Program* previous, double scale_chance, double rotation_chance) {
  for (int attempt = 1;; ++attempt) {
    Program program = make_program(bench, previous, scale_chance, rotation_chance);
    int broken = -1;
    for (int layer = 0; layer < 4; ++layer) {
      const LayerSetup& s = program.layer[layer];
      if (breaks_rotation_rule(s, layer, program.out[s.owner == 1 ? 1 : 0])) broken = layer;
    }
    if (broken < 0 || attempt == 8) return program;
    log().info("drawn %s%d breaks a rule of rotated layers, drawn again", broken < 2 ? "G" : "V", broken % 2);
  }
}

// A layer lent to write-back keeps its program, owned by write-back and with
// no fetch budget to meet, since its whole window is captured
LayerSetup lent_setup(const LayerSetup& setup) {
  LayerSetup lent = setup;
  lent.owner = MDP_OWNER_WB;
  lent.fetch_budget = 0xFFFFF;
  return lent;
}

void write_program(Bench& bench, const Program& program, int lent = -1) {
  for (int port = 0; port < 2; ++port) bench.program_output(port, program.out[port]);
  for (int layer = 0; layer < 4; ++layer)
    bench.program_layer(layer, layer == lent ? lent_setup(program.layer[layer]) : program.layer[layer]);
}

// One program that breaks a checker rule
std::string write_bad_program(Bench& bench, const Program& good, int* owner, int lent) {
  Rng& rng = bench.rng;
  Program bad = good;
  int layer = int(rng.range(0, 3));
  LayerSetup& s = bad.layer[layer];
  *owner = s.owner;
  std::string what;
  int pick = int(rng.range(0, 9));
  if (layer >= 2 && rng.chance(0.5)) pick = 10 + int(rng.range(0, 4));
  bool rotated = s.rotation == int(MDP_ROT_90) || s.rotation == int(MDP_ROT_270);
  if (rng.chance(rotated ? 0.5 : 0.1)) pick = 15 + int(rng.range(0, rotated ? 3 : 1));
  switch (pick) {
    case 0:
      s.pitch0 = (uint32_t(s.crop_x + s.crop_w) * uint32_t(mdp::format_bytes(s.fmt)) - 1u) & ~31u;
      what = "pitch below the row";
      break;
    case 1:
      s.base0 += 16;
      what = "base not a multiple of 32";
      break;
    case 2:
      s.fetch_budget = 16;
      what = "fetch budget";
      break;
    case 3:
      s.ring[0].base = 47;
      s.ring[0].size = 4;
      what = "ring past the buffer";
      break;
    case 4:
      s.ring[0].high = 4 * s.ring[0].size + 1;
      what = "threshold above the ring";
      break;
    case 5:
      bad.out[*owner].commit_line = bad.out[*owner].vtotal0 - 2;
      what = "commit line too late";
      break;
    case 6:
      bad.out[*owner].hact += 1;
      what = "odd HACT";
      break;
    case 7:
      s.win_w = 0;
      what = "empty window";
      break;
    case 8:
      s.fmt = layer < 2 ? MDP_FMT_NV12 : MDP_FMT_INDEX8;
      what = layer < 2 ? "video format on a graphics layer" : "INDEX8 on a video layer";
      break;
    case 10:
      s.scale_en = true;
      s.hstep = rng.chance(0.5) ? 0xFFF : 0x40001;
      what = "step out of range";
      break;
    case 11:
      s.fmt = MDP_FMT_NV21;
      s.field_fetch = true;
      what = "FIELD_FETCH with a 4:2:0 format";
      break;
    case 12:
      s.fmt = MDP_FMT_P010;
      s.base1 = (s.base0 + 0x100000u) | 16u;
      s.pitch1 = 32;
      s.ring[1] = ring_of(s.ring[0].base, 1);
      what = "a chroma plane with a bad base, pitch and ring";
      break;
    case 13:
      s.scale_en = false;
      s.win_w = s.crop_w + 1;
      what = "window larger than the crop without scaling";
      break;
    case 15:
      s.rotation = int(MDP_ROT_180);
      what = "ROTATION 2";
      break;
    case 16:
      s.fmt = layer < 2 ? MDP_FMT_RGB888 : (rng.chance(0.5) ? MDP_FMT_UYVY : MDP_FMT_YUY2);
      s.rotation = rng.chance(0.5) ? int(MDP_ROT_90) : int(MDP_ROT_270);
      what = strf("format %d rotated", s.fmt);
      break;
    case 17: {
      // A ring one segment short of two strips, where the layer has strips
      const OutputSetup& out = bad.out[*owner];
      mdp::LayerCfg cfg = preview_layer(layer, s, out.hact, out.vact);
      int size = int((2 * strip_bytes(cfg, 0) + 2047) / 2048) - 1;
      if (cfg.vis && size >= 1) {
        RingSetup& ring = s.ring[0];
        ring.size = size;
        ring.high = std::min(ring.high, 4 * size);
        ring.low = std::min(ring.low, ring.high);
        ring.urgent = std::min(ring.urgent, ring.low);
        what = strf("ring of %d segments for two strips of %" PRId64 " bytes", size, strip_bytes(cfg, 0));
        break;
      }
      s.base0 += 64;
      what = "tiled base off 128 bytes";
      break;
    }
    case 18:
      s.base0 += 64;
      what = "tiled base off 128 bytes";
      break;
    default:
      bad.out[*owner].line_budget = 1;
      what = "line budget";
      break;
  }
  write_program(bench, bad, lent);
  return what;
}


// Write-back program
using Capture = WbSetup;

std::string describe(const Capture& c) {
  if (!c.enable) return "off";
  std::string source = c.source < 2 ? strf("blender %d", c.source) : strf("layer %d", c.source - 2);
  return strf("%s, format %d, %dx%d%s%s, idle %d", source.c_str(), c.fmt, c.out_w, c.out_h,
              c.scale_en ? strf(" scaled by steps 0x%x 0x%x from phases %d %d", c.hstep, c.vstep, c.hphase, c.vphase).c_str()
                         : "",
              c.csc_en ? ", matrix" : "", c.idle_cycles);
}

// A capture of a source of source_w x source_h onto fresh surfaces. Blender
// captures are scaled down, or up to twice the source size, where the
// scaler may fall behind the blender and overflow; a layer runs at
// write-back's pace.
Capture random_capture(Bench& bench, Rng& rng, int source, int source_w, int source_h) {
  static const int kFormats[7] = {MDP_FMT_ARGB8888, MDP_FMT_RGB565, MDP_FMT_UYVY, MDP_FMT_YUY2,
                                  MDP_FMT_NV12,     MDP_FMT_NV21,   MDP_FMT_P010};
  bool layer = source >= 2;
  Capture c;
  c.enable = true;
  c.source = source;
  c.fmt = kFormats[rng.range(0, 6)];
  bool yuv = mdp::format_is_yuv(c.fmt);
  c.csc_en = rng.chance(yuv ? 0.8 : 0.3);
  if (c.csc_en && yuv) {
    c.csc = rgb_to_yuv();
  } else if (c.csc_en) {
    for (int i = 0; i < 9; ++i) c.csc.coef[i] = int16_t((i % 4 == 0 ? 0x1000 : 0) + rng.range(-0x800, 0x800));
    for (auto& offset : c.csc.offset) offset = int16_t(rng.range(-1024, 1023));
  }
  c.scale_en = rng.chance(layer ? 0.5 : 0.4);
  if (c.scale_en) {
    bool up = !layer && rng.chance(0.5);
    int max_w = layer ? std::min(4 * source_w, 400) : up ? std::min(2 * source_w, 3840) : source_w;
    int max_h = layer ? std::min(4 * source_h, 20) : up ? 2 * source_h : source_h;
    c.out_w = int(rng.range(std::max(1, (source_w + 3) / 4), std::max(1, max_w)));
    c.out_h = int(rng.range(std::max(1, (source_h + 3) / 4), std::max(1, max_h)));
    int64_t lowest = layer ? 0x1000 : up ? 0x8000 : 0x10000;
    c.hstep = uint32_t(std::clamp<int64_t>((int64_t(source_w) << 16) / c.out_w + rng.range(-0x800, 0x800), lowest, 0x40000));
    c.vstep = uint32_t(std::clamp<int64_t>((int64_t(source_h) << 16) / c.out_h + rng.range(-0x800, 0x800), lowest, 0x40000));
    c.hphase = int32_t(rng.range(-0x18000, 0x18000));
    c.vphase = int32_t(rng.range(-0x18000, 0x18000));
  } else {
    c.out_w = source_w;
    c.out_h = source_h;
  }
  c.idle_cycles = int(rng.chance(0.8) ? rng.range(0, 3) : rng.range(4, 40));
  for (int plane = 0; plane < 2; ++plane) {
    int64_t row = mdp::wb_row_bytes(c.fmt, plane, c.out_w);
    if (row <= 0) continue;
    uint32_t& pitch = plane == 0 ? c.pitch0 : c.pitch1;
    pitch = uint32_t((row + 31) & ~int64_t(31)) + 32u * uint32_t(rng.range(0, 1));
    int rows = plane == 0 ? c.out_h : (c.out_h + 1) / 2;
    (plane == 0 ? c.base0 : c.base1) = bench.alloc(pitch * uint32_t(rows));
  }
  return c;
}

// Write-back state of a seed, with its own random stream, so that write-back
// takes no draws from the stream of the layer programs
struct WriteBack {
  explicit WriteBack(uint64_t seed) : rng(seed * 0x9E3779B97F4A7C15ull + 0x5742) {}
  Rng rng;
  Capture capture = Capture{false};  // the committed program, off at first
  int lent = -1;    // layer owned by write-back
  int programs = 0;
  int rejected = 0;
  int bresp = 0;
  int starts = 0;
  bool table_written = false;
  bool stuck = false;  // a GO never decided: the seed ends
};

// A scaled-up capture of a blender may overflow where its scaler falls
// behind the blender, which the specification allows
bool may_overflow(const Capture& c) { return c.enable && c.source < 2 && c.scale_en && (c.hstep < 0x10000 || c.vstep < 0x10000); }

// GO for write-back. A commit point must not meet a frame start of the
// blender that is or will be captured, and a commit that turns captures on
// must also end its table copy before it. When the next frame start is too
// close, GO is written just after it, so that the commit point waits for
// that capture's end or comes long before the following frame start.
bool commit_wb(Bench& bench, WriteBack& wb, const char* what) {
  bench.flush();
  const mdp::WbCfg& active = bench.model().active_wb();
  const mdp::WbCfg shadow = bench.model().shadow_wb();
  int port = active.enable && active.source < 2 ? active.source : shadow.enable && shadow.source < 2 ? shadow.source : -1;
  if (port >= 0) {
    int64_t next = bench.predicted_commit_cycle(port);
    int64_t guard = shadow.enable ? 1800 : 600;
    if (next < 0 || next - int64_t(bench.cycle()) < guard)
      bench.run_to_line(port, bench.model().active_output(port).port.commit_line + 1);
  }
  // A frame that may overflow ends without telling the traffic, and the GO
  // would wait for that end unseen, so GO waits until reads show write-back
  // idle with room before the next frame start. A rejection needs room for
  // the verdict only, since it starts no table copy.
  int64_t room = shadow.enable && bench.model().check(mdp::kOwnerWb).good ? 1800 : 600;
  for (int attempt = 0; bench.wb_overflow_allowed && port >= 0 && attempt < 12; ++attempt) {
    // Check the room in the cycle after a read that ends the frame, since an
    // overflowed frame can end well under a frame before the next start
    for (int poll = 0; poll < 400 && bench.wb_busy(); ++poll) {
      bench.read(MDP_WB_STATUS);
      bench.run_cycles(1);
      if (bench.wb_busy()) bench.run_cycles(199);
    }
    int64_t next = bench.predicted_commit_cycle(port);
    if (!bench.wb_busy() && next >= 0 && next - int64_t(bench.cycle()) >= room) break;
    bench.run_to_line(port, bench.model().active_output(port).port.commit_line + 1);
  }
  bench.go(MDP_GO_WB);
  if (!bench.wait_go_done(mdp::kOwnerWb)) {
    log().error("write-back GO for %s never decided", what);
    wb.stuck = true;
    return false;
  }
  return bench.last_outcome(mdp::kOwnerWb) == mdp::Model::Outcome::kCommitted;
}

// Stop captures: a commit of a running capture waits for its end
void wb_off(Bench& bench, WriteBack& wb) {
  if (!wb.capture.enable) return;
  wb.capture.enable = false;
  program_wb(bench, wb.capture);
  if (!commit_wb(bench, wb, "stopping captures") && !wb.stuck)
    log().error("write-back: the program that stops captures was rejected");
}

// Poll until write-back is idle, which settles a frame whose end the traffic does not tell
void wb_settle(Bench& bench) {
  for (int poll = 0; poll < 400; ++poll) {
    if (!(bench.read(MDP_WB_STATUS) & MDP_WB_STATUS_BUSY)) return;
    bench.run_cycles(200);
  }
  log().error("write-back still busy after 80,000 cycles");
}

// The source size that write-back's checker sees for a source
void source_size(const Program& program, int source, int* width, int* height) {
  if (source < 2) {
    *width = program.out[source].hact;
    *height = program.out[source].vact;
  } else {
    *width = program.layer[source - 2].win_w;
    *height = program.layer[source - 2].win_h;
  }
}

// A blender is captured only when its port has at least one blank line
// between the active area and the commit line. At a commit line of VACT a
// running capture ends just before the next frame start, so a write-back
// commit waiting for that end cannot be placed against the frame start.
bool blender_capturable(const Program& program, int port) {
  return program.out[port].commit_line > program.out[port].vact;
}

// Answer a random write burst of the running program with an error
void plan_bresp(Bench& bench, WriteBack& wb) {
  if (!wb.capture.enable) return;
  mdp::WbResult want = bench.model().writeback(bench.axi.mem);
  if (!want.valid) return;
  int plane = want.plane[1].used && wb.rng.chance(0.4) ? 1 : 0;
  size_t bursts = want.plane[size_t(plane)].bursts.size();
  if (bursts == 0) return;
  size_t index = size_t(wb.rng.range(0, int64_t(bursts) - 1));
  uint32_t bresp = wb.rng.chance(0.5) ? 2u : 3u;
  bench.wb_inject_bresp(plane, index, bresp);
  ++wb.bresp;
  log().info("write-back: %s on burst %zu of plane %d of a coming capture", bresp == 2 ? "SLVERR" : "DECERR", index,
             plane);
}

// Hand a layer to write-back: its output releases it, then write-back takes it
bool lend_layer(Bench& bench, WriteBack& wb, const Program& program, int layer) {
  wb_off(bench, wb);
  if (wb.lent >= 0) {
    int back = wb.lent;
    bench.program_layer(back, program.layer[back]);
    commit_wb(bench, wb, "releasing a layer");
    if (wb.stuck) return false;
    bench.go(MDP_GO_OUT(uint32_t(program.layer[back].owner)));
    bench.wait_go_done(program.layer[back].owner);
    wb.lent = -1;
    if (bench.model().active_layer(back).owner != program.layer[back].owner) {
      log().info("write-back: layer %d stays off its output", back);
    }
  }
  if (wb.stuck) return false;
  int owner = program.layer[layer].owner;
  bench.program_layer(layer, lent_setup(program.layer[layer]));
  bench.go(MDP_GO_OUT(uint32_t(owner)));
  bench.wait_go_done(owner);
  if (bench.model().active_layer(layer).owner != mdp::kOwnerNone) {
    log().info("write-back: output %d kept layer %d", owner, layer);
    bench.program_layer(layer, program.layer[layer]);
    return false;
  }
  wb.lent = layer;
  log().info("write-back: layer %d lent to write-back", layer);
  return true;
}

// START of the lent layer when its capture writes something
void wb_start(Bench& bench, WriteBack& wb) {
  if (!wb.capture.enable || wb.capture.source < 2 || bench.wb_busy()) return;
  if (!bench.model().writeback(bench.axi.mem).valid) {
    log().info("write-back: layer %d gives no pixels, no START", wb.capture.source - 2);
    return;
  }
  bench.write(MDP_WB_START, 1);
  bench.flush();
  ++wb.starts;
  // A second START while the first frame surely runs cuts it or is skipped.
  // It waits until the first frame's fetch has surely begun, since the bench
  // cannot tell the first burst of one frame from the other's.
  if (wb.rng.chance(0.15)) {
    bench.run_cycles(uint64_t(wb.rng.range(200, 800)));
    const WbFrame* frame = bench.wb_frame();
    if (!frame || frame->ended) return;
    log().info("write-back: START again while busy");
    bench.write(MDP_WB_START, 1);
    bench.flush();
    bench.run_cycles(400);
    wb_settle(bench);
  }
}

void new_capture(Bench& bench, WriteBack& wb, const Program& program) {
  std::vector<int> blenders;
  for (int port = 0; port < 2; ++port) {
    if (blender_capturable(program, port)) blenders.push_back(port);
  }
  bool layer = blenders.empty() || wb.rng.chance(0.45);
  int source = 0;
  if (layer) {
    int pick = wb.lent >= 0 && wb.rng.chance(0.85) ? wb.lent : int(wb.rng.range(0, 3));
    if (pick != wb.lent && !lend_layer(bench, wb, program, pick)) return;
    source = 2 + pick;
  } else {
    source = wb.rng.pick(blenders);
    wb_off(bench, wb);
  }
  int width = 0;
  int height = 0;
  source_size(program, source, &width, &height);
  Capture capture = random_capture(bench, wb.rng, source, width, height);
  // Coefficients never written are unknown, so the first scaled capture writes a table
  if (capture.scale_en && (!wb.table_written || wb.rng.chance(0.5))) {
    wb.table_written = true;
    std::string name;
    write_scaler(bench, MDP_SCALER_WB, random_scaler(wb.rng, &name));
    log().info("write-back: %s coefficients", name.c_str());
  }
  // A blender capture starts at a frame start, so it is committed just after one
  if (source < 2) bench.run_to_line(source, program.out[source].commit_line + 1);
  program_wb(bench, capture);
  bench.wb_overflow_allowed = may_overflow(capture);
  log().info("write-back: capture %s", describe(capture).c_str());
  if (!commit_wb(bench, wb, "a capture")) {
    if (wb.stuck) return;
    log().error("write-back: capture rejected, cause 0x%05x", bench.model().apb_read(MDP_REJECT_CAUSE(2)).data);
    bench.wb_overflow_allowed = may_overflow(wb.capture);
    capture.enable = false;
    program_wb(bench, capture);
    return;
  }
  wb.capture = capture;
  ++wb.programs;
  if (may_overflow(capture)) log().info("write-back: the capture may overflow");
  if (wb.rng.chance(0.35)) plan_bresp(bench, wb);
  wb_start(bench, wb);
}

// A write-back program that breaks one of write-back's rules
void bad_capture(Bench& bench, WriteBack& wb, const Program& program) {
  Capture bad = wb.capture;
  if (!bad.enable) {
    int source = wb.lent >= 0 ? 2 + wb.lent : int(wb.rng.range(0, 1));
    int width = 0;
    int height = 0;
    source_size(program, source, &width, &height);
    bad = random_capture(bench, wb.rng, source, width, height);
  }
  static const int kRules[6] = {0, 2, 3, 4, 5, 9};
  int rule = kRules[wb.rng.range(0, 5)];
  std::string what;
  int taken = -1;
  switch (rule) {
    case 9: {
      // A layer taken from its output without a release
      std::vector<int> shown;
      for (int layer = 0; layer < 4; ++layer) {
        if (layer != wb.lent && bench.model().active_layer(layer).owner < 2) shown.push_back(layer);
      }
      if (shown.empty()) return;
      taken = wb.rng.pick(shown);
      bench.program_layer(taken, lent_setup(program.layer[taken]));
      what = strf("layer %d still owned by output %d", taken, bench.model().active_layer(taken).owner);
      break;
    }
    case 0: {
      std::vector<int> others;
      for (int layer = 0; layer < 4; ++layer) {
        if (layer != wb.lent) others.push_back(layer);
      }
      bad.source = wb.rng.chance(0.5) ? int(wb.rng.range(6, 7)) : 2 + wb.rng.pick(others);
      what = strf("source %d", bad.source);
      break;
    }
    case 2: {
      static const int kOthers[10] = {1, 2, 3, 4, 6, 7, 8, 9, 15, 31};
      bad.fmt = kOthers[wb.rng.range(0, 9)];
      what = strf("format %d", bad.fmt);
      break;
    }
    case 3:
      if (wb.rng.chance(0.5)) {
        bad.scale_en = true;
        (wb.rng.chance(0.5) ? bad.hstep : bad.vstep) = wb.rng.chance(0.5) ? 0xFFFu : 0x40001u;
        what = "step out of range";
      } else {
        bad.scale_en = false;
        (wb.rng.chance(0.5) ? bad.out_w : bad.out_h) += int(wb.rng.range(1, 3));
        what = "size other than the source's";
      }
      break;
    case 4:
      bad.pitch0 = uint32_t((mdp::wb_row_bytes(bad.fmt, 0, bad.out_w) - 1) & ~int64_t(31));
      what = "pitch below the row";
      break;
    default:
      if (wb.rng.chance(0.5)) (mdp::format_two_plane(bad.fmt) && wb.rng.range(0, 1) ? bad.base1 : bad.base0) += 16;
      else bad.pitch0 += 16;
      what = "base or pitch not a multiple of 32";
      break;
  }
  program_wb(bench, bad);
  log().info("write-back: program with %s (rule %d): %s", what.c_str(), rule, describe(bad).c_str());
  bool accepted = commit_wb(bench, wb, "a bad program");
  if (wb.stuck) return;
  if (accepted) {
    log().error("write-back: the program with %s was taken", what.c_str());
    wb.capture = bad;
    wb_off(bench, wb);
  } else {
    ++wb.rejected;
    uint32_t cause = bench.read(MDP_REJECT_CAUSE(2));
    if (!((cause >> rule) & 1u)) log().error("write-back: REJECT_CAUSE_WB 0x%05x without rule %d", cause, rule);
  }
  if (taken >= 0) bench.program_layer(taken, program.layer[taken]);
  program_wb(bench, wb.capture);
}

// Random write-back shadow writes that no GO follows, then the program again
void wb_shadow_writes(Bench& bench, WriteBack& wb) {
  int count = int(wb.rng.range(1, 5));
  for (int i = 0; i < count; ++i) bench.write(MDP_WB_BASE + 4u * uint32_t(wb.rng.range(0, 18)), wb.rng.u32());
  log().info("write-back: %d shadow writes without GO", count);
  bench.flush();
  bench.run_cycles(uint64_t(wb.rng.range(0, 3000)));
  program_wb(bench, wb.capture);
}

// Read and clear the event bits, which the bench checks against the traffic
void wb_status(Bench& bench) {
  uint32_t status = bench.read(MDP_WB_STATUS);
  uint32_t irq = bench.read(MDP_IRQ_STATUS);
  log().info("write-back: WB_STATUS 0x%02x, IRQ_STATUS 0x%08x", status, irq);
  if (status & 0x1Eu) bench.write(MDP_WB_STATUS, status & 0x1Eu);
  uint32_t events = irq & (MDP_IRQ_WB_DONE | MDP_IRQ_WB_OVERFLOW | MDP_IRQ_WB_ERROR | MDP_IRQ_WB_SKIP);
  if (events) bench.write(MDP_IRQ_STATUS, events);
  bench.flush();
}

// Read errors planned on two layers of the blender being captured, in the
// frame that starts next
void plan_two_hits(Bench& bench, WriteBack& wb) {
  if (!wb.capture.enable || wb.capture.source >= 2) return;
  int port = wb.capture.source;
  std::vector<int> shown;
  for (int layer = 0; layer < 4; ++layer) {
    const mdp::LayerCfg& cfg = bench.model().active_layer(layer);
    if (cfg.owner == port && cfg.vis) shown.push_back(layer);
  }
  if (shown.size() < 2) return;
  size_t first = size_t(wb.rng.range(0, int64_t(shown.size()) - 1));
  size_t second = (first + 1 + size_t(wb.rng.range(0, int64_t(shown.size()) - 2))) % shown.size();
  bench.run_to_line(port, bench.model().active_output(port).port.commit_line + 1);
  static const Fault kKinds[4] = {Fault::kSlverr, Fault::kDecerr, Fault::kEarlyLast, Fault::kLateLast};
  for (size_t pick : {first, second}) {
    FaultPlan plan;
    plan.kind = kKinds[wb.rng.range(0, 3)];
    plan.beat = int(wb.rng.range(0, 3));
    plan.extra = 1;
    bench.inject_fault(shown[pick], plan, bench.cycle() + 200);
  }
  log().info("write-back: read errors planned on layers %d and %d of captured blender %d", shown[first], shown[second],
             port);
}

void wb_step(Bench& bench, WriteBack& wb, const Program& program, int round) {
  int pick = int(wb.rng.range(0, 9));
  log().info("round %d: write-back step %d", round, pick);
  if (pick < 2 || (!wb.capture.enable && pick < 4)) {
    new_capture(bench, wb, program);
  } else if (pick < 4) {
    bad_capture(bench, wb, program);
  } else if (pick < 5) {
    wb_shadow_writes(bench, wb);
  } else if (pick < 8) {
    if (wb.rng.chance(0.3)) plan_bresp(bench, wb);
    wb_start(bench, wb);
  } else if (wb.rng.chance(0.5)) {
    plan_two_hits(bench, wb);
  }
  if (!wb.stuck) wb_status(bench);
}

void write_tables(Bench& bench, const Program& program) {
  for (int layer = 0; layer < 2; ++layer) {
    if (!program.clut[layer].empty()) bench.write_clut(layer, program.clut[layer]);
  }
  for (int video = 0; video < 2; ++video) {
    if (program.has_scaler[video]) write_scaler(bench, video, program.scaler[video]);
  }
}

// A new table for a layer of the output, or one gamma entry, which the
// output's next commit copies
std::string change_table(Bench& bench, Program& program, int out) {
  Rng& rng = bench.rng;
  for (int video = 0; video < 2; ++video) {
    if (program.layer[2 + video].owner != out || !program.has_scaler[video]) continue;
    program.scaler[video] = random_scaler(rng);
    write_scaler(bench, video, program.scaler[video]);
    return strf("the scaler table of V%d", video);
  }
  for (int layer = 0; layer < 2; ++layer) {
    if (program.layer[layer].owner != out || program.clut[layer].empty()) continue;
    program.clut[layer] = random_clut(rng);
    bench.write_clut(layer, program.clut[layer]);
    return strf("the CLUT of G%d", layer);
  }
  bench.write(MDP_GAMMA(uint32_t(out), uint32_t(rng.range(0, 2)), uint32_t(rng.range(0, 1023))),
              uint32_t(rng.range(0, 4095)));
  return strf("a gamma table of output %d", out);
}

// A reset of the core (domain 0) or of a port in the middle of a read burst,
// of a W burst, of a table copy or of a capture. After a core reset both
// outputs are programmed again, tables included, and write-back is off.
void reset_round(Bench& bench, ResetWatch& watch, WriteBack& wb, Program& program, int round, int domain) {
  Rng& rng = bench.rng;
  int port = domain - 1;
  uint64_t cycles = reset_length(rng, round, port < 0 ? 400 : 600);
  enum { kReadBurst, kWriteBurst, kTableCopy, kCapture };
  int point = int(rng.range(0, 3));
  // A port reset keeps clear of the first pairs of its commit line, where the event may still cross
  auto clear = [&] {
    if (port < 0) return true;
    const FrameSink& sink = *bench.sink[port];
    return !(sink.frame_line() == sink.cfg().commit_line && sink.pair() < 40);
  };
  std::string what;
  if (point == kTableCopy) {
    int out = port >= 0 ? port : int(rng.range(0, 1));
    what = change_table(bench, program, out);
    bench.go(MDP_GO_OUT(uint32_t(out)));
    bench.flush();
    if (!bench.run_until([&] { return !bench.model().go_pending(out); }, 400000, "the commit before the reset")) return;
    uint64_t committed = bench.cycle();
    bench.run_cycles(uint64_t(rng.range(1, 700)));
    bench.run_until([&] { return bench.apb.idle() && clear(); }, 10000, "the APB queue to drain");
    // The restarted port's first commit-line event shares the frame start
    // that waits for the copies only if it reaches the core before they end,
    // so a restart that may land near their end waits for the copies instead
    if (port >= 0) {
      uint64_t ratio_ps = bench.opt.port_period_ps[port];
      uint64_t restart_lo = bench.cycle() + cycles * ratio_ps / bench.opt.core_period_ps;
      uint64_t restart_hi = restart_lo + 100 * ratio_ps / bench.opt.core_period_ps + 120;
      if (restart_hi + 8 >= bench.copy_end_lo(out) && restart_lo <= bench.copy_end_hi(out) + 8) {
        bench.run_until([&] { return bench.cycle() > bench.copy_end_hi(out) + 2 && bench.apb.idle() && clear(); },
                        20000, "the end of the table copies");
      }
    }
    what = strf("%" PRIu64 " cycles after output %d committed %s", bench.cycle() - committed, out, what.c_str());
  } else {
    if (point != kReadBurst && wb.capture.enable && wb.capture.source >= 2) wb_start(bench, wb);
    if (!wb.capture.enable) point = kReadBurst;
    auto at_point = [&] {
      switch (point) {
        case kReadBurst: return bench.axi.mid_read_burst();
        case kWriteBurst: return bench.axi.mid_write_burst();
        default: return capture_running(bench);
      }
    };
    // A capture of a layer may end before the point comes
    bool layer_source = wb.capture.enable && wb.capture.source >= 2;
    if (!bench.run_until([&] { return bench.apb.idle() && (at_point() || (layer_source && !bench.wb_busy())) && clear(); },
                         300000, "the reset point"))
      return;
    static const char* kNames[4] = {"inside a read burst", "inside a W burst", "", "during a capture"};
    what = at_point() ? kNames[point] : "after the capture of a layer ended";
  }
  log_reset_point(bench, round, strf("%s reset %s", port < 0 ? "core" : strf("port %d", port).c_str(), what.c_str()).c_str(),
                  cycles);

  if (port < 0) {
    bench.on_core_reset = [&] { watch.quiet = true; };
    bench.core_reset(cycles);
    bool done = bench.run_until([&] { return bench.core_in_reset(); }, 1000, "the core reset") &&
                bench.run_until([&] { return !bench.core_in_reset(); }, 2000, "the core reset release");
    bench.on_core_reset = nullptr;
    if (!done) return;

    // The ports keep their timing in the underflow color until the program is written again
    bench.run_frames(0, 1);
    if (bench.sink[1]->running()) bench.run_frames(1, 1);
    watch.quiet = false;
    wb.capture = Capture{false};
    wb.lent = -1;
    bench.wb_overflow_allowed = false;
    bench.write(MDP_QOS, 0x00000F31);
    write_tables(bench, program);
    write_program(bench, program);
    bench.commit_each(MDP_GO_OUT(0) | MDP_GO_OUT(1));
    for (int out = 0; out < 2; ++out) {
      if (bench.last_outcome(out) != mdp::Model::Outcome::kCommitted)
        log().error("round %d: output %d program not committed after the core reset", round, out);
    }
    return;
  }

  watch.port = port;
  watch.port_released = false;
  bench.port_reset(port, cycles);
  if (!bench.run_until([&] { return watch.port_released; }, 100000, "the port reset release")) return;
  uint64_t released = bench.cycle();
  watch.port = -1;
  if (wb.capture.enable && wb.capture.source == port) settle_own_capture(bench, port, released, round, 800);
}

}  // namespace

// Each seed mixes read errors on random beats, stray IDs, random shadow writes
// in mid-frame, rejected programs and new programs, with layers partly or
// wholly off screen; every frame is checked under the containment rules.
// Write-back captures a blender or a lent layer meanwhile, with write errors,
// its own rejected programs and shadow writes, and every capture is checked.
TOP_TEST(errors) {
  BenchOptions opt = args.options();
  Bench bench(opt);
  Rng& rng = bench.rng;
  bench.axi.cfg.latency_min_ns = 100.0;
  bench.axi.cfg.latency_max_ns = 800.0;
  bench.axi.cfg.bandwidth_gbps = 16.0;
  bench.axi.cfg.arready_probability = 0.8;
  bench.axi.cfg.rgap_probability = 0.1;
  bench.write(MDP_QOS, 0x00000F31);

  double scale_chance = args.get_double("video_scale", 0.6);
  double rotation_chance = args.get_double("rotation", 0.25);
  Program program = draw_program(bench, nullptr, scale_chance, rotation_chance);
  for (int layer = 0; layer < 4; ++layer)
    log().info("%s%d: %s", layer < 2 ? "G" : "V", layer % 2, program.text[layer].c_str());
  write_program(bench, program);
  bench.bring_up(MDP_GO_OUT(0) | MDP_GO_OUT(1));
  if (!bench.model().active_output(0).port.enable || !bench.model().active_output(1).port.enable) {
    log().error("the first program was not taken");
    return bench.finish(args.name);
  }
  bench.run_frames(0, 1);

  bench.faults.burst_probability = args.get_double("fault_rate", 0.1);
  bool with_wb = args.get("wb", 1) != 0;
  WriteBack wb(opt.seed);
  bench.faults.wb_layers = with_wb;
  bench.faults.wb_any_layers = with_wb;

  // One seed in reset_every resets each domain once, in rounds 1, 4 and 6
  int64_t reset_every = args.get("reset_every", 10);
  bool resets = reset_every > 0 && opt.seed % uint64_t(reset_every) == 5 % uint64_t(reset_every);
  std::unique_ptr<ResetWatch> watch;
  if (resets) watch.reset(new ResetWatch(bench));
  int resets_done = 0;
  int rounds = int(args.get("rounds", 8));
  for (int round = 0; round < rounds; ++round) {
    int action = int(rng.range(0, 5));
    uint64_t frame_cycles = uint64_t(program.out[0].vtotal0) * uint64_t(program.out[0].htotal / 2) *
                            bench.opt.port_period_ps[0] / bench.opt.core_period_ps;
    // Write-back's step runs within the wait before the round's action
    uint64_t action_cycle = bench.cycle() + uint64_t(rng.range(0, int64_t(frame_cycles)));
    if (with_wb) wb_step(bench, wb, program, round);
    if (wb.stuck) return bench.finish(args.name);
    if (bench.cycle() < action_cycle) bench.run_cycles(action_cycle - bench.cycle());
    if (resets && (round == 1 || round == 4 || round == 6)) {
      int domain = int((opt.seed / uint64_t(reset_every) + uint64_t(resets_done++)) % 3);
      reset_round(bench, *watch, wb, program, round, domain);
      action = -1;
    }
    switch (action) {
      case -1:
        break;
      case 0: {
        // Shadow writes that no GO follows, then the good program again
        int count = int(rng.range(1, 6));
        for (int i = 0; i < count; ++i) {
          uint32_t layer = uint32_t(rng.range(0, 3));
          bool on_layer = rng.chance(0.5);
          uint32_t bank = on_layer ? MDP_LAYER_BASE(layer) : MDP_OUT_BASE(uint32_t(rng.range(0, 1)));
          uint32_t offset = 4u * uint32_t(rng.range(0, on_layer && layer >= 2 ? 29 : 16));
          bench.write(bank + offset, rng.u32());
        }
        log().info("round %d: %d shadow writes without GO", round, count);
        bench.flush();
        bench.run_cycles(uint64_t(rng.range(0, int64_t(frame_cycles))));
        write_program(bench, program, wb.lent);
        break;
      }
      case 1: {
        int owner = 0;
        std::string what = write_bad_program(bench, program, &owner, wb.lent);
        log().info("round %d: program with %s for output %d", round, what.c_str(), owner);
        bench.go(MDP_GO_OUT(uint32_t(owner)));
        bench.wait_go_done(owner);
        if (bench.last_outcome(owner) != mdp::Model::Outcome::kRejected)
          log().info("round %d: the model took the program", round);
        write_program(bench, program, wb.lent);
        break;
      }
      case 2: {
        program = draw_program(bench, &program, scale_chance, rotation_chance);
        for (int layer = 0; layer < 4; ++layer)
          log().info("round %d: new %s%d: %s", round, layer < 2 ? "G" : "V", layer % 2, program.text[layer].c_str());
        write_program(bench, program, wb.lent);
        bench.commit_each(MDP_GO_OUT(0) | MDP_GO_OUT(1));
        break;
      }
      case 3: {
        uint32_t id = uint32_t(rng.range(0, 7));
        log().info("round %d: stray beat with ID %u", round, id);
        bench.axi.request_stray(id);
        break;
      }
      default:
        log().info("round %d: errors only", round);
        break;
    }
    bench.run_frames(0, 1);
  }

  // Clean frames and a clean capture after the last error
  bench.faults.burst_probability = 0.0;
  bench.run_frames(0, 3);
  if (bench.sink[1]->running()) bench.run_frames(1, 1);
  if (with_wb) {
    wb_start(bench, wb);
    bench.run_until([&] { return !bench.wb_busy(); }, 400000, "the last capture");
    wb_status(bench);
    log().info("write-back: %d programs, %d rejected, %d STARTs, %d bus errors planned; %" PRIu64
               " captures started, %" PRIu64 " done (%" PRIu64 " bit-exact), %" PRIu64 " abandoned, %" PRIu64
               " frame starts skipped",
               wb.programs, wb.rejected, wb.starts, wb.bresp, bench.wb_frames_started(), bench.wb_frames_done(),
               bench.wb_frames_exact(), bench.wb_frames_abandoned(), bench.wb_skips());
    if (bench.wb_frames_done() != bench.wb_frames_exact())
      log().error("write-back: %" PRIu64 " of %" PRIu64 " captures done are not bit-exact",
                  bench.wb_frames_done() - bench.wb_frames_exact(), bench.wb_frames_done());
  }
  bench.check_status();
  log().info("errors: %" PRIu64 " faults injected, %d resets, %" PRIu64 " captures overflowed", bench.faults_injected(),
             resets_done, bench.wb_overflows());
  const Bench::LeadStats& lead = bench.lead_stats();
  log().info("lead rule: %" PRIu64 " first frames after a commit meet it (least margin %" PRId64 " cycles), %" PRIu64
             " break it and %" PRIu64 " of those showed underflow, %" PRIu64 " frame starts with no copy break it",
             lead.met, lead.met ? lead.least_margin : 0, lead.broken, lead.accepted, lead.steady_broken);
  return bench.finish(args.name);
}

// Every shadow register of output 0 and of both graphics layers written with a
// random value in mid-frame, with no GO: the frames must not change
TOP_TEST(shadow_writes) {
  Bench bench(args.options());
  Rng& rng = bench.rng;
  const BenchOptions& opt = bench.opt;
  OutputSetup out = timing_small(320, 480, 6, 12, 4, opt.core_period_ps, opt.port_period_ps[0]);
  out.csc_en = true;
  out.dither = MDP_DITHER_8;
  out.bg_color = MDP_COLOR(200, 300, 400);
  out.underflow_color = MDP_COLOR(1023, 0, 1023);
  fill_surface(bench, 0x10000000, pitch_for(MDP_FMT_RGBA8888, 200), 200 * 4, 6, 4, 0);
  fill_surface(bench, 0x30000000, pitch_for(MDP_FMT_RGB565, 100), 100 * 2, 6, 2, 3);
  LayerSetup g0 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_RGBA8888, 0x10000000, 200, 4, 60, 1, ring_of(0, 8));
  g0.crop_y = 1;
  g0.alpha_mode = MDP_ALPHA_COMBINED;
  g0.global_alpha = 0x7F;
  g0.dst_key_en = true;
  g0.dst_key = MDP_KEY(200 >> 2, 300 >> 2, 400 >> 2);
  LayerSetup g1 = packed_layer(MDP_OWNER_OUT0, MDP_FMT_RGB565, 0x30000000, 100, 6, 10, 0, ring_of(16, 4));
  g1.zorder = 1;
  g1.global_alpha = 0xA0;
  bench.program_output(0, out);
  bench.program_layer(0, g0);
  bench.program_layer(1, g1);
  bench.bring_up(MDP_GO_OUT(0));
  bench.run_frames(0, 1);

  std::vector<uint32_t> registers;
  for (uint32_t offset = 0; offset < 0x5C; offset += 4) registers.push_back(MDP_OUT_BASE(0) + offset);
  for (uint32_t layer = 0; layer < 2; ++layer) {
    for (uint32_t offset = 0; offset <= 0x40; offset += 4) registers.push_back(MDP_LAYER_BASE(layer) + offset);
  }
  uint64_t frame_cycles = uint64_t(out.vtotal0) * uint64_t(out.htotal / 2) * opt.port_period_ps[0] / opt.core_period_ps;
  for (uint32_t addr : registers) {
    uint64_t bad = bench.frames_bad(0);
    bench.run_to_line(0, out.commit_line + 1);
    bench.run_cycles(uint64_t(rng.range(0, int64_t(frame_cycles) / 2)));
    bench.write(addr, rng.u32());
    bench.flush();
    bench.run_frames(0, 2);
    if (bench.frames_bad(0) != bad) log().error("a write of shadow register 0x%03x without GO changed the frames", addr);
  }

  // Programs that the checker rejects, written with GO in mid-frame
  for (int round = 0; round < int(args.get("rejects", 6)); ++round) {
    LayerSetup bad = g0;
    bad.crop_x = int(rng.range(0, 100));
    bad.crop_y = int(rng.range(0, 2));
    bad.crop_w = int(rng.range(1, 100));
    bad.win_w = bad.crop_w;
    bad.win_x = int(rng.range(-20, 300));
    bad.win_y = int(rng.range(-2, 5));
    bad.global_alpha = int(rng.range(0, 255));
    bad.fmt = MDP_FMT_ARGB8888;
    bad.base0 += 8;
    bench.run_to_line(0, out.commit_line + 1);
    bench.run_cycles(uint64_t(rng.range(0, int64_t(frame_cycles) / 2)));
    log().info("round %d: rejected program for G0 with GO in mid-frame", round);
    bench.program_layer(0, bad);
    bench.go(MDP_GO_OUT(0));
    bench.wait_go_done(0);
    bench.run_frames(0, 2);
  }

  // The program written back whole still matches the active banks
  bench.program_output(0, out);
  bench.program_layer(0, g0);
  bench.program_layer(1, g1);
  bench.go(MDP_GO_OUT(0));
  bench.wait_go_done(0);
  bench.run_frames(0, 2);
  bench.check_status();
  return bench.finish(args.name);
}
