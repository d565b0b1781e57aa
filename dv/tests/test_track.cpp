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

// offset update count of the k-th run after a cold restart: the second run is skipped
unsigned ramp_count(unsigned k) { return k < 3 ? 1u : k - 1u; }

// double-precision offsets after each of the first runs from a zero state, for a constant
// offset error: the result of window W is swapped in at window W + 2, so run k sees the
// correction of run k - 2
std::vector<double> ramp_recursion(double target, int runs, unsigned ko, double limit) {
  std::vector<double> state;
  double before = 0.0;
  double last = 0.0;
  for (int k = 1; k <= runs; ++k) {
    double next = last;
    if (k != 2) {
      const double mu = std::ldexp(1.0, -static_cast<int>(ramp_step(ramp_count(k), ko)));
      next = std::clamp(last + mu * (target - before), -limit, limit);
    }
    before = last;
    last = next;
    state.push_back(next);
  }
  return state;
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

// the offset update count, step and skip of every run started after a cold restart
bool check_ramp(EstEnv& env, uint64_t restart_cycle, unsigned ko, const char* phase) {
  bool ok = true;
  unsigned k = 0;
  for (const EstEnv::Run& r : env.runs) {
    if (r.cycle <= restart_cycle) continue;
    ++k;
    const LoopTrace& t = r.run.trace;
    const unsigned n = ramp_count(k);
    ok &= TIC_CHECK(t.off_count == n && t.koe == ramp_step(n, ko) && t.off_skip == (k == 2),
                    "%s: run %u on window %llu: count %u KOe %u skip %d, expected %u, %u and %d",
                    phase, k, static_cast<unsigned long long>(r.window), t.off_count, t.koe,
                    t.off_skip, n, ramp_step(n, ko), k == 2);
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
// ACT_* is checked against the models after every result swap, and the model's offsets from
// reset against the double-precision recursion started from the first update.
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
  const int cold_runs = 6;
  const int override_runs = 4;
  const uint64_t limit = tb.cycle() + 30 * tb.window_cycles(12);
  std::vector<CoefBank> banks;
  for (int k = 1; k <= cold_runs; ++k) {
    TIC_REQUIRE(next_result(tb, env, limit), "no loop result for run %d", k);
    char where[48];
    std::snprintf(where, sizeof where, "run %d from reset", k);
    check_active(tb, env, where);
    banks.push_back(env.coef.active);
  }
  check_ramp(env, 0, ko, "from reset");
  TIC_REQUIRE(env.runs.size() >= static_cast<size_t>(cold_runs), "%zu runs",
              env.runs.size());
  for (int k = 1; k < cold_runs; ++k)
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
    const std::vector<double> expect =
        ramp_recursion(static_cast<double>(banks[0].off[c]), cold_runs, ko, limit_off);
    for (int k = 1; k <= cold_runs; ++k) {
      const double error = std::fabs(static_cast<double>(banks[k - 1].off[c]) - expect[k - 1]);
      worst = std::max(worst, error);
      TIC_CHECK(error <= tolerance, "run %d ch %d: model offset %lld, recursion %.1f", k, c,
                static_cast<long long>(banks[k - 1].off[c]), expect[k - 1]);
    }
    TIC_CHECK(banks[1].off[c] == banks[0].off[c],
              "ch %d: the skipped run moved ACT_OFF from %lld to %lld", c,
              static_cast<long long>(banks[0].off[c]), static_cast<long long>(banks[1].off[c]));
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
  for (int k = 1; k <= override_runs; ++k) {
    TIC_REQUIRE(next_result(tb, env, limit), "no loop result for run %d after the override",
                k);
    char where[48];
    std::snprintf(where, sizeof where, "run %d after the override", k);
    check_active(tb, env, where);
  }
  check_ramp(env, apply_cycle, ko, "after the override");
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
  figure("track_offset_ramp num_ch=%d ko=%u first_move=%lld recursion_error=%.1f", nc, ko,
         static_cast<long long>(largest), worst);
}

// cold starts with every sub-ADC offset one LSB inside the correction range, with random signs
// and then with channel 0 alone at the positive end. The first update takes the whole offset
// and the skipped run keeps it, so no run may reach the offset clamp. A window mean of noise
// clear of every multiple of fs/NUM_CH is off by up to about 0.35 LSB, which sets the margin
// and the tolerance.
namespace {

void cold_offset_range_case(Tb& tb, double band_lo, double band_hi) {
  const int nc = tb.num_ch();
  const double magnitude = 63.0;
  const double unit = 64.0;
  const double limit_off = TIC_OFF_CLAMP;
  const double tolerance = 40.0;
  const int runs = 8;
  const char* const patterns[] = {"random signs", "one positive"};
  double worst = 0.0;
  int checked = 0;

  for (int pattern = 0; pattern < 2; ++pattern) {
    EstEnv env(tb);
    AdcModel adc(nc, tb.data_w(), tb.seed() + static_cast<uint64_t>(pattern));
    adc.zero_mismatch();
    std::vector<double> target(nc);
    for (int c = 0; c < nc; ++c) {
      const bool positive = pattern == 0 ? tb.rand_int(0, 1) == 1 : c == 0;
      adc.channel(c).offset_lsb = positive ? magnitude : -magnitude;
      target[c] = unit * adc.channel(c).offset_lsb;
    }
    adc.add_noise_band(band_lo, band_hi, 0.25, 200);
    AdcSource src(tb, adc);
    cold_start(tb);
    const unsigned ko = est_read(tb, TIC_REG_STEP) & 0xFu;

    // every run from the cold start, against the models, STICKY_MISC and the recursion
    const uint64_t limit = tb.cycle() + (runs + 8) * tb.window_cycles(12);
    for (int k = 1; k <= runs; ++k) {
      const bool found = next_result(tb, env, limit);
      TIC_REQUIRE(found, "%s: no loop result for run %d, STATUS 0x%08x", patterns[pattern], k,
                  est_read(tb, TIC_REG_STATUS));
      char where[48];
      std::snprintf(where, sizeof where, "%s, run %d", patterns[pattern], k);
      check_active(tb, env, where);
      const uint32_t misc = est_read(tb, TIC_REG_STICKY_MISC);
      TIC_CHECK((misc & TIC_SM_CLAMP_OFF) == 0, "%s: STICKY_MISC 0x%x", where, misc);
    }
    check_ramp(env, 0, ko, patterns[pattern]);
    TIC_REQUIRE(env.runs.size() >= static_cast<size_t>(runs), "%s: %zu runs", patterns[pattern],
                env.runs.size());
    for (int k = 0; k < runs; ++k) {
      const EstEnv::Run& r = env.runs[k];
      TIC_CHECK(r.window == env.runs[0].window + static_cast<uint64_t>(k),
                "%s: run %d on window %llu, the first on %llu", patterns[pattern], k + 1,
                static_cast<unsigned long long>(r.window),
                static_cast<unsigned long long>(env.runs[0].window));
      TIC_CHECK((r.run.clamp_hit & 1u) == 0, "%s: run %d hit the offset clamp in the model",
                patterns[pattern], k + 1);
    }

    // the shadow offsets of every run against the double-precision recursion
    for (int c = 0; c < nc; ++c) {
      const std::vector<double> expect = ramp_recursion(target[c], runs, ko, limit_off);
      for (int k = 1; k <= runs; ++k) {
        const int64_t state = env.runs[k - 1].run.result.off[c];
        const double result = std::ldexp(static_cast<double>(state), -10);
        const double error = std::fabs(result - expect[k - 1]);
        worst = std::max(worst, error);
        ++checked;
        TIC_CHECK(error <= tolerance, "%s: run %d ch %d: offset %.1f, recursion %.1f",
                  patterns[pattern], k, c, result, expect[k - 1]);
      }
    }
    TIC_CHECK(env.errors == 0, "%s: %u observer checks failed", patterns[pattern], env.errors);
  }
  figure("cold_offset_range num_ch=%d band=%.3f-%.3f runs=%d offsets_checked=%d "
         "recursion_error=%.2f",
         nc, band_lo, band_hi, runs, checked, worst);
}

}  // namespace

// between 3 fs/16 and fs/4, clear of k fs/NUM_CH at every NUM_CH
TIC_TEST(cold_offset_range, TIC_CFG_DEFAULT | TIC_CFG_SMALL) {
  cold_offset_range_case(tb, 0.195, 0.245);
}

// at DATA_W 14 a window mean of this noise scatters by about 1.5 LSB, more than the margin
TIC_TEST(cold_offset_range_large, TIC_PERF | TIC_CFG_LARGE) {
  cold_offset_range_case(tb, 0.195, 0.245);
}

// a band that holds 3 fs/16, which one window cannot tell from an offset at NUM_CH 16
TIC_TEST(cold_offset_range_on_mode, TIC_PERF) { cold_offset_range_case(tb, 0.14, 0.23); }

}  // namespace tic
