#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "est_env.h"
#include "est_usecase.h"
#include "tic_model_dp.h"
#include "tic_regs.h"

// Tests of the spectral gain and skew estimator. They need the spectral path wired into
// tic_stats and tic_loop, so they pass only once it is integrated at the top.

namespace tic {

namespace {

// register reset values
struct EstSettings {
  unsigned est_log2 = est_log2_of(kEstCfgReset);
  unsigned est_cold_log2 = est_cold_log2_of(kEstCfgReset);
  unsigned floor_log2 = floor_log2_of(kEstCfgReset);
  unsigned hold_log2 = hold_log2_of(kEstCfgReset);
  unsigned kg_cold = kg_cold_of(kEstSchedReset);
  unsigned ks_cold = ks_cold_of(kEstSchedReset);
  unsigned n_cold = n_cold_of(kEstSchedReset);
  unsigned conv_epochs = conv_epochs_of(kEstSchedReset);
};

void write_est(Tb& tb, const EstSettings& s) {
  est_write(tb, TIC_REG_EST_CFG,
            TIC_EST_CFG_EST_LOG2(s.est_log2) | TIC_EST_CFG_EST_COLD_LOG2(s.est_cold_log2) |
                TIC_EST_CFG_FLOOR_LOG2(s.floor_log2) | TIC_EST_CFG_HOLD_LOG2(s.hold_log2));
  est_write(tb, TIC_REG_EST_SCHED,
            TIC_EST_SCHED_KG_COLD(s.kg_cold) | TIC_EST_SCHED_KS_COLD(s.ks_cold) |
                TIC_EST_SCHED_N_COLD(s.n_cold) | TIC_EST_SCHED_CONV_EPOCHS(s.conv_epochs));
}

// reset, window length, estimator settings, an applied foreground bank and tracking with every
// loop enabled
void est_cold_start(Tb& tb, unsigned win_log2, const EstSettings* s = nullptr,
                    const LoopCfg* loop = nullptr, const CoefBank* foreground = nullptr) {
  tb.reset(4);
  write_loop_cfg(tb, loop ? *loop : spec_loop_cfg(tb.data_w()));
  if (s) write_est(tb, *s);
  if (win_log2 != 12) est_write(tb, TIC_REG_WINDOW, win_log2);
  if (foreground) apply_foreground(tb, *foreground);
  write_ctrl(tb, TIC_MODE_TRACKING, 7);
}

// steps to the middle of a window's second quarter, away from block completions and verdicts
void to_quiet_point(Tb& tb, EstEnv& env) { to_fraction(tb, env, 0.3); }

// EST_EPOCH, EST_USED, EST_DROP and EST_HELD against the model at a quiet point
bool check_counters(Tb& tb, EstEnv& env, const char* where) {
  to_quiet_point(tb, env);
  const uint32_t epoch = est_read(tb, TIC_REG_EST_EPOCH);
  const uint32_t used = est_read(tb, TIC_REG_EST_USED);
  const uint32_t drop = est_read(tb, TIC_REG_EST_DROP);
  const uint32_t held = est_read(tb, TIC_REG_EST_HELD);
  bool ok = TIC_CHECK(epoch == (env.spectral.epochs() & 0xFFFFu), "%s: EST_EPOCH %u, model %u",
                      where, epoch, env.spectral.epochs());
  ok &= TIC_CHECK(used == env.spectral.used(), "%s: EST_USED %u, model %u", where, used,
                  env.spectral.used());
  ok &= TIC_CHECK(drop == env.spectral.dropped(), "%s: EST_DROP %u, model %u", where, drop,
                  env.spectral.dropped());
  ok &= TIC_CHECK(held == env.loop.held(), "%s: EST_HELD 0x%x, model 0x%x", where, held,
                  env.loop.held());
  return ok;
}

// epoch ends that gave a gain or skew update
int updates(const EstEnv& env) {
  int n = 0;
  for (const auto& r : env.runs) n += r.run.trace.gs_update ? 1 : 0;
  return n;
}

// epoch runs that added the beat row to a mode
int beat_rows(const EstEnv& env) {
  int n = 0;
  for (const auto& r : env.runs) n += r.run.trace.beat.formed ? 1 : 0;
  return n;
}

uint64_t cold_budget(Tb& tb) {
  (void)tb;
  return kConvergeWords;
}

// worst spur of -1 dBFS probes at the given frequencies, with the loops frozen, each on an odd
// bin of an FFT of the given words
double probe_worst(Tb& tb, AdcModel& adc, const std::vector<double>& freqs, const std::string& name,
                   uint64_t words = kFftWords) {
  double worst = -200.0;
  for (double p : freqs) {
    const double f0 = coherent(std::min(0.40, std::max(0.02, p)), words * kLanes);
    adc.clear_signal();
    adc.add_tone(f0, tone_amplitude(tb.data_w()), 0.2);
    adc.commit();
    tb.step(64);
    const SpurResult s = measure_spur(tb, capture_output(tb, words), f0, name);
    TIC_CHECK(s.ok, "%s: probe %.4f gave no spur figure", name.c_str(), f0);
    std::printf("  probe %.6f: %s\n", f0, s.line.c_str());
    worst = std::max(worst, s.worst_dbfs);
  }
  return worst;
}

const std::vector<double> kBandProbes = {0.031, 0.077, 0.113, 0.171, 0.219, 0.283, 0.331, 0.389};

// start and probes of a use case 2 run
struct Probing {
  const CoefBank* foreground = nullptr;  // applied before tracking starts, else a cold start
  uint64_t words = kFftWords;
  bool band = true;  // the probes over the whole band as well
};

// use case 2 over 2^24 aggregate samples on the converter's signal, then the worst of probes at
// the given frequencies, and the worst probe over the whole band when asked
void converge_and_probe(Tb& tb, AdcModel& adc, const std::vector<double>& own_probes,
                        const char* group, const std::string& input, const Probing& probing = {}) {
  EstEnv env(tb);
  AdcSource src(tb, adc);
  est_cold_start(tb, 12, nullptr, nullptr, probing.foreground);
  const uint64_t start = tb.cycle();
  run_words(tb, cold_budget(tb) - (tb.cycle() - start));
  check_active(tb, env, group);
  write_ctrl(tb, TIC_MODE_FROZEN, 7);
  const double own = probe_worst(tb, adc, own_probes, group, probing.words);
  char band[32] = "";
  if (probing.band)
    std::snprintf(band, sizeof band, " band_dbfs=%.2f",
                  probe_worst(tb, adc, kBandProbes, group, probing.words));
  figure("%s num_ch=%d data_w=%d taps=%d %s own_dbfs=%.2f%s epochs=%u updates=%d beat_rows=%d",
         group, tb.num_ch(), tb.data_w(), tb.diff_taps(), input.c_str(), own, band,
         env.spectral.epochs(), updates(env), beat_rows(env));
  TIC_CHECK(own < kSpurTarget, "%s: %s worst probe %.2f dBFS, target %.1f", group, input.c_str(),
            own, kSpurTarget);
  TIC_CHECK(env.errors == 0, "%s: %u observer checks failed", group, env.errors);
}

// the requirement's random mismatches and noise of 0.25 of full scale rms from lo to hi
AdcModel noise_converter(Tb& tb, double lo, double hi) {
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed() ^ static_cast<uint64_t>(lo * 1e6 + hi * 1e3));
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  adc.add_noise_band(std::max(lo, 0.001), hi, 0.25, 200);
  return adc;
}

// a noise case of use case 2, probed at the band's centre and edges
void noise_case(Tb& tb, double lo, double hi, const char* group) {
  AdcModel adc = noise_converter(tb, lo, hi);
  char input[64];
  std::snprintf(input, sizeof input, "band=%.4f-%.4f", lo, hi);
  converge_and_probe(tb, adc, {lo, 0.5 * (lo + hi), hi}, group, input);
}

// two tones of half the probe amplitude each, probed at both frequencies
void two_tone_case(Tb& tb, double f1, double f2, const char* group) {
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed() ^ static_cast<uint64_t>(f1 * 1e9 + f2 * 1e6));
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  adc.add_tone(f1, 0.5 * tone_amplitude(tb.data_w()), 0.4);
  adc.add_tone(f2, 0.5 * tone_amplitude(tb.data_w()), 1.3);
  char input[64];
  std::snprintf(input, sizeof input, "f1=%.6f f2=%.6f", f1, f2);
  converge_and_probe(tb, adc, {f1, f2}, group, input);
}

