// Color matrix unit testbench

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <memory>
#include <string>

#include "Vtb_csc_top.h"
#include "mdp_model.h"
#include "../lib/tb_unit.h"

namespace {

constexpr int kPixels = 2;
constexpr uint64_t kStallCycles = 2000;

enum MatrixKind { kMatrixRandom, kMatrixStandard, kMatrixNearIdentity, kMatrixSaturate, kMatrixKinds };

struct Beat {
  uint16_t pix[kPixels][4];
  unsigned pv = 3;
  bool premult = false, sol = false, eol = false, eof = false;
};

struct Settings {
  bool enable = false, range_en = false;
  mdp::Csc csc = mdp::identity_csc();
  bool y_en = false, uv_en = false;
  int y_range = 0, uv_range = 0;
};

// An expected beat with its source, for the dump
struct Expect {
  Beat in, out;
};

// What a test varies
struct Knobs {
  int segments = 1000;
  int beats_max = 60;
  double p_valid = 1.0, p_ready = 1.0;
  bool junk_settings = true;
  double p_enable = 0.85, p_range_en = 0.6, p_map = 0.6;
  int kinds[kMatrixKinds] = {3, 3, 2, 2};  // weights
  double p_restart = 0.0, p_reset = 0.0;
  bool full_rate = false;
  bool need_both_clamps = false;
  bool verbose = false;
};

class Bench final : public tb_unit::UnitBench<Vtb_csc_top, Beat> {
 public:
  Bench(uint64_t seed, const Knobs &knobs, const std::string &dump) : UnitBench(seed, dump), knobs_(knobs) {}
  bool run();

 private:
  int signed_bits(int n) { return int(rand_bits(n)) - (1 << (n - 1)); }

  Settings random_settings();
  Beat random_beat();
  Beat transform(const Beat &in) const;
  void drive_settings(const Settings &s);
  void drive_junk_settings();
  void cycle() override;
  void reset(int length) override;

  Knobs knobs_;

  // Stream state
  Settings settings_;
  bool streaming_ = false;
  std::deque<Beat> to_send_;
  bool offering_ = false;
  std::deque<Expect> expected_;
  uint64_t last_progress_ = 0;
  uint64_t first_in_ = 0, last_out_ = 0, beats_in_ = 0, beats_out_ = 0;

