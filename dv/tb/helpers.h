#ifndef TIC_HELPERS_H
#define TIC_HELPERS_H

#include <cstdint>

#include "scoreboard.h"
#include "tb.h"
#include "tic_model_dp.h"
#include "tic_regs.h"

namespace tic {

// register access that expects no error response
uint32_t reg_read(Tb& tb, uint32_t addr, int idle = 0);
void reg_write(Tb& tb, uint32_t addr, uint32_t data, int idle = 0);
void set_mode(Tb& tb, uint32_t mode);

// foreground values of every channel, then APPLY
void write_foreground(Tb& tb, const CoefSet& set);
void request_apply(Tb& tb, int idle = 0);

// random sets; full = the whole clamp range, else the given magnitudes
CoefSet random_set(Tb& tb, int32_t off_mag, int32_t gain_mag, int32_t skew_mag);
CoefSet full_range_set(Tb& tb);

// active bank read back through ACT_*
CoefSet read_active(Tb& tb);

// half-scale random traffic and reset, a random set applied at the next window
// start, then tracking; returns the set
CoefSet start_tracking(Tb& tb, const DpModel& m, int32_t skew_mag);

// steps until the cycle about to be driven is a window start
void run_to_window_start(Tb& tb, const DpModel& m);
// first window start at least min_ahead cycles from now, assuming WINDOW is
// not written before it
uint64_t next_window_start(Tb& tb, const DpModel& m, uint64_t min_ahead);

// stream sources
Word random_source_word(Tb& tb, double valid_prob, double ovr_prob, int32_t lo, int32_t hi);

}  // namespace tic

#endif
