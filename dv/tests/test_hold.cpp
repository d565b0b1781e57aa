#include <cmath>
#include <cstdio>
#include <string>

#include "est_env.h"
#include "est_usecase.h"
#include "tic_regs.h"

namespace tic {

namespace {

// 1% of the requirement's ranges, in register units
constexpr int64_t kHoldOff = 82;
constexpr int64_t kHoldGain = 157;
constexpr int64_t kHoldSkew = 13;
constexpr int kBlindWindows = 6;
// a tone on for 24 words in every 128, silence between
constexpr uint64_t kPulsePeriod = 128;
constexpr uint64_t kPulseOn = 24;

struct Blind {
  const char* name;
  double freq;  // negative for the classes below
  int kind;     // 0 tone, 1 silence, 2 overrange bursts, 3 overrange on one sub-ADC, 4 pulsed tone
};

// one blind class: converged tone, blind input from 95% of a window to 5% of a
// later one, then the tone again
void blind_case(Tb& tb, EstEnv& env, AdcModel& adc, AdcSource& src, const Blind& b, double f0) {
  const int nc = tb.num_ch();
  const CoefBank before = env.coef.active;
  const size_t from = env.swaps.size();
  AdcModel burst(nc, tb.data_w(), tb.seed() + 2);

  to_fraction(tb, env, 0.95);
  adc.clear_signal();
  if (b.kind == 0) adc.add_tone(b.freq, tone_amplitude(tb.data_w()), 0.0);
  if (b.kind == 2) {
    adc.add_tone(f0, tone_amplitude(tb.data_w()), 0.3);
    src.override_word = [](uint64_t cycle, Word& w) {
      if (cycle % 400 < 40) w.ovr = 0xFFFF;
      return true;
    };
  }
  if (b.kind == 3) {
    adc.add_tone(f0, tone_amplitude(tb.data_w()), 0.3);
    adc.channel(nc - 1).force_ovr = true;
    adc.commit();
  }
  if (b.kind == 4) {
    for (int c = 0; c < nc; ++c) burst.channel(c) = adc.channel(c);
    burst.add_tone(b.freq, tone_amplitude(tb.data_w()), 0.0);
    src.override_word = [&burst](uint64_t cycle, Word& w) {
      int32_t codes[AdcModel::kLanes];
      uint16_t ovr = 0;
      burst.next_word(codes, &ovr);
      if (cycle % kPulsePeriod >= kPulseOn) return false;
      for (int l = 0; l < kLanes; ++l) w.s[l] = codes[l];
      w.ovr = ovr;
      return true;
    };
  }
  // every window wholly under the blind input is judged blind, in STATUS and in the model
  env.verdicts.clear();
  int judged = 0;
  int ovr = 0;
  int eligible = 0;
  const uint64_t end =
      tb.cycle() + env.head.length() - env.head.count() + (kBlindWindows - 1) * env.head.length();
  while (tb.cycle() < end) {
    tb.step();
    if (env.verdicts.empty()) continue;
    WindowVerdict v;
    check_verdict(tb, env, b.name, &v);
    // the first verdict covers the window the blind input started in
    if (judged++ == 0) continue;
    if (v.blk_reasons & est::kBrOvr) ++ovr;
    if (v.eligible) ++eligible;
  }
  while (env.head.count() != 0) tb.step();
  to_fraction(tb, env, 0.05);
  src.override_word = nullptr;
  adc.channel(nc - 1).force_ovr = false;
  adc.clear_signal();
  adc.add_tone(f0, tone_amplitude(tb.data_w()), 0.3);

  // results of the last blind windows are swapped in up to two windows later
  for (int w = 0; w < 3; ++w) to_fraction(tb, env, 0.0);
  tb.step(64);
  const Moves m = largest_move(env, before, from, nc);
  check_active(tb, env, b.name);
  figure("hold %s num_ch=%d freq=%.6f judged=%d overrange=%d eligible=%d move_off=%lld "
         "move_gain=%lld move_skew=%lld",
         b.name, nc, b.freq, judged - 1, ovr, eligible, static_cast<long long>(m.off),
         static_cast<long long>(m.gain), static_cast<long long>(m.skew));
  // the pulsed tone is gated out word by word, and the silence left may still be judged
  TIC_CHECK(judged >= kBlindWindows - 1 && (eligible == 0 || b.kind == 4),
            "%s: %d of %d blind windows eligible", b.name, eligible, judged - 1);
  if (b.kind == 2 || b.kind == 3)
    TIC_CHECK(ovr == judged - 1, "%s: overrange in %d of %d blind windows", b.name, ovr,
              judged - 1);
  TIC_CHECK(m.off <= kHoldOff && m.gain <= kHoldGain && m.skew <= kHoldSkew,
            "%s: moves off %lld gain %lld skew %lld, limits %lld %lld %lld", b.name,
            static_cast<long long>(m.off), static_cast<long long>(m.gain),
            static_cast<long long>(m.skew), static_cast<long long>(kHoldOff),
            static_cast<long long>(kHoldGain), static_cast<long long>(kHoldSkew));

  // spur target again within 2^24 samples of normal input
  SpurResult s = spur_now(tb, f0, std::string("hold_") + b.name);
  uint64_t waited = 3 * env.head.length() + kFftWords;
  while (s.ok && s.worst_dbfs >= kSpurTarget && waited + kFftWords <= kConvergeWords) {
    const uint64_t chunk = kConvergeWords / 8;
    run_words(tb, chunk - kFftWords);
    s = spur_now(tb, f0, std::string("hold_") + b.name);
    waited += chunk;
  }
  figure("hold %s recovery_spur_dbfs=%.2f after_words=%llu", b.name, s.worst_dbfs,
         static_cast<unsigned long long>(waited));
  TIC_CHECK(s.ok && s.worst_dbfs < kSpurTarget, "%s: spur %.2f dBFS after normal input returned",
            b.name, s.worst_dbfs);
}

void hold(Tb& tb, const Blind* cases, int count, uint64_t warmup) {
  tb.set_cycle_limit(warmup + static_cast<uint64_t>(count) * (kConvergeWords + 100000));
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  const double f0 = random_mismatch_tone(tb, adc);
  AdcSource src(tb, adc);
  cold_start(tb);
  run_words(tb, warmup);
  const SpurResult s = spur_now(tb, f0, "hold_warmup");
  TIC_REQUIRE(s.ok && s.worst_dbfs < kSpurTarget, "not converged before the blind input: %.2f dBFS",
              s.worst_dbfs);
  for (int i = 0; i < count; ++i) blind_case(tb, env, adc, src, cases[i], f0);
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

const Blind kAllBlind[] = {
    {"dc", 0.0, 0},
    {"fs8", 0.125, 0},
    {"fs4", 0.25, 0},
    {"3fs8", 0.375, 0},
    {"fs2", 0.5, 0},
    {"fs16", 0.0625, 0},
    {"3fs16", 0.1875, 0},
    {"5fs16", 0.3125, 0},
    {"7fs16", 0.4375, 0},
    {"1e-4fs", 1e-4, 0},
    {"0.4999fs", 0.4999, 0},
    {"0.47fs", 0.47, 0},
    {"silence", -1.0, 1},
    {"ovr_bursts", -1.0, 2},
    {"ovr_one_channel", -1.0, 3},
    {"fs8_pulsed", 0.125, 4},
    {"3fs8_pulsed", 0.375, 4},
    {"fs16_pulsed", 0.0625, 4},
};

}  // namespace

// use case 4, short: exactly 3 fs/8 after a shortened warm-up
TIC_TEST(hold_short, TIC_CFG_DEFAULT) {
  const Blind one[] = {{"3fs8", 0.375, 0}};
  // gain and skew settle over estimator epochs, so the warm-up is the whole budget
  hold(tb, one, 1, kConvergeWords);
}

// use case 4, a tone at k fs / 8 that the block tests pass on its duty alone
TIC_TEST(hold_pulsed_tone, TIC_PERF | TIC_CFG_DEFAULT | TIC_CFG_LARGE | TIC_CFG_CUSTOM) {
  const Blind pulsed[] = {{"fs8_pulsed", 0.125, 4}, {"3fs8_pulsed", 0.375, 4}};
  hold(tb, pulsed, 2, kConvergeWords);
}

// use case 4, every blind class
TIC_TEST(hold_all, TIC_PERF) {
  hold(tb, kAllBlind, static_cast<int>(sizeof kAllBlind / sizeof kAllBlind[0]), kConvergeWords);
}

}  // namespace tic
