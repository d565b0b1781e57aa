#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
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
constexpr int kSWords = (kLanes * kSW + 31) / 32;
constexpr uint32_t kSTopMask = (1u << (kLanes * kSW % 32)) - 1;

// beat values in the order of est_beat_blk_t and of the fold: pre, pim, q, tre, tim, tq
constexpr int kBeats = 6;
constexpr int kBeatW[kBeats] = {31, 31, 30, 45, 45, 44};
constexpr bool kBeatSigned[kBeats] = {true, true, false, true, true, false};
constexpr int kBeatLsb[kBeats] = {0, 31, 62, 92, 137, 182};
constexpr int kBeatValidBit = 226;
constexpr const char* kBeatName[kBeats] = {"BPre", "BPim", "BQ", "BTre", "BTim", "BTq"};
constexpr int kBeatTre = 3;
constexpr int kBeatTim = 4;
constexpr int kBeatTq = 5;
constexpr int kBeatExpMax = 3;
constexpr uint32_t kCountMax = 65535;

// read selectors: the seven sums of a mode, the beat sums but tq, the beat count, tq
constexpr int kSelCount = 12;
constexpr int kSels = 14;
constexpr int kBeatSel[kBeats] = {7, 8, 9, 10, 11, 13};

// timeline of the specification, in word slots
constexpr int kPeriod = 1024;
constexpr int kCaptureBase = 512;
constexpr int kOffsetStep = 8;
constexpr int kOffsetMask = 31;
constexpr uint32_t kLfsrTaps = 0xB400;
constexpr int kLfsrSteps = 8;
constexpr int kCapWords = 32;
constexpr int kPassSlots = 1024;
constexpr int kComplete = COMPLETE_SLOTS;
constexpr int kQualWords = 16 * NUM_CH;
constexpr int kFirstBlocks = 16;

// window start on the statistics stream to its verdict, V less the 34 cycles from i_data
constexpr int kVerdictDelay = 16 * NUM_CH + 2 * NUM_CH + 52 - 34;

// stand-in engines: the transform busy until 755 slots after its capture start, the pass and
// the forming at the lengths that the specification gives
constexpr int kFftLatency = 722;
constexpr int kPassCycles = 512 - 5 * NUM_CH + 8;
constexpr int kFormSlots =
    6 + (256 - 5 * NUM_CH / 2) + (256 / NUM_CH - 2) * (1 + 17 * NUM_CH / 4) + 48;
constexpr int kFormLatency = kFormSlots - 2;

// drop reasons, in the order the specification lists them
enum Reason { kGated, kBlind, kGap, kRestart, kEpoch, kReasons };
const char* const kReasonName[kReasons] = {"gated", "blind", "gap", "restart", "epoch"};

uint32_t lfsr_advance(uint32_t lf) {
  for (int i = 0; i < kLfsrSteps; ++i) lf = (lf >> 1) ^ ((lf & 1u) ? kLfsrTaps : 0u);
  return lf;
}

int offset_slot(uint32_t lf) { return kCaptureBase + kOffsetStep * static_cast<int>(lf & kOffsetMask); }

// a = 512 + 8 lf[4:0], a0 = a - (a mod 16 M), o = min(a, a0 + 16 M - 32)
int capture_count(uint32_t lf) {
  const int a = offset_slot(lf);
  const int a0 = a - a % kQualWords;
  return std::min(a, a0 + kQualWords - kCapWords);
}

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

// word-wide field access, the wide ports change every cycle
template <std::size_t W>
void put_field(VlWide<W>& sig, int lsb, int width, uint64_t value) {
  for (int done = 0; done < width;) {
    const int bit = lsb + done;
    const int offset = bit % 32;
    const int take = std::min(32 - offset, width - done);
    const uint32_t mask = (take == 32 ? 0xffffffffu : ((1u << take) - 1)) << offset;
    const uint32_t part = static_cast<uint32_t>(value >> done) << offset;
    sig[bit / 32] = (sig[bit / 32] & ~mask) | (part & mask);
    done += take;
  }
}

struct Config {
  std::vector<int> win_log2 = {16};
  // window lengths in periods, in order and the last one repeated; win_log2 when empty
  std::vector<long> win_periods;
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
  int exp_lo = 0;
  int exp_hi = 10;
  // share of blocks with beat values, near full-scale values, exponents 3 above Er once set
  double beat = 0;
  bool beat_big = false;
  bool beat_climb = false;
  int pass_min = kPassCycles;
  int pass_max = kPassCycles;
  long cycles = 400000;
};

