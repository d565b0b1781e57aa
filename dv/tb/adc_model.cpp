#include "adc_model.h"

#include <cmath>

namespace tic {

namespace {

constexpr double kTwoPi = 6.283185307179586476925286766559;

uint64_t splitmix64(uint64_t& x) {
  uint64_t z = (x += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

// exp(j 2 pi f n) with the whole cycles removed before the sine is taken
std::complex<double> rotation(double freq, uint64_t n) {
  const uint64_t hi = n >> 20;
  const uint64_t lo = n & ((1ull << 20) - 1);
  double cycles = std::fmod(freq * static_cast<double>(hi), 1.0) * 1048576.0;
  cycles = std::fmod(cycles, 1.0) + std::fmod(freq * static_cast<double>(lo), 1.0);
  const double phase = kTwoPi * cycles;
  return {std::cos(phase), std::sin(phase)};
}

}  // namespace

AdcModel::AdcModel(int num_ch, int data_w, uint64_t seed)
    : num_ch_(num_ch),
      data_w_(data_w),
      full_scale_(std::ldexp(1.0, data_w - 1)),
      code_min_(-(1 << (data_w - 1))),
      code_max_((1 << (data_w - 1)) - 1),
      channels_(num_ch) {
  uint64_t s = seed;
  for (auto& r : rng_) r = splitmix64(s);
  // the bandwidth spread is not corrected by the block, its own spur is kept under -85 dBFS
  randomize_bandwidth(2e-4);
  commit();
}

double AdcModel::uniform() {
  const uint64_t result = rotl(rng_[1] * 5, 7) * 9;
  const uint64_t t = rng_[1] << 17;
  rng_[2] ^= rng_[0];
  rng_[3] ^= rng_[1];
  rng_[1] ^= rng_[2];
  rng_[0] ^= rng_[3];
  rng_[2] ^= t;
  rng_[3] = rotl(rng_[3], 45);
  return static_cast<double>(result >> 11) * 0x1.0p-53;
}

double AdcModel::gaussian() {
  if (spare_valid_) {
    spare_valid_ = false;
    return spare_;
  }
  double u = uniform();
  while (u <= 0.0) u = uniform();
  const double v = uniform();
  const double r = std::sqrt(-2.0 * std::log(u));
  spare_ = r * std::sin(kTwoPi * v);
  spare_valid_ = true;
  return r * std::cos(kTwoPi * v);
}

void AdcModel::clear_signal() {
  tones_.clear();
  commit();
}

void AdcModel::add_tone(double freq, double amplitude, double phase) {
  tones_.push_back({freq, amplitude, phase, {}, {}});
  commit();
}

void AdcModel::add_noise_band(double f_lo, double f_hi, double rms, int tones) {
  const double amplitude = rms * std::sqrt(2.0 / tones);
  const double spacing = (f_hi - f_lo) / tones;
  for (int i = 0; i < tones; ++i) {
    const double freq = f_lo + (i + uniform()) * spacing;
    tones_.push_back({freq, amplitude, kTwoPi * uniform(), {}, {}});
  }
  commit();
}

void AdcModel::randomize_bandwidth(double spread) {
  for (auto& ch : channels_) ch.bandwidth = spread * (2.0 * uniform() - 1.0);
}

void AdcModel::randomize(double offset_lsb, double gain, double skew) {
  for (auto& ch : channels_) {
    ch.offset_lsb = offset_lsb * (2.0 * uniform() - 1.0);
    ch.gain = gain * (2.0 * uniform() - 1.0);
    ch.skew = skew * (2.0 * uniform() - 1.0);
  }
}

void AdcModel::zero_mismatch() {
  for (auto& ch : channels_) {
    ch.offset_lsb = 0.0;
    ch.gain = 0.0;
    ch.skew = 0.0;
    ch.offset_rate = 0.0;
    ch.gain_rate = 0.0;
    ch.skew_rate = 0.0;
    ch.force_ovr = false;
  }
}

void AdcModel::commit() {
  for (auto& t : tones_) t.step = rotation(t.freq, 1);
  update_phasors();
  anchor();
}

std::complex<double> AdcModel::front_end_response(int c, double freq) const {
  const double nominal = front_end_ > 0.0 ? front_end_ : pole_;
  const double pole = nominal * (1.0 + channels_[c].bandwidth);
  const std::complex<double> response = 1.0 / std::complex<double>(1.0, freq / pole);
  if (front_end_ > 0.0) return response;
  return response / (1.0 / std::complex<double>(1.0, freq / pole_));
}

void AdcModel::update_phasors() {
  phasor_.assign(tones_.size() * num_ch_, {});
  offset_now_.assign(num_ch_, 0.0);
  for (int c = 0; c < num_ch_; ++c) offset_now_[c] = channels_[c].offset_lsb;
  for (size_t k = 0; k < tones_.size(); ++k) {
    const ToneSrc& t = tones_[k];
    for (int c = 0; c < num_ch_; ++c) {
      const AdcChannel& ch = channels_[c];
      const std::complex<double> delay = std::polar(1.0, kTwoPi * t.freq * ch.skew + t.phase);
      phasor_[k * num_ch_ + c] =
          t.amplitude * full_scale_ * (1.0 + ch.gain) * front_end_response(c, t.freq) * delay;
    }
  }
}

void AdcModel::anchor() {
  for (auto& t : tones_) t.rot = rotation(t.freq, sample_);
}

double AdcModel::analog(uint64_t n) const {
  const int c = static_cast<int>(n % num_ch_);
  double v = channels_[c].offset_lsb;
  for (size_t k = 0; k < tones_.size(); ++k) {
    v += std::real(phasor_[k * num_ch_ + c] * rotation(tones_[k].freq, n));
  }
  return v;
}

void AdcModel::analog_block(uint64_t n, int count, double* out) const {
  for (int i = 0; i < count; ++i) out[i] = channels_[(n + i) % num_ch_].offset_lsb;
  for (size_t k = 0; k < tones_.size(); ++k) {
    std::complex<double> rot = rotation(tones_[k].freq, n);
    for (int i = 0; i < count; ++i) {
      const int c = static_cast<int>((n + i) % num_ch_);
      out[i] += std::real(phasor_[k * num_ch_ + c] * rot);
      rot *= tones_[k].step;
    }
  }
}

void AdcModel::next_word(int32_t* codes, uint16_t* ovr) {
  *ovr = 0;
  const size_t num_tones = tones_.size();
  for (int lane = 0; lane < kLanes; ++lane) {
    if (sample_ % kDriftSamples == 0 && sample_ != 0) {
      bool drift = false;
      for (auto& ch : channels_) {
        if (ch.offset_rate != 0.0 || ch.gain_rate != 0.0 || ch.skew_rate != 0.0) drift = true;
        ch.offset_lsb += ch.offset_rate * kDriftSamples;
        ch.gain += ch.gain_rate * kDriftSamples;
        ch.skew += ch.skew_rate * kDriftSamples;
      }
      if (drift) update_phasors();
    }
    if (sample_ % kAnchorSamples == 0) anchor();

    const int c = static_cast<int>(sample_ % num_ch_);
    const std::complex<double>* p = &phasor_[c];
    double v = offset_now_[c];
    for (size_t k = 0; k < num_tones; ++k) {
      ToneSrc& t = tones_[k];
      v += p[k * num_ch_].real() * t.rot.real() - p[k * num_ch_].imag() * t.rot.imag();
      t.rot *= t.step;
    }
    if (noise_rms_ > 0.0) v += noise_rms_ * gaussian();

    const double r = std::nearbyint(v);
    int32_t code;
    bool clipped = false;
    if (r > code_max_) {
      code = code_max_;
      clipped = true;
    } else if (r < code_min_) {
      code = code_min_;
      clipped = true;
    } else {
      code = static_cast<int32_t>(r);
    }
    if (clipped || channels_[c].force_ovr) *ovr |= static_cast<uint16_t>(1u << lane);
    codes[lane] = code;
    ++sample_;
  }
}

}  // namespace tic
