#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vtic_loop_solve.h"
#include "port_bits.h"
#include "tic_model_spectral.h"
#include "unit_bench.h"
#include "verilated.h"

#ifndef NUM_CH
#error "NUM_CH must be defined"
#endif

namespace {

namespace sp = tic::spectral;

constexpr int kModes = NUM_CH / 2;
constexpr int kSums = 7;
constexpr int kGeW = 37;
constexpr int kTeW = 35;
constexpr int kHoldMax = 63;
constexpr int64_t kSat32 = 2147483647;
constexpr long kTimeout = 20000;

// weight floor of the realistic traffic, and how close its estimates must come to the injected
// residuals, as a fraction of the largest one
// a skew residual also moves the gain estimate and the other way round, so each bound has a
// share of the other residual
constexpr int kFloorLog2 = 12;
constexpr double kGainRecovery = 0.10;
constexpr double kSkewRecovery = 0.30;
constexpr double kSkewIntoGain = 1.0;
constexpr double kGainIntoSkew = 0.05;

// cycles from the start pulse to the done pulse, from the phase lengths of the engine
long expected_cycles() {
  const long beat = 61;
  const long mode = 10 + 1 + 11 + 33 + 9 + (4 * NUM_CH + 4);
  return 1 + beat + kModes * mode + NUM_CH + (2 * NUM_CH + 4);
}

int64_t* field(sp::ModeSums& m, int sel) {
  int64_t* f[kSums] = {&m.ure, &m.uim, &m.vre, &m.vim, &m.s0, &m.s1, &m.s2};
  return f[sel];
}

// beat row, written from the specification on 128 bits

using i128 = __int128;
using u128 = unsigned __int128;

constexpr int kSelBpre = 7;
constexpr int kSelBtim = 11;
constexpr int kSelBn = 12;
constexpr int kSelBtq = 13;
constexpr int kSelS0 = 4;
constexpr int kSelS1 = 5;
constexpr int kSelS2 = 6;

// context at i_beat and the epoch's beat sums
struct Beat {
  bool valid = false;
  int bin = 0;
  int mode = 1;
  bool mirror = false;
  int freq = 0;
  int factor = 0;
  int64_t bpre = 0;
  int64_t bpim = 0;
  int64_t bq = 0;
  int64_t btre = 0;
  int64_t btim = 0;
  int64_t btq = 0;
  uint16_t bn = 0;
};

// valid, bin, mode, mirror, freq and factor from the top bit down
uint64_t beat_port(const Beat& b) {
  return (uint64_t{b.valid} << 47) | (static_cast<uint64_t>(b.bin & 0xff) << 39) |
         (static_cast<uint64_t>(b.mode & 0xf) << 35) | (uint64_t{b.mirror} << 34) |
         (static_cast<uint64_t>(b.freq & 0x3fff) << 20) | static_cast<uint64_t>(b.factor & 0xfffff);
}

// BN is read as a count in the low 16 bits
uint64_t beat_sum(const Beat& b, int sel) {
  const int64_t v[5] = {b.bpre, b.bpim, b.bq, b.btre, b.btim};
  if (sel == kSelBn) return b.bn;
  if (sel == kSelBtq) return static_cast<uint64_t>(b.btq);
  return static_cast<uint64_t>(v[sel - kSelBpre]);
}

[[noreturn]] void reference_fault(const char* what) {
  std::printf("beat reference out of range: %s\n", what);
  std::abort();
}

int lo128(u128 x) {
  int p = -1;
  for (; x != 0; x >>= 1) ++p;
  return p;
}

u128 mag128(i128 x) { return x < 0 ? static_cast<u128>(-x) : static_cast<u128>(x); }

i128 sh128(i128 x, int k) {
  if (k >= 0) return k > 126 ? (x < 0 ? -1 : 0) : x >> k;
  if (x != 0 && lo128(mag128(x)) - k > 125) reference_fault("left shift");
  return x * (i128{1} << -k);
}

i128 rnd128(i128 x, int k) { return k > 0 ? sh128(x + (i128{1} << (k - 1)), k) : sh128(x, k); }

i128 sat128(i128 x, int width, bool* hit) {
  const i128 top = (i128{1} << (width - 1)) - 1;
  if (x > top || x < -top - 1) {
    if (hit) *hit = true;
    return x > top ? top : -top - 1;
  }
  return x;
}

void within(i128 x, int width, const char* what) {
  bool hit = false;
  sat128(x, width, &hit);
  if (hit) reference_fault(what);
}

// the steadiness test, 8 BN um 2^eu < 9 q' q', for BQ > 0; a negative BTq gives a negative
// left side
struct Steady {
  bool steady = false;
  int s = 0;
  int eu = 0;
  i128 left = 0;
  i128 right = 0;
};

Steady steadiness(const Beat& b) {
  Steady st;
  st.s = std::max(lo128(static_cast<u128>(b.bq)) - 29, 0);
  const i128 q = sh128(b.bq, st.s);
  const i128 u = sh128(b.btq, 2 * st.s - 16);
  st.right = 9 * q * q;
  if (u < 0) {
    st.left = 8 * i128{b.bn} * u;
  } else {
    st.eu = std::max(lo128(static_cast<u128>(u | 1)) - 30, 0);
    const i128 um = sh128(u, st.eu);
    within(um, 32, "um");
    st.left = 8 * i128{b.bn} * um * (i128{1} << st.eu);
  }
  st.steady = st.left < st.right;
  return st;
}

// the largest BTq that is steady with the other sums of b, INT64_MAX when every one is
int64_t steady_limit(Beat b) {
  b.btq = INT64_MAX;
  if (steadiness(b).steady) return INT64_MAX;
  int64_t lo = 0;
  int64_t hi = INT64_MAX;
  while (hi - lo > 1) {
    b.btq = lo + (hi - lo) / 2;
    (steadiness(b).steady ? lo : hi) = b.btq;
  }
  return lo;
}

struct Row {
  bool on = false;
  bool ready = false;
  bool steady = false;
  int s = 0;
  int et = 0;
  int ew = 0;
  int nu = 0;
  bool z_sat = false;
  bool hv_sat = false;
  i128 h[2] = {};
  // the addends in the order of the seven sums
  i128 d[kSums] = {};
};

// the terms are formed for a line that is not steady as well, with on clear
Row beat_row(const Beat& b, int64_t s0) {
  Row r;
  if (!b.valid || b.bn < 2 || b.bq <= 0 || s0 <= 0) return r;
  const Steady st = steadiness(b);
  r.ready = true;
  r.steady = st.steady;
  r.on = st.steady;
  r.s = std::max(lo128(static_cast<u128>(b.bq)) - 29, 0);
  const i128 q = sh128(b.bq, r.s);
  const i128 p[2] = {sh128(b.bpre, r.s), sh128(b.bpim, r.s)};
  const i128 t[2] = {sh128(b.btre, 2 * r.s - 16), sh128(b.btim, 2 * r.s - 16)};
  within(q, 31, "q'");
  r.et = std::max(lo128(mag128(t[0]) | mag128(t[1]) | 1) - 30, 0);
  i128 cov[2];
  for (int i = 0; i < 2; ++i) {
    const i128 tm = sh128(t[i], r.et);
    within(tm, 32, "tm");
    cov[i] = i128{b.bn} * tm * (i128{1} << r.et) - p[i] * q;
  }
  const i128 den = q * q;
  const int ec = lo128(mag128(cov[0]) | mag128(cov[1]) | 1) - 23;
  const i128 rec = ((i128{1} << 47) - 1) / sh128(den, lo128(static_cast<u128>(den)) - 23);
  i128 h[2];
  for (int i = 0; i < 2; ++i) {
    const i128 cm = sh128(cov[i], ec);
    within(cm, 25, "cm");
    const i128 z = sat128(rnd128(cm * rec, lo128(static_cast<u128>(den)) - ec), 32, &r.z_sat);
    h[i] = sat128(rnd128(z * b.factor, 16), 32, nullptr);
  }
  r.nu = b.mirror ? b.freq : -b.freq;
  if (b.mirror) h[1] = -h[1];
  const i128 w = s0;
  r.ew = std::max(lo128(static_cast<u128>(w)) - 30, 0);
  const i128 wm = sh128(w, r.ew);
  i128 hv[2];
  for (int i = 0; i < 2; ++i) hv[i] = sat128(rnd128(r.nu * h[i], 6), 32, &r.hv_sat);
  r.d[0] = sh128(wm * h[0], 24 - r.ew);
  r.d[1] = sh128(wm * h[1], 24 - r.ew);
  r.d[2] = sh128(wm * hv[0], 24 - r.ew);
  r.d[3] = sh128(wm * hv[1], 24 - r.ew);
  r.d[kSelS0] = w;
  r.d[kSelS1] = sh128(wm * r.nu, 6 - r.ew);
  r.d[kSelS2] = sh128(wm * r.nu * r.nu, 12 - r.ew);
  r.h[0] = h[0];
  r.h[1] = h[1];
  return r;
}

// the sums of the mode of the row as the solve takes them, with the saturated ones marked
std::vector<sp::ModeSums> with_row(const std::vector<sp::ModeSums>& sums, const Beat& b,
                                   const Row& r, unsigned* sat_hi = nullptr,
                                   unsigned* sat_lo = nullptr) {
  std::vector<sp::ModeSums> out = sums;
  if (!r.on) return out;
  sp::ModeSums& m = out[b.mode - 1];
  for (int f = 0; f < kSums; ++f) {
    int64_t* x = field(m, f);
    const i128 sum = i128{*x} + r.d[f];
    if (sum > INT64_MAX && sat_hi) *sat_hi |= 1u << f;
    if (sum < INT64_MIN && sat_lo) *sat_lo |= 1u << f;
    *x = static_cast<int64_t>(sat128(sum, 64, nullptr));
  }
  return out;
}

struct Result {
  int64_t ge[NUM_CH];
  int64_t te[NUM_CH];
  unsigned held;
  bool update;
};

// a negative S0 or S2 rounds to a primed value of at most zero, so the mode is held; the rule is
// applied here because the model shifts such a sum left in 64 bits, where it can wrap to a
// positive value
sp::ModeEst mode_estimate(const sp::ModeSums& sums, int hold) {
  if (sums.s0 < 0 || sums.s2 < 0) return sp::ModeEst{true, 0, 0, 0, 0};
  return sp::solve_mode(sums, hold);
}

Result model_solve(const std::vector<sp::ModeSums>& sums, int hold) {
  std::vector<sp::ModeEst> est;
  Result r{};
  for (int k = 0; k < kModes; ++k) {
    est.push_back(mode_estimate(sums[k], hold));
    if (est.back().held) r.held |= 1u << k;
  }
  sp::channel_estimates(est, NUM_CH, r.ge, r.te);
  r.update = r.held != (1u << kModes) - 1;
  return r;
}

// the same fit in long double, gain in 2^-28 and skew in 2^-26 sample period, with a bound on
// the error of the integer solve: each of the seven sums loses less than one unit when it is
// normalised to 32 bits in its group, the mantissas and the reciprocal add a few parts in 2^23,
// the cw and sw entries are off by up to half a unit in 2^14, and 20861 / 2^16 misses 1 / pi by
// 1.2 parts in 10^5
struct DoubleSolve {
  long double ge[NUM_CH];
  long double te[NUM_CH];
  long double ge_tol[NUM_CH];
  long double te_tol[NUM_CH];
};

DoubleSolve double_solve(const std::vector<sp::ModeSums>& sums, unsigned held) {
  using cplx = std::complex<long double>;
  const long double pi = std::acos(-1.0L);
  DoubleSolve d{};
  for (int c = 0; c < NUM_CH; ++c) {
    d.ge_tol[c] = 2;
    d.te_tol[c] = 2;
  }
  for (int k = 1; k <= kModes; ++k) {
    if (held & (1u << (k - 1))) continue;
    const sp::ModeSums& m = sums[k - 1];
    auto mag = [](int64_t v) {
      return v < 0 ? uint64_t{0} - static_cast<uint64_t>(v) : static_cast<uint64_t>(v);
    };
    const uint64_t group[3] = {mag(m.ure) | mag(m.uim) | mag(std::max<int64_t>(m.s0, 0)),
                               mag(m.vre) | mag(m.vim) | mag(m.s1),
                               mag(std::max<int64_t>(m.s2, 0))};
    int ns = -1000;
    for (int g = 0; g < 3; ++g) {
      if (group[g] != 0) ns = std::max(ns, sp::lo(group[g]) - 29 - 8 * g);
    }
    auto n = [&](int64_t v, int g) {
      return std::ldexp(static_cast<long double>(v), -ns - 8 * g);
    };
    const long double s0 = n(m.s0, 0), s1 = n(m.s1, 1), s2 = n(m.s2, 2);
    const cplx u(n(m.ure, 0), n(m.uim, 0)), v(n(m.vre, 1), n(m.vim, 1));
    const long double det = s0 * s2 - s1 * s1;
    // the primed system solves for a and 2^8 beta
    const cplx a = (s2 * u - s1 * v) / det;
    const cplx beta = (s0 * v - s1 * u) / det;
    const long double side = std::fabs(u.real()) + std::fabs(u.imag()) + std::fabs(v.real()) +
                             std::fabs(v.imag());
    const long double ddet = s0 + s2 + 2 * std::fabs(s1);
    const long double ea = (s2 + std::fabs(s1) + side + std::abs(a) * ddet) / det +
                           std::ldexp(std::abs(a), -20);
    const long double eb = (s0 + std::fabs(s1) + side + std::abs(beta) * ddet) / det +
                           std::ldexp(std::abs(beta), -20);
    const long double mult = k < kModes ? 2 : 1;
    for (int c = 0; c < NUM_CH; ++c) {
      const cplx rot = std::polar(1.0L, 2 * pi * k * c / NUM_CH);
      d.ge[c] += mult * std::real(a * rot) * std::ldexp(1.0L, 28);
      d.te[c] += mult * std::imag(beta * rot) * (1 / pi) * std::ldexp(1.0L, 26);
      d.ge_tol[c] += mult * 2 * (ea * std::ldexp(1.0L, 28) + 1);
      d.te_tol[c] += mult * 2 * (eb * (1 / pi) * std::ldexp(1.0L, 26) + 1);
      d.ge_tol[c] += mult * (std::fabs(a.real()) + std::fabs(a.imag())) * std::ldexp(1.0L, 13);
      d.te_tol[c] += mult * (std::fabs(beta.real()) + std::fabs(beta.imag())) * (1 / pi) *
                     std::ldexp(1.0L, 11);
    }
  }
  const long double scale_error = std::fabs(20861 * pi / 65536 - 1);
  for (int c = 0; c < NUM_CH; ++c) d.te_tol[c] += std::fabs(d.te[c]) * scale_error + 1;
  return d;
}

class Bench : public UnitBench<Vtic_loop_solve> {
 public:
  explicit Bench(uint32_t seed) : UnitBench(seed), sums_(kModes) {
    dut_->i_clk = 0;
    dut_->i_rst_n = 0;
    dut_->i_start = 0;
    dut_->i_hold_log2 = 0;
    dut_->i_beat = 0;
    dut_->i_sum_data = 0;
    dut_->eval();
  }

