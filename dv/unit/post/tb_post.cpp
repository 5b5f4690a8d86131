// Post-processing unit testbench

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_post_top.h"
#include "post_model.h"
#include "../../tb/coverage/tb_coverage.h"
#include "verilated.h"

namespace {

struct Beat {
  uint32_t pix[2][3];
  bool sol = false, eol = false, eof = false;
};

struct PortBeat {
  uint32_t pix[2][3];
  bool sol = false, eol = false, eof = false;
};

// What a test varies
struct Knobs {
  int csc = 0;     // 0 off, 1 on, -1 random
  bool big_matrix = false;  // coefficients and offsets that saturate both ways
  int gamma = 0;   // 0 off, 1 on, -1 random
  bool rewrite = false;     // new tables between frames
  bool traffic_writes = false;  // tables written again, unchanged, while pixels flow
  int dither = -1;
  int hact_min = 2, hact_max = 40;
  int vact_min = 1, vact_max = 9;
  double p_valid = 1.0, p_ready = 1.0;
  bool restart = false;
  bool reset = false;  // core resets in the middle of frames
  bool full_rate = false;
  int frames = 160;
};

class Bench {
 public:
  Bench(uint64_t seed, const Knobs &knobs) : rng_(seed), knobs_(knobs), top_(new Vtb_post_top) {}
  bool run();

 private:
  int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  uint32_t rand_bits(int n) { return uint32_t(rng_()) & ((1u << n) - 1); }
  int rand_signed(int bits) { return rand_int(-(1 << (bits - 1)), (1 << (bits - 1)) - 1); }

  uint32_t random_component();
  post_model::Config make_config();
  void random_tables();
  void apply_config(const post_model::Config &cfg);
  void cycle();
  void write_tables(bool during_traffic);
  bool fail(const char *what);

  std::mt19937_64 rng_;
  Knobs knobs_;
  std::unique_ptr<Vtb_post_top> top_;
  uint64_t cycle_ = 0;
  bool failed_ = false;
  post_model::Tables tables_;
  post_model::Stats stats_;

  // Stimulus
  std::vector<Beat> source_;
  size_t source_at_ = 0;
  bool offering_ = false;
  bool frame_start_ = false;
  bool ready_ = false;
  bool gamma_we_ = false;
  uint32_t gamma_addr_ = 0;
  uint64_t last_write_cycle_ = 0;

