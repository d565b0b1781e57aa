#include <algorithm>
#include <array>
#include <cinttypes>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "Vtic_eq_solve.h"
#include "eq_solve_model.h"
#include "port_bits.h"
#include "tic_eq_solve_model.h"
#include "unit_bench.h"
#include "verilated.h"

#if !defined(NUM_CH) || !defined(EQ_SHAPES)
#error "NUM_CH and EQ_SHAPES must be defined"
#endif

namespace {

namespace es = eq_solve;
using cd = std::complex<double>;

constexpr int kModes = NUM_CH / 2;
constexpr int kOrders = EQ_SHAPES + 2;
constexpr int kSels = (2 * kOrders + kOrders * (kOrders + 1));
constexpr int kMaxOrders = 5;
constexpr int kStateW = 28;
constexpr long kBudget = 16384;
constexpr long kTimeout = 40000;

// distance allowed between the fixed-point estimates and the double-precision solve of the same
// sums, in state units: a few units of rounding and a relative share that grows with the
// condition number of the normalised system
constexpr double kAbsBound = 8.0;
constexpr double kRelBound = 1.0 / (1 << 18);

using State = std::vector<std::array<int64_t, kMaxOrders>>;

struct Observed {
  bool done = false;
  bool commit = false;
  int writes = 0;
  bool order_ok = true;
  State shadow = State(NUM_CH);
  unsigned clamp = 0;
  unsigned held = 0;
  bool converged = false;
  uint32_t tag_swap = 0;
  uint32_t tag_track = 0;
  long cycles = 0;
  bool busy_at_done = false;
  bool busy_after = true;
};

class Bench : public UnitBench<Vtic_eq_solve> {
 public:
  explicit Bench(uint32_t seed) : UnitBench(seed), model_(NUM_CH, EQ_SHAPES) { reset(); }

  void begin(const std::string& name) { open_case(name); }

  void check(bool ok, const char* what) {
    ++checks_;
    if (!ok) error("%s", what);
  }

  template <typename... Args>
  void checkf(bool ok, const char* format, Args... args) {
    ++checks_;
    if (!ok) error(format, args...);
  }

  es::Model& model() { return model_; }

  void reset() {
    dut_->i_rst_n = 0;
    dut_->i_start = 0;
    dut_->i_cold_restart = 0;
    for (int i = 0; i < 4; ++i) tick();
    dut_->i_rst_n = 1;
    tick();
    model_ = es::Model(NUM_CH, EQ_SHAPES);
    loop_ = eq::SolveLoop{};
  }

  void cold_restart() {
    dut_->i_cold_restart = 1;
    tick();
    dut_->i_cold_restart = 0;
    restart_models();
  }

  void restart_models() {
    model_.cold_restart();
    loop_.updates = 0;
    loop_.quiet = 0;
  }

  // i_cold_restart during the next run, over cycles first .. last after i_start and in the
  // o_done cycle when at_done is set
  void plan_restart(long first, long last, bool at_done) {
    restart_first_ = first;
    restart_last_ = last;
    restart_at_done_ = at_done;
  }

  void tick() {
    // read port, data in the cycle after the request
    const bool rd = dut_->o_rd_en;
    const int mode = dut_->o_rd_mode;
    const int sel = dut_->o_rd_sel;
    dut_->i_clk = 1;
    dut_->eval();
    if (rd && mode < kModes && sel < kSels) {
      dut_->i_rd_data = static_cast<uint64_t>(sums_[mode].sel[sel]);
    } else {
      dut_->i_rd_data = 0xdeadbeefdeadbeefull;
    }
    dut_->i_clk = 0;
    dut_->eval();
    ++cycle_;
  }

  void set_settings(const es::Settings& s) {
    dut_->i_order_en = s.order_en;
    dut_->i_ridge = s.ridge;
    dut_->i_n_cold = s.n_cold;
    dut_->i_kl = s.kl;
    dut_->i_conv_epochs = s.conv_epochs;
    uint32_t kt = 0, kc = 0;
    for (int p = 0; p < kMaxOrders; ++p) {
      kt |= static_cast<uint32_t>(s.k_track[p]) << (4 * p);
      kc |= static_cast<uint32_t>(s.k_cold[p]) << (4 * p);
    }
    dut_->i_k_track = kt;
    dut_->i_k_cold = kc;
    for (int p = 0; p < kMaxOrders; ++p) put_bits(dut_->i_conv_th, 16 * p, 16, s.conv_th[p]);
  }

  void set_state(const State& st) {
    for (int c = 0; c < NUM_CH; ++c)
      for (int p = 0; p < kMaxOrders; ++p)
        put_bits(dut_->i_state, (c * kMaxOrders + p) * kStateW, kStateW,
                 static_cast<uint64_t>(st[c][p]));
  }

  // one run of the unit on the given sums
  Observed run(const std::vector<es::ModeSums>& sums, const State& st, const es::Settings& s,
               uint32_t tag_swap = 0, uint32_t tag_track = 0) {
    Observed obs;
    sums_ = sums;
    set_settings(s);
    set_state(st);
    dut_->i_tag_swap = tag_swap;
    dut_->i_tag_track = tag_track;
    dut_->i_start = 1;
    tick();
    dut_->i_start = 0;
    // settings and tags change while busy, which the unit must not see
    es::Settings other = s;
    other.order_en = ~s.order_en & 0x1f;
    other.ridge = (s.ridge + 7) & 31;
    other.kl = (s.kl + 5) & 31;
    other.n_cold = (s.n_cold + 3) & 15;
    other.conv_epochs = (s.conv_epochs + 1) & 15;
    for (int p = 0; p < kMaxOrders; ++p) {
      other.k_track[p] = (s.k_track[p] + 3) & 15;
      other.k_cold[p] = (s.k_cold[p] + 5) & 15;
      other.conv_th[p] = s.conv_th[p] ^ 0x5555;
    }
    set_settings(other);
    dut_->i_tag_swap = ~tag_swap & 0xffff;
    dut_->i_tag_track = ~tag_track & 0xffff;
    long n = 1;
    int expect_order = 0, expect_ch = 0;
    while (n < kTimeout) {
      dut_->i_cold_restart = n >= restart_first_ && n <= restart_last_;
      if (dut_->o_shd_we) {
        const int c = dut_->o_shd_ch, p = dut_->o_shd_order;
        if (c != expect_ch || p != expect_order) obs.order_ok = false;
        if (c < NUM_CH && p < kMaxOrders)
          obs.shadow[c][p] = sign_extend(dut_->o_shd_state, kStateW);
        ++obs.writes;
        if (++expect_ch == NUM_CH) {
          expect_ch = 0;
          ++expect_order;
        }
      }
      if (dut_->o_done) {
        obs.done = true;
        obs.commit = dut_->o_commit;
        obs.clamp = dut_->o_clamp;
        obs.tag_swap = dut_->o_commit_swap;
        obs.tag_track = dut_->o_commit_track;
        obs.cycles = n;
        obs.busy_at_done = dut_->o_busy;
        dut_->i_cold_restart = restart_at_done_ || (n >= restart_first_ && n <= restart_last_);
        tick();
        dut_->i_cold_restart = 0;
        obs.held = dut_->o_held;
        obs.busy_after = dut_->o_busy;
        obs.converged = dut_->o_converged;
        break;
      }
      if (!dut_->o_busy) break;
      tick();
      ++n;
    }
    dut_->i_cold_restart = 0;
    plan_restart(-1, -1, false);
    return obs;
  }

