#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtic_loop.h"
#include "port_bits.h"
#include "tic_model_est.h"
#include "verilated.h"

#ifndef TIC_NUM_CH
#error "TIC_NUM_CH must be defined by the build"
#endif

namespace {

using tic::CoefBank;
using tic::LoopCfg;
using tic::LoopModel;
using tic::LoopRun;
using tic::Snapshot;

constexpr int kNumCh = TIC_NUM_CH;
constexpr int kDataW = TIC_DATA_W;
constexpr int kAccW = 48;
constexpr int kOffW = 24;
constexpr int kGainW = 26;
constexpr int kSkewW = 23;
constexpr int kCntW = 26;
constexpr int kCfgW = 73;
constexpr uint64_t kBudget = 512;

int run_cycles() {
  switch (kNumCh) {
    case 4:
      return 53;
    case 8:
      return 65;
    default:
      return 89;
  }
}

int ch_bits() {
  int b = 0;
  while ((1 << b) < kNumCh) ++b;
  return b;
}

struct Failures {
  int count = 0;
  std::string first;
  std::map<const char*, int> kinds;
};
Failures* g_fail = nullptr;

bool fail(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
bool fail(const char* fmt, ...) {
  char msg[512];
  va_list ap;
  va_start(ap, fmt);
  std::vsnprintf(msg, sizeof msg, fmt, ap);
  va_end(ap);
  if (g_fail->count == 0) g_fail->first = msg;
  // the first two of each kind, so one frequent failure does not hide the others
  if (g_fail->kinds[fmt]++ < 2) std::printf("  %s\n", msg);
  ++g_fail->count;
  return false;
}

#define CHECK(cond, ...) ((cond) ? true : fail(__VA_ARGS__))

struct Job {
  Snapshot snap;
  CoefBank state;
  LoopCfg cfg;
  unsigned enables = 7;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed), model_(kNumCh, kDataW) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->randReset(2);
    ctx_->fatalOnError(false);
    ctx_->randSeed(static_cast<int>(seed & 0x7FFFFFFF) | 1);
    dut_ = std::make_unique<Vtic_loop>(ctx_.get(), "loop");
    dut_->i_clk = 0;
    dut_->i_rst_n = 0;
    dut_->i_verdict_valid = 0;
    dut_->i_eligible = 0;
    // window runs only: no epoch end and no sums to read
    dut_->i_epoch_end = 0;
    dut_->i_cold_restart = 0;
    dut_->i_override = 0;
    dut_->i_sum_data = 0;
    dut_->i_beat = 0;
    dut_->eval();
    reset();
  }
  ~Bench() { dut_->final(); }

  std::mt19937_64& rng() { return rng_; }
  LoopModel& model() { return model_; }
  uint64_t cycle() const { return cycle_; }

  void reset() {
    dut_->i_rst_n = 0;
    for (int i = 0; i < 3; ++i) step();
    dut_->i_rst_n = 1;
    model_.reset();
    converged_ = false;
  }

  void drive(const Job& j) {
    for (int c = 0; c < kNumCh; ++c) {
      put_bits(dut_->i_snap_s1, c * kAccW, kAccW, static_cast<uint64_t>(j.snap.sums.s1[c]));
      put_bits(dut_->i_snap_s2, c * kAccW, kAccW, static_cast<uint64_t>(j.snap.sums.s2[c]));
      set_state(dut_->i_state_off, c, kOffW, j.state.off[c]);
      set_state(dut_->i_state_gain, c, kGainW, j.state.gain[c]);
      set_state(dut_->i_state_skew, c, kSkewW, j.state.skew[c]);
    }
    dut_->i_snap_cnt = j.snap.cnt & ((1u << kCntW) - 1);
    put_cfg(j.cfg);
    dut_->i_loop_en = j.enables & 7u;
  }

  // the mode away from tracking for some cycles, or the one-cycle pulse of an override
  void cold_restart(int cycles) {
    dut_->i_cold_restart = 1;
    step(cycles);
    dut_->i_cold_restart = 0;
    model_.restart_schedule();
  }

  // offsets written by the last run
  int64_t written_off(int c) const { return written_off_[c]; }

