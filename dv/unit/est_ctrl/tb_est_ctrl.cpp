#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtic_est_ctrl.h"
#include "port_bits.h"
#include "unit_bench.h"
#include "verilated.h"

#ifndef NUM_CH
#error "NUM_CH must be defined"
#endif
#ifndef COMPLETE_SLOTS
#define COMPLETE_SLOTS 2112
#endif

namespace {

constexpr int kModes = NUM_CH / 2;
constexpr int kSums = 7;
constexpr int kN = kModes * kSums;
constexpr int kBlkW[kSums] = {40, 40, 48, 48, 40, 48, 56};
constexpr int kBlkPortW = 56;
constexpr int kLanes = 16;
constexpr int kSW = 13;
constexpr int kModeW = NUM_CH == 4 ? 1 : NUM_CH == 8 ? 2 : 3;

// timeline of the specification, in word slots
constexpr int kPeriod = 1024;
constexpr int kCaptureCount = 512;
constexpr int kCapWords = 32;
constexpr int kComplete = COMPLETE_SLOTS;
constexpr int kCompletePeriods = kComplete / kPeriod;
constexpr int kCompleteCount = kComplete % kPeriod;
constexpr int kQualWords = 16 * NUM_CH;
constexpr int kFirstBlocks = 16;

// window start on the statistics stream to its verdict, V less the 34 cycles from i_data
constexpr int kVerdictDelay = 16 * NUM_CH + 2 * NUM_CH + 52 - 34;

// stand-in engines: the transform's last row 992 cycles from its start at the latest, the pass
// and the forming at the lengths that the specification gives
constexpr int kFftLatency = 991;
constexpr int kPassCycles = 512 - 5 * NUM_CH + 8;
constexpr int kFormSlots =
    6 + (256 - 5 * NUM_CH / 2) + (256 / NUM_CH - 2) * (1 + 17 * NUM_CH / 4);
constexpr int kFormLatency = kFormSlots - 2;

// drop reasons, in the order the specification lists them
enum Reason { kGated, kBlind, kGap, kRestart, kEpoch, kReasons };
const char* const kReasonName[kReasons] = {"gated", "blind", "gap", "restart", "epoch"};

int64_t sat64(__int128 x, bool* sat) {
  const __int128 hi = INT64_MAX;
  const __int128 lo = INT64_MIN;
  if (x > hi) {
    *sat = true;
    return INT64_MAX;
  }
  if (x < lo) {
    *sat = true;
    return INT64_MIN;
  }
  return static_cast<int64_t>(x);
}

// sh(x, k) of the loop notation
__int128 sh(int64_t x, int k) {
  if (k >= 0) return static_cast<__int128>(x) >> k;
  return static_cast<__int128>(x) * (static_cast<__int128>(1) << -k);
}

struct Config {
  std::vector<int> win_log2 = {16};
  double bad_word = 0;
  double bypass_word = 0;
  double ovr_word = 0;
  double quiet_sub = 0;  // per sub-block of 8 word slots
  double blind = 0;
  double ineligible = 0;
  double restart = 0;
  double cold_flip = 0;
  // extra verdict delay drawn per window, so that completions can fall before a verdict
  int verdict_extra = 0;
  std::vector<int> est_log2 = {2};
  int cold_log2 = 1;
  bool big = false;
  int pass_min = kPassCycles;
  int pass_max = kPassCycles;
  long cycles = 400000;
};

// inputs of one word slot and the engines' state in that cycle
struct Slot {
  bool wstart = false;
  uint16_t s[kLanes] = {};
  bool accept = true;  // not invalid-gated
  bool bypass = false;
  bool ovr = false;
  bool quiet = false;
  bool restart = false;
  bool blk_verdict = false;
  bool blk_pass = true;
  bool verdict = false;
  bool eligible = false;
  int est_log2 = 0;
  int cold_log2 = 0;
  bool cold = false;
  bool fft_busy = false;
  bool xspec_busy = false;
  bool xspec_done = false;
  int64_t sums[kN] = {};
  int exp = 0;
  bool forming = false;
  bool rd_en = false;
  int rd_mode = 0;
  int rd_sel = 0;
};

struct Block {
  bool valid = false;
  bool bad = false;
  bool judged = false;
  bool blind = false;
  bool passed = false;
  bool restart = false;
  bool epoch = false;
};

// the rules of the Timeline, Folding and Epochs sections, one word slot per call
class Reference {
 public:
  // registered outputs expected after the clock edge
  bool cap_we = false;
  int cap_addr = 0;
  uint16_t cap_data[kLanes] = {};
  bool fft_start = false;
  bool xspec_start = false;
  bool wr_buf = false;
  bool rd_buf = false;
  bool p_add = false;
  bool form = false;
  uint64_t rd_data = 0;
  uint32_t epoch_count = 0;
  uint32_t drops = 0;
  std::set<long> sat_cycles;

