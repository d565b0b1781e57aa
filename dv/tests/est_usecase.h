#ifndef EST_USECASE_H
#define EST_USECASE_H

#include <cstdint>
#include <string>
#include <vector>

#include "est_env.h"

namespace tic {

constexpr uint64_t kFftSamples = 65536;
constexpr uint64_t kFftWords = kFftSamples / kLanes;
constexpr double kToneDbfs = -1.0;
constexpr double kSpurTarget = -72.0;
constexpr double kDriftTarget = -66.0;
// aggregate samples allowed for convergence
constexpr uint64_t kConvergeWords = (uint64_t{1} << 24) / kLanes;

// steps of the STEP reset value and thresholds of the loop engine's default table, CONV_OFF
// scaled to the input lsb
LoopCfg spec_loop_cfg(int data_w = 12);

// the requirement's mismatch ranges
constexpr double kOffsetRange = 64.0;  // lsb
constexpr double kGainRange = 0.03;
constexpr double kSkewRange = 0.005;  // sample periods

// distances in fs from a multiple of fs / NUM_CH or, at NUM_CH 4, of fs / 8: a steady tone
// within kUseCase4Distance is gated whole, and one kUseCase2Distance or more away is gated
// nowhere
constexpr double kUseCase4Distance = 0.00465;
constexpr double kUseCase2Distance = 0.00475;

// distance from the nearest such multiple, in fs
double blind_distance(double f, int num_ch);
// nearer than kUseCase2Distance, so not a use case 2 input
bool in_blind_band(double f, int num_ch);
// tone frequency from 0.02 to 0.40 fs outside the blind bands, coherent in an FFT block
double random_tone(Tb& tb);

// amplitude of a -1 dBFS tone, lowered where the offsets and gains would clip
double tone_amplitude(int data_w);

// the requirement's random mismatches and one random tone; returns its frequency
double random_mismatch_tone(Tb& tb, AdcModel& adc);

// reset, loop settings and tracking with every loop enabled
void cold_start(Tb& tb);

// cycles from o_loop_start to o_loop_done, longer at a run that ends an estimator epoch
uint64_t loop_run_cycles(int num_ch, bool ends_epoch = false);

// estimator epochs of 2^log2_blocks folded blocks in both phases, so that gain and skew
// update within a few dozen windows, with N_COLD and CONV_EPOCHS as given
void short_epochs(Tb& tb, unsigned log2_blocks, unsigned n_cold, unsigned conv_epochs);
// cycles from a cold start to a few epochs of short_epochs(tb, log2_blocks, ...) at WIN_LOG2
// 12: the first epoch takes 16 blocks, one per 1,024 word slots, then every epoch waits for
// weights
uint64_t short_epoch_cycles(Tb& tb, int epochs, unsigned log2_blocks = 1);

// one channel at +max and the rest at -max
void extreme_pattern(AdcModel& adc);

// 2 us bursts every 10 us: outside the bursts the source plays quiet, a copy of
// the converter's channels with no signal
void set_pulsed(Tb& tb, const AdcModel& adc, AdcModel& quiet, AdcSource& src);

// runs the given number of word cycles
void run_words(Tb& tb, uint64_t words);

// steps until the head is at the given fraction of its window
void to_fraction(Tb& tb, EstEnv& env, double fraction);

// pops the oldest model verdict and checks it against STATUS two cycles later;
// returns STATUS
uint32_t check_verdict(Tb& tb, EstEnv& env, const std::string& label, WindowVerdict* v);

// the block and window reasons and ELIGIBLE of STATUS against a model verdict
bool check_reasons(Tb& tb, const WindowVerdict& v, const char* where);

// a stream near full scale of either sign on every lane, which saturates S2
// in a window of 2^24 samples
void set_fullscale_source(Tb& tb);

// captures one FFT block and measures its spurs
SpurResult spur_now(Tb& tb, double f0, const std::string& name);

// active bank against the model, with the EPOCH check
bool check_active(Tb& tb, EstEnv& env, const char* where);

// exact correction of every channel at f, with gain and skew of zero mean as the loops keep them
CoefBank exact_correction(const AdcModel& adc, double f, int diff_taps);
// FG_OFF, FG_GAIN and FG_SKEW of every channel from the bank, then APPLY
void apply_foreground(Tb& tb, const CoefBank& bank);

// use case 4 hold limits, 1% of the requirement's ranges in register units
constexpr int64_t kHoldOff = 82;
constexpr int64_t kHoldGain = 157;
constexpr int64_t kHoldSkew = 13;

// largest move of each parameter between two banks, in register units
struct Moves {
  int64_t off = 0;
  int64_t gain = 0;
  int64_t skew = 0;
};
Moves moves(const CoefBank& a, const CoefBank& b, int num_ch);
void widen(Moves& m, const Moves& n);
// of every bank swapped in from swap number from on
Moves largest_move(EstEnv& env, const CoefBank& before, size_t from, int num_ch);

enum BlindKind { kBlindTone, kBlindSilence, kBlindOvrBursts, kBlindOvrChannel, kBlindPulsed };

struct Blind {
  std::string name;
  double freq;
  BlindKind kind;
  bool judged_blind;  // no window under it is eligible
};

// a cold start on a random tone over the warm-up, then each blind input in turn under the
// hold limits, with the spur target met again within 2^24 samples of normal input
void hold_blind(Tb& tb, const std::vector<Blind>& cases, uint64_t warmup);

}  // namespace tic

#endif
