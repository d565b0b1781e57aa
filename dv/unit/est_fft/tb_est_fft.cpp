#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtic_est_fft.h"
#include "port_bits.h"
#include "tic_model_spectral.h"
#include "verilated.h"

namespace {

namespace sp = tic::spectral;

constexpr int kWords = 32;
constexpr int kLanes = 16;
constexpr int kSw = 13;
constexpr int kPairs = 129;
constexpr int kSmin = -4096;
constexpr int kSmax = 4095;
constexpr long kBudget = 1500;
constexpr long kTimeout = 4000;

// a bin may differ from the double-precision DFT of x by this many units of 2^E; the
// rounding of the stages reaches about 16 at E = 0 over many seeds
constexpr double kErrorBound = 32.0;

using Samples = std::vector<int32_t>;

// seed from +seed=N, 1 without it
uint64_t seed_plusarg() {
  const char* plus = Verilated::commandArgsPlusMatch("seed=");
  if (!plus || !*plus) return 1;
  return std::strtoull(std::strchr(plus, '=') + 1, nullptr, 10);
}

struct Pair {
  int count = 0;
  int32_t lo_re = 0, lo_im = 0, hi_re = 0, hi_im = 0;
  int exp = -1;
};

struct Run {
  std::vector<Pair> pairs = std::vector<Pair>(kPairs);
  int bins = 0;
  int bad_index = 0;
  long last_bin = -1;
  long busy_fall = -1;
  bool busy_gap = false;
};

class Bench {
 public:
  explicit Bench(uint64_t seed)
      : context_(std::make_unique<VerilatedContext>()),
        dut_(std::make_unique<Vtic_est_fft>(context_.get())),
        rng_(seed) {}

  ~Bench() { dut_->final(); }

  std::mt19937& rng() { return rng_; }

  void reset() {
    dut_->i_rst_n = 0;
    dut_->i_cap_we = 0;
    dut_->i_start = 0;
    for (int i = 0; i < 4; ++i) tick();
    dut_->i_rst_n = 1;
    tick();
  }

  void begin(const std::string& name) {
    name_ = name;
    errors_ = 0;
  }

  bool end() {
    const bool ok = errors_ == 0;
    std::printf("%s est_fft/%s\n", ok ? "PASS" : "FAIL", name_.c_str());
    return ok;
  }

  void error(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    if (++errors_ > 8) return;
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    std::printf("  %s: %s\n", name_.c_str(), text);
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) tick();
  }

  // writes the block's words in the given order; start goes with the last write
  // when start_with_last is set, otherwise one cycle later
  void capture(const Samples& s, const std::vector<int>& order, bool start_with_last) {
    for (size_t k = 0; k < order.size(); ++k) {
      drive_word(order[k], s);
      dut_->i_cap_we = 1;
      dut_->i_start = (start_with_last && k + 1 == order.size()) ? 1 : 0;
      if (dut_->i_start) start_edge();
      tick();
    }
    dut_->i_cap_we = 0;
    if (!start_with_last) {
      dut_->i_start = 1;
      start_edge();
      tick();
    }
    dut_->i_start = 0;
  }

  void drive_garbage(int w) {
    Samples junk(sp::kNb);
    std::uniform_int_distribution<int> d(kSmin, kSmax);
    for (auto& v : junk) v = d(rng_);
    drive_word(w, junk);
    dut_->i_cap_we = 1;
    tick();
    dut_->i_cap_we = 0;
  }

  // waits for the last bin and checks the run against the model
  void finish(const Samples& s) {
    long waited = 0;
    while (!run_.busy_gap && run_.busy_fall < 0 && waited < kTimeout) {
      tick();
      ++waited;
    }
    if (run_.busy_fall < 0) {
      error("o_busy still high %ld cycles after i_start", waited);
      return;
    }
    check(s);
  }

  long max_cycles() const { return max_cycles_; }
  double worst_lsb() const { return worst_lsb_; }
  double worst_rel() const { return worst_rel_; }

 private:
  void drive_word(int w, const Samples& s) {
    dut_->i_cap_addr = static_cast<uint8_t>(w);
    for (int l = 0; l < kLanes; ++l) {
      put_bits(dut_->i_cap_data, kSw * l, kSw, static_cast<uint64_t>(s[kLanes * w + l]));
    }
  }

