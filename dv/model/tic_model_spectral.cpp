#include "tic_model_spectral.h"

#include <algorithm>
#include <climits>
#include <cmath>
#include <cstdlib>

namespace tic {

namespace spectral {

namespace {

using i128 = __int128;

const double kPi = std::acos(-1.0);

// floor of x / 2^k for k >= 0, x * 2^-k below
i128 sh128(i128 x, int k) {
  if (k >= 0) return k >= 127 ? (x < 0 ? -1 : 0) : x >> k;
  return x * (i128{1} << -k);
}

int64_t clamp64(i128 x, bool* sat) {
  const i128 hi = INT64_MAX;
  const i128 lo = INT64_MIN;
  if (x > hi || x < lo) {
    if (sat) *sat = true;
    return x > hi ? INT64_MAX : INT64_MIN;
  }
  return static_cast<int64_t>(x);
}

int64_t sat32(i128 x) {
  if (x > INT32_MAX) return INT32_MAX;
  if (x < INT32_MIN) return INT32_MIN;
  return static_cast<int64_t>(x);
}

i128 rnd128(i128 x, int k) {
  if (k <= 0) return sh128(x, k);
  return sh128(x + (i128{1} << (k - 1)), k);
}

i128 abs128(i128 x) { return x < 0 ? -x : x; }

int lo128(i128 x) {
  int r = -1;
  while (x > 0) {
    x >>= 1;
    ++r;
  }
  return r;
}

// stage shift from the largest component of a stage input
int stage_shift(const int32_t* re, const int32_t* im, int count) {
  int sg = 0;
  for (int i = 0; i < count; ++i) {
    for (int32_t v : {re[i], im[i]}) {
      if (v < -(1 << 14) || v >= (1 << 14)) return 2;
      if (v < -(1 << 13) || v >= (1 << 13)) sg = 1;
    }
  }
  return sg;
}

int bitrev8(int q) {
  int r = 0;
  for (int b = 0; b < 8; ++b) r |= ((q >> b) & 1) << (7 - b);
  return r;
}

struct Tables {
  int win[kNb];
  int wre[256];
  int wim[256];
  int cw[16];
  int sw[16];
  int thr[kBeatThr];
  int rn[kBeatRn];
  int ri[kBeatRi];

  Tables() {
    for (int n = 0; n < kNb; ++n) {
      const double v = 32767.0 * (0.35875 - 0.48829 * std::cos(2.0 * kPi * n / kNb) +
                                  0.14128 * std::cos(4.0 * kPi * n / kNb) -
                                  0.01168 * std::cos(6.0 * kPi * n / kNb));
      win[n] = static_cast<int>(std::lround(v));
    }
    for (int q = 0; q < 256; ++q) {
      wre[q] = static_cast<int>(std::lround(32768.0 * std::cos(kPi * q / 256.0)));
      wim[q] = static_cast<int>(std::lround(-32768.0 * std::sin(kPi * q / 256.0)));
    }
    for (int i = 0; i < 16; ++i) {
      cw[i] = static_cast<int>(std::lround(16384.0 * std::cos(2.0 * kPi * i / 16.0)));
      sw[i] = static_cast<int>(std::lround(16384.0 * std::sin(2.0 * kPi * i / 16.0)));
    }

    // beat tables from the rounded window
    const double r0 = window_kernel(0.0);
    for (int i = 0; i < kBeatThr; ++i) {
      const double x = (i + 0.5) / kBeatFrac;
      const double ratio = window_kernel(1.0 + x) / window_kernel(1.0 - x);
      thr[i] = static_cast<int>(std::lround(65536.0 * (ratio * ratio)));
    }
    for (int i = 0; i < kBeatRn; ++i)
      rn[i] = static_cast<int>(std::lround(32768.0 * window_kernel(double(i) / kBeatFrac) / r0));
    for (int i = 0; i < kBeatRi; ++i)
      ri[i] = static_cast<int>(std::lround(2048.0 * r0 / window_kernel(double(i) / kBeatFrac)));
  }

