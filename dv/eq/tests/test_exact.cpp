#include <cmath>
#include <cstdio>
#include <memory>
#include <vector>

#include "helpers.h"

namespace eq {

namespace {

Neighbourhood neighbourhood(const PortLog& log, uint64_t w) {
  Neighbourhood nb;
  auto x = [&](uint64_t c) {
    std::array<int32_t, kLanes> s{};
    if (log.has(c) && log.at(c).in.valid) s = log.at(c).in.s;
    return s;
  };
  nb.prev = x(w - 1);
  nb.own = x(w);
  nb.next = x(w + 1);
  return nb;
}

// the apply that completed in cycle t: the word of cycle t - 4 is corrected by
// the old set and the word of t - 3 by the new one; returns false when the two
// sets cannot be told apart on those words
bool check_boundary(const PortLog& log, const EqArith& arith, uint64_t t,
                    const CoefSet& old_set, const CoefSet& new_set) {
  bool told_apart = false;
  for (uint64_t w = t - 6; w <= t; ++w) {
    if (!log.at(w).in.valid) continue;
    const bool is_new = w + 3 >= t;
    const Neighbourhood nb = neighbourhood(log, w);
    const OutWord& o = log.at(w + kLatency).out;
    for (int l = 0; l < kLanes; ++l) {
      const int32_t y_old = arith.correct(nb, l, old_set, nullptr);
      const int32_t y_new = arith.correct(nb, l, new_set, nullptr);
      if (y_old == y_new) continue;
      if (w + 4 == t || w + 3 == t) told_apart = true;
      const int32_t want = is_new ? y_new : y_old;
      if (!EQ_CHECK(o.y[l] == want,
                    "apply completing in cycle %llu: word of cycle %llu lane %d is %d, the %s set "
                    "gives %d and the %s set %d",
                    static_cast<unsigned long long>(t), static_cast<unsigned long long>(w), l,
                    o.y[l], is_new ? "new" : "old", want, is_new ? "old" : "new",
                    is_new ? y_old : y_new))
        return true;
    }
  }
  return told_apart;
}

// frozen or tracking with random sets applied while the stream runs
void random_sets(Tb& tb, int applies, double valid_prob, bool full_scale) {
  Scoreboard sb(tb);
  if (full_scale)
    random_source(tb, valid_prob, 0.02);
  else
    tone_source(tb, random_tones(tb, 3, 0.6), valid_prob, 0.05);
  tb.set_random_idle(4);
  PortLog log(tb);
  tb.reset(3);
  set_mode(tb, tb.rand_int(0, 1) ? reg::kModeFrozen : reg::kModeTracking);
  int told_apart = 0;
  CoefSet active(tb.orders(), tb.num_ch());
  for (int i = 0; i < applies; ++i) {
    const CoefSet s = (i % 3 == 0) ? full_range_set(tb) : random_set(tb, tb.rand_unit());
    write_foreground(tb, s);
    const uint64_t t = request_apply(tb);
    tb.step(static_cast<uint64_t>(tb.rand_int(kLatency + 2, 60)));
    told_apart += check_boundary(log, sb.model().arith(), t, active, s);
    active = s;
    EQ_CHECK(read_active(tb) == s, "apply %d: ACT differs from the applied set", i);
    const uint32_t count = reg_read(tb, reg::kSwapCount);
    EQ_CHECK(count == static_cast<uint32_t>(i + 1), "apply %d: SWAP_COUNT %u", i, count);
    if (tb.rand_int(0, 3) == 0) set_mode(tb, tb.rand_int(0, 1) ? reg::kModeFrozen : reg::kModeTracking);
  }
  tb.step(100);
  EQ_CHECK(told_apart >= applies / 2, "only %d of %d applies had a visible boundary", told_apart,
           applies);
  EQ_CHECK(sb.corrected_compared() > static_cast<uint64_t>(applies) * 100,
           "only %llu corrected words compared",
           static_cast<unsigned long long>(sb.corrected_compared()));
}

}  // namespace

// random full-scale input, sets over the whole clamp range of every order and
// channel, each change at one word boundary
EQ_TEST(exact_random_sets, EQ_ALL) { random_sets(tb, 12, 0.9, true); }

// tones and noise with gaps, random sets
EQ_TEST(exact_tones_noise, EQ_ALL) { random_sets(tb, 10, 0.7, false); }

// samples only at the rails, in patterns that follow the sign of one basis
// filter's taps so that its output reaches its bound, with sets at the clamps
EQ_TEST(exact_extremes, EQ_ALL) {
  Scoreboard sb(tb);
  const EqArith& arith = sb.model().arith();
  const int half = arith.half_taps();
  auto pattern = std::make_shared<int>(0);
  auto position = std::make_shared<uint64_t>(0);
  tb.set_source([&tb, &arith, half, pattern, position](uint64_t) {
    Word w;
    w.valid = true;
    for (int l = 0; l < kLanes; ++l) {
      const uint64_t n = *position * kLanes + static_cast<uint64_t>(l);
      bool high;
      if (*pattern == 0) {
        high = tb.rand_int(0, 1) != 0;
      } else {
        // a period of 2K + 1 samples whose signs are those of filter p's taps
        const int p = 1 + (*pattern - 1) % (tb.orders() - 1);
        const bool negate = *pattern > tb.orders() - 1;
        const int k = static_cast<int>(n % static_cast<uint64_t>(2 * half + 1)) - half;
        high = (arith.tap(p, k) >= 0) != negate;
      }
      w.s[l] = high ? tb.sample_max() : tb.sample_min();
    }
    ++*position;
    return w;
  });
  tb.reset(2);
  set_mode(tb, reg::kModeFrozen);
  for (int round = 0; round < 2 * tb.orders() + 2; ++round) {
    *pattern = round % (2 * tb.orders() - 1);
    CoefSet s(tb.orders(), tb.num_ch());
    for (int p = 0; p < tb.orders(); ++p)
      for (int c = 0; c < tb.num_ch(); ++c) s.at(p, c) = tb.rand_int(0, 1) ? coef_clamp(p) : -coef_clamp(p);
    write_foreground(tb, s);
    request_apply(tb);
    tb.step(300);
  }
  EQ_CHECK(sb.saturated_words() > 100, "only %llu saturated words",
           static_cast<unsigned long long>(sb.saturated_words()));
  EQ_CHECK(sb.corrected_compared() > 2000, "only %llu corrected words compared",
           static_cast<unsigned long long>(sb.corrected_compared()));
}

// one order of one channel at a time at both clamps, with the rest zero, so a
// wrong order or channel mapping shows at once
EQ_TEST(exact_single_coefficients, EQ_ALL) {
  Scoreboard sb(tb);
  random_source(tb, 1.0, 0.0, 0.9);
  tb.reset(2);
  set_mode(tb, reg::kModeFrozen);
  for (int p = 0; p < tb.orders(); ++p) {
    for (int c = 0; c < tb.num_ch(); ++c) {
      CoefSet s(tb.orders(), tb.num_ch());
      s.at(p, c) = (c % 2) ? coef_clamp(p) : -coef_clamp(p);
      write_foreground(tb, s);
      request_apply(tb);
      tb.step(16);
      EQ_CHECK(reg_read(tb, reg::act(p, c)) == static_cast<uint32_t>(s.at(p, c)),
               "ACT[%d][%d] after its apply", p, c);
      reg_write(tb, reg::fg(p, c), 0);
    }
  }
  tb.step(20);
  EQ_CHECK(sb.corrected_compared() > static_cast<uint64_t>(tb.orders() * tb.num_ch() * 20),
           "only %llu corrected words compared",
           static_cast<unsigned long long>(sb.corrected_compared()));
}

// within 1 lsb of the double-precision correction with fixed coefficients
// and no saturation
EQ_TEST(double_model, EQ_ALL) {
  Scoreboard sb(tb);
  sb.check_double(true, 1.0);
  tb.reset(2);
  set_mode(tb, reg::kModeFrozen);
  const int rounds = 6;
  for (int i = 0; i < rounds; ++i) {
    // input at 70% of full scale and sets within half of each clamp keep the
    // output inside 16 bits
    if (i % 2)
      random_source(tb, 0.9, 0.0, 0.7);
    else
      tone_source(tb, random_tones(tb, 4, 0.7), 0.9, 0.0);
    write_foreground(tb, i == 0 ? CoefSet(tb.orders(), tb.num_ch()) : random_set(tb, 0.5));
    request_apply(tb);
    tb.step(1500);
  }
  EQ_CHECK(sb.saturated_words() == 0, "%llu words saturated",
           static_cast<unsigned long long>(sb.saturated_words()));
  EQ_CHECK(sb.double_compared() > 7000, "only %llu words compared with the double model",
           static_cast<unsigned long long>(sb.double_compared()));
  std::printf("  double_model: %llu words, worst error %.4f lsb\n",
              static_cast<unsigned long long>(sb.double_compared()), sb.worst_double_error());
}

}  // namespace eq
