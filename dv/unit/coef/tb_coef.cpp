#include <cstdint>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "Vtic_coef.h"
#include "port_bits.h"
#include "unit_bench.h"
#include "verilated.h"

#ifndef NUM_CH
#error "NUM_CH must be defined"
#endif

namespace {

constexpr int kOffW = 14;
constexpr int kGainW = 16;
constexpr int kSkewW = 13;
constexpr int kFrac = 10;
constexpr int kFields = 3;
constexpr int kWidth[kFields] = {kOffW, kGainW, kSkewW};
constexpr int kChW = NUM_CH == 4 ? 2 : NUM_CH == 8 ? 3 : 4;

constexpr int kModeBypass = 0;
constexpr int kModeFrozen = 1;
constexpr int kModeTracking = 2;
constexpr int kEnAll = 7;

// word_tag_t, valid in the most significant bit
constexpr uint8_t kTagWstart = 1u << 4;
constexpr uint8_t kTagApply = 1u << 2;
constexpr uint8_t kTagRestart = 1u << 0;

int64_t field_max(int width) { return (int64_t{1} << (width - 1)) - 1; }

// active value of a loop state, floor((state + 2^9) / 2^10) clamped to the field
int64_t round_state(int64_t state, int width) {
  int64_t sum = state + (int64_t{1} << (kFrac - 1));
  int64_t q = sum >> kFrac;
  return q > field_max(width) ? field_max(width) : q;
}

struct Inputs {
  int mode = kModeTracking;
  int en = kEnAll;
  int win_log2 = 12;
  bool apply = false;
  bool start = false;
  bool done = false;
  bool restart = false;
  bool shd_we = false;
  int shd_ch = 0;
  int64_t shd[kFields] = {};
  int64_t fg[NUM_CH][kFields] = {};
};

struct Bank {
  int64_t act[NUM_CH][kFields] = {};
  int64_t state[NUM_CH][kFields] = {};
};

// the window and swap rules, stepped once per clock
class Model {
 public:
  void reset() { *this = Model(); }

  bool wstart() const { return count_ == 0; }
  int64_t until_window() const { return count_ == 0 ? 0 : length_ - count_; }

  // returns 1 for an apply swap, 2 for a loop swap, 0 for none
  int step(const Inputs& in) {
    const bool ws = wstart();
    restart_ = false;
    if (in.start) {
      running_ = true;
      result_ = false;
      broken_ = ws;
      en_start_ = in.en;
      first_ = true;
    }
    if (running_ || result_) {
      if (in.mode != kModeTracking) broken_ = true;
      if (!first_ && (en_start_ & ~in.en) != 0) broken_ = true;
      if (running_ && ws) broken_ = true;
    }
    first_ = false;

    int swap = 0;
    if (ws) {
      if (apply_pending_) {
        swap = 1;
        for (int c = 0; c < NUM_CH; ++c) {
          for (int f = 0; f < kFields; ++f) {
            bank_.act[c][f] = in.fg[c][f];
            bank_.state[c][f] = in.fg[c][f] * (int64_t{1} << kFrac);
          }
        }
      } else if (result_ && !broken_) {
        swap = 2;
        for (int c = 0; c < NUM_CH; ++c) {
          for (int f = 0; f < kFields; ++f) {
            bank_.act[c][f] = round_state(shadow_[c][f], kWidth[f]);
            bank_.state[c][f] = shadow_[c][f];
          }
        }
      }
      if (swap) ++epoch_;
      restart_ = swap == 1 || (swap == 2 && result_restart_);
      if (!running_) result_ = false;
      apply_pending_ = false;
      length_ = int64_t{1} << (in.win_log2 + kChW - 4);
    }
    if (in.apply) apply_pending_ = true;
    if (in.shd_we) {
      for (int f = 0; f < kFields; ++f) shadow_[in.shd_ch][f] = in.shd[f];
    }
    if (in.done) {
      running_ = false;
      result_ = true;
      result_restart_ = in.restart;
    }
    count_ = (count_ + 1 == length_) ? 0 : count_ + 1;
    return swap;
  }

  const Bank& bank() const { return bank_; }
  uint32_t epoch() const { return epoch_; }
  // the restart bit of the tag in the cycle just stepped: an apply swap, or a loop swap of a
  // result that updates gain or skew
  bool restart() const { return restart_; }

 private:
  int64_t count_ = 0;
  int64_t length_ = 1;
  bool apply_pending_ = false;
  bool running_ = false;
  bool result_ = false;
  bool broken_ = false;
  bool first_ = false;
  bool result_restart_ = false;
  bool restart_ = false;
  int en_start_ = 0;
  int64_t shadow_[NUM_CH][kFields] = {};
  Bank bank_;
  uint32_t epoch_ = 0;
};

class Bench : public UnitBench<Vtic_coef> {
 public:
  explicit Bench(uint32_t seed) : UnitBench(seed) {}

