#ifndef TIC_TB_H
#define TIC_TB_H

#include <array>
#include <cstdarg>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

class Vtic_top;
class VerilatedContext;

namespace tic {

constexpr int kLanes = 16;
constexpr int kLatency = 12;

// test flags: PERF runs only with PERF=1, CFG_* limit a test to those builds
// (no CFG_* bit means every build)
enum TestFlags : unsigned {
  TIC_ALL = 0,
  TIC_PERF = 1u << 0,
  TIC_CFG_DEFAULT = 1u << 1,
  TIC_CFG_SMALL = 1u << 2,
  TIC_CFG_LARGE = 1u << 3,
  TIC_CFG_CUSTOM = 1u << 4,
};
constexpr unsigned kCfgMask = TIC_CFG_DEFAULT | TIC_CFG_SMALL | TIC_CFG_LARGE | TIC_CFG_CUSTOM;

// one input word, samples as signed DATA_W values, lane 0 first
struct Word {
  bool valid = false;
  std::array<int32_t, kLanes> s{};
  uint16_t ovr = 0;
};

// one output cycle as seen on o_valid, o_data (signed 16 bit) and o_ovr
struct OutWord {
  uint64_t cycle = 0;
  bool valid = false;
  std::array<int32_t, kLanes> y{};
  uint16_t ovr = 0;
};

// apb pins driven by the master, held until changed
struct ApbPins {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;
};

// everything at the ports in one cycle, inputs as driven before the rising
// edge and outputs as settled before it
struct CycleIo {
  uint64_t cycle = 0;
  bool rst_n = true;
  Word in;
  ApbPins apb;
  OutWord out;
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
  bool irq = false;
};

// result of one blocking apb transfer; cycle is the cycle with o_pready high
struct ApbResult {
  uint32_t data = 0;
  bool slverr = false;
  uint64_t cycle = 0;
  bool timeout = false;
};

// thrown to stop a test early (watchdog, TIC_REQUIRE)
struct TestAbort : std::runtime_error {
  using std::runtime_error::runtime_error;
};

class Tb {
 public:
  Tb(VerilatedContext* ctx, uint64_t seed, uint64_t cycle_limit);
  ~Tb();
  Tb(const Tb&) = delete;
  Tb& operator=(const Tb&) = delete;

  // build parameters
  int num_ch() const;
  int data_w() const;
  int diff_taps() const;
  int half_taps() const { return (diff_taps() - 1) / 2; }
  // word cycles of a window of 2^win_log2 samples per channel
  uint64_t window_cycles(int win_log2) const;

  // cycle about to be driven; the first cycle of a test is 0
  uint64_t cycle() const { return cycle_; }
  uint64_t seed() const { return seed_; }
  std::mt19937_64& rng() { return rng_; }
  int32_t rand_int(int32_t lo, int32_t hi);  // uniform in [lo, hi]
  uint64_t rand_bits(int bits);

  // clock
  void step(uint64_t n = 1);
  void run_until(uint64_t cycle);
  void set_cycle_limit(uint64_t limit) { cycle_limit_ = limit; }

  // reset: i_rst_n low for n cycles, apb idle, stream source keeps running
  void reset(int cycles = 4);
  void set_rst_n(bool v) { rst_n_ = v; }
  bool rst_n() const { return rst_n_; }

  // stream: queued words go first, then the source, else an idle word
  void push_word(bool valid, const std::array<int32_t, kLanes>& s, uint16_t ovr);
  void push_word(const Word& w) { queue_.push_back(w); }
  size_t queued() const { return queue_.size(); }
  void set_source(std::function<Word(uint64_t cycle)> fn) { source_ = std::move(fn); }
  void clear_source() { source_ = nullptr; }
  void set_sink(std::function<void(const OutWord&)> fn) { sink_ = std::move(fn); }
  void clear_sink() { sink_ = nullptr; }
  // observers see every cycle's CycleIo, in the order added
  int add_observer(std::function<void(const CycleIo&)> fn);
  void remove_observer(int id);

  // output capture of every cycle (valid or not) while enabled
  void capture(bool on) { capture_on_ = on; }
  std::vector<OutWord>& captured() { return captured_; }
  const CycleIo& last() const { return last_; }

  // blocking apb4 master: idle cycles with psel low, setup, access until
  // o_pready or max_wait access cycles; the stream keeps flowing
  ApbResult apb_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF, int idle = 0,
                      int max_wait = 8);
  ApbResult apb_read(uint32_t addr, int idle = 0, int max_wait = 8);
  // start cycle of a transfer such that a write completes in cycle t
  // (setup in t - 1), for apb_write(..., idle = write_idle_for(t))
  int write_idle_for(uint64_t t) const;
  // raw pins for sequences the blocking master cannot express
  ApbPins& apb_pins() { return pins_; }
  // protocol checks of the blocking master (on by default)
  void apb_checks(bool on) { apb_checks_ = on; }

  // signed helpers
  int32_t sample_min() const { return -(1 << (data_w() - 1)); }
  int32_t sample_max() const { return (1 << (data_w() - 1)) - 1; }
  Word random_word(double valid_prob = 1.0, double ovr_prob = 0.0);

  Vtic_top* dut() { return top_.get(); }

 private:
  void step_one();
  Word next_word();
  ApbResult transfer(bool write, uint32_t addr, uint32_t data, uint8_t strb, int idle,
                     int max_wait);

  VerilatedContext* ctx_;
  std::unique_ptr<Vtic_top> top_;
  uint64_t seed_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t cycle_limit_;
  bool rst_n_ = true;
  bool seen_reset_ = false;
  ApbPins pins_;
  bool apb_checks_ = true;
  std::deque<Word> queue_;
  std::function<Word(uint64_t)> source_;
  std::function<void(const OutWord&)> sink_;
  std::vector<std::pair<int, std::function<void(const CycleIo&)>>> observers_;
  int next_observer_ = 0;
  bool capture_on_ = false;
  std::vector<OutWord> captured_;
  CycleIo last_;
};

// failures of the running test
bool check_fail(const char* file, int line, const char* fmt, ...)
    __attribute__((format(printf, 3, 4)));

using TestFn = void (*)(Tb&);
struct TestInfo {
  const char* name;
  unsigned flags;
  TestFn fn;
};
std::vector<TestInfo>& registry();
struct Registrar {
  Registrar(const char* name, unsigned flags, TestFn fn);
};

}  // namespace tic

// records a failure with file and line when cond is false; returns cond
#define TIC_CHECK(cond, ...) \
  ((cond) ? true : ::tic::check_fail(__FILE__, __LINE__, __VA_ARGS__))

// as TIC_CHECK, and stops the test on failure
#define TIC_REQUIRE(cond, ...)                                   \
  do {                                                           \
    if (!(cond)) {                                               \
      ::tic::check_fail(__FILE__, __LINE__, __VA_ARGS__);        \
      throw ::tic::TestAbort("required check failed");           \
    }                                                            \
  } while (0)

// defines and registers a test: TIC_TEST(name, flags) { ... uses tb ... }
#define TIC_TEST(name, flags)                                               \
  static void tic_test_##name(::tic::Tb& tb);                               \
  static ::tic::Registrar tic_registrar_##name(#name, flags, tic_test_##name); \
  static void tic_test_##name(::tic::Tb& tb)

#endif
