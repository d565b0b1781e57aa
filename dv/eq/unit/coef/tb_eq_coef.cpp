#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "Vtic_eq_coef.h"
#include "port_bits.h"
#include "unit_bench.h"
#include "verilated.h"

#ifndef NUM_CH
#error "NUM_CH must be defined"
#endif
#ifndef EQ_SHAPES
#error "EQ_SHAPES must be defined"
#endif

namespace {

constexpr int kMaxOrders = 5;
constexpr int kOrders = EQ_SHAPES + 2;
constexpr int kCoefW = 18;
constexpr int kStateFrac = 10;
constexpr int kStateW = kCoefW + kStateFrac;
constexpr int kSwapW = 16;
constexpr uint32_t kSwapMask = (1u << kSwapW) - 1;
constexpr uint32_t kDropMax = 65535;

constexpr int kModeBypass = 0;
constexpr int kModeFrozen = 1;
constexpr int kModeTracking = 2;

// the specification's clamp of each order
int64_t clamp_of(int order) {
  if (order == 0) return 65536;
  if (order == 1) return 32768;
  return 131071;
}

// active value of a loop state: floor((s + 2^9) / 2^10), limited to the order's clamp
int64_t round_state(int64_t state, int order) {
  const int64_t q = (state + (int64_t{1} << (kStateFrac - 1))) >> kStateFrac;
  return std::clamp(q, -clamp_of(order), clamp_of(order));
}

struct Inputs {
  int mode = kModeTracking;
  bool apply = false;
  bool shd_we = false;
  int shd_ch = 0;
  int shd_order = 0;
  int64_t shd_state = 0;
  bool commit = false;
  uint32_t commit_swap = 0;
  uint32_t commit_track = 0;
  int64_t fg[NUM_CH][kMaxOrders] = {};
};

// the bank and swap rules, stepped once per clock
class Model {
 public:
  void reset() { *this = Model(); }

  // true when the edge at the end of this cycle swaps
  bool swap(const Inputs& in) const { return apply_pending_ || accept(in); }

  bool accept(const Inputs& in) const {
    return in.commit && in.mode == kModeTracking && !apply_pending_ &&
           in.commit_swap == swap_count_ && in.commit_track == track_count_;
  }

  // returns 1 for an apply swap, 2 for a commit swap, 0 otherwise
  int step(const Inputs& in) {
    const bool tracking = in.mode == kModeTracking;
    int kind = 0;
    if (apply_pending_) {
      kind = 1;
      for (int c = 0; c < NUM_CH; ++c) {
        for (int p = 0; p < kOrders; ++p) {
          act_[c][p] = in.fg[c][p];
          state_[c][p] = in.fg[c][p] * (int64_t{1} << kStateFrac);
        }
      }
    } else if (accept(in)) {
      kind = 2;
      for (int c = 0; c < NUM_CH; ++c) {
        for (int p = 0; p < kOrders; ++p) {
          act_[c][p] = round_state(shadow_[c][p], p);
          state_[c][p] = shadow_[c][p];
        }
      }
    }
    refused_ = in.commit && kind != 2;
    if (refused_ && drops_ < kDropMax) ++drops_;
    if (kind == 1 || kind == 2) swap_count_ = (swap_count_ + 1) & kSwapMask;
    if (tracking_ && !tracking) track_count_ = (track_count_ + 1) & kSwapMask;
    tracking_ = tracking;
    if (in.shd_we && in.shd_order < kOrders) shadow_[in.shd_ch][in.shd_order] = in.shd_state;
    apply_pending_ = in.apply;
    return kind;
  }

  int64_t act(int c, int p) const { return act_[c][p]; }
  int64_t state(int c, int p) const { return state_[c][p]; }
  uint32_t swap_count() const { return swap_count_; }
  uint32_t track_count() const { return track_count_; }
  uint32_t drops() const { return drops_; }
  bool apply_pending() const { return apply_pending_; }
  bool refused() const { return refused_; }

 private:
  bool apply_pending_ = false;
  bool refused_ = false;
  bool tracking_ = false;
  uint32_t swap_count_ = 0;
  uint32_t track_count_ = 0;
  uint32_t drops_ = 0;
  int64_t shadow_[NUM_CH][kMaxOrders] = {};
  int64_t state_[NUM_CH][kMaxOrders] = {};
  int64_t act_[NUM_CH][kMaxOrders] = {};
};

class Bench : public UnitBench<Vtic_eq_coef> {
 public:
  explicit Bench(uint32_t seed) : UnitBench(seed) {}

