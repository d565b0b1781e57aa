#include <cinttypes>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vtic_loop.h"
#include "port_bits.h"
#include "tic_model_est.h"
#include "tic_model_spectral.h"
#include "unit_bench.h"
#include "verilated.h"

#ifndef NUM_CH
#error "NUM_CH must be defined"
#endif

namespace {

namespace sp = tic::spectral;

constexpr int kDataW = 12;
constexpr int kModes = NUM_CH / 2;
constexpr int kSums = 7;
constexpr int kChW = NUM_CH == 4 ? 2 : NUM_CH == 8 ? 3 : 4;
constexpr int kAccW = 48;
constexpr int kOffW = 24;
constexpr int kGainW = 26;
constexpr int kSkewW = 23;
constexpr int kCfgW = 73;
constexpr int kEnOff = 1;
constexpr int kEnGain = 2;
constexpr int kEnSkew = 4;
constexpr int64_t kLim[3] = {4096LL << 10, 15729LL << 10, 1638LL << 10};
constexpr long kTimeout = 4000;

struct EstCfg {
  unsigned hold_log2 = 12;
  unsigned kg_cold = 1;
  unsigned ks_cold = 1;
  unsigned n_cold = 2;
  unsigned conv_epochs = 2;
};

struct Job {
  tic::Snapshot snap;
  tic::CoefBank state;
  tic::LoopCfg cfg;
  EstCfg est;
  unsigned enables = 7;
  bool epoch = false;
  std::vector<sp::ModeSums> sums = std::vector<sp::ModeSums>(kModes);
};

int64_t field(const sp::ModeSums& m, int sel) {
  const int64_t f[kSums] = {m.ure, m.uim, m.vre, m.vim, m.s0, m.s1, m.s2};
  return f[sel];
}

int64_t clamp(int64_t v, int64_t lim, bool* hit) {
  if (v > lim || v < -lim) {
    *hit = true;
    return v > lim ? lim : -lim;
  }
  return v;
}

// the schedule and convergence counters of the loop, run by run
class Schedule {
 public:
  void reset() { *this = Schedule(); }
  void restart() { cold_count_ = 0; }
  // an override starts the cold phase again and clears the quiet-update count
  void override_applied() {
    cold_count_ = 0;
    epoch_count_ = 0;
  }
  bool cold(const EstCfg& est) const { return cold_count_ < est.n_cold; }

  // offset quiet over windows, gain and skew quiet over updating epochs
  bool finish(bool off_quiet, bool updating, bool epoch_quiet, unsigned loop_en,
              const tic::LoopCfg& cfg, const EstCfg& est) {
    win_count_ = off_quiet ? std::min(win_count_ + 1, 255u) : 0;
    if (updating) {
      epoch_count_ = epoch_quiet ? std::min(epoch_count_ + 1, 255u) : 0;
      cold_count_ = std::min(cold_count_ + 1, 255u);
    }
    const bool epochs_met = !(loop_en & (kEnGain | kEnSkew)) || epoch_count_ >= est.conv_epochs;
    converged_ = off_quiet && win_count_ >= cfg.conv_windows && epochs_met;
    return converged_;
  }

 private:
  unsigned win_count_ = 0;
  unsigned epoch_count_ = 0;
  unsigned cold_count_ = 0;
  bool converged_ = false;
};

struct Expect {
  tic::CoefBank result;
  unsigned clamp_hit = 0;
  bool converged = false;
  unsigned held = 0;
  bool gs_update = false;
};

class Bench : public UnitBench<Vtic_loop> {
 public:
  explicit Bench(uint32_t seed) : UnitBench(seed), model_(NUM_CH, kDataW) {
    dut_->i_clk = 0;
    dut_->i_rst_n = 0;
    dut_->i_verdict_valid = 0;
    dut_->i_eligible = 0;
    dut_->i_epoch_end = 0;
    dut_->i_cold_restart = 0;
    dut_->i_override = 0;
    dut_->i_beat = 0;
    dut_->eval();
  }

  void begin(const std::string& name) {
    open_case(name);
    reset();
  }

  void reset() {
    dut_->i_rst_n = 0;
    for (int i = 0; i < 4; ++i) step();
    dut_->i_rst_n = 1;
    step();
    sched_.reset();
    model_.reset();
    held_ = 0;
  }

