// Model self-test programming

#ifndef MDP_MODEL_TEST_SETUP_H
#define MDP_MODEL_TEST_SETUP_H

#include "check.h"
#include "mdp_model.h"
#include "mdp_regs.h"

namespace setup {

// Register write that must complete without error
inline void write(mdp::Model& m, uint32_t addr, uint32_t data) {
  const mdp::ApbResult r = m.apb_write(addr, data);
  if (r.slverr) {
    ++check::failures;
    std::printf("FAIL  write 0x%04x = 0x%08x completed with PSLVERR\n", addr, data);
  }
}

struct Timing {
  int hact = 64;
  int htotal = 128;
  int hsync_start = 80;
  int hsync_end = 100;
  int vact = 8;
  int vtotal0 = 20;
  int vtotal1 = 0;
  int vsync_start = 10;
  int vsync_end = 12;
  int commit_line = 12;
  int line_budget = 200;
  bool interlaced = false;
  uint32_t ctrl_extra = 0;
};

inline void output(mdp::Model& m, int k, const Timing& t) {
  write(m, MDP_OUT_CTRL(k), MDP_OUT_CTRL_ENABLE | (t.interlaced ? MDP_OUT_CTRL_INTERLACED : 0u) | t.ctrl_extra);
  write(m, MDP_OUT_HTIMING0(k), MDP_PAIR(t.hact, t.htotal));
  write(m, MDP_OUT_HTIMING1(k), MDP_PAIR(t.hsync_start, t.hsync_end));
  write(m, MDP_OUT_VTIMING0(k), MDP_PAIR(t.vact, t.vtotal0));
  write(m, MDP_OUT_VTIMING1(k), MDP_PAIR(t.vsync_start, t.vsync_end));
  write(m, MDP_OUT_VTIMING2(k), uint32_t(t.vtotal1));
  write(m, MDP_OUT_COMMIT_LINE(k), uint32_t(t.commit_line));
  write(m, MDP_OUT_LINE_BUDGET(k), uint32_t(t.line_budget));
}

struct Layer {
  int owner = MDP_OWNER_OUT0;
  int zorder = 0;
  int fmt = MDP_FMT_ARGB8888;
  uint32_t ctrl_extra = 0;
  uint32_t format_extra = 0;
  uint32_t base0 = 0x1000;
  uint32_t base1 = 0;
  int pitch0 = 64;
  int pitch1 = 0;
  int crop_x = 0;
  int crop_y = 0;
  int crop_w = 16;
  int crop_h = 4;
  int win_x = 0;
  int win_y = 0;
  int win_w = 16;
  int win_h = 4;
  int ring0_base = 0;
  int ring0_size = 2;
  int ring1_base = 0;
  int ring1_size = 0;
  int low = 2;
  int high = 8;
  int urgent = 1;
  uint32_t fetch_budget = 64;
  int global_alpha = 0xFF;
};

inline void layer(mdp::Model& m, int l, const Layer& c) {
  write(m, MDP_LAYER_CTRL(l),
        uint32_t(c.owner) | (uint32_t(c.zorder) << MDP_LAYER_CTRL_ZORDER_SHIFT) |
            (uint32_t(c.global_alpha) << MDP_LAYER_CTRL_GALPHA_SHIFT) | c.ctrl_extra);
  write(m, MDP_LAYER_FORMAT(l), uint32_t(c.fmt) | c.format_extra);
  write(m, MDP_LAYER_BASE0(l), c.base0);
  write(m, MDP_LAYER_BASE1(l), c.base1);
  write(m, MDP_LAYER_PITCH(l), MDP_PAIR(c.pitch0, c.pitch1));
  write(m, MDP_LAYER_CROP_POS(l), MDP_PAIR(c.crop_x, c.crop_y));
  write(m, MDP_LAYER_CROP_SIZE(l), MDP_PAIR(c.crop_w, c.crop_h));
  write(m, MDP_LAYER_WIN_POS(l), MDP_PAIR(c.win_x, c.win_y));
  write(m, MDP_LAYER_WIN_SIZE(l), MDP_PAIR(c.win_w, c.win_h));
  write(m, MDP_LAYER_RING(l, 0), MDP_RING(c.ring0_base, c.ring0_size));
  write(m, MDP_LAYER_RING(l, 1), MDP_RING(c.ring1_base, c.ring1_size));
  write(m, MDP_LAYER_THRESH(l, 0), MDP_THRESH(c.low, c.high, c.urgent));
  write(m, MDP_LAYER_THRESH(l, 1), MDP_THRESH(c.low, c.high, c.urgent));
  write(m, MDP_LAYER_FETCH_BUDGET(l), c.fetch_budget);
}

// Check exactly which rule bits and layers a verdict carries
inline void verdict(const std::string& what, const mdp::Verdict& v, uint32_t rules, uint32_t layers) {
  check::equal(what + ": rules", v.rules, rules);
  check::equal(what + ": layers", v.layers, layers);
  check::equal(what + ": good", v.good, rules == 0 && layers == 0);
}

// Check one rule bit only
inline void rule(const std::string& what, const mdp::Verdict& v, int bit, bool set) {
  check::equal(what + ": rule " + std::to_string(bit), (v.rules >> bit) & 1u, set ? 1 : 0);
}

}  // namespace setup

#endif
