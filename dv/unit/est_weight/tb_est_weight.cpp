#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <numeric>
#include <random>
#include <string>
#include <vector>

#include "Vtic_est_weight.h"
#include "port_bits.h"
#include "tic_model_spectral.h"
#include "unit_bench.h"
#include "verilated.h"

#ifndef NUM_CH
#error "NUM_CH must be defined"
#endif

namespace {

namespace sp = tic::spectral;

constexpr int kBins = 256;
constexpr int kExpMax = 18;
constexpr int kFloorMax = 31;
constexpr int kClearCycles = 300;
constexpr int kFormCyclesMax = 6000;

// rows of the pass and the forming length of the specification
constexpr int kSpacing = 512 / NUM_CH;
constexpr int kRows = kSpacing / 2 + 1;
constexpr int kFirstRow = sp::kMask + 1;
constexpr int kUnmasked = 256 - 5 * NUM_CH / 2;
constexpr int kBeatForm = 48;
constexpr int kFormSlots =
    6 + kUnmasked + (kSpacing / 2 - sp::kMask) * (1 + 17 * NUM_CH / 4) + kBeatForm;

int row_bin(int row, int j) { return row + kSpacing * j; }

// the bin below 256 that element j of a row stands for
int low_bin(int row, int j) {
  const int b = row_bin(row, j);
  return b < 256 ? b : 512 - b;
}

// largest |Y| component that keeps q below 2^30
constexpr int kYMax = 23170;

constexpr uint64_t kPMax = (uint64_t{1} << 48) - 1;

// beat tables, from the window's kernel R(x) with x in bins
constexpr int kFrac = 64;
constexpr int kThrCount = 32;
constexpr int kRnCount = 33;
constexpr int kRiCount = 161;

double kernel(double x) {
  const double pi = std::acos(-1.0);
  double sum = 0.0;
  for (int n = 0; n < sp::kNb; ++n) {
    sum += sp::window(n) * std::cos(2 * pi * x * (n - sp::kNb / 2) / sp::kNb);
  }
  return sum;
}

struct BeatTables {
  std::array<int, kThrCount> thr{};
  std::array<int, kRnCount> rn{};
  std::array<int, kRiCount> ri{};

  BeatTables() {
    const double r0 = kernel(0.0);
    for (int i = 0; i < kThrCount; ++i) {
      const double x = (i + 0.5) / kFrac;
      const double ratio = kernel(1 + x) / kernel(1 - x);
      thr[i] = static_cast<int>(std::lround(65536.0 * ratio * ratio));
    }
    for (int i = 0; i < kRnCount; ++i) {
      rn[i] = static_cast<int>(std::lround(32768.0 * kernel(double(i) / kFrac) / r0));
    }
    for (int i = 0; i < kRiCount; ++i) {
      ri[i] = static_cast<int>(std::lround(2048.0 * r0 / kernel(double(i) / kFrac)));
    }
  }
};

const BeatTables& beat_tables() {
  static const BeatTables tables;
  return tables;
}

// est_beat_ctx_t, valid in the top bit
struct BeatCtx {
  bool valid = false;
  int bin = 0;
  int mode = 0;
  int mirror = 0;
  int freq = 0;
  int factor = 0;

  uint64_t packed() const {
    return (uint64_t{valid} << 47) | (uint64_t(bin) << 39) | (uint64_t(mode) << 35) |
           (uint64_t(mirror) << 34) | (uint64_t(freq) << 20) | uint64_t(factor);
  }

  static BeatCtx unpack(uint64_t v) {
    BeatCtx c;
    c.valid = (v >> 47) & 1;
    c.bin = static_cast<int>((v >> 39) & 0xff);
    c.mode = static_cast<int>((v >> 35) & 0xf);
    c.mirror = static_cast<int>((v >> 34) & 1);
    c.freq = static_cast<int>((v >> 20) & 0x3fff);
    c.factor = static_cast<int>(v & 0xfffff);
    return c;
  }

