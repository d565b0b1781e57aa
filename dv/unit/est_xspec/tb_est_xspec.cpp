#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "Vtic_est_xspec.h"
#include "port_bits.h"
#include "tic_model_spectral.h"
#include "unit_bench.h"
#include "verilated.h"

#ifndef NUM_CH
#error "NUM_CH must be defined"
#endif

namespace {

namespace sp = tic::spectral;

constexpr int kModes = NUM_CH / 2;
constexpr int kSpacing = 512 / NUM_CH;
constexpr int kRows = kSpacing / 2 + 1;
constexpr int kYmax = 19778;
constexpr int kExpMax = 18;
// architecture budget of a pass, and the length that the specification gives
constexpr int kPassBudget = 900;
constexpr int kPassBins = 512 - 5 * NUM_CH;
constexpr int kPassCycles = kPassBins + 8;
constexpr int kPassTimeout = 4000;
constexpr int kPeriod = 1024;

// fields of est_blk_sums_t from the lsb up
constexpr int kFields = 7;
constexpr int kFieldW[kFields] = {40, 40, 48, 48, 40, 48, 56};
constexpr const char* kFieldName[kFields] = {"ure", "uim", "vre", "vim", "s0", "s1", "s2"};
constexpr int kSumsW = 320;

// beat bins, and the fields of est_beat_ctx_t and est_beat_blk_t from the lsb up
constexpr int kBeatLo = 4;
constexpr int kBeatHi = 252;
constexpr int kCtxBinLsb = 39;
constexpr int kCtxValidLsb = 47;
constexpr int kBeatFields = 6;
constexpr int kBeatLsb[kBeatFields] = {0, 31, 62, 92, 137, 182};
constexpr int kBeatW[kBeatFields] = {31, 31, 30, 45, 45, 44};
constexpr bool kBeatSigned[kBeatFields] = {true, true, false, true, true, false};
constexpr const char* kBeatName[kBeatFields] = {"pre", "pim", "q", "tre", "tim", "tq"};
constexpr int kBeatValidLsb = 226;

struct Beat {
  bool valid;
  int bin;
  // mode, mirror, freq and factor, which the pass does not use
  uint64_t rest;
};

uint64_t beat_word(const Beat& beat) {
  return (static_cast<uint64_t>(beat.valid) << kCtxValidLsb) |
         (static_cast<uint64_t>(beat.bin & 0xFF) << kCtxBinLsb) |
         (beat.rest & ((1ull << kCtxBinLsb) - 1));
}

int64_t field_of(const sp::ModeSums& m, int field) {
  const int64_t v[kFields] = {m.ure, m.uim, m.vre, m.vim, m.s0, m.s1, m.s2};
  return v[field];
}

uint32_t pack(int32_t re, int32_t im) {
  return (static_cast<uint32_t>(re) & 0xFFFFu) | ((static_cast<uint32_t>(im) & 0xFFFFu) << 16);
}

// element j of row c is bin c + L j, a bin above 256 as the conjugate of its mirror
int row_bin(int row, int j) { return row + kSpacing * j; }

uint32_t bin_word(const sp::Spectrum& y, int b) {
  if (b <= 256) return pack(y.re[b], y.im[b]);
  return pack(y.re[512 - b], -y.im[512 - b]);
}

uint16_t weight_at(const uint16_t r[256], int b) {
  if (b > 256) b = 512 - b;
  return b == 256 ? 0 : r[b];
}

// bin below 256 of element j of row c, the one whose q leaves the pass
int q_bin(int row, int j) {
  const int b = row_bin(row, j);
  return b < 256 ? b : 512 - b;
}

struct RowWrite {
  int row;
  uint32_t word[NUM_CH];
  int exp;
  int buffer;
};

struct QOut {
  int row;
  int pos;
  bool last;
  uint32_t q;
  int exp;
  long cycle;
};

class Bench : public UnitBench<Vtic_est_xspec> {
 public:
  explicit Bench(uint32_t seed) : UnitBench(seed) {}

  void begin(const std::string& name) {
    open_case(name);
    writes_.clear();
    beat_fixed_ = false;
    write_gap_ = 0;
    max_gap_ = 0;
    dut_->i_rst_n = 0;
    idle_inputs();
    for (int i = 0; i < 4; ++i) clock();
    dut_->i_rst_n = 1;
    // the weights are cleared row by row after reset
    int guard = 0;
    do {
      clock();
    } while (dut_->o_busy && ++guard < 1000);
    if (dut_->o_busy) error("busy %d cycles after reset", guard);
  }

  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  // spectra

