#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "Vtic_eq_chain.h"
#include "port_bits.h"
#include "tic_eq_basis_coef.h"
#include "unit_bench.h"
#include "verilated.h"

#if !defined(NUM_CH) || !defined(IN_W) || !defined(EQ_SHAPES) || !defined(BASIS_TAPS)
#error "NUM_CH, IN_W, EQ_SHAPES and BASIS_TAPS must be defined"
#endif

namespace {

constexpr int kLanes = 16;
constexpr int kLatency = 10;
constexpr int kBasisLatency = 5;
constexpr int kCoefCycle = 5;
constexpr int kXBits = 16;
constexpr int kBBits = 22;
constexpr int kBSlots = 4;
constexpr int kCoefBits = 18;
constexpr int kOrderSlots = 5;
constexpr int kCoefFrac = 20;
constexpr int kSetBits = 16;
constexpr int kOutBits = 16;
constexpr int kP = EQ_SHAPES + 1;
constexpr int kHalf = (BASIS_TAPS - 1) / 2;
constexpr int64_t kInMax = (int64_t{1} << (IN_W - 1)) - 1;
constexpr int64_t kInMin = -(int64_t{1} << (IN_W - 1));
constexpr int64_t kCoefMax = (int64_t{1} << (kCoefBits - 1)) - 1;
constexpr int64_t kCoefMin = -(int64_t{1} << (kCoefBits - 1));

int64_t floor_shift(int64_t value, int shift) {
  const int64_t divisor = int64_t{1} << shift;
  int64_t q = value / divisor;
  if (value % divisor != 0 && value < 0) --q;
  return q;
}

int tap(int p, int k) { return tic_eq_basis_tap(BASIS_TAPS, EQ_SHAPES, p, k); }

int64_t b_bound(int p) {
  int64_t total = 0;
  for (int k = -kHalf; k <= kHalf; ++k) total += std::llabs(tap(p, k));
  const int shift = TIC_EQ_BASIS_H_FRAC - TIC_EQ_BASIS_B_FRAC;
  return (total * (int64_t{1} << 15) + (int64_t{1} << (shift - 1))) >> shift;
}

struct Cycle {
  bool rst_n = false;
  bool valid = false;
  bool bypass = false;
  int64_t data[kLanes] = {};
  uint16_t ovr = 0;
  int64_t coef[NUM_CH][kOrderSlots] = {};
  uint32_t set = 0;
};

struct Stats {
  long checked_words = 0;
  long basis_checks = 0;
  long bypass_words = 0;
  long saturated = 0;
  long set_changes_seen = 0;
  long ovr_words = 0;
  double max_b_ratio[kP + 1] = {};
  double max_dp_error = 0.0;
  long dp_checks = 0;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    dut_.i_clk = 0;
    dut_.i_rst_n = 0;
    dut_.eval();
  }