  // statistics of the case
  long reasons[kReasons] = {};
  long used_total = 0;
  long folded_total = 0;
  long captures = 0;
  long off_grid_captures = 0;
  uint32_t first_count_max = 0;
  long paused_starts = 0;
  long period_starts = 0;
  long paused_captures = 0;
  long loop_epochs = 0;
  long first_epoch_end = -1;
  long sat_blocks = 0;
  long quiet_only_words = 0;

  uint32_t used() const { return first_ ? first_cnt_ : epoch_cnt_; }
  bool first() const { return first_; }
  int64_t epoch_sum(int i) const { return epoch_[i]; }

  // the epoch-end flag to the loop, valid in the verdict cycle
  bool epoch_end_loop(const Slot& in) const {
    const int log2 = in.cold ? in.cold_log2 : in.est_log2;
    const uint64_t after = static_cast<uint64_t>(epoch_base()) + win_cnt_;
    return in.verdict && in.eligible && !first_ && (after >> log2) != 0;
  }

  void step(const Slot& in, long cycle) {
    const bool live = started_ || in.wstart;
    const long slot = started_ ? slot_ + 1 : 0;
    // count and period from the capture slot, 512 slots into every period of the counter
    const long rel = slot - kCaptureCount + 4 * kPeriod;
    const int count = static_cast<int>(rel % kPeriod);
    const int period = static_cast<int>((rel / kPeriod) % 4);
    const bool window_end = in.wstart && started_;
    const bool restart = in.restart && live;
    const bool ok = in.accept && !in.bypass && !in.ovr && !in.quiet;
    const bool period_start = live && count == 0;
    const bool first_end = first_ && first_cnt_ >= kFirstBlocks;
    const bool loop_end = epoch_end_loop(in);
    const bool epoch_end = (in.verdict && first_end) || loop_end;
    // no capture and no pass from an epoch end until the weights are formed
    const bool paused = form_pending_ || form || in.forming || epoch_end;
    const bool cap_start = period_start && !paused;
    const bool cap_now = period_start ? cap_start : (cap_on_ && count < kCapWords);
    const bool form_go = form_pending_ && !in.xspec_busy && !pass_run_ && !in.forming && !form;

    // read port, from the sums before this cycle's changes
    if (in.rd_en) rd_data = static_cast<uint64_t>(epoch_[in.rd_mode * kSums + in.rd_sel]);

    // completion
    const int done_ent = (period - kCompletePeriods) & 3;
    if (live && count == kCompleteCount && blocks_[done_ent].valid) {
      const Block& b = blocks_[done_ent];
      int reason = -1;
      if (b.bad) {
        reason = kGated;
      } else if (!b.judged || b.blind) {
        reason = kBlind;
      } else if (verdict_due_ || window_end) {
        reason = kGap;
      } else if (b.restart || restart) {
        reason = kRestart;
      } else if (b.epoch || !b.passed) {
        reason = kEpoch;
      }
      blocks_[done_ent].valid = false;
      if (reason >= 0) {
        ++reasons[reason];
        if (drops != UINT32_MAX) ++drops;
      } else {
        ++used_total;
        if (!first_) fold_block(cycle);
      }
    }

    // the xspec pass that ends in this cycle
    if (in.xspec_done) {
      blocks_[pass_ent_].passed = true;
      std::copy(in.sums, in.sums + kN, held_);
      held_exp_ = in.exp;
      if (first_ && p_add && first_cnt_ < 65535) ++first_cnt_;
      if (first_) first_count_max = std::max(first_count_max, first_cnt_);
    }

    // pass start of the block captured one period earlier
    const int pass_ent = (period - 1) & 3;
    const bool pass_start = period_start && blocks_[pass_ent].valid && !paused;
    if (period_start && blocks_[pass_ent].valid && paused) ++paused_starts;
    // the pass starts two slots after its decision, on the buffer of the block's period
    xspec_start = pass_go_;
    if (pass_go_) rd_buf = (pass_ent_ & 1) != 0;
    pass_go_ = pass_start;
    if (pass_start) {
      const Block& b = blocks_[pass_ent];
      pass_run_ = true;
      pass_ent_ = pass_ent;
      p_add = !b.bad && b.judged && !b.blind;
    } else if (in.xspec_done) {
      pass_run_ = false;
    }

    // restart, every block captured before this slot is dropped
    if (restart) {
      for (auto& b : blocks_) b.restart = true;
      std::fill(win_, win_ + kN, 0);
      std::fill(epoch_, epoch_ + kN, 0);
      win_cnt_ = 0;
      epoch_cnt_ = 0;
      clear_pending_ = false;
      sat_cycles.erase(sat_cycles.upper_bound(cycle), sat_cycles.end());
    }

    // words of the capture
    if (live && cap_now && !cap_start) blocks_[period].bad |= !ok;
    if (live && cap_now && in.quiet && in.accept && !in.bypass && !in.ovr) ++quiet_only_words;

    // qualifier block of the capture
    if (cap_start) {
      qual_wait_ = true;
      qual_ended_ = false;
      qual_ent_ = period;
    } else if (qual_ended_ && in.blk_verdict) {
      blocks_[qual_ent_].judged = true;
      blocks_[qual_ent_].blind = !in.blk_pass;
      qual_wait_ = false;
      qual_ended_ = false;
    } else if (qual_wait_ && live && count == kQualWords - 1) {
      qual_ended_ = true;
    }

    if (period_start) {
      ++period_starts;
      if (paused) ++paused_captures;
    }
    if (cap_start) {
      blocks_[period] = Block();
      blocks_[period].valid = true;
      blocks_[period].bad = !ok;
      ++captures;
      if (slot % kPeriod != kCaptureCount) ++off_grid_captures;
    }
    if (epoch_end || form_go) {
      for (auto& b : blocks_) b.epoch = true;
    }

    // window verdict
    if (in.verdict && !restart) {
      bool sat = false;
      for (int i = 0; i < kN; ++i) {
        const int64_t base = clear_pending_ ? 0 : epoch_[i];
        epoch_[i] = in.eligible ? sat64(static_cast<__int128>(base) + win_[i], &sat) : base;
        win_[i] = 0;
      }
      if (sat) sat_cycles.insert(cycle + 1);
      // the count of an ended epoch stays readable until the next verdict
      const uint32_t base = epoch_base();
      clear_pending_ = loop_end;
      epoch_cnt_ = in.eligible ? std::min<uint32_t>(65535, base + win_cnt_) : base;
      win_cnt_ = 0;
      if (first_end) {
        first_ = false;
        first_epoch_end = cycle;
      }
    }
    if (loop_end) ++loop_epochs;
    if (epoch_end) ++epoch_count;

    // verdict bookkeeping of the window
    if (window_end) {
      verdict_due_ = true;
    } else if (in.verdict) {
      verdict_due_ = false;
    }

    // weight forming
    form = form_go;
    if (epoch_end) {
      form_pending_ = true;
    } else if (form_go) {
      form_pending_ = false;
    }

    // capture outputs
    fft_start = live && cap_on_ && count == kCapWords;
    if (fft_start) wr_buf = (period & 1) != 0;
    cap_we = live && cap_now;
    cap_addr = count % kCapWords;
    std::copy(in.s, in.s + kLanes, cap_data);
    cap_on_ = live && cap_now;

    if (live) {
      started_ = true;
      slot_ = slot;
    }
  }