  sp::Spectrum random_spectrum(int amplitude) {
    sp::Spectrum y{};
    for (int f = 0; f <= 256; ++f) {
      y.re[f] = uniform(-amplitude, amplitude);
      y.im[f] = (f == 0 || f == 256) ? 0 : uniform(-amplitude, amplitude);
    }
    y.exp = uniform(0, kExpMax);
    return y;
  }

  sp::Spectrum extreme_spectrum() {
    sp::Spectrum y{};
    for (int f = 0; f <= 256; ++f) {
      y.re[f] = uniform(0, 1) ? kYmax : -kYmax;
      y.im[f] = (f == 0 || f == 256) ? 0 : (uniform(0, 1) ? kYmax : -kYmax);
    }
    y.exp = kExpMax;
    return y;
  }

  // a block of noise and tones through the transform model
  sp::Spectrum signal_spectrum(int noise, int tones) {
    int32_t s[sp::kNb];
    std::normal_distribution<double> gauss(0.0, noise);
    std::vector<double> freq;
    std::vector<double> amp;
    for (int t = 0; t < tones; ++t) {
      freq.push_back(std::uniform_real_distribution<double>(0.0, 0.5)(rng_));
      amp.push_back(std::uniform_real_distribution<double>(100.0, 1500.0)(rng_));
    }
    for (int n = 0; n < sp::kNb; ++n) {
      double v = gauss(rng_);
      for (int t = 0; t < tones; ++t) v += amp[t] * std::cos(2.0 * M_PI * freq[t] * n + t);
      const long x = std::lround(v);
      s[n] = static_cast<int32_t>(std::clamp(x, -4096L, 4095L));
    }
    return sp::transform(s);
  }

  // beat context

  Beat random_beat() {
    Beat beat;
    beat.valid = uniform(0, 3) != 0;
    beat.bin = uniform(kBeatLo, kBeatHi);
    beat.rest = (static_cast<uint64_t>(rng_()) << 32) | rng_();
    return beat;
  }

  // the context of every following pass, until the next case
  void set_beat(const Beat& beat) {
    beat_ = beat;
    beat_fixed_ = true;
  }

  // weights

  void random_weights(uint16_t r[256]) {
    r[0] = 0;
    for (int f = 1; f < 256; ++f) r[f] = static_cast<uint16_t>(uniform(0, 65535));
  }

  void edge_weights(uint16_t r[256]) {
    r[0] = 0;
    for (int f = 1; f < 256; ++f) {
      const int pick = uniform(0, 3);
      const int value = pick == 0 ? 0 : pick == 1 ? 65535 : pick == 2 ? 1 : uniform(0, 65535);
      r[f] = static_cast<uint16_t>(value);
    }
  }

  void formed_weights(uint16_t r[256]) {
    uint64_t p[256] = {};
    const int blocks = uniform(16, 40);
    for (int b = 0; b < blocks; ++b) {
      sp::power_add(p, signal_spectrum(uniform(1, 1500), uniform(0, 3)));
    }
    sp::form_weights(p, NUM_CH, uniform(0, 14), r);
  }

  // rows and weight rows in through the ports

  void queue_spectrum(int buffer, const sp::Spectrum& y, bool shuffle) {
    std::vector<int> order(kRows);
    for (int c = 0; c < kRows; ++c) order[c] = c;
    if (shuffle) std::shuffle(order.begin(), order.end(), rng_);
    for (int c : order) {
      RowWrite w;
      w.row = c;
      for (int j = 0; j < NUM_CH; ++j) w.word[j] = bin_word(y, row_bin(c, j));
      w.exp = y.exp;
      w.buffer = buffer;
      writes_.push_back(w);
    }
  }

  void write_spectrum(int buffer, const sp::Spectrum& y, bool shuffle, int max_gap) {
    max_gap_ = max_gap;
    queue_spectrum(buffer, y, shuffle);
    int guard = 0;
    while (!writes_.empty() && ++guard < 10000) step();
    if (!writes_.empty()) error("row writes did not drain");
  }

