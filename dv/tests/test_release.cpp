#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <vector>

#include "est_env.h"
#include "est_usecase.h"
#include "helpers.h"
#include "tic_model_dp.h"
#include "tic_regs.h"

namespace tic {

namespace {

constexpr uint32_t kVersion = 0x00010001u;
constexpr uint32_t kBlockId = 0x54494143u;

// the next verdict of the model, returned once the loop run on it is over
WindowVerdict settled_verdict(Tb& tb, EstEnv& env) {
  const uint64_t limit = tb.cycle() + 2 * tb.window_cycles(24) + 10000;
  while (env.verdicts.empty() && tb.cycle() < limit) tb.step();
  TIC_REQUIRE(!env.verdicts.empty(), "no window verdict in the model");
  const WindowVerdict v = env.verdicts.back();
  env.verdicts.clear();
  // past the end of the longest run, one that ends an estimator epoch
  tb.step(loop_run_cycles(tb.num_ch(), true) + 150);
  return v;
}

// after a loop result the gain and skew state means lie in [-1/2, 1/2) state
// unit and each active value rounds its state, so no active sum can exceed
// NUM_CH / 2 in magnitude
void check_mean_free(Tb& tb, const ActBank& a, const char* where) {
  int64_t gain = 0;
  int64_t skew = 0;
  for (int c = 0; c < tb.num_ch(); ++c) {
    gain += a.bank.gain[c];
    skew += a.bank.skew[c];
  }
  const int64_t limit = tb.num_ch() / 2;
  TIC_CHECK(std::llabs(gain) <= limit && std::llabs(skew) <= limit,
            "%s: ACT_GAIN sums to %lld and ACT_SKEW to %lld, limit %lld", where,
            static_cast<long long>(gain), static_cast<long long>(skew),
            static_cast<long long>(limit));
}

uint32_t clamp_bits(unsigned clamp_hit) {
  uint32_t bits = 0;
  if (clamp_hit & 1u) bits |= TIC_SM_CLAMP_OFF;
  if (clamp_hit & 2u) bits |= TIC_SM_CLAMP_GAIN;
  if (clamp_hit & 4u) bits |= TIC_SM_CLAMP_SKEW;
  return bits;
}

// small mismatches and a tone at half the usual level, so nothing clips
void quiet_converter(Tb& tb, AdcModel& adc) {
  adc.randomize(4.0, 0.002, 0.0005);
  adc.add_tone(random_tone(tb), 0.5 * tone_amplitude(tb.data_w()), 0.3);
  adc.commit();
}

}  // namespace

// ID and VERSION against the literals of the register map
TIC_TEST(release_id_version, TIC_ALL) {
  Scoreboard sb(tb);
  tb.set_source([&tb](uint64_t) { return random_source_word(tb, 0.9, 0.01, -200, 200); });
  tb.reset(2);
  const uint32_t version = est_read(tb, TIC_REG_VERSION);
  TIC_CHECK(version == kVersion, "VERSION reads 0x%08x, expected 0x%08x", version, kVersion);
  TIC_CHECK((version >> 16) == 1u && (version & 0xFFFFu) == 1u, "VERSION %u.%u, expected 1.1",
            version >> 16, version & 0xFFFFu);
  const uint32_t id = est_read(tb, TIC_REG_ID);
  TIC_CHECK(id == kBlockId, "ID reads 0x%08x, expected 0x%08x", id, kBlockId);

  // unchanged by a refused write, traffic and a swap
  const ApbResult w = tb.apb_write(TIC_REG_VERSION, 0x00020001u);
  TIC_CHECK(w.slverr, "write to VERSION without PSLVERR");
  set_mode(tb, TIC_MODE_FROZEN);
  write_foreground(tb, random_set(tb, 500, 500, 100));
  request_apply(tb);
  run_to_window_start(tb, sb.model());
  tb.step(100);
  TIC_CHECK(est_read(tb, TIC_REG_VERSION) == kVersion, "VERSION changed after traffic and a swap");
  TIC_CHECK(est_read(tb, TIC_REG_ID) == kBlockId, "ID changed after traffic and a swap");
  TIC_CHECK(est_read(tb, TIC_REG_EPOCH) == 1, "EPOCH after one apply");
}

// error reads return zero data, and an access cycle without its own setup
// cycle ends at once with an error and has no effect
TIC_TEST(release_apb_errors, TIC_ALL) {
  Scoreboard sb(tb);
  tb.set_source([&tb](uint64_t) { return random_source_word(tb, 0.9, 0.0, -300, 300); });
  tb.reset(2);
  const int nc = tb.num_ch();

  // error reads, each after a read of a nonzero register
  std::vector<uint32_t> bad = {0x00Cu, 0x01Cu, 0x05Cu, 0x2C8u, 0x60Cu, 0x718u, 0xFFCu,
                               TIC_REG_ID + 1, TIC_REG_VERSION + 2, TIC_REG_CTRL + 3,
                               TIC_REG_STATUS + 1};
  if (nc < 16) {
    bad.push_back(TIC_REG_FG_OFF(nc));
    bad.push_back(TIC_REG_ACT_SKEW(15));
    bad.push_back(TIC_REG_SNAP(nc) + 4);
  }
  for (uint32_t a : bad) {
    TIC_CHECK(est_read(tb, TIC_REG_ID) == kBlockId, "ID before the read of 0x%03x", a);
    const ApbResult r = tb.apb_read(a);
    TIC_CHECK(r.slverr && r.data == 0, "read of 0x%03x: PSLVERR %d data 0x%08x, expected 1 and 0",
              a, r.slverr, r.data);
  }

  ApbPins& p = tb.apb_pins();

  // access cycles straight from idle
  for (bool write : {true, false}) {
    p = ApbPins{};
    p.psel = true;
    p.penable = true;
    p.pwrite = write;
    p.paddr = write ? TIC_REG_WINDOW : TIC_REG_ID;
    p.pwdata = 20;
    p.pstrb = 0xF;
    tb.step(1);
    const CycleIo& io = tb.last();
    TIC_CHECK(io.pready && io.pslverr && io.prdata == 0,
              "%s access without a setup cycle: o_pready %d o_pslverr %d o_prdata 0x%08x",
              write ? "write" : "read", io.pready, io.pslverr, io.prdata);
    p = ApbPins{};
    tb.step(1);
  }
  TIC_CHECK(est_read(tb, TIC_REG_WINDOW) == 12, "WINDOW written without a setup cycle");

  // a write whose access phase runs on through a reset
  p = ApbPins{};
  p.psel = true;
  p.pwrite = true;
  p.paddr = TIC_REG_WINDOW;
  p.pwdata = 21;
  p.pstrb = 0xF;
  tb.step(1);
  p.penable = true;
  tb.set_rst_n(false);
  tb.step(2);
  tb.set_rst_n(true);
  tb.step(1);
  TIC_CHECK(tb.last().pready && tb.last().pslverr,
            "write held through a reset not ended with PSLVERR in the first cycle after it");
  p = ApbPins{};
  tb.step(1);
  TIC_CHECK(est_read(tb, TIC_REG_WINDOW) == 12, "write held through a reset took effect");
  est_write(tb, TIC_REG_WINDOW, 13);
  TIC_CHECK(est_read(tb, TIC_REG_WINDOW) == 13, "first full write after the reset lost");
  TIC_CHECK(sb.apb_compared() > 50, "model compared %llu apb cycles",
            static_cast<unsigned long long>(sb.apb_compared()));
}

// IRQ_STATUS CONVERGED is set when CONVERGED rises, again on a later rise,
// and not while CONVERGED stays high
TIC_TEST(release_irq_converged, TIC_ALL) {
  // below DATA_W 12 the quantisation noise scatters the gain estimate of two blocks beyond the
  // largest CONV_GAIN, so the epochs grow with it
  const unsigned log2_blocks = tb.data_w() >= 12 ? 1 : 1 + 2 * (12 - tb.data_w());
  const uint64_t budget = short_epoch_cycles(tb, 6, log2_blocks);
  tb.set_cycle_limit(budget + 20 * tb.window_cycles(12));
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  quiet_converter(tb, adc);
  AdcSource src(tb, adc);
  cold_start(tb);
  // CONVERGED also needs a quiet gain and skew update, so epochs are kept short
  short_epochs(tb, log2_blocks, 4, 1);
  est_write(tb, TIC_REG_CONV_OFF, 0xFFFF);
  est_write(tb, TIC_REG_CONV_GAIN, 0xFFFF);
  est_write(tb, TIC_REG_CONV_SKEW, 0xFFFF);
  est_write(tb, TIC_REG_CONV_WIN, 2);
  est_write(tb, TIC_REG_IRQ_EN, TIC_IRQ_CONVERGED);

  bool was = false;
  bool pending = false;
  int rises = 0;
  int high_windows = 0;
  int low_after_fall = 0;
  enum Phase { kFirstRise, kHeld, kFall, kSecondRise, kDone };
  Phase phase = kFirstRise;
  const uint64_t limit = tb.cycle() + budget;
  while (phase != kDone && tb.cycle() < limit) {
    const WindowVerdict v = settled_verdict(tb, env);
    const bool now = env.loop.converged();
    if (now && !was) {
      pending = true;
      ++rises;
    }
    was = now;

    const uint32_t status = est_read(tb, TIC_REG_STATUS);
    const uint32_t irq = est_read(tb, TIC_REG_IRQ_STATUS);
    TIC_CHECK(((status & TIC_STATUS_CONVERGED) != 0) == now, "window %llu: CONVERGED %d, model %d",
              static_cast<unsigned long long>(v.window), (status & TIC_STATUS_CONVERGED) != 0, now);
    TIC_CHECK(((irq & TIC_IRQ_CONVERGED) != 0) == pending,
              "window %llu: IRQ_STATUS 0x%x, CONVERGED event %s",
              static_cast<unsigned long long>(v.window), irq, pending ? "pending" : "not pending");
    TIC_CHECK(tb.last().irq == pending, "window %llu: o_irq %d with CONVERGED enabled and %s",
              static_cast<unsigned long long>(v.window), tb.last().irq,
              pending ? "pending" : "not pending");

    switch (phase) {
      case kFirstRise:
        if (now) {
          est_write(tb, TIC_REG_IRQ_STATUS, TIC_IRQ_CONVERGED);
          pending = false;
          phase = kHeld;
        }
        break;
      case kHeld:
        if (now && ++high_windows == 3) {
          // no run is quiet below a threshold of 0
          est_write(tb, TIC_REG_CONV_OFF, 0);
          est_write(tb, TIC_REG_CONV_GAIN, 0);
          est_write(tb, TIC_REG_CONV_SKEW, 0);
          phase = kFall;
        }
        break;
      case kFall:
        if (!now && ++low_after_fall == 2) {
          est_write(tb, TIC_REG_CONV_OFF, 0xFFFF);
          est_write(tb, TIC_REG_CONV_GAIN, 0xFFFF);
          est_write(tb, TIC_REG_CONV_SKEW, 0xFFFF);
          phase = kSecondRise;
        }
        break;
      case kSecondRise:
        if (now) phase = kDone;
        break;
      default:
        break;
    }
  }
  figure("release_irq_converged num_ch=%d rises=%d high_windows=%d", tb.num_ch(), rises,
         high_windows);
  TIC_CHECK(phase == kDone && rises == 2, "stimulus: %d rises of CONVERGED, phase %d", rises,
            static_cast<int>(phase));
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

// FREEZE events in STICKY_MISC, IRQ_STATUS and o_irq, with overrange on one
// sub-ADC as the blind input
TIC_TEST(release_freeze_events, TIC_ALL) {
  const int nc = tb.num_ch();
  tb.set_cycle_limit(40 * tb.window_cycles(12));
  EstEnv env(tb);
  AdcModel adc(nc, tb.data_w(), tb.seed());
  quiet_converter(tb, adc);
  AdcSource src(tb, adc);
  cold_start(tb);
  est_write(tb, TIC_REG_IRQ_EN, TIC_IRQ_FREEZE);

  for (int w = 0; w < 3; ++w) settled_verdict(tb, env);
  est_write(tb, TIC_REG_STICKY_MISC, 0x1F);
  est_write(tb, TIC_REG_IRQ_STATUS, 0x7);
  bool event = false;
  int freezes = 0;

  auto check = [&](const WindowVerdict& v, const char* phase) {
    if (v.freeze) ++freezes;
    event |= v.freeze;
    check_reasons(tb, v, phase);
    const uint32_t misc = est_read(tb, TIC_REG_STICKY_MISC);
    const uint32_t irq = est_read(tb, TIC_REG_IRQ_STATUS);
    const unsigned long long w = v.window;
    TIC_CHECK(((misc & TIC_SM_FREEZE) != 0) == event,
              "%s, window %llu: STICKY_MISC 0x%x, freeze %s", phase, w, misc,
              event ? "expected" : "not expected");
    TIC_CHECK(((irq & TIC_IRQ_FREEZE) != 0) == event, "%s, window %llu: IRQ_STATUS 0x%x, freeze %s",
              phase, w, irq, event ? "expected" : "not expected");
    TIC_CHECK(tb.last().irq == event, "%s, window %llu: o_irq %d with FREEZE enabled", phase, w,
              tb.last().irq);
  };

  // clean traffic
  for (int w = 0; w < 2; ++w) {
    const WindowVerdict v = settled_verdict(tb, env);
    TIC_REQUIRE(v.eligible, "stimulus: clean window %llu not eligible (reasons 0x%02x 0x%02x)",
                static_cast<unsigned long long>(v.window), v.blk_reasons, v.win_reasons);
    check(v, "clean");
  }

  // an apply at the end of a window
  est_write(tb, TIC_REG_APPLY, TIC_APPLY);
  bool apply_seen = false;
  for (int w = 0; w < 2; ++w) {
    const WindowVerdict v = settled_verdict(tb, env);
    apply_seen |= v.win_reasons == est::kWrApply;
    check(v, "apply");
  }
  TIC_CHECK(apply_seen, "stimulus: no window failed for the apply alone");

  // bypass words in a tracking window
  write_ctrl(tb, TIC_MODE_BYPASS, 7);
  tb.step(20);
  write_ctrl(tb, TIC_MODE_TRACKING, 7);
  bool bypass_seen = false;
  for (int w = 0; w < 2; ++w) {
    const WindowVerdict v = settled_verdict(tb, env);
    bypass_seen |= v.win_reasons == est::kWrBypass;
    check(v, "bypass");
  }
  TIC_CHECK(bypass_seen, "stimulus: no window failed for bypass words alone");
  TIC_CHECK(freezes == 0 && !event, "%d freeze events before the blind input", freezes);

  // overrange on the last sub-ADC, tracking
  TIC_CHECK(est_read(tb, TIC_REG_STICKY_OVR) == 0, "STICKY_OVR set before the overrange");
  adc.channel(nc - 1).force_ovr = true;
  adc.commit();
  uint32_t epoch = 0;
  for (int w = 0; w < 4; ++w) {
    const WindowVerdict v = settled_verdict(tb, env);
    check(v, "overrange, tracking");
    if (w >= 1) {
      TIC_CHECK(v.freeze && (v.blk_reasons & est::kBrOvr) != 0,
                "stimulus: window %llu under overrange: freeze %d, block reasons 0x%02x",
                static_cast<unsigned long long>(v.window), v.freeze, v.blk_reasons);
    }
    const uint32_t e = est_read(tb, TIC_REG_EPOCH);
    if (w == 3)
      TIC_CHECK(e == epoch, "EPOCH moved from %u to %u with no eligible window", epoch, e);
    epoch = e;
  }
  const uint32_t ovr = est_read(tb, TIC_REG_STICKY_OVR);
  TIC_CHECK(ovr == (1u << (nc - 1)), "STICKY_OVR 0x%x, only channel %d expected", ovr, nc - 1);
  TIC_CHECK(est_read(tb, TIC_REG_IRQ_STATUS) & TIC_IRQ_SATURATION, "no SATURATION from overrange");
  check_active(tb, env, "overrange, tracking");

  // the same in frozen mode
  write_ctrl(tb, TIC_MODE_FROZEN, 7);
  est_write(tb, TIC_REG_STICKY_MISC, TIC_SM_FREEZE);
  est_write(tb, TIC_REG_IRQ_STATUS, TIC_IRQ_FREEZE);
  event = false;
  const int before = freezes;
  for (int w = 0; w < 3; ++w) check(settled_verdict(tb, env), "overrange, frozen");
  TIC_CHECK(freezes == before, "model: %d freeze events in frozen mode", freezes - before);

  // and in tracking again
  write_ctrl(tb, TIC_MODE_TRACKING, 7);
  for (int w = 0; w < 3; ++w) check(settled_verdict(tb, env), "overrange, tracking again");
  TIC_CHECK(event, "stimulus: no freeze event after tracking resumed");
  adc.channel(nc - 1).force_ovr = false;
  adc.commit();
  figure("release_freeze_events num_ch=%d freezes=%d", nc, freezes);
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

// STICKY_MISC clamp bits against the loop model, with foreground gains and
// skews whose mean removal goes past the clamps
TIC_TEST(release_clamp_sticky, TIC_ALL) {
  const int nc = tb.num_ch();
  const uint64_t len = tb.window_cycles(12);
  tb.set_cycle_limit(40 * len);
  EstEnv env(tb);
  AdcModel adc(nc, tb.data_w(), tb.seed());
  adc.zero_mismatch();
  adc.add_tone(random_tone(tb), tone_amplitude(tb.data_w()), 0.6);
  adc.commit();
  AdcSource src(tb, adc);

  // mean removal moves the last channel to about -(2 - 2/NUM_CH) times its
  // foreground value, 20% past the gain and skew clamps
  const double shift = 2.0 - 2.0 / nc;
  const int32_t gain_fg = static_cast<int32_t>(1.2 * TIC_GAIN_CLAMP / shift);
  const int32_t skew_fg = static_cast<int32_t>(1.2 * TIC_SKEW_CLAMP / shift);
  // gain and skew move at runs that end an epoch, with tracking steps from the first
  tb.set_cycle_limit(short_epoch_cycles(tb, 4) + 10 * len);
  tb.reset(4);
  LoopCfg cfg = spec_loop_cfg(tb.data_w());
  cfg.kg = 8;
  cfg.ks = 8;
  write_loop_cfg(tb, cfg);
  short_epochs(tb, 1, 0, conv_epochs_of(kEstSchedReset));
  for (int c = 0; c < nc; ++c) {
    const int32_t sign = c == nc - 1 ? -1 : 1;
    est_write(tb, TIC_REG_FG_GAIN(c), static_cast<uint32_t>(sign * gain_fg) & TIC_GAIN_FIELD_MASK);
    est_write(tb, TIC_REG_FG_SKEW(c), static_cast<uint32_t>(sign * skew_fg) & TIC_SKEW_FIELD_MASK);
  }
  est_write(tb, TIC_REG_APPLY, TIC_APPLY);
  write_ctrl(tb, TIC_MODE_TRACKING, 7);

  uint32_t expected = 0;
  uint32_t hits = 0;
  size_t runs_seen = 0;
  int results = 0;
  bool cleared = false;
  const uint64_t limit = tb.cycle() + short_epoch_cycles(tb, 4);
  while (tb.cycle() < limit) {
    const WindowVerdict v = settled_verdict(tb, env);
    for (; runs_seen < env.runs.size(); ++runs_seen) {
      expected |= clamp_bits(env.runs[runs_seen].run.clamp_hit);
      hits |= clamp_bits(env.runs[runs_seen].run.clamp_hit);
    }
    const uint32_t misc = est_read(tb, TIC_REG_STICKY_MISC);
    const uint32_t clamps = TIC_SM_CLAMP_OFF | TIC_SM_CLAMP_GAIN | TIC_SM_CLAMP_SKEW;
    TIC_CHECK((misc & clamps) == expected, "window %llu: STICKY_MISC clamp bits 0x%x, model 0x%x",
              static_cast<unsigned long long>(v.window), misc & clamps, expected);

    // the means are removed at a result with a gain or skew update
    if (!env.swaps.empty() && env.swaps.back().kind == CoefModel::kResult &&
        env.swaps.back().restart) {
      const ActBank a = read_active_bank(tb);
      if (a.ok && a.epoch == env.swaps.back().epoch) {
        check_mean_free(tb, a, "release_clamp_sticky");
        ++results;
      }
    }

    // clear once after the first hits
    if (expected != 0 && !cleared) {
      est_write(tb, TIC_REG_STICKY_MISC, clamps);
      expected = 0;
      cleared = true;
    }
  }
  check_active(tb, env, "release_clamp_sticky");
  figure("release_clamp_sticky num_ch=%d runs=%zu results=%d", nc, env.runs.size(), results);
  TIC_CHECK(hits == (TIC_SM_CLAMP_GAIN | TIC_SM_CLAMP_SKEW),
            "stimulus: the runs hit clamp bits 0x%x, gain and skew expected", hits);
  TIC_CHECK(results >= 2, "only %d gain and skew updates checked for a zero mean", results);
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

// tracking with leakage and unequal steps, ACT_* against the loop model after
// every swap and the gain and skew means after every loop result
TIC_TEST(release_loop_leakage, TIC_ALL) {
  const uint64_t len = tb.window_cycles(12);
  // swaps follow windows and updates follow epochs. Window 0 holds bypass words, so the
  // sixteenth swap comes at the start of window 18.
  const uint64_t budget = std::max(short_epoch_cycles(tb, 4), 19 * len);
  tb.set_cycle_limit(budget + 10 * len);
  EstEnv env(tb);
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  adc.add_tone(random_tone(tb), tone_amplitude(tb.data_w()), 0.5);
  AdcSource src(tb, adc);
  tb.reset(4);
  LoopCfg cfg = spec_loop_cfg(tb.data_w());
  cfg.ko = 3;
  cfg.kg = 5;
  cfg.ks = 6;
  cfg.kl = 6;
  write_loop_cfg(tb, cfg);
  // gain and skew leak at runs that end an epoch, so the epochs are short
  short_epochs(tb, 1, 0, conv_epochs_of(kEstSchedReset));
  write_ctrl(tb, TIC_MODE_TRACKING, 7);

  int checked = 0;
  int results = 0;
  int updates = 0;
  size_t seen = 0;
  const uint64_t limit = tb.cycle() + budget;
  while ((checked < 16 || updates < 3) && tb.cycle() < limit) {
    tb.step();
    if (env.swaps.size() == seen) continue;
    seen = env.swaps.size();
    const bool result = env.swaps.back().kind == CoefModel::kResult;
    if (result && env.swaps.back().restart) ++updates;
    tb.step(40);
    char where[64];
    std::snprintf(where, sizeof where, "swap %d (window %llu)", checked,
                  static_cast<unsigned long long>(env.swaps.back().window));
    if (!check_active(tb, env, where)) break;
    if (result) {
      check_mean_free(tb, read_active_bank(tb), where);
      ++results;
    }
    ++checked;

    // KL 0 for a few windows, then back
    if (checked == 8) est_write(tb, TIC_REG_STEP, TIC_STEP_KO(3) | TIC_STEP_KG(5) | TIC_STEP_KS(6));
    if (checked == 11) write_loop_cfg(tb, cfg);
  }
  figure("release_loop_leakage num_ch=%d swaps=%d loop_results=%d gain_skew_updates=%d",
         tb.num_ch(), checked, results, updates);
  TIC_CHECK(checked >= 16, "%d swaps checked of 16", checked);
  TIC_CHECK(results >= 12, "only %d loop results swapped in", results);
  TIC_CHECK(updates >= 3, "only %d results with a gain or skew update", updates);
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

// statistics saturation alone raises SATURATION and o_irq, run at NUM_CH 4
// only because a window of 2^24 samples is too long for CI elsewhere
TIC_TEST(release_stats_saturation_irq, TIC_CFG_SMALL) {
  EstEnv env(tb);
  set_fullscale_source(tb);
  tb.set_cycle_limit(tb.window_cycles(24) + 3 * tb.window_cycles(12) + 100000);
  tb.reset(2);
  write_ctrl(tb, TIC_MODE_TRACKING, 0);
  est_write(tb, TIC_REG_IRQ_EN, TIC_IRQ_SATURATION);
  est_write(tb, TIC_REG_WINDOW, 24);

  WindowVerdict v = settled_verdict(tb, env);
  TIC_REQUIRE(v.snap.win_log2 == 12 && !v.snap.sat, "stimulus: first window %u, saturated %d",
              v.snap.win_log2, v.snap.sat);
  bool freeze = v.freeze;
  uint32_t irq = est_read(tb, TIC_REG_IRQ_STATUS);
  TIC_CHECK(irq == (freeze ? TIC_IRQ_FREEZE : 0u),
            "IRQ_STATUS 0x%x before any saturation, freeze %d", irq, freeze);
  TIC_CHECK((est_read(tb, TIC_REG_STICKY_MISC) & TIC_SM_ACC_SAT) == 0,
            "ACC_SAT before any saturation");
  TIC_CHECK(!tb.last().irq, "o_irq high before any saturation");

  v = settled_verdict(tb, env);
  TIC_REQUIRE(v.snap.win_log2 == 24 && v.snap.sat,
              "stimulus: second window %u, saturated %d in the model", v.snap.win_log2, v.snap.sat);
  TIC_CHECK(est_read(tb, TIC_REG_SNAP_INFO) & TIC_SNAP_INFO_SAT, "SNAP_INFO without SAT");
  TIC_CHECK(est_read(tb, TIC_REG_STICKY_MISC) & TIC_SM_ACC_SAT, "STICKY_MISC without ACC_SAT");
  // a saturated window in tracking mode is also a freeze event
  freeze |= v.freeze;
  irq = est_read(tb, TIC_REG_IRQ_STATUS);
  const uint32_t want = TIC_IRQ_SATURATION | (freeze ? TIC_IRQ_FREEZE : 0u);
  TIC_CHECK(irq == want, "IRQ_STATUS 0x%x after a statistics saturation, expected 0x%x", irq, want);
  TIC_CHECK(tb.last().irq, "o_irq low with SATURATION enabled and pending");
  TIC_CHECK(est_read(tb, TIC_REG_STICKY_OVR) == 0 && est_read(tb, TIC_REG_STICKY_OSAT) == 0,
            "overrange or correction saturation in a stream that has neither");
  TIC_CHECK(env.errors == 0, "%u observer checks failed", env.errors);
}

}  // namespace tic