 private:
  uint32_t epoch_base() const { return clear_pending_ ? 0 : epoch_cnt_; }

  // x_win += sh(x_blk, 16 - 2E), one saturation pulse per saturating sum
  void fold_block(long cycle) {
    bool any = false;
    for (int i = 0; i < kN; ++i) {
      bool sat = false;
      __int128 scaled = sh(held_[i], 16 - 2 * held_exp_);
      win_[i] = sat64(static_cast<__int128>(win_[i]) + scaled, &sat);
      if (sat) sat_cycles.insert(cycle + 4 + i);
      any |= sat;
    }
    if (any) ++sat_blocks;
    ++win_cnt_;
    ++folded_total;
  }

  bool started_ = false;
  long slot_ = 0;
  Block blocks_[4];
  bool cap_on_ = false;
  bool qual_wait_ = false;
  bool qual_ended_ = false;
  int qual_ent_ = 0;
  bool pass_run_ = false;
  bool pass_go_ = false;
  int pass_ent_ = 0;
  bool form_pending_ = false;
  bool verdict_due_ = false;
  bool first_ = true;
  uint32_t first_cnt_ = 0;
  uint32_t win_cnt_ = 0;
  uint32_t epoch_cnt_ = 0;
  bool clear_pending_ = false;
  int64_t win_[kN] = {};
  int64_t epoch_[kN] = {};
  int64_t held_[kN] = {};
  int held_exp_ = 0;
};

struct Pending {
  long cycle;
  bool window;
  bool value;
};

class Bench : public UnitBench<Vtic_est_ctrl> {
 public:
  explicit Bench(uint32_t seed) : UnitBench(seed) {}

