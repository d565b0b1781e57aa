#ifndef TIC_MODEL_EST_H
#define TIC_MODEL_EST_H

#include <cstdint>
#include <deque>
#include <vector>

#include "tic_model_spectral.h"

namespace tic {

namespace est {

constexpr int kLanes = 16;
constexpr int kMaxCh = 16;
constexpr int kBlockLog2 = 8;
constexpr int kOvrBlockShift = 6;
constexpr int kSubWordsLog2 = 3;
constexpr int kOffState = 24;
constexpr int kGainState = 26;
constexpr int kSkewState = 23;
constexpr int kStateFrac = 10;
constexpr int64_t kOffClamp = 4096;
constexpr int64_t kGainClamp = 15729;
constexpr int64_t kSkewClamp = 1638;

// block reasons
constexpr unsigned kBrEmpty = 1u << 0;
constexpr unsigned kBrOvr = 1u << 1;
constexpr unsigned kBrSilence = 1u << 2;
constexpr unsigned kBrToneDc = 1u << 3;
constexpr unsigned kBrToneAlt = 1u << 4;
constexpr unsigned kBrRhoDc = 1u << 5;
constexpr unsigned kBrRhoNyq = 1u << 6;

// window reasons
constexpr unsigned kWrFill = 1u << 0;
constexpr unsigned kWrGate = 1u << 1;
constexpr unsigned kWrSat = 1u << 2;
constexpr unsigned kWrBypass = 1u << 3;
constexpr unsigned kWrNotTracking = 1u << 4;
constexpr unsigned kWrApply = 1u << 5;

}  // namespace est

struct QualCfg {
  uint32_t pow_min = 64;
  uint32_t tone_th = 19661;
  uint32_t rho_dc_th = 65208;
  uint32_t rho_nyq_th = 55706;
  uint32_t gate_max = 128;
  uint32_t min_fill = 16;
};

struct LoopCfg {
  unsigned ko = 2;
  unsigned kg = 2;
  unsigned ks = 2;
  unsigned kl = 0;
  uint32_t conv_off = 512;
  uint32_t conv_gain = 1024;
  uint32_t conv_skew = 256;
  uint32_t conv_windows = 8;
  unsigned kg_cold = 1;
  unsigned ks_cold = 1;
  unsigned n_cold = 4;
  unsigned conv_epochs = 3;
  unsigned hold_log2 = 8;
};

// estimator settings that the spectral path samples
struct EstCfg {
  unsigned est_log2 = 6;
  unsigned est_cold_log2 = 4;
  unsigned floor_log2 = 10;
};

// a word slot as it leaves the datapath, with the tag it took at the head
struct EstWord {
  bool valid = false;
  bool wstart = false;
  bool restart = false;  // the swap of this window start changed gain or skew
  bool bypass = false;
  bool apply = false;
  bool tracking = false;
  int16_t data[est::kLanes] = {};
  uint16_t ovr = 0;
};

struct Sums {
  int64_t s1[est::kMaxCh] = {};
  int64_t alt[est::kMaxCh] = {};
  int64_t s2[est::kMaxCh] = {};
  int64_t x[est::kMaxCh] = {};
};

struct BlockVerdict {
  uint64_t index = 0;  // blocks since reset
  uint64_t window = 0;
  Sums sums;
  uint32_t cnt = 0;
  uint32_t ovr_words = 0;   // valid word slots with an overrange flag
  uint32_t tone_gated = 0;  // word slots gated for a tone only
  unsigned reasons = 0;     // block and sub-block reasons, as STATUS reports them
  unsigned own = 0;         // block reasons only
  bool pass = false;        // block tests only
  QualCfg cfg;              // thresholds sampled at the block's first word
};

// the statistics stream as the spectral path sees it: a word slot of a window, or the
// verdict of a qualifier block once its last word has been summed
struct StatsEvent {
  bool block_end = false;
  uint64_t block = 0;  // qualifier block of the word, or the block judged
  bool pass = false;   // block_end only
  bool wstart = false;
  bool restart = false;
  bool valid = false;
  bool accepted = false;
  bool tone_gated = false;  // valid, refused only for a tone
  bool quiet = false;       // the word's own sub-block is below POW_MIN
  bool bypass = false;
  uint16_t ovr = 0;
  int16_t s[est::kLanes] = {};
};

struct SubBlockVerdict {
  uint64_t index = 0;  // sub-blocks since reset
  unsigned reasons = 0;
  unsigned floored = 0;     // tone reasons that the power floor kept out
  unsigned held = 0;        // tone reasons tripped by a hold alone
  unsigned above_held = 0;  // tone reasons above the held threshold, loud sub-blocks only
  bool quiet = false;
};

struct Snapshot {
  Sums sums;
  uint32_t cnt = 0;
  uint32_t gated = 0;
  unsigned win_log2 = 0;
  bool sat = false;
  bool bypass = false;
  bool apply = false;
  bool tracking = false;
};

struct WindowVerdict {
  uint64_t window = 0;  // windows since reset
  Snapshot snap;
  unsigned blk_reasons = 0;
  unsigned win_reasons = 0;
  bool eligible = false;
  bool freeze = false;
};

struct HeadTag {
  bool valid = false;
  bool wstart = false;
  bool restart = false;
  bool bypass = false;
  bool apply = false;
  bool tracking = false;
  unsigned win_log2 = 0;  // of the window the cycle belongs to
  uint64_t window = 0;
};

// head of the pipeline: window counter, mode and pending apply, one call per clock cycle
class HeadModel {
 public:
  explicit HeadModel(int num_ch);
  void reset();
  // register values in force this cycle, before any write that completes in it
  HeadTag step(bool valid, unsigned mode, unsigned win_log2_reg);
  // an APPLY write completed in the cycle just stepped
  void request_apply() { apply_pending_ = true; }
  bool apply_pending() const { return apply_pending_; }
  uint64_t count() const { return count_; }
  uint64_t length() const { return length_; }