  void write_weights(const uint16_t r[256]) {
    std::vector<int> order(kRows);
    for (int c = 0; c < kRows; ++c) order[c] = c;
    std::shuffle(order.begin(), order.end(), rng_);
    for (int c : order) {
      dut_->i_r_we = 1;
      dut_->i_r_row = c;
      for (int j = 0; j < NUM_CH; ++j) put_bits(dut_->i_r_data, 16 * j, 16, weight_at(r, row_bin(c, j)));
      step();
      if (uniform(0, 3) == 0) step();
    }
  }

  // one pass over a buffer; rows of the other buffer may be queued meanwhile
  void pass(int buffer, const sp::Spectrum& y, const uint16_t r[256], bool back_to_back) {
    if (dut_->o_busy) error("pass requested while busy");
    q_out_.clear();
    done_count_ = 0;
    if (!beat_fixed_) beat_ = random_beat();
    dut_->i_beat = beat_word(beat_);
    dut_->i_start = 1;
    dut_->i_rd_buf = buffer;
    const long start = cycle_;
    step();
    long done_at = -1;
    while (cycle_ - start < kPassTimeout) {
      step();
      if (done_count_ != 0 && done_at < 0) {
        done_at = cycle_;
        break;
      }
      if (!dut_->o_busy) error("o_busy low before o_done");
    }
    if (done_at < 0) {
      error("no o_done within %d cycles", kPassTimeout);
      return;
    }
    const long length = done_at - start;
    if (length > max_length_) max_length_ = length;
    ++checks_;
    if (length > kPassBudget) error("pass took %ld cycles, budget %d", length, kPassBudget);
    if (length != kPassCycles) error("pass took %ld cycles, specified %d", length, kPassCycles);
    if (dut_->o_busy) error("o_busy high with o_done");

    check_sums(y, r);
    check_q(y);
    check_beat(buffer, y);
    ++checks_;
    if (dut_->o_exp != static_cast<uint32_t>(y.exp)) {
      error("o_exp %u, expected %d", dut_->o_exp, y.exp);
    }

    // sums and beat values hold until the next start while the context moves on, and
    // o_done stays single
    if (!back_to_back) {
      dut_->i_beat = beat_word(random_beat());
      const int hold = uniform(1, 40);
      for (int i = 0; i < hold; ++i) step();
      check_sums(y, r);
      check_beat(buffer, y);
    }
    ++checks_;
    if (done_count_ != 1) error("o_done %d times in one pass", done_count_);
  }

  long max_length() const { return max_length_; }
  bool writes_pending() const { return !writes_.empty(); }
  void set_max_gap(int gap) { max_gap_ = gap; }
  void hold_writes(int cycles) { write_gap_ = cycles; }
  long cycle() const { return cycle_; }

  void step() {
    drive_write();
    clock();
    sample();
    idle_strobes();
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
  }

 private:
  void idle_inputs() {
    dut_->i_row_valid = 0;
    dut_->i_row_idx = 0;
    dut_->i_row_exp = 0;
    dut_->i_wr_buf = 0;
    dut_->i_rd_buf = 0;
    idle_strobes();
  }

  void idle_strobes() {
    dut_->i_start = 0;
    dut_->i_r_we = 0;
    dut_->i_r_row = 0;
    dut_->i_row_valid = 0;
  }

  void drive_write() {
    if (writes_.empty()) return;
    if (write_gap_ > 0) {
      --write_gap_;
      return;
    }
    const RowWrite w = writes_.front();
    writes_.pop_front();
    dut_->i_row_valid = 1;
    dut_->i_row_idx = w.row;
    for (int j = 0; j < NUM_CH; ++j) put_bits(dut_->i_row, 32 * j, 32, w.word[j]);
    dut_->i_row_exp = w.exp;
    dut_->i_wr_buf = w.buffer;
    for (int j = 0; j < NUM_CH; ++j) rows_[w.buffer][w.row][j] = w.word[j];
    write_gap_ = max_gap_ > 0 ? uniform(0, max_gap_) : 0;
  }

  void clock() {
    dut_->i_clk = 0;
    dut_->eval();
    dut_->i_clk = 1;
    dut_->eval();
    ++cycle_;
  }