  // one case from reset, returns whether every check held
  bool run_case(const std::string& name, const Config& cfg,
                const std::function<bool(Bench&, const Reference&)>& expect) {
    open_case(name);
    cfg_ = cfg;
    ref_ = Reference();
    events_.clear();
    in_ = Slot();
    fft_from_ = fft_until_ = xspec_from_ = xspec_done_at_ = form_from_ = form_until_ = -1;
    xspec_until_ = -1;
    win_left_ = 0;
    first_window_ = true;
    est_log2_ = cfg.est_log2[0];
    cold_ = false;
    pass_count_ = 0;
    dut_->i_rst_n = 0;
    drive();
    for (int i = 0; i < 4; ++i) edge();
    dut_->i_rst_n = 1;

    // a few idle slots before the first window
    for (long c = 0; c < cfg.cycles && errors_ < 8; ++c) {
      cycle_ = c;
      make_slot(c, c >= 5);
      drive();
      dut_->eval();
      const bool epoch_end = ref_.epoch_end_loop(in_);
      if (static_cast<bool>(dut_->o_epoch_end) != epoch_end) {
        error("o_epoch_end %d, expected %d", dut_->o_epoch_end, epoch_end);
      }
      if (dut_->o_epoch_end) ++epoch_ends_seen_;
      ref_.step(in_, c);
      edge();
      check(c);
      engines(c);
    }
    if (errors_ == 0) expect(*this, ref_);
    const bool ok = errors_ == 0;
    std::printf("%s %s captures %ld used %ld folded %ld drops %u [", ok ? "PASS" : "FAIL",
                case_name().c_str(), ref_.captures, ref_.used_total, ref_.folded_total,
                ref_.drops);
    for (int r = 0; r < kReasons; ++r) {
      std::printf("%s%s %ld", r ? ", " : "", kReasonName[r], ref_.reasons[r]);
    }
    std::printf("] epochs %u loop %ld sat %ld\n", ref_.epoch_count, ref_.loop_epochs,
                ref_.sat_blocks);
    return ok;
  }

