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
    list.push_back({tone_name(k, num_ch), static_cast<double>(k) / num_ch, kBlindTone, true});

  // alternating tones, qualified out at NUM_CH 4 and left to the estimator's hold above it
  for (int k = 1; k < num_ch; k += 2)
    list.push_back({tone_name(k, 2 * num_ch), k / (2.0 * num_ch), kBlindTone, num_ch == 4});

  // near dc and fs/2
  list.push_back({"1e-4fs", 1e-4, kBlindTone, true});
  list.push_back({"0.4999fs", 0.4999, kBlindTone, true});
  list.push_back({"0.47fs", 0.47, kBlindTone, true});

  // no signal, clipping
  list.push_back({"silence", -1.0, kBlindSilence, true});
  list.push_back({"ovr_bursts", -1.0, kBlindOvrBursts, true});
  list.push_back({"ovr_one_channel", -1.0, kBlindOvrChannel, true});

  // pulsed tones
  for (int k = 1; 2 * k < num_ch; k += 2)
    list.push_back(
        {tone_name(k, num_ch) + "_pulsed", static_cast<double>(k) / num_ch, kBlindPulsed, true});
  list.push_back({tone_name(1, 2 * num_ch) + "_pulsed", 0.5 / num_ch, kBlindPulsed, num_ch == 4});
  return list;
}

}  // namespace

// use case 4, short: exactly 3 fs/8 after a shortened warm-up
TIC_TEST(hold_short, TIC_CFG_DEFAULT) {
  // gain and skew settle over estimator epochs, so the warm-up is the whole budget
  hold_blind(tb, {{"3fs8", 0.375, kBlindTone, true}}, kConvergeWords);
}

// use case 4, a tone at k fs / 8 that the block tests pass on its duty alone
TIC_TEST(hold_pulsed_tone, TIC_PERF | TIC_CFG_DEFAULT | TIC_CFG_LARGE | TIC_CFG_CUSTOM) {
  hold_blind(tb, {{"fs8_pulsed", 0.125, kBlindPulsed, true},
                  {"3fs8_pulsed", 0.375, kBlindPulsed, true}},
             kConvergeWords);
}

// use case 4, every blind class
TIC_TEST(hold_all, TIC_PERF) {
  hold_blind(tb, all_blind(tb.num_ch()), kConvergeWords);
}

