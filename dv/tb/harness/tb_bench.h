// Top-level testbench

#ifndef TB_BENCH_H
#define TB_BENCH_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "mdp_model.h"
#include "tb_apb.h"
#include "tb_axi.h"
#include "tb_dut.h"
#include "tb_lead.h"
#include "tb_log.h"
#include "tb_mon.h"
#include "tb_rng.h"
#include "tb_setup.h"
#include "tb_sink.h"

namespace tb {

struct BenchOptions {
  uint64_t seed = 1;
  uint64_t core_period_ps = 2222;
  std::array<uint64_t, kPorts> port_period_ps{{3367, 3367}};
  std::array<bool, kPorts> allow_underflow{{false, false}};  // else underflow outside reset frames is an error
  bool strict_fetch = true;      // a frame fetched only in part is an error (no hit, no reset)
  int stall_every_lines = 0;     // stall of the memory every N lines of port 0
  int stall_line = 0;            // frame line of port 0 at which a stall starts
  double stall_ns = 0.0;
  bool verbose = false;
  uint64_t trace_pairs = 0;  // port levels logged after each settings load
  bool mon_reads = true;     // CRC_RESULT read after every monitor result
  // Frames are handed to on_frame unchecked; the test checks them itself
  bool check_frames = true;
  // A restarted port's first event may reach the core around the end of the
  // copies that a held frame start waits for: either outcome is followed
  bool held_start_either = false;
  std::vector<std::string> plusargs;  // passed to Verilator
};

// A layer hit by a bus error in one frame
struct HitRecord {
  int layer = 0;
  bool certain = false;
  int64_t limit = 0;  // window pixel index from which the layer must show fill, at the latest
  std::string why;
};

// What one frame or field of an output must show
struct FrameExpect {
  uint64_t serial = 0;
  int parity = 0;
  uint64_t start_cycle = 0;
  bool all_underflow = false;  // no composition: the core was in reset or its output disabled
  bool tolerant = false;       // lines may end early in underflow (reset in the frame)
  bool first = false;          // the frame a commit starts, or one that waited for copies
  bool lead_short = false;     // first, and its lead breaks the rule: underflow accepted
  LeadRule lead;
  std::vector<std::pair<int, mdp::Model>> models;  // alternative id, model at the frame start
  std::vector<HitRecord> hits;
};

// One frame's fetch of one layer against the model's burst list
struct FetchSeq {
  bool valid = false;
  int layer = 0;
  int owner = 0;
  uint64_t serial = 0;
  int parity = 0;
  uint64_t start_cycle = 0;
  uint64_t start_slack = 0;  // cycles to the design's frame start, at most
  mdp::FetchPlan plan;
  mdp::LayerCfg cfg;
  std::array<size_t, 2> issued{{0, 0}};
  std::array<size_t, 2> done{{0, 0}};
  bool hit = false;
  bool hit_unsure = false;  // the hit may have fallen in the frame before
  uint64_t hit_cycle = 0;
  bool excused = false;  // may end in part, its output was reset
  bool read_any = false;
  uint64_t first_read_cycle = 0;
  bool before_reset = false;  // started just before a reset of its port, which may have cut its event
  bool complete() const {
    return issued[0] == plan.plane[0].bursts.size() && issued[1] == plan.plane[1].bursts.size();
  }
};

// Write-back: one frame against the model's bursts
struct WbFrame {
  uint64_t serial = 0;
  uint64_t start_lo = 0;  // the frame start lies in [start_lo, start_cycle]
  uint64_t start_cycle = 0;
  mdp::WbCfg cfg;
  mdp::WbResult want;
  bool interlaced = false;
  std::array<size_t, 2> issued{{0, 0}};   // AWs taken per plane
  uint64_t last_aw_cycle = 0;             // latest AWVALID rise of its bursts
  std::array<size_t, 2> written{{0, 0}};  // bursts whose last beat was taken
  size_t responses = 0;
  bool error = false;         // a B response other than OKAY
  uint64_t error_cycle = 0;
  bool error_or_earlier = false;  // the frame may have ended before that response
  bool outcome_read = false;      // WB_STATUS read once the frame ended
  bool source_done = false;   // the source has surely sent its last pixel
  uint64_t source_done_cycle = 0;
  bool seen_first_line = false;
  bool source_held = false;   // its port was reset before showing the frame's end
  bool may_cut = false;       // a source frame start met it while it might still receive pixels
  bool may_overflow = false;  // the test let memory fall behind
  bool overflowed = false;
  bool writes_done = false;   // every burst written and answered OKAY
  uint64_t writes_done_cycle = 0;
  bool ended = false;
  bool done = false;
  uint64_t end_lo = 0;  // busy ends in [end_lo, end_hi]
  uint64_t end_hi = 0;
  uint64_t byte_errors = 0;
  // Read errors on the source: the frame or layer frame it captures, the hits
  // recorded for it and the model it started with, to find where fill begins
  uint64_t source_serial = 0;
  std::vector<HitRecord> hits;
  std::shared_ptr<const mdp::Model> model;
  size_t bursts() const { return want.plane[0].bursts.size() + want.plane[1].bursts.size(); }
  size_t issued_all() const { return issued[0] + issued[1]; }
  bool abandoned() const { return ended && !done; }
};

// Write-back under read errors: the unknown pixel from which a hit layer of
// the source shows its fill, at most high of its pixels
struct FillUnknown {
  int layer = 0;
  int64_t pixels = 0;
  int64_t high = 0;
};
struct FillMatch {
  bool found = false;
  std::vector<int64_t> from;
  uint64_t wrong = 0;  // bytes of the nearest capture that differ
  uint64_t evaluations = 0;
  std::string first;
};
// The fill pixels with which the model's capture gives every byte got at addrs
// (in address order)
FillMatch match_fill(const mdp::Model& model, const mdp::Memory& mem, const std::vector<uint32_t>& addrs,
                     const std::vector<uint8_t>& got, const std::vector<FillUnknown>& unknowns);

class Bench : public SinkListener {
 public:
  explicit Bench(const BenchOptions& options);
  ~Bench() override;