  int64_t uniform(int64_t lo, int64_t hi) {
    return std::uniform_int_distribution<int64_t>(lo, hi)(rng_);
  }
  double real(double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng_); }
  bool chance(double p) { return std::bernoulli_distribution(p)(rng_); }

  static std::string config_name() {
    return "eq_chain_" + std::to_string(NUM_CH) + "_" + std::to_string(IN_W) + "_" +
           std::to_string(EQ_SHAPES) + "_" + std::to_string(BASIS_TAPS);
  }

  void begin_case(const std::string& name) {
    name_ = name;
    errors_ = 0;
    stats_ = Stats{};
  }

  bool end_case(const std::vector<std::pair<std::string, bool>>& goals) {
    bool ok = errors_ == 0;
    for (const auto& goal : goals) {
      if (!goal.second) {
        std::printf("  %s: coverage goal not met: %s\n", name_.c_str(), goal.first.c_str());
        ok = false;
      }
    }
    std::printf("%s %s (%ld words, %ld basis checks, largest deviation from double %.4f LSB)\n",
                ok ? "PASS" : "FAIL", (config_name() + "/" + name_).c_str(), stats_.checked_words,
                stats_.basis_checks, stats_.max_dp_error);
    return ok;
  }

  void fail(long cycle, const std::string& what) {
    if (errors_ < 10) std::printf("  %s: cycle %ld: %s\n", name_.c_str(), cycle, what.c_str());
    ++errors_;
  }

  const Stats& stats() const { return stats_; }
  long now() const { return static_cast<long>(history_.size()); }
  const std::vector<long>& output_valid_cycles() const { return output_valid_; }
  void clear_output_valid() { output_valid_.clear(); }

  // drive one cycle, check the outputs that belong to it, clock the edge
  void step(const Cycle& in) {
    history_.push_back(in);
    const long now = static_cast<long>(history_.size()) - 1;

    dut_.i_rst_n = in.rst_n ? 1 : 0;
    dut_.i_valid = in.valid ? 1 : 0;
    dut_.i_bypass = in.bypass ? 1 : 0;
    dut_.i_ovr = in.ovr;
    for (int l = 0; l < kLanes; ++l) {
      put_bits(dut_.i_data, l * IN_W, IN_W, static_cast<uint64_t>(in.data[l]));
    }
    for (int c = 0; c < NUM_CH; ++c) {
      for (int p = 0; p < kOrderSlots; ++p) {
        put_bits(dut_.i_coef, (c * kOrderSlots + p) * kCoefBits, kCoefBits,
                 static_cast<uint64_t>(in.coef[c][p]));
      }
    }
    dut_.i_set = in.set;
    dut_.i_clk = 0;
    dut_.eval();

    check_ovr_ch(now);
    check_basis(now);
    check_outputs(now);
    if (dut_.o_valid) output_valid_.push_back(now);

    dut_.i_clk = 1;
    dut_.eval();
    dut_.i_clk = 0;
    dut_.eval();
  }

  // reference x of the stream, zero for an invalid word or one in reset
  int64_t x_of(long word, int lane) const {
    const Cycle& c = history_.at(word);
    if (!c.valid || !c.rst_n) return 0;
    return c.data[lane] * (int64_t{1} << (kXBits - IN_W));
  }

  int64_t sample(long word, int lane) const {
    while (lane >= kLanes) {
      lane -= kLanes;
      ++word;
    }
    while (lane < 0) {
      lane += kLanes;
      --word;
    }
    return x_of(word, lane);
  }

  // b_p from the taps h_p[k], one rounding
  int64_t ref_b(long word, int lane, int p) const {
    int64_t sum = 0;
    for (int k = -kHalf; k <= kHalf; ++k) sum += int64_t{tap(p, k)} * sample(word, lane + k);
    const int shift = TIC_EQ_BASIS_H_FRAC - TIC_EQ_BASIS_B_FRAC;
    return floor_shift(sum + (int64_t{1} << (shift - 1)), shift);
  }

  // the same correction in double precision, b not rounded
  double ref_dp(long word, int lane, const int64_t* coef) const {
    const double x = static_cast<double>(x_of(word, lane));
    double y = x - static_cast<double>(coef[0]) * std::ldexp(x, -kCoefFrac);
    for (int p = 1; p <= kP; ++p) {
      double b = 0.0;
      for (int k = -kHalf; k <= kHalf; ++k) {
        b += std::ldexp(static_cast<double>(tap(p, k)), -TIC_EQ_BASIS_H_FRAC) *
             static_cast<double>(sample(word, lane + k));
      }
      y -= std::ldexp(static_cast<double>(coef[p]), -kCoefFrac) * b;
    }
    return y;
  }

  std::vector<Cycle>& history() { return history_; }

 private:
  bool survives(long word, int edges) const {
    for (long e = word; e < word + edges; ++e) {
      if (!history_.at(e).rst_n) return false;
    }
    return true;
  }

  void check_ovr_ch(long now) {
    const long word = now - 1;
    if (word < 0) return;
    uint32_t want = 0;
    const Cycle& in = history_[word];
    if (in.rst_n && in.valid) {
      for (int l = 0; l < kLanes; ++l) {
        if ((in.ovr >> l) & 1u) want |= 1u << (l % NUM_CH);
      }
    }
    const uint32_t got = static_cast<uint32_t>(dut_.o_ovr_ch);
    if (got != want) fail(now, mismatch("o_ovr_ch", got, want));
  }

  void check_basis(long now) {
    const long word = now - kBasisLatency;
    if (word < 1) return;
    const bool valid = survives(word, kBasisLatency) && history_[word].valid;
    if ((dut_.o_basis_valid != 0) != valid) fail(now, "basis valid");
    for (int l = 0; l < kLanes; ++l) {
      for (int slot = 0; slot < kBSlots; ++slot) {
        const int64_t got =
            sign_extend(get_bits(dut_.o_basis_b, (l * kBSlots + slot) * kBBits, kBBits), kBBits);
        const int p = slot + 1;
        const int64_t want = p <= kP ? ref_b(word, l, p) : 0;
        if (got != want) {
          fail(now, mismatch("b_" + std::to_string(p) + " lane " + std::to_string(l), got, want));
        }
        if (p <= kP) {
          const double ratio =
              static_cast<double>(std::llabs(want)) / static_cast<double>(b_bound(p));
          stats_.max_b_ratio[p] = std::max(stats_.max_b_ratio[p], ratio);
        }
      }
    }
    ++stats_.basis_checks;
  }

  void check_outputs(long now) {
    const long word = now - kLatency;
    if (word < 1) return;
    const bool alive = survives(word, kLatency);
    const Cycle& in = history_[word];
    const Cycle& bank = history_[word + kCoefCycle];
    const bool valid = alive && in.valid;
    const bool bypass = alive && in.bypass;
    const uint16_t ovr = valid ? in.ovr : 0;
    // the set is read five cycles after the word entered, and only a later reset clears it
    const uint32_t set = survives(word + kCoefCycle, kLatency - kCoefCycle) ? bank.set : 0;

    if ((dut_.o_valid != 0) != valid) fail(now, mismatch("o_valid", dut_.o_valid, valid));
    if ((dut_.o_bypass != 0) != bypass) fail(now, mismatch("o_bypass", dut_.o_bypass, bypass));
    if (dut_.o_ovr != ovr) fail(now, mismatch("o_ovr", dut_.o_ovr, ovr));
    if (dut_.o_set != set) fail(now, mismatch("o_set", dut_.o_set, set));

    uint32_t sat_ch = 0;
    int64_t y[kLanes];
    bool clamp[kLanes];
    for (int l = 0; l < kLanes; ++l) {
      int64_t coef[kOrderSlots] = {};
      for (int p = 0; p <= kP; ++p) coef[p] = in.bypass ? 0 : bank.coef[l % NUM_CH][p];
      const int64_t x = x_of(word, l);
      const int y_shift = kCoefFrac + TIC_EQ_BASIS_B_FRAC;
      int64_t total = x * (int64_t{1} << y_shift) - coef[0] * x * (1 << TIC_EQ_BASIS_B_FRAC);
      for (int p = 1; p <= kP; ++p) total -= coef[p] * ref_b(word, l, p);
      total += int64_t{1} << (y_shift - 1);
      const int64_t q = floor_shift(total, y_shift);
      y[l] = std::clamp<int64_t>(q, -32768, 32767);
      clamp[l] = y[l] != q;
      if (clamp[l]) sat_ch |= 1u << (l % NUM_CH);

      if (valid && !clamp[l]) {
        double slack = 0.5;
        for (int p = 1; p <= kP; ++p) {
          slack += std::ldexp(static_cast<double>(std::llabs(coef[p])), -kCoefFrac - 4);
        }
        const double error = std::fabs(static_cast<double>(y[l]) - ref_dp(word, l, coef));
        stats_.max_dp_error = std::max(stats_.max_dp_error, error);
        ++stats_.dp_checks;
        if (error > slack + 1e-9) {
          fail(now, "lane " + std::to_string(l) + " is " + std::to_string(error) +
                        " LSB from the double-precision correction");
        }
      }
    }
    if (!valid) sat_ch = 0;
    if (dut_.o_sat_ch != sat_ch) fail(now, mismatch("o_sat_ch", dut_.o_sat_ch, sat_ch));
    if (!valid) return;

    ++stats_.checked_words;
    if (bypass) ++stats_.bypass_words;
    if (ovr) ++stats_.ovr_words;
    if (word > 1 && history_[word + kCoefCycle - 1].set != bank.set) ++stats_.set_changes_seen;
    for (int l = 0; l < kLanes; ++l) {
      const int64_t got = sign_extend(get_bits(dut_.o_data, l * kOutBits, kOutBits), kOutBits);
      if (got != y[l]) fail(now, mismatch("o_data lane " + std::to_string(l), got, y[l]));
      if (bypass && got != x_of(word, l)) {
        fail(now, "bypass output is not x in lane " + std::to_string(l));
      }
      if (clamp[l]) ++stats_.saturated;
    }
  }

  static std::string mismatch(const std::string& what, int64_t got, int64_t want) {
    return what + " = " + std::to_string(got) + ", expected " + std::to_string(want);
  }

  Vtic_eq_chain dut_;
  std::mt19937_64 rng_;
  std::vector<Cycle> history_;
  std::vector<long> output_valid_;
  std::string name_;
  long errors_ = 0;
  Stats stats_;
};

