#ifndef EQ_MODEL_H
#define EQ_MODEL_H

#include <complex>
#include <cstdint>
#include <functional>
#include <vector>

namespace tic {

namespace eq {

using cplx = std::complex<double>;

constexpr int kLanes = 16;
constexpr int kMaxCh = 16;
constexpr int kMaxOrders = 5;
constexpr int kBlock = 512;
constexpr int kHalf = kBlock / 2;
// samples kept on each side of a capture for the basis filters and the engine ahead
constexpr int kMargin = 32;
constexpr int kSegment = kBlock + 2 * kMargin;
constexpr int kIdealHalf = 20;
constexpr int kSlotWords = 1024;
constexpr int kSlotSamples = kSlotWords * kLanes;

// coefficient format
constexpr double kCoefLsb = 1.0 / (1 << 20);
constexpr double kClamp[kMaxOrders] = {65536 * kCoefLsb, 32768 * kCoefLsb, 131071 * kCoefLsb,
                                       131071 * kCoefLsb, 131071 * kCoefLsb};

enum Fit {
  kFitBasis = 0,   // the basis responses fitted on the sums, S a = U
  kFitPole = 1,    // a one-pole mismatch model fitted on the sums, projected onto the basis over the band
  kFitShapes = 2,  // the exact shape targets at the basis poles, projected onto the basis over the band
  kFitBandLs = 3,  // the open-loop response per band, fitted by the basis over the bands that see it
  kFitWls = 4,     // the basis fitted to both lines of every pair, weighted by both bins (per-bin sums)
};

enum SumForm {
  kExact = 0,  // U_p summed per pair and order in the pass
  kBands = 1,  // per-band sums of r C and nu r C, U_p from phi_p and its slope at the centres
  kFlat = 2,   // per-band sums of r C alone, U_p from phi_p at the centres
  kBins = 3,   // per-bin epoch sums of r C
};

struct Basis {
  int num_ch = 8;
  int shapes = 3;
  int taps = 15;
  int orders = 5;
  int half = 7;
  // h[p][k + half], p = 1 .. orders - 1, applied as sum_k h[k] x[n + k]
  std::vector<std::vector<double>> h;
  // phi_p = 2^scale_p B_p, |phi_p| <= 1 over every bin
  int scale[kMaxOrders] = {};
  // phi[p][f] and d phi / d nu at bin f of 0 .. 511
  std::vector<std::vector<cplx>> phi;
  std::vector<std::vector<cplx>> slope;

  // ideal: the shapes and the differentiator as 41-tap least-squares fits of their targets
  bool ideal = false;

  Basis(int num_ch, int shapes, int taps, bool ideal);
  cplx response(int p, double f) const;
  // phi_p and its derivative per bin at a signed bin nu, which need not be whole
  void at(int p, double nu, cplx* value, cplx* derivative) const;
};

struct Settings {
  int est_log2 = 5;
  int est_cold_log2 = 4;
  int first_log2 = 4;
  int n_cold = 4;
  int ridge = 10;
  int floor_log2 = 16;
  int mask = 2;
  int k_cold[kMaxOrders] = {0, 0, 0, 0, 0};
  int k_track[kMaxOrders] = {1, 1, 1, 1, 1};
  bool enable[kMaxOrders] = {true, true, true, true, true};
  int leak = 0;  // 2^-leak per update, 0 is off
  int sums = kExact;
  int bands = 8;
  // timeline in word clocks after an epoch end
  int complete = 3072;
  int pause = 12288;
  int swap = 8192;
  // qualifier
  double pow_min = 64.0;
  double line_th = 0.85;
  int n_line = 4;
  int lobe = 3;
  // weights of the block sums by the used-block count against the power's count
  bool count_ratio = true;
  // nonzero: the shapes are solved as one combination that fits a pole at this frequency in fs
  double tie_pole = 0.0;
  int fit = kFitBasis;
  // pole model: reset value of the tracked pole in fs (negative: the case's own pole, not tracked)
  double pole_init = 1.1;
  bool pole_track = true;
  int pole_step = 0;
  // pole model: the pole derivative is projected as a fourth target
  bool pole_slope = false;
  // projection band, both signs of frequency, on every proj_stride-th bin
  double proj_lo = 0.02;
  double proj_hi = 0.40;
  int proj_stride = 2;
  // the active set's action on the images of the other modes is taken into the open-loop fit
  bool cross = false;
  int passes = 2;
  // overrange: captures within this many slots of an overranged capture are dropped too
  int ovr_guard = 0;
  // overrange: an epoch that dropped a block for overrange commits nothing
  bool ovr_hold = false;
  // band fit: bands with less than 2^-band_log2 of the largest band weight are left out
  int band_log2 = 6;
};

struct Coefs {
  double c[kMaxCh][kMaxOrders] = {};
};

struct Stats {
  uint64_t captured = 0;
  uint64_t paused = 0;
  uint64_t used = 0;
  uint64_t dropped = 0;
  uint64_t silent = 0;
  uint64_t overrange = 0;
  uint64_t epochs = 0;
  uint64_t updates = 0;
  uint64_t line_holds = 0;
  double cond = 0.0;        // largest condition number of S over modes and solves
  double cond_scaled = 0.0; // the same after scaling S to a unit diagonal
  double pivot = 1.0;       // smallest LDL pivot over its diagonal entry, ridge included
  double line_max = 0.0;    // largest share of the unmasked power in the N_LINE lines
  double line_min = 1.0;    // smallest share, epochs after the first
  uint64_t ovr_holds = 0;
  double pole = 0.0;        // tracked pole at the end of the run
};

// one capture: codes around it and the overrange flag of any of its 32 words
struct Capture {
  int16_t code[kSegment];
  bool ovr = false;
};

// front stage ahead of the equalizer: none, or an engine with fixed gain and skew
struct Engine {
  bool on = false;
  int data_w = 12;
  int diff_taps = 15;
  double gain[kMaxCh] = {};
  double skew[kMaxCh] = {};
};

class Loop {
 public:
  Loop(const Basis& basis, const Settings& s, int in_w, const Engine& engine);

