// Port restart after a held frame start

#include <algorithm>
#include <cinttypes>
#include <deque>
#include <string>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"

using namespace tb;

namespace {

// A committed set of output 0 and its composition
struct CommittedSet {
  int id = 0;
  std::string name;
  mdp::Model model;
  bool composed = false;
  mdp::Frame frame;
};

// How a shown frame line relates to a composed frame: -1 when it is not a
// prefix of that line followed by underflow, else the pixels it shows
int shown_prefix(const mdp::Frame& shown, const mdp::Frame& want, int shown_line, int want_line, uint32_t underflow) {
  int x = 0;
  while (x < shown.width && shown.at(x, shown_line) == want.at(x, want_line)) ++x;
  for (int rest = x; rest < shown.width; ++rest) {
    if (shown.at(rest, shown_line) != underflow) return -1;
  }
  return x;
}

class RestartCheck {
 public:
  explicit RestartCheck(Bench& bench) : bench_(bench) {}

  // Keep the active set of output 0 as a candidate
  void note_set(const char* name) {
    CommittedSet set;
    set.id = ++next_id_;
    set.name = strf("set %d (%s)", set.id, name);
    set.model = bench_.model();
    sets_.push_back(set);
    while (sets_.size() > 4) sets_.pop_front();
    log().info("restart check: %s is active", sets_.back().name.c_str());
  }

  // Every shown frame is one set's composition, each line a prefix of its own line
  void frame(const mdp::Frame& shown) {
    ++frames_;
    const uint32_t underflow = bench_.model().active_output(0).port.underflow_color & 0x3FFFFFFF;

    // The noted sets from the newest, then the bench's active set, which may
    // have been committed since the last note
    CommittedSet current;
    current.name = "the active set";
    current.model = bench_.model();
    sets_.push_front(current);
    int match = -1;
    bool whole = false;
    for (int index = int(sets_.size()) - 1; index >= 0 && match < 0; --index) {
      const mdp::Frame& want = composed(sets_[size_t(index)]);
      if (want.width != shown.width || want.height != shown.height) continue;
      bool fits = true;
      bool full = true;
      for (int y = 0; y < shown.height && fits; ++y) {
        int prefix = shown_prefix(shown, want, y, y, underflow);
        fits = prefix >= 0;
        full = full && prefix == shown.width;
      }
      if (fits) {
        match = index;
        whole = full;
      }
    }
    std::string why = match < 0 ? describe(shown, underflow) : std::string();
    std::string name = match < 0 ? std::string() : sets_[size_t(match)].name;
    int id = match < 0 ? 0 : sets_[size_t(match)].id;
    sets_.pop_front();
    if (match >= 0 && id == 0) {
      note_set("shown");
      id = sets_.back().id;
      name = sets_.back().name;
    }

    if (match >= 0) {
      last_id_ = id;
      last_whole_ = whole;
      if (!whole) ++partial_;
      log().info("restart check: frame %" PRIu64 " is %s%s", frames_, name.c_str(), whole ? "" : " with underflow");
      return;
    }
    ++bad_;
    last_id_ = 0;
    last_whole_ = false;
    log().error("port 0 frame %" PRIu64 " is not the composition of one committed set: %s", frames_, why.c_str());
  }

  // The newest set shown whole since the round began
  bool newest_whole() const { return !sets_.empty() && last_id_ == sets_.back().id && last_whole_; }
  uint64_t frames() const { return frames_; }
  uint64_t bad() const { return bad_; }
  uint64_t partial() const { return partial_; }

 private:
  const mdp::Frame& composed(CommittedSet& set) {
    if (!set.composed) {
      set.frame = set.model.compose(0, 0, bench_.axi.mem);
      set.composed = true;
    }
    return set.frame;
  }

  // Which set and line each shown line comes from
  std::string describe(const mdp::Frame& shown, uint32_t underflow) {
    std::string text;
    for (int y = 0; y < shown.height; ++y) {
      std::string from = "no set";
      for (auto it = sets_.rbegin(); it != sets_.rend() && from == "no set"; ++it) {
        const mdp::Frame& want = composed(*it);
        if (want.width != shown.width) continue;
        for (int line = 0; line < want.height; ++line) {
          int prefix = shown_prefix(shown, want, y, line, underflow);
          if (prefix < 0) continue;
          std::string set = it->id ? strf("set %d", it->id) : std::string("the active set");
          from = prefix == 0 ? "underflow" : strf("line %d of %s", line, set.c_str());
          if (prefix > 0) break;
        }
      }
      text += strf("%sline %d shows %s", y ? ", " : "", y, from.c_str());
    }
    return text + strf("; pixel 0 of line 0 is 0x%08x", shown.at(0, 0));
  }