  void begin(const std::string& name) {
    open_case(name);
    beat_ = Beat{};
    reset();
  }

  void reset() {
    dut_->i_rst_n = 0;
    dut_->i_start = 0;
    for (int i = 0; i < 4; ++i) step();
    dut_->i_rst_n = 1;
    step();
  }

  // one clock, answering the read port one cycle after the request
  void step() {
    dut_->i_clk = 0;
    dut_->eval();
    const bool rd = dut_->o_sum_rd;
    const int mode = dut_->o_sum_mode;
    const int sel = dut_->o_sum_sel;
    const bool known = (sel < kSums && mode < kModes) || (sel >= kSelBpre && sel <= kSelBtq);
    if (rd) {
      if (!dut_->o_busy) error("sum read while idle");
      if (!known) error("read of mode %d sum %d", mode, sel);
      reads_.push_back({mode, sel});
    }
    dut_->i_clk = 1;
    dut_->eval();
    ++cycle_;
    // a cycle without a read gets noise, so that stale data is never mistaken for an answer
    if (rd && known) {
      dut_->i_sum_data = sel < kSums ? static_cast<uint64_t>(*field(sums_[mode], sel))
                                     : beat_sum(beat_, sel);
    } else {
      dut_->i_sum_data = (static_cast<uint64_t>(rng_()) << 32) | rng_();
    }
  }

  std::vector<sp::ModeSums>& sums() { return sums_; }
  Beat& beat() { return beat_; }

  // the beat reads come first, each beat sum once and S0 of the row's mode, then every sum of
  // every mode twice, mode by mode
  void check_reads() {
    std::size_t first = 0;
    if (beat_.valid) {
      int beat_reads[kSelBtq + 1] = {};
      int s0_reads = 0;
      while (first < reads_.size() && (reads_[first].second >= kSelBpre ||
                                       (reads_[first].second == kSelS0 && s0_reads == 0))) {
        if (reads_[first].second == kSelS0) {
          ++s0_reads;
          check(reads_[first].first == beat_.mode - 1, "beat read S0 of mode %d, row of mode %d",
                reads_[first].first + 1, beat_.mode);
        } else {
          ++beat_reads[reads_[first].second];
        }
        ++first;
      }
      check(s0_reads == 1, "S0 read %d times for the row", s0_reads);
      for (int sel = kSelBpre; sel <= kSelBtq; ++sel) {
        check(beat_reads[sel] == 1, "beat sum %d read %d times", sel, beat_reads[sel]);
      }
    }
    int count[kModes][kSums] = {};
    int last_mode = 0;
    bool ordered = true;
    for (std::size_t i = first; i < reads_.size(); ++i) {
      const int mode = reads_[i].first;
      const int sel = reads_[i].second;
      if (sel >= kSums || mode >= kModes) {
        check(false, "read of mode %d sum %d among the mode reads", mode, sel);
        continue;
      }
      ordered &= mode >= last_mode;
      last_mode = mode;
      ++count[mode][sel];
    }
    for (int k = 0; k < kModes; ++k) {
      for (int sel = 0; sel < kSums; ++sel) {
        check(count[k][sel] == 2, "mode %d sum %d read %d times", k, sel, count[k][sel]);
      }
    }
    check(ordered, "modes read out of order");
  }