  void sample() {
    if (dut_->o_q_valid) {
      q_out_.push_back({static_cast<int>(dut_->o_q_row), static_cast<int>(dut_->o_q_pos),
                        dut_->o_q_last != 0, dut_->o_q, static_cast<int>(dut_->o_q_exp), cycle_});
    }
    if (dut_->o_done) ++done_count_;
  }

  void check_sums(const sp::Spectrum& y, const uint16_t r[256]) {
    const std::vector<sp::ModeSums> want = sp::block_sums(y, r, NUM_CH);
    for (int m = 0; m < kModes; ++m) {
      int lsb = m * kSumsW;
      for (int f = 0; f < kFields; ++f) {
        const int64_t got = sign_extend(get_bits(dut_->o_sum, lsb, kFieldW[f]), kFieldW[f]);
        const int64_t exp = field_of(want[m], f);
        ++checks_;
        if (got != exp) {
          error("mode %d %s %ld, model %ld", m + 1, kFieldName[f], static_cast<long>(got),
                static_cast<long>(exp));
        }
        lsb += kFieldW[f];
      }
    }
  }

  // Y(b) from the rows as written: a row entry is the value of its own bin, and a bin
  // above 256 is the conjugate of its mirror
  bool beat_reference(int buffer, int b, int64_t* re, int64_t* im) {
    std::vector<int> have(512, 0);
    std::vector<int64_t> bin_re(512, 0);
    std::vector<int64_t> bin_im(512, 0);
    for (int c = 0; c < kRows; ++c) {
      for (int j = 0; j < NUM_CH; ++j) {
        const int f = c + kSpacing * j;
        const uint32_t word = rows_[buffer][c][j];
        have[f] = 1;
        bin_re[f] = static_cast<int16_t>(word & 0xFFFFu);
        bin_im[f] = static_cast<int16_t>(word >> 16);
      }
    }
    if (have[b]) {
      *re = bin_re[b];
      *im = bin_im[b];
      return true;
    }
    if (have[512 - b]) {
      *re = bin_re[512 - b];
      *im = -bin_im[512 - b];
      return true;
    }
    return false;
  }

  void check_beat(int buffer, const sp::Spectrum& y) {
    const bool valid = get_bits(dut_->o_beat, kBeatValidLsb, 1) != 0;
    ++checks_;
    if (valid != beat_.valid) error("o_beat.valid %d, context %d", valid, beat_.valid);
    int64_t want[kBeatFields] = {};
    if (beat_.valid) {
      const int b = beat_.bin;
      int64_t re = 0;
      int64_t im = 0;
      ++checks_;
      if (!beat_reference(buffer, b, &re, &im)) {
        error("bin %d in no row", b);
        return;
      }
      // the rows come from the spectrum, so the two must agree
      if (re != y.re[b] || im != y.im[b]) {
        error("bin %d from the rows (%ld, %ld), spectrum (%d, %d)", b, static_cast<long>(re),
              static_cast<long>(im), y.re[b], y.im[b]);
      }
      sp::BeatCtx ctx;
      ctx.valid = true;
      ctx.bin = b;
      const sp::BeatBlock model = sp::beat_products(y, ctx);
      const int64_t values[kBeatFields] = {model.pre, model.pim, model.q,
                                           model.tre, model.tim, model.tq};
      std::copy(values, values + kBeatFields, want);
    }
    for (int f = 0; f < kBeatFields; ++f) {
      const uint64_t bits = get_bits(dut_->o_beat, kBeatLsb[f], kBeatW[f]);
      const int64_t got =
          kBeatSigned[f] ? sign_extend(bits, kBeatW[f]) : static_cast<int64_t>(bits);
      ++checks_;
      if (got != want[f]) {
        error("beat bin %d%s %s %ld, expected %ld", beat_.bin, beat_.valid ? "" : " (not valid)",
              kBeatName[f], static_cast<long>(got), static_cast<long>(want[f]));
      }
    }
  }

