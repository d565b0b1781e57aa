#ifndef TIC_EQ_SCOREBOARD_H
#define TIC_EQ_SCOREBOARD_H

#include <cstdint>
#include <functional>
#include <memory>

#include "tb.h"
#include "tic_eq_model.h"

namespace eq {

// runs the model beside the dut on the same port activity and compares every
// cycle after the first reset; attach before that reset
class Scoreboard {
 public:
  explicit Scoreboard(Tb& tb);
  ~Scoreboard();

  EqModel& model() { return *model_; }
  const ModelOut& last() const { return last_; }

  void check_data(bool on) { check_data_ = on; }
  // |y - y_double| <= tolerance on corrected words without saturation
  void check_double(bool on, double tolerance = 1.0) {
    check_double_ = on;
    tolerance_ = tolerance;
  }
  // called with every predicted output cycle, after the comparison
  void on_output(std::function<void(const CycleIo&, const ModelOut&)> fn) { hook_ = std::move(fn); }

  uint64_t valid_compared() const { return valid_compared_; }
  uint64_t data_compared() const { return data_compared_; }
  uint64_t corrected_compared() const { return corrected_compared_; }
  uint64_t double_compared() const { return double_compared_; }
  uint64_t apb_compared() const { return apb_compared_; }
  uint64_t saturated_words() const { return saturated_words_; }
  uint64_t mismatches() const { return mismatches_; }
  double worst_double_error() const { return worst_double_; }

 private:
  void observe(const CycleIo& io);
  void report(const char* fmt, ...) __attribute__((format(printf, 2, 3)));

  Tb& tb_;
  std::unique_ptr<EqModel> model_;
  int observer_id_;
  ModelOut last_;
  std::function<void(const CycleIo&, const ModelOut&)> hook_;
  bool check_data_ = true;
  bool check_double_ = false;
  double tolerance_ = 1.0;
  uint64_t valid_compared_ = 0;
  uint64_t data_compared_ = 0;
  uint64_t corrected_compared_ = 0;
  uint64_t double_compared_ = 0;
  uint64_t apb_compared_ = 0;
  uint64_t saturated_words_ = 0;
  uint64_t mismatches_ = 0;
  double worst_double_ = 0.0;
};

}  // namespace eq

#endif