  // a start pulse and the wait for done; false when done never came
  bool run(int hold) {
    reads_.clear();
    dut_->i_start = 1;
    dut_->i_hold_log2 = hold;
    dut_->i_beat = beat_port(beat_);
    step();
    // the context is taken at the start, so it is scrambled for the rest of the run
    dut_->i_start = 0;
    dut_->i_hold_log2 = rng_() % 64;
    dut_->i_beat = (static_cast<uint64_t>(rng_()) << 32) | rng_();
    long cycles = 1;
    while (!dut_->o_done) {
      if (!dut_->o_busy) {
        error("busy fell without done");
        return false;
      }
      if (cycles > kTimeout) {
        error("no done");
        return false;
      }
      step();
      ++cycles;
    }
    check(cycles == expected_cycles(), "run took %ld cycles, expected %ld", cycles,
          expected_cycles());
    check_reads();
    return true;
  }

  Result result() const {
    Result r{};
    for (int c = 0; c < NUM_CH; ++c) {
      r.ge[c] = sign_extend(get_bits(dut_->o_ge, c * kGeW, kGeW), kGeW);
      r.te[c] = sign_extend(get_bits(dut_->o_te, c * kTeW, kTeW), kTeW);
    }
    r.held = dut_->o_held;
    r.update = dut_->o_update;
    return r;
  }

  // runs the engine on the current sums and compares it with the model
  bool solve_and_compare(int hold, Result* out = nullptr) {
    if (!run(hold)) return false;
    const Row row = beat_row(beat_, beat_.valid ? sums_[beat_.mode - 1].s0 : 0);
    const Result want = model_solve(with_row(sums_, beat_, row), hold);
    const Result got = result();
    bool ok = check(got.held == want.held, "held %x, model %x", got.held, want.held);
    ok &= check(got.update == want.update, "update %d, model %d", got.update, want.update);
    for (int c = 0; c < NUM_CH; ++c) {
      ok &= check(got.ge[c] == want.ge[c], "ge[%d] %" PRId64 ", model %" PRId64, c, got.ge[c],
                  want.ge[c]);
      ok &= check(got.te[c] == want.te[c], "te[%d] %" PRId64 ", model %" PRId64, c, got.te[c],
                  want.te[c]);
    }
    if (!ok) dump(hold);
    if (out) *out = got;
    return ok;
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

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
  }

 private:
  void dump(int hold) {
    if (errors_ > 8) return;
    std::printf("    hold_log2 %d\n", hold);
    for (int k = 0; k < kModes; ++k) {
      const sp::ModeSums& m = sums_[k];
      std::printf("    mode %d: %" PRId64 " %" PRId64 " %" PRId64 " %" PRId64 " %" PRId64
                  " %" PRId64 " %" PRId64 "\n",
                  k + 1, m.ure, m.uim, m.vre, m.vim, m.s0, m.s1, m.s2);
    }
    if (beat_.valid) {
      std::printf("    beat mode %d mirror %d freq %d factor %d BN %u: %" PRId64 " %" PRId64
                  " %" PRId64 " %" PRId64 " %" PRId64 " %" PRId64 "\n",
                  beat_.mode, beat_.mirror, beat_.freq, beat_.factor, beat_.bn, beat_.bpre,
                  beat_.bpim, beat_.bq, beat_.btre, beat_.btim, beat_.btq);
    }
  }

  std::vector<sp::ModeSums> sums_;
  Beat beat_;
  std::vector<std::pair<int, int>> reads_;
};

using Case = std::function<bool(Bench&)>;

// a value of random bit length and sign over the whole 64-bit range
int64_t random_wide(std::mt19937& rng) {
  const int bits = rng() % 65;
  if (bits == 0) return 0;
  const uint64_t raw = (static_cast<uint64_t>(rng()) << 32) | rng();
  if (bits == 64) return static_cast<int64_t>(raw);
  const uint64_t mag = (raw & ((uint64_t{1} << (bits - 1)) - 1)) | (uint64_t{1} << (bits - 1));
  if (rng() % 2) return -static_cast<int64_t>(mag);
  return static_cast<int64_t>(mag);
}

int64_t scaled(std::mt19937& rng, int exp) {
  std::uniform_real_distribution<double> unit(-1.0, 1.0);
  return static_cast<int64_t>(std::ldexp(unit(rng), exp));
}

// a well-posed mode at a random scale, S2 up to 2^16 above S0 as the squared signed bin allows,
// with numerators far above or below it at times
sp::ModeSums random_solvable(std::mt19937& rng) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const int spread = rng() % 9;
  const int e = 2 + rng() % (60 - 2 * spread);
  sp::ModeSums m{};
  const double s0 = std::ldexp(0.25 + 0.75 * unit(rng), e);
  const double s2 = std::ldexp(0.25 + 0.75 * unit(rng), e + 2 * spread);
  const double rho = 2 * unit(rng) - 1;
  m.s0 = static_cast<int64_t>(s0);
  m.s2 = static_cast<int64_t>(s2);
  m.s1 = static_cast<int64_t>(rho * std::sqrt(s0 * s2));
  const int eu = std::min(62 - spread, std::max(0, e - 40 + static_cast<int>(rng() % 60)));
  m.ure = scaled(rng, eu);
  m.uim = scaled(rng, eu);
  m.vre = scaled(rng, eu + spread);
  m.vim = scaled(rng, eu + spread);
  return m;
}

bool random_full(Bench& tb) {
  tb.begin("random_full");
  for (int run = 0; run < 300; ++run) {
    for (auto& m : tb.sums()) {
      for (int s = 0; s < kSums; ++s) *field(m, s) = random_wide(tb.rng());
      if (tb.rng()() % 8 == 0) *field(m, tb.rng()() % kSums) = INT64_MIN;
      if (tb.rng()() % 8 == 0) *field(m, tb.rng()() % kSums) = INT64_MAX;
    }
    tb.solve_and_compare(tb.rng()() % (kHoldMax + 1));
  }
  return tb.end();
}

bool random_posed(Bench& tb) {
  tb.begin("random_posed");
  int updated = 0;
  for (int run = 0; run < 300; ++run) {
    for (auto& m : tb.sums()) m = random_solvable(tb.rng());
    Result r;
    if (tb.solve_and_compare(run % 2 ? kHoldMax : 4 + tb.rng()() % 30, &r) && r.update) ++updated;
  }
  tb.check(updated > 200, "only %d runs gave an update", updated);
  return tb.end();
}

// held modes of every kind, each built so that the bench knows the verdict
enum HoldKind {
  kZero,
  kS0Zero,
  kS0Negative,
  kS2Negative,
  kDetZero,
  kDetNegative,
  kEdgeKept,
  kEdgeHeld,
  kKinds
};

sp::ModeSums held_mode(std::mt19937& rng, HoldKind kind, int hold, bool* held) {
  sp::ModeSums m = random_solvable(rng);
  *held = true;
  switch (kind) {
    case kZero:
      m = sp::ModeSums{};
      break;
    case kS0Zero:
      m.s0 = 0;
      break;
    case kS0Negative:
      m.s0 = -1 - static_cast<int64_t>(rng() % 1000);
      break;
    case kS2Negative:
      m.s2 = -(int64_t{1} << (rng() % 63));
      break;
    // S1 and S2 at 2^8 and 2^16 times their primed values, as in the normalisation; U and V stay
    // below them, because a shift that leaves the primed sums at one half rounds a negative S1 to
    // 0 and the others to 1, which gives a positive determinant
    case kDetZero: {
      const int e = rng() % 47;
      const int64_t u_lim = int64_t{1} << e;
      m.s0 = int64_t{1} << e;
      m.s1 = int64_t{1} << (e + 8);
      m.s2 = int64_t{1} << (e + 16);
      if (rng() % 2) m.s1 = -m.s1;
      m.ure = static_cast<int64_t>(rng() % u_lim) - u_lim / 2;
      m.uim = static_cast<int64_t>(rng() % u_lim) - u_lim / 2;
      m.vre = m.ure * 256;
      m.vim = m.uim * 256;
      break;
    }
    case kDetNegative:
      m.s0 = 1000003;
      m.s2 = int64_t{999999} << 16;
      m.s1 = int64_t{1000002} << 8;
      break;
    case kEdgeKept:
    case kEdgeHeld: {
      // S0 has its leading one at bit 29 and S1 and S2 are exact multiples of 2^8 and 2^16, so
      // the normalisation shift is zero and the primed sums are known
      const int64_t s0 = (int64_t{1} << 29) + static_cast<int64_t>(rng() % (1 << 28));
      const int64_t s2 = (int64_t{1} << 29) + static_cast<int64_t>(rng() % (1 << 28));
      const int64_t d = s0 * s2;
      const int lo_d = sp::lo(static_cast<uint64_t>(d));
      const int target = kind == kEdgeKept ? lo_d - hold : lo_d - hold - 1;
      const int64_t want = 3 * (int64_t{1} << (target - 1));
      const int64_t s1 = static_cast<int64_t>(std::sqrt(static_cast<long double>(d - want)));
      m.s0 = s0;
      m.s2 = s2 << 16;
      m.s1 = (rng() % 2 ? s1 : -s1) * 256;
      m.ure = m.uim = m.vre = m.vim = 12345;
      const int64_t det = d - s1 * s1;
      if (sp::lo(static_cast<uint64_t>(det)) != target) std::printf("  edge case misbuilt\n");
      *held = kind == kEdgeHeld;
      break;
    }
    default:
      break;
  }
  return m;
}

