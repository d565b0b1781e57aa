#ifndef TIC_EQ_TB_H
#define TIC_EQ_TB_H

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

class Vtic_eq_top;
class VerilatedContext;

namespace eq {

constexpr int kLanes = 16;
constexpr int kLatency = 10;
constexpr int kOutW = 16;

// CFG_* limit a test to those builds, no CFG_* bit means every build
enum TestFlags : unsigned {
  EQ_ALL = 0,
  EQ_CFG_DEFAULT = 1u << 1,
  EQ_CFG_SMALL = 1u << 2,
  EQ_CFG_LARGE = 1u << 3,
};
constexpr unsigned kCfgMask = EQ_CFG_DEFAULT | EQ_CFG_SMALL | EQ_CFG_LARGE;

// one input word, samples as signed IN_W values, lane 0 first
struct Word {
  bool valid = false;
  std::array<int32_t, kLanes> s{};
  uint16_t ovr = 0;
};

// one output cycle as seen on o_valid, o_data and o_ovr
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

// inputs as driven before a rising edge and outputs as settled before it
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

// one blocking apb transfer; cycle is the cycle with o_pready high
struct ApbResult {
  uint32_t data = 0;
  bool slverr = false;
  uint64_t cycle = 0;
  int waits = 0;
  bool timeout = false;
};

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
  int in_w() const;
  int shapes() const;
  int taps() const;
  int orders() const { return shapes() + 2; }
  int shift() const { return kOutW - in_w(); }

  uint64_t cycle() const { return cycle_; }
  uint64_t seed() const { return seed_; }
  std::mt19937_64& rng() { return rng_; }
  int32_t rand_int(int32_t lo, int32_t hi);
  double rand_unit();

  void step(uint64_t n = 1);
  void run_until(uint64_t cycle);
  void set_cycle_limit(uint64_t limit) { cycle_limit_ = limit; }

  // i_rst_n low for n cycles with the apb idle, the stream keeps running
  void reset(int cycles = 4);
  void set_rst_n(bool v) { rst_n_ = v; }
  bool rst_n() const { return rst_n_; }

  // stream: queued words first, then the source, else an idle word
  void push_word(const Word& w) { queue_.push_back(w); }
  size_t queued() const { return queue_.size(); }
  void set_source(std::function<Word(uint64_t cycle)> fn) { source_ = std::move(fn); }
  void clear_source() { source_ = nullptr; }
  int add_observer(std::function<void(const CycleIo&)> fn);
  void remove_observer(int id);

  void capture(bool on) { capture_on_ = on; }
  std::vector<OutWord>& captured() { return captured_; }
  const CycleIo& last() const { return last_; }

  // blocking apb4 master; with idle 0 the setup follows the previous access
  // with psel held high, and idle < 0 draws 0 to the random idle limit
  ApbResult apb_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF, int idle = 0);
  ApbResult apb_read(uint32_t addr, int idle = 0);
  void set_random_idle(int max_idle) { random_idle_ = max_idle; }
  // start a write that completes in cycle t (setup in t - 1)
  int write_idle_for(uint64_t t) const;
  ApbPins& apb_pins() { return pins_; }
  void apb_checks(bool on) { apb_checks_ = on; }

  int32_t sample_min() const { return -(1 << (in_w() - 1)); }
  int32_t sample_max() const { return (1 << (in_w() - 1)) - 1; }

  Vtic_eq_top* dut() { return top_.get(); }

 private:
  void step_one();
  Word next_word();
  ApbResult transfer(bool write, uint32_t addr, uint32_t data, uint8_t strb, int idle);

  VerilatedContext* ctx_;
  std::unique_ptr<Vtic_eq_top> top_;
  uint64_t seed_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t cycle_limit_;
  bool rst_n_ = true;
  bool seen_reset_ = false;
  ApbPins pins_;
  bool apb_checks_ = true;
  int random_idle_ = 0;
  std::deque<Word> queue_;
  std::function<Word(uint64_t)> source_;
  std::vector<std::pair<int, std::function<void(const CycleIo&)>>> observers_;
  int next_observer_ = 0;
  bool capture_on_ = false;
  std::vector<OutWord> captured_;
  CycleIo last_;
};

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

}  // namespace eq

#define EQ_CHECK(cond, ...) ((cond) ? true : ::eq::check_fail(__FILE__, __LINE__, __VA_ARGS__))

#define EQ_REQUIRE(cond, ...)                            \
  do {                                                   \
    if (!(cond)) {                                       \
      ::eq::check_fail(__FILE__, __LINE__, __VA_ARGS__); \
      throw ::eq::TestAbort("required check failed");    \
    }                                                    \
  } while (0)

#define EQ_TEST(name, flags)                                                  \
  static void eq_test_##name(::eq::Tb& tb);                                   \
  static ::eq::Registrar eq_registrar_##name(#name, flags, eq_test_##name);   \
  static void eq_test_##name(::eq::Tb& tb)

#endif
