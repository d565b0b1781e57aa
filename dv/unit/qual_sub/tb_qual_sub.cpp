#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "Vtic_qual_sub.h"
#include "Vtic_qual_sub___024root.h"
#include "port_bits.h"
#include "unit_bench.h"
#include "verilated.h"

#ifndef NUM_CH
#error "NUM_CH must be defined"
#endif

namespace {

constexpr int kLanes = 16;
constexpr int kLaneW = 4;
constexpr int kOutW = 16;
constexpr int kSW = 13;
constexpr int kChW = NUM_CH == 4 ? 2 : NUM_CH == 8 ? 3 : 4;
constexpr int kSubLog2 = 3;
constexpr int kSubWords = 1 << kSubLog2;
constexpr int kBlkWords = 1 << (8 + kChW - kLaneW);
constexpr int kSumW = kSW + kLaneW - kChW + kSubLog2;
constexpr int kLW = kSW + kLaneW + kSubLog2;
constexpr int kBrToneDc = 3;
constexpr int kBrToneAlt = 4;
// the alternating test runs at NUM_CH 4 only
constexpr bool kAltTest = NUM_CH == 4;
constexpr uint32_t kToneThReset = 19661;
constexpr uint32_t kPowMinReset = 64;
constexpr uint32_t kPowMinMax = (1u << 24) - 1;

// sub-blocks after a met condition in which a test may be held
constexpr int kHoldSubs = 32;

// distances from its multiple up to which a steady tone is gated whole, and from which it is
// gated nowhere
constexpr double kGatedWhole = 0.00465;
constexpr double kGatedNowhere = 0.00475;

// verdict after the last word of a sub-block, gate after the word
constexpr int kVerdictLag = 7;
constexpr int kGateLag = 22;

// the sums are whole three cycles after the last word, behind the operand and word stages
constexpr int kAccLag = 3;

int64_t round_to_s(int y) {
  const int64_t biased = static_cast<int64_t>(y) + 4;
  const int64_t s = biased >= 0 ? biased / 8 : -((-biased + 7) / 8);
  return std::min<int64_t>(s, 4095);
}

struct Word {
  int y[kLanes] = {};
  bool valid = false;
};

struct SubResult {
  int64_t s[NUM_CH] = {};
  int64_t a[NUM_CH] = {};
  int64_t l = 0;
  int64_t step_s[NUM_CH] = {};
  int64_t step_a[NUM_CH] = {};
  int64_t pair_l = 0;
  bool has_before = false;
  bool trip = false;
  bool quiet = false;
  bool held = false;
  bool step = false;
  bool step_met = false;
  int reasons = 0;
};

// verdict of the sub-block before and sub-blocks left for a hold, per test
struct Hold {
  bool prev_dc = false;
  bool prev_alt = false;
  int left_dc = 0;
  int left_alt = 0;
};

// sums of the sub-block before, for the step tests
struct Before {
  int64_t s[NUM_CH] = {};
  int64_t a[NUM_CH] = {};
  int64_t l = 0;
  bool seen = false;
  bool whole = false;
  bool loud = false;
};

struct Coverage {
  long dc = 0;
  long alt = 0;
  long both = 0;
  long below_floor = 0;
  long masked_tone = 0;
  long tested_pass = 0;
  long empty = 0;
  long floor_equal = 0;
  long dc_equal = 0;
  long alt_equal = 0;
  long threshold_matters = 0;
  long gate_high = 0;
  long gate_low = 0;
  long quiet_high = 0;
  long quiet_low = 0;
  long invalid_words = 0;
  long verdicts = 0;
  long sum_checks = 0;
  long alt_nonzero = 0;
  long resets = 0;
  long held_dc = 0;
  long held_alt = 0;
  long held_equal = 0;
  long hold_age_end = 0;
  long hold_ratio_end = 0;
  long quiet_end = 0;
  long step_dc = 0;
  long step_alt = 0;
  long step_held = 0;
  long step_dc_equal = 0;
  long step_alt_equal = 0;
  long step_held_equal = 0;
  long step_off_invalid = 0;
  long step_off_invalid_before = 0;
  long step_off_quiet_before = 0;
  long step_sum_checks = 0;
};

// sub-block test in exact integers, with the hold of the sub-blocks before it and the step
// tests against the sums of the sub-block before
SubResult judge(const int64_t s[NUM_CH], const int64_t a[NUM_CH], int64_t l, int slots,
                uint64_t tone_th, uint64_t pow_min, Hold* hold, Before* before, Coverage* cov) {
  using u128 = unsigned __int128;
  SubResult r;
  u128 ms = 0;
  u128 as = 0;
  u128 ds = 0;
  u128 da = 0;
  for (int c = 0; c < NUM_CH; ++c) {
    r.s[c] = s[c];
    r.a[c] = a[c];
    r.step_s[c] = s[c] - before->s[c];
    r.step_a[c] = a[c] - before->a[c];
    ms += static_cast<u128>(s[c] * s[c]);
    as += static_cast<u128>(a[c] * a[c]);
    ds += static_cast<u128>(r.step_s[c] * r.step_s[c]);
    da += static_cast<u128>(r.step_a[c] * r.step_a[c]);
  }
  r.l = l;
  r.pair_l = l + before->l;
  r.has_before = before->seen;
  const u128 lsq = static_cast<u128>(l) * static_cast<u128>(l);
  const u128 floor = static_cast<u128>(pow_min) << 14;
  const u128 bound = static_cast<u128>(tone_th) * lsq;
  const u128 dc_lhs = (static_cast<u128>(NUM_CH) * ms) << 15;
  const u128 alt_lhs = (static_cast<u128>(NUM_CH) * as) << 15;
  const u128 dc_held_lhs = (static_cast<u128>(NUM_CH) * (ms + ms / 8 + ms / 16)) << 15;
  const u128 alt_held_lhs = (static_cast<u128>(NUM_CH) * (as + as / 8 + as / 16)) << 15;
  const bool loud = lsq >= floor;

  // step tests, on the change from the sub-block before at 2^16 against (L + L')^2
  const u128 pair_sq = static_cast<u128>(r.pair_l) * static_cast<u128>(r.pair_l);
  const u128 step_bound = static_cast<u128>(tone_th) * pair_sq;
  const u128 ds_lhs = (static_cast<u128>(NUM_CH) * ds) << 16;
  const u128 da_lhs = (static_cast<u128>(NUM_CH) * da) << 16;
  const u128 ds_held_lhs = (static_cast<u128>(NUM_CH) * (ds + ds / 4 + ds / 16)) << 16;
  const u128 da_held_lhs = (static_cast<u128>(NUM_CH) * (da + da / 4 + da / 16)) << 16;
  const bool whole = slots == kSubWords;
  const bool step = whole && loud && before->seen && before->whole && before->loud;
  const bool dc_step = step && ds_lhs > step_bound;
  const bool alt_step = kAltTest && step && da_lhs > step_bound;

  // a met step test is a met condition of its class
  const bool dc_met = loud && (dc_lhs > bound || dc_step);
  const bool alt_met = kAltTest && loud && (alt_lhs > bound || alt_step);
  const bool dc_above_held = dc_held_lhs > bound || (step && ds_held_lhs > step_bound);
  const bool alt_above_held = alt_held_lhs > bound || (step && da_held_lhs > step_bound);
  const bool dc_may = loud && hold->prev_dc && hold->left_dc > 0;
  const bool alt_may = kAltTest && loud && hold->prev_alt && hold->left_alt > 0;
  const bool dc_held = !dc_met && dc_may && dc_above_held;
  const bool alt_held = !alt_met && alt_may && alt_above_held;
  const bool dc = dc_met || dc_held;
  const bool alt = alt_met || alt_held;
  r.trip = dc || alt;
  r.held = dc_held || alt_held;
  r.quiet = !loud;
  r.step = step;
  r.step_met = dc_step || alt_step;
  r.reasons = (dc ? 1 << kBrToneDc : 0) | (alt ? 1 << kBrToneAlt : 0);
  if (cov) {
    if (dc_held) ++cov->held_dc;
    if (alt_held) ++cov->held_alt;
    if ((dc_may && !dc_met && dc_held_lhs == bound) || (alt_may && !alt_met && alt_held_lhs == bound))
      ++cov->held_equal;
    const bool dc_old = loud && hold->prev_dc && hold->left_dc == 0;
    const bool alt_old = kAltTest && loud && hold->prev_alt && hold->left_alt == 0;
    if ((dc_old && !dc_met && dc_above_held) || (alt_old && !alt_met && alt_above_held))
      ++cov->hold_age_end;
    if ((dc_may && !dc) || (alt_may && !alt)) ++cov->hold_ratio_end;
    if (!loud && (hold->prev_dc || hold->prev_alt)) ++cov->quiet_end;

    if (dc_step && dc_lhs <= bound) ++cov->step_dc;
    if (alt_step && alt_lhs <= bound) ++cov->step_alt;
    if ((dc_held && dc_held_lhs <= bound) || (alt_held && alt_held_lhs <= bound)) ++cov->step_held;
    if (step && ds_lhs == step_bound && r.pair_l > 0) ++cov->step_dc_equal;
    if (kAltTest && step && da_lhs == step_bound && r.pair_l > 0) ++cov->step_alt_equal;
    if ((dc_may && !dc_met && dc_held_lhs <= bound && step && ds_held_lhs == step_bound) ||
        (alt_may && !alt_met && alt_held_lhs <= bound && step && da_held_lhs == step_bound))
      ++cov->step_held_equal;

    // a step test that would be met where it does not apply
    const bool above = ds_lhs > step_bound || (kAltTest && da_lhs > step_bound);
    if (loud && above && before->seen) {
      if (!whole && before->whole && before->loud) ++cov->step_off_invalid;
      if (whole && !before->whole && before->loud) ++cov->step_off_invalid_before;
      if (whole && before->whole && !before->loud) ++cov->step_off_quiet_before;
    }
  }
  hold->prev_dc = dc;
  hold->prev_alt = alt;
  hold->left_dc = dc_met ? kHoldSubs : std::max(hold->left_dc - 1, 0);
  hold->left_alt = alt_met ? kHoldSubs : std::max(hold->left_alt - 1, 0);
  for (int c = 0; c < NUM_CH; ++c) {
    before->s[c] = s[c];
    before->a[c] = a[c];
  }
  before->l = l;
  before->seen = true;
  before->whole = whole;
  before->loud = loud;
  if (cov) {
    if (r.reasons & (1 << kBrToneDc)) ++cov->dc;
    if (r.reasons & (1 << kBrToneAlt)) ++cov->alt;
    if (dc && alt) ++cov->both;
    if (!loud) ++cov->below_floor;
    if (!loud && (dc_lhs > bound || (kAltTest && alt_lhs > bound))) ++cov->masked_tone;
    if (loud && !r.trip) ++cov->tested_pass;
    if (l == 0) ++cov->empty;
    if (lsq == floor && l > 0) ++cov->floor_equal;
    if (loud && dc_lhs == bound && l > 0) ++cov->dc_equal;
    if (loud && alt_lhs == bound && l > 0) ++cov->alt_equal;
  }
  return r;
}

// traffic of one stretch
struct Source {
  double sigma = 0.0;
  double amplitude = 0.0;
  double freq = 0.0;
  double phase = 0.0;
  double offset[NUM_CH] = {};
  double invalid = 0.0;
  int pulse_on = 0;
  int pulse_off = 0;
  bool extreme = false;
  bool square = false;
  int constant = 0;
  bool use_constant = false;
};

class Bench : public UnitBench<Vtic_qual_sub> {
 public:
  explicit Bench(uint32_t seed) : UnitBench(seed) {}