struct Beat {
  bool valid = false;
  int64_t value[kBeats] = {};
};

// inputs of one word slot and the engines' state in that cycle
struct Slot {
  bool wstart = false;
  uint32_t s[kSWords] = {};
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
  Beat beat;
  bool forming = false;
  bool rd_en = false;
  int rd_mode = 0;
  int rd_sel = 0;
};

struct Block {
  long start = 0;
  bool bad = false;
  bool judged = false;
  bool blind = false;
  bool passed = false;
  bool restart = false;
  bool epoch = false;
};

// the rules of the Timeline, Folding, Epochs and Beat sections, one word slot per call
class Reference {
 public:
  // registered outputs expected after the clock edge
  bool cap_we = false;
  int cap_addr = 0;
  uint32_t cap_data[kSWords] = {};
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
  long clamped_captures = 0;
  uint32_t first_count_max = 0;
  long paused_starts = 0;
  long capture_slots = 0;
  long paused_captures = 0;
  long loop_epochs = 0;
  long first_epoch_end = -1;
  long sat_blocks = 0;
  long quiet_only_words = 0;

  long beat_taken[2 * kBeatExpMax + 1] = {};
  long beat_below = 0;
  long beat_above = 0;
  long ref_sets = 0;
  long ref_epoch_clears = 0;
  long ref_restart_clears = 0;
  long beat_windows_folded = 0;
  long beat_windows_discarded = 0;
  long beat_epoch_clears = 0;
  long beat_restart_clears = 0;
  long beat_add_sats = 0;
  long beat_fold_sats = 0;
  long beat_add_sat_by[kBeats] = {};
  long beat_fold_sat_by[kBeats] = {};
  long count_window_sats = 0;
  long count_epoch_sats = 0;

  uint32_t used() const { return first_ ? first_cnt_ : epoch_cnt_; }
  bool first() const { return first_; }
  bool ref_set() const { return ref_set_; }

  uint64_t read(int mode, int sel) const {
    if (sel < kSums) return static_cast<uint64_t>(epoch_[mode * kSums + sel]);
    if (sel == kSelCount) return beat_epoch_count_;
    for (int j = 0; j < kBeats; ++j) {
      if (sel == kBeatSel[j]) return static_cast<uint64_t>(beat_epoch_[j]);
    }
    return 0;
  }

  // the epoch-end flag to the loop, valid in the verdict cycle
  bool epoch_end_loop(const Slot& in) const {
    const int log2 = in.cold ? in.cold_log2 : in.est_log2;
    const uint64_t after = static_cast<uint64_t>(epoch_base()) + win_cnt_;
    return in.verdict && in.eligible && !first_ && (after >> log2) != 0;
  }

