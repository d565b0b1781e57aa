#ifndef ADC_MODEL_H
#define ADC_MODEL_H

#include <complex>
#include <cstdint>
#include <vector>

namespace tic {

// per sub-ADC impairments, in the converter's own terms
struct AdcChannel {
  double offset_lsb = 0.0;    // added to the sample, input lsb
  double gain = 0.0;          // the sample is scaled by 1 + gain
  double skew = 0.0;          // sampling delay in sample periods, positive is late
  double bandwidth = 0.0;     // relative deviation of the input pole frequency
  double offset_rate = 0.0;   // drift per sample
  double gain_rate = 0.0;     // drift per sample
  double skew_rate = 0.0;     // drift per sample
  bool force_ovr = false;     // flag every sample of this channel as overrange
};

class AdcModel {
 public:
  static constexpr double kSamplePeriodPs = 187.5;
  static constexpr int kLanes = 16;

  AdcModel(int num_ch, int data_w, uint64_t seed);

  int num_ch() const { return num_ch_; }
  int data_w() const { return data_w_; }
  double full_scale() const { return full_scale_; }
  uint64_t sample_index() const { return sample_; }

  // signal, amplitudes as a fraction of input full scale
  void clear_signal();
  void add_tone(double freq, double amplitude, double phase);
  void add_noise_band(double f_lo, double f_hi, double rms, int tones);
  void set_silence() { clear_signal(); }

  // impairments
  AdcChannel& channel(int c) { return channels_[c]; }
  const AdcChannel& channel(int c) const { return channels_[c]; }
  void set_thermal_noise(double rms_lsb) { noise_rms_ = rms_lsb; }
  void set_pole(double freq) { pole_ = freq; }
  // first-order front end 1 / (1 + j f / (pole (1 + bandwidth))) on every sub-ADC, in fs, taken
  // whole rather than relative to a nominal pole; 0 leaves the relative model above
  void set_front_end(double pole) { front_end_ = pole; }
  double front_end() const { return front_end_; }
  // response of channel c at f cycles per sample, gain and skew excluded
  std::complex<double> front_end_response(int c, double freq) const;
  void randomize_bandwidth(double spread);
  void randomize(double offset_lsb, double gain, double skew);
  void zero_mismatch();

  // recompute the channel phasors after a change to the signal or the channels
  void commit();

  // one word of 16 samples, lane 0 first
  void next_word(int32_t* codes, uint16_t* ovr);
  // one analogue sample without noise, quantisation or clipping, in lsb
  double analog(uint64_t n) const;
  // count consecutive analogue samples from n, as analog() gives them
  void analog_block(uint64_t n, int count, double* out) const;

  double uniform();
  double gaussian();

 private:
  struct ToneSrc {
    double freq;
    double amplitude;
    double phase;
    std::complex<double> step;
    std::complex<double> rot;
  };

  void update_phasors();
  void anchor();

  int num_ch_;
  int data_w_;
  double full_scale_;
  int32_t code_min_;
  int32_t code_max_;
  double noise_rms_ = 0.5;
  double pole_ = 1.5;
  double front_end_ = 0.0;
  uint64_t sample_ = 0;
  uint64_t rng_[4];
  bool spare_valid_ = false;
  double spare_ = 0.0;
  std::vector<AdcChannel> channels_;
  std::vector<ToneSrc> tones_;
  // phasor of tone k on channel c at index k * num_ch + c
  std::vector<std::complex<double>> phasor_;
  std::vector<double> offset_now_;
  uint64_t phasor_sample_ = 0;
  static constexpr uint64_t kAnchorSamples = 1024;
  static constexpr uint64_t kDriftSamples = 4096;
};

}  // namespace tic

#endif
