#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtic_est_fft.h"
#include "port_bits.h"
#include "tic_model_spectral.h"
#include "verilated.h"

#ifndef NUM_CH
#error "NUM_CH must be defined"
#endif

namespace {

namespace sp = tic::spectral;

constexpr int kWords = 32;
constexpr int kLanes = 16;
constexpr int kSw = 13;
constexpr int kYw = 16;
constexpr int kM = NUM_CH;
constexpr int kSpacing = sp::kNb / kM;
constexpr int kRows = kSpacing / 2 + 1;
constexpr int kSmin = -4096;
constexpr int kSmax = 4095;
constexpr int kRandomBlocks = 25;

// one block every 1,024 word clocks, and a block captured at 0 to 31 must be in the
// spectrum buffer before the next capture starts
constexpr long kPeriod = 1024;
constexpr long kBudget = 992;
constexpr long kTimeout = 4000;

// a bin may differ from the double-precision DFT of x by this many units of 2^E
constexpr double kErrorBound = 32.0;

using Samples = std::vector<int32_t>;

uint64_t seed_plusarg() {
  const char* plus = Verilated::commandArgsPlusMatch("seed=");
  if (!plus || !*plus) return 1;
  return std::strtoull(std::strchr(plus, '=') + 1, nullptr, 10);
}

struct Entry {
  int32_t re = 0;
  int32_t im = 0;
};

struct Row {
  int count = 0;
  int exp = -1;
  std::vector<Entry> entry = std::vector<Entry>(kM);
};

struct Run {
  std::vector<Row> rows = std::vector<Row>(kRows);
  int row_outputs = 0;
  int bad_index = 0;
  long last_row = -1;
  long busy_fall = -1;
  bool busy_gap = false;
};

// bin b of the row layout, a bin above 256 is the conjugate of its mirror
Entry model_bin(const sp::Spectrum& y, int b) {
  if (b <= sp::kHalf) return {y.re[b], y.im[b]};
  return {y.re[sp::kNb - b], -y.im[sp::kNb - b]};
}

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
    std::printf("%s est_fft/ch%d/%s\n", ok ? "PASS" : "FAIL", kM, name_.c_str());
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

  void idle(long cycles) {
    for (long i = 0; i < cycles; ++i) tick();
  }

  bool busy() const { return dut_->o_busy; }
  long cycle() const { return cycle_; }

  // writes the block's words in the given order; start goes with the last write
  // when start_with_last is set, otherwise one cycle later
  void capture(const Samples& s, const std::vector<int>& order, bool start_with_last) {
    if (dut_->o_busy) error("capture written while o_busy is high");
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

  // waits for the last row and checks the run against the model
  void finish(const Samples& s) {
    long waited = 0;
    while (!run_.busy_gap && run_.busy_fall < 0 && waited < kTimeout) {
      tick();
      ++waited;
    }
    if (run_.busy_fall < 0) {
      error("o_busy still high %ld cycles after i_start", waited);
      started_ = false;
      return;
    }
    check(s);
  }

  long max_cycles() const { return max_cycles_; }
  long min_cycles() const { return min_cycles_; }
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
    ++cycle_;
    if (!started_) {
      if (dut_->o_row_valid) ++stray_rows_;
      return;
    }
    ++since_start_;
    if (!dut_->o_busy && run_.busy_fall < 0) {
      if (since_start_ == 1) {
        run_.busy_gap = true;
      } else {
        run_.busy_fall = since_start_;
      }
    }
    if (dut_->o_row_valid) {
      if (run_.busy_fall >= 0) run_.busy_gap = true;
      const int c = dut_->o_row_idx;
      ++run_.row_outputs;
      if (c >= kRows) {
        ++run_.bad_index;
        return;
      }
      Row& row = run_.rows[c];
      ++row.count;
      row.exp = dut_->o_row_exp;
      for (int j = 0; j < kM; ++j) {
        row.entry[j].re = static_cast<int32_t>(sign_extend(get_bits(dut_->o_row, 32 * j, kYw), kYw));
        row.entry[j].im =
            static_cast<int32_t>(sign_extend(get_bits(dut_->o_row, 32 * j + kYw, kYw), kYw));
      }
      run_.last_row = since_start_;
    }
  }