  bool check(bool cond, const char* format, ...) __attribute__((format(printf, 3, 4))) {
    ++checks_;
    if (cond) return true;
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    error("%s", text);
    return false;
  }

  void step() {
    dut_->i_clk = 0;
    dut_->eval();
    const bool rd = dut_->o_sum_rd;
    const int mode = dut_->o_sum_mode;
    const int sel = dut_->o_sum_sel;
    if (rd && !job_epoch_) error("sum read in a run that ends no epoch");
    if (rd) reads_.push_back({mode, sel});
    dut_->i_clk = 1;
    dut_->eval();
    ++cycle_;
    dut_->i_cold_restart = 0;
    dut_->i_override = 0;
    if (rd && mode < kModes && sel < kSums) {
      dut_->i_sum_data = static_cast<uint64_t>(field(sums_[mode], sel));
    } else {
      dut_->i_sum_data = (static_cast<uint64_t>(rng_()) << 32) | rng_();
    }
  }

  void cold_restart() {
    dut_->i_cold_restart = 1;
    sched_.restart();
    model_.restart_schedule();
    step();
  }

  void override_applied() {
    dut_->i_cold_restart = 1;
    dut_->i_override = 1;
    sched_.override_applied();
    model_.override_applied();
    step();
  }

  Expect expect(const Job& j) {
    Expect e;
    const tic::LoopRun off = model_.run(j.snap, j.state, j.cfg, j.enables & kEnOff);
    e.result = off.result;
    e.clamp_hit = off.clamp_hit & kEnOff;

    std::vector<sp::ModeEst> est;
    unsigned held = 0;
    for (int k = 0; k < kModes; ++k) {
      est.push_back(sp::solve_mode(j.sums[k], static_cast<int>(j.est.hold_log2)));
      if (est.back().held) held |= 1u << k;
    }
    int64_t ge[NUM_CH];
    int64_t te[NUM_CH];
    sp::channel_estimates(est, NUM_CH, ge, te);
    const bool update = j.epoch && held != (1u << kModes) - 1;
    const bool cold = sched_.cold(j.est);
    const int kg = static_cast<int>(cold ? j.est.kg_cold : j.cfg.kg);
    const int ks = static_cast<int>(cold ? j.est.ks_cold : j.cfg.ks);
    if (j.epoch) held_ = held;
    e.held = held_;

    // gain and skew move at updating epochs only
    const unsigned en = update ? j.enables : j.enables & kEnOff;
    e.gs_update = (en & (kEnGain | kEnSkew)) != 0;
    int64_t g3[NUM_CH];
    int64_t k3[NUM_CH];
    int64_t gsum = 0;
    int64_t ksum = 0;
    bool ghit = false;
    bool khit = false;
    for (int c = 0; c < NUM_CH; ++c) {
      int64_t g1 = j.state.gain[c] - sp::rnd(ge[c], kg);
      int64_t k1 = j.state.skew[c] + sp::rnd(te[c], ks);
      if (j.cfg.kl > 0) {
        g1 -= sp::rnd(g1, static_cast<int>(j.cfg.kl));
        k1 -= sp::rnd(k1, static_cast<int>(j.cfg.kl));
      }
      g3[c] = clamp(g1, kLim[1], &ghit);
      k3[c] = clamp(k1, kLim[2], &khit);
      gsum += g3[c];
      ksum += k3[c];
    }
    for (int c = 0; c < NUM_CH; ++c) {
      e.result.gain[c] = en & kEnGain ? g3[c] - sp::rnd(gsum, kChW) : j.state.gain[c];
      e.result.skew[c] = en & kEnSkew ? k3[c] - sp::rnd(ksum, kChW) : j.state.skew[c];
    }
    if ((en & kEnGain) && ghit) e.clamp_hit |= kEnGain;
    if ((en & kEnSkew) && khit) e.clamp_hit |= kEnSkew;

    bool off_quiet = true;
    bool epoch_quiet = true;
    for (int c = 0; c < NUM_CH; ++c) {
      if (en & kEnOff) off_quiet &= std::llabs(e.result.off[c] - j.state.off[c]) < j.cfg.conv_off;
      if (en & kEnGain) {
        epoch_quiet &= std::llabs(e.result.gain[c] - j.state.gain[c]) < j.cfg.conv_gain;
      }
      if (en & kEnSkew) {
        epoch_quiet &= std::llabs(e.result.skew[c] - j.state.skew[c]) < j.cfg.conv_skew;
      }
    }
    e.converged = sched_.finish(off_quiet, (en & (kEnGain | kEnSkew)) != 0, epoch_quiet,
                                j.enables, j.cfg, j.est);
    return e;
  }