// a tone case: cold start within 2^24 aggregate samples, figure of its own spurs on the last
// capture_words words of them
double tone_case(Tb& tb, double f0, const char* group, bool enforce = true,
                 uint64_t capture_words = kFftWords) {
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed() ^ static_cast<uint64_t>(f0 * 1e9));
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  adc.add_tone(f0, tone_amplitude(tb.data_w()), 0.4);
  AdcSource src(tb, adc);
  est_cold_start(tb, 12);
  const uint64_t start = tb.cycle();
  run_words(tb, cold_budget(tb) - capture_words - (tb.cycle() - start));
  const SpurResult s = capture_words == kFftWords
                           ? spur_now(tb, f0, group)
                           : measure_spur(tb, capture_output(tb, capture_words), f0, group);
  check_active(tb, env, group);
  TIC_CHECK(env.errors == 0, "%s: %u observer checks failed", group, env.errors);
  figure("%s num_ch=%d data_w=%d taps=%d f0=%.6f spur_dbfs=%.2f target_dbfs=%.1f epochs=%u "
         "updates=%d held=0x%x beat_rows=%d",
         group, tb.num_ch(), tb.data_w(), tb.diff_taps(), f0, s.worst_dbfs, kSpurTarget,
         env.spectral.epochs(), updates(env), env.loop.held(), beat_rows(env));
  if (enforce)
    TIC_CHECK(s.ok && s.worst_dbfs < kSpurTarget, "%s: f0 %.6f spur %.2f dBFS, target %.1f",
              group, f0, s.worst_dbfs, kSpurTarget);
  return s.worst_dbfs;
}