bool hold_kinds(Bench& tb) {
  tb.begin("hold_kinds");
  for (int run = 0; run < 16 * kKinds; ++run) {
    const int hold = 1 + tb.rng()() % 24;
    unsigned want = 0;
    for (int k = 0; k < kModes; ++k) {
      bool held = false;
      const HoldKind kind = static_cast<HoldKind>((run + k) % kKinds);
      tb.sums()[k] = held_mode(tb.rng(), kind, hold, &held);
      if (k % 2 == 1 && kind != kEdgeKept && kind != kEdgeHeld) {
        tb.sums()[k] = random_solvable(tb.rng());
        tb.sums()[k].s0 = int64_t{1} << 40;
        tb.sums()[k].s2 = int64_t{1} << 56;
        tb.sums()[k].s1 = 0;
        held = false;
      }
      if (held) want |= 1u << k;
    }
    Result r;
    tb.solve_and_compare(hold, &r);
    tb.check(r.held == want, "held %x, built %x", r.held, want);
    tb.check(r.update == (want != (1u << kModes) - 1), "update %d with held %x", r.update, want);
    for (int k = 0; k < kModes; ++k) {
      if (!(want >> k & 1)) continue;
      // a held mode adds nothing, so a run with every mode held gives zero estimates
      if (want == (1u << kModes) - 1) {
        for (int c = 0; c < NUM_CH; ++c) {
          tb.check(r.ge[c] == 0 && r.te[c] == 0, "nonzero estimate of channel %d", c);
        }
      }
    }
  }

  // every mode held
  for (auto& m : tb.sums()) m = sp::ModeSums{};
  Result r;
  tb.solve_and_compare(8, &r);
  tb.check(r.held == (1u << kModes) - 1 && !r.update, "all-zero sums not held");
  for (int c = 0; c < NUM_CH; ++c) tb.check(r.ge[c] == 0 && r.te[c] == 0, "estimate not zero");
  return tb.end();
}

// x 2^shift, with noise below the rounding point or the low bits dropped
int64_t at_shift(std::mt19937& rng, int64_t primed, int shift) {
  if (shift <= 0) return primed >> -shift;
  const int64_t step = int64_t{1} << (shift - 1);
  const uint64_t raw = (static_cast<uint64_t>(rng()) << 32) | rng();
  return primed * (step * 2) + static_cast<int64_t>(raw % static_cast<uint64_t>(2 * step)) - step;
}

// largest magnitude of a primed value whose raw sum at the shift still fits 64 bits
int64_t primed_cap(int shift) {
  return int64_t{1} << std::max(0, std::min(30, 62 - std::max(shift, 0)));
}

// each of the three groups in turn sets the shift, over its whole range, with the sums of the
// other groups just inside their own range or empty, and S0 or S2 negative beyond every range
bool group_shifts(Bench& tb) {
  tb.begin("group_shifts");
  std::mt19937& rng = tb.rng();
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  int solved[3] = {};
  for (int run = 0; run < 240; ++run) {
    for (int k = 0; k < kModes; ++k) {
      const int g = (run + k) % 3;
      const bool on_s = run % 4 < 2;
      const int lead_max = g == 2 || (g == 0 && on_s) ? 62 : 63;
      const int lead = run % 16 == 0 ? lead_max : rng() % (lead_max + 1);
      const int ns = lead - 29 - 8 * g;
      auto primed = [&](int g2, double scale) {
        const double cap = static_cast<double>(primed_cap(ns + 8 * g2));
        return static_cast<int64_t>(scale * cap * (0.25 + 0.75 * unit(rng)));
      };
      sp::ModeSums m{};
      const double rho = 2 * unit(rng) - 1;
      const int64_t s0 = primed(0, 1.0);
      const int64_t s2 = primed(2, 1.0);
      const int64_t cap1 = primed_cap(ns + 8) - 1;
      const int64_t s1 =
          std::clamp(static_cast<int64_t>(rho * std::sqrt(1.0 * s0 * s2)), -cap1, cap1);
      m.s0 = at_shift(rng, s0, ns);
      m.s1 = at_shift(rng, s1, ns + 8);
      m.s2 = at_shift(rng, s2, ns + 16);
      m.ure = at_shift(rng, primed(0, 2 * unit(rng) - 1), ns);
      m.uim = at_shift(rng, primed(0, 2 * unit(rng) - 1), ns);
      m.vre = at_shift(rng, primed(1, 2 * unit(rng) - 1), ns + 8);
      m.vim = at_shift(rng, primed(1, 2 * unit(rng) - 1), ns + 8);

      // the leading sum of the group, all ones so that it rounds up to 2^30, or a single one
      const uint64_t top = uint64_t{1} << lead;
      int64_t peak = static_cast<int64_t>(run % 2 ? top | (top - 1) : top);
      if (lead == 63) {
        peak = INT64_MIN;
      } else if (rng() % 2 && !(on_s && g != 1)) {
        peak = -peak;
      }
      switch (g) {
        case 0:
          if (on_s) {
            m.s0 = peak;
          } else {
            m.ure = peak;
          }
          break;
        case 1:
          if (on_s) {
            m.s1 = peak;
          } else {
            m.vim = peak;
          }
          break;
        default:
          m.s2 = peak;
          break;
      }

      // an empty group, or S0 or S2 negative and far beyond the range of its own group
      switch (run % 11) {
        case 3:
          if (g != 1) m.vre = m.vim = m.s1 = 0;
          break;
        case 5:
          if (g != 0) m.ure = m.uim = m.s0 = 0;
          break;
        case 7:
          if (g == 1) {
            m.ure = m.uim = 0;
            m.s0 = INT64_MIN + static_cast<int64_t>(rng() % 1000);
          }
          break;
        case 9:
          if (g == 0) m.s2 = -(int64_t{1} << (40 + rng() % 23));
          break;
        default:
          break;
      }
      tb.sums()[k] = m;
      if (!mode_estimate(m, 40).held) ++solved[g];
    }
    tb.solve_and_compare(40);
  }
  for (int g = 0; g < 3; ++g) {
    tb.check(solved[g] > 10 * kModes, "group %d set the shift of only %d solved modes", g,
             solved[g]);
  }
  std::printf("  group_shifts: %d, %d and %d solved modes with the shift set by each group\n",
              solved[0], solved[1], solved[2]);
  return tb.end();
}

// numerators far above the diagonal drive A and B into saturation
bool saturation(Bench& tb) {
  tb.begin("saturation");
  int sat_seen = 0;
  int64_t ge_peak = 0;
  int64_t te_peak = 0;
  for (int run = 0; run < 200; ++run) {
    const int sign = run % 4;
    for (auto& m : tb.sums()) {
      // U reaches S0 times 2^4 to 2^27, and V as much above S1 and S2, short of the point where
      // S0 and S2 vanish in the normalisation
      const bool rail = run % 5 == 0;
      const int e = rail ? 36 + tb.rng()() % 7 : 1 + tb.rng()() % 27;
      const uint64_t raw = (static_cast<uint64_t>(tb.rng()()) << 32) | tb.rng()();
      m.s0 = int64_t{1} << e;
      m.s2 = int64_t{1} << (e + 16);
      m.s1 = run % 3 == 0 ? 0 : static_cast<int64_t>(raw % (uint64_t{1} << (e + 7)));
      const int64_t big = rail ? INT64_MAX >> 8 : int64_t{1} << (e + 4 + tb.rng()() % 24);
      m.ure = sign & 1 ? -big : big;
      m.uim = run % 7 == 0 && rail ? INT64_MIN >> 8 : (sign & 2 ? big : -big);
      m.vre = (sign & 2 ? -big : big) * 256;
      m.vim = run % 6 == 0 ? 0 : big * 256;
      if (run % 10 == 9) m = random_solvable(tb.rng());
    }
    for (const auto& m : tb.sums()) {
      const sp::ModeEst est = mode_estimate(m, 40);
      if (!est.held && (std::llabs(est.are) == kSat32 || std::llabs(est.bre) == kSat32 ||
                        est.are == -kSat32 - 1 || est.bim == -kSat32 - 1)) {
        ++sat_seen;
      }
    }
    Result r;
    tb.solve_and_compare(40, &r);
    for (int c = 0; c < NUM_CH; ++c) {
      ge_peak = std::max<int64_t>(ge_peak, std::llabs(r.ge[c]));
      te_peak = std::max<int64_t>(te_peak, std::llabs(r.te[c]));
    }
  }
  tb.check(sat_seen > 20 * kModes, "saturation reached in only %d modes", sat_seen);
  // with every mode at the rail a channel estimate reaches (M - 1) 2^31, and te 1/pi of that
  const double rail = std::ldexp(NUM_CH - 1.0, 31);
  tb.check(ge_peak >= rail / 2, "ge peaked at %" PRId64, ge_peak);
  tb.check(te_peak >= rail / (2 * std::acos(-1.0)), "te peaked at %" PRId64, te_peak);
  return tb.end();
}

