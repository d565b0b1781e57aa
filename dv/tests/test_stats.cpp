#include <cmath>
#include <cstdio>

#include "est_env.h"
#include "est_usecase.h"
#include "tic_regs.h"

namespace tic {

namespace {

constexpr double kTwoPi = 6.283185307179586;

// stream classes that each trip one block test
enum Profile {
  kRandom,
  kSilence,
  kDcConst,
  kAlternate,
  kNearDc,
  kNearNyq,
  kOverrange,
  kInvalid,
  kDead,
  kProfiles
};

class StatsStim {
 public:
  explicit StatsStim(Tb& tb) : tb_(tb) {}

  Word next() {
    if (left_ == 0) pick();
    --left_;
    Word w;
    w.valid = true;
    const int nc = tb_.num_ch();
    const int32_t fs = tb_.sample_max();
    std::uniform_real_distribution<double> u(0.0, 1.0);
    for (int l = 0; l < kLanes; ++l) {
      const uint64_t n = 16 * word_ + l;
      double v = 0.0;
      switch (profile_) {
        case kRandom:
        case kOverrange:
        case kInvalid:
        case kDead:
          v = tb_.rand_int(-fs, fs) * 0.9;
          break;
        case kSilence:
          v = tb_.rand_int(-1, 1);
          break;
        case kDcConst:
          v = 0.6 * fs + 0.05 * fs * (l % nc);
          break;
        case kAlternate:
          v = ((n / nc) % 2 ? -0.6 : 0.6) * fs;
          break;
        case kNearDc:
          v = 0.7 * fs * std::sin(kTwoPi * 0.004 * static_cast<double>(n) + phase_);
          break;
        case kNearNyq:
          v = 0.7 * fs * std::sin(kTwoPi * 0.49 * static_cast<double>(n) + phase_);
          break;
        default:
          break;
      }
      w.s[l] = static_cast<int32_t>(std::lround(v));
    }
    if (profile_ == kOverrange && u(tb_.rng()) < ovr_rate_)
      w.ovr = static_cast<uint16_t>(1u << tb_.rand_int(0, kLanes - 1));
    const double drop = profile_ == kDead ? 1.0 : (profile_ == kInvalid ? 0.5 : 0.01);
    if (u(tb_.rng()) < drop) {
      w.valid = false;
      w.ovr = 0;
    }
    ++word_;
    return w;
  }

 private:
  void pick() {
    const int block_words = 16 * tb_.num_ch();
    profile_ = tb_.rand_int(0, 9) < 4 ? kRandom : static_cast<Profile>(tb_.rand_int(1, kProfiles - 1));
    left_ = static_cast<uint64_t>(block_words * tb_.rand_int(1, 3) + tb_.rand_int(0, block_words));
    phase_ = tb_.rand_int(0, 1000) * 0.00628;
    // half the overrange runs sit at the block limit, so both sides of it are judged
    const int limit = block_words >> est::kOvrBlockShift;
    ovr_rate_ = tb_.rand_int(0, 1) ? 0.05 : (limit + 0.5) / block_words;
  }

