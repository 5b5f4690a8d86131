// Access to the design under test

#ifndef TB_DUT_H
#define TB_DUT_H

#include <cstdint>
#include <memory>

#include "tb_pins.h"

namespace tb {

// Clock domains: 0 core, 1 and 2 the video ports
constexpr int kDomainCore = 0;
constexpr int kDomains = 3;
inline int port_domain(int port) { return 1 + port; }

class Dut {
 public:
  virtual ~Dut() = default;
  virtual void set_clock(int domain, bool level) = 0;
  virtual void eval() = 0;
  virtual void set_time(uint64_t time_ps) = 0;
  virtual void set_assertions(bool on) = 0;
  virtual void drive_core(const CoreIn& in) = 0;
  virtual void sample_core(CoreOut& out) = 0;
  virtual void set_port_reset(int port, bool rst_n) = 0;
  virtual void sample_port(int port, PortOut& out) = 0;
  virtual void finish() = 0;
};

// The Verilated top; argc and argv carry Verilator's plusargs
std::unique_ptr<Dut> make_dut(int argc, char** argv);

}  // namespace tb

#endif
