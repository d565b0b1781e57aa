#ifndef TIC_EQ_SOLVE_UNIT_MODEL_H
#define TIC_EQ_SOLVE_UNIT_MODEL_H

#include <array>
#include <cstdint>
#include <vector>

// bit-exact model of tic_eq_solve, written from doc/eq_solve.rst
namespace eq_solve {

using i128 = __int128;

constexpr int kFrac = 30;              // EQ_SOLVE_FRAC
constexpr int kWidth = kFrac + 18;     // EQ_SOLVE_W
constexpr int kRec = kFrac + 2;        // EQ_REC_W
constexpr int kStateW = 28;            // EQ_STATE_W
constexpr int kStateShift = 30;        // COEF_FRAC + EQ_STATE_FRAC
constexpr int kMaxOrders = 5;

inline int orders_of(int shapes) { return shapes + 2; }
inline int sels_of(int shapes) {
  const int r = orders_of(shapes);
  return 2 * r + r * (r + 1);
}
// sel of the real part of S_pq, p <= q
inline int s_sel(int r, int p, int q) {
  int index = 2 * r;
  for (int a = 0; a < r; ++a)
    for (int b = a; b < r; ++b) {
      if (a == p && b == q) return index;
      index += 2;
    }
  return -1;
}
inline int64_t coef_clamp(int order) { return order == 0 ? 65536 : order == 1 ? 32768 : 131071; }

inline int lo(unsigned __int128 x) {
  int pos = -1;
  while (x) {
    x >>= 1;
    ++pos;
  }
  return pos;
}

inline i128 sat(i128 x, int w) {
  const i128 hi = (static_cast<i128>(1) << (w - 1)) - 1;
  const i128 lo_ = -(static_cast<i128>(1) << (w - 1));
  return x > hi ? hi : x < lo_ ? lo_ : x;
}

inline i128 floor_shift(i128 x, int t) { return x >> t; }

// satW(rnd(x, t)) for any t
inline i128 rnd_sat(i128 x, int t, int w) {
  if (t > 0) {
    if (t >= 126) return 0;
    return sat((x + (static_cast<i128>(1) << (t - 1))) >> t, w);
  }
  if (x == 0) return 0;
  const unsigned __int128 mag = x < 0 ? -static_cast<unsigned __int128>(x) : x;
  if (lo(mag) - t >= w) return x < 0 ? sat(-(static_cast<i128>(1) << 126), w) : sat(static_cast<i128>(1) << 126, w);
  return sat(x * (static_cast<i128>(1) << -t), w);
}

inline i128 rnd(i128 x, int t) {
  if (t > 0) return (x + (static_cast<i128>(1) << (t - 1))) >> t;
  return x * (static_cast<i128>(1) << -t);
}

struct Settings {
  unsigned order_en = 0x1f;
  int ridge = 8;
  std::array<int, kMaxOrders> k_track{1, 1, 1, 1, 1};
  std::array<int, kMaxOrders> k_cold{0, 0, 0, 0, 0};
  int n_cold = 4;
  int kl = 0;
  std::array<int, kMaxOrders> conv_th{1024, 1024, 1024, 1024, 1024};
  int conv_epochs = 4;
};

struct ModeSums {
  std::vector<int64_t> sel;  // eq_sels entries
};

struct Result {
  bool commit = false;
  std::vector<std::array<int64_t, kMaxOrders>> shadow;  // [ch][order]
  unsigned clamp = 0;
  unsigned held = 0;
  bool converged = false;
  std::vector<std::array<int64_t, kMaxOrders>> est;  // e_cp, kept for the precision check
  std::vector<std::array<int64_t, 2 * kMaxOrders>> mode_est;  // A_kp re, im per mode
};

class Model {
 public:
  Model(int num_ch, int shapes) : m_(num_ch), r_(orders_of(shapes)) {}

  void cold_restart() {
    updates_ = 0;
    quiet_ = 0;
  }

  Result run(const std::vector<ModeSums>& sums, const std::vector<std::array<int64_t, kMaxOrders>>& state,
             const Settings& set);

  bool converged() const { return converged_; }
  unsigned held() const { return held_; }

 private:
  struct Cx {
    i128 re = 0, im = 0;
  };
  bool solve_mode(const ModeSums& sums, const Settings& set, std::array<i128, 2 * kMaxOrders>& a);

