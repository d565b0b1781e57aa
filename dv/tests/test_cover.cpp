#include "est_env.h"
#include "est_usecase.h"
#include "tic_model_dp.h"
#include "tic_regs.h"

namespace tic {

// a sub-ADC offset beyond the correction range drives its offset into the clamp
TIC_TEST(offset_clamp, TIC_ALL) {
  constexpr int kClampOff = TIC_OFF_CLAMP;
  constexpr int kMaxWindows = 64;
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  adc.channel(0).offset_lsb = 80.0;
  adc.commit();
  adc.add_tone(random_tone(tb), 0.5 * tone_amplitude(tb.data_w()), 0.3);
  AdcSource src(tb, adc);
  tb.set_cycle_limit(static_cast<uint64_t>(kMaxWindows + 4) * tb.window_cycles(12) + 100000);
  cold_start(tb);

  uint32_t misc = 0;
  int windows = 0;
  while (windows < kMaxWindows && (misc & TIC_SM_CLAMP_OFF) == 0) {
    run_words(tb, tb.window_cycles(12));
    misc = est_read(tb, TIC_REG_STICKY_MISC);
    ++windows;
  }
  figure("offset_clamp num_ch=%d windows=%d", tb.num_ch(), windows);
  TIC_CHECK((misc & TIC_SM_CLAMP_OFF) != 0, "no offset clamp hit within %d windows", windows);
  TIC_CHECK((misc & (TIC_SM_CLAMP_GAIN | TIC_SM_CLAMP_SKEW)) == 0,
            "gain or skew clamp hit as well, STICKY_MISC 0x%x", misc);

  // the clamped channel holds the clamp and agrees with the model
  run_words(tb, 3 * tb.window_cycles(12));
  check_active(tb, env, "offset_clamp");
  const ActBank a = read_active_bank(tb);
  TIC_CHECK(a.bank.off[0] == kClampOff, "ACT_OFF[0] %d, clamp %d", static_cast<int>(a.bank.off[0]),
            kClampOff);
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

// noise 8 bins wide around 3 fs / (2 NUM_CH) puts the mode-3 images of its negative
// frequencies inside itself, so the runs that end an epoch hold mode 3 and solve the others.
// A tone there would not do, because its beat row observes that image. EST_HELD and the
// active bank follow the models.
TIC_TEST(est_hold_one_mode, TIC_CFG_DEFAULT | TIC_CFG_LARGE) {
  constexpr unsigned kHeldMode = 3;
  constexpr int kEpochs = 3;
  constexpr double kBandHalf = 4.0 / 512.0;
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  const double centre = kHeldMode / (2.0 * tb.num_ch());
  adc.add_noise_band(centre - kBandHalf, centre + kBandHalf, 0.25, 64);
  AdcSource src(tb, adc);
  const uint64_t limit = short_epoch_cycles(tb, kEpochs);
  tb.set_cycle_limit(limit + 4 * tb.window_cycles(12) + 100000);
  cold_start(tb);
  short_epochs(tb, 1, n_cold_of(kEstSchedReset), conv_epochs_of(kEstSchedReset));

  int partial = 0;
  int solved = 0;
  size_t seen = 0;
  // read late in the window, after the longest run that ends an epoch
  while (partial < 2 && tb.cycle() < limit) {
    to_fraction(tb, env, 0.75);
    const uint32_t held = est_read(tb, TIC_REG_EST_HELD);
    TIC_CHECK(held == env.loop.held(), "EST_HELD 0x%x, model 0x%x", held, env.loop.held());
    for (; seen < env.runs.size(); ++seen) {
      const EstEnv::Run& r = env.runs[seen];
      if (!r.ends_epoch || r.first_epoch) continue;
      ++solved;
      TIC_CHECK(r.run.trace.held == 1u << (kHeldMode - 1), "epoch run %d held 0x%x, expected 0x%x",
                solved, r.run.trace.held, 1u << (kHeldMode - 1));
      if (r.run.trace.held != 0 && r.run.trace.gs_update) ++partial;
    }
  }
  figure("est_hold_one_mode num_ch=%d solved=%d partial=%d cycles=%llu", tb.num_ch(), solved,
         partial, static_cast<unsigned long long>(tb.cycle()));
  TIC_CHECK(partial >= 2, "only %d epoch runs held some modes and solved the rest", partial);
  check_active(tb, env, "est_hold_one_mode");
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

}  // namespace tic