  void begin(const std::string& name) {
    open_case(name);
    swaps_[0] = swaps_[1] = swaps_[2] = 0;
    restarts_ = 0;
    in_ = Inputs();
    for (int c = 0; c < NUM_CH; ++c) {
      for (int f = 0; f < kFields; ++f) in_.fg[c][f] = random_field(kWidth[f]);
    }
    model_.reset();
    dut_->i_rst_n = 0;
    drive();
    for (int i = 0; i < 3; ++i) clock();
    dut_->i_rst_n = 1;
  }

  bool end(int apply_swaps, int loop_swaps) {
    if (apply_swaps >= 0 && (swaps_[1] != apply_swaps || swaps_[2] != loop_swaps)) {
      error("model made %d apply and %d loop swaps, the case expects %d and %d", swaps_[1],
            swaps_[2], apply_swaps, loop_swaps);
    }
    const bool ok = errors_ == 0;
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", case_name().c_str());
    return ok;
  }

  Inputs& in() { return in_; }
  int swaps(int kind) const { return swaps_[kind]; }
  int restarts() const { return restarts_; }
  Model& model() { return model_; }

  int64_t random_field(int width) {
    std::uniform_int_distribution<int64_t> d(-field_max(width) - 1, field_max(width));
    return d(rng_);
  }

  int64_t random_state(int width) {
    const int w = width + kFrac;
    std::uniform_int_distribution<int64_t> d(-field_max(w) - 1, field_max(w));
    return d(rng_);
  }

  // one clock with the current inputs, then one-cycle strobes drop
  void step() {
    drive();
    check_cycle();
    const int swap = model_.step(in_);
    ++swaps_[swap];
    const bool restart = (dut_->o_tag & kTagRestart) != 0;
    if (restart != model_.restart()) error("tag restart %d, model %d", restart, model_.restart());
    if (restart) ++restarts_;
    clock();
    check_banks();
    in_.apply = false;
    in_.start = false;
    in_.done = false;
    in_.restart = false;
    in_.shd_we = false;
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
  }

  // runs up to and stops in front of the next window start
  void to_window_start() {
    step();
    int guard = 0;
    while (!model_.wstart()) {
      step();
      if (++guard > (1 << 20)) {
        error("no window start");
        return;
      }
    }
  }

  // a full engine run: start, a shadow write for every channel, done
  void engine_run(int64_t shadow[NUM_CH][kFields], int gap = 3, bool restart = false) {
    in_.start = true;
    step();
    for (int c = 0; c < NUM_CH; ++c) {
      in_.shd_we = true;
      in_.shd_ch = c;
      for (int f = 0; f < kFields; ++f) in_.shd[f] = shadow[c][f];
      step();
    }
    run(gap);
    in_.done = true;
    in_.restart = restart;
    step();
  }

  void random_shadow(int64_t shadow[NUM_CH][kFields]) {
    for (int c = 0; c < NUM_CH; ++c) {
      for (int f = 0; f < kFields; ++f) shadow[c][f] = random_state(kWidth[f]);
    }
  }

 private:
  void drive() {
    dut_->i_valid = 1;
    dut_->i_mode = in_.mode;
    dut_->i_loop_en = in_.en;
    dut_->i_win_log2 = in_.win_log2;
    dut_->i_apply = in_.apply;
    dut_->i_loop_start = in_.start;
    dut_->i_loop_done = in_.done;
    dut_->i_loop_restart = in_.restart;
    dut_->i_shd_we = in_.shd_we;
    dut_->i_shd_ch = in_.shd_ch;
    dut_->i_shd_off = in_.shd[0] & ((1ull << (kOffW + kFrac)) - 1);
    dut_->i_shd_gain = in_.shd[1] & ((1ull << (kGainW + kFrac)) - 1);
    dut_->i_shd_skew = in_.shd[2] & ((1ull << (kSkewW + kFrac)) - 1);
    for (int c = 0; c < NUM_CH; ++c) {
      put_bits(dut_->i_fg_off, c * kOffW, kOffW, static_cast<uint64_t>(in_.fg[c][0]));
      put_bits(dut_->i_fg_gain, c * kGainW, kGainW, static_cast<uint64_t>(in_.fg[c][1]));
      put_bits(dut_->i_fg_skew, c * kSkewW, kSkewW, static_cast<uint64_t>(in_.fg[c][2]));
    }
    dut_->eval();
  }