  Bench& bench_;
  std::deque<CommittedSet> sets_;
  int next_id_ = 0;
  int last_id_ = 0;
  bool last_whole_ = false;
  uint64_t frames_ = 0;
  uint64_t bad_ = 0;
  uint64_t partial_ = 0;
};

}  // namespace

// Port 0 shows an ARGB8888 G0 through gamma. Each round commits one gamma
// entry, so that its frame start waits for the gamma copy, then writes a new
// G0 surface and background color with GO, and resets port 0 so that the
// restarted port's first event reaches the core near the end of the copy, a
// cycle later each round. Whether that event shares the held frame start or
// has its own, every frame the port shows must be the composition of one
// committed set, line for line from line 0, and the newest set must be shown
// whole within three frames.
TOP_TEST(restart_held_start) {
  BenchOptions opt = args.options();
  opt.check_frames = false;
  opt.strict_fetch = false;
  opt.held_start_either = true;
  Bench bench(opt);
  Rng& rng = bench.rng;
  const int rounds = int(args.get("rounds", 25));
  const double port_per_core = double(opt.core_period_ps) / double(opt.port_period_ps[0]);

  // Port 0: 128 x 8 through gamma, with G0 from line 1 on, so that line 0 is
  // background alone and composed without waiting for memory. Each round
  // swaps G0's surface and the background color.
  const uint32_t colors[2] = {MDP_COLOR(300, 600, 900), MDP_COLOR(900, 100, 500)};
  OutputSetup out = test_output(bench, 0, 128, 256, 8, 12, colors[0]);
  out.gamma_en = true;
  // Active-low hsync, so that the restarted port's first pair is not all zero
  // and the bench sees its commit line at once
  out.hsync_pol = false;
  LayerSetup g0 = noise_graphics_layer(bench, MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 96, 7, ring_of(0, 2));
  g0.win_x = 16;
  g0.win_y = 1;
  LayerSetup other = noise_graphics_layer(bench, MDP_OWNER_OUT0, MDP_FMT_ARGB8888, 96, 7, ring_of(0, 2));
  const uint32_t bases[2] = {g0.base0, other.base0};
  for (int channel = 0; channel < 3; ++channel) write_gamma(bench, 0, channel, random_gamma(rng));
  log().info("output: %s", describe(out).c_str());

  RestartCheck check(bench);
  bench.on_frame = [&](int port, const FrameExpect&, const mdp::Frame& frame) {
    if (port == 0) check.frame(frame);
  };
  bench.program_output(0, out);
  bench.program_layer(0, g0);
  if (!bench.bring_up(MDP_GO_OUT(0)) || !bench.wait_go_done(0)) {
    log().error("stopped: port 0 did not come up");
    return bench.finish(args.name);
  }
  check.note_set("bring-up");

  // Requests of G0 at the pins: the first one at each surface since a mark
  struct FirstRequest {
    uint64_t since = 0;
    uint64_t at[2] = {0, 0};
  } first;
  bench.on_core_edge = [&] {
    const CoreOut& pins = bench.core_out();
    if (!pins.arvalid || !bench.core_in().arready || pins.arid != 0) return;
    for (int surface = 0; surface < 2; ++surface) {
      bool inside = pins.araddr >= bases[surface] && pins.araddr < bases[surface] + 96 * 4 * 7;
      if (inside && first.at[surface] == 0 && bench.cycle() >= first.since) first.at[surface] = bench.cycle();
    }
  };
  uint64_t line_cycle = 0;
  bench.on_event = [&](int port, bool commit_line, int) {
    if (port == 0 && commit_line) line_cycle = bench.cycle();
  };

  // Core cycles from the port's commit line to the first request of the
  // held frame, and from the release to the first request of the restarted
  // port's own frame, both measured; the first round releases the port
  // long after the copy so that its own frame start comes alone
  double held_after_line = 1070.0;
  double restart_cycles = 0.0;
  // Rounds by what the fetch shows: the restarted port's event came before
  // the copy's end and restarted it, so the held frame start never came; it
  // came so soon after the held frame start that the held frame fetched
  // nothing; or both frames fetched
  int restarted_copy = 0;
  int close = 0;
  int both = 0;
  for (int round = 0; round < rounds; ++round) {
    if (!bench.run_frames(0, 1) || !bench.run_to_line(0, out.commit_line + 1)) break;
    const int shown = round % 2;

    // Commit one gamma entry at the next commit line; its frame start waits for the copy
    bench.write(MDP_GAMMA(0, uint32_t(rng.range(0, 2)), uint32_t(rng.range(0, 1023))), uint32_t(rng.range(0, 4095)));
    bench.go(MDP_GO_OUT(0));
    bench.flush();
    line_cycle = 0;
    if (!bench.run_until([&] { return line_cycle != 0; }, 400000, "the commit line")) break;
    const uint64_t line_at = line_cycle;
    check.note_set("gamma entry");

    // Next surface with GO once the commit has surely reached the core, pending through the reset
    bench.run_cycles(100);
    bench.write(MDP_LAYER_BASE0(0), bases[1 - shown]);
    bench.write(MDP_OUT_BG_COLOR(0), colors[1 - shown]);
    bench.go(MDP_GO_OUT(0));
    bench.flush();

    // Reset so that the restarted port's event is due from 6 cycles before
    // the held frame start to 17 after it, a cycle later each round
    const bool calibrate = round == 0;
    const int64_t target = calibrate ? 600 : round - 7;
    const uint64_t held_guess = line_at + uint64_t(held_after_line);
    const uint64_t start = held_guess - 500;
    if (bench.cycle() + 10 > start) {
      log().error("round %d: the writes took until cycle %" PRIu64 ", the reset was due at %" PRIu64, round,
                  bench.cycle(), start);
      break;
    }
    bench.run_cycles(start - bench.cycle());
    const double hold = (500.0 + double(target) - restart_cycles) * port_per_core;
    const uint64_t port_clocks = uint64_t(std::max(1.0, hold + 0.5));
    first = FirstRequest();
    first.since = bench.cycle();
    bench.port_reset(0, port_clocks);
    uint64_t reset_at = bench.cycle();
    if (!bench.run_until([&] { return bench.sink[0]->idle(); }, 1000, "the reset") ||
        !bench.run_until([&] { return !bench.sink[0]->idle() && !bench.port_starting(0); }, 100000,
                         "the restart"))
      break;

    // The new surface is committed by the next commit line at the latest
    if (!bench.run_until([&] { return !bench.model().go_pending(0); }, 400000, "the surface commit")) break;
    check.note_set("new surface");
    if (!bench.run_frames(0, 3)) break;
    if (!check.newest_whole())
      log().error("round %d: the newest committed set was not shown whole within three frames", round);

    // Where the requests of the two frame starts fell
    const uint64_t release = reset_at + uint64_t(double(port_clocks) / port_per_core + 0.5);
    const uint64_t held = first.at[shown];
    const uint64_t own = first.at[1 - shown];
    if (calibrate) {
      held_after_line = double(held) - double(line_at);
      if (own <= release || held == 0 || own < held + 300) {
        log().error("calibration: no request of the restarted frame alone (held frame at cycle %" PRIu64
                    ", restarted frame at %" PRIu64 ", release at %" PRIu64 ")",
                    held, own, release);
        break;
      }
      restart_cycles = double(own) - double(release);
      log().info("calibration: the held frame requests at cycle %" PRIu64 ", %" PRIu64 " cycles after the commit line; "
                 "the restarted port's own frame requests %.0f cycles after the release",
                 held, held - line_at, restart_cycles);
      continue;
    }
    const int64_t offset = int64_t(release) + int64_t(restart_cycles) - int64_t(line_at) - int64_t(held_after_line);
    const char* seen = "no request of the new surface";
    if (own > release + uint64_t(restart_cycles) + 500) {
      ++restarted_copy;
      seen = "the copy restarted";
    } else if (own != 0 && held == 0) {
      ++close;
      seen = "the held frame fetched nothing";
    } else if (own != 0 && held < own) {
      ++both;
      seen = "both frames fetched";
    }
    log().info("round %d: port 0 held %" PRIu64 " port clocks from cycle %" PRIu64 ", its first requests due %" PRId64
               " cycles after the held frame's; held surface requested at cycle %" PRIu64 ", new one at %" PRIu64
               ": %s",
               round, port_clocks, reset_at, offset, held, own, seen);
  }

  bench.on_event = nullptr;
  bench.on_core_edge = nullptr;
  bench.on_frame = nullptr;
  log().info("%" PRIu64 " frames of port 0 checked, %" PRIu64 " bad, %" PRIu64 " with underflow; of %d rounds, %d "
             "restarted the copy, %d came so close after the held frame start that it fetched nothing, %d fetched "
             "both frames",
             check.frames(), check.bad(), check.partial(), rounds - 1, restarted_copy, close, both);
  if (check.frames() == 0) log().error("no frame of port 0 was checked");
  if (rounds > 1 && close == 0)
    log().error("no restarted event came within a few cycles after the held frame start, the case this test is for");
  return bench.finish(args.name);
}