  std::string text() const {
    char buf[128];
    std::snprintf(buf, sizeof buf, "valid %d b %d k %d mi %d fq %d F %d", valid, bin, mode, mirror,
                  freq, factor);
    return buf;
  }
};

// the line of the specification, with the values along the way
struct BeatRef {
  BeatCtx ctx;
  int b = 0;
  bool line = false;
  uint32_t rho = 0;
  int x = 0;
  int fq = 0;
  int m = 0;
  int e = 0;
};

int floor_div(int a, int b) { return a >= 0 ? a / b : -((-a + b - 1) / b); }

BeatRef beat_line(const uint64_t p[kBins]) {
  const BeatTables& tab = beat_tables();
  BeatRef ref;

  // strictly larger only, so the lower bin keeps a tie
  int b = -1;
  for (int f = 4; f <= 252; ++f) {
    if (sp::masked(f, NUM_CH)) continue;
    if (b < 0 || p[f] > p[b]) b = f;
  }
  ref.b = b;

  bool clear = true;
  for (int f = b - 3; f <= b + 3; ++f) clear = clear && !sp::masked(f, NUM_CH);
  const unsigned __int128 peak = p[b];
  ref.line = clear && p[b] > p[b - 1] && p[b] >= p[b + 1] &&
             peak >= 64 * static_cast<unsigned __int128>(p[b - 3]) &&
             peak >= 64 * static_cast<unsigned __int128>(p[b + 3]);

  const int sg = p[b + 1] >= p[b - 1] ? 1 : -1;
  const uint64_t lo = sg > 0 ? p[b - 1] : p[b + 1];
  const uint64_t hi = sg > 0 ? p[b + 1] : p[b - 1];
  if (hi == 0) {
    ref.rho = 65535;
  } else {
    const unsigned __int128 q = (static_cast<unsigned __int128>(lo) << 16) / hi;
    ref.rho = q > 65535 ? 65535 : static_cast<uint32_t>(q);
  }
  int count = 0;
  for (int i = 0; i < kThrCount; ++i) count += ref.rho < static_cast<uint32_t>(tab.thr[i]);
  ref.x = sg * count;
  ref.fq = kFrac * b + ref.x;
  ref.m = floor_div(2 * ref.fq + 32 * kSpacing, 64 * kSpacing);
  ref.e = 2 * ref.fq - 64 * kSpacing * ref.m;

  if (!(ref.line && (ref.m & 1) && std::abs(ref.e) <= 128)) return ref;
  ref.ctx.valid = true;
  ref.ctx.bin = b;
  ref.ctx.mode = 2 * ref.m < NUM_CH ? ref.m : NUM_CH - ref.m;
  ref.ctx.mirror = 2 * ref.m < NUM_CH ? 0 : 1;
  ref.ctx.freq = ref.fq;
  const int64_t prod = int64_t{tab.rn[std::abs(ref.x)]} * tab.ri[std::abs(ref.e - ref.x)];
  ref.ctx.factor = static_cast<int>((prod + 512) >> 10);
  return ref;
}

// P term of one q, sat48u((q << 2E) >>> 16)
uint64_t power_term(uint32_t q, int exp) {
  const unsigned __int128 term = (static_cast<unsigned __int128>(q) << (2 * exp)) >> 16;
  return term > kPMax ? kPMax : static_cast<uint64_t>(term);
}

struct Pass {
  sp::Spectrum y{};
  bool add[kBins] = {};
};

class Bench : public UnitBench<Vtic_est_weight> {
 public:
  // the bench has its own context, so the random initial values are asked of it and the dut is
  // built again under them
  Bench(uint32_t seed, int argc, char** argv) : UnitBench(seed) {
    context_->commandArgs(argc, argv);
    dut_ = std::make_unique<Vtic_est_weight>(context_.get());
  }

  // reset, then wait for the clear of P that follows it
  void begin(const std::string& name) {
    open_case(name);
    std::fill(std::begin(p_), std::end(p_), 0);
    forms_ = 0;
    beat_now_ = BeatCtx{};
    dut_->i_rst_n = 0;
    idle_inputs();
    for (int i = 0; i < 3; ++i) clock();
    dut_->i_rst_n = 1;
    ++checks_;
    if (dut_->o_beat != 0) error("beat context %s after reset", beat_text(dut_->o_beat).c_str());
    for (int i = 0; i < kClearCycles; ++i) clock();
  }

  bool end() {
    if (forms_ == 0) error("case formed no weights");
    return UnitBench::end();
  }

  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  uint64_t uniform64(uint64_t lo, uint64_t hi) {
    return std::uniform_int_distribution<uint64_t>(lo, hi)(rng_);
  }
  double uniform_real(double lo, double hi) {
    return std::uniform_real_distribution<double>(lo, hi)(rng_);
  }
  bool chance(int percent) { return uniform(0, 99) < percent; }

  // random spectrum with components up to amplitude, every bin added
  Pass random_pass(int exp, int amplitude) {
    Pass pass;
    pass.y.exp = exp;
    for (int f = 1; f < kBins; ++f) {
      pass.y.re[f] = uniform(-amplitude, amplitude);
      pass.y.im[f] = uniform(-amplitude, amplitude);
      pass.add[f] = true;
    }
    return pass;
  }

  void run_pass(const Pass& pass, int tail_idle, bool exact) {
    const bool add = pass.add[1];
    stream([&](int f) { return sp::power(pass.y, f); }, pass.y.exp, add, tail_idle, exact);

    // a block that does not add leaves P alone
    if (add) sp::power_add(p_, pass.y);
  }

  // a pass of given q, which need not be the power of a spectrum
  void run_q(const uint32_t q[kBins], int exp, bool add, int tail_idle, bool exact) {
    stream([&](int f) { return q[f]; }, exp, add, tail_idle, exact);
    if (!add) return;
    for (int f = 1; f < kBins; ++f) p_[f] = std::min(kPMax, p_[f] + power_term(q[f], exp));
  }

