#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vtic_diff.h"
#include "port_bits.h"
#include "tic_diff_coef.h"
#include "unit_bench.h"
#include "verilated.h"

#ifndef NUM_CH
#error "NUM_CH must be defined"
#endif
#ifndef DIFF_TAPS
#error "DIFF_TAPS must be defined"
#endif

namespace {

constexpr int kLanes = 16;
constexpr int kLatency = 8;
constexpr int kSkewStage = 4;
constexpr int kZBits = 18;
constexpr int kSkewBits = 13;
constexpr int kOutBits = 16;
constexpr int64_t kZMax = (1 << (kZBits - 1)) - 1;
constexpr int64_t kZMin = -(1 << (kZBits - 1));
constexpr int kHalf = (DIFF_TAPS - 1) / 2;

// word_tag_t, valid in the most significant bit
constexpr uint8_t kTagValid = 1u << 5;
constexpr uint8_t kTagWstart = 1u << 4;
constexpr uint8_t kTagBypass = 1u << 3;
constexpr uint8_t kTagApply = 1u << 2;
constexpr uint8_t kTagTracking = 1u << 1;

// floor division by a power of two
int64_t floor_shift(int64_t value, int shift) {
  const int64_t divisor = int64_t{1} << shift;
  int64_t q = value / divisor;
  if (value % divisor != 0 && value < 0) --q;
  return q;
}

struct Cycle {
  bool rst_n = false;
  int64_t z[kLanes] = {};
  uint16_t zsat = 0;
  uint16_t ovr = 0;
  uint8_t tag = 0;
  int64_t act[NUM_CH] = {};
};

struct Expect {
  uint8_t tag = 0;
  uint16_t ovr = 0;
  uint32_t sat_ch = 0;
  int64_t y[kLanes] = {};
  bool clamp[kLanes] = {};
};

struct Stats {
  long checked_words = 0;
  long clamps = 0;
  long zsat_flags = 0;
  long bypass_words = 0;
  long wstart_words = 0;
  int64_t max_abs_d = 0;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    dut_.i_clk = 0;
    dut_.i_rst_n = 0;
    dut_.eval();
  }

  std::mt19937_64& rng() { return rng_; }
  int64_t uniform(int64_t lo, int64_t hi) {
    return std::uniform_int_distribution<int64_t>(lo, hi)(rng_);
  }
  bool chance(double p) { return std::bernoulli_distribution(p)(rng_); }

  // drive one cycle, check the outputs that belong to it, clock the edge
  void step(const Cycle& in) {
    history_.push_back(in);
    const long now = static_cast<long>(history_.size()) - 1;

    for (int l = 0; l < kLanes; ++l) {
      put_bits(dut_.i_z, l * kZBits, kZBits, static_cast<uint64_t>(in.z[l]));
    }
    dut_.i_zsat = in.zsat;
    dut_.i_ovr = in.ovr;
    dut_.i_tag = in.tag;
    for (int c = 0; c < NUM_CH; ++c) {
      put_bits(dut_.i_act_skew, c * kSkewBits, kSkewBits, static_cast<uint64_t>(in.act[c]));
    }
    dut_.i_rst_n = in.rst_n ? 1 : 0;
    dut_.i_clk = 0;
    dut_.eval();

    advance_skew_model(now);
    check_outputs(now);
    record_output_valid(now);

    dut_.i_clk = 1;
    dut_.eval();
    dut_.i_clk = 0;
    dut_.eval();
  }

  void begin_case(const std::string& name) {
    name_ = name;
    errors_ = 0;
    stats_ = Stats{};
  }

  // a case passes when nothing mismatched and its coverage goals were met
  bool end_case(const std::vector<std::pair<std::string, bool>>& goals) {
    bool ok = errors_ == 0;
    for (const auto& goal : goals) {
      if (!goal.second) {
        std::printf("  %s: coverage goal not met: %s\n", name_.c_str(), goal.first.c_str());
        ok = false;
      }
    }
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", (config_name() + "/" + name_).c_str());
    return ok;
  }

  void fail(long cycle, const std::string& what) {
    if (errors_ < 10) std::printf("  %s: cycle %ld: %s\n", name_.c_str(), cycle, what.c_str());
    ++errors_;
  }

  static std::string config_name() {
    return "diff_" + std::to_string(NUM_CH) + "_" + std::to_string(DIFF_TAPS);
  }