  void need(bool cond, const char* what) {
    if (!cond) error("case expectation failed: %s", what);
  }

 private:
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  int64_t random_sum(int width) {
    if (cfg_.big) {
      const int64_t top = (int64_t{1} << (width - 1)) - 1;
      const int64_t v = top - std::uniform_int_distribution<int64_t>(0, 1000)(rng_);
      return chance(0.5) ? v : -v - 1;
    }
    const int bits = uniform(1, 30);
    const int64_t lim = int64_t{1} << bits;
    return std::uniform_int_distribution<int64_t>(-lim, lim - 1)(rng_);
  }

  // stream, qualifier and verdict inputs of cycle c
  void make_slot(long c, bool streaming) {
    Slot next;
    next.est_log2 = est_log2_;
    next.cold_log2 = cfg_.cold_log2;
    if (streaming) {
      if (win_left_ == 0) {
        const int log2 = cfg_.win_log2[uniform(0, static_cast<int>(cfg_.win_log2.size()) - 1)];
        win_left_ = (1L << log2) * NUM_CH / 16;
        next.wstart = true;
        win_pos_ = 0;
        if (!first_window_) {
          const int delay = kVerdictDelay + uniform(0, cfg_.verdict_extra);
          events_.push_back({c + delay, true, !chance(cfg_.ineligible)});
          next.restart = chance(cfg_.restart);
          if (chance(cfg_.cold_flip)) cold_ = !cold_;
          est_log2_ = cfg_.est_log2[uniform(0, static_cast<int>(cfg_.est_log2.size()) - 1)];
          next.est_log2 = est_log2_;
        }
        first_window_ = false;
      }
      --win_left_;
      for (auto& s : next.s) s = static_cast<uint16_t>(uniform(0, (1 << kSW) - 1));
      next.accept = !chance(cfg_.bad_word);
      next.bypass = chance(cfg_.bypass_word);
      next.ovr = chance(cfg_.ovr_word);
      // no draw without quiet sub-blocks, so the other cases keep their streams
      if (cfg_.quiet_sub > 0 && win_pos_ % 8 == 0) quiet_ = chance(cfg_.quiet_sub);
      next.quiet = quiet_;
      if (win_pos_ % kQualWords == kQualWords - 1) {
        const int delay = uniform(6, std::min(50, kQualWords - 14));
        events_.push_back({c + delay, false, !chance(cfg_.blind)});
      }
      ++win_pos_;
    }
    next.cold = cold_;
    for (auto it = events_.begin(); it != events_.end();) {
      if (it->cycle == c) {
        if (it->window) {
          next.verdict = true;
          next.eligible = it->value;
        } else {
          next.blk_verdict = true;
          next.blk_pass = it->value;
        }
        it = events_.erase(it);
      } else {
        ++it;
      }
    }

    // engines as the ctrl sees them in this cycle
    next.fft_busy = c >= fft_from_ && c <= fft_until_;
    next.xspec_busy = c >= xspec_from_ && c <= xspec_until_;
    next.xspec_done = c == xspec_done_at_;
    next.forming = c >= form_from_ && c <= form_until_;
    if (next.xspec_done) {
      for (int m = 0; m < kModes; ++m) {
        for (int s = 0; s < kSums; ++s) sums_[m * kSums + s] = random_sum(kBlkW[s]);
      }
      exp_ = cfg_.big ? uniform(14, 18) : uniform(0, 10);
      sums_valid_ = true;
    }
    std::copy(sums_, sums_ + kN, next.sums);
    next.exp = exp_;

    next.rd_en = chance(0.7);
    next.rd_mode = uniform(0, kModes - 1);
    next.rd_sel = uniform(0, kSums - 1);
    in_ = next;
  }