  // one eligible verdict and a full run, compared with the model, with a cold restart
  // restart_at cycles after o_loop_start when that is not negative
  bool run(const Job& j, LoopRun* out = nullptr, int restart_at = -1) {
    drive(j);
    const LoopRun expect = model_.run(j.snap, j.state, j.cfg, j.enables);
    if (out) *out = expect;

    dut_->i_verdict_valid = 1;
    dut_->i_eligible = 1;
    const bool start_early = dut_->o_loop_start;
    step();
    dut_->i_verdict_valid = 0;
    dut_->i_eligible = 0;
    CHECK(!start_early, "o_loop_start before the verdict");
    CHECK(dut_->o_loop_start, "cycle %" PRIu64 ": no o_loop_start the cycle after the verdict",
          cycle_);
    const uint64_t start = cycle_;
    const bool conv_before = converged_;

    int writes = 0;
    bool ok = true;
    uint64_t done = 0;
    while (cycle_ < start + kBudget + 8) {
      if (cycle_ > start) CHECK(!dut_->o_loop_start, "second o_loop_start in one run");
      if (dut_->o_shd_we) {
        const int c = dut_->o_shd_ch;
        ok &= CHECK(c == writes, "write %d to channel %d", writes, c);
        if (c < kNumCh) {
          const int64_t off = sign_extend(dut_->o_shd_off, kOffW);
          const int64_t gain = sign_extend(dut_->o_shd_gain, kGainW);
          const int64_t skew = sign_extend(dut_->o_shd_skew, kSkewW);
          written_off_[c] = off;
          ok &= CHECK(off == expect.result.off[c],
                      "ch %d offset %" PRId64 ", model %" PRId64 " (en %u, f %" PRId64 ")", c,
                      off, expect.result.off[c], j.enables, expect.trace.f[c]);
          ok &= CHECK(gain == expect.result.gain[c],
                      "ch %d gain %" PRId64 ", model %" PRId64 " (en %u, e %" PRId64 ")", c, gain,
                      expect.result.gain[c], j.enables, expect.trace.e[c]);
          ok &= CHECK(skew == expect.result.skew[c],
                      "ch %d skew %" PRId64 ", model %" PRId64 " (en %u, a %" PRId64 ")", c, skew,
                      expect.result.skew[c], j.enables, expect.trace.a[c]);
        }
        ++writes;
      }
      if (dut_->o_loop_done) {
        done = cycle_;
        break;
      }
      CHECK(dut_->o_clamp_hit == 0, "o_clamp_hit 0x%x outside o_loop_done", dut_->o_clamp_hit);
      CHECK(static_cast<bool>(dut_->o_converged) == conv_before,
            "o_converged changed before o_loop_done");
      if (restart_at >= 0 && cycle_ == start + static_cast<uint64_t>(restart_at)) {
        dut_->i_cold_restart = 1;
      }
      step();
      dut_->i_cold_restart = 0;
    }
    if (restart_at >= 0) model_.restart_schedule();
    ok &= CHECK(done != 0, "no o_loop_done within %" PRIu64 " cycles", kBudget);
    if (done == 0) return false;
    ok &= CHECK(writes == kNumCh, "%d shadow writes, expected %d", writes, kNumCh);
    CHECK(done - start == static_cast<uint64_t>(run_cycles()),
          "run took %" PRIu64 " cycles, specified %d", done - start, run_cycles());
    ok &= CHECK(done - start <= kBudget, "run beyond 512 cycles");
    ok &= CHECK(dut_->o_clamp_hit == expect.clamp_hit, "o_clamp_hit 0x%x, model 0x%x",
                dut_->o_clamp_hit, expect.clamp_hit);
    ok &= CHECK(static_cast<bool>(dut_->o_converged) == expect.converged,
                "o_converged %d, model %d (quiet %d, count %u)", dut_->o_converged,
                expect.converged, expect.quiet, model_.quiet_count());
    converged_ = expect.converged;
    step();
    CHECK(!dut_->o_loop_done, "o_loop_done longer than one cycle");
    CHECK(dut_->o_clamp_hit == 0, "o_clamp_hit longer than one cycle");
    return ok;
  }