  void begin(const std::string& name) {
    open_case(name);
    cov_ = Coverage();
    src_ = Source();
    tone_th_ = kToneThReset;
    pow_min_ = kPowMinReset;
    reset(3);
  }

  // reset under traffic, the model restarts with it
  void reset(int cycles) {
    dut_->i_rst_n = 0;
    for (int i = 0; i < cycles; ++i) {
      Word junk = random_word();
      drive(junk, false);
      clock();
    }
    dut_->i_rst_n = 1;
    started_ = false;
    start_pending_ = false;
    slot_ = 0;
    blk_tone_th_ = kToneThReset;
    blk_pow_min_ = kPowMinReset;
    local_ = 0;
    subs_.clear();
    word_sub_.clear();
    sum_events_.clear();
    verdict_events_.clear();
    reasons_ = 0;
    blk_or_ = 0;
    hold_ = Hold();
    before_ = Before();
    slots_ = 0;
    ++cov_.resets;
  }

  // the first window start, the grid is aligned to it from then on
  void start_grid() { start_pending_ = true; }

  bool end(const std::vector<std::pair<const char*, bool>>& goals) {
    for (int i = 0; i < kGateLag + kSubWords + 2; ++i) step();
    for (const auto& goal : goals) {
      if (!goal.second) error("coverage goal not met: %s", goal.first);
    }
    if (cov_.verdicts == 0 || cov_.sum_checks == 0) error("no sub-block was checked");
    if (cov_.step_sum_checks == 0) error("no step sum was checked");
    const bool ok = errors_ == 0;
    std::printf("%s %s  subs %ld dc %ld alt %ld held %ld/%ld step %ld/%ld/%ld floor %ld pass %ld "
                "gate %ld/%ld quiet %ld/%ld\n",
                ok ? "PASS" : "FAIL", case_name().c_str(), cov_.verdicts, cov_.dc, cov_.alt,
                cov_.held_dc, cov_.held_alt, cov_.step_dc, cov_.step_alt, cov_.step_held,
                cov_.below_floor, cov_.tested_pass, cov_.gate_high, cov_.gate_low,
                cov_.quiet_high, cov_.quiet_low);
    return ok;
  }