 private:
  int ch_log2_;
  uint64_t count_ = 0;
  uint64_t length_ = 0;
  unsigned win_log2_ = 0;
  uint64_t window_ = 0;
  bool started_ = false;
  bool apply_pending_ = false;
};

// statistics and qualifier on the output stream
class StatsModel {
 public:
  explicit StatsModel(int num_ch);
  void reset();
  // one word slot per clock cycle; win_log2 is the length of the window a wstart word opens
  void push(const EstWord& word, unsigned win_log2);

  QualCfg qual;
  std::deque<BlockVerdict> blocks;
  std::deque<WindowVerdict> windows;
  uint64_t snapshots() const { return snapshots_; }
  bool acc_sat_event() const { return acc_sat_seen_; }

  std::deque<SubBlockVerdict> sub_blocks;

  // filled only while keep_events is set
  bool keep_events = false;
  std::deque<StatsEvent> events;

  static int s_of(int16_t y);
  unsigned judge_block(const Sums& sums, uint32_t cnt, uint32_t ovr_words,
                       const QualCfg& cfg) const;
  // tone tests whose ratio is above the threshold, or above the held threshold with held set;
  // with step set, the sums are the change from the sub-block before and the threshold halves
  unsigned sub_block_tones(const int64_t* s, const int64_t* alt, int64_t mag, uint32_t tone_th,
                           bool held = false, bool step = false) const;
  bool sub_block_quiet(int64_t mag, uint32_t pow_min) const;
  uint32_t ovr_limit() const { return (uint32_t{16} << ch_log2_) >> est::kOvrBlockShift; }
  unsigned judge_window(const Snapshot& snap, const QualCfg& cfg) const;

 private:
  struct Slot {
    EstWord word;
    unsigned win_log2 = 0;  // of the window a wstart word opens
    uint64_t sub = 0;       // sub-block index
  };

  void process(const Slot& prev, const Slot& cur, const Slot& next);
  void close_sub_block();
  void close_block();
  void add_block(const BlockVerdict& b);
  unsigned sub_reasons(uint64_t sub) const;
  bool sub_quiet(uint64_t sub) const;

  int num_ch_;
  int ch_log2_;