  // Statistics
  uint64_t comps_ = 0, low_ = 0, high_ = 0, mapped_ = 0, bypassed_ = 0;
  int restarts_ = 0, restart_in_flight_ = 0, resets_ = 0, reset_in_flight_ = 0;
  int range_seen_[8] = {};
};

// Settings

Settings Bench::random_settings() {
  Settings s;
  s.enable = chance(knobs_.p_enable);
  s.range_en = chance(knobs_.p_range_en);
  s.y_en = chance(knobs_.p_map);
  s.uv_en = chance(knobs_.p_map);
  s.y_range = rand_int(0, 7);
  s.uv_range = rand_int(0, 7);

  int total = 0;
  for (int w : knobs_.kinds) total += w;
  int pick = rand_int(0, total - 1), kind = 0;
  while (pick >= knobs_.kinds[kind]) pick -= knobs_.kinds[kind++];

  mdp::Csc &c = s.csc;
  switch (kind) {
    case kMatrixRandom:
      for (auto &row : c.coef) {
        for (auto &v : row) v = signed_bits(16);
      }
      for (int i = 0; i < 3; i++) {
        c.in_off[i] = signed_bits(13);
        c.out_off[i] = signed_bits(13);
      }
      break;
    case kMatrixStandard: {
      // YUV to RGB or back, BT.601, 709 or 2020, limited or full range
      static const double kKr[] = {0.299, 0.2126, 0.2627}, kKb[] = {0.114, 0.0722, 0.0593};
      const int std_index = rand_int(0, 2);
      const double kr = kKr[std_index], kb = kKb[std_index], kg = 1 - kr - kb;
      const bool limited = chance(0.5);
      const double ys = limited ? 4095.0 / (219 * 16) : 1.0, cs = limited ? 4095.0 / (224 * 16) : 1.0;
      double m[3][3];
      if (chance(0.5)) {
        // Inputs Cr, Y, Cb to R, G, B
        const double cr_r = 2 * (1 - kr), cb_b = 2 * (1 - kb);
        const double cr_g = -2 * (1 - kr) * kr / kg, cb_g = -2 * (1 - kb) * kb / kg;
        const double rows[3][3] = {{cr_r * cs, ys, 0}, {cr_g * cs, ys, cb_g * cs}, {0, ys, cb_b * cs}};
        std::memcpy(m, rows, sizeof(m));
        c.in_off[0] = -2048;
        c.in_off[1] = limited ? -256 : 0;
        c.in_off[2] = -2048;
        for (int i = 0; i < 3; i++) c.out_off[i] = 0;
      } else {
        // R, G, B to Cr, Y, Cb
        const double ycs = 1 / ys, ccs = 1 / cs;
        const double rows[3][3] = {{0.5 * ccs, -0.5 * kg / (1 - kr) * ccs, -0.5 * kb / (1 - kr) * ccs},
                                   {kr * ycs, kg * ycs, kb * ycs},
                                   {-0.5 * kr / (1 - kb) * ccs, -0.5 * kg / (1 - kb) * ccs, 0.5 * ccs}};
        std::memcpy(m, rows, sizeof(m));
        for (int i = 0; i < 3; i++) c.in_off[i] = 0;
        c.out_off[0] = 2048;
        c.out_off[1] = limited ? 256 : 0;
        c.out_off[2] = 2048;
      }
      for (int i = 0; i < 3; i++) {
        for (int j = 0; j < 3; j++) c.coef[i][j] = int32_t(std::lround(m[i][j] * 4096));
      }
      break;
    }
    case kMatrixNearIdentity:
      for (int i = 0; i < 3; i++) {
        for (int j = 0; j < 3; j++) c.coef[i][j] = (i == j ? 4096 : 0) + rand_int(-600, 600);
        c.in_off[i] = rand_int(-300, 300);
        c.out_off[i] = rand_int(-300, 300);
      }
      break;
    default:
      // Large gains and offsets, so both ends clamp
      for (auto &row : c.coef) {
        for (auto &v : row) v = chance(0.5) ? rand_int(-32768, -12000) : rand_int(12000, 32767);
      }
      for (int i = 0; i < 3; i++) {
        c.in_off[i] = chance(0.5) ? -4096 : rand_int(-4096, 4095);
        c.out_off[i] = chance(0.5) ? 4095 : rand_int(-4096, 4095);
      }
      break;
  }
  return s;
}

Beat Bench::random_beat() {
  Beat b;
  const int style = rand_int(0, 5);
  for (auto &px : b.pix) {
    for (auto &c : px) {
      c = uint16_t(style == 0 ? (chance(0.5) ? 0 : 4095) : style == 1 ? rand_int(1800, 2300) : rand_bits(12));
    }
  }
  static const unsigned kPv[] = {3, 3, 3, 1, 2};
  b.pv = kPv[rand_int(0, 4)];
  b.premult = rand_bits(1);
  b.sol = rand_bits(1);
  b.eol = rand_bits(1);
  b.eof = b.eol && chance(0.2);
  return b;
}

// Range mapping then the matrix, from the reference model
Beat Bench::transform(const Beat &in) const {
  if (!settings_.enable) return in;
  Beat out = in;
  for (int p = 0; p < kPixels; p++) {
    mdp::Pixel px;
    px.a = in.pix[p][0];
    px.c0 = in.pix[p][1];
    px.c1 = in.pix[p][2];
    px.c2 = in.pix[p][3];
    int64_t x8[3] = {8 * int64_t(px.c0), 8 * int64_t(px.c1), 8 * int64_t(px.c2)};
    if (settings_.range_en && settings_.y_en) x8[1] = mdp::range_map(px.c1, settings_.y_range);
    if (settings_.range_en && settings_.uv_en) {
      x8[0] = mdp::range_map(px.c0, settings_.uv_range);
      x8[2] = mdp::range_map(px.c2, settings_.uv_range);
    }
    px = mdp::apply_csc_eighths(settings_.csc, px, x8);
    out.pix[p][0] = px.a;
    out.pix[p][1] = px.c0;
    out.pix[p][2] = px.c1;
    out.pix[p][3] = px.c2;
  }
  return out;
}

// Pins

void Bench::drive_settings(const Settings &s) {
  top_->i_enable = s.enable;
  top_->i_range_en = s.range_en;
  for (int i = 0; i < 3; i++) {
    for (int j = 0; j < 3; j++) top_->i_coef[i][j] = uint16_t(s.csc.coef[i][j] & 0xFFFF);
    top_->i_in_off[i] = uint16_t(s.csc.in_off[i] & 0x1FFF);
    top_->i_out_off[i] = uint16_t(s.csc.out_off[i] & 0x1FFF);
  }
  top_->i_y_en = s.y_en;
  top_->i_y_range = uint8_t(s.y_range);
  top_->i_uv_en = s.uv_en;
  top_->i_uv_range = uint8_t(s.uv_range);
}

void Bench::drive_junk_settings() {
  if (!knobs_.junk_settings) return;
  top_->i_enable = rand_bits(1);
  top_->i_range_en = rand_bits(1);
  for (int i = 0; i < 3; i++) {
    for (int j = 0; j < 3; j++) top_->i_coef[i][j] = uint16_t(rand_bits(16));
    top_->i_in_off[i] = uint16_t(rand_bits(13));
    top_->i_out_off[i] = uint16_t(rand_bits(13));
  }
  top_->i_y_en = rand_bits(1);
  top_->i_y_range = uint8_t(rand_bits(3));
  top_->i_uv_en = rand_bits(1);
  top_->i_uv_range = uint8_t(rand_bits(3));
}

// One clock: drive the stream, check the handshakes, then the edge
void Bench::cycle() {
  const bool start = top_->i_start;
  const bool running = top_->i_rst_n && streaming_ && !start;

  // Offer input: hold a beat until it is taken
  if (running && !offering_ && !to_send_.empty() && chance(knobs_.p_valid)) offering_ = true;
  const Beat junk = random_beat();
  const Beat &in = running && offering_ ? to_send_.front() : junk;
  for (int p = 0; p < kPixels; p++) {
    for (int n = 0; n < 4; n++) top_->i_pix[p][n] = in.pix[p][n];
  }
  top_->i_pv = uint8_t(in.pv);
  top_->i_premult = in.premult;
  top_->i_sol = in.sol;
  top_->i_eol = in.eol;
  top_->i_eof = in.eof;
  top_->i_valid = running ? offering_ : (start && top_->i_rst_n ? rand_bits(1) : 0);
  top_->i_ready = chance(knobs_.p_ready);

  top_->i_clk = 0;
  top_->eval();

  const Beat got = output_beat();
  const bool out_valid = top_->o_valid;
  check_output(got, start, false);

  // Check a taken output beat
  if (top_->i_rst_n && !start && out_valid && top_->i_ready) {
    last_progress_ = cycle_;
    if (expected_.empty()) {
      fail("output beat that was never sent, or was sent before a start");
    } else {
      const Expect &x = expected_.front();
      const Beat &e = x.out;
      if (!matches(got, e)) {
        char text[600];
        std::snprintf(text, sizeof(text),
                      "enable %d range_en %d y_en %d y_range %d uv_en %d uv_range %d: input pv %u {%u %u %u %u} "
                      "{%u %u %u %u}, expected pv %u pm %d sol %d eol %d eof %d {%u %u %u %u} {%u %u %u %u}, seen "
                      "pv %u pm %d sol %d eol %d eof %d {%u %u %u %u} {%u %u %u %u}",
                      settings_.enable, settings_.range_en, settings_.y_en, settings_.y_range, settings_.uv_en,
                      settings_.uv_range, x.in.pv, x.in.pix[0][0], x.in.pix[0][1], x.in.pix[0][2], x.in.pix[0][3],
                      x.in.pix[1][0], x.in.pix[1][1], x.in.pix[1][2], x.in.pix[1][3], e.pv, e.premult, e.sol,
                      e.eol, e.eof, e.pix[0][0], e.pix[0][1], e.pix[0][2], e.pix[0][3], e.pix[1][0], e.pix[1][1],
                      e.pix[1][2], e.pix[1][3], got.pv, got.premult, got.sol, got.eol, got.eof, got.pix[0][0],
                      got.pix[0][1], got.pix[0][2], got.pix[0][3], got.pix[1][0], got.pix[1][1], got.pix[1][2],
                      got.pix[1][3]);
        fail(text);
      }

      // Statistics and the dump
      for (int p = 0; p < kPixels; p++) {
        if (!((e.pv >> p) & 1)) continue;
        for (int n = 1; n < 4; n++) {
          comps_++;
          low_ += e.pix[p][n] == 0;
          high_ += e.pix[p][n] == 4095;
        }
        if (dump_ && settings_.enable) {
          std::fprintf(dump_, "p %u %u %u %u %u %u %u %u\n", x.in.pix[p][0], x.in.pix[p][1], x.in.pix[p][2],
                       x.in.pix[p][3], got.pix[p][0], got.pix[p][1], got.pix[p][2], got.pix[p][3]);
        }
      }
      expected_.pop_front();
      beats_out_++;
      last_out_ = cycle_;
    }
  }

  // Input taken
  if (running && top_->i_valid && top_->o_ready) {
    const Beat &b = to_send_.front();
    if (beats_in_ == 0) first_in_ = cycle_;
    beats_in_++;
    expected_.push_back({b, transform(b)});
    to_send_.pop_front();
    offering_ = false;
    last_progress_ = cycle_;
  }

  clock_edge();
  if (start) {
    top_->i_start = 0;
    drive_junk_settings();
  }
}

void Bench::reset(int length) {
  offering_ = false;
  streaming_ = false;
  to_send_.clear();
  expected_.clear();
  hold_reset(length);
}

bool Bench::run() {
  if (!open_dump()) return false;
  top_->i_start = 0;
  top_->i_valid = 0;
  drive_junk_settings();
  first_reset(2);

  for (int seg = 0; seg < knobs_.segments && !failed_; seg++) {
    // Start with new settings, dropping whatever is in flight
    if (!expected_.empty() || !to_send_.empty()) {
      restarts_++;
      restart_in_flight_ += !expected_.empty();
    }
    settings_ = random_settings();
    if (settings_.enable && settings_.range_en) {
      if (settings_.y_en) range_seen_[settings_.y_range]++;
      if (settings_.uv_en) range_seen_[settings_.uv_range]++;
    }
    if (!settings_.enable) bypassed_++;
    if (settings_.enable && settings_.range_en && (settings_.y_en || settings_.uv_en)) mapped_++;
    if (dump_ && settings_.enable) {
      const mdp::Csc &c = settings_.csc;
      std::fprintf(dump_, "cfg %d %d %d %d %d", settings_.range_en, settings_.y_en, settings_.y_range,
                   settings_.uv_en, settings_.uv_range);
      for (auto &row : c.coef) {
        for (int v : row) std::fprintf(dump_, " %d", v);
      }
      for (int i = 0; i < 3; i++) std::fprintf(dump_, " %d", c.in_off[i]);
      for (int i = 0; i < 3; i++) std::fprintf(dump_, " %d", c.out_off[i]);
      std::fprintf(dump_, "\n");
    }
    drive_settings(settings_);
    top_->i_start = 1;
    expected_.clear();
    to_send_.clear();
    offering_ = false;
    streaming_ = true;
    const int count = rand_int(1, knobs_.beats_max);
    for (int i = 0; i < count; i++) to_send_.push_back(random_beat());
    beats_in_ = 0;
    beats_out_ = 0;
    last_progress_ = cycle_;
    const uint64_t seg_start = cycle_;

    // Cut the segment short with a start or a reset now and then
    const bool restart = chance(knobs_.p_restart) && seg + 1 < knobs_.segments;
    const bool reset_cut = !restart && chance(knobs_.p_reset);
    const uint64_t cut = uint64_t(rand_int(1, count + 4));
    while (!failed_) {
      if ((restart || reset_cut) && beats_in_ >= cut - 1 && cycle_ > seg_start + 1) {
        if (reset_cut) {
          resets_++;
          reset_in_flight_ += !expected_.empty();
          reset(rand_int(1, 5));
          for (int i = 0; i < rand_int(0, 3); i++) cycle();
        }
        break;
      }
      if (to_send_.empty() && expected_.empty()) break;
      cycle();
      if (cycle_ - last_progress_ > kStallCycles) {
        char text[120];
        std::snprintf(text, sizeof(text), "no transfer for %llu cycles, %zu beats to send, %zu expected",
                      (unsigned long long)kStallCycles, to_send_.size(), expected_.size());
        return fail(text);
      }
    }
    if (failed_) break;

    // One beat per clock with both sides always ready
    if (knobs_.full_rate && !restart && !reset_cut) {
      const uint64_t used = last_out_ - first_in_ + 1;
      if (used > uint64_t(count) + 32 || first_in_ > seg_start + 2) {
        char text[160];
        std::snprintf(text, sizeof(text), "%d beats took %llu cycles from the first input to the last output",
                      count, (unsigned long long)used);
        return fail(text);
      }
      if (knobs_.verbose) std::printf("csc: %d beats in %llu cycles\n", count, (unsigned long long)used);
    }

    // Idle now and then: nothing may come out
    if (!restart) {
      streaming_ = false;
      const int gap = chance(0.5) ? 0 : rand_int(1, 8);
      for (int i = 0; i < gap; i++) cycle();
    }
    if ((seg + 1) % 100 == 0) std::printf("csc: %d segments, cycle %llu\n", seg + 1, (unsigned long long)cycle_);
  }
  streaming_ = false;
  for (int i = 0; i < 50 && !failed_; i++) cycle();
  if (failed_) return false;

  std::printf("csc: %d segments, %d restarts (%d with beats in flight), %d resets (%d with beats in flight)\n",
              knobs_.segments, restarts_, restart_in_flight_, resets_, reset_in_flight_);
  std::printf("csc: %llu components checked, %.1f%% clamped to 0, %.1f%% to 4095; %llu bypassed and %llu mapped "
              "settings\n",
              (unsigned long long)comps_, comps_ ? 100.0 * double(low_) / double(comps_) : 0.0,
              comps_ ? 100.0 * double(high_) / double(comps_) : 0.0, (unsigned long long)bypassed_,
              (unsigned long long)mapped_);

  // The test must have reached what it is for
  if (comps_ == 0) return fail("no component checked");
  if (knobs_.need_both_clamps && (low_ == 0 || high_ == 0)) return fail("saturation not reached at both ends");
  if (knobs_.p_restart > 0 && restart_in_flight_ == 0) return fail("no start with beats in flight");
  if (knobs_.p_reset > 0 && reset_in_flight_ == 0) return fail("no reset with beats in flight");
  if (knobs_.p_map > 0 && knobs_.p_range_en > 0 && knobs_.p_enable > 0) {
    for (int r = 0; r < 8; r++) {
      if (range_seen_[r] == 0) return fail("range value " + std::to_string(r) + " not used");
    }
  }
  return true;
}

// Weights of the matrix kinds
void set_kinds(Knobs &k, int random, int standard, int near_identity, int saturate) {
  k.kinds[kMatrixRandom] = random;
  k.kinds[kMatrixStandard] = standard;
  k.kinds[kMatrixNearIdentity] = near_identity;
  k.kinds[kMatrixSaturate] = saturate;
}

bool make_knobs(const std::string &test, Knobs &k) {
  if (test == "random") {
    tb_unit::set_handshake(k, 0.8, 0.8);
  } else if (test == "saturate") {
    set_kinds(k, 1, 0, 0, 4);
    k.p_enable = 1.0;
    k.need_both_clamps = true;
    tb_unit::set_handshake(k, 0.8, 0.8);
  } else if (test == "range") {
    k.p_enable = 1.0;
    k.p_range_en = 0.9;
    k.p_map = 0.8;
    set_kinds(k, 0, k.kinds[kMatrixStandard], k.kinds[kMatrixNearIdentity], 0);
  } else if (test == "bypass") {
    k.p_enable = 0.0;
    tb_unit::set_handshake(k, 0.7, 0.7);
  } else if (test == "backpressure") {
    tb_unit::set_handshake(k, 0.4, 0.3);
  } else if (test == "full_rate") {
    k.junk_settings = false;
    k.full_rate = true;
    k.beats_max = 400;
  } else if (test == "restart") {
    k.p_restart = 0.5;
    tb_unit::set_handshake(k, 0.8, 0.6);
  } else if (test == "reset") {
    k.p_reset = 0.3;
    tb_unit::set_handshake(k, 0.8, 0.6);
  } else if (test == "accuracy" || test == "accuracy_range") {
    // Standard matrices at full rate, with or without range mapping
    set_kinds(k, 0, k.kinds[kMatrixStandard], 0, 0);
    k.p_enable = 1.0;
    k.p_range_en = test == "accuracy" ? 0.0 : 1.0;
    k.p_map = test == "accuracy" ? 0.0 : 0.8;
    k.beats_max = 400;
    k.segments = 200;
  } else {
    return false;
  }
  return true;
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  const tb_unit::Args args = tb_unit::parse_args(argc, argv);
  Knobs knobs;
  if (!tb_unit::test_knobs(args, make_knobs, knobs)) return 2;
  std::printf("csc test %s, seed %llu\n", args.test.c_str(), (unsigned long long)args.seed);
  return tb_unit::run_to_verdict("csc", args,
                                 [&] { return std::make_unique<Bench>(args.seed, knobs, args.dump); });
}