  // the capture of slot i (capture start at i * 1,024 word clocks); slots in order
  void slot(uint64_t i, const Capture& cap);
  const Coefs& active() const { return active_; }
  // loop state before the rounding to the coefficient lsb
  const Coefs& state() const { return state_; }
  const Stats& stats() const { return stats_; }
  // number of sets committed
  uint64_t commits() const { return commits_; }
  // weights in force and the power of the last epoch that ended
  const std::vector<double>& weights() const { return r_; }
  const std::vector<double>& last_power() const { return last_power_; }
  const std::vector<bool>& masked() const { return masked_; }

  // noiseless fixed point from c: modes(c, a) gives a[f * kMaxCh + k], the output's mode k response
  // at signed bin f relative to mode 0; the expected band sums are formed from the last power
  Coefs fixed_point(Coefs c, const std::function<void(const Coefs&, std::vector<cplx>&)>& modes,
                    int iterations) const;

 private:
  struct Block {
    uint64_t capture = 0;
    uint64_t complete = 0;
    uint64_t set = 0;
    bool word_ok = true;
    bool weighted = false;
    std::vector<double> power;
    std::vector<cplx> u;  // [mode][order] or [mode][band][2]
  };

  void block_sums(const Capture& cap, Block& blk);
  void complete_until(uint64_t t);
  void epoch_end(uint64_t t);
  void form_weights();
  bool lines();
  void solve(Coefs& next, bool cold);
  void target(int i, double nu, cplx* value, cplx* derivative) const;
  int targets() const;

  const Basis& b_;
  Settings s_;
  int in_w_;
  Engine engine_;
  int modes_;
  int width_;  // entries of u per mode
  std::vector<double> taper_;
  std::vector<bool> masked_;
  std::vector<double> r_;
  std::vector<double> r_next_;
  bool have_r_ = false;
  uint64_t r_ready_ = 0;
  bool r_pending_ = false;
  uint64_t pause_end_ = 0;

  Coefs active_;
  Coefs state_;
  Coefs pending_;
  bool commit_pending_ = false;
  uint64_t commit_time_ = 0;
  uint64_t set_ = 0;
  uint64_t commits_ = 0;
  uint64_t updates_ = 0;

  // the shape combination of a tied solve, w[p] for p = 2 .. orders - 1
  double tie_[kMaxOrders] = {};
  double pole_ = 1.1;
  std::vector<bool> ovr_slots_;
  bool epoch_ovr_ = false;
  std::vector<Block> flight_;
  std::vector<double> power_;
  std::vector<double> last_power_;
  uint64_t power_blocks_ = 0;
  std::vector<cplx> sums_;
  uint64_t used_ = 0;
  uint64_t epoch_ = 0;
  Stats stats_;
};

// responses of the output channels to a tone at f > 0 of unit response at the input, by stage
void engine_stage(const Engine& e, int num_ch, double f, const cplx* in, cplx* out);
void eq_stage(const Basis& b, const Coefs& c, double f, const cplx* in, cplx* out);
// worst image of a tone of amplitude amp at f against its carrier, in dBFS
double image_dbfs(int num_ch, const cplx* resp, double amp);

}  // namespace eq

}  // namespace tic

#endif