// coefficient bank shared by the cases, changed with a new set number
struct Bank {
  int64_t coef[NUM_CH][kOrderSlots] = {};
  uint32_t set = 0;

  void apply(Cycle& in) const {
    for (int c = 0; c < NUM_CH; ++c) {
      for (int p = 0; p < kOrderSlots; ++p) in.coef[c][p] = coef[c][p];
    }
    in.set = set;
  }
};

void random_bank(Bench& bench, Bank& bank, int64_t lo, int64_t hi) {
  for (int c = 0; c < NUM_CH; ++c) {
    for (int p = 0; p < kOrderSlots; ++p) bank.coef[c][p] = bench.uniform(lo, hi);
  }
  bank.set = (bank.set + 1) & ((1u << kSetBits) - 1);
}

int64_t random_sample(Bench& bench) { return bench.uniform(kInMin, kInMax); }

void reset_cycles(Bench& bench, int count, const Bank& bank) {
  for (int i = 0; i < count; ++i) {
    Cycle in;
    in.rst_n = false;
    in.valid = bench.chance(0.5);
    in.bypass = bench.chance(0.5);
    for (int l = 0; l < kLanes; ++l) in.data[l] = random_sample(bench);
    in.ovr = static_cast<uint16_t>(bench.uniform(0, 0xffff));
    bank.apply(in);
    bench.step(in);
  }
}