// synthetic traffic with known gain and skew residuals per channel
struct Tone {
  double freq;
  double amp;
  double phase;
};

struct Traffic {
  std::vector<Tone> tones;
  double gain[NUM_CH];
  double skew[NUM_CH];
};

void capture(const Traffic& t, int64_t start, int32_t s[sp::kNb]) {
  const double pi = std::acos(-1.0);
  for (int n = 0; n < sp::kNb; ++n) {
    const int c = n % NUM_CH;
    const double time = static_cast<double>(start + n) + t.skew[c];
    double v = 0;
    for (const Tone& tone : t.tones) v += tone.amp * std::cos(2 * pi * tone.freq * time + tone.phase);
    v *= 1 + t.gain[c];
    const double q = std::round(v);
    s[n] = static_cast<int32_t>(std::max(-4096.0, std::min(4095.0, q)));
  }
}

// one epoch through the model: P over 16 blocks, the weights, then the sums of the epoch
std::vector<sp::ModeSums> epoch_sums(const Traffic& t, int blocks, int floor_log2,
                                     std::mt19937& rng) {
  static uint64_t p[256];
  uint16_t r[256];
  int32_t s[sp::kNb];
  for (auto& v : p) v = 0;
  int64_t start = static_cast<int64_t>(rng() % 4096) * 16;
  for (int b = 0; b < 16; ++b, start += 2048 * 16) {
    capture(t, start, s);
    sp::power_add(p, sp::transform(s));
  }
  sp::form_weights(p, NUM_CH, floor_log2, r);
  std::vector<sp::ModeSums> sums(kModes, sp::ModeSums{});
  bool sat = false;
  for (int b = 0; b < blocks; ++b, start += 2048 * 16) {
    capture(t, start, s);
    const sp::Spectrum y = sp::transform(s);
    const std::vector<sp::ModeSums> blk = sp::block_sums(y, r, NUM_CH);
    for (int k = 0; k < kModes; ++k) {
      sp::ModeSums& e = sums[k];
      sp::ModeSums b2 = blk[k];
      for (int f = 0; f < kSums; ++f) *field(e, f) = sp::fold(*field(e, f), *field(b2, f), y.exp, &sat);
    }
  }
  return sums;
}

Traffic make_traffic(std::mt19937& rng, double gain_amp, double skew_amp, double lo_freq,
                     double hi_freq, double rms) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  Traffic t;
  const int count = 96;
  for (int i = 0; i < count; ++i) {
    const double f = lo_freq + (hi_freq - lo_freq) * unit(rng);
    t.tones.push_back({f, rms * std::sqrt(2.0 / count), 2 * std::acos(-1.0) * unit(rng)});
  }
  for (int c = 0; c < NUM_CH; ++c) {
    t.gain[c] = gain_amp * (2 * unit(rng) - 1);
    t.skew[c] = skew_amp * (2 * unit(rng) - 1);
  }
  return t;
}

// residuals of the traffic without their channel mean, in the units of ge and te
void truth(const Traffic& t, double ge[], double te[]) {
  double gm = 0;
  double tm = 0;
  for (int c = 0; c < NUM_CH; ++c) {
    gm += t.gain[c] / NUM_CH;
    tm += t.skew[c] / NUM_CH;
  }
  for (int c = 0; c < NUM_CH; ++c) {
    ge[c] = std::ldexp(t.gain[c] - gm, 28);
    te[c] = std::ldexp(t.skew[c] - tm, 26);
  }
}

// bands in bins whose images, at every mode, land clear of the band and of its mirror
struct Band {
  int lo;
  int hi;
};
constexpr Band kBands[2] = {NUM_CH == 4   ? Band{70, 120}
                            : NUM_CH == 8 ? Band{70, 90}
                                          : Band{52, 62},
                            NUM_CH == 4   ? Band{150, 180}
                            : NUM_CH == 8 ? Band{170, 185}
                                          : Band{180, 190}};

bool realistic(Bench& tb) {
  tb.begin("realistic");
  const double gain_amp = 0.01;
  const double skew_amp = 0.005;
  double worst_gain = 0;
  double worst_skew = 0;
  double worst_dbl = 0;
  double worst_ge = 0;
  double worst_te = 0;
  for (int run = 0; run < 6; ++run) {
    // a low and a high band, gain alone, skew alone and both, loud and quiet
    const Band& band = kBands[run % 2];
    const Traffic t = make_traffic(tb.rng(), run / 2 == 1 ? 0.0 : gain_amp,
                                   run / 2 == 0 ? 0.0 : skew_amp, band.lo / 512.0,
                                   band.hi / 512.0, run % 3 == 2 ? 100.0 : 600.0);
    tb.sums() = epoch_sums(t, 32, kFloorLog2, tb.rng());
    Result r;
    if (!tb.solve_and_compare(12, &r)) continue;
    tb.check(r.held == 0 && r.update, "a mode of broadband traffic held (%x)", r.held);

    const DoubleSolve dbl = double_solve(tb.sums(), r.held);
    double ge_true[NUM_CH];
    double te_true[NUM_CH];
    double ge_scale = 0;
    double te_scale = 0;
    truth(t, ge_true, te_true);
    for (int c = 0; c < NUM_CH; ++c) {
      ge_scale = std::max(ge_scale, std::fabs(ge_true[c]));
      te_scale = std::max(te_scale, std::fabs(te_true[c]));
    }
    for (int c = 0; c < NUM_CH; ++c) {
      // the integer solve against the same fit in long double
      const long double dg = std::fabs(r.ge[c] - dbl.ge[c]);
      const long double dt = std::fabs(r.te[c] - dbl.te[c]);
      worst_dbl = std::max({worst_dbl, static_cast<double>(dg / dbl.ge_tol[c]),
                            static_cast<double>(dt / dbl.te_tol[c])});
      worst_ge = std::max(worst_ge, static_cast<double>(dg));
      worst_te = std::max(worst_te, static_cast<double>(dt));
      tb.check(dg <= dbl.ge_tol[c], "ge[%d] %" PRId64 ", double %.1Lf, bound %.1Lf", c, r.ge[c],
               dbl.ge[c], dbl.ge_tol[c]);
      tb.check(dt <= dbl.te_tol[c], "te[%d] %" PRId64 ", double %.1Lf, bound %.1Lf", c, r.te[c],
               dbl.te[c], dbl.te_tol[c]);
      // the residuals put into the traffic, within the bias of the fit itself
      const double eg = std::fabs(r.ge[c] - ge_true[c]);
      const double et = std::fabs(r.te[c] - te_true[c]);
      const double gain_bound = kGainRecovery * ge_scale + kSkewIntoGain * te_scale + 64;
      const double skew_bound = kSkewRecovery * te_scale + kGainIntoSkew * ge_scale + 64;
      worst_gain = std::max(worst_gain, eg / gain_bound);
      worst_skew = std::max(worst_skew, et / skew_bound);
      tb.check(eg < gain_bound, "ge[%d] %" PRId64 ", injected %.0f", c, r.ge[c], ge_true[c]);
      tb.check(et < skew_bound, "te[%d] %" PRId64 ", injected %.0f", c, r.te[c], te_true[c]);
    }
  }
  std::printf("  realistic: worst error %.3f (gain) and %.3f (skew) of the bound against the "
              "injected residuals; against the double solve %.3f of the bound, %.0f units of ge "
              "and %.0f of te\n",
              worst_gain, worst_skew, worst_dbl, worst_ge, worst_te);
  return tb.end();
}

// fixed run length, back-to-back runs, results held while idle and a reset mid-run
bool protocol(Bench& tb) {
  tb.begin("protocol");
  for (auto& m : tb.sums()) m = random_solvable(tb.rng());
  tb.solve_and_compare(20);
  tb.solve_and_compare(20);
  Result first = tb.result();
  tb.idle(50);
  Result later = tb.result();
  for (int c = 0; c < NUM_CH; ++c) {
    tb.check(first.ge[c] == later.ge[c] && first.te[c] == later.te[c], "result moved while idle");
  }
  for (auto& m : tb.sums()) m = random_solvable(tb.rng());
  tb.solve_and_compare(5);
  tb.reset();
  tb.check(tb.result().held == 0 && !tb.result().update, "held or update set after reset");
  tb.solve_and_compare(kHoldMax);
  return tb.end();
}