  void step(const Slot& in, long cycle) {
    const bool live = started_ || in.wstart;
    const long slot = started_ ? slot_ + 1 : 0;
    const int count = static_cast<int>(slot % kPeriod);
    // eight steps in the slot where the counter wraps to 0
    if (started_ && count == 0) lfsr_ = lfsr_advance(lfsr_);
    const bool window_end = in.wstart && started_;
    const bool restart = in.restart && live;
    const bool ok = in.accept && !in.bypass && !in.ovr && !in.quiet;
    const bool first_end = first_ && first_cnt_ >= kFirstBlocks;
    const bool loop_end = epoch_end_loop(in);
    const bool epoch_end = (in.verdict && first_end) || loop_end;
    // no capture and no pass from an epoch end until the weights are formed
    const bool paused = form_pending_ || form || in.forming || epoch_end;
    const bool cap_slot = live && count == capture_count(lfsr_);
    const bool cap_start = cap_slot && !paused;
    const bool cap_word = live && cap_from_ >= 0 && slot > cap_from_ && slot < cap_from_ + kCapWords;
    const bool form_go = form_pending_ && !in.xspec_busy && !pass_run_ && !in.forming && !form;

    // read port, from the sums before this cycle's changes
    if (in.rd_en) rd_data = read(in.rd_mode, in.rd_sel);

    // completion, a fixed 2,112 slots after the capture start
    Block* done = live ? find(slot - kComplete) : nullptr;
    if (done) {
      const Block b = *done;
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
      erase(b.start);
      if (reason >= 0) {
        ++reasons[reason];
        if (drops != UINT32_MAX) ++drops;
      } else {
        ++used_total;
        if (held_beat_.valid && !ref_set_) {
          ref_set_ = true;
          ref_exp_ = held_exp_;
          ++ref_sets;
        }
        if (!first_) fold_block(cycle);
      }
    }

    // the xspec pass that ends in this cycle
    if (in.xspec_done) {
      if (Block* b = find(pass_from_)) b->passed = true;
      std::copy(in.sums, in.sums + kN, held_);
      held_exp_ = in.exp;
      held_beat_ = in.beat;
      if (first_ && p_add && first_cnt_ < 65535) ++first_cnt_;
      if (first_) first_count_max = std::max(first_count_max, first_cnt_);
    }

    // pass start, 1,024 slots after the capture start
    Block* pass = live ? find(slot - kPassSlots) : nullptr;
    const bool pass_start = pass && !paused;
    if (pass && paused) ++paused_starts;
    // the pass starts two slots after its decision, on the buffer of the block's period
    xspec_start = pass_go_;
    if (pass_go_) rd_buf = ((pass_from_ / kPeriod) & 1) != 0;
    pass_go_ = pass_start;
    if (pass_start) {
      pass_run_ = true;
      pass_from_ = pass->start;
      p_add = !pass->bad && pass->judged && !pass->blind;
    } else if (in.xspec_done) {
      pass_run_ = false;
    }

    // restart, every block captured before this slot is dropped
    if (restart) {
      for (auto& b : blocks_) b.restart = true;
      if (beat_state()) ++beat_restart_clears;
      if (ref_set_) ++ref_restart_clears;
      std::fill(win_, win_ + kN, 0);
      std::fill(epoch_, epoch_ + kN, 0);
      std::fill(beat_win_, beat_win_ + kBeats, 0);
      std::fill(beat_epoch_, beat_epoch_ + kBeats, 0);
      beat_win_count_ = 0;
      beat_epoch_count_ = 0;
      ref_set_ = false;
      win_cnt_ = 0;
      epoch_cnt_ = 0;
      clear_pending_ = false;
      sat_cycles.erase(sat_cycles.upper_bound(cycle), sat_cycles.end());
    }

    // words of the capture
    if (cap_word) find(cap_from_)->bad |= !ok;
    if ((cap_word || cap_start) && in.quiet && in.accept && !in.bypass && !in.ovr) {
      ++quiet_only_words;
    }

    // qualifier block of the capture
    if (cap_start) {
      qual_wait_ = true;
      qual_ended_ = false;
      qual_from_ = slot;
    } else if (qual_ended_ && in.blk_verdict) {
      if (Block* b = find(qual_from_)) {
        b->judged = true;
        b->blind = !in.blk_pass;
      }
      qual_wait_ = false;
      qual_ended_ = false;
    } else if (qual_wait_ && live && count % kQualWords == kQualWords - 1) {
      qual_ended_ = true;
    }

    if (cap_slot) {
      ++capture_slots;
      if (paused) ++paused_captures;
    }
    if (cap_start) {
      Block b;
      b.start = slot;
      b.bad = !ok;
      blocks_.push_back(b);
      cap_from_ = slot;
      ++captures;
      if (count != offset_slot(lfsr_)) ++clamped_captures;
    }
    if (epoch_end || form_go) {
      for (auto& b : blocks_) b.epoch = true;
    }

    // window verdict
    if (in.verdict && !restart) verdict(in, loop_end, first_end, epoch_end, cycle);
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
    fft_start = live && cap_from_ >= 0 && slot == cap_from_ + kCapWords;
    if (fft_start) wr_buf = ((cap_from_ / kPeriod) & 1) != 0;
    cap_we = cap_start || cap_word;
    if (cap_we) cap_addr = static_cast<int>(slot - cap_from_);
    std::copy(in.s, in.s + kSWords, cap_data);

    if (live) {
      started_ = true;
      slot_ = slot;
    }
  }

 private:
  uint32_t epoch_base() const { return clear_pending_ ? 0 : epoch_cnt_; }

  bool beat_state() const {
    bool any = beat_win_count_ != 0 || beat_epoch_count_ != 0;
    for (int j = 0; j < kBeats; ++j) any |= beat_win_[j] != 0 || beat_epoch_[j] != 0;
    return any;
  }

  Block* find(long start) {
    for (auto& b : blocks_) {
      if (b.start == start) return &b;
    }
    return nullptr;
  }

  void erase(long start) {
    blocks_.erase(std::remove_if(blocks_.begin(), blocks_.end(),
                                 [start](const Block& b) { return b.start == start; }),
                  blocks_.end());
  }