  // the model's result and the run's outputs agree bit for bit
  void compare(const es::Result& want, const Observed& got, const State& st,
               const es::Settings& s) {
    check(got.done, "o_done seen");
    checkf(got.commit == want.commit, "commit %d, model %d", got.commit, want.commit);
    checkf(got.held == want.held, "held 0x%x, model 0x%x", got.held, want.held);
    if (want.commit) {
      checkf(got.writes == NUM_CH * kOrders, "%d shadow writes", got.writes);
      check(got.order_ok, "shadow writes in order, channel inner");
      checkf(got.clamp == want.clamp, "clamp 0x%x, model 0x%x", got.clamp, want.clamp);
      checkf(got.converged == want.converged, "converged %d, model %d", got.converged,
             want.converged);
      for (int c = 0; c < NUM_CH; ++c)
        for (int p = 0; p < kOrders; ++p) {
          checkf(got.shadow[c][p] == want.shadow[c][p], "ch %d order %d: %" PRId64 ", model %" PRId64,
                 c, p, got.shadow[c][p], want.shadow[c][p]);
          if (!((s.order_en >> p) & 1u))
            checkf(got.shadow[c][p] == st[c][p], "disabled order %d keeps its state", p);
        }
    } else {
      checkf(got.writes == 0, "%d shadow writes without a commit", got.writes);
    }
  }

  // the independent model eq_solve() on the same sums, with the loop counts kept here
  eq::SolveResult independent(const std::vector<es::ModeSums>& sums, const State& st,
                              const es::Settings& s) {
    std::vector<eq::ModeSums> modes(kModes);
    for (int k = 0; k < kModes; ++k) {
      const auto& sel = sums[k].sel;
      int i = 0;
      for (int p = 0; p < kOrders; ++p) {
        modes[k].u[p].re = sel[i++];
        modes[k].u[p].im = sel[i++];
      }
      for (int p = 0; p < kOrders; ++p)
        for (int q = p; q < kOrders; ++q) {
          modes[k].s[p][q].re = sel[i++];
          modes[k].s[p][q].im = sel[i++];
        }
    }
    std::vector<std::vector<int64_t>> state(kOrders, std::vector<int64_t>(NUM_CH));
    for (int p = 0; p < kOrders; ++p)
      for (int c = 0; c < NUM_CH; ++c) state[p][c] = st[c][p];
    eq::SolveSettings set;
    set.order_en = s.order_en;
    set.ridge = s.ridge;
    set.n_cold = s.n_cold;
    set.kl = s.kl;
    set.conv_epochs = s.conv_epochs;
    for (int p = 0; p < kMaxOrders; ++p) {
      set.k_track[p] = s.k_track[p];
      set.k_cold[p] = s.k_cold[p];
      set.conv_th[p] = s.conv_th[p];
    }
    return eq::eq_solve(NUM_CH, EQ_SHAPES, modes, state, set, loop_);
  }

  // the run against eq_solve(), which also gives CONVERGED after a run without a commit
  void compare_independent(const eq::SolveResult& want, const Observed& got) {
    checkf(got.commit == want.commit, "commit %d, eq_solve %d", got.commit, want.commit);
    checkf(got.held == want.held, "held 0x%x, eq_solve 0x%x", got.held, want.held);
    checkf(got.converged == want.converged, "converged %d, eq_solve %d", got.converged,
           want.converged);
    checkf(got.busy_at_done && !got.busy_after, "o_busy %d with o_done, %d after",
           got.busy_at_done, got.busy_after);
    if (!want.commit) {
      checkf(got.writes == 0, "%d shadow writes, eq_solve has no commit", got.writes);
      checkf(got.clamp == 0, "clamp 0x%x with o_done alone", got.clamp);
      return;
    }
    checkf(got.clamp == want.clamp, "clamp 0x%x, eq_solve 0x%x", got.clamp, want.clamp);
    for (int p = 0; p < kOrders; ++p)
      for (int c = 0; c < NUM_CH; ++c)
        checkf(got.shadow[c][p] == want.state[p][c],
               "ch %d order %d: %" PRId64 ", eq_solve %" PRId64, c, p, got.shadow[c][p],
               want.state[p][c]);
  }

  // the two models agree on the mode and channel estimates that the ports do not show
  void compare_models(const es::Result& unit, const eq::SolveResult& other) {
    for (int k = 0; k < kModes; ++k)
      for (int p = 0; p < kOrders; ++p) {
        const eq::Cplx& a = other.mode_estimate[k][p];
        checkf(unit.mode_est[k][2 * p] == a.re && unit.mode_est[k][2 * p + 1] == a.im,
               "A mode %d order %d: %" PRId64 " %" PRId64 ", eq_solve %" PRId64 " %" PRId64,
               k + 1, p, unit.mode_est[k][2 * p], unit.mode_est[k][2 * p + 1], a.re, a.im);
      }
    if (!unit.commit || !other.commit) return;
    for (int c = 0; c < NUM_CH; ++c)
      for (int p = 0; p < kOrders; ++p)
        checkf(unit.est[c][p] == other.channel_estimate[c][p],
               "e ch %d order %d: %" PRId64 ", eq_solve %" PRId64, c, p, unit.est[c][p],
               other.channel_estimate[c][p]);
  }

  // runs the unit and both models on the same sums, and feeds the new state back
  es::Result step(const std::vector<es::ModeSums>& sums, State& st, const es::Settings& s,
                  Observed* seen = nullptr) {
    const es::Result want = model_.run(sums, st, s);
    const eq::SolveResult other = independent(sums, st, s);
    const Observed got = run(sums, st, s);
    compare(want, got, st, s);
    compare_independent(other, got);
    compare_models(want, other);
    checkf(got.cycles <= kBudget, "%ld cycles against %ld", got.cycles, kBudget);
    if (cycles_ == 0) cycles_ = got.cycles;
    if (got.cycles != cycles_ && got.commit)
      error("%ld cycles, %ld in the first run", got.cycles, cycles_);
    if (want.commit) st = want.shadow;
    if (seen) *seen = got;
    return want;
  }