  BenchOptions opt;
  Rng rng;
  ApbDriver apb;
  AxiMemory axi;
  MonTracker mon;
  std::array<std::unique_ptr<FrameSink>, kPorts> sink;

  // The reference model (the first alternative while several are open)
  mdp::Model& model() { return alts_.front().model; }
  size_t alternatives() const { return alts_.size(); }
  const std::string& alternative_label() const { return alts_.front().label; }

  // Time
  uint64_t cycle() const { return cycle_; }
  uint64_t now_ps() const { return now_ps_; }
  void set_port_period(int port, uint64_t period_ps) { clock_[port_domain(port)].period = period_ps; }
  void run_cycles(uint64_t cycles);
  void run_us(double us) { run_cycles(uint64_t(us * 1e6 / double(opt.core_period_ps)) + 1); }
  bool run_until(const std::function<bool()>& done, uint64_t max_cycles, const char* what);
  // Run until the port has captured count more frames or fields
  bool run_frames(int port, int count, uint64_t max_cycles = 0);
  // Run until the port reaches the start of this frame line
  bool run_to_line(int port, int frame_line, uint64_t max_cycles = 0);

  // Register accesses, checked against the model as they complete
  void write(uint32_t addr, uint32_t data, uint32_t strb = 0xF);
  void write_at(uint32_t addr, uint32_t data, uint64_t not_before, bool guarded);
  // A shadow write whose order against the next commit point of owner is
  // unknown: both orders are kept as alternatives until results tell them apart
  void write_racing_commit(int owner, uint32_t addr, uint32_t data, uint64_t not_before = 0);
  // Any access, checked like the others; its own done callback runs after the check
  void push(ApbOp op);
  uint32_t read(uint32_t addr);
  ApbResult read_raw(uint32_t addr);
  ApbResult access(const ApbOp& op);
  void flush();

  // Memory for a new surface, never handed out before, so that surfaces on
  // display are never overwritten
  uint32_t alloc(uint32_t bytes);

  // Programs
  void program_output(int out, const OutputSetup& setup);
  void program_layer(int layer, const LayerSetup& setup);
  void write_clut(int layer, const std::vector<uint32_t>& entries);
  void go(uint32_t mask);
  // Wait until the model has no GO pending for the owner (committed or
  // rejected) and the table copies of a commit have ended
  bool wait_go_done(int owner, uint64_t max_cycles = 400000);
  // GO of each owner in the mask in turn, each waited for, so that no commit
  // point of one owner falls near the checker latency after another's commit
  void commit_each(uint32_t mask);
  // Program, GO and wait for the port to run its first frame
  bool bring_up(uint32_t go_mask, uint64_t max_cycles = 2000000);