// coherent tones within 0.0045 fs of an odd multiple of fs / (2 NUM_CH) from 0.02 to 0.40 fs
std::vector<double> near_shared_draws(Tb& tb, int count) {
  const double reach = 0.0045;
  std::vector<double> centres;
  for (int k = 1; k < 2 * tb.num_ch(); k += 2)
    if (k / (2.0 * tb.num_ch()) < 0.40) centres.push_back(k / (2.0 * tb.num_ch()));
  std::uniform_real_distribution<double> offset(-reach, reach);
  std::vector<double> tones;
  while (static_cast<int>(tones.size()) < count) {
    const double centre = centres[tb.rand_int(0, static_cast<int32_t>(centres.size()) - 1)];
    const double f = coherent(centre + offset(tb.rng()), kFftSamples);
    if (f >= 0.02 && f <= 0.40 && std::fabs(f - centre) < reach) tones.push_back(f);
  }
  return tones;
}

void noise_widths(Tb& tb, double width, const char* group) {
  const double centres[] = {0.05, 0.10, 0.20, 0.30, 0.37};
  tb.set_cycle_limit(5 * (kConvergeWords + 400000));
  for (double c : centres) noise_case(tb, c - width / 2, c + width / 2, group);
}

}  // namespace

// use case 2 grid, perf: four wide bands
TIC_TEST(est_grid_wide, TIC_PERF) {
  tb.set_cycle_limit(4 * (kConvergeWords + 400000));
  noise_case(tb, 0.02, 0.40, "est_grid_wide");
  noise_case(tb, 0.02, 0.20, "est_grid_wide");
  noise_case(tb, 0.20, 0.40, "est_grid_wide");
  noise_case(tb, 0.10, 0.30, "est_grid_wide");
}

TIC_TEST(est_grid_fs16, TIC_PERF) { noise_widths(tb, 1.0 / 16, "est_grid_fs16"); }
TIC_TEST(est_grid_fs64, TIC_PERF) { noise_widths(tb, 1.0 / 64, "est_grid_fs64"); }
TIC_TEST(est_grid_fs256, TIC_PERF) { noise_widths(tb, 1.0 / 256, "est_grid_fs256"); }

// tones drawn over the band outside the blind bands
TIC_TEST(est_grid_tones, TIC_PERF) {
  const int runs = 4;
  tb.set_cycle_limit(runs * (kConvergeWords + 200000));
  for (int i = 0; i < runs; ++i) tone_case(tb, random_tone(tb), "est_grid_tones");
}

// tones whose images share bins: exact fs/16, 3 fs/16 and 5 fs/16 at NUM_CH 8 and odd
// multiples of fs/32 at NUM_CH 16, each judged on its own spurs
TIC_TEST(est_exact_tones, TIC_PERF | TIC_CFG_DEFAULT | TIC_CFG_LARGE) {
  std::vector<double> tones;
  if (tb.num_ch() == 8) tones = {1.0 / 16, 3.0 / 16, 5.0 / 16};
  if (tb.num_ch() == 16)
    for (int k = 1; k <= 12; k += 2) tones.push_back(k / 32.0);
  // at NUM_CH 4 such tones alternate and the qualifier holds them
  TIC_REQUIRE(!tones.empty(), "no shared-bin tone below 0.40 fs at NUM_CH %d", tb.num_ch());
  tb.set_cycle_limit(tones.size() * (kConvergeWords + 200000));
  for (double f0 : tones) tone_case(tb, f0, "est_exact_tones");
}

// tones near an odd multiple of fs / (2 NUM_CH), whose images and those of their mirror share
// one main lobe of the block: use case 2 at NUM_CH 8 and 16, and use case 4 inside a blind
// band at NUM_CH 4
TIC_TEST(est_near_shared_tones, TIC_PERF) {
  std::vector<double> tones;
  if (tb.num_ch() == 8) tones = {0.06192, 0.06347, 0.18854, 0.31194, 0.31196};
  if (tb.num_ch() == 16) tones = {0.15569, 0.15571};
  for (double& f : tones) f = coherent(f, kFftSamples);
  for (double f : near_shared_draws(tb, 6)) tones.push_back(f);

  std::vector<Blind> blind;
  std::vector<double> open;
  for (double f : tones) {
    char name[32];
    std::snprintf(name, sizeof name, "near_%.6f", f);
    if (in_blind_band(f, tb.num_ch()))
      blind.push_back({name, f, kBlindTone, false});
    else
      open.push_back(f);
  }
  TIC_REQUIRE(tb.num_ch() != 4 || !blind.empty(),
              "no draw fell in a blind band, so the hold rule was not checked");
  if (!blind.empty()) hold_blind(tb, blind, kConvergeWords);

  tb.set_cycle_limit(tb.cycle() + open.size() * (kConvergeWords + 200000));
  for (double f0 : open) tone_case(tb, f0, "est_near_shared_tones");
}

// use case 2 on tones within about 0.001 fs of an odd multiple of fs / (2 NUM_CH), as the
// failing case gives them: -1 dBFS at f0 after a cold start, spurs of the last 16,384 of 2^24
// samples
std::vector<double> odd_multiple_tones(int num_ch) {
  if (num_ch == 8) return {0.06192, 0.06347, 0.18854, 0.31194, 0.31196, 0.188309};
  if (num_ch == 16) return {0.03067, 0.03222, 0.09479, 0.15569, 0.15571};
  return {};
}

void odd_multiple_cases(Tb& tb, const std::vector<double>& tones, const char* group) {
  TIC_REQUIRE(!tones.empty(), "no tone near an odd multiple of fs/%d", 2 * tb.num_ch());
  tb.set_cycle_limit(tones.size() * (kConvergeWords + 200000));
  for (double f0 : tones) tone_case(tb, f0, group, true, 16384 / kLanes);
}