  // every unmasked bin of 1 .. 255 once, rows in order and not interleaved, the last q of a
  // row flagged, and two cycles or more between a row's last q and the next row's first
  void check_q(const sp::Spectrum& y) {
    std::vector<int> seen(256, 0);
    int row = -1;
    bool row_closed = true;
    long last_cycle = -10;
    for (const QOut& q : q_out_) {
      ++checks_;
      if (q.row != row) {
        if (!row_closed) error("row %d left before its last q", row);
        if (q.row < row) error("row %d after row %d", q.row, row);
        if (q.cycle - last_cycle < 3) error("row %d starts %ld cycles after the last q", q.row, q.cycle - last_cycle);
        row = q.row;
      }
      row_closed = q.last;
      last_cycle = q.cycle;
      if (q.row >= kRows || q.pos >= NUM_CH) {
        error("q row %d element %d", q.row, q.pos);
        continue;
      }
      const int f = q_bin(q.row, q.pos);
      if (f < 1 || f > 255 || sp::masked(f, NUM_CH)) {
        error("q of bin %d (row %d element %d)", f, q.row, q.pos);
        continue;
      }
      ++seen[f];
      if (q.q != sp::power(y, f)) error("q[%d] %u, model %u", f, q.q, sp::power(y, f));
      if (q.exp != y.exp) error("q[%d] exponent %d, expected %d", f, q.exp, y.exp);
    }
    if (!row_closed) error("last row without its last q");
    for (int f = 1; f < 256; ++f) {
      const int want = sp::masked(f, NUM_CH) ? 0 : 1;
      ++checks_;
      if (seen[f] != want) error("q[%d] out %d times, expected %d", f, seen[f], want);
    }
  }