  Source& source() { return src_; }
  Coverage& cov() { return cov_; }
  int slot() const { return slot_; }
  const std::vector<SubResult>& subs() const { return subs_; }

  void set_tone_th(uint32_t value) { tone_th_ = value & 0xFFFF; }
  void set_pow_min(uint32_t value) { pow_min_ = value & kPowMinMax; }

  uint32_t random_tone_th() {
    std::uniform_real_distribution<double> e(6.0, 16.0);
    return static_cast<uint32_t>(std::min(65535.0, std::pow(2.0, e(rng_))));
  }

  uint32_t random_pow_min() {
    std::uniform_real_distribution<double> e(0.0, 24.0);
    if (rng_() % 16 == 0) return 0;
    return static_cast<uint32_t>(std::min<double>(kPowMinMax, std::pow(2.0, e(rng_))));
  }

  // true when the next word slot is the first of a block
  bool next_is_block_first() const {
    return start_pending_ || (started_ && (slot_ + 1) % kBlkWords == 0);
  }

  bool next_is_sub_first() const {
    return start_pending_ || (started_ && (slot_ + 1) % kSubWords == 0);
  }

  void step() {
    Word word = make_word();
    drive(word, true);
    check_outputs();
    model(word);
    clock();
    ++local_;
  }

  void run(long words) {
    for (long i = 0; i < words; ++i) step();
  }

 private:
  struct SumEvent {
    long when;
    SubResult sums;
  };

  struct VerdictEvent {
    long when;
    bool blk_last;
    int reasons;
  };

  Word random_word() {
    Word w;
    for (int l = 0; l < kLanes; ++l) w.y[l] = static_cast<int16_t>(rng_());
    w.valid = rng_() & 1;
    return w;
  }

  Word make_word() {
    std::uniform_real_distribution<double> u(0.0, 1.0);
    std::normal_distribution<double> n(0.0, 1.0);
    Word w;
    w.valid = u(rng_) >= src_.invalid;
    if (!w.valid) {
      // junk on invalid slots, which must add nothing
      for (int l = 0; l < kLanes; ++l) w.y[l] = static_cast<int16_t>(rng_());
      ++sample_word_;
      return w;
    }
    bool tone_on = true;
    if (src_.pulse_on > 0) {
      tone_on = sample_word_ % (src_.pulse_on + src_.pulse_off) < src_.pulse_on;
    }
    for (int l = 0; l < kLanes; ++l) {
      const long index = sample_word_ * kLanes + l;
      double v = src_.offset[l % NUM_CH] + src_.sigma * n(rng_);
      if (tone_on) {
        double t = std::sin(2.0 * M_PI * src_.freq * static_cast<double>(index) + src_.phase);
        if (src_.square) t = t >= 0.0 ? 1.0 : -1.0;
        v += src_.amplitude * t;
      }
      long y = std::lround(v);
      if (src_.use_constant) y = src_.constant;
      if (src_.extreme) y = (rng_() & 1) ? -32768 : 32767;
      w.y[l] = static_cast<int>(std::clamp<long>(y, -32768, 32767));
    }
    ++sample_word_;
    return w;
  }

  void drive(const Word& word, bool run) {
    bool sub_first = false;
    bool sub_last = false;
    bool blk_last = false;
    uint32_t tone_th = blk_tone_th_;
    uint32_t pow_min = blk_pow_min_;
    if (run) {
      const bool wstart = start_pending_;
      const bool started = started_ || wstart;
      const int slot = wstart ? 0 : (slot_ + 1) % kBlkWords;
      const bool blk_first = started && slot == 0;
      sub_first = started && slot % kSubWords == 0;
      sub_last = started && slot % kSubWords == kSubWords - 1;
      blk_last = started && slot == kBlkWords - 1;
      if (blk_first) {
        tone_th = tone_th_;
        pow_min = pow_min_;
      }
    }
    for (int l = 0; l < kLanes; ++l) {
      put_bits(dut_->i_data, l * kOutW, kOutW, static_cast<uint64_t>(word.y[l]) & 0xFFFF);
    }
    dut_->i_valid = word.valid;
    dut_->i_sub_first = sub_first;
    dut_->i_sub_last = sub_last;
    dut_->i_blk_last = blk_last;
    dut_->i_tone_th = tone_th;
    dut_->i_pow_min = pow_min;
    dut_->i_clk = 0;
    dut_->eval();
  }

  void clock() {
    dut_->i_clk = 1;
    dut_->eval();
    ++cycle_;
  }

  bool trip_of(long index) const {
    if (index < 0) return false;
    return subs_.at(static_cast<size_t>(index)).trip;
  }

  void check_outputs() {
    bool verdict = false;
    while (!verdict_events_.empty() && verdict_events_.front().when == local_) {
      const VerdictEvent& e = verdict_events_.front();
      verdict = true;
      if (e.blk_last) reasons_ = e.reasons;
      verdict_events_.pop_front();
    }
    if (dut_->o_verdict_valid != verdict) {
      error("o_verdict_valid %d, expected %d", dut_->o_verdict_valid, verdict);
    }
    if (dut_->o_blk_reasons != reasons_) {
      error("o_blk_reasons 0x%02x, expected 0x%02x", dut_->o_blk_reasons, reasons_);
    }

    const long word = local_ - kGateLag;
    if (word >= 0 && word_sub_.at(static_cast<size_t>(word)) >= 0) {
      const long k = word_sub_[static_cast<size_t>(word)];
      if (static_cast<size_t>(k + 1) >= subs_.size()) {
        error("gate of sub-block %ld checked before its neighbour was judged", k);
      } else {
        const bool gate = trip_of(k - 1) || trip_of(k) || trip_of(k + 1);
        if (dut_->o_gate != gate) {
          error("o_gate %d, expected %d for sub-block %ld", dut_->o_gate, gate, k);
        }
        ++(gate ? cov_.gate_high : cov_.gate_low);
        const bool quiet = subs_[static_cast<size_t>(k)].quiet;
        if (dut_->o_quiet != quiet) {
          error("o_quiet %d, expected %d for sub-block %ld", dut_->o_quiet, quiet, k);
        }
        ++(quiet ? cov_.quiet_high : cov_.quiet_low);
      }
    }

    while (!sum_events_.empty() && sum_events_.front().when == local_) {
      check_sums(sum_events_.front().sums);
      sum_events_.pop_front();
    }
  }