  long cycles() const { return cycles_; }
  const eq::SolveLoop& loop() const { return loop_; }

 private:
  es::Model model_;
  eq::SolveLoop loop_;
  long restart_first_ = -1;
  long restart_last_ = -1;
  bool restart_at_done_ = false;
  std::vector<es::ModeSums> sums_ = std::vector<es::ModeSums>(kModes);
  long cycles_ = 0;
};

// sums of one mode from S and U, S Hermitian
es::ModeSums pack(const std::vector<std::vector<cd>>& s, const std::vector<cd>& u, double scale) {
  es::ModeSums m;
  m.sel.assign(kSels, 0);
  auto q = [&](double v) {
    const double x = std::round(v * scale);
    if (x >= 9.2e18) return INT64_MAX;
    if (x <= -9.2e18) return INT64_MIN;
    return static_cast<int64_t>(x);
  };
  for (int p = 0; p < kOrders; ++p) {
    m.sel[2 * p] = q(u[p].real());
    m.sel[2 * p + 1] = q(u[p].imag());
  }
  for (int p = 0; p < kOrders; ++p)
    for (int r = p; r < kOrders; ++r) {
      const int sel = es::s_sel(kOrders, p, r);
      m.sel[sel] = q(s[p][r].real());
      m.sel[sel + 1] = p == r ? 0 : q(s[p][r].imag());
    }
  return m;
}

// a positive definite S = B^H B + load I, orders scaled by their own factor, U = S a
es::ModeSums random_mode(std::mt19937& rng, double load, const std::vector<double>& order_scale,
                         const std::vector<cd>& a, double scale, int rank = kOrders) {
  std::normal_distribution<double> g(0.0, 1.0);
  std::vector<std::vector<cd>> b(kOrders + 2, std::vector<cd>(kOrders));
  for (auto& row : b)
    for (auto& v : row) v = cd(g(rng), g(rng));
  std::vector<std::vector<cd>> s(kOrders, std::vector<cd>(kOrders));
  for (int p = 0; p < kOrders; ++p)
    for (int q = 0; q < kOrders; ++q) {
      cd acc = 0;
      for (int i = 0; i < std::min(rank, kOrders + 2); ++i) acc += std::conj(b[i][p]) * b[i][q];
      if (p == q) acc += load;
      s[p][q] = acc * order_scale[p] * order_scale[q];
    }
  std::vector<cd> u(kOrders);
  for (int p = 0; p < kOrders; ++p) {
    cd acc = 0;
    for (int q = 0; q < kOrders; ++q) acc += s[p][q] * a[q];
    u[p] = acc;
  }
  // scale is the largest diagonal sum
  double top = 0;
  for (int p = 0; p < kOrders; ++p) top = std::max(top, s[p][p].real());
  return pack(s, u, scale / top);
}

// double-precision solve of the ridged system of the same sums, and the channel estimates in
// state units, returning the condition number of the equilibrated system
double reference(const std::vector<es::ModeSums>& sums, const es::Settings& s, unsigned held,
                 std::vector<std::array<double, kMaxOrders>>& est) {
  est.assign(NUM_CH, {});
  double worst_cond = 1.0;
  for (int k = 0; k < kModes; ++k) {
    if ((held >> k) & 1u) continue;
    std::vector<int> idx;
    for (int p = 0; p < kOrders; ++p)
      if ((s.order_en >> p) & 1u) idx.push_back(p);
    const int n = static_cast<int>(idx.size());
    if (n == 0) continue;
    std::vector<std::vector<cd>> a(n, std::vector<cd>(n));
    std::vector<cd> rhs(n);
    const auto& m = sums[k].sel;
    for (int i = 0; i < n; ++i) {
      rhs[i] = cd(static_cast<double>(m[2 * idx[i]]), static_cast<double>(m[2 * idx[i] + 1]));
      for (int j = 0; j < n; ++j) {
        const int p = std::min(idx[i], idx[j]), q = std::max(idx[i], idx[j]);
        const int sel = es::s_sel(kOrders, p, q);
        cd v(static_cast<double>(m[sel]), p == q ? 0.0 : static_cast<double>(m[sel + 1]));
        if (idx[i] > idx[j]) v = std::conj(v);
        a[i][j] = v;
      }
      a[i][i] *= 1.0 + std::ldexp(1.0, -s.ridge);
    }
    // LDL^T with real pivots, then the forward, diagonal and back substitutions
    std::vector<std::vector<cd>> l(n, std::vector<cd>(n, 0.0));
    std::vector<double> d(n);
    for (int j = 0; j < n; ++j) {
      double dj = a[j][j].real();
      for (int k = 0; k < j; ++k) dj -= std::norm(l[j][k]) * d[k];
      d[j] = dj;
      l[j][j] = 1.0;
      for (int i = j + 1; i < n; ++i) {
        cd v = a[i][j];
        for (int k = 0; k < j; ++k) v -= l[i][k] * d[k] * std::conj(l[j][k]);
        l[i][j] = v / dj;
      }
    }
    std::vector<cd> x(n);
    for (int i = 0; i < n; ++i) {
      cd acc = rhs[i];
      for (int k = 0; k < i; ++k) acc -= l[i][k] * x[k];
      x[i] = acc;
    }
    for (int i = 0; i < n; ++i) x[i] /= d[i];
    for (int i = n - 1; i >= 0; --i)
      for (int k = i + 1; k < n; ++k) x[i] -= std::conj(l[k][i]) * x[k];
    // condition of the diagonally scaled matrix from its inverse, by the 1-norm
    {
      std::vector<std::vector<cd>> b(n, std::vector<cd>(n)), inv(n, std::vector<cd>(n));
      for (int i = 0; i < n; ++i)
        for (int j = 0; j < n; ++j) b[i][j] = a[i][j] / std::sqrt(a[i][i].real() * a[j][j].real());
      for (int col = 0; col < n; ++col) {
        std::vector<std::vector<cd>> h = b;
        std::vector<cd> e(n, 0.0);
        e[col] = 1.0;
        for (int c = 0; c < n; ++c) {
          int piv = c;
          for (int r = c + 1; r < n; ++r)
            if (std::abs(h[r][c]) > std::abs(h[piv][c])) piv = r;
          std::swap(h[c], h[piv]);
          std::swap(e[c], e[piv]);
          for (int r = c + 1; r < n; ++r) {
            const cd f = h[r][c] / h[c][c];
            for (int j = c; j < n; ++j) h[r][j] -= f * h[c][j];
            e[r] -= f * e[c];
          }
        }
        for (int c = n - 1; c >= 0; --c) {
          cd acc = e[c];
          for (int j = c + 1; j < n; ++j) acc -= h[c][j] * inv[j][col];
          inv[c][col] = acc / h[c][c];
        }
      }
      double nb = 0, ni = 0;
      for (int j = 0; j < n; ++j) {
        double cb = 0, ci = 0;
        for (int i = 0; i < n; ++i) {
          cb += std::abs(b[i][j]);
          ci += std::abs(inv[i][j]);
        }
        nb = std::max(nb, cb);
        ni = std::max(ni, ci);
      }
      worst_cond = std::max(worst_cond, nb * ni);
    }
    for (int i = 0; i < n; ++i) {
      const int p = idx[i];
      const cd av = x[i] * std::ldexp(1.0, 30);
      for (int c = 0; c < NUM_CH; ++c) {
        const double w = k + 1 < kModes ? 2.0 : 1.0;
        const double th = 2.0 * M_PI * (k + 1) * c / NUM_CH;
        est[c][p] += w * (av * std::polar(1.0, th)).real();
      }
    }
  }
  return worst_cond;
}

// checks the model's estimates against the double-precision solve
void check_precision(Bench& tb, const std::vector<es::ModeSums>& sums, const es::Settings& s,
                     const es::Result& want, double* worst = nullptr) {
  std::vector<std::array<double, kMaxOrders>> ref;
  const double cond = reference(sums, s, want.held, ref);
  if (!want.commit) return;
  double big = 0;
  for (int c = 0; c < NUM_CH; ++c)
    for (int p = 0; p < kOrders; ++p) big = std::max(big, std::abs(ref[c][p]));
  const double bound = kAbsBound + kRelBound * cond * big;
  for (int c = 0; c < NUM_CH; ++c)
    for (int p = 0; p < kOrders; ++p) {
      if (!((s.order_en >> p) & 1u)) continue;
      const double err = std::abs(static_cast<double>(want.est[c][p]) - ref[c][p]);
      if (worst) *worst = std::max(*worst, err / bound);
      tb.checkf(err <= bound, "ch %d order %d: estimate %" PRId64 ", double %.1f, bound %.1f (cond %.3g)",
                c, p, want.est[c][p], ref[c][p], bound, cond);
    }
}

// random coefficient errors of every order, the largest at about 2^-bits of a coefficient
std::vector<cd> random_a(std::mt19937& rng, double mag) {
  std::uniform_real_distribution<double> u(-1.0, 1.0);
  std::vector<cd> a(kOrders);
  for (auto& v : a) v = cd(u(rng), u(rng)) * mag;
  return a;
}

std::vector<double> flat_scale() { return std::vector<double>(kOrders, 1.0); }

std::vector<double> random_scale(std::mt19937& rng, double spread_log2) {
  std::uniform_real_distribution<double> u(-spread_log2, spread_log2);
  std::vector<double> v(kOrders);
  for (auto& x : v) x = std::exp2(u(rng));
  return v;
}

State zero_state() { return State(NUM_CH); }

State random_state(std::mt19937& rng, double frac) {
  State st(NUM_CH);
  for (int p = 0; p < kMaxOrders; ++p) {
    const double lim = static_cast<double>(es::coef_clamp(std::min(p, 2))) * 1024.0 * frac;
    std::uniform_real_distribution<double> u(-lim, lim);
    for (int c = 0; c < NUM_CH; ++c) st[c][p] = p < kOrders ? static_cast<int64_t>(u(rng)) : 0;
  }
  return st;
}

// one full step, no leakage, so that the written state is the committed state less the estimate
es::Settings full_step(unsigned en = 0x1f) {
  es::Settings s;
  s.order_en = en & ((1u << kOrders) - 1);
  s.ridge = 12;
  s.k_cold = {0, 0, 0, 0, 0};
  s.k_track = {0, 0, 0, 0, 0};
  s.n_cold = 0;
  s.kl = 0;
  s.conv_th = {64, 64, 64, 64, 64};
  s.conv_epochs = 3;
  return s;
}

// the largest diagonal sum is drawn from 2^low to 2^58
std::vector<es::ModeSums> random_sums(std::mt19937& rng, double mag, double spread, double load,
                                      double low = 20.0) {
  std::uniform_real_distribution<double> e(low, 58.0);
  std::vector<es::ModeSums> sums(kModes);
  for (auto& m : sums)
    m = random_mode(rng, load, spread > 0 ? random_scale(rng, spread) : flat_scale(),
                    random_a(rng, mag), std::exp2(e(rng)));
  return sums;
}

using Case = std::function<bool(Bench&)>;

// well-conditioned systems over the whole range of sum magnitudes, one full step
bool random_well(Bench& tb) {
  tb.begin("random_well");
  tb.reset();
  double worst = 0;
  for (int run = 0; run < 12; ++run) {
    const double mag = std::exp2(-4.0 - 2.0 * (run % 8));
    const auto sums = random_sums(tb.rng(), mag, 0.0, 4.0);
    State st = random_state(tb.rng(), 0.25);
    const es::Settings s = full_step();
    const es::Result want = tb.step(sums, st, s);
    check_precision(tb, sums, s, want, &worst);
  }
  std::printf("  worst distance to the double solve: %.3f of the bound\n", worst);
  return tb.end();
}

// orders whose diagonals differ by up to 2^24, which the per-order scale takes up
bool order_scales(Bench& tb) {
  tb.begin("order_scales");
  tb.reset();
  double worst = 0;
  for (int run = 0; run < 10; ++run) {
    const auto sums = random_sums(tb.rng(), std::exp2(-8.0), 6.0, 2.0, 46.0);
    State st = zero_state();
    const es::Settings s = full_step();
    const es::Result want = tb.step(sums, st, s);
    check_precision(tb, sums, s, want, &worst);
  }
  std::printf("  worst distance to the double solve: %.3f of the bound\n", worst);
  return tb.end();
}

// nearly singular systems, where the ridge sets the step, at several RIDGE
bool ill_conditioned(Bench& tb) {
  tb.begin("ill_conditioned");
  tb.reset();
  double worst = 0;
  for (int run = 0; run < 12; ++run) {
    std::vector<es::ModeSums> sums(kModes);
    for (auto& m : sums)
      m = random_mode(tb.rng(), 1e-7, flat_scale(), random_a(tb.rng(), std::exp2(-10.0)),
                      std::exp2(40.0), 2);
    State st = zero_state();
    es::Settings s = full_step();
    s.ridge = 2 + 2 * (run % 8);
    const es::Result want = tb.step(sums, st, s);
    check_precision(tb, sums, s, want, &worst);
    tb.checkf(want.held == 0, "no mode held at RIDGE %d", s.ridge);
  }
  std::printf("  worst distance to the double solve: %.3f of the bound\n", worst);
  return tb.end();
}

// hold rule: a zero diagonal, an all-zero mode and an indefinite mode are held, the others are
// solved and the held ones add nothing
bool hold_rule(Bench& tb) {
  tb.begin("hold_rule");
  tb.reset();
  for (int run = 0; run < 6; ++run) {
    auto sums = random_sums(tb.rng(), std::exp2(-8.0), 0.0, 4.0);
    unsigned expect = 0;
    for (int k = 0; k < kModes; ++k) {
      const int kind = (k + run) % 4;
      auto& m = sums[k].sel;
      if (kind == 1) {
        // an enabled order with no excitation
        const int p = static_cast<int>(tb.rng()() % kOrders);
        for (int q = 0; q < kOrders; ++q) {
          const int sel = es::s_sel(kOrders, std::min(p, q), std::max(p, q));
          m[sel] = 0;
          m[sel + 1] = 0;
        }
        m[2 * p] = m[2 * p + 1] = 0;
        expect |= 1u << k;
      } else if (kind == 2) {
        std::fill(m.begin(), m.end(), 0);
        expect |= 1u << k;
      } else if (kind == 3) {
        // an off-diagonal entry beyond the diagonals gives a negative pivot
        const int sel = es::s_sel(kOrders, 0, 1);
        const int64_t d0 = m[es::s_sel(kOrders, 0, 0)], d1 = m[es::s_sel(kOrders, 1, 1)];
        m[sel] = static_cast<int64_t>(2.0 * std::sqrt(static_cast<double>(d0) * static_cast<double>(d1)));
        m[sel + 1] = 0;
        expect |= 1u << k;
      }
    }
    // at least one mode is solved
    if (expect == (1u << kModes) - 1) {
      expect &= ~1u;
      sums[0] = random_sums(tb.rng(), 1e-3, 0.0, 4.0)[0];
    }
    State st = random_state(tb.rng(), 0.1);
    es::Settings s = full_step();
    s.ridge = 20;
    const es::Result want = tb.step(sums, st, s);
    tb.checkf(want.held == expect, "model holds 0x%x, expected 0x%x", want.held, expect);
    for (int k = 0; k < kModes; ++k)
      if ((expect >> k) & 1u)
        for (int i = 0; i < 2 * kOrders; ++i)
          tb.checkf(want.mode_est[k][i] == 0, "held mode %d estimate zero", k + 1);
    check_precision(tb, sums, s, want);
  }

  // an order without excitation holds no mode while it is disabled
  {
    auto quiet_order = random_sums(tb.rng(), std::exp2(-8.0), 0.0, 4.0);
    const int p = kOrders - 1;
    for (auto& m : quiet_order) {
      for (int q = 0; q < kOrders; ++q) {
        const int sel = es::s_sel(kOrders, std::min(p, q), std::max(p, q));
        m.sel[sel] = m.sel[sel + 1] = 0;
      }
      m.sel[2 * p] = m.sel[2 * p + 1] = 0;
    }
    State st = random_state(tb.rng(), 0.1);
    const es::Settings s = full_step(0x1f & ~(1u << p));
    const es::Result want = tb.step(quiet_order, st, s);
    tb.checkf(want.held == 0, "model holds 0x%x with the quiet order disabled", want.held);
    check_precision(tb, quiet_order, s, want);
  }

  // every mode held: no write and no commit, and the counts keep their values
  auto sums = random_sums(tb.rng(), std::exp2(-8.0), 0.0, 4.0);
  for (auto& m : sums) std::fill(m.sel.begin(), m.sel.end(), 0);
  State st = random_state(tb.rng(), 0.1);
  Observed got;
  tb.step(sums, st, full_step(), &got);
  tb.check(!got.commit && got.writes == 0, "every mode held gives no commit");
  tb.checkf(got.held == (1u << kModes) - 1, "held 0x%x", got.held);
  return tb.end();
}

// every pattern of order enables, disabled orders keep their state and leave the fit
bool order_enables(Bench& tb) {
  tb.begin("order_enables");
  tb.reset();
  double worst = 0;
  for (unsigned en = 0; en < (1u << kOrders); ++en) {
    const auto sums = random_sums(tb.rng(), std::exp2(-6.0), 2.0, 3.0);
    State st = random_state(tb.rng(), 0.2);
    const es::Settings s = full_step(en);
    Observed got;
    const es::Result want = tb.step(sums, st, s, &got);
    if (en == 0) tb.check(!got.commit, "no order enabled gives no commit");
    check_precision(tb, sums, s, want, &worst);
  }
  std::printf("  worst distance to the double solve: %.3f of the bound\n", worst);
  return tb.end();
}

// cold and tracking steps, the cold count and its restart, and leakage
bool steps_leakage(Bench& tb) {
  tb.begin("steps_leakage");
  tb.reset();
  State st = random_state(tb.rng(), 0.3);
  for (int run = 0; run < 24; ++run) {
    es::Settings s = full_step();
    for (int p = 0; p < kMaxOrders; ++p) {
      s.k_cold[p] = static_cast<int>(tb.rng()() % 3);
      s.k_track[p] = 1 + static_cast<int>(tb.rng()() % 15);
    }
    s.n_cold = 1 + run % 5;
    s.kl = run % 3 == 0 ? 0 : 1 + static_cast<int>(tb.rng()() % 24);
    const auto sums = random_sums(tb.rng(), std::exp2(-9.0), 1.0, 4.0);
    tb.step(sums, st, s);
    if (run % 7 == 6) tb.cold_restart();
  }
  return tb.end();
}

// estimates that take the state into the clamps, then the mean removal and the saturation
bool clamps(Bench& tb) {
  tb.begin("clamps");
  tb.reset();
  int hits = 0;
  for (int run = 0; run < 12; ++run) {
    const auto sums = random_sums(tb.rng(), std::exp2(-2.0 - run % 3), 0.0, 4.0);
    State st = random_state(tb.rng(), 0.95);
    if (run % 4 == 3) {
      // channels at opposite clamps of a shape
      for (int c = 0; c < NUM_CH; ++c) st[c][kOrders - 1] = (c == 0 ? -1 : 1) * (131071ll << 10);
    }
    Observed got;
    const es::Result want = tb.step(sums, st, full_step(), &got);
    if (want.clamp) ++hits;
    for (int c = 0; c < NUM_CH; ++c)
      for (int p = 0; p < kOrders; ++p)
        tb.checkf(got.shadow[c][p] >= -(1ll << 27) && got.shadow[c][p] < (1ll << 27),
                  "state within the field");
    for (int p = 0; p < kOrders; ++p) {
      int64_t sum = 0;
      bool sat = false;
      for (int c = 0; c < NUM_CH; ++c) {
        sum += got.shadow[c][p];
        sat |= got.shadow[c][p] == (1ll << 27) - 1 || got.shadow[c][p] == -(1ll << 27);
      }
      if (!sat) tb.checkf(std::llabs(sum) <= NUM_CH / 2, "order %d mean %" PRId64 "/%d", p, sum, NUM_CH);
    }
  }
  tb.checkf(hits >= 6, "%d runs hit a clamp", hits);
  return tb.end();
}

// CONVERGED over a sequence of shrinking updates, cleared by a large one and by a restart
bool converged(Bench& tb) {
  tb.begin("converged");
  tb.reset();
  State st = random_state(tb.rng(), 0.1);
  es::Settings s = full_step();
  s.conv_epochs = 3;
  s.conv_th = {4096, 4096, 4096, 4096, 4096};
  std::vector<int> seen;
  for (int run = 0; run < 20; ++run) {
    // large errors, then small ones, then a large one, then small again, all within the clamps
    const bool big = run < 3 || run == 10;
    const auto sums = random_sums(tb.rng(), big ? std::exp2(-10.0) : std::exp2(-27.0), 0.0, 4.0);
    Observed got;
    tb.step(sums, st, s, &got);
    seen.push_back(got.converged);
    if (run == 15) tb.cold_restart();
  }
  std::string trace;
  for (int v : seen) trace += v ? '1' : '0';
  tb.checkf(!seen[2] && seen[5] && !seen[10] && seen[14],
            "CONVERGED rises after quiet runs and falls at a large one: %s", trace.c_str());
  tb.checkf(!seen[16] && !seen[17] && seen[18], "a restart clears the quiet count: %s",
            trace.c_str());
  return tb.end();
}

// cycles from i_start to o_done of a run that commits, by the schedule
long commit_cycles() {
  const long mode = kOrders == 4 ? 427 : 601;
  return kModes * mode + kOrders * NUM_CH * NUM_CH + kOrders * NUM_CH + 16;
}

// tags carried to the commit, and the settings and sums taken at the start
bool tags_cycles(Bench& tb) {
  tb.begin("tags_cycles");
  tb.reset();
  for (int run = 0; run < 4; ++run) {
    const auto sums = random_sums(tb.rng(), std::exp2(-10.0), 0.0, 4.0);
    State st = zero_state();
    const es::Settings s = full_step();
    const uint32_t ts = tb.rng()() & 0xffff, tt = tb.rng()() & 0xffff;
    const es::Result want = tb.model().run(sums, st, s);
    const eq::SolveResult other = tb.independent(sums, st, s);
    const Observed got = tb.run(sums, st, s, ts, tt);
    tb.compare(want, got, st, s);
    tb.compare_independent(other, got);
    tb.compare_models(want, other);
    tb.checkf(got.cycles == commit_cycles(), "%ld cycles, %ld by the schedule", got.cycles,
              commit_cycles());
    tb.checkf(got.tag_swap == ts && got.tag_track == tt, "tags 0x%x 0x%x, sent 0x%x 0x%x",
              got.tag_swap, got.tag_track, ts, tt);
    tb.checkf(got.cycles <= kBudget, "%ld cycles against %ld", got.cycles, kBudget);
  }
  std::printf("  cycles from i_start to o_done: %ld (budget %ld)\n", tb.cycles(), kBudget);
  tb.check(tb.cycles() > 0 && tb.cycles() <= kBudget, "cycle count within the budget");
  return tb.end();
}

// any 64-bit sum, with the ends of the range and the smallest values made likely
int64_t raw_sum(std::mt19937& rng) {
  const unsigned kind = rng() % 16;
  if (kind == 0) return 0;
  if (kind == 1) return INT64_MIN;
  if (kind == 2) return INT64_MAX;
  if (kind == 3) return rng() % 2 ? 1 : -1;
  const uint64_t bits = (static_cast<uint64_t>(rng()) << 32) | rng();
  const int top = static_cast<int>(rng() % 63);
  const int64_t v = static_cast<int64_t>(bits >> (63 - top));
  return rng() % 2 ? -v : v;
}

// an exactly singular S = B^H B of the given rank from integer B, orders scaled by powers of two,
// and U = B^H w, so that the system has a solution, or U off the range of S
es::ModeSums singular_mode(std::mt19937& rng, int rank, bool in_range) {
  using i128 = __int128;
  const int bits = 4 + static_cast<int>(rng() % 17);
  std::uniform_int_distribution<int64_t> entry(-(int64_t{1} << bits), int64_t{1} << bits);
  std::vector<int> shift(kOrders);
  for (auto& e : shift) e = static_cast<int>(rng() % 7);
  std::vector<std::vector<std::array<i128, 2>>> b(rank, std::vector<std::array<i128, 2>>(kOrders));
  for (auto& row : b)
    for (int p = 0; p < kOrders; ++p) row[p] = {entry(rng) << shift[p], entry(rng) << shift[p]};
  const int wbits = std::max(0, bits - 6 - static_cast<int>(rng() % 15));
  std::uniform_int_distribution<int64_t> wd(-(int64_t{1} << wbits), int64_t{1} << wbits);
  std::vector<std::array<i128, 2>> w(rank);
  for (auto& v : w) v = {wd(rng), wd(rng)};
  auto clip = [](i128 v) {
    return static_cast<int64_t>(v > INT64_MAX ? INT64_MAX : v < INT64_MIN ? INT64_MIN : v);
  };
  es::ModeSums m;
  m.sel.assign(kSels, 0);
  for (int p = 0; p < kOrders; ++p) {
    i128 re = 0, im = 0;
    for (int i = 0; i < rank; ++i) {
      re += b[i][p][0] * w[i][0] + b[i][p][1] * w[i][1];
      im += b[i][p][0] * w[i][1] - b[i][p][1] * w[i][0];
    }
    if (!in_range) re += wd(rng) << bits;
    m.sel[2 * p] = clip(re);
    m.sel[2 * p + 1] = clip(im);
    for (int q = p; q < kOrders; ++q) {
      i128 sre = 0, sim = 0;
      for (int i = 0; i < rank; ++i) {
        sre += b[i][p][0] * b[i][q][0] + b[i][p][1] * b[i][q][1];
        sim += b[i][p][0] * b[i][q][1] - b[i][p][1] * b[i][q][0];
      }
      const int sel = es::s_sel(kOrders, p, q);
      m.sel[sel] = clip(sre);
      m.sel[sel + 1] = p == q ? 0 : clip(sim);
    }
  }
  return m;
}

// a positive definite S with U drawn on its own, from far below to far above S a for a at 1.0
es::ModeSums free_rhs_mode(std::mt19937& rng) {
  const double top = std::exp2(std::uniform_real_distribution<double>(0.0, 62.0)(rng));
  es::ModeSums m = random_mode(rng, 1.0 + rng() % 4, random_scale(rng, 8.0),
                               random_a(rng, 1.0), top);
  std::normal_distribution<double> g(0.0, 1.0);
  const double size = top * std::exp2(std::uniform_real_distribution<double>(-50.0, 14.0)(rng));
  for (int i = 0; i < 2 * kOrders; ++i) {
    const double v = std::round(g(rng) * size);
    m.sel[i] = v >= 9.2e18 ? INT64_MAX : v <= -9.2e18 ? INT64_MIN : static_cast<int64_t>(v);
  }
  return m;
}

// nu of a mode, for the coverage of the random cases only
int mode_nu(const es::ModeSums& m, unsigned en) {
  auto mag = [](int64_t v) { return v < 0 ? 0 - static_cast<uint64_t>(v) : static_cast<uint64_t>(v); };
  bool found = false;
  int best = 0;
  for (int p = 0; p < kOrders; ++p) {
    if (!((en >> p) & 1u)) continue;
    const int64_t d = m.sel[es::s_sel(kOrders, p, p)];
    const int sp = d > 0 ? (es::lo(static_cast<unsigned __int128>(d)) - 28) >> 1 : 0;
    const uint64_t u = mag(m.sel[2 * p]) | mag(m.sel[2 * p + 1]);
    if (u == 0) continue;
    const int mp = es::lo(u) - sp;
    best = found ? std::max(best, mp) : mp;
    found = true;
  }
  return found ? best - 29 : 0;
}

// every field of the settings over its whole range, the order enables above R included
es::Settings random_settings(std::mt19937& rng, unsigned en, int ridge) {
  es::Settings s;
  s.order_en = en & 0x1f;
  s.ridge = ridge;
  for (int p = 0; p < kMaxOrders; ++p) {
    s.k_track[p] = static_cast<int>(rng() % 16);
    s.k_cold[p] = static_cast<int>(rng() % 16);
    s.conv_th[p] = static_cast<int>(rng() % 65536);
  }
  s.n_cold = static_cast<int>(rng() % 16);
  s.kl = rng() % 3 == 0 ? 0 : static_cast<int>(rng() % 32);
  s.conv_epochs = static_cast<int>(rng() % 16);
  return s;
}

// well-conditioned, ill-conditioned and exactly singular systems at every RIDGE from 0 to 28 and
// every pattern of order enables, against both models
bool cross_systems(Bench& tb) {
  tb.begin("cross_systems");
  tb.reset();
  auto& rng = tb.rng();
  const int runs = std::max(2 * 29, 2 << kOrders);
  const unsigned orders = (1u << kOrders) - 1;
  double worst = 0;
  int held = 0, solved = 0;
  State st = random_state(rng, 0.3);
  for (int run = 0; run < runs; ++run) {
    const int kind = run % 3;
    std::vector<es::ModeSums> sums(kModes);
    for (auto& m : sums) {
      const double top = std::exp2(std::uniform_real_distribution<double>(20.0, 60.0)(rng));
      if (kind == 0)
        m = random_mode(rng, 4.0, random_scale(rng, 3.0), random_a(rng, std::exp2(-4.0 - rng() % 16)),
                        top);
      else if (kind == 1)
        m = random_mode(rng, 1e-7, random_scale(rng, 3.0), random_a(rng, std::exp2(-10.0)), top,
                        1 + static_cast<int>(rng() % (kOrders - 1)));
      else
        m = singular_mode(rng, 1 + static_cast<int>(rng() % (kOrders - 1)), rng() % 4 != 0);
    }
    const unsigned en = (run & orders) | (rng() & 0x1f & ~orders);
    const es::Settings s = random_settings(rng, en, run % 29);
    const es::Result want = tb.step(sums, st, s);
    if (kind == 0) check_precision(tb, sums, s, want, &worst);
    for (int k = 0; k < kModes; ++k) ((want.held >> k) & 1u ? held : solved) += 1;
  }
  std::printf("  modes solved %d, held %d, worst distance to the double solve %.3f of the bound\n",
              solved, held, worst);
  tb.checkf(solved > 0, "%d modes solved", solved);
  return tb.end();
}

// sums over the whole 64-bit range, indefinite and zero diagonals, tiny and huge right-hand sides
// and every RIDGE the port takes, against both models
bool cross_extremes(Bench& tb) {
  tb.begin("cross_extremes");
  tb.reset();
  auto& rng = tb.rng();
  int nu_neg = 0, nu_pos = 0, held = 0, solved = 0, a_sat = 0, commits = 0;
  State st = random_state(rng, 0.9);
  for (int run = 0; run < 48; ++run) {
    // committed state anywhere in the 28-bit field, the ends included
    if (run % 4 == 2)
      for (auto& row : st)
        for (int p = 0; p < kOrders; ++p)
          row[p] = rng() % 4 == 0 ? (rng() % 2 ? (1ll << 27) - 1 : -(1ll << 27))
                                  : static_cast<int64_t>(rng() % (1u << 28)) - (1ll << 27);
    std::vector<es::ModeSums> sums(kModes);
    for (auto& m : sums) {
      const unsigned kind = rng() % 4;
      if (kind == 0) {
        m.sel.assign(kSels, 0);
        for (auto& v : m.sel) v = raw_sum(rng);
      } else if (kind == 1) {
        m = free_rhs_mode(rng);
      } else if (kind == 2) {
        // diagonals from 1 to 2^24, so the order scales go negative
        const double top = std::exp2(std::uniform_real_distribution<double>(0.0, 24.0)(rng));
        m = random_mode(rng, 2.0, random_scale(rng, 4.0), random_a(rng, std::exp2(-2.0 - rng() % 20)),
                        top);
      } else {
        m = random_mode(rng, 2.0, flat_scale(), random_a(rng, std::exp2(-4.0 - rng() % 16)),
                        std::exp2(61.0 + (rng() % 3) * 0.5));
        m.sel[rng() % kSels] = rng() % 2 ? INT64_MIN : INT64_MAX;
      }
    }
    const es::Settings s = random_settings(rng, rng() % 32, static_cast<int>(rng() % 32));
    const es::Result want = tb.step(sums, st, s);
    commits += want.commit;
    for (int k = 0; k < kModes; ++k) {
      const int nu = mode_nu(sums[k], s.order_en);
      nu_neg += nu < 0;
      nu_pos += nu > 0;
      if ((want.held >> k) & 1u) {
        ++held;
        continue;
      }
      ++solved;
      for (int i = 0; i < 2 * kOrders; ++i)
        a_sat += want.mode_est[k][i] == INT32_MAX || want.mode_est[k][i] == INT32_MIN;
    }
  }
  std::printf("  modes solved %d, held %d, nu below 0 %d, above 0 %d, saturated A %d, commits %d\n",
              solved, held, nu_neg, nu_pos, a_sat, commits);
  tb.checkf(nu_neg > 0 && nu_pos > 0, "nu below 0 in %d modes, above 0 in %d", nu_neg, nu_pos);
  tb.checkf(held > 0 && solved > 0 && a_sat > 0 && commits > 0,
            "%d held, %d solved, %d saturated A, %d commits", held, solved, a_sat, commits);
  return tb.end();
}

// sequences of runs with random steps, cold counts, leakage and thresholds, estimates that reach
// the clamps, runs without a commit, and restarts
bool cross_loop(Bench& tb) {
  tb.begin("cross_loop");
  tb.reset();
  auto& rng = tb.rng();
  const unsigned orders = (1u << kOrders) - 1;
  int cold = 0, tracking = 0, leak = 0, clamped = 0, rises = 0, falls = 0, idle = 0, pinned = 0;
  bool last = false;
  State st = random_state(rng, 0.95);
  for (int c = 0; c < NUM_CH; ++c) st[c][kOrders - 1] = (c % 2 ? 1 : -1) * (131071ll << 10);
  for (int run = 0; run < 60; ++run) {
    const int phase = run % 12;
    const bool big = phase < 2;
    es::Settings s = random_settings(rng, (rng() % orders) + 1, 4 + static_cast<int>(rng() % 20));
    if (big) {
      for (auto& k : s.k_cold) k = static_cast<int>(rng() % 3);
      for (auto& k : s.k_track) k = static_cast<int>(rng() % 3);
    } else {
      for (auto& t : s.conv_th) t = 40000 + static_cast<int>(rng() % 25536);
      s.conv_epochs = static_cast<int>(rng() % 5);
      if (s.kl != 0) s.kl = 16 + static_cast<int>(rng() % 16);
    }
    auto sums = random_sums(rng, big ? std::exp2(-2.0 - rng() % 3) : std::exp2(-24.0), 1.0, 4.0);
    if (phase == 6) {
      // no commit, by held modes or by enables above R only
      if (rng() % 2)
        for (auto& m : sums) std::fill(m.sel.begin(), m.sel.end(), 0);
      else
        s.order_en = rng() & 0x1f & ~orders;
      ++idle;
    }
    const int updates = tb.loop().updates;
    Observed got;
    const es::Result want = tb.step(sums, st, s, &got);
    if (want.commit) {
      (updates < s.n_cold ? cold : tracking) += 1;
      leak += s.kl != 0;
      clamped += got.clamp != 0;
      for (int c = 0; c < NUM_CH; ++c)
        for (int p = 0; p < kOrders; ++p)
          pinned += got.shadow[c][p] == (1ll << 27) - 1 || got.shadow[c][p] == -(1ll << 27);
    }
    rises += got.converged && !last;
    falls += !got.converged && last;
    last = got.converged;
    if (rng() % 9 == 0) tb.cold_restart();
  }
  std::printf("  cold %d, tracking %d, leakage %d, clamped %d, saturated %d, no commit %d, "
              "CONVERGED up %d down %d\n",
              cold, tracking, leak, clamped, pinned, idle, rises, falls);
  tb.checkf(cold > 0 && tracking > 0 && leak > 0 && clamped > 0 && rises > 0 && falls > 0,
            "cold %d, tracking %d, leakage %d, clamped %d, up %d, down %d", cold, tracking, leak,
            clamped, rises, falls);
  return tb.end();
}

// i_cold_restart within a run keeps the steps chosen at i_start and leaves a count of one after
// the commit, and in the commit cycle it wins over the commit. conv_th is 0 so that no run is
// quiet, because the text leaves the quiet count open when the restart meets the commit.
bool restart_timing(Bench& tb) {
  tb.begin("restart_timing");
  tb.reset();
  auto& rng = tb.rng();
  State st = random_state(rng, 0.2);
  es::Settings s = full_step();
  s.k_cold = {0, 0, 0, 0, 0};
  s.k_track = {6, 6, 6, 6, 6};
  s.n_cold = 1;
  s.conv_th = {0, 0, 0, 0, 0};
  const long mid = commit_cycles() / 2;
  auto once = [&](const es::Settings& set, const char* what) {
    const auto sums = random_sums(rng, std::exp2(-8.0), 0.0, 4.0);
    Observed got;
    const es::Result want = tb.step(sums, st, set, &got);
    int64_t big = 0;
    for (int c = 0; c < NUM_CH; ++c)
      for (int p = 0; p < kOrders; ++p) big = std::max<int64_t>(big, std::llabs(want.est[c][p]));
    tb.checkf(want.commit && big >= 128, "%s: commit %d, largest estimate %" PRId64, what,
              want.commit, big);
    tb.checkf(!got.converged, "%s: CONVERGED without a quiet run", what);
  };

  once(s, "first run");
  tb.plan_restart(mid, mid, false);
  once(s, "restart within the run");
  once(s, "tracking after the restart");

  tb.cold_restart();
  once(s, "cold after a restart between runs");
  tb.plan_restart(-1, -1, true);
  once(s, "restart in the commit cycle");
  tb.restart_models();
  once(s, "cold after the restart in the commit cycle");

  tb.plan_restart(1, commit_cycles(), true);
  once(s, "restart over the whole run");
  tb.restart_models();
  once(s, "cold after the restart over the run");

  // with equal steps the restart may come before the models' run
  es::Settings same = s;
  same.n_cold = 2;
  same.k_track = same.k_cold;
  tb.plan_restart(mid, mid, false);
  tb.restart_models();
  once(same, "restart within a run at equal steps");
  es::Settings two = s;
  two.n_cold = 2;
  once(two, "cold at a count of one");
  return tb.end();
}

// twenty commits without a restart, so that both counts reach 15 and stop there
bool long_counts(Bench& tb) {
  tb.begin("long_counts");
  tb.reset();
  auto& rng = tb.rng();
  State st = zero_state();
  es::Settings s = full_step();
  s.k_cold = {0, 0, 0, 0, 0};
  s.k_track = {3, 3, 3, 3, 3};
  s.n_cold = 15;
  s.conv_th = {65535, 65535, 65535, 65535, 65535};
  s.conv_epochs = 15;
  std::string trace;
  for (int run = 0; run < 20; ++run) {
    const auto sums = random_sums(rng, std::exp2(-26.0), 0.0, 4.0);
    Observed got;
    const es::Result want = tb.step(sums, st, s, &got);
    tb.checkf(want.commit, "run %d commits", run);
    trace += got.converged ? '1' : '0';
  }
  std::printf("  CONVERGED over the runs: %s\n", trace.c_str());
  tb.checkf(trace.find('1') != std::string::npos, "CONVERGED never set: %s", trace.c_str());
  return tb.end();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench tb(static_cast<uint32_t>(seed_plusarg()));
  const std::vector<Case> cases = {random_well, order_scales, ill_conditioned, hold_rule, order_enables,
                                   steps_leakage, clamps, converged, tags_cycles,
                                   cross_systems, cross_extremes, cross_loop, restart_timing,
                                   long_counts};
  return run_cases(tb, cases);
}
