#include "est_usecase.h"

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdlib>

#include "tic_diff_coef.h"
#include "tic_model_dp.h"
#include "tic_regs.h"

namespace tic {

LoopCfg spec_loop_cfg(int data_w) {
  LoopCfg c;
  c.ko = kStepReset & 0xFu;
  c.kg = (kStepReset >> 8) & 0xFu;
  c.ks = (kStepReset >> 16) & 0xFu;
  c.kl = 0;
  c.conv_off = conv_off_reset(data_w);
  c.conv_gain = 32768;
  c.conv_skew = 4096;
  c.conv_windows = 48;
  return c;
}

double blind_distance(double f, int num_ch) {
  const double step = num_ch == 4 ? 1.0 / 8 : 1.0 / num_ch;
  return std::fabs(f - std::round(f / step) * step);
}

bool in_blind_band(double f, int num_ch) {
  return blind_distance(f, num_ch) < kUseCase2Distance;
}

double random_tone(Tb& tb) {
  std::uniform_real_distribution<double> u(0.02, 0.40);
  for (;;) {
    const double f = coherent(u(tb.rng()), kFftSamples);
    if (f >= 0.02 && f <= 0.40 && !in_blind_band(f, tb.num_ch())) return f;
  }
}

double tone_amplitude(int data_w) {
  const double fs = std::ldexp(1.0, data_w - 1);
  const double headroom = (fs - kOffsetRange - 4.0) / (1.0 + kGainRange) / fs;
  return std::min(std::pow(10.0, kToneDbfs / 20.0), headroom);
}

double random_mismatch_tone(Tb& tb, AdcModel& adc) {
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  const double f0 = random_tone(tb);
  adc.add_tone(f0, tone_amplitude(tb.data_w()), 0.3);
  return f0;
}

void cold_start(Tb& tb) {
  tb.reset(4);
  write_loop_cfg(tb, spec_loop_cfg(tb.data_w()));
  write_ctrl(tb, TIC_MODE_TRACKING, 7);
}

uint64_t loop_run_cycles(int num_ch, bool ends_epoch) {
  switch (num_ch) {
    case 4:
      return ends_epoch ? 265 : 53;
    case 8:
      return ends_epoch ? 517 : 65;
    default:
      return ends_epoch ? 1213 : 89;
  }
}

void short_epochs(Tb& tb, unsigned log2_blocks, unsigned n_cold, unsigned conv_epochs) {
  est_write(tb, TIC_REG_EST_CFG,
            TIC_EST_CFG_EST_LOG2(log2_blocks) | TIC_EST_CFG_EST_COLD_LOG2(log2_blocks) |
                TIC_EST_CFG_FLOOR_LOG2(floor_log2_of(kEstCfgReset)) |
                TIC_EST_CFG_HOLD_LOG2(hold_log2_of(kEstCfgReset)));
  est_write(tb, TIC_REG_EST_SCHED,
            TIC_EST_SCHED_KG_COLD(kg_cold_of(kEstSchedReset)) |
                TIC_EST_SCHED_KS_COLD(ks_cold_of(kEstSchedReset)) | TIC_EST_SCHED_N_COLD(n_cold) |
                TIC_EST_SCHED_CONV_EPOCHS(conv_epochs));
}

uint64_t short_epoch_cycles(Tb& tb, int epochs, unsigned log2_blocks) {
  // 16 blocks, then per epoch the forming, its captures with room for a drop each, and their
  // completions, with a window of slack for each verdict
  const uint64_t window = tb.window_cycles(12);
  const uint64_t period = 1024;
  const uint64_t completion = SpectralPath(tb.num_ch()).completion_slots;
  const uint64_t forming =
      SpectralPath::pass_length(tb.num_ch()) + SpectralPath::form_length(tb.num_ch());
  const uint64_t first = 18 * period + window;
  const uint64_t epoch = (uint64_t{2} << log2_blocks) * period + completion + forming + window;
  return first + static_cast<uint64_t>(epochs) * epoch;
}

void extreme_pattern(AdcModel& adc) {
  for (int c = 0; c < adc.num_ch(); ++c) {
    const double s = c == 0 ? 1.0 : -1.0;
    adc.channel(c).offset_lsb = s * kOffsetRange;
    adc.channel(c).gain = s * kGainRange;
    adc.channel(c).skew = s * kSkewRange;
  }
  adc.commit();
}

void set_pulsed(Tb& tb, const AdcModel& adc, AdcModel& quiet, AdcSource& src) {
  const uint64_t period = 3333;
  const uint64_t burst = 667;
  for (int c = 0; c < tb.num_ch(); ++c) quiet.channel(c) = adc.channel(c);
  quiet.commit();
  src.override_word = [&quiet, period, burst](uint64_t cycle, Word& w) {
    int32_t codes[AdcModel::kLanes];
    uint16_t ovr = 0;
    quiet.next_word(codes, &ovr);
    if (cycle % period < burst) return false;
    for (int l = 0; l < kLanes; ++l) w.s[l] = codes[l];
    w.ovr = ovr;
    return true;
  };
}

void run_words(Tb& tb, uint64_t words) {
  const uint64_t target = tb.cycle() + words;
  if (tb.cycle() < target) tb.step(target - tb.cycle());
}

void to_fraction(Tb& tb, EstEnv& env, double fraction) {
  const uint64_t at = static_cast<uint64_t>(fraction * static_cast<double>(env.head.length()));
  tb.step();
  while (env.head.count() != at) tb.step();
}

uint32_t check_verdict(Tb& tb, EstEnv& env, const std::string& label, WindowVerdict* v) {
  *v = env.verdicts.front();
  env.verdicts.pop_front();
  tb.step(2);
  const uint32_t status = est_read(tb, TIC_REG_STATUS);
  TIC_CHECK(TIC_STATUS_BLK_REASONS(status) == v->blk_reasons &&
                ((status & TIC_STATUS_ELIGIBLE) != 0) == v->eligible,
            "%s, window %llu: STATUS 0x%08x, model block reasons 0x%02x eligible %d",
            label.c_str(), static_cast<unsigned long long>(v->window), status, v->blk_reasons,
            v->eligible);
  return status;
}

bool check_reasons(Tb& tb, const WindowVerdict& v, const char* where) {
  const uint32_t status = est_read(tb, TIC_REG_STATUS);
  const unsigned long long w = v.window;
  bool ok = TIC_CHECK(TIC_STATUS_BLK_REASONS(status) == v.blk_reasons,
                      "%s, window %llu: block reasons 0x%02x, model 0x%02x", where, w,
                      TIC_STATUS_BLK_REASONS(status), v.blk_reasons);
  ok &= TIC_CHECK(TIC_STATUS_WIN_REASONS(status) == v.win_reasons,
                  "%s, window %llu: window reasons 0x%02x, model 0x%02x", where, w,
                  TIC_STATUS_WIN_REASONS(status), v.win_reasons);
  ok &= TIC_CHECK(((status & TIC_STATUS_ELIGIBLE) != 0) == v.eligible,
                  "%s, window %llu: ELIGIBLE %d, model %d", where, w,
                  (status & TIC_STATUS_ELIGIBLE) != 0, v.eligible);
  return ok;
}

void set_fullscale_source(Tb& tb) {
  const int32_t fs = tb.sample_max();
  tb.set_source([&tb, fs](uint64_t) {
    Word w;
    w.valid = true;
    for (int l = 0; l < kLanes; ++l) {
      const int32_t m = tb.rand_int(fs * 7 / 8, fs);
      w.s[l] = tb.rand_bits(1) ? m : -m;
    }
    return w;
  });
}

SpurResult spur_now(Tb& tb, double f0, const std::string& name) {
  const std::vector<int16_t> samples = capture_output(tb, kFftWords);
  return measure_spur(tb, samples, f0, name);
}

bool check_active(Tb& tb, EstEnv& env, const char* where) {
  const ActBank a = read_active_bank(tb);
  bool ok = TIC_CHECK(a.ok, "%s: EPOCH kept changing during the ACT_* reads", where);
  ok &= TIC_CHECK(a.epoch == env.coef.epoch, "%s: EPOCH %u, model %u", where, a.epoch,
                  env.coef.epoch);
  int bad = 0;
  for (int c = 0; c < tb.num_ch() && bad < 3; ++c) {
    const bool same = a.bank.off[c] == env.coef.active.off[c] &&
                      a.bank.gain[c] == env.coef.active.gain[c] &&
                      a.bank.skew[c] == env.coef.active.skew[c];
    if (!same) {
      ++bad;
      ok = TIC_CHECK(false,
                     "%s: ch %d ACT off/gain/skew %lld/%lld/%lld, model %lld/%lld/%lld", where, c,
                     static_cast<long long>(a.bank.off[c]), static_cast<long long>(a.bank.gain[c]),
                     static_cast<long long>(a.bank.skew[c]),
                     static_cast<long long>(env.coef.active.off[c]),
                     static_cast<long long>(env.coef.active.gain[c]),
                     static_cast<long long>(env.coef.active.skew[c]));
    }
  }
  return ok;
}

// The derivative of a channel is taken from its gain-corrected neighbours, so the set is solved
// again with each pass's gains.
CoefBank exact_correction(const AdcModel& adc, double f, int diff_taps) {
  using cplx = std::complex<double>;
  const int nc = adc.num_ch();
  const double w = 2.0 * M_PI * f;
  std::vector<cplx> resp(nc);
  for (int c = 0; c < nc; ++c) {
    const AdcChannel& ch = adc.channel(c);
    resp[c] = (1.0 + ch.gain) * adc.front_end_response(c, f) * std::polar(1.0, w * ch.skew);
  }

  // each channel's output (1 + G) R - dt Q equals one common phasor
  std::vector<double> gain(nc, 1.0);
  std::vector<double> skew(nc, 0.0);
  for (int pass = 0; pass < 6; ++pass) {
    std::vector<double> a1(nc), a2(nc), b1(nc), b2(nc);
    double sum[4] = {};
    for (int c = 0; c < nc; ++c) {
      cplx q = 0.0;
      for (int k = 1; k <= (diff_taps - 1) / 2; ++k) {
        const int up = (c + k) % nc;
        const int down = ((c - k) % nc + nc) % nc;
        const double h = std::ldexp(tic_diff_coef(diff_taps, k), -TIC_DIFF_H_FRAC);
        q += h * (gain[up] * resp[up] * std::polar(1.0, w * k) -
                  gain[down] * resp[down] * std::polar(1.0, -w * k));
      }
      const cplx r = resp[c];
      const double det = q.real() * r.imag() - r.real() * q.imag();
      a1[c] = -q.imag() / det;
      a2[c] = q.real() / det;
      b1[c] = -r.imag() / det;
      b2[c] = r.real() / det;
      sum[0] += a1[c];
      sum[1] += a2[c];
      sum[2] += b1[c];
      sum[3] += b2[c];
    }
    // common phasor for a mean gain of one and a mean skew of zero
    const double det = sum[0] * sum[3] - sum[1] * sum[2];
    const double kr = nc * sum[3] / det;
    const double ki = -nc * sum[2] / det;
    for (int c = 0; c < nc; ++c) {
      gain[c] = kr * a1[c] + ki * a2[c];
      skew[c] = kr * b1[c] + ki * b2[c];
    }
  }

  CoefBank bank;
  for (int c = 0; c < nc; ++c) {
    bank.off[c] = std::llround(adc.channel(c).offset_lsb * 64.0);
    bank.gain[c] = std::llround(std::ldexp(gain[c] - 1.0, 18));
    bank.skew[c] = std::llround(std::ldexp(skew[c], 16));
  }
  return bank;
}

void apply_foreground(Tb& tb, const CoefBank& bank) {
  for (int c = 0; c < tb.num_ch(); ++c) {
    est_write(tb, TIC_REG_FG_OFF(c), static_cast<uint32_t>(bank.off[c]) & TIC_OFF_FIELD_MASK);
    est_write(tb, TIC_REG_FG_GAIN(c), static_cast<uint32_t>(bank.gain[c]) & TIC_GAIN_FIELD_MASK);
    est_write(tb, TIC_REG_FG_SKEW(c), static_cast<uint32_t>(bank.skew[c]) & TIC_SKEW_FIELD_MASK);
  }
  est_write(tb, TIC_REG_APPLY, TIC_APPLY);
}

Moves moves(const CoefBank& a, const CoefBank& b, int num_ch) {
  Moves m;
  for (int c = 0; c < num_ch; ++c) {
    m.off = std::max<int64_t>(m.off, std::llabs(a.off[c] - b.off[c]));
    m.gain = std::max<int64_t>(m.gain, std::llabs(a.gain[c] - b.gain[c]));
    m.skew = std::max<int64_t>(m.skew, std::llabs(a.skew[c] - b.skew[c]));
  }
  return m;
}

void widen(Moves& m, const Moves& n) {
  m.off = std::max(m.off, n.off);
  m.gain = std::max(m.gain, n.gain);
  m.skew = std::max(m.skew, n.skew);
}

Moves largest_move(EstEnv& env, const CoefBank& before, size_t from, int num_ch) {
  Moves m;
  for (size_t i = from; i < env.swaps.size(); ++i)
    widen(m, moves(env.swaps[i].active, before, num_ch));
  return m;
}

namespace {

constexpr int kBlindWindows = 6;
// a tone on for 24 words in every 128, silence between
constexpr uint64_t kPulsePeriod = 128;
constexpr uint64_t kPulseOn = 24;

// one blind class: converged tone, blind input from 95% of a window to 5% of a
// later one, then the tone again
void blind_case(Tb& tb, EstEnv& env, AdcModel& adc, AdcSource& src, const Blind& b, double f0) {
  const int nc = tb.num_ch();
  const CoefBank before = env.coef.active;
  const size_t from = env.swaps.size();
  AdcModel burst(nc, tb.data_w(), tb.seed() + 2);

  to_fraction(tb, env, 0.95);
  adc.clear_signal();
  if (b.kind == kBlindTone) adc.add_tone(b.freq, tone_amplitude(tb.data_w()), 0.0);
  if (b.kind == kBlindOvrBursts) {
    adc.add_tone(f0, tone_amplitude(tb.data_w()), 0.3);
    // bursts closer together than three blocks, so no block passes with both neighbours
    const uint64_t period = 50 * static_cast<uint64_t>(nc);
    src.override_word = [period](uint64_t cycle, Word& w) {
      if (cycle % period < period / 10) w.ovr = 0xFFFF;
      return true;
    };
  }
  if (b.kind == kBlindOvrChannel) {
    adc.add_tone(f0, tone_amplitude(tb.data_w()), 0.3);
    adc.channel(nc - 1).force_ovr = true;
    adc.commit();
  }
  if (b.kind == kBlindPulsed) {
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
  if (b.judged_blind && b.kind != kBlindPulsed)
    TIC_CHECK(eligible == 0, "%s: %d of %d blind windows eligible", b.name.c_str(), eligible,
              judged - 1);
  if (b.kind == kBlindOvrBursts || b.kind == kBlindOvrChannel)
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

}  // namespace

void hold_blind(Tb& tb, const std::vector<Blind>& cases, uint64_t warmup) {
  tb.set_cycle_limit(tb.cycle() + warmup + cases.size() * (kConvergeWords + 100000));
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

}  // namespace tic
