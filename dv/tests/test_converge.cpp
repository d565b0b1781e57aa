#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "est_env.h"
#include "est_usecase.h"
#include "tic_regs.h"

namespace tic {

namespace {

struct Outcome {
  SpurResult spur;
  int64_t converged_window = -1;
  uint64_t windows = 0;
};

int64_t first_converged(const EstEnv& env) {
  for (const auto& r : env.runs)
    if (r.run.converged) return static_cast<int64_t>(r.window);
  return -1;
}

// spurs of one FFT block from now, then the active bank against the model
Outcome measure(Tb& tb, EstEnv& env, double f0, const std::string& name) {
  Outcome o;
  o.spur = spur_now(tb, f0, name);
  o.converged_window = first_converged(env);
  o.windows = env.runs.empty() ? 0 : env.runs.back().window + 1;
  check_active(tb, env, name.c_str());
  return o;
}

// cold start, tracking for the budget, then one FFT block that ends at the budget
Outcome converge(Tb& tb, EstEnv& env, double f0, const std::string& name,
                 uint64_t budget = kConvergeWords) {
  cold_start(tb);
  const uint64_t start = tb.cycle();
  run_words(tb, budget - kFftWords - (tb.cycle() - start));
  const Outcome o = measure(tb, env, f0, name);
  const uint32_t status = est_read(tb, TIC_REG_STATUS);
  TIC_CHECK(((status & TIC_STATUS_CONVERGED) != 0) == env.loop.converged(),
            "%s: CONVERGED %d, model %d", name.c_str(), (status & TIC_STATUS_CONVERGED) != 0,
            env.loop.converged());
  TIC_CHECK(env.errors == 0, "%s: %u observer checks failed", name.c_str(), env.errors);
  return o;
}

void report(Tb& tb, const char* name, double f0, const Outcome& o, double target) {
  figure("%s num_ch=%d data_w=%d taps=%d f0=%.6f spur_dbfs=%.2f tone_dbfs=%.2f converged_window=%lld "
         "windows=%llu",
         name, tb.num_ch(), tb.data_w(), tb.diff_taps(), f0, o.spur.worst_dbfs, o.spur.tone_dbfs,
         static_cast<long long>(o.converged_window), static_cast<unsigned long long>(o.windows));
  TIC_CHECK(o.spur.ok && o.spur.worst_dbfs < target,
            "%s: f0 %.6f spur %.2f dBFS, target %.1f (%s)", name, f0, o.spur.worst_dbfs, target,
            o.spur.line.c_str());
}

void tone_case(Tb& tb, EstEnv& env, AdcModel& adc, double f0, const char* name) {
  adc.clear_signal();
  adc.add_tone(f0, tone_amplitude(tb.data_w()), 0.7);
  const Outcome o = converge(tb, env, f0, name);
  report(tb, name, f0, o, kSpurTarget);
}

// after convergence on any signal: freeze, then probe with tones across the band
void probe_band(Tb& tb, AdcModel& adc, const char* name, bool enforce) {
  write_ctrl(tb, TIC_MODE_FROZEN, 7);
  const double probes[] = {0.031, 0.077, 0.113, 0.171, 0.219, 0.283, 0.331, 0.389};
  double worst = -200.0;
  for (double p : probes) {
    const double f0 = coherent(p, kFftSamples);
    adc.clear_signal();
    adc.add_tone(f0, tone_amplitude(tb.data_w()), 0.2);
    tb.step(64);
    const SpurResult s = spur_now(tb, f0, name);
    figure("%s probe num_ch=%d f0=%.6f spur_dbfs=%.2f", name, tb.num_ch(), f0, s.worst_dbfs);
    if (s.worst_dbfs > worst) worst = s.worst_dbfs;
    if (enforce)
      TIC_CHECK(s.ok && s.worst_dbfs < kSpurTarget, "%s: probe %.4f spur %.2f dBFS", name, f0,
                s.worst_dbfs);
    else
      TIC_CHECK(s.ok, "%s: probe %.4f gave no spur figure", name, f0);
  }
  figure("%s worst_probe_dbfs=%.2f enforced=%d", name, worst, enforce);
}

// broadband noise from a cold start, optionally with the step schedule, then
// probe tones across the band
void noise_cold(Tb& tb, const char* name, bool schedule) {
  tb.set_cycle_limit(kConvergeWords + 400000);
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  adc.add_noise_band(0.02, 0.40, 0.25, 200);
  AdcSource src(tb, adc);
  cold_start(tb);
  const uint64_t start = tb.cycle();
  if (schedule) {
    const uint64_t window_words = (uint64_t{1} << 12) * tb.num_ch() / kLanes;
    const struct {
      uint32_t epoch;
      unsigned step;
    } steps[] = {{12, 2}, {18, 3}};
    LoopCfg cfg = spec_loop_cfg(tb.data_w());
    for (const auto& s : steps) {
      while (est_read(tb, TIC_REG_EST_EPOCH) < s.epoch &&
             tb.cycle() - start + window_words < kConvergeWords)
        run_words(tb, window_words);
      cfg.kg = s.step;
      cfg.ks = s.step;
      write_loop_cfg(tb, cfg);
      figure("%s step=%u from_epoch=%u at_words=%llu", name, s.step,
             est_read(tb, TIC_REG_EST_EPOCH),
             static_cast<unsigned long long>(tb.cycle() - start));
    }
  }
  run_words(tb, kConvergeWords - (tb.cycle() - start));
  check_active(tb, env, name);
  TIC_CHECK(env.errors == 0, "%s: %u observer checks failed", name, env.errors);
  figure("%s num_ch=%d data_w=%d converged_window=%lld epochs=%u", name, tb.num_ch(),
         tb.data_w(), static_cast<long long>(first_converged(env)),
         est_read(tb, TIC_REG_EST_EPOCH));
  probe_band(tb, adc, name, true);
}

}  // namespace

// use case 2 at the default build: random mismatches, one tone, 2^24 samples
TIC_TEST(converge_tone, TIC_CFG_DEFAULT) {
  tb.set_cycle_limit(kConvergeWords + 200000);
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  AdcSource src(tb, adc);
  tone_case(tb, env, adc, random_tone(tb), "converge_tone");
}

// use case 2 over several tones and mismatch draws, any build
TIC_TEST(converge_tone_sweep, TIC_PERF) {
  const int runs = 4;
  tb.set_cycle_limit(runs * (kConvergeWords + 200000));
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  AdcSource src(tb, adc);
  for (int i = 0; i < runs; ++i) {
    adc.randomize(kOffsetRange, kGainRange, kSkewRange);
    tone_case(tb, env, adc, random_tone(tb), "converge_tone_sweep");
  }
}

// one channel at +max and the rest at -max
TIC_TEST(converge_extreme, TIC_PERF | TIC_CFG_DEFAULT | TIC_CFG_LARGE) {
  tb.set_cycle_limit(2 * (kConvergeWords + 200000));
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  AdcSource src(tb, adc);
  extreme_pattern(adc);
  tone_case(tb, env, adc, random_tone(tb), "converge_extreme");
  extreme_pattern(adc);
  tone_case(tb, env, adc, coherent(0.3611, kFftSamples), "converge_extreme");
}

// the clipping corner at DATA_W 10: one sub-ADC at +64 LSB offset and +3% gain under a
// -1 dBFS tone exceeds the converter's range. The tone is not lowered here, unlike the
// other cold starts; the outcome is reported without a spur target, and the block must
// agree with the model throughout.
TIC_TEST(converge_clipping_corner, TIC_PERF | TIC_CFG_SMALL) {
  const int nc = tb.num_ch();
  tb.set_cycle_limit(kConvergeWords + 200000);
  EstEnv env(tb);
  AdcModel adc(nc, tb.data_w(), tb.seed());
  AdcSource src(tb, adc);
  extreme_pattern(adc);
  const double f0 = random_tone(tb);
  adc.clear_signal();
  adc.add_tone(f0, std::pow(10.0, kToneDbfs / 20.0), 0.7);
  uint64_t words = 0;
  uint64_t ovr_words = 0;
  std::vector<uint64_t> ovr_samples(nc, 0);
  src.override_word = [&](uint64_t, Word& w) {
    ++words;
    if (w.ovr != 0) ++ovr_words;
    for (int l = 0; l < kLanes; ++l)
      if ((w.ovr >> l) & 1u) ++ovr_samples[l % nc];
    return false;
  };
  const Outcome o = converge(tb, env, f0, "converge_clipping_corner");
  src.override_word = nullptr;
  const double per_ch = static_cast<double>(words) * kLanes / nc;
  const double clip0 = static_cast<double>(ovr_samples[0]) / per_ch;
  figure("converge_clipping_corner num_ch=%d data_w=%d f0=%.6f spur_dbfs=%.2f "
         "ch0_overrange=%.3f overranged_words=%.3f loop_runs=%zu converged_window=%lld",
         nc, tb.data_w(), f0, o.spur.worst_dbfs, clip0,
         static_cast<double>(ovr_words) / static_cast<double>(words), env.runs.size(),
         static_cast<long long>(o.converged_window));
  TIC_CHECK(tb.data_w() == 10, "the corner is drawn at DATA_W 10, this build has %d",
            tb.data_w());
  TIC_CHECK(clip0 > 0.05, "channel 0 overranged on %.3f of its samples, the corner clips more",
            clip0);
  TIC_CHECK(o.spur.ok, "no spur figure");
}

// i_valid low on one word in ten
TIC_TEST(converge_drop, TIC_PERF) {
  tb.set_cycle_limit(2 * kConvergeWords);
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  const double f0 = random_mismatch_tone(tb, adc);
  AdcSource src(tb, adc);
  src.drop_every = 10;
  cold_start(tb);
  run_words(tb, kConvergeWords - kFftWords);
  src.drop_every = 0;
  tb.step(16);
  report(tb, "converge_drop", f0, measure(tb, env, f0, "converge_drop"), kSpurTarget);
}

// noise at a quarter of full scale with the largest offsets (run at DATA_W 10)
TIC_TEST(converge_noise_cold, TIC_PERF) { noise_cold(tb, "converge_noise_cold", false); }

// the same start with firmware lowering every step to 2^-6 after 96 windows and 2^-8 after 224
TIC_TEST(converge_noise_cold_sched, TIC_PERF) {
  noise_cold(tb, "converge_noise_cold_sched", true);
}

// band-limited noise of four widths: converge, freeze, probe across the band
TIC_TEST(converge_noise_bands, TIC_PERF) {
  tb.set_cycle_limit(4 * (kConvergeWords + 400000));
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  AdcSource src(tb, adc);
  const struct {
    const char* name;
    double lo;
    double hi;
  } bands[] = {
      {"noise_fs256", 0.21 - 1.0 / 512, 0.21 + 1.0 / 512},
      {"noise_fs64", 0.21 - 1.0 / 128, 0.21 + 1.0 / 128},
      {"noise_fs16", 0.21 - 1.0 / 32, 0.21 + 1.0 / 32},
      {"noise_full", 0.02, 0.40},
  };
  for (const auto& b : bands) {
    adc.randomize(kOffsetRange, kGainRange, kSkewRange);
    adc.clear_signal();
    adc.add_noise_band(b.lo, b.hi, 0.2, 128);
    cold_start(tb);
    run_words(tb, kConvergeWords);
    check_active(tb, env, b.name);
    figure("%s num_ch=%d converged_window=%lld", b.name, tb.num_ch(),
           static_cast<long long>(first_converged(env)));
    // a miss is expected away from a narrow band and is reported, not enforced
    probe_band(tb, adc, b.name, false);
  }
}

// 2 us bursts every 10 us, silence between
TIC_TEST(converge_pulsed, TIC_PERF) {
  tb.set_cycle_limit(3 * kConvergeWords);
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  const double f0 = random_mismatch_tone(tb, adc);
  AdcSource src(tb, adc);
  AdcModel quiet(tb.num_ch(), tb.data_w(), tb.seed() + 1);
  set_pulsed(tb, adc, quiet, src);
  cold_start(tb);
  run_words(tb, 2 * kConvergeWords);
  src.override_word = nullptr;
  write_ctrl(tb, TIC_MODE_FROZEN, 7);
  tb.step(64);
  report(tb, "converge_pulsed", f0, measure(tb, env, f0, "converge_pulsed"), kSpurTarget);
}

// the converter's own bandwidth spread stays under -85 dBFS with every other mismatch zero
TIC_TEST(adc_bandwidth_spur, TIC_CFG_DEFAULT) {
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  adc.zero_mismatch();
  AdcSource src(tb, adc);
  tb.reset(4);
  const double probes[] = {0.0613, 0.2093, 0.3989};
  for (double p : probes) {
    const double f0 = coherent(p, kFftSamples);
    adc.clear_signal();
    adc.add_tone(f0, std::pow(10.0, kToneDbfs / 20.0), 0.4);
    tb.step(32);
    const SpurResult s = spur_now(tb, f0, "adc_bandwidth_spur");
    figure("adc_bandwidth_spur num_ch=%d f0=%.6f spur_dbfs=%.2f", tb.num_ch(), f0, s.worst_dbfs);
    TIC_CHECK(s.ok && s.worst_dbfs < -85.0, "bandwidth spread alone gives %.2f dBFS at %.4f",
              s.worst_dbfs, f0);
  }
}

}  // namespace tic