  // a verdict that must not start the engine
  void no_start(const Job& j, bool eligible, int cycles) {
    drive(j);
    dut_->i_verdict_valid = 1;
    dut_->i_eligible = eligible;
    step();
    dut_->i_verdict_valid = 0;
    dut_->i_eligible = 0;
    for (int i = 0; i < cycles; ++i) {
      CHECK(!dut_->o_loop_start && !dut_->o_shd_we && !dut_->o_loop_done,
            "engine active after a verdict it must ignore");
      step();
    }
  }

  // a second verdict while busy: the run continues unchanged and no second run follows
  bool busy_verdict(const Job& j, int at) {
    drive(j);
    const LoopRun expect = model_.run(j.snap, j.state, j.cfg, j.enables);
    dut_->i_verdict_valid = 1;
    dut_->i_eligible = 1;
    step();
    dut_->i_verdict_valid = 0;
    dut_->i_eligible = 0;
    bool ok = CHECK(dut_->o_loop_start, "no o_loop_start");
    int writes = 0;
    uint64_t start = cycle_;
    while (!dut_->o_loop_done && cycle_ < start + kBudget + 8) {
      if (static_cast<int>(cycle_ - start) == at) {
        dut_->i_verdict_valid = 1;
        dut_->i_eligible = 1;
      }
      if (dut_->o_shd_we) {
        const int c = dut_->o_shd_ch;
        ok &= CHECK(sign_extend(dut_->o_shd_off, kOffW) == expect.result.off[c] &&
                        sign_extend(dut_->o_shd_gain, kGainW) == expect.result.gain[c] &&
                        sign_extend(dut_->o_shd_skew, kSkewW) == expect.result.skew[c],
                    "busy run: channel %d differs from the model", c);
        ++writes;
      }
      step();
      dut_->i_verdict_valid = 0;
      dut_->i_eligible = 0;
    }
    ok &= CHECK(dut_->o_loop_done && writes == kNumCh, "busy run did not finish");
    converged_ = expect.converged;
    for (int i = 0; i < run_cycles() + 20; ++i) {
      step();
      ok &= CHECK(!dut_->o_loop_start, "a verdict during a run started a second run");
    }
    return ok;
  }

  void step(int n = 1) {
    for (int i = 0; i < n; ++i) {
      dut_->i_clk = 1;
      dut_->eval();
      ctx_->timeInc(1);
      dut_->i_clk = 0;
      dut_->eval();
      ctx_->timeInc(1);
      ++cycle_;
      if (ctx_->gotError()) {
        fail("cycle %" PRIu64 ": assertion or $error in the rtl", cycle_);
        ctx_->gotError(false);
      }
    }
  }

 private:
  template <typename W>
  void set_state(W& wide, int c, int width, int64_t v) {
    put_bits(wide, c * width, width, static_cast<uint64_t>(v));
  }

  void put_cfg(const LoopCfg& cfg) {
    // packed struct, first field in the most significant bits
    int lsb = kCfgW;
    auto field = [&](int width, uint64_t v) {
      lsb -= width;
      put_bits(dut_->i_cfg, lsb, width, v);
    };
    field(4, cfg.ko);
    field(4, cfg.kg);
    field(4, cfg.ks);
    field(5, cfg.kl);
    field(16, cfg.conv_off);
    field(16, cfg.conv_gain);
    field(16, cfg.conv_skew);
    field(8, cfg.conv_windows);
    dut_->i_est_cfg = (cfg.hold_log2 << 24) | (cfg.kg_cold << 20) | (cfg.ks_cold << 16) |
                      (cfg.n_cold << 8) | cfg.conv_epochs;
  }

  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtic_loop> dut_;
  LoopModel model_;
  uint64_t cycle_ = 0;
  bool converged_ = false;
  int64_t written_off_[16] = {};
};

// stimulus

double uni(std::mt19937_64& r) { return std::uniform_real_distribution<double>(0.0, 1.0)(r); }
double gauss(std::mt19937_64& r) { return std::normal_distribution<double>(0.0, 1.0)(r); }
int64_t irand(std::mt19937_64& r, int64_t lo, int64_t hi) {
  return std::uniform_int_distribution<int64_t>(lo, hi)(r);
}

