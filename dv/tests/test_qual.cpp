#include <algorithm>
#include <cmath>
#include <cstdio>
#include <deque>
#include <random>
#include <vector>

#include "est_env.h"
#include "est_usecase.h"
#include "tic_regs.h"

namespace tic {

namespace {

// the snapshot and the verdict of one window against the model
bool check_verdict(Tb& tb, const WindowVerdict& v, const char* where) {
  const int nc = tb.num_ch();
  const unsigned long long w = v.window;
  bool ok = check_reasons(tb, v, where);
  const uint32_t cnt = est_read(tb, TIC_REG_SNAP_CNT);
  const uint32_t gated = est_read(tb, TIC_REG_SNAP_GATED);
  ok &= TIC_CHECK(cnt == v.snap.cnt, "%s, window %llu: SNAP_CNT %u, model %u", where, w, cnt,
                  v.snap.cnt);
  ok &= TIC_CHECK(gated == v.snap.gated, "%s, window %llu: SNAP_GATED %u, model %u", where, w,
                  gated, v.snap.gated);
  for (int c = 0; c < nc; ++c) {
    const uint32_t s1 = est_read(tb, TIC_REG_SNAP(c) + TIC_SNAP_S1_LO);
    const uint32_t want = static_cast<uint32_t>(v.snap.sums.s1[c]);
    if (s1 != want) {
      ok = TIC_CHECK(false, "%s, window %llu: S1[%d] low word 0x%08x, model 0x%08x", where, w, c,
                     s1, want);
      break;
    }
  }
  return ok;
}

// the next verdict once its cycle has passed; the environment releases it in that cycle
bool settle_verdict(Tb& tb, EstEnv& env, uint64_t& seen_at, WindowVerdict& v) {
  if (env.verdicts.empty()) return false;
  if (seen_at == 0) seen_at = tb.cycle();
  if (tb.cycle() < seen_at + 2) return false;
  v = env.verdicts.front();
  env.verdicts.pop_front();
  seen_at = env.verdicts.empty() ? 0 : tb.cycle();
  return true;
}

enum BurstKind { kNoise, kToneDc, kToneAlt, kQuiet };

struct ToneBursts {
  uint64_t left = 0;
  BurstKind kind = kNoise;
};

}  // namespace

// bursts of a tone at fs / NUM_CH or fs / (2 NUM_CH) and of near silence over noise, with
// invalid words: sub-block verdicts, gated words and window sums follow the model window by
// window
TIC_TEST(qual_sub_block_gating, TIC_ALL) {
  const int nc = tb.num_ch();
  const int windows = 12;
  tb.set_cycle_limit((windows + 4) * tb.window_cycles(12) + 20000);
  EstEnv env(tb);
  AdcModel adc(nc, tb.data_w(), tb.seed());
  // offsets of at most 16 s units keep the near-silent bursts under the power floor
  adc.randomize(std::min(2.0, std::ldexp(0.5, tb.data_w() - 10)), 0.005, 0.001);
  adc.add_noise_band(0.05, 0.35, 0.15, 64);
  AdcModel dc = adc;
  dc.add_tone(1.0 / nc, 0.6, 0.4);
  AdcModel alt = adc;
  alt.add_tone(0.5 / nc, 0.6, 0.4);
  AdcSource src(tb, adc);
  ToneBursts b;
  uint64_t on_words = 0;
  src.override_word = [&](uint64_t, Word& w) {
    int32_t dc_codes[AdcModel::kLanes];
    int32_t alt_codes[AdcModel::kLanes];
    uint16_t dc_ovr = 0;
    uint16_t alt_ovr = 0;
    dc.next_word(dc_codes, &dc_ovr);
    alt.next_word(alt_codes, &alt_ovr);
    if (b.left == 0) {
      b.kind = b.kind != kNoise ? kNoise : static_cast<BurstKind>(tb.rand_int(kToneDc, kQuiet));
      b.left = b.kind != kNoise ? static_cast<uint64_t>(tb.rand_int(1, 40))
                                : static_cast<uint64_t>(tb.rand_int(8, 400));
    }
    --b.left;
    if (tb.rand_int(0, 63) == 0) w.valid = false;
    if (b.kind == kNoise) return true;
    ++on_words;
    for (int l = 0; l < kLanes; ++l) {
      if (b.kind == kToneDc) w.s[l] = dc_codes[l];
      if (b.kind == kToneAlt) w.s[l] = alt_codes[l];
      if (b.kind == kQuiet) w.s[l] = (l % nc) & 1;
    }
    w.ovr = b.kind == kToneDc ? dc_ovr : (b.kind == kToneAlt ? alt_ovr : 0);
    return true;
  };

  cold_start(tb);
  env.verdicts.clear();
  int judged = 0;
  int eligible = 0;
  uint64_t seen_at = 0;
  while (judged < windows) {
    tb.step();
    WindowVerdict v;
    if (!settle_verdict(tb, env, seen_at, v)) continue;
    check_verdict(tb, v, "qual_sub_block_gating");
    ++judged;
    if (v.eligible) ++eligible;
  }
  uint64_t tripped_dc = 0;
  uint64_t tripped_alt = 0;
  uint64_t floored = 0;
  for (const SubBlockVerdict& s : env.stats.sub_blocks) {
    if (s.reasons & est::kBrToneDc) ++tripped_dc;
    if (s.reasons & est::kBrToneAlt) ++tripped_alt;
    if (s.floored != 0) ++floored;
  }
  uint64_t tone_gated = 0;
  uint64_t passed_with_gating = 0;
  for (const BlockVerdict& k : env.stats.blocks) {
    tone_gated += k.tone_gated;
    if (k.pass && k.tone_gated != 0) ++passed_with_gating;
  }
  check_active(tb, env, "qual_sub_block_gating");
  figure("qual_sub_block_gating num_ch=%d windows=%d eligible=%d sub_blocks=%zu tripped_dc=%llu "
         "tripped_alt=%llu below_floor=%llu tone_gated_words=%llu burst_words=%llu "
         "passed_blocks_with_gating=%llu",
         nc, judged, eligible, env.stats.sub_blocks.size(),
         static_cast<unsigned long long>(tripped_dc), static_cast<unsigned long long>(tripped_alt),
         static_cast<unsigned long long>(floored), static_cast<unsigned long long>(tone_gated),
         static_cast<unsigned long long>(on_words),
         static_cast<unsigned long long>(passed_with_gating));
  // the alternating test trips only at NUM_CH 4; above it the bursts are left to the estimator
  const bool alt_ok = nc == 4 ? tripped_alt > 0 : tripped_alt == 0;
  TIC_CHECK(tripped_dc > 0 && alt_ok && floored > 0,
            "stimulus: %llu sub-blocks tripped as DC-class, %llu as alternating, %llu tones "
            "under the power floor",
            static_cast<unsigned long long>(tripped_dc),
            static_cast<unsigned long long>(tripped_alt), static_cast<unsigned long long>(floored));
  TIC_CHECK(passed_with_gating > 0 && eligible > 0,
            "stimulus: %llu passing blocks with gated words, %d eligible windows",
            static_cast<unsigned long long>(passed_with_gating), eligible);
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

// a tone on its own images fades against a steady tone at 0.2013 fs in ramps of 512
// sub-blocks, so its sub-block ratio falls through the condition and then through the held
// threshold. Every other ramp has quiet gaps of three sub-blocks just past the condition.
// Windows follow the model, and the model sees tests held, released by the 32 sub-block limit
// and ended by a quiet sub-block.
TIC_TEST(qual_tone_hold, TIC_ALL) {
  const int nc = tb.num_ch();
  const uint64_t ramp = 4096;
  const uint64_t ramps = 8;
  const uint64_t len = tb.window_cycles(12);
  const int windows = static_cast<int>(ramp * ramps / len);
  tb.set_cycle_limit((windows + 4) * len + 20000);
  EstEnv env(tb);
  const double full = std::ldexp(1.0, tb.data_w() - 1);
  std::normal_distribution<double> noise(0.0, 1.0);

  // the tone's phase turns by pi / NUM_CH at every sub-block start of the window count, a
  // whole turn per block, in a direction drawn for each ramp. A whole block sums the tone to
  // zero and passes, and the step test, against its own threshold, reads 1 - cos(pi / NUM_CH)
  // (0.29 at NUM_CH 4) of the plain test and never trips. A phase drawn anew for every
  // sub-block meets the step test in most sub-blocks, and then no hold reaches the limit.
  const double turn = M_PI / nc;
  double phase = std::uniform_real_distribution<double>(0.0, 2.0 * M_PI)(tb.rng());
  double direction = 1.0;
  uint64_t origin = 0;
  tb.set_source([&](uint64_t cycle) {
    Word w;
    w.valid = true;
    const uint64_t n = cycle >= origin ? cycle - origin : 0;
    const uint64_t r = n / ramp % ramps;
    const uint64_t at = n % ramp;
    if (at == 0) direction = tb.rand_bits(1) ? 1.0 : -1.0;
    if (env.head.count() % 8 == 0) phase += direction * turn;
    if (r % 2 == 1 && at >= 1888 && at < 2232 && (at - 1888) % 160 < 24) {
      for (int l = 0; l < kLanes; ++l) w.s[l] = (l % nc) & 1;
      return w;
    }
    // the alternating tone takes half the ramps at NUM_CH 4
    const double f = nc == 4 && r % 4 >= 2 ? 0.5 / nc : 1.0 / nc;
    const double a = 0.4 * (1.0 - 0.4 * static_cast<double>(at) / ramp);
    for (int l = 0; l < kLanes; ++l) {
      const double m = static_cast<double>(16 * cycle + l);
      const double x = full * (a * std::cos(phase + 2.0 * M_PI * std::fmod(f * m, 1.0)) +
                               0.4 * std::cos(2.0 * M_PI * std::fmod(0.2013 * m, 1.0))) +
                       noise(tb.rng());
      w.s[l] = std::clamp<int32_t>(static_cast<int32_t>(std::lround(x)), tb.sample_min(),
                                   tb.sample_max());
    }
    return w;
  });

  // frozen at the identity set, so that no offset update lifts the quiet gaps
  tb.reset(4);
  origin = tb.cycle();
  write_ctrl(tb, TIC_MODE_FROZEN, 7);
  env.verdicts.clear();
  int judged = 0;
  uint64_t seen_at = 0;
  while (judged < windows) {
    tb.step();
    WindowVerdict v;
    if (!settle_verdict(tb, env, seen_at, v)) continue;
    check_verdict(tb, v, "qual_tone_hold");
    ++judged;
  }
  check_active(tb, env, "qual_tone_hold");
  tb.clear_source();

  // held trips, releases by the limit and holds ended by a quiet sub-block, per test
  const std::deque<SubBlockVerdict>& subs = env.stats.sub_blocks;
  const unsigned bits[2] = {est::kBrToneDc, est::kBrToneAlt};
  uint64_t held[2] = {};
  uint64_t released[2] = {};
  uint64_t quiet_ended[2] = {};
  for (size_t i = 1; i < subs.size(); ++i) {
    for (int t = 0; t < 2; ++t) {
      if (subs[i].held & bits[t]) ++held[t];
      if (!(subs[i].above_held & bits[t]) || (subs[i].reasons & bits[t])) continue;
      bool recent = false;
      for (size_t j = i >= 32 ? i - 32 : 0; j < i; ++j)
        recent |= (subs[j].reasons & ~subs[j].held & bits[t]) != 0;
      if ((subs[i - 1].reasons & bits[t]) && !recent) ++released[t];
      if (subs[i - 1].quiet && recent) ++quiet_ended[t];
    }
  }
  uint64_t tone_blocks = 0;
  for (const BlockVerdict& k : env.stats.blocks)
    if (k.own & (est::kBrToneDc | est::kBrToneAlt)) ++tone_blocks;
  figure("qual_tone_hold num_ch=%d windows=%d sub_blocks=%zu held_dc=%llu released_dc=%llu "
         "quiet_ended_dc=%llu held_alt=%llu released_alt=%llu quiet_ended_alt=%llu blocks=%zu "
         "blocks_failed_on_tone=%llu",
         nc, judged, subs.size(), static_cast<unsigned long long>(held[0]),
         static_cast<unsigned long long>(released[0]),
         static_cast<unsigned long long>(quiet_ended[0]),
         static_cast<unsigned long long>(held[1]), static_cast<unsigned long long>(released[1]),
         static_cast<unsigned long long>(quiet_ended[1]), env.stats.blocks.size(),
         static_cast<unsigned long long>(tone_blocks));
  for (int t = 0; t < 2; ++t) {
    // the alternating test trips only at NUM_CH 4
    if (t == 1 && nc != 4) {
      TIC_CHECK(held[1] == 0, "%llu alternating holds at NUM_CH %d",
                static_cast<unsigned long long>(held[1]), nc);
      continue;
    }
    TIC_CHECK(held[t] > 0 && released[t] > 0 && quiet_ended[t] > 0,
              "stimulus, %s test: %llu held, %llu released by the limit, %llu ended by a quiet "
              "sub-block",
              t == 0 ? "DC-class" : "alternating", static_cast<unsigned long long>(held[t]),
              static_cast<unsigned long long>(released[t]),
              static_cast<unsigned long long>(quiet_ended[t]));
  }
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

namespace {

struct Threshold {
  const char* name;
  uint32_t addr;
  uint32_t pass;
  uint32_t fail;
};

// permissive values, so that only the threshold under test decides
void open_thresholds(Tb& tb) {
  est_write(tb, TIC_REG_POW_MIN, 0);
  est_write(tb, TIC_REG_TONE_TH, 0xFFFF);
  est_write(tb, TIC_REG_RHO_DC_TH, 0xFFFF);
  est_write(tb, TIC_REG_RHO_NYQ_TH, 0xFFFF);
  est_write(tb, TIC_REG_GATE_MAX, 255);
  est_write(tb, TIC_REG_MIN_FILL, 0);
}

}  // namespace

// every qualifier threshold rewritten at every cycle offset of a block, with a random pass or
// fail value each time: each block is judged with the value of its first word
TIC_TEST(qual_threshold_write, TIC_ALL) {
  const int nc = tb.num_ch();
  const uint64_t len = tb.window_cycles(12);
  const uint64_t block = uint64_t{16} << (nc == 4 ? 2 : nc == 8 ? 3 : 4);
  const int windows = 6;
  tb.set_cycle_limit(6 * (windows + 4) * len + 40000);
  EstEnv env(tb);
  AdcModel adc(nc, tb.data_w(), tb.seed());
  adc.randomize(2.0, 0.005, 0.001);
  AdcSource src(tb, adc);
  double invalid_rate = 0.0;
  src.gate = [&](uint64_t) {
    return invalid_rate == 0.0 || adc.uniform() >= invalid_rate;
  };

  // s units: 13 bits, so the noise power per sample is about (0.2 * 4096)^2
  const Threshold cases[] = {
      {"POW_MIN", TIC_REG_POW_MIN, 160000, 2700000},
      {"TONE_TH", TIC_REG_TONE_TH, 62000, 16384},
      {"RHO_DC_TH", TIC_REG_RHO_DC_TH, 58982, 13107},
      {"RHO_NYQ_TH", TIC_REG_RHO_NYQ_TH, 58982, 13107},
      {"GATE_MAX", TIC_REG_GATE_MAX, 200, 40},
      {"MIN_FILL", TIC_REG_MIN_FILL, 100, 220},
  };
  tb.reset(4);
  write_ctrl(tb, TIC_MODE_TRACKING, 0);
  while (env.head.count() != 0) tb.step();
  const uint64_t origin = tb.cycle();

  for (const Threshold& k : cases) {
    adc.clear_signal();
    adc.add_noise_band(0.2, 0.3, 0.2, 64);
    invalid_rate = 0.0;
    if (k.addr == TIC_REG_TONE_TH) adc.add_tone(1.0 / nc, 0.28, 0.3);
    if (k.addr == TIC_REG_RHO_DC_TH) adc.add_tone(0.03, 0.28, 0.0);
    if (k.addr == TIC_REG_RHO_NYQ_TH) adc.add_tone(0.45, 0.28, 0.0);
    if (k.addr == TIC_REG_GATE_MAX) invalid_rate = 0.125;
    if (k.addr == TIC_REG_MIN_FILL) invalid_rate = 0.125;
    open_thresholds(tb);

    // one whole window on the new stimulus before the sweep
    while (env.head.count() != 0) tb.step();
    tb.step(len);
    env.verdicts.clear();

    std::vector<bool> covered(block, false);
    int judged = 0;
    int fails = 0;
    int passes = 0;
    uint64_t seen_at = 0;
    while (judged < windows) {
      WindowVerdict v;
      if (settle_verdict(tb, env, seen_at, v)) {
        // the first verdict may cover the window before the sweep
        if (judged++ > 0) check_verdict(tb, v, k.name);
        continue;
      }
      const bool fail = tb.rand_int(0, 3) == 0;
      const int idle = tb.rand_int(0, 1);
      const ApbResult r = tb.apb_write(k.addr, fail ? k.fail : k.pass, 0xF, idle);
      TIC_CHECK(!r.slverr, "%s write refused", k.name);
      // offset from the cycle the block's first word leaves on o_data
      const uint64_t offset = (r.cycle - origin + len - kLatency) % len % block;
      covered[offset] = true;
      fail ? ++fails : ++passes;
    }
    int missing = 0;
    for (bool c : covered) missing += c ? 0 : 1;
    figure("qual_threshold_write num_ch=%d register=%s windows=%d writes=%d fail_values=%d "
           "offsets_missed=%d",
           nc, k.name, judged - 1, fails + passes, fails, missing);
    TIC_CHECK(missing == 0, "%s: %d of %llu block offsets had no write", k.name, missing,
              static_cast<unsigned long long>(block));
  }
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

}  // namespace tic