TIC_TEST(est_odd_multiple_tones, TIC_CFG_DEFAULT | TIC_CFG_LARGE) {
  odd_multiple_cases(tb, odd_multiple_tones(tb.num_ch()), "est_odd_multiple_tones");
}

// narrow noise near an odd multiple of fs / (2 NUM_CH)
struct NoiseBand {
  int width;  // fs / width wide
  double centre;
};

std::vector<NoiseBand> odd_multiple_bands(int num_ch) {
  if (num_ch == 8)
    return {{256, 0.31218}, {512, 0.18750}, {512, 0.18875}, {1024, 0.06107},
            {256, 0.31342}, {64, 0.31218},  {64, 0.18667},  {128, 0.18757}};
  if (num_ch == 16) return {{256, 0.15593}, {512, 0.28125}, {1024, 0.21732}, {64, 0.28042}};
  return {};
}

// use case 2 on each band, probed at its centre and edges on 16,384 output samples, from a cold
// start or from the exact correction of the mismatches at the centre
void odd_noise_cases(Tb& tb, const std::vector<NoiseBand>& bands, bool from_exact,
                     const char* group) {
  TIC_REQUIRE(!bands.empty(), "no noise band near an odd multiple of fs/%d", 2 * tb.num_ch());
  tb.set_cycle_limit(bands.size() * (kConvergeWords + 100000));
  for (const NoiseBand& b : bands) {
    const double half = 0.5 / b.width;
    AdcModel adc = noise_converter(tb, b.centre - half, b.centre + half);
    const CoefBank exact = exact_correction(adc, b.centre, tb.diff_taps());
    Probing probing;
    probing.foreground = from_exact ? &exact : nullptr;
    probing.words = 16384 / kLanes;
    probing.band = false;
    char input[64];
    std::snprintf(input, sizeof input, "width=fs/%d centre=%.5f", b.width, b.centre);
    converge_and_probe(tb, adc, {b.centre - half, b.centre, b.centre + half}, group, input,
                       probing);
  }
}

// use case 2 from cold on narrow noise near odd multiples (known issue on several bands)
TIC_TEST(est_odd_multiple_noise, TIC_PERF | TIC_CFG_DEFAULT | TIC_CFG_LARGE) {
  odd_noise_cases(tb, odd_multiple_bands(tb.num_ch()), false, "est_odd_multiple_noise");
}

// a converged loop stays converged on narrow noise at an odd multiple, where the beat row must
// not take the band for a tone
TIC_TEST(est_noise_steady, TIC_CFG_DEFAULT | TIC_CFG_LARGE) {
  std::vector<NoiseBand> bands;
  if (tb.num_ch() == 8) bands = {{256, 0.31218}, {512, 0.18750}};
  if (tb.num_ch() == 16) bands = {{256, 0.15593}, {512, 0.28125}};
  odd_noise_cases(tb, bands, true, "est_noise_steady");
}

// the same on bands fs/1024 wide (known issue)
TIC_TEST(est_noise_steady_narrow, TIC_PERF | TIC_CFG_DEFAULT | TIC_CFG_LARGE) {
  std::vector<NoiseBand> bands;
  if (tb.num_ch() == 8) bands = {{1024, 0.06107}};
  if (tb.num_ch() == 16) bands = {{1024, 0.21732}};
  odd_noise_cases(tb, bands, true, "est_noise_steady_narrow");
}

// two tones whose difference, then whose sum, is fs/NUM_CH: the image of one falls on the
// other at every block, so their product reads as a mismatch of that mode
TIC_TEST(est_two_tone_on_mode, TIC_PERF) {
  const double shift = 1.0 / tb.num_ch();
  // clear of the blind bands at every NUM_CH, and both pairs within 0.02 to 0.40 fs
  const double f1 = coherent(0.1017, kFftSamples);
  tb.set_cycle_limit(2 * (kConvergeWords + 400000));
  two_tone_case(tb, f1, f1 + shift, "est_two_tone_on_mode");
  two_tone_case(tb, f1, 2.0 * shift - f1, "est_two_tone_on_mode");
}

