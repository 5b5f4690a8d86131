// Lead rule of a commit line

#ifndef TB_LEAD_H
#define TB_LEAD_H

#include <array>
#include <cstdint>
#include <string>

#include "mdp_model.h"

namespace tb {

// The memory side of the rule, which the design does not know
struct LeadMemory {
  double latency_ns = 0.0;          // longest AR to ready, with any extra latency of an ID
  double stall_ns = 0.0;            // stalls that can fall inside the lead
  double beats_per_cycle = 1.0;     // R beats per core cycle the memory keeps up
  double ars_per_cycle = 1.0;       // ARs accepted per cycle offered
  uint64_t outstanding_beats = 0;   // R beats still owed at the event
  uint64_t outstanding_bursts = 0;
  std::array<bool, mdp::kLayers> old_bursts{};  // a layer with bursts in flight at the event
};

// One term per layer, for the log
struct LeadLayer {
  bool shown = false;
  int rows = 0;            // source rows of the first line, luma or packed plane
  int64_t bursts = 0;      // first-line bursts over its planes
  int64_t bytes = 0;
  int64_t rows_cycles = 0;  // T_rows
  int64_t data = 0;         // T_data
  int64_t first = 0;        // T_first
};

struct LeadRule {
  bool valid = false;
  bool holds = false;
  int64_t lead = 0;
  int64_t need = 0;
  int64_t margin = 0;  // lead - need
  int64_t event = 0;   // T_event
  int64_t copy = 0;    // T_copy
  int64_t issue = 0;   // T_issue
  int64_t memory = 0;  // L_mem
  int64_t mem = 0;     // T_mem
  int64_t rounds = 0;  // r
  bool old = false;    // an older epoch still in flight
  bool full = false;   // the turns and the bursts owed pass AXI_MAX_READS
  int not_urgent = -1;  // layer of a plane whose first line passes its URGENT level
  double rate = 0.0;   // B_mem, bytes per core cycle
  int64_t compose = 0;  // T_compose
  int slowest = -1;     // layer of the largest T_data + T_first
  std::array<LeadLayer, mdp::kLayers> layer{};
  std::string str() const;
};

// The design's promise from a layer's buffer read to the head of the port's FIFO
constexpr int64_t kOutCoreCycles = 64;
constexpr int64_t kOutPortClocks = 8;

// The rule for the frame or field of parity that the output's event starts,
// from the active banks at that frame start. copy_cycles counts from the
// event as it reaches the core to the last cycle of the output's copies (0
// when none runs); old_line_cycles is the length of the commit line itself.
LeadRule lead_rule(const mdp::Model& model, int port, int parity, int64_t copy_cycles, const LeadMemory& memory,
                   uint64_t core_ps, uint64_t port_ps, int64_t old_line_cycles);

}  // namespace tb

#endif