  void verdict(const Slot& in, bool loop_end, bool first_end, bool epoch_end, long cycle) {
    bool sat = false;
    for (int i = 0; i < kN; ++i) {
      const int64_t base = clear_pending_ ? 0 : epoch_[i];
      epoch_[i] = in.eligible ? sat64(static_cast<__int128>(base) + win_[i], &sat) : base;
      win_[i] = 0;
    }

    // beat sums and count follow the rules of U
    if (clear_pending_ && (beat_epoch_count_ != 0 || beat_epoch_[2] != 0)) ++beat_epoch_clears;
    if (beat_win_count_ != 0) {
      if (in.eligible) {
        ++beat_windows_folded;
      } else {
        ++beat_windows_discarded;
      }
    }
    bool beat_sat = false;
    for (int j = 0; j < kBeats; ++j) {
      bool sat_j = false;
      const int64_t base = clear_pending_ ? 0 : beat_epoch_[j];
      beat_epoch_[j] =
          in.eligible ? sat64(static_cast<__int128>(base) + beat_win_[j], &sat_j) : base;
      beat_win_[j] = 0;
      if (sat_j) ++beat_fold_sat_by[j];
      beat_sat |= sat_j;
    }
    const uint32_t count_base = clear_pending_ ? 0 : beat_epoch_count_;
    if (in.eligible) {
      const uint32_t total = count_base + beat_win_count_;
      if (total > kCountMax) ++count_epoch_sats;
      beat_epoch_count_ = std::min(kCountMax, total);
    } else {
      beat_epoch_count_ = count_base;
    }
    beat_win_count_ = 0;
    if (beat_sat) ++beat_fold_sats;
    if (sat || beat_sat) sat_cycles.insert(cycle + 1);

    if (epoch_end && ref_set_) ++ref_epoch_clears;
    if (epoch_end) ref_set_ = false;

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

  // x_win += sh(x_blk, 16 - 2E), one saturation pulse per saturating sum, then the beat sums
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

    if (!held_beat_.valid) return;
    const int de = held_exp_ - ref_exp_;
    if (de < -kBeatExpMax) {
      ++beat_below;
      return;
    }
    if (de > kBeatExpMax) {
      ++beat_above;
      return;
    }
    bool beat_any = false;
    for (int j = 0; j < kBeats; ++j) {
      bool sat = false;
      const int k = (j < 3 ? -2 : -4) * de;
      beat_win_[j] = sat64(static_cast<__int128>(beat_win_[j]) + sh(held_beat_.value[j], k), &sat);
      if (sat) {
        sat_cycles.insert(cycle + 4 + kN + j);
        ++beat_add_sat_by[j];
      }
      beat_any |= sat;
    }
    if (beat_any) ++beat_add_sats;
    if (beat_win_count_ == kCountMax) {
      ++count_window_sats;
    } else {
      ++beat_win_count_;
    }
    ++beat_taken[de + kBeatExpMax];
  }

  bool started_ = false;
  long slot_ = 0;
  uint32_t lfsr_ = 1;
  std::deque<Block> blocks_;
  long cap_from_ = -1;
  bool qual_wait_ = false;
  bool qual_ended_ = false;
  long qual_from_ = -1;
  bool pass_run_ = false;
  bool pass_go_ = false;
  long pass_from_ = -1;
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
  Beat held_beat_;
  bool ref_set_ = false;
  int ref_exp_ = 0;
  int64_t beat_win_[kBeats] = {};
  int64_t beat_epoch_[kBeats] = {};
  uint32_t beat_win_count_ = 0;
  uint32_t beat_epoch_count_ = 0;
};

// what the bench sees of the timeline at the ports, apart from the reference
struct Timeline {
  std::vector<int> capture_counts;  // capture slot of every period from reset
  uint32_t lfsr = 1;
  std::set<long> starts;
  std::set<int> counts;
  long captures = 0;
  long clamped = 0;
  long passes = 0;
  long timed_drops = 0;
  long pause_ends = 0;
  long next_after_pause = -1;

  int count_of(long period) {
    while (static_cast<long>(capture_counts.size()) <= period) {
      if (!capture_counts.empty()) lfsr = lfsr_advance(lfsr);
      capture_counts.push_back(capture_count(lfsr));
      lfsr_of.push_back(lfsr);
    }
    return capture_counts[period];
  }
  uint32_t lfsr_at(long period) {
    count_of(period);
    return lfsr_of[period];
  }

