#ifndef TIC_SCOREBOARD_H
#define TIC_SCOREBOARD_H

#include <cstdint>
#include <memory>

#include "tb.h"
#include "tic_model_dp.h"

namespace tic {

// runs the datapath model beside the dut on the same port activity and
// compares every cycle; attach before the first reset
class Scoreboard {
 public:
  explicit Scoreboard(Tb& tb);
  ~Scoreboard();

  DpModel& model() { return *model_; }

  // what is compared (all on by default except the double check)
  void check_data(bool on) { check_data_ = on; }
  void check_apb(bool on) { check_apb_ = on; }
  // |y - y_double| <= tolerance on valid words without saturation nearby
  void check_double(bool on, double tolerance = 1.0) {
    check_double_ = on;
    tolerance_ = tolerance;
  }

  // counts of comparisons made
  uint64_t valid_compared() const { return valid_compared_; }
  uint64_t data_compared() const { return data_compared_; }
  uint64_t double_compared() const { return double_compared_; }
  uint64_t apb_compared() const { return apb_compared_; }
  uint64_t saturated_words() const { return saturated_words_; }
  uint64_t mismatches() const { return mismatches_; }
  double worst_double_error() const { return worst_double_; }

 private:
  void observe(const CycleIo& io);

  Tb& tb_;
  std::unique_ptr<DpModel> model_;
  int observer_id_;
  bool check_data_ = true;
  bool check_apb_ = true;
  bool check_double_ = false;
  double tolerance_ = 1.0;
  uint64_t valid_compared_ = 0;
  uint64_t data_compared_ = 0;
  uint64_t double_compared_ = 0;
  uint64_t apb_compared_ = 0;
  uint64_t saturated_words_ = 0;
  uint64_t mismatches_ = 0;
  double worst_double_ = 0.0;
};

}  // namespace tic

#endif