  // modes in order, each sum read twice at a run that ends an epoch and never otherwise
  void check_reads(bool epoch) {
    int count[kModes][kSums] = {};
    int last_mode = 0;
    bool ordered = true;
    for (const auto& r : reads_) {
      if (r.first >= kModes || r.second >= kSums) {
        check(false, "read of mode %d sum %d", r.first, r.second);
        continue;
      }
      ordered &= r.first >= last_mode;
      last_mode = r.first;
      ++count[r.first][r.second];
    }
    check(ordered, "modes read out of order");
    for (int k = 0; k < kModes; ++k) {
      for (int s = 0; s < kSums; ++s) {
        const int want = epoch ? 2 : 0;
        check(count[k][s] == want, "mode %d sum %d read %d times, expected %d", k + 1, s,
              count[k][s], want);
      }
    }
  }

  // one eligible verdict and its run, compared with the expectation; returns the run length
  long run(const Job& j) {
    reads_.clear();
    drive(j);
    const Expect want = expect(j);
    job_epoch_ = j.epoch;
    sums_ = j.sums;
    dut_->i_verdict_valid = 1;
    dut_->i_eligible = 1;
    dut_->i_epoch_end = j.epoch;
    step();
    dut_->i_verdict_valid = 0;
    dut_->i_eligible = 0;
    dut_->i_epoch_end = 0;
    check(dut_->o_loop_start, "no o_loop_start after the verdict");
    long cycles = 0;
    int writes = 0;
    while (!dut_->o_loop_done && cycles < kTimeout) {
      if (dut_->o_shd_we) {
        const int c = dut_->o_shd_ch;
        const int64_t off = sign_extend(dut_->o_shd_off, kOffW);
        const int64_t gain = sign_extend(dut_->o_shd_gain, kGainW);
        const int64_t skew = sign_extend(dut_->o_shd_skew, kSkewW);
        check(off == want.result.off[c], "ch %d offset %" PRId64 ", expected %" PRId64, c, off,
              want.result.off[c]);
        check(gain == want.result.gain[c], "ch %d gain %" PRId64 ", expected %" PRId64
              " (epoch %d)", c, gain, want.result.gain[c], j.epoch);
        check(skew == want.result.skew[c], "ch %d skew %" PRId64 ", expected %" PRId64
              " (epoch %d)", c, skew, want.result.skew[c], j.epoch);
        ++writes;
      }
      step();
      ++cycles;
    }
    check(dut_->o_loop_done, "no o_loop_done");
    check(writes == NUM_CH, "%d shadow writes", writes);
    check(dut_->o_clamp_hit == want.clamp_hit, "o_clamp_hit 0x%x, expected 0x%x",
          dut_->o_clamp_hit, want.clamp_hit);
    check(static_cast<bool>(dut_->o_converged) == want.converged, "o_converged %d, expected %d",
          dut_->o_converged, want.converged);
    check(dut_->o_est_held == want.held, "o_est_held 0x%x, expected 0x%x", dut_->o_est_held,
          want.held);
    check(static_cast<bool>(dut_->o_gs_update) == want.gs_update, "o_gs_update %d, expected %d",
          dut_->o_gs_update, want.gs_update);
    if (want.gs_update) ++gs_updates_;
    check_reads(j.epoch);
    step();
    job_epoch_ = false;
    return cycles;
  }

  bool result_converged() const { return dut_->o_converged; }
  long gs_updates() const { return gs_updates_; }

  bool cold_out(const EstCfg& est) const {
    return static_cast<bool>(dut_->o_cold) == sched_.cold(est);
  }