  const Stats& stats() const { return stats_; }
  long now() const { return static_cast<long>(history_.size()); }
  const std::vector<long>& output_valid_cycles() const { return output_valid_; }
  void clear_output_valid() { output_valid_.clear(); }

  // reference d and y of one lane, also used by the cases for sensitivity checks
  int64_t ref_d(long word, int lane) const {
    int64_t sum = 0;
    for (int k = 1; k <= kHalf; ++k) {
      sum += static_cast<int64_t>(tic_diff_coef(DIFF_TAPS, k)) *
             (sample(word, lane + k) - sample(word, lane - k));
    }
    return floor_shift(sum + (int64_t{1} << (TIC_DIFF_H_FRAC - 1)), TIC_DIFF_H_FRAC);
  }

  static int64_t ref_y(int64_t z, int64_t skew, int64_t d, bool* clamp) {
    int64_t y = floor_shift(z * (int64_t{1} << 16) - skew * d + (int64_t{1} << 17), 18);
    *clamp = false;
    if (y > 32767) {
      y = 32767;
      *clamp = true;
    } else if (y < -32768) {
      y = -32768;
      *clamp = true;
    }
    return y;
  }

  int64_t skew_used(long word, int channel) const { return skew_used_.at(word)[channel]; }

 private:
  // sample of the interleaved stream relative to a word, reaching into its neighbours
  int64_t sample(long word, int lane) const {
    if (lane >= kLanes) return history_.at(word + 1).z[lane - kLanes];
    if (lane < 0) return history_.at(word - 1).z[lane + kLanes];
    return history_.at(word).z[lane];
  }

  // a word keeps its tag only if no edge from its entry to its exit was in reset
  bool survives(long word, int edges) const {
    for (long e = word; e < word + edges; ++e) {
      if (!history_.at(e).rst_n) return false;
    }
    return true;
  }

  // per-channel skew copy, loaded when a window-start word reaches the skew stage
  void advance_skew_model(long now) {
    skew_used_.resize(now + 1);
    const long word = now - kSkewStage;
    std::vector<int64_t> use(NUM_CH, 0);
    bool load = false;
    bool bypass = false;
    if (word >= 0 && survives(word, kSkewStage)) {
      load = (history_[word].tag & kTagWstart) != 0;
      bypass = (history_[word].tag & kTagBypass) != 0;
    }
    for (int c = 0; c < NUM_CH; ++c) {
      const int64_t copy = load ? history_[now].act[c] : skew_copy_[c];
      use[c] = bypass ? 0 : copy;
      if (!history_[now].rst_n) {
        skew_copy_[c] = 0;
      } else {
        skew_copy_[c] = copy;
      }
    }
    if (word >= 0) skew_used_[word] = use;
  }

  Expect expect(long word) {
    Expect e;
    if (word < 1 || !survives(word, kLatency)) return e;
    const Cycle& in = history_[word];
    e.tag = in.tag;
    if (!(in.tag & kTagValid)) return e;
    e.ovr = in.ovr;
    for (int l = 0; l < kLanes; ++l) {
      const int64_t d = ref_d(word, l);
      if (std::llabs(d) > stats_.max_abs_d) stats_.max_abs_d = std::llabs(d);
      e.y[l] = ref_y(in.z[l], skew_used_[word][l % NUM_CH], d, &e.clamp[l]);
      const bool zsat = (in.zsat >> l) & 1u;
      if (e.clamp[l] || zsat) e.sat_ch |= 1u << (l % NUM_CH);
    }
    return e;
  }

  void check_outputs(long now) {
    const long word = now - kLatency;
    if (word < 0) return;
    const Expect e = expect(word);
    const uint8_t tag = static_cast<uint8_t>(dut_.o_tag);
    const uint16_t ovr = static_cast<uint16_t>(dut_.o_ovr);
    const uint32_t sat_ch = static_cast<uint32_t>(dut_.o_sat_ch);
    if (tag != e.tag) fail(now, mismatch("o_tag", tag, e.tag));
    if (ovr != e.ovr) fail(now, mismatch("o_ovr", ovr, e.ovr));
    if (sat_ch != e.sat_ch) fail(now, mismatch("o_sat_ch", sat_ch, e.sat_ch));
    if (!(e.tag & kTagValid)) return;

    ++stats_.checked_words;
    if (e.tag & kTagBypass) ++stats_.bypass_words;
    if (e.tag & kTagWstart) ++stats_.wstart_words;
    const Cycle& in = history_[word];
    for (int l = 0; l < kLanes; ++l) {
      const int64_t y = sign_extend(get_bits(dut_.o_data, l * kOutBits, kOutBits), kOutBits);
      if (y != e.y[l]) fail(now, mismatch("o_data lane " + std::to_string(l), y, e.y[l]));
      const int64_t rounded = std::clamp<int64_t>(floor_shift(in.z[l] + 2, 2), -32768, 32767);
      if ((e.tag & kTagBypass) && y != rounded) {
        fail(now, "bypass output is not round(z / 4) in lane " + std::to_string(l));
      }
      if (e.clamp[l]) ++stats_.clamps;
      if ((in.zsat >> l) & 1u) ++stats_.zsat_flags;
    }
  }