  // undelayed stream: position, thresholds and sub-block sums
  bool in_stream_ = false;
  uint64_t in_slot_ = 0;            // within the window
  std::deque<QualCfg> block_cfgs_;  // sampled for the block being filled and later ones
  uint64_t sub_index_ = 0;
  int64_t sub_s_[est::kMaxCh] = {};
  int64_t sub_alt_[est::kMaxCh] = {};
  int64_t sub_mag_ = 0;
  int sub_valid_ = 0;
  // sums of the sub-block before, for the step tests
  int64_t prev_s_[est::kMaxCh] = {};
  int64_t prev_alt_[est::kMaxCh] = {};
  int64_t prev_mag_ = 0;
  bool prev_full_ = false;
  uint64_t sub_base_ = 0;           // index of sub_trips_[0]
  std::deque<unsigned> sub_trips_;  // reasons of the closed sub-blocks
  std::deque<bool> sub_quiets_;
  // one past the last sub-block that met the DC-class and the alternating condition, 0 for none
  uint64_t met_end_[2] = {};

  // words waiting for the verdict of the sub-block after their own
  std::deque<Slot> pending_;
  Slot prev_;

  bool in_window_ = false;
  unsigned cur_win_log2_ = 0;
  uint64_t slot_ = 0;  // within the window
  unsigned blk_sub_reasons_ = 0;
  uint32_t blk_tone_gated_ = 0;

  // block being filled
  Sums blk_;
  uint32_t blk_cnt_ = 0;
  uint32_t blk_ovr_words_ = 0;
  uint64_t blk_index_ = 0;

  // judged blocks waiting for the verdict after them
  bool have_before_ = false;
  bool before_pass_ = false;
  bool have_held_ = false;
  BlockVerdict held_;

  // sums of the window whose blocks are being added
  Snapshot acc_;

  // window being filled and the one waiting for its last block
  uint64_t window_ = 0;
  Snapshot win_;
  unsigned win_blk_reasons_ = 0;
  Snapshot closing_;
  unsigned closing_blk_reasons_ = 0;
  bool closing_open_ = false;
  uint64_t closing_window_ = 0;
  uint64_t snapshots_ = 0;
  bool acc_sat_seen_ = false;
};

// loop state or active bank, one value per channel and parameter
struct CoefBank {
  int64_t off[est::kMaxCh] = {};
  int64_t gain[est::kMaxCh] = {};
  int64_t skew[est::kMaxCh] = {};
};

// what the spectral path hands to a run: whether it ends an epoch, and the epoch sums
struct EpochInput {
  bool ends = false;
  bool first = false;
  std::vector<spectral::ModeSums> sums;  // modes 1 .. NUM_CH / 2
  spectral::BeatSums beat;
  spectral::BeatCtx ctx;  // in force for the epoch's blocks
};

// internals of one run, for debugging a mismatch
struct LoopTrace {
  bool void_window = false;
  int64_t n = 0;
  int em = 0;
  int p = 0;
  int64_t rn = 0;
  unsigned off_count = 0;  // offset updates since the cold restart, this run included
  unsigned koe = 0;
  bool off_skip = false;  // the run after the first update, which keeps the committed offsets
  int64_t m[est::kMaxCh] = {};
  int64_t f[est::kMaxCh] = {};
  int64_t e[est::kMaxCh] = {};  // ge_c of the spectral estimate, 0 when the run has none
  int64_t a[est::kMaxCh] = {};  // te_c
  bool ends_epoch = false;
  bool gs_update = false;       // an epoch with at least one mode not held
  unsigned held = 0;            // bit k - 1 for mode k
  unsigned kg = 0;              // steps used for gain and skew
  unsigned ks = 0;
  spectral::BeatRow beat;
  std::vector<spectral::ModeEst> modes;
};

struct LoopRun {
  CoefBank result;     // shadow values in loop-state units
  unsigned clamp_hit = 0;
  bool quiet = false;     // offset
  bool gs_quiet = false;  // gain and skew, meaningful when trace.gs_update
  bool converged = false;
  LoopTrace trace;
};

// loop engine at run granularity: snapshot and committed state in, shadow values out
class LoopModel {
 public:
  LoopModel(int num_ch, int data_w);
  void reset();
  // epoch is null or has ends false for a run that does not end an estimator epoch
  LoopRun run(const Snapshot& snap, const CoefBank& state, const LoopCfg& cfg, unsigned enables,
              const EpochInput* epoch = nullptr);
  bool converged() const { return converged_; }
  unsigned quiet_count() const { return quiet_count_; }
  unsigned gs_quiet_count() const { return gs_quiet_count_; }
  // the step schedule is in its cold phase
  bool cold(const LoopCfg& cfg) const { return updates_ < cfg.n_cold; }
  unsigned updates() const { return updates_; }
  unsigned offset_updates() const { return offset_updates_; }
  // the next run keeps the committed offsets
  bool offset_skip() const { return offset_skip_; }
  // an override or the mode away from tracking: the cold phase and the offset ramp start again
  void restart_schedule() {
    updates_ = 0;
    offset_updates_ = 0;
    offset_skip_ = false;
  }
  // an override also clears the count of quiet gain and skew updates
  void override_applied() {
    updates_ = 0;
    offset_updates_ = 0;
    offset_skip_ = false;
    gs_quiet_count_ = 0;
  }
  unsigned held() const { return held_; }

