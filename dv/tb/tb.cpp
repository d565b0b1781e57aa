#include "tb.h"

#include <cstdio>

#include "Vtic_top.h"
#include "verilated.h"

#ifndef TIC_NUM_CH
#error "TIC_NUM_CH must be defined by the build"
#endif

namespace tic {

namespace {

constexpr int kInWords = (kLanes * TIC_DATA_W + 31) / 32;
constexpr int kOutWords = kLanes * 16 / 32;

template <typename W>
void put_field(W& wide, int lsb, int width, uint32_t value) {
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1u)
      wide[bit / 32] |= mask;
    else
      wide[bit / 32] &= ~mask;
  }
}

template <typename W>
uint32_t get_field(const W& wide, int lsb, int width) {
  uint32_t v = 0;
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    v |= ((wide[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return v;
}

int32_t sign_extend(uint32_t v, int width) {
  const uint32_t m = 1u << (width - 1);
  return static_cast<int32_t>((v ^ m) - m);
}

}  // namespace

Tb::Tb(VerilatedContext* ctx, uint64_t seed, uint64_t cycle_limit)
    : ctx_(ctx), seed_(seed), rng_(seed), cycle_limit_(cycle_limit) {
  top_ = std::make_unique<Vtic_top>(ctx_, "top");
  top_->i_clk = 0;
  top_->i_rst_n = 1;
  top_->i_valid = 0;
  top_->i_psel = 0;
  top_->i_penable = 0;
  top_->i_pwrite = 0;
  top_->eval();
}

Tb::~Tb() { top_->final(); }

int Tb::num_ch() const { return TIC_NUM_CH; }
int Tb::data_w() const { return TIC_DATA_W; }
int Tb::diff_taps() const { return TIC_DIFF_TAPS; }

uint64_t Tb::window_cycles(int win_log2) const {
  int lg = 0;
  while ((1 << lg) < num_ch()) ++lg;
  return uint64_t{1} << (win_log2 + lg - 4);
}

int32_t Tb::rand_int(int32_t lo, int32_t hi) {
  std::uniform_int_distribution<int32_t> d(lo, hi);
  return d(rng_);
}

uint64_t Tb::rand_bits(int bits) {
  const uint64_t v = rng_();
  return bits >= 64 ? v : (v & ((uint64_t{1} << bits) - 1));
}

Word Tb::random_word(double valid_prob, double ovr_prob) {
  std::uniform_real_distribution<double> u(0.0, 1.0);
  Word w;
  w.valid = u(rng_) < valid_prob;
  for (int l = 0; l < kLanes; ++l) {
    w.s[l] = rand_int(sample_min(), sample_max());
    if (u(rng_) < ovr_prob) w.ovr |= static_cast<uint16_t>(1u << l);
  }
  return w;
}

void Tb::push_word(bool valid, const std::array<int32_t, kLanes>& s, uint16_t ovr) {
  Word w;
  w.valid = valid;
  w.s = s;
  w.ovr = ovr;
  queue_.push_back(w);
}

int Tb::add_observer(std::function<void(const CycleIo&)> fn) {
  observers_.emplace_back(next_observer_, std::move(fn));
  return next_observer_++;
}

void Tb::remove_observer(int id) {
  for (auto it = observers_.begin(); it != observers_.end(); ++it) {
    if (it->first == id) {
      observers_.erase(it);
      return;
    }
  }
}

Word Tb::next_word() {
  if (!queue_.empty()) {
    Word w = queue_.front();
    queue_.pop_front();
    return w;
  }
  if (source_) return source_(cycle_);
  return Word{};
}

void Tb::step(uint64_t n) {
  for (uint64_t i = 0; i < n; ++i) step_one();
}

void Tb::run_until(uint64_t cycle) {
  while (cycle_ < cycle) step_one();
}

void Tb::reset(int cycles) {
  const ApbPins saved = pins_;
  pins_ = ApbPins{};
  rst_n_ = false;
  step(cycles);
  rst_n_ = true;
  pins_ = saved;
  pins_.psel = false;
  pins_.penable = false;
}

void Tb::step_one() {
  if (cycle_ >= cycle_limit_) {
    check_fail(__FILE__, __LINE__, "watchdog: cycle limit %llu reached",
               static_cast<unsigned long long>(cycle_limit_));
    throw TestAbort("watchdog");
  }

  CycleIo io;
  io.cycle = cycle_;
  io.rst_n = rst_n_;
  io.in = next_word();
  io.apb = pins_;

  // drive
  Vtic_top& t = *top_;
  t.i_clk = 0;
  t.i_rst_n = rst_n_;
  t.i_valid = io.in.valid;
  for (int l = 0; l < kLanes; ++l)
    put_field(t.i_data, l * TIC_DATA_W, TIC_DATA_W,
              static_cast<uint32_t>(io.in.s[l]) & ((1u << TIC_DATA_W) - 1));
  t.i_ovr = io.in.ovr;
  t.i_psel = pins_.psel;
  t.i_penable = pins_.penable;
  t.i_pwrite = pins_.pwrite;
  t.i_paddr = pins_.paddr & 0xFFFu;
  t.i_pwdata = pins_.pwdata;
  t.i_pstrb = pins_.pstrb & 0xFu;
  t.i_pprot = pins_.pprot & 0x7u;
  t.eval();

  // sample
  io.out.cycle = cycle_;
  io.out.valid = t.o_valid;
  for (int l = 0; l < kLanes; ++l)
    io.out.y[l] = sign_extend(get_field(t.o_data, l * 16, 16), 16);
  io.out.ovr = t.o_ovr;
  io.prdata = t.o_prdata;
  io.pready = t.o_pready;
  io.pslverr = t.o_pslverr;
  io.irq = t.o_irq;

  // port rules that hold in every cycle
  if (!rst_n_) {
    TIC_CHECK(!io.out.valid, "cycle %llu: o_valid high in reset",
              static_cast<unsigned long long>(cycle_));
    TIC_CHECK(!io.pready, "cycle %llu: o_pready high in reset",
              static_cast<unsigned long long>(cycle_));
    TIC_CHECK(!io.irq, "cycle %llu: o_irq high in reset",
              static_cast<unsigned long long>(cycle_));
  }
  // state before the first reset is random, so the rest waits for it; o_ovr
  // in reset has a test of its own
  if (!rst_n_) seen_reset_ = true;
  if (seen_reset_ && rst_n_ && !io.out.valid)
    TIC_CHECK(io.out.ovr == 0, "cycle %llu: o_ovr 0x%04x with o_valid low",
              static_cast<unsigned long long>(cycle_), io.out.ovr);
  const bool read_done = pins_.psel && pins_.penable && !pins_.pwrite && io.pready;
  if (seen_reset_ && !read_done)
    TIC_CHECK(io.prdata == 0, "cycle %llu: o_prdata 0x%08x outside the last cycle of a read",
              static_cast<unsigned long long>(cycle_), io.prdata);

  last_ = io;
  for (auto& o : observers_) o.second(io);
  if (sink_) sink_(io.out);
  if (capture_on_) captured_.push_back(io.out);

  // rising edge
  t.i_clk = 1;
  t.eval();
  ctx_->timeInc(1);
  if (ctx_->gotError()) {
    check_fail(__FILE__, __LINE__, "cycle %llu: rtl assertion or $error (see log)",
               static_cast<unsigned long long>(cycle_));
    ctx_->gotError(false);
  }
  if (ctx_->gotFinish()) {
    check_fail(__FILE__, __LINE__, "cycle %llu: $finish called by the rtl",
               static_cast<unsigned long long>(cycle_));
    throw TestAbort("$finish");
  }
  t.i_clk = 0;
  t.eval();
  ctx_->timeInc(1);
  ++cycle_;
}

int Tb::write_idle_for(uint64_t t) const {
  const int64_t idle = static_cast<int64_t>(t) - 1 - static_cast<int64_t>(cycle_);
  if (idle < 0) {
    check_fail(__FILE__, __LINE__, "write cannot complete in cycle %llu from cycle %llu",
               static_cast<unsigned long long>(t), static_cast<unsigned long long>(cycle_));
    throw TestAbort("write_idle_for");
  }
  return static_cast<int>(idle);
}

ApbResult Tb::transfer(bool write, uint32_t addr, uint32_t data, uint8_t strb, int idle,
                       int max_wait) {
  ApbResult r;
  pins_.psel = false;
  pins_.penable = false;
  step(static_cast<uint64_t>(idle < 0 ? 0 : idle));

  // setup
  pins_.psel = true;
  pins_.penable = false;
  pins_.pwrite = write;
  pins_.paddr = addr;
  pins_.pwdata = write ? data : static_cast<uint32_t>(rng_());
  pins_.pstrb = write ? strb : static_cast<uint8_t>(rng_() & 0xF);
  pins_.pprot = static_cast<uint8_t>(rng_() & 0x7);
  step_one();

  // access
  pins_.penable = true;
  int waits = 0;
  for (;;) {
    step_one();
    if (last_.pready) break;
    if (++waits > max_wait) {
      r.timeout = true;
      check_fail(__FILE__, __LINE__, "apb %s 0x%03x: no o_pready after %d wait cycles",
                 write ? "write" : "read", addr, max_wait);
      break;
    }
  }
  r.data = last_.prdata;
  r.slverr = last_.pslverr;
  r.cycle = last_.cycle;
  if (apb_checks_ && !r.timeout) {
    const int expect = write ? 0 : 1;
    TIC_CHECK(waits == expect, "apb %s 0x%03x: %d wait cycles, expected %d",
              write ? "write" : "read", addr, waits, expect);
  }

  pins_.psel = false;
  pins_.penable = false;
  pins_.pwrite = false;
  return r;
}

ApbResult Tb::apb_write(uint32_t addr, uint32_t data, uint8_t strb, int idle, int max_wait) {
  return transfer(true, addr, data, strb, idle, max_wait);
}

ApbResult Tb::apb_read(uint32_t addr, int idle, int max_wait) {
  return transfer(false, addr, 0, 0, idle, max_wait);
}

}  // namespace tic
