#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <vector>

#include "est_env.h"
#include "est_usecase.h"
#include "tic_regs.h"

namespace tic {

namespace {

unsigned ramp_step(unsigned n, unsigned ko) {
  unsigned k = 0;
  while (k < ko && (2u << k) <= n) ++k;
  return k;
}

// steps until the next loop result is swapped in, then past the swap
bool next_result(Tb& tb, EstEnv& env, uint64_t limit) {
  size_t seen = env.swaps.size();
  while (tb.cycle() < limit) {
    tb.step();
    for (; seen < env.swaps.size(); ++seen) {
      if (env.swaps[seen].kind != CoefModel::kResult) continue;
      tb.step(40);
      return true;
    }
  }
  return false;
}

// the offset update count and step of every run started after a cold restart
bool check_ramp(EstEnv& env, uint64_t restart_cycle, unsigned ko, const char* phase) {
  bool ok = true;
  unsigned n = 0;
  for (const EstEnv::Run& r : env.runs) {
    if (r.cycle <= restart_cycle) continue;
    ++n;
    const LoopTrace& t = r.run.trace;
    ok &= TIC_CHECK(t.off_count == n && t.koe == ramp_step(n, ko),
                    "%s: run on window %llu: count %u KOe %u, expected %u and %u", phase,
                    static_cast<unsigned long long>(r.window), t.off_count, t.koe, n,
                    ramp_step(n, ko));
  }
  return ok;
}

}  // namespace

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

// offset updates from reset on band noise at the reset steps, then again after an override.
// ACT_* is checked against the models after every result swap. The model's offsets from reset
// are also checked against a double-precision recursion of the loop: the result of window W
// is swapped in at window W + 2, so update k sees the correction of update k - 2.
TIC_TEST(track_offset_ramp, TIC_CFG_DEFAULT) {
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  // the band stays clear of k fs / 8, where signal would pass for an offset
  adc.add_noise_band(0.14, 0.23, 0.25, 200);
  AdcSource src(tb, adc);
  tb.reset(4);
  const uint32_t step = est_read(tb, TIC_REG_STEP);
  TIC_REQUIRE(step == TIC_STEP_RESET, "STEP 0x%08x after reset", step);
  const unsigned ko = step & 0xFu;
  write_ctrl(tb, TIC_MODE_TRACKING, 1);

  const int nc = tb.num_ch();
  const int cold_updates = 6;
  const int override_updates = 4;
  const uint64_t limit = tb.cycle() + 30 * tb.window_cycles(12);
  std::vector<CoefBank> banks;
  for (int k = 1; k <= cold_updates; ++k) {
    TIC_REQUIRE(next_result(tb, env, limit), "no loop result for update %d", k);
    char where[48];
    std::snprintf(where, sizeof where, "update %d from reset", k);
    check_active(tb, env, where);
    banks.push_back(env.coef.active);
  }
  check_ramp(env, 0, ko, "from reset");
  TIC_REQUIRE(env.runs.size() >= static_cast<size_t>(cold_updates), "%zu runs",
              env.runs.size());
  for (int k = 1; k < cold_updates; ++k)
    TIC_REQUIRE(env.runs[k].window == env.runs[0].window + static_cast<uint64_t>(k),
                "run %d on window %llu, the first on %llu", k,
                static_cast<unsigned long long>(env.runs[k].window),
                static_cast<unsigned long long>(env.runs[0].window));

  // double-precision recursion from the first update, clamped as the state is
  int64_t largest = 0;
  for (int c = 0; c < nc; ++c) largest = std::max<int64_t>(largest, std::llabs(banks[0].off[c]));
  TIC_CHECK(largest > 256, "first update moved the offsets by at most %lld",
            static_cast<long long>(largest));
  const double limit_off = 4096.0;
  const double tolerance = 0.02 * static_cast<double>(largest) + 8.0;
  double worst = 0.0;
  for (int c = 0; c < nc; ++c) {
    const double start = static_cast<double>(banks[0].off[c]);
    double before = 0.0;
    double last = 0.0;
    for (int k = 1; k <= cold_updates; ++k) {
      const double mu = std::ldexp(1.0, -static_cast<int>(ramp_step(k, ko)));
      const double next = std::clamp(last + mu * (start - before), -limit_off, limit_off);
      before = last;
      last = next;
      const double error = std::fabs(static_cast<double>(banks[k - 1].off[c]) - next);
      worst = std::max(worst, error);
      TIC_CHECK(error <= tolerance, "update %d ch %d: model offset %lld, recursion %.1f", k, c,
                static_cast<long long>(banks[k - 1].off[c]), next);
    }
  }

  // override, then the ramp again
  for (int c = 0; c < nc; ++c)
    est_write(tb, TIC_REG_FG_OFF(c), static_cast<uint32_t>(tb.rand_int(-2000, 2000)) & 0x3FFFu);
  est_write(tb, TIC_REG_APPLY, TIC_APPLY);
  const size_t swaps_before = env.swaps.size();
  uint64_t apply_cycle = 0;
  while (apply_cycle == 0 && tb.cycle() < limit) {
    tb.step();
    for (size_t i = swaps_before; i < env.swaps.size(); ++i)
      if (env.swaps[i].kind == CoefModel::kApply) apply_cycle = env.swaps[i].cycle;
  }
  TIC_REQUIRE(apply_cycle != 0, "the override was not swapped in");
  for (int k = 1; k <= override_updates; ++k) {
    TIC_REQUIRE(next_result(tb, env, limit), "no loop result for update %d after the override",
                k);
    char where[48];
    std::snprintf(where, sizeof where, "update %d after the override", k);
    check_active(tb, env, where);
  }
  check_ramp(env, apply_cycle, ko, "after the override");
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
  figure("track_offset_ramp num_ch=%d ko=%u first_move=%lld recursion_error=%.1f", nc, ko,
         static_cast<long long>(largest), worst);
}

}  // namespace tic