  uint32_t rows_[2][kRows][NUM_CH] = {};
  std::deque<RowWrite> writes_;
  std::vector<QOut> q_out_;
  int write_gap_ = 0;
  int max_gap_ = 0;
  int done_count_ = 0;
  long max_length_ = 0;
  Beat beat_{};
  bool beat_fixed_ = false;
};

using Case = std::function<bool(Bench&)>;

bool random_spectrum(Bench& tb) {
  tb.begin("random_spectrum");
  uint16_t r[256];
  tb.random_weights(r);
  tb.write_weights(r);
  const sp::Spectrum y = tb.random_spectrum(kYmax);
  tb.write_spectrum(0, y, false, 0);
  tb.pass(0, y, r, false);
  return tb.end();
}

// largest magnitudes with full weights, the widest sums
bool extreme_spectrum(Bench& tb) {
  tb.begin("extreme_spectrum");
  uint16_t r[256];
  std::fill(r, r + 256, uint16_t{65535});
  tb.write_weights(r);
  for (int i = 0; i < 3; ++i) {
    const sp::Spectrum y = tb.extreme_spectrum();
    tb.write_spectrum(i & 1, y, true, 0);
    tb.pass(i & 1, y, r, false);
  }
  sp::Spectrum y{};
  for (int f = 0; f <= 256; ++f) {
    y.re[f] = (f & 1) ? -kYmax : kYmax;
    y.im[f] = (f == 0 || f == 256) ? 0 : -kYmax;
  }
  y.exp = 0;
  tb.write_spectrum(1, y, false, 0);
  tb.pass(1, y, r, false);
  return tb.end();
}

bool weight_edges(Bench& tb) {
  tb.begin("weight_edges");
  uint16_t r[256];
  for (int i = 0; i < 3; ++i) {
    tb.edge_weights(r);
    tb.write_weights(r);
    const sp::Spectrum y = tb.random_spectrum(kYmax);
    tb.write_spectrum(0, y, true, 1);
    tb.pass(0, y, r, false);
  }
  std::fill(r, r + 256, uint16_t{0});
  tb.write_weights(r);
  const sp::Spectrum y = tb.random_spectrum(kYmax);
  tb.write_spectrum(1, y, true, 1);
  tb.pass(1, y, r, false);
  return tb.end();
}

// weights formed from the power of transformed blocks, spectra of noise and tones
bool formed_weights(Bench& tb) {
  tb.begin("formed_weights");
  uint16_t r[256];
  for (int i = 0; i < 3; ++i) {
    tb.formed_weights(r);
    tb.write_weights(r);
    const sp::Spectrum y = tb.signal_spectrum(tb.uniform(1, 1500), tb.uniform(0, 3));
    tb.write_spectrum(i & 1, y, true, 0);
    tb.pass(i & 1, y, r, false);
  }
  return tb.end();
}

// a few tones on an empty spectrum, masked bins included
bool sparse_spectrum(Bench& tb) {
  tb.begin("sparse_spectrum");
  uint16_t r[256];
  tb.random_weights(r);
  tb.write_weights(r);
  for (int i = 0; i < 4; ++i) {
    sp::Spectrum y{};
    for (int t = 0; t < 1 + i; ++t) {
      const int f = tb.uniform(0, 256);
      y.re[f] = tb.uniform(-kYmax, kYmax);
      y.im[f] = (f == 0 || f == 256) ? 0 : tb.uniform(-kYmax, kYmax);
    }
    y.exp = tb.uniform(0, kExpMax);
    tb.write_spectrum(0, y, true, 2);
    tb.pass(0, y, r, false);
  }
  return tb.end();
}

// bins in any order with idle cycles between them, small values
bool bin_order(Bench& tb) {
  tb.begin("bin_order");
  uint16_t r[256];
  tb.random_weights(r);
  tb.write_weights(r);
  for (int i = 0; i < 3; ++i) {
    const sp::Spectrum y = tb.random_spectrum(i == 0 ? 3 : i == 1 ? 200 : kYmax);
    tb.write_spectrum(1, y, true, 5);
    tb.pass(1, y, r, false);
  }
  return tb.end();
}

// weights are 0 from reset until they are written, the q stream does not need them
bool reset_weights(Bench& tb) {
  tb.begin("reset_weights");
  uint16_t r[256] = {};
  const sp::Spectrum y = tb.random_spectrum(kYmax);
  tb.write_spectrum(1, y, true, 0);
  tb.pass(1, y, r, false);
  return tb.end();
}

// a pass every 1,024 cycles while the rows of the next block reach the other buffer in the
// transform's slots, the last of them two cycles before the next pass starts
bool back_to_back(Bench& tb) {
  tb.begin("back_to_back");
  uint16_t r[256];
  tb.formed_weights(r);
  tb.write_weights(r);
  constexpr int kBlocks = 8;
  std::vector<sp::Spectrum> blocks;
  for (int i = 0; i < kBlocks; ++i) {
    blocks.push_back(i % 3 == 0 ? tb.signal_spectrum(tb.uniform(1, 1500), tb.uniform(0, 2))
                                : tb.random_spectrum(tb.uniform(1, kYmax)));
  }
  tb.write_spectrum(0, blocks[0], true, 0);
  for (int i = 0; i < kBlocks; ++i) {
    const int buffer = i & 1;
    const long start = tb.cycle();
    if (i + 1 < kBlocks) {
      // rows from 31 cycles into the period, spread up to its end
      tb.hold_writes(31);
      tb.set_max_gap(i == 0 ? 0 : (kPeriod - 40) / kRows - 1);
      tb.queue_spectrum(buffer ^ 1, blocks[i + 1], true);
    }
    tb.pass(buffer, blocks[i], r, true);
    int guard = 0;
    while (tb.writes_pending() && ++guard < 4000) tb.step();
    if (tb.cycle() - start > kPeriod - 2) {
      tb.error("block %d took %ld cycles, more than the period", i, tb.cycle() - start);
    }
    while (tb.cycle() - start < kPeriod) tb.step();
  }
  return tb.end();
}

// the same buffer read twice, weights partly rewritten between the passes
bool repeat_pass(Bench& tb) {
  tb.begin("repeat_pass");
  uint16_t r[256];
  tb.random_weights(r);
  tb.write_weights(r);
  const sp::Spectrum y = tb.random_spectrum(kYmax);
  const sp::Spectrum other = tb.random_spectrum(kYmax);
  tb.write_spectrum(0, y, true, 0);
  tb.write_spectrum(1, other, true, 0);
  tb.pass(0, y, r, false);
  uint16_t fresh[256];
  tb.edge_weights(fresh);
  for (int f = 1; f < 256; ++f) fresh[f] = tb.uniform(0, 1) ? fresh[f] : r[f];
  tb.write_weights(fresh);
  tb.pass(0, y, fresh, false);
  tb.pass(1, other, fresh, false);
  tb.run(tb.uniform(0, 3));
  tb.pass(1, other, fresh, false);
  std::printf("  NUM_CH %d pass %ld cycles from i_start to o_done, budget %d\n", NUM_CH,
              tb.max_length(), kPassBudget);
  return tb.end();
}

// o_beat at every bin 4 .. 252, masked ones and row L/2 included, each pass on a new spectrum
bool beat_bins(Bench& tb) {
  tb.begin("beat_bins");
  uint16_t r[256];
  tb.random_weights(r);
  tb.write_weights(r);
  int masked = 0;
  for (int b = kBeatLo; b <= kBeatHi; ++b) {
    tb.set_beat({true, b, static_cast<uint64_t>(tb.uniform(0, 1 << 30))});
    const sp::Spectrum y = tb.random_spectrum(kYmax);
    const int buffer = tb.uniform(0, 1);
    tb.write_spectrum(buffer, y, true, 0);
    tb.pass(buffer, y, r, false);
    if (sp::masked(b, NUM_CH)) ++masked;
  }
  std::printf("  NUM_CH %d beat checked at %d bins, %d of them masked\n", NUM_CH,
              kBeatHi - kBeatLo + 1, masked);
  return tb.end();
}

// Y(b) at the corners of its range and at zero, every product at its extremes
bool beat_extreme(Bench& tb) {
  tb.begin("beat_extreme");
  uint16_t r[256];
  tb.random_weights(r);
  tb.write_weights(r);
  const int corner[][2] = {{kYmax, kYmax},  {kYmax, -kYmax}, {-kYmax, kYmax}, {-kYmax, -kYmax},
                           {kYmax, 0},      {0, -kYmax},     {-kYmax, 1},     {1, kYmax},
                           {0, 0},          {-1, 1},         {kYmax, -1},     {-kYmax, kYmax - 1}};
  int i = 0;
  for (const auto& value : corner) {
    // a random bin, row 0, row L/2, the masked classes L - 1 and 1, and the top bin
    const int kinds[] = {tb.uniform(kBeatLo, kBeatHi), kSpacing, kSpacing / 2,
                         kSpacing - 1, kSpacing + 1, kBeatHi};
    const int b = kinds[i % 6];
    sp::Spectrum y = tb.random_spectrum(kYmax);
    y.re[b] = value[0];
    y.im[b] = value[1];
    tb.set_beat({true, b, 0});
    tb.write_spectrum(i & 1, y, true, 0);
    tb.pass(i & 1, y, r, false);
    ++i;
  }
  return tb.end();
}

// no valid context: every value 0, whatever the bin holds
bool beat_invalid(Bench& tb) {
  tb.begin("beat_invalid");
  uint16_t r[256];
  tb.random_weights(r);
  tb.write_weights(r);
  const int bins[] = {0, kBeatLo, kSpacing, kSpacing - 1, kBeatHi, 255, tb.uniform(0, 255)};
  int i = 0;
  for (int b : bins) {
    const sp::Spectrum y = tb.extreme_spectrum();
    tb.set_beat({false, b, (static_cast<uint64_t>(tb.rng()()) << 32) | tb.rng()()});
    tb.write_spectrum(i & 1, y, true, 0);
    tb.pass(i & 1, y, r, false);
    ++i;
  }
  return tb.end();
}

// the context changes from pass to pass: valid and not, new bins on one buffer, passes
// right after each other and with gaps
bool beat_context(Bench& tb) {
  tb.begin("beat_context");
  uint16_t r[256];
  tb.formed_weights(r);
  tb.write_weights(r);
  const sp::Spectrum y0 = tb.random_spectrum(kYmax);
  const sp::Spectrum y1 = tb.signal_spectrum(tb.uniform(1, 1500), 2);
  tb.write_spectrum(0, y0, true, 0);
  tb.write_spectrum(1, y1, true, 0);
  const bool valid[] = {true, false, true, true, false, false, true, false, true, true};
  for (int i = 0; i < 10; ++i) {
    tb.set_beat({valid[i], tb.uniform(kBeatLo, kBeatHi), static_cast<uint64_t>(tb.rng()())});
    const int buffer = tb.uniform(0, 1);
    tb.pass(buffer, buffer ? y1 : y0, r, i % 3 == 0);
    if (i % 3 == 1) tb.run(tb.uniform(0, 5));
  }
  return tb.end();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench tb(static_cast<uint32_t>(seed_plusarg()));
  const std::vector<Case> cases = {random_spectrum, extreme_spectrum, weight_edges,
                                   formed_weights,  sparse_spectrum,  bin_order,
                                   reset_weights,   back_to_back,     repeat_pass,
                                   beat_bins,       beat_extreme,     beat_invalid,
                                   beat_context};
  return run_cases(tb, cases);
}