void drain(Bench& bench, const Bank& bank) {
  for (int i = 0; i < kLatency + 2; ++i) {
    Cycle in;
    in.rst_n = true;
    bank.apply(in);
    bench.step(in);
  }
}

bool all_ratios(const Stats& s, double at_least) {
  for (int p = 1; p <= kP; ++p) {
    if (s.max_b_ratio[p] < at_least) return false;
  }
  return true;
}

// random samples, flags, bypass runs and banks over the whole coefficient range
bool case_random(Bench& bench) {
  bench.begin_case("random_traffic");
  Bank bank;
  random_bank(bench, bank, kCoefMin, kCoefMax);
  reset_cycles(bench, 3, bank);
  int run = 0;
  bool bypass = false;
  for (int i = 0; i < 3000; ++i) {
    if (bench.chance(0.05)) random_bank(bench, bank, kCoefMin, kCoefMax);
    if (run == 0) {
      run = static_cast<int>(bench.uniform(1, 40));
      bypass = bench.chance(0.2);
    }
    --run;
    Cycle in;
    in.rst_n = true;
    in.valid = bench.chance(0.85);
    in.bypass = bypass;
    for (int l = 0; l < kLanes; ++l) {
      in.data[l] = random_sample(bench);
      if (bench.chance(0.03)) in.ovr |= static_cast<uint16_t>(1u << l);
    }
    bank.apply(in);
    bench.step(in);
  }
  drain(bench, bank);
  const Stats& s = bench.stats();
  return bench.end_case({{"valid words", s.checked_words > 2400},
                         {"bypass words", s.bypass_words > 200},
                         {"set changes", s.set_changes_seen > 50},
                         {"overrange words", s.ovr_words > 100},
                         {"saturated lanes", s.saturated > 100}});
}