  void clock() {
    dut_->i_clk = 0;
    dut_->eval();
    dut_->i_clk = 1;
    dut_->eval();
    ++cycle_;
  }

  void check_cycle() {
    const bool ws = (dut_->o_tag & kTagWstart) != 0;
    if (ws != model_.wstart()) error("window start %d, model %d", ws, model_.wstart());
  }

  void check_banks() {
    const Bank& bank = model_.bank();
    if (dut_->o_epoch != model_.epoch()) error("EPOCH %u, model %u", dut_->o_epoch, model_.epoch());
    for (int c = 0; c < NUM_CH; ++c) {
      const int64_t act[kFields] = {
          sign_extend(get_bits(dut_->o_act_off, c * kOffW, kOffW), kOffW),
          sign_extend(get_bits(dut_->o_act_gain, c * kGainW, kGainW), kGainW),
          sign_extend(get_bits(dut_->o_act_skew, c * kSkewW, kSkewW), kSkewW)};
      const int64_t state[kFields] = {
          sign_extend(get_bits(dut_->o_state_off, c * (kOffW + kFrac), kOffW + kFrac),
                      kOffW + kFrac),
          sign_extend(get_bits(dut_->o_state_gain, c * (kGainW + kFrac), kGainW + kFrac),
                      kGainW + kFrac),
          sign_extend(get_bits(dut_->o_state_skew, c * (kSkewW + kFrac), kSkewW + kFrac),
                      kSkewW + kFrac)};
      for (int f = 0; f < kFields; ++f) {
        if (act[f] != bank.act[c][f]) {
          error("ch %d field %d active %ld, model %ld", c, f, static_cast<long>(act[f]),
                static_cast<long>(bank.act[c][f]));
        }
        if (state[f] != bank.state[c][f]) {
          error("ch %d field %d state %ld, model %ld", c, f, static_cast<long>(state[f]),
                static_cast<long>(bank.state[c][f]));
        }
      }
    }
  }