 private:
  void drive(const Job& j) {
    for (int c = 0; c < NUM_CH; ++c) {
      put_bits(dut_->i_snap_s1, c * kAccW, kAccW, static_cast<uint64_t>(j.snap.sums.s1[c]));
      put_bits(dut_->i_snap_s2, c * kAccW, kAccW, static_cast<uint64_t>(j.snap.sums.s2[c]));
      put_bits(dut_->i_state_off, c * kOffW, kOffW, static_cast<uint64_t>(j.state.off[c]));
      put_bits(dut_->i_state_gain, c * kGainW, kGainW, static_cast<uint64_t>(j.state.gain[c]));
      put_bits(dut_->i_state_skew, c * kSkewW, kSkewW, static_cast<uint64_t>(j.state.skew[c]));
    }
    dut_->i_snap_cnt = j.snap.cnt;
    dut_->i_loop_en = j.enables;

    // packed structs, first field in the most significant bits
    int lsb = kCfgW;
    auto put = [&](int width, uint64_t v) {
      lsb -= width;
      put_bits(dut_->i_cfg, lsb, width, v);
    };
    put(4, j.cfg.ko);
    put(4, j.cfg.kg);
    put(4, j.cfg.ks);
    put(5, j.cfg.kl);
    put(16, j.cfg.conv_off);
    put(16, j.cfg.conv_gain);
    put(16, j.cfg.conv_skew);
    put(8, j.cfg.conv_windows);
    dut_->i_est_cfg = (j.est.hold_log2 << 24) | (j.est.kg_cold << 20) | (j.est.ks_cold << 16) |
                      (j.est.n_cold << 8) | j.est.conv_epochs;
    dut_->eval();
  }

