#include "tic_model_whiten.h"

#include <algorithm>
#include <cmath>
#include <complex>

#include "tic_diff_coef.h"

namespace tic {

namespace whiten {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kGainClamp = 0.06;
constexpr double kSkewClamp = 0.025;
constexpr double kOffClamp = 64.0;
constexpr double kTapMax = 131071.0;

int channel_of(int64_t n, int num_ch) {
  const int64_t c = n % num_ch;
  return static_cast<int>(c < 0 ? c + num_ch : c);
}

}  // namespace

double diff_response(int diff_taps, double f) {
  const int half = (diff_taps - 1) / 2;
  double sum = 0.0;
  for (int k = 1; k <= half; ++k)
    sum += 2.0 * std::ldexp(tic_diff_coef(diff_taps, k), -TIC_DIFF_H_FRAC) * std::sin(2.0 * kPi * f * k);
  return sum / (2.0 * kPi * f);
}

double image_dbfs(const Mismatch& truth, const Coef& coef, int num_ch, int diff_taps, double f,
                  double amp) {
  const double omega = 2.0 * kPi * f;
  const double h = diff_response(diff_taps, f) * omega;
  std::complex<double> a[kMaxCh];
  for (int c = 0; c < num_ch; ++c) {
    const double g = (1.0 + truth.gain[c]) * (1.0 + coef.gain[c]);
    a[c] = g * std::polar(1.0, omega * truth.skew[c]) *
           std::complex<double>(1.0, -coef.skew[c] * h);
  }
  std::complex<double> mean = 0.0;
  for (int c = 0; c < num_ch; ++c) mean += a[c];
  mean /= static_cast<double>(num_ch);
  double worst = 0.0;
  for (int k = 1; k < num_ch; ++k) {
    std::complex<double> sum = 0.0;
    for (int c = 0; c < num_ch; ++c) sum += a[c] * std::polar(1.0, -2.0 * kPi * k * c / num_ch);
    worst = std::max(worst, std::abs(sum) / num_ch / std::abs(mean));
  }
  return 20.0 * std::log10(std::max(amp * worst, 1e-12));
}

double offset_dbfs(const Mismatch& truth, const Coef& coef, int num_ch, int data_w) {
  double r[kMaxCh];
  for (int c = 0; c < num_ch; ++c)
    r[c] = (truth.offset[c] - coef.offset[c]) * (1.0 + truth.gain[c]) * (1.0 + coef.gain[c]);
  double worst = 0.0;
  for (int k = 1; k < num_ch; ++k) {
    std::complex<double> sum = 0.0;
    for (int c = 0; c < num_ch; ++c) sum += r[c] * std::polar(1.0, -2.0 * kPi * k * c / num_ch);
    const double amp = std::abs(sum) / num_ch * (2 * k == num_ch ? 1.0 : 2.0);
    worst = std::max(worst, amp);
  }
  return 20.0 * std::log10(std::max(worst / std::ldexp(1.0, data_w - 1), 1e-12));
}

Loop::Loop(const Config& cfg) : cfg_(cfg), lanes_(cfg.probe_lanes) {
  half_ = (cfg.diff_taps - 1) / 2;
  for (int k = 1; k <= half_; ++k)
    h_[k] = std::ldexp(tic_diff_coef(cfg.diff_taps, k), -TIC_DIFF_H_FRAC);
  scale_ = std::ldexp(1.0, 13 - cfg.data_w);
  w_act_[0] = 1.0;
}

void Loop::run_window(const std::vector<int16_t>& codes, uint64_t start) {
  const int nc = cfg_.num_ch;
  const int64_t len = static_cast<int64_t>(nc) << cfg_.win_log2;
  const int64_t sm = kLagMax + 1;
  const int64_t zm = sm + 16;
  const int64_t size = static_cast<int64_t>(codes.size());
  const int64_t base = static_cast<int64_t>(start);

  // w made active at this window start
  while (!w_queue_.empty() && w_queue_.front()[kTaps] <= static_cast<double>(windows_)) {
    std::copy(w_queue_.front().begin(), w_queue_.front().begin() + kTaps, w_act_);
    fitted_ = true;
    w_queue_.erase(w_queue_.begin());
  }

  // correction
  const Coef& k = coef_[0];
  z_.assign(len + 2 * zm, 0.0);
  for (int64_t i = 0; i < len + 2 * zm; ++i) {
    const int64_t n = base - zm + i;
    if (n < 0 || n >= size) continue;
    const int c = channel_of(n, nc);
    z_[i] = (codes[n] - k.offset[c]) * (1.0 + k.gain[c]);
  }
  s_.assign(len + 2 * sm, 0.0);
  ds_.assign(len + 2 * sm, 0.0);
  for (int64_t i = 0; i < len + 2 * sm; ++i) {
    const int64_t j = i + zm - sm;
    double d = 0.0;
    for (int t = 1; t <= half_; ++t) d += h_[t] * (z_[j + t] - z_[j - t]);
    const int c = channel_of(base - sm + i, nc);
    const double y = z_[j] - k.skew[c] * d;
    s_[i] = std::clamp(std::nearbyint(y * scale_), -4096.0, 4095.0);
    ds_[i] = std::clamp(std::nearbyint(d * scale_), -16384.0, 16383.0);
    extremes_.d = std::max(extremes_.d, std::fabs(d * scale_));
  }

  // sums
  double s1[kMaxCh] = {};
  double s2[kMaxCh] = {};
  double xs[kMaxCh] = {};
  double gy[kMaxCh] = {};
  double gd[kMaxCh] = {};
  double pcnt[kMaxCh] = {};
  double r[kLagMax + 1] = {};
  double rsd[2 * kLagMax + 1] = {};
  double rdd[kLagMax + 1] = {};
  const bool gn = cfg_.norm == kNormGn;
  const int lags_r = gn ? kOrder + 2 * half_ + 1 : kTaps;
  const int lags_d =
      (gn && cfg_.lag_source == kLagExact) || cfg_.norm == kNormGlobalD ? kTaps : 0;
  const int groups = kLanes / lanes_;
  for (int64_t off = 0; off < len; ++off) {
    const int64_t i = off + sm;
    const int c = channel_of(base + off, nc);
    s1[c] += s_[i];
    s2[c] += s_[i] * s_[i];
    xs[c] += s_[i] * s_[i + 1];
    const int64_t slot = off / kLanes;
    const int lane = static_cast<int>(off % kLanes);
    if (lane / lanes_ != static_cast<int>(slot % groups)) continue;
    double v = w_act_[0] * s_[i];
    for (int m = 1; m < kTaps; ++m) v += w_act_[m] * (s_[i - m] + s_[i + m]);
    gy[c] += s_[i] * v;
    gd[c] += ds_[i] * v;
    pcnt[c] += 1.0;
    for (int m = 0; m < lags_r; ++m) r[m] += s_[i] * s_[i - m];
    for (int m = 0; m < lags_d; ++m) {
      rsd[kLagMax + m] += s_[i] * ds_[i - m];
      rsd[kLagMax - m] += s_[i] * ds_[i + m];
      rdd[m] += ds_[i] * ds_[i - m];
    }
    const double vi = std::fabs(v) * kTapMax;
    extremes_.v = std::max(extremes_.v, std::fabs(v));
    extremes_.v_int = std::max(extremes_.v_int, vi);
    extremes_.gy = std::max(extremes_.gy, std::fabs(s_[i]) * vi);
    extremes_.gd = std::max(extremes_.gd, std::fabs(ds_[i]) * vi);
    extremes_.r = std::max(extremes_.r, s_[i] * s_[i]);
  }

  update(s1, s2, xs, gy, gd, pcnt, r, rsd, rdd, w_act_,
         fitted_ || cfg_.reset_update || !cfg_.fit);

  // fit, from R averaged over windows when asked
  if (cfg_.fit) {
    const double* src = r;
    if (cfg_.r_avg > 0) {
      for (int m = 0; m < kTaps; ++m)
        r_avg_[m] = r_avg_valid_ ? r_avg_[m] + std::ldexp(r[m] - r_avg_[m], -cfg_.r_avg) : r[m];
      r_avg_valid_ = true;
      src = r_avg_;
    }
    std::vector<double> w(kTaps + 1, 0.0);
    if (fit(src, w.data())) {
      w[kTaps] = static_cast<double>(windows_ + cfg_.w_lag);
      w_queue_.push_back(w);
    } else {
      ++fit_failures_;
    }
  }
  ++windows_;
}

bool Loop::fit(const double* r, double* w) const {
  if (r[0] <= 0.0) return false;
  double a[kTaps] = {1.0};
  double err = r[0] * (1.0 + std::ldexp(1.0, -cfg_.load));
  for (int i = 1; i <= kOrder; ++i) {
    double acc = r[i];
    for (int j = 1; j < i; ++j) acc += a[j] * r[i - j];
    const double refl = -acc / err;
    if (std::fabs(refl) >= 1.0) return false;
    double next[kTaps];
    std::copy(a, a + kTaps, next);
    for (int j = 1; j < i; ++j) next[j] = a[j] + refl * a[i - j];
    next[i] = refl;
    std::copy(next, next + kTaps, a);
    err *= 1.0 - refl * refl;
  }
  for (int m = 0; m < kTaps; ++m) {
    double sum = 0.0;
    for (int i = 0; i + m < kTaps; ++i) sum += a[i] * a[i + m];
    w[m] = sum;
  }
  for (int m = kTaps - 1; m >= 0; --m) w[m] /= w[0];
  return w[0] > 0.0;
}

double Loop::mode_sens(const double* lag, const double* w, int k) const {
  double sum = w[0] * lag[0];
  for (int m = 1; m < kTaps; ++m)
    sum += 2.0 * w[m] * lag[m] * std::cos(2.0 * kPi * k * m / cfg_.num_ch);
  return sum;
}

void Loop::solve_modes(const double* r, const double* rsd, const double* rdd, const double* w,
                       double* e, double* a) {
  using cplx = std::complex<double>;
  const int nc = cfg_.num_ch;
  const int span = kOrder + half_;
  auto rr = [&](int m) { return r[std::abs(m)]; };

  // lags of s with d and of d, lag m of rs is the sum of s[n] d[n-m]
  double rs[2 * kLagMax + 1] = {};
  double rd[kLagMax + 1] = {};
  for (int m = -span; m <= span; ++m) {
    if (cfg_.lag_source == kLagExact) {
      if (std::abs(m) <= kOrder) rs[kLagMax + m] = rsd[kLagMax + m];
    } else if (cfg_.lag_source == kLagTaps) {
      for (int t = 1; t <= half_; ++t) rs[kLagMax + m] += h_[t] * (rr(m - t) - rr(m + t));
    } else {
      rs[kLagMax + m] = 0.5 * (rr(m - 1) - rr(m + 1));
    }
  }
  for (int m = 0; m <= kOrder; ++m) {
    if (cfg_.lag_source == kLagExact) {
      rd[m] = rdd[m];
    } else if (cfg_.lag_source == kLagTaps) {
      for (int t = 1; t <= half_; ++t)
        for (int u = 1; u <= half_; ++u)
          rd[m] += h_[t] * h_[u] * (rr(m + t - u) - rr(m + t + u) - rr(m - t - u) + rr(m - t + u));
    } else {
      rd[m] = 2.0 * rr(m) - rr(m - 1) - rr(m + 1);
    }
  }
  auto wt = [&](int m) { return w[std::abs(m)]; };

  // whitened lags of R for the gain error carried into d
  double wr[12] = {};
  for (int t = 1; t <= half_; ++t)
    for (int m = -kOrder; m <= kOrder; ++m) wr[t] += wt(m) * rr(t + m);
  double s0 = 0.0;
  cplx c0 = 0.0;
  for (int m = -kOrder; m <= kOrder; ++m) {
    s0 += wt(m) * rr(m);
    c0 += wt(m) * rs[kLagMax + m];
  }

  // per mode response and solve
  cplx fy[kMaxCh];
  cplx fd[kMaxCh];
  cplx gk[kMaxCh] = {};
  cplx tk[kMaxCh] = {};
  for (int k = 1; k < nc; ++k) {
    fy[k] = 0.0;
    fd[k] = 0.0;
    for (int c = 0; c < nc; ++c) {
      const cplx rot = std::polar(1.0, -2.0 * kPi * k * c / nc);
      fy[k] += e[c] * rot;
      fd[k] += a[c] * rot;
    }
    const double th = 2.0 * kPi * k / nc;
    cplx h11 = s0;
    cplx h12 = c0;
    cplx h21 = 0.0;
    cplx h22 = 0.0;
    for (int m = -kOrder; m <= kOrder; ++m) {
      const cplx rot = std::polar(1.0, -th * m);
      h11 += wt(m) * rr(m) * rot;
      h12 += wt(m) * rs[kLagMax + m] * rot;
      h21 += wt(m) * rs[kLagMax - m] * rot;
      h22 += wt(m) * rd[std::abs(m)] * rot;
    }
    if (cfg_.d_term)
      for (int t = 1; t <= half_; ++t) h21 += cplx(0.0, 2.0 * h_[t] * wr[t] * std::sin(th * t));

    // scale to a unit diagonal, then a pseudo-inverse with a floor on the smaller singular value
    const double sg = std::sqrt(std::max(std::abs(h11), 1e-300));
    const double sd = std::sqrt(std::max(std::abs(h22), 1e-300));
    const cplx n11 = h11 / (sg * sg);
    const cplx n12 = h12 / (sg * sd);
    const cplx n21 = h21 / (sd * sg);
    const cplx n22 = h22 / (sd * sd);
    const cplx y0 = fy[k] / sg;
    const cplx y1 = fd[k] / sd;
    // eigen of n^H n
    const double p = std::norm(n11) + std::norm(n21);
    const double q = std::norm(n12) + std::norm(n22);
    const cplx o = std::conj(n11) * n12 + std::conj(n21) * n22;
    const double mid = 0.5 * (p + q);
    const double rad = std::sqrt(0.25 * (p - q) * (p - q) + std::norm(o));
    const double lam[2] = {mid + rad, std::max(mid - rad, 0.0)};
    const cplx b0 = std::conj(n11) * y0 + std::conj(n21) * y1;
    const cplx b1 = std::conj(n12) * y0 + std::conj(n22) * y1;
    const double floor = std::ldexp(1.0, -cfg_.floor_log2);
    cplx x0 = 0.0;
    cplx x1 = 0.0;
    for (int i = 0; i < 2; ++i) {
      if (lam[i] <= 0.0 || std::sqrt(lam[i]) < floor) {
        ++held_;
        continue;
      }
      // eigenvector of [[p, o], [o*, q]] for lam
      cplx v0 = o;
      cplx v1 = lam[i] - p;
      if (std::norm(v0) + std::norm(v1) < 1e-30 * (p + q) * (p + q)) {
        v0 = lam[i] - q;
        v1 = std::conj(o);
      }
      if (std::norm(v0) + std::norm(v1) < 1e-30 * (p + q) * (p + q)) {
        v0 = i == 0 ? 1.0 : 0.0;
        v1 = i == 0 ? 0.0 : 1.0;
      }
      const double len = std::sqrt(std::norm(v0) + std::norm(v1));
      v0 /= len;
      v1 /= len;
      const cplx proj = (std::conj(v0) * b0 + std::conj(v1) * b1) / lam[i];
      x0 += v0 * proj;
      x1 += v1 * proj;
    }
    gk[k] = x0 / sg;
    tk[k] = x1 / sd;
  }

  // back to channels
  for (int c = 0; c < nc; ++c) {
    cplx sg = 0.0;
    cplx st = 0.0;
    for (int k = 1; k < nc; ++k) {
      const cplx rot = std::polar(1.0, 2.0 * kPi * k * c / nc);
      sg += gk[k] * rot;
      st += tk[k] * rot;
    }
    e[c] = sg.real() / nc;
    a[c] = st.real() / nc;
  }
}

void Loop::update(const double* s1, const double* s2, const double* x, const double* gy,
                  const double* gd, const double* pcnt, const double* r, const double* rsd,
                  const double* rdd, const double* w, bool track) {
  const int nc = cfg_.num_ch;
  const double per_ch = std::ldexp(1.0, cfg_.win_log2);
  Coef next = coef_[1];
  const bool cold = updates_ < static_cast<uint64_t>(cfg_.cold_windows);
  const int kg = cold ? cfg_.kg_cold : cfg_.kg;
  const int ks = cold ? cfg_.ks_cold : cfg_.ks;
  if (track) ++updates_;

  // offset
  for (int c = 0; c < nc; ++c) {
    const double mean = s1[c] / per_ch / scale_;
    next.offset[c] = std::clamp(next.offset[c] + std::ldexp(mean, -cfg_.ko), -kOffClamp, kOffClamp);
  }

  double e[kMaxCh];
  double a[kMaxCh];
  if (cfg_.norm == kNormOld) {
    // powers and adjacent covariances about the channel means
    double mean[kMaxCh];
    double p[kMaxCh];
    double q[kMaxCh];
    double pbar = 0.0;
    double qbar = 0.0;
    for (int c = 0; c < nc; ++c) mean[c] = s1[c] / per_ch;
    for (int c = 0; c < nc; ++c) {
      p[c] = s2[c] / per_ch - mean[c] * mean[c];
      q[c] = x[c] / per_ch - mean[c] * mean[(c + 1) % nc];
      pbar += p[c] / nc;
      qbar += q[c] / nc;
    }
    for (int c = 0; c < nc; ++c) {
      e[c] = pbar > 0.0 ? (p[c] - pbar) / (2.0 * pbar) : 0.0;
      a[c] = 0.0;
    }
    if (pbar > 0.0 && pbar > qbar) {
      double t = 0.0;
      double sum = 0.0;
      for (int c = 1; c < nc; ++c) {
        const int j = c - 1;
        t -= (2.0 * pbar * q[j] - qbar * (p[j] + p[j + 1])) / (2.0 * pbar * (pbar - qbar));
        a[c] = t;
        sum += t;
      }
      for (int c = 0; c < nc; ++c) a[c] -= sum / nc;
    }
  } else {
  // centred gradients per probe sample
  double total = 0.0;
  for (int c = 0; c < nc; ++c) total += pcnt[c];
  if (total <= 0.0 || !track) {
    coef_[0] = coef_[1];
    coef_[1] = next;
    return;
  }
  double me = 0.0;
  double ma = 0.0;
  for (int c = 0; c < nc; ++c) {
    e[c] = pcnt[c] > 0.0 ? gy[c] / pcnt[c] : 0.0;
    a[c] = pcnt[c] > 0.0 ? gd[c] / pcnt[c] : 0.0;
    me += e[c];
    ma += a[c];
  }
  for (int c = 0; c < nc; ++c) {
    e[c] -= me / nc;
    a[c] -= ma / nc;
  }

  if (cfg_.norm == kNormGn) {
    double lr[kLagMax + 1];
    double lsd[2 * kLagMax + 1];
    double ldd[kLagMax + 1];
    for (int m = 0; m <= kLagMax; ++m) {
      lr[m] = r[m] / total;
      ldd[m] = rdd[m] / total;
    }
    for (int m = 0; m <= 2 * kLagMax; ++m) lsd[m] = rsd[m] / total;
    solve_modes(lr, lsd, ldd, w, e, a);
  } else {
  // lag sums per probe sample
  double lr[kTaps];
  double ld[kTaps];
  for (int m = 0; m < kTaps; ++m) {
    lr[m] = r[m] / total;
    ld[m] = rdd[m] / total;
  }
  if (cfg_.norm == kNormGlobal) {
    // d approximated by the first difference, the missing lag 17 extrapolated
    for (int m = 0; m < kTaps; ++m) {
      const double below = m == 0 ? lr[1] : lr[m - 1];
      const double above = m == kTaps - 1 ? 2.0 * lr[m] - lr[m - 1] : lr[m + 1];
      ld[m] = 2.0 * lr[m] - below - above;
    }
  }

  double sens_g[kMaxCh];
  double sens_d[kMaxCh];
  double bar_g = 0.0;
  double bar_d = 0.0;
  for (int q = 1; q < nc; ++q) {
    sens_g[q] = mode_sens(lr, w, q);
    sens_d[q] = mode_sens(ld, w, q);
    bar_g += sens_g[q] / (nc - 1);
    bar_d += sens_d[q] / (nc - 1);
  }
  if (bar_g <= 0.0 || bar_d <= 0.0) {
    coef_[0] = coef_[1];
    coef_[1] = next;
    return;
  }

  if (cfg_.norm == kNormMode) {
    // per mode over the channels, each mode divided by its own sensitivity
    double eg[kMaxCh] = {};
    double ea[kMaxCh] = {};
    for (int q = 1; q < nc; ++q) {
      std::complex<double> fg = 0.0;
      std::complex<double> fa = 0.0;
      for (int c = 0; c < nc; ++c) {
        const std::complex<double> rot = std::polar(1.0, -2.0 * kPi * q * c / nc);
        fg += e[c] * rot;
        fa += a[c] * rot;
      }
      fg /= std::max(sens_g[q], std::ldexp(bar_g, -cfg_.floor_log2));
      fa /= std::max(sens_d[q], std::ldexp(bar_d, -cfg_.floor_log2));
      for (int c = 0; c < nc; ++c) {
        const std::complex<double> rot = std::polar(1.0, 2.0 * kPi * q * c / nc);
        eg[c] += (fg * rot).real() / nc;
        ea[c] += (fa * rot).real() / nc;
      }
    }
    for (int c = 0; c < nc; ++c) {
      e[c] = eg[c];
      a[c] = ea[c];
    }
  } else {
    for (int c = 0; c < nc; ++c) {
      e[c] /= bar_g;
      a[c] /= bar_d;
    }
  }
  }
  }

  std::copy(e, e + nc, gain_est_);
  std::copy(a, a + nc, skew_est_);

  // step, clamp, mean removal
  double mg = 0.0;
  double mt = 0.0;
  for (int c = 0; c < nc; ++c) {
    next.gain[c] = std::clamp(next.gain[c] - std::ldexp(e[c], -kg), -kGainClamp, kGainClamp);
    next.skew[c] = std::clamp(next.skew[c] + std::ldexp(a[c], -ks), -kSkewClamp, kSkewClamp);
    mg += next.gain[c];
    mt += next.skew[c];
  }
  for (int c = 0; c < nc; ++c) {
    next.gain[c] -= mg / nc;
    next.skew[c] -= mt / nc;
  }
  coef_[0] = coef_[1];
  coef_[1] = next;
}

}  // namespace whiten

}  // namespace tic
