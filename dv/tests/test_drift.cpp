#include <cmath>
#include <cstdio>

#include "est_env.h"
#include "est_usecase.h"
#include "tic_regs.h"

namespace tic {

// use case 3: a 0.5 ps skew ramp and a 0.2% gain drift over 2^25 samples,
// spurs measured on every consecutive FFT block of the drift
TIC_TEST(drift, TIC_PERF) {
  const uint64_t drift_samples = uint64_t{1} << 25;
  const uint64_t drift_words = drift_samples / kLanes;
  tb.set_cycle_limit(kConvergeWords + drift_words + 400000);
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  const double f0 = random_mismatch_tone(tb, adc);
  AdcSource src(tb, adc);
  cold_start(tb);
  run_words(tb, kConvergeWords);

  const double skew_ramp = 0.5 / AdcModel::kSamplePeriodPs;
  for (int c = 0; c < tb.num_ch(); ++c) {
    const double sign = (c % 2) ? -1.0 : 1.0;
    adc.channel(c).skew_rate = sign * skew_ramp / static_cast<double>(drift_samples);
    adc.channel(c).gain_rate = -sign * 0.002 / static_cast<double>(drift_samples);
  }
  adc.commit();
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

}  // namespace tic
