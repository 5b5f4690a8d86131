// Pin values at the top's ports

#ifndef TB_PINS_H
#define TB_PINS_H

#include <array>
#include <cstdint>

namespace tb {

constexpr int kPorts = 2;
constexpr int kBeatWords = 8;  // 256-bit AXI data in 32-bit words

using BeatData = std::array<uint32_t, kBeatWords>;

// Core-domain outputs of the top
struct CoreOut {
  bool pready = false;
  bool pslverr = false;
  uint32_t prdata = 0;

  bool arvalid = false;
  uint32_t arid = 0;
  uint32_t araddr = 0;
  uint32_t arlen = 0;
  uint32_t arsize = 0;
  uint32_t arburst = 0;
  uint32_t arlock = 0;
  uint32_t arcache = 0;
  uint32_t arprot = 0;
  uint32_t arqos = 0;
  bool rready = false;

  bool awvalid = false;
  uint32_t awid = 0;
  uint32_t awaddr = 0;
  uint32_t awlen = 0;
  uint32_t awsize = 0;
  uint32_t awburst = 0;
  uint32_t awlock = 0;
  uint32_t awcache = 0;
  uint32_t awprot = 0;
  uint32_t awqos = 0;
  bool wvalid = false;
  BeatData wdata{};
  uint32_t wstrb = 0;
  bool wlast = false;
  bool bready = false;

  bool urgent = false;
  bool irq = false;
};

// Core-domain inputs of the top
struct CoreIn {
  bool rst_n = false;

  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0;
  uint32_t pprot = 0;

  bool arready = false;
  bool rvalid = false;
  uint32_t rid = 0;
  BeatData rdata{};
  uint32_t rresp = 0;
  bool rlast = false;

  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint32_t bid = 0;
  uint32_t bresp = 0;
};

// Outputs of one video port
struct PortOut {
  bool hsync = false;
  bool vsync = false;
  bool de = false;
  bool field = false;
  std::array<uint32_t, 2> data{};
};

}  // namespace tb

#endif