  Tb& tb_;
  Profile profile_ = kRandom;
  uint64_t left_ = 0;
  uint64_t word_ = 0;
  double phase_ = 0.0;
  double ovr_rate_ = 0.05;
};

void split48(int64_t v, uint32_t& lo, uint32_t& hi) {
  lo = static_cast<uint32_t>(v);
  hi = static_cast<uint32_t>(static_cast<int32_t>(static_cast<int16_t>(v >> 32)));
}

// compares the snapshot and verdict registers with the model's last verdict
void check_snapshot(Tb& tb, EstEnv& env, const WindowVerdict& v, uint64_t snapshots,
                    uint64_t verdict_cycle) {
  const int nc = tb.num_ch();
  const uint32_t count0 = est_read(tb, TIC_REG_WIN_COUNT);
  TIC_CHECK(count0 == static_cast<uint32_t>(snapshots), "window %llu: WIN_COUNT %u, model %llu",
            static_cast<unsigned long long>(v.window), count0,
            static_cast<unsigned long long>(snapshots));

  const Sums& s = v.snap.sums;
  const int64_t* sums[4] = {s.s1, s.alt, s.s2, s.x};
  const char* names[4] = {"S1", "A", "S2", "X"};
  const uint32_t offs[4] = {TIC_SNAP_S1_LO, TIC_SNAP_A_LO, TIC_SNAP_S2_LO, TIC_SNAP_X_LO};
  int bad = 0;
  for (int c = 0; c < nc; ++c) {
    for (int k = 0; k < 4; ++k) {
      uint32_t lo = 0;
      uint32_t hi = 0;
      split48(sums[k][c], lo, hi);
      const uint32_t got_lo = est_read(tb, TIC_REG_SNAP(c) + offs[k]);
      const uint32_t got_hi = est_read(tb, TIC_REG_SNAP(c) + offs[k] + 4);
      if ((got_lo != lo || got_hi != hi) && bad++ < 4) {
        TIC_CHECK(false, "window %llu: %s[%d] 0x%04x_%08x, model 0x%04x_%08x",
                  static_cast<unsigned long long>(v.window), names[k], c, got_hi & 0xFFFF,
                  got_lo, hi & 0xFFFF, lo);
      }
    }
  }
  const uint32_t cnt = est_read(tb, TIC_REG_SNAP_CNT);
  const uint32_t info = est_read(tb, TIC_REG_SNAP_INFO);
  const uint32_t gated = est_read(tb, TIC_REG_SNAP_GATED);
  TIC_CHECK(cnt == v.snap.cnt, "window %llu: SNAP_CNT %u, model %u",
            static_cast<unsigned long long>(v.window), cnt, v.snap.cnt);
  TIC_CHECK(gated == v.snap.gated, "window %llu: SNAP_GATED %u, model %u",
            static_cast<unsigned long long>(v.window), gated, v.snap.gated);
  const uint32_t info_exp = v.snap.win_log2 | (v.snap.sat ? TIC_SNAP_INFO_SAT : 0u);
  TIC_CHECK(info == info_exp, "window %llu: SNAP_INFO 0x%x, model 0x%x",
            static_cast<unsigned long long>(v.window), info, info_exp);

  // the loop has finished long before this point
  while (tb.cycle() < verdict_cycle + 600) tb.step();
  const uint32_t status = est_read(tb, TIC_REG_STATUS);
  const uint32_t count1 = est_read(tb, TIC_REG_WIN_COUNT);
  TIC_CHECK(count1 == count0, "window %llu: a snapshot was taken during the check",
            static_cast<unsigned long long>(v.window));
  TIC_CHECK(TIC_STATUS_MODE(status) == env.mode(), "STATUS mode %u, written %u",
            TIC_STATUS_MODE(status), env.mode());
  TIC_CHECK((status & TIC_STATUS_VERDICT_SEEN) != 0, "window %llu: VERDICT_SEEN low",
            static_cast<unsigned long long>(v.window));
  TIC_CHECK(TIC_STATUS_BLK_REASONS(status) == v.blk_reasons,
            "window %llu: block reasons 0x%02x, model 0x%02x",
            static_cast<unsigned long long>(v.window), TIC_STATUS_BLK_REASONS(status),
            v.blk_reasons);
  TIC_CHECK(TIC_STATUS_WIN_REASONS(status) == v.win_reasons,
            "window %llu: window reasons 0x%02x, model 0x%02x",
            static_cast<unsigned long long>(v.window), TIC_STATUS_WIN_REASONS(status),
            v.win_reasons);
  TIC_CHECK(((status & TIC_STATUS_ELIGIBLE) != 0) == v.eligible,
            "window %llu: ELIGIBLE %d, model %d", static_cast<unsigned long long>(v.window),
            (status & TIC_STATUS_ELIGIBLE) != 0, v.eligible);
  TIC_CHECK(((status & TIC_STATUS_CONVERGED) != 0) == env.loop.converged(),
            "window %llu: CONVERGED %d, model %d", static_cast<unsigned long long>(v.window),
            (status & TIC_STATUS_CONVERGED) != 0, env.loop.converged());
}

// waits for the model's next verdict, then for the block to settle
WindowVerdict next_verdict(Tb& tb, EstEnv& env, uint64_t& cycle) {
  const uint64_t limit = tb.cycle() + tb.window_cycles(24) + 10000;
  while (env.verdicts.empty() && tb.cycle() < limit) tb.step();
  TIC_REQUIRE(!env.verdicts.empty(), "no window verdict in the model");
  WindowVerdict v = env.verdicts.back();
  env.verdicts.clear();
  cycle = tb.cycle();
  tb.step(120);
  return v;
}

}  // namespace

// snapshot sums, counts, WIN_LOG2 and verdicts against the model, with random
// traffic, invalid words, overrange, blind blocks, mode changes, an apply and
// window length changes in the middle of a window
TIC_TEST(stats_snapshot, TIC_ALL) {
  EstEnv env(tb);
  StatsStim stim(tb);
  tb.set_source([&stim](uint64_t) { return stim.next(); });
  tb.reset();
  // the loops stay off, so every swap installs the identity set again
  write_ctrl(tb, TIC_MODE_TRACKING, 0);

  unsigned blk_seen = 0;
  unsigned win_seen = 0;
  unsigned lengths_seen = 0;
  int at_limit = 0;
  int over_limit = 0;
  uint64_t next_block = 0;
  const uint32_t limit = env.stats.ovr_limit();
  const int windows = 26;
  for (int i = 0; i < windows; ++i) {
    uint64_t verdict_cycle = 0;
    const WindowVerdict v = next_verdict(tb, env, verdict_cycle);
    check_snapshot(tb, env, v, env.stats.snapshots(), verdict_cycle);
    for (const BlockVerdict& b : env.stats.blocks) {
      if (b.index < next_block) continue;
      next_block = b.index + 1;
      if (b.ovr_words == limit && b.pass) ++at_limit;
      if (b.ovr_words == limit + 1 && b.reasons == est::kBrOvr) ++over_limit;
    }
    blk_seen |= v.blk_reasons;
    win_seen |= v.win_reasons;
    lengths_seen |= 1u << (v.snap.win_log2 - 12);

    // changes made in the middle of the window after the snapshot's
    switch (i) {
      case 3:
        write_ctrl(tb, TIC_MODE_FROZEN, 0);
        break;
      case 5:
        write_ctrl(tb, TIC_MODE_BYPASS, 0);
        break;
      case 6:
        write_ctrl(tb, TIC_MODE_TRACKING, 0);
        break;
      case 8:
        est_write(tb, TIC_REG_APPLY, TIC_APPLY);
        break;
      case 10:
        est_write(tb, TIC_REG_WINDOW, 13);
        break;
      case 12:
        est_write(tb, TIC_REG_WINDOW, 12);
        break;
      case 14:
        est_write(tb, TIC_REG_WINDOW, 14);
        break;
      case 15:
        est_write(tb, TIC_REG_WINDOW, 12);
        break;
      case 18:
        est_write(tb, TIC_REG_MIN_FILL, 250);
        break;
      case 20:
        est_write(tb, TIC_REG_MIN_FILL, 16);
        est_write(tb, TIC_REG_GATE_MAX, 2);
        break;
      case 22:
        est_write(tb, TIC_REG_GATE_MAX, 128);
        break;
      default:
        break;
    }
  }
  TIC_CHECK(env.errors == 0, "%u model checks failed in the observer", env.errors);

  // the stimulus must have reached every block test and most window tests; the alternating
  // test trips only at NUM_CH 4
  const unsigned blk_want = tb.num_ch() == 4 ? 0x7Fu : 0x7Fu & ~est::kBrToneAlt;
  TIC_CHECK(blk_seen == blk_want, "block reasons seen 0x%02x, expected 0x%02x", blk_seen, blk_want);
  const unsigned win_want = est::kWrFill | est::kWrGate | est::kWrBypass | est::kWrNotTracking |
                            est::kWrApply;
  TIC_CHECK((win_seen & win_want) == win_want, "window reasons seen 0x%02x", win_seen);
  TIC_CHECK(lengths_seen == 0x7, "window lengths seen 0x%x", lengths_seen);
  TIC_CHECK(at_limit > 0 && over_limit > 0,
            "blocks with %u overranged words passing: %d, with %u failing only for it: %d", limit,
            at_limit, limit + 1, over_limit);
  figure("stats_snapshot num_ch=%d windows=%d blk_reasons=0x%02x win_reasons=0x%02x "
         "ovr_at_limit=%d ovr_over_limit=%d",
         tb.num_ch(), windows, blk_seen, win_seen, at_limit, over_limit);
}

// WIN_LOG2 rewritten from 12 to 24 and from 24 to 12 in the middle of a window,
// with a full-scale stream that saturates S2 in the long window
TIC_TEST(stats_long_window, TIC_CFG_SMALL) {
  EstEnv env(tb);
  set_fullscale_source(tb);
  tb.set_cycle_limit(3 * tb.window_cycles(24) + 200000);
  tb.reset();
  write_ctrl(tb, TIC_MODE_TRACKING, 0);

  tb.step(tb.window_cycles(12) / 2);
  est_write(tb, TIC_REG_WINDOW, 24);
  uint64_t verdict_cycle = 0;
  WindowVerdict v = next_verdict(tb, env, verdict_cycle);
  TIC_CHECK(v.snap.win_log2 == 12, "first window WIN_LOG2 %u", v.snap.win_log2);
  check_snapshot(tb, env, v, env.stats.snapshots(), verdict_cycle);

  tb.step(tb.window_cycles(24) / 2);
  est_write(tb, TIC_REG_WINDOW, 12);
  v = next_verdict(tb, env, verdict_cycle);
  TIC_CHECK(v.snap.win_log2 == 24, "second window WIN_LOG2 %u", v.snap.win_log2);
  TIC_CHECK(v.snap.sat, "the long window did not saturate S2 in the model");
  check_snapshot(tb, env, v, env.stats.snapshots(), verdict_cycle);
  const uint32_t misc = est_read(tb, TIC_REG_STICKY_MISC);
  TIC_CHECK((misc & TIC_SM_ACC_SAT) != 0, "STICKY_MISC 0x%x without ACC_SAT", misc);

  v = next_verdict(tb, env, verdict_cycle);
  TIC_CHECK(v.snap.win_log2 == 12, "third window WIN_LOG2 %u", v.snap.win_log2);
  check_snapshot(tb, env, v, env.stats.snapshots(), verdict_cycle);
  TIC_CHECK(env.errors == 0, "%u model checks failed in the observer", env.errors);
}

}  // namespace tic