  // P of the unmasked bins set to target from a cleared P, the upper bits at E = 18 (q << 20) and
  // the lower 20 bits at E = 8 (q unchanged)
  void plant(const uint64_t target[kBins]) {
    for (int f = 1; f < kBins; ++f) {
      if (p_[f] != 0 && !sp::masked(f, NUM_CH)) error("plant on a P that is not cleared");
    }
    uint32_t upper[kBins] = {};
    uint32_t lower[kBins] = {};
    for (int f = 1; f < kBins; ++f) {
      upper[f] = static_cast<uint32_t>(target[f] >> 20);
      lower[f] = static_cast<uint32_t>(target[f] & 0xfffff);
    }
    run_q(upper, kExpMax, true, uniform(1, 4), chance(50));
    run_q(lower, 8, true, uniform(1, 4), chance(50));
    for (int f = 1; f < kBins; ++f) {
      if (!sp::masked(f, NUM_CH) && p_[f] != target[f]) error("stimulus missed P[%d]", f);
    }
  }

  // forms the weights and the beat and checks every write and the context against the model
  BeatRef form(int floor_log2) {
    uint16_t expect[kBins];
    sp::form_weights(p_, NUM_CH, floor_log2, expect);
    const BeatRef beat = beat_line(p_);
    std::fill(std::begin(p_), std::end(p_), 0);
    ++forms_;

    if (dut_->o_forming) error("forming before the request");
    dut_->i_form = 1;
    dut_->i_floor_log2 = floor_log2;
    clock();
    idle_inputs();
    dut_->i_floor_log2 = uniform(0, kFloorMax);

    int writes[kRows] = {};
    int cycles = 0;
    while (dut_->o_forming && cycles <= kFormCyclesMax) {
      if (dut_->o_r_we) {
        const int row = dut_->o_r_row;
        if (row >= kRows) {
          error("weight row %d written", row);
        } else {
          ++writes[row];
          for (int j = 0; j < NUM_CH; ++j) {
            const int f = low_bin(row, j);
            const uint16_t want = f == 256 ? 0 : expect[f];
            const uint16_t got = static_cast<uint16_t>(get_bits(dut_->o_r_data, 16 * j, 16));
            ++checks_;
            if (got != want) {
              error("form %d row %d element %d (r[%d]) = %u, model %u (floor_log2 %d)", forms_,
                    row, j, f, got, want, floor_log2);
            }
          }
        }
      }
      clock();
      ++cycles;
    }
    ++checks_;
    if (cycles == 0) error("o_forming not high in the cycle after i_form");
    if (cycles + 2 != kFormSlots) {
      error("forming took %d cycles from i_form, T_form %d gives %d", cycles, kFormSlots,
            kFormSlots - 2);
    }
    for (int row = 0; row < kRows; ++row) {
      ++checks_;
      if (writes[row] != 1) error("form %d wrote row %d %d times", forms_, row, writes[row]);
    }
    longest_ = std::max(longest_, cycles);

    // the context changes with the fall of o_forming and is checked in every later cycle
    ++checks_;
    if (dut_->o_beat != beat.ctx.packed()) {
      error("form %d beat %s, model %s (b %d, line %d, rho %u, x %d, m %d, e %d)", forms_,
            beat_text(dut_->o_beat).c_str(), beat.ctx.text().c_str(), beat.b, beat.line,
            beat.rho, beat.x, beat.m, beat.e);
    }
    beat_now_ = beat.ctx;
    if (beat.ctx.valid) ++lines_;
    return beat;
  }