  static int64_t rec(int64_t n);

 private:
  int num_ch_;
  int ch_log2_;
  int data_w_;
  unsigned quiet_count_ = 0;
  unsigned gs_quiet_count_ = 0;
  unsigned updates_ = 0;
  unsigned offset_updates_ = 0;
  bool offset_skip_ = false;
  unsigned held_ = 0;
  bool converged_ = false;
};

// the spectral path in word slots of tic_stats, counted from the first window start after
// reset; words arrive through push() and are worked off in slot order when a verdict or
// advance() asks for them
class SpectralPath {
 public:
  explicit SpectralPath(int num_ch);
  void reset();
  void push(const StatsEvent& e);
  // every word slot before this one
  void advance(uint64_t slot);
  // the verdict on the window that ended last, taking effect in the given slot after its
  // restart and before its completion and capture
  EpochInput verdict(uint64_t slot, bool eligible, bool cold, const EstCfg& cfg);

  uint32_t epochs() const { return epochs_; }
  // blocks folded into the epoch, or added to P in the first epoch
  uint32_t used() const {
    return static_cast<uint32_t>((first_epoch_ ? p_blocks_ : epoch_blocks_) & 0xFFFF);
  }
  bool first_epoch() const { return first_epoch_; }
  uint32_t dropped() const { return dropped_; }
  bool sat_seen() const { return sat_seen_; }
  bool started() const { return started_; }
  // next slot to be worked off
  uint64_t slot() const { return slot_; }
  bool forming() const { return forming_ || form_pending_; }
  const uint16_t* weights() const { return r_; }
  const uint64_t* power() const { return p_; }
  const std::vector<spectral::ModeSums>& window_sums() const { return win_; }
  const std::vector<spectral::ModeSums>& epoch_sums() const { return epoch_; }
  const spectral::BeatSums& window_beat() const { return win_beat_; }
  const spectral::BeatSums& epoch_beat() const { return epoch_beat_; }
  const spectral::BeatCtx& beat_ctx() const { return ctx_; }
  // capture slot o of the period being worked off, and of a period with the given LFSR state
  uint64_t capture_slot() const { return capture_; }
  static uint64_t capture_of(uint16_t lfsr, int num_ch);
  // words of a verdict's slot or earlier that had not arrived when it was given
  uint64_t late_verdicts = 0;

  // lengths of the engines, which decide the first capture after an epoch end: slots from a
  // pass start to the first slot without the pass, and from a forming start to the first slot
  // with the new weights in force
  static uint64_t pass_length(int num_ch);
  static uint64_t form_length(int num_ch);
  uint64_t pass_slots = 0;
  uint64_t form_slots = 0;
  // slots from a capture start to its completion
  uint64_t completion_slots = 2112;

  // per block, for the tests
  struct Record {
    uint64_t capture = 0;
    uint64_t completion = 0;
    unsigned drops = 0;  // bit per reason below
    bool pass_run = false;
    bool p_added = false;
    bool folded = false;
    int exp = 0;
    bool beat = false;        // the block had beat values
    bool beat_added = false;  // and they entered the window's beat sums
  };
  enum DropReason { kDropGated, kDropBlind, kDropWindowEnd, kDropRestart, kDropEpoch };
  bool keep_records = false;
  std::deque<Record> records;
  struct VerdictRecord {
    uint64_t slot = 0;
    bool eligible = false;
    bool epoch_end = false;
    bool first = false;
    uint32_t folded = 0;  // blocks in the epoch sums after the fold
    uint32_t p_blocks = 0;
    std::vector<spectral::ModeSums> sums;  // epoch sums after the fold
    spectral::BeatSums beat;
    bool er_set = false;  // before an epoch end takes it away
    int er = 0;
  };
  std::deque<VerdictRecord> verdict_records;
  struct FormRecord {
    uint64_t start = 0;
    uint64_t end = 0;  // first slot with the new weights
    std::vector<uint16_t> r;
    spectral::BeatCtx ctx;
    spectral::BeatLine line;
  };
  std::deque<FormRecord> form_records;

