#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "est_env.h"
#include "est_usecase.h"
#include "scoreboard.h"
#include "tic_model_dp.h"
#include "tic_regs.h"

namespace tic {

namespace {

// steps to the next window start; the cycle about to be driven starts it
uint64_t next_window(Tb& tb, EstEnv& env) {
  tb.step();
  while (env.head.count() != 0) tb.step();
  return tb.cycle();
}

// steps to a window start unless the cycle about to be driven is one
uint64_t to_window_start(Tb& tb, EstEnv& env) {
  while (env.head.count() != 0) tb.step();
  return tb.cycle();
}

// one CTRL write that completes in cycle t
void ctrl_at(Tb& tb, uint64_t t, unsigned mode, unsigned enables) {
  const ApbResult r =
      tb.apb_write(TIC_REG_CTRL, (mode & 3u) | ((enables & 7u) << 4), 0xF, tb.write_idle_for(t));
  TIC_REQUIRE(!r.slverr && r.cycle == t, "CTRL write completed in cycle %llu, wanted %llu",
              static_cast<unsigned long long>(r.cycle), static_cast<unsigned long long>(t));
}

bool same_bank(const CoefBank& a, const CoefBank& b, int nc) {
  for (int c = 0; c < nc; ++c)
    if (a.off[c] != b.off[c] || a.gain[c] != b.gain[c] || a.skew[c] != b.skew[c]) return false;
  return true;
}

bool same_off(const CoefBank& a, const CoefBank& b, int nc) {
  for (int c = 0; c < nc; ++c)
    if (a.off[c] != b.off[c]) return false;
  return true;
}

// ACT_* against the model, returned for the categorical checks
ActBank act_checked(Tb& tb, EstEnv& env, const char* where) {
  const ActBank a = read_active_bank(tb);
  TIC_CHECK(a.ok, "%s: EPOCH kept changing during the ACT_* reads", where);
  TIC_CHECK(a.epoch == env.coef.epoch, "%s: EPOCH %u, model %u", where, a.epoch, env.coef.epoch);
  int bad = 0;
  for (int c = 0; c < tb.num_ch() && bad < 2; ++c) {
    if (a.bank.off[c] != env.coef.active.off[c] || a.bank.gain[c] != env.coef.active.gain[c] ||
        a.bank.skew[c] != env.coef.active.skew[c]) {
      ++bad;
      TIC_CHECK(false, "%s: ch %d ACT off/gain/skew %lld/%lld/%lld, model %lld/%lld/%lld", where,
                c, static_cast<long long>(a.bank.off[c]), static_cast<long long>(a.bank.gain[c]),
                static_cast<long long>(a.bank.skew[c]),
                static_cast<long long>(env.coef.active.off[c]),
                static_cast<long long>(env.coef.active.gain[c]),
                static_cast<long long>(env.coef.active.skew[c]));
    }
  }
  return a;
}

// what a window start did to the active bank
enum Outcome { kDiscarded, kTakenNoOffset, kTakenFull, kOther };

const char* outcome_name(Outcome o) {
  switch (o) {
    case kDiscarded:
      return "discarded";
    case kTakenNoOffset:
      return "taken without offset";
    case kTakenFull:
      return "taken";
    default:
      return "other";
  }
}

Outcome classify(const ActBank& before, const ActBank& after, int nc) {
  if (after.epoch == before.epoch)
    return same_bank(before.bank, after.bank, nc) ? kDiscarded : kOther;
  if (after.epoch != before.epoch + 1) return kOther;
  return same_off(before.bank, after.bank, nc) ? kTakenNoOffset : kTakenFull;
}

// offsets that keep moving, so every loop result changes ACT_OFF; the rate is per stream sample
void drifting_offsets(AdcModel& adc, double per_window_lsb, uint64_t window_samples) {
  for (int c = 0; c < adc.num_ch(); ++c) {
    const double s = (c % 2 == 0) ? 1.0 : -1.0;
    adc.channel(c).offset_lsb = 18.0 * s;
    adc.channel(c).offset_rate = -s * per_window_lsb / static_cast<double>(window_samples);
  }
  adc.commit();
}

// level in dBFS of the largest offset image, from the channel means of the captured output
double offset_spur_dbfs(const std::vector<int16_t>& samples, int nc) {
  std::vector<double> mean(nc, 0.0);
  for (size_t i = 0; i < samples.size(); ++i) mean[i % nc] += samples[i];
  for (double& m : mean) m /= static_cast<double>(samples.size() / nc);
  double worst = 0.0;
  for (int k = 1; k <= nc / 2; ++k) {
    double re = 0.0;
    double im = 0.0;
    for (int c = 0; c < nc; ++c) {
      re += mean[c] * std::cos(2.0 * M_PI * k * c / nc);
      im -= mean[c] * std::sin(2.0 * M_PI * k * c / nc);
    }
    const double amp = (k == nc / 2 ? 1.0 : 2.0) * std::hypot(re, im) / nc;
    worst = std::max(worst, amp);
  }
  return 20.0 * std::log10(std::max(worst, 1e-9) / 32768.0);
}

}  // namespace

// tones between 0.41 fs and 0.47 fs after convergence: judged near fs/2 above about 0.412 fs,
// the bank holds
TIC_TEST(review_nyquist_side, TIC_PERF | TIC_CFG_DEFAULT) {
  const int nc = tb.num_ch();
  const int tone_windows = 6;
  tb.set_cycle_limit(kConvergeWords + 3 * (tone_windows + 6) * tb.window_cycles(12) + 400000);
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  const double f0 = random_mismatch_tone(tb, adc);
  adc.commit();
  AdcSource src(tb, adc);
  cold_start(tb);
  run_words(tb, kConvergeWords - kFftWords);
  const SpurResult warm = spur_now(tb, f0, "review_nyquist_side");
  TIC_REQUIRE(warm.ok && warm.worst_dbfs < kSpurTarget, "not converged: %.2f dBFS",
              warm.worst_dbfs);

  const double tones[] = {0.47, 0.45, 0.414, 0.41};
  for (const double f : tones) {
    const CoefBank before = env.coef.active;
    const size_t from = env.swaps.size();
    to_fraction(tb, env, 0.95);
    adc.clear_signal();
    adc.add_tone(f, tone_amplitude(tb.data_w()), 0.0);
    adc.commit();
    env.verdicts.clear();

    // every verdict while the tone is present, in STATUS and in the model
    char label[32];
    std::snprintf(label, sizeof label, "%.2f fs", f);
    int judged = 0;
    int nyq = 0;
    int eligible = 0;
    for (int w = 0; w < tone_windows; ++w) {
      const uint64_t end = tb.cycle() + tb.window_cycles(12);
      while (tb.cycle() < end) {
        tb.step();
        if (env.verdicts.empty()) continue;
        WindowVerdict v;
        const uint32_t status = check_verdict(tb, env, label, &v);
        // the first verdict covers the window the tone started in
        if (judged++ == 0) continue;
        if (TIC_STATUS_BLK_REASONS(status) & TIC_BR_RHO_NYQ) ++nyq;
        if (status & TIC_STATUS_ELIGIBLE) ++eligible;
      }
    }
    to_fraction(tb, env, 0.05);
    adc.clear_signal();
    adc.add_tone(f0, tone_amplitude(tb.data_w()), 0.3);
    adc.commit();
    for (int w = 0; w < 3; ++w) to_fraction(tb, env, 0.0);
    tb.step(64);

    const Moves m = largest_move(env, before, from, nc);
    check_active(tb, env, "review_nyquist_side");
    figure("review_nyquist_side num_ch=%d freq=%.3f judged=%d near_fs2=%d eligible=%d "
           "move_off=%lld move_gain=%lld move_skew=%lld",
           nc, f, judged - 1, nyq, eligible, static_cast<long long>(m.off),
           static_cast<long long>(m.gain), static_cast<long long>(m.skew));
    TIC_CHECK(judged >= tone_windows - 1, "%.2f fs: only %d windows judged", f, judged);
    // RHO_NYQ_TH stops tones above about 0.412 fs, so 0.41 fs is judged as normal input
    if (f > 0.412)
      TIC_CHECK(nyq == judged - 1 && eligible == 0,
                "%.2f fs: near fs/2 in %d of %d windows, %d eligible", f, nyq, judged - 1,
                eligible);
    TIC_CHECK(m.off <= kHoldOff && m.gain <= kHoldGain && m.skew <= kHoldSkew,
              "%.2f fs: moves off %lld gain %lld skew %lld, limits %lld %lld %lld", f,
              static_cast<long long>(m.off), static_cast<long long>(m.gain),
              static_cast<long long>(m.skew), static_cast<long long>(kHoldOff),
              static_cast<long long>(kHoldGain), static_cast<long long>(kHoldSkew));
  }
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

// one sub-ADC clips on isolated noise peaks: its flags must not bias its offset
TIC_TEST(review_clipping_channel, TIC_PERF | TIC_CFG_DEFAULT) {
  const int nc = tb.num_ch();
  const int clip_ch = 3 % nc;
  const uint64_t len = tb.window_cycles(12);
  const int settle_windows = 16;
  // the offset loop takes about 32 windows to reach a new value, so those are left out of the
  // average
  const int run_windows = 128;
  const int skip_windows = 32;
  tb.set_cycle_limit((256 + settle_windows + 2 * (run_windows + 4)) * len + 100000);
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  adc.randomize(0.0, 0.005, kSkewRange);
  adc.add_noise_band(0.02, 0.40, 0.15, 200);
  adc.commit();
  AdcSource src(tb, adc);

  // a front-end limiter ahead of each sub-ADC's own offset, so only the +60 LSB channel can
  // reach the top code
  const int32_t top = tb.sample_max();
  std::vector<int32_t> offset(nc);
  std::vector<int32_t> high(nc, top - 47);
  for (int c = 0; c < nc; ++c) offset[c] = c == clip_ch ? 60 : tb.rand_int(-12, 12);
  std::vector<uint64_t> flags(nc, 0);
  src.override_word = [&](uint64_t, Word& w) {
    w.ovr = 0;
    for (int l = 0; l < kLanes; ++l) {
      const int c = l % nc;
      int32_t v = std::max(-(top - 47), std::min(high[c], w.s[l])) + offset[c];
      if (v > top || v < -top - 1) {
        v = std::max(-top - 1, std::min(top, v));
        w.ovr |= static_cast<uint16_t>(1u << l);
        ++flags[c];
      }
      w.s[l] = v;
    }
    return true;
  };

  // converge below the clipping level, then raise the noise with the limiter of the clipping
  // channel at full scale
  cold_start(tb);
  run_words(tb, 256 * len);
  TIC_REQUIRE(est_read(tb, TIC_REG_STICKY_OVR) == 0, "overrange before the level was raised");
  high[clip_ch] = top - offset[clip_ch];
  to_fraction(tb, env, 0.0);
  adc.clear_signal();
  adc.add_noise_band(0.02, 0.40, 0.31, 200);
  adc.commit();
  for (int w = 0; w < settle_windows; ++w) to_fraction(tb, env, 0.0);
  TIC_REQUIRE(est_read(tb, TIC_REG_STICKY_OVR) == 0, "overrange with the limiter at full scale");

  // both runs start from this bank, loaded by an apply, and replay the same noise
  to_fraction(tb, env, 0.5);
  check_active(tb, env, "review_clipping_channel start");
  const CoefBank start = env.coef.active;
  for (int c = 0; c < nc; ++c) {
    est_write(tb, TIC_REG_FG_OFF(c), static_cast<uint32_t>(start.off[c]));
    est_write(tb, TIC_REG_FG_GAIN(c), static_cast<uint32_t>(start.gain[c]));
    est_write(tb, TIC_REG_FG_SKEW(c), static_cast<uint32_t>(start.skew[c]));
  }

  struct Run {
    double mean_off = 0.0;
    double flags_per_window = 0.0;
    uint64_t other_flags = 0;
    int eligible = 0;
    int judged = 0;
    int ovr_blocks = 0;
  };
  // the clean run's limiter stops the clipping channel at the top code, so both runs carry the
  // same codes and differ only in the overrange flags
  const AdcModel replay = adc;
  auto run = [&](bool clip) {
    Run r;
    high[clip_ch] = clip ? top - 47 : top - offset[clip_ch];
    to_fraction(tb, env, 0.5);
    est_write(tb, TIC_REG_APPLY, TIC_APPLY);
    to_fraction(tb, env, 0.0);
    adc = replay;
    for (auto& f : flags) f = 0;
    const uint64_t first_block = env.stats.blocks.empty() ? 0 : env.stats.blocks.back().index + 1;
    env.verdicts.clear();
    int64_t sum = 0;
    for (int w = 0; w < run_windows; ++w) {
      to_fraction(tb, env, 0.5);
      if (w >= skip_windows) sum += static_cast<int32_t>(est_read(tb, TIC_REG_ACT_OFF(clip_ch)));
      to_fraction(tb, env, 0.0);
      while (!env.verdicts.empty()) {
        // the first verdict is of the window the apply ended
        if (r.judged++ > 0 && env.verdicts.front().eligible) ++r.eligible;
        env.verdicts.pop_front();
      }
    }
    for (const BlockVerdict& b : env.stats.blocks)
      if (b.index >= first_block && (b.reasons & est::kBrOvr)) ++r.ovr_blocks;
    tb.step(64);
    check_active(tb, env,
                 clip ? "review_clipping_channel clipped" : "review_clipping_channel clean");
    r.mean_off = static_cast<double>(sum) / (run_windows - skip_windows);
    r.flags_per_window = static_cast<double>(flags[clip_ch]) / run_windows;
    for (int c = 0; c < nc; ++c)
      if (c != clip_ch) r.other_flags += flags[c];
    return r;
  };
  const Run clipped = run(true);
  const Run clean = run(false);

  const double bias = clipped.mean_off - clean.mean_off;
  figure("review_clipping_channel num_ch=%d windows=%d averaged=%d flags_per_window=%.2f "
         "other_flags=%llu ovr_blocks=%d eligible_clipped=%d eligible_clean=%d "
         "mean_off_clipped=%.2f mean_off_clean=%.2f bias_off=%.2f limit=%lld",
         nc, run_windows, run_windows - skip_windows, clipped.flags_per_window,
         static_cast<unsigned long long>(clipped.other_flags + clean.other_flags),
         clipped.ovr_blocks, clipped.eligible, clean.eligible, clipped.mean_off, clean.mean_off,
         bias, static_cast<long long>(kHoldOff));
  TIC_REQUIRE(clipped.other_flags == 0 && clean.other_flags == 0 &&
                  clipped.flags_per_window >= 1.0 && clipped.flags_per_window <= 16.0 &&
                  clean.flags_per_window == 0.0,
              "stimulus: %.2f and %.2f flags per window on the clipping channel, %llu elsewhere",
              clipped.flags_per_window, clean.flags_per_window,
              static_cast<unsigned long long>(clipped.other_flags + clean.other_flags));
  TIC_CHECK(clipped.eligible >= run_windows / 2 && clean.eligible >= run_windows / 2,
            "eligible windows %d clipped, %d clean, of %d", clipped.eligible, clean.eligible,
            run_windows);
  TIC_CHECK(std::fabs(bias) <= static_cast<double>(kHoldOff),
            "offset of channel %d biased by %.2f units by its overrange flags, limit %lld",
            clip_ch, bias, static_cast<long long>(kHoldOff));
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

// tracking through 2 us bursts every 10 us: silent blocks are excluded, the windows stay eligible
TIC_TEST(review_pulsed_windows, TIC_ALL) {
  const unsigned win_log2 = 14;
  const int windows = 8;
  tb.set_cycle_limit((windows + 4) * tb.window_cycles(win_log2) + 20000);
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  // Offsets stay within a power of 16 in s units, a quarter of POW_MIN, so the gaps between
  // bursts are judged silent from the first window. A 2 LSB offset at 10 bits would not be.
  const double quiet_off = std::min(2.0, std::ldexp(0.5, tb.data_w() - 10));
  adc.randomize(quiet_off, kGainRange, kSkewRange);
  const double f0 = random_tone(tb);
  adc.add_tone(f0, tone_amplitude(tb.data_w()), 0.3);
  adc.commit();
  AdcSource src(tb, adc);
  AdcModel quiet(tb.num_ch(), tb.data_w(), tb.seed() + 1);
  set_pulsed(tb, adc, quiet, src);

  cold_start(tb);
  est_write(tb, TIC_REG_WINDOW, win_log2);
  next_window(tb, env);
  next_window(tb, env);
  env.verdicts.clear();
  const uint32_t epoch0 = est_read(tb, TIC_REG_EPOCH);

  int judged = 0;
  int eligible = 0;
  int silent_eligible = 0;
  int status_checked = 0;
  while (judged < windows) {
    tb.step();
    if (env.verdicts.empty()) continue;
    const WindowVerdict v = env.verdicts.front();
    env.verdicts.pop_front();
    ++judged;
    if (v.eligible) ++eligible;
    if (v.eligible && (v.blk_reasons & est::kBrSilence) != 0) ++silent_eligible;

    tb.step(2);
    const uint32_t status = est_read(tb, TIC_REG_STATUS);
    const bool st_eligible = (status & TIC_STATUS_ELIGIBLE) != 0;
    TIC_CHECK(st_eligible == v.eligible, "window %llu: STATUS ELIGIBLE %d, model %d",
              static_cast<unsigned long long>(v.window), st_eligible, v.eligible);
    TIC_CHECK(TIC_STATUS_BLK_REASONS(status) == v.blk_reasons,
              "window %llu: STATUS block reasons 0x%02x, model 0x%02x",
              static_cast<unsigned long long>(v.window), TIC_STATUS_BLK_REASONS(status),
              v.blk_reasons);
    TIC_CHECK(TIC_STATUS_WIN_REASONS(status) == v.win_reasons,
              "window %llu: STATUS window reasons 0x%02x, model 0x%02x",
              static_cast<unsigned long long>(v.window), TIC_STATUS_WIN_REASONS(status),
              v.win_reasons);
    TIC_CHECK((status & TIC_STATUS_VERDICT_SEEN) != 0, "window %llu: VERDICT_SEEN low",
              static_cast<unsigned long long>(v.window));
    ++status_checked;
  }
  next_window(tb, env);
  tb.step(64);
  const uint32_t epoch1 = est_read(tb, TIC_REG_EPOCH);
  check_active(tb, env, "review_pulsed_windows");

  figure("review_pulsed_windows num_ch=%d win_log2=%u judged=%d eligible=%d "
         "eligible_with_silent_blocks=%d swaps=%u",
         tb.num_ch(), win_log2, judged, eligible, silent_eligible, epoch1 - epoch0);
  TIC_CHECK(status_checked == windows, "STATUS checked for %d windows of %d", status_checked,
            windows);
  TIC_CHECK(eligible >= windows - 1, "only %d of %d windows eligible", eligible, windows);
  TIC_CHECK(silent_eligible >= windows - 2,
            "only %d eligible windows had silent blocks excluded", silent_eligible);
  TIC_CHECK(epoch1 - epoch0 >= static_cast<uint32_t>(windows - 2),
            "EPOCH advanced by %u in %d windows", epoch1 - epoch0, windows);
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

// a loop enable cleared before, at, during and after the engine's run
TIC_TEST(review_enable_during_run, TIC_ALL) {
  const int nc = tb.num_ch();
  const uint64_t len = tb.window_cycles(12);
  const uint64_t run = loop_run_cycles(nc);
  tb.set_cycle_limit(160 * len);
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  drifting_offsets(adc, 0.25, tb.window_cycles(12) * kLanes);
  adc.add_tone(random_tone(tb), tone_amplitude(tb.data_w()), 0.4);
  adc.commit();
  AdcSource src(tb, adc);

  // OFF_EN low for two cycles around the engine start: recorded low when the start falls in
  // them, cancelling when they follow it
  const uint64_t verdict = env.verdict_offset();
  const uint64_t start = env.start_offset();
  cold_start(tb);
  for (int w = 0; w < 4; ++w) next_window(tb, env);
  uint64_t s = next_window(tb, env);
  tb.step(len / 2);
  TIC_REQUIRE(!env.runs.empty() && env.runs.back().cycle == s + verdict,
              "no loop run on the verdict of a warm-up window");

  // the ACT_* reads after every window start must end before the first placement
  s = next_window(tb, env);
  ActBank before = read_active_bank(tb);
  const uint64_t reads = tb.cycle() - s;
  TIC_REQUIRE(verdict > reads + 8 && verdict + 60 + run + 200 < len,
              "verdict at %llu of the window, ACT_* reads take %llu cycles",
              static_cast<unsigned long long>(verdict), static_cast<unsigned long long>(reads));
  for (uint64_t t = verdict - 4; t <= verdict + 4; ++t) {
    ctrl_at(tb, s + t, TIC_MODE_TRACKING, 6);
    ctrl_at(tb, s + t + 2, TIC_MODE_TRACKING, 7);
    s = next_window(tb, env);
    const ActBank after = read_active_bank(tb);
    const Outcome got = classify(before, after, nc);
    before = after;
    const Outcome want = t + 2 < start ? kTakenFull : (t < start ? kTakenNoOffset : kDiscarded);
    TIC_CHECK(got == want, "OFF_EN low in cycles %llu and %llu of the window: %s, expected %s",
              static_cast<unsigned long long>(t + 1), static_cast<unsigned long long>(t + 2),
              outcome_name(got), outcome_name(want));
  }

  // RESULT_PENDING rises with o_loop_done, after a short run and after one that ends an epoch
  bool timed[2] = {false, false};
  for (int w = 0; w < 40 && !(timed[0] && timed[1]); ++w) {
    s = next_window(tb, env);
    tb.run_until(s + start + 1);
    if (env.runs.empty() || env.runs.back().cycle != s + verdict) continue;
    const bool ends = env.runs.back().ends_epoch && !env.runs.back().first_epoch;
    if (timed[ends]) continue;
    const uint64_t done = start + loop_run_cycles(nc, ends);
    tb.run_until(s + done - 12);
    int64_t seen = -1;
    while (tb.cycle() < s + done + 24) {
      const ApbResult r = tb.apb_read(TIC_REG_STATUS);
      if (r.data & TIC_STATUS_RESULT_PENDING) {
        seen = static_cast<int64_t>(r.cycle - 1 - s);
        break;
      }
    }
    figure("review_enable_during_run verdict=%llu start=%llu ends_epoch=%d done=%llu "
           "pending_seen=%lld",
           static_cast<unsigned long long>(verdict), static_cast<unsigned long long>(start), ends,
           static_cast<unsigned long long>(done), static_cast<long long>(seen));
    TIC_CHECK(seen >= static_cast<int64_t>(done) && seen <= static_cast<int64_t>(done) + 4,
              "RESULT_PENDING first read high in cycle %lld of the window, done expected in %llu "
              "(run %s an epoch)",
              static_cast<long long>(seen), static_cast<unsigned long long>(done),
              ends ? "ends" : "does not end");
    timed[ends] = true;
  }
  TIC_CHECK(timed[0] && timed[1], "RESULT_PENDING timed after a short run %d, an epoch end %d",
            timed[0], timed[1]);

  // again from reset
  cold_start(tb);
  for (int w = 0; w < 5; ++w) next_window(tb, env);
  struct Case {
    const char* name;
    uint64_t t;     // the clear completes in this cycle of window A
    bool at_done;   // t counts from the o_loop_done cycle of the run in window A
    Outcome first;  // at the start of window B
  };
  const Case cases[] = {
      {"early in the window", 20, false, kTakenNoOffset},
      {"cycle before the start", start - 1, false, kTakenNoOffset},
      {"start cycle", start, false, kDiscarded},
      {"during the run", start + 80, false, kDiscarded},
      {"done cycle", 0, true, kDiscarded},
      {"after done", 1, true, kDiscarded},
      {"late in the window", len - 200, false, kDiscarded},
      {"last cycle of the window", len - 1, false, kDiscarded},
      {"next window start", len, false, kTakenFull},
  };
  for (const Case& k : cases) {
    // window A: the engine runs on the previous window; the clear lands at t
    s = next_window(tb, env);
    ActBank a;
    uint64_t t = k.t;
    const bool read_first = k.at_done || t >= reads + 8;
    if (read_first) a = act_checked(tb, env, k.name);
    if (k.at_done) {
      tb.run_until(s + start + 1);
      TIC_REQUIRE(!env.runs.empty() && env.runs.back().cycle == s + verdict,
                  "%s: no loop run in window A", k.name);
      const bool ends = env.runs.back().ends_epoch && !env.runs.back().first_epoch;
      t += start + loop_run_cycles(nc, ends);
    }
    ctrl_at(tb, s + t, TIC_MODE_TRACKING, 6);
    if (!read_first) a = act_checked(tb, env, k.name);

    // window B: what the start of B took, then the run with OFF_EN clear
    if (tb.cycle() < s + len) tb.run_until(s + len);
    const ActBank b = act_checked(tb, env, k.name);
    const Outcome got = classify(a, b, nc);
    TIC_CHECK(got == k.first, "OFF_EN cleared in cycle %llu (%s): %s at the swap, expected %s",
              static_cast<unsigned long long>(t), k.name, outcome_name(got),
              outcome_name(k.first));
    tb.run_until(s + 2 * len);
    const ActBank c = act_checked(tb, env, k.name);
    const Outcome held = classify(b, c, nc);
    TIC_CHECK(held == kTakenNoOffset, "%s: the run with OFF_EN clear was %s at the next swap",
              k.name, outcome_name(held));

    // window C: enables back before its engine starts
    write_ctrl(tb, TIC_MODE_TRACKING, 7);
    TIC_REQUIRE(tb.cycle() < s + 2 * len + start - 10, "enables restored too late");
  }
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

// foreground gains and skews whose mean removal goes past the clamp
void override_mean_shift(Tb& tb) {
  const int nc = tb.num_ch();
  const uint64_t len = tb.window_cycles(12);
  tb.set_cycle_limit(short_epoch_cycles(tb, 2) + 10 * len);
  Scoreboard sb(tb);
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  adc.zero_mismatch();
  const double f0 = random_tone(tb);
  adc.add_tone(f0, tone_amplitude(tb.data_w()), 0.6);
  adc.commit();
  AdcSource src(tb, adc);

  // mean removal puts the last channel near -(2 - 2/NUM_CH) times its foreground value, and
  // the foreground is chosen to land it about 17% and 40% past the gain and skew clamps
  const double shift = 2.0 - 2.0 / nc;
  const int32_t gain_fg = static_cast<int32_t>(std::lround(1.1667 * TIC_GAIN_CLAMP / shift));
  const int32_t skew_fg = static_cast<int32_t>(std::lround(1.4 * TIC_SKEW_CLAMP / shift));
  // the smallest gain and skew steps from the first update keep its result close to the
  // mean-shifted foreground
  tb.reset(4);
  LoopCfg cfg = spec_loop_cfg(tb.data_w());
  cfg.kg = 15;
  cfg.ks = 15;
  write_loop_cfg(tb, cfg);
  short_epochs(tb, 1, 0, conv_epochs_of(kEstSchedReset));
  for (int c = 0; c < nc; ++c) {
    const int32_t sign = c == nc - 1 ? -1 : 1;
    est_write(tb, TIC_REG_FG_GAIN(c), static_cast<uint32_t>(sign * gain_fg) & 0xFFFFu);
    est_write(tb, TIC_REG_FG_SKEW(c), static_cast<uint32_t>(sign * skew_fg) & 0x1FFFu);
  }
  est_write(tb, TIC_REG_APPLY, TIC_APPLY);
  write_ctrl(tb, TIC_MODE_TRACKING, 7);

  // the first loop result with a gain and skew update
  const uint64_t limit = tb.cycle() + short_epoch_cycles(tb, 2);
  auto updated = [&env]() {
    return !env.swaps.empty() && env.swaps.back().kind == CoefModel::kResult &&
           env.swaps.back().restart;
  };
  while (tb.cycle() < limit && !updated()) tb.step();
  TIC_REQUIRE(updated(), "no gain and skew update swapped in within %llu cycles",
              static_cast<unsigned long long>(limit));
  tb.step(8);
  const ActBank a = act_checked(tb, env, "first loop swap");

  const double gain_expect = -gain_fg * shift;
  const double skew_expect = -skew_fg * shift;
  const int64_t gain_last = a.bank.gain[nc - 1];
  const int64_t skew_last = a.bank.skew[nc - 1];
  figure("review_override_mean_shift num_ch=%d act_gain_last=%lld expect_about=%.0f "
         "act_skew_last=%lld expect_about=%.0f",
         nc, static_cast<long long>(gain_last), gain_expect, static_cast<long long>(skew_last),
         skew_expect);
  TIC_CHECK(std::fabs(gain_last - gain_expect) < 0.02 * std::fabs(gain_expect),
            "last channel ACT_GAIN %lld, about %.0f expected", static_cast<long long>(gain_last),
            gain_expect);
  TIC_CHECK(std::fabs(skew_last - skew_expect) < 0.03 * std::fabs(skew_expect),
            "last channel ACT_SKEW %lld, about %.0f expected", static_cast<long long>(skew_last),
            skew_expect);
  TIC_CHECK(gain_last < -TIC_GAIN_CLAMP && skew_last < -TIC_SKEW_CLAMP,
            "the last channel did not go past the clamps (%lld, %lld)",
            static_cast<long long>(gain_last), static_cast<long long>(skew_last));
  const uint32_t raw_gain = est_read(tb, TIC_REG_ACT_GAIN(nc - 1));
  const uint32_t raw_skew = est_read(tb, TIC_REG_ACT_SKEW(nc - 1));
  TIC_CHECK((raw_gain >> 15) == 0x1FFFFu && (raw_skew >> 12) == 0xFFFFFu,
            "ACT_GAIN 0x%08x, ACT_SKEW 0x%08x of the last channel not sign-extended", raw_gain,
            raw_skew);

  // datapath model on the active bank over the next window
  sb.model().set_active(CoefSet(a.bank, nc), a.epoch);
  write_ctrl(tb, TIC_MODE_FROZEN, 7);
  const uint64_t compared = sb.data_compared();
  const uint64_t mismatches = sb.mismatches();
  tb.step(len);
  const ActBank b = act_checked(tb, env, "after a frozen window");
  TIC_CHECK(b.epoch == a.epoch, "EPOCH moved while frozen");
  figure("review_override_mean_shift num_ch=%d words_compared=%llu mismatches=%llu", nc,
         static_cast<unsigned long long>(sb.data_compared() - compared),
         static_cast<unsigned long long>(sb.mismatches() - mismatches));
  TIC_CHECK(sb.data_compared() - compared >= len - 64, "only %llu words compared",
            static_cast<unsigned long long>(sb.data_compared() - compared));
  TIC_CHECK(sb.mismatches() == mismatches, "%llu output mismatches against the datapath model",
            static_cast<unsigned long long>(sb.mismatches() - mismatches));
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

TIC_TEST(review_override_mean_shift, TIC_ALL) { override_mean_shift(tb); }

// CONV_OFF at its reset value: CONVERGED rises with the offset image as far below the target as
// at DATA_W 12
TIC_TEST(review_conv_off_scale, TIC_PERF) {
  const int nc = tb.num_ch();
  const double offset_image_limit = -78.0;
  tb.set_cycle_limit(kConvergeWords + 400000);
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  const double f0 = random_mismatch_tone(tb, adc);
  adc.commit();
  AdcSource src(tb, adc);

  // every loop register at its reset value
  tb.reset(4);
  const uint32_t conv_off = est_read(tb, TIC_REG_CONV_OFF);
  TIC_CHECK(conv_off == conv_off_reset(tb.data_w()) && conv_off == env.loop_cfg().conv_off,
            "CONV_OFF reads %u, reset value %u", conv_off, conv_off_reset(tb.data_w()));
  write_ctrl(tb, TIC_MODE_TRACKING, 7);
  const uint64_t start = tb.cycle();
  while (!env.loop.converged() && tb.cycle() < start + kConvergeWords) tb.step();
  TIC_REQUIRE(env.loop.converged(), "CONVERGED did not rise in the model within %llu words",
              static_cast<unsigned long long>(kConvergeWords));
  const uint64_t rise_window = env.runs.back().window;

  // the result of the quiet run is swapped in at the next window start
  next_window(tb, env);
  tb.step(kLatency + 4);
  TIC_CHECK((est_read(tb, TIC_REG_STATUS) & TIC_STATUS_CONVERGED) != 0,
            "CONVERGED low after the model's run of window %llu",
            static_cast<unsigned long long>(rise_window));
  check_active(tb, env, "review_conv_off_scale");
  const std::vector<int16_t> samples = capture_output(tb, kFftWords);
  const SpurResult s = measure_spur(tb, samples, f0, "review_conv_off_scale");
  const double off_dbfs = offset_spur_dbfs(samples, nc);
  figure("review_conv_off_scale num_ch=%d data_w=%d conv_off=%u f0=%.6f rise_window=%llu "
         "offset_image_dbfs=%.2f spur_dbfs=%.2f",
         nc, tb.data_w(), conv_off, f0, static_cast<unsigned long long>(rise_window), off_dbfs,
         s.worst_dbfs);
  TIC_CHECK(off_dbfs < offset_image_limit, "offset image %.2f dBFS when CONVERGED rose, limit %.1f",
            off_dbfs, offset_image_limit);
  TIC_CHECK(s.ok && s.worst_dbfs < kSpurTarget, "spur %.2f dBFS when CONVERGED rose",
            s.worst_dbfs);
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}



// CTRL written every other cycle from the verdict to the next window start, with one write per
// window that clears or sets an enable, freezes or bypasses, or a toggle of an enable the
// engine did not record through the whole run; the model decides every outcome
TIC_TEST(review_ctrl_after_verdict, TIC_ALL) {
  const int nc = tb.num_ch();
  const uint64_t len = tb.window_cycles(12);
  EstEnv env(tb);
  const uint64_t verdict = env.verdict_offset();
  const uint64_t start = env.start_offset();
  const uint64_t done = start + loop_run_cycles(nc);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  drifting_offsets(adc, 0.25, len * kLanes);
  adc.add_tone(random_tone(tb), tone_amplitude(tb.data_w()), 0.4);
  adc.commit();
  AdcSource src(tb, adc);

  enum Kind { kClear, kSet, kToggle, kFrozen, kBypass };
  struct Case {
    uint64_t at;
    Kind kind;
  };
  std::vector<Case> cases;
  for (uint64_t d = verdict - 2; d <= start + 3; ++d) {
    cases.push_back({d, kClear});
    cases.push_back({d, kSet});
  }
  cases.push_back({start, kToggle});
  cases.push_back({start, kToggle});
  const Kind later[] = {kClear, kFrozen, kBypass};
  int n = 0;
  for (uint64_t d = start + 4; d < len; d += (len - start) / 12)
    cases.push_back({d, later[n++ % 3]});
  for (uint64_t d : {done - 1, done, done + 1, len - 2, len - 1}) {
    cases.push_back({d, kClear});
    cases.push_back({d, kFrozen});
  }
  tb.set_cycle_limit((3 * cases.size() + 8) * len + 20000);

  cold_start(tb);
  for (int w = 0; w < 3; ++w) next_window(tb, env);
  std::vector<bool> covered(len, false);
  uint64_t writes = 0;
  int phase = 0;
  for (const Case& k : cases) {
    const uint64_t s = to_window_start(tb, env);
    tb.step(kLatency);
    check_active(tb, env, "review_ctrl_after_verdict");

    // the enables the engine will record: all, or all but a spare one
    const unsigned spare = 1u << tb.rand_int(0, 2);
    unsigned en = (k.kind == kSet || k.kind == kToggle) ? 7u & ~spare : 7u;
    unsigned mode = TIC_MODE_TRACKING;
    write_ctrl(tb, mode, en);
    TIC_REQUIRE(tb.cycle() + 2 < s + verdict - 2, "set-up writes ran past the verdict");

    std::vector<uint64_t> at;
    for (uint64_t o = verdict - 2 + phase; o < len; o += 2)
      if (k.kind == kToggle || o + 1 < k.at || o > k.at + 1) at.push_back(o);
    if (k.kind != kToggle) at.push_back(k.at);
    std::sort(at.begin(), at.end());
    phase ^= 1;
    for (uint64_t o : at) {
      if (o == k.at && k.kind == kClear) en &= ~static_cast<unsigned>(tb.rand_int(1, 7));
      if (o == k.at && k.kind == kSet) en |= spare;
      if (o == k.at && k.kind == kFrozen) mode = TIC_MODE_FROZEN;
      if (o == k.at && k.kind == kBypass) mode = TIC_MODE_BYPASS;
      if (k.kind == kToggle && o >= start) en ^= spare;
      ctrl_at(tb, s + o, mode, en);
      covered[o] = true;
      ++writes;
    }

    // after a freeze or bypass the next windows are not eligible
    if (mode != TIC_MODE_TRACKING) {
      to_window_start(tb, env);
      tb.step(2);
      write_ctrl(tb, TIC_MODE_TRACKING, 7);
      next_window(tb, env);
      next_window(tb, env);
    }
  }
  to_window_start(tb, env);
  tb.step(kLatency);
  check_active(tb, env, "review_ctrl_after_verdict end");

  int missed = 0;
  for (uint64_t o = verdict - 2; o < len; ++o) missed += covered[o] ? 0 : 1;
  int results = 0;
  for (const auto& w : env.swaps) results += w.kind == CoefModel::kResult ? 1 : 0;
  figure("review_ctrl_after_verdict num_ch=%d verdict=%llu start=%llu done=%llu cases=%zu "
         "writes=%llu runs=%zu results_taken=%d offsets_missed=%d",
         nc, static_cast<unsigned long long>(verdict), static_cast<unsigned long long>(start),
         static_cast<unsigned long long>(done), cases.size(),
         static_cast<unsigned long long>(writes), env.runs.size(), results, missed);
  TIC_CHECK(missed == 0, "%d offsets from the verdict to the window end had no CTRL write", missed);
  TIC_CHECK(results > 0 && static_cast<size_t>(results) < env.runs.size(),
            "%d of %zu results taken, both outcomes expected", results, env.runs.size());
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}


// cold start on a tone between 0.40 fs and 0.412 fs: no block is judged near fs/2 and the spur
// target is met
TIC_TEST(review_nyquist_edge, TIC_PERF) {
  const double tones[] = {0.401, 0.4105};
  tb.set_cycle_limit(2 * (kConvergeWords + 200000));
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  AdcSource src(tb, adc);
  for (const double f : tones) {
    const double f0 = coherent(f, kFftSamples);
    adc.randomize(kOffsetRange, kGainRange, kSkewRange);
    adc.clear_signal();
    adc.add_tone(f0, tone_amplitude(tb.data_w()), 0.7);
    cold_start(tb);
    run_words(tb, kConvergeWords - kFftWords);
    const SpurResult sp = spur_now(tb, f0, "review_nyquist_edge");
    int judged = 0;
    int near_fs2 = 0;
    int eligible = 0;
    for (const WindowVerdict& v : env.verdicts) {
      ++judged;
      if (v.blk_reasons & est::kBrRhoNyq) ++near_fs2;
      if (v.eligible) ++eligible;
    }
    env.verdicts.clear();
    const uint32_t status = est_read(tb, TIC_REG_STATUS);
    check_active(tb, env, "review_nyquist_edge");
    figure("review_nyquist_edge num_ch=%d data_w=%d f0=%.6f spur_dbfs=%.2f judged=%d "
           "near_fs2=%d eligible=%d",
           tb.num_ch(), tb.data_w(), f0, sp.worst_dbfs, judged, near_fs2, eligible);
    TIC_CHECK(near_fs2 == 0 && (TIC_STATUS_BLK_REASONS(status) & TIC_BR_RHO_NYQ) == 0,
              "%.4f fs: near fs/2 in %d of %d windows, STATUS 0x%08x", f0, near_fs2, judged,
              status);
    TIC_CHECK(eligible >= judged - 2, "%.4f fs: only %d of %d windows eligible", f0, eligible,
              judged);
    TIC_CHECK(sp.ok && sp.worst_dbfs < kSpurTarget, "%.4f fs: spur %.2f dBFS after a cold start",
              f0, sp.worst_dbfs);
  }
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

}  // namespace tic