  uint64_t p(int f) const { return p_[f]; }
  int longest() const { return longest_; }
  int lines() const { return lines_; }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) clock();
  }

 private:
  static std::string beat_text(uint64_t v) { return BeatCtx::unpack(v).text(); }

  // q of the unmasked bins in the row order of the pass: per row the elements of class c,
  // then those of class L - c, with idle cycles inside a row and two or more between rows;
  // exact gives the pass's own timing
  template <typename QOf>
  void stream(QOf q_of, int exp, bool add, int tail_idle, bool exact) {
    for (int row = kFirstRow; row < kRows; ++row) {
      std::vector<int> elements;
      for (int j = 0; j < NUM_CH / 2; ++j) elements.push_back(j);
      if (row != kRows - 1) {
        for (int j = NUM_CH - 1; j >= NUM_CH / 2; --j) elements.push_back(j);
      }
      for (size_t i = 0; i < elements.size(); ++i) {
        const int j = elements[i];
        const int f = low_bin(row, j);
        const bool last = i + 1 == elements.size();
        dut_->i_q_valid = 1;
        dut_->i_q_row = row;
        dut_->i_q_pos = j;
        dut_->i_q_last = last;
        dut_->i_q = q_of(f);
        dut_->i_q_exp = exp;
        dut_->i_p_add = add;
        clock();
        idle_inputs();
        int gap = 0;
        if (exact) {
          gap = (i + 1 == NUM_CH / 2 || last) ? NUM_CH / 2 : 0;
        } else if (last) {
          gap = uniform(2, 6);
        } else {
          gap = chance(60) ? 0 : uniform(1, 4);
        }
        if (last && row == kRows - 1) gap = 0;
        for (int k = 0; k < gap; ++k) clock();
      }
    }
    for (int i = 0; i < tail_idle; ++i) clock();
  }

  void idle_inputs() {
    dut_->i_q_valid = 0;
    dut_->i_q_row = 0;
    dut_->i_q_pos = 0;
    dut_->i_q_last = 0;
    dut_->i_q = 0;
    dut_->i_q_exp = 0;
    dut_->i_p_add = 0;
    dut_->i_form = 0;
  }

  // weight writes and forming only follow a request, and the beat context holds between the
  // ends of two formings
  void clock() {
    dut_->i_clk = 0;
    dut_->eval();
    if (dut_->o_r_we && !dut_->o_forming) error("weight write outside forming");
    if (dut_->i_rst_n && dut_->o_beat != beat_now_.packed()) {
      error("beat context %s, held %s", beat_text(dut_->o_beat).c_str(),
            beat_now_.text().c_str());
    }
    dut_->i_clk = 1;
    dut_->eval();
    ++cycle_;
  }

  uint64_t p_[kBins] = {};
  BeatCtx beat_now_;
  int forms_ = 0;
  int longest_ = 0;
  int lines_ = 0;
};

using Case = std::function<bool(Bench&)>;

int unmasked_bin(Bench& tb) {
  int f = 0;
  do {
    f = tb.uniform(1, kBins - 1);
  } while (sp::masked(f, NUM_CH));
  return f;
}

// P is cleared after reset, so every unmasked weight is the clamp
bool zero_power(Bench& tb) {
  tb.begin("zero_power");
  tb.form(tb.uniform(0, kFloorMax));
  tb.form(0);
  return tb.end();
}

// low exponents and floors keep r sensitive to the last bit of P
bool random_small(Bench& tb) {
  tb.begin("random_small");
  for (int round = 0; round < 3; ++round) {
    const int passes = tb.uniform(1, 4);
    for (int i = 0; i < passes; ++i) {
      Pass pass = tb.random_pass(tb.uniform(0, 4), tb.uniform(256, kYMax));
      const bool add = tb.chance(70);
      for (int f = 1; f < kBins; ++f) pass.add[f] = add;
      tb.run_pass(pass, tb.uniform(0, 40), tb.chance(50));
    }
    tb.form(tb.uniform(0, 2));
  }
  return tb.end();
}

// every exponent and floor, blocks that add and blocks that do not
bool random_wide(Bench& tb) {
  tb.begin("random_wide");
  for (int round = 0; round < 3; ++round) {
    const int passes = tb.uniform(2, 6);
    for (int i = 0; i < passes; ++i) {
      Pass pass = tb.random_pass(tb.uniform(0, kExpMax), tb.uniform(1, kYMax));
      const bool add = tb.chance(75);
      for (int f = 1; f < kBins; ++f) pass.add[f] = add;
      tb.run_pass(pass, tb.uniform(1, 40), tb.chance(50));
    }
    tb.form(tb.uniform(0, kFloorMax));
  }
  return tb.end();
}

// saturated terms at E = 18, sums that saturate over blocks, and small bins beside them
bool saturation(Bench& tb) {
  tb.begin("saturation");
  std::vector<int> hot;
  for (int i = 0; i < 12; ++i) hot.push_back(tb.uniform(1, kBins - 1));
  for (int i = 0; i < 6; ++i) {
    const int exp = i < 2 ? kExpMax : 15;
    Pass pass = tb.random_pass(exp, 40);
    for (int f : hot) {
      pass.y.re[f] = tb.chance(50) ? kYMax : -kYMax;
      pass.y.im[f] = tb.uniform(-kYMax, kYMax);
    }
    tb.run_pass(pass, 10, false);
  }
  int saturated = 0;
  for (int f = 1; f < kBins; ++f) {
    if (tb.p(f) == (uint64_t{1} << 48) - 1) ++saturated;
  }
  if (saturated == 0) tb.error("the model saturated no bin");
  tb.form(tb.uniform(0, kFloorMax));
  return tb.end();
}

// all power in one bin, masked or not
bool one_hot(Bench& tb) {
  tb.begin("one_hot");
  for (int round = 0; round < 3; ++round) {
    const int hot = round == 1 ? tb.uniform(1, 3) : unmasked_bin(tb);
    for (int i = 0; i < 2; ++i) {
      Pass pass = tb.random_pass(tb.uniform(0, kExpMax), 0);
      pass.y.re[hot] = tb.uniform(-kYMax, kYMax);
      pass.y.im[hot] = tb.uniform(-kYMax, kYMax);
      tb.run_pass(pass, 5, true);
    }
    tb.form(tb.uniform(0, 12));
  }
  return tb.end();
}

