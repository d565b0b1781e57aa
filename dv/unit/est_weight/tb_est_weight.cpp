#include <algorithm>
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
constexpr int kFormSlots = 6 + kUnmasked + (kSpacing / 2 - sp::kMask) * (1 + 17 * NUM_CH / 4);

int row_bin(int row, int j) { return row + kSpacing * j; }

// the bin below 256 that element j of a row stands for
int low_bin(int row, int j) {
  const int b = row_bin(row, j);
  return b < 256 ? b : 512 - b;
}

// largest |Y| component that keeps q below 2^30
constexpr int kYMax = 23170;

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
    dut_->i_rst_n = 0;
    idle_inputs();
    for (int i = 0; i < 3; ++i) clock();
    dut_->i_rst_n = 1;
    for (int i = 0; i < kClearCycles; ++i) clock();
  }

  bool end() {
    if (forms_ == 0) error("case formed no weights");
    return UnitBench::end();
  }

  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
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

  // q of the unmasked bins in the row order of the pass: per row the elements of class c,
  // then those of class L - c, with idle cycles inside a row and two or more between rows;
  // exact gives the pass's own timing, and a tail of -1 leaves the cycle after the last q to
  // the caller
  void run_pass(const Pass& pass, int tail_idle, bool exact) {
    const bool add = pass.add[1];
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
        dut_->i_q = sp::power(pass.y, f);
        dut_->i_q_exp = pass.y.exp;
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

    // a block that does not add leaves P alone
    if (add) sp::power_add(p_, pass.y);
  }

  // forms the weights and checks every write against the model
  void form(int floor_log2) {
    uint16_t expect[kBins];
    sp::form_weights(p_, NUM_CH, floor_log2, expect);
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
  }

  uint64_t p(int f) const { return p_[f]; }
  int longest() const { return longest_; }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) clock();
  }

 private:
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

  // weight writes and forming only follow a request
  void clock() {
    dut_->i_clk = 0;
    dut_->eval();
    if (dut_->o_r_we && !dut_->o_forming) error("weight write outside forming");
    dut_->i_clk = 1;
    dut_->eval();
    ++cycle_;
  }

  uint64_t p_[kBins] = {};
  int forms_ = 0;
  int longest_ = 0;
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

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench tb(static_cast<uint32_t>(seed_plusarg()), argc, argv);
  const std::vector<Case> cases = {zero_power, random_small, random_wide, saturation,
                                   one_hot,    forms_in_row, exact_quotient, forming_time};
  return run_cases(tb, cases);
}