  void check_sums(const SubResult& expected) {
    const auto* root = dut_->rootp;
    ++cov_.sum_checks;
    for (int c = 0; c < NUM_CH; ++c) {
      const int64_t s =
          sign_extend(static_cast<uint64_t>(root->tic_qual_sub__DOT__acc_s_r[c]), kSumW);
      const int64_t a =
          sign_extend(static_cast<uint64_t>(root->tic_qual_sub__DOT__acc_a_r[c]), kSumW);
      if (s != expected.s[c]) {
        error("S_%d %ld, model %ld", c, static_cast<long>(s), static_cast<long>(expected.s[c]));
      }
      if (a != expected.a[c]) {
        error("A_%d %ld, model %ld", c, static_cast<long>(a), static_cast<long>(expected.a[c]));
      }
      if (expected.a[c] != 0) ++cov_.alt_nonzero;
    }
    const int64_t l =
        static_cast<int64_t>(root->tic_qual_sub__DOT__acc_l_r) & ((int64_t{1} << kLW) - 1);
    if (l != expected.l) {
      error("L %ld, model %ld", static_cast<long>(l), static_cast<long>(expected.l));
    }

    // the change from the sub-block before, once there is one since reset
    if (!expected.has_before) return;
    ++cov_.step_sum_checks;
    for (int c = 0; c < NUM_CH; ++c) {
      const int64_t ds = sign_extend(
          static_cast<uint64_t>(root->tic_qual_sub__DOT__acc_step_s_r[c]), kSumW + 1);
      const int64_t da = sign_extend(
          static_cast<uint64_t>(root->tic_qual_sub__DOT__acc_step_a_r[c]), kSumW + 1);
      if (ds != expected.step_s[c]) {
        error("S_%d - S'_%d %ld, model %ld", c, c, static_cast<long>(ds),
              static_cast<long>(expected.step_s[c]));
      }
      if (da != expected.step_a[c]) {
        error("A_%d - A'_%d %ld, model %ld", c, c, static_cast<long>(da),
              static_cast<long>(expected.step_a[c]));
      }
    }
    const int64_t pair = static_cast<int64_t>(root->tic_qual_sub__DOT__acc_pair_r) &
                         ((int64_t{1} << (kLW + 1)) - 1);
    if (pair != expected.pair_l) {
      error("L + L' %ld, model %ld", static_cast<long>(pair), static_cast<long>(expected.pair_l));
    }
  }

  void model(const Word& word) {
    const bool wstart = start_pending_;
    start_pending_ = false;
    started_ = started_ || wstart;
    slot_ = wstart ? 0 : (slot_ + 1) % kBlkWords;
    if (!started_) {
      word_sub_.push_back(-1);
      return;
    }

    if (slot_ == 0) {
      blk_tone_th_ = tone_th_;
      blk_pow_min_ = pow_min_;
      blk_or_ = 0;
    }
    const int pos = slot_ % kSubWords;
    if (pos == 0) {
      for (int c = 0; c < NUM_CH; ++c) acc_s_[c] = acc_a_[c] = 0;
      acc_l_ = 0;
      slots_ = 0;
    }
    word_sub_.push_back(static_cast<long>(subs_.size()));

    if (word.valid) {
      ++slots_;
      for (int l = 0; l < kLanes; ++l) {
        const int c = l % NUM_CH;
        const int64_t s = round_to_s(word.y[l]);
        const int j = pos * (kLanes / NUM_CH) + l / NUM_CH;
        acc_s_[c] += s;
        acc_a_[c] += (j % 2 == 0) ? s : -s;
        acc_l_ += s < 0 ? -s : s;
      }
    } else {
      ++cov_.invalid_words;
    }

    if (pos == kSubWords - 1) {
      Hold other_hold = hold_;
      Before other_before = before_;
      const SubResult r = judge(acc_s_, acc_a_, acc_l_, slots_, blk_tone_th_, blk_pow_min_, &hold_,
                                &before_, &cov_);
      const SubResult other = judge(acc_s_, acc_a_, acc_l_, slots_, tone_th_, pow_min_,
                                    &other_hold, &other_before, nullptr);
      if (other.trip != r.trip) ++cov_.threshold_matters;
      ++cov_.verdicts;
      subs_.push_back(r);
      blk_or_ |= r.reasons;
      sum_events_.push_back({local_ + kAccLag, r});
      verdict_events_.push_back({local_ + kVerdictLag, slot_ == kBlkWords - 1, blk_or_});
    }
  }

  Source src_;
  Coverage cov_;
  long local_ = 0;
  long sample_word_ = 0;

  // threshold registers as firmware writes them, and the values sampled for the block
  uint32_t tone_th_ = kToneThReset;
  uint32_t pow_min_ = kPowMinReset;
  uint32_t blk_tone_th_ = kToneThReset;
  uint32_t blk_pow_min_ = kPowMinReset;