// forms back to back, straight after the last q, and with no block between them
bool forms_in_row(Bench& tb) {
  tb.begin("forms_in_row");
  for (int round = 0; round < 6; ++round) {
    const int passes = tb.uniform(0, 2);
    for (int i = 0; i < passes; ++i) {
      Pass pass = tb.random_pass(tb.uniform(0, 10), tb.uniform(1, kYMax));
      tb.run_pass(pass, i + 1 == passes ? tb.uniform(0, 2) : 3, tb.chance(50));
    }
    tb.form(tb.uniform(0, 6));
    if (tb.chance(50)) tb.idle(tb.uniform(1, 20));
  }
  return tb.end();
}

// a and b with a^2 + b^2 = n, false when there are none
bool two_squares(int64_t n, int* a, int* b) {
  for (int64_t x = 0; x * x <= n; ++x) {
    const int64_t rest = n - x * x;
    int64_t y = static_cast<int64_t>(std::sqrt(static_cast<double>(rest)));
    while (y * y > rest) --y;
    while ((y + 1) * (y + 1) <= rest) ++y;
    if (y * y == rest) {
      *a = static_cast<int>(x);
      *b = static_cast<int>(y);
      return true;
    }
  }
  return false;
}

// bins with P = F, where the divider meets a remainder of exactly zero
// at E = 8 a bin adds q unchanged, and one ballast bin sets Ptot >> 8 to F
bool exact_quotient(Bench& tb) {
  tb.begin("exact_quotient");
  for (int round = 0; round < 2; ++round) {
    int a = 0;
    int b = 0;
    int64_t level = 0;
    do {
      level = tb.uniform(1, 1 << 20);
    } while (!two_squares(level, &a, &b));
    Pass pass = tb.random_pass(8, 0);
    std::vector<int> equal;
    for (int i = 0; i < 8; ++i) {
      const int f = unmasked_bin(tb);
      if (std::find(equal.begin(), equal.end(), f) != equal.end()) continue;
      equal.push_back(f);
      pass.y.re[f] = a;
      pass.y.im[f] = b;
    }
    int ballast = 0;
    do {
      ballast = unmasked_bin(tb);
    } while (std::find(equal.begin(), equal.end(), ballast) != equal.end());
    int64_t rest = 256 * level - static_cast<int64_t>(equal.size()) * level;
    while (!two_squares(rest, &a, &b)) ++rest;
    pass.y.re[ballast] = a;
    pass.y.im[ballast] = b;
    tb.run_pass(pass, 3, false);
    if (tb.p(equal[0]) != static_cast<uint64_t>(level)) tb.error("stimulus missed P = F");
    tb.form(0);
  }
  return tb.end();
}

// every unmasked bin on the longest division path, to bound the forming time
bool forming_time(Bench& tb) {
  tb.begin("forming_time");
  Pass pass = tb.random_pass(kExpMax, kYMax);
  tb.run_pass(pass, 2, true);
  tb.form(kFloorMax);
  std::printf("  NUM_CH %d forming %d cycles from i_form, T_form %d slots\n", NUM_CH, tb.longest(),
              kFormSlots);
  return tb.end();
}


// beat fields: every P below is the P of the unmasked bins when forming starts

// bins with classes c and L - c share row min(c, L - c) of the passes
int bin_row(int f) {
  const int c = f % kSpacing;
  return std::min(c, kSpacing - c);
}

// noise-like P, each bin the mean of blocks exponential draws around level
void noise_field(Bench& tb, uint64_t p[kBins], double level, int blocks) {
  std::exponential_distribution<double> draw(1.0);
  for (int f = 1; f < kBins; ++f) {
    double sum = 0.0;
    for (int i = 0; i < blocks; ++i) sum += draw(tb.rng());
    p[f] = static_cast<uint64_t>(std::llround(level * sum / blocks));
  }
}

void low_field(Bench& tb, uint64_t p[kBins], uint64_t top) {
  for (int f = 1; f < kBins; ++f) p[f] = tb.uniform64(0, top);
}

// a tone at f1 bins whose main lobe peaks at amplitude
void add_tone(uint64_t p[kBins], double f1, double amplitude) {
  const double r0 = kernel(0.0);
  for (int f = 1; f < kBins; ++f) {
    const double d = f - f1;
    if (std::abs(d) > 8) continue;
    const double r = kernel(d) / r0;
    const double sum = static_cast<double>(p[f]) + amplitude * r * r;
    p[f] = sum >= static_cast<double>(kPMax) ? kPMax : static_cast<uint64_t>(std::llround(sum));
  }
}

// P of b - 3, b - 1, b, b + 1, b + 3, with b - 2 and b + 2 at the smaller inner neighbour
struct Line {
  int b;
  uint64_t m3, m1, peak, p1, p3;
};

