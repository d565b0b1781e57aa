#include "tb.h"

#include <cstdio>

#include "Vtic_eq_top.h"
#include "verilated.h"

#ifndef EQ_NUM_CH
#error "EQ_NUM_CH must be defined by the build"
#endif

namespace eq {

namespace {

constexpr int kWriteWaits = 0;
constexpr int kReadWaits = 1;
constexpr int kMaxWaits = 8;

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
  top_ = std::make_unique<Vtic_eq_top>(ctx_, "top");
  top_->i_clk = 0;
  top_->i_rst_n = 1;
  top_->i_valid = 0;
  top_->i_psel = 0;
  top_->i_penable = 0;
  top_->i_pwrite = 0;
  top_->eval();
}

Tb::~Tb() { top_->final(); }

int Tb::num_ch() const { return EQ_NUM_CH; }
int Tb::in_w() const { return EQ_IN_W; }
int Tb::shapes() const { return EQ_SHAPES_N; }
int Tb::taps() const { return EQ_BASIS_TAPS; }

int32_t Tb::rand_int(int32_t lo, int32_t hi) {
  std::uniform_int_distribution<int32_t> d(lo, hi);
  return d(rng_);
}

double Tb::rand_unit() {
  std::uniform_real_distribution<double> u(0.0, 1.0);
  return u(rng_);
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
  pins_.psel = false;
  pins_.penable = false;
  rst_n_ = false;
  step(static_cast<uint64_t>(cycles));
  rst_n_ = true;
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
  Vtic_eq_top& t = *top_;
  t.i_clk = 0;
  t.i_rst_n = rst_n_;
  t.i_valid = io.in.valid;
  for (int l = 0; l < kLanes; ++l)
    put_field(t.i_data, l * EQ_IN_W, EQ_IN_W,
              static_cast<uint32_t>(io.in.s[l]) & ((1u << EQ_IN_W) - 1));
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
    io.out.y[l] = sign_extend(get_field(t.o_data, l * kOutW, kOutW), kOutW);
  io.out.ovr = t.o_ovr;
  io.prdata = t.o_prdata;
  io.pready = t.o_pready;
  io.pslverr = t.o_pslverr;
  io.irq = t.o_irq;

  // port rules of every cycle
  const auto cyc = static_cast<unsigned long long>(cycle_);
  if (!rst_n_) {
    EQ_CHECK(!io.out.valid, "cycle %llu: o_valid high in reset", cyc);
    EQ_CHECK(!io.pready, "cycle %llu: o_pready high in reset", cyc);
    EQ_CHECK(!io.irq, "cycle %llu: o_irq high in reset", cyc);
    seen_reset_ = true;
  }
  if (seen_reset_ && rst_n_ && !io.out.valid)
    EQ_CHECK(io.out.ovr == 0, "cycle %llu: o_ovr 0x%04x with o_valid low", cyc, io.out.ovr);

  last_ = io;
  for (auto& o : observers_) o.second(io);
  if (capture_on_) captured_.push_back(io.out);

  // rising edge
  t.i_clk = 1;
  t.eval();
  ctx_->timeInc(1);
  if (ctx_->gotError()) {
    check_fail(__FILE__, __LINE__, "cycle %llu: rtl assertion or $error (see log)", cyc);
    ctx_->gotError(false);
  }
  if (ctx_->gotFinish()) {
    check_fail(__FILE__, __LINE__, "cycle %llu: $finish called by the rtl", cyc);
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

ApbResult Tb::transfer(bool write, uint32_t addr, uint32_t data, uint8_t strb, int idle) {
  ApbResult r;
  if (idle < 0) idle = random_idle_ > 0 ? rand_int(0, random_idle_) : 0;
  pins_.psel = false;
  pins_.penable = false;
  step(static_cast<uint64_t>(idle));

  // setup, with the don't-care pins of a read drawn at random
  pins_.psel = true;
  pins_.penable = false;
  pins_.pwrite = write;
  pins_.paddr = addr;
  pins_.pwdata = write ? data : static_cast<uint32_t>(rng_());
  pins_.pstrb = write ? strb : static_cast<uint8_t>(rng_() & 0xF);
  pins_.pprot = static_cast<uint8_t>(rng_() & 0x7);
  step_one();

  // access, every pin held through the wait cycles
  pins_.penable = true;
  int waits = 0;
  for (;;) {
    step_one();
    if (last_.pready) break;
    if (++waits > kMaxWaits) {
      r.timeout = true;
      check_fail(__FILE__, __LINE__, "apb %s 0x%03x: no o_pready after %d wait cycles",
                 write ? "write" : "read", addr, kMaxWaits);
      break;
    }
  }
  r.data = last_.prdata;
  r.slverr = last_.pslverr;
  r.cycle = last_.cycle;
  r.waits = waits;
  if (apb_checks_ && !r.timeout) {
    const int expect = write ? kWriteWaits : kReadWaits;
    EQ_CHECK(waits == expect, "apb %s 0x%03x: %d wait cycles, expected %d",
             write ? "write" : "read", addr, waits, expect);
  }

  pins_.psel = false;
  pins_.penable = false;
  return r;
}

ApbResult Tb::apb_write(uint32_t addr, uint32_t data, uint8_t strb, int idle) {
  return transfer(true, addr, data, strb, idle);
}

ApbResult Tb::apb_read(uint32_t addr, int idle) { return transfer(false, addr, 0, 0, idle); }

}  // namespace eq
