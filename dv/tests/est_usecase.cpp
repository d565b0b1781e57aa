#include "est_usecase.h"

#include <cmath>
#include <cstdlib>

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

bool in_blind_band(double f, int num_ch) {
  // block tests near k fs / 16 and k fs / (2 NUM_CH)
  const double step = 1.0 / (2.0 * (num_ch < 8 ? 8 : num_ch));
  if (std::fabs(f - std::round(f / step) * step) < 0.002) return true;
  // sub-block tests near k fs / (2 NUM_CH)
  const double sub_step = 1.0 / (2.0 * num_ch);
  return std::fabs(f - std::round(f / sub_step) * sub_step) < 0.004;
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
      return ends_epoch ? 200 : 53;
    case 8:
      return ends_epoch ? 448 : 65;
    default:
      return ends_epoch ? 1136 : 89;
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

}  // namespace tic