void put_line(uint64_t p[kBins], const Line& line) {
  p[line.b - 3] = line.m3;
  p[line.b - 2] = std::min(line.m1, line.p1) / 2;
  p[line.b - 1] = line.m1;
  p[line.b] = line.peak;
  p[line.b + 1] = line.p1;
  p[line.b + 2] = std::min(line.m1, line.p1) / 2;
  p[line.b + 3] = line.p3;
}

// neighbours of a clean line whose ratio gives the fraction x in 1/64 bin; rho = THR[|x|]
// gives |x|, and rho = 0 gives 32
Line clean_line(Bench& tb, int b, int x, uint64_t peak) {
  const BeatTables& tab = beat_tables();
  const int count = std::abs(x);
  const uint64_t scale = std::max<uint64_t>(1, (peak >> 17) / 65536);
  const uint64_t hi = 65536 * tb.uniform64(1, scale);
  const uint64_t lo = count == 32 ? 0 : hi / 65536 * tab.thr[count];
  Line line{b, peak / 256, lo, peak, hi, peak / 256};
  if (x < 0) std::swap(line.m1, line.p1);
  if (x == 0) line.m1 = line.p1 = hi;
  return line;
}

void expect_valid(Bench& tb, const BeatRef& ref, bool valid, const char* what) {
  if (ref.ctx.valid != valid) {
    tb.error("stimulus: %s gave %s (b %d, x %d, e %d)", what, valid ? "no line" : "a line", ref.b,
             ref.x, ref.e);
  }
}

// tones near odd multiples of L/2 give a line of mode m or its mirror, near even ones none
bool beat_tones(Bench& tb) {
  tb.begin("beat_tones");
  const double fractions[] = {0.0,  1.0 / 64, -1.0 / 64, 0.25, -0.25, 0.5,
                              -0.5, 0.75,     -0.75,     1.0,  -1.0,  31.5 / 64};
  const int rounds = 30;
  for (int round = 0; round < rounds; ++round) {
    const bool odd = round % 3 != 2;
    int n = 0;
    double d = 0.0;
    if (odd) {
      n = 2 * tb.uniform(0, NUM_CH / 2 - 1) + 1;
      d = round < 20 ? fractions[round % 12] : tb.uniform_real(-1.2, 1.2);
    } else {
      // on a multiple of L the lobe reaches the masked bins, from 6 bins away it does not
      n = 2 * tb.uniform(1, NUM_CH / 2 - 1);
      const double away = tb.chance(50) ? tb.uniform_real(0.0, 3.0) : tb.uniform_real(6.0, 9.0);
      d = tb.chance(50) ? away : -away;
    }
    const double f1 = n * kSpacing / 2.0 + d;
    const double amplitude = std::ldexp(1.0, tb.uniform(20, 46));
    uint64_t p[kBins] = {};
    noise_field(tb, p, amplitude * std::ldexp(1.0, -tb.uniform(30, 44)), 16);
    add_tone(p, f1, amplitude);
    tb.plant(p);
    const BeatRef ref = tb.form(tb.uniform(0, 12));

    if (odd && std::abs(d) <= 0.9) {
      expect_valid(tb, ref, true, "a tone near an odd multiple");
      const int k = 2 * n < NUM_CH ? n : NUM_CH - n;
      if (ref.ctx.valid && (ref.ctx.mode != k || ref.ctx.mirror != (2 * n > NUM_CH) ||
                            std::abs(ref.fq - kFrac * f1) > 2)) {
        tb.error("stimulus: tone at %.4f gave k %d mi %d fq %d", f1, ref.ctx.mode,
                 ref.ctx.mirror, ref.fq);
      }
    }
    if (!odd) expect_valid(tb, ref, false, "a tone near an even multiple");
  }
  return tb.end();
}