  // Resets
  void core_reset(uint64_t cycles);
  void port_reset(int port, uint64_t port_cycles);
  bool core_in_reset() const { return core_reset_active_; }
  uint64_t core_release_cycle() const { return core_release_cycle_; }

  // Outcome of the owner's latest commit point with GO pending
  mdp::Model::Outcome last_outcome(int owner) const { return outcome_[size_t(owner)]; }

  // Checks of status registers at a quiet time
  void check_status();

  // Totals
  uint64_t frames_checked(int port) const { return frames_checked_[port]; }
  uint64_t frames_bad(int port) const { return frames_bad_[port]; }
  uint64_t underflow_pixels(int port) const { return underflow_total_[port]; }
  uint64_t frame_starts(int port) const { return frame_serial_[port]; }
  int errors() const { return log().errors; }
  bool irq_pin() const { return out_.irq; }
  // Faults the memory injected and the layer hits they caused
  uint64_t faults_injected() const { return faults_injected_; }

  // Lead rule of the interface specification, section Frame start, at every
  // frame start: the memory side from the AXI model, and the rule of the
  // latest frame start of each port
  LeadMemory lead_memory(int port, int64_t lead_lines) const;
  const LeadRule& last_lead(int port) const { return last_lead_[port]; }
  struct LeadStats {
    uint64_t met = 0;        // first frames whose lead meets the rule
    uint64_t broken = 0;     // and whose lead breaks it
    uint64_t accepted = 0;   // of those, frames shown with underflow pixels
    uint64_t merged = 0;     // frame starts shared with a later event's
    uint64_t steady_broken = 0;  // frame starts with no copy whose lead breaks the rule
    int64_t least_margin = INT64_MAX;  // over the first frames that meet it
  };
  const LeadStats& lead_stats() const { return lead_stats_; }
  // Cycle of the first read of a layer's frame or field, once it has come
  bool first_read(int layer, uint64_t serial, uint64_t* cycle) const;

  // Random fault injection on accepted bursts
  struct FaultMix {
    double burst_probability = 0.0;
    bool slverr = true;
    bool decerr = true;
    bool early_last = true;
    bool late_last = true;
    bool last_beat_only = false;
    std::array<bool, 4> layers{{true, true, true, true}};
    // Also on the layers owned by write-back, and at most one hit layer in a
    // captured frame, so that the capture can be matched
    bool wb_layers = false;
    // Any number of hit layers in a captured frame, matched together
    bool wb_any_layers = false;
  } faults;
  // A fault on the next burst of a layer accepted after a cycle, of one
  // plane or of either, or with last_burst on the next one that ends its
  // plane's frame. A Fault::kOtherId plan returns the burst's last beat with
  // an RID of 4 to 7, which the design drops, so the burst stays outstanding
  // until the layer's quiet time runs out.
  void inject_fault(int layer, FaultPlan plan, uint64_t after_cycle = 0, int plane = -1, bool last_burst = false);
  // Lost last beats whose bursts the design has since forgotten, and those
  // that belonged to an older epoch by then
  uint64_t lost_forgotten() const { return lost_forgotten_; }
  uint64_t lost_older_epoch() const { return lost_older_epoch_; }

  int finish(const std::string& test_name);

  // Sink events
  void sink_event(int port, bool commit_line, int parity, uint64_t time_ps) override;
  void sink_frame(int port, int parity, const mdp::Frame& frame, const mdp::PortCfg& cfg) override;
  void sink_line(int port, int frame_line, uint64_t time_ps) override;
  void sink_state(int port, bool running, uint64_t time_ps) override;