  // Checking
  std::vector<PortBeat> expected_;
  size_t expected_at_ = 0;
  bool checking_ = false;
  uint64_t first_beat_cycle_ = 0;
  uint64_t last_progress_ = 0;
};

bool Bench::fail(const char *what) {
  if (!failed_) std::printf("FAIL: cycle %llu: %s\n", (unsigned long long)cycle_, what);
  failed_ = true;
  return false;
}

uint32_t Bench::random_component() {
  switch (rand_int(0, 7)) {
    case 0: return 0;
    case 1: return 4095;
    case 2: return 4095 - rand_bits(6);
    default: return rand_bits(12);
  }
}

post_model::Config Bench::make_config() {
  post_model::Config cfg;
  cfg.csc_en = knobs_.csc >= 0 ? knobs_.csc != 0 : chance(0.5);
  cfg.gamma_en = knobs_.gamma >= 0 ? knobs_.gamma != 0 : chance(0.5);
  cfg.dither = knobs_.dither >= 0 ? knobs_.dither : rand_int(0, 3);
  for (int i = 0; i < 3; i++) {
    for (int j = 0; j < 3; j++) {
      if (knobs_.big_matrix) {
        cfg.coef[i][j] = chance(0.3) ? (chance(0.5) ? -32768 : 32767) : rand_signed(16);
      } else {
        cfg.coef[i][j] = i == j ? 4096 + rand_int(-600, 600) : rand_int(-1200, 1200);
      }
    }
    if (knobs_.big_matrix) {
      cfg.in_off[i] = chance(0.3) ? (chance(0.5) ? -4096 : 4095) : rand_signed(13);
      cfg.out_off[i] = chance(0.3) ? (chance(0.5) ? -4096 : 4095) : rand_signed(13);
    } else {
      cfg.in_off[i] = rand_int(-300, 300);
      cfg.out_off[i] = rand_int(-300, 300);
    }
  }
  return cfg;
}

void Bench::random_tables() {
  int shape = rand_int(0, 2);
  for (int c = 0; c < 3; c++) {
    for (int i = 0; i < 1024; i++) {
      if (shape == 0) {
        tables_.entry[c][i] = rand_bits(12);
      } else if (shape == 1) {
        tables_.entry[c][i] = std::min<uint32_t>(4095, uint32_t(i * 4 + c * 7 + rand_bits(3)));
      } else {
        tables_.entry[c][i] = 4095 - uint32_t(i * 4) + rand_bits(2) - (c == 1 ? 1 : 0);
        tables_.entry[c][i] &= 0xfff;
      }
    }
  }
}

void Bench::apply_config(const post_model::Config &cfg) {
  top_->i_csc_en = cfg.csc_en;
  top_->i_gamma_en = cfg.gamma_en;
  top_->i_dither = cfg.dither;
  for (int i = 0; i < 3; i++) {
    top_->i_in_off[i] = uint32_t(cfg.in_off[i]) & 0x1fff;
    top_->i_out_off[i] = uint32_t(cfg.out_off[i]) & 0x1fff;
    for (int j = 0; j < 3; j++) top_->i_coef[i][j] = uint32_t(cfg.coef[i][j]) & 0xffff;
  }
}

// One core clock: drive, sample the handshakes, then the edge
void Bench::cycle() {
  top_->i_clk = 0;
  top_->i_junk = uint32_t(rng_());
  top_->i_frame_start = frame_start_;
  top_->i_gamma_we = gamma_we_;
  top_->i_gamma_addr = gamma_addr_;
  for (int c = 0; c < 3; c++) top_->i_gamma_data[c] = gamma_we_ ? tables_.entry[c][gamma_addr_] : rand_bits(12);

  bool have = source_at_ < source_.size();
  if (!have) offering_ = false;
  else if (!offering_) offering_ = chance(knobs_.p_valid);
  Beat b;
  if (have) {
    b = source_[source_at_];
  } else {
    for (auto &p : b.pix)
      for (auto &c : p) c = rand_bits(12);
  }
  top_->i_valid = offering_;
  for (int p = 0; p < 2; p++)
    for (int c = 0; c < 3; c++) top_->i_pix[p][c] = b.pix[p][c];
  top_->i_sol = b.sol;
  top_->i_eol = b.eol;
  top_->i_eof = b.eof;
  ready_ = chance(knobs_.p_ready);
  top_->i_ready = ready_;
  top_->eval();

  bool taken = top_->i_valid && top_->o_ready;
  if (!top_->i_rst_n && (top_->o_ready || top_->o_valid)) fail("ready or valid during reset");
  if (taken && frame_start_) fail("beat taken in a frame start cycle");
  if (top_->o_valid && frame_start_) fail("output valid in a frame start cycle");
  bool out = top_->o_valid && ready_;
  if (out && checking_) {
    if (expected_at_ >= expected_.size()) {
      fail("beat after the end of the frame");
    } else {
      const PortBeat &e = expected_[expected_at_];
      bool same = bool(top_->o_sol) == e.sol && bool(top_->o_eol) == e.eol && bool(top_->o_eof) == e.eof;
      for (int p = 0; p < 2; p++)
        for (int c = 0; c < 3; c++) same = same && top_->o_pix[p][c] == e.pix[p][c];
      if (!same) {
        char text[512];
        std::snprintf(text, sizeof text,
                      "beat %zu: got {%03x %03x %03x | %03x %03x %03x} flags %d%d%d, expected "
                      "{%03x %03x %03x | %03x %03x %03x} flags %d%d%d",
                      expected_at_, top_->o_pix[0][0], top_->o_pix[0][1], top_->o_pix[0][2], top_->o_pix[1][0],
                      top_->o_pix[1][1], top_->o_pix[1][2], top_->o_sol, top_->o_eol, top_->o_eof, e.pix[0][0],
                      e.pix[0][1], e.pix[0][2], e.pix[1][0], e.pix[1][1], e.pix[1][2], e.sol, e.eol, e.eof);
        fail(text);
      }
      if (expected_at_ == 0) first_beat_cycle_ = cycle_;
      if (knobs_.full_rate && cycle_ - first_beat_cycle_ != expected_at_) fail("output below one beat per cycle");
      expected_at_++;
      last_progress_ = cycle_;
    }
  }

  top_->i_clk = 1;
  top_->eval();
  cycle_++;
  if (taken) {
    source_at_++;
    offering_ = false;
  }
}

// Copy the model's tables into the active tables, one entry per cycle
void Bench::write_tables(bool during_traffic) {
  for (uint32_t i = 0; i < 1024 && !failed_; i++) {
    gamma_we_ = true;
    gamma_addr_ = i;
    last_write_cycle_ = cycle_;
    cycle();
    gamma_we_ = false;
    if (during_traffic && chance(0.3)) cycle();
  }
}

bool Bench::run() {
  top_->i_rst_n = 0;
  apply_config(post_model::Config());
  for (int i = 0; i < 8; i++) cycle();
  top_->i_rst_n = 1;
  for (int i = 0; i < 4; i++) cycle();

  random_tables();
  write_tables(false);

  int restarts = 0, rewrites = 0, traffic_writes = 0, resets = 0;
  bool after_reset = false;
  bool tables_lost = false;
  for (int n = 0; n < knobs_.frames && !failed_; n++) {
    post_model::Config cfg = make_config();
    int hact = 2 * rand_int(knobs_.hact_min / 2, knobs_.hact_max / 2);
    int vact = rand_int(knobs_.vact_min, knobs_.vact_max);

    // New tables between frames, as a commit copies them, or a frame start in
    // the first cycle after a reset
    checking_ = false;
    if (tables_lost || ((knobs_.rewrite || after_reset) && chance(0.5))) {
      random_tables();
      write_tables(false);
      rewrites++;
      after_reset = false;
      tables_lost = false;
    }
    apply_config(cfg);
    int lead = after_reset ? 0 : rand_int(1, 6);
    after_reset = false;
    for (int i = 0; i < lead; i++) cycle();

    frame_start_ = true;
    cycle();
    frame_start_ = false;

    source_.clear();
    expected_.clear();
    for (int y = 0; y < vact; y++) {
      for (int pair = 0; pair < hact / 2; pair++) {
        Beat b;
        PortBeat e;
        for (int p = 0; p < 2; p++) {
          for (int c = 0; c < 3; c++) b.pix[p][c] = random_component();
          post_model::process(cfg, tables_, b.pix[p], 2 * pair + p, y, e.pix[p], stats_);
        }
        b.sol = e.sol = pair == 0;
        b.eol = e.eol = pair == hact / 2 - 1;
        b.eof = e.eof = b.eol && y == vact - 1;
        source_.push_back(b);
        expected_.push_back(e);
      }
    }
    source_at_ = 0;
    offering_ = false;
    expected_at_ = 0;
    checking_ = true;
    last_progress_ = cycle_;

    size_t stop_at = expected_.size();
    if ((knobs_.restart || knobs_.reset) && chance(0.6)) stop_at = size_t(rand_int(0, int(expected_.size())));
    bool writing = knobs_.traffic_writes && chance(0.7);
    while (!failed_ && expected_at_ < stop_at) {
      if (writing && expected_at_ > 0) {
        write_tables(true);
        writing = false;
        traffic_writes++;
        continue;
      }
      cycle();
      if (cycle_ - last_progress_ > 2000) fail("no output progress");
    }
    if (failed_) break;
    if (stop_at < expected_.size() && knobs_.reset) {
      // Reset in the middle of traffic
      // Table writes still on their way to the RAMs are lost in a reset, as
      // the active banks are, so software copies the tables again.
      checking_ = false;
      tables_lost = cycle_ - last_write_cycle_ < 16;
      top_->i_rst_n = 0;
      int length = rand_int(1, 4);
      for (int i = 0; i < length; i++) cycle();
      top_->i_rst_n = 1;
      source_.clear();
      after_reset = true;
      resets++;
      std::printf("frame %d: %dx%d reset for %d cycles after %zu of %zu beats\n", n, hact, vact, length,
                  expected_at_, expected_.size());
    } else if (stop_at < expected_.size()) {
      restarts++;
      std::printf("frame %d: %dx%d cut after %zu of %zu beats\n", n, hact, vact, expected_at_, expected_.size());
    } else {
      int gap = rand_int(0, 20);
      for (int i = 0; i < gap && !failed_; i++) cycle();
      if (n % 10 == 0)
        std::printf("frame %d: %dx%d matrix %d gamma %d dither %d, %zu beats match\n", n, hact, vact, cfg.csc_en,
                    cfg.gamma_en, cfg.dither, expected_.size());
    }
  }
  if (failed_) return false;

  // Require the cases the test is about
  const post_model::Stats &st = stats_;
  unsigned positions = 0;
  for (auto &row : st.position)
    for (auto count : row) positions += count != 0;
  std::printf("pixels %llu, clamped low %llu, high %llu, dither saturated %llu, screen positions mod 4: %u of 16, "
              "table rewrites %d, rewrites under traffic %d, cut frames %d\n",
              (unsigned long long)st.pixels, (unsigned long long)st.clamped_low,
              (unsigned long long)st.clamped_high, (unsigned long long)st.dither_saturated, positions, rewrites,
              traffic_writes, restarts);
  if (positions != 16) fail("some screen positions modulo 4 were never seen");
  if (knobs_.big_matrix && (st.clamped_low == 0 || st.clamped_high == 0)) fail("the matrix did not saturate both ways");
  if (knobs_.dither > 0 && st.dither_saturated == 0) fail("the dither never saturated");
  if (knobs_.rewrite && rewrites == 0) fail("no table was rewritten");
  if (knobs_.traffic_writes && traffic_writes == 0) fail("no table was written under traffic");
  if (knobs_.restart && restarts == 0) fail("no frame was cut");
  if (knobs_.reset && resets == 0) fail("no reset in the middle of a frame");
  return !failed_;
}

bool make_knobs(const std::string &test, Knobs &k) {
  if (test == "matrix_saturate") {
    k.csc = 1;
    k.big_matrix = true;
    k.dither = 0;
  } else if (test == "matrix") {
    k.csc = 1;
  } else if (test == "gamma_rewrite") {
    k.gamma = 1;
    k.csc = -1;
    k.rewrite = true;
  } else if (test == "gamma_traffic") {
    k.gamma = 1;
    k.traffic_writes = true;
    k.p_valid = 0.8;
    k.p_ready = 0.8;
    k.frames = 80;
  } else if (test == "dither_none") {
    k.dither = 0;
  } else if (test == "dither_6") {
    k.dither = 1;
  } else if (test == "dither_8") {
    k.dither = 2;
  } else if (test == "dither_10") {
    k.dither = 3;
  } else if (test == "random") {
    k.csc = -1;
    k.gamma = -1;
    k.rewrite = true;
    k.frames = 240;
  } else if (test == "backpressure") {
    k.csc = -1;
    k.gamma = -1;
    k.p_valid = 0.6;
    k.p_ready = 0.5;
    k.frames = 240;
  } else if (test == "restart") {
    k.csc = -1;
    k.gamma = -1;
    k.restart = true;
    k.p_valid = 0.8;
    k.p_ready = 0.7;
    k.frames = 240;
  } else if (test == "reset") {
    k.csc = -1;
    k.gamma = 1;
    k.reset = true;
    k.p_valid = 0.8;
    k.p_ready = 0.7;
    k.frames = 120;
  } else if (test == "full_rate") {
    k.csc = 1;
    k.gamma = 1;
    k.full_rate = true;
    k.hact_min = 3840;
    k.hact_max = 3840;
    k.vact_min = 4;
    k.vact_max = 4;
    k.frames = 3;
  } else {
    return false;
  }
  return true;
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::string test;
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+test=", 6)) test = argv[i] + 6;
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 0);
  }
  Knobs knobs;
  if (!make_knobs(test, knobs)) {
    std::printf("FAIL: unknown test '%s'\n", test.c_str());
    return 2;
  }
  std::printf("post test %s, seed %llu\n", test.c_str(), (unsigned long long)seed);
  Bench bench(seed, knobs);
  bool ok = bench.run();
  tb_coverage::save(Verilated::threadContextp());
  std::printf("%s: post %s seed %llu\n", ok ? "PASS" : "FAIL", test.c_str(), (unsigned long long)seed);
  return ok ? 0 : 1;
}
