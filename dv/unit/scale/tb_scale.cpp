// Scaler unit testbench

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_scale_top.h"
#include "mdp_model.h"
#include "../lib/tb_unit.h"

namespace {

constexpr int kInPixels = 8;
constexpr int kOutPixels = 2;
constexpr uint32_t kStepMin = 0x1000;
constexpr uint32_t kStepMax = 0x40000;
constexpr int kCoefMin = -512;
constexpr int kCoefMax = 511;
constexpr uint64_t kStallCycles = 40000;

// Throughput promise of the interface specification, section Scaler
constexpr uint64_t kFirstRowLatency = 24;
constexpr uint64_t kRowOverhead = 8;
constexpr uint64_t kSetupCycles = 32;

enum TableKind {
  kTableRandom,
  kTableSinc,
  kTableLinear,
  kTableNormalized,
  kTableIdentity,
  kTableCubic,
  kTableLanczos,
  kTableGain,
  kTableKinds
};
const char *const kTableNames[kTableKinds] = {"random", "sinc", "linear", "normalized",
                                              "identity", "cubic", "lanczos", "gain"};

// Kinds that frames draw at random; the others belong to the overshoot test
constexpr int kTableDrawn = kTableLanczos;

enum ImageKind { kImageNoise, kImageMid, kImageRamp, kImageExtremes, kImageKinds };

struct InBeat {
  uint16_t pix[kInPixels][4];
  unsigned pv = 0;
  bool sol = false, eol = false, eof = false;
};

struct OutBeat {
  uint16_t pix[kOutPixels][4];
  unsigned pv = 0;
  bool premult = false, sol = false, eol = false, eof = false;
};

// One frame: settings, source, expected and seen output
struct Job {
  int src_w = 1, src_h = 1, out_w = 1, out_h = 1;
  int64_t hphase = 0, vphase = 0;
  uint32_t hstep = 0x10000, vstep = 0x10000;
  int copy = 0;
  mdp::Image in, expected, seen;
  std::vector<InBeat> beats;
  std::vector<OutBeat> out;
  uint64_t bound = 0;  // rough frame length, for the cut draws

  // Promise figures: the first row's starting beat and each row's new input rows
  size_t first_beat = 0;
  std::vector<int> new_rows;
  int spare_rows = 0;
};

// What a test varies
struct Knobs {
  int frames = 500;
  int src_w_min = 1, src_w_max = 48;
  int src_h_min = 1, src_h_max = 10;
  int out_w_max = 160, out_h_max = 16;
  double p_wide = 0.0;  // chance of a source up to 3840 wide
  double p_valid = 1.0, p_ready = 1.0;
  bool junk_settings = true;  // settings change after the start cycle
  double p_restart = 0.0;     // start again before the frame ends
  double p_reset = 0.0;       // core reset in the middle of a frame
  double p_new_table = 0.3;
  bool throughput = false;  // check every frame against the throughput promise
  bool edges = false;       // frames from the list of edge cases
  bool accuracy = false;    // the use-case-3 sweep of ratios and phases
  bool any_filter = false;  // the sweep with random normalized taps
  bool overshoot = false;   // full-scale content through filters with negative lobes
  bool swap_copies = false; // write the other copy while a frame runs
  bool verbose = false;
};

class Bench final : public tb_unit::UnitBench<Vtb_scale_top, OutBeat> {
 public:
  Bench(int copies, uint64_t seed, const Knobs &knobs, const std::string &dump)
      : UnitBench(seed, dump), copies_(copies), knobs_(knobs) {}
  bool run();

 private:
  mdp::ScalerTable make_table(int kind, uint32_t hstep = 0x10000, uint32_t vstep = 0x10000);
  void make_image(mdp::Image &img, int kind);
  uint32_t random_step();
  int64_t random_phase(int src, uint32_t step);
  void random_job(Job &job);
  std::vector<Job> edge_jobs();
  std::vector<Job> accuracy_jobs();
  std::vector<Job> overshoot_jobs();
  void count_overshoot(const Job &job);
  void finish_job(Job &job);
  void check_rate(const Job &job);

  void drive_idle_settings();
  void drive_settings(const Job &job);
  void cycle() override;
  void reset(int length) override;
  void drive_coef_write(int copy, int phase, const mdp::ScalerTable &table);
  void write_table(int copy, const mdp::ScalerTable &table);
  bool run_job(Job &job, Job *next);
  void dump_job(const Job &job);

  int copies_;
  Knobs knobs_;

  // Coefficient copies as written
  mdp::ScalerTable table_[2];
  int table_kind_[2] = {0, 0};
  std::vector<std::pair<int, int>> pending_writes_;  // copy, phase
  mdp::ScalerTable pending_table_;
  uint64_t last_write_ = 0;

  // Stream state of the running frame
  Job *job_ = nullptr;
  size_t in_at_ = 0, out_at_ = 0;
  bool offering_ = false;
  uint64_t start_ = 0, last_progress_ = 0;