  // Hooks for tests, called on every sink event and every checked frame
  std::function<void(int port, bool commit_line, int parity)> on_event;
  std::function<void(int port, const FrameExpect&, const mdp::Frame&)> on_frame;
  // Called after the edge that ends a reset: domain 0 core, 1 and 2 the ports
  std::function<void(int domain)> on_release;
  // Called at the first edge of a core reset, after the bus models were reset
  std::function<void()> on_core_reset;
  // Called at every core edge, before it is applied, with the levels it samples
  std::function<void()> on_core_edge;
  // Called after every edge of a port clock with the port's new levels
  std::function<void(int port, const PortOut& pins, bool reset_sampled)> on_port_edge;
  // Levels at the core edge of on_core_edge: the design's outputs and the bench's drive
  const CoreOut& core_out() const { return out_; }
  const CoreIn& core_in() const { return in_; }

  // Core cycle of the next commit point of a running port, or -1
  int64_t predicted_commit_cycle(int port) const;
  // The latest start of a port: core cycle of its first commit-line event,
  // and the cycle its first levels showed it
  bool port_starting(int port) const { return start_[port].armed; }
  uint64_t start_event_cycle(int port) const { return start_[port].event_cycle; }
  uint64_t start_seen_cycle(int port) const { return start_[port].seen_cycle; }

  // Error for a result the model predicted from a table entry never written
  void check_table_use(const mdp::Model& model);

  // Interrupt watch: IRQ_ENABLE holds only these bits, and the harness clears
  // each one after o_irq rises. With FRAMEk enabled the harness places every
  // commit-line event of output k exactly from its frame start; with COMMITk
  // it checks the cycle in which each COMMIT of owner k is raised.
  void watch_irq(uint32_t bits);
  struct PlacedEvent {
    bool valid = false;
    bool exact = false;      // one cycle fits the frame start
    uint64_t lo = 0;         // cycles that fit it
    uint64_t hi = 0;
    uint64_t event = 0;      // cycle taken
    uint64_t frame_start = 0;
    bool committed = false;  // the GO pending there committed
    bool start = false;      // first event of a starting port
    bool restarted = false;  // its frame was started again from the commit
  };
  const PlacedEvent& placed_event(int port) const { return placed_[port]; }
  uint64_t commits_raised(int owner) const { return commits_raised_[size_t(owner)]; }
  // The owner's last table copies end within these cycles
  uint64_t copy_end_lo(int owner) const { return copy_end_lo_[size_t(owner)]; }
  uint64_t copy_end_hi(int owner) const { return copy_end_[size_t(owner)]; }
  // First events of a restarted port that shared a frame start waiting for table copies
  uint64_t shared_starts(int port) const { return shared_starts_[size_t(port)]; }

  // Write-back
  uint64_t wb_frames_started() const { return wb_serial_; }
  uint64_t wb_frames_done() const { return wb_done_count_; }
  uint64_t wb_frames_exact() const { return wb_exact_count_; }  // done, and every byte equal to the model
  uint64_t wb_frames_abandoned() const { return wb_abandoned_count_; }
  uint64_t wb_skips() const { return wb_skip_count_; }
  const WbFrame* wb_frame() const { return wb_frames_.empty() ? nullptr : &wb_frames_.back(); }
  bool wb_busy() const;  // a frame runs, or its end is not surely past
  // Run until count more write-back frames have ended
  bool run_wb_frames(int count, uint64_t max_cycles = 0);
  // Memory may fall behind for longer than the write FIFO covers: the running
  // frame may end in overflow, which a read of WB_STATUS settles
  void wb_expect_overflow();
  // Every blender frame taken from now on may end in overflow, as a scaled
  // capture may; reads of WB_STATUS in the background settle each one
  bool wb_overflow_allowed = false;
  // Frames that ended in overflow
  uint64_t wb_overflows() const { return wb_overflow_count_; }
  // Answer a burst of the next frames (plane, index in the plane) with bresp
  void wb_inject_bresp(int plane, size_t index, uint32_t bresp = 2);
  // Called when a write-back frame has ended
  std::function<void(const WbFrame&)> on_wb_frame;

 private:
  struct Clock {
    uint64_t period = 0;
    uint64_t next = 0;
    bool level = false;
  };
  struct Alt {
    int id = 0;
    std::vector<int> lineage{0};  // own id, then the ids it was forked from
    std::string label;            // the order of a racing write this alternative stands for
    mdp::Model model;
    struct Deferred {
      int owner;
      uint32_t addr;
      uint32_t data;
    };
    std::vector<Deferred> deferred;
  };
  struct IrqBit {
    uint64_t certain_at = UINT64_MAX;
    uint64_t last_event = 0;
    bool any = false;
    bool possible = false;
  };
  struct CountEvent {
    uint64_t cycle;
    bool certain;
  };