// beat contexts and sums

int64_t random_u64(std::mt19937& rng) {
  return static_cast<int64_t>((static_cast<uint64_t>(rng()) << 32) | rng());
}

// a positive value with its leading one at bit lead
int64_t with_lead(std::mt19937& rng, int lead) {
  const uint64_t top = uint64_t{1} << lead;
  return static_cast<int64_t>(top | (static_cast<uint64_t>(random_u64(rng)) & (top - 1)));
}

Beat random_context(std::mt19937& rng) {
  Beat b;
  b.valid = true;
  b.bin = 4 + static_cast<int>(rng() % 249);
  b.mode = 1 + static_cast<int>(rng() % kModes);
  b.mirror = rng() % 2;
  b.freq = rng() % 8 == 0 ? 0 : static_cast<int>(rng() % 16384);
  b.factor = rng() % 4 == 0 ? 65536 : static_cast<int>(rng() % (1 << 20));
  return b;
}

uint64_t below(std::mt19937& rng, uint64_t limit) { return random_u64(rng) % (limit + 1); }

// a BTq that keeps the line steady, most often within 1/8 of the limit, where the sums of a
// steady tone fall
void steady_btq(std::mt19937& rng, Beat& b) {
  const uint64_t limit = static_cast<uint64_t>(steady_limit(b));
  b.btq = static_cast<int64_t>(rng() % 4 == 0 ? below(rng, limit) : limit - below(rng, limit / 8));
}

// sums over 64 bits of every length and sign, BQ positive, BN at least 2 and a steady line
void random_beat_sums(std::mt19937& rng, Beat& b) {
  b.bpre = random_wide(rng);
  b.bpim = random_wide(rng);
  b.btre = random_wide(rng);
  b.btim = random_wide(rng);
  b.bq = with_lead(rng, rng() % 63);
  b.bn = static_cast<uint16_t>(rng() % 4 == 0 ? 2 + rng() % 30 : 2 + rng() % 65534);
  steady_btq(rng, b);
}

// beat sums of blocks of Y(b) at exponent steps dE, scaled as the estimator scales them
void add_blocks(Beat& b, const std::vector<std::pair<std::complex<double>, int>>& ys) {
  b.bpre = b.bpim = b.bq = b.btre = b.btim = b.btq = 0;
  b.bn = static_cast<uint16_t>(ys.size());
  auto add = [](int64_t& acc, i128 v) { acc = static_cast<int64_t>(sat128(acc + v, 64, nullptr)); };
  for (const auto& [y, de] : ys) {
    const int64_t yre = std::clamp<int64_t>(std::llround(y.real()), -32768, 32767);
    const int64_t yim = std::clamp<int64_t>(std::llround(y.imag()), -32768, 32767);
    const int64_t pre = yre * yre - yim * yim;
    const int64_t pim = 2 * yre * yim;
    const int64_t q = yre * yre + yim * yim;
    add(b.bpre, sh128(pre, -2 * de));
    add(b.bpim, sh128(pim, -2 * de));
    add(b.bq, sh128(q, -2 * de));
    add(b.btre, sh128((i128{pre} * q) >> 16, -4 * de));
    add(b.btim, sh128((i128{pim} * q) >> 16, -4 * de));
    add(b.btq, sh128((i128{q} * q) >> 16, -4 * de));
  }
}

// the beat sums of blocks whose bin holds A + h conj(A), A at a random phase per block and at
// an exponent E that moves by up to 3 from the first block's
void block_beat_sums(std::mt19937& rng, Beat& b, std::complex<double> h, double amp, int blocks) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const double pi = std::acos(-1.0);
  std::vector<std::pair<std::complex<double>, int>> ys;
  for (int j = 0; j < blocks; ++j) {
    const int de = static_cast<int>(rng() % 7) - 3;
    const std::complex<double> a = std::polar(amp * std::ldexp(1.0, -de), 2 * pi * unit(rng));
    ys.push_back({a + h * std::conj(a), de});
  }
  add_blocks(b, ys);
}

// the beat sums of blocks whose bin holds band-limited noise, a complex Gaussian Y(b) of sigma
// in each part
void noise_beat_sums(std::mt19937& rng, Beat& b, double sigma, int blocks) {
  std::normal_distribution<double> gauss(0.0, 1.0);
  std::vector<std::pair<std::complex<double>, int>> ys;
  for (int j = 0; j < blocks; ++j) {
    const int de = static_cast<int>(rng() % 7) - 3;
    const double scale = sigma * std::ldexp(1.0, -de);
    ys.push_back({std::complex<double>(scale * gauss(rng), scale * gauss(rng)), de});
  }
  add_blocks(b, ys);
}

// what the runs of a case reached
struct BeatCover {
  int rows = 0;
  int s_zero = 0;
  int s_left = 0;
  int s_even = 0;
  int s_right = 0;
  int et_zero = 0;
  int et_pos = 0;
  int mirror[2] = {};
  int nu_neg = 0;
  int nu_pos = 0;
  int nu_zero = 0;
  int z_sat = 0;
  int hv_sat = 0;
  int wide_addend = 0;
  int w_top = 0;
  int sat_hi[kSums] = {};
  int sat_lo[kSums] = {};

  void add(const Beat& b, const Row& r, unsigned hi, unsigned lo) {
    if (!r.on) return;
    ++rows;
    ++(r.s == 0 ? s_zero : 2 * r.s < 16 ? s_left : 2 * r.s == 16 ? s_even : s_right);
    ++(r.et == 0 ? et_zero : et_pos);
    ++mirror[b.mirror];
    ++(r.nu < 0 ? nu_neg : r.nu > 0 ? nu_pos : nu_zero);
    z_sat += r.z_sat;
    hv_sat += r.hv_sat;
    w_top += r.ew == 32;
    bool wide = false;
    for (int f = 0; f < kSums; ++f) {
      wide |= mag128(r.d[f]) >= (u128{1} << 64);
      sat_hi[f] += hi >> f & 1;
      sat_lo[f] += lo >> f & 1;
    }
    wide_addend += wide;
  }

  // S0 and S2 only grow, so they saturate at the top only
  void require(Bench& tb) const {
    const std::pair<const char*, int> need[] = {
        {"s = 0", s_zero},      {"0 < 2 s < 16", s_left}, {"2 s = 16", s_even},
        {"2 s > 16", s_right},  {"et = 0", et_zero},      {"et > 0", et_pos},
        {"mirror 0", mirror[0]}, {"mirror 1", mirror[1]}, {"nu < 0", nu_neg},
        {"nu > 0", nu_pos},     {"nu = 0", nu_zero},      {"Z saturated", z_sat},
        {"hv saturated", hv_sat}};
    for (const auto& n : need) tb.check(n.second > 0, "no row with %s", n.first);
    tb.check(wide_addend > 0, "no addend beyond 64 bits");
    tb.check(w_top > 0, "no row with w at 2^62 or above");
    for (int f = 0; f < kSums; ++f) {
      tb.check(sat_hi[f] > 0, "sum %d never saturated at the top", f);
      if (f == kSelS0 || f == kSelS2) continue;
      tb.check(sat_lo[f] > 0, "sum %d never saturated at the bottom", f);
    }
  }

  void print(const char* name) const {
    std::printf("  %s: %d rows, s 0/left/16/right %d/%d/%d/%d, et 0/pos %d/%d, Z sat %d, "
                "hv sat %d, wide addends %d, w at 2^62 %d\n",
                name, rows, s_zero, s_left, s_even, s_right, et_zero, et_pos, z_sat, hv_sat,
                wide_addend, w_top);
  }
};

// one run on the bench's context and sums, with what its row reached
void run_beat(Bench& tb, BeatCover& cover, int hold) {
  unsigned hi = 0;
  unsigned lo = 0;
  const Row row = beat_row(tb.beat(), tb.sums()[tb.beat().mode - 1].s0);
  with_row(tb.sums(), tb.beat(), row, &hi, &lo);
  cover.add(tb.beat(), row, hi, lo);
  tb.solve_and_compare(hold);
}