  void check(const Samples& s) {
    started_ = false;
    const sp::Spectrum y = sp::transform(s.data());

    if (stray_rows_) error("%d rows while no block was in flight", stray_rows_);
    stray_rows_ = 0;
    if (run_.busy_gap) error("o_busy low between i_start and the last row");
    if (run_.bad_index) error("%d rows with an index above %d", run_.bad_index, kRows - 1);
    if (run_.row_outputs != kRows) error("%d rows, expected %d", run_.row_outputs, kRows);
    if (run_.last_row > kBudget) {
      error("last row %ld cycles after i_start, budget %ld", run_.last_row, kBudget);
    }
    if (run_.busy_fall != run_.last_row + 1) {
      error("o_busy fell %ld cycles after i_start, last row at %ld", run_.busy_fall,
            run_.last_row);
    }
    max_cycles_ = std::max(max_cycles_, run_.last_row);
    min_cycles_ = std::min(min_cycles_, run_.last_row);

    int wrong = 0;
    for (int c = 0; c < kRows; ++c) {
      const Row& row = run_.rows[c];
      if (row.count != 1) {
        error("row %d seen %d times", c, row.count);
        continue;
      }
      if (row.exp != y.exp) error("row %d: E %d, model %d", c, row.exp, y.exp);
      for (int j = 0; j < kM; ++j) {
        const int b = c + kSpacing * j;
        const Entry want = model_bin(y, b);
        const Entry got = row.entry[j];
        if (got.re != want.re || got.im != want.im) {
          if (++wrong <= 4) {
            error("row %d entry %d (bin %d): (%d, %d), model (%d, %d)", c, j, b, got.re, got.im,
                  want.re, want.im);
          }
        }
      }
    }
    if (wrong > 4) error("%d entries differ from the model in all", wrong);
    check_dft(s);
  }