constexpr int64_t kAccMax = (int64_t{1} << 47) - 1;

int64_t clamp_acc(double v) {
  if (v > static_cast<double>(kAccMax)) return kAccMax;
  if (v < -static_cast<double>(kAccMax)) return -kAccMax;
  return static_cast<int64_t>(std::llround(v));
}

// sums of a tone or noise seen through per-channel offset, gain and skew errors
Snapshot realistic(std::mt19937_64& r, int win_log2, double fill, double amp, double off_s,
                   double gain, double skew) {
  Snapshot s;
  const uint64_t words = uint64_t{1} << (win_log2 + ch_bits() - 4);
  s.cnt = static_cast<uint32_t>(static_cast<double>(words) * fill);
  s.win_log2 = static_cast<unsigned>(win_log2);
  const double n = static_cast<double>(s.cnt) * 16.0 / kNumCh;
  const double f = 0.02 + 0.38 * uni(r);
  const double w = 2.0 * M_PI * f;
  double mean[16];
  double a[16];
  double t[16];
  for (int c = 0; c < kNumCh; ++c) {
    mean[c] = off_s * (2.0 * uni(r) - 1.0);
    a[c] = amp * (1.0 + gain * (2.0 * uni(r) - 1.0));
    t[c] = skew * (2.0 * uni(r) - 1.0);
  }
  for (int c = 0; c < kNumCh; ++c) {
    const int d = (c + 1) % kNumCh;
    const double noise = 0.3 * gauss(r) * std::sqrt(n) * amp;
    const double p = a[c] * a[c] / 2.0 + mean[c] * mean[c];
    const double x = a[c] * a[d] / 2.0 * std::cos(w * (1.0 + t[d] - t[c])) + mean[c] * mean[d];
    s.sums.s1[c] = clamp_acc(n * mean[c] + noise);
    s.sums.s2[c] = clamp_acc(n * p * (1.0 + 1e-4 * gauss(r)));
    s.sums.x[c] = clamp_acc(n * x * (1.0 + 1e-4 * gauss(r)));
  }
  return s;
}

// arbitrary sums within what a window can hold
Snapshot random_sums(std::mt19937_64& r) {
  Snapshot s;
  const int win_log2 = static_cast<int>(irand(r, 12, 24));
  const uint64_t words = uint64_t{1} << (win_log2 + ch_bits() - 4);
  s.cnt = static_cast<uint32_t>(irand(r, 0, static_cast<int64_t>(words)));
  const int64_t n = static_cast<int64_t>(s.cnt) * 16 / kNumCh;
  const int64_t s1max = n * 4096;
  const int64_t s2max = std::min<int64_t>(n * (int64_t{1} << 24), kAccMax);
  for (int c = 0; c < kNumCh; ++c) {
    s.sums.s1[c] = irand(r, -s1max, s1max);
    s.sums.s2[c] = irand(r, 0, s2max) >> irand(r, 0, 40);
    s.sums.x[c] = irand(r, -s2max, s2max) >> irand(r, 0, 40);
  }
  return s;
}

CoefBank random_state(std::mt19937_64& r, double scale) {
  CoefBank b;
  for (int c = 0; c < kNumCh; ++c) {
    b.off[c] = static_cast<int64_t>(scale * irand(r, -(4096 << 10), 4096 << 10));
    b.gain[c] = static_cast<int64_t>(scale * irand(r, -(31000 << 10), 31000 << 10));
    b.skew[c] = static_cast<int64_t>(scale * irand(r, -(3200 << 10), 3200 << 10));
  }
  return b;
}

LoopCfg random_cfg(std::mt19937_64& r) {
  LoopCfg c;
  c.ko = static_cast<unsigned>(irand(r, 0, 15));
  c.kg = static_cast<unsigned>(irand(r, 0, 15));
  c.ks = static_cast<unsigned>(irand(r, 0, 15));
  c.kl = irand(r, 0, 3) == 0 ? static_cast<unsigned>(irand(r, 1, 31)) : 0u;
  c.conv_off = static_cast<uint32_t>(irand(r, 0, 65535));
  c.conv_gain = static_cast<uint32_t>(irand(r, 0, 65535));
  c.conv_skew = static_cast<uint32_t>(irand(r, 0, 65535));
  c.conv_windows = static_cast<uint32_t>(irand(r, 1, 255));
  return c;
}