  bool started_ = false;
  bool start_pending_ = false;
  int slot_ = 0;
  int64_t acc_s_[NUM_CH] = {};
  int64_t acc_a_[NUM_CH] = {};
  int64_t acc_l_ = 0;
  int slots_ = 0;
  int blk_or_ = 0;
  int reasons_ = 0;
  Hold hold_;
  Before before_;
  std::vector<SubResult> subs_;
  std::vector<long> word_sub_;
  std::deque<SumEvent> sum_events_;
  std::deque<VerdictEvent> verdict_events_;
};

using Case = std::function<bool(Bench&)>;

double tone_freq(Bench& tb, bool alternating) {
  if (alternating) {
    const int m = static_cast<int>(tb.rng()() % NUM_CH);
    return (2.0 * m + 1.0) / (2.0 * NUM_CH);
  }
  return static_cast<double>(tb.rng()() % NUM_CH) / NUM_CH;
}

// a random delay before the first window start, so the grid falls anywhere
void start_after_random_delay(Bench& tb) {
  tb.run(static_cast<long>(tb.rng()() % (3 * kBlkWords)));
  tb.start_grid();
}

// a new threshold pair now and then, mostly on the first slot of a block
void maybe_new_thresholds(Bench& tb, int percent_per_block) {
  const bool on_edge =
      tb.next_is_block_first() && static_cast<int>(tb.rng()() % 100) < percent_per_block;
  const bool inside = tb.rng()() % kBlkWords == 0;
  if (!on_edge && !inside) return;
  tb.set_tone_th(tb.random_tone_th());
  tb.set_pow_min(tb.random_pow_min());
}

// gaussian noise of random level, random thresholds, a few invalid slots
bool noise(Bench& tb) {
  tb.begin("noise");
  std::uniform_real_distribution<double> level(2.0, 12000.0);
  tb.source().invalid = 0.05;
  start_after_random_delay(tb);
  for (int blk = 0; blk < 120; ++blk) {
    tb.source().sigma = level(tb.rng());
    for (int w = 0; w < kBlkWords; ++w) {
      maybe_new_thresholds(tb, 60);
      tb.step();
    }
  }
  const Coverage& c = tb.cov();
  return tb.end({{"dc trip", c.dc > 0},
                 {"alternating trip at NUM_CH 4 only", (c.alt > 0) == kAltTest},
                 {"below floor", c.below_floor > 0},
                 {"tested and passed", c.tested_pass > 0},
                 {"gate high", c.gate_high > 0},
                 {"gate low", c.gate_low > 0},
                 {"threshold of the block decides", c.threshold_matters > 0}});
}

// steady tones on the channel images, both classes, default thresholds
bool tones(Bench& tb, bool alternating) {
  tb.begin(alternating ? "tone_alternating" : "tone_dc");
  std::uniform_real_distribution<double> amp(300.0, 30000.0);
  std::uniform_real_distribution<double> phase(0.0, 2.0 * M_PI);
  start_after_random_delay(tb);
  for (int blk = 0; blk < 60; ++blk) {
    Source& s = tb.source();
    s.freq = tone_freq(tb, alternating);
    s.amplitude = amp(tb.rng());
    s.phase = phase(tb.rng());
    s.sigma = s.amplitude * 0.05 * (tb.rng()() % 8);
    s.square = tb.rng()() % 4 == 0;
    tb.run(kBlkWords);
  }
  const Coverage& c = tb.cov();
  if (alternating && kAltTest) {
    return tb.end({{"alternating trip", c.alt > 0},
                   {"gate high", c.gate_high > 0},
                   {"nonzero alternating sums", c.alt_nonzero > 0}});
  }
  if (alternating) {
    return tb.end({{"no alternating trip", c.alt == 0},
                   {"nonzero alternating sums", c.alt_nonzero > 0}});
  }
  return tb.end({{"dc trip", c.dc > 0}, {"gate high", c.gate_high > 0}});
}

// tone bursts of a few words in noise, the block ratio stays low
bool pulsed(Bench& tb) {
  tb.begin("pulsed_tone");
  std::uniform_real_distribution<double> amp(2000.0, 25000.0);
  start_after_random_delay(tb);
  for (int blk = 0; blk < 80; ++blk) {
    Source& s = tb.source();
    s.freq = tone_freq(tb, tb.rng()() & 1);
    s.amplitude = amp(tb.rng());
    s.sigma = 300.0 + tb.rng()() % 3000;
    s.pulse_on = 1 + static_cast<int>(tb.rng()() % 24);
    s.pulse_off = 8 + static_cast<int>(tb.rng()() % 120);
    s.invalid = (tb.rng()() % 4 == 0) ? 0.1 : 0.0;
    tb.run(kBlkWords);
  }
  const Coverage& c = tb.cov();
  return tb.end({{"dc trip", c.dc > 0},
                 {"alternating trip at NUM_CH 4 only", (c.alt > 0) == kAltTest},
                 {"tested and passed", c.tested_pass > 0},
                 {"gate high", c.gate_high > 0},
                 {"gate low", c.gate_low > 0}});
}

// quiet words with a few lsb of offset read as dc, the floor keeps them out
bool quiet(Bench& tb) {
  tb.begin("quiet_offsets");
  std::uniform_real_distribution<double> off(-48.0, 48.0);
  start_after_random_delay(tb);
  for (int blk = 0; blk < 60; ++blk) {
    Source& s = tb.source();
    for (int c = 0; c < NUM_CH; ++c) s.offset[c] = off(tb.rng());
    s.sigma = (tb.rng()() % 3) * 4.0;
    s.invalid = (tb.rng()() % 3 == 0) ? 0.2 : 0.0;
    for (int w = 0; w < kBlkWords; ++w) {
      if (tb.next_is_block_first()) {
        tb.set_tone_th(tb.random_tone_th());
        tb.set_pow_min(tb.rng()() % 3 == 0 ? tb.random_pow_min() : kPowMinReset);
      }
      tb.step();
    }
  }
  const Coverage& c = tb.cov();
  return tb.end({{"below floor", c.below_floor > 0},
                 {"tone held back by the floor", c.masked_tone > 0},
                 {"dc trip above the floor", c.dc > 0},
                 {"quiet high", c.quiet_high > 0},
                 {"quiet low", c.quiet_low > 0}});
}

// invalid slots, single and in bursts, with junk data, over tones and noise
bool invalid(Bench& tb) {
  tb.begin("invalid_words");
  std::uniform_real_distribution<double> frac(0.0, 1.0);
  start_after_random_delay(tb);
  for (int blk = 0; blk < 80; ++blk) {
    Source& s = tb.source();
    s.freq = tone_freq(tb, tb.rng()() & 1);
    s.amplitude = (tb.rng()() & 1) ? 8000.0 : 0.0;
    s.sigma = 1500.0;
    for (int w = 0; w < kBlkWords; w += kSubWords) {
      s.invalid = (tb.rng()() % 6 == 0) ? 1.0 : frac(tb.rng()) * 0.6;
      if (tb.next_is_block_first()) tb.set_pow_min(tb.rng()() % 4 == 0 ? 0 : kPowMinReset);
      tb.run(kSubWords);
    }
  }
  const Coverage& c = tb.cov();
  return tb.end({{"invalid words", c.invalid_words > 0},
                 {"sub-block with no valid word", c.empty > 0},
                 {"dc trip", c.dc > 0},
                 {"alternating trip at NUM_CH 4 only", (c.alt > 0) == kAltTest},
                 {"gate high", c.gate_high > 0}});
}

// constant and alternating levels with thresholds at the exact bounds, and full scale
bool bounds(Bench& tb) {
  tb.begin("exact_bounds");
  start_after_random_delay(tb);
  Source& s = tb.source();
  std::uniform_int_distribution<int> level(1, 4095);
  for (int blk = 0; blk < 96; ++blk) {
    const int v = level(tb.rng());
    const int kind = static_cast<int>(tb.rng()() % 4);
    s = Source();
    s.use_constant = kind == 0;
    s.constant = (tb.rng()() & 1) ? v * 8 : -v * 8;
    s.square = true;
    s.amplitude = v * 8;
    s.freq = tone_freq(tb, true);
    s.phase = 0.25;
    s.extreme = kind == 3;
    while (!tb.next_is_block_first()) tb.step();

    // a dc or alternating level gives exactly 2^15 times L^2, the floor exactly v^2 2^14
    const uint32_t th = 32768 + static_cast<int>(tb.rng()() % 3) - 1;
    const uint32_t pow = static_cast<uint32_t>(v) * static_cast<uint32_t>(v) +
                         static_cast<int>(tb.rng()() % 3) - 1;
    tb.set_tone_th(kind == 3 ? tb.random_tone_th() : th);
    tb.set_pow_min(kind == 3 ? 4095u * 4095u : pow);
    tb.run(kBlkWords);
  }
  const Coverage& c = tb.cov();
  return tb.end({{"dc ratio equal to the bound", c.dc_equal > 0},
                 {"alternating ratio equal to the bound", c.alt_equal > 0},
                 {"floor equal to the bound", c.floor_equal > 0},
                 {"dc trip", c.dc > 0},
                 {"alternating trip at NUM_CH 4 only", (c.alt > 0) == kAltTest},
                 {"below floor", c.below_floor > 0},
                 {"tested and passed", c.tested_pass > 0}});
}

// a steady tone whose sub-blocks begin at first: inside the band every sub-block from its first
// trip on trips, and the first trip comes within 20 sub-blocks, outside it none trips from from
void check_steady(Bench& tb, size_t first, size_t from, double freq, double d, bool inside) {
  const std::vector<SubResult>& v = tb.subs();
  if (inside) {
    size_t k = first;
    while (k < v.size() && !v[k].trip) ++k;
    if (k >= first + 20) {
      tb.error("tone %.6f, %.5f fs from the multiple, trips first in sub-block %ld of %ld", freq, d,
               static_cast<long>(k - first), static_cast<long>(v.size() - first));
    }
    for (; k < v.size(); ++k) {
      if (!v[k].trip) {
        tb.error("tone %.6f, %.5f fs from the multiple, not tripped in sub-block %ld", freq, d,
                 static_cast<long>(k - first));
      }
    }
    return;
  }
  for (size_t k = from; k < v.size(); ++k) {
    if (v[k].trip) {
      tb.error("tone %.6f, %.5f fs from the multiple, tripped in sub-block %ld", freq, d,
               static_cast<long>(k - first));
    }
  }
}

// a multiple of fs / NUM_CH, or at NUM_CH 4 now and then an odd multiple of fs/8
double random_centre(Bench& tb, bool* alternating) {
  *alternating = kAltTest && tb.rng()() % 3 == 0;
  if (*alternating) return (tb.rng()() & 1) ? 0.125 : 0.375;
  return static_cast<double>(1 + tb.rng()() % (NUM_CH / 2 - 1)) / NUM_CH;
}

// a steady tone d fs to a random side of centre, with noise, at a random amplitude and phase
void steady_tone(Bench& tb, Source& s, double centre, double d, double lowest, double span) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::uniform_real_distribution<double> phase(0.0, 2.0 * M_PI);
  s.freq = centre + ((tb.rng()() & 1) ? d : -d);
  s.amplitude = 32768.0 * (lowest + span * unit(tb.rng()));
  s.phase = phase(tb.rng());
  s.sigma = 16.0;
}