  void step();
  void core_pre_edge();
  void core_post_edge();
  void port_post_edge(int port);
  void apb_done(const ApbOp& op, const ApbResult& result);
  bool apb_may_start(const ApbOp& op, uint64_t completion);
  void idle_commits();
  void commit_point(int owner, uint64_t cycle, bool at_event);
  void after_commit(int owner, const mdp::Model& before, const mdp::Model& after, bool at_event);
  // event is the event's core cycle, when it differs from cycle
  void frame_start(int port, int parity, uint64_t cycle, uint64_t slack, bool certain = true, int64_t event = -1);
  void lead_check(int port, FrameExpect& expect, uint64_t event);
  void merge_start(int port, uint64_t event);
  void arm_start(int port, const mdp::PortCfg& cfg, uint64_t port_clocks, uint64_t core_clocks);
  void place_start(int port, uint64_t time_ps);
  void port_reset_frames(int port);
  void restart_frames(int port, uint64_t serial, uint64_t event_cycle);
  uint64_t port_to_core(int port, uint64_t port_clocks) const;
  void mon_frame(int port, int parity, const mdp::Frame& frame, const mdp::PortCfg& cfg);
  void check_frame(int port, FrameExpect& expect, const mdp::Frame& frame, const mdp::PortCfg& cfg);
  std::string describe_difference(const mdp::Model& model, int port, const mdp::Frame& want,
                                  const mdp::Frame& frame) const;
  bool check_against(const mdp::Model& model, int port, FrameExpect& expect, const mdp::Frame& frame,
                     uint32_t underflow_color, int64_t* underflow, std::string* why);
  bool commits_at_events(int owner) const;
  void irq_event(int bit, uint64_t cycle, uint64_t latency, bool certain);
  void check_read(uint32_t addr, const ApbResult& result);
  // Accesses completed while a commit-line event waits to be placed are held
  // and replayed around it
  void enqueue(ApbOp op);
  bool holding() const;
  void release_held(uint64_t before);
  void irq_pre_edge();
  void place_event(int port, uint64_t lo, uint64_t hi, int64_t start_at);
  void prune(const std::vector<int>& keep_ids, const char* reason);

  // Fetch tracking
  uint64_t on_ar(const ReadBurst& burst);
  void on_burst_done(const ReadBurst& burst, bool ok);
  void on_fault(const ReadBurst* burst, Fault kind, uint32_t id, uint64_t cycle);
  void lost_pre_edge();
  FaultPlan choose_fault(const ReadBurst& burst);
  FetchSeq* find_seq(int layer, uint64_t serial);
  int64_t first_missing_pixel(const FetchSeq& seq) const;
  void record_hit(int port, uint64_t serial, const HitRecord& hit);

  // Write-back tracking
  void wb_source_start(int source, uint64_t cycle, uint64_t slack);
  void wb_start_layers(uint64_t cycle);
  void wb_on_aw(WriteBurst& burst);
  void wb_on_w(const WriteBurst& burst, int beat, const BeatData& data, uint32_t strobes, uint64_t cycle);
  void wb_on_b(const WriteBurst& burst, uint64_t cycle);
  void wb_try_end(WbFrame& frame, uint64_t cycle);
  void wb_end(WbFrame& frame, uint64_t lo, uint64_t hi, bool done);
  uint64_t wb_check_memory(WbFrame& frame, bool complete);
  void wb_source_line(int port, int frame_line);
  void wb_port_reset(int port);
  void wb_shared_start(int port, uint64_t held_serial, uint64_t serial, uint64_t event_cycle);
  bool wb_prepare(int source, uint64_t cycle, uint64_t slack, const mdp::Model& model, WbFrame* frame);
  void wb_settle_candidate(bool taken, uint64_t cycle);
  bool wb_offer_candidate(int source, uint64_t cycle, uint64_t slack, const char* why);
  void wb_background_read(uint64_t not_before);
  void wb_pre_edge();
  void wb_status_event(int bit, uint64_t cycle, uint64_t latency, bool certain);
  void wb_check_read(uint32_t addr, const ApbResult& result);
  void wb_cleared(uint32_t data, uint64_t cycle);
  void wb_reset();
  void wb_finish();
  WbFrame* wb_find(uint64_t serial);
  template <typename Visit>
  void wb_each_open_frame(Visit&& visit);
  void wb_record_hit(int source, uint64_t serial, const HitRecord& hit);
  void wb_layer_hit(const FetchSeq& seq, const HitRecord& hit);
  bool wb_fault_allowed(const FetchSeq& seq) const;
  uint64_t wb_check_hit_memory(WbFrame& frame, bool complete);