LoopCfg default_cfg() {
  LoopCfg c;
  c.ko = 4;
  c.kg = 4;
  c.ks = 4;
  c.kl = 0;
  c.conv_off = 4096;
  c.conv_gain = 8192;
  c.conv_skew = 512;
  c.conv_windows = 8;
  return c;
}

// tests

void test_random(Bench& b) {
  for (int i = 0; i < 300; ++i) {
    Job j;
    j.snap = random_sums(b.rng());
    j.state = random_state(b.rng(), uni(b.rng()) < 0.5 ? 1.0 : 0.01);
    j.cfg = random_cfg(b.rng());
    j.enables = static_cast<unsigned>(irand(b.rng(), 0, 7));
    if (!b.run(j)) return;
    b.step(static_cast<int>(irand(b.rng(), 0, 5)));
  }
}

void test_realistic(Bench& b) {
  for (int i = 0; i < 200; ++i) {
    Job j;
    const int win_log2 = static_cast<int>(irand(b.rng(), 12, 20));
    const double amp = 2000.0 + 1800.0 * uni(b.rng());
    j.snap = realistic(b.rng(), win_log2, 0.2 + 0.8 * uni(b.rng()), amp, 300.0 * uni(b.rng()),
                       0.03 * uni(b.rng()), 0.01 * uni(b.rng()));
    j.state = random_state(b.rng(), 0.3 * uni(b.rng()));
    j.cfg = default_cfg();
    j.cfg.ko = static_cast<unsigned>(irand(b.rng(), 2, 6));
    j.cfg.kg = static_cast<unsigned>(irand(b.rng(), 2, 6));
    j.cfg.ks = static_cast<unsigned>(irand(b.rng(), 2, 6));
    j.enables = irand(b.rng(), 0, 4) == 0 ? static_cast<unsigned>(irand(b.rng(), 0, 7)) : 7u;
    if (!b.run(j)) return;
  }
}

// void windows, silent windows and a correlation equal to the power
void test_degenerate(Bench& b) {
  for (int i = 0; i < 60; ++i) {
    Job j;
    j.snap = realistic(b.rng(), 12, 0.9, 3000.0, 100.0, 0.02, 0.005);
    j.state = random_state(b.rng(), 0.1);
    j.cfg = default_cfg();
    switch (i % 5) {
      case 0:
        j.snap.cnt = 0;
        break;
      case 1:
        for (int c = 0; c < kNumCh; ++c) j.snap.sums.s2[c] = 0;
        break;
      case 2:
        for (int c = 0; c < kNumCh; ++c) j.snap.sums.x[c] = j.snap.sums.s2[c];
        break;
      case 3:
        for (int c = 0; c < kNumCh; ++c) {
          j.snap.sums.s1[c] = 0;
          j.snap.sums.s2[c] = irand(b.rng(), 0, 3);
          j.snap.sums.x[c] = irand(b.rng(), -3, 3);
        }
        break;
      default:
        for (int c = 0; c < kNumCh; ++c) j.snap.sums.s2[c] = -j.snap.sums.s2[c];
        break;
    }
    if (!b.run(j)) return;
  }
}

