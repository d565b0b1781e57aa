#include "eq_model.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>

#include "tic_diff_coef.h"
#include "tic_eq_basis_coef.h"

namespace tic {

namespace eq {

namespace {

constexpr double kPi = 3.14159265358979323846;

int wrap(int64_t n, int m) {
  const int64_t r = n % m;
  return static_cast<int>(r < 0 ? r + m : r);
}

struct FftTables {
  cplx twiddle[kBlock / 2];
  int order[kBlock];
  FftTables() {
    for (int i = 0; i < kBlock / 2; ++i) twiddle[i] = std::polar(1.0, -2.0 * kPi * i / kBlock);
    for (int i = 0; i < kBlock; ++i) {
      int r = 0;
      for (int b = 0; b < 9; ++b)
        if (i & (1 << b)) r |= 1 << (8 - b);
      order[i] = r;
    }
  }
};

void fft(cplx* x) {
  static const FftTables t;
  for (int i = 0; i < kBlock; ++i)
    if (t.order[i] > i) std::swap(x[i], x[t.order[i]]);
  for (int len = 2; len <= kBlock; len <<= 1) {
    const int stride = kBlock / len;
    for (int start = 0; start < kBlock; start += len) {
      for (int j = 0; j < len / 2; ++j) {
        const cplx w = t.twiddle[j * stride] * x[start + j + len / 2];
        x[start + j + len / 2] = x[start + j] - w;
        x[start + j] += w;
      }
    }
  }
}

double nu_of(int f) { return f < kHalf ? f : f - kBlock; }

// Hermitian LDL^T in place with d on the diagonal, then the solve of S a = u
void ldl_solve(int n, cplx s[kMaxOrders][kMaxOrders], cplx* u, double* pivot_ratio) {
  double d[kMaxOrders];
  cplx l[kMaxOrders][kMaxOrders] = {};
  *pivot_ratio = 1.0;
  for (int j = 0; j < n; ++j) {
    double dj = s[j][j].real();
    for (int k = 0; k < j; ++k) dj -= std::norm(l[j][k]) * d[k];
    d[j] = dj;
    *pivot_ratio = std::min(*pivot_ratio, dj / s[j][j].real());
    l[j][j] = 1.0;
    for (int i = j + 1; i < n; ++i) {
      cplx v = s[i][j];
      for (int k = 0; k < j; ++k) v -= l[i][k] * std::conj(l[j][k]) * d[k];
      l[i][j] = v / dj;
    }
  }
  cplx y[kMaxOrders];
  for (int i = 0; i < n; ++i) {
    y[i] = u[i];
    for (int k = 0; k < i; ++k) y[i] -= l[i][k] * y[k];
  }
  for (int i = 0; i < n; ++i) y[i] /= d[i];
  for (int i = n - 1; i >= 0; --i) {
    u[i] = y[i];
    for (int k = i + 1; k < n; ++k) u[i] -= std::conj(l[k][i]) * u[k];
  }
}

// a x = b by Gaussian elimination with partial pivoting, for nb right-hand sides in b[i][0 .. nb)
constexpr int kMaxSys = kMaxOrders + 1;
void gauss_solve(int n, cplx a[kMaxSys][kMaxSys], int nb, cplx b[kMaxSys][kMaxSys]) {
  for (int i = 0; i < n; ++i) {
    int piv = i;
    for (int j = i + 1; j < n; ++j)
      if (std::abs(a[j][i]) > std::abs(a[piv][i])) piv = j;
    for (int c = 0; c < n; ++c) std::swap(a[i][c], a[piv][c]);
    for (int c = 0; c < nb; ++c) std::swap(b[i][c], b[piv][c]);
    for (int j = i + 1; j < n; ++j) {
      const cplx f = a[j][i] / a[i][i];
      for (int c = i; c < n; ++c) a[j][c] -= f * a[i][c];
      for (int c = 0; c < nb; ++c) b[j][c] -= f * b[i][c];
    }
  }
  for (int c = 0; c < nb; ++c)
    for (int i = n - 1; i >= 0; --i) {
      cplx v = b[i][c];
      for (int j = i + 1; j < n; ++j) v -= a[i][j] * b[j][c];
      b[i][c] = v / a[i][i];
    }
}

// eigenvalues of a Hermitian matrix by cyclic Jacobi on its real 2n x 2n form
void hermitian_eigen(int n, const cplx s[kMaxOrders][kMaxOrders], double* lo, double* hi) {
  const int m = 2 * n;
  double a[2 * kMaxOrders][2 * kMaxOrders];
  for (int i = 0; i < n; ++i)
    for (int j = 0; j < n; ++j) {
      a[i][j] = a[i + n][j + n] = s[i][j].real();
      a[i][j + n] = -s[i][j].imag();
      a[i + n][j] = s[i][j].imag();
    }
  for (int sweep = 0; sweep < 60; ++sweep) {
    double off = 0.0;
    for (int i = 0; i < m; ++i)
      for (int j = i + 1; j < m; ++j) off += a[i][j] * a[i][j];
    if (off < 1e-30) break;
    for (int p = 0; p < m; ++p)
      for (int q = p + 1; q < m; ++q) {
        if (std::fabs(a[p][q]) < 1e-300) continue;
        const double theta = (a[q][q] - a[p][p]) / (2.0 * a[p][q]);
        const double t = (theta >= 0 ? 1.0 : -1.0) / (std::fabs(theta) + std::sqrt(theta * theta + 1.0));
        const double c = 1.0 / std::sqrt(t * t + 1.0);
        const double sn = t * c;
        for (int k = 0; k < m; ++k) {
          const double kp = a[k][p];
          const double kq = a[k][q];
          a[k][p] = c * kp - sn * kq;
          a[k][q] = sn * kp + c * kq;
        }
        for (int k = 0; k < m; ++k) {
          const double pk = a[p][k];
          const double qk = a[q][k];
          a[p][k] = c * pk - sn * qk;
          a[q][k] = sn * pk + c * qk;
        }
      }
  }
  *lo = 1e300;
  *hi = 0.0;
  for (int i = 0; i < m; ++i) {
    *lo = std::min(*lo, a[i][i]);
    *hi = std::max(*hi, a[i][i]);
  }
}

}  // namespace

// least-squares fit of a target response by the even and odd parts of a 2 half + 1 tap FIR
std::vector<double> design(int half, double pole) {
  std::vector<double> grid;
  for (int i = 0; i < 400; ++i) grid.push_back(0.002 + (0.42 - 0.002) * i / 399.0);
  auto target = [pole](double f) {
    if (pole <= 0.0) return cplx(0.0, 2.0 * kPi * f);
    const cplx u(0.0, f / pole);
    return u / (1.0 + u);
  };
  auto solve = [&](bool odd) {
    const int n = odd ? half : half + 1;
    std::vector<std::vector<double>> a(n, std::vector<double>(n + 1, 0.0));
    for (double f : grid) {
      std::vector<double> row(n);
      for (int j = 0; j < n; ++j) {
        const int k = odd ? j + 1 : j;
        row[j] = odd ? 2.0 * std::sin(2.0 * kPi * f * k) : (k == 0 ? 1.0 : 2.0 * std::cos(2.0 * kPi * f * k));
      }
      const double want = odd ? target(f).imag() : target(f).real();
      for (int i = 0; i < n; ++i) {
        for (int j = 0; j < n; ++j) a[i][j] += row[i] * row[j];
        a[i][n] += row[i] * want;
      }
    }
    for (int i = 0; i < n; ++i) a[i][i] *= 1.0 + 1e-12;
    for (int i = 0; i < n; ++i)
      for (int j = i + 1; j < n; ++j) {
        const double f = a[j][i] / a[i][i];
        for (int c = i; c <= n; ++c) a[j][c] -= f * a[i][c];
      }
    std::vector<double> x(n);
    for (int i = n - 1; i >= 0; --i) {
      double v = a[i][n];
      for (int j = i + 1; j < n; ++j) v -= a[i][j] * x[j];
      x[i] = v / a[i][i];
    }
    return x;
  };
  const std::vector<double> even = solve(false);
  const std::vector<double> odd = solve(true);
  std::vector<double> h(2 * half + 1);
  for (int k = -half; k <= half; ++k) {
    const int mag = k < 0 ? -k : k;
    const double o = mag == 0 ? 0.0 : odd[mag - 1];
    h[k + half] = even[mag] + (k < 0 ? -o : o);
  }
  return h;
}

Basis::Basis(int num_ch_, int shapes_, int taps_, bool ideal_)
    : num_ch(num_ch_), shapes(shapes_), taps(taps_), orders(shapes_ + 2), half((taps_ - 1) / 2), ideal(ideal_) {
  if (ideal) half = kIdealHalf;
  h.assign(orders, std::vector<double>(2 * half + 1, 0.0));
  for (int p = 1; p < orders; ++p) {
    if (ideal) {
      h[p] = design(half, p == 1 ? 0.0 : tic_eq_basis_pole(tic_eq_basis_filter(shapes, p)));
      continue;
    }
    for (int k = -half; k <= half; ++k)
      h[p][k + half] = std::ldexp(tic_eq_basis_tap(taps, shapes, p, k), -TIC_EQ_BASIS_H_FRAC);
  }

  phi.assign(orders, std::vector<cplx>(kBlock));
  slope.assign(orders, std::vector<cplx>(kBlock));
  for (int p = 0; p < orders; ++p) {
    double peak = 0.0;
    for (int f = 0; f <= kHalf; ++f) peak = std::max(peak, std::abs(response(p, f / double(kBlock))));
    int e = 0;
    while (peak * std::ldexp(1.0, e) > 1.0) --e;
    while (peak * std::ldexp(1.0, e + 1) <= 1.0) ++e;
    scale[p] = e;
    for (int f = 0; f < kBlock; ++f) at(p, nu_of(f), &phi[p][f], &slope[p][f]);
  }
}

void Basis::at(int p, double nu, cplx* value, cplx* derivative) const {
  const double s = std::ldexp(1.0, scale[p]);
  *value = s * response(p, nu / kBlock);
  cplx d = 0.0;
  if (p > 0)
    for (int k = -half; k <= half; ++k)
      d += h[p][k + half] * cplx(0.0, 2.0 * kPi * k / kBlock) * std::polar(1.0, 2.0 * kPi * nu * k / kBlock);
  *derivative = s * d;
}

cplx Basis::response(int p, double f) const {
  if (p == 0) return 1.0;
  cplx sum = 0.0;
  for (int k = -half; k <= half; ++k) sum += h[p][k + half] * std::polar(1.0, 2.0 * kPi * f * k);
  return sum;
}

void engine_stage(const Engine& e, int num_ch, double f, const cplx* in, cplx* out) {
  if (!e.on) {
    std::copy(in, in + num_ch, out);
    return;
  }
  const int half = (e.diff_taps - 1) / 2;
  cplx z[kMaxCh];
  for (int m = 0; m < num_ch; ++m) z[m] = (1.0 + e.gain[m]) * in[m];
  for (int m = 0; m < num_ch; ++m) {
    cplx d = 0.0;
    for (int t = 1; t <= half; ++t) {
      const double h = std::ldexp(tic_diff_coef(e.diff_taps, t), -TIC_DIFF_H_FRAC);
      d += h * (z[wrap(m + t, num_ch)] * std::polar(1.0, 2.0 * kPi * f * t) -
                z[wrap(m - t, num_ch)] * std::polar(1.0, -2.0 * kPi * f * t));
    }
    out[m] = z[m] - e.skew[m] * d;
  }
}

void eq_stage(const Basis& b, const Coefs& c, double f, const cplx* in, cplx* out) {
  const int nc = b.num_ch;
  for (int m = 0; m < nc; ++m) {
    cplx y = in[m] * (1.0 - c.c[m][0]);
    for (int p = 1; p < b.orders; ++p) {
      cplx v = 0.0;
      for (int k = -b.half; k <= b.half; ++k)
        v += b.h[p][k + b.half] * in[wrap(m + k, nc)] * std::polar(1.0, 2.0 * kPi * f * k);
      y -= c.c[m][p] * v;
    }
    out[m] = y;
  }
}

double image_dbfs(int num_ch, const cplx* resp, double amp) {
  cplx mean = 0.0;
  for (int m = 0; m < num_ch; ++m) mean += resp[m];
  double worst = 0.0;
  for (int k = 1; k < num_ch; ++k) {
    cplx sum = 0.0;
    for (int m = 0; m < num_ch; ++m) sum += resp[m] * std::polar(1.0, -2.0 * kPi * k * m / num_ch);
    worst = std::max(worst, std::abs(sum) / std::abs(mean));
  }
  return 20.0 * std::log10(std::max(amp * worst, 1e-15));
}

Loop::Loop(const Basis& basis, const Settings& s, int in_w, const Engine& engine)
    : b_(basis), s_(s), in_w_(in_w), engine_(engine) {
  modes_ = b_.num_ch / 2;
  width_ = s_.sums == kExact ? b_.orders : s_.sums == kBins ? kBlock : 2 * s_.bands;
  taper_.resize(kBlock);
  for (int n = 0; n < kBlock; ++n) {
    const double x = 2.0 * kPi * n / kBlock;
    taper_[n] = 0.35875 - 0.48829 * std::cos(x) + 0.14128 * std::cos(2 * x) - 0.01168 * std::cos(3 * x);
  }
  masked_.assign(kBlock, false);
  const int spacing = kBlock / b_.num_ch;
  for (int f = 0; f < kBlock; ++f) {
    const int d = f % spacing;
    masked_[f] = std::min(d, spacing - d) <= s_.mask;
  }
  if (s_.tie_pole > 0.0) {
    // least-squares combination of the shapes closest to u / (1 + u) at the tie pole over the band
    const int n = b_.orders - 2;
    double a[kMaxOrders][kMaxOrders + 1] = {};
    for (int i = 0; i < 200; ++i) {
      const double f = 0.02 + 0.38 * i / 199.0;
      const cplx u(0.0, f / s_.tie_pole);
      const cplx want = u / (1.0 + u);
      cplx col[kMaxOrders];
      for (int p = 0; p < n; ++p) col[p] = b_.response(p + 2, f);
      for (int p = 0; p < n; ++p) {
        for (int q = 0; q < n; ++q) a[p][q] += (std::conj(col[p]) * col[q]).real();
        a[p][n] += (std::conj(col[p]) * want).real();
      }
    }
    for (int i = 0; i < n; ++i)
      for (int j = i + 1; j < n; ++j) {
        const double f = a[j][i] / a[i][i];
        for (int c = i; c <= n; ++c) a[j][c] -= f * a[i][c];
      }
    for (int i = n - 1; i >= 0; --i) {
      double v = a[i][n];
      for (int j = i + 1; j < n; ++j) v -= a[i][j] * tie_[j + 2];
      tie_[i + 2] = v / a[i][i];
    }
  }
  pole_ = s_.pole_init;
  r_.assign(kBlock, 0.0);
  r_next_.assign(kBlock, 0.0);
  power_.assign(kBlock, 0.0);
  sums_.assign(static_cast<size_t>(modes_ + 1) * width_, 0.0);
}

void Loop::block_sums(const Capture& cap, Block& blk) {
  const int nc = b_.num_ch;
  const double shift = std::ldexp(1.0, 16 - in_w_);

  // the stream ahead of the equalizer, on the output scale
  double x[kSegment];
  if (engine_.on) {
    const int half = (engine_.diff_taps - 1) / 2;
    const double gain_shift = std::ldexp(1.0, 16 - engine_.data_w);
    double z[kSegment];
    for (int i = 0; i < kSegment; ++i) {
      const int m = wrap(i - kMargin, nc);
      z[i] = cap.code[i] * (1.0 + engine_.gain[m]);
    }
    for (int i = 0; i < kSegment; ++i) {
      if (i < half || i >= kSegment - half) {
        x[i] = 0.0;
        continue;
      }
      double d = 0.0;
      for (int t = 1; t <= half; ++t)
        d += std::ldexp(tic_diff_coef(engine_.diff_taps, t), -TIC_DIFF_H_FRAC) * (z[i + t] - z[i - t]);
      const int m = wrap(i - kMargin, nc);
      x[i] = std::clamp(std::floor((z[i] - engine_.skew[m] * d) * gain_shift + 0.5), -32768.0, 32767.0);
    }
  } else {
    for (int i = 0; i < kSegment; ++i) x[i] = cap.code[i] * shift;
  }

  // correction, 16-bit output, 13-bit estimator sample
  cplx y[kBlock];
  double energy = 0.0;
  for (int n = 0; n < kBlock; ++n) {
    const int i = n + kMargin;
    const int m = wrap(n, nc);
    double v = x[i] * (1.0 - active_.c[m][0]);
    for (int p = 1; p < b_.orders; ++p) {
      double acc = 0.0;
      for (int k = -b_.half; k <= b_.half; ++k) acc += b_.h[p][k + b_.half] * x[i + k];
      v -= active_.c[m][p] * acc;
    }
    const double out = std::clamp(std::floor(v + 0.5), -32768.0, 32767.0);
    const double s = std::clamp(std::floor((out + 4.0) / 8.0), -4096.0, 4095.0);
    energy += s * s;
    y[n] = taper_[n] * s;
  }
  if (energy < s_.pow_min * kBlock) {
    blk.word_ok = false;
    ++stats_.silent;
  }
  fft(y);

  blk.power.resize(kBlock);
  for (int f = 0; f < kBlock; ++f) blk.power[f] = std::norm(y[f]);
  blk.u.assign(static_cast<size_t>(modes_ + 1) * width_, 0.0);
  if (!blk.weighted || !blk.word_ok) return;

  const int spacing = kBlock / nc;
  for (int k = 1; k <= modes_; ++k) {
    cplx* u = &blk.u[static_cast<size_t>(k) * width_];
    for (int f = 0; f < kBlock; ++f) {
      const int g = (f + k * spacing) % kBlock;
      if (masked_[f] || masked_[g]) continue;
      const cplx rc = r_[g] * y[g] * std::conj(y[f]);
      if (s_.sums == kExact) {
        for (int p = 0; p < b_.orders; ++p) u[p] += rc * std::conj(b_.phi[p][f]);
      } else if (s_.sums == kBins) {
        u[f] += rc;
      } else {
        const double nu = nu_of(f);
        const int band = std::min(s_.bands - 1, static_cast<int>((nu + kHalf) * s_.bands / kBlock));
        u[2 * band] += rc;
        u[2 * band + 1] += nu * rc;
      }
    }
  }
}

void Loop::slot(uint64_t i, const Capture& cap) {
  const uint64_t t = i * kSlotWords;
  if (ovr_slots_.size() <= i) ovr_slots_.resize(i + 1, false);
  ovr_slots_[i] = cap.ovr;
  complete_until(t);
  if (commit_pending_ && t >= commit_time_) {
    active_ = pending_;
    commit_pending_ = false;
    ++set_;
    ++commits_;
    // the sums restart under the new set
    std::fill(sums_.begin(), sums_.end(), 0.0);
    used_ = 0;
  }
  if (r_pending_ && t >= r_ready_) {
    r_.swap(r_next_);
    have_r_ = true;
    r_pending_ = false;
  }
  if (t < pause_end_) {
    ++stats_.paused;
    return;
  }
  ++stats_.captured;
  Block blk;
  blk.capture = t;
  blk.complete = t + s_.complete;
  blk.set = set_;
  blk.weighted = have_r_;
  blk.word_ok = !cap.ovr;
  if (cap.ovr) ++stats_.overrange;
  block_sums(cap, blk);
  flight_.push_back(std::move(blk));
}

void Loop::complete_until(uint64_t t) {
  std::vector<Block> keep;
  size_t i = 0;
  for (; i < flight_.size(); ++i) {
    Block& blk = flight_[i];
    if (blk.complete > t) break;
    if (commit_pending_ && blk.complete >= commit_time_) {
      // the commit comes first
      active_ = pending_;
      commit_pending_ = false;
      ++set_;
      ++commits_;
      std::fill(sums_.begin(), sums_.end(), 0.0);
      used_ = 0;
    }
    const uint64_t at = blk.capture / kSlotWords;
    bool near = false;
    for (int d = 1; d <= s_.ovr_guard; ++d) {
      near = near || (at >= uint64_t(d) && ovr_slots_[at - d]);
      near = near || (at + d < ovr_slots_.size() && ovr_slots_[at + d]);
    }
    if (ovr_slots_[at] || near) epoch_ovr_ = true;
    if (!blk.word_ok || near) {
      ++stats_.dropped;
      continue;
    }
    // power takes every block with good words, whatever happens later
    for (int f = 0; f < kBlock; ++f) power_[f] += blk.power[f];
    ++power_blocks_;
    const bool usable = blk.set == set_ && (epoch_ == 0 || blk.weighted) && !commit_pending_;
    if (!usable) {
      ++stats_.dropped;
      continue;
    }
    ++stats_.used;
    if (epoch_ > 0) {
      for (size_t j = 0; j < sums_.size(); ++j) sums_[j] += blk.u[j];
      ++used_;
    }
    const bool cold = updates_ < static_cast<uint64_t>(s_.n_cold);
    const uint64_t target = epoch_ == 0 ? power_blocks_ : used_;
    const int need = epoch_ == 0 ? s_.first_log2 : cold ? s_.est_cold_log2 : s_.est_log2;
    if (target >= (uint64_t{1} << need)) {
      epoch_end(blk.complete);
      // the rest in flight are dropped
      stats_.dropped += flight_.size() - i - 1;
      flight_.clear();
      return;
    }
  }
  flight_.erase(flight_.begin(), flight_.begin() + static_cast<long>(i));
}

bool Loop::lines() {
  // the N_LINE strongest local maxima of P and their main lobes against the unmasked power
  double total = 0.0;
  for (int f = 1; f < kHalf; ++f)
    if (!masked_[f]) total += power_[f];
  if (total <= 0.0) return false;
  std::vector<std::pair<double, int>> peaks;
  for (int f = 1; f < kHalf; ++f) {
    if (masked_[f]) continue;
    const double left = power_[f - 1];
    const double right = power_[f + 1];
    if (power_[f] >= left && power_[f] > right) peaks.push_back({power_[f], f});
  }
  std::sort(peaks.begin(), peaks.end(), [](const auto& a, const auto& c) { return a.first > c.first; });
  std::vector<bool> taken(kHalf + 1, false);
  double held = 0.0;
  for (int j = 0; j < std::min<int>(s_.n_line, static_cast<int>(peaks.size())); ++j) {
    for (int f = peaks[j].second - s_.lobe; f <= peaks[j].second + s_.lobe; ++f) {
      if (f < 1 || f >= kHalf || masked_[f] || taken[f]) continue;
      taken[f] = true;
      held += power_[f];
    }
  }
  stats_.line_max = std::max(stats_.line_max, held / total);
  stats_.line_min = std::min(stats_.line_min, held / total);
  return held > s_.line_th * total;
}

void Loop::form_weights() {
  double mean = 0.0;
  int bins = 0;
  for (int f = 0; f < kBlock; ++f) {
    if (masked_[f]) continue;
    mean += power_[f];
    ++bins;
  }
  const double floor = std::ldexp(mean / std::max(bins, 1), -s_.floor_log2);
  for (int f = 0; f < kBlock; ++f) r_next_[f] = masked_[f] ? 0.0 : 1.0 / (power_[f] + floor);
}

void Loop::epoch_end(uint64_t t) {
  ++stats_.epochs;
  if (epoch_ > 0) {
    if (lines()) {
      ++stats_.line_holds;
    } else if (s_.ovr_hold && epoch_ovr_) {
      ++stats_.ovr_holds;
    } else {
      Coefs next = state_;
      solve(next, updates_ < static_cast<uint64_t>(s_.n_cold));
      state_ = next;
      for (int m = 0; m < b_.num_ch; ++m)
        for (int p = 0; p < b_.orders; ++p)
          pending_.c[m][p] = std::round(state_.c[m][p] / kCoefLsb) * kCoefLsb;
      commit_pending_ = true;
      commit_time_ = t + s_.swap;
      ++updates_;
      ++stats_.updates;
    }
  }
  form_weights();
  last_power_ = power_;
  r_pending_ = true;
  r_ready_ = t + s_.pause;
  pause_end_ = t + s_.pause;
  std::fill(power_.begin(), power_.end(), 0.0);
  power_blocks_ = 0;
  std::fill(sums_.begin(), sums_.end(), 0.0);
  used_ = 0;
  epoch_ovr_ = false;
  ++epoch_;
  stats_.pole = pole_;
}

void Loop::solve(Coefs& next, bool cold) {
  const int nc = b_.num_ch;
  const int n = b_.orders;
  const int spacing = kBlock / nc;
  cplx a[kMaxCh / 2 + 1][kMaxOrders] = {};
  const double ratio = s_.count_ratio && power_blocks_ > 0 ? double(used_) / double(power_blocks_) : 1.0;
  // the active set as modes on the scale of phi and its response per mode and bin
  std::vector<std::vector<cplx>> now_all(nc, std::vector<cplx>(kMaxOrders, 0.0));
  std::vector<std::vector<cplx>> held(nc, std::vector<cplx>(kBlock, 0.0));
  const bool open_fit = s_.fit == kFitPole || s_.fit == kFitShapes;
  if (s_.fit != kFitBasis) {
    for (int k = 0; k < nc; ++k)
      for (int p = 0; p < n; ++p) {
        for (int m = 0; m < nc; ++m)
          now_all[k][p] += active_.c[m][p] * std::ldexp(1.0, -b_.scale[p]) * std::polar(1.0, -2.0 * kPi * k * m / nc);
        now_all[k][p] /= double(nc);
      }
    for (int k = 0; k < nc; ++k)
      for (int f = 0; f < kBlock; ++f)
        for (int p = 0; p < n; ++p) held[k][f] += now_all[k][p] * b_.phi[p][f];
  }
  std::vector<std::vector<cplx>> theta_all(modes_ + 1, std::vector<cplx>(kMaxSys, 0.0));
  const int nt_all = targets();
  // the fitted model of mode j at a bin, modes above M/2 from their conjugates
  auto model = [&](int j, int bin) {
    const double nu = nu_of(bin);
    cplx v = 0.0;
    cplx d;
    cplx t;
    const bool low = j <= modes_;
    for (int i = 0; i < nt_all; ++i) {
      target(i, low ? nu : -nu, &t, &d);
      v += theta_all[low ? j : nc - j][i] * t;
    }
    return low ? v : std::conj(v);
  };
  // the second pass takes the other modes' images from the first pass's model rather than the set
  std::vector<std::vector<cplx>> images = held;
  double pole_num = 0.0;
  double pole_den = 0.0;
  const int passes = open_fit && s_.cross ? s_.passes : 1;
  for (int pass = 0; pass < passes; ++pass) {
  if (pass > 0)
    for (int j = 1; j < nc; ++j)
      for (int f = 0; f < kBlock; ++f) images[j][f] = model(j, f);
  pole_num = 0.0;
  pole_den = 0.0;
  for (int k = 1; k <= modes_; ++k) {
    cplx s[kMaxOrders][kMaxOrders] = {};
    for (int f = 0; f < kBlock; ++f) {
      const int g = (f + k * spacing) % kBlock;
      if (masked_[f] || masked_[g]) continue;
      const double w = r_[g] * power_[f] * ratio;
      for (int p = 0; p < n; ++p)
        for (int q = p; q < n; ++q) s[p][q] += w * std::conj(b_.phi[p][f]) * b_.phi[q][f];
    }
    for (int p = 0; p < n; ++p)
      for (int q = 0; q < p; ++q) s[p][q] = std::conj(s[q][p]);

    cplx u[kMaxOrders];
    const cplx* sum = &sums_[static_cast<size_t>(k) * width_];
    if (s_.sums == kExact) {
      for (int p = 0; p < n; ++p) u[p] = sum[p];
    } else if (s_.sums == kBins) {
      for (int p = 0; p < n; ++p) {
        u[p] = 0.0;
        for (int f = 0; f < kBlock; ++f) u[p] += std::conj(b_.phi[p][f]) * sum[f];
      }
    } else {
      for (int p = 0; p < n; ++p) {
        u[p] = 0.0;
        for (int band = 0; band < s_.bands; ++band) {
          const double centre = -kHalf + (band + 0.5) * kBlock / s_.bands;
          cplx phi;
          cplx slope;
          b_.at(p, centre, &phi, &slope);
          u[p] += std::conj(phi) * sum[2 * band];
          if (s_.sums == kBands) u[p] += std::conj(slope) * (sum[2 * band + 1] - centre * sum[2 * band]);
        }
      }
    }
    if (s_.fit == kFitWls && s_.sums == kBins) {
      // both lines of every pair: C = A(f) P(f) + A(-g) P(g), weighted by r(f) r(g)
      for (int p = 0; p < n; ++p) {
        u[p] = 0.0;
        for (int q = 0; q < n; ++q) s[p][q] = 0.0;
      }
      for (int f = 0; f < kBlock; ++f) {
        const int g = (f + k * spacing) % kBlock;
        if (masked_[f] || masked_[g]) continue;
        const int mirror = wrap(-g, kBlock);
        const double v = r_[f] * r_[g];
        cplx model[kMaxOrders];
        for (int p = 0; p < n; ++p) model[p] = b_.phi[p][f] * power_[f] + b_.phi[p][mirror] * power_[g];
        for (int p = 0; p < n; ++p) {
          u[p] += v * std::conj(model[p]) * sum[f] / r_[g];
          for (int q = 0; q < n; ++q) s[p][q] += v * ratio * std::conj(model[p]) * model[q];
        }
      }
    }

    bool empty = false;
    for (int p = 0; p < n; ++p) empty = empty || s[p][p].real() <= 0.0;
    if (empty) continue;

    if (s_.fit != kFitBasis && s_.fit != kFitWls) {
      // the set that measured the sums, as modes on the scale of phi
      cplx now[kMaxOrders];
      for (int p = 0; p < n; ++p) {
        now[p] = 0.0;
        for (int m = 0; m < nc; ++m)
          now[p] += active_.c[m][p] * std::ldexp(1.0, -b_.scale[p]) * std::polar(1.0, -2.0 * kPi * k * m / nc);
        now[p] /= double(nc);
      }
      cplx want[kMaxOrders];
      if (s_.fit == kFitBandLs) {
        // open-loop response per band from the weighted band sums, then the basis over the bands that see it
        const int nb = s_.bands;
        std::vector<double> wb(nb, 0.0);
        std::vector<cplx> eb(nb, 0.0);
        std::vector<std::vector<cplx>> pb(nb, std::vector<cplx>(n, 0.0));
        for (int f = 0; f < kBlock; ++f) {
          const int g = (f + k * spacing) % kBlock;
          if (masked_[f] || masked_[g]) continue;
          const double w = r_[g] * power_[f] * ratio;
          const int band = std::min(nb - 1, static_cast<int>((nu_of(f) + kHalf) * nb / kBlock));
          wb[band] += w;
          for (int p = 0; p < n; ++p) pb[band][p] += w * b_.phi[p][f];
        }
        const double top = *std::max_element(wb.begin(), wb.end());
        cplx g2[kMaxSys][kMaxSys] = {};
        cplx h2[kMaxSys][kMaxSys] = {};
        for (int band = 0; band < nb; ++band) {
          if (wb[band] <= top * std::ldexp(1.0, -s_.band_log2)) continue;
          cplx e = sum[2 * band];
          for (int p = 0; p < n; ++p) e += pb[band][p] * now[p];
          e /= wb[band];
          for (int p = 0; p < n; ++p) {
            const cplx ph = pb[band][p] / wb[band];
            for (int q = 0; q < n; ++q) g2[p][q] += std::conj(ph) * pb[band][q] / wb[band];
            h2[p][0] += std::conj(ph) * e;
          }
        }
        for (int p = 0; p < n; ++p) g2[p][p] *= 1.0 + std::ldexp(1.0, -s_.ridge);
        gauss_solve(n, g2, 1, h2);
        for (int p = 0; p < n; ++p) want[p] = h2[p][0];
      } else {
        // the targets fitted to the open-loop sums, then projected onto the basis over the band
        const int nt = targets();
        std::vector<std::vector<cplx>> tv(nt, std::vector<cplx>(kBlock));
        for (int i = 0; i < nt; ++i)
          for (int f = 0; f < kBlock; ++f) {
            cplx d;
            target(i, nu_of(f), &tv[i][f], &d);
          }
        cplx tt[kMaxSys][kMaxSys] = {};
        cplx ut[kMaxSys][kMaxSys] = {};
        for (int f = 0; f < kBlock; ++f) {
          const int g = (f + k * spacing) % kBlock;
          if (masked_[f] || masked_[g]) continue;
          const double w = r_[g] * power_[f] * ratio;
          for (int i = 0; i < nt; ++i) {
            for (int j = 0; j < nt; ++j) tt[i][j] += w * std::conj(tv[i][f]) * tv[j][f];
            // the active correction, and its action on the other modes' images when cross is on
            cplx known = held[k][f];
            if (s_.cross)
              for (int j = 1; j < nc; ++j)
                if (j != k) known += held[wrap(k - j, nc)][(f + j * spacing) % kBlock] * images[j][f];
            ut[i][0] += w * std::conj(tv[i][f]) * known;
          }
        }
        for (int i = 0; i < nt && s_.sums == kBins; ++i)
          for (int f = 0; f < kBlock; ++f) ut[i][0] += std::conj(tv[i][f]) * sum[f];
        for (int i = 0; i < nt && s_.sums != kBins; ++i)
          for (int band = 0; band < s_.bands; ++band) {
            const double centre = -kHalf + (band + 0.5) * kBlock / s_.bands;
            cplx value;
            cplx slope;
            target(i, centre, &value, &slope);
            ut[i][0] += std::conj(value) * sum[2 * band];
            if (s_.sums == kBands) ut[i][0] += std::conj(slope) * (sum[2 * band + 1] - centre * sum[2 * band]);
          }
        if (nt <= kMaxOrders) {
          cplx te[kMaxOrders][kMaxOrders] = {};
          cplx ts[kMaxOrders][kMaxOrders] = {};
          for (int i = 0; i < nt; ++i)
            for (int j = 0; j < nt; ++j) {
              te[i][j] = tt[i][j];
              ts[i][j] = tt[i][j] / std::sqrt(tt[i][i].real() * tt[j][j].real());
            }
          double lo = 0.0;
          double hi = 0.0;
          hermitian_eigen(nt, te, &lo, &hi);
          stats_.cond = std::max(stats_.cond, hi / std::max(lo, 1e-300));
          hermitian_eigen(nt, ts, &lo, &hi);
          stats_.cond_scaled = std::max(stats_.cond_scaled, hi / std::max(lo, 1e-300));
        }
        for (int i = 0; i < nt; ++i) tt[i][i] *= 1.0 + std::ldexp(1.0, -s_.ridge);
        if (nt <= kMaxOrders) {
          cplx tl[kMaxOrders][kMaxOrders] = {};
          cplx ul[kMaxOrders] = {};
          for (int i = 0; i < nt; ++i)
            for (int j = 0; j < nt; ++j) tl[i][j] = tt[i][j];
          double pivot = 1.0;
          ldl_solve(nt, tl, ul, &pivot);
          stats_.pivot = std::min(stats_.pivot, pivot);
        }
        cplx theta[kMaxSys];
        const bool split = s_.fit == kFitPole && s_.pole_track && !s_.pole_slope;
        if (split) {
          // the pole from the four-target fit, the set from the three-target fit
          cplx t3[kMaxSys][kMaxSys] = {};
          cplx u3[kMaxSys][kMaxSys] = {};
          for (int i = 0; i < 3; ++i) {
            for (int j = 0; j < 3; ++j) t3[i][j] = tt[i][j];
            u3[i][0] = ut[i][0];
          }
          gauss_solve(3, t3, 1, u3);
          gauss_solve(nt, tt, 1, ut);
          pole_num += (k == modes_ && nc % 2 == 0 ? 1.0 : 2.0) * (std::conj(ut[2][0]) * ut[3][0]).real();
          pole_den += (k == modes_ && nc % 2 == 0 ? 1.0 : 2.0) * std::norm(ut[2][0]);
          for (int i = 0; i < 3; ++i) theta[i] = u3[i][0];
          for (int i = 3; i < nt; ++i) theta[i] = 0.0;
        } else {
          gauss_solve(nt, tt, 1, ut);
          for (int i = 0; i < nt; ++i) theta[i] = ut[i][0];
          if (s_.fit == kFitPole && s_.pole_track) {
            pole_num += (k == modes_ ? 1.0 : 2.0) * (std::conj(theta[2]) * theta[3]).real();
            pole_den += (k == modes_ ? 1.0 : 2.0) * std::norm(theta[2]);
          }
        }
        for (int i = 0; i < nt; ++i) theta_all[k][i] = theta[i];
        continue;
      }
      for (int p = 0; p < n; ++p) a[k][p] = want[p] - now[p];
      continue;
    }

    double lo = 0.0;
    double hi = 0.0;
    hermitian_eigen(n, s, &lo, &hi);
    stats_.cond = std::max(stats_.cond, hi / std::max(lo, 1e-300));
    cplx sc[kMaxOrders][kMaxOrders];
    for (int p = 0; p < n; ++p)
      for (int q = 0; q < n; ++q) sc[p][q] = s[p][q] / std::sqrt(s[p][p].real() * s[q][q].real());
    hermitian_eigen(n, sc, &lo, &hi);
    stats_.cond_scaled = std::max(stats_.cond_scaled, hi / std::max(lo, 1e-300));

    if (s_.tie_pole > 0.0) {
      // orders 0, 1 and the shape combination, on the scale of phi
      double t[kMaxOrders][3] = {};
      t[0][0] = 1.0;
      t[1][1] = 1.0;
      for (int p = 2; p < n; ++p) t[p][2] = tie_[p] * std::ldexp(1.0, -b_.scale[p]);
      cplx s3[kMaxOrders][kMaxOrders] = {};
      cplx u3[kMaxOrders] = {};
      for (int i = 0; i < 3; ++i) {
        for (int p = 0; p < n; ++p) u3[i] += t[p][i] * u[p];
        for (int j = 0; j < 3; ++j)
          for (int p = 0; p < n; ++p)
            for (int q = 0; q < n; ++q) s3[i][j] += t[p][i] * s[p][q] * t[q][j];
      }
      for (int i = 0; i < 3; ++i) s3[i][i] *= 1.0 + std::ldexp(1.0, -s_.ridge);
      double pivot = 1.0;
      ldl_solve(3, s3, u3, &pivot);
      stats_.pivot = std::min(stats_.pivot, pivot);
      for (int p = 0; p < n; ++p) a[k][p] = t[p][0] * u3[0] + t[p][1] * u3[1] + t[p][2] * u3[2];
      continue;
    }
    for (int p = 0; p < n; ++p) s[p][p] *= 1.0 + std::ldexp(1.0, -s_.ridge);
    double pivot = 1.0;
    ldl_solve(n, s, u, &pivot);
    stats_.pivot = std::min(stats_.pivot, pivot);
    for (int p = 0; p < n; ++p) a[k][p] = u[p];
  }
  }

  // the fitted model projected onto the basis over the band, less the active set's action on the
  // model's images in the other modes
  if (open_fit) {
    std::vector<int> grid;
    for (int bin = 0; bin < kBlock; bin += s_.proj_stride) {
      const double f = std::fabs(nu_of(bin)) / kBlock;
      if (f >= s_.proj_lo && f <= s_.proj_hi) grid.push_back(bin);
    }
    cplx g0[kMaxSys][kMaxSys] = {};
    for (int bin : grid)
      for (int p = 0; p < n; ++p)
        for (int q = 0; q < n; ++q) g0[p][q] += std::conj(b_.phi[p][bin]) * b_.phi[q][bin];
    std::vector<std::vector<cplx>> em(nc, std::vector<cplx>(kBlock, 0.0));
    for (int j = 1; j < nc; ++j)
      for (int bin : grid) em[j][bin] = model(j, bin);
    for (int k = 1; k <= modes_; ++k) {
      cplx g[kMaxSys][kMaxSys];
      cplx h[kMaxSys][kMaxSys] = {};
      for (int p = 0; p < n; ++p)
        for (int q = 0; q < n; ++q) g[p][q] = g0[p][q];
      for (int bin : grid) {
        cplx want = em[k][bin];
        if (s_.cross)
          for (int j = 1; j < nc; ++j)
            if (j != k) want -= held[wrap(k - j, nc)][(bin + j * spacing) % kBlock] * em[j][bin];
        for (int p = 0; p < n; ++p) h[p][0] += std::conj(b_.phi[p][bin]) * want;
      }
      gauss_solve(n, g, 1, h);
      for (int p = 0; p < n; ++p) a[k][p] = h[p][0] - now_all[k][p];
    }
  }

  // the tracked pole moves by its relative offset seen through the pole derivative
  if (s_.fit == kFitPole && s_.pole_track && pole_den > 0.0) {
    const double rel = std::clamp(pole_num / pole_den, -0.25, 0.25);
    pole_ = std::clamp(pole_ * (1.0 + std::ldexp(rel, -s_.pole_step)), 0.4, 4.0);
  }

  // channel errors from the modes, mode 0 left out, then step, leakage, clamp and mean
  for (int p = 0; p < n; ++p) {
    if (!s_.enable[p]) continue;
    const int step = cold ? s_.k_cold[p] : s_.k_track[p];
    double mean = 0.0;
    for (int m = 0; m < nc; ++m) {
      double e = 0.0;
      for (int k = 1; k <= modes_; ++k) {
        const double weight = 2 * k == nc ? 1.0 : 2.0;
        e += weight * (a[k][p] * std::polar(1.0, 2.0 * kPi * k * m / nc)).real();
      }
      e = -std::ldexp(e, b_.scale[p]);
      double c = next.c[m][p] - std::ldexp(e, -step);
      if (s_.leak > 0) c -= std::ldexp(c, -s_.leak);
      c = std::clamp(c, -kClamp[p], kClamp[p]);
      next.c[m][p] = c;
      mean += c;
    }
    for (int m = 0; m < nc; ++m) next.c[m][p] -= mean / nc;
  }
}

int Loop::targets() const {
  if (s_.fit == kFitShapes) return b_.orders;
  return s_.pole_track || s_.pole_slope ? 4 : 3;
}

// target i at signed bin nu: gain, exact delay, the one-pole shape and its log-pole derivative, or the
// exact shapes at the basis poles
void Loop::target(int i, double nu, cplx* value, cplx* derivative) const {
  const double f = nu / kBlock;
  const cplx j(0.0, 1.0);
  if (i == 0) {
    *value = 1.0;
    *derivative = 0.0;
    return;
  }
  if (i == 1) {
    *value = j * 2.0 * kPi * f;
    *derivative = j * 2.0 * kPi / double(kBlock);
    return;
  }
  double pole = pole_;
  if (s_.fit == kFitShapes) pole = tic_eq_basis_pole(tic_eq_basis_filter(b_.shapes, i));
  const cplx d = pole + j * f;
  if (s_.fit == kFitShapes || i == 2) {
    *value = j * f / d;
    *derivative = j * pole / (d * d) / double(kBlock);
    return;
  }
  *value = -j * f * pole / (d * d);
  *derivative = pole * (-j / (d * d) - 2.0 * f / (d * d * d)) / double(kBlock);
}

Coefs Loop::fixed_point(Coefs c, const std::function<void(const Coefs&, std::vector<cplx>&)>& modes,
                        int iterations) const {
  Loop lp = *this;
  const int step = std::getenv("STUDY_FP_STEP") ? std::atoi(std::getenv("STUDY_FP_STEP")) : 0;
  for (int p = 0; p < kMaxOrders; ++p) lp.s_.k_track[p] = step;
  lp.s_.leak = 0;
  const int nc = b_.num_ch;
  const int spacing = kBlock / nc;
  std::vector<cplx> a(static_cast<size_t>(kBlock) * kMaxCh);
  // oracle: flat weights and the direct term alone, a fit over the whole input band
  const bool oracle = std::getenv("STUDY_FP_ORACLE") != nullptr;
  const bool direct = oracle || std::getenv("STUDY_FP_DIRECT") != nullptr;
  if (oracle)
    for (int f = 0; f < kBlock; ++f) lp.r_[f] = masked_[f] ? 0.0 : 1.0;
  for (int it = 0; it < iterations; ++it) {
    modes(c, a);
    lp.power_ = last_power_;
    lp.power_blocks_ = 1;
    lp.used_ = 1;
    std::fill(lp.sums_.begin(), lp.sums_.end(), 0.0);
    for (int k = 1; k <= modes_; ++k) {
      cplx* u = &lp.sums_[static_cast<size_t>(k) * width_];
      for (int f = 0; f < kBlock; ++f) {
        const int g = (f + k * spacing) % kBlock;
        if (masked_[f] || masked_[g]) continue;
        // every pair of lines that lands on f and g
        cplx sum = 0.0;
        for (int i = 0; i < (direct ? 1 : nc); ++i) {
          const int v = wrap(f - i * spacing, kBlock);
          sum += a[v * kMaxCh + (i + k) % nc] * std::conj(a[v * kMaxCh + i]) * last_power_[v];
        }
        const cplx rc = lp.r_[g] * sum;
        if (s_.sums == kExact) {
          for (int p = 0; p < b_.orders; ++p) u[p] += rc * std::conj(b_.phi[p][f]);
        } else if (s_.sums == kBins) {
          u[f] += rc;
        } else {
          const double nu = nu_of(f);
          const int band = std::min(s_.bands - 1, static_cast<int>((nu + kHalf) * s_.bands / kBlock));
          u[2 * band] += rc;
          u[2 * band + 1] += nu * rc;
        }
      }
    }
    lp.active_ = c;
    Coefs next = c;
    lp.solve(next, false);
    c = next;
  }
  return c;
}

}  // namespace eq

}  // namespace tic