  void begin(const std::string& name) {
    open_case(name);
    for (int& k : kinds_) k = 0;
    in_ = Inputs();
    model_.reset();
    reset(3);
  }

  // reset for some cycles with the inputs as they are, the model cleared as well
  void reset(int cycles) {
    dut_->i_rst_n = 0;
    for (int i = 0; i < cycles; ++i) {
      drive();
      clock();
    }
    model_.reset();
    dut_->i_rst_n = 1;
    drive();
    check_outputs();
  }

  // the kinds of edges the model has seen in this case must match what the case meant to make
  void expect_kinds(int applies, int commits, int refused) {
    ++checks_;
    if (kinds_[1] != applies || kinds_[2] != commits || kinds_[3] != refused) {
      error("model made %d applies, %d commits, %d refused; the case expects %d, %d, %d",
            kinds_[1], kinds_[2], kinds_[3], applies, commits, refused);
    }
  }

  Inputs& in() { return in_; }
  Model& model() { return model_; }
  std::mt19937& rng() { return rng_; }

  int64_t uniform(int64_t low, int64_t high) {
    std::uniform_int_distribution<int64_t> d(low, high);
    return d(rng_);
  }

  void random_fg() {
    for (int c = 0; c < NUM_CH; ++c) {
      for (int p = 0; p < kOrders; ++p) in_.fg[c][p] = uniform(-clamp_of(p), clamp_of(p));
    }
  }

  // one clock with the current inputs, then the one-cycle strobes drop
  void step() {
    drive();
    ++checks_;
    const bool swap = dut_->o_swap != 0;
    if (swap != model_.swap(in_)) error("o_swap %d, model %d", swap, model_.swap(in_));
    ++kinds_[model_.step(in_)];
    if (model_.refused()) ++kinds_[3];
    clock();
    drive();
    check_outputs();
    in_.apply = false;
    in_.commit = false;
    in_.shd_we = false;
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
  }

  void write_shadow(int ch, int order, int64_t state) {
    in_.shd_we = true;
    in_.shd_ch = ch;
    in_.shd_order = order;
    in_.shd_state = state;
    step();
  }

  // a commit tagged with the counters as they are now
  void commit_now() {
    in_.commit = true;
    in_.commit_swap = model_.swap_count();
    in_.commit_track = model_.track_count();
  }