// steady tones at k fs / NUM_CH plus or minus d, and at NUM_CH 4 at odd multiples of fs/8,
// in the blind band, at its edge and outside it, default thresholds
bool tone_edge(Bench& tb) {
  tb.begin("tone_edge");
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  constexpr int kSubs = 48;
  long inner = 0;
  long outer = 0;
  start_after_random_delay(tb);
  while (!tb.next_is_sub_first()) tb.step();
  for (int tone = 0; tone < 72; ++tone) {
    Source& s = tb.source();

    // a quiet sub-block ends the hold of the tone before, or the hold runs into this one
    const bool gap = tb.rng()() & 1;
    if (gap) {
      s = Source();
      tb.run(kSubWords);
    }

    const int kind = static_cast<int>(tb.rng()() % 3);
    bool alternating = false;
    const double centre = random_centre(tb, &alternating);
    double d = 0.0;
    if (kind == 0) d = 0.0025 + (kGatedWhole - 0.0001 - 0.0025) * unit(tb.rng());
    if (kind == 1) d = kGatedWhole - 0.0001 + (kGatedNowhere - kGatedWhole + 0.0002) * unit(tb.rng());
    if (kind == 2) d = kGatedNowhere + 0.0001 + 0.0012 * unit(tb.rng());
    s = Source();
    steady_tone(tb, s, centre, d, 0.25, 0.64);

    // without a gap the change from the tone before may meet a step test and start a hold
    const size_t first = tb.subs().size();
    tb.run(kSubs * kSubWords);
    if (kind == 0) ++inner;
    if (kind == 2) ++outer;
    if (kind != 1) check_steady(tb, first, gap ? first : first + kHoldSubs + 1, s.freq, d, kind == 0);
  }
  const Coverage& c = tb.cov();
  return tb.end({{"tones inside the band", inner > 8},
                 {"tones outside the band", outer > 8},
                 {"dc trip", c.dc > 0},
                 {"dc met by the step test alone", c.step_dc > 0},
                 {"alternating step at NUM_CH 4 only", (c.step_alt > 0) == kAltTest},
                 {"dc held", c.held_dc > 0},
                 {"alternating held at NUM_CH 4 only", (c.held_alt > 0) == kAltTest},
                 {"held by the step test alone", c.step_held > 0},
                 {"hold ended by the ratio", c.hold_ratio_end > 0},
                 {"hold ended by a quiet sub-block", c.quiet_end > 0},
                 {"gate high", c.gate_high > 0},
                 {"gate low", c.gate_low > 0}});
}

// steady tones 0.0001 fs inside and outside the band edge, after a quiet sub-block: near fs/4
// at NUM_CH 8, near fs/4 and fs/8 at NUM_CH 4, near fs/16 at NUM_CH 16
bool step_band_edge(Bench& tb) {
  tb.begin("step_band_edge");
  constexpr int kSubs = 48;
  const double inside = kGatedWhole - 0.0001;
  const double outside = kGatedNowhere + 0.0001;
  long inner = 0;
  long outer = 0;
  long inner_alt = 0;
  long outer_alt = 0;
  start_after_random_delay(tb);
  while (!tb.next_is_sub_first()) tb.step();
  for (int tone = 0; tone < 40; ++tone) {
    Source& s = tb.source();
    s = Source();
    tb.run(kSubWords);

    const bool in = tone % 2 == 0;
    const bool alternating = kAltTest && tone % 4 >= 2;
    const double centre = alternating ? 0.125 : (NUM_CH == 16 ? 1.0 / 16 : 0.25);
    const double d = in ? inside : outside;
    steady_tone(tb, s, centre, d, 0.25, 0.64);

    const size_t first = tb.subs().size();
    tb.run(kSubs * kSubWords);
    check_steady(tb, first, first, s.freq, d, in);
    ++(in ? (alternating ? inner_alt : inner) : (alternating ? outer_alt : outer));
  }
  const Coverage& c = tb.cov();
  return tb.end({{"tones inside the band", inner > 4},
                 {"tones outside the band", outer > 4},
                 {"alternating tones at NUM_CH 4 only", (inner_alt > 4 && outer_alt > 4) == kAltTest},
                 {"dc met by the step test alone", c.step_dc > 0},
                 {"alternating step at NUM_CH 4 only", (c.step_alt > 0) == kAltTest},
                 {"gate high", c.gate_high > 0},
                 {"gate low", c.gate_low > 0}});
}