 private:
  std::vector<uint32_t> lfsr_of;
};

struct Pending {
  long cycle;
  bool window;
  bool value;
};

class Bench : public UnitBench<Vtic_est_ctrl> {
 public:
  explicit Bench(uint32_t seed) : UnitBench(seed) {}

  const Timeline& timeline() const { return line_; }
  long reads_nonzero(int sel) const { return reads_nonzero_[sel]; }
  long reads_count_max() const { return reads_count_max_; }

  // one case from reset, returns whether every check held
  bool run_case(const std::string& name, const Config& cfg,
                const std::function<bool(Bench&, const Reference&)>& expect) {
    open_case(name);
    cfg_ = cfg;
    ref_ = Reference();
    line_ = Timeline();
    events_.clear();
    in_ = Slot();
    fft_from_ = fft_until_ = xspec_from_ = xspec_done_at_ = form_from_ = form_until_ = -1;
    xspec_until_ = -1;
    win_left_ = 0;
    win_index_ = 0;
    first_window_ = true;
    first_cycle_ = -1;
    est_log2_ = cfg.est_log2[0];
    cold_ = false;
    last_drop_ = 0;
    quiet_ = false;
    std::fill(reads_nonzero_, reads_nonzero_ + kSels, 0);
    reads_count_max_ = 0;
    held_changed_ = true;
    dut_->i_rst_n = 0;
    drive();
    for (int i = 0; i < 4; ++i) {
      dut_->eval();
      edge();
    }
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
      ref_.step(in_, c);
      edge();
      check(c);
      watch(c);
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
    long taken = 0;
    for (long t : ref_.beat_taken) taken += t;
    std::printf("] epochs %u loop %ld sat %ld beat %ld excluded %ld offsets %zu clamped %ld\n",
                ref_.epoch_count, ref_.loop_epochs, ref_.sat_blocks, taken,
                ref_.beat_below + ref_.beat_above, line_.counts.size(), line_.clamped);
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

  // near full scale, pre, tre and tq up and pim and tim down, so that sums saturate both ways
  int64_t random_beat(int j) {
    const int w = kBeatW[j];
    const int magnitude_w = kBeatSigned[j] ? w - 1 : w;
    if (cfg_.beat_big) {
      const int64_t top = (int64_t{1} << magnitude_w) - 1;
      const int64_t v = top - std::uniform_int_distribution<int64_t>(0, 1000)(rng_);
      return (j == 1 || j == 4) ? -v - 1 : v;
    }
    const int64_t lim = int64_t{1} << uniform(1, magnitude_w);
    if (!kBeatSigned[j]) return std::uniform_int_distribution<int64_t>(0, lim - 1)(rng_);
    return std::uniform_int_distribution<int64_t>(-lim, lim - 1)(rng_);
  }

  long next_window_slots() {
    if (cfg_.win_periods.empty()) {
      const int log2 = cfg_.win_log2[uniform(0, static_cast<int>(cfg_.win_log2.size()) - 1)];
      return (1L << log2) * NUM_CH / 16;
    }
    const size_t i = std::min(win_index_++, cfg_.win_periods.size() - 1);
    return cfg_.win_periods[i] * kPeriod;
  }

  // stream, qualifier and verdict inputs of cycle c
  void make_slot(long c, bool streaming) {
    Slot next;
    next.est_log2 = est_log2_;
    next.cold_log2 = cfg_.cold_log2;
    if (streaming) {
      if (win_left_ == 0) {
        win_left_ = next_window_slots();
        next.wstart = true;
        win_pos_ = 0;
        if (!first_window_) {
          const int delay = kVerdictDelay + uniform(0, cfg_.verdict_extra);
          events_.push_back({c + delay, true, !chance(cfg_.ineligible)});
          next.restart = chance(cfg_.restart);
          if (chance(cfg_.cold_flip)) cold_ = !cold_;
          est_log2_ = cfg_.est_log2[uniform(0, static_cast<int>(cfg_.est_log2.size()) - 1)];
          next.est_log2 = est_log2_;
        } else {
          first_cycle_ = c;
        }
        first_window_ = false;
      }
      --win_left_;
      for (int w = 0; w < kSWords; ++w) next.s[w] = static_cast<uint32_t>(rng_());
      next.s[kSWords - 1] &= kSTopMask;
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
      if (cfg_.beat_climb) {
        exp_ = ref_.ref_set() ? cfg_.exp_lo + kBeatExpMax : cfg_.exp_lo;
      } else {
        exp_ = uniform(cfg_.exp_lo, cfg_.exp_hi);
      }
      beat_.valid = chance(cfg_.beat);
      for (int j = 0; j < kBeats; ++j) beat_.value[j] = random_beat(j);
      sums_valid_ = true;
      held_changed_ = true;
    }
    std::copy(sums_, sums_ + kN, next.sums);
    next.exp = exp_;
    next.beat = beat_;

    next.rd_en = chance(0.7);
    next.rd_mode = uniform(0, kModes - 1);
    next.rd_sel = uniform(0, kSels - 1);
    in_ = next;
  }

  void drive() {
    dut_->i_wstart = in_.wstart;
    for (int w = 0; w < kSWords; ++w) dut_->i_s[w] = in_.s[w];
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
    if (held_changed_) {
      for (int i = 0; i < kN; ++i) {
        put_field(dut_->i_xspec_sum, i * kBlkPortW, kBlkPortW,
                  static_cast<uint64_t>(in_.sums[i]));
      }
      for (int j = 0; j < kBeats; ++j) {
        put_field(dut_->i_xspec_beat, kBeatLsb[j], kBeatW[j],
                  static_cast<uint64_t>(in_.beat.value[j]));
      }
      put_field(dut_->i_xspec_beat, kBeatValidBit, 1, in_.beat.valid);
      held_changed_ = false;
    }
    dut_->i_xspec_exp = in_.exp;
    dut_->i_forming = in_.forming;
    dut_->i_rd_en = in_.rd_en;
    dut_->i_rd_mode = in_.rd_mode;
    dut_->i_rd_sel = in_.rd_sel;
  }

  // the falling edge is evaluated with the next cycle's inputs
  void edge() {
    dut_->i_clk = 1;
    dut_->eval();
    dut_->i_clk = 0;
  }

  void check(long c) {
    const Reference& r = ref_;
    if (static_cast<bool>(dut_->o_cap_we) != r.cap_we) {
      error("o_cap_we %d, expected %d", dut_->o_cap_we, r.cap_we);
    } else if (r.cap_we) {
      if (static_cast<int>(dut_->o_cap_addr) != r.cap_addr) {
        error("o_cap_addr %d, expected %d", dut_->o_cap_addr, r.cap_addr);
      }
      for (int w = 0; w < kSWords; ++w) {
        if (dut_->o_cap_data[w] != r.cap_data[w]) {
          error("o_cap_data word %d differs", w);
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
      error("o_rd_data %ld, expected %ld (selector %d)", static_cast<long>(dut_->o_rd_data),
            static_cast<long>(r.rd_data), in_.rd_sel);
    }
    if (in_.rd_en && dut_->o_rd_data != 0) ++reads_nonzero_[in_.rd_sel];
    if (in_.rd_en && in_.rd_sel == kSelCount && dut_->o_rd_data == kCountMax) {
      ++reads_count_max_;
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

  // capture slots, passes and drops at the ports against the capture starts seen there
  void watch(long c) {
    if (first_cycle_ < 0) return;
    const long slot = c - first_cycle_;
    if (dut_->o_cap_we && dut_->o_cap_addr == 0) {
      const long period = slot / kPeriod;
      const int count = static_cast<int>(slot % kPeriod);
      const int want = line_.count_of(period);
      if (count != want) {
        error("capture at count %d of period %ld, its capture slot is %d", count, period, want);
      }
      if (line_.next_after_pause >= 0) {
        if (slot != line_.next_after_pause) {
          error("first capture after the weights in slot %ld, expected %ld", slot,
                line_.next_after_pause);
        }
        ++line_.pause_ends;
        line_.next_after_pause = -1;
      }
      ++line_.captures;
      line_.counts.insert(count);
      if (count != offset_slot(line_.lfsr_at(period))) ++line_.clamped;
      line_.starts.insert(slot);
    }
    if (dut_->o_xspec_start) {
      if (line_.starts.count(slot - 1 - kPassSlots) == 0) {
        error("pass start with no capture %d slots before", kPassSlots);
      }
      ++line_.passes;
    }
    if (dut_->o_drop != last_drop_) {
      if (line_.starts.count(slot - kComplete) == 0) {
        error("drop with no capture %d slots before", kComplete);
      }
      ++line_.timed_drops;
      last_drop_ = dut_->o_drop;
    }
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
    }
    if (dut_->o_xspec_start && sums_valid_) {
      // the sums are only held until the next start
      for (auto& v : sums_) {
        v = sign_extend(std::uniform_int_distribution<uint64_t>()(rng_), kBlkPortW);
      }
      for (int j = 0; j < kBeats; ++j) {
        beat_.value[j] = static_cast<int64_t>(std::uniform_int_distribution<uint64_t>()(rng_));
      }
      beat_.valid = chance(0.5);
      sums_valid_ = false;
      held_changed_ = true;
    }
    if (dut_->o_form) {
      form_from_ = c + 2;
      form_until_ = c + 1 + kFormLatency;
      // captures resume at the first capture slot after the forming
      long slot = form_until_ + 1 - first_cycle_;
      while (slot % kPeriod != line_.count_of(slot / kPeriod)) ++slot;
      line_.next_after_pause = slot;
    }
  }

  Config cfg_;
  Reference ref_;
  Timeline line_;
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
  size_t win_index_ = 0;
  long win_pos_ = 0;
  long first_cycle_ = -1;
  bool quiet_ = false;
  bool first_window_ = true;
  int est_log2_ = 2;
  bool cold_ = false;
  uint32_t last_drop_ = 0;
  long reads_nonzero_[kSels] = {};
  long reads_count_max_ = 0;
  int64_t sums_[kN] = {};
  int exp_ = 0;
  Beat beat_;
  bool sums_valid_ = false;
  bool held_changed_ = true;
};

using Case = std::function<bool(Bench&)>;

// capture slots from reset, pass and completion timing, and the first capture after a pause
void expect_timeline(Bench& t, const Reference& r) {
  const Timeline& line = t.timeline();
  t.need(line.captures == r.captures && line.captures > 0, "captures seen at the ports");
  t.need(line.counts.size() >= 16, "capture slots spread over the offsets");
  t.need(line.clamped > 0 && line.clamped == r.clamped_captures,
         "captures moved back into their qualifier block");
  t.need(line.passes > 0, "passes 1,024 slots after their capture");
  t.need(line.timed_drops == static_cast<long>(r.drops), "every drop 2,112 slots after its capture");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench(static_cast<uint32_t>(seed_plusarg()));

  std::vector<Case> cases;

  cases.push_back([](Bench& b) {
    Config cfg;
    cfg.beat = 0.5;
    return b.run_case("clean_long_windows", cfg, [](Bench& t, const Reference& r) {
      expect_timeline(t, r);
      t.need(r.first_epoch_end >= 0, "the first epoch ends");
      t.need(r.loop_epochs >= 3, "later epochs end and reach the loop");
      t.need(t.timeline().pause_ends >= 3, "captures resume at their slot after the weights");
      t.need(r.first_count_max > 16, "blocks added to P after the 16th are counted");
      t.need(r.drops == r.reasons[kGap] + r.reasons[kEpoch], "only gap and epoch drops");
      t.need(r.folded_total > 0, "blocks are folded");
      t.need(r.captures + r.paused_captures == r.capture_slots,
             "a capture at every capture slot outside the pause");
      t.need(r.paused_captures < r.capture_slots / 4, "captures at one block per period");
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
    cfg.beat = 0.5;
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
    cfg.beat = 0.7;
    return b.run_case("restarts", cfg, [](Bench& t, const Reference& r) {
      t.need(r.reasons[kRestart] > 0, "blocks dropped at a restart");
      t.need(r.beat_restart_clears > 0, "beat sums cleared at a restart");
      return true;
    });
  });

  cases.push_back([](Bench& b) {
    Config cfg;
    cfg.est_log2 = {0, 1};
    cfg.cold_log2 = 0;
    cfg.cold_flip = 0.3;
    cfg.win_log2 = {13, 14, 15};
    cfg.beat = 0.7;
    return b.run_case("short_epochs", cfg, [](Bench& t, const Reference& r) {
      expect_timeline(t, r);
      t.need(r.reasons[kEpoch] > 0, "blocks in flight dropped at epoch ends");
      t.need(r.loop_epochs >= 3, "several epochs end");
      t.need(r.paused_starts > 0, "passes held while weights are formed");
      t.need(t.timeline().pause_ends >= 3, "captures resume at their slot after the weights");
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
    cfg.exp_lo = 14;
    cfg.exp_hi = 18;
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
    cfg.pass_max = 770;
    cfg.beat = 0.5;
    cfg.exp_lo = 4;
    cfg.exp_hi = 9;
    cfg.cycles = 800000;
    return b.run_case("mixed", cfg, [](Bench& t, const Reference& r) {
      for (int reason = 0; reason < kReasons; ++reason) {
        t.need(r.reasons[reason] > 0, kReasonName[reason]);
      }
      return true;
    });
  });

  // every block dropped, so that each completion shows at o_drop
  cases.push_back([](Bench& b) {
    Config cfg;
    cfg.bad_word = 1.0;
    return b.run_case("timeline_all_dropped", cfg, [](Bench& t, const Reference& r) {
      expect_timeline(t, r);
      t.need(r.drops + 3 >= static_cast<uint32_t>(r.captures), "every capture completes");
      t.need(r.captures + r.paused_captures == r.capture_slots && r.paused_captures == 0,
             "a capture at every capture slot");
      return true;
    });
  });

  cases.push_back([](Bench& b) {
    Config cfg;
    cfg.win_log2 = {13, 14, 15};
    cfg.est_log2 = {2, 3, 4};
    cfg.cold_log2 = 2;
    cfg.ineligible = 0.25;
    cfg.restart = 0.15;
    cfg.beat = 0.8;
    cfg.exp_lo = 3;
    cfg.exp_hi = 13;
    cfg.cycles = 800000;
    return b.run_case("beat_exponents", cfg, [](Bench& t, const Reference& r) {
      for (int de = -kBeatExpMax; de <= kBeatExpMax; ++de) {
        if (r.beat_taken[de + kBeatExpMax] == 0) t.error("no beat block at dE %d", de);
      }
      t.need(r.beat_below > 0 && r.beat_above > 0, "beat blocks left out beyond |dE| 3");
      t.need(r.ref_sets > 2, "Er set again after it was cleared");
      t.need(r.ref_epoch_clears > 0, "Er cleared at an epoch end");
      t.need(r.ref_restart_clears > 0, "Er cleared at a restart");
      t.need(r.beat_windows_folded > 0, "beat sums folded at an eligible verdict");
      t.need(r.beat_windows_discarded > 0, "beat sums discarded at an ineligible verdict");
      t.need(r.beat_epoch_clears > 0, "epoch beat sums cleared after an epoch end");
      t.need(r.beat_restart_clears > 0, "beat sums cleared at a restart");
      for (int sel = 0; sel < kSels; ++sel) {
        if (t.reads_nonzero(sel) == 0) t.error("no read of selector %d found a nonzero sum", sel);
      }
      return true;
    });
  });

  cases.push_back([](Bench& b) {
    Config cfg;
    cfg.win_periods = {24, 160};
    cfg.est_log2 = {15};
    cfg.cold_log2 = 15;
    cfg.beat = 1.0;
    cfg.beat_big = true;
    cfg.beat_climb = true;
    cfg.exp_lo = 6;
    cfg.cycles = 1100000;
    return b.run_case("beat_saturation", cfg, [](Bench& t, const Reference& r) {
      t.need(r.beat_taken[2 * kBeatExpMax] > 0, "beat blocks at dE 3");
      t.need(r.beat_add_sats > 0, "window beat sums saturate");
      t.need(r.beat_fold_sats > 0, "epoch beat sums saturate at a fold");
      for (int j : {kBeatTre, kBeatTim, kBeatTq}) {
        if (r.beat_add_sat_by[j] == 0) t.error("window %s never saturates", kBeatName[j]);
        if (r.beat_fold_sat_by[j] == 0) t.error("epoch %s never saturates at a fold", kBeatName[j]);
      }
      t.need(r.sat_blocks == 0, "no saturation outside the beat sums");
      return true;
    });
  });

  // one window of more than 65,535 beat blocks on an epoch that already holds some
  cases.push_back([](Bench& b) {
    Config cfg;
    cfg.win_periods = {24, 100, 65600, 8};
    cfg.est_log2 = {15};
    cfg.cold_log2 = 15;
    cfg.beat = 1.0;
    cfg.exp_lo = 8;
    cfg.exp_hi = 8;
    cfg.cycles = (24 + 100 + 65600 + 8) * kPeriod + 600;
    return b.run_case("beat_count_saturation", cfg, [](Bench& t, const Reference& r) {
      t.need(r.count_window_sats > 0, "window beat count held at 65,535");
      t.need(r.count_epoch_sats > 0, "epoch beat count held at 65,535 at its fold");
      t.need(t.reads_count_max() > 0, "the count read as 65,535");
      return true;
    });
  });

  return run_cases(bench, cases);
}
