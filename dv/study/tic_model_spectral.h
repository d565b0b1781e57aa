#ifndef TIC_MODEL_SPECTRAL_H
#define TIC_MODEL_SPECTRAL_H

#include <complex>
#include <cstdint>
#include <vector>

namespace tic {

namespace spectral {

constexpr int kLanes = 16;
constexpr int kMaxCh = 16;
constexpr int kBlock = 512;
constexpr int kHalf = kBlock / 2;

enum Window {
  kBlackman = 0,
  kBlackmanHarris = 1,
};

struct Config {
  int num_ch = 8;
  int data_w = 12;
  int diff_taps = 15;
  int win_log2 = 12;

  // spectral path
  int window = kBlackman;
  int mask = 2;
  int floor_log2 = 16;
  double hold_th = 1.0 / 64;
  // also mask, per mode, the bins whose image falls on their own mirror
  bool mirror_mask = false;
  // hold a mode whose mirror bins carry a coherent line
  bool mirror_hold = true;
  // observe the image that a tone near an odd multiple of fs / (2 NUM_CH) puts within
  // beat_bins of itself from the beat of the tone's peak bin across blocks
  bool beat = false;
  double beat_bins = 2.0;

  // timeline in word slots; a block completes 2 slot + 64 after its capture, its pass starts
  // one slot after the capture, and 0 for pass or form takes the lengths of the estimator
  int slot = 1024;
  int slot_phase = 512;
  // each capture starts 8 r word slots after slot_phase, r a pseudo-random number of jitter_log2
  // bits, so that lines whose products keep their phase at a fixed block spacing turn from block
  // to block; a capture that would cross a qualifier block starts at the last sub-block that
  // keeps it inside
  int jitter_log2 = 0;
  int pass = 0;
  int form = 0;
  int first_log2 = 4;

  // epochs and steps
  int est_log2 = 4;
  int est_cold_log2 = 4;
  int cold_epochs = 6;
  int kg_cold = 0;
  int ks_cold = 0;
  int kg = 1;
  int ks = 1;
  int ko = 8;
  // the offset step ramps from 1 to 2^-ko, one halving per doubling of the update count,
  // and the window after the first update is skipped
  bool ko_ramp = true;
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

struct Counts {
  uint64_t captured = 0;
  uint64_t paused = 0;
  uint64_t used = 0;
  uint64_t dropped = 0;
  uint64_t epochs = 0;
  uint64_t updates = 0;
  uint64_t held = 0;
};

// capture starts, one per period of cfg.slot word slots; the offset comes from a 16-bit
// Galois LFSR (taps 0xB400) stepped eight times per period, paused or not
class CaptureClock {
 public:
  explicit CaptureClock(const Config& cfg);
  uint64_t next() const { return period_start_ + offset_; }
  void advance();

 private:
  void draw();

  uint64_t slot_ = 1024;
  uint64_t period_start_ = 0;
  uint64_t qual_words_ = 128;
  uint32_t mask_ = 0;
  uint32_t lfsr_ = 1;
  uint64_t offset_ = 0;
};

// a tone whose image through mode `mode` of its negative component lies `offset` bins from it
struct BeatLine {
  int bin = -1;
  double freq = 0.0;  // bins
  int mode = 0;
  double offset = 0.0;
};

// Y^2, |Y|^2 and their product at the beat line's peak bin, over blocks
struct BeatSums {
  std::complex<double> p = 0.0;
  double q = 0.0;
  std::complex<double> pq = 0.0;
  uint64_t blocks = 0;
  void add(std::complex<double> y);
  void add(const BeatSums& other);
};

// what the beat adds to the per-mode sums of mode `mode`
struct BeatRow {
  int mode = 0;
  double s[3] = {};
  std::complex<double> u = 0.0;
  std::complex<double> v = 0.0;
};

std::complex<double> window_kernel(const std::vector<double>& taper, double x);
BeatLine find_beat(const std::vector<double>& power, const std::vector<bool>& masked,
                   const std::vector<double>& taper, int num_ch, double max_bins);
// s0 holds S0 of every mode, which weights the row; false when the sums give no image
bool beat_row(const BeatSums& sums, const BeatLine& line, const std::vector<double>& taper, int num_ch,
              const double* s0, BeatRow& row);

class Loop {
 public:
  explicit Loop(const Config& cfg);