// states at and beyond the clamps, with leakage
void test_clamp(Bench& b) {
  for (int i = 0; i < 80; ++i) {
    Job j;
    j.snap = realistic(b.rng(), 14, 1.0, 3500.0, 2000.0, 0.06, 0.03);
    for (int c = 0; c < kNumCh; ++c) {
      const int64_t sign = (c + i) % 2 ? 1 : -1;
      j.state.off[c] = sign * ((4096 << 10) - irand(b.rng(), 0, 4096));
      j.state.gain[c] = sign * ((15729 << 10) - irand(b.rng(), 0, 30000));
      j.state.skew[c] = -sign * ((1638 << 10) - irand(b.rng(), 0, 3000));
    }
    j.cfg = default_cfg();
    j.cfg.ko = static_cast<unsigned>(irand(b.rng(), 0, 3));
    j.cfg.kg = static_cast<unsigned>(irand(b.rng(), 0, 3));
    j.cfg.ks = static_cast<unsigned>(irand(b.rng(), 0, 3));
    j.cfg.kl = i % 3 == 0 ? static_cast<unsigned>(irand(b.rng(), 1, 12)) : 0u;
    j.enables = static_cast<unsigned>(irand(b.rng(), 1, 7));
    LoopRun r;
    if (!b.run(j, &r)) return;
  }
}

// quiet runs count up to CONV_WIN and 255, a loud run clears the count
void test_converge(Bench& b) {
  Job j;
  j.snap = realistic(b.rng(), 16, 1.0, 3000.0, 0.0, 0.0, 0.0);
  j.state = CoefBank();
  j.cfg = default_cfg();
  j.cfg.conv_windows = 3;
  // window runs never update gain and skew, so CONVERGED is judged on the offset alone
  j.enables = 1;
  bool seen = false;
  for (int i = 0; i < 270; ++i) {
    LoopRun r;
    j.cfg.conv_off = j.cfg.conv_gain = j.cfg.conv_skew = (i == 100 || i == 200) ? 0 : 65535;
    if (i == 150) j.cfg.conv_windows = 255;
    if (!b.run(j, &r)) return;
    seen |= r.converged;
    j.state = r.result;
  }
  CHECK(seen, "CONVERGED never set in the model");
  CHECK(b.model().quiet_count() == 69, "quiet count %u after the last loud run",
        b.model().quiet_count());
  // disabled loops are quiet
  j.enables = 0;
  for (int i = 0; i < 4; ++i)
    if (!b.run(j)) return;
}

// ineligible verdicts and verdicts during a run are ignored
void test_handshake(Bench& b) {
  Job j;
  j.snap = realistic(b.rng(), 12, 1.0, 3000.0, 100.0, 0.01, 0.002);
  j.cfg = default_cfg();
  b.no_start(j, false, 20);
  for (int at = 1; at < run_cycles(); at += 37) {
    if (!b.busy_verdict(j, at)) return;
  }
  // back to back, the next verdict the cycle after o_loop_done
  for (int i = 0; i < 3; ++i)
    if (!b.run(j)) return;
}

// a closed loop on sums that follow the committed state converges
void test_closed(Bench& b) {
  const double amp = 3000.0;
  double off[16];
  double gain[16];
  double skew[16];
  std::mt19937_64& r = b.rng();
  for (int c = 0; c < kNumCh; ++c) {
    off[c] = 64.0 * (2.0 * uni(r) - 1.0);
    gain[c] = 0.03 * (2.0 * uni(r) - 1.0);
    skew[c] = 0.005 * (2.0 * uni(r) - 1.0);
  }
  Job j;
  j.cfg = default_cfg();
  j.enables = 1;
  const double f = 0.1 + 0.25 * uni(r);
  const double w = 2.0 * M_PI * f;
  const double lsb_s = std::ldexp(1.0, 13 - kDataW);
  LoopRun last;
  for (int it = 0; it < 150; ++it) {
    Snapshot s;
    s.cnt = 1u << (12 + ch_bits() - 4);
    const double n = 4096.0;
    double mean[16];
    double a[16];
    double t[16];
    for (int c = 0; c < kNumCh; ++c) {
      const double o = static_cast<double>(j.state.off[c]) / 65536.0;
      const double g = static_cast<double>(j.state.gain[c]) / std::ldexp(1.0, 28);
      const double k = static_cast<double>(j.state.skew[c]) / std::ldexp(1.0, 26);
      mean[c] = (off[c] - o) * lsb_s * (1.0 + g);
      a[c] = amp * (1.0 + gain[c]) * (1.0 + g);
      t[c] = skew[c] - k;
    }
    for (int c = 0; c < kNumCh; ++c) {
      const int d = (c + 1) % kNumCh;
      s.sums.s1[c] = clamp_acc(n * mean[c]);
      s.sums.s2[c] = clamp_acc(n * (a[c] * a[c] / 2.0 + mean[c] * mean[c]));
      s.sums.x[c] = clamp_acc(
          n * (a[c] * a[d] / 2.0 * std::cos(w * (1.0 + t[d] - t[c])) + mean[c] * mean[d]));
    }
    j.snap = s;
    if (!b.run(j, &last)) return;
    j.state = last.result;
  }
  CHECK(last.converged, "closed loop did not converge in 150 runs");
  double worst_off = 0.0;
  for (int c = 0; c < kNumCh; ++c)
    worst_off = std::max(worst_off, std::fabs(static_cast<double>(j.state.off[c]) / 65536.0 -
                                              (off[c] - 0.0)));
  CHECK(worst_off < 0.5, "closed loop offset residual %.3f lsb", worst_off);
}