// the offsets of a cold start, +-64 LSB at DATA_W 10, under steady tones inside and outside
// the band; they drop out of the change, so no step test is met outside the band
bool step_offsets(Bench& tb) {
  tb.begin("step_offsets");
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::uniform_real_distribution<double> offset(-4096.0, 4096.0);
  constexpr int kSubs = 48;
  long inner = 0;
  long outer = 0;
  start_after_random_delay(tb);
  while (!tb.next_is_sub_first()) tb.step();
  for (int tone = 0; tone < 32; ++tone) {
    Source& s = tb.source();
    s = Source();
    tb.run(kSubWords);

    const bool in = tone % 2 == 0;
    bool alternating = false;
    const double centre = random_centre(tb, &alternating);
    const double d = in ? 0.0040 + (kGatedWhole - 0.0002 - 0.0040) * unit(tb.rng())
                        : kGatedNowhere + 0.0001 + 0.0005 * unit(tb.rng());
    steady_tone(tb, s, centre, d, 0.7, 0.15);
    for (int c = 0; c < NUM_CH; ++c) s.offset[c] = offset(tb.rng());

    const size_t first = tb.subs().size();
    tb.run(kSubs * kSubWords);
    check_steady(tb, first, first, s.freq, d, in);
    ++(in ? inner : outer);
    if (in) continue;
    const std::vector<SubResult>& v = tb.subs();
    for (size_t k = first; k < v.size(); ++k) {
      if (v[k].step_met) {
        tb.error("tone %.6f with offsets, %.5f fs from the multiple, meets a step test in "
                 "sub-block %ld",
                 s.freq, d, static_cast<long>(k - first));
      }
    }
  }
  const Coverage& c = tb.cov();
  return tb.end({{"tones inside the band", inner > 8},
                 {"tones outside the band", outer > 8},
                 {"dc met by the step test alone", c.step_dc > 0},
                 {"gate high", c.gate_high > 0},
                 {"gate low", c.gate_low > 0}});
}

// a tone that only the step tests gate, with single invalid word slots, so that the step test
// is off in the sub-block of the slot and in the one after it
bool step_invalid(Bench& tb) {
  tb.begin("step_invalid");
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  start_after_random_delay(tb);
  while (!tb.next_is_sub_first()) tb.step();
  for (int tone = 0; tone < 12; ++tone) {
    Source& s = tb.source();
    s = Source();
    tb.run(kSubWords);

    bool alternating = false;
    const double centre = random_centre(tb, &alternating);
    const double d = 0.0040 + 0.0004 * unit(tb.rng());
    steady_tone(tb, s, centre, d, 0.25, 0.64);
    for (int sub = 0; sub < 48; ++sub) {
      const int invalid_at =
          tb.rng()() % 4 == 0 ? static_cast<int>(tb.rng()() % kSubWords) : kSubWords;
      for (int w = 0; w < kSubWords; ++w) {
        s.invalid = w == invalid_at ? 1.0 : 0.0;
        tb.step();
      }
    }
  }
  const Coverage& c = tb.cov();
  return tb.end({{"invalid words", c.invalid_words > 0},
                 {"step test off for an invalid slot", c.step_off_invalid > 0},
                 {"step test off for an invalid slot before", c.step_off_invalid_before > 0},
                 {"dc met by the step test alone", c.step_dc > 0},
                 {"alternating step at NUM_CH 4 only", (c.step_alt > 0) == kAltTest},
                 {"tested and passed", c.tested_pass > 0},
                 {"gate high", c.gate_high > 0},
                 {"gate low", c.gate_low > 0}});
}

// a loud level after a quiet sub-block, whose change would meet the step test, then a tone that
// only the step tests gate, broken by quiet sub-blocks
bool step_quiet_before(Bench& tb) {
  tb.begin("step_quiet_before");
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::uniform_real_distribution<double> phase(0.0, 2.0 * M_PI);
  start_after_random_delay(tb);
  Source& s = tb.source();

  // a constant level stays below the plain test at TONE_TH 40000, and below the floor at 7
  tb.set_tone_th(40000);
  while (!tb.next_is_block_first()) tb.step();
  const size_t levels_first = tb.subs().size();
  for (int round = 0; round < 48; ++round) {
    const int sign = (tb.rng()() & 1) ? 1 : -1;
    s = Source();
    s.use_constant = true;
    s.constant = sign * 8 * static_cast<int>(tb.rng()() % 8);
    tb.run(kSubWords);
    s.constant = sign * 8 * (100 + static_cast<int>(tb.rng()() % 3900));
    tb.run((1 + tb.rng()() % 3) * kSubWords);
  }
  const std::vector<SubResult>& v = tb.subs();
  for (size_t k = levels_first; k < v.size(); ++k) {
    if (v[k].trip) tb.error("constant level tripped in sub-block %ld", static_cast<long>(k));
  }

  tb.set_tone_th(kToneThReset);
  for (int tone = 0; tone < 8; ++tone) {
    bool alternating = false;
    const double centre = random_centre(tb, &alternating);
    const double d = 0.0040 + 0.0004 * unit(tb.rng());
    const double amplitude = 32768.0 * (0.25 + 0.64 * unit(tb.rng()));
    const double start = phase(tb.rng());
    for (int sub = 0; sub < 48; ++sub) {
      s = Source();
      if (tb.rng()() % 6 != 0) {
        s.freq = centre + d;
        s.amplitude = amplitude;
        s.phase = start;
        s.sigma = 16.0;
      }
      tb.run(kSubWords);
    }
  }
  const Coverage& c = tb.cov();
  return tb.end({{"step test off for a quiet sub-block before", c.step_off_quiet_before > 0},
                 {"below floor", c.below_floor > 0},
                 {"hold ended by a quiet sub-block", c.quiet_end > 0},
                 {"dc met by the step test alone", c.step_dc > 0},
                 {"alternating step at NUM_CH 4 only", (c.step_alt > 0) == kAltTest},
                 {"tested and passed", c.tested_pass > 0}});
}

// levels v and w = 256 - v per sub-block, both times m, give a change whose step test is
// exactly at TONE_TH (w - v)^2 and a plain test below it for TONE_TH above 32768
struct StepLevels {
  int low = 0;
  int high = 0;
  int sign = 1;
  bool alternating = false;
  double freq = 0.0;
};

StepLevels random_step_levels(Bench& tb, int change, bool alternating) {
  StepLevels p;
  const int m = 1 + static_cast<int>(tb.rng()() % 16);
  p.low = m * (256 - change) / 2;
  p.high = m * (256 + change) / 2;
  p.sign = (tb.rng()() & 1) ? 1 : -1;
  p.alternating = alternating;
  p.freq = tone_freq(tb, true);
  return p;
}

void run_step_levels(Bench& tb, const StepLevels& p, int subs) {
  Source& s = tb.source();
  for (int sub = 0; sub < subs; ++sub) {
    const int level = p.sign * 8 * (sub % 2 == 0 ? p.low : p.high);
    s = Source();
    s.use_constant = !p.alternating;
    s.constant = level;
    s.square = true;
    s.amplitude = level;
    s.freq = p.freq;
    s.phase = 0.25;
    tb.run(kSubWords);
  }
}

