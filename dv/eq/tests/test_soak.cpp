#include <cstdio>
#include <vector>

#include "helpers.h"

namespace eq {

namespace {

void random_stream(Tb& tb) {
  const double valid = 0.5 + 0.5 * tb.rand_unit();
  switch (tb.rand_int(0, 3)) {
    case 0:
      random_source(tb, valid, 0.02 * tb.rand_unit(), 0.2 + 0.8 * tb.rand_unit());
      break;
    case 1:
      tone_source(tb, random_tones(tb, tb.rand_int(1, 4), 0.3 + 0.7 * tb.rand_unit()), valid, 0.02);
      break;
    case 2:
      noise_source(tb, 0.1 + 0.3 * tb.rand_unit(), valid);
      break;
    default:
      tb.set_source([&tb, valid](uint64_t) {
        Word w = random_word(tb, valid, 0.0, 0, 0);
        for (int l = 0; l < kLanes; ++l) w.s[l] = tb.rand_int(0, 1) ? tb.sample_max() : tb.sample_min();
        return w;
      });
      break;
  }
}

}  // namespace

// every kind of stimulus and access at random for 200,000 cycles, resets
// included, with the model checking every port in every cycle
EQ_TEST(random_soak, EQ_ALL) {
  Scoreboard sb(tb);
  tb.set_random_idle(5);
  random_stream(tb);
  tb.reset(2);
  int resets = 0;
  const uint64_t end = tb.cycle() + 200000;
  while (tb.cycle() < end) {
    const int action = tb.rand_int(0, 99);
    if (action < 25) {
      const int p = tb.rand_int(0, tb.orders() - 1);
      const int c = tb.rand_int(0, tb.num_ch() - 1);
      const int32_t k = coef_clamp(p);
      const int32_t v = tb.rand_int(0, 9) == 0 ? tb.rand_int(-131072, 131071) : tb.rand_int(-k, k);
      tb.apb_write(reg::fg(p, c), static_cast<uint32_t>(v) & reg::kFieldMask,
                   tb.rand_int(0, 7) == 0 ? static_cast<uint8_t>(tb.rand_int(0, 15)) : 0xF, -1);
    } else if (action < 35) {
      write_foreground(tb, tb.rand_int(0, 1) ? full_range_set(tb) : random_set(tb, tb.rand_unit()));
      request_apply(tb);
    } else if (action < 42) {
      request_apply(tb);
    } else if (action < 50) {
      tb.apb_write(reg::kCtrl, static_cast<uint32_t>(tb.rand_int(0, 3)), 0xF, -1);
    } else if (action < 55) {
      tb.apb_write(reg::kIrqEn, static_cast<uint32_t>(tb.rng()()), 0xF, -1);
    } else if (action < 62) {
      const uint32_t regs[] = {reg::kStickyOvr, reg::kStickyOsat, reg::kIrqStatus};
      tb.apb_write(regs[tb.rand_int(0, 2)], static_cast<uint32_t>(tb.rng()()),
                   static_cast<uint8_t>(tb.rand_int(0, 15)), -1);
    } else if (action < 80) {
      const int p = tb.rand_int(0, 7);
      const int c = tb.rand_int(0, 15);
      const uint32_t addrs[] = {reg::kSwapCount, reg::kStatus,     reg::kStickyOvr, reg::kStickyOsat,
                                reg::kIrqStatus, reg::kCtrl,       reg::act(p, c),  reg::fg(p, c),
                                reg::kConfig,    static_cast<uint32_t>(tb.rand_int(0, 0xFFF))};
      tb.apb_read(addrs[tb.rand_int(0, 9)], -1);
    } else if (action < 90) {
      tb.step(static_cast<uint64_t>(tb.rand_int(1, 400)));
    } else if (action < 97) {
      random_stream(tb);
    } else if (action < 98) {
      tb.reset(tb.rand_int(1, 5));
      ++resets;
    } else {
      tb.step(static_cast<uint64_t>(tb.rand_int(500, 3000)));
    }
  }
  std::printf("  random_soak: %llu corrected and %llu bypassed words, %llu swaps, %d resets, "
              "%llu saturated words\n",
              static_cast<unsigned long long>(sb.corrected_compared()),
              static_cast<unsigned long long>(sb.data_compared() - sb.corrected_compared()),
              static_cast<unsigned long long>(sb.model().swaps()), resets,
              static_cast<unsigned long long>(sb.saturated_words()));
  EQ_CHECK(sb.corrected_compared() > 30000 && sb.data_compared() - sb.corrected_compared() > 10000,
           "only %llu corrected and %llu bypassed words",
           static_cast<unsigned long long>(sb.corrected_compared()),
           static_cast<unsigned long long>(sb.data_compared() - sb.corrected_compared()));
  EQ_CHECK(sb.model().swaps() > 100 && resets > 5 && sb.saturated_words() > 100,
           "%llu swaps, %d resets, %llu saturated words",
           static_cast<unsigned long long>(sb.model().swaps()), resets,
           static_cast<unsigned long long>(sb.saturated_words()));
}

}  // namespace eq