  // drops by reason, first reason that holds in the order above
  uint64_t drop_reason[5] = {};
  // gated drops by the words' cause: invalid-gated, bypass, overrange, quiet sub-block
  uint64_t gate_cause[4] = {};
  uint64_t completions = 0;
  uint64_t p_blocks_total = 0;

 private:
  struct Block {
    Record rec;
    uint64_t qblock = 0;
    bool gated = false;
    unsigned gate_cause = 0;
    bool blind = false;
    bool doomed_restart = false;
    bool doomed_epoch = false;
    std::vector<int32_t> s;
    spectral::Spectrum y{};
    std::vector<spectral::ModeSums> sums;
    spectral::BeatBlock beat;
  };

  void restart_phase(const StatsEvent& e);
  void rest_phase(const StatsEvent& e);
  void judge(bool eligible, bool cold, const EstCfg& cfg, EpochInput& out);
  void complete(Block& b);
  void clear_window();
  void clear_epoch();
  bool pass_running(uint64_t t) const;
  bool blind_block(uint64_t index) const;
  void next_period();

  int num_ch_;
  int modes_;
  bool started_ = false;
  uint64_t slot_ = 0;
  std::deque<StatsEvent> queue_;
  bool head_restart_done_ = false;  // restart phase of the word at slot_ already worked off
  std::deque<Block> flight_;
  std::deque<std::pair<uint64_t, bool>> qual_;  // recent block verdicts

  uint16_t lfsr_ = 1;
  uint64_t capture_ = 0;

  uint64_t p_[256] = {};
  uint16_t r_[256] = {};
  uint16_t r_next_[256] = {};
  spectral::BeatCtx ctx_;
  spectral::BeatCtx ctx_next_;
  uint32_t p_blocks_ = 0;
  bool first_epoch_ = true;
  bool forming_ = false;
  bool form_pending_ = false;
  uint64_t form_after_ = 0;  // forming starts no earlier than this slot
  uint64_t form_end_ = 0;
  unsigned floor_log2_ = 16;

  bool verdict_pending_ = false;
  bool clear_epoch_next_ = false;
  std::vector<spectral::ModeSums> win_;
  std::vector<spectral::ModeSums> epoch_;
  spectral::BeatSums win_beat_;
  spectral::BeatSums epoch_beat_;
  bool er_set_ = false;
  int er_ = 0;
  uint64_t win_blocks_ = 0;
  uint64_t epoch_blocks_ = 0;
  uint32_t epochs_ = 0;
  uint32_t dropped_ = 0;
  bool sat_seen_ = false;
};

// coefficient banks and the swap rules at each window start
class CoefModel {
 public:
  explicit CoefModel(int num_ch);
  void reset();

  enum SwapKind { kNone = 0, kApply = 1, kResult = 2 };
  // decision in the first cycle of a window, with the registers in force in that cycle
  SwapKind window_start(bool apply_pending, bool tracking, const CoefBank& fg);
  // a result reaches the shadow bank; restart when it carries a gain or skew update
  void post_result(const CoefBank& shadow, bool restart = false);
  // the last swap took an override or a result with a gain or skew update
  bool last_restart() const { return last_restart_; }
  // the mode left tracking or a recorded enable was cleared since the engine started
  void cancel() { cancelled_ = true; }
  bool result_pending() const { return result_pending_; }

  static int64_t active_of(int64_t state) { return (state + 512) >> 10; }

  CoefBank state;
  CoefBank active;
  uint32_t epoch = 0;

 private:
  int num_ch_;
  bool result_pending_ = false;
  bool cancelled_ = false;
  bool shadow_restart_ = false;
  bool last_restart_ = false;
  CoefBank shadow_;
};

}  // namespace tic

#endif
