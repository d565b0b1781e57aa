#include "est_env.h"
#include "est_usecase.h"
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

}  // namespace tic