// the step test at its exact bound, and one LSB of TONE_TH to either side, for both classes
bool step_bounds(Bench& tb) {
  tb.begin("step_bounds");
  start_after_random_delay(tb);
  tb.set_pow_min(1);
  for (int round = 0; round < 60; ++round) {
    const int change = 182 + 2 * static_cast<int>(tb.rng()() % 37);
    const StepLevels p = random_step_levels(tb, change, round % 2 == 1);
    while (!tb.next_is_block_first()) tb.step();
    tb.set_tone_th(change * change + (round / 2) % 3 - 1);
    run_step_levels(tb, p, kBlkWords / kSubWords);
  }
  const Coverage& c = tb.cov();
  return tb.end({{"dc step equal to the bound", c.step_dc_equal > 0},
                 {"alternating step equal to the bound at NUM_CH 4 only",
                  (c.step_alt_equal > 0) == kAltTest},
                 {"dc met by the step test alone", c.step_dc > 0},
                 {"alternating step at NUM_CH 4 only", (c.step_alt > 0) == kAltTest},
                 {"tested and passed", c.tested_pass > 0}});
}

// levels that meet the step test in one block, then its held test at the exact bound,
// 21 (w - v)^2 / 16, for longer than a hold may last
bool step_hold_bounds(Bench& tb) {
  tb.begin("step_hold_bounds");
  start_after_random_delay(tb);
  tb.set_pow_min(1);
  const int subs_per_block = kBlkWords / kSubWords;
  const int blocks_after = 2 * kHoldSubs / subs_per_block + 1;
  for (int round = 0; round < 24; ++round) {
    const int change = 184 + 4 * static_cast<int>(tb.rng()() % 13);
    const StepLevels p = random_step_levels(tb, change, round % 2 == 1);
    while (!tb.next_is_block_first()) tb.step();
    tb.set_tone_th(change * change - 1);
    run_step_levels(tb, p, subs_per_block);
    tb.set_tone_th(21 * change * change / 16 + (round / 2) % 3 - 1);
    run_step_levels(tb, p, blocks_after * subs_per_block);
  }
  const Coverage& c = tb.cov();
  return tb.end({{"held step equal to the bound", c.step_held_equal > 0},
                 {"held by the step test alone", c.step_held > 0},
                 {"dc held", c.held_dc > 0},
                 {"alternating held at NUM_CH 4 only", (c.held_alt > 0) == kAltTest},
                 {"hold ended by its age", c.hold_age_end > 0},
                 {"hold ended by the ratio", c.hold_ratio_end > 0}});
}

// dc and alternating levels that meet the condition in one block, then the held test at
// its exact bound for more than the sub-blocks a hold may last
bool hold_bounds(Bench& tb) {
  tb.begin("hold_bounds");
  start_after_random_delay(tb);
  Source& s = tb.source();
  std::uniform_int_distribution<int> level(8, 4095);
  const int blocks_after = 2 * kHoldSubs / (2 * NUM_CH) + 1;
  for (int round = 0; round < 24; ++round) {
    const int v = level(tb.rng());
    const bool alternating = tb.rng()() & 1;
    s = Source();
    s.use_constant = !alternating;
    s.constant = (tb.rng()() & 1) ? v * 8 : -v * 8;
    s.square = true;
    s.amplitude = v * 8;
    s.freq = tone_freq(tb, true);
    s.phase = 0.25;
    while (!tb.next_is_block_first()) tb.step();

    // a level gives exactly 2^15 L^2 on its test, and 38912 L^2 on the held one
    tb.set_tone_th(32767);
    tb.run(kBlkWords);
    tb.set_tone_th(38912 + static_cast<int>(tb.rng()() % 3) - 1);
    for (int b = 0; b < blocks_after; ++b) tb.run(kBlkWords);
    tb.set_tone_th(kToneThReset);
  }
  const Coverage& c = tb.cov();
  return tb.end({{"held ratio equal to the bound", c.held_equal > 0},
                 {"dc held", c.held_dc > 0},
                 {"alternating held at NUM_CH 4 only", (c.held_alt > 0) == kAltTest},
                 {"hold ended by its age", c.hold_age_end > 0},
                 {"hold ended by the ratio", c.hold_ratio_end > 0},
                 {"tested and passed", c.tested_pass > 0}});
}

// everything at once, thresholds on and next to block boundaries, two resets
bool mixed(Bench& tb) {
  tb.begin("random_mix");
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  for (int part = 0; part < 3; ++part) {
    start_after_random_delay(tb);
    for (int blk = 0; blk < 50; ++blk) {
      Source& s = tb.source();
      s = Source();
      s.sigma = 4000.0 * unit(tb.rng()) * unit(tb.rng());
      s.freq = tone_freq(tb, tb.rng()() & 1);
      s.amplitude = (tb.rng()() % 3 == 0) ? 0.0 : 20000.0 * unit(tb.rng());
      s.pulse_on = (tb.rng()() & 1) ? static_cast<int>(tb.rng()() % 20) : 0;
      s.pulse_off = 5 + static_cast<int>(tb.rng()() % 50);
      s.invalid = (tb.rng()() % 3 == 0) ? 0.3 * unit(tb.rng()) : 0.0;
      for (int c = 0; c < NUM_CH; ++c) s.offset[c] = 30.0 * (unit(tb.rng()) - 0.5);
      for (int w = 0; w < kBlkWords; ++w) {
        const bool edge = tb.next_is_block_first() || tb.slot() == kBlkWords - 3 ||
                          tb.slot() == 0;
        if (edge && tb.rng()() % 3 == 0) {
          tb.set_tone_th(tb.random_tone_th());
          tb.set_pow_min(tb.random_pow_min());
        }
        tb.step();
      }
    }
    if (part < 2) tb.reset(1 + static_cast<int>(tb.rng()() % 4));
  }
  const Coverage& c = tb.cov();
  return tb.end({{"dc trip", c.dc > 0},
                 {"alternating trip at NUM_CH 4 only", (c.alt > 0) == kAltTest},
                 {"both trips at NUM_CH 4 only", (c.both > 0) == kAltTest},
                 {"below floor", c.below_floor > 0},
                 {"threshold of the block decides", c.threshold_matters > 0},
                 {"reset under traffic", c.resets >= 3},
                 {"gate high", c.gate_high > 0}});
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench tb(static_cast<uint32_t>(seed_plusarg()));
  const std::vector<Case> cases = {noise,
                                   [](Bench& b) { return tones(b, false); },
                                   [](Bench& b) { return tones(b, true); },
                                   pulsed,
                                   quiet,
                                   invalid,
                                   bounds,
                                   tone_edge,
                                   hold_bounds,
                                   mixed,
                                   step_band_edge,
                                   step_offsets,
                                   step_invalid,
                                   step_quiet_before,
                                   step_bounds,
                                   step_hold_bounds};
  return run_cases(tb, cases);
}