  void drive() {
    dut_->i_wstart = in_.wstart;
    for (int l = 0; l < kLanes; ++l) put_bits(dut_->i_s, l * kSW, kSW, in_.s[l]);
    dut_->i_accept = in_.accept;
    dut_->i_bypass = in_.bypass;
    dut_->i_ovr = in_.ovr;
    dut_->i_quiet = in_.quiet;
    dut_->i_restart = in_.restart;
    dut_->i_blk_verdict_valid = in_.blk_verdict;
    dut_->i_blk_pass = in_.blk_pass;
    dut_->i_verdict_valid = in_.verdict;
    dut_->i_eligible = in_.eligible;
    dut_->i_est_log2 = in_.est_log2;
    dut_->i_est_cold_log2 = in_.cold_log2;
    dut_->i_cold = in_.cold;
    dut_->i_fft_busy = in_.fft_busy;
    dut_->i_xspec_busy = in_.xspec_busy;
    dut_->i_xspec_done = in_.xspec_done;
    for (int i = 0; i < kN; ++i) {
      put_bits(dut_->i_xspec_sum, i * kBlkPortW, kBlkPortW, static_cast<uint64_t>(in_.sums[i]));
    }
    dut_->i_xspec_exp = in_.exp;
    dut_->i_forming = in_.forming;
    dut_->i_rd_en = in_.rd_en;
    dut_->i_rd_mode = in_.rd_mode;
    dut_->i_rd_sel = in_.rd_sel;
  }

  void edge() {
    dut_->i_clk = 1;
    dut_->eval();
    dut_->i_clk = 0;
    dut_->eval();
  }

  void check(long c) {
    const Reference& r = ref_;
    if (static_cast<bool>(dut_->o_cap_we) != r.cap_we) {
      error("o_cap_we %d, expected %d", dut_->o_cap_we, r.cap_we);
    } else if (r.cap_we) {
      if (static_cast<int>(dut_->o_cap_addr) != r.cap_addr) {
        error("o_cap_addr %d, expected %d", dut_->o_cap_addr, r.cap_addr);
      }
      for (int l = 0; l < kLanes; ++l) {
        if (get_bits(dut_->o_cap_data, l * kSW, kSW) != r.cap_data[l]) {
          error("o_cap_data lane %d differs", l);
          break;
        }
      }
    }
    if (static_cast<bool>(dut_->o_fft_start) != r.fft_start) {
      error("o_fft_start %d, expected %d", dut_->o_fft_start, r.fft_start);
    }
    if (static_cast<bool>(dut_->o_xspec_start) != r.xspec_start) {
      error("o_xspec_start %d, expected %d", dut_->o_xspec_start, r.xspec_start);
    }
    if (r.xspec_start && static_cast<bool>(dut_->o_xspec_wr_buf) != r.wr_buf) {
      error("o_xspec_wr_buf %d at the pass start, expected %d", dut_->o_xspec_wr_buf, r.wr_buf);
    }
    if (r.xspec_start && static_cast<bool>(dut_->o_xspec_rd_buf) != r.rd_buf) {
      error("o_xspec_rd_buf %d at the pass start, expected %d", dut_->o_xspec_rd_buf, r.rd_buf);
    }
    if (r.fft_start && static_cast<bool>(dut_->o_xspec_wr_buf) != r.wr_buf) {
      error("o_xspec_wr_buf %d at the transform start, expected %d", dut_->o_xspec_wr_buf,
            r.wr_buf);
    }
    if (c >= xspec_from_ && c <= xspec_until_ &&
        static_cast<bool>(dut_->o_p_add) != r.p_add) {
      error("o_p_add %d in the pass, expected %d", dut_->o_p_add, r.p_add);
    }
    if (static_cast<bool>(dut_->o_form) != r.form) {
      error("o_form %d, expected %d", dut_->o_form, r.form);
    }
    if (dut_->o_rd_data != r.rd_data) {
      error("o_rd_data %ld, expected %ld", static_cast<long>(dut_->o_rd_data),
            static_cast<long>(r.rd_data));
    }
    if (dut_->o_epoch_count != (r.epoch_count & 0xffff)) {
      error("o_epoch_count %u, expected %u", dut_->o_epoch_count, r.epoch_count);
    }
    if (dut_->o_used != (r.used() & 0xffff)) {
      error("o_used %u, expected %u", dut_->o_used, r.used());
    }
    if (dut_->o_drop != r.drops) error("o_drop %u, expected %u", dut_->o_drop, r.drops);
    const bool sat = r.sat_cycles.count(c + 1) != 0;
    if (static_cast<bool>(dut_->o_sat) != sat) error("o_sat %d, expected %d", dut_->o_sat, sat);
  }