 private:
  void drive() {
    dut_->i_mode = in_.mode;
    dut_->i_apply = in_.apply;
    dut_->i_shd_we = in_.shd_we;
    dut_->i_shd_ch = in_.shd_ch;
    dut_->i_shd_order = in_.shd_order;
    dut_->i_shd_state = static_cast<uint32_t>(in_.shd_state) & ((1u << kStateW) - 1);
    dut_->i_commit = in_.commit;
    dut_->i_commit_swap = in_.commit_swap;
    dut_->i_commit_track = in_.commit_track;
    for (int c = 0; c < NUM_CH; ++c) {
      for (int p = 0; p < kMaxOrders; ++p) {
        put_bits(dut_->i_fg, (c * kMaxOrders + p) * kCoefW, kCoefW,
                 static_cast<uint64_t>(in_.fg[c][p]));
      }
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

  void check_outputs() {
    ++checks_;
    if (dut_->o_swap_count != model_.swap_count()) {
      error("swap count %u, model %u", dut_->o_swap_count, model_.swap_count());
    }
    if (dut_->o_track_count != model_.track_count()) {
      error("track count %u, model %u", dut_->o_track_count, model_.track_count());
    }
    if (dut_->o_drop_count != model_.drops()) {
      error("drop count %u, model %u", dut_->o_drop_count, model_.drops());
    }
    if ((dut_->o_apply_pending != 0) != model_.apply_pending()) {
      error("apply pending %d, model %d", dut_->o_apply_pending, model_.apply_pending());
    }
    for (int c = 0; c < NUM_CH; ++c) {
      for (int p = 0; p < kMaxOrders; ++p) {
        const int64_t act =
            sign_extend(get_bits(dut_->o_coef, (c * kMaxOrders + p) * kCoefW, kCoefW), kCoefW);
        const int64_t state = sign_extend(
            get_bits(dut_->o_state, (c * kMaxOrders + p) * kStateW, kStateW), kStateW);
        if (act != model_.act(c, p)) {
          error("ch %d order %d active %ld, model %ld", c, p, static_cast<long>(act),
                static_cast<long>(model_.act(c, p)));
        }
        if (state != model_.state(c, p)) {
          error("ch %d order %d state %ld, model %ld", c, p, static_cast<long>(state),
                static_cast<long>(model_.state(c, p)));
        }
      }
    }
  }

  Inputs in_;
  Model model_;
  int kinds_[4] = {};
};

using Case = std::function<bool(Bench&)>;

// after reset every coefficient is zero, and an apply loads the foreground set
bool apply_loads(Bench& tb) {
  tb.begin("apply_loads");
  tb.in().mode = kModeFrozen;
  tb.random_fg();
  tb.run(4);
  tb.in().apply = true;
  tb.step();
  tb.run(3);
  tb.expect_kinds(1, 0, 0);
  return tb.end();
}

// a commit with current tags in tracking mode makes the rounded shadow active
bool commit_accepted(Bench& tb) {
  tb.begin("commit_accepted");
  tb.in().mode = kModeTracking;
  for (int c = 0; c < NUM_CH; ++c) {
    for (int p = 0; p < kOrders; ++p) {
      const int64_t limit = clamp_of(p) << kStateFrac;
      tb.write_shadow(c, p, tb.uniform(-limit, limit));
    }
  }
  tb.commit_now();
  tb.step();
  tb.run(2);
  tb.expect_kinds(0, 1, 0);
  return tb.end();
}

// ties round up, and values beyond the clamp are limited to it
bool commit_rounding(Bench& tb) {
  tb.begin("commit_rounding");
  tb.in().mode = kModeTracking;
  const int64_t half = int64_t{1} << (kStateFrac - 1);
  const int64_t max_state = (int64_t{1} << (kStateW - 1)) - 1;
  const int64_t values[] = {half,        -half,      half - 1,  -half - 1, 3 * half,
                            -3 * half,   max_state,  -max_state - 1, 0, 1,
                            -1,          65536 * 1024 + half, -65536 * 1024 - half - 1,
                            32768 * 1024 + 5000, -32768 * 1024 - 5000, 131071 * 1024 + half - 1};
  const int count = static_cast<int>(sizeof values / sizeof values[0]);
  int index = 0;
  for (int round = 0; round < 2; ++round) {
    for (int c = 0; c < NUM_CH; ++c) {
      for (int p = 0; p < kOrders; ++p) tb.write_shadow(c, p, values[index++ % count]);
    }
    tb.commit_now();
    tb.step();
    tb.run(1);
  }
  tb.expect_kinds(0, 2, 0);
  return tb.end();
}

// a commit whose swap tag is stale, after an apply, is refused and counted
bool commit_stale_swap(Bench& tb) {
  tb.begin("commit_stale_swap");
  tb.in().mode = kModeTracking;
  tb.write_shadow(0, 0, 123456);
  const uint32_t swap_tag = tb.model().swap_count();
  const uint32_t track_tag = tb.model().track_count();
  tb.random_fg();
  tb.in().apply = true;
  tb.step();
  tb.run(2);
  tb.in().commit = true;
  tb.in().commit_swap = swap_tag;
  tb.in().commit_track = track_tag;
  tb.step();
  tb.run(2);
  tb.expect_kinds(1, 0, 1);
  return tb.end();
}

// leaving tracking advances the tracking count, so a commit tagged before it is refused
bool commit_stale_track(Bench& tb) {
  tb.begin("commit_stale_track");
  tb.in().mode = kModeTracking;
  tb.run(2);
  tb.write_shadow(NUM_CH - 1, kOrders - 1, -777777);
  const uint32_t swap_tag = tb.model().swap_count();
  const uint32_t track_tag = tb.model().track_count();
  tb.in().mode = kModeFrozen;
  tb.step();
  tb.in().mode = kModeTracking;
  tb.run(3);
  tb.in().commit = true;
  tb.in().commit_swap = swap_tag;
  tb.in().commit_track = track_tag;
  tb.step();
  tb.commit_now();
  tb.step();
  tb.run(1);
  tb.expect_kinds(0, 1, 1);
  return tb.end();
}

// commits outside tracking mode are refused
bool commit_not_tracking(Bench& tb) {
  tb.begin("commit_not_tracking");
  tb.in().mode = kModeTracking;
  tb.write_shadow(0, 1, 99999);
  tb.in().mode = kModeFrozen;
  tb.commit_now();
  tb.step();
  tb.in().mode = kModeBypass;
  tb.commit_now();
  tb.step();
  tb.run(1);
  tb.expect_kinds(0, 0, 2);
  return tb.end();
}

// a commit in the cycle an apply is pending is refused, the apply wins
bool apply_meets_commit(Bench& tb) {
  tb.begin("apply_meets_commit");
  tb.in().mode = kModeTracking;
  tb.write_shadow(0, 0, 5000 << kStateFrac);
  tb.random_fg();
  tb.in().apply = true;
  tb.step();
  tb.commit_now();
  tb.step();
  tb.run(2);
  tb.expect_kinds(1, 0, 1);
  return tb.end();
}

// a commit in the cycle of the apply write swaps first, and the apply follows one cycle later
bool commit_then_apply(Bench& tb) {
  tb.begin("commit_then_apply");
  tb.in().mode = kModeTracking;
  tb.write_shadow(1 % NUM_CH, 2, -4321 << kStateFrac);
  tb.random_fg();
  tb.in().apply = true;
  tb.commit_now();
  tb.step();
  tb.run(2);
  tb.expect_kinds(1, 1, 0);
  return tb.end();
}

// a reset clears a pending apply, the banks and the counters
bool reset_pending(Bench& tb) {
  tb.begin("reset_pending");
  tb.in().mode = kModeTracking;
  tb.random_fg();
  tb.in().apply = true;
  tb.step();
  tb.run(2);
  tb.in().apply = true;
  tb.step();
  tb.reset(1);
  tb.in().apply = false;
  tb.run(3);
  tb.expect_kinds(1, 0, 0);
  return tb.end();
}

// the refused-commit count saturates
bool drop_saturates(Bench& tb) {
  tb.begin("drop_saturates");
  tb.in().mode = kModeFrozen;
  for (int i = 0; i < 65540; ++i) {
    tb.commit_now();
    tb.step();
  }
  tb.expect_kinds(0, 0, 65540);
  return tb.end();
}

// random traffic on every input, tags right, stale or random
bool random_traffic(Bench& tb) {
  tb.begin("random_traffic");
  int mode = kModeTracking;
  for (int i = 0; i < 40000; ++i) {
    Inputs& in = tb.in();
    if (tb.uniform(0, 99) < 3) mode = static_cast<int>(tb.uniform(kModeBypass, kModeTracking));
    in.mode = mode;
    if (tb.uniform(0, 99) < 2) tb.random_fg();
    in.apply = tb.uniform(0, 99) < 3;
    if (tb.uniform(0, 99) < 30) {
      in.shd_we = true;
      in.shd_ch = static_cast<int>(tb.uniform(0, NUM_CH - 1));
      in.shd_order = static_cast<int>(tb.uniform(0, kOrders - 1));
      in.shd_state = tb.uniform(-(int64_t{1} << (kStateW - 1)), (int64_t{1} << (kStateW - 1)) - 1);
    }
    if (tb.uniform(0, 99) < 5) {
      in.commit = true;
      const int64_t pick = tb.uniform(0, 9);
      in.commit_swap = tb.model().swap_count() - (pick == 0 ? 1 : 0);
      in.commit_track = tb.model().track_count() - (pick == 1 ? 1 : 0);
      if (pick == 2) in.commit_swap = static_cast<uint32_t>(tb.uniform(0, kSwapMask));
      in.commit_swap &= kSwapMask;
      in.commit_track &= kSwapMask;
    }
    if (tb.uniform(0, 9999) < 5) {
      tb.reset(static_cast<int>(tb.uniform(1, 3)));
      continue;
    }
    tb.step();
  }
  return tb.end();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench(static_cast<uint32_t>(seed_plusarg()));
  const std::vector<Case> cases = {apply_loads,       commit_accepted,     commit_rounding,
                                   commit_stale_swap, commit_stale_track,  commit_not_tracking,
                                   apply_meets_commit, commit_then_apply,  reset_pending,
                                   drop_saturates,    random_traffic};
  return run_cases(bench, cases);
}