// each test of the line at its edge
bool beat_edges(Bench& tb) {
  tb.begin("beat_edges");
  const int half = kSpacing / 2;
  const int n = 2 * tb.uniform(0, NUM_CH / 2 - 1) + 1;
  const int centre = n * half;
  auto base = [&](uint64_t p[kBins]) {
    std::fill(p, p + kBins, 0);
    low_field(tb, p, 1 << 12);
  };

  // P[b] against 64 P[b - 3] and 64 P[b + 3], equal and one above
  for (int side : {-3, 3}) {
    for (int over = 0; over < 2; ++over) {
      uint64_t p[kBins];
      base(p);
      const uint64_t k = tb.uniform64(1 << 20, uint64_t{1} << 40);
      Line line = clean_line(tb, centre, 0, 64 * k + (over ? 63 : 0));
      put_line(p, line);
      p[centre + side] = over ? k + 1 : k;
      tb.plant(p);
      expect_valid(tb, tb.form(4), !over, "the 64 P[b +- 3] edge");
    }
  }

  // equal inner neighbours: b - 1 takes the peak as the lower bin, b + 1 leaves it to b
  for (int side : {-1, 1}) {
    uint64_t p[kBins];
    base(p);
    Line line = clean_line(tb, centre, 0, uint64_t{1} << 40);
    put_line(p, line);
    p[centre + side] = line.peak;
    tb.plant(p);
    const BeatRef ref = tb.form(4);
    if (ref.b != (side < 0 ? centre - 1 : centre)) tb.error("stimulus: tie gave b %d", ref.b);
  }

  // the divider: lo = hi, hi = 0, lo = 0 on either side, hi one above lo
  const uint64_t peak = uint64_t{1} << 44;
  const uint64_t ratios[][2] = {{peak / 3, peak / 3}, {0, 0}, {0, peak / 5}, {peak / 5, 0},
                                {peak / 7 - 1, peak / 7}, {peak / 7, peak / 7 - 1}};
  for (const auto& ratio : ratios) {
    uint64_t p[kBins];
    base(p);
    put_line(p, Line{centre, 1, ratio[0], peak, ratio[1], 1});
    tb.plant(p);
    tb.form(4);
  }

  // every threshold, at rho = THR[i] and one below, on both sides
  const BeatTables& tab = beat_tables();
  for (int i = 0; i < kThrCount; ++i) {
    for (int below = 0; below < 2; ++below) {
      uint64_t p[kBins];
      base(p);
      const uint64_t scale = tb.uniform64(1, uint64_t{1} << 24);
      const uint64_t hi = 65536 * scale;
      const uint64_t lo = tab.thr[i] * scale + (below ? -1 : int64_t(tb.uniform64(0, scale - 1)));
      const bool upper = tb.chance(50);
      put_line(p, Line{centre, 1, upper ? lo : hi, hi * 2, upper ? hi : lo, 1});
      tb.plant(p);
      const BeatRef ref = tb.form(4);
      const int want = (upper ? 1 : -1) * (below ? i + 1 : i);
      if (ref.rho != uint32_t(tab.thr[i] - below) || ref.x != want) {
        tb.error("stimulus: threshold %d gave rho %u, x %d", i, ref.rho, ref.x);
      }
    }
  }

  // e at its limits: b one bin off the multiple with x = 0 gives |e| = 128, with x one 1/64
  // bin further 130, and two bins off 256
  struct Place {
    int delta;
    int x;
    bool valid;
  };
  const Place places[] = {{1, 0, true},   {-1, 0, true},   {1, 1, false},   {-1, -1, false},
                          {1, -1, true},  {-1, 1, true},   {0, 32, true},   {0, -32, true},
                          {1, -32, true}, {-1, 32, true},  {1, 32, false},  {2, 0, false},
                          {-2, 0, false}, {2, -32, false}, {-2, 32, false}, {0, 0, true}};
  for (const Place& place : places) {
    uint64_t p[kBins];
    base(p);
    const int n_place = 2 * tb.uniform(0, NUM_CH / 2 - 1) + 1;
    const int b = n_place * half + place.delta;
    put_line(p, clean_line(tb, b, place.x, tb.uniform64(uint64_t{1} << 36, uint64_t{1} << 46)));
    tb.plant(p);
    const BeatRef ref = tb.form(4);
    expect_valid(tb, ref, place.valid, "a line at the limit of e");
    if (ref.x != place.x || ref.e != 128 * place.delta + 2 * place.x) {
      tb.error("stimulus: delta %d x %d gave x %d e %d", place.delta, place.x, ref.x, ref.e);
    }
  }

  // every odd m, for the mode and the mirror
  for (int m = 1; m < NUM_CH; m += 2) {
    uint64_t p[kBins];
    base(p);
    const int b = m * half + tb.uniform(-1, 1);
    put_line(p, clean_line(tb, b, tb.uniform(-20, 20), uint64_t{1} << 42));
    tb.plant(p);
    const BeatRef ref = tb.form(4);
    if (ref.m != m) tb.error("stimulus: b %d gave m %d", b, ref.m);
  }

  // the seven bins around b: classes 6 and L - 6 are clear, 5 and L - 5 reach a masked bin
  for (int cls : {6, 5, kSpacing - 6, kSpacing - 5}) {
    uint64_t p[kBins];
    base(p);
    const int b = kSpacing * tb.uniform(0, NUM_CH / 2 - 1) + cls;
    if (b < 4 || b > 252) continue;
    put_line(p, clean_line(tb, b, 0, uint64_t{1} << 40));
    tb.plant(p);
    const BeatRef ref = tb.form(4);
    if (ref.b != b || ref.line != (cls == 6 || cls == kSpacing - 6)) {
      tb.error("stimulus: class %d gave b %d, line %d", cls, ref.b, ref.line);
    }
  }

  // the largest P on bins 3 and 253, outside 4 .. 252, leaves b to the line
  {
    uint64_t p[kBins];
    base(p);
    put_line(p, clean_line(tb, centre, 3, uint64_t{1} << 40));
    p[3] = p[253] = uint64_t{1} << 45;
    tb.plant(p);
    const BeatRef ref = tb.form(4);
    if (ref.b != centre) tb.error("stimulus: bins 3 and 253 gave b %d", ref.b);
  }
  return tb.end();
}

