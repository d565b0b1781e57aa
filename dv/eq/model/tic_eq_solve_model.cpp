#include "tic_eq_solve_model.h"

#include <algorithm>
#include <cmath>

#include "tic_eq_model.h"

namespace eq {

namespace {

using i128 = __int128;

struct CWide {
  i128 re = 0;
  i128 im = 0;
};

i128 floor_shift(i128 x, int t) {
  if (t <= 0) return x * (i128{1} << -t);
  // arithmetic shift is floor for a negative value too
  return x >> t;
}

i128 rnd(i128 x, int t) {
  if (t <= 0) return floor_shift(x, t);
  return (x + (i128{1} << (t - 1))) >> t;
}

i128 sat(i128 x, int bits) {
  const i128 hi = (i128{1} << (bits - 1)) - 1;
  const i128 lo = -(i128{1} << (bits - 1));
  return x > hi ? hi : x < lo ? lo : x;
}

int lo2(unsigned __int128 x) {
  int n = -1;
  while (x) {
    x >>= 1;
    ++n;
  }
  return n;
}

// floor division by two, also of a negative value
int floor_half(int x) { return x >= 0 ? x / 2 : -((-x + 1) / 2); }

uint64_t mag(int64_t x) {
  return x < 0 ? static_cast<uint64_t>(0) - static_cast<uint64_t>(x) : static_cast<uint64_t>(x);
}

CWide wide(const Cplx& c) { return CWide{c.re, c.im}; }
CWide conj(const CWide& c) { return CWide{c.re, -c.im}; }
CWide mul(const CWide& a, const CWide& b) {
  return CWide{a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re};
}
CWide rnd(const CWide& c, int t) { return CWide{rnd(c.re, t), rnd(c.im, t)}; }
CWide sat(const CWide& c, int bits) { return CWide{sat(c.re, bits), sat(c.im, bits)}; }
CWide shl(const CWide& c, int t) { return CWide{c.re * (i128{1} << t), c.im * (i128{1} << t)}; }

int64_t twiddle(int i, bool sine) {
  const double a = 2.0 * M_PI * i / 16.0;
  return static_cast<int64_t>(std::llround(std::ldexp(sine ? std::sin(a) : std::cos(a), 30)));
}

}  // namespace

SolveResult eq_solve(int num_ch, int shapes, const std::vector<ModeSums>& sums,
                     const std::vector<std::vector<int64_t>>& state, const SolveSettings& set,
                     SolveLoop& loop) {
  const int r_orders = shapes + 2;
  const int modes = num_ch / 2;
  const int F = kSolveFrac;
  const int REC = kRecW;
  const int lc = num_ch == 4 ? 2 : num_ch == 8 ? 3 : 4;
  auto en = [&](int p) { return ((set.order_en >> p) & 1u) != 0; };

  SolveResult res;
  res.mode_estimate.assign(static_cast<size_t>(modes), {});
  bool any_enabled = false;
  for (int p = 0; p < r_orders; ++p) any_enabled |= en(p);

  for (int k = 1; k <= modes; ++k) {
    const ModeSums& m = sums[static_cast<size_t>(k - 1)];
    bool held = false;

    // normalisation
    std::array<int, kMaxOrders> s{};
    int nu = 0;
    bool have_m = false;
    int m_max = 0;
    for (int p = 0; p < r_orders; ++p) {
      if (!en(p)) continue;
      const int64_t d = m.s[p][p].re;
      if (d > 0)
        s[p] = floor_half(lo2(static_cast<uint64_t>(d)) - F + 2);
      else
        held = true;
      const Cplx& u = m.u[p];
      if (u.re != 0 || u.im != 0) {
        const int mp = lo2(mag(u.re) | mag(u.im)) - s[p];
        m_max = have_m ? std::max(m_max, mp) : mp;
        have_m = true;
      }
    }
    if (have_m) nu = m_max - F + 1;

    std::array<std::array<CWide, kMaxOrders>, kMaxOrders> t{};
    std::array<CWide, kMaxOrders> v{};
    for (int p = 0; p < r_orders; ++p) {
      if (!en(p)) {
        t[p][p] = CWide{i128{1} << F, 0};
        continue;
      }
      for (int q = p; q < r_orders; ++q) {
        if (!en(q)) continue;
        t[p][q] = sat(rnd(wide(m.s[p][q]), s[p] + s[q]), kSolveW);
      }
      t[p][p].im = 0;
      t[p][p].re = t[p][p].re + rnd(t[p][p].re, set.ridge);
      v[p] = sat(rnd(wide(m.u[p]), s[p] + nu), kSolveW);
    }
    for (int p = 0; p < r_orders; ++p)
      for (int q = 0; q < p; ++q) t[p][q] = CWide{t[q][p].re, sat(-t[q][p].im, kSolveW)};

    // factorisation
    std::array<std::array<CWide, kMaxOrders>, kMaxOrders> e{};
    std::array<std::array<CWide, kMaxOrders>, kMaxOrders> l{};
    std::array<i128, kMaxOrders> q{};
    std::array<int, kMaxOrders> ex{};
    for (int j = 0; j < r_orders; ++j) {
      std::array<CWide, kMaxOrders> col{};
      for (int i = j; i < r_orders; ++i) {
        CWide acc = shl(t[i][j], F);
        for (int kk = 0; kk < j; ++kk) {
          const CWide p = mul(e[i][kk], conj(l[j][kk]));
          acc.re -= p.re;
          acc.im -= p.im;
        }
        col[i] = sat(rnd(acc, F), kSolveW);
      }
      const i128 d = col[j].re;
      i128 n;
      if (d <= 0) {
        held = true;
        ex[j] = 0;
        n = i128{1} << (REC - 1);
      } else {
        ex[j] = lo2(static_cast<unsigned __int128>(d));
        n = floor_shift(d, ex[j] - (REC - 1));
      }
      q[j] = ((i128{1} << (2 * REC - 1)) - 1) / n;
      for (int i = j + 1; i < r_orders; ++i) {
        e[i][j] = col[i];
        l[i][j] = sat(rnd(mul(col[i], CWide{q[j], 0}), REC + ex[j] - F), kSolveW);
      }
    }

    // solution
    std::array<CWide, kMaxOrders> x{};
    for (int i = 0; i < r_orders; ++i) {
      CWide acc = shl(v[i], F);
      for (int kk = 0; kk < i; ++kk) {
        const CWide p = mul(l[i][kk], x[kk]);
        acc.re -= p.re;
        acc.im -= p.im;
      }
      x[i] = sat(rnd(acc, F), kSolveW);
    }
    for (int i = 0; i < r_orders; ++i)
      x[i] = sat(rnd(mul(x[i], CWide{q[i], 0}), REC + ex[i] - F), kSolveW);
    for (int i = r_orders - 1; i >= 0; --i) {
      CWide acc = shl(x[i], F);
      for (int kk = i + 1; kk < r_orders; ++kk) {
        const CWide p = mul(conj(l[kk][i]), x[kk]);
        acc.re -= p.re;
        acc.im -= p.im;
      }
      x[i] = sat(rnd(acc, F), kSolveW);
    }

    if (held) {
      res.held |= 1u << (k - 1);
      continue;
    }
    for (int p = 0; p < r_orders; ++p) {
      const CWide a = sat(rnd(x[p], F - 30 - nu + s[p]), 32);
      res.mode_estimate[static_cast<size_t>(k - 1)][p] =
          Cplx{static_cast<int64_t>(a.re), static_cast<int64_t>(a.im)};
    }
  }

  if (!any_enabled || res.held == (1u << modes) - 1) {
    res.commit = false;
    res.converged = loop.converged;
    return res;
  }

  // channel estimates
  res.channel_estimate.assign(static_cast<size_t>(num_ch), {});
  for (int c = 0; c < num_ch; ++c)
    for (int p = 0; p < r_orders; ++p) {
      i128 acc = 0;
      for (int k = 1; k <= modes; ++k) {
        const int i = ((k * c) % num_ch) * 16 / num_ch;
        const int w = k < modes ? 2 : 1;
        const Cplx& a = res.mode_estimate[static_cast<size_t>(k - 1)][p];
        acc += i128{w} * (i128{a.re} * twiddle(i, false) - i128{a.im} * twiddle(i, true));
      }
      res.channel_estimate[static_cast<size_t>(c)][p] = static_cast<int64_t>(rnd(acc, 30));
    }

  // update
  const bool cold = loop.updates < set.n_cold;
  bool quiet = true;
  res.state = state;
  for (int p = 0; p < r_orders; ++p) {
    if (!en(p)) continue;
    const int kp = cold ? set.k_cold[p] : set.k_track[p];
    const i128 cl = i128{coef_clamp(p)} << 10;
    std::vector<i128> x3(static_cast<size_t>(num_ch));
    i128 sum = 0;
    for (int c = 0; c < num_ch; ++c) {
      const i128 x1 = i128{state[p][c]} - rnd(i128{res.channel_estimate[c][p]}, kp);
      const i128 x2 = set.kl > 0 ? x1 - rnd(x1, set.kl) : x1;
      i128 v = x2 > cl ? cl : x2 < -cl ? -cl : x2;
      if (v != x2) res.clamp |= 1u << p;
      x3[c] = v;
      sum += v;
    }
    const i128 mean = rnd(sum, lc);
    for (int c = 0; c < num_ch; ++c) {
      const i128 before = x3[c] - mean;
      const i128 x4 = sat(before, kStateW);
      if (x4 != before) res.clamp |= 1u << p;
      res.state[p][c] = static_cast<int64_t>(x4);
      const i128 delta = x4 - i128{state[p][c]};
      if ((delta < 0 ? -delta : delta) >= i128{set.conv_th[p]}) quiet = false;
    }
  }

  res.commit = true;
  if (loop.updates < 15) ++loop.updates;
  if (quiet) {
    if (loop.quiet < 15) ++loop.quiet;
  } else {
    loop.quiet = 0;
  }
  loop.converged = quiet && loop.quiet >= set.conv_epochs;
  res.converged = loop.converged;
  return res;
}

}  // namespace eq
