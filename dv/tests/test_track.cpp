#include "est_env.h"
#include "est_usecase.h"
#include "tic_regs.h"

namespace tic {

// tracking from cold, ACT_* after every swap against the loop and bank models.
// The models are fed the block's own o_data, because the datapath is checked
// bit-exactly by the datapath tests; this test checks statistics, qualifier,
// loop engine and swap rules end to end.
TIC_TEST(track_exact, TIC_ALL) {
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  adc.add_tone(random_tone(tb), tone_amplitude(tb.data_w()), 0.5);
  AdcSource src(tb, adc);
  cold_start(tb);

  const int swaps_wanted = 24;
  int checked = 0;
  int results = 0;
  size_t seen = 0;
  const uint64_t len = tb.window_cycles(12);
  const uint64_t limit = tb.cycle() + 60 * len;
  while (checked < swaps_wanted && tb.cycle() < limit) {
    tb.step();
    if (env.swaps.size() == seen) continue;
    seen = env.swaps.size();
    if (env.swaps.back().kind == CoefModel::kResult) ++results;
    tb.step(40);
    char where[64];
    std::snprintf(where, sizeof where, "swap %d (window %llu)", checked,
                  static_cast<unsigned long long>(env.swaps.back().window));
    if (!check_active(tb, env, where)) break;
    ++checked;

    // enables, an apply and a frozen stretch between swaps
    switch (checked) {
      case 6:
        write_ctrl(tb, TIC_MODE_TRACKING, 3);
        break;
      case 9:
        write_ctrl(tb, TIC_MODE_TRACKING, 7);
        break;
      case 12:
        for (int c = 0; c < tb.num_ch(); ++c) {
          est_write(tb, TIC_REG_FG_OFF(c), static_cast<uint32_t>(tb.rand_int(-2000, 2000)));
          est_write(tb, TIC_REG_FG_GAIN(c), static_cast<uint32_t>(tb.rand_int(-8000, 8000)));
          est_write(tb, TIC_REG_FG_SKEW(c), static_cast<uint32_t>(tb.rand_int(-800, 800)));
        }
        est_write(tb, TIC_REG_APPLY, TIC_APPLY);
        break;
      case 15:
        write_ctrl(tb, TIC_MODE_FROZEN, 7);
        tb.step(3 * len);
        write_ctrl(tb, TIC_MODE_TRACKING, 7);
        break;
      case 18:
        write_ctrl(tb, TIC_MODE_TRACKING, 5);
        break;
      default:
        break;
    }
  }
  TIC_CHECK(checked == swaps_wanted, "%d swaps checked of %d", checked, swaps_wanted);
  TIC_CHECK(results >= swaps_wanted / 2, "only %d loop results swapped in", results);
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
  figure("track_exact num_ch=%d swaps=%d loop_results=%d", tb.num_ch(), checked, results);
}

}  // namespace tic
