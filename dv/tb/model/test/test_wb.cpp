// Model self-test: write-back

#include "setup.h"

using namespace mdp;

namespace {

void expect_bytes(const std::string& what, const WbResult& r, const std::vector<WbByte>& want) {
  check::equal(what + " valid", r.valid, 1);
  check::equal(what + " byte count", int64_t(r.bytes.size()), int64_t(want.size()));
  for (size_t n = 0; n < want.size() && n < r.bytes.size(); ++n) {
    check::equal(what + " byte " + std::to_string(n) + " address", r.bytes[n].addr, want[n].addr);
    check::equal(what + " byte " + std::to_string(n) + " value", r.bytes[n].value, want[n].value);
  }
}

}  // namespace

int main() {
  // G0 in memory-to-memory mode, 2 x 2 ARGB8888
  MemoryImage mem(0, 0x40000);
  const uint32_t pixels[4] = {0xFF112110, 0xFF122220, 0xFF132330, 0xFF142483};
  for (int n = 0; n < 4; ++n) mem.write32(0x1000 + 64 * (n / 2) + 4 * (n % 2), pixels[n]);

  Model m;
  setup::Layer g0;
  g0.owner = MDP_OWNER_WB;
  g0.crop_w = 2;
  g0.crop_h = 2;
  g0.win_w = 2;
  g0.win_h = 2;
  setup::layer(m, 0, g0);
  setup::write(m, MDP_WB_CTRL, MDP_WB_CTRL_ENABLE | (MDP_WB_SRC_LAYER(0) << MDP_WB_CTRL_SOURCE_SHIFT));
  setup::write(m, MDP_WB_FORMAT, MDP_FMT_NV12);
  setup::write(m, MDP_WB_BASE0, 0x20000);
  setup::write(m, MDP_WB_BASE1, 0x30000);
  setup::write(m, MDP_WB_PITCH, MDP_PAIR(64, 64));
  setup::write(m, MDP_WB_OUT_SIZE, MDP_PAIR(2, 2));
  setup::write(m, MDP_GO, MDP_GO_WB);
  Verdict v;
  check::equal("write-back commit", int(m.commit_point(kOwnerWb, 0, &v)), int(Model::Outcome::kCommitted));
  check::equal("G0 active owner", m.active_layer(0).owner, MDP_OWNER_WB);
  check::equal("G0 visible window width", m.active_layer(0).vis_w(), 2);

  // NV12: luma bytes and one 2 x 2 chroma average
  check::section("NV12");
  expect_bytes("NV12", m.writeback(0, mem),
               {{0x20000, 0x21}, {0x20001, 0x22}, {0x20040, 0x23}, {0x20041, 0x24}, {0x30000, 0x39}, {0x30001, 0x12}});

  // UYVY: pair averages per row
  check::section("UYVY");
  setup::write(m, MDP_WB_FORMAT, MDP_FMT_UYVY);
  setup::write(m, MDP_GO, MDP_GO_WB);
  check::equal("write-back commit", int(m.commit_point(kOwnerWb)), int(Model::Outcome::kCommitted));
  expect_bytes("UYVY", m.writeback(0, mem),
               {{0x20000, 0x18},
                {0x20001, 0x21},
                {0x20002, 0x11},
                {0x20003, 0x22},
                {0x20040, 0x59},
                {0x20041, 0x23},
                {0x20042, 0x13},
                {0x20043, 0x24}});

  // ARGB8888 keeps alpha; a hit layer writes its fill
  check::section("ARGB8888 with fill");
  setup::write(m, MDP_WB_FORMAT, MDP_FMT_ARGB8888);
  setup::write(m, MDP_LAYER_FILL_COLOR(0), MDP_COLOR(0x3FF, 0, 0x155));
  setup::write(m, MDP_GO, MDP_GO_WB);
  m.commit_point(kOwnerWb);
  Hits hits;
  hits.from[0] = 3;
  const WbResult argb = m.writeback(0, mem, hits);
  expect_bytes("ARGB8888", argb,
               {{0x20000, 0x10},
                {0x20001, 0x21},
                {0x20002, 0x11},
                {0x20003, 0xFF},
                {0x20004, 0x20},
                {0x20005, 0x22},
                {0x20006, 0x12},
                {0x20007, 0xFF},
                {0x20040, 0x30},
                {0x20041, 0x23},
                {0x20042, 0x13},
                {0x20043, 0xFF},
                {0x20044, 0x55},
                {0x20045, 0x00},
                {0x20046, 0xFF},
                {0x20047, 0xFF}});

  return check::finish("test_wb");
}