namespace {

// a steady tone near a multiple of fs / NUM_CH, or of fs/8 at NUM_CH 4
struct EdgeTone {
  double centre;
  double offset;
  double freq() const { return centre + offset; }
};

// steady tones inside the edge of a blind band, per NUM_CH
std::vector<EdgeTone> edge_tones(int num_ch) {
  if (num_ch == 4) return {{0.125, -0.00387}, {0.125, -0.00372}, {0.125, 0.00354}};
  if (num_ch == 8) return {{0.25, 0.246426 - 0.25}};
  return {{0.0625, 0.00383}};
}

// a tone the given distance from the centre of an edge tone, on its side
double at_distance(const EdgeTone& e, double distance) {
  return e.centre + std::copysign(distance, e.offset);
}

// the odd FFT bin nearest a tone the given distance out, moved outward while it is nearer
// than kUseCase2Distance
double odd_bin_outside(const EdgeTone& e, double distance) {
  const double bin = 1.0 / static_cast<double>(kFftSamples);
  double f = coherent(at_distance(e, distance), kFftSamples);
  while (std::fabs(f - e.centre) < kUseCase2Distance) f += std::copysign(2.0 * bin, e.offset);
  return f;
}

// offsets within 40 LSB, gains within 2% and skews within 0.4% of a sample period, the last
// two of zero mean
void draw_edge_mismatch(AdcModel& adc) {
  const int nc = adc.num_ch();
  adc.randomize(40.0, 0.02, 0.004);
  double gain_mean = 0.0;
  double skew_mean = 0.0;
  for (int c = 0; c < nc; ++c) {
    gain_mean += adc.channel(c).gain / nc;
    skew_mean += adc.channel(c).skew / nc;
  }
  double gain_peak = 0.0;
  double skew_peak = 0.0;
  for (int c = 0; c < nc; ++c) {
    adc.channel(c).gain -= gain_mean;
    adc.channel(c).skew -= skew_mean;
    gain_peak = std::max(gain_peak, std::fabs(adc.channel(c).gain));
    skew_peak = std::max(skew_peak, std::fabs(adc.channel(c).skew));
  }
  for (int c = 0; c < nc; ++c) {
    if (gain_peak > 0.02) adc.channel(c).gain *= 0.02 / gain_peak;
    if (skew_peak > 0.004) adc.channel(c).skew *= 0.004 / skew_peak;
  }
  adc.set_thermal_noise(0.5);
  adc.commit();
}

// moves of the active bank from the exact correction, read over APB in every window of 2^24
// aggregate samples after the correction is written
void hold_at_edge(Tb& tb, double f, const char* name) {
  const int nc = tb.num_ch();
  const uint64_t words = kConvergeWords;
  tb.set_cycle_limit(tb.cycle() + words + 4 * tb.window_cycles(12) + 200000);
  EstEnv env(tb);
  AdcModel adc(nc, tb.data_w(), tb.seed() ^ static_cast<uint64_t>(f * 1e9));
  draw_edge_mismatch(adc);
  adc.add_tone(f, 0.89, 2.0 * M_PI * adc.uniform());
  const CoefBank exact = exact_correction(adc, f, tb.diff_taps());
  AdcSource src(tb, adc);

  tb.reset(4);
  apply_foreground(tb, exact);
  write_ctrl(tb, TIC_MODE_TRACKING, 7);
  const uint64_t start = tb.cycle();

  // a swap happens only at a window start, so one read per window sees every bank
  Moves worst;
  int reads = 0;
  bool over = false;
  int model_misses = 0;
  while (tb.cycle() - start < words) {
    to_fraction(tb, env, 0.3);
    const ActBank a = read_active_bank(tb);
    TIC_CHECK(a.ok, "%s: EPOCH kept changing during the ACT_* reads", name);
    if (a.epoch == 0) continue;
    const Moves m = moves(a.bank, exact, nc);
    widen(worst, m);
    if (!over && (m.off > kHoldOff || m.gain > kHoldGain || m.skew > kHoldSkew)) {
      over = true;
      figure("hold_band_edge %s num_ch=%d freq=%.6f first_over_read=%d epoch=%u "
             "act_off=%lld,%lld,%lld move_off=%lld move_gain=%lld move_skew=%lld",
             name, nc, f, reads, a.epoch, static_cast<long long>(a.bank.off[0]),
             static_cast<long long>(a.bank.off[1]), static_cast<long long>(a.bank.off[2]),
             static_cast<long long>(m.off), static_cast<long long>(m.gain),
             static_cast<long long>(m.skew));
    }
    const Moves model = moves(a.bank, env.coef.active, nc);
    if (a.epoch != env.coef.epoch || model.off != 0 || model.gain != 0 || model.skew != 0)
      ++model_misses;
    ++reads;
  }

  int judged = 0;
  int eligible = 0;
  uint32_t fewest = UINT32_MAX;
  uint32_t most = 0;
  unsigned reasons = 0;
  for (const WindowVerdict& v : env.verdicts) {
    ++judged;
    reasons |= v.blk_reasons;
    if (!v.eligible) continue;
    ++eligible;
    fewest = std::min(fewest, v.snap.cnt);
    most = std::max(most, v.snap.cnt);
  }
  const SpurResult s = spur_now(tb, f, std::string("hold_band_edge_") + name);
  check_active(tb, env, name);
  figure("hold_band_edge %s num_ch=%d freq=%.6f reads=%d judged=%d eligible=%d "
         "eligible_words=%u-%u block_reasons=0x%02x move_off=%lld move_gain=%lld move_skew=%lld "
         "spur_dbfs=%.2f",
         name, nc, f, reads, judged, eligible, eligible ? fewest : 0, most, reasons,
         static_cast<long long>(worst.off), static_cast<long long>(worst.gain),
         static_cast<long long>(worst.skew), s.worst_dbfs);
  TIC_CHECK(static_cast<uint64_t>(reads) + 2 >= words / tb.window_cycles(12),
            "%s: %d reads over %llu words", name, reads, static_cast<unsigned long long>(words));
  TIC_CHECK(worst.off <= kHoldOff && worst.gain <= kHoldGain && worst.skew <= kHoldSkew,
            "%s: moves off %lld gain %lld skew %lld from the exact correction, limits %lld %lld "
            "%lld", name, static_cast<long long>(worst.off), static_cast<long long>(worst.gain),
            static_cast<long long>(worst.skew), static_cast<long long>(kHoldOff),
            static_cast<long long>(kHoldGain), static_cast<long long>(kHoldSkew));
  TIC_CHECK(model_misses == 0, "%s: %d ACT reads differ from the model", name, model_misses);
  TIC_CHECK(env.errors == 0, "%s: %u observer checks failed", name, env.errors);
}

// cold start of use case 2 on a -1 dBFS tone, spur target within 2^24 aggregate samples
void converge_at_edge(Tb& tb, double f0, const char* name) {
  const int nc = tb.num_ch();
  tb.set_cycle_limit(tb.cycle() + kConvergeWords + 200000);
  EstEnv env(tb);
  AdcModel adc(nc, tb.data_w(), tb.seed() ^ static_cast<uint64_t>(f0 * 1e9));
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  adc.add_tone(f0, tone_amplitude(tb.data_w()), 2.0 * M_PI * adc.uniform());
  AdcSource src(tb, adc);
  cold_start(tb);
  const uint64_t start = tb.cycle();
  run_words(tb, kConvergeWords - kFftWords - (tb.cycle() - start));
  const SpurResult s = spur_now(tb, f0, std::string("converge_band_edge_") + name);
  check_active(tb, env, name);
  figure("converge_band_edge %s num_ch=%d freq=%.6f spur_dbfs=%.2f target_dbfs=%.1f epochs=%u",
         name, nc, f0, s.worst_dbfs, kSpurTarget, env.spectral.epochs());
  TIC_CHECK(s.ok && s.worst_dbfs < kSpurTarget, "%s: f0 %.6f spur %.2f dBFS, target %.1f", name,
            f0, s.worst_dbfs, kSpurTarget);
  TIC_CHECK(env.errors == 0, "%s: %u observer checks failed", name, env.errors);
}

}  // namespace