// full steps at WIN_LOG2 20, where one window is one epoch: a cold start that settles and
// keeps tracking, then an override in the middle of an epoch, with the spurs checked after
// each of the next two epochs
TIC_TEST(est_full_step_w20, TIC_PERF) {
  const uint64_t window = tb.window_cycles(20);
  // eight waits for an update of up to three windows each, and the start
  tb.set_cycle_limit(32 * window);
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  const double f0 = random_tone(tb);
  adc.add_tone(f0, tone_amplitude(tb.data_w()), 0.3);
  AdcSource src(tb, adc);
  EstSettings est;
  est.kg_cold = 0;
  est.ks_cold = 0;
  LoopCfg loop = spec_loop_cfg(tb.data_w());
  loop.kg = 0;
  loop.ks = 0;
  est_cold_start(tb, 20, &est, &loop);

  // every result swap after the third update must leave the spurs under the target
  auto spur_after_next_update = [&](const char* what) {
    const int before = updates(env);
    const uint64_t limit = tb.cycle() + 3 * window;
    while (updates(env) == before && tb.cycle() < limit) tb.step(1024);
    TIC_REQUIRE(updates(env) > before, "%s: no epoch ended with an update within three windows",
                what);
    // the result swaps in at the next window start
    const size_t swaps = env.swaps.size();
    while (env.swaps.size() == swaps && tb.cycle() < limit) tb.step(1024);
    tb.step(64);
    const SpurResult s = spur_now(tb, f0, "est_full_step_w20");
    figure("est_full_step_w20 %s num_ch=%d f0=%.6f spur_dbfs=%.2f update=%d", what, tb.num_ch(),
           f0, s.worst_dbfs, updates(env));
    return s;
  };
  for (int i = 0; i < 3; ++i) spur_after_next_update("cold");
  for (int i = 0; i < 3; ++i) {
    const SpurResult s = spur_after_next_update("tracking");
    TIC_CHECK(s.ok && s.worst_dbfs < kSpurTarget, "tracking update %d: spur %.2f dBFS (%s)", i,
              s.worst_dbfs, s.line.c_str());
  }
  check_active(tb, env, "est_full_step_w20 tracking");

  // override half way into an epoch
  to_fraction(tb, env, 0.5);
  for (int c = 0; c < tb.num_ch(); ++c) {
    est_write(tb, TIC_REG_FG_OFF(c), static_cast<uint32_t>(tb.rand_int(-2000, 2000)));
    est_write(tb, TIC_REG_FG_GAIN(c), static_cast<uint32_t>(tb.rand_int(-6000, 6000)));
    est_write(tb, TIC_REG_FG_SKEW(c), static_cast<uint32_t>(tb.rand_int(-600, 600)));
  }
  est_write(tb, TIC_REG_APPLY, TIC_APPLY);
  for (int i = 0; i < 2; ++i) {
    const SpurResult s = spur_after_next_update("override");
    TIC_CHECK(s.ok && s.worst_dbfs < kSpurTarget, "epoch %d after the override: spur %.2f dBFS (%s)",
              i + 1, s.worst_dbfs, s.line.c_str());
  }
  check_active(tb, env, "est_full_step_w20 override");
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

// CONVERGED rises only once the spur target is met
void converged_after_target(Tb& tb, unsigned win_log2, const char* name) {
  const uint64_t window = tb.window_cycles(win_log2);
  const uint64_t budget = std::max<uint64_t>(4 * kConvergeWords, 64 * window);
  tb.set_cycle_limit(budget + 400000);
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  const double f0 = random_tone(tb);
  adc.add_tone(f0, tone_amplitude(tb.data_w()), 0.6);
  AdcSource src(tb, adc);
  est_cold_start(tb, win_log2);
  const uint64_t start = tb.cycle();
  uint32_t status = 0;
  while (tb.cycle() < start + budget) {
    tb.step(256);
    status = est_read(tb, TIC_REG_STATUS);
    if (status & TIC_STATUS_CONVERGED) break;
  }
  TIC_REQUIRE(status & TIC_STATUS_CONVERGED, "%s: CONVERGED did not rise within %llu cycles",
              name, static_cast<unsigned long long>(budget));
  TIC_CHECK(env.loop.converged(), "%s: CONVERGED rose, the model has it low", name);
  write_ctrl(tb, TIC_MODE_FROZEN, 7);
  const SpurResult s = spur_now(tb, f0, name);
  figure("%s num_ch=%d win_log2=%u f0=%.6f spur_at_converged_dbfs=%.2f updates=%d cycles=%llu",
         name, tb.num_ch(), win_log2, f0, s.worst_dbfs, updates(env),
         static_cast<unsigned long long>(tb.cycle() - start));
  TIC_CHECK(s.ok && s.worst_dbfs < kSpurTarget, "%s: spur %.2f dBFS when CONVERGED rose", name,
            s.worst_dbfs);
  TIC_CHECK(updates(env) >= static_cast<int>(conv_epochs_of(kEstSchedReset)),
            "%s: CONVERGED after %d gain and skew updates", name, updates(env));
}

TIC_TEST(est_converged_w12, TIC_PERF) { converged_after_target(tb, 12, "est_converged_w12"); }
TIC_TEST(est_converged_w20, TIC_PERF) { converged_after_target(tb, 20, "est_converged_w20"); }

// NUM_CH 4 at the shortest window with the estimator running: every loop run ends within its
// window, so every eligible verdict swaps its result in at the next window start
TIC_TEST(est_short_window_runs, TIC_CFG_SMALL) {
  const uint64_t window = tb.window_cycles(12);
  const int windows = 160;
  tb.set_cycle_limit(windows * window + 200000);
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  adc.add_tone(random_tone(tb), tone_amplitude(tb.data_w()), 0.3);
  AdcSource src(tb, adc);
  // epochs of two blocks, so that several runs solve within the windows checked
  EstSettings est;
  est.est_log2 = 1;
  est.est_cold_log2 = 1;
  est_cold_start(tb, 12, &est);
  int checked = 0;
  uint32_t last_epoch = 0;
  size_t runs_seen = 0;
  bool run_before = false;
  for (int w = 0; w < windows; ++w) {
    to_fraction(tb, env, 0.5);
    const uint32_t epoch = est_read(tb, TIC_REG_EPOCH);
    TIC_CHECK(epoch == env.coef.epoch, "window %d: EPOCH %u, model %u", w, epoch, env.coef.epoch);
    // a run on the verdict early in the window before swapped in at this window's start
    if (run_before && epoch == last_epoch)
      TIC_CHECK(false, "window %d: the loop run of the window before did not swap in", w);
    run_before = env.runs.size() != runs_seen;
    runs_seen = env.runs.size();
    last_epoch = epoch;
    ++checked;
  }
  check_active(tb, env, "est_short_window_runs");
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
  int epoch_runs = 0;
  for (const auto& r : env.runs) epoch_runs += r.ends_epoch && !r.first_epoch ? 1 : 0;
  figure("est_short_window_runs windows=%d runs=%zu epoch_runs=%d updates=%d dropped=%u", checked,
         env.runs.size(), epoch_runs, updates(env), env.spectral.dropped());
  TIC_CHECK(epoch_runs >= 2, "only %d loop runs ended an estimator epoch, so the test saw no solve",
            epoch_runs);
}

// reset values, fields and the illegal CONV_EPOCHS 0
TIC_TEST(est_regs, TIC_ALL) {
  tb.reset(4);
  struct {
    uint32_t addr;
    uint32_t value;
  } const resets[] = {{TIC_REG_EST_CFG, kEstCfgReset},
                      {TIC_REG_EST_SCHED, kEstSchedReset},
                      {TIC_REG_EST_EPOCH, 0},
                      {TIC_REG_EST_USED, 0},
                      {TIC_REG_EST_DROP, 0},
                      {TIC_REG_EST_HELD, 0}};
  for (const auto& r : resets) {
    const uint32_t v = est_read(tb, r.addr);
    TIC_CHECK(v == r.value, "0x%03x reads 0x%08x after reset, expected 0x%08x", r.addr, v,
              r.value);
  }
  TIC_CHECK((est_read(tb, TIC_REG_STICKY_MISC) & TIC_SM_EST_SAT) == 0, "EST_SAT set after reset");

  // every field takes its full range, bits outside the fields read zero
  for (int i = 0; i < 8; ++i) {
    const uint32_t v = static_cast<uint32_t>(tb.rand_bits(32));
    est_write(tb, TIC_REG_EST_CFG, v);
    TIC_CHECK(est_read(tb, TIC_REG_EST_CFG) == (v & kEstCfgMask), "EST_CFG 0x%08x reads 0x%08x",
              v, est_read(tb, TIC_REG_EST_CFG));
    const uint32_t s = static_cast<uint32_t>(tb.rand_bits(32)) | TIC_EST_SCHED_CONV_EPOCHS(1);
    est_write(tb, TIC_REG_EST_SCHED, s);
    TIC_CHECK(est_read(tb, TIC_REG_EST_SCHED) == (s & kEstSchedMask),
              "EST_SCHED 0x%08x reads 0x%08x", s, est_read(tb, TIC_REG_EST_SCHED));
  }

  // CONV_EPOCHS 0 is refused and changes nothing
  const uint32_t before = est_read(tb, TIC_REG_EST_SCHED);
  const ApbResult r = tb.apb_write(TIC_REG_EST_SCHED, before & ~TIC_EST_SCHED_CONV_EPOCHS(0xF));
  TIC_CHECK(r.slverr, "CONV_EPOCHS 0 was accepted");
  TIC_CHECK(est_read(tb, TIC_REG_EST_SCHED) == before, "a refused EST_SCHED write changed it");
  // the same through a byte strobe
  const ApbResult b = tb.apb_write(TIC_REG_EST_SCHED, 0, 0x8);
  TIC_CHECK(b.slverr, "CONV_EPOCHS 0 by a byte write was accepted");

  // the counters are read only
  for (uint32_t a : {TIC_REG_EST_EPOCH, TIC_REG_EST_USED, TIC_REG_EST_DROP, TIC_REG_EST_HELD}) {
    const ApbResult w = tb.apb_write(a, 0xFFFFFFFFu);
    TIC_CHECK(w.slverr, "write to read-only 0x%03x accepted", a);
  }
}

// EST_EPOCH, EST_USED, EST_DROP and EST_HELD against the model while tracking a tone, at a
// window length at which epochs end, then a reset clears them
TIC_TEST(est_counters, TIC_ALL) {
  const unsigned win_log2 = 14;
  const uint64_t window = tb.window_cycles(win_log2);
  const int windows = static_cast<int>(std::max<uint64_t>(8, (uint64_t{1} << 19) / window));
  tb.set_cycle_limit(windows * window + 400000);
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  adc.add_tone(random_tone(tb), tone_amplitude(tb.data_w()), 0.3);
  AdcSource src(tb, adc);
  est_cold_start(tb, win_log2);
  for (int w = 0; w < windows; ++w) {
    char where[48];
    std::snprintf(where, sizeof where, "window %d", w);
    if (!check_counters(tb, env, where)) break;
  }
  figure("est_counters num_ch=%d epochs=%u dropped=%u completions=%llu", tb.num_ch(),
         env.spectral.epochs(), env.spectral.dropped(),
         static_cast<unsigned long long>(env.spectral.completions));
  TIC_CHECK(env.spectral.epochs() >= 2, "the model ended only %u epochs", env.spectral.epochs());
  check_active(tb, env, "est_counters");
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);

  tb.reset(4);
  for (uint32_t a : {TIC_REG_EST_EPOCH, TIC_REG_EST_USED, TIC_REG_EST_DROP, TIC_REG_EST_HELD})
    TIC_CHECK(est_read(tb, a) == 0, "0x%03x not cleared by reset", a);
}

