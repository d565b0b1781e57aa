#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "est_env.h"
#include "est_usecase.h"
#include "tic_model_dp.h"
#include "tic_regs.h"

namespace tic {

namespace {

constexpr uint64_t kDriftSamples = uint64_t{1} << 25;
constexpr uint64_t kProbeSamples = uint64_t{1} << 21;

void start_drift(Tb& tb, AdcModel& adc) {
  const double skew_ramp = 0.5 / AdcModel::kSamplePeriodPs;
  for (int c = 0; c < tb.num_ch(); ++c) {
    const double sign = (c % 2) ? -1.0 : 1.0;
    adc.channel(c).skew_rate = sign * skew_ramp / static_cast<double>(kDriftSamples);
    adc.channel(c).gain_rate = -sign * 0.002 / static_cast<double>(kDriftSamples);
  }
  adc.commit();
}

// A -1 dBFS probe on a copy of the converter, whose channels hold the mismatches of this
// instant, corrected in double precision by the given bank and measured by spur.py.
SpurResult probe_spur(Tb& tb, const AdcModel& adc, const CoefBank& bank, double freq,
                      const std::string& name) {
  AdcModel probe = adc;
  for (int c = 0; c < tb.num_ch(); ++c) {
    probe.channel(c).skew_rate = 0.0;
    probe.channel(c).gain_rate = 0.0;
    probe.channel(c).offset_rate = 0.0;
  }
  probe.clear_signal();
  const double f0 = coherent(freq, kFftSamples);
  probe.add_tone(f0, tone_amplitude(tb.data_w()), 0.2);

  // one spare word on each side for the differentiator
  const DpArith arith(tb.num_ch(), tb.data_w(), tb.diff_taps());
  const uint64_t words = kFftWords + 2;
  std::vector<double> z(words * kLanes);
  int32_t codes[kLanes];
  uint16_t ovr = 0;
  for (uint64_t w = 0; w < words; ++w) {
    probe.next_word(codes, &ovr);
    for (int l = 0; l < kLanes; ++l) {
      const int c = l % tb.num_ch();
      z[w * kLanes + l] = arith.z_double(codes[l], static_cast<int32_t>(bank.off[c]),
                                         static_cast<int32_t>(bank.gain[c]));
    }
  }
  std::vector<int16_t> samples;
  samples.reserve(kFftSamples);
  for (uint64_t w = 1; w + 1 < words; ++w) {
    const double* prev = &z[(w - 1) * kLanes];
    const double* own = &z[w * kLanes];
    const double* next = &z[(w + 1) * kLanes];
    for (int l = 0; l < kLanes; ++l) {
      const int c = l % tb.num_ch();
      const double d = arith.d_double(prev, own, next, l);
      const double y = arith.y_double(own[l], d, static_cast<int32_t>(bank.skew[c]));
      samples.push_back(static_cast<int16_t>(std::clamp(std::nearbyint(y), -32768.0, 32767.0)));
    }
  }
  return measure_spur(tb, samples, f0, name);
}

// use case 3 on band-limited noise: the loops track the drift on the noise itself, and at
// every probe point the active bank read over APB corrects probes at the band's centre and
// edges against the converter's mismatches of that instant
void noise_drift(Tb& tb, double lo, double hi, const char* name) {
  const uint64_t drift_words = kDriftSamples / kLanes;
  const uint64_t probe_words = kProbeSamples / kLanes;
  tb.set_cycle_limit(kConvergeWords + drift_words + 400000);
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed() ^ static_cast<uint64_t>(lo * 1e6 + hi * 1e3));
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  adc.add_noise_band(lo, hi, 0.25, 200);
  AdcSource src(tb, adc);
  cold_start(tb);
  run_words(tb, kConvergeWords);
  start_drift(tb, adc);

  const double probes[] = {lo, 0.5 * (lo + hi), hi};
  double worst = -200.0;
  int points = 0;
  int over = 0;
  for (uint64_t at = 0; at <= drift_words; at += probe_words) {
    if (at > 0) run_words(tb, probe_words);
    const ActBank a = read_active_bank(tb);
    TIC_CHECK(a.ok, "%s: EPOCH kept changing during the ACT_* reads", name);
    double point = -200.0;
    for (double f : probes) {
      const SpurResult s = probe_spur(tb, adc, a.bank, f, name);
      TIC_CHECK(s.ok, "%s: probe %.4f gave no spur figure", name, f);
      point = std::max(point, s.worst_dbfs);
    }
    figure("%s point num_ch=%d samples=%llu spur_dbfs=%.2f", name, tb.num_ch(),
           static_cast<unsigned long long>(at * kLanes), point);
    worst = std::max(worst, point);
    ++points;
    if (point >= kDriftTarget) ++over;
    check_active(tb, env, name);
  }
  figure("%s num_ch=%d data_w=%d taps=%d band=%.4f-%.4f points=%d worst_dbfs=%.2f points_over=%d "
         "epochs=%u",
         name, tb.num_ch(), tb.data_w(), tb.diff_taps(), lo, hi, points, worst, over,
         env.spectral.epochs());
  TIC_CHECK(points == static_cast<int>(kDriftSamples / kProbeSamples) + 1,
            "%s: %d probe points", name, points);
  TIC_CHECK(over == 0, "%s: %d points at or above %.1f dBFS, worst %.2f", name, over, kDriftTarget,
            worst);
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

}  // namespace

// use case 3: a 0.5 ps skew ramp and a 0.2% gain drift over 2^25 samples,
// spurs measured on every consecutive FFT block of the drift
TIC_TEST(drift, TIC_PERF) {
  const uint64_t drift_samples = kDriftSamples;
  const uint64_t drift_words = drift_samples / kLanes;
  tb.set_cycle_limit(kConvergeWords + drift_words + 400000);
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  const double f0 = random_mismatch_tone(tb, adc);
  AdcSource src(tb, adc);
  cold_start(tb);
  run_words(tb, kConvergeWords);

  start_drift(tb, adc);
  const std::vector<int16_t> samples = capture_output(tb, drift_words);
  const SpurResult s = measure_spur(tb, samples, f0, "drift", static_cast<int>(kFftSamples));
  double worst = -200.0;
  size_t over = 0;
  for (double v : s.per_block) {
    worst = std::max(worst, v);
    if (v >= kDriftTarget) ++over;
  }
  figure("drift num_ch=%d f0=%.6f blocks=%zu worst_dbfs=%.2f blocks_over=%zu", tb.num_ch(), f0,
         s.per_block.size(), worst, over);
  TIC_CHECK(s.ok && s.per_block.size() == drift_samples / kFftSamples,
            "drift: %zu spur blocks measured", s.per_block.size());
  TIC_CHECK(over == 0, "drift: %zu blocks at or above %.1f dBFS, worst %.2f", over, kDriftTarget,
            worst);
  check_active(tb, env, "drift");
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

// use case 3 on noise over the whole band and on noise fs/16 wide at 0.20 fs
TIC_TEST(drift_noise_wide, TIC_PERF) { noise_drift(tb, 0.02, 0.40, "drift_noise_wide"); }

TIC_TEST(drift_noise_fs16, TIC_PERF) {
  noise_drift(tb, 0.20 - 1.0 / 32, 0.20 + 1.0 / 32, "drift_noise_fs16");
}

}  // namespace tic