  double window_kernel(double x) const {
    double sum = 0.0;
    for (int n = 0; n < kNb; ++n) sum += win[n] * std::cos(2.0 * kPi * x * (n - kHalf) / kNb);
    return sum;
  }
};

const Tables& tables() {
  static const Tables t;
  return t;
}

}  // namespace

// loop notation

int64_t sh(int64_t x, int k) { return static_cast<int64_t>(sh128(x, k)); }

int64_t rnd(int64_t x, int k) {
  if (k <= 0) return sh(x, k);
  return static_cast<int64_t>(sh128(i128{x} + (i128{1} << (k - 1)), k));
}

int lo(uint64_t x) {
  int r = -1;
  while (x) {
    x >>= 1;
    ++r;
  }
  return r;
}

int64_t norm(int64_t x) { return sh(x, lo(static_cast<uint64_t>(x)) - 23); }

int64_t rec(int64_t n) { return ((int64_t{1} << 47) - 1) / n; }

int cw(int i) { return tables().cw[i & 15]; }
int sw(int i) { return tables().sw[i & 15]; }

// masks and tables

bool masked(int f, int num_ch) {
  const int spacing = kNb / num_ch;
  const int pos = ((f % kNb) + kNb) % spacing;
  const int dist = pos < spacing - pos ? pos : spacing - pos;
  return dist <= kMask;
}

int window(int n) { return tables().win[n & (kNb - 1)]; }
double kernel(double x) { return tables().window_kernel(x); }
int beat_thr(int i) { return tables().thr[i]; }
int beat_rn(int i) { return tables().rn[i]; }
int beat_ri(int i) { return tables().ri[i]; }
int twiddle_re(int q) { return tables().wre[q & 255]; }
int twiddle_im(int q) { return tables().wim[q & 255]; }

// transform

Spectrum transform_traced(const int32_t s[kNb], StageTrace* trace) {
  int32_t vre[256];
  int32_t vim[256];

  // window and packing
  for (int m = 0; m < 256; ++m) {
    const int64_t x0 = (int64_t{s[2 * m]} * window(2 * m) + (1 << 11)) >> 12;
    const int64_t x1 = (int64_t{s[2 * m + 1]} * window(2 * m + 1) + (1 << 11)) >> 12;
    vre[m] = static_cast<int32_t>(x0);
    vim[m] = static_cast<int32_t>(x1);
  }

  // radix-2 stages
  int total = 0;
  for (int t = 0; t < kStages; ++t) {
    const int sg = stage_shift(vre, vim, 256);
    if (trace) {
      for (int i = 0; i < 256; ++i) {
        trace->re[t][i] = vre[i];
        trace->im[t][i] = vim[i];
      }
      trace->sg[t] = sg;
    }
    total += sg;

    int32_t ore[256];
    int32_t oim[256];
    const int64_t h = sg > 0 ? int64_t{1} << (sg - 1) : 0;
    const int64_t hp = int64_t{1} << (14 + sg);
    for (int i = 0; i < 128; ++i) {
      const int64_t ure = int64_t{vre[i]} + vre[i + 128];
      const int64_t uim = int64_t{vim[i]} + vim[i + 128];
      const int64_t dre = int64_t{vre[i]} - vre[i + 128];
      const int64_t dim = int64_t{vim[i]} - vim[i + 128];
      const int e = (i >> t) << t;
      const int64_t wr = twiddle_re(2 * e);
      const int64_t wi = twiddle_im(2 * e);
      const int64_t pre = dre * wr - dim * wi;
      const int64_t pim = dre * wi + dim * wr;
      ore[2 * i] = static_cast<int32_t>((ure + h) >> sg);
      oim[2 * i] = static_cast<int32_t>((uim + h) >> sg);
      ore[2 * i + 1] = static_cast<int32_t>((pre + hp) >> (15 + sg));
      oim[2 * i + 1] = static_cast<int32_t>((pim + hp) >> (15 + sg));
    }
    for (int i = 0; i < 256; ++i) {
      vre[i] = ore[i];
      vim[i] = oim[i];
    }
  }

  // reorder
  int32_t zre[256];
  int32_t zim[256];
  for (int q = 0; q < 256; ++q) {
    zre[q] = vre[bitrev8(q)];
    zim[q] = vim[bitrev8(q)];
  }
  const int sg8 = stage_shift(vre, vim, 256);
  if (trace) {
    for (int i = 0; i < 256; ++i) {
      trace->re[8][i] = vre[i];
      trace->im[8][i] = vim[i];
    }
    trace->sg[8] = sg8;
  }
  total += sg8;

  // split stage
  Spectrum y{};
  y.exp = total;
  const int shift = 16 + sg8;
  const int64_t half = int64_t{1} << (15 + sg8);
  for (int q = 0; q <= 128; ++q) {
    const int qc = (256 - q) & 255;
    const int64_t are = zre[q];
    const int64_t aim = zim[q];
    const int64_t bre = zre[qc];
    const int64_t bim = -int64_t{zim[qc]};
    const int64_t sre = are + bre;
    const int64_t sim = aim + bim;
    const int64_t dre = are - bre;
    const int64_t dim = aim - bim;
    const int64_t wr = twiddle_re(q);
    const int64_t wi = twiddle_im(q);
    const int64_t pre = wr * dre - wi * dim;
    const int64_t pim = wr * dim + wi * dre;
    const int64_t jpre = -pim;
    const int64_t jpim = pre;
    y.re[q] = static_cast<int32_t>(((sre << 15) - jpre + half) >> shift);
    y.im[q] = static_cast<int32_t>(((sim << 15) - jpim + half) >> shift);
    if (q < 128) {
      y.re[256 - q] = static_cast<int32_t>(((sre << 15) + jpre + half) >> shift);
      y.im[256 - q] = -static_cast<int32_t>(((sim << 15) + jpim + half) >> shift);
    }
  }
  return y;
}

Spectrum transform(const int32_t s[kNb]) { return transform_traced(s, nullptr); }

// cross-spectral sums

namespace {

struct Bin {
  int64_t re;
  int64_t im;
};

Bin bin_of(const Spectrum& y, int f) {
  f &= kNb - 1;
  if (f <= 256) return {y.re[f], y.im[f]};
  return {y.re[kNb - f], -int64_t{y.im[kNb - f]}};
}

int64_t weight_of(const uint16_t r[256], int f) {
  f &= kNb - 1;
  if (f > 256) f = kNb - f;
  return f == 256 ? 0 : r[f];
}

int nu(int f) { return f < 256 ? f : f - kNb; }

}  // namespace

std::vector<ModeSums> block_sums(const Spectrum& y, const uint16_t r[256], int num_ch) {
  const int spacing = kNb / num_ch;
  std::vector<ModeSums> out(num_ch / 2, ModeSums{});
  for (int k = 1; k <= num_ch / 2; ++k) {
    ModeSums& m = out[k - 1];
    for (int f = 0; f < kNb; ++f) {
      const int g = (f + k * spacing) & (kNb - 1);
      if (masked(f, num_ch) || masked(g, num_ch)) continue;
      const Bin yf = bin_of(y, f);
      const Bin yg = bin_of(y, g);
      const int64_t cre = yg.re * yf.re + yg.im * yf.im;
      const int64_t cim = yg.im * yf.re - yg.re * yf.im;
      const int64_t q = yf.re * yf.re + yf.im * yf.im;
      const int64_t rg = weight_of(r, g);
      const int64_t ure = (rg * cre) >> 16;
      const int64_t uim = (rg * cim) >> 16;
      const int64_t w = (rg * q) >> 16;
      const int64_t v = nu(f);
      m.ure += ure;
      m.uim += uim;
      m.vre += v * ure;
      m.vim += v * uim;
      m.s0 += w;
      m.s1 += v * w;
      m.s2 += v * v * w;
    }
  }
  return out;
}

// power

uint32_t power(const Spectrum& y, int f) {
  const int64_t re = y.re[f];
  const int64_t im = y.im[f];
  return static_cast<uint32_t>(re * re + im * im);
}

void power_add(uint64_t p[256], const Spectrum& y) {
  const uint64_t top = (uint64_t{1} << 48) - 1;
  for (int f = 1; f < 256; ++f) {
    const unsigned __int128 q = power(y, f);
    const unsigned __int128 term = (q << (2 * y.exp)) >> 16;
    const uint64_t add = term > top ? top : static_cast<uint64_t>(term);
    const uint64_t sum = p[f] + add;
    p[f] = sum > top ? top : sum;
  }
}

// folding

int64_t fold(int64_t acc, int64_t blk, int exp, bool* sat) {
  return clamp64(i128{acc} + sh128(blk, 16 - 2 * exp), sat);
}

int64_t add_sat(int64_t a, int64_t b, bool* sat) { return clamp64(i128{a} + b, sat); }

// weights

void form_weights(const uint64_t p[256], int num_ch, int floor_log2, uint16_t r[256]) {
  unsigned __int128 total = 0;
  for (int f = 1; f < 256; ++f) {
    if (!masked(f, num_ch)) total += p[f];
  }
  const unsigned __int128 shifted = total >> (8 + floor_log2);
  const unsigned __int128 floor_level = shifted < 1 ? 1 : shifted;

  r[0] = 0;
  for (int f = 1; f < 256; ++f) {
    if (masked(f, num_ch)) {
      r[f] = 0;
      continue;
    }
    const unsigned __int128 quotient = (floor_level << 16) / (p[f] + floor_level);
    r[f] = static_cast<uint16_t>(quotient > kRmax ? kRmax : quotient);
  }
}

// solve

ModeEst solve_mode(const ModeSums& epoch, int hold_log2) {
  ModeEst est{true, 0, 0, 0, 0};
  auto mag = [](int64_t v) {
    return v < 0 ? uint64_t{0} - static_cast<uint64_t>(v) : static_cast<uint64_t>(v);
  };
  auto pos = [](int64_t v) { return v > 0 ? static_cast<uint64_t>(v) : uint64_t{0}; };

  // grouped normalisation, the V and S1 group 8 bits and S2 16 bits below the U group
  const uint64_t m0 = mag(epoch.ure) | mag(epoch.uim) | pos(epoch.s0);
  const uint64_t m1 = mag(epoch.vre) | mag(epoch.vim) | mag(epoch.s1);
  const uint64_t m2 = pos(epoch.s2);
  if (m0 == 0 && m1 == 0 && m2 == 0) return est;
  int ns = INT32_MIN;
  if (m0) ns = std::max(ns, lo(m0) - 29);
  if (m1) ns = std::max(ns, lo(m1) - 37);
  if (m2) ns = std::max(ns, lo(m2) - 45);
  const int64_t ure = rnd(epoch.ure, ns);
  const int64_t uim = rnd(epoch.uim, ns);
  const int64_t s0 = rnd(epoch.s0, ns);
  const int64_t vre = rnd(epoch.vre, ns + 8);
  const int64_t vim = rnd(epoch.vim, ns + 8);
  const int64_t s1 = rnd(epoch.s1, ns + 8);
  const int64_t s2 = rnd(epoch.s2, ns + 16);

  // hold test
  if (s0 <= 0 || s2 <= 0) return est;
  const int64_t dd = s0 * s2;
  const int64_t det = dd - s1 * s1;
  if (det <= 0) return est;
  if (lo(static_cast<uint64_t>(det)) + hold_log2 < lo(static_cast<uint64_t>(dd))) return est;

  // mode estimates
  const int ed = lo(static_cast<uint64_t>(det));
  const int64_t rd = rec(norm(det));
  const i128 nare = i128{s2} * ure - i128{s1} * vre;
  const i128 naim = i128{s2} * uim - i128{s1} * vim;
  const i128 nbre = i128{s0} * vre - i128{s1} * ure;
  const i128 nbim = i128{s0} * vim - i128{s1} * uim;
  auto abs128 = [](i128 v) { return v < 0 ? -v : v; };
  auto exponent = [&](i128 a, i128 b) {
    i128 m = abs128(a) > abs128(b) ? abs128(a) : abs128(b);
    if (m < 1) m = 1;
    return lo(static_cast<uint64_t>(m)) - 23;
  };
  const int ea = exponent(nare, naim);
  const int eb = exponent(nbre, nbim);
  const int ka = 24 + ed - ea - 28;
  const int kb = 24 + ed - eb - 26;
  auto scaled = [&](i128 num, int e, int k) {
    const i128 prod = sh128(num, e) * rd;
    if (k <= 0) return sat32(sh128(prod, k));
    return sat32(sh128(prod + (i128{1} << (k - 1)), k));
  };
  est.held = false;
  est.are = scaled(nare, ea, ka);
  est.aim = scaled(naim, ea, ka);
  est.bre = scaled(nbre, eb, kb);
  est.bim = scaled(nbim, eb, kb);
  return est;
}

// beat

BeatCtx beat_line(const uint64_t p[256], int num_ch, BeatLine* seen) {
  BeatCtx ctx;
  BeatLine l;
  for (int f = kBeatLo; f <= kBeatHi; ++f) {
    if (masked(f, num_ch)) continue;
    if (l.bin < 0 || p[f] > p[l.bin]) l.bin = f;
  }
  const int b = l.bin;
  if (b >= 0) {
    bool open = true;
    for (int f = b - 3; f <= b + 3; ++f) open = open && !masked(f, num_ch);
    l.line = open && p[b] > p[b - 1] && p[b] >= p[b + 1] && p[b] >= (p[b - 3] << kBeatRiseLog2) &&
             p[b] >= (p[b + 3] << kBeatRiseLog2);
  }
  if (l.line) {
    const bool up = p[b + 1] >= p[b - 1];
    const uint64_t lo_p = up ? p[b - 1] : p[b + 1];
    const uint64_t hi_p = up ? p[b + 1] : p[b - 1];
    uint64_t rho = kRmax;
    if (hi_p != 0) {
      const unsigned __int128 quotient = (static_cast<unsigned __int128>(lo_p) << 16) / hi_p;
      rho = quotient > kRmax ? kRmax : static_cast<uint64_t>(quotient);
    }
    int count = 0;
    for (int i = 0; i < kBeatThr; ++i) count += rho < static_cast<uint64_t>(beat_thr(i)) ? 1 : 0;
    l.frac = up ? count : -count;

    const int spacing = kNb / num_ch;
    const int fq = kBeatFrac * b + l.frac;
    l.multiple = (2 * fq + 32 * spacing) / (kBeatFrac * spacing);
    l.offset = 2 * fq - kBeatFrac * spacing * l.multiple;
    if (l.multiple % 2 == 1 && std::abs(l.offset) <= kBeatFrac * kBeatBins) {
      ctx.valid = true;
      ctx.bin = b;
      ctx.mirror = 2 * l.multiple >= num_ch;
      ctx.mode = ctx.mirror ? num_ch - l.multiple : l.multiple;
      ctx.freq = fq;
      const int64_t num = beat_rn(std::abs(l.frac));
      const int64_t den = beat_ri(std::abs(l.offset - l.frac));
      ctx.factor = rnd(num * den, 10);
    }
  }
  if (seen) *seen = l;
  return ctx;
}

BeatBlock beat_products(const Spectrum& y, const BeatCtx& ctx) {
  BeatBlock out;
  if (!ctx.valid) return out;
  const int64_t re = y.re[ctx.bin];
  const int64_t im = y.im[ctx.bin];
  out.valid = true;
  out.pre = re * re - im * im;
  out.pim = 2 * re * im;
  out.q = re * re + im * im;
  out.tre = (out.pre * out.q) >> 16;
  out.tim = (out.pim * out.q) >> 16;
  out.tq = (out.q * out.q) >> 16;
  return out;
}

bool beat_add(BeatSums& acc, const BeatBlock& blk, int de, bool* sat) {
  if (de > kBeatExpMax || de < -kBeatExpMax) return false;
  acc.pre = clamp64(i128{acc.pre} + sh128(blk.pre, -2 * de), sat);
  acc.pim = clamp64(i128{acc.pim} + sh128(blk.pim, -2 * de), sat);
  acc.q = clamp64(i128{acc.q} + sh128(blk.q, -2 * de), sat);
  acc.tre = clamp64(i128{acc.tre} + sh128(blk.tre, -4 * de), sat);
  acc.tim = clamp64(i128{acc.tim} + sh128(blk.tim, -4 * de), sat);
  acc.tq = clamp64(i128{acc.tq} + sh128(blk.tq, -4 * de), sat);
  acc.n = std::min<uint32_t>(65535, acc.n + 1);
  return true;
}

void beat_fold(BeatSums& acc, const BeatSums& win, bool* sat) {
  acc.pre = add_sat(acc.pre, win.pre, sat);
  acc.pim = add_sat(acc.pim, win.pim, sat);
  acc.q = add_sat(acc.q, win.q, sat);
  acc.tre = add_sat(acc.tre, win.tre, sat);
  acc.tim = add_sat(acc.tim, win.tim, sat);
  acc.tq = add_sat(acc.tq, win.tq, sat);
  acc.n = std::min<uint32_t>(65535, acc.n + win.n);
}

BeatRow beat_row(const BeatSums& sums, const BeatCtx& ctx, std::vector<ModeSums>& modes) {
  BeatRow row;
  if (!ctx.valid || sums.n < 2 || sums.q <= 0) return row;
  ModeSums& m = modes[ctx.mode - 1];
  if (m.s0 <= 0) return row;

  // covariance of Y(b)^2 and |Y(b)|^2 over the square of the mean power
  const int s = std::max(lo(static_cast<uint64_t>(sums.q)) - 29, 0);
  const i128 qs = sh128(sums.q, s);
  const i128 pre = sh128(sums.pre, s);
  const i128 pim = sh128(sums.pim, s);
  const i128 tre = sh128(sums.tre, 2 * s - 16);
  const i128 tim = sh128(sums.tim, 2 * s - 16);
  const int et = std::max(lo128(abs128(tre) | abs128(tim) | 1) - 30, 0);
  const i128 count = sums.n;

  // steadiness: BN sum q^2 below 9/8 of (sum q)^2
  const i128 u = sh128(sums.tq, 2 * s - 16);
  const int eu = std::max(lo128(u | 1) - 30, 0);
  row.steady = 8 * count * sh128(u, eu) * (i128{1} << eu) < 9 * qs * qs;
  if (!row.steady) return row;
  const i128 cre = count * sh128(tre, et) * (i128{1} << et) - pre * qs;
  const i128 cim = count * sh128(tim, et) * (i128{1} << et) - pim * qs;
  const i128 den = qs * qs;
  const int ec = lo128(std::max({abs128(cre), abs128(cim), i128{1}})) - 23;
  const int64_t rd = rec(norm(static_cast<int64_t>(den)));
  const int ed = lo128(den);
  row.zre = sat32(rnd128(sh128(cre, ec) * rd, ed - ec));
  row.zim = sat32(rnd128(sh128(cim, ec) * rd, ed - ec));

  // the image, and the row at its regressor with the weight of its mode
  row.hre = sat32(rnd128(i128{row.zre} * ctx.factor, 16));
  row.him = sat32(rnd128(i128{row.zim} * ctx.factor, 16));
  if (ctx.mirror) {
    row.him = -row.him;
    row.nu = ctx.freq;
  } else {
    row.nu = -ctx.freq;
  }
  const int64_t w = m.s0;
  const int ew = std::max(lo(static_cast<uint64_t>(w)) - 30, 0);
  const i128 wm = sh128(w, ew);
  const i128 nu = row.nu;
  const i128 hvre = sat32(rnd128(nu * row.hre, 6));
  const i128 hvim = sat32(rnd128(nu * row.him, 6));
  const i128 delta[7] = {sh128(wm * row.hre, 24 - ew), sh128(wm * row.him, 24 - ew),
                         sh128(wm * hvre, 24 - ew),     sh128(wm * hvim, 24 - ew),
                         w,                             sh128(wm * nu, 6 - ew),
                         sh128(wm * nu * nu, 12 - ew)};
  int64_t* const sum[7] = {&m.ure, &m.uim, &m.vre, &m.vim, &m.s0, &m.s1, &m.s2};
  int64_t* const shown[7] = {&row.delta.ure, &row.delta.uim, &row.delta.vre, &row.delta.vim,
                             &row.delta.s0,  &row.delta.s1,  &row.delta.s2};
  for (int i = 0; i < 7; ++i) {
    *shown[i] = clamp64(delta[i], nullptr);
    *sum[i] = clamp64(i128{*sum[i]} + delta[i], nullptr);
  }
  row.formed = true;
  row.mode = ctx.mode;
  return row;
}

// inverse mode DFT

void channel_estimates(const std::vector<ModeEst>& modes, int num_ch, int64_t ge[], int64_t te[]) {
  const int half = num_ch / 2;
  for (int c = 0; c < num_ch; ++c) {
    int64_t gsum = 0;
    int64_t tsum = 0;
    for (int k = 1; k <= half; ++k) {
      const ModeEst& m = modes[k - 1];
      if (m.held) continue;
      const int i = (k * c % num_ch) * 16 / num_ch;
      const int64_t mult = k < half ? 2 : 1;
      gsum += mult * (m.are * cw(i) - m.aim * sw(i));
      tsum += mult * (m.bre * sw(i) + m.bim * cw(i));
    }
    ge[c] = rnd(gsum, 14);
    te[c] = rnd(rnd(tsum, 14) * 20861, 16);
  }
}

}  // namespace spectral

}  // namespace tic
