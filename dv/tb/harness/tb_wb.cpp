// Top-level testbench: write-back

#include <algorithm>
#include <cinttypes>

#include "mdp_regs.h"
#include "tb_wb.h"

namespace tb {

namespace {

constexpr uint64_t kWbTag = 1ull << 63;
constexpr uint64_t kWbIrqLatency = 64;
// A source frame start reaches write-back within the port event latency; a
// frame end is seen at the last B, and busy clears a few cycles later
constexpr uint64_t kWbEndMargin = 64;
constexpr uint64_t kWbStartSlack = 16;
// Bytes compared are reported in detail up to this count per frame
constexpr uint64_t kWbByteReports = 4;
// Frames that START gives a layer are numbered apart from its frames on a
// port, so that a layer lent to write-back and back never meets an old number
constexpr uint64_t kWbLayerSerials = 1ull << 30;

uint64_t wb_tag(uint64_t serial, int plane, size_t index) {
  return kWbTag | (uint64_t(plane & 1) << 55) | ((uint64_t(index) & 0xFFFFFF) << 31) | (serial & 0x7FFFFFFF);
}
int wb_tag_plane(uint64_t tag) { return int((tag >> 55) & 1); }
size_t wb_tag_index(uint64_t tag) { return size_t((tag >> 31) & 0xFFFFFF); }
uint64_t wb_tag_serial(uint64_t tag) { return tag & 0x7FFFFFFF; }

const char* kStatusNames[5] = {"busy", "done", "overflow", "bus error", "skipped"};

// A frame is numbered once its start is taken
std::string frame_name(const WbFrame& frame) {
  return frame.serial ? strf("%" PRIu64, frame.serial) : strf("starting at cycle %" PRIu64, frame.start_lo);
}

// Cycles after the last output beat in which a layer source may still send
// rows that no output row needs (the interface specification, section Scaler
// throughput): (src_h - 1 - m_last) x W_in + 8, with W_in = ceil(src_w / 2)
// and m_last = clamp(floor(P / 2^16) + 2, 0, src_h - 1) of the last row
uint64_t layer_source_tail(const WbFrame& frame) {
  int64_t src_w = 0;
  int64_t src_h = 0;
  bool interlaced = false;
  if (frame.cfg.source < 2 || !frame.model || !frame.model->wb_source_size(&src_w, &src_h, &interlaced)) return 0;
  int64_t rows = frame.want.height;
  if (src_w <= 0 || src_h <= 0 || rows <= 0 || interlaced) return 0;
  int64_t m_last = rows - 1;
  if (frame.cfg.scale_en) {
    int64_t pos = frame.cfg.vphase + (rows - 1) * int64_t(frame.cfg.vstep);
    int64_t n = pos >= 0 ? pos / 65536 : -((-pos + 65535) / 65536);
    m_last = std::min(std::max(n + 2, int64_t(0)), src_h - 1);
  } else if (rows >= src_h) {
    return 0;
  }
  int64_t w_in = (src_w + 1) / 2;
  return uint64_t((src_h - 1 - m_last) * w_in + 8);
}

// Visit each byte a capture has written with the model's value: every byte of
// a done frame, the strobed bytes of the bursts written of an abandoned one
template <typename Visit>
void for_each_written_byte(const WbFrame& frame, bool complete, Visit&& visit) {
  if (complete) {
    for (const auto& byte : frame.want.bytes) visit(byte.addr, byte.value);
    return;
  }
  for (int p = 0; p < 2; ++p) {
    const auto& list = frame.want.plane[size_t(p)].bursts;
    for (size_t n = 0; n < frame.written[size_t(p)] && n < list.size(); ++n) {
      for (int beat = 0; beat < list[n].beats; ++beat) {
        uint32_t addr = list[n].addr + 32u * uint32_t(beat);
        uint32_t strobes = beat == list[n].beats - 1 ? list[n].last_strobe : 0xFFFFFFFFu;
        for (int byte = 0; byte < 32; ++byte) {
          uint8_t want = 0;
          if (((strobes >> byte) & 1u) && frame.want.byte_at(addr + uint32_t(byte), &want))
            visit(addr + uint32_t(byte), want);
        }
      }
    }
  }
}

}  // namespace

// State

WbFrame* Bench::wb_find(uint64_t serial) {
  for (auto& frame : wb_frames_) {
    if (frame.serial == serial) return &frame;
  }
  return nullptr;
}

bool Bench::wb_busy() const {
  if (wb_candidate_valid_) return true;
  if (wb_frames_.empty()) return false;
  const WbFrame& frame = wb_frames_.back();
  return !frame.ended || cycle_ <= frame.end_hi;
}

void Bench::wb_status_event(int bit, uint64_t cycle, uint64_t latency, bool certain) {
  IrqBit& state = wb_status_[size_t(bit)];
  state.any = true;
  state.last_event = std::max(state.last_event, cycle);
  if (certain) state.certain_at = std::min(state.certain_at, cycle + latency);
  else state.possible = true;
  irq_event(13 + bit, cycle, latency, certain);
}

// Frame starts

void Bench::wb_source_start(int source, uint64_t cycle, uint64_t slack) {
  const mdp::WbCfg& cfg = model().active_wb();
  if (!cfg.enable) return;
  bool layer_start = source < 0;
  if (layer_start ? cfg.source < 2 : cfg.source != source) return;

  // A start whose acceptance depends on a running table copy or an unknown frame end
  auto copy_may_run = [&] {
    if (cycle >= copy_end_[mdp::kOwnerWb]) return false;
    log().error("write-back frame start at cycle %" PRIu64 " before its table copy surely ended (cycle %" PRIu64
                "): acceptance unpredictable",
                cycle, copy_end_[mdp::kOwnerWb]);
    return true;
  };
  auto end_unknown = [&](const WbFrame& run) {
    log().error("write-back frame start at cycle %" PRIu64 " while the end of frame %" PRIu64
                " is unknown: read WB_STATUS first",
                cycle, run.serial);
  };

  // Busy: not captured, and a frame still receiving its source is cut
  if (!wb_frames_.empty()) {
    WbFrame& run = wb_frames_.back();
    bool busy = !run.ended || cycle <= run.end_hi;
    // A start within the span in which the frame ends, or one that meets a
    // frame that may have ended in overflow after its source was done, is
    // taken if write-back is idle by then and skipped otherwise
    if (!layer_start && busy && run.ended && cycle >= run.end_lo &&
        wb_offer_candidate(source, cycle, slack, "within the end of the running frame"))
      return;
    if (!layer_start && busy && !run.ended && run.may_overflow && !run.may_cut && run.source_done &&
        !run.writes_done && wb_offer_candidate(source, cycle, slack, "after a frame that may have overflowed"))
      return;
    // A frame whose port was held may still receive pixels, or may have
    // overflowed unseen: the start is taken if write-back is idle by then,
    // and otherwise skipped, cutting the frame if it still receives pixels
    if (!layer_start && busy && !run.ended && run.may_overflow && run.source_held && !run.writes_done &&
        wb_offer_candidate(source, cycle, slack, "after a frame with its port held that may have overflowed")) {
      run.may_cut = true;
      return;
    }
    if (busy && run.ended && cycle >= run.end_lo) {
      log().error("write-back frame start at cycle %" PRIu64 " within the end of frame %" PRIu64
                  " (cycles %" PRIu64 " to %" PRIu64 "): acceptance unpredictable",
                  cycle, run.serial, run.end_lo, run.end_hi);
      return;
    }
    // A frame written in full while its port was held may have received its
    // last pixel unseen and ended, so this start may be taken. The next AW or
    // WB_STATUS read tells which. A start placed late that surely came by the
    // last B met the held frame still being written.
    bool written = run.writes_done && (!run.source_held || run.writes_done_cycle < cycle + slack);
    if (busy && !layer_start && !run.ended && run.source_held && written && !run.source_done) {
      if (wb_candidate_valid_) {
        end_unknown(run);
        return;
      }
      if (copy_may_run()) return;
      mdp::Model next = model();
      next.wb_frame_start();
      WbFrame candidate;
      if (!wb_prepare(source, cycle, slack, next, &candidate)) return;
      wb_candidate_ = std::move(candidate);
      wb_candidate_valid_ = true;
      wb_status_event(4, cycle, slack + kWbIrqLatency, false);
      log().info("write-back: source frame start after frame %" PRIu64 " was written in full with its port held: "
                 "taken if the frame has ended, else the frame is cut",
                 run.serial);
      return;
    }
    if (busy) {
      if (!run.ended && (run.may_overflow || run.may_cut) && !run.writes_done) end_unknown(run);
      ++wb_skip_count_;
      wb_status_event(4, cycle, slack + kWbIrqLatency, true);
      // A layer source still sends dropped rows after its last burst's data
      bool receiving = layer_start ? run.issued_all() < run.bursts() ||
                                         cycle <= run.last_aw_cycle + layer_source_tail(run)
                                   : !run.source_done;
      if (receiving && !written && layer_start && run.issued_all() == run.bursts())
        log().info("write-back: START at cycle %" PRIu64 " after every burst of frame %" PRIu64
                   " was presented, while its layer source may still send dropped rows",
                   cycle, run.serial);
      if (receiving && !written) {
        run.may_cut = true;
        log().info("write-back: source frame start meets frame %" PRIu64 " while it may still receive pixels: skip, "
                   "and the frame may be cut",
                   run.serial);
      } else {
        log().info("write-back: source frame start while frame %" PRIu64 " drains: skipped", run.serial);
      }
      return;
    }
  }

  // A write-back table copy still running refuses the frame
  if (copy_may_run()) return;
  // Accepted: every alternative latches its coefficient copy
  int64_t width = 0;
  int64_t height = 0;
  bool interlaced = false;
  if (!model().wb_source_size(&width, &height, &interlaced)) return;
  for (auto& alt : alts_) alt.model.wb_frame_start();
  WbFrame frame;
  if (!wb_prepare(source, cycle, slack, model(), &frame)) return;
  wb_frames_.push_back(std::move(frame));
  if (wb_frames_.back().may_overflow) wb_expect_overflow();
  wb_settle_candidate(true, cycle);
}

// The frame that a start at this cycle captures, from a model whose
// coefficient copy is already switched; numbered once it is taken
bool Bench::wb_prepare(int source, uint64_t cycle, uint64_t slack, const mdp::Model& start_model, WbFrame* frame) {
  int64_t width = 0;
  int64_t height = 0;
  bool interlaced = false;
  if (!start_model.wb_source_size(&width, &height, &interlaced)) return false;
  const mdp::WbCfg& cfg = start_model.active_wb();
  bool layer_start = source < 0;
  frame->start_lo = cycle;
  frame->start_cycle = cycle + slack;
  frame->cfg = cfg;
  start_model.clear_unwritten_use();
  frame->want = start_model.writeback(axi.mem);
  frame->source_serial = layer_start ? pending_[size_t(cfg.source - 2)].serial : frame_serial_[size_t(source)];
  frame->model = std::make_shared<const mdp::Model>(start_model);
  frame->interlaced = interlaced;
  frame->may_overflow = wb_overflow_allowed && !layer_start;
  return true;
}

// A start whose acceptance only write-back's idle time decides: it is taken
// if the running frame has ended by then and skipped otherwise. The first AW
// of either frame or a read of WB_STATUS settles it.
bool Bench::wb_offer_candidate(int source, uint64_t cycle, uint64_t slack, const char* why) {
  if (wb_candidate_valid_ || cycle < copy_end_[mdp::kOwnerWb]) return false;
  mdp::Model next = model();
  next.wb_frame_start();
  WbFrame candidate;
  if (!wb_prepare(source, cycle, slack, next, &candidate)) return false;
  wb_candidate_ = std::move(candidate);
  wb_candidate_valid_ = true;
  wb_candidate_skip_ = true;
  wb_status_event(4, cycle, slack + kWbIrqLatency, false);
  log().info("write-back: source frame start at cycle %" PRIu64 " %s (frame %" PRIu64
             "): taken if write-back is idle by then, else skipped",
             cycle, why, wb_frames_.back().serial);
  wb_background_read(wb_candidate_.start_cycle + kWbEndMargin + 1);
  return true;
}

// Read WB_STATUS once the queue allows, unless the test keeps the bus to itself
void Bench::wb_background_read(uint64_t not_before) {
  if (!opt.mon_reads || wb_read_queued_) return;
  wb_read_queued_ = true;
  ApbOp op;
  op.addr = MDP_WB_STATUS;
  op.not_before = not_before;
  op.done = [this](const ApbOp& done, const ApbResult& result) {
    wb_read_queued_ = false;
    apb_done(done, result);
  };
  apb.push(op);
}

// Number and log the newest frame, or settle a start that met a held frame:
// taken, the held frame ended done before it; not taken, the start cut it
void Bench::wb_settle_candidate(bool taken, uint64_t cycle) {
  if (!wb_candidate_valid_ && taken) {
    WbFrame& frame = wb_frames_.back();
    frame.serial = ++wb_serial_;
    check_table_use(*frame.model);
    log().info("write-back frame %" PRIu64 ": %dx%d%s of format %d from source %d, %zu + %zu bursts, %zu bytes",
               frame.serial, frame.want.width, frame.want.height, frame.interlaced ? " per field" : "",
               frame.cfg.fmt, frame.cfg.source, frame.want.plane[0].bursts.size(),
               frame.want.plane[1].bursts.size(), frame.want.bytes.size());
    if (wb_frames_.size() > 4) wb_frames_.pop_front();
    WbFrame& taken_frame = wb_frames_.back();
    if (!taken_frame.want.valid && taken_frame.cfg.source >= 2) {
      // A layer source without pixels has nothing to wait for, so the frame
      // drains at once and ends done without a write
      log().info("write-back frame %" PRIu64 ": its layer gives no pixels, so it ends done without a write",
                 taken_frame.serial);
      wb_try_end(taken_frame, taken_frame.start_lo);
    } else if (!taken_frame.want.valid) {
      log().error("write-back frame %" PRIu64 " writes nothing: its end cannot be told", taken_frame.serial);
    }
    return;
  }
  if (!wb_candidate_valid_) return;
  wb_candidate_valid_ = false;
  WbFrame& held = wb_frames_.back();
  uint64_t start = wb_candidate_.start_cycle;
  if (wb_candidate_skip_) {
    wb_candidate_skip_ = false;
    if (!taken) {
      log().info("write-back: the frame start at cycle %" PRIu64 " met frame %" PRIu64 " busy and was skipped", start,
                 held.serial);
      ++wb_skip_count_;
      wb_status_event(4, start, kWbIrqLatency, true);
      return;
    }
    log().info("write-back: frame %" PRIu64 " had ended, and the frame start at cycle %" PRIu64 " was taken",
               held.serial, start);
    if (!held.ended) {
      // Idle before the start with bursts unwritten: the frame overflowed
      if (held.responses != held.issued_all())
        log().error("write-back took a frame start at cycle %" PRIu64 " with %zu of %zu bursts of frame %" PRIu64
                    " answered",
                    start, held.responses, held.issued_all(), held.serial);
      held.overflowed = true;
      wb_status_event(2, held.start_cycle, start - held.start_cycle + kWbIrqLatency, false);
      wb_end(held, held.start_cycle, start, false);
    } else {
      held.end_hi = std::min(held.end_hi, start);
    }
    for (auto& alt : alts_) alt.model.wb_frame_start();
    wb_frames_.push_back(std::move(wb_candidate_));
    if (wb_frames_.back().may_overflow) wb_expect_overflow();
    wb_settle_candidate(true, cycle);
    return;
  }
  if (taken) {
    log().info("write-back: frame %" PRIu64 " received its last pixel while its port was held, and the frame start "
               "at cycle %" PRIu64 " was taken",
               held.serial, start);
    held.source_done = true;
    held.source_done_cycle = held.writes_done_cycle;
    wb_end(held, held.writes_done_cycle, start, true);
    for (auto& alt : alts_) alt.model.wb_frame_start();
    wb_frames_.push_back(std::move(wb_candidate_));
    if (wb_frames_.back().may_overflow) wb_expect_overflow();
    wb_settle_candidate(true, cycle);
  } else if (wb_candidate_.start_lo <= held.writes_done_cycle + kWbEndMargin) {
    // Busy may not yet have fallen at the start, so the frame was cut or ends done
    log().info("write-back: the frame start at cycles %" PRIu64 " to %" PRIu64 " was not taken and may have met "
               "frame %" PRIu64 " busy after its last B at cycle %" PRIu64 ": the frame was cut or ends done",
               wb_candidate_.start_lo, start, held.serial, held.writes_done_cycle);
    ++wb_skip_count_;
    held.may_cut = true;
  } else {
    log().info("write-back: the frame start at cycle %" PRIu64 " was not taken, so it cut frame %" PRIu64, start,
               held.serial);
    // Flag a cut of an unscaled capture of the whole source, whose last burst needs the last pixel
    int64_t width = 0;
    int64_t height = 0;
    bool interlaced = false;
    if (!held.cfg.scale_en && held.model->wb_source_size(&width, &height, &interlaced) && !interlaced &&
        width == held.want.width && height == held.want.height)
      log().error("write-back frame %" PRIu64 " of its whole source was written in full at cycle %" PRIu64
                  ", yet the frame start at cycles %" PRIu64 " to %" PRIu64 " cut it",
                  held.serial, held.writes_done_cycle, wb_candidate_.start_lo, start);
    ++wb_skip_count_;
    wb_end(held, start, cycle, false);
  }
}

void Bench::wb_start_layers(uint64_t cycle) {
  for (int layer = 0; layer < 4; ++layer) {
    const mdp::LayerCfg& cfg = model().active_layer(layer);
    if (cfg.owner != mdp::kOwnerWb) continue;
    FetchSeq seq;
    seq.valid = true;
    seq.layer = layer;
    seq.owner = mdp::kOwnerWb;
    seq.serial = kWbLayerSerials + ++wb_layer_serial_;
    seq.start_cycle = cycle;
    seq.start_slack = kWbStartSlack;
    seq.plan = model().fetch(layer, 0);
    seq.cfg = cfg;
    // A START restarts the layer whatever remains of its frame
    if (current_[layer].valid && current_[layer].owner == mdp::kOwnerWb) current_[layer].excused = true;
    if (pending_[layer].valid && pending_[layer].owner == mdp::kOwnerWb) pending_[layer].excused = true;
    pending_[layer] = seq;
    released_[layer] = false;
  }
  wb_source_start(-1, cycle, kWbStartSlack);
}

// The source output passes the end of the active area of the frame's last field
void Bench::wb_source_line(int port, int frame_line) {
  if (wb_frames_.empty()) return;
  // A start taken by an idle write-back has its first burst written by the
  // end of the source's active area, so a start still unsettled there was skipped
  if (wb_candidate_valid_ && wb_candidate_skip_ && wb_candidate_.cfg.source == port) {
    const mdp::PortCfg& source = sink[port]->cfg();
    if (frame_line == (source.interlaced ? source.vtotal0 + source.vact : source.vact) &&
        cycle_ > wb_candidate_.start_cycle) {
      log().info("write-back: no burst of the frame that the start at cycle %" PRIu64 " would capture by the end of "
                 "the active area",
                 wb_candidate_.start_cycle);
      wb_settle_candidate(false, cycle_);
    }
  }
  WbFrame& frame = wb_frames_.back();
  if (frame.source_done || frame.source_held || frame.cfg.source != port) return;
  const mdp::PortCfg& cfg = sink[port]->cfg();
  if (frame_line == 0) frame.seen_first_line = true;
  int end_line = cfg.interlaced ? cfg.vtotal0 + cfg.vact : cfg.vact;
  if (!frame.seen_first_line || frame_line != end_line) return;
  frame.source_done = true;
  frame.source_done_cycle = cycle_;
  if (frame.writes_done && !frame.ended) wb_end(frame, frame.writes_done_cycle, cycle_ + kWbEndMargin, true);
  if (!frame.ended && frame.may_overflow && !frame.writes_done) wb_background_read(cycle_ + kWbEndMargin);
}

// A port reset hides the end of its blender's frame, which the blender may
// finish while the port is held
void Bench::wb_port_reset(int port) {
  if (wb_frames_.empty()) return;
  WbFrame& frame = wb_frames_.back();
  if (frame.ended || frame.source_done || frame.source_held || frame.cfg.source != port) return;
  frame.source_held = true;
  log().info("write-back frame %" PRIu64 ": port %d reset before the end of its source frame, which it will not show",
             frame.serial, port);
}

// A capture taken at a frame start that waited for table copies across its
// port's reset receives the frame that the restarted port shows, since the
// port's first event shares that start
void Bench::wb_shared_start(int port, uint64_t held_serial, uint64_t serial, uint64_t event_cycle) {
  if (wb_frames_.empty()) return;
  WbFrame& frame = wb_frames_.back();
  if (frame.ended || frame.cfg.source != port || frame.source_serial != held_serial) return;
  frame.source_held = false;
  frame.source_serial = serial;
  frame.start_lo = std::max(frame.start_lo, event_cycle);
  log().info("write-back frame %" PRIu64 ": its source is frame %" PRIu64 " of port %d, which the restarted port shows",
             frame.serial, serial, port);
}

// Write channels

void Bench::wb_on_aw(WriteBurst& burst) {
  // The first burst of the frame a held frame's successor would capture
  if (wb_candidate_valid_) {
    bool first = false;
    for (int p = 0; p < 2; ++p) {
      const auto& list = wb_candidate_.want.plane[size_t(p)].bursts;
      if (!list.empty() && list[0].addr == burst.addr && list[0].beats == burst.beats) first = true;
    }
    // Another burst comes from the running frame, which was still busy at
    // the start if the start had surely come by then
    if (first) wb_settle_candidate(true, burst.valid_cycle);
    else if (wb_candidate_skip_ && !wb_frames_.back().ended && burst.valid_cycle >= wb_candidate_.start_cycle)
      wb_settle_candidate(false, burst.valid_cycle);
  }

  uint32_t qos = (model().apb_read(MDP_QOS).data >> 8) & 0xF;
  if (burst.qos != qos) log().error("AW 0x%08x: AWQOS %u, QOS.WRITE is %u", burst.addr, burst.qos, qos);
  if (!wb_ever_enabled_) log().error("AW 0x%08x with write-back never enabled", burst.addr);

  WbFrame* frame = wb_frames_.empty() ? nullptr : &wb_frames_.back();
  if (!frame || frame->ended) {
    log().error("AW 0x%08x (%d beats) with no write-back frame running", burst.addr, burst.beats);
    return;
  }
  int plane = -1;
  for (int p = 0; p < 2 && plane < 0; ++p) {
    const auto& list = frame->want.plane[size_t(p)].bursts;
    size_t at = frame->issued[size_t(p)];
    if (at < list.size() && list[at].addr == burst.addr && list[at].beats == burst.beats) plane = p;
  }
  if (plane < 0) {
    std::string expected;
    for (int p = 0; p < 2; ++p) {
      const mdp::WbPlane& want = frame->want.plane[size_t(p)];
      if (!want.used) continue;
      size_t at = frame->issued[size_t(p)];
      if (at < want.bursts.size())
        expected +=
            strf(" plane %d burst %zu at 0x%08x (%d beats);", p, at, want.bursts[at].addr, want.bursts[at].beats);
      else
        expected += strf(" plane %d complete;", p);
      if (burst.addr < want.window_lo || burst.addr + 32u * uint32_t(burst.beats) > want.window_hi)
        expected += strf(" outside the plane's window 0x%08x-0x%08x;", want.window_lo, want.window_hi);
    }
    log().error("AW 0x%08x (%d beats) of write-back frame %" PRIu64 " is not the next burst of a plane:%s", burst.addr,
                burst.beats, frame->serial, expected.c_str());
    return;
  }
  const mdp::WbPlane& want = frame->want.plane[size_t(plane)];
  if ((burst.addr & 0xFFFu) + 32u * uint32_t(burst.beats) > 0x1000u)
    log().error("AW 0x%08x (%d beats) of plane %d crosses a 4 KB boundary", burst.addr, burst.beats, plane);
  if (burst.addr < want.window_lo || burst.addr + 32u * uint32_t(burst.beats) > want.window_hi)
    log().error("AW 0x%08x of plane %d outside its surface window 0x%08x-0x%08x", burst.addr, plane, want.window_lo,
                want.window_hi);
  if (frame->error && burst.valid_cycle > frame->error_cycle + 2)
    log().error("AW 0x%08x presented at cycle %" PRIu64 ", after the bus error of cycle %" PRIu64
                " abandoned write-back frame %" PRIu64,
                burst.addr, burst.valid_cycle, frame->error_cycle, frame->serial);
  if (frame->overflowed)
    log().error("AW 0x%08x after write-back frame %" PRIu64 " was abandoned for overflow", burst.addr, frame->serial);

  size_t index = frame->issued[size_t(plane)]++;
  frame->last_aw_cycle = std::max(frame->last_aw_cycle, burst.valid_cycle);
  burst.tag = wb_tag(frame->serial, plane, index);
  for (auto it = wb_bresp_plans_.begin(); it != wb_bresp_plans_.end(); ++it) {
    if (it->plane == plane && it->index == index) {
      burst.bresp = it->bresp;
      log().info("write-back frame %" PRIu64 ": burst %zu of plane %d at 0x%08x will be answered with BRESP %u",
                 frame->serial, index, plane, burst.addr, it->bresp);
      wb_bresp_plans_.erase(it);
      break;
    }
  }
  log().debug("AW 0x%08x (%d beats) write-back frame %" PRIu64 " plane %d burst %zu", burst.addr, burst.beats,
              frame->serial, plane, index);
}

void Bench::wb_on_w(const WriteBurst& burst, int beat, const BeatData& data, uint32_t strobes, uint64_t cycle) {
  if (!(burst.tag & kWbTag)) return;
  WbFrame* frame = wb_find(wb_tag_serial(burst.tag));
  if (!frame) return;
  int plane = wb_tag_plane(burst.tag);
  const mdp::WbBurst& want = frame->want.plane[size_t(plane)].bursts[wb_tag_index(burst.tag)];

  // Strobes: the row's bytes only
  bool last = beat == burst.beats - 1;
  uint32_t want_strobes = last ? want.last_strobe : 0xFFFFFFFFu;
  uint32_t addr = burst.addr + 32u * uint32_t(beat);
  if (strobes != want_strobes)
    log().error("W beat at 0x%08x (row %d of plane %d): WSTRB 0x%08x, expected 0x%08x", addr, want.row, plane, strobes,
                want_strobes);

  // Data of every strobed byte; a capture whose source was hit is compared at its end
  for (int byte = 0; byte < 32 && frame->hits.empty(); ++byte) {
    if (!((strobes >> byte) & 1u)) continue;
    uint8_t value = uint8_t(data[size_t(byte / 4)] >> (8 * (byte % 4)));
    uint8_t expected = 0;
    if (!frame->want.byte_at(addr + uint32_t(byte), &expected)) continue;
    if (value == expected) continue;
    if (frame->byte_errors++ < kWbByteReports)
      log().error("write-back frame %" PRIu64 " byte 0x%08x (plane %d row %d): 0x%02x, model 0x%02x", frame->serial,
                  addr + uint32_t(byte), plane, want.row, value, expected);
  }

  if (last) {
    ++frame->written[size_t(plane)];
    wb_beat_seen_ = true;
    wb_last_beat_cycle_ = cycle;
    wb_idle_after_ = frame->cfg.idle_cycles;
  }
}

void Bench::wb_on_b(const WriteBurst& burst, uint64_t cycle) {
  if (!(burst.tag & kWbTag)) return;
  WbFrame* frame = wb_find(wb_tag_serial(burst.tag));
  if (!frame) return;
  ++frame->responses;
  // A response ahead of its burst's last beat is a bus error, and it counts
  if (burst.bresp != 0 || burst.early_b) {
    log().info("write-back frame %" PRIu64 ": bus error on the burst at 0x%08x (%s), the frame is abandoned",
               frame->serial, burst.addr, burst.early_b ? "early B" : "BRESP");
    // The frame may already have been cut by the restart of its held port, or
    // have overflowed unseen, and a frame ends with one outcome only, so the
    // error then need not be raised
    bool first = !frame->source_held && !frame->may_cut && !frame->may_overflow;
    if (!frame->error) wb_status_event(3, cycle, kWbIrqLatency, first);
    if (!frame->error && !first) frame->error_or_earlier = true;
    frame->error = true;
    frame->error_cycle = cycle;
  }
  wb_try_end(*frame, cycle);
}

void Bench::wb_try_end(WbFrame& frame, uint64_t cycle) {
  if (frame.ended) return;
  if (frame.error || frame.overflowed) {
    bool settled = !frame.error || cycle > frame.error_cycle + 2;
    bool sent = frame.written[0] + frame.written[1] == frame.issued_all();
    if (settled && sent && frame.responses == frame.issued_all() && !out_.awvalid)
      wb_end(frame, cycle, cycle + kWbEndMargin, false);
    return;
  }
  if (frame.issued_all() < frame.bursts() || frame.responses < frame.bursts()) return;

  // Every byte written: done once the source has sent its last pixel
  frame.writes_done = true;
  frame.writes_done_cycle = cycle;
  bool blender = frame.cfg.source < 2;

  // The blender may have sent its last pixel already, so done may be raised from now
  wb_status_[1].any = true;
  wb_status_[1].possible = true;
  irq_[14].any = true;
  irq_[14].possible = true;
  if (!blender) {
    // Wait for dropped source rows
    // Rows after the last output row's newest tap are still taken, so the
    // frame may receive its last source pixel after its last B. The last
    // output beat comes before the last AW, which waits for its burst's data.
    uint64_t received = frame.last_aw_cycle + layer_source_tail(frame);
    wb_end(frame, cycle, std::max(cycle, received) + kWbEndMargin, true);
  } else if (frame.source_done) {
    wb_end(frame, cycle, std::max(cycle, frame.source_done_cycle) + kWbEndMargin, true);
  }
}

void Bench::wb_end(WbFrame& frame, uint64_t lo, uint64_t hi, bool done) {
  frame.ended = true;
  frame.done = done;
  frame.end_lo = lo;
  frame.end_hi = hi;
  uint64_t wrong = frame.hits.empty() ? wb_check_memory(frame, done) : wb_check_hit_memory(frame, done);
  if (done) {
    ++wb_done_count_;
    if (wrong == 0 && frame.byte_errors == 0) ++wb_exact_count_;
    // Done may have been raised at the last B and cleared since
    bool certain = wb_clear_cycle_ < frame.writes_done_cycle || !frame.writes_done;
    wb_status_event(1, lo, hi - lo + kWbIrqLatency, certain);
    std::string bad = frame.byte_errors ? strf(", %" PRIu64 " bytes wrong", frame.byte_errors) : "";
    log().info("write-back frame %" PRIu64 " done: %zu bursts, %zu bytes%s", frame.serial, frame.bursts(),
               frame.want.bytes.size(), bad.c_str());
  } else {
    ++wb_abandoned_count_;
    if (frame.overflowed) ++wb_overflow_count_;
    if (frame.overflowed || frame.may_overflow) {
      wb_overflow_stale_ = true;
      wb_overflow_stale_until_ = std::max(wb_overflow_stale_until_, hi);
    }
    log().info("write-back frame %" PRIu64 " abandoned after %zu of %zu bursts (%s)", frame.serial, frame.issued_all(),
               frame.bursts(), frame.error ? "bus error" : frame.overflowed ? "overflow" : "cut");
  }
  // Layers that fed an abandoned frame may stop short
  if (!done) {
    for (int layer = 0; layer < 4; ++layer) {
      if (current_[layer].valid && current_[layer].owner == mdp::kOwnerWb) current_[layer].excused = true;
      if (pending_[layer].valid && pending_[layer].owner == mdp::kOwnerWb) pending_[layer].excused = true;
    }
  }
  if (on_wb_frame) on_wb_frame(frame);
}

// Memory against the model: every byte of a done frame, the bursts written of an abandoned one
uint64_t Bench::wb_check_memory(WbFrame& frame, bool complete) {
  uint64_t wrong = 0;
  uint64_t compared = 0;
  std::string first;
  auto compare = [&](uint32_t addr, uint8_t want) {
    ++compared;
    uint8_t got = axi.mem.read8(addr);
    if (got == want) return;
    if (wrong++ == 0) first = strf("byte 0x%08x is 0x%02x, model 0x%02x", addr, got, want);
  };
  for_each_written_byte(frame, complete, compare);
  if (wrong)
    log().error("write-back frame %" PRIu64 ": %" PRIu64 " of %" PRIu64
                " bytes in memory differ from the model, first %s",
                frame.serial, wrong, compared, first.c_str());
  else
    log().info("write-back frame %" PRIu64 ": %" PRIu64 " bytes in memory match the model", frame.serial, compared);
  return wrong;
}

// Read errors on a captured source

// The frames that may capture a hit source: those running, and a start
// not yet settled, which carries its hits into the frame if it is taken
template <typename Visit>
void Bench::wb_each_open_frame(Visit&& visit) {
  for (auto& frame : wb_frames_) {
    if (!frame.ended) visit(frame);
  }
  if (wb_candidate_valid_) visit(wb_candidate_);
}

void Bench::wb_record_hit(int source, uint64_t serial, const HitRecord& hit) {
  wb_each_open_frame([&](WbFrame& frame) {
    if (frame.cfg.source != source || frame.source_serial != serial) return;
    const mdp::LayerCfg& cfg = frame.model->active_layer(hit.layer);
    if (cfg.owner != source || !cfg.vis) return;
    frame.hits.push_back(hit);
    log().info("write-back frame %s: layer %d of its source is hit (%s)", frame_name(frame).c_str(), hit.layer,
               hit.certain ? "certain" : "may fall in the next frame");
  });
}

void Bench::wb_layer_hit(const FetchSeq& seq, const HitRecord& hit) {
  wb_each_open_frame([&](WbFrame& frame) {
    if (frame.cfg.source != seq.layer + 2) return;
    if (frame.source_serial != seq.serial && hit.certain) return;
    frame.hits.push_back(hit);
    log().info("write-back frame %s: its source layer %d is hit (%s)", frame_name(frame).c_str(), seq.layer,
               hit.certain ? "certain" : "near its START");
  });
}

// A captured frame takes hits of one layer only, so that the capture can be matched
bool Bench::wb_fault_allowed(const FetchSeq& seq) const {
  if (seq.owner >= kPorts) {
    if (!faults.wb_layers || wb_frames_.empty()) return false;
    const WbFrame& frame = wb_frames_.back();
    return !frame.ended && frame.cfg.source == seq.layer + 2 && frame.source_serial == seq.serial;
  }
  if (!faults.wb_layers || faults.wb_any_layers) return true;
  for (const auto& frame : wb_frames_) {
    if (frame.ended || frame.cfg.source != seq.owner || frame.source_serial != seq.serial) continue;
    for (const auto& hit : frame.hits) {
      if (hit.layer != seq.layer) return false;
    }
    // A fault already planned on another layer of this frame
    for (int layer = 0; layer < 4; ++layer) {
      if (layer != seq.layer && last_fault_serial_[size_t(layer)] == seq.serial + 1 &&
          frame.model->active_layer(layer).owner == seq.owner)
        return false;
    }
  }
  return true;
}

// The fill pixel of each hit layer that gives the written bytes: a bisection
// on the count of bytes each layer's fill changes, which shrinks as the fill
// starts later, then a scan of every pixel if that misses, since bytes can
// change back and forth near the true pixel
FillMatch match_fill(const mdp::Model& model, const mdp::Memory& mem, const std::vector<uint32_t>& addrs,
                     const std::vector<uint8_t>& got, const std::vector<FillUnknown>& unknowns) {
  FillMatch match;
  size_t count = unknowns.size();

  // Bytes of the model's capture with each layer filled from the given pixel
  auto capture = [&](const std::vector<int64_t>& from) {
    ++match.evaluations;
    mdp::Hits hits;
    for (size_t i = 0; i < count; ++i) hits.from[size_t(unknowns[i].layer)] = from[i];
    mdp::WbResult result = model.writeback(mem, hits);
    std::vector<uint8_t> values(addrs.size(), 0);
    size_t at = 0;
    for (size_t i = 0; i < addrs.size(); ++i) {
      while (at < result.bytes.size() && result.bytes[at].addr < addrs[i]) ++at;
      if (at < result.bytes.size() && result.bytes[at].addr == addrs[i]) values[i] = result.bytes[at].value;
    }
    return values;
  };
  auto differing = [&](const std::vector<uint8_t>& values) {
    uint64_t n = 0;
    for (size_t i = 0; i < values.size(); ++i) n += values[i] != got[i];
    return n;
  };

  // Bisect each layer's pixel in turn
  std::vector<int64_t> from(count);
  for (size_t i = 0; i < count; ++i) from[i] = unknowns[i].high;
  int passes = count > 1 ? 2 : 1;
  for (int pass = 0; pass < passes; ++pass) {
    for (size_t i = 0; i < count; ++i) {
      auto with = [&](int64_t f) {
        std::vector<int64_t> trial = from;
        trial[i] = f;
        return capture(trial);
      };
      const std::vector<uint8_t> own = with(unknowns[i].pixels);
      const std::vector<uint8_t> fill = with(0);
      std::vector<size_t> touched;
      for (size_t n = 0; n < own.size(); ++n) {
        if (own[n] != fill[n]) touched.push_back(n);
      }
      uint64_t target = 0;
      for (size_t n : touched) target += got[n] != own[n];
      auto changed = [&](int64_t f) {
        const std::vector<uint8_t> values = with(f);
        uint64_t c = 0;
        for (size_t n : touched) c += values[n] != own[n];
        return c;
      };
      int64_t lo = 0;
      int64_t hi = unknowns[i].high;
      while (lo < hi) {
        int64_t mid = lo + (hi - lo) / 2;
        if (changed(mid) <= target) hi = mid;
        else lo = mid + 1;
      }
      from[i] = lo;
    }
  }

  // Look for an exact match near the result
  int reach = count == 1 ? 3 : count == 2 ? 2 : 1;
  std::vector<int64_t> best = from;
  uint64_t best_wrong = UINT64_MAX;
  std::vector<int64_t> offset(count, -reach);
  for (;;) {
    std::vector<int64_t> trial(count);
    bool inside = true;
    for (size_t i = 0; i < count; ++i) {
      trial[i] = from[i] + offset[i];
      if (trial[i] < 0 || trial[i] > unknowns[i].high) inside = false;
    }
    if (inside) {
      uint64_t wrong = differing(capture(trial));
      if (wrong < best_wrong) {
        best_wrong = wrong;
        best = trial;
      }
      if (wrong == 0) break;
    }
    size_t i = 0;
    while (i < count && ++offset[i] > reach) offset[i++] = -reach;
    if (i == count) break;
  }

  // Scan every pixel of each layer in turn when that missed
  for (int pass = 0; pass < 2 && best_wrong != 0; ++pass) {
    for (size_t i = 0; i < count && best_wrong != 0; ++i) {
      std::vector<int64_t> trial = best;
      for (int64_t f = 0; f <= unknowns[i].high && best_wrong != 0; ++f) {
        trial[i] = f;
        uint64_t wrong = differing(capture(trial));
        if (wrong < best_wrong) {
          best_wrong = wrong;
          best = trial;
        }
      }
    }
  }

  match.found = best_wrong == 0;
  match.from = best;
  match.wrong = best_wrong;
  if (!match.found) {
    const std::vector<uint8_t> nearest = capture(best);
    for (size_t n = 0; n < addrs.size() && match.first.empty(); ++n) {
      if (nearest[n] != got[n]) match.first = strf("byte 0x%08x is 0x%02x, model 0x%02x", addrs[n], got[n], nearest[n]);
    }
  }
  return match;
}

// Memory of a capture whose source was hit. The pixel from which a hit layer
// shows its fill depends on how far the layer had got when the error came, so
// it is searched for: the memory must equal the model's capture with each hit
// layer filled from one pixel on, no later than the first pixel whose data
// was lost.
uint64_t Bench::wb_check_hit_memory(WbFrame& frame, bool complete) {
  const mdp::Model& m = *frame.model;

  // Collect the bytes written
  std::vector<uint32_t> addrs;
  for_each_written_byte(frame, complete, [&](uint32_t addr, uint8_t) { addrs.push_back(addr); });
  if (!complete) std::sort(addrs.begin(), addrs.end());
  std::vector<uint8_t> got(addrs.size());
  for (size_t i = 0; i < addrs.size(); ++i) got[i] = axi.mem.read8(addrs[i]);

  // Name the unknown fill pixel of each hit layer and its latest value
  std::vector<FillUnknown> unknowns;
  for (const auto& hit : frame.hits) {
    auto found = std::find_if(unknowns.begin(), unknowns.end(), [&](const FillUnknown& u) { return u.layer == hit.layer; });
    if (found == unknowns.end()) {
      const mdp::LayerCfg& cfg = m.active_layer(hit.layer);
      int64_t pixels = cfg.vis_w() * cfg.vis_h();
      unknowns.push_back({hit.layer, pixels, pixels});
      found = unknowns.end() - 1;
    }
    if (hit.certain) found->high = std::min(found->high, hit.limit);
  }

  FillMatch match = match_fill(m, axi.mem, addrs, got, unknowns);
  std::string where;
  for (size_t i = 0; i < unknowns.size(); ++i)
    where += strf("%slayer %d from pixel %" PRId64 " (at most %" PRId64 " of %" PRId64 ")", i ? ", " : "",
                  unknowns[i].layer, match.from[i], unknowns[i].high, unknowns[i].pixels);
  if (match.found) {
    log().info("write-back frame %" PRIu64 ": %zu bytes in memory match the model with fill of %s (%" PRIu64
               " captures modelled)",
               frame.serial, addrs.size(), where.c_str(), match.evaluations);
    return 0;
  }
  log().error("write-back frame %" PRIu64 ": no fill pixel of its hit source layers gives memory; nearest with %s: %" PRIu64
              " of %zu bytes differ, first %s",
              frame.serial, where.c_str(), match.wrong, addrs.size(), match.first.c_str());
  return match.wrong;
}

// Each core cycle, after the memory has seen the edge
void Bench::wb_pre_edge() {
  // WVALID stays low for IDLE_CYCLES after each last beat
  if (out_.wvalid && wb_beat_seen_ && cycle_ > wb_last_beat_cycle_ &&
      cycle_ <= wb_last_beat_cycle_ + uint64_t(wb_idle_after_))
    log().error("WVALID %" PRIu64 " cycles after the last beat of a burst, IDLE_CYCLES is %d",
                cycle_ - wb_last_beat_cycle_, wb_idle_after_);

  // An abandoned frame ends once its presented bursts are sent and answered
  if (!wb_frames_.empty()) {
    WbFrame& frame = wb_frames_.back();
    if (!frame.ended && (frame.error || frame.overflowed)) wb_try_end(frame, cycle_);
  }
}

void Bench::wb_expect_overflow() {
  if (wb_frames_.empty() || wb_frames_.back().ended) return;
  wb_frames_.back().may_overflow = true;
  wb_status_[2].possible = true;
  wb_status_[2].any = true;
  irq_[15].possible = true;
  irq_[15].any = true;
}

void Bench::wb_inject_bresp(int plane, size_t index, uint32_t bresp) {
  wb_bresp_plans_.push_back({plane, index, bresp});
}

bool Bench::run_wb_frames(int count, uint64_t max_cycles) {
  uint64_t target = wb_done_count_ + wb_abandoned_count_ + uint64_t(count);
  if (max_cycles == 0) max_cycles = 1500000ull * uint64_t(count);
  return run_until([&] { return wb_done_count_ + wb_abandoned_count_ >= target || log().errors > 20000; }, max_cycles,
                   strf("%d write-back frames", count).c_str());
}

// Status

void Bench::wb_cleared(uint32_t data, uint64_t cycle) {
  if (data & MDP_WB_STATUS_DONE) wb_clear_cycle_ = cycle;
  if (data & (MDP_WB_STATUS_OVERFLOW | MDP_WB_STATUS_ERROR | MDP_WB_STATUS_SKIPPED)) wb_outcome_clear_cycle_ = cycle;
  if ((data & MDP_WB_STATUS_OVERFLOW) && cycle > wb_overflow_stale_until_) wb_overflow_stale_ = false;
  for (int bit = 1; bit < 5; ++bit) {
    if (!((data >> bit) & 1u)) continue;
    IrqBit& state = wb_status_[size_t(bit)];
    bool recent = state.any && state.last_event + kWbIrqLatency + kWbEndMargin > cycle;
    bool possible = state.possible && bit == 2;
    state = IrqBit();
    if (recent || possible) {
      state.any = true;
      state.possible = true;
      state.last_event = cycle;
    }
  }
}

void Bench::wb_check_read(uint32_t addr, const ApbResult& result) {
  uint64_t now = result.cycle;
  uint32_t value = result.rdata;
  bool busy_bit = addr == MDP_WB_STATUS ? (value & MDP_WB_STATUS_BUSY) != 0 : (value & MDP_COMMIT_STATUS_WB_BUSY) != 0;
  // The overflow bit is sticky, so it tells of the running frame only once
  // every earlier frame's overflow has been cleared
  bool overflow_bit = addr == MDP_WB_STATUS && (value & MDP_WB_STATUS_OVERFLOW) && !wb_overflow_stale_;

  // A start that met a held frame: taken, write-back is busy with the new frame.
  // A start that may have been skipped by a running frame is told only once
  // that frame has ended, or by an idle write-back. Busy after the running
  // frame has surely ended can only be the start's frame.
  if (wb_candidate_valid_) {
    const WbFrame& held = wb_frames_.back();
    bool held_over = held.ended && now > held.end_hi;
    if (now > wb_candidate_.start_cycle + kWbEndMargin) {
      if (!wb_candidate_skip_ || held_over || !busy_bit) wb_settle_candidate(busy_bit, now);
    } else if (wb_candidate_skip_ && held_over && busy_bit && now > wb_candidate_.start_lo) {
      wb_settle_candidate(true, now);
    }
  }

  // Busy against the frame's known span
  if (!wb_frames_.empty()) {
    WbFrame& frame = wb_frames_.back();
    // Idle before the frame's start has surely been taken tells nothing,
    // since a start after a commit waits for the commit's table copies
    bool started = now > frame.start_cycle + kWbIrqLatency;
    bool running = !frame.ended && started && !frame.may_overflow && !frame.may_cut && !frame.writes_done;
    bool idle = frame.ended && now > frame.end_hi;
    if (!frame.ended && (frame.may_overflow || frame.may_cut) && !busy_bit && started) {
      // The frame ended without telling the traffic: settle it
      if (overflow_bit) frame.overflowed = true;
      if (frame.responses != frame.issued_all())
        log().error("write-back idle with %zu of %zu bursts of frame %" PRIu64 " answered", frame.responses,
                    frame.issued_all(), frame.serial);
      bool complete = frame.issued_all() == frame.bursts() && frame.responses == frame.bursts() && !frame.error;
      if (complete && frame.overflowed)
        log().error("write-back frame %" PRIu64 " wrote every burst and reports overflow", frame.serial);
      wb_end(frame, frame.start_cycle, now, complete && !frame.overflowed);
      frame.end_lo = now > kWbEndMargin ? now - kWbEndMargin : 0;
    } else if (running && !busy_bit) {
      log().error("%s: write-back not busy while frame %" PRIu64 " runs (%zu of %zu bursts answered)",
                  addr == MDP_WB_STATUS ? "WB_STATUS" : "COMMIT_STATUS", frame.serial, frame.responses, frame.bursts());
    } else if (idle && busy_bit) {
      log().error("%s: write-back busy after frame %" PRIu64 " ended at cycle %" PRIu64,
                  addr == MDP_WB_STATUS ? "WB_STATUS" : "COMMIT_STATUS", frame.serial, frame.end_hi);
    } else if (busy_bit && frame.done && frame.cfg.source >= 2 && now > frame.writes_done_cycle + kWbEndMargin) {
      log().info("write-back busy at cycle %" PRIu64 " after the last B of frame %" PRIu64
                 " at cycle %" PRIu64 ": its layer source may still send dropped rows",
                 now, frame.serial, frame.writes_done_cycle);
    }
    if (overflow_bit && frame.may_overflow && !frame.ended) frame.overflowed = true;
  } else if (busy_bit && now > core_release_cycle_ + 200) {
    log().error("%s: write-back busy with no frame started", addr == MDP_WB_STATUS ? "WB_STATUS" : "COMMIT_STATUS");
  }
  // Read again while a start or a frame that may overflow is unsettled
  if (wb_candidate_valid_ ||
      (!wb_frames_.empty() && !wb_frames_.back().ended && wb_frames_.back().may_overflow && wb_frames_.back().source_done))
    wb_background_read(now + 256);
  if (addr != MDP_WB_STATUS) return;

  // Event bits
  for (int bit = 1; bit < 5; ++bit) {
    bool set = (value >> bit) & 1u;
    const IrqBit& state = wb_status_[size_t(bit)];
    if (!set && state.certain_at <= now) log().error("WB_STATUS %s clear, its event happened", kStatusNames[bit]);
    if (set && !state.any && !state.possible) log().error("WB_STATUS %s set without its event", kStatusNames[bit]);
  }
  // A frame answered with a bus error after it may have ended shows one of its possible outcomes
  for (auto& frame : wb_frames_) {
    if (!frame.error_or_earlier || frame.outcome_read || !frame.ended || now <= frame.end_hi + kWbIrqLatency) continue;
    frame.outcome_read = true;
    if (wb_outcome_clear_cycle_ >= frame.start_lo) continue;
    uint32_t outcomes = MDP_WB_STATUS_ERROR | (frame.may_overflow ? MDP_WB_STATUS_OVERFLOW : 0u) |
                        (frame.may_cut || frame.source_held ? MDP_WB_STATUS_SKIPPED : 0u);
    if (!(value & outcomes))
      log().error("WB_STATUS 0x%02x: write-back frame %" PRIu64 " had a bus error response and shows none of its outcomes",
                  value, frame.serial);
  }
  if (value >> 5) log().error("WB_STATUS reserved bits set: 0x%08x", value);
  if (!wb_ever_enabled_ && value != 0) log().error("WB_STATUS reads 0x%08x with write-back never enabled", value);
}

void Bench::wb_reset() {
  for (auto& frame : wb_frames_) {
    frame.outcome_read = true;
    if (!frame.ended) {
      frame.ended = true;
      frame.end_lo = frame.end_hi = cycle_;
      ++wb_abandoned_count_;
      log().info("write-back frame %" PRIu64 " abandoned by the core reset after %zu bursts", frame.serial,
                 frame.issued_all());
    }
  }
  wb_candidate_valid_ = false;
  wb_candidate_skip_ = false;
  wb_overflow_stale_ = false;
  for (auto& bit : wb_status_) bit = IrqBit();
  wb_beat_seen_ = false;
  wb_bresp_plans_.clear();
}

void Bench::wb_finish() {
  if (wb_serial_ == 0 && !wb_ever_enabled_) return;
  log().info("write-back: %" PRIu64 " frames started, %" PRIu64 " done, %" PRIu64 " abandoned, %" PRIu64
             " frame starts skipped; %" PRIu64 " AWs, %" PRIu64 " W beats, %" PRIu64
             " B, at most %d writes outstanding",
             wb_serial_, wb_done_count_, wb_abandoned_count_, wb_skip_count_, axi.aw_count(), axi.write_beats(),
             axi.b_count(), axi.max_writes_outstanding());
  if (!wb_frames_.empty()) {
    const WbFrame& frame = wb_frames_.back();
    if (!frame.ended && frame.issued_all() > 0 && frame.issued_all() < frame.bursts() && !frame.may_overflow &&
        !frame.may_cut)
      log().info("write-back frame %" PRIu64 " still running at the end: %zu of %zu bursts", frame.serial,
                 frame.issued_all(), frame.bursts());
  }
}

// Steps of the write-back tests

SmallScene small_scene(Bench& bench, int hact, int vact, int vtotal) {
  SmallScene scene;
  const BenchOptions& opt = bench.opt;
  scene.out = timing_small(hact, hact + 160, vact, vtotal, 4, opt.core_period_ps, opt.port_period_ps[0]);
  scene.out.bg_color = MDP_COLOR(100, 600, 300);
  scene.out.underflow_color = MDP_COLOR(1023, 0, 1023);
  uint32_t base = bench.alloc(pitch_for(MDP_FMT_ARGB8888, hact) * uint32_t(vact));
  fill_surface(bench, base, pitch_for(MDP_FMT_ARGB8888, hact), (hact - 16) * 4, vact - 2, 4, 0);
  scene.layer = packed_layer(MDP_OWNER_OUT0, MDP_FMT_ARGB8888, base, hact - 16, vact - 2, 8, 1, ring_of(0, 4));
  scene.layer.alpha_mode = MDP_ALPHA_PIXEL;
  return scene;
}

LayerSetup argb_layer(Bench& bench, int owner, int width, int rows, int surface_rows, int win_x, int win_y,
                      RingSetup ring) {
  uint32_t pitch = pitch_for(MDP_FMT_ARGB8888, width);
  uint32_t base = bench.alloc(pitch * uint32_t(surface_rows));
  fill_surface(bench, base, pitch, width * 4, surface_rows, 4, 0);
  return packed_layer(owner, MDP_FMT_ARGB8888, base, width, rows, win_x, win_y, ring);
}

bool show_scene(Bench& bench, const SmallScene& scene) {
  bench.program_output(0, scene.out);
  bench.program_layer(0, scene.layer);
  return bench.bring_up(MDP_GO_OUT(0)) && bench.run_frames(0, 1);
}

WbSetup blender_capture(int fmt, int w, int h) {
  WbSetup wb;
  wb.source = int(MDP_WB_SRC_BLEND(0));
  wb.fmt = fmt;
  wb.csc_en = mdp::format_is_yuv(fmt);
  if (wb.csc_en) wb.csc = rgb_to_yuv();
  wb.out_w = w;
  wb.out_h = h;
  return wb;
}

WbSetup scene_capture(const SmallScene& scene, int fmt) { return blender_capture(fmt, scene.out.hact, scene.out.vact); }

WbSetup half_capture(int fmt, int w, int h) {
  WbSetup wb = blender_capture(fmt, w / 2, h / 2);
  wb.scale_en = true;
  wb.hstep = 0x20000;
  wb.vstep = 0x20000;
  return wb;
}

void wb_surface(Bench& bench, WbSetup& s, int w, int rows) {
  for (int plane = 0; plane < 2; ++plane) {
    int64_t bytes = mdp::wb_row_bytes(s.fmt, plane, w);
    uint32_t pitch = uint32_t((bytes + 31) & ~int64_t(31));
    int plane_rows = plane == 0 ? rows : (rows + 1) / 2 + 1;
    uint32_t base = bytes > 0 ? bench.alloc(pitch * uint32_t(plane_rows)) : 0;
    (plane == 0 ? s.base0 : s.base1) = base;
    (plane == 0 ? s.pitch0 : s.pitch1) = pitch;
  }
}

bool wb_commit(Bench& bench, int port) {
  bench.flush();
  if (port >= 0 && !bench.run_to_line(port, bench.model().active_output(port).port.commit_line + 1)) return false;
  bench.go(MDP_GO_WB);
  if (!bench.wait_go_done(mdp::kOwnerWb)) return false;
  if (bench.last_outcome(mdp::kOwnerWb) != mdp::Model::Outcome::kCommitted) {
    log().error("write-back program rejected, cause 0x%05x", bench.model().apb_read(MDP_REJECT_CAUSE(2)).data);
    return false;
  }
  return true;
}

bool commit_capture(Bench& bench, WbSetup& s, int rows, int port) {
  wb_surface(bench, s, s.out_w, rows);
  program_wb(bench, s);
  return wb_commit(bench, port);
}

bool wb_start_frame(Bench& bench) {
  bench.write(MDP_WB_START, 1);
  bench.flush();
  return bench.run_wb_frames(1, 300000);
}

uint32_t expect_status(Bench& bench, uint32_t want, uint32_t mask, const char* when) {
  uint32_t value = bench.read(MDP_WB_STATUS);
  log().info("%s: WB_STATUS 0x%02x", when, value);
  if ((value & mask) != want)
    log().error("%s: WB_STATUS 0x%02x, expected 0x%02x in bits 0x%02x", when, value, want, mask);
  return value;
}

void clear_status(Bench& bench) {
  bench.write(MDP_WB_STATUS, 0x1E);
  bench.write(MDP_IRQ_STATUS, MDP_IRQ_WB_DONE | MDP_IRQ_WB_OVERFLOW | MDP_IRQ_WB_ERROR | MDP_IRQ_WB_SKIP);
  bench.flush();
}

void expect_irq(Bench& bench, uint32_t bit, const char* name) {
  uint32_t irq = bench.read(MDP_IRQ_STATUS);
  if (!(irq & bit)) log().error("IRQ_STATUS 0x%08x without %s", irq, name);
}

bool expect_bus_error(Bench& bench, uint64_t abandoned, uint32_t mask, const char* when) {
  if (!bench.run_until([&] { return bench.wb_frames_abandoned() > abandoned; }, 500000, "the abandoned capture"))
    return false;
  expect_status(bench, MDP_WB_STATUS_ERROR, mask, when);
  uint32_t irq = bench.read(MDP_IRQ_STATUS);
  if (!(irq & MDP_IRQ_WB_ERROR)) log().error("IRQ_STATUS 0x%08x without WB_ERROR", irq);
  if ((mask & MDP_WB_STATUS_DONE) && (irq & MDP_IRQ_WB_DONE))
    log().error("IRQ_STATUS 0x%08x with WB_DONE for an abandoned capture", irq);
  clear_status(bench);
  return true;
}

bool expect_next_capture(Bench& bench, uint64_t done, int port_frames) {
  if (!bench.run_until([&] { return bench.wb_frames_done() > done; }, 500000, "the next capture")) return false;
  if (port_frames > 0 && !bench.run_frames(0, port_frames)) return false;
  expect_status(bench, MDP_WB_STATUS_DONE, 0x0E, "after the next capture");
  clear_status(bench);
  return true;
}

void report_wb(Bench& bench, const char* name) {
  log().info("%s: %" PRIu64 " write-back frames started, %" PRIu64 " done, %" PRIu64 " abandoned, %" PRIu64
             " skipped; %" PRIu64 " AWs, %" PRIu64 " W beats, at most %d writes outstanding",
             name, bench.wb_frames_started(), bench.wb_frames_done(), bench.wb_frames_abandoned(), bench.wb_skips(),
             bench.axi.aw_count(), bench.axi.write_beats(), bench.axi.max_writes_outstanding());
}

int finish_wb(Bench& bench, const std::string& test, const char* name) {
  bench.check_status();
  report_wb(bench, name);
  return bench.finish(test);
}

void program_g0_for_wb(mdp::Model& model) {
  auto write = [&](uint32_t addr, uint32_t data) { model.apb_write(addr, data); };
  write(MDP_LAYER_CTRL(0), MDP_OWNER_WB | (0xFFu << MDP_LAYER_CTRL_GALPHA_SHIFT));
  write(MDP_LAYER_FORMAT(0), MDP_FMT_ARGB8888);
  write(MDP_LAYER_BASE0(0), 0x1000);
  write(MDP_LAYER_PITCH(0), MDP_PAIR(192, 0));
  write(MDP_LAYER_CROP_SIZE(0), MDP_PAIR(41, 5));
  write(MDP_LAYER_WIN_SIZE(0), MDP_PAIR(41, 5));
  write(MDP_LAYER_RING(0, 0), MDP_RING(0, 2));
  write(MDP_LAYER_THRESH(0, 0), MDP_THRESH(2, 8, 1));
  write(MDP_LAYER_FETCH_BUDGET(0), 0xFFFFF);
}

}  // namespace tb