  // the rows of the run against a double-precision DFT of x
  void check_dft(const Samples& s) {
    std::vector<std::complex<double>> got(sp::kHalf + 1);
    std::vector<int> seen(sp::kHalf + 1, 0);
    for (int c = 0; c < kRows; ++c) {
      const Row& row = run_.rows[c];
      if (row.count < 1) continue;
      for (int j = 0; j < kM; ++j) {
        const int b = c + kSpacing * j;
        const Entry e = row.entry[j];
        if (b <= sp::kHalf) {
          got[b] = {static_cast<double>(e.re), static_cast<double>(e.im)};
          seen[b] = 1;
        } else {
          got[sp::kNb - b] = {static_cast<double>(e.re), -static_cast<double>(e.im)};
          seen[sp::kNb - b] = 1;
        }
      }
    }
    const int exp = run_.rows[0].exp;
    std::vector<double> x(sp::kNb);
    for (int n = 0; n < sp::kNb; ++n) {
      const int64_t prod = int64_t{s[n]} * sp::window(n) + (1 << 11);
      x[n] = static_cast<double>(prod >> 12);
    }
    const double pi = std::acos(-1.0);
    const double scale = std::ldexp(1.0, exp < 0 ? 0 : exp);
    double worst = 0.0;
    double peak = 0.0;
    int missing = 0;
    for (int f = 0; f <= sp::kHalf; ++f) {
      if (!seen[f]) {
        ++missing;
        continue;
      }
      std::complex<double> acc = 0.0;
      for (int n = 0; n < sp::kNb; ++n) {
        const double angle = -2.0 * pi * static_cast<double>((int64_t{f} * n) % sp::kNb) / sp::kNb;
        acc += x[n] * std::complex<double>(std::cos(angle), std::sin(angle));
      }
      worst = std::max(worst, std::abs(got[f] * scale - acc));
      peak = std::max(peak, std::abs(acc));
    }
    if (missing) error("%d bins of 0 .. 256 in no row", missing);
    const double lsb = worst / scale;
    const double rel = peak > 0.0 ? worst / peak : 0.0;
    std::printf("  %s: E %d, last row at %ld, DFT error %.2f LSB, %.1f dB below the largest bin\n",
                name_.c_str(), exp, run_.last_row, lsb,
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
  int stray_rows_ = 0;
  long cycle_ = 0;
  long since_start_ = 0;
  long max_cycles_ = 0;
  long min_cycles_ = kTimeout;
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
  for (int n = 0; n < sp::kNb; ++n) {
    s[n] = clamp_s(amp * std::cos(2.0 * pi * bin * n / sp::kNb + phase));
  }
  return s;
}

Samples constant(int32_t v) { return Samples(sp::kNb, v); }

Samples impulse(int n, int32_t v) {
  Samples s = constant(0);
  s[n] = v;
  return s;
}

bool one_block(Bench& b, const std::string& name, const Samples& s) {
  b.begin(name);
  b.capture(s, in_order(), false);
  b.finish(s);
  return b.end();
}

bool blocks(Bench& b, const std::string& name, const std::vector<Samples>& list) {
  b.begin(name);
  for (const Samples& s : list) {
    b.capture(s, in_order(), false);
    b.finish(s);
  }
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
  for (int k = 0; k < 8; ++k) r |= ((q >> k) & 1) << (7 - k);
  return r;
}

// imaginary parts of the two split lines of q before the shift, with their rounding
// constant; X1 gives Y[q] and X2 gives conj(Y[256 - q])
struct SplitIm {
  int64_t x1;
  int64_t x2;
  int shift;
};

SplitIm split_im(const sp::StageTrace& trace, int q) {
  const int shift = 16 + trace.sg[8];
  const int a = bitrev8(q & 255);
  const int c = bitrev8((256 - q) & 255);
  const int64_t sim = int64_t{trace.im[8][a]} - trace.im[8][c];
  const int64_t dre = int64_t{trace.re[8][a]} - trace.re[8][c];
  const int64_t dim = int64_t{trace.im[8][a]} + trace.im[8][c];
  const int64_t pre = sp::twiddle_re(q) * dre - sp::twiddle_im(q) * dim;
  const int64_t half = int64_t{1} << (shift - 1);
  return {sim * (int64_t{1} << 15) - pre + half, sim * (int64_t{1} << 15) + pre + half, shift};
}

bool on_tie(int64_t v, int shift) { return (v & ((int64_t{1} << shift) - 1)) == 0; }

// a block where a conjugated output meets a value that is an exact multiple of its
// shift, the one case where -floor(y) and floor(-y) differ
enum class Tie { kSecondLine, kFirstLine, kMiddle };

bool has_tie(const Samples& s, Tie kind) {
  sp::StageTrace trace{};
  sp::transform_traced(s.data(), &trace);
  if (kind == Tie::kMiddle) {
    const SplitIm v = split_im(trace, 128);
    return on_tie(v.x1, v.shift);
  }
  for (int q = 1; q < 128; ++q) {
    const SplitIm v = split_im(trace, q);
    if (on_tie(kind == Tie::kSecondLine ? v.x2 : v.x1, v.shift)) return true;
  }
  return false;
}

bool split_tie(Bench& b, const std::string& name, Tie kind) {
  b.begin(name);
  const int amplitudes[] = {20, 300, 4095};
  for (int tries = 0; tries < 300000; ++tries) {
    const int amp = amplitudes[tries % 3];
    const Samples s = uniform(b, -amp, amp);
    if (!has_tie(s, kind)) continue;
    b.capture(s, in_order(), false);
    b.finish(s);
    return b.end();
  }
  b.error("no block with a rounding tie of that kind was found");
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

// captures start every 1,024 cycles, each after the block before has left
bool period(Bench& b) {
  b.begin("period_1024");
  std::vector<Samples> list;
  list.push_back(uniform(b, kSmin, kSmax));
  list.push_back(uniform(b, -3, 3));
  list.push_back(tone(100.5, -1.0, 0.3));
  list.push_back(constant(kSmin));
  list.push_back(gaussian(b, 1500.0));
  list.push_back(impulse(0, kSmax));
  list.push_back(uniform(b, kSmin, kSmax));
  list.push_back(uniform(b, -40, 40));
  long start = b.cycle();
  for (size_t k = 0; k < list.size(); ++k) {
    if (k > 0) {
      const long wait = start + kPeriod - b.cycle();
      if (wait < 0) {
        b.error("block %zu: the block before took past its period", k);
        break;
      }
      b.idle(wait);
      start = b.cycle();
    }
    if (b.busy()) b.error("block %zu: o_busy high where its capture starts", k);
    b.capture(list[k], in_order(), k % 2 == 1);
    b.finish(list[k]);
  }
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
  {
    std::vector<Samples> list;
    for (int k = 0; k < kRandomBlocks; ++k) list.push_back(uniform(bench, kSmin, kSmax));
    run(blocks(bench, "noise_full_25", list));
  }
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
  run(blocks(bench, "tones_on_rows",
             {tone(kSpacing, -1.0, 0.2), tone(128.0, -1.0, 0.7), tone(256.0, -1.0, 0.0),
              tone(kSpacing / 2, -6.0, 1.3), tone(3.0 * kSpacing + 1.0, -1.0, 2.1)}));
  run(one_block(bench, "dc", constant(3000)));
  run(one_block(bench, "impulse_centre", impulse(256, kSmax)));
  run(one_block(bench, "impulse_edge", impulse(77, kSmin)));
  run(blocks(bench, "impulse_ends", {impulse(0, kSmax), impulse(511, kSmin), impulse(1, kSmin)}));
  run(one_block(bench, "silence", constant(0)));
  run(small_block(bench, "small_3", uniform(bench, -3, 3)));
  run(small_block(bench, "small_40", uniform(bench, -40, 40)));
  run(small_block(bench, "small_tone", tone(12.0, -50.0, 0.0)));
  run(split_tie(bench, "split_tie", Tie::kSecondLine));
  run(split_tie(bench, "split_tie_first_line", Tie::kFirstLine));
  run(split_tie(bench, "split_tie_middle", Tie::kMiddle));
  run(back_to_back(bench));
  run(period(bench));

  bench.begin("cycle_budget");
  if (bench.max_cycles() > kBudget || bench.max_cycles() <= 0) {
    bench.error("last row at most %ld cycles after i_start, budget %ld", bench.max_cycles(),
                kBudget);
  }
  if (bench.max_cycles() != bench.min_cycles()) {
    bench.error("the cycle count varies from %ld to %ld", bench.min_cycles(), bench.max_cycles());
  }
  std::printf("  est_fft: NUM_CH %d, last row %ld cycles after i_start, budget %ld\n", kM,
              bench.max_cycles(), kBudget);
  run(bench.end());

  std::printf("  est_fft: NUM_CH %d, DFT error at most %.2f LSB, %.1f dB below the largest bin\n",
              kM, bench.worst_lsb(), -20.0 * std::log10(bench.worst_rel()));
  std::printf("END est_fft ch%d\n", kM);
  return failed ? 1 : 0;
}
