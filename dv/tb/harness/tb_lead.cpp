// Lead rule of a commit line

#include "tb_lead.h"

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <set>

#include "tb_log.h"

namespace tb {

namespace {

int64_t floor_div(int64_t a, int64_t b) { return a >= 0 ? a / b : -((-a + b - 1) / b); }

int64_t ceil_div(int64_t a, int64_t b) { return (a + b - 1) / b; }

int64_t cycles_of(double ns, uint64_t core_ps) { return int64_t(std::ceil(ns * 1000.0 / double(core_ps))); }

// Bursts and bytes of the first rows of one plane, in fetch order
void first_rows(const mdp::PlaneFetch& plane, uint32_t base, uint32_t pitch, int64_t rows, int64_t* bursts,
                int64_t* bytes) {
  std::set<int64_t> seen;
  for (const mdp::Burst& burst : plane.bursts) {
    int64_t row = pitch ? (int64_t(burst.addr) - int64_t(base)) / int64_t(pitch) : 0;
    if (!seen.count(row)) {
      if (int64_t(seen.size()) == rows) break;
      seen.insert(row);
    }
    ++*bursts;
    *bytes += 32 * burst.beats;
  }
}

// Bursts and bytes of the strips that hold the first lines of a tiled plane
void first_strips(const mdp::StripWalk& walk, int64_t lines, int64_t* bursts, int64_t* bytes) {
  int64_t strips = std::min<int64_t>(walk.strips, (walk.line_first + lines - 1) / 2 + 1);
  *bursts += strips * walk.tiles;
  *bytes += 128 * strips * walk.tiles;
}

}  // namespace

std::string LeadRule::str() const {
  if (!valid) return "not computed";
  if (not_urgent >= 0)
    return strf("lead %" PRId64 ", no bound: a plane of layer %d needs more bytes for its first line than its URGENT level",
                lead, not_urgent);
  std::string text = strf("lead %" PRId64 ", need %" PRId64 ", margin %+" PRId64 " (event %" PRId64 ", copy %" PRId64
                          ", memory %" PRId64 " = %" PRId64 " x (issue %" PRId64 " + L_mem %" PRId64 ")%s%s",
                          lead, need, margin, event, copy, mem, rounds, issue, memory,
                          old ? " + L_mem for old bursts" : "", full ? " + L_mem for the read limit" : "");
  if (slowest >= 0) {
    const LeadLayer& l = layer[size_t(slowest)];
    text += strf(", layer %d data %" PRId64 " + first %" PRId64 " (%d rows, %" PRId64 " bursts, %" PRId64
                 " bytes, rows %" PRId64 ")",
                 slowest, l.data, l.first, l.rows, l.bursts, l.bytes, l.rows_cycles);
  }
  text += strf(", compose %" PRId64 ", B_mem %.1f bytes per cycle)", compose, rate);
  return text;
}

LeadRule lead_rule(const mdp::Model& model, int port, int parity, int64_t copy_cycles, const LeadMemory& memory,
                   uint64_t core_ps, uint64_t port_ps, int64_t old_line_cycles) {
  LeadRule rule;
  const mdp::OutputCfg& out = model.active_output(port);
  const mdp::PortCfg& cfg = out.port;
  if (!cfg.enable) return rule;
  rule.valid = true;

  // Lead in core cycles, at most one line's cycles per line
  int64_t lines = cfg.interlaced ? int64_t(cfg.vtotal0) + cfg.vtotal1 - cfg.commit_line : cfg.vtotal0 - cfg.commit_line;
  int64_t line_cycles = int64_t(uint64_t(cfg.htotal / 2) * port_ps / core_ps);
  int64_t budget = std::min<int64_t>(out.line_budget, line_cycles);
  rule.lead = std::min<int64_t>(out.line_budget, old_line_cycles) + (lines - 1) * budget;

  // Crossing, copies and composition
  int64_t port_cycle = ceil_div(int64_t(port_ps), int64_t(core_ps));
  rule.event = int64_t(ceil_div(16 * int64_t(port_ps), int64_t(core_ps))) + 16;
  rule.copy = std::max<int64_t>(copy_cycles, 0) + 2;
  rule.compose = ceil_div(cfg.hact, 2) + kOutCoreCycles + kOutPortClocks * port_cycle;

  // First-line bursts and bytes of the output's planes, each within its URGENT level
  int64_t most_bursts = 0;
  rule.rounds = 1;
  for (int l = 0; l < mdp::kLayers; ++l) {
    const mdp::LayerCfg& c = model.active_layer(l);
    if (c.owner != port || !c.vis) continue;
    mdp::FetchPlan plan = mdp::fetch_plan(c, parity, true);
    LeadLayer& item = rule.layer[size_t(l)];
    item.shown = true;
    int64_t last = 0;
    if (c.scale_en) {
      int64_t position = c.src_vphase + (parity ? int64_t(c.vstep / 2) : 0);
      last = std::clamp<int64_t>(floor_div(position, 65536) + 2, 0, c.src_h - 1);
    }
    item.rows = int(last + 1);
    for (int p = 0; p < 2; ++p) {
      if (!plan.plane[p].used) continue;
      int64_t rows = p == 0 ? last + 1 : floor_div(c.src_y + last + 1, 2) - floor_div(c.src_y, 2) + 1;
      int64_t bursts = 0;
      int64_t bytes = 0;
      if (plan.plane[p].tiled) {
        first_strips(c.walk[p], c.field_fetch ? 2 * rows : rows, &bursts, &bytes);
      } else {
        first_rows(plan.plane[p], c.base[p], c.pitch[p], rows, &bursts, &bytes);
      }
      item.bursts += bursts;
      item.bytes += bytes;
      most_bursts = std::max(most_bursts, bursts);
      int64_t high = int64_t(c.ring[p].high) * 512;
      rule.rounds = std::max(rule.rounds, high > 0 ? ceil_div(bytes, high) : int64_t(1000));
      if (bytes > int64_t(c.ring[p].urgent) * 512 && rule.not_urgent < 0) rule.not_urgent = l;
    }
    if (c.scale_en) {
      int64_t group = (c.fmt <= mdp::kRgb888 || c.fmt == mdp::kArgb2101010) ? 4 : 8;
      item.rows_cycles = (last + 1) * ceil_div(c.src_w, group);
      item.first = 32;
    }
  }
  if (rule.not_urgent >= 0) return rule;

  // Turns of every plane that may request meantime, one burst each per turn
  int64_t turns = 0;
  std::array<int64_t, mdp::kLayers> layer_turns{};
  for (int l = 0; l < mdp::kLayers; ++l) {
    const mdp::LayerCfg& c = model.active_layer(l);
    if (!c.enabled() || !c.vis) continue;
    mdp::FetchPlan plan = mdp::fetch_plan(c, 0, false);
    for (int p = 0; p < 2; ++p) {
      if (plan.plane[p].used) layer_turns[size_t(l)] += std::min<int64_t>(most_bursts, 4 * int64_t(c.ring[p].high) + 1);
    }
    turns += layer_turns[size_t(l)];
  }

  // Memory terms
  rule.rate = 32.0 * memory.beats_per_cycle;
  rule.memory = cycles_of(memory.latency_ns + memory.stall_ns, core_ps) +
                int64_t(std::ceil(double(memory.outstanding_beats) / memory.beats_per_cycle));
  rule.issue = int64_t(std::ceil(double(turns) / memory.ars_per_cycle));
  for (int l = 0; l < mdp::kLayers; ++l) rule.old |= rule.layer[size_t(l)].shown && memory.old_bursts[size_t(l)];
  rule.full = uint64_t(turns) + memory.outstanding_bursts > 128;
  if (most_bursts)
    rule.mem = rule.rounds * (rule.issue + rule.memory) + (rule.old ? rule.memory : 0) + (rule.full ? rule.memory : 0);

  // The slowest layer, its bytes returned after every other plane's turns
  int64_t slowest = 0;
  for (int l = 0; l < mdp::kLayers; ++l) {
    LeadLayer& item = rule.layer[size_t(l)];
    if (!item.shown || item.bytes == 0) continue;
    int64_t ahead = 128 * (turns - layer_turns[size_t(l)]);
    int64_t others = int64_t(std::ceil(double(ahead) / rule.rate));
    int64_t own = int64_t(std::ceil(double(item.bytes) / rule.rate));
    item.data = others + std::max(own, item.rows_cycles);
    if (rule.slowest < 0 || item.data + item.first > slowest) {
      slowest = item.data + item.first;
      rule.slowest = l;
    }
  }

  rule.need = rule.event + rule.copy + rule.mem + slowest + rule.compose;
  rule.margin = rule.lead - rule.need;
  rule.holds = rule.margin >= 0;
  return rule;
}

}  // namespace tb
