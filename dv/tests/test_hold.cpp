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

}  // namespace tic
