#ifndef TIC_MODEL_WHITEN_H
#define TIC_MODEL_WHITEN_H

#include <cstdint>
#include <vector>

namespace tic {

namespace whiten {

constexpr int kLanes = 16;
constexpr int kOrder = 16;
constexpr int kTaps = kOrder + 1;
constexpr int kMaxCh = 16;
// lags of R reached by the taps route at 23 differentiator taps
constexpr int kLagMax = kOrder + 22;

// normaliser forms
enum Norm {
  kNormGlobal = 0,    // mean image-mode sensitivity from R and w, skew from first differences of R
  kNormGlobalD = 1,   // the same, skew from the lag sums of d
  kNormMode = 2,      // per spatial mode with a sensitivity floor
  kNormGn = 3,        // per spatial mode, 2 x 2 Gauss-Newton on gain and skew
  kNormOld = 4,       // first release, channel power and adjacent correlation
};

// lag sums behind the Gauss-Newton response
enum LagSource {
  kLagExact = 0,  // sums of s with d and of d with d
  kLagTaps = 1,   // from R through the differentiator taps
  kLagDiff = 2,   // from R through first differences
};

struct Config {
  int num_ch = 8;
  int data_w = 12;
  int diff_taps = 15;
  int win_log2 = 12;
  int probe_lanes = 4;
  int load = 3;
  int ko = 4;
  int kg_cold = 2;
  int ks_cold = 2;
  int cold_windows = 64;
  int kg = 5;
  int ks = 5;
  int norm = kNormGlobal;
  int floor_log2 = 4;
  // windows between the window a w is fitted from and the window it is first used in
  int w_lag = 2;
  bool fit = true;
  // gain and skew also update from windows made with the reset w
  bool reset_update = false;
  int lag_source = kLagExact;
  // response terms from the gain error carried into d
  bool d_term = true;
  // R_avg += (R - R_avg) >> r_avg before the fit, 0 fits each window's R
  int r_avg = 0;
};

struct Mismatch {
  double offset[kMaxCh] = {};  // lsb
  double gain[kMaxCh] = {};    // fraction
  double skew[kMaxCh] = {};    // sample periods, positive is late
};

struct Coef {
  double offset[kMaxCh] = {};
  double gain[kMaxCh] = {};
  double skew[kMaxCh] = {};
};

struct Extremes {
  double v = 0.0;   // largest |v| in s units with w scaled to w[0] = 1
  double v_int = 0.0;  // largest |v| with the taps as W_W-bit integers
  double gy = 0.0;  // largest |s v| and |d v| per probe sample, integer taps
  double gd = 0.0;
  double r = 0.0;   // largest |s s|
  double d = 0.0;   // largest |d| in s units
};

class Loop {
 public:
  explicit Loop(const Config& cfg);

  // one window of raw codes starting at sample start, the whole run in codes
  void run_window(const std::vector<int16_t>& codes, uint64_t start);

  const Coef& active() const { return coef_[0]; }
  void set_coef(const Coef& coef) { coef_[0] = coef_[1] = coef; }
  uint64_t fit_failures() const { return fit_failures_; }
  uint64_t held_modes() const { return held_; }
  const Extremes& extremes() const { return extremes_; }
  const double* w() const { return w_act_; }
  uint64_t windows() const { return windows_; }
  // normalised gain and skew estimates of the last update, before the step
  const double* gain_estimate() const { return gain_est_; }
  const double* skew_estimate() const { return skew_est_; }

 private:
  void update(const double* s1, const double* s2, const double* x, const double* gy,
              const double* gd, const double* pcnt, const double* r, const double* rsd,
              const double* rdd, const double* w, bool track);
  bool fit(const double* r, double* w) const;
  void solve_modes(const double* r, const double* rsd, const double* rdd, const double* w,
                   double* e, double* a);
  double mode_sens(const double* lag, const double* w, int k) const;

  Config cfg_;
  int lanes_;
  double h_[12] = {};
  int half_ = 0;
  double scale_ = 1.0;  // s units per lsb
  // coefficients of the current window and of the next one
  Coef coef_[2];
  double w_act_[kTaps] = {};
  bool fitted_ = false;
  std::vector<std::vector<double>> w_queue_;
  uint64_t windows_ = 0;
  uint64_t updates_ = 0;
  Extremes extremes_;
  double gain_est_[kMaxCh] = {};
  double skew_est_[kMaxCh] = {};
  std::vector<double> z_, d_, s_, ds_;
  double r_avg_[kTaps] = {};
  bool r_avg_valid_ = false;
  uint64_t fit_failures_ = 0;
  uint64_t held_ = 0;
};

// differentiator gain H(w) / w at f cycles per sample, taps of the table
double diff_response(int diff_taps, double f);

// worst image in dBFS of a tone of amplitude amp (fraction of full scale) at f,
// and of the offset spurs, from the residual mismatch
double image_dbfs(const Mismatch& truth, const Coef& coef, int num_ch, int diff_taps, double f,
                  double amp);
double offset_dbfs(const Mismatch& truth, const Coef& coef, int num_ch, int data_w);

}  // namespace whiten

}  // namespace tic

#endif