  static std::string mismatch(const std::string& what, int64_t got, int64_t want) {
    return what + " = " + std::to_string(got) + ", expected " + std::to_string(want);
  }

  void record_output_valid(long now) {
    if (dut_.o_tag & kTagValid) output_valid_.push_back(now);
  }

  Vtic_diff dut_;
  std::mt19937_64 rng_;
  std::vector<Cycle> history_;
  std::vector<std::vector<int64_t>> skew_used_;
  int64_t skew_copy_[NUM_CH] = {};
  std::vector<long> output_valid_;
  std::string name_;
  long errors_ = 0;
  Stats stats_;
};

int64_t random_skew(Bench& bench) {
  return bench.uniform(-(1 << (kSkewBits - 1)), (1 << (kSkewBits - 1)) - 1);
}

int64_t random_z(Bench& bench) { return bench.uniform(kZMin, kZMax); }

void reset_cycles(Bench& bench, int count, const int64_t* act) {
  for (int i = 0; i < count; ++i) {
    Cycle in;
    in.rst_n = false;
    for (int l = 0; l < kLanes; ++l) in.z[l] = random_z(bench);
    in.tag = static_cast<uint8_t>(bench.uniform(0, 63));
    for (int c = 0; c < NUM_CH; ++c) in.act[c] = act[c];
    bench.step(in);
  }
}

// random skews of every channel, held through a reset of the given length
void random_start(Bench& bench, int64_t* act, int cycles) {
  for (int c = 0; c < NUM_CH; ++c) act[c] = random_skew(bench);
  reset_cycles(bench, cycles, act);
}

// random samples, with satZ and overrange flags on one lane in twenty
void random_lanes(Bench& bench, Cycle& in) {
  for (int l = 0; l < kLanes; ++l) {
    in.z[l] = random_z(bench);
    if (bench.chance(0.05)) in.zsat |= 1u << l;
    if (bench.chance(0.05)) in.ovr |= 1u << l;
  }
}

// idle words with valid low so that the last words of a case leave the pipeline
void drain(Bench& bench, const int64_t* act) {
  for (int i = 0; i < kLatency + 2; ++i) {
    Cycle in;
    in.rst_n = true;
    for (int c = 0; c < NUM_CH; ++c) in.act[c] = act[c];
    bench.step(in);
  }
}

bool case_random(Bench& bench) {
  bench.begin_case("random_traffic");
  int64_t act[NUM_CH];
  random_start(bench, act, 3);
  int until_window = 0;
  bool bypass = false;
  for (int i = 0; i < 4000; ++i) {
    Cycle in;
    in.rst_n = true;
    for (int c = 0; c < NUM_CH; ++c) {
      if (bench.chance(0.1)) act[c] = random_skew(bench);
      in.act[c] = act[c];
    }
    if (until_window == 0) {
      until_window = static_cast<int>(bench.uniform(1, 24));
      bypass = bench.chance(0.25);
      in.tag |= kTagWstart;
    }
    --until_window;
    if (bench.chance(0.85)) in.tag |= kTagValid;
    if (bypass) in.tag |= kTagBypass;
    if (bench.chance(0.5)) in.tag |= kTagApply;
    if (bench.chance(0.5)) in.tag |= kTagTracking;
    random_lanes(bench, in);
    bench.step(in);
  }
  drain(bench, act);
  const Stats& s = bench.stats();
  return bench.end_case({{"valid words", s.checked_words > 3000},
                         {"bypass words", s.bypass_words > 300},
                         {"window starts", s.wstart_words > 200},
                         {"clamps", s.clamps > 0}});
}

