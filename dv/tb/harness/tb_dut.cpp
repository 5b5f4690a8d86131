// Verilated mdp_top behind the Dut interface

#include <cstring>

#include "Vmdp_top.h"
#include "../coverage/tb_coverage.h"
#include "tb_dut.h"
#include "verilated.h"

namespace tb {

namespace {

constexpr int kPortPixelBits = 30;

uint32_t bits_of(const VlWide<4>& wide, int lsb, int width) {
  uint64_t word = uint64_t(wide[lsb / 32]);
  if (lsb / 32 + 1 < 4) word |= uint64_t(wide[lsb / 32 + 1]) << 32;
  return uint32_t((word >> (lsb % 32)) & ((1ull << width) - 1));
}

class VerilatedDut : public Dut {
 public:
  VerilatedDut(int argc, char** argv) {
    context_.reset(new VerilatedContext);
    context_->commandArgs(argc, argv);
    top_.reset(new Vmdp_top(context_.get(), "mdp_top"));
    top_->i_clk = 0;
    top_->i_vp_clk = 0;
  }

  void set_clock(int domain, bool level) override {
    if (domain == kDomainCore) {
      top_->i_clk = level;
      return;
    }
    uint32_t bit = 1u << (domain - 1);
    top_->i_vp_clk = level ? (top_->i_vp_clk | bit) : (top_->i_vp_clk & ~bit);
  }

  void eval() override { top_->eval(); }

  void set_time(uint64_t time_ps) override { context_->time(time_ps); }

  void set_assertions(bool on) override { context_->assertOn(on); }

  void drive_core(const CoreIn& in) override {
    top_->i_rst_n = in.rst_n;
    top_->i_psel = in.psel;
    top_->i_penable = in.penable;
    top_->i_pwrite = in.pwrite;
    top_->i_paddr = in.paddr & 0xFFFF;
    top_->i_pwdata = in.pwdata;
    top_->i_pstrb = in.pstrb & 0xF;
    top_->i_pprot = in.pprot & 7;
    top_->i_arready = in.arready;
    top_->i_rvalid = in.rvalid;
    top_->i_rid = in.rid & 7;
    for (int word = 0; word < kBeatWords; ++word) top_->i_rdata[word] = in.rdata[word];
    top_->i_rresp = in.rresp & 3;
    top_->i_rlast = in.rlast;
    top_->i_awready = in.awready;
    top_->i_wready = in.wready;
    top_->i_bvalid = in.bvalid;
    top_->i_bid = in.bid & 7;
    top_->i_bresp = in.bresp & 3;
  }

  void sample_core(CoreOut& out) override {
    out.pready = top_->o_pready;
    out.pslverr = top_->o_pslverr;
    out.prdata = top_->o_prdata;
    out.arvalid = top_->o_arvalid;
    out.arid = top_->o_arid;
    out.araddr = top_->o_araddr;
    out.arlen = top_->o_arlen;
    out.arsize = top_->o_arsize;
    out.arburst = top_->o_arburst;
    out.arlock = top_->o_arlock;
    out.arcache = top_->o_arcache;
    out.arprot = top_->o_arprot;
    out.arqos = top_->o_arqos;
    out.rready = top_->o_rready;
    out.awvalid = top_->o_awvalid;
    out.awid = top_->o_awid;
    out.awaddr = top_->o_awaddr;
    out.awlen = top_->o_awlen;
    out.awsize = top_->o_awsize;
    out.awburst = top_->o_awburst;
    out.awlock = top_->o_awlock;
    out.awcache = top_->o_awcache;
    out.awprot = top_->o_awprot;
    out.awqos = top_->o_awqos;
    out.wvalid = top_->o_wvalid;
    for (int word = 0; word < kBeatWords; ++word) out.wdata[word] = top_->o_wdata[word];
    out.wstrb = top_->o_wstrb;
    out.wlast = top_->o_wlast;
    out.bready = top_->o_bready;
    out.urgent = top_->o_urgent;
    out.irq = top_->o_irq;
  }

  void set_port_reset(int port, bool rst_n) override {
    uint32_t bit = 1u << port;
    top_->i_vp_rst_n = rst_n ? (top_->i_vp_rst_n | bit) : (top_->i_vp_rst_n & ~bit);
  }

  void sample_port(int port, PortOut& out) override {
    out.hsync = (top_->o_vp_hsync >> port) & 1;
    out.vsync = (top_->o_vp_vsync >> port) & 1;
    out.de = (top_->o_vp_de >> port) & 1;
    out.field = (top_->o_vp_field >> port) & 1;
    for (int pixel = 0; pixel < 2; ++pixel)
      out.data[pixel] = bits_of(top_->o_vp_data, (port * 2 + pixel) * kPortPixelBits, kPortPixelBits);
  }

  ~VerilatedDut() override { tb_coverage::save(context_.get()); }

  void finish() override { top_->final(); }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmdp_top> top_;
};

}  // namespace

std::unique_ptr<Dut> make_dut(int argc, char** argv) { return std::unique_ptr<Dut>(new VerilatedDut(argc, argv)); }

}  // namespace tb