// sums at the ends of the exponent range: one word with full power, or every word silent
Snapshot extreme_sums(std::mt19937_64& r, bool loud) {
  Snapshot s;
  s.cnt = loud ? 1u : (1u << kCntW) - 1;
  for (int c = 0; c < kNumCh; ++c) {
    const int64_t magnitude = std::min(int64_t{1} << irand(r, 0, 46), kAccMax);
    s.sums.s1[c] = (irand(r, 0, 1) ? 1 : -1) * std::max<int64_t>(magnitude - irand(r, 0, 3), 0);
    s.sums.s2[c] = loud ? kAccMax >> irand(r, 0, 2) : 0;
    s.sums.x[c] = 0;
  }
  return s;
}

// the offset step follows the model from 2^0 down to 2^-KO after a cold restart
void test_ramp(Bench& b) {
  const unsigned checked[] = {1, 2, 3, 4, 8, 256};
  const unsigned ko_values[] = {8, 3, 15};
  Job j;
  j.cfg = default_cfg();
  j.enables = 1;
  for (const unsigned ko : ko_values) {
    j.cfg.ko = ko;
    for (int i = 0; i < 5; ++i) {
      j.snap = realistic(b.rng(), 12, 1.0, 3000.0, 10.0, 0.0, 0.0);
      j.state = random_state(b.rng(), 0.05);
      if (!b.run(j)) return;
    }
    b.cold_restart(ko == 3 ? 1 : 40);
    size_t next = 0;
    for (unsigned run = 1; run <= 257; ++run) {
      j.snap = realistic(b.rng(), static_cast<int>(irand(b.rng(), 12, 16)), 1.0, 3000.0, 10.0, 0.0,
                         0.0);
      j.state = random_state(b.rng(), 0.05);
      LoopRun r;
      if (!b.run(j, &r)) return;
      // the second run after the restart is skipped and writes the committed offsets
      const unsigned n = run == 1 ? 1 : run - 1;
      if (run == 2) {
        CHECK(r.trace.off_skip, "KO %u: the model does not skip the second run", ko);
        for (int c = 0; c < kNumCh; ++c) {
          CHECK(b.written_off(c) == j.state.off[c], "KO %u ch %d: skipped run wrote %" PRId64
                ", committed %" PRId64, ko, c, b.written_off(c), j.state.off[c]);
        }
        continue;
      }
      if (next == sizeof checked / sizeof checked[0] || n != checked[next]) continue;
      ++next;
      unsigned log2n = 0;
      while ((2u << log2n) <= n) ++log2n;
      CHECK(r.trace.off_count == n, "KO %u: model counts update %u as %u", ko, n,
            r.trace.off_count);
      CHECK(r.trace.koe == std::min(ko, log2n), "KO %u: model KOe %u at update %u", ko,
            r.trace.koe, n);
      CHECK(r.clamp_hit == 0, "KO %u update %u: the stimulus reached the clamp", ko, n);
      for (int c = 0; c < kNumCh; ++c) {
        const int64_t step = b.written_off(c) - j.state.off[c];
        CHECK(step == r.trace.f[c], "KO %u update %u ch %d: step %" PRId64 ", model %" PRId64, ko,
              n, c, step, r.trace.f[c]);
      }
    }
  }
}

