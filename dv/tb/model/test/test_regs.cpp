// Model self-test: register access rules and commit

#include "setup.h"

using namespace mdp;

namespace {

void expect_read(Model& m, const std::string& what, uint32_t addr, uint32_t data) {
  const ApbResult r = m.apb_read(addr);
  check::equal(what + " read", r.data, data);
  check::equal(what + " PSLVERR", r.slverr, 0);
}

void expect_error(const std::string& what, const ApbResult& r) {
  check::equal(what + " PSLVERR", r.slverr, 1);
  check::equal(what + " data", r.data, 0);
}

}  // namespace

int main() {
  Model m;

  // Identification and reset values
  check::section("reset values");
  expect_read(m, "ID", MDP_ID, 0x4D445055);
  expect_read(m, "VERSION", MDP_VERSION, 0x00010001);
  expect_read(m, "ACTIVE_OWNERS", MDP_ACTIVE_OWNERS, 0xFF);
  expect_read(m, "QOS", MDP_QOS, 0xF00);
  expect_read(m, "GO", MDP_GO, 0);
  expect_read(m, "OUT1 BG_ALPHA", MDP_OUT_BG_ALPHA(1), 0xFF);
  expect_read(m, "OUT0 CSC_C0", MDP_OUT_CSC_C(0, 0), 0x1000);
  expect_read(m, "OUT0 CSC_C1", MDP_OUT_CSC_C(0, 1), 0);
  expect_read(m, "OUT0 CSC_C2", MDP_OUT_CSC_C(0, 2), 0x1000);
  expect_read(m, "OUT0 CSC_C4", MDP_OUT_CSC_C(0, 4), 0x1000);
  expect_read(m, "G1 CTRL", MDP_LAYER_CTRL(1), 0x00FF0003);
  expect_read(m, "V1 HSTEP", MDP_LAYER_HSTEP(3), 0x10000);
  expect_read(m, "V1 CSC_C2", MDP_LAYER_CSC_C(3, 2), 0x1000);
  expect_read(m, "WB VSTEP", MDP_WB_VSTEP, 0x10000);
  expect_read(m, "WB CSC_C4", MDP_WB_CSC_C(4), 0x1000);

  // Byte strobes and reserved bits
  check::section("strobes and reserved bits");
  m.apb_write(MDP_OUT_HTIMING0(0), 0xFFFFFFFF, 0x5);
  expect_read(m, "HTIMING0 with strobes 0101", MDP_OUT_HTIMING0(0), 0x00FF00FF);
  m.apb_write(MDP_OUT_HTIMING0(0), 0x12345678, 0x0);
  expect_read(m, "HTIMING0 with no strobes", MDP_OUT_HTIMING0(0), 0x00FF00FF);
  setup::write(m, MDP_OUT_CTRL(0), 0xFFFFFFFF);
  expect_read(m, "OUT0 CTRL", MDP_OUT_CTRL(0), 0x37F);
  setup::write(m, MDP_OUT_MON_CTRL(1), 0xFFFFFFFF);
  expect_read(m, "OUT1 MON_CTRL", MDP_OUT_MON_CTRL(1), 0xFF07);
  setup::write(m, MDP_OUT_CSC_OFF(0, 1), 0xFFFFFFFF);
  expect_read(m, "OUT0 CSC_OFF1", MDP_OUT_CSC_OFF(0, 1), 0x1FFF1FFF);
  setup::write(m, MDP_LAYER_CTRL(0), 0xFFFFFFFF);
  expect_read(m, "G0 CTRL", MDP_LAYER_CTRL(0), 0x00FF03FF);
  setup::write(m, MDP_LAYER_FORMAT(0), 0xFFFFFFFF);
  expect_read(m, "G0 FORMAT, bits 10:8 read-only zero, ROTATION writable", MDP_LAYER_FORMAT(0), 0x301F);
  setup::write(m, MDP_LAYER_FORMAT(2), 0xFFFFFFFF);
  expect_read(m, "V0 FORMAT", MDP_LAYER_FORMAT(2), 0x371F);
  setup::write(m, MDP_LAYER_RING(3, 1), 0xFFFFFFFF);
  expect_read(m, "V1 RING1", MDP_LAYER_RING(3, 1), 0x3F3F);
  setup::write(m, MDP_LAYER_VSTEP(3), 0xFFFFFFFF);
  expect_read(m, "V1 VSTEP", MDP_LAYER_VSTEP(3), 0x7FFFF);
  setup::write(m, MDP_WB_CTRL, 0xFFFFFFFF);
  expect_read(m, "WB CTRL", MDP_WB_CTRL, 0x3F);
  setup::write(m, MDP_QOS, 0xFFFFFFFF);
  expect_read(m, "QOS", MDP_QOS, 0xFFF);
  setup::write(m, MDP_IRQ_ENABLE, 0xFFFFFFFF);
  expect_read(m, "IRQ_ENABLE", MDP_IRQ_ENABLE, 0x3FFFFFF);

  // Unmapped and read-only addresses
  check::section("errors");
  expect_error("read of unmapped 0x02C", m.apb_read(0x02C));
  expect_error("write of unmapped 0x064", m.apb_write(0x064, 1));
  expect_error("write of ID", m.apb_write(MDP_ID, 0));
  expect_error("write of COMMIT_STATUS", m.apb_write(MDP_COMMIT_STATUS, 0));
  expect_error("write of REJECT_CAUSE1", m.apb_write(MDP_REJECT_CAUSE(1), 0));
  expect_error("write of ACTIVE_OWNERS", m.apb_write(MDP_ACTIVE_OWNERS, 0));
  expect_error("write of CRC_RESULT0", m.apb_write(MDP_CRC_RESULT(0), 0));
  expect_error("write of FRAME_COUNT1", m.apb_write(MDP_FRAME_COUNT(1), 0));
  expect_read(m, "ACTIVE_OWNERS after the write", MDP_ACTIVE_OWNERS, 0xFF);
  expect_error("read of OUT0 offset 0x5C", m.apb_read(MDP_OUT_BASE(0) + 0x5C));
  expect_error("read of G1 offset 0x44", m.apb_read(MDP_LAYER_BASE(1) + 0x44));
  expect_error("write of G0 offset 0x44", m.apb_write(MDP_LAYER_BASE(0) + 0x44, 1));
  expect_read(m, "V0 RANGE_MAP", MDP_LAYER_RANGE_MAP(2), 0);
  expect_error("read of V0 offset 0x78", m.apb_read(MDP_LAYER_BASE(2) + 0x78));
  expect_error("read of WB offset 0x50", m.apb_read(MDP_WB_BASE + 0x50));
  check::equal("write of a counter PSLVERR", m.apb_write(MDP_UNDERFLOW_COUNT(1), 5).slverr, 0);
  check::equal("write of STARVE_COUNT3 PSLVERR", m.apb_write(MDP_STARVE_COUNT(3), 5).slverr, 0);
  check::equal("read of STARVE_COUNT0 PSLVERR", m.apb_read(MDP_STARVE_COUNT(0)).slverr, 0);
  check::equal("STARVE_COUNT0 unpredicted", m.apb_read(MDP_STARVE_COUNT(0)).known, 0u);
  check::equal("write of IRQ_STATUS PSLVERR", m.apb_write(MDP_IRQ_STATUS, 5).slverr, 0);
  check::equal("write of WB START PSLVERR", m.apb_write(MDP_WB_START, 1).slverr, 0);
  check::equal("CRC_RESULT0 is not predicted", m.apb_read(MDP_CRC_RESULT(0)).known, 0);

  // Tables take whole words
  check::section("tables");
  setup::write(m, MDP_CLUT(1, 255), 0xFFFFFFFF);
  expect_read(m, "G1 CLUT 255", MDP_CLUT(1, 255), 0xFFFFFF);
  const ApbResult partial = m.apb_write(MDP_CLUT(1, 255), 0, 0x7);
  check::equal("CLUT write with strobes 0111 PSLVERR", partial.slverr, 1);
  expect_read(m, "G1 CLUT 255 after it", MDP_CLUT(1, 255), 0xFFFFFF);
  setup::write(m, MDP_SCOEF_H(MDP_SCALER_WB, 63, 5), 0x3FF);
  expect_read(m, "WB scaler phase 63 tap 5", MDP_SCOEF_H(MDP_SCALER_WB, 63, 5), 0x3FF);
  setup::write(m, MDP_SCOEF_V(MDP_SCALER_V1, 0, 3), 0xFFFFFE00);
  expect_read(m, "V1 scaler vertical tap 3", MDP_SCOEF_V(MDP_SCALER_V1, 0, 3), 0x200);
  expect_error("scaler offset 0x18", m.apb_write(MDP_SCOEF_BASE(0) + 0x18, 1));
  expect_error("scaler offset 0x30", m.apb_read(MDP_SCOEF_BASE(0) + 0x30));
  setup::write(m, MDP_GAMMA(1, 2, 1023), 0xFFFF);
  expect_read(m, "output 1 gamma c2 1023", MDP_GAMMA(1, 2, 1023), 0xFFF);
  expect_error("gamma gap 0xB000", m.apb_read(0xB000));
  expect_error("gamma gap 0xF000", m.apb_write(0xF000, 1));
  expect_error("table gap 0x1800", m.apb_read(0x1800));
  expect_error("table gap 0x5000", m.apb_read(0x5000));

  // GO bits and the checker's restart
  check::section("GO");
  m = Model();
  m.apb_write(MDP_GO, 0x5, 0xF, 1000);
  expect_read(m, "GO after writing 101", MDP_GO, 0x5);
  check::equal("verdict ready cycle", int64_t(m.verdict_ready_cycle()), 1256);
  m.apb_write(MDP_GO, 0x0, 0xF, 1100);
  expect_read(m, "GO after writing 0", MDP_GO, 0x5);
  m.apb_write(MDP_LAYER_CTRL(0), 3, 0xF, 1200);
  check::equal("a shadow write restarts the checker", int64_t(m.verdict_ready_cycle()), 1456);
  m.apb_write(MDP_CLUT(0, 0), 3, 0xF, 1300);
  check::equal("a table write does not", int64_t(m.verdict_ready_cycle()), 1456);

  // Commit copies the banks and releases layers
  check::section("commit and release");
  m = Model();
  setup::output(m, 0, setup::Timing());
  setup::Layer g0;
  setup::layer(m, 0, g0);
  setup::Layer v0;
  v0.zorder = 1;
  v0.ring0_base = 4;
  setup::layer(m, 2, v0);
  setup::write(m, MDP_CLUT(0, 9), 0xABCDEF);
  setup::write(m, MDP_GAMMA(0, 1, 3), 0x123);
  setup::write(m, MDP_GO, MDP_GO_OUT(0));
  check::equal("commit point outcome", int(m.commit_point(0, 2000)), int(Model::Outcome::kCommitted));
  expect_read(m, "GO after the commit", MDP_GO, 0);
  expect_read(m, "ACTIVE_OWNERS", MDP_ACTIVE_OWNERS, 0xCC);
  check::equal("output 0 active HACT", m.active_output(0).port.hact, 64);
  check::equal("G0 active vis_x1", m.active_layer(0).vis_x1, 16);
  check::equal("commit point without GO", int(m.commit_point(0, 2100)), int(Model::Outcome::kNoGo));

  // Release V0, then a bad program leaves the active set alone
  setup::write(m, MDP_LAYER_CTRL(2), MDP_OWNER_NONE);
  setup::write(m, MDP_LAYER_WIN_POS(0), MDP_PAIR(8, 0));
  setup::write(m, MDP_GO, MDP_GO_OUT(0));
  check::equal("second commit", int(m.commit_point(0, 3000)), int(Model::Outcome::kCommitted));
  expect_read(m, "ACTIVE_OWNERS after V0's release", MDP_ACTIVE_OWNERS, 0xFC);
  check::equal("released V0 keeps its ring", m.active_layer(2).ring[0].base, 4);
  check::equal("G0 moved", m.active_layer(0).vis_x0, 8);
  setup::write(m, MDP_OUT_COMMIT_LINE(0), 3);
  setup::write(m, MDP_LAYER_WIN_POS(0), MDP_PAIR(20, 0));
  setup::write(m, MDP_GO, MDP_GO_OUT(0));
  Verdict v;
  check::equal("bad program", int(m.commit_point(0, 4000, &v)), int(Model::Outcome::kRejected));
  expect_read(m, "REJECT_CAUSE0", MDP_REJECT_CAUSE(0), MDP_RULE_COMMIT_LINE);
  check::equal("active commit line kept", m.active_output(0).port.commit_line, 12);
  check::equal("active G0 kept", m.active_layer(0).vis_x0, 8);
  expect_read(m, "GO after the rejection", MDP_GO, 0);

  return check::finish("test_regs");
}
