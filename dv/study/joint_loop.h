#ifndef TIC_JOINT_LOOP_H
#define TIC_JOINT_LOOP_H

#include <complex>
#include <cstdint>
#include <vector>

#include "tic_model_spectral.h"

namespace tic {

namespace joint {

using cplx = std::complex<double>;
namespace sp = spectral;

constexpr int kMaxModes = sp::kMaxCh - 1;
// real unknowns, 2 (NUM_CH - 1)
constexpr int kMaxUnknowns = 2 * kMaxModes;
// complex unknowns a_k and beta_k of modes 1 .. NUM_CH - 1
constexpr int kMaxComplex = 2 * kMaxModes;
constexpr int kMaxLines = 8;

enum Solver {
  kPerMode = 0,
  kExact = 1,
  kLines = 2,
};

struct Config : sp::Config {
  int solver = kPerMode;
  int n_line = 4;
  // main-lobe bins either side of a line's peak bin
  int lobe = 4;
  // a sum or difference within this many bins of a multiple of NB / NUM_CH relates two lines
  int d_bins = 8;
  // a relation counts when both lines are within 2^-level_log2 of the strongest, in power
  int level_log2 = 10;
  int ridge_log2 = 8;
  // zero weight where P is above 2^16 - 1 times the floor, as the 16-bit weight of the block
  bool r_zero = true;
  // no update at an epoch whose strongest line, a peak 2^line_gate_log2 above P three bins
  // either side, is not in the frozen line set; 0 for none
  int line_gate_log2 = 0;
  // leakage shift of gain and skew at every run that ends an epoch, 0 for none
  int kl = 0;
  bool leak_skip = true;
  // keep every solve for the trace
  bool trace = false;
};

struct Line {
  int bin = 0;
  double power = 0.0;
};

struct Relation {
  int u = 0;      // line bins, positive frequency
  int v = 0;
  int sign = 1;   // +1 difference u - v, -1 sum u + v
  int c = 0;      // multiple of NB / NUM_CH nearest to u - sign v
  int offset = 0; // u - sign v - c NB / NUM_CH
};

struct SolveTrace {
  uint64_t epoch = 0;
  int relations = 0;
  uint32_t coupled = 0;
  uint32_t held = 0;
  double min_pivot = 0.0;  // smallest pivot of the unregularised matrix over its diagonal entry
  double ge[sp::kMaxCh] = {};
  double te[sp::kMaxCh] = {};
  cplx a[sp::kMaxCh] = {};
  cplx beta[sp::kMaxCh] = {};
};

struct Stats {
  uint64_t solves = 0;
  uint64_t coupled_solves = 0;
  uint64_t relations_max = 0;
  uint64_t negative_pivots = 0;
  uint64_t gated = 0;
  double min_pivot = 1.0;
  // largest difference between the joint result and the per-mode result when no relation holds
  double per_mode_diff = 0.0;
  uint64_t per_mode_checks = 0;
};

class JointLoop {
 public:
  explicit JointLoop(const Config& cfg);

  void run_window(const std::vector<int16_t>& codes);

  const sp::Coef& active() const { return set_cur_; }
  uint64_t window_samples() const { return window_words_ * sp::kLanes; }
  const sp::Counts& counts() const { return counts_; }
  const Stats& stats() const { return stats_; }
  const std::vector<SolveTrace>& traces() const { return traces_; }
  const std::vector<Line>& lines() const { return lines_; }
  const std::vector<Relation>& relations() const { return relations_; }

 private:
  struct Block {
    uint64_t capture = 0;
    uint64_t complete = 0;
    bool weighted = false;
    cplx u[sp::kMaxCh / 2 + 1];
    cplx v[sp::kMaxCh / 2 + 1];
    double s[sp::kMaxCh / 2 + 1][3];
    // exact normal matrix and right-hand side over the complex unknowns
    std::vector<cplx> h;
    std::vector<cplx> rhs;
    // lobe products of the epoch's relations, one per ordered bin pair
    std::vector<cplx> pairs;
    sp::BeatSums beat;
  };
  struct PowerAdd {
    uint64_t pass_start = 0;
    uint64_t pass_end = 0;
    std::vector<double> power;
  };
  struct BinPair {
    int f = 0;
    int g = 0;
    int c = 0;
  };

  void verdict(uint64_t time);
  void solve(sp::Coef& next, int kg, int ks, bool& related);
  void correct(const std::vector<int16_t>& codes);
  void capture(uint64_t time, uint64_t first_sample);
  const sp::Coef& set_of(int64_t i) const;
  void find_lines(const std::vector<double>& power, std::vector<Line>& lines,
                  std::vector<Relation>& relations, std::vector<BinPair>& pairs) const;
  int index(int k, int part) const { return 2 * (k - 1) + part; }

  Config cfg_;
  int nc_ = 8;
  int nx_ = 0;  // complex unknowns
  int half_ = 0;
  double h_[12] = {};
  double scale_ = 1.0;
  uint64_t window_words_ = 0;
  uint64_t verdict_delay_ = 0;
  uint64_t windows_ = 0;
  uint64_t off_updates_ = 0;
  bool off_skipped_ = false;

  sp::Coef set_prev_;
  sp::Coef set_cur_;
  sp::Coef set_next_;
  bool next_moves_ = false;

  std::vector<int16_t> s_;
  double s1_[sp::kMaxCh] = {};

  std::vector<double> taper_;
  std::vector<bool> masked_;
  std::vector<double> r_;
  std::vector<double> r_next_;
  // line context frozen with the weights, double buffered
  std::vector<Line> lines_;
  std::vector<Relation> relations_;
  std::vector<BinPair> pairs_;
  std::vector<Line> lines_next_;
  std::vector<Relation> relations_next_;
  std::vector<BinPair> pairs_next_;
  sp::BeatLine beat_line_;
  sp::BeatLine beat_line_next_;
  bool have_r_ = false;
  bool have_r_next_ = false;
  uint64_t r_time_ = 0;
  uint64_t pause_start_ = 0;
  uint64_t pause_end_ = 0;
  uint64_t pass_len_ = 0;
  uint64_t form_len_ = 0;
  std::vector<PowerAdd> power_adds_;
  uint64_t valid_from_ = 0;
  sp::CaptureClock clock_;
  std::vector<Block> flight_;

  std::vector<double> power_;
  cplx u_[sp::kMaxCh / 2 + 1];
  cplx v_[sp::kMaxCh / 2 + 1];
  double sums_[sp::kMaxCh / 2 + 1][3] = {};
  std::vector<cplx> h_sum_;
  std::vector<cplx> rhs_sum_;
  std::vector<cplx> pair_sum_;
  sp::BeatSums beat_;
  uint64_t epoch_blocks_ = 0;
  uint64_t epoch_ = 0;

  sp::Counts counts_;
  Stats stats_;
  std::vector<SolveTrace> traces_;
};

// LDL^T of a symmetric matrix in place, n x n row-major, pivots returned; false on a pivot <= 0
bool ldlt(std::vector<double>& a, int n, std::vector<double>& pivot);
void ldlt_solve(const std::vector<double>& a, const std::vector<double>& pivot, int n,
                std::vector<double>& x);

// worst output line of several tones, lines that fall on one frequency summed and those on
// the tones left out
struct Tone {
  double freq = 0.0;
  double amp = 0.0;
  double phase = 0.0;
};
double tones_spur_dbfs(const sp::Mismatch& truth, const sp::Coef& coef, int num_ch, int diff_taps,
                       const std::vector<Tone>& tones);

}  // namespace joint

}  // namespace tic

#endif