// the run after the first update is skipped whatever its enables, runs without the offset
// enable leave the count alone, a restart during a run clears it for the next, and the first
// update after a restart takes the whole mean at any exponent
void test_ramp_restart(Bench& b) {
  Job j;
  j.cfg = default_cfg();
  j.cfg.ko = 8;
  auto loud_run = [&](unsigned enables, int restart_at) {
    j.snap = realistic(b.rng(), 12, 1.0, 3000.0, 10.0, 0.0, 0.0);
    j.state = random_state(b.rng(), 0.05);
    j.enables = enables;
    LoopRun r;
    const bool ok = b.run(j, &r, restart_at);
    return ok ? r.trace.off_count : 0u;
  };
  b.cold_restart(3);
  const unsigned counts[] = {
      loud_run(1, -1), loud_run(0, -1), loud_run(6, -1), loud_run(1, -1), loud_run(1, 30),
      loud_run(1, -1), loud_run(7, -1),
  };
  const unsigned want[] = {1, 1, 1, 2, 3, 1, 1};
  for (size_t i = 0; i < sizeof want / sizeof want[0]; ++i) {
    CHECK(counts[i] == want[i], "run %zu: model count %u, stimulus meant %u", i, counts[i],
          want[i]);
  }

  j.enables = 1;
  for (int i = 0; i < 60; ++i) {
    b.cold_restart(1);
    j.snap = extreme_sums(b.rng(), i % 2 == 0);
    j.state = random_state(b.rng(), 0.5);
    j.cfg.ko = static_cast<unsigned>(irand(b.rng(), 0, 15));
    LoopRun r;
    if (!b.run(j, &r)) return;
    CHECK(r.trace.koe == 0, "model KOe %u at the first update", r.trace.koe);
  }
}

// the count stops at 65,535, so KO 15 holds past it
void test_ramp_count_stop(Bench& b) {
  Job j;
  j.cfg = default_cfg();
  j.cfg.ko = 15;
  j.enables = 1;
  j.snap = realistic(b.rng(), 12, 1.0, 3000.0, 10.0, 0.0, 0.0);
  j.state = random_state(b.rng(), 0.05);
  b.cold_restart(1);
  for (unsigned run = 1; run <= 65541; ++run) {
    if (run >= 65530 || (run & (run - 1)) == 0) j.snap = extreme_sums(b.rng(), run % 2 == 0);
    LoopRun r;
    if (!b.run(j, &r)) return;
    if (run < 65536) continue;
    CHECK(r.trace.off_count == 65535 && r.trace.koe == 15, "model count %u KOe %u at run %u",
          r.trace.off_count, r.trace.koe, run);
  }
}

struct Case {
  const char* name;
  void (*fn)(Bench&);
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i + 1 < argc; ++i)
    if (std::string(argv[i]) == "--seed") seed = std::strtoull(argv[i + 1], nullptr, 0);

  const Case cases[] = {
      {"loop_handshake", test_handshake}, {"loop_random", test_random},
      {"loop_realistic", test_realistic}, {"loop_degenerate", test_degenerate},
      {"loop_clamp", test_clamp},         {"loop_converge", test_converge},
      {"loop_closed", test_closed},       {"loop_ramp", test_ramp},
      {"loop_ramp_restart", test_ramp_restart}, {"loop_ramp_count_stop", test_ramp_count_stop},
  };
  std::printf("unit tic_loop NUM_CH=%d DATA_W=%d seed=%" PRIu64 "\n", kNumCh, kDataW, seed);
  int passed = 0;
  int failed = 0;
  for (const Case& c : cases) {
    Failures f;
    g_fail = &f;
    {
      Bench b(seed * 0x9E3779B97F4A7C15ull + std::hash<std::string>()(c.name));
      c.fn(b);
    }
    g_fail = nullptr;
    if (f.count > 0) std::printf("  %d failed checks of %zu kinds\n", f.count, f.kinds.size());
    if (f.count == 0) {
      ++passed;
      std::printf("PASS %s\n", c.name);
    } else {
      ++failed;
      std::printf("FAIL %s: %s\n", c.name, f.first.c_str());
    }
    std::fflush(stdout);
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