// a context that would form a row, with one of the four conditions broken
bool beat_off(Bench& tb) {
  tb.begin("beat_off");
  std::mt19937& rng = tb.rng();
  int kinds[4] = {};
  int would_differ = 0;
  for (int run = 0; run < 96; ++run) {
    for (auto& m : tb.sums()) m = random_solvable(rng);
    Beat b = random_context(rng);
    random_beat_sums(rng, b);
    tb.beat() = b;
    const Row on = beat_row(b, tb.sums()[b.mode - 1].s0);
    tb.check(on.on, "the context before the break forms no row");
    const Result plain = model_solve(tb.sums(), 20);
    const Result with = model_solve(with_row(tb.sums(), b, on), 20);
    bool differ = with.held != plain.held;
    for (int c = 0; c < NUM_CH; ++c) {
      differ |= with.ge[c] != plain.ge[c] || with.te[c] != plain.te[c];
    }
    would_differ += differ;

    const int kind = run % 4;
    ++kinds[kind];
    switch (kind) {
      case 0:
        tb.beat().valid = false;
        break;
      case 1:
        tb.beat().bn = static_cast<uint16_t>(rng() % 2);
        break;
      case 2:
        tb.beat().bq = run % 8 == 2 ? 0 : (run % 16 == 6 ? INT64_MIN : -with_lead(rng, rng() % 63));
        break;
      default:
        tb.sums()[b.mode - 1].s0 = run % 8 == 3 ? 0 : -with_lead(rng, rng() % 63);
        break;
    }
    tb.check(!beat_row(tb.beat(), tb.sums()[b.mode - 1].s0).on, "a broken context forms a row");
    Result got;
    tb.solve_and_compare(20, &got);
    const Result want = model_solve(tb.sums(), 20);
    tb.check(got.held == want.held, "held %x without a row, %x wanted", got.held, want.held);
    for (int c = 0; c < NUM_CH; ++c) {
      tb.check(got.ge[c] == want.ge[c] && got.te[c] == want.te[c], "channel %d moved without a row",
               c);
    }
  }
  tb.check(would_differ > 48, "the row would have changed only %d of 96 runs", would_differ);
  std::printf("  beat_off: %d, %d, %d and %d runs without valid, BN, BQ and S0; %d would have "
              "changed with the row\n",
              kinds[0], kinds[1], kinds[2], kinds[3], would_differ);
  return tb.end();
}

// sums of every length and sign, the mode sums posed or not
bool beat_random(Bench& tb) {
  tb.begin("beat_random");
  std::mt19937& rng = tb.rng();
  BeatCover cover;
  for (int run = 0; run < 300; ++run) {
    for (auto& m : tb.sums()) {
      if (run % 3 == 0) {
        for (int f = 0; f < kSums; ++f) *field(m, f) = random_wide(rng);
      } else {
        m = random_solvable(rng);
      }
    }
    Beat b = random_context(rng);
    random_beat_sums(rng, b);
    tb.beat() = b;
    run_beat(tb, cover, run % 2 ? kHoldMax : 4 + rng() % 30);
  }
  tb.check(cover.rows > 200, "only %d rows", cover.rows);
  cover.print("beat_random");
  return tb.end();
}

// blocks whose bin holds a known image h, which the row finds as H = h 2^24 when F is 2^16
bool beat_blocks(Bench& tb) {
  tb.begin("beat_blocks");
  std::mt19937& rng = tb.rng();
  std::uniform_real_distribution<double> unit(-1.0, 1.0);
  double worst = 0;
  for (int run = 0; run < 40; ++run) {
    for (auto& m : tb.sums()) m = random_solvable(rng);
    Beat b = random_context(rng);
    b.factor = 65536;
    const std::complex<double> h(0.02 * unit(rng), 0.02 * unit(rng));
    block_beat_sums(rng, b, h, 1000 + 2000 * std::fabs(unit(rng)), 64 + rng() % 400);
    tb.beat() = b;
    const Row row = beat_row(b, tb.sums()[b.mode - 1].s0);
    const std::complex<double> want = b.mirror ? std::conj(h) : h;
    const std::complex<double> got(std::ldexp(static_cast<double>(row.h[0]), -24),
                                   std::ldexp(static_cast<double>(row.h[1]), -24));
    // the random phases of BN blocks leave z off by about 0.8 / sqrt(BN) of the image, and by
    // up to about four times that in the tail
    const double err = std::abs(got - want) / (std::abs(h) + 0.001) * std::sqrt(b.bn);
    worst = std::max(worst, err);
    tb.check(row.on && err < 4.0, "H %.5f%+.5fj against the image %.5f%+.5fj, BN %u", got.real(),
             got.imag(), want.real(), want.imag(), b.bn);
    tb.solve_and_compare(20);
  }
  std::printf("  beat_blocks: worst error of H %.3f / sqrt(BN) of the image\n", worst);
  return tb.end();
}

// the corners of the row, one kind per run
bool beat_edges(Bench& tb) {
  tb.begin("beat_edges");
  std::mt19937& rng = tb.rng();
  BeatCover cover;
  for (int run = 0; run < 480; ++run) {
    for (auto& m : tb.sums()) m = random_solvable(rng);
    Beat b = random_context(rng);
    random_beat_sums(rng, b);
    sp::ModeSums& m = tb.sums()[b.mode - 1];
    const int kind = run % 12;
    switch (kind) {
      // s = 0, 0 < 2 s < 16, 2 s = 16 and 2 s > 16
      case 0:
        b.bq = with_lead(rng, rng() % 30);
        break;
      case 1:
        b.bq = with_lead(rng, 30 + rng() % 7);
        break;
      case 2:
        b.bq = with_lead(rng, 37);
        break;
      case 3:
        b.bq = with_lead(rng, 38 + rng() % 25);
        break;
      // a short BT under a small BQ, which often leaves et at 0, and BT at its limits with BN
      // at its top
      case 4:
        b.btre = random_wide(rng) >> 40;
        b.btim = random_wide(rng) >> 40;
        b.bq = with_lead(rng, 20 + rng() % 10);
        break;
      case 5:
        b.btre = rng() % 2 ? INT64_MIN : INT64_MAX;
        b.btim = random_u64(rng);
        b.bn = 65535;
        break;
      // a small den under a large cov saturates Z, and the largest nu then saturates hv
      case 6:
        b.bq = 1 + rng() % 4096;
        b.factor = (1 << 20) - 1;
        b.freq = 16383;
        break;
      // w at 2^62 and at the top
      case 7:
        m.s0 = rng() % 2 ? int64_t{1} << 62 : INT64_MAX;
        break;
      // sums of the mode at the limit the row pushes them through, and the row beyond 2^64
      case 8:
      case 9:
      case 10: {
        if (kind >= 9) m.s0 = with_lead(rng, 62);
        if (kind == 10) {
          b.freq = 8192 + rng() % 8192;
          b.factor = (1 << 20) - 1;
          b.bq = 1 + rng() % 4096;
          steady_btq(rng, b);
        }
        const Row r = beat_row(b, m.s0);
        for (int f = 0; f < kSums; ++f) {
          if (f == kSelS0 || r.d[f] == 0) continue;
          const int64_t slack = static_cast<int64_t>(rng() % 1024);
          *field(m, f) = r.d[f] > 0 ? INT64_MAX - slack : INT64_MIN + slack;
        }
        break;
      }
      // no line offset, which zeroes nu
      default:
        b.freq = 0;
        break;
    }
    steady_btq(rng, b);
    tb.beat() = b;
    run_beat(tb, cover, 4 + rng() % 30);
  }
  cover.require(tb);
  cover.print("beat_edges");
  return tb.end();
}

// BN and BQ for which the u of the last steady BTq has its leading one at 30 + eu, with BQ at
// s = 0 (range 0) or in one of the three ranges of s > 0; 9 q' q' / (8 BN) is put in the middle
// of its octave, and q' at 2^30 - 1 for odd eu above s = 0; false where no BN of 2 to 65535
// does, and the top eu of 29 is reached only by BN = 2 under q' near 2^30, which puts
// 9 q' q' / 16 just above 2^59
bool limit_sums(std::mt19937& rng, Beat& b, int range, int eu) {
  const double v = (eu == 29 ? 1.125 : 1.5) * std::ldexp(1.0, 30 + eu);
  if (range == 0) {
    const double bn_max = std::min(65535.0, std::floor(0.7 * std::ldexp(1.0, 30 - eu)));
    if (bn_max < 2) return false;
    b.bn = static_cast<uint16_t>(2 + rng() % static_cast<uint32_t>(bn_max - 1));
    b.bq = std::llround(std::sqrt(8.0 * b.bn * v / 9.0));
    if (b.bq >= (int64_t{1} << 30)) return false;
  } else {
    const int lead_max = std::min(62, 29 + (47 - eu) / 2);
    const int lead = range == 1   ? 30 + static_cast<int>(rng() % 7)
                     : range == 2 ? 37
                     : lead_max < 38 ? -1
                                     : 38 + static_cast<int>(rng() % (lead_max - 37));
    if (lead < 0) return false;
    const int s = lead - 29;
    const int64_t q = eu % 2 == 1 ? (int64_t{1} << 30) - 1 - static_cast<int64_t>(rng() % 64)
                                  : with_lead(rng, 29);
    const double bn = std::round(9.0 * static_cast<double>(q) * static_cast<double>(q) / (8.0 * v));
    if (bn < 2 || bn > 65535) return false;
    b.bn = static_cast<uint16_t>(bn);
    b.bq = (q << s) | static_cast<int64_t>(random_u64(rng) & ((int64_t{1} << s) - 1));
  }
  return steady_limit(b) < INT64_MAX;
}