  // Statistics
  int frames_done_ = 0, restarts_ = 0, restart_mid_in_ = 0, restart_mid_out_ = 0;
  int resets_ = 0, reset_mid_line_ = 0, copy_writes_in_frame_ = 0;
  int table_uses_[kTableKinds] = {};
  uint64_t comps_ = 0, comps_clamped_ = 0;
  uint64_t vert_results_ = 0, vert_below_ = 0, vert_above_ = 0;
  std::vector<uint64_t> in_taken_, row_start_, row_end_;
  struct Margin {
    const char *what;
    uint64_t checked = 0, over = 0;
    int64_t worst = INT64_MIN;  // cycles past the promise, negative when within it
    std::string where;
  };
  Margin first_row_{"first output beats after their starting input beat"};
  Margin first_rest_{"first rows after their first beat"};
  Margin later_rows_{"later rows after the row before"};
  Margin spare_in_{"frame ends after the last output row"};
  int widest_ = 0;
};

// Coefficient tables

mdp::ScalerTable Bench::make_table(int kind, uint32_t hstep, uint32_t vstep) {
  mdp::ScalerTable t{};
  auto lanczos = [](double x, double a) {
    if (std::fabs(x) < 1e-12) return 1.0;
    if (std::fabs(x) >= a) return 0.0;
    const double px = M_PI * x;
    return a * std::sin(px) * std::sin(px / a) / (px * px);
  };

  // Quantize weights to taps summing to 256
  auto quantize = [](const double *w, int taps, int16_t *out) {
    double sum = 0;
    for (int i = 0; i < taps; i++) sum += w[i];
    int total = 0, big = 0;
    for (int i = 0; i < taps; i++) {
      out[i] = int16_t(std::lround(256.0 * w[i] / sum));
      total += out[i];
      if (std::fabs(w[i]) > std::fabs(w[big])) big = i;
    }
    out[big] = int16_t(out[big] + 256 - total);
  };

  // Random taps summing to 256, each in range
  auto normalized = [&](int taps, int16_t *out) {
    for (;;) {
      int total = 0;
      for (int i = 0; i < taps - 1; i++) {
        out[i] = int16_t(rand_int(-160, 300));
        total += out[i];
      }
      const int last = 256 - total;
      if (last >= kCoefMin && last <= kCoefMax) {
        out[taps - 1] = int16_t(last);
        std::shuffle(out, out + taps, rng_);
        return;
      }
    }
  };

  // Catmull-Rom cubic
  auto cubic = [](double x) {
    x = std::fabs(x);
    if (x < 1) return 1.5 * x * x * x - 2.5 * x * x + 1;
    if (x < 2) return -0.5 * x * x * x + 2.5 * x * x - 4 * x + 2;
    return 0.0;
  };

  // Sinc cut off at the output rate when scaling down
  const double hcut = std::min(1.0, 65536.0 / hstep), vcut = std::min(1.0, 65536.0 / vstep);

  for (int p = 0; p < mdp::kScalePhases; p++) {
    const double f = p / 64.0;
    switch (kind) {
      case kTableRandom:
        for (auto &c : t.h[p]) c = int16_t(rand_int(kCoefMin, kCoefMax));
        for (auto &c : t.v[p]) c = int16_t(rand_int(kCoefMin, kCoefMax));
        break;
      case kTableSinc: {
        double wh[6], wv[4];
        for (int i = 0; i < 6; i++) wh[i] = lanczos(((i - 2) - f) * hcut, 3.0);
        for (int i = 0; i < 4; i++) wv[i] = lanczos(((i - 1) - f) * vcut, 2.0);
        quantize(wh, 6, t.h[p]);
        quantize(wv, 4, t.v[p]);
        break;
      }
      case kTableLinear:
        t.h[p][2] = int16_t(256 - 4 * p);
        t.h[p][3] = int16_t(4 * p);
        t.v[p][1] = int16_t(256 - 4 * p);
        t.v[p][2] = int16_t(4 * p);
        break;
      case kTableNormalized:
        normalized(6, t.h[p]);
        normalized(4, t.v[p]);
        break;
      case kTableCubic: {
        double wh[6] = {0, 0, 0, 0, 0, 0}, wv[4];
        for (int i = 1; i < 5; i++) wh[i] = cubic((i - 2) - f);
        for (int i = 0; i < 4; i++) wv[i] = cubic((i - 1) - f);
        quantize(wh, 6, t.h[p]);
        quantize(wv, 4, t.v[p]);
        break;
      }
      case kTableLanczos: {
        // Quantized Lanczos taps of phase 32, used at every phase
        static const int16_t kH[6] = {6, -35, 157, 157, -35, 6};
        static const int16_t kV[4] = {-16, 144, 144, -16};
        std::copy(kH, kH + 6, t.h[p]);
        std::copy(kV, kV + 4, t.v[p]);
        break;
      }
      case kTableGain: {
        // Largest vertical gain of either sign, then the sum of two columns,
        // so that outputs in range need every bit of the vertical result
        const int16_t sign = (p % 2 == 0) ? 1 : -1;
        for (auto &c : t.v[p]) c = int16_t(sign > 0 ? kCoefMax : kCoefMin);
        t.h[p][2] = sign;
        t.h[p][3] = sign;
        break;
      }
      default:
        t.h[p][2] = 256;
        t.v[p][1] = 256;
        break;
    }
  }
  return t;
}

// Source images

void Bench::make_image(mdp::Image &img, int kind) {
  const int gx = rand_int(-60, 60), gy = rand_int(-200, 200), base = rand_int(0, 4095);
  for (int y = 0; y < img.height; y++) {
    for (int x = 0; x < img.width; x++) {
      mdp::Pixel &p = img.at(x, y);
      uint16_t *c[4] = {&p.a, &p.c0, &p.c1, &p.c2};
      for (int n = 0; n < 4; n++) {
        int v;
        switch (kind) {
          case kImageNoise:
            v = int(rand_bits(12));
            break;
          case kImageMid:
            v = rand_int(1200, 2900);
            break;
          case kImageRamp:
            v = base + gx * x + gy * y + 97 * n + rand_int(-20, 20);
            v = ((v % 8190) + 8190) % 8190;
            v = v > 4095 ? 8189 - v : v;
            break;
          default:
            v = chance(0.5) ? 0 : 4095;
            break;
        }
        *c[n] = uint16_t(v);
      }
    }
  }
}

// Random settings

uint32_t Bench::random_step() {
  static const uint32_t kSpecial[] = {0x1000, 0x40000, 0x10000, 0x20000, 0x8000, 0x1001, 0x3FFFF, 0x30000, 0x5555};
  if (chance(0.3)) return kSpecial[rand_int(0, 8)];
  const double ratio = std::exp(std::uniform_real_distribution<double>(std::log(double(kStepMin)),
                                                                       std::log(double(kStepMax)))(rng_));
  return std::clamp(uint32_t(ratio), kStepMin, kStepMax);
}

int64_t Bench::random_phase(int src, uint32_t step) {
  const int64_t one = 1 << 16;
  switch (rand_int(0, 5)) {
    case 0:
      return 0;
    case 1:
      return rand64(2 * one, 3 * one - 1);  // as derived with a > 0
    case 2:
      return rand64(-3 * one, 3 * one);
    case 3:
      return -rand64(1, 40 * one);  // negative, clamped to the first sample
    case 4:
      return rand64(0, int64_t(src) * one + 4 * one);  // may pass the last sample
    default:
      return int64_t(step / 2) - one / 2 + rand64(-one, one);
  }
}

void Bench::random_job(Job &job) {
  if (chance(knobs_.p_wide)) {
    job.src_w = chance(0.3) ? 3840 : rand_int(1000, 3840);
    job.src_h = rand_int(1, 4);
  } else {
    job.src_w = rand_int(knobs_.src_w_min, knobs_.src_w_max);
    job.src_h = rand_int(knobs_.src_h_min, knobs_.src_h_max);
  }
  job.hstep = random_step();
  job.vstep = random_step();
  const int wide_out = job.src_w > knobs_.src_w_max ? 3840 : knobs_.out_w_max;
  job.out_w = int(std::clamp<int64_t>((int64_t(job.src_w) << 16) / job.hstep + rand_int(-3, 3), 1, wide_out));
  job.out_h = int(std::clamp<int64_t>((int64_t(job.src_h) << 16) / job.vstep + rand_int(-2, 2), 1,
                                      job.src_w > knobs_.src_w_max ? 6 : knobs_.out_h_max));
  job.hphase = random_phase(job.src_w, job.hstep);
  job.vphase = random_phase(job.src_h, job.vstep);
  job.in = mdp::Image(job.src_w, job.src_h);
  make_image(job.in, rand_int(0, kImageKinds - 1));
}

std::vector<Job> Bench::edge_jobs() {
  struct Shape {
    int src_w, src_h, out_w, out_h;
    uint32_t hstep, vstep;
    int64_t hphase, vphase;
  };
  const int64_t one = 1 << 16;
  const Shape shapes[] = {
      {1, 1, 1, 1, 0x10000, 0x10000, 0, 0},
      {1, 1, 7, 5, 0x1000, 0x1000, -one, -one},
      {1, 12, 16, 3, 0x1000, 0x40000, 0, 2 * one},
      {3840, 1, 3840, 1, 0x10000, 0x10000, 0, 0},
      {3840, 1, 960, 2, 0x40000, 0x8000, 2 * one, -one / 2},
      {3840, 2, 1, 1, 0x40000, 0x10000, 3839 * one, 0},
      {3840, 1, 1, 1, 0x1000, 0x1000, -5 * one, 0},
      {240, 1, 3840, 1, 0x1000, 0x1000, 0, 0},
      {8, 3, 5, 3, 0x1999, 0x10000, one / 3, 0},
      {9, 4, 17, 9, 0x8000, 0x7000, -one, one},
      {15, 2, 31, 1, 0x8000, 0x20000, 0, 0},
      {16, 5, 4, 2, 0x40000, 0x40000, 0, 0},
      {17, 7, 3, 2, 0x3FFFF, 0x3FFFF, 2 * one + 1, 2 * one + 1},
      {7, 1, 2, 16, 0x40000, 0x1000, 0, -3 * one},
      {2, 2, 32, 32, 0x1000, 0x1000, -2 * one, -2 * one},
      {24, 6, 24, 6, 0x10000, 0x10000, 30 * one, 10 * one},
      {24, 6, 24, 6, 0x10000, 0x10000, -30 * one, -10 * one},
      {63, 3, 63, 3, 0x10001, 0x10000, 0, one - 1},
      {64, 1, 1, 1, 0x40000, 0x40000, 63 * one + 0xFFFF, 0},
      {200, 6, 400, 3, 0x8000, 0x20000, 2 * one + one / 2, 2 * one + one / 2},  // derived phases at their top
      {64, 5, 256, 2, 0x4000, 0x28000, 2 * one, 3 * one - 1},
      {640, 12, 640, 12, 0x10000, 0x10000, 2 * one, 2 * one},
  };
  std::vector<Job> jobs;
  for (const Shape &s : shapes) {
    for (int kind = 0; kind < 2; kind++) {
      Job job;
      job.src_w = s.src_w;
      job.src_h = s.src_h;
      job.out_w = s.out_w;
      job.out_h = s.out_h;
      job.hstep = s.hstep;
      job.vstep = s.vstep;
      job.hphase = s.hphase;
      job.vphase = s.vphase;
      job.in = mdp::Image(s.src_w, s.src_h);
      make_image(job.in, kind == 0 ? kImageRamp : kImageNoise);
      jobs.push_back(std::move(job));
    }
  }
  return jobs;
}

// Every ratio of the sweep with 64 frames, so that every phase starts a row
// and a column in each direction
std::vector<Job> Bench::accuracy_jobs() {
  static const uint32_t kSteps[] = {0x40000, 0x30000, 0x20000, 0x15555, 0x10000, 0xAAAB,
                                    0x8000,  0x5555,  0x3333,  0x2492,  0x1C72,  0x1000};
  const int64_t one = 1 << 16;
  std::vector<Job> jobs;
  const int n = int(sizeof(kSteps) / sizeof(kSteps[0]));
  for (int s = 0; s < n; s++) {
    for (int k = 0; k < mdp::kScalePhases; k++) {
      Job job;
      job.hstep = kSteps[s];
      job.vstep = kSteps[(s + 5) % n];
      job.src_w = rand_int(10, 24);
      job.src_h = rand_int(5, 8);
      job.out_w = int(std::clamp<int64_t>((int64_t(job.src_w) << 16) / job.hstep, 2, 48));
      job.out_h = int(std::clamp<int64_t>((int64_t(job.src_h) << 16) / job.vstep, 2, 8));
      job.hphase = int64_t(k) * 1024 + rand_int(0, 1023) + one * rand_int(-1, 2);
      job.vphase = int64_t((k * 23) % 64) * 1024 + rand_int(0, 1023) + one * rand_int(-1, 1);
      job.in = mdp::Image(job.src_w, job.src_h);
      make_image(job.in, rand_int(0, 2));
      jobs.push_back(std::move(job));
    }
  }
  return jobs;
}

// The worked case of a vertical overshoot, then random frames of components
// at 0 and 4095
std::vector<Job> Bench::overshoot_jobs() {
  const int64_t one = 1 << 16;
  std::vector<Job> jobs;

  // Six columns over the four tap rows of one output pixel at phase 32
  static const int kColumns[6][4] = {{4095, 0, 0, 4095}, {0, 4095, 4095, 0}, {4095, 0, 0, 4095},
                                     {4095, 4095, 4095, 4095}, {0, 4095, 4095, 0}, {4095, 0, 0, 4095}};
  Job worked;
  worked.src_w = 6;
  worked.src_h = 4;
  worked.hphase = 2 * one + one / 2;
  worked.vphase = one + one / 2;
  worked.in = mdp::Image(6, 4);
  for (int y = 0; y < 4; y++) {
    for (int x = 0; x < 6; x++) {
      mdp::Pixel &p = worked.in.at(x, y);
      p.a = p.c1 = uint16_t(kColumns[x][y]);
      p.c0 = p.c2 = uint16_t(4095 - kColumns[x][y]);
    }
  }
  jobs.push_back(std::move(worked));

  for (int f = 1; f < knobs_.frames; f++) {
    Job job;
    random_job(job);
    make_image(job.in, kImageExtremes);
    jobs.push_back(std::move(job));
  }
  return jobs;
}

// Count the vertical results of a frame past what 16 unsigned bits hold
void Bench::count_overshoot(const Job &job) {
  const mdp::ScalerTable &t = table_[job.copy];
  for (int j = 0; j < job.out_h; j++) {
    const int64_t pos = job.vphase + int64_t(j) * job.vstep;
    const int phase = int((pos >> 10) & 63);
    for (int x = 0; x < job.src_w; x++) {
      for (int n = 0; n < 4; n++) {
        int64_t sum = 0;
        for (int k = 0; k < mdp::kScaleVTaps; k++) {
          const int row = int(std::clamp<int64_t>((pos >> 16) - 1 + k, 0, job.src_h - 1));
          const mdp::Pixel &px = job.in.at(x, row);
          const uint16_t c[4] = {px.a, px.c0, px.c1, px.c2};
          sum += int64_t(t.v[phase][k]) * c[n];
        }
        const int64_t value = (sum + 8) >> 4;
        vert_results_++;
        vert_below_ += value < 0;
        vert_above_ += value > 65535;
      }
    }
  }
}

// Beats, expected output and the throughput bound of a frame
void Bench::finish_job(Job &job) {
  for (auto &p : job.in.pixels) p.premult = false;
  job.expected = mdp::scale_image(job.in, job.out_w, job.out_h, job.hphase, job.vphase, job.hstep, job.vstep,
                                  table_[job.copy]);
  job.seen = mdp::Image(job.out_w, job.out_h);

  // Input beats, junk where a pixel is not valid
  job.beats.clear();
  const int in_beats = (job.src_w + kInPixels - 1) / kInPixels;
  for (int y = 0; y < job.src_h; y++) {
    for (int b = 0; b < in_beats; b++) {
      InBeat beat;
      for (int p = 0; p < kInPixels; p++) {
        const int x = b * kInPixels + p;
        if (x < job.src_w) {
          const mdp::Pixel &px = job.in.at(x, y);
          beat.pix[p][0] = px.a;
          beat.pix[p][1] = px.c0;
          beat.pix[p][2] = px.c1;
          beat.pix[p][3] = px.c2;
          beat.pv |= 1u << p;
        } else {
          for (auto &c : beat.pix[p]) c = uint16_t(rand_bits(12));
        }
      }
      beat.sol = b == 0;
      beat.eol = b == in_beats - 1;
      beat.eof = beat.eol && y == job.src_h - 1;
      job.beats.push_back(beat);
    }
  }

  // Expected output beats
  job.out.clear();
  const int out_beats = (job.out_w + 1) / 2;
  for (int y = 0; y < job.out_h; y++) {
    for (int b = 0; b < out_beats; b++) {
      OutBeat beat;
      for (int p = 0; p < kOutPixels; p++) {
        const int x = std::min(2 * b + p, job.out_w - 1);
        const mdp::Pixel &px = job.expected.at(x, y);
        beat.pix[p][0] = px.a;
        beat.pix[p][1] = px.c0;
        beat.pix[p][2] = px.c1;
        beat.pix[p][3] = px.c2;
        if (2 * b + p < job.out_w) beat.pv |= 1u << p;
      }
      beat.sol = b == 0;
      beat.eol = b == out_beats - 1;
      beat.eof = beat.eol && y == job.out_h - 1;
      job.out.push_back(beat);
    }
  }

  // Rough frame length: three input rows, then each row's new input rows or
  // its output beats, with 32 cycles a row
  const uint64_t cost_in = uint64_t(in_beats), cost_out = uint64_t(out_beats);
  int64_t high_prev = -1;
  uint64_t total = 3 * cost_in;
  for (int j = 0; j < job.out_h; j++) {
    const int64_t pos = job.vphase + int64_t(j) * job.vstep;
    const int64_t high = std::clamp<int64_t>((pos >> 16) + 2, 0, job.src_h - 1);
    int64_t rows = std::max<int64_t>(0, high - high_prev);
    high_prev = std::max(high_prev, high);
    if (j == job.out_h - 1) rows += job.src_h - 1 - high_prev;
    total += std::max(cost_in * uint64_t(rows), cost_out) + 32;
  }
  job.bound = total;

  // Promise figures: each row's newest tap row, and the beat of the first
  // row's newest tap row that ends the three beats from its first tap column
  job.new_rows.clear();
  int newest_prev = -1;
  for (int j = 0; j < job.out_h; j++) {
    const int64_t pos = job.vphase + int64_t(j) * job.vstep;
    const int newest = int(std::clamp<int64_t>((pos >> 16) + 2, 0, job.src_h - 1));
    job.new_rows.push_back(newest - newest_prev);
    newest_prev = newest;
  }
  job.spare_rows = job.src_h - 1 - newest_prev;
  const int64_t first_col = std::clamp<int64_t>((job.hphase >> 16) - 2, 0, job.src_w - 1);
  const int first_newest = job.new_rows[0] - 1;
  const int64_t first_word = out_beats == 1 ? in_beats - 1 : std::min<int64_t>(first_col / kInPixels + 2, in_beats - 1);
  job.first_beat = size_t(first_newest) * size_t(in_beats) + size_t(first_word);
}

// Check a frame, run with both sides always ready, against the throughput
// promise: the first row's latency from its starting input beat, the rest of
// that row at one beat a cycle or after its newest input row, every later row
// within the larger of its new input rows and its output beats, and the
// unused input rows after the last output row
void Bench::check_rate(const Job &job) {
  const uint64_t in_beats = uint64_t((job.src_w + kInPixels - 1) / kInPixels);
  const uint64_t out_beats = uint64_t((job.out_w + 1) / 2);
  char where[200];
  std::snprintf(where, sizeof(where), "%dx%d to %dx%d, steps 0x%x 0x%x, phases %lld %lld", job.src_w, job.src_h,
                job.out_w, job.out_h, job.hstep, job.vstep, (long long)job.hphase, (long long)job.vphase);
  auto measure = [&](Margin &m, uint64_t used, uint64_t allowed, int row) {
    const int64_t past = int64_t(used) - int64_t(allowed);
    m.checked++;
    if (past > 0) {
      m.over++;
      std::printf("over the promise: %s: %s, row %d, %llu cycles against %llu\n", m.what, where, row,
                  (unsigned long long)used, (unsigned long long)allowed);
    }
    if (past > m.worst) {
      m.worst = past;
      m.where = std::string(where) + ", row " + std::to_string(row) + ": " + std::to_string(used) + " cycles against " +
                std::to_string(allowed);
    }
  };
  if (row_start_.size() != size_t(job.out_h) || row_end_.size() != size_t(job.out_h) ||
      in_taken_.size() != job.beats.size()) {
    fail("frame timing incomplete");
    return;
  }
  measure(first_row_, row_start_[0] - in_taken_[job.first_beat], kFirstRowLatency, 0);
  const uint64_t first_input_end = in_taken_[job.first_beat - job.first_beat % in_beats + in_beats - 1];
  const uint64_t first_end =
      std::max(row_start_[0] + out_beats - 1 + kRowOverhead, first_input_end + kFirstRowLatency);
  measure(first_rest_, row_end_[0] - row_start_[0], first_end - row_start_[0], 0);
  for (int j = 1; j < job.out_h; j++) {
    const uint64_t allowed = std::max(uint64_t(job.new_rows[size_t(j)]) * in_beats, out_beats) + kRowOverhead;
    const uint64_t from = std::max(row_end_[size_t(j) - 1], start_ + kSetupCycles);
    measure(later_rows_, row_end_[size_t(j)] > from ? row_end_[size_t(j)] - from : 0, allowed, j);
  }
  const uint64_t last_in = in_taken_.back();
  const uint64_t last_out = row_end_.back();
  measure(spare_in_, last_in > last_out ? last_in - last_out : 0, uint64_t(job.spare_rows) * in_beats + kRowOverhead,
          job.out_h - 1);
}

// Pins

void Bench::drive_idle_settings() {
  if (!knobs_.junk_settings) return;
  top_->i_src_w = rand_bits(16);
  top_->i_src_h = rand_bits(16);
  top_->i_out_w = rand_bits(16);
  top_->i_out_h = rand_bits(16);
  top_->i_hphase = uint32_t(rng_());
  top_->i_vphase = uint32_t(rng_());
  top_->i_hstep = rand_bits(19);
  top_->i_vstep = rand_bits(19);
  top_->i_copy = copies_ > 1 ? rand_bits(1) : 0;
}

void Bench::drive_settings(const Job &job) {
  top_->i_src_w = uint16_t(job.src_w);
  top_->i_src_h = uint16_t(job.src_h);
  top_->i_out_w = uint16_t(job.out_w);
  top_->i_out_h = uint16_t(job.out_h);
  top_->i_hphase = uint32_t(int32_t(job.hphase));
  top_->i_vphase = uint32_t(int32_t(job.vphase));
  top_->i_hstep = job.hstep;
  top_->i_vstep = job.vstep;
  top_->i_copy = uint8_t(job.copy);
}

// One clock: drive the stream pins, check the handshakes, then the edge
void Bench::cycle() {
  const bool start = top_->i_start;
  const bool running = top_->i_rst_n && job_ && !start;

  // Offer input: hold a beat until it is taken
  if (running && !offering_ && in_at_ < job_->beats.size() && chance(knobs_.p_valid)) offering_ = true;
  if (running && offering_) {
    const InBeat &b = job_->beats[in_at_];
    for (int p = 0; p < kInPixels; p++) {
      for (int n = 0; n < 4; n++) top_->i_pix[p][n] = b.pix[p][n];
    }
    top_->i_pv = uint8_t(b.pv);
    top_->i_sol = b.sol;
    top_->i_eol = b.eol;
    top_->i_eof = b.eof;
    top_->i_valid = 1;
  } else {
    for (int p = 0; p < kInPixels; p++) {
      for (int n = 0; n < 4; n++) top_->i_pix[p][n] = uint16_t(rand_bits(12));
    }
    top_->i_pv = uint8_t(rand_bits(8));
    top_->i_sol = rand_bits(1);
    top_->i_eol = rand_bits(1);
    top_->i_eof = rand_bits(1);
    top_->i_valid = start && top_->i_rst_n ? rand_bits(1) : 0;  // a beat in the start cycle is not taken
  }
  top_->i_ready = chance(knobs_.p_ready);

  top_->i_clk = 0;
  top_->eval();

  // Output beat, never premultiplied
  const bool out_valid = top_->o_valid;
  const OutBeat got = output_beat();
  check_output(got, start, true);

  // Check a taken output beat
  if (running && out_valid && top_->i_ready) {
    last_progress_ = cycle_;
    if (out_at_ >= job_->out.size()) {
      fail("output beat after the frame's last beat");
    } else {
      const OutBeat &e = job_->out[out_at_];
      const int row = int(out_at_ / ((job_->out_w + 1) / 2));
      const int col = int(out_at_ % ((job_->out_w + 1) / 2)) * 2;
      for (int p = 0; p < kOutPixels; p++) {
        if (!((e.pv >> p) & 1)) continue;
        mdp::Pixel &s = job_->seen.at(col + p, row);
        s.a = got.pix[p][0];
        s.c0 = got.pix[p][1];
        s.c1 = got.pix[p][2];
        s.c2 = got.pix[p][3];
      }
      if (!matches(got, e)) {
        char text[512];
        std::snprintf(text, sizeof(text),
                      "row %d column %d: expected pv %u sol %d eol %d eof %d {%u %u %u %u} {%u %u %u %u}, "
                      "seen pv %u sol %d eol %d eof %d premult %d {%u %u %u %u} {%u %u %u %u}",
                      row, col, e.pv, e.sol, e.eol, e.eof, e.pix[0][0], e.pix[0][1], e.pix[0][2], e.pix[0][3],
                      e.pix[1][0], e.pix[1][1], e.pix[1][2], e.pix[1][3], got.pv, got.sol, got.eol, got.eof,
                      got.premult, got.pix[0][0], got.pix[0][1], got.pix[0][2], got.pix[0][3],
                      got.pix[1][0], got.pix[1][1], got.pix[1][2], got.pix[1][3]);
        fail(text);
      }
      if (e.sol) row_start_.push_back(cycle_);
      if (e.eol) row_end_.push_back(cycle_);
      out_at_++;
    }
  } else if (!job_ && top_->i_rst_n && out_valid && top_->i_ready && !start) {
    fail("output beat with no frame running");
  }

  // Input taken
  if (running && top_->i_valid && top_->o_ready) {
    in_taken_.push_back(cycle_);
    offering_ = false;
    in_at_++;
    last_progress_ = cycle_;
  }

  clock_edge();

  // Settings are sampled in the start cycle only
  if (start) {
    top_->i_start = 0;
    drive_idle_settings();
  }
}

void Bench::reset(int length) {
  top_->i_coef_we = 0;
  offering_ = false;
  hold_reset(length);
}

void Bench::drive_coef_write(int copy, int phase, const mdp::ScalerTable &table) {
  top_->i_coef_we = 1;
  top_->i_coef_bank = uint8_t(copy);
  top_->i_coef_addr = uint8_t(phase);
  for (int t = 0; t < mdp::kScaleVTaps; t++) top_->i_vcoef[t] = uint16_t(table.v[phase][t] & 0x3FF);
  for (int t = 0; t < mdp::kScaleHTaps; t++) top_->i_hcoef[t] = uint16_t(table.h[phase][t] & 0x3FF);
}

// Write one copy, a phase per cycle
void Bench::write_table(int copy, const mdp::ScalerTable &table) {
  for (int p = 0; p < mdp::kScalePhases; p++) {
    drive_coef_write(copy, p, table);
    cycle();
    if (rand_int(0, 7) == 0) {
      top_->i_coef_we = 0;
      cycle();
    }
  }
  top_->i_coef_we = 0;
  table_[copy] = table;
  last_write_ = cycle_;

  // Leave one idle cycle, so the start comes two cycles after the last write
  cycle();
}

void Bench::dump_job(const Job &job) {
  if (!dump_) return;
  std::fprintf(dump_, "frame %d %d %d %d %lld %lld %u %u\n", job.src_w, job.src_h, job.out_w, job.out_h,
               (long long)job.hphase, (long long)job.vphase, job.hstep, job.vstep);
  const mdp::ScalerTable &t = table_[job.copy];
  for (int p = 0; p < mdp::kScalePhases; p++) {
    std::fprintf(dump_, "h %d", p);
    for (int c : t.h[p]) std::fprintf(dump_, " %d", c);
    std::fprintf(dump_, "\nv %d", p);
    for (int c : t.v[p]) std::fprintf(dump_, " %d", c);
    std::fprintf(dump_, "\n");
  }
  auto rows = [&](const char *tag, const mdp::Image &img) {
    for (int y = 0; y < img.height; y++) {
      std::fprintf(dump_, "%s %d", tag, y);
      for (int x = 0; x < img.width; x++) {
        const mdp::Pixel &p = img.at(x, y);
        std::fprintf(dump_, " %u %u %u %u", p.a, p.c0, p.c1, p.c2);
      }
      std::fprintf(dump_, "\n");
    }
  };
  rows("in", job.in);
  rows("out", job.seen);
  std::fprintf(dump_, "end\n");
}

// Run a frame from its start pulse. With next set, a restart or a reset may
// cut it short; the caller then runs next. Returns false when it was cut.
bool Bench::run_job(Job &job, Job *next) {
  job_ = &job;
  in_at_ = 0;
  out_at_ = 0;
  offering_ = false;
  in_taken_.clear();
  row_start_.clear();
  row_end_.clear();
  drive_settings(job);
  top_->i_start = 1;
  start_ = cycle_;
  last_progress_ = cycle_;
  table_uses_[table_kind_[job.copy]]++;

  // Cut points: a restart or a reset at a cycle, an input beat or an output beat
  struct Cut {
    uint64_t cycle = UINT64_MAX;
    size_t in = SIZE_MAX, out = SIZE_MAX;
    bool reached(uint64_t c, size_t i, size_t o) const { return c >= cycle || i >= in || o >= out; }
  };
  auto draw_cut = [&](double p) {
    Cut cut;
    if (!next || !chance(p)) return cut;
    switch (rand_int(0, 2)) {
      case 0:
        cut.cycle = cycle_ + 1 + uint64_t(rand64(0, int64_t(job.bound)));
        break;
      case 1:
        cut.in = size_t(rand64(1, int64_t(job.beats.size())));
        break;
      default:
        cut.out = size_t(rand64(1, std::max<int64_t>(1, int64_t(job.out.size()) - 1)));
        break;
    }
    return cut;
  };
  const Cut restart_at = draw_cut(knobs_.p_restart);
  const Cut reset_at = draw_cut(knobs_.p_reset);

  // Where a cut leaves the frame
  auto mid_row_in = [&] { return in_at_ % size_t((job.src_w + kInPixels - 1) / kInPixels) != 0; };
  auto mid_row_out = [&] { return out_at_ % size_t((job.out_w + 1) / 2) != 0; };
  auto report_cut = [&](const char *what) {
    if (!knobs_.verbose) return;
    std::printf("%s at input beat %zu of %zu, output beat %zu of %zu\n", what, in_at_, job.beats.size(), out_at_,
                job.out.size());
  };

  // Rewrite the other copy while this frame runs, unless a restart cut the
  // last rewrite short
  const int other = 1 - job.copy;
  if (knobs_.swap_copies && pending_writes_.empty()) {
    table_kind_[other] = rand_int(0, kTableDrawn - 1);
    pending_table_ = make_table(table_kind_[other]);
    pending_writes_.clear();
    for (int p = 0; p < mdp::kScalePhases; p++) pending_writes_.push_back({other, p});
  }

  while (!failed_) {
    const bool done = in_at_ >= job.beats.size() && out_at_ >= job.out.size();
    if (done && pending_writes_.empty()) break;

    // Restart, on the same copy while the other one is incomplete
    if (restart_at.reached(cycle_, in_at_, out_at_) && (!pending_writes_.empty() || cycle_ >= last_write_ + 2) && !done) {
      restarts_++;
      restart_mid_in_ += mid_row_in();
      restart_mid_out_ += mid_row_out();
      report_cut("restart");
      return false;
    }
    if (reset_at.reached(cycle_, in_at_, out_at_) && !done) {
      resets_++;
      reset_mid_line_ += mid_row_in() || mid_row_out();
      report_cut("reset");
      pending_writes_.clear();
      job_ = nullptr;
      reset(rand_int(1, 6));
      return false;
    }

    if (!pending_writes_.empty() && !top_->i_start && chance(0.5)) {
      drive_coef_write(other, pending_writes_.front().second, pending_table_);
      pending_writes_.erase(pending_writes_.begin());
      if (!done) copy_writes_in_frame_++;
      if (pending_writes_.empty()) {
        table_[other] = pending_table_;
        last_write_ = cycle_;
      }
    } else {
      top_->i_coef_we = 0;
      top_->i_coef_bank = uint8_t(rand_bits(1));
      top_->i_coef_addr = uint8_t(rand_bits(6));
    }

    cycle();
    if (cycle_ - last_progress_ > kStallCycles && !done) {
      char text[200];
      std::snprintf(text, sizeof(text), "no transfer for %llu cycles: input beat %zu of %zu, output beat %zu of %zu",
                    (unsigned long long)kStallCycles, in_at_, job.beats.size(), out_at_, job.out.size());
      return fail(text);
    }
  }
  top_->i_coef_we = 0;
  if (failed_) return false;

  // Throughput of a frame with both sides always ready
  if (knobs_.throughput) check_rate(job);
  if (failed_) return false;

  // Statistics
  for (const auto &p : job.expected.pixels) {
    for (int v : {p.a, p.c0, p.c1, p.c2}) {
      comps_++;
      comps_clamped_ += v == 0 || v == 4095;
    }
  }
  widest_ = std::max(widest_, job.src_w);
  frames_done_++;
  dump_job(job);
  job_ = nullptr;
  return true;
}

bool Bench::run() {
  if (!open_dump()) return false;

  // Reset from random state, then fill the copies
  top_->i_rst_n = 0;
  top_->i_start = 0;
  top_->i_coef_we = 0;
  top_->i_valid = 0;
  top_->i_ready = 0;
  drive_idle_settings();
  first_reset(3);
  for (int c = 0; c < copies_; c++) {
    table_kind_[c] = knobs_.accuracy ? kTableSinc : rand_int(0, kTableDrawn - 1);
    write_table(c, make_table(table_kind_[c]));
  }

  std::vector<Job> list;
  if (knobs_.edges) list = edge_jobs();
  if (knobs_.accuracy) list = accuracy_jobs();
  if (knobs_.overshoot) list = overshoot_jobs();
  const int frames = list.empty() ? knobs_.frames : int(list.size());
  int copy = 0;
  bool after_reset = false;
  Job job, next;
  auto make = [&](Job &j, int index) {
    if (!list.empty()) {
      j = std::move(list[size_t(index)]);
    } else {
      random_job(j);
    }
  };
  make(job, 0);

  bool restarted = false;
  for (int f = 0; f < frames && !failed_; f++) {
    // Tables between frames: after a reset, or now and then on one copy, but
    // never while an abandoned frame still holds the copy
    if (after_reset) {
      for (int c = 0; c < copies_; c++) write_table(c, make_table(table_kind_[c]));
      after_reset = false;
    } else if (copies_ == 1 && !restarted && knobs_.accuracy) {
      // Scaling filters for the frame's ratios, or any normalized taps
      static const int kFilters[] = {kTableSinc, kTableLinear, kTableCubic, kTableSinc};
      table_kind_[0] = knobs_.any_filter ? kTableNormalized : kFilters[f % 4];
      write_table(0, make_table(table_kind_[0], job.hstep, job.vstep));
    } else if (copies_ == 1 && !restarted && knobs_.overshoot) {
      // The worked case's taps first, then each filter with negative lobes in turn
      static const int kFilters[] = {kTableLanczos, kTableNormalized, kTableSinc, kTableGain};
      table_kind_[0] = kFilters[f % 4];
      write_table(0, make_table(table_kind_[0], job.hstep, job.vstep));
    } else if (copies_ == 1 && !restarted && f > 0 && chance(knobs_.p_new_table)) {
      table_kind_[0] = rand_int(0, kTableDrawn - 1);
      write_table(0, make_table(table_kind_[0]));
    }
    job.copy = copies_ > 1 ? copy : 0;
    finish_job(job);
    if (knobs_.overshoot) count_overshoot(job);
    if (f + 1 < frames) make(next, f + 1);
    const bool whole = run_job(job, f + 1 < frames ? &next : nullptr);
    if (failed_) break;
    restarted = !whole && job_;
    after_reset = !whole && !job_;
    job_ = nullptr;
    if (knobs_.swap_copies && pending_writes_.empty()) copy = 1 - copy;
    if (f + 1 < frames) job = std::move(next);

    // A gap of a few cycles between frames, or none
    if (whole) {
      const int gap = chance(0.5) ? 0 : rand_int(1, 6);
      for (int i = 0; i < gap; i++) cycle();
    }
    if ((f + 1) % 100 == 0) std::printf("scale: %d frames, cycle %llu\n", f + 1, (unsigned long long)cycle_);
  }

  // Drain: nothing more may come out
  job_ = nullptr;
  for (int i = 0; i < 200 && !failed_; i++) cycle();
  if (failed_) return false;

  std::printf("scale: %d frames whole, %d restarts (%d mid-row input, %d mid-row output), %d resets (%d mid-line)\n",
              frames_done_, restarts_, restart_mid_in_, restart_mid_out_, resets_, reset_mid_line_);
  std::printf("scale: tables used:");
  for (int k = 0; k < kTableKinds; k++) std::printf(" %s %d", kTableNames[k], table_uses_[k]);
  std::printf("; widest source %d; %.1f%% of output components clamped\n", widest_,
              comps_ ? 100.0 * double(comps_clamped_) / double(comps_) : 0.0);
  if (knobs_.swap_copies) std::printf("scale: %d coefficient writes while a frame ran\n", copy_writes_in_frame_);
  if (knobs_.overshoot) {
    std::printf("scale: %llu vertical results, %llu below 0 and %llu above 65535\n",
                (unsigned long long)vert_results_, (unsigned long long)vert_below_, (unsigned long long)vert_above_);
  }
  uint64_t over_promise = 0;
  for (const Margin *m : {&first_row_, &first_rest_, &later_rows_, &spare_in_}) {
    if (!m->checked) continue;
    std::printf("scale: %llu of %llu %s over the promise, worst %+lld cycles (%s)\n", (unsigned long long)m->over,
                (unsigned long long)m->checked, m->what, (long long)m->worst, m->where.c_str());
    over_promise += m->over;
  }

  // The test must have reached what it is for
  if (frames_done_ == 0) return fail("no frame completed");
  if (knobs_.throughput && first_row_.checked != uint64_t(frames_done_)) {
    return fail("a frame went unchecked for throughput");
  }
  if (over_promise > 0) return fail(std::to_string(over_promise) + " figures over the throughput promise");
  if (knobs_.p_restart > 0 && (restart_mid_in_ == 0 || restart_mid_out_ == 0)) return fail("no restart in the middle of a row");
  if (knobs_.p_reset > 0 && reset_mid_line_ == 0) return fail("no reset in the middle of a line");
  if (knobs_.swap_copies && copy_writes_in_frame_ == 0) return fail("no coefficient write while a frame ran");
  if (comps_ && comps_clamped_ * 10 > comps_ * 9) return fail("nearly every output component clamped");
  if (knobs_.overshoot && (vert_below_ == 0 || vert_above_ == 0)) {
    return fail("no vertical result below 0 or none above 65535");
  }
  return true;
}

bool make_knobs(const std::string &test, Knobs &k) {
  if (test == "random") {
    tb_unit::set_handshake(k, 0.7, 0.7);
  } else if (test == "full_rate") {
    k.throughput = true;
    k.junk_settings = false;
    k.frames = 300;
    k.src_w_max = 200;
    k.out_w_max = 400;
  } else if (test == "wide") {
    k.frames = 12;
    k.p_wide = 0.7;
    tb_unit::set_handshake(k, 0.8, 0.8);
  } else if (test == "wide_rate") {
    k.frames = 10;
    k.p_wide = 1.0;
    k.throughput = true;
  } else if (test == "edges") {
    k.edges = true;
    tb_unit::set_handshake(k, 0.8, 0.8);
  } else if (test == "edges_rate") {
    k.edges = true;
    k.throughput = true;
  } else if (test == "restart") {
    k.p_restart = 0.5;
    tb_unit::set_handshake(k, 0.8, 0.8);
  } else if (test == "reset") {
    k.p_reset = 0.3;
    tb_unit::set_handshake(k, 0.8, 0.8);
  } else if (test == "copies") {
    k.swap_copies = true;
    tb_unit::set_handshake(k, 0.8, 0.8);
    k.src_w_max = 96;
  } else if (test == "copies_restart") {
    k.swap_copies = true;
    k.p_restart = 0.4;
    k.p_reset = 0.05;
    tb_unit::set_handshake(k, 0.8, 0.8);
  } else if (test == "overshoot") {
    k.overshoot = true;
    k.frames = 400;
    tb_unit::set_handshake(k, 0.8, 0.8);
  } else if (test == "accuracy" || test == "accuracy_any_filter") {
    k.accuracy = true;
    k.any_filter = test == "accuracy_any_filter";
    tb_unit::set_handshake(k, 0.9, 0.9);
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
  if (knobs.swap_copies && args.copies != 2) {
    std::printf("FAIL: test %s needs the COPIES=2 build\n", args.test.c_str());
    return 2;
  }
  std::printf("scale test %s, COPIES=%d, seed %llu\n", args.test.c_str(), args.copies, (unsigned long long)args.seed);
  return tb_unit::run_to_verdict("scale", args, [&] {
    return std::make_unique<Bench>(args.copies, args.seed, knobs, args.dump);
  });
}
