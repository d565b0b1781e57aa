#include <algorithm>
#include <cmath>
#include <cstdio>
#include <numeric>
#include <string>
#include <vector>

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

enum Kind { kTone, kSilence, kOvrBursts, kOvrChannel, kPulsed };

struct Blind {
  std::string name;
  double freq;
  Kind kind;
  bool judged_blind;  // no window under it is eligible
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
  if (b.kind == kTone) adc.add_tone(b.freq, tone_amplitude(tb.data_w()), 0.0);
  if (b.kind == kOvrBursts) {
    adc.add_tone(f0, tone_amplitude(tb.data_w()), 0.3);
    // bursts closer together than three blocks, so no block passes with both neighbours
    const uint64_t period = 50 * static_cast<uint64_t>(nc);
    src.override_word = [period](uint64_t cycle, Word& w) {
      if (cycle % period < period / 10) w.ovr = 0xFFFF;
      return true;
    };
  }
  if (b.kind == kOvrChannel) {
    adc.add_tone(f0, tone_amplitude(tb.data_w()), 0.3);
    adc.channel(nc - 1).force_ovr = true;
    adc.commit();
  }
  if (b.kind == kPulsed) {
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
  const uint64_t normal = tb.cycle();
  const size_t epochs = env.epoch_ends.size();

  // results of the last blind windows are swapped in up to two windows later
  for (int w = 0; w < 3; ++w) to_fraction(tb, env, 0.0);

  // eligible blind windows reach gain and skew only at the next epoch end, so wait for its swap
  while (env.epoch_ends.size() == epochs && tb.cycle() - normal < kConvergeWords / 4) tb.step(64);
  TIC_CHECK(env.epoch_ends.size() > epochs, "%s: no estimator epoch ended after the blind input",
            b.name.c_str());
  for (int w = 0; w < 2; ++w) to_fraction(tb, env, 0.0);
  tb.step(64);
  const Moves m = largest_move(env, before, from, nc);
  check_active(tb, env, b.name.c_str());
  figure("hold %s num_ch=%d freq=%.6f judged=%d overrange=%d eligible=%d move_off=%lld "
         "move_gain=%lld move_skew=%lld",
         b.name.c_str(), nc, b.freq, judged - 1, ovr, eligible, static_cast<long long>(m.off),
         static_cast<long long>(m.gain), static_cast<long long>(m.skew));
  TIC_CHECK(judged >= kBlindWindows - 1, "%s: %d blind windows judged", b.name.c_str(),
            judged - 1);
  // the pulsed tone is gated out word by word, and the silence left may still be judged
  if (b.judged_blind && b.kind != kPulsed)
    TIC_CHECK(eligible == 0, "%s: %d of %d blind windows eligible", b.name.c_str(), eligible,
              judged - 1);
  if (b.kind == kOvrBursts || b.kind == kOvrChannel)
    TIC_CHECK(ovr == judged - 1, "%s: overrange in %d of %d blind windows", b.name.c_str(), ovr,
              judged - 1);
  TIC_CHECK(m.off <= kHoldOff && m.gain <= kHoldGain && m.skew <= kHoldSkew,
            "%s: moves off %lld gain %lld skew %lld, limits %lld %lld %lld", b.name.c_str(),
            static_cast<long long>(m.off), static_cast<long long>(m.gain),
            static_cast<long long>(m.skew), static_cast<long long>(kHoldOff),
            static_cast<long long>(kHoldGain), static_cast<long long>(kHoldSkew));

  // spur target again within 2^24 samples of normal input
  SpurResult s = spur_now(tb, f0, std::string("hold_") + b.name);
  uint64_t waited = tb.cycle() - normal;
  while (s.ok && s.worst_dbfs >= kSpurTarget && waited + kFftWords <= kConvergeWords) {
    run_words(tb, std::min(kConvergeWords / 8, kConvergeWords - waited) - kFftWords);
    s = spur_now(tb, f0, std::string("hold_") + b.name);
    waited = tb.cycle() - normal;
  }
  figure("hold %s recovery_spur_dbfs=%.2f after_words=%llu", b.name.c_str(), s.worst_dbfs,
         static_cast<unsigned long long>(waited));
  TIC_CHECK(s.ok && s.worst_dbfs < kSpurTarget, "%s: spur %.2f dBFS after normal input returned",
            b.name.c_str(), s.worst_dbfs);
}

void hold(Tb& tb, const std::vector<Blind>& cases, uint64_t warmup) {
  tb.set_cycle_limit(warmup + cases.size() * (kConvergeWords + 100000));
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  const double f0 = random_mismatch_tone(tb, adc);
  AdcSource src(tb, adc);
  cold_start(tb);
  run_words(tb, warmup);
  const SpurResult s = spur_now(tb, f0, "hold_warmup");
  TIC_REQUIRE(s.ok && s.worst_dbfs < kSpurTarget, "not converged before the blind input: %.2f dBFS",
              s.worst_dbfs);
  for (const Blind& b : cases) blind_case(tb, env, adc, src, b, f0);
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

std::string tone_name(int num, int den) {
  if (num == 0) return "dc";
  const int g = std::gcd(num, den);
  num /= g;
  den /= g;
  return (num == 1 ? std::string() : std::to_string(num)) + "fs" + std::to_string(den);
}

std::vector<Blind> all_blind(int num_ch) {
  std::vector<Blind> list;

  // dc-class tones
  for (int k = 0; 2 * k <= num_ch; ++k)
    list.push_back({tone_name(k, num_ch), static_cast<double>(k) / num_ch, kTone, true});

  // alternating tones, qualified out at NUM_CH 4 and left to the estimator's hold above it
  for (int k = 1; k < num_ch; k += 2)
    list.push_back({tone_name(k, 2 * num_ch), k / (2.0 * num_ch), kTone, num_ch == 4});

  // near dc and fs/2
  list.push_back({"1e-4fs", 1e-4, kTone, true});
  list.push_back({"0.4999fs", 0.4999, kTone, true});
  list.push_back({"0.47fs", 0.47, kTone, true});

  // no signal, clipping
  list.push_back({"silence", -1.0, kSilence, true});
  list.push_back({"ovr_bursts", -1.0, kOvrBursts, true});
  list.push_back({"ovr_one_channel", -1.0, kOvrChannel, true});

  // pulsed tones
  for (int k = 1; 2 * k < num_ch; k += 2)
    list.push_back(
        {tone_name(k, num_ch) + "_pulsed", static_cast<double>(k) / num_ch, kPulsed, true});
  list.push_back({tone_name(1, 2 * num_ch) + "_pulsed", 0.5 / num_ch, kPulsed, num_ch == 4});
  return list;
}

}  // namespace

// use case 4, short: exactly 3 fs/8 after a shortened warm-up
TIC_TEST(hold_short, TIC_CFG_DEFAULT) {
  // gain and skew settle over estimator epochs, so the warm-up is the whole budget
  hold(tb, {{"3fs8", 0.375, kTone, true}}, kConvergeWords);
}

// use case 4, a tone at k fs / 8 that the block tests pass on its duty alone
TIC_TEST(hold_pulsed_tone, TIC_PERF | TIC_CFG_DEFAULT | TIC_CFG_LARGE | TIC_CFG_CUSTOM) {
  hold(tb, {{"fs8_pulsed", 0.125, kPulsed, true}, {"3fs8_pulsed", 0.375, kPulsed, true}},
       kConvergeWords);
}

// use case 4, every blind class
TIC_TEST(hold_all, TIC_PERF) {
  hold(tb, all_blind(tb.num_ch()), kConvergeWords);
}

}  // namespace tic
