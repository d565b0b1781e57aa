#ifndef EST_ENV_H
#define EST_ENV_H

#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "adc_model.h"
#include "tb.h"
#include "tic_model_est.h"

namespace tic {

// register shadow, head, statistics, loop and bank models, driven from the
// ports of every cycle; create it before the first reset of the test
class EstEnv {
 public:
  explicit EstEnv(Tb& tb);
  ~EstEnv();
  EstEnv(const EstEnv&) = delete;
  EstEnv& operator=(const EstEnv&) = delete;

  // register shadow
  unsigned mode() const { return ctrl_ & 3u; }
  unsigned loop_en() const { return (ctrl_ >> 4) & 7u; }
  unsigned win_log2() const { return window_ & 0x1Fu; }
  LoopCfg loop_cfg() const;
  EstCfg est_cfg() const;
  CoefBank fg_bank() const;

  HeadModel head;
  StatsModel stats;
  SpectralPath spectral;
  LoopModel loop;
  CoefModel coef;

  struct Run {
    uint64_t window = 0;   // snapshot window
    uint64_t cycle = 0;    // cycle of the verdict in the model
    LoopRun run;
    CoefBank state_before;
    bool ends_epoch = false;
    bool first_epoch = false;
    uint32_t est_epoch = 0;  // EST_EPOCH after the verdict
  };
  // every verdict that ended an estimator epoch, eligible or not
  struct EpochEnd {
    uint64_t window = 0;
    uint64_t cycle = 0;
    bool first = false;
    bool cold = false;
    uint32_t count = 0;  // EST_EPOCH after it
  };
  std::deque<EpochEnd> epoch_ends;
  struct Swap {
    uint64_t cycle = 0;
    uint64_t window = 0;
    CoefModel::SwapKind kind = CoefModel::kNone;
    bool restart = false;  // an override or a result with a gain or skew update
    CoefBank active;
    CoefBank state;
    uint32_t epoch = 0;
  };
  std::deque<Run> runs;
  std::deque<Swap> swaps;
  std::deque<WindowVerdict> verdicts;  // every verdict, kept until the test pops it

  // checks made in the observer that failed
  unsigned errors = 0;

  // cycle of a window in which the verdict on the window before it is made, and the engine
  // start on an eligible one
  uint64_t verdict_offset() const;
  uint64_t start_offset() const { return verdict_offset() + 1; }
  // word slot of the spectral path in a cycle: slots count from the first window start after
  // reset as its word reaches tic_stats, 12 cycles to the output and QUAL_DELAY after that
  static constexpr uint64_t kQualDelay = 21;
  uint64_t spectral_slot(uint64_t cycle) const;

 private:
  void observe(const CycleIo& io);
  void write_done(const ApbPins& pins, bool slverr, uint64_t cycle);
  void reset_shadow();
  void start_engine(const WindowVerdict& v, uint64_t verdict_cycle);

  Tb& tb_;
  int observer_;
  bool synced_ = false;
  bool started_ = false;
  uint64_t first_start_ = 0;
  std::deque<HeadTag> pipe_;

  uint32_t ctrl_ = 0;
  uint32_t window_ = 0;
  uint32_t step_ = 0;
  uint32_t conv_[4] = {};
  uint32_t est_cfg_ = 0;
  uint32_t est_sched_ = 0;
  EpochInput pending_epoch_;
  uint32_t qual_[6] = {};
  std::vector<uint32_t> fg_[3];
  unsigned engine_en_ = 0;
  bool engine_watch_ = false;
  std::deque<WindowVerdict> judged_;  // model verdicts waiting for the verdict cycle
};

// one converter word per cycle into the stream
class AdcSource {
 public:
  AdcSource(Tb& tb, AdcModel& adc);
  ~AdcSource();
  // i_valid low on one word in drop_every, 0 for none
  uint64_t drop_every = 0;
  // i_valid low while this returns false
  std::function<bool(uint64_t)> gate;
  // replaces the converter word when it returns true
  std::function<bool(uint64_t, Word&)> override_word;

 private:
  Tb& tb_;
  AdcModel& adc_;
  uint64_t words_ = 0;
};

// register access checked for no error response
uint32_t est_read(Tb& tb, uint32_t addr);
void est_write(Tb& tb, uint32_t addr, uint32_t data);
int32_t sign_of(uint32_t v, int width);

// loop and qualifier settings of a test
void write_loop_cfg(Tb& tb, const LoopCfg& cfg);
void write_ctrl(Tb& tb, unsigned mode, unsigned enables = 7);

// ACT_* of every channel between two equal EPOCH reads
struct ActBank {
  CoefBank bank;
  uint32_t epoch = 0;
  bool ok = false;
};
ActBank read_active_bank(Tb& tb);

// valid output samples of the next words, in stream order
std::vector<int16_t> capture_output(Tb& tb, uint64_t words);

struct SpurResult {
  bool ok = false;
  double worst_dbfs = 0.0;
  double tone_dbfs = 0.0;
  std::vector<double> per_block;
  std::string line;
};
// writes the samples into the build folder and runs spur.py on them
SpurResult measure_spur(Tb& tb, const std::vector<int16_t>& samples, double f0,
                        const std::string& name, int block = 0);

std::string build_dir();
// tone on an odd bin of an n-point FFT, near freq (cycles per sample)
double coherent(double freq, uint64_t n);
// a figure for the final table, printed as "FIGURE name key=value ..."
void figure(const char* fmt, ...) __attribute__((format(printf, 1, 2)));

}  // namespace tic

#endif