// invalid-gated words and blind blocks drop every block they touch: with one invalid word in
// every 16 slots, or every qualifier block silent, EST_DROP counts every completion. Words
// gated for a tone drop nothing.
TIC_TEST(est_drop_rules, TIC_ALL) {
  const unsigned win_log2 = 14;
  const uint64_t window = tb.window_cycles(win_log2);
  tb.set_cycle_limit(64 * window + 400000);
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  AdcModel dc = adc;
  AdcModel silent = adc;
  adc.add_tone(random_tone(tb), tone_amplitude(tb.data_w()), 0.3);
  dc.add_tone(1.0 / tb.num_ch(), 0.5, 0.4);
  AdcSource src(tb, adc);
  bool bursts = false;
  bool gaps = false;
  src.override_word = [&](uint64_t cycle, Word& w) {
    int32_t codes[AdcModel::kLanes];
    int32_t quiet_codes[AdcModel::kLanes];
    uint16_t ovr = 0;
    uint16_t quiet_ovr = 0;
    dc.next_word(codes, &ovr);
    silent.next_word(quiet_codes, &quiet_ovr);
    if (gaps && cycle % 32 < 16) {
      for (int l = 0; l < kLanes; ++l) w.s[l] = quiet_codes[l];
      w.ovr = quiet_ovr;
      return true;
    }
    if (!bursts || cycle % 48 >= 16) return false;
    for (int l = 0; l < kLanes; ++l) w.s[l] = codes[l];
    w.ovr = ovr;
    return true;
  };
  est_cold_start(tb, win_log2);

  // a clean stretch first, so that the first epoch ends and blocks are used
  tb.step(8 * window);
  check_counters(tb, env, "clean");

  // one invalid word in each capture: every block from now on is gated
  const uint64_t completions0 = env.spectral.completions;
  const uint32_t drop0 = est_read(tb, TIC_REG_EST_DROP);
  const uint64_t gated0 = env.spectral.drop_reason[0];
  // one invalid word in every 16 lands in every capture, wherever the capture falls
  src.gate = [](uint64_t cycle) { return cycle % 16 != 5; };
  tb.step(6 * window);
  check_counters(tb, env, "gated");
  const uint64_t gated_completions = env.spectral.completions - completions0;
  const uint32_t drop1 = est_read(tb, TIC_REG_EST_DROP);
  TIC_CHECK(env.spectral.drop_reason[0] > gated0, "no block was gated in the model");
  TIC_CHECK(drop1 - drop0 >= gated_completions - 2,
            "gated stretch: EST_DROP rose by %u over %llu completions", drop1 - drop0,
            static_cast<unsigned long long>(gated_completions));
  src.gate = nullptr;

  // a tone at fs / NUM_CH on 16 words in every 48 trips a sub-block of every burst, so every
  // capture holds tone-gated words, while the blocks pass on the words left
  tb.step(4 * window);
  auto tripped_dc = [&]() {
    uint64_t n = 0;
    for (const SubBlockVerdict& v : env.stats.sub_blocks) n += (v.reasons & est::kBrToneDc) != 0;
    return n;
  };
  const uint64_t tone_completions0 = env.spectral.completions;
  const uint64_t tone_gated0 = env.spectral.drop_reason[0];
  const uint32_t tone_drop0 = est_read(tb, TIC_REG_EST_DROP);
  const uint64_t tripped0 = tripped_dc();
  bursts = true;
  tb.step(6 * window);
  check_counters(tb, env, "tone-gated");
  bursts = false;
  const uint64_t tone_completions = env.spectral.completions - tone_completions0;
  const uint32_t tone_drops = est_read(tb, TIC_REG_EST_DROP) - tone_drop0;
  const uint64_t tripped = tripped_dc() - tripped0;
  TIC_CHECK(tripped > 0, "no sub-block tripped on the bursts");
  TIC_CHECK(env.spectral.drop_reason[0] == tone_gated0, "the model dropped %llu blocks as gated",
            static_cast<unsigned long long>(env.spectral.drop_reason[0] - tone_gated0));
  figure("est_drop_rules tone_gated num_ch=%d tripped=%llu completions=%llu dropped=%u", tb.num_ch(),
         static_cast<unsigned long long>(tripped), static_cast<unsigned long long>(tone_completions),
         tone_drops);
  TIC_CHECK(2 * tone_drops < tone_completions,
            "tone-gated stretch: EST_DROP rose by %u over %llu completions", tone_drops,
            static_cast<unsigned long long>(tone_completions));

  // the converter without its tone on 16 words in every 32 leaves a quiet sub-block in every
  // capture, while the blocks pass on the tone around it. POW_MIN is raised to 1024^2 so that
  // an offset the loop has not yet removed (64 LSB is 512 in s at DATA_W 10) still counts as
  // quiet.
  est_write(tb, TIC_REG_POW_MIN, 1024 * 1024);
  tb.step(4 * window);
  const uint64_t quiet_completions0 = env.spectral.completions;
  const uint64_t quiet0 = env.spectral.gate_cause[3];
  const uint64_t quiet_blind0 = env.spectral.drop_reason[1];
  const uint32_t quiet_drop0 = est_read(tb, TIC_REG_EST_DROP);
  gaps = true;
  tb.step(6 * window);
  check_counters(tb, env, "quiet");
  gaps = false;
  est_write(tb, TIC_REG_POW_MIN, 64);
  const uint64_t quiet_completions = env.spectral.completions - quiet_completions0;
  const uint64_t quiet_drops = env.spectral.gate_cause[3] - quiet0;
  const uint32_t quiet_dropped = est_read(tb, TIC_REG_EST_DROP) - quiet_drop0;
  figure("est_drop_rules quiet num_ch=%d completions=%llu quiet_drops=%llu dropped=%u",
         tb.num_ch(), static_cast<unsigned long long>(quiet_completions),
         static_cast<unsigned long long>(quiet_drops), quiet_dropped);
  TIC_CHECK(quiet_drops + 3 >= quiet_completions,
            "quiet stretch: %llu quiet drops in the model over %llu completions",
            static_cast<unsigned long long>(quiet_drops),
            static_cast<unsigned long long>(quiet_completions));
  TIC_CHECK(env.spectral.drop_reason[1] == quiet_blind0,
            "quiet stretch: the model found %llu blind blocks",
            static_cast<unsigned long long>(env.spectral.drop_reason[1] - quiet_blind0));

  // both correlation thresholds at zero fail the near-DC or near-fs/2 test of every qualifier
  // block, while the sub-block tests and the word gate do not use them
  tb.step(4 * window);
  const uint64_t completions1 = env.spectral.completions;
  const uint32_t drop2 = est_read(tb, TIC_REG_EST_DROP);
  const uint64_t blind0 = env.spectral.drop_reason[1];
  est_write(tb, TIC_REG_RHO_DC_TH, 0);
  est_write(tb, TIC_REG_RHO_NYQ_TH, 0);
  tb.step(6 * window);
  check_counters(tb, env, "blind");
  const uint64_t blind_completions = env.spectral.completions - completions1;
  const uint32_t drop3 = est_read(tb, TIC_REG_EST_DROP);
  TIC_CHECK(env.spectral.drop_reason[1] > blind0, "no block was blind in the model");
  TIC_CHECK(drop3 - drop2 >= blind_completions - 3,
            "blind stretch: EST_DROP rose by %u over %llu completions", drop3 - drop2,
            static_cast<unsigned long long>(blind_completions));
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

// with the weight floor at its lowest, noise over the whole band leaves every unmasked weight
// at zero, so every mode is held; EST_HELD follows the model
TIC_TEST(est_held_modes, TIC_ALL) {
  const unsigned win_log2 = 14;
  const uint64_t window = tb.window_cycles(win_log2);
  tb.set_cycle_limit(48 * window + 400000);
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  adc.add_noise_band(0.002, 0.498, 0.25, 240);
  AdcSource src(tb, adc);
  EstSettings est;
  est.floor_log2 = 31;
  est_cold_start(tb, win_log2, &est);
  unsigned held_seen = 0;
  for (int w = 0; w < 40; ++w) {
    char where[48];
    std::snprintf(where, sizeof where, "window %d", w);
    if (!check_counters(tb, env, where)) break;
    held_seen |= env.loop.held();
  }
  figure("est_held_modes num_ch=%d epochs=%u held_seen=0x%x", tb.num_ch(), env.spectral.epochs(),
         held_seen);
  TIC_CHECK(held_seen != 0, "the model held no mode, so EST_HELD was not exercised");
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

// output bit for bit against the models with the estimator running: the active bank of every
// swap, the 12-cycle latency of every word (observer), and gain and skew moving only at
// swaps of results from runs that ended an epoch
TIC_TEST(est_track_exact, TIC_ALL) {
  const unsigned win_log2 = 14;
  const uint64_t window = tb.window_cycles(win_log2);
  tb.set_cycle_limit(40 * window + 400000);
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  adc.add_tone(random_tone(tb), tone_amplitude(tb.data_w()), 0.5);
  AdcSource src(tb, adc);
  est_cold_start(tb, win_log2);
  size_t seen = 0;
  int checked = 0;
  int gs_moves = 0;
  CoefBank prev;
  while (checked < 30 && tb.cycle() < 38 * window) {
    tb.step();
    if (env.swaps.size() == seen) continue;
    seen = env.swaps.size();
    const EstEnv::Swap& s = env.swaps.back();
    tb.step(40);
    char where[64];
    std::snprintf(where, sizeof where, "swap %d", checked);
    if (!check_active(tb, env, where)) break;
    const Moves m = moves(s.active, prev, tb.num_ch());
    if (m.gain != 0 || m.skew != 0) {
      ++gs_moves;
      TIC_CHECK(s.kind == CoefModel::kApply || env.coef.last_restart() || checked == 0,
                "%s: gain or skew moved at a swap without an estimator update", where);
    }
    prev = s.active;
    ++checked;
  }
  figure("est_track_exact num_ch=%d swaps=%d gain_skew_moves=%d epochs=%u", tb.num_ch(), checked,
         gs_moves, env.spectral.epochs());
  TIC_CHECK(checked >= 20, "only %d swaps checked", checked);
  TIC_CHECK(gs_moves >= 1, "gain and skew never moved");
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

}  // namespace tic