  void start_edge() {
    run_ = Run();
    started_ = true;
    since_start_ = 0;
  }

  void tick() {
    dut_->i_clk = 0;
    dut_->eval();
    dut_->i_clk = 1;
    dut_->eval();
    context_->timeInc(1);
    if (!started_) return;
    ++since_start_;
    if (dut_->o_busy && run_.busy_fall < 0) {
      busy_seen_ = true;
    }
    if (!dut_->o_busy && run_.busy_fall < 0) {
      if (since_start_ == 1) {
        run_.busy_gap = true;
      } else {
        run_.busy_fall = since_start_;
      }
    }
    if (dut_->o_bin_valid) {
      if (run_.busy_fall >= 0) run_.busy_gap = true;
      const int q = dut_->o_bin_idx;
      ++run_.bins;
      if (q > 128) {
        ++run_.bad_index;
        return;
      }
      Pair& p = run_.pairs[q];
      ++p.count;
      p.lo_re = static_cast<int32_t>(sign_extend(dut_->o_bin_lo & 0xffff, 16));
      p.lo_im = static_cast<int32_t>(sign_extend(dut_->o_bin_lo >> 16, 16));
      p.hi_re = static_cast<int32_t>(sign_extend(dut_->o_bin_hi & 0xffff, 16));
      p.hi_im = static_cast<int32_t>(sign_extend(dut_->o_bin_hi >> 16, 16));
      p.exp = dut_->o_bin_exp;
      run_.last_bin = since_start_;
    }
  }

  void check(const Samples& s) {
    started_ = false;
    const sp::Spectrum y = sp::transform(s.data());

    if (run_.busy_gap) error("o_busy low between i_start and the last bin");
    if (run_.bad_index) error("%d bins with an index above 128", run_.bad_index);
    if (run_.bins != kPairs) error("%d bin pairs, expected %d", run_.bins, kPairs);
    if (run_.last_bin > kBudget) {
      error("last bin %ld cycles after i_start, budget %ld", run_.last_bin, kBudget);
    }
    if (run_.busy_fall != run_.last_bin + 1 && run_.busy_fall != run_.last_bin + 2) {
      error("o_busy fell %ld cycles after i_start, last bin at %ld", run_.busy_fall,
            run_.last_bin);
    }
    max_cycles_ = std::max(max_cycles_, run_.last_bin);

    for (int q = 0; q < kPairs; ++q) {
      const Pair& p = run_.pairs[q];
      if (p.count != 1) {
        error("q %d seen %d times", q, p.count);
        continue;
      }
      if (p.exp != y.exp) error("q %d: E %d, model %d", q, p.exp, y.exp);
      if (p.lo_re != y.re[q] || p.lo_im != y.im[q]) {
        error("q %d: Y[q] (%d, %d), model (%d, %d)", q, p.lo_re, p.lo_im, y.re[q], y.im[q]);
      }
      int32_t hre = 0;
      int32_t him = 0;
      if (q < 128) {
        const int f = q == 0 ? 256 : 256 - q;
        hre = y.re[f];
        him = y.im[f];
      }
      if (p.hi_re != hre || p.hi_im != him) {
        error("q %d: high bin (%d, %d), expected (%d, %d)", q, p.hi_re, p.hi_im, hre, him);
      }
    }
    check_dft(s);
  }