  tic::LoopModel model_;
  Schedule sched_;
  std::vector<sp::ModeSums> sums_ = std::vector<sp::ModeSums>(kModes);
  std::vector<std::pair<int, int>> reads_;
  bool job_epoch_ = false;
  unsigned held_ = 0;
  long gs_updates_ = 0;
};

using Case = std::function<bool(Bench&)>;

int64_t irand(std::mt19937& rng, int64_t lo, int64_t hi) {
  return std::uniform_int_distribution<int64_t>(lo, hi)(rng);
}

// a well-posed mode whose estimates are a few percent at most
sp::ModeSums mode_sums(std::mt19937& rng, double gain, double beta) {
  sp::ModeSums m{};
  const int e = static_cast<int>(irand(rng, 20, 44));
  const double s0 = std::ldexp(0.5 + 0.5 * irand(rng, 0, 1000) / 1000.0, e);
  const double nu = irand(rng, 20, 200);
  m.s0 = static_cast<int64_t>(s0);
  m.s1 = static_cast<int64_t>(s0 * nu * 0.1);
  m.s2 = static_cast<int64_t>(s0 * nu * nu);
  const double are = gain * (irand(rng, -1000, 1000) / 1000.0);
  const double aim = gain * (irand(rng, -1000, 1000) / 1000.0);
  const double bim = beta * (irand(rng, -1000, 1000) / 1000.0);
  const double bre = beta * (irand(rng, -1000, 1000) / 1000.0);
  m.ure = static_cast<int64_t>(are * m.s0 + bre * m.s1);
  m.uim = static_cast<int64_t>(aim * m.s0 + bim * m.s1);
  m.vre = static_cast<int64_t>(are * m.s1 + bre * m.s2);
  m.vim = static_cast<int64_t>(aim * m.s1 + bim * m.s2);
  return m;
}

Job random_job(std::mt19937& rng, double scale) {
  Job j;
  const int win_log2 = static_cast<int>(irand(rng, 12, 16));
  const uint32_t words = 1u << (win_log2 + kChW - 4);
  j.snap.cnt = static_cast<uint32_t>(irand(rng, words / 2, words));
  const double n = j.snap.cnt * 16.0 / NUM_CH;
  for (int c = 0; c < NUM_CH; ++c) {
    const double mean = irand(rng, -200, 200) * scale;
    const double power = 1e6 * (1 + irand(rng, 0, 100) / 100.0);
    j.snap.sums.s1[c] = static_cast<int64_t>(mean * n);
    j.snap.sums.s2[c] = static_cast<int64_t>((power + mean * mean) * n);
    j.state.off[c] = irand(rng, -kLim[0], kLim[0]) / 4;
    j.state.gain[c] = irand(rng, -kLim[1], kLim[1]) / 4;
    j.state.skew[c] = irand(rng, -kLim[2], kLim[2]) / 4;
  }
  j.cfg.ko = static_cast<unsigned>(irand(rng, 0, 6));
  j.cfg.kg = static_cast<unsigned>(irand(rng, 0, 6));
  j.cfg.ks = static_cast<unsigned>(irand(rng, 0, 6));
  j.cfg.kl = irand(rng, 0, 3) == 0 ? static_cast<unsigned>(irand(rng, 1, 20)) : 0;
  j.cfg.conv_off = static_cast<uint32_t>(irand(rng, 1, 65535));
  j.cfg.conv_gain = static_cast<uint32_t>(irand(rng, 1, 65535));
  j.cfg.conv_skew = static_cast<uint32_t>(irand(rng, 1, 65535));
  j.cfg.conv_windows = static_cast<uint32_t>(irand(rng, 0, 3));
  j.est.hold_log2 = static_cast<unsigned>(irand(rng, 4, 30));
  j.est.kg_cold = static_cast<unsigned>(irand(rng, 0, 3));
  j.est.ks_cold = static_cast<unsigned>(irand(rng, 0, 3));
  j.est.n_cold = static_cast<unsigned>(irand(rng, 0, 4));
  j.est.conv_epochs = static_cast<unsigned>(irand(rng, 0, 3));
  j.enables = static_cast<unsigned>(irand(rng, 0, 7));
  j.epoch = irand(rng, 0, 2) == 0;
  for (auto& m : j.sums) m = mode_sums(rng, 0.02 * scale, 0.001 * scale);
  return j;
}

// random runs, a third of them at epoch ends, with fixed lengths of both kinds
bool random_runs(Bench& tb) {
  tb.begin("random_runs");
  long plain = -1;
  long epoch = -1;
  for (int i = 0; i < 200; ++i) {
    Job j = random_job(tb.rng(), i % 3 == 0 ? 0.01 : 1.0);
    if (i % 17 == 5) j.sums[irand(tb.rng(), 0, kModes - 1)] = sp::ModeSums{};
    if (i % 23 == 7) {
      for (auto& m : j.sums) m = sp::ModeSums{};
    }
    const long cycles = tb.run(j);
    long& ref = j.epoch ? epoch : plain;
    if (ref < 0) ref = cycles;
    tb.check(cycles == ref, "run of %ld cycles, an earlier one of the same kind took %ld", cycles,
             ref);
  }
  std::printf("  run length %ld cycles, %ld at an epoch end\n", plain, epoch);
  return tb.end();
}

// cold steps for N_COLD updating epochs, restarted at any time, held epochs not counted
bool cold_schedule(Bench& tb) {
  tb.begin("cold_schedule");
  EstCfg est;
  est.n_cold = 3;
  est.kg_cold = 1;
  est.ks_cold = 2;
  for (int i = 0; i < 60; ++i) {
    Job j = random_job(tb.rng(), 1.0);
    j.est = est;
    j.enables = 7;
    j.cfg.kg = 5;
    j.cfg.ks = 6;
    j.epoch = i % 2 == 0;
    if (i % 7 == 3) {
      for (auto& m : j.sums) m = sp::ModeSums{};
    }
    tb.run(j);
    tb.check(tb.cold_out(est), "o_cold %d after run %d", !tb.cold_out(est), i);
    if (i % 19 == 18) {
      tb.cold_restart();
      tb.check(tb.cold_out(est), "o_cold wrong after a restart");
    }
  }
  return tb.end();
}

// quiet epochs counted towards CONVERGED, a noisy one clears them
bool epoch_convergence(Bench& tb) {
  tb.begin("epoch_convergence");
  int converged = 0;
  for (int i = 0; i < 80; ++i) {
    Job j = random_job(tb.rng(), i % 20 < 16 ? 0.0001 : 1.0);
    j.enables = 7;
    j.cfg.conv_off = 65535;
    j.cfg.conv_gain = 65535;
    j.cfg.conv_skew = 65535;
    j.cfg.conv_windows = 2;
    j.cfg.kl = 0;
    j.est.conv_epochs = 3;
    j.epoch = i % 3 == 0;
    for (int c = 0; c < NUM_CH; ++c) {
      // zero-mean gain and skew, so that the mean removal moves nothing
      j.state.gain[c] = (c % 2 ? 1 : -1) * 1000;
      j.state.skew[c] = (c % 2 ? -1 : 1) * 500;
    }
    tb.run(j);
    converged += tb.result_converged();
    if (i % 40 == 30) tb.override_applied();
  }
  tb.check(converged > 5, "CONVERGED rose in only %d runs", converged);
  tb.check(tb.gs_updates() > 0, "no run flagged a gain or skew update");
  return tb.end();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench tb(static_cast<uint32_t>(seed_plusarg()));
  const std::vector<Case> cases = {random_runs, cold_schedule, epoch_convergence};
  return run_cases(tb, cases);
}