// realistic coefficients on tones and noise, held to the double-precision result
bool case_accuracy(Bench& bench) {
  bench.begin_case("accuracy");
  Bank bank;
  const int64_t scale = int64_t{1} << kCoefFrac;
  const double range[kOrderSlots] = {0.03, 0.01, 0.03, 0.03, 0.03};
  for (int c = 0; c < NUM_CH; ++c) {
    for (int p = 0; p < kOrderSlots; ++p) {
      bank.coef[c][p] = std::llround(bench.real(-range[p], range[p]) * scale);
    }
  }
  reset_cycles(bench, 2, bank);
  const long first = bench.now();
  const double f1 = 0.137;
  const double f2 = 0.391;
  for (int i = 0; i < 1500; ++i) {
    Cycle in;
    in.rst_n = true;
    in.valid = true;
    for (int l = 0; l < kLanes; ++l) {
      const double n = static_cast<double>((bench.now() - first) * kLanes + l);
      const double v = 0.45 * std::sin(2.0 * M_PI * f1 * n) + 0.4 * std::sin(2.0 * M_PI * f2 * n) +
                       0.05 * bench.real(-1.0, 1.0);
      in.data[l] = std::clamp<int64_t>(std::llround(v * kInMax), kInMin, kInMax);
    }
    bank.apply(in);
    bench.step(in);
  }
  drain(bench, bank);
  const Stats& s = bench.stats();
  return bench.end_case({{"valid words", s.checked_words >= 1490},
                         {"double-precision checks", s.dp_checks >= 1490 * kLanes},
                         {"no saturation", s.saturated == 0}});
}

// signs chosen per tap drive every basis output close to its bound
bool case_full_scale(Bench& bench) {
  bench.begin_case("full_scale");
  Bank bank;
  random_bank(bench, bank, kCoefMin, kCoefMax);
  reset_cycles(bench, 2, bank);
  const long first = bench.now();
  // each stretch of three words aims the signs of the middle word's taps at one lane and filter
  int target_lane = 0;
  int target_p = 1;
  int stretch_sign = 1;
  for (int i = 0; i < 1200; ++i) {
    const long word = bench.now();
    if ((word - first) % 3 == 0) {
      target_lane = static_cast<int>(bench.uniform(0, kLanes - 1));
      target_p = static_cast<int>(bench.uniform(1, kP));
      stretch_sign = bench.chance(0.5) ? 1 : -1;
      if (bench.chance(0.1)) random_bank(bench, bank, kCoefMin, kCoefMax);
    }
    Cycle in;
    in.rst_n = true;
    in.valid = true;
    const long middle = first + ((word - first) / 3) * 3 + 1;
    for (int l = 0; l < kLanes; ++l) {
      const long offset = (word - middle) * kLanes + l - target_lane;
      int sign = bench.chance(0.5) ? 1 : -1;
      if (offset >= -kHalf && offset <= kHalf) {
        const int h = tap(target_p, static_cast<int>(offset));
        if (h != 0) sign = (h > 0 ? 1 : -1) * stretch_sign;
      }
      in.data[l] = sign > 0 ? kInMax : kInMin;
    }
    bank.apply(in);
    bench.step(in);
  }
  drain(bench, bank);
  const Stats& s = bench.stats();
  return bench.end_case({{"valid words", s.checked_words >= 1190},
                         {"every |b_p| above 95% of its bound", all_ratios(s, 0.95)},
                         {"saturated lanes", s.saturated > 100}});
}

// isolated valid words leave exactly ten cycles after they entered
bool case_latency(Bench& bench) {
  bench.begin_case("latency");
  Bank bank;
  random_bank(bench, bank, -4096, 4096);
  reset_cycles(bench, 2, bank);
  bench.clear_output_valid();
  std::vector<long> entered;
  for (int i = 0; i < 500; ++i) {
    Cycle in;
    in.rst_n = true;
    in.bypass = bench.chance(0.3);
    if (bench.chance(0.08)) {
      in.valid = true;
      entered.push_back(bench.now());
    }
    for (int l = 0; l < kLanes; ++l) in.data[l] = random_sample(bench);
    bank.apply(in);
    bench.step(in);
  }
  drain(bench, bank);
  const std::vector<long>& left = bench.output_valid_cycles();
  bool same = left.size() == entered.size();
  for (std::size_t i = 0; same && i < left.size(); ++i) same = left[i] == entered[i] + kLatency;
  if (!same) bench.fail(bench.now(), "valid words leave at other cycles than entry plus 10");
  return bench.end_case({{"isolated valid words", entered.size() > 20}});
}