  std::unique_ptr<Dut> dut_;
  std::array<Clock, kDomains> clock_;
  uint64_t now_ps_ = 0;
  uint64_t cycle_ = 0;
  CoreIn in_;
  CoreOut out_;

  std::vector<Alt> alts_;
  int next_alt_id_ = 1;
  struct Racing {
    bool active = false;
    bool point_seen = false;
    int owner = 0;
    uint32_t addr = 0;
    uint32_t data = 0;
    std::vector<int> applied;
  } racing_;

  // Resets
  uint64_t core_reset_left_ = 0;
  bool core_reset_driven_ = false;
  bool core_reset_active_ = false;
  uint64_t core_release_cycle_ = 0;
  std::array<uint64_t, kPorts> port_reset_left_{};
  std::array<bool, kPorts> port_reset_driven_{};
  std::array<bool, kPorts> port_reset_active_{};
  std::array<bool, kPorts> port_ever_reset_{};

  // Outputs
  std::array<uint64_t, kPorts> frame_serial_{};
  std::array<std::deque<std::shared_ptr<FrameExpect>>, kPorts> expects_;
  std::array<uint64_t, kPorts> frames_checked_{};
  std::array<uint64_t, kPorts> frames_bad_{};
  std::array<uint64_t, kPorts> underflow_total_{};
  std::array<uint64_t, kPorts> underflow_since_clear_{};
  std::array<uint64_t, kPorts> underflow_unknown_{};  // pixels of frames that did not match
  std::array<uint64_t, kPorts> lines_seen_{};
  std::array<bool, kPorts> port_running_{};
  std::array<uint64_t, kPorts> port_state_cycle_{};
  std::array<std::vector<CountEvent>, kPorts> frame_events_;
  uint64_t last_commit_cycle_ = 0;
  uint64_t idle_commit_cycle_ = 0;
  uint64_t event_commit_until_ = 0;
  std::array<uint64_t, 3> copy_end_{};
  std::array<uint64_t, 3> copy_end_lo_{};  // the copies end in [copy_end_lo_, copy_end_]
  std::array<uint64_t, 3> copy_start_{};   // commit point that started them
  std::array<uint64_t, 3> copy_unsure_reported_{};
  uint64_t commits_seen_ = 0;
  std::array<bool, kPorts> committed_at_event_{};
  std::array<mdp::Model::Outcome, 3> outcome_{};

  // Lead rule: the latest rule, a first frame whose field 1 follows, and the
  // frame start the latest event waits for (cycle, serial, frame_start cycle)
  std::array<LeadRule, kPorts> last_lead_{};
  LeadStats lead_stats_;
  std::array<bool, kPorts> lead_first_{};
  std::array<bool, kPorts> lead_starting_{};
  std::array<bool, kPorts> steady_noted_{};
  struct DueStart {
    uint64_t cycle = 0;
    uint64_t serial = 0;
    uint64_t noted = 0;
  };
  std::array<DueStart, kPorts> due_start_{};

  // Start of an idle port, whose first commit-line event is placed once its
  // first levels are seen; its frame starts earlier with bounds until then
  struct PortStart {
    bool armed = false;
    uint64_t armed_cycle = 0;
    uint64_t latest_cycle = 0;  // latest core cycle of the event at the port
    uint64_t serial = 0;        // frame started for the event, 0 if none
    bool unsure_reported = false;
    uint64_t event_cycle = 0;  // placed event of the latest start, and the cycle it was seen
    uint64_t seen_cycle = 0;
  };
  std::array<PortStart, kPorts> start_{};

