#include <cmath>
#include <complex>
#include <cstdio>
#include <vector>

#include "helpers.h"
#include "tic_eq_solve_model.h"

namespace eq {

namespace {

using cd = std::complex<double>;

// sums of one mode from basis responses over a set of bins and the true
// estimate a: S_pq = sum_f r |Y|^2 conj(phi_p) phi_q and U = S a
ModeSums mode_sums(Tb& tb, int orders, const std::vector<cd>& a, double scale,
                   std::vector<std::vector<cd>>* s_out) {
  const int bins = 48;
  std::vector<std::vector<cd>> phi(static_cast<size_t>(orders), std::vector<cd>(bins));
  std::vector<double> w(bins);
  for (int f = 0; f < bins; ++f) {
    w[f] = 0.2 + tb.rand_unit();
    for (int p = 0; p < orders; ++p)
      phi[p][f] = std::polar(0.2 + 0.8 * tb.rand_unit(), 2.0 * M_PI * tb.rand_unit());
  }
  std::vector<std::vector<cd>> s(static_cast<size_t>(orders), std::vector<cd>(orders));
  for (int p = 0; p < orders; ++p)
    for (int q = 0; q < orders; ++q)
      for (int f = 0; f < bins; ++f) s[p][q] += w[f] * std::conj(phi[p][f]) * phi[q][f];
  ModeSums m;
  for (int p = 0; p < orders; ++p) {
    cd u = 0.0;
    for (int q = 0; q < orders; ++q) u += s[p][q] * a[q];
    for (int q = p; q < orders; ++q)
      m.s[p][q] = Cplx{std::llround(s[p][q].real() * scale), std::llround(s[p][q].imag() * scale)};
    m.u[p] = Cplx{std::llround(u.real() * scale), std::llround(u.imag() * scale)};
  }
  if (s_out) *s_out = s;
  return m;
}

}  // namespace

// the solve model against a double-precision fit: channel errors g, their
// mode DFTs as the true estimates, sums built from them, and one full cold
// step from a zero state must give -(g - mean g)
EQ_TEST(solve_model_double, EQ_ALL) {
  const int M = tb.num_ch();
  const int orders = tb.orders();
  const int modes = M / 2;
  int runs = 0;
  double worst = 0.0;
  for (int round = 0; round < 20; ++round) {
    std::vector<std::vector<double>> g(static_cast<size_t>(orders), std::vector<double>(M));
    for (int p = 0; p < orders; ++p)
      for (int c = 0; c < M; ++c) g[p][c] = (2.0 * tb.rand_unit() - 1.0) * 0.4 * coef_clamp(p) / 1048576.0;
    std::vector<ModeSums> sums;
    const double scale = std::ldexp(1.0, tb.rand_int(20, 44));
    for (int k = 1; k <= modes; ++k) {
      std::vector<cd> a(static_cast<size_t>(orders));
      for (int p = 0; p < orders; ++p) {
        for (int c = 0; c < M; ++c) a[p] += g[p][c] * std::polar(1.0, -2.0 * M_PI * k * c / M);
        a[p] /= double(M);
        // the Nyquist mode carries only its real part
        if (2 * k == M) a[p] = a[p].real();
      }
      sums.push_back(mode_sums(tb, orders, a, scale, nullptr));
    }
    std::vector<std::vector<int64_t>> state(static_cast<size_t>(orders), std::vector<int64_t>(M, 0));
    SolveSettings set;
    set.order_en = (1u << orders) - 1;
    set.ridge = 28;
    set.n_cold = 4;
    for (int p = 0; p < orders; ++p) set.conv_th[p] = 1 << 12;
    set.conv_epochs = 2;
    SolveLoop loop;
    const SolveResult r = eq_solve(M, tb.shapes(), sums, state, set, loop);
    EQ_CHECK(r.commit && r.held == 0, "round %d: commit %d held 0x%x", round, r.commit, r.held);
    if (!r.commit) continue;
    for (int p = 0; p < orders; ++p) {
      double mean = 0.0;
      for (int c = 0; c < M; ++c) mean += g[p][c] / M;
      for (int c = 0; c < M; ++c) {
        const double want = -(g[p][c] - mean) * std::ldexp(1.0, 30);
        const double err = std::fabs(double(r.state[p][c]) - want);
        worst = std::max(worst, err);
        EQ_CHECK(err < 4096.0, "round %d order %d channel %d: state %lld, double fit %.1f", round,
                 p, c, static_cast<long long>(r.state[p][c]), want);
      }
    }
    EQ_CHECK(r.clamp == 0, "round %d: clamp 0x%x", round, r.clamp);
    ++runs;
  }
  std::printf("  solve_model_double: %d runs, worst state error %.1f units of 2^-30\n", runs, worst);

  // a mode with an empty diagonal is held, and all modes held is no commit
  std::vector<ModeSums> empty(static_cast<size_t>(modes));
  std::vector<std::vector<int64_t>> state(static_cast<size_t>(orders), std::vector<int64_t>(M, 0));
  SolveSettings set;
  set.order_en = (1u << orders) - 1;
  SolveLoop loop;
  const SolveResult r = eq_solve(M, tb.shapes(), empty, state, set, loop);
  EQ_CHECK(!r.commit && r.held == (1u << modes) - 1, "empty sums: commit %d held 0x%x", r.commit,
           r.held);
  EQ_CHECK(runs == 20, "only %d runs committed", runs);
}

}  // namespace eq