// impulses on the lanes next to a word edge, so the filters reach into both neighbours
bool case_word_edges(Bench& bench) {
  bench.begin_case("word_edges");
  Bank bank;
  random_bank(bench, bank, -8192, 8192);
  reset_cycles(bench, 2, bank);
  long impulses = 0;
  long reach_checks = 0;
  std::vector<std::pair<long, int>> placed;
  for (int i = 0; i < 400; ++i) {
    Cycle in;
    in.rst_n = true;
    in.valid = bench.chance(0.7);
    if (i % 4 == 1) {
      in.valid = true;
      const bool low = bench.chance(0.5);
      const int lane = static_cast<int>(low ? bench.uniform(0, kHalf - 1)
                                            : bench.uniform(kLanes - kHalf, kLanes - 1));
      in.data[lane] = bench.chance(0.5) ? kInMax : kInMin;
      placed.emplace_back(bench.now(), lane);
      ++impulses;
    }
    bank.apply(in);
    bench.step(in);
  }
  drain(bench, bank);

  // each impulse must show the tap h_p[k] in the sample k before it, across the edge
  const int shift = TIC_EQ_BASIS_H_FRAC - TIC_EQ_BASIS_B_FRAC;
  for (const auto& [word, lane] : placed) {
    const int64_t x = bench.x_of(word, lane);
    for (int k = -kHalf; k <= kHalf; ++k) {
      long w = word;
      int l = lane - k;
      if (l < 0) {
        l += kLanes;
        --w;
      } else if (l >= kLanes) {
        l -= kLanes;
        ++w;
      }
      if (w == word) continue;
      for (int p = 1; p <= kP; ++p) {
        const int64_t half = int64_t{1} << (shift - 1);
        const int64_t want = floor_shift(int64_t{tap(p, k)} * x + half, shift);
        if (bench.ref_b(w, l, p) != want) {
          bench.fail(bench.now(), "impulse reference disagrees with the taps");
        }
        ++reach_checks;
      }
    }
  }
  const Stats& s = bench.stats();
  return bench.end_case({{"impulses", impulses > 90},
                         {"taps seen across a word edge", reach_checks > impulses * kP},
                         {"basis checks", s.basis_checks > 390}});
}

// the bank changes in arbitrary cycles, and every word uses the set of one cycle
bool case_bank_switch(Bench& bench) {
  bench.begin_case("bank_switch");
  Bank bank;
  random_bank(bench, bank, kCoefMin / 4, kCoefMax / 4);
  reset_cycles(bench, 2, bank);
  for (int i = 0; i < 1500; ++i) {
    if (bench.chance(0.3)) random_bank(bench, bank, kCoefMin / 4, kCoefMax / 4);
    Cycle in;
    in.rst_n = true;
    in.valid = bench.chance(0.95);
    in.bypass = bench.chance(0.05);
    for (int l = 0; l < kLanes; ++l) in.data[l] = random_sample(bench) / 2;
    bank.apply(in);
    bench.step(in);
  }
  drain(bench, bank);
  const Stats& s = bench.stats();
  return bench.end_case({{"valid words", s.checked_words > 1300},
                         {"set changes between words", s.set_changes_seen > 300}});
}

// bypass words leave unchanged whatever the bank holds
bool case_bypass(Bench& bench) {
  bench.begin_case("bypass");
  Bank bank;
  reset_cycles(bench, 2, bank);
  for (int i = 0; i < 1000; ++i) {
    random_bank(bench, bank, kCoefMin, kCoefMax);
    Cycle in;
    in.rst_n = true;
    in.valid = true;
    in.bypass = true;
    for (int l = 0; l < kLanes; ++l) in.data[l] = bench.chance(0.2) ? kInMin : random_sample(bench);
    bank.apply(in);
    bench.step(in);
  }
  drain(bench, bank);
  const Stats& s = bench.stats();
  return bench.end_case(
      {{"bypass words", s.bypass_words >= 990}, {"no saturation", s.saturated == 0}});
}