  // A frame start that waited for table copies when its port was reset, which
  // the restarted port's first event shares if it reaches the core before
  // the copies end
  struct HeldStart {
    bool valid = false;
    uint64_t serial = 0;
    uint64_t copy_lo = 0;
    uint64_t copy_hi = 0;
  };
  std::array<HeldStart, kPorts> reset_start_{};
  std::array<uint64_t, kPorts> shared_starts_{};

  // Events waiting to be placed, held accesses and the interrupt watch
  struct Waiting {
    bool active = false;
    bool start = false;
    bool by_irq = false;
    uint64_t since = 0;  // earliest core cycle of the event
    uint64_t hi = 0;     // latest
    int parity = 0;
  };
  std::array<Waiting, kPorts> waiting_{};
  std::array<PlacedEvent, kPorts> placed_{};
  struct Held {
    ApbOp op;
    ApbResult result;
    std::function<void(const ApbOp&, const ApbResult&)> body;
  };
  std::vector<Held> held_;
  uint32_t irq_watch_ = 0;
  bool irq_level_ = false;
  std::array<std::vector<uint64_t>, 3> commit_unraised_;
  std::array<uint64_t, 3> commits_raised_{};
  std::array<bool, kPorts> start_load_pending_{};
  bool placing_exact_ = false;  // a commit point at an exactly placed cycle
  uint64_t point_cycle_ = 0;    // cycle of the commit point being carried out
  bool point_exact_ = false;
  std::array<mdp::PortCfg, kPorts> start_load_{};

  // Fetch
  std::array<FetchSeq, 4> current_;
  std::array<FetchSeq, 4> pending_;
  std::array<std::deque<FetchSeq>, 4> history_;
  std::array<uint64_t, 4> released_cycle_{};
  std::array<bool, 4> released_{};
  struct Directed {
    int layer;
    FaultPlan plan;
    uint64_t after;
    int plane;
    bool last_burst;
  };
  std::deque<Directed> directed_;
  struct LostBeat {
    int layer;
    uint64_t serial;
    uint64_t quiet_from;  // the layer's latest beat or AR handshake before the time ran out
    uint64_t next_start;  // latest cycle of the layer's next frame start, 0 before it
  };
  std::vector<LostBeat> lost_;
  uint64_t lost_forgotten_ = 0;
  uint64_t lost_older_epoch_ = 0;
  std::array<uint64_t, 4> last_fault_serial_{};
  uint64_t faults_injected_ = 0;

  // Status
  std::array<IrqBit, 32> irq_;
  std::array<std::vector<CountEvent>, 4> bus_errors_;

  // Write-back
  std::deque<WbFrame> wb_frames_;
  uint64_t wb_serial_ = 0;
  uint64_t wb_done_count_ = 0;
  uint64_t wb_exact_count_ = 0;
  uint64_t wb_clear_cycle_ = 0;  // latest write clearing WB_STATUS done or IRQ_STATUS WB_DONE
  uint64_t wb_outcome_clear_cycle_ = 0;  // latest write clearing WB_STATUS overflow, bus error or skipped
  uint64_t wb_abandoned_count_ = 0;
  uint64_t wb_skip_count_ = 0;
  // A frame start that met a held frame written in full, taken or not
  bool wb_candidate_valid_ = false;
  WbFrame wb_candidate_;
  // A start that met the end of the running frame: not taken, it was skipped
  bool wb_candidate_skip_ = false;
  bool wb_read_queued_ = false;
  uint64_t wb_overflow_count_ = 0;
  // WB_STATUS overflow may still hold the event of an ended frame until a
  // clear after that frame's end
  bool wb_overflow_stale_ = false;
  uint64_t wb_overflow_stale_until_ = 0;
  uint64_t wb_layer_serial_ = 0;
  bool wb_ever_enabled_ = false;
  std::array<IrqBit, 5> wb_status_;
  bool wb_beat_seen_ = false;
  uint64_t wb_last_beat_cycle_ = 0;
  int wb_idle_after_ = 0;
  struct BrespPlan {
    int plane;
    size_t index;
    uint32_t bresp;
  };
  std::vector<BrespPlan> wb_bresp_plans_;

  std::vector<std::string> unwritten_reported_;
  bool urgent_reported_ = false;
  bool window_noted_ = false;
  uint32_t next_surface_ = 0x40000000;
  bool apb_waiting_ = false;
  ApbResult apb_result_;
};

}  // namespace tb

#endif
