#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "tic_model_est.h"
#include "tic_model_spectral.h"

using namespace tic::spectral;
using cplx = std::complex<double>;

namespace {

const double kPi = std::acos(-1.0);
constexpr int kFloorLog2 = 12;
constexpr int kHoldLog2 = 12;
constexpr int kEpochBlocks = 256;

std::mt19937_64 rng(1);
int errors = 0;

void error(const char* format, ...) __attribute__((format(printf, 1, 2)));
void error(const char* format, ...) {
  if (++errors > 8) return;
  char text[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("  %s\n", text);
}

double uniform(double lo, double hi) {
  return std::uniform_real_distribution<double>(lo, hi)(rng);
}

int32_t clip13(double v) {
  const double r = std::round(v);
  return static_cast<int32_t>(std::min(4095.0, std::max(-4096.0, r)));
}

int64_t xval(const int32_t s[kNb], int n) {
  const int64_t p = int64_t{s[n]} * window(n) + 2048;
  return p >= 0 ? p / 4096 : -((-p + 4095) / 4096);
}

// block generators

void random_block(int32_t s[kNb], int amplitude) {
  for (int n = 0; n < kNb; ++n) {
    s[n] = static_cast<int32_t>(rng() % (2 * amplitude + 1)) - amplitude;
    s[n] = std::min(4095, std::max(-4096, s[n]));
  }
}

void tone_block(int32_t s[kNb], double bin, double amplitude, double phase) {
  for (int n = 0; n < kNb; ++n) s[n] = clip13(amplitude * std::cos(2 * kPi * bin * n / kNb + phase));
}

// full-scale signs that maximise one linear output of the unscaled transform
void aligned_block(int32_t s[kNb], const std::vector<double>& coef) {
  for (int n = 0; n < kNb; ++n) s[n] = coef[n] >= 0 ? 4095 : -4096;
}

// unscaled double transform with the same stage geometry, for the sign patterns
void stage_maps(int stage, std::vector<std::vector<double>>& re_map,
                std::vector<std::vector<double>>& im_map) {
  re_map.assign(256, std::vector<double>(kNb, 0.0));
  im_map.assign(256, std::vector<double>(kNb, 0.0));
  for (int n = 0; n < kNb; ++n) {
    std::vector<cplx> v(256, 0.0);
    const double x = window(n) / 4096.0;
    v[n / 2] = (n & 1) ? cplx(0, x) : cplx(x, 0);
    for (int t = 0; t < stage; ++t) {
      std::vector<cplx> o(256);
      for (int i = 0; i < 128; ++i) {
        const int e = (i >> t) << t;
        o[2 * i] = v[i] + v[i + 128];
        o[2 * i + 1] = (v[i] - v[i + 128]) * std::polar(1.0, -2 * kPi * e / 256);
      }
      v = o;
    }
    for (int i = 0; i < 256; ++i) {
      re_map[i][n] = v[i].real();
      im_map[i][n] = v[i].imag();
    }
  }
}

// bound of |Y 2^E - X| from the shifts of the block: every rounding and twiddle error
// is doubled by each later butterfly, and the split stage adds sqrt(2) of it
double transform_bound(const StageTrace& tr) {
  const double half_lsb = 0.5 * std::sqrt(2.0);
  const double dw = 0.5 * std::sqrt(2.0) / 32768.0;
  double bound = 0;
  int scale = 0;
  for (int t = 0; t < 8; ++t) {
    int peak = 0;
    for (int i = 0; i < 256; ++i) peak = std::max({peak, std::abs(tr.re[t][i]), std::abs(tr.im[t][i])});
    scale += tr.sg[t];
    const double dmax = 2.0 * std::sqrt(2.0) * peak;
    const double inject = half_lsb + dmax * dw / std::ldexp(1.0, tr.sg[t]);
    bound += std::ldexp(1.0, 7 - t) * std::ldexp(inject, scale);
  }
  int peak = 0;
  for (int i = 0; i < 256; ++i) peak = std::max({peak, std::abs(tr.re[8][i]), std::abs(tr.im[8][i])});
  const int e = scale + tr.sg[8];
  bound = std::sqrt(2.0) * bound * 1.001 + std::ldexp(half_lsb, e) +
          std::ldexp(2.0 * std::sqrt(2.0) * peak * dw / 2.0, scale);
  return bound;
}

struct TransformStats {
  double worst_ratio = 0;
  double worst_lsb = 0;
  int stage_peak = 0;
  int y_peak = 0;
  int x_min = 0;
  int x_max = 0;
};

// transform of one block against a double DFT of x and the bounds of the stages
void check_block(const int32_t s[kNb], TransformStats& st, bool compare) {
  StageTrace tr;
  const Spectrum y = transform_traced(s, &tr);
  const Spectrum plain = transform(s);
  for (int f = 0; f <= 256; ++f) {
    if (plain.re[f] != y.re[f] || plain.im[f] != y.im[f]) error("transform and transform_traced differ at %d", f);
  }

  int sum = 0;
  for (int t = 0; t < 9; ++t) {
    sum += tr.sg[t];
    if (tr.sg[t] < 0 || tr.sg[t] > 2) error("sg_%d = %d", t, tr.sg[t]);
    int peak = 0;
    for (int i = 0; i < 256; ++i) peak = std::max({peak, std::abs(tr.re[t][i]), std::abs(tr.im[t][i])});
    const int want = peak >= (1 << 14) ? 2 : (peak > (1 << 13) ? 1 : (peak == (1 << 13) ? -1 : 0));
    if (want >= 0 && want != tr.sg[t]) error("sg_%d = %d for peak %d", t, tr.sg[t], peak);
    if (t > 0) st.stage_peak = std::max(st.stage_peak, peak);
    if (t > 0 && peak > 23172) error("stage %d output %d beyond 23,172", t - 1, peak);
  }
  if (sum != y.exp) error("E = %d, sum of shifts %d", y.exp, sum);
  if (y.exp < 0 || y.exp > 18) error("E = %d", y.exp);
  if (y.im[0] != 0 || y.im[256] != 0) error("Y[0] or Y[256] not real");

  for (int n = 0; n < kNb; ++n) {
    const int64_t x = xval(s, n);
    st.x_min = std::min<int>(st.x_min, x);
    st.x_max = std::max<int>(st.x_max, x);
    if (x < -32767 || x > 32759) error("x[%d] = %ld", n, static_cast<long>(x));
    const int32_t packed = (n & 1) ? tr.im[0][n / 2] : tr.re[0][n / 2];
    if (packed != x) error("z of n %d is %d, x is %ld", n, packed, static_cast<long>(x));
  }

  for (int f = 0; f <= 256; ++f) {
    st.y_peak = std::max({st.y_peak, std::abs(y.re[f]), std::abs(y.im[f])});
    if (std::abs(y.re[f]) > 19778 || std::abs(y.im[f]) > 19778)
      error("Y[%d] = %d %+dj beyond 19,778", f, y.re[f], y.im[f]);
  }

  if (!compare) return;
  const double bound = transform_bound(tr);
  const double scale = std::ldexp(1.0, y.exp);
  for (int f = 0; f <= 256; ++f) {
    cplx ref = 0;
    for (int n = 0; n < kNb; ++n) ref += static_cast<double>(xval(s, n)) * std::polar(1.0, -2 * kPi * f * n / kNb);
    const double err = std::abs(ref - cplx(y.re[f], y.im[f]) * scale);
    st.worst_ratio = std::max(st.worst_ratio, err / bound);
    st.worst_lsb = std::max(st.worst_lsb, err / scale);
    if (err > bound + 1e-9 * std::abs(ref)) error("Y[%d] error %.2f above bound %.2f, E %d", f, err, bound, y.exp);
  }
}

// cases

bool case_tables() {
  int masked_count[3] = {0, 0, 0};
  const int chs[3] = {4, 8, 16};
  for (int c = 0; c < 3; ++c) {
    for (int f = 0; f < kNb; ++f) {
      if (masked(f, chs[c])) ++masked_count[c];
      if (masked(f, chs[c]) != masked(f + kNb, chs[c]) || masked(f, chs[c]) != masked(-f, chs[c]))
        error("mask not periodic or symmetric at %d", f);
    }
    if (masked_count[c] != 5 * chs[c]) error("%d masked bins at NUM_CH %d", masked_count[c], chs[c]);
    if (!masked(0, chs[c]) || !masked(256, chs[c]) || !masked(2, chs[c]) || masked(3, chs[c]))
      error("mask edges at NUM_CH %d", chs[c]);
  }

  for (int n = 0; n < kNb; ++n) {
    const double v = 32767.0 * (0.35875 - 0.48829 * std::cos(2 * kPi * n / 512) +
                                0.14128 * std::cos(4 * kPi * n / 512) - 0.01168 * std::cos(6 * kPi * n / 512));
    if (std::abs(std::abs(v - std::floor(v)) - 0.5) < 1e-6) error("window tie at %d", n);
    if (std::abs(window(n) - v) > 0.5) error("win[%d] = %d against %.6f", n, window(n), v);
    if (window(n) < 2 || window(n) > 32767) error("win[%d] = %d", n, window(n));
    if (n > 0 && window(n) != window(kNb - n)) error("window not symmetric at %d", n);
  }
  if (window(0) != 2 || window(256) != 32767) error("win[0] %d, win[256] %d", window(0), window(256));
  // nearest to a tie, 204.499413 before rounding
  if (window(42) != 204 || window(470) != 204) error("win[42] %d, win[470] %d", window(42), window(470));

  for (int q = 0; q < 256; ++q) {
    const double c = 32768.0 * std::cos(kPi * q / 256);
    const double s = -32768.0 * std::sin(kPi * q / 256);
    if (std::abs(std::abs(c - std::floor(c)) - 0.5) < 1e-6 || std::abs(std::abs(s - std::floor(s)) - 0.5) < 1e-6)
      error("twiddle tie at %d", q);
    if (std::abs(twiddle_re(q) - c) > 0.5 || std::abs(twiddle_im(q) - s) > 0.5) error("W(%d) off", q);
  }
  if (twiddle_re(0) != 32768 || twiddle_im(0) != 0 || twiddle_re(128) != 0 || twiddle_im(128) != -32768)
    error("W(0) or W(128)");

  const int cos_ref[16] = {16384, 15137, 11585, 6270, 0, -6270, -11585, -15137,
                           -16384, -15137, -11585, -6270, 0, 6270, 11585, 15137};
  for (int i = 0; i < 16; ++i) {
    if (cw(i) != cos_ref[i] || sw(i) != cos_ref[(i + 12) % 16]) error("cw/sw[%d] = %d %d", i, cw(i), sw(i));
  }
  return errors == 0;
}

bool case_transform_random() {
  TransformStats st;
  for (int b = 0; b < 400; ++b) {
    int32_t s[kNb];
    const int kind = b % 4;
    if (kind == 0) {
      random_block(s, 1 << (b / 4 % 13));
    } else if (kind == 1) {
      tone_block(s, uniform(0, 256), uniform(1, 4096), uniform(0, 2 * kPi));
    } else if (kind == 2) {
      std::normal_distribution<double> gauss(0.0, uniform(1, 1500));
      for (int n = 0; n < kNb; ++n) s[n] = clip13(gauss(rng));
    } else {
      for (int n = 0; n < kNb; ++n) s[n] = 0;
      for (int k = 0; k < 6; ++k) {
        const double bin = uniform(0, 256);
        const double amp = uniform(0, 700);
        const double ph = uniform(0, 2 * kPi);
        for (int n = 0; n < kNb; ++n) s[n] = clip13(s[n] + amp * std::cos(2 * kPi * bin * n / kNb + ph));
      }
    }
    check_block(s, st, true);
  }
  std::printf("  transform: worst error %.2f of the bound, %.2f in units of 2^E, stage peak %d, Y peak %d\n",
              st.worst_ratio, st.worst_lsb, st.stage_peak, st.y_peak);
  return errors == 0;
}

bool case_transform_extreme() {
  TransformStats st;
  int32_t s[kNb];
  const int32_t levels[4] = {4095, -4096, 1, -1};
  for (int32_t v : levels) {
    for (int n = 0; n < kNb; ++n) s[n] = v;
    check_block(s, st, true);
    for (int n = 0; n < kNb; ++n) s[n] = (n & 1) ? std::min(4095, -v) : v;
    check_block(s, st, true);
    for (int n = 0; n < kNb; ++n) s[n] = n == 256 ? v : 0;
    check_block(s, st, true);
  }
  for (int n = 0; n < kNb; ++n) s[n] = (n & 1) ? -4096 : 4095;
  check_block(s, st, true);
  for (int n = 0; n < kNb; ++n) s[n] = 0;
  check_block(s, st, true);
  for (int f = 0; f <= 256; f += 1) {
    for (int ph = 0; ph < 4; ++ph) {
      for (int n = 0; n < kNb; ++n) s[n] = std::cos(2 * kPi * f * n / kNb + ph * kPi / 4) >= 0 ? 4095 : -4096;
      check_block(s, st, f % 16 == 0);
    }
  }

  // sign patterns that drive one output of one stage to its largest unscaled value
  for (int t = 1; t <= 8; ++t) {
    std::vector<std::vector<double>> re_map;
    std::vector<std::vector<double>> im_map;
    stage_maps(t, re_map, im_map);
    for (int i = 0; i < 256; ++i) {
      aligned_block(s, re_map[i]);
      check_block(s, st, false);
      aligned_block(s, im_map[i]);
      check_block(s, st, false);
      std::vector<double> diag(kNb);
      for (int n = 0; n < kNb; ++n) diag[n] = re_map[i][n] + im_map[i][n];
      aligned_block(s, diag);
      check_block(s, st, false);
    }
  }
  std::printf("  extreme blocks: stage peak %d (bound 23,172), Y peak %d (bound 19,778), x in [%d, %d]\n",
              st.stage_peak, st.y_peak, st.x_min, st.x_max);
  return errors == 0;
}

// block sums against a double evaluation of the same pairs

Spectrum random_spectrum(int peak) {
  Spectrum y{};
  std::uniform_int_distribution<int> d(-peak, peak);
  for (int f = 0; f <= 256; ++f) {
    y.re[f] = d(rng);
    y.im[f] = d(rng);
  }
  y.im[0] = 0;
  y.im[256] = 0;
  y.exp = static_cast<int>(rng() % 19);
  return y;
}

cplx bin_at(const Spectrum& y, int f) {
  f &= 511;
  return f <= 256 ? cplx(y.re[f], y.im[f]) : cplx(y.re[512 - f], -y.im[512 - f]);
}

bool case_block_sums() {
  const int chs[3] = {4, 8, 16};
  for (int c = 0; c < 3; ++c) {
    const int m = chs[c];
    for (int trial = 0; trial < 40; ++trial) {
      uint16_t r[256];
      for (int f = 0; f < 256; ++f) r[f] = masked(f, m) ? 0 : static_cast<uint16_t>(trial < 4 ? 65535 : rng() % 65536);
      Spectrum y = random_spectrum(trial < 4 ? 19778 : 1 + static_cast<int>(rng() % 19778));
      if (trial < 2) {
        // every component at the bound with signs that add
        for (int f = 0; f <= 256; ++f) {
          y.re[f] = 19778;
          y.im[f] = trial == 0 ? 19778 : -19778;
        }
        y.im[0] = 0;
        y.im[256] = 0;
      }
      const std::vector<ModeSums> got = block_sums(y, r, m);
      if (static_cast<int>(got.size()) != m / 2) error("%zu modes at NUM_CH %d", got.size(), m);
      for (int k = 1; k <= m / 2; ++k) {
        double ref[7] = {0, 0, 0, 0, 0, 0, 0};
        int pairs = 0;
        for (int f = 0; f < kNb; ++f) {
          const int g = (f + k * kNb / m) % kNb;
          const bool fm = (f % (kNb / m) <= 2) || (f % (kNb / m) >= kNb / m - 2);
          const bool gm = (g % (kNb / m) <= 2) || (g % (kNb / m) >= kNb / m - 2);
          if (fm || gm) continue;
          ++pairs;
          const cplx cc = bin_at(y, g) * std::conj(bin_at(y, f));
          const double rg = g <= 256 ? r[g % 256] : r[512 - g];
          const double nu = f < 256 ? f : f - 512;
          const double w = rg * std::norm(bin_at(y, f)) / 65536.0;
          ref[0] += rg * cc.real() / 65536.0;
          ref[1] += rg * cc.imag() / 65536.0;
          ref[2] += nu * rg * cc.real() / 65536.0;
          ref[3] += nu * rg * cc.imag() / 65536.0;
          ref[4] += w;
          ref[5] += nu * w;
          ref[6] += nu * nu * w;
        }
        const ModeSums& s = got[k - 1];
        const int64_t v[7] = {s.ure, s.uim, s.vre, s.vim, s.s0, s.s1, s.s2};
        // each term is floored once, so it is at most one unit, times |nu| or nu^2, below the exact value
        const double slack[7] = {1.0 * pairs, 1.0 * pairs, 256.0 * pairs, 256.0 * pairs,
                                 1.0 * pairs, 256.0 * pairs, 65536.0 * pairs};
        const int width[7] = {40, 40, 48, 48, 40, 48, 56};
        const char* names[7] = {"bUre", "bUim", "bVre", "bVim", "bS0", "bS1", "bS2"};
        for (int i = 0; i < 7; ++i) {
          if (std::abs(static_cast<double>(v[i]) - ref[i]) > slack[i] + 1e-12 * std::abs(ref[i]))
            error("NUM_CH %d mode %d %s = %ld, double %.1f", m, k, names[i], static_cast<long>(v[i]), ref[i]);
          const int64_t top = (int64_t{1} << (width[i] - 1));
          if (v[i] >= top || v[i] < -top)
            error("NUM_CH %d mode %d %s = %ld does not fit %d bits", m, k, names[i], static_cast<long>(v[i]), width[i]);
        }
        if (s.s0 < 0 || s.s2 < 0) error("negative bS0 or bS2");
      }
    }
  }
  return errors == 0;
}

bool case_power() {
  for (int trial = 0; trial < 200; ++trial) {
    Spectrum y = random_spectrum(trial < 20 ? 19778 : 1 + static_cast<int>(rng() % 19778));
    uint64_t p[256];
    for (int f = 0; f < 256; ++f) p[f] = trial % 3 == 0 ? rng() % (uint64_t{1} << 48) : rng() % 1000000;
    uint64_t before[256];
    std::copy(p, p + 256, before);
    power_add(p, y);
    if (p[0] != before[0]) error("P[0] written");
    for (int f = 1; f < 256; ++f) {
      const double q = static_cast<double>(y.re[f]) * y.re[f] + static_cast<double>(y.im[f]) * y.im[f];
      if (power(y, f) != static_cast<uint32_t>(q) || q >= 1073741824.0) error("q[%d]", f);
      const long double term = std::floor(static_cast<long double>(q) * std::ldexp(1.0L, 2 * y.exp - 16));
      const long double top = std::ldexp(1.0L, 48) - 1;
      const long double want = std::min(top, static_cast<long double>(before[f]) + std::min(top, term));
      if (static_cast<long double>(p[f]) != want)
        error("P[%d] = %llu, want %.0Lf (E %d)", f, static_cast<unsigned long long>(p[f]), want, y.exp);
    }
  }
  return errors == 0;
}

bool case_fold() {
  bool sat = false;
  struct Case {
    int64_t acc, blk;
    int exp;
    int64_t want;
    bool sat;
  };
  const Case cases[] = {
      {0, -1, 8, -1, false},
      {0, -1, 7, -1, false},
      {0, -5, 7, -2, false},
      {0, 5, 7, 1, false},
      {0, 3, 10, 48, false},
      {10, -3, 18, 10 - 3 * (int64_t{1} << 20), false},
      {INT64_MAX - 5, 10, 8, INT64_MAX, true},
      {INT64_MIN + 5, -10, 8, INT64_MIN, true},
      {0, int64_t{1} << 55, 18, INT64_MAX, true},
      {0, -(int64_t{1} << 55), 18, INT64_MIN, true},
      {-(int64_t{1} << 62), int64_t{1} << 44, 18, INT64_MAX, true},
      // the shifted block alone is 2^63, the sum is exact and fits
      {INT64_MIN, int64_t{1} << 43, 18, 0, false},
      {0, 0, 0, 0, false},
  };
  for (const Case& c : cases) {
    sat = false;
    const int64_t got = fold(c.acc, c.blk, c.exp, &sat);
    if (got != c.want || sat != c.sat)
      error("fold(%ld, %ld, %d) = %ld sat %d", static_cast<long>(c.acc), static_cast<long>(c.blk), c.exp,
            static_cast<long>(got), sat);
  }
  for (int trial = 0; trial < 10000; ++trial) {
    const int64_t acc = static_cast<int64_t>(rng()) >> (rng() % 40);
    const int64_t blk = static_cast<int64_t>(rng()) >> (8 + rng() % 50);
    const int exp = static_cast<int>(rng() % 19);
    const long double exact = static_cast<long double>(acc) +
                              std::floor(static_cast<long double>(blk) * std::ldexp(1.0L, 2 * exp - 16));
    sat = false;
    const int64_t got = fold(acc, blk, exp, &sat);
    const long double hi = std::ldexp(1.0L, 63);
    const bool over = exact >= hi || exact < -hi;
    if (over != sat || (!over && std::abs(static_cast<long double>(got) - exact) > 0.5))
      error("fold(%ld, %ld, %d) = %ld", static_cast<long>(acc), static_cast<long>(blk), exp, static_cast<long>(got));
  }
  sat = false;
  if (add_sat(INT64_MAX, 1, &sat) != INT64_MAX || !sat) error("add_sat high");
  sat = false;
  if (add_sat(INT64_MIN, -1, &sat) != INT64_MIN || !sat) error("add_sat low");
  sat = false;
  if (add_sat(-7, 3, &sat) != -4 || sat) error("add_sat plain");
  sat = true;
  add_sat(1, 1, &sat);
  if (!sat) error("add_sat cleared the flag");
  return errors == 0;
}

uint16_t weight_ref(long double total, long double pf, int floor_log2) {
  long double f = std::floor(total / std::ldexp(1.0L, 8 + floor_log2));
  if (f < 1) f = 1;
  const long double q = std::floor(65536.0L * f / (pf + f));
  return static_cast<uint16_t>(std::min(65535.0L, q));
}

bool case_weights() {
  const int chs[3] = {4, 8, 16};
  const uint64_t top = (uint64_t{1} << 48) - 1;
  for (int c = 0; c < 3; ++c) {
    const int m = chs[c];
    for (int trial = 0; trial < 12; ++trial) {
      uint64_t p[256];
      int floor_log2 = static_cast<int>(rng() % 32);
      for (int f = 0; f < 256; ++f) {
        switch (trial) {
          case 0: p[f] = 0; break;
          case 1: p[f] = top; break;
          case 2: p[f] = f == 77 ? top : 0; break;
          case 3: p[f] = 1; break;
          default: p[f] = rng() % (uint64_t{1} << (rng() % 49)); break;
        }
      }
      if (trial < 4) floor_log2 = trial == 1 ? 0 : 31;
      uint16_t r[256];
      form_weights(p, m, floor_log2, r);
      long double total = 0;
      for (int f = 1; f < 256; ++f) {
        if (!masked(f, m)) total += p[f];
      }
      if (r[0] != 0) error("r[0] = %d", r[0]);
      for (int f = 1; f < 256; ++f) {
        const uint16_t want = masked(f, m) ? 0 : weight_ref(total, p[f], floor_log2);
        if (r[f] != want)
          error("NUM_CH %d trial %d r[%d] = %d, want %d (P %llu, FLOOR_LOG2 %d)", m, trial, f, r[f], want,
                static_cast<unsigned long long>(p[f]), floor_log2);
      }
      if (trial == 0 && r[4] != 65535) error("empty P gives r %d", r[4]);
      if (trial == 2 && r[77] != 0) error("one saturated bin gives r %d", r[77]);
    }
  }
  return errors == 0;
}

// a lone tone on a bin: at FLOOR_LOG2 16 every bin of its main lobe has P above (2^16 - 1) F
// and gets r = 0, so its own product never enters the sums
bool case_tone_lobe_weights() {
  const double bins[] = {32.0, 96.0, 160.0, 101.0, 57.0};
  for (double bin : bins) {
    uint64_t p[256] = {};
    const double phase = uniform(0, 2 * kPi);
    for (int b = 0; b < 16; ++b) {
      int32_t s[kNb];
      for (int n = 0; n < kNb; ++n)
        s[n] = clip13(3900.0 * std::cos(2 * kPi * bin * n / kNb + phase) + uniform(-2, 2));
      power_add(p, transform(s));
    }
    uint16_t r[256];
    form_weights(p, 8, 16, r);
    long double total = 0;
    for (int f = 1; f < 256; ++f)
      if (!masked(f, 8)) total += p[f];
    const long double floor_level = std::max(1.0L, std::floor(total / std::ldexp(1.0L, 24)));
    const int centre = static_cast<int>(bin);
    for (int f = centre - 2; f <= centre + 2; ++f) {
      if (masked(f, 8)) continue;
      if (p[f] <= 65535.0L * floor_level) error("bin %.0f: P[%d] not above (2^16 - 1) F", bin, f);
      if (r[f] != 0) error("bin %.0f: lobe bin %d has r = %u", bin, f, r[f]);
    }
    int open = 0;
    for (int f = 1; f < 256; ++f) open += r[f] != 0;
    if (open < 100) error("bin %.0f: only %d bins with a weight", bin, open);
  }
  return errors == 0;
}

// double solve of the normal equations

struct DoubleSolve {
  cplx a, beta;
  bool ok;
};

DoubleSolve solve_double(const ModeSums& s) {
  const long double s0 = s.s0;
  const long double s1 = s.s1;
  const long double s2 = s.s2;
  const long double det = s0 * s2 - s1 * s1;
  DoubleSolve d{0, 0, det > 0};
  if (!d.ok) return d;
  const long double ure = s.ure, uim = s.uim, vre = s.vre, vim = s.vim;
  d.a = cplx(static_cast<double>((s2 * ure - s1 * vre) / det), static_cast<double>((s2 * uim - s1 * vim) / det));
  d.beta = cplx(static_cast<double>((s0 * vre - s1 * ure) / det), static_cast<double>((s0 * vim - s1 * uim) / det));
  return d;
}

// first-order bound: every primed value carries at most half a unit of its group, and the
// mantissas of the numerator and of the reciprocal carry about 2^-22 each
void solve_tolerance(const ModeSums& sums, const DoubleSolve& d, double* tol_a, double* tol_b) {
  auto mag = [](int64_t x) {
    return x < 0 ? uint64_t{0} - static_cast<uint64_t>(x) : static_cast<uint64_t>(x);
  };
  auto lead = [](uint64_t x) { return 63 - __builtin_clzll(x); };
  const uint64_t m0 = mag(sums.ure) | mag(sums.uim) | (sums.s0 > 0 ? mag(sums.s0) : 0);
  const uint64_t m1 = mag(sums.vre) | mag(sums.vim) | mag(sums.s1);
  const uint64_t m2 = sums.s2 > 0 ? mag(sums.s2) : 0;
  int ns = -1000;
  if (m0) ns = std::max(ns, lead(m0) - 29);
  if (m1) ns = std::max(ns, lead(m1) - 37);
  if (m2) ns = std::max(ns, lead(m2) - 45);
  const double u0 = std::ldexp(1.0, ns);
  const double n0 = sums.s0 / u0;
  const double n1 = std::abs(static_cast<double>(sums.s1)) / (u0 * 256.0);
  const double n2 = sums.s2 / (u0 * 65536.0);
  const double ndet = n0 * n2 - n1 * n1;
  const double an = std::abs(d.a);
  const double cn = std::abs(d.beta) * 256.0;
  const double spread = 0.71 * (1.0 + an + cn) / ndet;
  *tol_a = 2.0 * ((n2 + n1) * spread + an * std::ldexp(1.0, -21)) * std::ldexp(1.0, 28) + 1.0;
  *tol_b = 2.0 * ((n0 + n1) * spread + cn * std::ldexp(1.0, -21)) * std::ldexp(1.0, 26) + 1.0;
}

bool case_solve_sums() {
  // held cases
  const ModeSums zero{0, 0, 0, 0, 0, 0, 0};
  if (!solve_mode(zero, kHoldLog2).held) error("zero sums not held");
  const ModeSums no_s0{100, 0, 0, 0, 0, 0, 1000};
  if (!solve_mode(no_s0, kHoldLog2).held) error("S0 = 0 not held");
  const ModeSums singular{5, 5, 5, 5, 1000, 1000, 1000};
  if (!solve_mode(singular, kHoldLog2).held) error("det = 0 not held");
  const ModeSums tiny{1, 0, 0, 0, int64_t{1} << 40, int64_t{1} << 30, int64_t{1} << 20};
  const ModeEst t = solve_mode(tiny, kHoldLog2);
  if (!t.held || t.are || t.aim || t.bre || t.bim) error("a small sum against large S0 not held or not zero");

  // hold threshold: det / D just above and below 2^-HOLD_LOG2, with S1 and S2 at the scale
  // of |nu| and nu^2 over S0
  for (int hold = 4; hold <= 20; hold += 4) {
    const int64_t s0 = int64_t{1} << 30;
    const int64_t s2 = int64_t{1} << 46;
    const double frac_keep = std::ldexp(1.0, -hold + 1);
    const double frac_held = std::ldexp(1.0, -hold - 2);
    const int64_t s1_keep = static_cast<int64_t>(std::sqrt(1.0 - frac_keep) * std::ldexp(1.0, 38));
    const int64_t s1_held = static_cast<int64_t>(std::sqrt(1.0 - frac_held) * std::ldexp(1.0, 38));
    if (solve_mode(ModeSums{s0, 0, 0, 0, s0, s1_keep, s2}, hold).held) error("HOLD_LOG2 %d: kept case held", hold);
    if (!solve_mode(ModeSums{s0, 0, 0, 0, s0, s1_held, s2}, hold).held) error("HOLD_LOG2 %d: held case kept", hold);
  }

  // random well-conditioned sums over the whole 64-bit range, S2 near nu^2 S0 for a mean
  // |nu| from 16 to 256
  double worst_a = 0;
  double worst_b = 0;
  for (int trial = 0; trial < 20000; ++trial) {
    const int bits = 20 + static_cast<int>(rng() % 27);
    const double scale = std::ldexp(1.0, bits);
    const double s0 = uniform(0.3, 1.0) * scale;
    const double s2 = s0 * std::ldexp(uniform(1.0, 4.0), 8 + 2 * static_cast<int>(rng() % 4));
    const double rho = uniform(-0.9, 0.9);
    const double s1 = rho * std::sqrt(s0 * s2);
    const cplx a(uniform(-1, 1) * std::ldexp(1.0, -static_cast<int>(rng() % 14)),
                 uniform(-1, 1) * std::ldexp(1.0, -static_cast<int>(rng() % 14)));
    const cplx beta(uniform(-1, 1) * std::ldexp(1.0, -6 - static_cast<int>(rng() % 10)),
                    uniform(-1, 1) * std::ldexp(1.0, -6 - static_cast<int>(rng() % 10)));
    const cplx u = a * s0 + beta * s1;
    const cplx v = a * s1 + beta * s2;
    const double lim = 9.2e18;
    if (std::max({std::abs(u.real()), std::abs(u.imag()), std::abs(v.real()), std::abs(v.imag())}) > lim) continue;
    const ModeSums sums{static_cast<int64_t>(u.real()), static_cast<int64_t>(u.imag()),
                        static_cast<int64_t>(v.real()), static_cast<int64_t>(v.imag()),
                        static_cast<int64_t>(s0),       static_cast<int64_t>(s1),
                        static_cast<int64_t>(s2)};
    const ModeEst e = solve_mode(sums, kHoldLog2);
    const DoubleSolve d = solve_double(sums);
    if (e.held) {
      error("well-conditioned sums held (bits %d, rho %.3f)", bits, rho);
      continue;
    }
    double tol_a = 0;
    double tol_b = 0;
    solve_tolerance(sums, d, &tol_a, &tol_b);
    const double ea = std::max(std::abs(e.are - std::ldexp(d.a.real(), 28)), std::abs(e.aim - std::ldexp(d.a.imag(), 28)));
    const double eb = std::max(std::abs(e.bre - std::ldexp(d.beta.real(), 34)), std::abs(e.bim - std::ldexp(d.beta.imag(), 34)));
    worst_a = std::max(worst_a, ea / tol_a);
    worst_b = std::max(worst_b, eb / tol_b);
    if (ea > tol_a || eb > tol_b)
      error("solve off: A %ld %ld vs %.1f %.1f, B %ld %ld vs %.1f %.1f", static_cast<long>(e.are),
            static_cast<long>(e.aim), std::ldexp(d.a.real(), 28), std::ldexp(d.a.imag(), 28),
            static_cast<long>(e.bre), static_cast<long>(e.bim), std::ldexp(d.beta.real(), 34),
            std::ldexp(d.beta.imag(), 34));
  }
  std::printf("  solve: worst error %.3f of the tolerance for A, %.3f for B\n", worst_a, worst_b);

  // extreme sums do not overflow: the saturated corners of the 64-bit range
  const int64_t big[3] = {INT64_MAX, INT64_MIN, INT64_MAX / 3};
  for (int64_t x : big) {
    const ModeEst e = solve_mode(ModeSums{x, x, x, x, INT64_MAX, 0, INT64_MAX}, kHoldLog2);
    if (e.held) error("corner sums held");
    const double want = static_cast<double>(x) / static_cast<double>(INT64_MAX) * std::ldexp(1.0, 28);
    if (std::abs(e.are - std::max(-2147483648.0, std::min(2147483647.0, want))) > 1024) error("corner A %ld", static_cast<long>(e.are));
  }
  return errors == 0;
}

bool case_channel_estimates() {
  const int chs[3] = {4, 8, 16};
  double worst = 0;
  for (int c = 0; c < 3; ++c) {
    const int m = chs[c];
    for (int trial = 0; trial < 200; ++trial) {
      std::vector<ModeEst> modes(m / 2);
      for (int k = 1; k <= m / 2; ++k) {
        ModeEst& e = modes[k - 1];
        e.held = trial % 7 == 0 && k == 1;
        const int64_t lim = trial < 3 ? INT32_MAX : 1 << 24;
        auto pick = [&] { return trial < 3 ? (trial == 1 ? INT32_MIN : INT32_MAX) : static_cast<int64_t>(rng() % (2 * lim)) - lim; };
        e.are = e.held ? 0 : pick();
        e.aim = e.held || k == m / 2 ? 0 : pick();
        e.bre = e.held ? 0 : pick();
        e.bim = e.held || k == m / 2 ? 0 : pick();
      }
      std::vector<int64_t> ge(m), te(m);
      channel_estimates(modes, m, ge.data(), te.data());
      double gmean = 0;
      double tmean = 0;
      for (int ch = 0; ch < m; ++ch) {
        cplx gs = 0;
        cplx bs = 0;
        for (int k = 1; k <= m / 2; ++k) {
          const ModeEst& e = modes[k - 1];
          const double mult = k < m / 2 ? 2 : 1;
          const cplx rot = std::polar(1.0, 2 * kPi * k * ch / m);
          gs += mult * cplx(e.are, e.aim) * rot;
          bs += mult * cplx(e.bre, e.bim) * rot;
        }
        // gain in 2^-28 and skew in 2^-26 from beta in 2^-34: (256 / pi) 2^-34 2^26
        const double gref = gs.real();
        const double tref = bs.imag() / kPi;
        const double egain = std::abs(ge[ch] - gref);
        const double eskew = std::abs(te[ch] - tref);
        // cw and sw carry 2^-15 relative error per term, the two roundings one unit
        const double gtol = 2.0 + m * 2.0 * 2147483648.0 * std::ldexp(1.0, -14);
        const double ttol = 2.0 + m * 2.0 * 2147483648.0 * std::ldexp(1.0, -14) / kPi + std::abs(tref) * 2e-5;
        worst = std::max({worst, egain / gtol, eskew / ttol});
        if (egain > gtol || eskew > ttol)
          error("NUM_CH %d channel %d: ge %ld vs %.1f, te %ld vs %.1f", m, ch, static_cast<long>(ge[ch]), gref,
                static_cast<long>(te[ch]), tref);
        gmean += ge[ch];
        tmean += te[ch];
      }
      if (std::abs(gmean) > m * 2.0 || std::abs(tmean) > m * 2.0)
        error("NUM_CH %d: channel means %.1f %.1f not zero", m, gmean / m, tmean / m);
    }
  }
  std::printf("  channel estimates: worst error %.4f of the tolerance\n", worst);
  return errors == 0;
}

// end to end: a noise band with known per-channel gain and skew, estimated through the
// whole block path, then compared with the truth and with a double solve of the same sums.
// The band is centred on L/4 plus a multiple of L near bin 200, so the images of both its
// halves fall at least 8 bins away from it in every mode, and the fit sees no
// signal-on-signal pairs.
bool recover(int m) {
  const int spacing = kNb / m;
  const double centre = spacing / 4 + spacing * (192 / spacing);
  const double width = spacing / 4 - 4;
  std::vector<double> gain(m);
  std::vector<double> skew(m);
  for (int c = 0; c < m; ++c) {
    gain[c] = uniform(-2e-3, 2e-3);
    skew[c] = uniform(-2e-3, 2e-3);
  }

  auto block = [&](int32_t s[kNb]) {
    constexpr int kTones = 40;
    double freq[kTones];
    double amp[kTones];
    double phase[kTones];
    for (int i = 0; i < kTones; ++i) {
      freq[i] = uniform(centre - width, centre + width) / kNb;  // cycles per sample
      amp[i] = 1100.0 / std::sqrt(kTones) * std::sqrt(-std::log(uniform(1e-12, 1.0)));
      phase[i] = uniform(0, 2 * kPi);
    }
    for (int n = 0; n < kNb; ++n) {
      const int c = n % m;
      double v = 0;
      for (int i = 0; i < kTones; ++i) v += amp[i] * std::cos(2 * kPi * freq[i] * (n + skew[c]) + phase[i]);
      s[n] = clip13((1.0 + gain[c]) * v);
    }
  };

  uint64_t p[256] = {};
  for (int b = 0; b < 16; ++b) {
    int32_t s[kNb];
    block(s);
    power_add(p, transform(s));
  }
  uint16_t r[256];
  form_weights(p, m, kFloorLog2, r);

  // reference chain: exact DFT of the same samples, same weights, sums and solve in double
  std::vector<cplx> turn(kNb);
  for (int i = 0; i < kNb; ++i) turn[i] = std::polar(1.0, -2 * kPi * i / kNb);
  std::vector<std::vector<double>> ref_sums(m / 2, std::vector<double>(7, 0.0));
  auto reference_block = [&](const int32_t s[kNb]) {
    std::vector<cplx> spec(kNb);
    for (int f = 0; f < kNb; ++f) {
      cplx acc = 0;
      for (int n = 0; n < kNb; ++n) acc += static_cast<double>(s[n]) * window(n) * turn[(f * n) % kNb];
      spec[f] = acc / 32768.0;
    }
    for (int k = 1; k <= m / 2; ++k) {
      std::vector<double>& t = ref_sums[k - 1];
      for (int f = 0; f < kNb; ++f) {
        const int g = (f + k * spacing) % kNb;
        if (masked(f, m) || masked(g, m)) continue;
        const int gi = g <= 256 ? g : kNb - g;
        const double rg = gi == 256 ? 0.0 : r[gi];
        const cplx cc = spec[g] * std::conj(spec[f]);
        const double q = std::norm(spec[f]);
        const double nu = f < 256 ? f : f - kNb;
        t[0] += rg * cc.real();
        t[1] += rg * cc.imag();
        t[2] += nu * rg * cc.real();
        t[3] += nu * rg * cc.imag();
        t[4] += rg * q;
        t[5] += nu * rg * q;
        t[6] += nu * nu * rg * q;
      }
    }
  };

  std::vector<ModeSums> epoch(m / 2, ModeSums{});
  bool sat = false;
  for (int b = 0; b < kEpochBlocks; ++b) {
    int32_t s[kNb];
    block(s);
    reference_block(s);
    const Spectrum y = transform(s);
    const std::vector<ModeSums> bs = block_sums(y, r, m);
    for (int k = 0; k < m / 2; ++k) {
      ModeSums& e = epoch[k];
      e.ure = fold(e.ure, bs[k].ure, y.exp, &sat);
      e.uim = fold(e.uim, bs[k].uim, y.exp, &sat);
      e.vre = fold(e.vre, bs[k].vre, y.exp, &sat);
      e.vim = fold(e.vim, bs[k].vim, y.exp, &sat);
      e.s0 = fold(e.s0, bs[k].s0, y.exp, &sat);
      e.s1 = fold(e.s1, bs[k].s1, y.exp, &sat);
      e.s2 = fold(e.s2, bs[k].s2, y.exp, &sat);
    }
  }
  if (sat) error("NUM_CH %d: epoch sums saturated", m);

  std::vector<ModeEst> modes;
  for (int k = 0; k < m / 2; ++k) {
    const ModeEst e = solve_mode(epoch[k], kHoldLog2);
    const DoubleSolve d = solve_double(epoch[k]);
    if (e.held || !d.ok) error("NUM_CH %d mode %d held", m, k + 1);
    double tol_a = 0;
    double tol_b = 0;
    solve_tolerance(epoch[k], d, &tol_a, &tol_b);
    const double da = std::max(std::abs(e.are - std::ldexp(d.a.real(), 28)), std::abs(e.aim - std::ldexp(d.a.imag(), 28)));
    const double db = std::max(std::abs(e.bre - std::ldexp(d.beta.real(), 34)), std::abs(e.bim - std::ldexp(d.beta.imag(), 34)));
    if (da > tol_a || db > tol_b)
      error("NUM_CH %d mode %d: integer solve off the double solve by %.1f, %.1f (tolerance %.1f, %.1f)", m, k + 1, da,
            db, tol_a, tol_b);
    modes.push_back(e);
  }
  std::vector<int64_t> ge(m), te(m);
  channel_estimates(modes, m, ge.data(), te.data());

  double gmean = 0;
  double tmean = 0;
  for (int c = 0; c < m; ++c) {
    gmean += gain[c] / m;
    tmean += skew[c] / m;
  }
  std::vector<cplx> ref_a(m / 2);
  std::vector<cplx> ref_b(m / 2);
  for (int k = 0; k < m / 2; ++k) {
    const std::vector<double>& t = ref_sums[k];
    const double det = t[4] * t[6] - t[5] * t[5];
    const cplx u(t[0], t[1]);
    const cplx v(t[2], t[3]);
    ref_a[k] = (t[6] * u - t[5] * v) / det;
    ref_b[k] = (t[4] * v - t[5] * u) / det * cplx(0, -kNb / (2 * kPi));
  }

  double worst_g = 0;
  double worst_t = 0;
  double ref_g = 0;
  double ref_t = 0;
  for (int c = 0; c < m; ++c) {
    const double gerr = ge[c] / std::ldexp(1.0, 28) - (gain[c] - gmean);
    const double terr = te[c] / std::ldexp(1.0, 26) - (skew[c] - tmean);
    worst_g = std::max(worst_g, std::abs(gerr));
    worst_t = std::max(worst_t, std::abs(terr));
    double gref = 0;
    double tref = 0;
    for (int k = 1; k <= m / 2; ++k) {
      const double mult = k < m / 2 ? 2 : 1;
      const cplx rot = std::polar(1.0, 2 * kPi * k * c / m);
      gref += mult * (ref_a[k - 1] * rot).real();
      tref += mult * (ref_b[k - 1] * rot).real();
    }
    ref_g = std::max(ref_g, std::abs(gref - (gain[c] - gmean)));
    ref_t = std::max(ref_t, std::abs(tref - (skew[c] - tmean)));
  }
  // stated tolerances, against a spread of +-2e-3: the double chain within 5e-5 of gain and
  // of a sample period, the integer chain within 4e-4 of gain and 1e-4 of a sample period
  std::printf("  NUM_CH %d: worst gain error %.2e, skew error %.2e sample; double chain %.2e, %.2e\n", m, worst_g,
              worst_t, ref_g, ref_t);
  if (ref_g > 5e-5 || ref_t > 5e-5) error("NUM_CH %d: double chain off the known mismatch", m);
  if (worst_g > 4e-4 || worst_t > 1e-4) error("NUM_CH %d: estimates off the known mismatch", m);
  return errors == 0;
}

bool case_recover_4() { return recover(4); }
bool case_recover_8() { return recover(8); }
bool case_recover_16() { return recover(16); }

// beat tables, line, products, sums and row

// a table of the generated RTL package, empty when the package or the table is missing
std::vector<long> package_table(const char* name) {
  std::vector<long> out;
  FILE* f = std::fopen(TIC_TABLES_PKG, "r");
  if (!f) return out;
  std::string text;
  char buf[4096];
  size_t n = 0;
  while ((n = std::fread(buf, 1, sizeof buf, f)) > 0) text.append(buf, n);
  std::fclose(f);
  size_t at = text.find(std::string(name) + "[");
  if (at == std::string::npos) return out;
  at = text.find("'{", at);
  const size_t end = text.find("};", at);
  for (size_t i = text.find("'d", at); i < end; i = text.find("'d", i + 2))
    out.push_back(std::strtol(text.c_str() + i + 2, nullptr, 10));
  return out;
}

struct PkgTables {
  std::vector<long> thr, rn, ri;
  bool ok = false;
};

const PkgTables& pkg() {
  static PkgTables t = [] {
    PkgTables p;
    p.thr = package_table("EST_BEAT_THR");
    p.rn = package_table("EST_BEAT_RN");
    p.ri = package_table("EST_BEAT_RI");
    p.ok = p.thr.size() == kBeatThr && p.rn.size() == kBeatRn && p.ri.size() == kBeatRi;
    return p;
  }();
  return t;
}

bool near_tie(double v) { return std::abs(v - std::floor(v) - 0.5) < 1e-6; }

bool case_beat_tables() {
  const PkgTables& t = pkg();
  if (!t.ok) {
    error("tables of %s not read (%zu, %zu, %zu entries)", TIC_TABLES_PKG, t.thr.size(), t.rn.size(), t.ri.size());
    return false;
  }
  const double r0 = kernel(0.0);
  for (int i = 0; i < kBeatThr; ++i) {
    const double x = (i + 0.5) / 64;
    const double v = 65536.0 * std::pow(kernel(1 + x) / kernel(1 - x), 2);
    if (near_tie(v)) error("THR[%d] near a tie, %.8f", i, v);
    if (beat_thr(i) != t.thr[i] || std::abs(beat_thr(i) - v) > 0.5) error("THR[%d] %d, package %ld, %.3f", i, beat_thr(i), t.thr[i], v);
    if (i > 0 && beat_thr(i) >= beat_thr(i - 1)) error("THR not falling at %d", i);
  }
  for (int i = 0; i < kBeatRn; ++i) {
    const double v = 32768.0 * kernel(i / 64.0) / r0;
    if (near_tie(v)) error("RN[%d] near a tie", i);
    if (beat_rn(i) != t.rn[i] || std::abs(beat_rn(i) - v) > 0.5) error("RN[%d] %d, package %ld", i, beat_rn(i), t.rn[i]);
  }
  for (int i = 0; i < kBeatRi; ++i) {
    const double v = 2048.0 * r0 / kernel(i / 64.0);
    if (near_tie(v)) error("RI[%d] near a tie", i);
    if (beat_ri(i) != t.ri[i] || std::abs(beat_ri(i) - v) > 0.5) error("RI[%d] %d, package %ld", i, beat_ri(i), t.ri[i]);
    if (i > 0 && beat_ri(i) < beat_ri(i - 1)) error("RI not rising at %d", i);
  }

  // D(x) exp(j pi x) is R(x) but for the unpaired win[0]
  for (double x = -3.0; x <= 3.0; x += 0.0625) {
    cplx d = 0;
    for (int n = 0; n < kNb; ++n) d += static_cast<double>(window(n)) * std::polar(1.0, -2 * kPi * x * n / kNb);
    const cplx want(kernel(x), window(0) * std::sin(kPi * x));
    if (std::abs(d * std::polar(1.0, kPi * x) - want) > 1e-6 * kernel(0.0)) error("D(%.4f) off R", x);
  }
  // F fits 20 bits
  const long top = (t.rn[0] * t.ri[kBeatRi - 1] + 512) >> 10;
  if (top >= (1L << 20)) error("largest F %ld does not fit 20 bits", top);
  std::printf("  THR %ld .. %ld, RN %ld .. %ld, RI %ld .. %ld, largest F %ld\n", t.thr[0], t.thr[31], t.rn[0],
              t.rn[32], t.ri[0], t.ri[160], top);
  return errors == 0;
}

// the beat line of the specification with the package's tables
BeatCtx ref_beat_line(const uint64_t p[256], int m) {
  const PkgTables& t = pkg();
  BeatCtx ctx;
  int b = -1;
  for (int f = 4; f <= 252; ++f)
    if (!masked(f, m) && (b < 0 || p[f] > p[b])) b = f;
  if (b < 0) return ctx;
  for (int f = b - 3; f <= b + 3; ++f)
    if (masked(f, m)) return ctx;
  using u128 = unsigned __int128;
  if (!(p[b] > p[b - 1] && p[b] >= p[b + 1])) return ctx;
  if (u128{p[b]} < u128{p[b - 3]} * 64 || u128{p[b]} < u128{p[b + 3]} * 64) return ctx;
  const bool up = p[b + 1] >= p[b - 1];
  const u128 lo = up ? p[b - 1] : p[b + 1];
  const u128 hi = up ? p[b + 1] : p[b - 1];
  const u128 rho = hi == 0 ? 65535 : std::min<u128>(65535, (lo << 16) / hi);
  int x = 0;
  for (long v : t.thr) x += rho < static_cast<u128>(v) ? 1 : 0;
  if (!up) x = -x;
  const int spacing = 512 / m;
  const int fq = 64 * b + x;
  int mult = 0;
  for (int j = 1; j < m; ++j)
    if (std::abs(2 * fq - 64 * spacing * j) < std::abs(2 * fq - 64 * spacing * mult)) mult = j;
  const int e = 2 * fq - 64 * spacing * mult;
  if (mult % 2 == 0 || std::abs(e) > 128) return ctx;
  ctx.valid = true;
  ctx.bin = b;
  ctx.mirror = 2 * mult > m;
  ctx.mode = ctx.mirror ? m - mult : mult;
  ctx.freq = fq;
  ctx.factor = (t.rn[std::abs(x)] * t.ri[std::abs(e - x)] + 512) >> 10;
  return ctx;
}

bool same_ctx(const BeatCtx& a, const BeatCtx& b) {
  if (a.valid != b.valid) return false;
  return !a.valid || (a.bin == b.bin && a.mode == b.mode && a.mirror == b.mirror && a.freq == b.freq &&
                      a.factor == b.factor);
}

// P of a tone at f1 bins over a floor
void tone_power(uint64_t p[256], double f1, double peak, double floor_level) {
  const double r0 = kernel(0.0);
  for (int f = 0; f < 256; ++f) {
    const double k = kernel(f - f1) / r0;
    const double k2 = kernel(f + f1) / r0;
    p[f] = static_cast<uint64_t>(peak * (k * k + k2 * k2) + floor_level * uniform(0.5, 1.5));
  }
}

bool case_beat_line() {
  if (!pkg().ok) {
    error("package tables not read");
    return false;
  }
  int taken = 0;
  double worst_freq = 0;
  double worst_factor = 0;
  for (int m : {4, 8, 16}) {
    const int spacing = 512 / m;
    for (int trial = 0; trial < 3000; ++trial) {
      // a tone within 3 bins of an odd multiple of L / 2, or anywhere
      double f1;
      if (trial % 3 != 2) {
        const int odd = 2 * static_cast<int>(rng() % (m / 2 < 1 ? 1 : m / 2)) + 1;
        f1 = odd * spacing / 2.0 + uniform(-1.5, 1.5);
      } else {
        f1 = uniform(5, 250);
      }
      uint64_t p[256];
      const double peak = std::ldexp(1.0, 20 + static_cast<int>(rng() % 27));
      tone_power(p, f1, peak, peak * uniform(0, 1e-7));
      BeatLine seen;
      const BeatCtx got = beat_line(p, m, &seen);
      const BeatCtx want = ref_beat_line(p, m);
      if (!same_ctx(got, want))
        error("NUM_CH %d f1 %.4f: line %d b %d k %d mi %d fq %d F %lld, reference %d b %d k %d mi %d fq %d F %lld", m, f1,
              got.valid, got.bin, got.mode, got.mirror, got.freq, static_cast<long long>(got.factor), want.valid,
              want.bin, want.mode, want.mirror, want.freq, static_cast<long long>(want.factor));
      if (!seen.line) continue;
      // the fraction within half a step of the tone, and F against the kernel
      const double err = std::abs(kBeatFrac * (seen.bin + seen.frac / 64.0) - kBeatFrac * f1);
      worst_freq = std::max(worst_freq, err);
      if (err > 0.52) error("NUM_CH %d f1 %.4f: fq %d off by %.2f of 1/64 bin", m, f1, kBeatFrac * seen.bin + seen.frac, err);
      const double two_f1 = 2 * (seen.bin + seen.frac / 64.0);
      const int mult = static_cast<int>(std::floor(two_f1 / spacing + 0.5));
      const bool odd = mult % 2 == 1 && std::abs(two_f1 - mult * spacing) <= 2.0;
      if (got.valid != odd) error("NUM_CH %d f1 %.4f: taken %d", m, f1, got.valid);
      if (!got.valid) continue;
      ++taken;
      const double x = seen.frac / 64.0;
      const double e = seen.offset / 64.0;
      const double want_f = 65536.0 * kernel(x) / kernel(e - x);
      worst_factor = std::max(worst_factor, std::abs(got.factor - want_f) / want_f);
      if (std::abs(got.factor - want_f) > 4e-4 * want_f + 1) error("F %lld, kernel %.1f", static_cast<long long>(got.factor), want_f);
      if (got.mode < 1 || 2 * got.mode >= m || (got.mirror ? m - got.mode : got.mode) != mult)
        error("NUM_CH %d f1 %.4f: mode %d mirror %d for m %d", m, f1, got.mode, got.mirror, mult);
    }
  }

  // edges of the rules on a peak at bin 96, NUM_CH 8
  auto base = [](uint64_t p[256]) {
    for (int f = 0; f < 256; ++f) p[f] = 1000;
    p[95] = 500000;
    p[96] = 1000000;
    p[97] = 600000;
    p[93] = 15625;
    p[99] = 15625;
  };
  struct Edge {
    const char* what;
    std::function<void(uint64_t*)> change;
    int bin;
    bool line;
  };
  const Edge edges[] = {
      {"plain", [](uint64_t*) {}, 96, true},
      {"rise one short below", [](uint64_t* p) { p[93] = 15626; }, 96, false},
      {"rise one short above", [](uint64_t* p) { p[99] = 15626; }, 96, false},
      {"equal upper neighbour", [](uint64_t* p) { p[97] = 1000000; }, 96, true},
      {"equal lower neighbour, the lower bin is the line", [](uint64_t* p) { p[95] = 1000000; }, 95, true},
      {"equal lower neighbour that is no peak", [](uint64_t* p) { p[95] = 1000000; p[94] = 1000000; }, 94, false},
      {"larger bin at 253", [](uint64_t* p) { p[253] = 1u << 30; }, 96, true},
      {"larger bin at 3", [](uint64_t* p) { p[3] = 1u << 30; }, 96, true},
      {"larger bin at 252, next to a mask", [](uint64_t* p) { p[252] = 1u << 30; }, 252, false},
      {"tie at 160, the lower bin kept", [](uint64_t* p) { p[160] = 1000000; }, 96, true},
      {"tie at 40, the lower bin taken", [](uint64_t* p) { p[40] = 1000000; }, 40, true},
      {"both neighbours zero", [](uint64_t* p) { p[97] = 0; p[95] = 0; }, 96, true},
  };
  for (const Edge& edge : edges) {
    uint64_t p[256];
    base(p);
    edge.change(p);
    BeatLine seen;
    const BeatCtx got = beat_line(p, 8, &seen);
    if (seen.bin != edge.bin || seen.line != edge.line || !same_ctx(got, ref_beat_line(p, 8)))
      error("%s: bin %d line %d, expected %d %d", edge.what, seen.bin, seen.line, edge.bin, edge.line);
  }
  // a peak next to a masked bin forms no line: bin 66 at NUM_CH 8 has 64 .. 66 masked below it
  {
    uint64_t p[256];
    for (int f = 0; f < 256; ++f) p[f] = 10;
    p[68] = 1000000;
    p[67] = 100;
    p[69] = 100;
    BeatLine seen;
    beat_line(p, 8, &seen);
    if (seen.bin != 68 || seen.line) error("peak three bins from a mask: bin %d line %d", seen.bin, seen.line);
  }
  std::printf("  %d lines taken, fq within %.3f of 1/64 bin, F within %.2e of the kernel\n", taken, worst_freq, worst_factor);
  return errors == 0;
}

bool case_beat_sums() {
  using i128 = __int128;
  auto clamp = [](i128 v, bool* sat) {
    const i128 hi = INT64_MAX;
    const i128 lo = INT64_MIN;
    if (v > hi || v < lo) *sat = true;
    return static_cast<int64_t>(v > hi ? hi : (v < lo ? lo : v));
  };
  for (int trial = 0; trial < 20000; ++trial) {
    Spectrum y = random_spectrum(trial < 100 ? 19778 : 1 + static_cast<int>(rng() % 19778));
    BeatCtx ctx;
    ctx.valid = trial % 50 != 0;
    ctx.bin = 4 + static_cast<int>(rng() % 249);
    const BeatBlock blk = beat_products(y, ctx);
    if (blk.valid != ctx.valid) error("beat values without a context");
    if (!blk.valid) continue;
    const int64_t re = y.re[ctx.bin];
    const int64_t im = y.im[ctx.bin];
    const long double pre = static_cast<long double>(re) * re - static_cast<long double>(im) * im;
    const long double pim = 2.0L * re * im;
    const long double q = static_cast<long double>(re) * re + static_cast<long double>(im) * im;
    if (blk.pre != pre || blk.pim != pim || blk.q != q) error("products of %ld %+ldj", static_cast<long>(re), static_cast<long>(im));
    if (blk.tre != std::floor(pre * q / 65536.0L) || blk.tim != std::floor(pim * q / 65536.0L)) error("tre or tim");
    if (blk.tq != std::floor(q * q / 65536.0L) || blk.tq >= (int64_t{1} << 44)) error("tq");
    if (q >= std::ldexp(1.0L, 30) || std::abs(pre) >= std::ldexp(1.0L, 30) || std::abs(pim) >= std::ldexp(1.0L, 30) ||
        std::abs(static_cast<long double>(blk.tre)) >= std::ldexp(1.0L, 44))
      error("products beyond their widths");

    // one add at a random exponent step onto random sums
    BeatSums acc;
    const int shift = static_cast<int>(rng() % 64);
    acc.pre = static_cast<int64_t>(rng()) >> shift;
    acc.pim = static_cast<int64_t>(rng()) >> shift;
    acc.q = static_cast<int64_t>(rng() >> 1) >> shift;
    acc.tre = static_cast<int64_t>(rng()) >> shift;
    acc.tim = static_cast<int64_t>(rng()) >> shift;
    acc.tq = static_cast<int64_t>(rng() >> 1) >> shift;
    acc.n = trial % 7 == 0 ? 65535 : static_cast<uint32_t>(rng() % 65535);
    const int de = static_cast<int>(rng() % 11) - 5;
    BeatSums want = acc;
    bool sat_want = false;
    auto scaled = [](int64_t v, int k) {
      return k >= 0 ? static_cast<i128>(v) * (i128{1} << k) : (static_cast<i128>(v) >> -k);
    };
    const bool adds = de >= -3 && de <= 3;
    if (adds) {
      want.pre = clamp(i128{acc.pre} + scaled(blk.pre, 2 * de), &sat_want);
      want.pim = clamp(i128{acc.pim} + scaled(blk.pim, 2 * de), &sat_want);
      want.q = clamp(i128{acc.q} + scaled(blk.q, 2 * de), &sat_want);
      want.tre = clamp(i128{acc.tre} + scaled(blk.tre, 4 * de), &sat_want);
      want.tim = clamp(i128{acc.tim} + scaled(blk.tim, 4 * de), &sat_want);
      want.tq = clamp(i128{acc.tq} + scaled(blk.tq, 4 * de), &sat_want);
      want.n = std::min<uint32_t>(65535, acc.n + 1);
    }
    bool sat = false;
    const bool added = beat_add(acc, blk, de, &sat);
    if (added != adds || sat != sat_want || acc.pre != want.pre || acc.pim != want.pim || acc.q != want.q ||
        acc.tre != want.tre || acc.tim != want.tim || acc.tq != want.tq || acc.n != want.n)
      error("beat add at dE %d: added %d sat %d", de, added, sat);

    // fold into epoch sums
    BeatSums epoch;
    epoch.pre = static_cast<int64_t>(rng());
    epoch.q = static_cast<int64_t>(rng() >> 1);
    epoch.tq = static_cast<int64_t>(rng() >> 1);
    epoch.n = static_cast<uint32_t>(rng() % 65536);
    BeatSums fold_want = epoch;
    bool fold_sat_want = false;
    fold_want.pre = clamp(i128{epoch.pre} + acc.pre, &fold_sat_want);
    fold_want.pim = clamp(i128{epoch.pim} + acc.pim, &fold_sat_want);
    fold_want.q = clamp(i128{epoch.q} + acc.q, &fold_sat_want);
    fold_want.tre = clamp(i128{epoch.tre} + acc.tre, &fold_sat_want);
    fold_want.tim = clamp(i128{epoch.tim} + acc.tim, &fold_sat_want);
    fold_want.tq = clamp(i128{epoch.tq} + acc.tq, &fold_sat_want);
    fold_want.n = std::min<uint32_t>(65535, epoch.n + acc.n);
    bool fold_sat = false;
    beat_fold(epoch, acc, &fold_sat);
    if (fold_sat != fold_sat_want || epoch.pre != fold_want.pre || epoch.pim != fold_want.pim || epoch.q != fold_want.q ||
        epoch.tre != fold_want.tre || epoch.tim != fold_want.tim || epoch.tq != fold_want.tq ||
        epoch.n != fold_want.n)
      error("beat fold");
  }
  return errors == 0;
}

// the steadiness test of the beat row for BQ > 0 and BTq >= 0, on unsigned 128 bits
bool ref_steady(const BeatSums& sums) {
  using u128 = unsigned __int128;
  auto lead = [](u128 x) {
    int r = -1;
    for (; x != 0; x >>= 1) ++r;
    return r;
  };
  if (sums.q <= 0 || sums.tq < 0) {
    error("steadiness asked for BQ %lld BTq %lld", static_cast<long long>(sums.q), static_cast<long long>(sums.tq));
    return false;
  }
  const int s = std::max(lead(static_cast<u128>(sums.q)) - 29, 0);
  const u128 q = static_cast<u128>(sums.q) >> s;
  const u128 tq = static_cast<u128>(sums.tq);
  const u128 u = 2 * s >= 16 ? tq >> (2 * s - 16) : tq << (16 - 2 * s);
  const int eu = std::max(lead(u | 1) - 30, 0);
  const u128 um = u >> eu;
  if (um >> 31 != 0) error("um %llu beyond 31 bits", static_cast<unsigned long long>(um));
  return ((8 * static_cast<u128>(sums.n) * um) << eu) < 9 * q * q;
}

// the beat row against a double evaluation of z = (n sum t - sum p sum q) / (sum q)^2 with
// sum t = 2^-16 sum p q, H = z F, and the row of the image at nu
bool case_beat_row() {
  double worst_z = 0;
  double worst_h = 0;
  int formed = 0;
  int unsteady = 0;
  for (int trial = 0; trial < 20000; ++trial) {
    const int m = 4 << (trial % 3);
    // sums of n blocks of a line of power q0 whose Y^2 carries a part z0 q0 that follows |Y|^2
    const int n = trial < 20 ? (trial < 10 ? 0 : 1) : 2 + static_cast<int>(rng() % (trial % 5 == 0 ? 65534 : 300));
    const double q0 = std::ldexp(uniform(1, 2), static_cast<int>(rng() % 36));
    const cplx z0(uniform(-0.3, 0.3), uniform(-0.3, 0.3));
    const double swing = uniform(0.01, 0.5);
    long double sp_re = 0, sp_im = 0, sq = 0, st_re = 0, st_im = 0, st_q = 0;
    const int draws = std::min(n, 200);
    for (int b = 0; b < draws; ++b) {
      const double phase = uniform(0, 2 * kPi);
      const double q = q0 * (1 + swing * std::cos(phase));
      const cplx p = q0 * std::polar(0.8, 2 * phase) + z0 * (q - q0) * 1.0;
      sp_re += p.real();
      sp_im += p.imag();
      sq += q;
      st_re += p.real() * q / 65536.0;
      st_im += p.imag() * q / 65536.0;
      st_q += q * q / 65536.0;
    }
    const long double scale = static_cast<long double>(n) / std::max(draws, 1);
    BeatSums sums;
    sums.n = static_cast<uint32_t>(n);
    const long double lim = 9.2e18L;
    auto fit = [&](long double v) { return static_cast<int64_t>(std::max(-lim, std::min(lim, v * scale))); };
    sums.pre = fit(sp_re);
    sums.pim = fit(sp_im);
    sums.q = fit(sq);
    sums.tre = fit(st_re);
    sums.tim = fit(st_im);
    sums.tq = fit(st_q);
    BeatCtx ctx;
    ctx.valid = trial % 97 != 0;
    ctx.mode = 1 + static_cast<int>(rng() % (m / 2 - 1 > 0 ? m / 2 - 1 : 1));
    ctx.mirror = rng() % 2 == 0;
    ctx.bin = 4 + static_cast<int>(rng() % 249);
    ctx.freq = 64 * ctx.bin + static_cast<int>(rng() % 65) - 32;
    ctx.factor = 30000 + static_cast<int64_t>(rng() % 900000);
    std::vector<ModeSums> modes(m / 2);
    for (ModeSums& ms : modes) {
      ms.ure = static_cast<int64_t>(rng()) >> 8;
      ms.uim = static_cast<int64_t>(rng()) >> 8;
      ms.vre = static_cast<int64_t>(rng()) >> 2;
      ms.vim = static_cast<int64_t>(rng()) >> 2;
      ms.s0 = static_cast<int64_t>(rng() >> (1 + rng() % 60));
      ms.s1 = static_cast<int64_t>(rng()) >> 4;
      ms.s2 = static_cast<int64_t>(rng() >> 1);
    }
    if (trial % 31 == 0) modes[ctx.mode - 1].s0 = -static_cast<int64_t>(rng() % 1000);
    const std::vector<ModeSums> before = modes;
    const BeatRow row = beat_row(sums, ctx, modes);
    const ModeSums& k0 = before[ctx.mode - 1];
    const bool ready = ctx.valid && sums.n >= 2 && sums.q > 0 && k0.s0 > 0;
    const bool want = ready && ref_steady(sums);
    unsteady += ready && !want;
    if (row.formed != want) {
      error("row formed %d, expected %d (n %u, q %lld, S0 %lld, tq %lld)", row.formed, want, sums.n,
            static_cast<long long>(sums.q), static_cast<long long>(k0.s0), static_cast<long long>(sums.tq));
      continue;
    }
    for (int k = 0; k < m / 2; ++k) {
      const ModeSums& a = modes[k];
      const ModeSums& b = before[k];
      const bool same = a.ure == b.ure && a.uim == b.uim && a.vre == b.vre && a.vim == b.vim && a.s0 == b.s0 &&
                        a.s1 == b.s1 && a.s2 == b.s2;
      if (same != (!row.formed || k != ctx.mode - 1)) error("mode %d changed %d", k + 1, !same);
    }
    if (!row.formed) continue;
    ++formed;

    // z from the exact sums, with the error of the truncated operands of the specification
    const long double bq = sums.q;
    const long double cre = static_cast<long double>(n) * sums.tre * 65536.0L - static_cast<long double>(sums.pre) * bq;
    const long double cim = static_cast<long double>(n) * sums.tim * 65536.0L - static_cast<long double>(sums.pim) * bq;
    const int s = std::max(0, 63 - __builtin_clzll(static_cast<uint64_t>(sums.q)) - 29);
    const long double unit = std::ldexp(1.0L, 2 * s);
    const long double tmax = std::max(std::abs(static_cast<long double>(sums.tre)), std::abs(static_cast<long double>(sums.tim))) * 65536.0L / unit;
    const long double et_unit = std::max(1.0L, tmax * std::ldexp(1.0L, -30));
    const long double pmax = std::max({std::abs(static_cast<long double>(sums.pre)), std::abs(static_cast<long double>(sums.pim)), 1.0L});
    const long double cov_err = (n * (et_unit + (s > 8 ? 1 : 0)) + bq / std::ldexp(1.0L, s) + pmax / std::ldexp(1.0L, s) + 1) * unit;
    const long double zre = cre / (bq * bq);
    const long double zim = cim / (bq * bq);
    const long double zmax = std::max(std::abs(zre), std::abs(zim));
    const long double tol_z = (cov_err / (bq * bq) + zmax * std::ldexp(1.0L, -21)) * std::ldexp(1.0L, 24) * 1.5L + 1.0L;
    const double ez = static_cast<double>(std::max(std::abs(row.zre - std::ldexp(zre, 24)), std::abs(row.zim - std::ldexp(zim, 24))));
    if (std::abs(std::ldexp(zre, 24)) < 2.1e9L && std::abs(std::ldexp(zim, 24)) < 2.1e9L) {
      worst_z = std::max(worst_z, ez / static_cast<double>(tol_z));
      if (ez > tol_z) error("z %lld %+lldj, double %.1Lf %+.1Lfj, tolerance %.1Lf", static_cast<long long>(row.zre),
                            static_cast<long long>(row.zim), std::ldexp(zre, 24), std::ldexp(zim, 24), tol_z);
    }

    // H, nu and the seven terms from the integer z
    const double hre = row.zre * static_cast<double>(ctx.factor) / 65536.0;
    const double him = (ctx.mirror ? -1 : 1) * row.zim * static_cast<double>(ctx.factor) / 65536.0;
    const double eh = std::max(std::abs(row.hre - std::clamp(hre, -2147483648.0, 2147483647.0)),
                               std::abs(row.him - std::clamp(him, -2147483648.0, 2147483647.0)));
    worst_h = std::max(worst_h, eh);
    if (eh > 0.5 + 1e-9) error("H %lld %+lldj, from z %.1f %+.1fj", static_cast<long long>(row.hre),
                                static_cast<long long>(row.him), hre, him);
    const int nu = ctx.mirror ? ctx.freq : -ctx.freq;
    if (row.nu != nu || row.mode != ctx.mode) error("row at nu %d mode %d", row.nu, row.mode);
    const long double w = k0.s0;
    const long double wrel = std::ldexp(1.0L, -29);
    const long double hv_re = std::clamp(std::floor(static_cast<long double>(nu) * row.hre / 64.0L + 0.5L), -2147483648.0L, 2147483647.0L);
    const long double hv_im = std::clamp(std::floor(static_cast<long double>(nu) * row.him / 64.0L + 0.5L), -2147483648.0L, 2147483647.0L);
    const long double want_d[7] = {w * row.hre / std::ldexp(1.0L, 24), w * row.him / std::ldexp(1.0L, 24),
                                   w * hv_re / std::ldexp(1.0L, 24),  w * hv_im / std::ldexp(1.0L, 24),
                                   w,                                 w * nu / 64.0L,
                                   w * nu * nu / 4096.0L};
    const int64_t got_d[7] = {row.delta.ure, row.delta.uim, row.delta.vre, row.delta.vim,
                              row.delta.s0,  row.delta.s1,  row.delta.s2};
    const int64_t* got_sum[7] = {&modes[ctx.mode - 1].ure, &modes[ctx.mode - 1].uim, &modes[ctx.mode - 1].vre,
                                 &modes[ctx.mode - 1].vim, &modes[ctx.mode - 1].s0,  &modes[ctx.mode - 1].s1,
                                 &modes[ctx.mode - 1].s2};
    const int64_t old_sum[7] = {k0.ure, k0.uim, k0.vre, k0.vim, k0.s0, k0.s1, k0.s2};
    for (int i = 0; i < 7; ++i) {
      const long double tol = std::abs(want_d[i]) * wrel + 1.0L;
      const long double exact = std::clamp(want_d[i], -9.2233720368547758e18L, 9.2233720368547758e18L);
      if (std::abs(got_d[i] - exact) > tol + std::abs(exact) * 1e-18L) error("row term %d %lld, double %.1Lf", i, static_cast<long long>(got_d[i]), want_d[i]);
      const long double sum = std::clamp(static_cast<long double>(old_sum[i]) + want_d[i], -9.2233720368547758e18L, 9.2233720368547758e18L);
      if (std::abs(*got_sum[i] - sum) > tol + std::abs(sum) * 1e-18L + 1024) error("sum %d after the row", i);
    }
  }
  std::printf("  %d rows and %d lines not steady, z within %.3f of its tolerance, H within %.3f of z F\n", formed,
              unsteady, worst_z, worst_h);
  return errors == 0;
}

// end to end: blocks of a tone near an odd multiple of L / 2 with the image of its mirror at a
// known H, the phase of the tone turning from block to block; the row's H must be that image
bool case_beat_image() {
  struct Case {
    int m;
    double f1;  // bins
  };
  const Case cases[] = {{8, 31.70}, {8, 32.50}, {8, 31.30}, {8, 159.72}, {8, 160.9}, {16, 15.70},
                        {16, 48.52}, {16, 79.72}, {16, 111.1}, {4, 63.72}, {4, 192.4}, {8, 95.62}};
  double worst = 0;
  for (const Case& c : cases) {
    const int spacing = kNb / c.m;
    const int mult = static_cast<int>(std::floor(2 * c.f1 / spacing + 0.5));
    const double e = 2 * c.f1 - mult * spacing;
    const cplx h = std::polar(uniform(0.004, 0.03), uniform(0, 2 * kPi));
    const int blocks = 96;
    uint64_t p[256] = {};
    std::vector<Spectrum> ys;
    for (int b = 0; b < blocks; ++b) {
      const double phase = 2 * kPi * (b + 0.37) / blocks;
      const cplx a = std::polar(1500.0, phase);
      int32_t s[kNb];
      for (int n = 0; n < kNb; ++n) {
        const cplx tone = a * std::polar(1.0, 2 * kPi * c.f1 * n / kNb);
        const cplx image = h * std::conj(a) * std::polar(1.0, 2 * kPi * (c.f1 - e) * n / kNb);
        s[n] = clip13(2.0 * (tone + image).real() + uniform(-0.5, 0.5));
      }
      ys.push_back(transform(s));
      power_add(p, ys.back());
    }
    BeatLine seen;
    const BeatCtx ctx = beat_line(p, c.m, &seen);
    if (!ctx.valid) {
      error("NUM_CH %d f1 %.2f: no beat line (bin %d line %d m %d e %d)", c.m, c.f1, seen.bin, seen.line,
            seen.multiple, seen.offset);
      continue;
    }
    BeatSums sums;
    bool er_set = false;
    int er = 0;
    bool sat = false;
    for (const Spectrum& y : ys) {
      if (!er_set) {
        er = y.exp;
        er_set = true;
      }
      beat_add(sums, beat_products(y, ctx), y.exp - er, &sat);
    }
    std::vector<ModeSums> modes(c.m / 2);
    modes[ctx.mode - 1].s0 = int64_t{1} << 40;
    const BeatRow row = beat_row(sums, ctx, modes);
    const cplx want = ctx.mirror ? std::conj(h) : h;
    const cplx got(std::ldexp(static_cast<double>(row.hre), -24), std::ldexp(static_cast<double>(row.him), -24));
    const double err = std::abs(got - want) / std::abs(h);
    worst = std::max(worst, err);
    std::printf("  NUM_CH %d f1 %.2f: mode %d%s, e %.2f bins, |H| %.4f, error %.1f%%, blocks %u\n", c.m, c.f1,
                ctx.mode, ctx.mirror ? " mirrored" : "", e, std::abs(h), 100 * err, sums.n);
    if (!row.formed || sat || err > 0.08) error("NUM_CH %d f1 %.2f: H off by %.1f%%", c.m, c.f1, 100 * err);
    const int nu = ctx.mirror ? ctx.freq : -ctx.freq;
    if (ctx.mode != (ctx.mirror ? c.m - mult : mult) || row.nu != nu || std::abs(std::abs(nu) / 64.0 - c.f1) > 0.02)
      error("NUM_CH %d f1 %.2f: mode %d nu %d", c.m, c.f1, ctx.mode, row.nu);
  }
  std::printf("  worst image error %.1f%%\n", 100 * worst);
  return errors == 0;
}

// the steadiness test: the sums of a steady tone with its image form the row and those of a
// complex Gaussian Y(b) do not, BN sum q^2 / (sum q)^2 against 9/8 in double; on sums of every
// scale the model holds the line steady up to exactly the last BTq where the test on 128 bits
// holds, and the modes do not change without the row
bool case_beat_steady() {
  std::normal_distribution<double> gauss(0.0, 1.0);
  double tone_worst = 0;
  double noise_least = 1e9;
  int tones = 0;
  int noises = 0;
  for (int trial = 0; trial < 400; ++trial) {
    const bool tone = trial % 2 == 0;
    const int m = 4 << (trial % 3);
    BeatCtx ctx;
    ctx.valid = true;
    ctx.bin = 4 + static_cast<int>(rng() % 249);
    ctx.mode = 1 + static_cast<int>(rng() % (m / 2));
    ctx.mirror = rng() % 2 == 0;
    ctx.freq = 64 * ctx.bin + static_cast<int>(rng() % 65) - 32;
    ctx.factor = 30000 + static_cast<int64_t>(rng() % 900000);
    const cplx h = std::polar(uniform(0.0, 0.03), uniform(0, 2 * kPi));
    const double level = std::ldexp(1.0, 8 + static_cast<int>(rng() % 3));
    const int blocks = 64 + static_cast<int>(rng() % 1000);
    BeatSums sums;
    bool sat = false;
    long double sq = 0, sq2 = 0;
    for (int b = 0; b < blocks; ++b) {
      const int de = static_cast<int>(rng() % 7) - 3;
      const double scale = level * std::ldexp(1.0, -de);
      cplx y;
      if (tone) {
        const cplx a = std::polar(scale, uniform(0, 2 * kPi));
        y = a + h * std::conj(a);
      } else {
        y = cplx(scale * gauss(rng), scale * gauss(rng)) / std::sqrt(2.0);
      }
      Spectrum spec{};
      spec.re[ctx.bin] = static_cast<int32_t>(std::clamp(std::round(y.real()), -32767.0, 32767.0));
      spec.im[ctx.bin] = static_cast<int32_t>(std::clamp(std::round(y.imag()), -32767.0, 32767.0));
      const BeatBlock blk = beat_products(spec, ctx);
      const long double q = std::ldexp(static_cast<long double>(blk.q), 2 * de);
      sq += q;
      sq2 += q * q;
      beat_add(sums, blk, de, &sat);
    }
    std::vector<ModeSums> modes(m / 2);
    for (ModeSums& ms : modes) ms.s0 = static_cast<int64_t>(rng() >> (2 + rng() % 40)) + 1;
    const std::vector<ModeSums> before = modes;
    const BeatRow row = beat_row(sums, ctx, modes);
    const double ratio = static_cast<double>(blocks * sq2 / (sq * sq));
    if (sat) error("beat sums saturated");
    if (tone) {
      tone_worst = std::max(tone_worst, ratio);
      ++tones;
    } else {
      noise_least = std::min(noise_least, ratio);
      ++noises;
    }
    const bool want = ratio < 9.0 / 8.0;
    if (want != tone || row.steady != tone || row.formed != tone || ref_steady(sums) != tone)
      error("%s: ratio %.4f, steady %d, formed %d", tone ? "tone" : "noise", ratio, row.steady, row.formed);
    if (!tone) {
      const ModeSums& a = modes[ctx.mode - 1];
      const ModeSums& b = before[ctx.mode - 1];
      if (a.ure != b.ure || a.uim != b.uim || a.vre != b.vre || a.vim != b.vim || a.s0 != b.s0 || a.s1 != b.s1 ||
          a.s2 != b.s2)
        error("a mode moved without the row");
    }
  }

  // the last steady BTq by bisection on the reference, the model checked on either side of it;
  // every tenth BN is 2^j under q' = odd 2^17 at s = 8, where 9 q' q' / (8 BN) is a whole u and
  // the next BTq after the last steady one ties the two sides
  int edges = 0;
  int eu_zero = 0;
  int ties = 0;
  for (int trial = 0; trial < 20000; ++trial) {
    BeatSums sums;
    sums.n = trial % 5 == 0 ? 2 + static_cast<uint32_t>(rng() % 30) : 2 + static_cast<uint32_t>(rng() % 65534);
    sums.q = static_cast<int64_t>((rng() >> 1) >> (rng() % 63)) | 1;
    const bool tie = trial % 10 == 0;
    int64_t tie_tq = 0;
    if (tie) {
      const int j = 1 + static_cast<int>(rng() % 15);
      const int64_t odd = (int64_t{1} << 12) + 2 * static_cast<int64_t>(rng() % 2048) + 1;
      sums.n = 1u << j;
      sums.q = (odd << 25) | static_cast<int64_t>(rng() % 256);
      tie_tq = 9 * odd * odd << (31 - j);
    }
    BeatCtx ctx;
    ctx.valid = true;
    ctx.bin = 100;
    ctx.mode = 1;
    ctx.freq = 6400;
    ctx.factor = 65536;
    auto steady_at = [&](int64_t tq) {
      BeatSums at = sums;
      at.tq = tq;
      return ref_steady(at);
    };
    int64_t lo = 0;
    int64_t hi = INT64_MAX;
    if (!steady_at(lo)) error("BTq 0 is not steady");
    if (steady_at(hi)) {
      lo = hi;
    } else {
      while (hi - lo > 1) {
        const int64_t mid = lo + (hi - lo) / 2;
        (steady_at(mid) ? lo : hi) = mid;
      }
    }
    if (tie) {
      if (lo != tie_tq - 1) error("n %u BQ %lld: last steady BTq %lld, tie at %lld", sums.n, static_cast<long long>(sums.q),
                                  static_cast<long long>(lo), static_cast<long long>(tie_tq));
      ++ties;
    }
    const int64_t picks[4] = {lo, lo == INT64_MAX ? lo : lo + 1, lo > 0 ? lo - 1 : 0,
                              static_cast<int64_t>(rng() >> 1) >> (rng() % 63)};
    for (int i = 0; i < 4; ++i) {
      sums.tq = picks[i];
      std::vector<ModeSums> modes(1);
      modes[0].s0 = int64_t{1} << 30;
      const BeatRow row = beat_row(sums, ctx, modes);
      const bool want = i < 3 ? picks[i] <= lo : ref_steady(sums);
      if (row.steady != want || row.formed != want || ref_steady(sums) != want)
        error("n %u BQ %lld BTq %lld: steady %d formed %d, last steady BTq %lld", sums.n,
              static_cast<long long>(sums.q), static_cast<long long>(sums.tq), row.steady, row.formed,
              static_cast<long long>(lo));
    }
    if (lo < INT64_MAX) {
      ++edges;
      const int s = std::max(63 - __builtin_clzll(static_cast<uint64_t>(sums.q)) - 29, 0);
      const unsigned __int128 u = 2 * s >= 16 ? static_cast<unsigned __int128>(lo) >> (2 * s - 16)
                                              : static_cast<unsigned __int128>(lo) << (16 - 2 * s);
      eu_zero += u >> 31 == 0;
    }
  }
  if (edges < 10000 || eu_zero < 1000 || edges - eu_zero < 1000 || ties < 1000)
    error("%d sums with a steady limit, %d of them at eu = 0 and %d at a tie", edges, eu_zero, ties);
  if (tones < 100 || noises < 100 || tone_worst >= 1.0625 || noise_least <= 1.25)
    error("tone ratio up to %.4f, noise ratio down to %.4f", tone_worst, noise_least);
  std::printf("  BN sum q^2 / (sum q)^2 up to %.4f over %d tones and down to %.4f over %d noise bins, %d limits, "
              "%d at eu = 0 and %d at a tie\n",
              tone_worst, tones, noise_least, noises, edges, eu_zero, ties);
  return errors == 0;
}


// control of the spectral path on a scripted stream of word slots

uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

// slots count from the first window start; windows start at multiples of window_len
struct Script {
  int num_ch = 8;
  double tone = 0.0;  // a lone tone in cycles per sample instead of the two-tone signal
  bool tone_steps = false;  // the lone tone 30 dB down in every other stretch of 20,480 slots
  uint64_t window_len = 8192;
  uint64_t verdict_delay = 300;
  bool verdict_after_pass = false;  // in the slot after the pass of the capture before the window
  uint64_t qual_delay = 40;  // block verdict after the block's last slot
  int est_log2 = 3;
  int cold_log2 = 3;
  int cold_verdicts = 0;  // verdicts given with the cold flag after the first epoch end
  uint64_t reject_slot = UINT64_MAX;     // a word the gate refuses as invalid
  uint64_t tone_slot = UINT64_MAX;       // a word the gate refuses for a tone
  uint64_t bypass_slot = UINT64_MAX;     // a bypass word
  uint64_t ovr_slot = UINT64_MAX;        // a word with an overrange flag
  uint64_t quiet_sub = UINT64_MAX;       // a sub-block of 8 slots below POW_MIN
  uint64_t blind_block = UINT64_MAX;     // a qualifier block that fails
  uint64_t restart_window = UINT64_MAX;  // window whose start is a restart
  uint64_t ineligible_window = UINT64_MAX;
};

uint64_t qual_len(const Script& sc) { return 16 * static_cast<uint64_t>(sc.num_ch); }

// the sample of one lane of one slot, a function of the slot so that a block can be rebuilt
int32_t sample_at(const Script& sc, uint64_t slot, int lane) {
  const double t = static_cast<double>(slot * 16 + lane);
  const double noise = static_cast<double>(static_cast<int>(mix(slot * 16 + lane) % 201) - 100);
  if (sc.tone > 0) {
    const double amplitude = sc.tone_steps && slot / 20480 % 2 == 1 ? 95.0 : 3000.0;
    return clip13(amplitude * std::cos(2 * kPi * sc.tone * t + 0.4) + noise);
  }
  const double v = 1500.0 * std::cos(2 * kPi * 0.31 * t) +
                   700.0 * std::cos(2 * kPi * 0.137 * t + 1.0) + noise;
  return clip13(v);
}

// capture slot of a period: a 16-bit Galois LFSR with taps 0xB400, 1 in period 0 and eight
// steps per period, picks 512 + 8 r, moved back to stay in its qualifier block
uint64_t spec_capture(uint64_t period, int num_ch) {
  static std::vector<uint16_t> states(1, 1);
  while (states.size() <= period) {
    uint16_t lf = states.back();
    for (int i = 0; i < 8; ++i) lf = static_cast<uint16_t>((lf >> 1) ^ (lf & 1 ? 0xB400 : 0));
    states.push_back(lf);
  }
  const uint64_t a = 512 + 8 * (states[period] % 32);
  const uint64_t qual = 16 * static_cast<uint64_t>(num_ch);
  const uint64_t top = a / qual * qual + qual - 32;
  return 1024 * period + (a < top ? a : top);
}

// T_pass as the specification tabulates it
uint64_t spec_pass_slots(int num_ch) { return num_ch == 4 ? 503 : num_ch == 8 ? 483 : 443; }

// the verdict on the window before the one starting in slot start
uint64_t verdict_delay(const Script& sc, uint64_t start) {
  if (!sc.verdict_after_pass) return sc.verdict_delay;
  return spec_capture(start / 1024 - 1, sc.num_ch) + 1024 + spec_pass_slots(sc.num_ch) - start;
}

bool bad_word(const Script& sc, uint64_t t) {
  return t == sc.reject_slot || t == sc.bypass_slot || t == sc.ovr_slot || t / 8 == sc.quiet_sub;
}

tic::StatsEvent word_at(const Script& sc, uint64_t t) {
  tic::StatsEvent e;
  e.block = t / qual_len(sc);
  e.wstart = t % sc.window_len == 0;
  e.restart = e.wstart && t / sc.window_len == sc.restart_window;
  e.valid = true;
  e.accepted = t != sc.reject_slot && t != sc.tone_slot;
  e.tone_gated = t == sc.tone_slot;
  e.quiet = t / 8 == sc.quiet_sub;
  e.bypass = t == sc.bypass_slot;
  e.ovr = t == sc.ovr_slot ? 0x0100 : 0;
  for (int l = 0; l < 16; ++l) e.s[l] = static_cast<int16_t>(sample_at(sc, t, l));
  return e;
}

void block_at(const Script& sc, uint64_t capture, int32_t s[kNb]) {
  for (int w = 0; w < 32; ++w) {
    for (int l = 0; l < 16; ++l) s[w * 16 + l] = sample_at(sc, capture + w, l);
  }
}

struct Verdict {
  uint64_t slot;
  bool eligible;
  bool cold;
  bool ends;
};

// drives the path and keeps what it reported at every verdict
std::vector<Verdict> run_path(const Script& sc, uint64_t slots, tic::SpectralPath& sp) {
  std::vector<Verdict> out;
  tic::EstCfg cfg;
  cfg.est_log2 = sc.est_log2;
  cfg.est_cold_log2 = sc.cold_log2;
  cfg.floor_log2 = kFloorLog2;
  int ends = 0;
  for (uint64_t t = 0; t < slots; ++t) {
    sp.push(word_at(sc, t));
    const uint64_t q = qual_len(sc);
    if (t >= q - 1 + sc.qual_delay && (t - sc.qual_delay + 1) % q == 0) {
      tic::StatsEvent b;
      b.block_end = true;
      b.block = (t - sc.qual_delay + 1) / q - 1;
      b.pass = b.block != sc.blind_block;
      sp.push(b);
    }
    if (t > sc.window_len && t % sc.window_len == verdict_delay(sc, t / sc.window_len * sc.window_len)) {
      const uint64_t judged = t / sc.window_len - 1;
      const bool eligible = judged != sc.ineligible_window;
      const bool cold = ends >= 1 && ends <= sc.cold_verdicts;
      const tic::EpochInput e = sp.verdict(t, eligible, cold, cfg);
      out.push_back(Verdict{t, eligible, cold, e.ends});
      if (e.ends) ++ends;
    }
    sp.advance(t + 1);
  }
  if (sp.late_verdicts != 0) error("%llu verdicts came before their words", static_cast<unsigned long long>(sp.late_verdicts));
  return out;
}

// timeline of the specification: a capture in every period of 1,024 slots, its pass 1,024
// slots after it, its completion 2,112 slots after it
constexpr uint64_t kPeriod = 1024;
constexpr uint64_t kCompletion = 2112;

// T_form as the specification tabulates it
uint64_t spec_form_slots(int num_ch) { return num_ch == 4 ? 1416 : num_ch == 8 ? 1340 : 1236; }

// independent bookkeeping of the same script from the timeline and epoch rules
bool check_path(const Script& sc, uint64_t slots, const tic::SpectralPath& sp,
                const std::vector<Verdict>& verdicts) {
  const uint64_t W = sc.window_len;
  const int modes = sc.num_ch / 2;
  const uint64_t pass = spec_pass_slots(sc.num_ch);
  const uint64_t forming = spec_form_slots(sc.num_ch);
  using Rec = tic::SpectralPath::Record;
  if (sp.pass_slots != pass || sp.form_slots != forming)
    error("pass and forming of %llu and %llu slots, expected %llu and %llu",
          static_cast<unsigned long long>(sp.pass_slots), static_cast<unsigned long long>(sp.form_slots),
          static_cast<unsigned long long>(pass), static_cast<unsigned long long>(forming));

  // epoch ends and forming windows
  std::vector<uint64_t> ends;
  for (const Verdict& v : verdicts)
    if (v.ends) ends.push_back(v.slot);
  if (ends.size() < 3) error("only %zu epoch ends", ends.size());
  if (sp.form_records.size() < ends.size() - 1) error("%zu formings for %zu epoch ends", sp.form_records.size(), ends.size());

  // the capture slot of every period, except from an epoch end until its weights are formed
  auto blocked = [&](uint64_t t) {
    for (size_t i = 0; i < ends.size(); ++i) {
      const uint64_t end = i < sp.form_records.size() ? sp.form_records[i].end : UINT64_MAX;
      if (t >= ends[i] && t < end) return true;
    }
    return false;
  };
  // forming starts after the epoch end once no pass runs, and lasts form_slots
  std::vector<uint64_t> pass_starts;
  for (const Rec& b : sp.records)
    if (b.pass_run) pass_starts.push_back(b.capture + kPeriod);
  for (size_t i = 0; i < sp.form_records.size() && i < ends.size(); ++i) {
    uint64_t t = ends[i] + 1;
    for (uint64_t ps : pass_starts)
      if (ps <= ends[i] && ps + pass > t) t = ps + pass;
    if (sp.form_records[i].start != t) error("forming %zu starts at %llu, expected %llu", i, static_cast<unsigned long long>(sp.form_records[i].start), static_cast<unsigned long long>(t));
    if (sp.form_records[i].end != sp.form_records[i].start + forming) error("forming %zu length", i);
  }

  size_t next = 0;
  for (uint64_t period = 0; spec_capture(period, sc.num_ch) + kCompletion < slots; ++period) {
    const uint64_t c = spec_capture(period, sc.num_ch);
    if (blocked(c)) continue;
    if (next >= sp.records.size() || sp.records[next].capture != c) {
      error("no block captured at %llu", static_cast<unsigned long long>(c));
      return false;
    }
    const Rec& b = sp.records[next++];
    if (b.completion != c + kCompletion) error("block %llu completes at %llu", static_cast<unsigned long long>(c), static_cast<unsigned long long>(b.completion));
    bool bad = false;
    for (uint64_t t = c; t < c + 32; ++t) bad |= bad_word(sc, t);
    const bool blind = c / qual_len(sc) == sc.blind_block;
    bool gap = false;
    for (const Verdict& v : verdicts) gap |= b.completion >= v.slot / W * W && b.completion <= v.slot;
    const uint64_t restart = sc.restart_window * W;
    const bool restarted = sc.restart_window != UINT64_MAX && restart > c && restart <= b.completion;
    bool epoch = false;
    for (uint64_t e : ends) epoch |= e > c && e <= b.completion;
    const unsigned want = (bad ? 1u : 0u) | (blind ? 2u : 0u) | (gap ? 4u : 0u) | (restarted ? 8u : 0u) | (epoch ? 16u : 0u);
    if (b.drops != want) error("block %llu: drops 0x%x, expected 0x%x", static_cast<unsigned long long>(c), b.drops, want);
    const bool pass_run = !blocked(c + kPeriod);
    if (b.pass_run != pass_run) error("block %llu: pass %d, expected %d", static_cast<unsigned long long>(c), b.pass_run, pass_run);
    if (b.p_added != (pass_run && !bad && !blind)) error("block %llu: P rule", static_cast<unsigned long long>(c));
    if (b.folded != (b.drops == 0 && c > ends[0])) error("block %llu: folded %d", static_cast<unsigned long long>(c), b.folded);
  }
  if (next != sp.records.size()) error("%zu blocks captured, %zu expected", sp.records.size(), next);
  uint32_t drops = 0;
  for (const Rec& b : sp.records) drops += b.drops != 0;
  if (sp.dropped() != drops) error("EST_DROP %u, %u dropped blocks", sp.dropped(), drops);

  // P, the weights and the beat context of every forming, from the blocks whose pass started
  // before it
  uint64_t p[256] = {};
  size_t form = 0;
  std::vector<std::vector<uint16_t>> weights;
  std::vector<BeatCtx> contexts;
  std::vector<uint64_t> in_force;
  auto close_forming = [&]() {
    uint16_t r[256];
    form_weights(p, sc.num_ch, kFloorLog2, r);
    weights.emplace_back(r, r + 256);
    contexts.push_back(ref_beat_line(p, sc.num_ch));
    if (!same_ctx(contexts.back(), sp.form_records[form].ctx))
      error("forming %zu: beat context %d bin %d, expected %d bin %d", form, sp.form_records[form].ctx.valid,
            sp.form_records[form].ctx.bin, contexts.back().valid, contexts.back().bin);
    in_force.push_back(sp.form_records[form].end);
    for (int f = 0; f < 256; ++f) {
      if (sp.form_records[form].r[f] != r[f]) {
        error("forming %zu: r[%d] %u, expected %u", form, f, sp.form_records[form].r[f], r[f]);
        break;
      }
    }
    std::fill(p, p + 256, 0);
    ++form;
  };
  for (const Rec& b : sp.records) {
    const uint64_t ps = b.capture + kPeriod;
    while (form < sp.form_records.size() && sp.form_records[form].start <= ps) close_forming();
    if (!b.p_added) continue;
    int32_t s[kNb];
    block_at(sc, b.capture, s);
    power_add(p, transform(s));
  }

  // the first epoch ends at the first verdict with 16 blocks in P, each counted from the slot
  // after its pass
  const uint64_t pass_over = kPeriod + pass;
  uint32_t before = 0;
  for (const Rec& b : sp.records) before += b.p_added && b.capture + pass_over <= ends[0];
  uint32_t at_previous = 0;
  for (const Verdict& v : verdicts) {
    if (v.slot >= ends[0]) break;
    at_previous = 0;
    for (const Rec& b : sp.records) at_previous += b.p_added && b.capture + pass_over <= v.slot;
  }
  if (before < 16 || at_previous >= 16) error("first epoch ends with %u blocks in P, %u at the verdict before", before, at_previous);

  // beat values of every block whose pass ran, from the context in force at the pass
  for (const Rec& b : sp.records) {
    bool want = false;
    for (size_t i = 0; i < contexts.size(); ++i)
      if (b.pass_run && in_force[i] <= b.capture + kPeriod) want = contexts[i].valid;
    if (b.beat != want) error("block %llu: beat values %d, expected %d", static_cast<unsigned long long>(b.capture), b.beat, want);
  }

  // beat sums at the reference exponent, kept as exact integers
  struct RefBeat {
    long double v[6] = {0, 0, 0, 0, 0, 0};
    uint32_t n = 0;
  };
  const long double top = std::ldexp(1.0L, 63);
  auto sat64 = [&](long double x) { return x >= top ? top - 1 : (x < -top ? -top : x); };
  RefBeat beat_window;
  RefBeat beat_epoch;
  bool er_set = false;
  int er = 0;
  auto beat_same = [](const RefBeat& a, const BeatSums& b) {
    return a.v[0] == b.pre && a.v[1] == b.pim && a.v[2] == b.q && a.v[3] == b.tre && a.v[4] == b.tim &&
           a.v[5] == b.tq && a.n == b.n;
  };

  // epoch sums at every verdict after the first epoch end
  std::vector<ModeSums> epoch(modes, ModeSums{});
  std::vector<ModeSums> window(modes, ModeSums{});
  uint64_t count = 0;
  uint64_t wcount = 0;
  bool clear_next = false;
  bool sat = false;
  size_t rec = 0;
  int checked = 0;
  const uint64_t restart = sc.restart_window == UINT64_MAX ? UINT64_MAX : sc.restart_window * W;
  auto fold_until = [&](uint64_t limit) {
    while (rec < sp.records.size() && sp.records[rec].completion < limit) {
      const Rec& b = sp.records[rec++];
      if (!b.folded) continue;
      int32_t s[kNb];
      block_at(sc, b.capture, s);
      const Spectrum y = transform(s);
      const uint64_t ps = b.capture + kPeriod;
      size_t wi = weights.size();
      for (size_t i = 0; i < weights.size(); ++i)
        if (in_force[i] <= ps) wi = i;
      if (wi == weights.size()) {
        error("block %llu folded before any weights", static_cast<unsigned long long>(b.capture));
        continue;
      }
      const std::vector<ModeSums> bs = block_sums(y, weights[wi].data(), sc.num_ch);
      for (int k = 0; k < modes; ++k) {
        window[k].ure = fold(window[k].ure, bs[k].ure, y.exp, &sat);
        window[k].uim = fold(window[k].uim, bs[k].uim, y.exp, &sat);
        window[k].vre = fold(window[k].vre, bs[k].vre, y.exp, &sat);
        window[k].vim = fold(window[k].vim, bs[k].vim, y.exp, &sat);
        window[k].s0 = fold(window[k].s0, bs[k].s0, y.exp, &sat);
        window[k].s1 = fold(window[k].s1, bs[k].s1, y.exp, &sat);
        window[k].s2 = fold(window[k].s2, bs[k].s2, y.exp, &sat);
      }
      ++wcount;

      const BeatCtx& ctx = contexts[wi];
      if (!ctx.valid) continue;
      if (!er_set) {
        er = y.exp;
        er_set = true;
      }
      const int de = y.exp - er;
      const bool adds = std::abs(de) <= 3;
      if (b.beat_added != adds) error("block %llu: beat added %d at dE %d", static_cast<unsigned long long>(b.capture), b.beat_added, de);
      if (!adds) continue;
      const long double re = y.re[ctx.bin];
      const long double im = y.im[ctx.bin];
      const long double pre = re * re - im * im;
      const long double pim = 2 * re * im;
      const long double q = re * re + im * im;
      const long double terms[6] = {pre, pim, q, std::floor(pre * q / 65536), std::floor(pim * q / 65536),
                                    std::floor(q * q / 65536)};
      for (int i = 0; i < 6; ++i) {
        const long double scale = std::ldexp(1.0L, (i < 3 ? 2 : 4) * de);
        beat_window.v[i] = sat64(beat_window.v[i] + std::floor(terms[i] * scale));
      }
      beat_window.n = std::min<uint32_t>(65535, beat_window.n + 1);
    }
  };
  uint64_t previous = 0;
  for (const Verdict& v : verdicts) {
    // a restart at a window start clears the window and epoch sums of the blocks before it
    if (restart != UINT64_MAX && restart > previous && restart <= v.slot) {
      fold_until(restart);
      window.assign(modes, ModeSums{});
      epoch.assign(modes, ModeSums{});
      wcount = 0;
      count = 0;
      beat_window = RefBeat();
      beat_epoch = RefBeat();
      er_set = false;
    }
    fold_until(v.slot);
    previous = v.slot;
    if (v.slot <= ends[0]) {
      window.assign(modes, ModeSums{});
      wcount = 0;
      beat_window = RefBeat();
      continue;
    }
    if (clear_next) {
      epoch.assign(modes, ModeSums{});
      count = 0;
      beat_epoch = RefBeat();
      clear_next = false;
    }
    if (v.eligible) {
      for (int k = 0; k < modes; ++k) {
        epoch[k].ure = add_sat(epoch[k].ure, window[k].ure, &sat);
        epoch[k].uim = add_sat(epoch[k].uim, window[k].uim, &sat);
        epoch[k].vre = add_sat(epoch[k].vre, window[k].vre, &sat);
        epoch[k].vim = add_sat(epoch[k].vim, window[k].vim, &sat);
        epoch[k].s0 = add_sat(epoch[k].s0, window[k].s0, &sat);
        epoch[k].s1 = add_sat(epoch[k].s1, window[k].s1, &sat);
        epoch[k].s2 = add_sat(epoch[k].s2, window[k].s2, &sat);
      }
      count += wcount;
      for (int i = 0; i < 6; ++i) beat_epoch.v[i] = sat64(beat_epoch.v[i] + beat_window.v[i]);
      beat_epoch.n = std::min<uint32_t>(65535, beat_epoch.n + beat_window.n);
    }
    window.assign(modes, ModeSums{});
    wcount = 0;
    beat_window = RefBeat();
    const uint64_t need = uint64_t{1} << (v.cold ? sc.cold_log2 : sc.est_log2);
    const bool end = v.eligible && count >= need;
    if (end != v.ends) error("verdict at %llu: epoch end %d, expected %d", static_cast<unsigned long long>(v.slot), v.ends, end);
    const tic::SpectralPath::VerdictRecord* r = nullptr;
    for (const auto& x : sp.verdict_records)
      if (x.slot == v.slot) r = &x;
    if (!r) {
      error("no record of the verdict at %llu", static_cast<unsigned long long>(v.slot));
      continue;
    }
    if (r->folded != count) error("verdict at %llu: %u folded blocks, expected %llu", static_cast<unsigned long long>(v.slot), r->folded, static_cast<unsigned long long>(count));
    for (int k = 0; k < modes; ++k) {
      const ModeSums& a = r->sums[k];
      const ModeSums& b = epoch[k];
      if (a.ure != b.ure || a.uim != b.uim || a.vre != b.vre || a.vim != b.vim || a.s0 != b.s0 ||
          a.s1 != b.s1 || a.s2 != b.s2)
        error("verdict at %llu: epoch sums of mode %d differ", static_cast<unsigned long long>(v.slot), k + 1);
    }
    if (!beat_same(beat_epoch, r->beat) || r->er_set != er_set || (er_set && r->er != er))
      error("verdict at %llu: beat sums of %u blocks at Er %d (set %d), expected %u at %d (set %d)",
            static_cast<unsigned long long>(v.slot), r->beat.n, r->er, r->er_set, beat_epoch.n, er, er_set);
    ++checked;
    if (end) {
      clear_next = true;
      er_set = false;
    }
  }
  if (checked < 4) error("only %d verdicts after the first epoch end were checked", checked);
  return errors == 0;
}

struct PathCounts {
  uint32_t lines = 0;        // formings with a valid beat context
  uint32_t beat_added = 0;   // folded blocks whose beat values entered the sums
  uint32_t beat_skipped = 0; // folded blocks with beat values at |dE| > 3
  uint32_t beat_epochs = 0;  // epoch ends with at least two beat blocks
};

PathCounts path_case(const Script& sc, uint64_t slots, const char* what) {
  tic::SpectralPath sp(sc.num_ch);
  sp.keep_records = true;
  const std::vector<Verdict> verdicts = run_path(sc, slots, sp);
  check_path(sc, slots, sp, verdicts);
  int ends = 0;
  for (const Verdict& v : verdicts) ends += v.ends;
  PathCounts n;
  uint32_t folded = 0;
  for (const auto& b : sp.records) {
    folded += b.folded;
    n.beat_added += b.beat_added;
    n.beat_skipped += b.folded && b.beat && !b.beat_added;
  }
  for (const auto& f : sp.form_records) n.lines += f.ctx.valid;
  for (const auto& v : sp.verdict_records) n.beat_epochs += v.epoch_end && v.beat.n >= 2;
  std::printf("  %s: %zu blocks, %u folded, %u dropped, %d epoch ends, %zu formings, %u lines, %u beat blocks, "
              "%u beyond the exponent range, %u epochs with a row\n",
              what, sp.records.size(), folded, sp.dropped(), ends, sp.form_records.size(), n.lines, n.beat_added,
              n.beat_skipped, n.beat_epochs);
  return n;
}

bool case_path_plain() {
  bool ok = true;
  for (int m : {4, 8, 16}) {
    Script sc;
    sc.num_ch = m;
    char what[32];
    std::snprintf(what, sizeof what, "NUM_CH %d", m);
    path_case(sc, 400000, what);
  }
  return ok && errors == 0;
}

bool case_path_drops() {
  Script sc;
  sc.reject_slot = spec_capture(6, sc.num_ch) + 17;
  sc.tone_slot = spec_capture(26, sc.num_ch) + 6;
  sc.bypass_slot = spec_capture(48, sc.num_ch) + 31;
  sc.ovr_slot = spec_capture(60, sc.num_ch);
  sc.blind_block = spec_capture(10, sc.num_ch) / qual_len(sc);
  sc.ineligible_window = 9;
  sc.restart_window = 17;
  sc.cold_verdicts = 6;
  sc.cold_log2 = 2;
  path_case(sc, 400000, "drops");
  return errors == 0;
}

// capture slots of the LFSR: one per period in 512 to 760, on a sub-block, inside one qualifier
// block, 776 to 1,272 slots apart, every offset reached, and the LFSR of maximal length
bool case_capture_offsets() {
  uint16_t lf = 1;
  uint32_t length = 0;
  do {
    lf = static_cast<uint16_t>((lf >> 1) ^ (lf & 1 ? 0xB400 : 0));
    ++length;
  } while (lf != 1 && length < 70000);
  if (length != 65535) error("LFSR period %u", length);
  for (int m : {4, 8, 16}) {
    const uint64_t qual = 16 * static_cast<uint64_t>(m);
    bool seen[32] = {};
    uint64_t gap_lo = UINT64_MAX;
    uint64_t gap_hi = 0;
    tic::SpectralPath sp(m);
    for (uint64_t period = 0; period < 4096; ++period) {
      const uint64_t c = spec_capture(period, m);
      const uint64_t o = c - 1024 * period;
      if (o < 512 || o > 760 || o % 8 != 0 || c / qual != (c + 31) / qual)
        error("NUM_CH %d period %llu: capture slot %llu", m, static_cast<unsigned long long>(period),
              static_cast<unsigned long long>(o));
      seen[(o - 512) / 8] = true;
      if (period > 0) {
        const uint64_t gap = c - spec_capture(period - 1, m);
        gap_lo = std::min(gap_lo, gap);
        gap_hi = std::max(gap_hi, gap);
      }
      // the path's own slot of the period, worked off to the period's first slot
      tic::StatsEvent e;
      e.wstart = period == 0;
      e.valid = true;
      e.accepted = true;
      if (period == 0) sp.push(e);
      if (sp.capture_slot() != o && period < 64)
        error("NUM_CH %d period %llu: path captures at %llu, expected %llu", m, static_cast<unsigned long long>(period),
              static_cast<unsigned long long>(sp.capture_slot()), static_cast<unsigned long long>(o));
      if (period < 64) {
        for (int w = 0; w < 1024; ++w) {
          e.wstart = false;
          sp.push(e);
        }
        sp.advance(1024 * (period + 1) + 1);
      }
    }
    int reached = 0;
    for (bool b : seen) reached += b;
    // slots 512 to 736 on sub-blocks that leave room for 32 words in their qualifier block
    const int expect = m == 4 ? 20 : m == 8 ? 26 : 29;
    if (gap_lo < 776 || gap_hi > 1272 || reached != expect)
      error("NUM_CH %d: captures %llu to %llu apart, %d offsets", m, static_cast<unsigned long long>(gap_lo),
            static_cast<unsigned long long>(gap_hi), reached);
    std::printf("  NUM_CH %d: captures %llu to %llu slots apart, %d capture slots\n", m,
                static_cast<unsigned long long>(gap_lo), static_cast<unsigned long long>(gap_hi), reached);
  }
  return errors == 0;
}

// a lone tone near an odd multiple of fs / (2 NUM_CH) forms a beat line at every forming, and
// its blocks enter the beat sums at the reference exponent; in the stepped script a tone 30 dB
// down in every other stretch leaves blocks beyond the exponent range
bool case_path_beat() {
  struct Beat {
    int num_ch;
    double tone;
    bool steps;
  };
  const Beat cases[] = {{8, 0.06192, false}, {8, 0.31196, false}, {16, 0.15569, false},
                        {4, 0.12442, false}, {8, 0.18854, true}};
  for (const Beat& c : cases) {
    Script sc;
    sc.num_ch = c.num_ch;
    sc.tone = c.tone;
    sc.tone_steps = c.steps;
    sc.restart_window = 29;
    sc.ineligible_window = 11;
    char what[64];
    std::snprintf(what, sizeof what, "NUM_CH %d tone %.5f%s", c.num_ch, c.tone, c.steps ? " stepped" : "");
    const PathCounts n = path_case(sc, 400000, what);
    if (n.lines < 10 || n.beat_added < 100 || n.beat_epochs < 10)
      error("%s: %u lines, %u beat blocks, %u epochs with a row", what, n.lines, n.beat_added, n.beat_epochs);
    if (c.steps && n.beat_skipped == 0) error("%s: no block beyond the exponent range", what);
  }
  return errors == 0;
}

// a quiet sub-block inside a capture drops it as gated and keeps it out of P, one just
// before a capture drops nothing
bool case_path_quiet_sub() {
  bool ok = true;
  const uint64_t capture = spec_capture(14, 8);
  for (uint64_t sub : {capture / 8 + 2, capture / 8 - 1}) {
    Script sc;
    sc.quiet_sub = sub;
    tic::SpectralPath sp(sc.num_ch);
    sp.keep_records = true;
    const std::vector<Verdict> verdicts = run_path(sc, 200000, sp);
    ok &= check_path(sc, 200000, sp, verdicts);
    const bool inside = sub * 8 >= capture;
    const uint64_t want = inside ? 1 : 0;
    if (sp.gate_cause[3] != want || sp.drop_reason[tic::SpectralPath::kDropGated] != want) {
      error("quiet sub-block %llu: %llu quiet drops, %llu gated, expected %llu",
            static_cast<unsigned long long>(sub), static_cast<unsigned long long>(sp.gate_cause[3]),
            static_cast<unsigned long long>(sp.drop_reason[tic::SpectralPath::kDropGated]),
            static_cast<unsigned long long>(want));
      ok = false;
    }
    std::printf("  sub-block %s the capture at %llu: %llu dropped as quiet\n",
                inside ? "inside" : "before", static_cast<unsigned long long>(capture),
                static_cast<unsigned long long>(sp.gate_cause[3]));
  }
  return ok && errors == 0;
}

// the shortest windows at NUM_CH 4 and 8: every completion lands after the verdict
bool case_path_short_windows() {
  bool ok = true;
  for (int m : {4, 8}) {
    Script sc;
    sc.num_ch = m;
    sc.window_len = m == 4 ? 1024 : 2048;
    sc.verdict_delay = m == 4 ? 91 : 163;
    sc.est_log2 = 4;
    char what[48];
    std::snprintf(what, sizeof what, "windows of %llu slots", static_cast<unsigned long long>(sc.window_len));
    path_case(sc, 300000, what);
  }
  return ok && errors == 0;
}

// verdicts late enough in the window that a pass runs at every epoch end, so forming waits
// for it
bool case_path_pass_at_epoch_end() {
  bool ok = true;
  for (int m : {4, 8, 16}) {
    Script sc;
    sc.num_ch = m;
    sc.verdict_delay = 700;
    tic::SpectralPath sp(sc.num_ch);
    sp.keep_records = true;
    const std::vector<Verdict> verdicts = run_path(sc, 300000, sp);
    ok &= check_path(sc, 300000, sp, verdicts);
    size_t late = 0;
    for (size_t i = 0; i < sp.form_records.size(); ++i)
      for (const Verdict& v : verdicts)
        if (v.ends && sp.form_records[i].start > v.slot + 1 && sp.form_records[i].start < v.slot + 1024) ++late;
    if (late == 0) {
      error("NUM_CH %d: no forming waited for a pass", m);
      ok = false;
    }
    std::printf("  NUM_CH %d: %zu of %zu formings waited for a pass\n", m, late, sp.form_records.size());
  }
  return ok && errors == 0;
}

// verdicts in the slot where a pass ends: the first epoch ends at the verdict in the slot
// right after the last slot of the sixteenth pass
bool case_path_verdict_at_pass_end() {
  bool ok = true;
  for (int m : {4, 8, 16}) {
    Script sc;
    sc.num_ch = m;
    sc.verdict_after_pass = true;
    tic::SpectralPath sp(sc.num_ch);
    sp.keep_records = true;
    const std::vector<Verdict> verdicts = run_path(sc, 200000, sp);
    ok &= check_path(sc, 200000, sp, verdicts);
    uint64_t sixteenth = 0;
    int n = 0;
    for (const auto& b : sp.records)
      if (b.p_added && ++n == 16) sixteenth = b.capture + kPeriod + spec_pass_slots(m);
    uint64_t first_end = 0;
    for (const Verdict& v : verdicts)
      if (v.ends && first_end == 0) first_end = v.slot;
    if (first_end != sixteenth) {
      error("NUM_CH %d: first epoch ends at %llu, the sixteenth pass at %llu", m,
            static_cast<unsigned long long>(first_end), static_cast<unsigned long long>(sixteenth));
      ok = false;
    }
    std::printf("  NUM_CH %d: first epoch ends at %llu\n", m, static_cast<unsigned long long>(first_end));
  }
  return ok && errors == 0;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc > 1) rng.seed(std::strtoull(argv[1], nullptr, 10));
  const std::vector<std::pair<std::string, std::function<bool()>>> cases = {
      {"tables", case_tables},
      {"transform_random", case_transform_random},
      {"transform_extreme", case_transform_extreme},
      {"block_sums", case_block_sums},
      {"power", case_power},
      {"fold", case_fold},
      {"weights", case_weights},
      {"tone_lobe_weights", case_tone_lobe_weights},
      {"solve_sums", case_solve_sums},
      {"channel_estimates", case_channel_estimates},
      {"recover_ch4", case_recover_4},
      {"recover_ch8", case_recover_8},
      {"recover_ch16", case_recover_16},
      {"beat_tables", case_beat_tables},
      {"beat_line", case_beat_line},
      {"beat_sums", case_beat_sums},
      {"beat_row", case_beat_row},
      {"beat_image", case_beat_image},
      {"beat_steady", case_beat_steady},
      {"capture_offsets", case_capture_offsets},
      {"path_plain", case_path_plain},
      {"path_drops", case_path_drops},
      {"path_quiet_sub", case_path_quiet_sub},
      {"path_beat", case_path_beat},
      {"path_short_windows", case_path_short_windows},
      {"path_pass_at_epoch_end", case_path_pass_at_epoch_end},
      {"path_verdict_at_pass_end", case_path_verdict_at_pass_end},
  };
  int passed = 0;
  int failed = 0;
  for (const auto& c : cases) {
    errors = 0;
    const bool ok = c.second();
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", c.first.c_str());
    ok ? ++passed : ++failed;
  }
  std::printf("END\n");
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