// reset pulses of one to five cycles in the middle of traffic
bool case_reset_mid(Bench& bench) {
  bench.begin_case("reset_mid_traffic");
  Bank bank;
  random_bank(bench, bank, kCoefMin, kCoefMax);
  reset_cycles(bench, 2, bank);
  int pulses = 0;
  for (int i = 0; i < 1500; ++i) {
    if (i > 30 && bench.chance(0.012)) {
      reset_cycles(bench, static_cast<int>(bench.uniform(1, 5)), bank);
      ++pulses;
    }
    if (bench.chance(0.05)) random_bank(bench, bank, kCoefMin, kCoefMax);
    Cycle in;
    in.rst_n = true;
    in.valid = bench.chance(0.9);
    in.bypass = bench.chance(0.1);
    for (int l = 0; l < kLanes; ++l) {
      in.data[l] = random_sample(bench);
      if (bench.chance(0.05)) in.ovr |= static_cast<uint16_t>(1u << l);
    }
    bank.apply(in);
    bench.step(in);
  }
  drain(bench, bank);
  const Stats& s = bench.stats();
  return bench.end_case({{"reset pulses", pulses >= 5}, {"valid words", s.checked_words > 1000}});
}

// the quantised taps meet the design error of their table over 0.02 to 0.40 fs
bool case_table_response(Bench& bench) {
  bench.begin_case("table_response");
  // largest complex error per length and filter as printed by the generator
  const double limit[9][4] = {
      {3.25e-1, 3.16e-2, 2.64e-2, 2.10e-2}, {1.53e-1, 1.50e-2, 1.25e-2, 9.93e-3},
      {7.31e-2, 7.25e-3, 6.08e-3, 4.82e-3}, {3.56e-2, 3.56e-3, 2.99e-3, 2.39e-3},
      {1.76e-2, 1.81e-3, 1.51e-3, 1.23e-3}, {8.62e-3, 9.31e-4, 7.99e-4, 6.22e-4},
      {4.30e-3, 5.18e-4, 4.66e-4, 3.72e-4}, {2.14e-3, 3.11e-4, 2.59e-4, 2.53e-4},
      {1.25e-3, 2.14e-4, 1.92e-4, 1.85e-4}};
  long points = 0;
  for (int p = 1; p <= kP; ++p) {
    const int filter = tic_eq_basis_filter(EQ_SHAPES, p);
    double peak = 0.0;
    for (int i = 0; i < 4000; ++i) {
      const double f = 0.02 + (0.40 - 0.02) * i / 3999.0;
      std::complex<double> h = 0.0;
      for (int k = -kHalf; k <= kHalf; ++k) {
        h += std::ldexp(static_cast<double>(tap(p, k)), -TIC_EQ_BASIS_H_FRAC) *
             std::polar(1.0, 2.0 * M_PI * f * k);
      }
      std::complex<double> want;
      if (filter == 0) {
        want = std::complex<double>(0.0, 2.0 * M_PI * f);
      } else {
        const std::complex<double> u(0.0, f / tic_eq_basis_pole(filter));
        want = u / (1.0 + u);
      }
      peak = std::max(peak, std::abs(h - want));
      ++points;
    }
    const double bound = limit[(BASIS_TAPS - 7) / 2][filter];
    std::printf("  filter %d (p = %d): largest |H - D| %.3e, limit %.3e\n", filter, p, peak, bound);
    if (peak > bound * 1.005) {
      bench.fail(bench.now(), "basis filter " + std::to_string(p) + " misses its error");
    }
    if (b_bound(p) >= (int64_t{1} << (kBBits - 1))) bench.fail(bench.now(), "bound above B_W");
  }
  // one word through the datapath so that the case also checks the RTL
  Bank bank;
  reset_cycles(bench, 2, bank);
  Cycle in;
  in.rst_n = true;
  in.valid = true;
  for (int l = 0; l < kLanes; ++l) in.data[l] = random_sample(bench);
  bank.apply(in);
  bench.step(in);
  drain(bench, bank);
  return bench.end_case({{"frequencies", points == 4000L * kP}});
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench(seed_plusarg());
  const std::vector<std::function<bool(Bench&)>> cases = {
      case_random,      case_accuracy, case_full_scale, case_latency,       case_word_edges,
      case_bank_switch, case_bypass,   case_reset_mid,  case_table_response};
  return run_cases(bench, cases);
}
