#ifndef TIC_EQ_HELPERS_H
#define TIC_EQ_HELPERS_H

#include <cstdint>
#include <vector>

#include "scoreboard.h"
#include "tb.h"
#include "tic_eq_model.h"

namespace eq {

// register access that expects no error response
uint32_t reg_read(Tb& tb, uint32_t addr, int idle = -1);
void reg_write(Tb& tb, uint32_t addr, uint32_t data, int idle = -1);
void set_mode(Tb& tb, uint32_t mode, int idle = -1);

// foreground values of every order and channel, in random order
void write_foreground(Tb& tb, const CoefSet& set);
// returns the cycle in which the APPLY write completed
uint64_t request_apply(Tb& tb, int idle = -1);
CoefSet read_active(Tb& tb);

// random sets: up to fraction of each order's clamp, or the whole range with
// the extremes drawn often
CoefSet random_set(Tb& tb, double fraction);
CoefSet full_range_set(Tb& tb);

// stream sources
struct Tone {
  double freq = 0.0;  // cycles per sample
  double amp = 0.0;   // fraction of full scale
  double phase = 0.0;
};
Word random_word(Tb& tb, double valid_prob, double ovr_prob, int32_t lo, int32_t hi);
void random_source(Tb& tb, double valid_prob, double ovr_prob, double scale = 1.0);
void tone_source(Tb& tb, const std::vector<Tone>& tones, double valid_prob, double noise_rms = 0.0);
void noise_source(Tb& tb, double rms, double valid_prob);
std::vector<Tone> random_tones(Tb& tb, int count, double total_amp);

// inputs and outputs of every cycle from the point it is attached, indexed
// by cycle; words presented in reset are logged as invalid
class PortLog {
 public:
  explicit PortLog(Tb& tb);
  ~PortLog();
  bool has(uint64_t cycle) const { return cycle >= first_ && cycle < first_ + io_.size(); }
  const CycleIo& at(uint64_t cycle) const { return io_[cycle - first_]; }
  uint64_t first() const { return first_; }
  uint64_t end() const { return first_ + io_.size(); }

 private:
  Tb& tb_;
  int id_;
  uint64_t first_;
  std::vector<CycleIo> io_;
};

}  // namespace eq

#endif