  // stand-ins react to the outputs after the edge, seen as inputs from the next cycle
  void engines(long c) {
    if (dut_->o_fft_start) {
      fft_from_ = c + 2;
      fft_until_ = c + 1 + kFftLatency;
    }
    if (dut_->o_xspec_start) {
      const int length = uniform(cfg_.pass_min, cfg_.pass_max);
      xspec_from_ = c + 2;
      xspec_until_ = c + 1 + length;
      xspec_done_at_ = c + 1 + length;
      ++pass_count_;
    }
    if (dut_->o_xspec_start && sums_valid_) {
      // the sums are only held until the next start
      for (auto& v : sums_) {
        v = static_cast<int64_t>(std::uniform_int_distribution<uint64_t>()(rng_));
        v = sign_extend(static_cast<uint64_t>(v), kBlkPortW);
      }
      sums_valid_ = false;
    }
    if (dut_->o_form) {
      form_from_ = c + 2;
      form_until_ = c + 1 + kFormLatency;
    }
  }

  Config cfg_;
  Reference ref_;
  Slot in_;
  std::vector<Pending> events_;
  long fft_from_ = -1;
  long fft_until_ = -1;
  long form_from_ = -1;
  long xspec_from_ = -1;
  long xspec_until_ = -1;
  long xspec_done_at_ = -1;
  long form_until_ = -1;
  long win_left_ = 0;
  long win_pos_ = 0;
  bool quiet_ = false;
  bool first_window_ = true;
  int est_log2_ = 2;
  bool cold_ = false;
  long pass_count_ = 0;
  long epoch_ends_seen_ = 0;
  int64_t sums_[kN] = {};
  int exp_ = 0;
  bool sums_valid_ = false;
};

using Case = std::function<bool(Bench&)>;

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench(static_cast<uint32_t>(seed_plusarg()));

  std::vector<Case> cases;

  cases.push_back([](Bench& b) {
    Config cfg;
    return b.run_case("clean_long_windows", cfg, [](Bench& t, const Reference& r) {
      t.need(r.first_epoch_end >= 0, "the first epoch ends");
      t.need(r.loop_epochs >= 3, "later epochs end and reach the loop");
      t.need(r.captures > 0 && r.off_grid_captures == 0, "captures start at slot count 512");
      t.need(r.first_count_max > 16, "blocks added to P after the 16th are counted");
      t.need(r.drops == r.reasons[kGap] + r.reasons[kEpoch], "only gap and epoch drops");
      t.need(r.folded_total > 0, "blocks are folded");
      t.need(r.captures + r.paused_captures == r.period_starts,
             "a capture at every slot count 512 outside the pause");
      t.need(r.paused_captures < r.period_starts / 4, "captures at one block per 1,024 slots");
      return true;
    });
  });

  cases.push_back([](Bench& b) {
    Config cfg;
    cfg.bad_word = 1.0 / 60;
    return b.run_case("gated_words", cfg, [](Bench& t, const Reference& r) {
      t.need(r.reasons[kGated] > 0, "blocks dropped for an invalid-gated word");
      t.need(r.used_total > 0, "blocks used");
      return true;
    });
  });

  cases.push_back([](Bench& b) {
    Config cfg;
    cfg.bypass_word = 1.0 / 200;
    cfg.ovr_word = 1.0 / 200;
    return b.run_case("bypass_and_overrange_words", cfg, [](Bench& t, const Reference& r) {
      t.need(r.reasons[kGated] > 0, "blocks dropped for a bypass or overranged word");
      return true;
    });
  });