// two equal peaks, the lower bin in a later row of the pass and in an earlier one
bool beat_ties(Bench& tb) {
  tb.begin("beat_ties");
  for (int round = 0; round < 8; ++round) {
    int low = 0;
    int high = 0;
    const bool later = round % 2 == 0;
    do {
      low = tb.uniform(10, 200);
      high = tb.uniform(low + 8, 246);
    } while (sp::masked(low, NUM_CH) || sp::masked(high, NUM_CH) || bin_row(low) == bin_row(high) ||
             (bin_row(low) > bin_row(high)) != later);
    uint64_t p[kBins] = {};
    low_field(tb, p, 1 << 10);
    const uint64_t peak = tb.uniform64(uint64_t{1} << 34, kPMax);
    const int x = tb.uniform(-32, 32);
    for (int b : {low, high}) {
      for (int f = b - 3; f <= b + 3; ++f) p[f] = 0;
      put_line(p, clean_line(tb, b, x, peak));
    }
    tb.plant(p);
    const BeatRef ref = tb.form(tb.uniform(0, 12));
    if (ref.b != low) tb.error("stimulus: peaks at %d and %d gave b %d", low, high, ref.b);
  }
  return tb.end();
}

// noise-like fields have no line
bool beat_noise(Bench& tb) {
  tb.begin("beat_noise");
  for (int round = 0; round < 8; ++round) {
    uint64_t p[kBins] = {};
    noise_field(tb, p, std::ldexp(1.0, tb.uniform(10, 44)), round < 6 ? 16 : 2);
    tb.plant(p);
    const BeatRef ref = tb.form(tb.uniform(0, 12));
    if (round < 6) expect_valid(tb, ref, false, "noise");
  }

  // noise of real spectra, through the power terms of the pass
  for (int round = 0; round < 4; ++round) {
    for (int i = 0; i < 3; ++i) {
      tb.run_pass(tb.random_pass(tb.uniform(0, kExpMax), tb.uniform(100, kYMax)), 3, tb.chance(50));
    }
    expect_valid(tb, tb.form(tb.uniform(0, 12)), false, "noise");
  }
  return tb.end();
}

// P at and near 2^48 - 1, saturated by its sums and planted
bool beat_large(Bench& tb) {
  tb.begin("beat_large");
  const int half = kSpacing / 2;
  const uint64_t top64 = kPMax / 64;
  for (int round = 0; round < 8; ++round) {
    uint64_t p[kBins] = {};
    low_field(tb, p, uint64_t{1} << 30);
    const int b = (2 * tb.uniform(0, NUM_CH / 2 - 1) + 1) * half;
    const uint64_t inner = kPMax - tb.uniform64(0, uint64_t{1} << tb.uniform(0, 46));
    Line line{b, top64 + (round & 1), inner, kPMax, kPMax - tb.uniform64(0, 1 << 20),
              top64 + ((round >> 1) & 1)};
    if (round >= 4) line.m1 = line.p1 - tb.uniform64(0, 3);
    if (tb.chance(50)) std::swap(line.m1, line.p1);
    line.m1 = std::min(line.m1, kPMax - 1);
    put_line(p, line);
    tb.plant(p);
    const BeatRef ref = tb.form(tb.uniform(0, kFloorMax));
    expect_valid(tb, ref, round == 0 || round == 4, "64 P[b +- 3] at the top");
  }

  // a peak that saturates over blocks ties with a planted one; the lower bin wins
  for (int round = 0; round < 2; ++round) {
    const int b1 = 3 * half + tb.uniform(-1, 1);
    const int b2 = std::min(250, 5 * half) + tb.uniform(-1, 1);
    uint64_t p[kBins] = {};
    low_field(tb, p, 1 << 20);
    for (int b : {b1, b2}) put_line(p, clean_line(tb, b, tb.uniform(-32, 32), kPMax - 5));
    tb.plant(p);
    uint32_t q[kBins] = {};
    q[round == 0 ? b1 : b2] = (1u << 30) - 1;
    q[round == 0 ? b2 : b1] = 1;
    tb.run_q(q, kExpMax, true, 2, false);
    q[round == 0 ? b2 : b1] = 0;
    tb.run_q(q, kExpMax, true, 2, false);
    if (tb.p(b1) != kPMax || tb.p(b2) != kPMax) tb.error("stimulus: P did not saturate");
    const BeatRef ref = tb.form(tb.uniform(0, kFloorMax));
    if (ref.b != b1) tb.error("stimulus: saturated peaks at %d and %d gave b %d", b1, b2, ref.b);
  }
  return tb.end();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench tb(static_cast<uint32_t>(seed_plusarg()), argc, argv);
  const std::vector<Case> cases = {zero_power,   random_small,   random_wide, saturation,
                                   one_hot,      forms_in_row,   exact_quotient, forming_time,
                                   beat_tones,   beat_edges,     beat_ties,   beat_noise,
                                   beat_large};
  return run_cases(tb, cases);
}
