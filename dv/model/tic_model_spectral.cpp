#include "tic_model_spectral.h"

#include <cmath>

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

  Tables() {
    for (int n = 0; n < kNb; ++n) {
      const double v = 32767.0 * (0.42 - 0.5 * std::cos(2.0 * kPi * n / kNb) +
                                  0.08 * std::cos(4.0 * kPi * n / kNb));
      const double r = std::round(v);
      win[n] = r < 0.0 ? 0 : static_cast<int>(r);
    }
    for (int q = 0; q < 256; ++q) {
      wre[q] = static_cast<int>(std::lround(32768.0 * std::cos(kPi * q / 256.0)));
      wim[q] = static_cast<int>(std::lround(-32768.0 * std::sin(kPi * q / 256.0)));
    }
    for (int i = 0; i < 16; ++i) {
      cw[i] = static_cast<int>(std::lround(16384.0 * std::cos(2.0 * kPi * i / 16.0)));
      sw[i] = static_cast<int>(std::lround(16384.0 * std::sin(2.0 * kPi * i / 16.0)));
    }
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

}  // namespace spectral

}  // namespace tic