// use case 4 at the edge of a blind band: steady tones over the exact correction, the edge tones
// and one 0.0001 fs inside the use case 4 distance
TIC_TEST(hold_band_edge, TIC_CFG_DEFAULT | TIC_CFG_SMALL | TIC_CFG_LARGE) {
  const int nc = tb.num_ch();
  std::vector<double> tones;
  for (const EdgeTone& e : edge_tones(nc)) tones.push_back(e.freq());
  tones.push_back(at_distance(edge_tones(nc).front(), kUseCase4Distance - 0.0001));
  for (double f : tones) {
    TIC_REQUIRE(blind_distance(f, nc) <= kUseCase4Distance,
                "tone %.6f lies %.6f fs from its multiple, beyond the use case 4 distance %.5f",
                f, blind_distance(f, nc), kUseCase4Distance);
    char name[32];
    std::snprintf(name, sizeof name, "%.6f", f);
    hold_at_edge(tb, f, name);
  }
}

// use case 2 from cold 0.0001 fs beyond the use case 2 distance, beside each edge tone
TIC_TEST(converge_band_edge, TIC_ALL) {
  const int nc = tb.num_ch();
  std::vector<double> tones;
  for (const EdgeTone& e : edge_tones(nc)) {
    const double f = odd_bin_outside(e, kUseCase2Distance + 0.0001);
    if (std::find(tones.begin(), tones.end(), f) == tones.end()) tones.push_back(f);
  }
  for (double f : tones) {
    TIC_REQUIRE(!in_blind_band(f, nc),
                "tone %.6f lies %.6f fs from its multiple, nearer than the use case 2 distance "
                "%.5f", f, blind_distance(f, nc), kUseCase2Distance);
    char name[32];
    std::snprintf(name, sizeof name, "%.6f", f);
    converge_at_edge(tb, f, name);
  }
}

}  // namespace tic
