// C++ unit testbench parts

#ifndef TB_UNIT_H
#define TB_UNIT_H

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>

#include "../../tb/coverage/tb_coverage.h"
#include "verilated.h"

namespace tb_unit {

// Plusargs of a run
struct Args {
  std::string test, dump;
  uint64_t seed = 1;
  int copies = 1;
  bool verbose = false;
};

inline Args parse_args(int argc, char **argv) {
  Args args;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+test=", 6)) args.test = argv[i] + 6;
    if (!std::strncmp(argv[i], "+seed=", 6)) args.seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (!std::strncmp(argv[i], "+copies=", 8)) args.copies = std::atoi(argv[i] + 8);
    if (!std::strncmp(argv[i], "+dump=", 6)) args.dump = argv[i] + 6;
    if (!std::strcmp(argv[i], "+verbose")) args.verbose = true;
  }
  return args;
}

// Knobs of the named test, with a failure line for an unknown one
template <typename Knobs>
bool test_knobs(const Args &args, bool (*make_knobs)(const std::string &, Knobs &), Knobs &knobs) {
  if (!make_knobs(args.test, knobs)) {
    std::printf("FAIL: unknown test '%s'\n", args.test.c_str());
    return false;
  }
  knobs.verbose = args.verbose;
  return true;
}

// Chances of an offered input beat and of a ready output in a cycle
template <typename Knobs>
void set_handshake(Knobs &knobs, double valid, double ready) {
  knobs.p_valid = valid;
  knobs.p_ready = ready;
}

// Run a bench to its verdict line. Coverage is saved before the bench ends
// its model.
template <typename MakeBench>
int run_to_verdict(const char *unit, const Args &args, MakeBench make_bench) {
  bool ok;
  {
    auto bench = make_bench();
    ok = bench->run();
    tb_coverage::save(Verilated::threadContextp());
  }
  std::printf("%s: %s %s seed %llu\n", ok ? "PASS" : "FAIL", unit, args.test.c_str(), (unsigned long long)args.seed);
  return ok ? 0 : 1;
}

// Random draws, the verdict, the dump file and the output stream of a bench
// around a Verilated top with a two-pixel output beat (Beat: pix[2][4], pv,
// premult, sol, eol, eof)
template <typename Top, typename Beat>
class UnitBench {
 public:
  UnitBench(uint64_t seed, const std::string &dump) : rng_(seed), top_(new Top), dump_path_(dump) {}
  virtual ~UnitBench() {
    if (dump_) std::fclose(dump_);
    top_->final();
  }

 protected:
  static constexpr int kOutPixels = 2;

  virtual void cycle() = 0;
  virtual void reset(int length) = 0;

  int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  int64_t rand64(int64_t lo, int64_t hi) { return std::uniform_int_distribution<int64_t>(lo, hi)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  uint32_t rand_bits(int n) { return uint32_t(rng_()) & ((1u << n) - 1); }

  bool fail(const std::string &what) {
    if (!failed_) std::printf("FAIL: cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    failed_ = true;
    return false;
  }

  // Open the dump when one was asked for
  bool open_dump() {
    if (dump_path_.empty()) return true;
    dump_ = std::fopen(dump_path_.c_str(), "w");
    return dump_ ? true : fail("cannot open " + dump_path_);
  }

  // Reset from random state, with assertions checked from the end of the
  // first reset: the RAM wrappers' address checks see random state at the
  // first edges
  void first_reset(int idle_cycles) {
    Verilated::assertOn(false);
    reset(8);
    Verilated::assertOn(true);
    for (int i = 0; i < idle_cycles; i++) cycle();
  }

  // Hold the core reset for a number of cycles
  void hold_reset(int length) {
    top_->i_rst_n = 0;
    top_->i_start = 0;
    hold_check_ = false;
    for (int i = 0; i < length; i++) cycle();
    top_->i_rst_n = 1;
  }

  // The clock edge of a cycle, after its inputs and checks
  void clock_edge() {
    top_->i_clk = 1;
    top_->eval();
    cycle_++;
    reset_edges_ = top_->i_rst_n ? 0 : reset_edges_ + 1;
  }

  Beat output_beat() const {
    Beat got;
    for (int p = 0; p < kOutPixels; p++) {
      for (int n = 0; n < 4; n++) got.pix[p][n] = top_->o_pix[p][n];
    }
    got.pv = top_->o_pv;
    got.premult = top_->o_premult;
    got.sol = top_->o_sol;
    got.eol = top_->o_eol;
    got.eof = top_->o_eof;
    return got;
  }

  // The flags of a seen beat and its pixels where the expected beat is valid
  static bool matches(const Beat &got, const Beat &expected) {
    bool same = got.pv == expected.pv && got.premult == expected.premult && got.sol == expected.sol &&
                got.eol == expected.eol && got.eof == expected.eof;
    for (int p = 0; p < kOutPixels; p++) {
      if (!((expected.pv >> p) & 1)) continue;
      for (int n = 0; n < 4; n++) same = same && got.pix[p][n] == expected.pix[p][n];
    }
    return same;
  }

  // A beat not taken holds, unless a start or reset came in between. With
  // never_premult the premultiplied flag must stay clear instead of holding.
  void check_output(const Beat &got, bool start, bool never_premult) {
    const bool valid = top_->o_valid;
    if (hold_check_ && top_->i_rst_n && !start) {
      bool same = valid && got.pv == held_.pv && got.sol == held_.sol && got.eol == held_.eol &&
                  got.eof == held_.eof && (never_premult ? !got.premult : got.premult == held_.premult);
      for (int p = 0; p < kOutPixels; p++) {
        for (int n = 0; n < 4; n++) same = same && got.pix[p][n] == held_.pix[p][n];
      }
      if (!same) fail("output beat changed or dropped before it was taken");
    }
    hold_check_ = top_->i_rst_n && !start && valid && !top_->i_ready;
    held_ = got;
    if (!top_->i_rst_n && valid && reset_edges_ > 0) fail("output valid during reset");
  }

  std::mt19937_64 rng_;
  std::unique_ptr<Top> top_;
  std::string dump_path_;
  FILE *dump_ = nullptr;
  uint64_t cycle_ = 0;
  bool failed_ = false;
  int reset_edges_ = 0;
  bool hold_check_ = false;
  Beat held_;
};

}  // namespace tb_unit

#endif