  Inputs in_;
  Model model_;
  int swaps_[3] = {};
  int restarts_ = 0;
};

using Case = std::function<bool(Bench&)>;

// a result that no rule cancels is swapped at the next window start
bool loop_swap(Bench& tb) {
  tb.begin("loop_swap");
  int64_t shadow[NUM_CH][kFields];
  tb.to_window_start();
  tb.run(40);
  tb.random_shadow(shadow);
  tb.engine_run(shadow);
  tb.to_window_start();
  tb.run(4);
  return tb.end(0, 1);
}

// the top state codes clamp to the largest field value
bool round_clamp(Bench& tb) {
  tb.begin("round_clamp");
  int64_t shadow[NUM_CH][kFields];
  for (int c = 0; c < NUM_CH; ++c) {
    for (int f = 0; f < kFields; ++f) {
      const int64_t top = field_max(kWidth[f] + kFrac);
      const int64_t bottom = -top - 1;
      const int64_t pick[4] = {top, top - 511, bottom, (c & 1) ? 511 : -512};
      shadow[c][f] = pick[c % 4];
    }
  }
  tb.to_window_start();
  tb.run(40);
  tb.engine_run(shadow);
  tb.to_window_start();
  tb.run(4);
  return tb.end(0, 1);
}

// an apply takes the foreground set and discards a pending result
bool apply_over_result(Bench& tb) {
  tb.begin("apply_over_result");
  int64_t shadow[NUM_CH][kFields];
  tb.to_window_start();
  tb.run(40);
  tb.random_shadow(shadow);
  tb.engine_run(shadow);
  tb.in().apply = true;
  tb.step();
  tb.to_window_start();
  tb.to_window_start();
  tb.run(4);
  return tb.end(1, 0);
}

// an apply in a window's first cycle waits for the next window
bool apply_at_window_start(Bench& tb) {
  tb.begin("apply_at_window_start");
  tb.to_window_start();
  tb.in().apply = true;
  tb.step();
  tb.to_window_start();
  tb.run(4);
  return tb.end(1, 0);
}

// the mode is checked from the engine's start cycle itself
bool mode_at_start(Bench& tb) {
  tb.begin("mode_at_start");
  int64_t shadow[NUM_CH][kFields];
  tb.to_window_start();
  tb.run(40);
  tb.random_shadow(shadow);
  tb.in().mode = kModeFrozen;
  tb.in().start = true;
  tb.step();
  tb.in().mode = kModeTracking;
  for (int c = 0; c < NUM_CH; ++c) {
    tb.in().shd_we = true;
    tb.in().shd_ch = c;
    for (int f = 0; f < kFields; ++f) tb.in().shd[f] = shadow[c][f];
    tb.step();
  }
  tb.in().done = true;
  tb.step();
  tb.to_window_start();
  tb.to_window_start();
  tb.run(4);
  return tb.end(0, 0);
}

// the mode leaving tracking for one cycle after the start cancels the result
bool mode_during_run(Bench& tb) {
  tb.begin("mode_during_run");
  int64_t shadow[NUM_CH][kFields];
  tb.to_window_start();
  tb.run(40);
  tb.random_shadow(shadow);
  tb.engine_run(shadow);
  tb.run(5);
  tb.in().mode = kModeBypass;
  tb.step();
  tb.in().mode = kModeTracking;
  tb.to_window_start();
  tb.to_window_start();
  tb.run(4);
  return tb.end(0, 0);
}

// clearing a recorded enable cancels, setting another one does not
bool enables(Bench& tb) {
  tb.begin("enables");
  int64_t shadow[NUM_CH][kFields];
  tb.to_window_start();
  tb.run(40);
  tb.random_shadow(shadow);
  tb.in().en = 1;
  tb.engine_run(shadow);
  tb.in().en = kEnAll;
  tb.to_window_start();
  tb.run(40);
  tb.random_shadow(shadow);
  tb.engine_run(shadow);
  tb.in().en = kEnAll & ~2;
  tb.step();
  tb.in().en = kEnAll;
  tb.to_window_start();
  tb.to_window_start();
  tb.run(4);
  return tb.end(0, 1);
}

// a window start in the engine's start cycle or during its run cancels the result
bool window_cancels(Bench& tb) {
  tb.begin("window_at_start");
  int64_t shadow[NUM_CH][kFields];
  tb.to_window_start();
  tb.random_shadow(shadow);
  tb.engine_run(shadow);
  tb.to_window_start();
  tb.to_window_start();
  tb.run(4);
  bool ok = tb.end(0, 0);

  tb.begin("window_inside_run");
  tb.to_window_start();
  tb.run(40);
  while (tb.model().until_window() != 3) tb.step();
  tb.random_shadow(shadow);
  tb.engine_run(shadow);
  tb.to_window_start();
  tb.run(4);
  ok &= tb.end(0, 0);
  return ok;
}

// WIN_LOG2 is sampled at a window start and holds for that window
bool window_length(Bench& tb) {
  tb.begin("window_length");
  tb.to_window_start();
  tb.run(10);
  tb.in().win_log2 = 13;
  tb.to_window_start();
  tb.in().win_log2 = 12;
  tb.step();
  tb.to_window_start();
  tb.to_window_start();
  tb.run(4);
  return tb.end(0, 0);
}

// random strobes, modes and enables against the model, one engine run a window
bool random_ops(Bench& tb) {
  tb.begin("random_ops");
  std::uniform_int_distribution<int> pct(0, 99);
  int64_t shadow[NUM_CH][kFields];
  for (int window = 0; window < 24; ++window) {
    tb.to_window_start();
    const int64_t length = int64_t{1} << (12 + kChW - 4);
    std::uniform_int_distribution<int64_t> when(0, length - 2 * NUM_CH - 60);
    const int64_t start = when(tb.rng());
    const int64_t apply = pct(tb.rng()) < 20 ? when(tb.rng()) : -1;
    const int64_t upset = pct(tb.rng()) < 30 ? when(tb.rng()) : -1;
    const int mode = pct(tb.rng()) < 50 ? kModeFrozen : kModeBypass;
    const int en = static_cast<int>(tb.rng()() % 8);
    const bool run = pct(tb.rng()) < 85;
    for (int64_t i = 0; tb.model().until_window() > 1 || i == 0; ++i) {
      Inputs& in = tb.in();
      in.mode = kModeTracking;
      in.en = kEnAll;
      if (i == upset || i == upset + 1) {
        if (pct(tb.rng()) < 50) {
          in.mode = mode;
        } else {
          in.en = en;
        }
      }
      if (i == apply) in.apply = true;
      if (run && i == start) {
        tb.random_shadow(shadow);
        tb.engine_run(shadow, static_cast<int>(tb.rng()() % 40), pct(tb.rng()) < 50);
        i += NUM_CH + 1;
      } else {
        tb.step();
      }
    }
  }
  if (tb.swaps(1) == 0 || tb.swaps(2) == 0) tb.error("a swap kind never happened");
  if (tb.restarts() <= tb.swaps(1)) tb.error("no loop swap restarted the estimator");
  return tb.end(-1, -1);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench tb(static_cast<uint32_t>(seed_plusarg()));
  const std::vector<Case> cases = {loop_swap,         round_clamp,       apply_over_result,
                                   apply_at_window_start, mode_at_start, mode_during_run,
                                   enables,           window_cancels,    window_length,
                                   random_ops};
  return run_cases(tb, cases);
}
