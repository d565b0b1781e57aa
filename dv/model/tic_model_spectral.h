#ifndef TIC_MODEL_SPECTRAL_H
#define TIC_MODEL_SPECTRAL_H

#include <cstdint>
#include <deque>
#include <vector>

namespace tic {

namespace spectral {

constexpr int kNb = 512;
constexpr int kHalf = 256;
constexpr int kStages = 8;
constexpr int kMask = 3;
constexpr int kRmax = 65535;

struct Spectrum {
  int32_t re[257];
  int32_t im[257];
  int exp;
};

// f taken modulo 512
bool masked(int f, int num_ch);
int window(int n);
int twiddle_re(int q);
int twiddle_im(int q);

// s[n] of one block, 13-bit signed, n = 0 .. 511
Spectrum transform(const int32_t s[kNb]);

// v_t after stage t (t = 0 .. 8, 0 is the packed z) and the shift sg_t chosen from it
struct StageTrace {
  int32_t re[9][256];
  int32_t im[9][256];
  int sg[9];
};
Spectrum transform_traced(const int32_t s[kNb], StageTrace* trace);

struct ModeSums {
  int64_t ure, uim, vre, vim, s0, s1, s2;
};

// sums of modes 1 .. M/2 at index k - 1; r[f] for f = 0 .. 255, r[256] is masked
std::vector<ModeSums> block_sums(const Spectrum& y, const uint16_t r[256], int num_ch);

// |Y(f)|^2 for f = 1 .. 255
uint32_t power(const Spectrum& y, int f);
// P[f] += sat48u((q << 2E) >>> 16) for f = 1 .. 255, P[0] untouched
void power_add(uint64_t p[256], const Spectrum& y);
void form_weights(const uint64_t p[256], int num_ch, int floor_log2, uint16_t r[256]);

// acc + sh(blk, 16 - 2E), saturating; *sat is set on saturation and never cleared
int64_t fold(int64_t acc, int64_t blk, int exp, bool* sat);
int64_t add_sat(int64_t a, int64_t b, bool* sat);

struct ModeEst {
  bool held;
  int64_t are, aim, bre, bim;
};
ModeEst solve_mode(const ModeSums& epoch, int hold_log2);

// ge[c] and te[c] from the estimates of modes 1 .. M/2
void channel_estimates(const std::vector<ModeEst>& modes, int num_ch, int64_t ge[], int64_t te[]);

// helpers of the loop notation
int64_t sh(int64_t x, int k);
int64_t rnd(int64_t x, int k);
int lo(uint64_t x);
int64_t norm(int64_t x);
int64_t rec(int64_t n);
int cw(int i);
int sw(int i);

// estimator control, one word slot per step

constexpr int kLanes = 16;
constexpr int kWords = 32;
constexpr int kSlotPeriod = 2048;
constexpr int kPassStart = 2048;
constexpr int kPassEnd = 4095;
constexpr int kCompletion = 4160;
constexpr int kFirstEpochBlocks = 16;

// drop reasons of a block, in the order of the timeline
constexpr unsigned kDropWord = 1u << 0;
constexpr unsigned kDropBlind = 1u << 1;
constexpr unsigned kDropVerdict = 1u << 2;
constexpr unsigned kDropSwap = 1u << 3;
constexpr unsigned kDropEpoch = 1u << 4;
constexpr unsigned kDropRestart = 1u << 5;

struct EstimatorSlot {
  int32_t s[kLanes] = {};
  bool accepted = false;      // word gate of the statistics
  bool window_start = false;  // first slot of a window
  bool qual_start = false;    // first slot of a qualifier block
  bool qual_verdict = false;  // the oldest qualifier block not yet judged is judged now
  bool qual_blind = false;    // with qual_verdict
  bool verdict = false;       // the last ended window is judged now
  bool eligible = false;      // with verdict
  bool gain_skew_swap = false;  // a swap that changed gain or skew takes effect from this slot
  bool restart = false;         // a swap with a gain or skew update, or an override, from this slot
  int est_log2 = 0;
  int est_cold_log2 = 0;
  bool cold = false;
  int floor_log2 = 0;
};

struct BlockRecord {
  uint64_t capture = 0;     // slot of word 0
  uint64_t completion = 0;
  bool p_added = false;
  bool used = false;
  bool folded = false;
  unsigned drops = 0;
  int exp = 0;
};

struct VerdictRecord {
  uint64_t slot = 0;
  bool eligible = false;
  bool epoch_end = false;
  bool first_epoch = false;  // the epoch that ended gathered P only and gives no update
  uint32_t folded = 0;       // blocks in the epoch sums after this verdict's fold
  uint32_t p_blocks = 0;     // blocks added to P in the epoch, before any clear
  std::vector<ModeSums> sums;  // epoch sums after this verdict's fold
};

class Estimator {
 public:
  Estimator(int num_ch, int form_slots);
  void reset();
  void step(const EstimatorSlot& in);

  std::deque<BlockRecord> blocks;
  std::deque<VerdictRecord> verdicts;

  uint64_t slot() const { return slot_; }
  uint32_t est_drop() const { return drops_; }
  uint32_t est_used() const { return used_; }
  uint32_t est_epoch() const { return epochs_; }
  bool est_sat() const { return sat_; }
  bool forming() const { return forming_; }
  bool first_epoch() const { return first_epoch_; }
  const uint16_t* weights() const { return r_; }
  const uint64_t* power() const { return p_; }
  const std::vector<ModeSums>& epoch_sums() const { return epoch_; }
  const std::vector<ModeSums>& window_sums() const { return window_; }
  uint32_t epoch_blocks() const { return epoch_count_; }
  uint32_t window_blocks() const { return window_count_; }
  // a pass started before its qualifier block was judged; the P rule could not be applied
  bool late_qualifier() const { return late_qual_; }

 private:
  struct Flight {
    BlockRecord rec;
    int32_t s[kNb];
    bool all_accepted = true;
    uint64_t qual_first = 0;
    uint64_t qual_last = 0;
    bool passed = false;
    Spectrum y;
    std::vector<ModeSums> sums;
  };

  void clear_sums(std::vector<ModeSums>& sums);
  void drop_in_flight(unsigned reason);
  void capture_word(const EstimatorSlot& in);
  void run_pass(Flight& b);
  void complete(Flight& b);
  void judge(const EstimatorSlot& in);
  bool pass_pending() const;

  int num_ch_;
  int form_slots_;

  uint64_t slot_ = 0;
  bool started_ = false;
  unsigned counter_ = 0;
  bool window_open_ = false;
  bool awaiting_verdict_ = false;

  uint64_t qual_id_ = 0;
  uint64_t qual_judged_ = 0;
  std::deque<bool> qual_blind_;

  std::deque<Flight> flight_;

  bool first_epoch_ = true;
  bool ended_last_ = false;
  bool form_pending_ = false;
  bool forming_ = false;
  uint64_t form_end_ = 0;
  int form_floor_ = 0;

  uint16_t r_[256] = {};
  uint64_t p_[256] = {};
  uint32_t p_count_ = 0;

  std::vector<ModeSums> window_;
  std::vector<ModeSums> epoch_;
  uint32_t window_count_ = 0;
  uint32_t epoch_count_ = 0;

  uint32_t drops_ = 0;
  uint32_t used_ = 0;
  uint32_t epochs_ = 0;
  bool sat_ = false;
  bool late_qual_ = false;
};

}  // namespace spectral

}  // namespace tic

#endif