  cases.push_back([](Bench& b) {
    Config cfg;
    cfg.quiet_sub = 1.0 / 40;
    return b.run_case("quiet_sub_blocks", cfg, [](Bench& t, const Reference& r) {
      t.need(r.quiet_only_words > 0, "capture words refused for a quiet sub-block alone");
      t.need(r.reasons[kGated] > 0, "blocks dropped for a quiet sub-block");
      t.need(r.used_total > 0, "blocks used");
      return true;
    });
  });

  cases.push_back([](Bench& b) {
    Config cfg;
    cfg.blind = 0.3;
    return b.run_case("blind_blocks", cfg, [](Bench& t, const Reference& r) {
      t.need(r.reasons[kBlind] > 0, "blocks dropped for a blind qualifier block");
      t.need(r.first_epoch_end >= 0, "the first epoch ends on blocks added to P");
      return true;
    });
  });

  cases.push_back([](Bench& b) {
    Config cfg;
    cfg.win_log2 = {12};
    cfg.ineligible = 0.2;
    cfg.verdict_extra = 600;
    return b.run_case("short_windows", cfg, [](Bench& t, const Reference& r) {
      t.need(r.reasons[kGap] > 0, "completions between a window end and its verdict");
      t.need(r.first_epoch_end >= 0, "the first epoch ends");
      t.need(r.loop_epochs > 0, "later epochs end");
      return true;
    });
  });

  cases.push_back([](Bench& b) {
    Config cfg;
    cfg.win_log2 = {12, 13, 14, 15};
    cfg.restart = 0.3;
    return b.run_case("restarts", cfg, [](Bench& t, const Reference& r) {
      t.need(r.reasons[kRestart] > 0, "blocks dropped at a restart");
      return true;
    });
  });

  cases.push_back([](Bench& b) {
    Config cfg;
    cfg.est_log2 = {0, 1};
    cfg.cold_log2 = 0;
    cfg.cold_flip = 0.3;
    cfg.win_log2 = {13, 14, 15};
    return b.run_case("short_epochs", cfg, [](Bench& t, const Reference& r) {
      t.need(r.reasons[kEpoch] > 0, "blocks in flight dropped at epoch ends");
      t.need(r.loop_epochs >= 3, "several epochs end");
      t.need(r.paused_starts > 0, "passes held while weights are formed");
      return true;
    });
  });

  cases.push_back([](Bench& b) {
    Config cfg;
    cfg.est_log2 = {6, 7};
    cfg.cold_log2 = 2;
    cfg.cold_flip = 0.5;
    cfg.win_log2 = {NUM_CH == 16 ? 16 : 18};
    cfg.cycles = 600000;
    return b.run_case("long_epochs_cold_flag", cfg, [](Bench& t, const Reference& r) {
      t.need(r.loop_epochs > 0, "epochs end");
      return true;
    });
  });

  cases.push_back([](Bench& b) {
    Config cfg;
    cfg.big = true;
    cfg.est_log2 = {1};
    return b.run_case("saturation", cfg, [](Bench& t, const Reference& r) {
      t.need(r.sat_blocks > 0, "block folds saturate");
      return true;
    });
  });

  cases.push_back([](Bench& b) {
    Config cfg;
    cfg.win_log2 = {12, 13, 14, 16};
    cfg.bad_word = 1.0 / 500;
    cfg.bypass_word = 1.0 / 3000;
    cfg.ovr_word = 1.0 / 3000;
    cfg.blind = 0.1;
    cfg.ineligible = 0.2;
    cfg.restart = 0.1;
    cfg.cold_flip = 0.2;
    cfg.est_log2 = {0, 1, 2, 3};
    cfg.verdict_extra = 600;
    cfg.pass_min = kPassCycles;
    cfg.pass_max = 1000;
    cfg.cycles = 800000;
    return b.run_case("mixed", cfg, [](Bench& t, const Reference& r) {
      for (int reason = 0; reason < kReasons; ++reason) {
        t.need(r.reasons[reason] > 0, kReasonName[reason]);
      }
      return true;
    });
  });

  return run_cases(bench, cases);
}
