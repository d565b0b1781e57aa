#ifndef TIC_UNIT_BENCH_H
#define TIC_UNIT_BENCH_H

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "verilated.h"

// seed from +seed=N, 1 without it
inline uint64_t seed_plusarg() {
  const char* plus = Verilated::commandArgsPlusMatch("seed=");
  if (!plus || !*plus) return 1;
  return std::strtoull(std::strchr(plus, '=') + 1, nullptr, 10);
}

// runs every case on one bench, then END so that the Makefile can tell a finished run
template <typename Bench>
int run_cases(Bench& bench, const std::vector<std::function<bool(Bench&)>>& cases) {
  int failed = 0;
  for (const auto& run : cases) {
    if (!run(bench)) ++failed;
  }
  std::printf("END %s\n", Bench::config_name().c_str());
  return failed ? 1 : 0;
}

// dut, random source and error log of the benches that are built per NUM_CH
template <typename Dut>
class UnitBench {
 public:
  explicit UnitBench(uint32_t seed)
      : context_(std::make_unique<VerilatedContext>()),
        dut_(std::make_unique<Dut>(context_.get())),
        rng_(seed) {}

  ~UnitBench() { dut_->final(); }

  static std::string config_name() { return "ch" + std::to_string(NUM_CH); }

  std::mt19937& rng() { return rng_; }

  // the first eight errors of a case are printed
  void error(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    if (++errors_ > 8) return;
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    std::printf("  %s cycle %ld: %s\n", name_.c_str(), cycle_, text);
  }

  // a case that made no check fails
  bool end() {
    if (checks_ == 0) error("no check was made");
    const bool ok = errors_ == 0;
    std::printf("%s %s (%ld checks)\n", ok ? "PASS" : "FAIL", case_name().c_str(), checks_);
    return ok;
  }

 protected:
  void open_case(const std::string& name) {
    name_ = name;
    errors_ = 0;
    checks_ = 0;
    cycle_ = 0;
  }

  std::string case_name() const { return config_name() + "/" + name_; }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Dut> dut_;
  std::mt19937 rng_;
  std::string name_;
  int errors_ = 0;
  long checks_ = 0;
  long cycle_ = 0;
};

#endif