  // one window of raw codes, the whole run in codes with at least one word past its end
  void run_window(const std::vector<int16_t>& codes);

  // the set that corrected the last window run
  const Coef& active() const { return set_cur_; }
  uint64_t windows() const { return windows_; }
  uint64_t window_samples() const { return window_words_ * kLanes; }
  const Counts& counts() const { return counts_; }
  // channel estimates of the last solve, before the step
  const double* gain_estimate() const { return gain_est_; }
  const double* skew_estimate() const { return skew_est_; }
  // modes held at the last solve, bit k - 1 for mode k
  uint32_t held_mask() const { return held_mask_; }

 private:
  struct Block {
    uint64_t capture = 0;
    uint64_t complete = 0;
    bool weighted = false;
    std::complex<double> u[kMaxCh / 2 + 1];
    std::complex<double> v[kMaxCh / 2 + 1];
    double s[kMaxCh / 2 + 1][3];
    std::complex<double> mirror_u[kMaxCh / 2 + 1];
    double mirror_s[kMaxCh / 2 + 1];
    BeatSums beat;
  };

  void verdict(uint64_t time);
  void solve(Coef& next, int kg, int ks);
  void correct(const std::vector<int16_t>& codes);
  void capture(uint64_t time, uint64_t first_sample);
  const Coef& set_of(int64_t n) const;

  Config cfg_;
  int half_ = 0;
  double h_[12] = {};
  double scale_ = 1.0;
  uint64_t window_words_ = 0;
  uint64_t verdict_delay_ = 0;
  uint64_t windows_ = 0;
  uint64_t off_updates_ = 0;
  bool off_skipped_ = false;

  // coefficient sets of the previous, current and next window
  Coef set_prev_;
  Coef set_cur_;
  Coef set_next_;
  bool next_moves_ = false;

  // window statistics
  std::vector<int16_t> s_;
  double s1_[kMaxCh] = {};
  double s1_last_[kMaxCh] = {};
  uint64_t count_last_ = 0;

  // spectral path
  std::vector<double> taper_;
  std::vector<bool> masked_;
  std::vector<double> r_;
  std::vector<double> r_next_;
  BeatLine beat_line_;
  BeatLine beat_line_next_;
  bool have_r_ = false;
  bool have_r_next_ = false;
  uint64_t r_time_ = 0;
  uint64_t pause_start_ = 0;
  uint64_t pause_end_ = 0;
  uint64_t pass_len_ = 0;
  uint64_t form_len_ = 0;
  // blocks whose pass has run and that P has not yet taken
  struct PowerAdd {
    uint64_t pass_start = 0;
    uint64_t pass_end = 0;
    std::vector<double> power;
  };
  std::vector<PowerAdd> power_adds_;
  uint64_t valid_from_ = 0;
  CaptureClock clock_;
  std::vector<Block> flight_;

  // epoch sums
  std::vector<double> power_;
  std::complex<double> u_[kMaxCh / 2 + 1];
  std::complex<double> v_[kMaxCh / 2 + 1];
  double sums_[kMaxCh / 2 + 1][3] = {};
  std::complex<double> mirror_u_[kMaxCh / 2 + 1];
  double mirror_s_[kMaxCh / 2 + 1] = {};
  BeatSums beat_;
  uint64_t epoch_blocks_ = 0;
  uint64_t epoch_ = 0;

  Counts counts_;
  double gain_est_[kMaxCh] = {};
  double skew_est_[kMaxCh] = {};
  uint32_t held_mask_ = 0;
};

// lengths in word slots of the cross-spectral pass and of weight forming
int pass_slots(int num_ch);
int form_slots(int num_ch);

// differentiator gain H(w) / w at f cycles per sample, taps of the table
double diff_response(int diff_taps, double f);

// worst image in dBFS of a tone of amplitude amp (fraction of full scale) at f,
// and of the offset spurs, from the residual mismatch
double image_dbfs(const Mismatch& truth, const Coef& coef, int num_ch, int diff_taps, double f,
                  double amp);
// worst output line of a tone at f with its phase at sample 0, lines that fall on one
// frequency summed and those on the tone itself left out
double tone_spur_dbfs(const Mismatch& truth, const Coef& coef, int num_ch, int diff_taps, double f,
                      double amp, double phase);
double offset_dbfs(const Mismatch& truth, const Coef& coef, int num_ch, int data_w);

}  // namespace spectral

}  // namespace tic

#endif