// alternating full-scale samples with random phase reversals drive |d| to its bound
bool case_full_scale(Bench& bench) {
  bench.begin_case("full_scale");
  int64_t act[NUM_CH];
  random_start(bench, act, 2);
  int sign = 1;
  int64_t d_bound_sum = 0;
  for (int k = 1; k <= kHalf; ++k) d_bound_sum += std::llabs(tic_diff_coef(DIFF_TAPS, k));
  const int64_t d_bound = (d_bound_sum * (kZMax - kZMin)) >> TIC_DIFF_H_FRAC;
  for (int i = 0; i < 2000; ++i) {
    Cycle in;
    in.rst_n = true;
    if (i % 16 == 0) in.tag |= kTagWstart;
    for (int c = 0; c < NUM_CH; ++c) {
      if (i % 16 == 0) {
        const int pick = static_cast<int>(bench.uniform(0, 3));
        act[c] = pick == 0 ? -(1 << (kSkewBits - 1)) : pick == 1 ? (1 << (kSkewBits - 1)) - 1
                                                                 : random_skew(bench);
      }
      in.act[c] = act[c];
    }
    in.tag |= kTagValid;
    for (int l = 0; l < kLanes; ++l) {
      if (bench.chance(0.15)) sign = -sign;
      sign = -sign;
      in.z[l] = sign > 0 ? kZMax : kZMin;
      if (bench.chance(0.1)) in.z[l] = random_z(bench);
    }
    bench.step(in);
  }
  drain(bench, act);
  const Stats& s = bench.stats();
  return bench.end_case({{"valid words", s.checked_words >= 1990},
                         {"|d| near its bound", s.max_abs_d * 10 >= d_bound * 9},
                         {"clamps", s.clamps > 100}});
}

// isolated valid words must leave exactly eight cycles after they entered
bool case_latency(Bench& bench) {
  bench.begin_case("latency");
  int64_t act[NUM_CH] = {};
  reset_cycles(bench, 2, act);
  bench.clear_output_valid();
  std::vector<long> entered;
  for (int i = 0; i < 400; ++i) {
    Cycle in;
    in.rst_n = true;
    if (i % 37 == 0) in.tag |= kTagWstart;
    if (bench.chance(0.08)) {
      in.tag |= kTagValid;
      entered.push_back(bench.now());
    }
    for (int l = 0; l < kLanes; ++l) in.z[l] = random_z(bench);
    bench.step(in);
  }
  drain(bench, act);
  const std::vector<long>& left = bench.output_valid_cycles();
  bool same = left.size() == entered.size();
  for (std::size_t i = 0; same && i < left.size(); ++i) {
    same = left[i] == entered[i] + kLatency;
  }
  if (!same) bench.fail(bench.now(), "valid words leave at other cycles than entry plus 8");
  return bench.end_case({{"valid words", entered.size() > 10}});
}

// bank swap timed as in the block: the active skew changes when the window-start word
// enters the ingest pipeline, four cycles before it reaches this unit
bool case_window_switch(Bench& bench) {
  bench.begin_case("window_switch");
  constexpr int kWindow = 20;
  int64_t act[NUM_CH];
  random_start(bench, act, 2);
  const long first = bench.now();
  std::vector<long> boundaries;
  const double step = 2.0 * 3.14159265358979 * 0.23;
  for (int i = 0; i < 1000; ++i) {
    Cycle in;
    in.rst_n = true;
    if ((i + 4) % kWindow == 0) {
      for (auto& a : act) a = random_skew(bench);
    }
    if (i % kWindow == 0) {
      in.tag |= kTagWstart;
      if (i > 0) boundaries.push_back(bench.now());
    }
    for (int c = 0; c < NUM_CH; ++c) in.act[c] = act[c];
    in.tag |= kTagValid;
    for (int l = 0; l < kLanes; ++l) {
      const double n = static_cast<double>((bench.now() - first) * kLanes + l);
      in.z[l] = static_cast<int64_t>(std::lround(120000.0 * std::sin(step * n)));
    }
    bench.step(in);
  }
  drain(bench, act);

  // the last word of a window and the first of the next must see different skews
  long distinct = 0;
  for (long b : boundaries) {
    for (int c = 0; c < NUM_CH; ++c) {
      if (bench.skew_used(b - 1, c) != bench.skew_used(b, c)) ++distinct;
    }
    for (int l = 0; l < kLanes; ++l) {
      bool clamp = false;
      const int64_t d = bench.ref_d(b - 1, l);
      const int64_t old_y = Bench::ref_y(0, bench.skew_used(b - 1, l % NUM_CH), d, &clamp);
      const int64_t new_y = Bench::ref_y(0, bench.skew_used(b, l % NUM_CH), d, &clamp);
      if (old_y != new_y) ++distinct;
    }
  }
  const Stats& s = bench.stats();
  return bench.end_case({{"valid words", s.checked_words >= 990},
                         {"window starts", s.wstart_words >= 45},
                         {"skew visibly changes at boundaries",
                          distinct > static_cast<long>(boundaries.size()) * NUM_CH}});
}