  // the bins of the run against a double-precision DFT of x
  void check_dft(const Samples& s) {
    sp::Spectrum y{};
    y.exp = run_.pairs[0].exp;
    for (int q = 0; q < kPairs; ++q) {
      const Pair& p = run_.pairs[q];
      y.re[q] = p.lo_re;
      y.im[q] = p.lo_im;
      if (q < 128) {
        const int f = q == 0 ? 256 : 256 - q;
        y.re[f] = p.hi_re;
        y.im[f] = p.hi_im;
      }
    }
    std::vector<double> x(sp::kNb);
    for (int n = 0; n < sp::kNb; ++n) {
      const int64_t prod = int64_t{s[n]} * sp::window(n) + (1 << 11);
      x[n] = static_cast<double>(prod >> 12);
    }
    const double pi = std::acos(-1.0);
    const double scale = std::ldexp(1.0, y.exp);
    double worst = 0.0;
    double peak = 0.0;
    for (int f = 0; f <= 256; ++f) {
      std::complex<double> acc = 0.0;
      for (int n = 0; n < sp::kNb; ++n) {
        const double angle = -2.0 * pi * static_cast<double>((int64_t{f} * n) % sp::kNb) / sp::kNb;
        acc += x[n] * std::complex<double>(std::cos(angle), std::sin(angle));
      }
      const std::complex<double> got(y.re[f] * scale, y.im[f] * scale);
      worst = std::max(worst, std::abs(got - acc));
      peak = std::max(peak, std::abs(acc));
    }
    const double lsb = worst / scale;
    const double rel = peak > 0.0 ? worst / peak : 0.0;
    std::printf("  %s: E %d, last bin at %ld, DFT error %.2f LSB, %.1f dB below the largest bin\n",
                name_.c_str(), y.exp, run_.last_bin, lsb,
                rel > 0.0 ? -20.0 * std::log10(rel) : 999.0);
    worst_lsb_ = std::max(worst_lsb_, lsb);
    worst_rel_ = std::max(worst_rel_, rel);
    if (lsb > kErrorBound) error("DFT error %.2f LSB of Y 2^E, bound %.1f", lsb, kErrorBound);
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtic_est_fft> dut_;
  std::mt19937 rng_;
  std::string name_;
  int errors_ = 0;
  Run run_;
  bool started_ = false;
  bool busy_seen_ = false;
  long since_start_ = 0;
  long max_cycles_ = 0;
  double worst_lsb_ = 0.0;
  double worst_rel_ = 0.0;
};

std::vector<int> in_order() {
  std::vector<int> order(kWords);
  for (int w = 0; w < kWords; ++w) order[w] = w;
  return order;
}

int32_t clamp_s(double v) {
  const long r = std::lround(v);
  return static_cast<int32_t>(std::min<long>(kSmax, std::max<long>(kSmin, r)));
}

Samples uniform(Bench& b, int lo, int hi) {
  std::uniform_int_distribution<int> d(lo, hi);
  Samples s(sp::kNb);
  for (auto& v : s) v = d(b.rng());
  return s;
}

Samples gaussian(Bench& b, double sigma) {
  std::normal_distribution<double> d(0.0, sigma);
  Samples s(sp::kNb);
  for (auto& v : s) v = clamp_s(d(b.rng()));
  return s;
}

Samples tone(double bin, double dbfs, double phase) {
  const double amp = 4096.0 * std::pow(10.0, dbfs / 20.0);
  const double pi = std::acos(-1.0);
  Samples s(sp::kNb);
  for (int n = 0; n < sp::kNb; ++n) s[n] = clamp_s(amp * std::cos(2.0 * pi * bin * n / sp::kNb + phase));
  return s;
}

Samples constant(int32_t v) { return Samples(sp::kNb, v); }

bool one_block(Bench& b, const std::string& name, const Samples& s) {
  b.begin(name);
  b.capture(s, in_order(), false);
  b.finish(s);
  return b.end();
}

// the case must reach stages with a zero shift
bool small_block(Bench& b, const std::string& name, const Samples& s) {
  b.begin(name);
  sp::StageTrace trace{};
  sp::transform_traced(s.data(), &trace);
  int zero = 0;
  for (int t = 0; t < 9; ++t) zero += trace.sg[t] == 0;
  if (zero == 0) b.error("no stage with a zero shift");
  b.capture(s, in_order(), false);
  b.finish(s);
  return b.end();
}

int bitrev8(int q) {
  int r = 0;
  for (int b = 0; b < 8; ++b) r |= ((q >> b) & 1) << (7 - b);
  return r;
}

// true when the imaginary part of some conjugated split output, Y[256 - q], is
// formed from a value that sits exactly on a rounding tie
bool conj_tie(const Samples& s) {
  sp::StageTrace trace{};
  sp::transform_traced(s.data(), &trace);
  const int shift = 16 + trace.sg[8];
  for (int q = 1; q < 128; ++q) {
    const int a = bitrev8(q);
    const int c = bitrev8(256 - q);
    const int64_t sim = int64_t{trace.im[8][a]} - trace.im[8][c];
    const int64_t dre = int64_t{trace.re[8][a]} - trace.re[8][c];
    const int64_t dim = int64_t{trace.im[8][a]} + trace.im[8][c];
    const int64_t pre = sp::twiddle_re(q) * dre - sp::twiddle_im(q) * dim;
    const int64_t y = sim * (int64_t{1} << 15) + pre + (int64_t{1} << (shift - 1));
    if ((y & ((int64_t{1} << shift) - 1)) == 0) return true;
  }
  return false;
}

bool split_tie(Bench& b) {
  b.begin("split_tie");
  const int amplitudes[] = {20, 300, 4095};
  for (int tries = 0; tries < 300000; ++tries) {
    const int amp = amplitudes[tries % 3];
    const Samples s = uniform(b, -amp, amp);
    if (!conj_tie(s)) continue;
    b.capture(s, in_order(), false);
    b.finish(s);
    return b.end();
  }
  b.error("no block with a rounding tie in a conjugated split output was found");
  return b.end();
}

bool back_to_back(Bench& b) {
  b.begin("back_to_back");
  const Samples first = uniform(b, kSmin, kSmax);
  Samples second(sp::kNb);
  for (int n = 0; n < sp::kNb; ++n) second[n] = (n % 2) ? kSmin : kSmax;
  const Samples third = uniform(b, -3, 3);

  // in order, start one cycle after the last word
  b.capture(first, in_order(), false);
  b.finish(first);

  // shuffled, with stale words written first, start with the last word
  std::vector<int> order = in_order();
  std::shuffle(order.begin(), order.end(), b.rng());
  for (int w = 0; w < 4; ++w) b.drive_garbage(order[w]);
  b.capture(second, order, true);
  b.finish(second);

  // a small block after a full-scale one, so no range is left over
  std::shuffle(order.begin(), order.end(), b.rng());
  b.capture(third, order, false);
  b.finish(third);
  return b.end();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench(seed_plusarg());
  bench.reset();

  int failed = 0;
  auto run = [&](bool ok) { failed += ok ? 0 : 1; };

  run(one_block(bench, "noise_full", uniform(bench, kSmin, kSmax)));
  run(one_block(bench, "noise_12db", uniform(bench, -1024, 1023)));
  run(one_block(bench, "noise_gauss_100", gaussian(bench, 100.0)));
  run(one_block(bench, "noise_gauss_1500", gaussian(bench, 1500.0)));
  run(one_block(bench, "extreme_min", constant(kSmin)));
  {
    Samples alt(sp::kNb);
    for (int n = 0; n < sp::kNb; ++n) alt[n] = (n % 2) ? kSmin : kSmax;
    run(one_block(bench, "extreme_alternating", alt));
  }
  run(one_block(bench, "tone_1dbfs", tone(37.3, -1.0, 0.4)));
  run(one_block(bench, "tone_1dbfs_high", tone(250.7, -1.0, 1.1)));
  run(one_block(bench, "dc", constant(3000)));
  {
    Samples imp = constant(0);
    imp[256] = kSmax;
    run(one_block(bench, "impulse_centre", imp));
  }
  {
    Samples imp = constant(0);
    imp[77] = kSmin;
    run(one_block(bench, "impulse_edge", imp));
  }
  run(one_block(bench, "silence", constant(0)));
  run(small_block(bench, "small_3", uniform(bench, -3, 3)));
  run(small_block(bench, "small_40", uniform(bench, -40, 40)));
  run(small_block(bench, "small_tone", tone(12.0, -50.0, 0.0)));
  run(split_tie(bench));
  run(back_to_back(bench));

  std::printf("  est_fft: last bin at most %ld cycles after i_start, DFT error at most %.2f LSB, "
              "%.1f dB below the largest bin\n",
              bench.max_cycles(), bench.worst_lsb(), -20.0 * std::log10(bench.worst_rel()));
  std::printf("END est_fft\n");
  return failed ? 1 : 0;
}