// a BN of 2^j and q' = odd 2^17 at s = 8 or 9, for which 9 q' q' / (8 BN) is a u that the
// shift of BTq and the mantissa um both keep whole; the BTq of that u is returned
int64_t tie_sums(std::mt19937& rng, Beat& b) {
  const int j = 1 + static_cast<int>(rng() % 15);
  const int s = 8 + static_cast<int>(rng() % 2);
  const int64_t odd = (int64_t{1} << 12) + 2 * static_cast<int64_t>(rng() % 2048) + 1;
  const int64_t q = odd << 17;
  b.bn = static_cast<uint16_t>(1 << j);
  b.bq = (q << s) | static_cast<int64_t>(rng() % (1u << s));
  const int64_t u = 9 * odd * odd << (31 - j);
  return u << (2 * s - 16);
}

// the smallest BTq whose left side reaches 2^64, INT64_MAX when none does
int64_t wide_limit(Beat b) {
  auto wide = [&](int64_t btq) {
    b.btq = btq;
    return steadiness(b).left >= (i128{1} << 64);
  };
  if (!wide(INT64_MAX)) return INT64_MAX;
  int64_t lo = 0;
  int64_t hi = INT64_MAX;
  while (hi - lo > 1) {
    const int64_t mid = lo + (hi - lo) / 2;
    (wide(mid) ? hi : lo) = mid;
  }
  return hi;
}

struct SteadyCover {
  int formed = 0;
  int refused = 0;
  int edges = 0;
  int would_differ = 0;
  int high_right = 0;
  int wide = 0;
  int negative = 0;
  uint64_t eu_seen = 0;
  double tone_worst = 0;
  double noise_least = 1e9;
};

// one run on sums whose steadiness is known, the row compared with the model's own test
void steady_run(Bench& tb, SteadyCover& cover, const Beat& b, bool want, const char* what,
                bool edge) {
  tb.beat() = b;
  const Row row = beat_row(b, tb.sums()[b.mode - 1].s0);
  const Steady st = steadiness(b);
  tb.check(row.ready && row.steady == want && row.on == want,
           "%s: row ready %d steady %d, steady %d wanted (BN %u BQ %" PRId64 " BTq %" PRId64 ")",
           what, row.ready, row.steady, want, b.bn, b.bq, b.btq);

  sp::BeatSums sums;
  sums.pre = b.bpre;
  sums.pim = b.bpim;
  sums.q = b.bq;
  sums.tre = b.btre;
  sums.tim = b.btim;
  sums.tq = b.btq;
  sums.n = b.bn;
  sp::BeatCtx ctx;
  ctx.valid = b.valid;
  ctx.bin = b.bin;
  ctx.mode = b.mode;
  ctx.mirror = b.mirror;
  ctx.freq = b.freq;
  ctx.factor = b.factor;
  std::vector<sp::ModeSums> model_modes = tb.sums();
  const sp::BeatRow model_row = sp::beat_row(sums, ctx, model_modes);
  tb.check(model_row.steady == row.steady && model_row.formed == row.on,
           "%s: the model has steady %d formed %d", what, model_row.steady, model_row.formed);

  // a decision at the edge is seen only where the row moves the result
  if (edge) {
    Row forced = row;
    forced.on = true;
    const Result plain = model_solve(tb.sums(), 20);
    const Result with = model_solve(with_row(tb.sums(), b, forced), 20);
    bool differ = with.held != plain.held;
    for (int c = 0; c < NUM_CH; ++c) {
      differ |= with.ge[c] != plain.ge[c] || with.te[c] != plain.te[c];
    }
    cover.would_differ += differ;
    ++cover.edges;
    cover.eu_seen |= uint64_t{1} << st.eu;
    cover.high_right += st.right >= (i128{1} << 63);
  }
  cover.wide += st.left >= (i128{1} << 64);
  cover.negative += b.btq < 0;
  ++(row.on ? cover.formed : cover.refused);
  tb.solve_and_compare(20);
}

// the row on either side of the steadiness boundary at every eu, at an exact tie and where the
// left side reaches 2^64, for the sums of a steady tone and of noise, and for BTq of every
// length and sign
bool beat_steady(Bench& tb) {
  tb.begin("beat_steady");
  std::mt19937& rng = tb.rng();
  SteadyCover cover;
  auto fresh = [&]() {
    for (auto& m : tb.sums()) m = random_solvable(rng);
    Beat b = random_context(rng);
    random_beat_sums(rng, b);
    return b;
  };

  // one and two units of BTq below and above the last steady value, at every eu there
  int ranges[4] = {};
  for (int eu = 0; eu <= 29; ++eu) {
    for (int range = 0; range < 4; ++range) {
      Beat b = fresh();
      if (!limit_sums(rng, b, range, eu)) continue;
      const int64_t limit = steady_limit(b);
      b.btq = limit;
      tb.check(steadiness(b).eu == eu, "limit at eu %d, %d wanted", steadiness(b).eu, eu);
      ++ranges[range];
      for (int step = -1; step <= 2; ++step) {
        b.btq = limit + step;
        steady_run(tb, cover, b, step <= 0, "limit", true);
      }
    }
  }

  // the tie 8 BN um 2^eu = 9 q' q', which is not steady, and one unit of BTq below it
  int ties = 0;
  for (int run = 0; run < 40; ++run) {
    Beat b = fresh();
    const int64_t tie = tie_sums(rng, b);
    b.btq = tie;
    const Steady exact = steadiness(b);
    tb.check(exact.left == exact.right, "tie misbuilt, BN %u BQ %" PRId64 " BTq %" PRId64, b.bn,
             b.bq, b.btq);
    tb.check(steady_limit(b) == tie - 1, "the steady limit is not one below the tie");
    b.btq = tie - run % 2;
    steady_run(tb, cover, b, run % 2 == 1, "tie", true);
    ++ties;
  }

  // a left side at 2^64 and just below it, which the 64 bits of the compare must tell apart
  for (int run = 0; run < 40; ++run) {
    Beat b = fresh();
    if (run % 4 == 0) b.bq = with_lead(rng, rng() % 30);
    int64_t first = wide_limit(b);
    if (first == INT64_MAX) {
      b.bq = with_lead(rng, rng() % 30);
      first = wide_limit(b);
    }
    b.btq = first - run % 2;
    steady_run(tb, cover, b, false, "2^64", false);
  }

  // a steady tone with its image, and a complex Gaussian Y(b), with BN sum q^2 / (sum q)^2
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  for (int run = 0; run < 40; ++run) {
    Beat b = fresh();
    const bool tone = run % 2 == 0;
    if (tone) {
      const std::complex<double> h = std::polar(0.03 * unit(rng), 2 * std::acos(-1.0) * unit(rng));
      block_beat_sums(rng, b, h, 500 + rng() % 3000, 32 + rng() % 400);
    } else {
      noise_beat_sums(rng, b, 200 + rng() % 2000, 64 + rng() % 400);
    }
    const double ratio = static_cast<double>(b.bn) * std::ldexp(static_cast<double>(b.btq), 16) /
                         (static_cast<double>(b.bq) * static_cast<double>(b.bq));
    if (tone) {
      cover.tone_worst = std::max(cover.tone_worst, ratio);
    } else {
      cover.noise_least = std::min(cover.noise_least, ratio);
    }
    steady_run(tb, cover, b, tone, tone ? "tone" : "noise", false);
  }

  // BTq of any length and sign, where a negative one gives a negative left side
  for (int run = 0; run < 40; ++run) {
    Beat b = fresh();
    b.btq = run % 4 == 0 ? INT64_MIN + static_cast<int64_t>(rng() % 2) : random_wide(rng);
    steady_run(tb, cover, b, steadiness(b).steady, "random", false);
  }

  const std::pair<const char*, int> need[] = {
      {"s = 0", ranges[0]},       {"0 < 2 s < 16", ranges[1]},
      {"2 s = 16", ranges[2]},    {"2 s > 16", ranges[3]},
      {"9 q' q' at 2^63 or above", cover.high_right},
      {"a left side at 2^64", cover.wide},
      {"a negative BTq", cover.negative}};
  for (const auto& n : need) tb.check(n.second > 0, "no run with %s", n.first);
  for (int eu = 0; eu <= 29; ++eu) {
    tb.check(cover.eu_seen >> eu & 1, "no run at the edge with eu = %d", eu);
  }
  tb.check(cover.would_differ > cover.edges * 3 / 4,
           "the row would have changed only %d of %d runs at the edge", cover.would_differ,
           cover.edges);
  tb.check(cover.tone_worst < 1.0625 && cover.noise_least > 1.25,
           "BN sum q^2 / (sum q)^2 up to %.4f for tones, down to %.4f for noise", cover.tone_worst,
           cover.noise_least);
  std::printf("  beat_steady: %d rows formed and %d refused, %d ties; %d of %d runs at the edge "
              "would have changed with the row; BN sum q^2 / (sum q)^2 up to %.4f for tones and "
              "down to %.4f for noise\n",
              cover.formed, cover.refused, ties, cover.would_differ, cover.edges,
              cover.tone_worst, cover.noise_least);
  return tb.end();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench tb(static_cast<uint32_t>(seed_plusarg()));
  const std::vector<Case> cases = {protocol,  random_full, random_posed, hold_kinds,
                                   group_shifts, saturation, realistic,  beat_off,
                                   beat_random,  beat_blocks, beat_edges,  beat_steady};
  return run_cases(tb, cases);
}