  int m_;
  int r_;
  int updates_ = 0;
  int quiet_ = 0;
  bool converged_ = false;
  unsigned held_ = 0;
};

inline bool Model::solve_mode(const ModeSums& sums, const Settings& set,
                              std::array<i128, 2 * kMaxOrders>& out) {
  const int r = r_;
  auto en = [&](int p) { return (set.order_en >> p) & 1u; };
  std::array<int, kMaxOrders> s{};
  bool held = false;
  for (int p = 0; p < r; ++p) {
    const int64_t d = sums.sel[s_sel(r, p, p)];
    if (en(p) && d > 0) {
      s[p] = (lo(static_cast<unsigned __int128>(d)) - kFrac + 2) >> 1;  // floor
    } else {
      s[p] = 0;
      if (en(p)) held = true;
    }
  }
  auto mag = [](int64_t v) -> uint64_t { return v < 0 ? -static_cast<uint64_t>(v) : static_cast<uint64_t>(v); };
  bool found = false;
  int best = 0;
  for (int p = 0; p < r; ++p) {
    const uint64_t o = mag(sums.sel[2 * p]) | mag(sums.sel[2 * p + 1]);
    if (!en(p) || o == 0) continue;
    const int mp = lo(o) - s[p];
    if (!found || mp > best) best = mp;
    found = true;
  }
  const int nu = found ? best - kFrac + 1 : 0;

  // T (lower triangle) and V
  std::vector<std::vector<Cx>> t(r, std::vector<Cx>(r));
  std::vector<Cx> v(r);
  for (int p = 0; p < r; ++p) {
    if (en(p)) {
      v[p].re = rnd_sat(sums.sel[2 * p], s[p] + nu, kWidth);
      v[p].im = rnd_sat(sums.sel[2 * p + 1], s[p] + nu, kWidth);
    }
    for (int q = p; q < r; ++q) {
      const int sel = s_sel(r, p, q);
      if (p == q) {
        if (en(p)) {
          const i128 tp = rnd_sat(sums.sel[sel], 2 * s[p], kWidth);
          t[p][p].re = tp + rnd(tp, set.ridge);
        } else {
          t[p][p].re = static_cast<i128>(1) << kFrac;
        }
      } else if (en(p) && en(q)) {
        t[q][p].re = rnd_sat(sums.sel[sel], s[p] + s[q], kWidth);
        t[q][p].im = sat(-rnd_sat(sums.sel[sel + 1], s[p] + s[q], kWidth), kWidth);
      }
    }
  }

  // factorisation
  std::vector<std::vector<Cx>> e(r, std::vector<Cx>(r)), l(r, std::vector<Cx>(r));
  std::vector<i128> q(r);
  std::vector<int> ed(r);
  for (int j = 0; j < r; ++j) {
    for (int i = j; i < r; ++i) {
      i128 re = t[i][j].re << kFrac, im = t[i][j].im << kFrac;
      for (int k = 0; k < j; ++k) {
        // E_ik conj(L_jk)
        re -= e[i][k].re * l[j][k].re + e[i][k].im * l[j][k].im;
        im -= e[i][k].im * l[j][k].re - e[i][k].re * l[j][k].im;
      }
      e[i][j].re = rnd_sat(re, kFrac, kWidth);
      e[i][j].im = i == j ? 0 : rnd_sat(im, kFrac, kWidth);
    }
    const i128 d = e[j][j].re;
    i128 n;
    if (d > 0) {
      ed[j] = lo(static_cast<unsigned __int128>(d));
      n = ed[j] >= kRec - 1 ? d >> (ed[j] - (kRec - 1)) : d << ((kRec - 1) - ed[j]);
    } else {
      held = true;
      ed[j] = 0;
      n = static_cast<i128>(1) << (kRec - 1);
    }
    q[j] = ((static_cast<i128>(1) << (2 * kRec - 1)) - 1) / n;
    for (int i = j + 1; i < r; ++i) {
      l[i][j].re = rnd_sat(e[i][j].re * q[j], kRec + ed[j] - kFrac, kWidth);
      l[i][j].im = rnd_sat(e[i][j].im * q[j], kRec + ed[j] - kFrac, kWidth);
    }
  }

  // forward, diagonal and back substitution
  std::vector<Cx> x(r);
  for (int i = 0; i < r; ++i) {
    i128 re = v[i].re << kFrac, im = v[i].im << kFrac;
    for (int k = 0; k < i; ++k) {
      re -= l[i][k].re * x[k].re - l[i][k].im * x[k].im;
      im -= l[i][k].re * x[k].im + l[i][k].im * x[k].re;
    }
    x[i].re = i == 0 ? v[i].re : rnd_sat(re, kFrac, kWidth);
    x[i].im = i == 0 ? v[i].im : rnd_sat(im, kFrac, kWidth);
  }
  for (int i = 0; i < r; ++i) {
    x[i].re = rnd_sat(x[i].re * q[i], kRec + ed[i] - kFrac, kWidth);
    x[i].im = rnd_sat(x[i].im * q[i], kRec + ed[i] - kFrac, kWidth);
  }
  for (int i = r - 2; i >= 0; --i) {
    i128 re = x[i].re << kFrac, im = x[i].im << kFrac;
    for (int k = i + 1; k < r; ++k) {
      // conj(L_ki) x_k
      re -= l[k][i].re * x[k].re + l[k][i].im * x[k].im;
      im -= l[k][i].re * x[k].im - l[k][i].im * x[k].re;
    }
    x[i].re = rnd_sat(re, kFrac, kWidth);
    x[i].im = rnd_sat(im, kFrac, kWidth);
  }
  for (int p = 0; p < r; ++p) {
    const int sh = kFrac - kStateShift - nu + s[p];
    out[2 * p] = held ? 0 : rnd_sat(x[p].re, sh, 32);
    out[2 * p + 1] = held ? 0 : rnd_sat(x[p].im, sh, 32);
  }
  return held;
}

inline Result Model::run(const std::vector<ModeSums>& sums,
                         const std::vector<std::array<int64_t, kMaxOrders>>& state, const Settings& set) {
  static const int64_t cw[16] = {1073741824, 992008094, 759250125, 410903207, 0, -410903207,
                                 -759250125, -992008094, -1073741824, -992008094, -759250125, -410903207,
                                 0, 410903207, 759250125, 992008094};
  static const int64_t sw[16] = {0, 410903207, 759250125, 992008094, 1073741824, 992008094,
                                 759250125, 410903207, 0, -410903207, -759250125, -992008094,
                                 -1073741824, -992008094, -759250125, -410903207};
  Result res;
  const int modes = m_ / 2;
  const int r = r_;
  res.mode_est.resize(modes);
  unsigned held = 0;
  for (int k = 0; k < modes; ++k) {
    std::array<i128, 2 * kMaxOrders> a{};
    if (solve_mode(sums[k], set, a)) held |= 1u << k;
    for (int i = 0; i < 2 * kMaxOrders; ++i) res.mode_est[k][i] = static_cast<int64_t>(a[i]);
  }
  res.held = held;
  held_ = held;
  const bool any_en = (set.order_en & ((1u << r) - 1)) != 0;
  if (held == (1u << modes) - 1 || !any_en) return res;

  int lc = 0;
  while ((1 << lc) < m_) ++lc;
  res.est.assign(m_, {});
  res.shadow.assign(m_, {});
  std::vector<std::array<i128, kMaxOrders>> x3(m_);
  bool quiet = true;
  for (int p = 0; p < r; ++p) {
    const bool en = (set.order_en >> p) & 1u;
    const int kp = updates_ < set.n_cold ? set.k_cold[p] : set.k_track[p];
    const i128 lim = static_cast<i128>(coef_clamp(p)) << 10;
    i128 sum = 0;
    for (int c = 0; c < m_; ++c) {
      i128 acc = 0;
      for (int k = 1; k <= modes; ++k) {
        const int idx = ((k * c) % m_) * 16 / m_;
        const int w = k < modes ? 2 : 1;
        acc += static_cast<i128>(res.mode_est[k - 1][2 * p]) * (w * cw[idx]);
        acc -= static_cast<i128>(res.mode_est[k - 1][2 * p + 1]) * (w * sw[idx]);
      }
      const i128 ecp = rnd(acc, 30);
      res.est[c][p] = static_cast<int64_t>(ecp);
      if (!en) continue;
      const i128 x1 = state[c][p] - rnd(ecp, kp);
      const i128 x2 = set.kl > 0 ? x1 - rnd(x1, set.kl) : x1;
      const i128 v3 = x2 > lim ? lim : x2 < -lim ? -lim : x2;
      if (v3 != x2) res.clamp |= 1u << p;
      x3[c][p] = v3;
      sum += v3;
    }
    const i128 mean = rnd(sum, lc);
    for (int c = 0; c < m_; ++c) {
      if (!en) {
        res.shadow[c][p] = state[c][p];
        continue;
      }
      const i128 full = x3[c][p] - mean;
      const i128 x4 = sat(full, kStateW);
      if (x4 != full) res.clamp |= 1u << p;
      res.shadow[c][p] = static_cast<int64_t>(x4);
      i128 diff = x4 - state[c][p];
      if (diff < 0) diff = -diff;
      if (diff >= set.conv_th[p]) quiet = false;
    }
  }
  res.commit = true;
  const int quiet_next = quiet ? (quiet_ == 15 ? 15 : quiet_ + 1) : 0;
  converged_ = quiet && quiet_next >= set.conv_epochs;
  quiet_ = quiet_next;
  if (updates_ != 15) ++updates_;
  res.converged = converged_;
  return res;
}

}  // namespace eq_solve

#endif