// bypass words use zero skew, so the output is exactly round(z / 4)
bool case_bypass(Bench& bench) {
  bench.begin_case("bypass");
  int64_t act[NUM_CH];
  random_start(bench, act, 2);
  for (int i = 0; i < 1000; ++i) {
    Cycle in;
    in.rst_n = true;
    for (int c = 0; c < NUM_CH; ++c) {
      act[c] = random_skew(bench);
      in.act[c] = act[c];
    }
    in.tag = kTagValid | kTagBypass;
    if (i % 5 == 0) in.tag |= kTagWstart;
    for (int l = 0; l < kLanes; ++l) in.z[l] = random_z(bench);
    bench.step(in);
  }
  drain(bench, act);
  const Stats& s = bench.stats();
  return bench.end_case({{"bypass words", s.bypass_words >= 990}});
}

// satZ flags on chosen lanes and final clamps map onto the right channel
bool case_sat_flags(Bench& bench) {
  bench.begin_case("sat_flags");
  int64_t act[NUM_CH];
  random_start(bench, act, 2);
  std::vector<long> channel_hits(NUM_CH, 0);
  for (int i = 0; i < 1200; ++i) {
    Cycle in;
    in.rst_n = true;
    if (i % 50 == 0) in.tag |= kTagWstart;
    for (int c = 0; c < NUM_CH; ++c) in.act[c] = act[c];
    if (bench.chance(0.9)) in.tag |= kTagValid;
    const int lane = static_cast<int>(bench.uniform(0, kLanes - 1));
    const bool clamp_word = bench.chance(0.3);
    for (int l = 0; l < kLanes; ++l) in.z[l] = bench.uniform(-20000, 20000);
    if (clamp_word) {
      in.z[lane] = bench.chance(0.5) ? kZMax : kZMin;
    } else if (bench.chance(0.7)) {
      in.zsat = static_cast<uint16_t>(1u << lane);
    }
    if (in.tag & kTagValid) ++channel_hits[lane % NUM_CH];
    bench.step(in);
  }
  drain(bench, act);
  bool every_channel = true;
  for (long hits : channel_hits) every_channel = every_channel && hits > 5;
  const Stats& s = bench.stats();
  return bench.end_case({{"zsat flags", s.zsat_flags > 300},
                         {"clamps", s.clamps > 50},
                         {"every channel flagged", every_channel}});
}

// reset pulses of one to five cycles in the middle of traffic
bool case_reset_mid(Bench& bench) {
  bench.begin_case("reset_mid_traffic");
  int64_t act[NUM_CH];
  random_start(bench, act, 2);
  int pulses = 0;
  int until_window = 0;
  for (int i = 0; i < 1500; ++i) {
    Cycle in;
    in.rst_n = true;
    if (i > 50 && bench.chance(0.01)) {
      const int length = static_cast<int>(bench.uniform(1, 5));
      for (int c = 0; c < NUM_CH; ++c) act[c] = random_skew(bench);
      reset_cycles(bench, length, act);
      ++pulses;
      // some resets are followed by words that use the cleared skew copy
      until_window = bench.chance(0.5) ? 0 : static_cast<int>(bench.uniform(2, 6));
    }
    for (int c = 0; c < NUM_CH; ++c) in.act[c] = act[c];
    if (until_window == 0) {
      until_window = static_cast<int>(bench.uniform(4, 30));
      in.tag |= kTagWstart;
    }
    --until_window;
    if (bench.chance(0.9)) in.tag |= kTagValid;
    if (bench.chance(0.1)) in.tag |= kTagBypass;
    random_lanes(bench, in);
    bench.step(in);
  }
  drain(bench, act);
  const Stats& s = bench.stats();
  return bench.end_case({{"reset pulses", pulses >= 5}, {"valid words", s.checked_words > 1000}});
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench(seed_plusarg());
  const std::vector<std::function<bool(Bench&)>> cases = {
      case_random, case_full_scale, case_latency,  case_window_switch,
      case_bypass, case_sat_flags,  case_reset_mid};
  return run_cases(bench, cases);
}
