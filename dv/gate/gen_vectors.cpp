#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <deque>

#include "adc_model.h"
#include "tic_model_dp.h"
#include "tic_model_est.h"
#include "tic_regs.h"

namespace {

constexpr int kNumCh = 8;
constexpr int kDataW = 12;
constexpr int kDiffTaps = 15;
constexpr int kResetCycles = 6;
constexpr int kLatency = 12;

// window 0 starts in bypass and window 1 is the first that can be eligible, so the first loop
// result swaps in at the start of window 3, after 3 x 2,048 cycles
constexpr uint64_t kWindowCycles = uint64_t{1} << (12 + 3 - 4);
constexpr uint64_t kSwapCycle = kResetCycles + 3 * kWindowCycles;
constexpr uint64_t kLastCycle = kSwapCycle + 300;

// reset values of the registers the estimation models follow
constexpr uint32_t kCtrlReset = TIC_CTRL_OFF_EN | TIC_CTRL_GAIN_EN | TIC_CTRL_SKEW_EN;

int32_t sign_extend(uint32_t v, int width) {
  const uint32_t m = 1u << (width - 1);
  return static_cast<int32_t>(((v & ((1u << width) - 1u)) ^ m) - m);
}

class Gen {
 public:
  Gen(FILE* out, uint64_t seed)
      : model_(kNumCh, kDataW, kDiffTaps),
        adc_(kNumCh, kDataW, seed),
        head_(kNumCh),
        stats_(kNumCh),
        loop_(kNumCh, kDataW),
        coef_(kNumCh),
        out_(out) {
    adc_.randomize(48.0, 0.02, 0.004);
    adc_.add_tone(0.1371, 0.45, 0.3);
    adc_.add_noise_band(0.05, 0.35, 0.08, 64);
    adc_.commit();
    loop_cfg_.ko = 8;
    loop_cfg_.kg = 4;
    loop_cfg_.ks = 4;
    loop_cfg_.kl = 0;
    loop_cfg_.conv_off = tic::conv_off_reset(kDataW);
    loop_cfg_.conv_gain = 32768;
    loop_cfg_.conv_skew = 4096;
    loop_cfg_.conv_windows = 48;
  }

  uint64_t cycle() const { return cycle_; }
  int result_swaps() const { return result_swaps_; }
  uint64_t first_result_cycle() const { return first_result_cycle_; }
  const tic::CoefBank& bank_before_result() const { return bank_before_result_; }
  const tic::CoefBank& active() const { return coef_.active; }

  void step(tic::DpIn in) {
    int32_t codes[tic::kDpLanes];
    uint16_t ovr = 0;
    adc_.next_word(codes, &ovr);
    in.valid = in.rst_n && (cycle_ % 23) != 7;
    for (int l = 0; l < tic::kDpLanes; ++l) in.x[l] = codes[l];
    in.ovr = ovr;

    if (!in.rst_n) reset_est();

    // swap decision at the window start, with the registers from before this cycle's write
    const uint64_t position = head_.count();
    bool resync = false;
    if (in.rst_n && position == 0) {
      const tic::CoefModel::SwapKind kind =
          coef_.window_start(head_.apply_pending(), mode() == TIC_MODE_TRACKING, fg_);
      if (kind == tic::CoefModel::kApply) loop_.override_applied();
      if (kind == tic::CoefModel::kResult && result_swaps_++ == 0) {
        first_result_cycle_ = cycle_;
        result_epoch_ = coef_.epoch;
      }
      // the datapath model leaves a tracking bank unknown, so it takes the bank of the loop model
      resync = mode() == TIC_MODE_TRACKING && kind != tic::CoefModel::kApply;
      if (resync) {
        if (kind == tic::CoefModel::kResult) bank_before_result_ = bank_of(model_.active());
        model_.set_active(tic::CoefSet(coef_.active, kNumCh), coef_.epoch);
      }
    }

    if (in.rst_n && mode() != TIC_MODE_TRACKING) loop_.restart_schedule();
    const tic::DpOut o = model_.step(in);
    if (resync) model_.set_active(tic::CoefSet(coef_.active, kNumCh), coef_.epoch);
    if (o.apb_done) last_ = o;
    if (in.rst_n) estimate(in, o, position);
    if (in.rst_n && o.apb_done && in.pwrite && !o.pslverr) write_shadow(in.paddr, in.pwdata);

    const bool known = o.valid && o.data_known;
    const bool after_result = known && result_epoch_ != 0 && o.epoch >= result_epoch_;
    const uint32_t mask = (1u << kDataW) - 1u;
    std::fprintf(out_, "%d %d %04x", in.rst_n, in.valid, in.ovr);
    for (int l = tic::kDpLanes - 1; l >= 0; --l) std::fprintf(out_, " %03x", in.x[l] & mask);
    std::fprintf(out_, " %d %d %d %03x %08x %x", in.psel, in.penable, in.pwrite, in.paddr, in.pwdata,
                 in.pstrb);
    std::fprintf(out_, " %d %d %d %04x", o.valid, known, after_result, o.ovr);
    for (int l = tic::kDpLanes - 1; l >= 0; --l) std::fprintf(out_, " %04x", o.y[l] & 0xFFFF);
    std::fprintf(out_, " %d %d %08x %08x\n", o.apb_done, o.pslverr, o.prdata,
                 o.apb_done ? o.prdata_known : 0u);
    ++cycle_;
  }

  void idle(int cycles, bool rst_n = true) {
    for (int i = 0; i < cycles; ++i) {
      tic::DpIn in;
      in.rst_n = rst_n;
      step(in);
    }
  }

  void write(uint32_t addr, uint32_t data) { transfer(true, addr, data); }
  void read(uint32_t addr) { transfer(false, addr, 0); }

 private:
  unsigned mode() const { return ctrl_ & TIC_CTRL_MODE_MASK; }
  unsigned loop_en() const { return (ctrl_ >> 4) & 7u; }

  static tic::CoefBank bank_of(const tic::CoefSet& set) {
    tic::CoefBank bank;
    for (int c = 0; c < kNumCh; ++c) {
      bank.off[c] = set.off[c];
      bank.gain[c] = set.gain[c];
      bank.skew[c] = set.skew[c];
    }
    return bank;
  }

  void reset_est() {
    head_.reset();
    stats_.reset();
    loop_.reset();
    coef_.reset();
    pipe_.assign(kLatency, tic::HeadTag());
    judged_.clear();
    ctrl_ = kCtrlReset;
    fg_ = tic::CoefBank();
    engine_en_ = 0;
    engine_watch_ = false;
  }

  // head, statistics and loop on the word the datapath model puts out in this cycle
  void estimate(const tic::DpIn& in, const tic::DpOut& o, uint64_t position) {
    if (engine_watch_ && coef_.result_pending() && (engine_en_ & ~loop_en()) != 0) coef_.cancel();

    const tic::HeadTag tag = head_.step(in.valid, mode(), 12);
    pipe_.push_back(tag);
    const tic::HeadTag word_tag = pipe_.front();
    pipe_.pop_front();
    if (o.valid != word_tag.valid) {
      std::fprintf(stderr, "gen_vectors: cycle %" PRIu64 ", datapath and head models disagree\n",
                   cycle_);
      std::exit(1);
    }

    tic::EstWord w;
    w.valid = word_tag.valid;
    w.wstart = word_tag.wstart;
    w.bypass = word_tag.bypass;
    w.apply = word_tag.apply;
    w.tracking = word_tag.tracking;
    for (int l = 0; l < tic::est::kLanes; ++l) w.data[l] = static_cast<int16_t>(o.y[l]);
    w.ovr = o.ovr;
    stats_.push(w, word_tag.win_log2);
    for (const tic::WindowVerdict& v : stats_.windows) judged_.push_back(v);
    stats_.windows.clear();
    while (stats_.blocks.size() > 64) stats_.blocks.pop_front();
    while (stats_.sub_blocks.size() > 1024) stats_.sub_blocks.pop_front();

    // verdict on the window before at a fixed position, engine start in the next cycle
    const uint64_t verdict = 16 * kNumCh + kNumCh + 52;
    if (position == verdict) {
      while (!judged_.empty() && judged_.front().window + 1 < tag.window) judged_.pop_front();
      if (!judged_.empty() && judged_.front().window + 1 == tag.window &&
          !judged_.front().eligible)
        judged_.pop_front();
    }
    if (position == verdict + 1 && !judged_.empty() && judged_.front().window + 1 == tag.window) {
      const tic::LoopRun run = loop_.run(judged_.front().snap, coef_.state, loop_cfg_, loop_en());
      coef_.post_result(run.result);
      engine_en_ = loop_en();
      engine_watch_ = true;
      judged_.pop_front();
    }

    if (engine_watch_ && coef_.result_pending() && mode() != TIC_MODE_TRACKING) coef_.cancel();
  }

  // only the registers this sequence writes that the estimation models depend on
  void write_shadow(uint32_t addr, uint32_t data) {
    if (addr == TIC_REG_CTRL) {
      ctrl_ = data & 0x73u;
    } else if (addr == TIC_REG_APPLY) {
      if (data & 1u) head_.request_apply();
    } else if ((addr & ~0x3Fu) == TIC_REG_FG_OFF(0)) {
      fg_.off[(addr & 0x3Fu) / 4] = sign_extend(data, 14);
    } else if ((addr & ~0x3Fu) == TIC_REG_FG_GAIN(0)) {
      fg_.gain[(addr & 0x3Fu) / 4] = sign_extend(data, 16);
    } else if ((addr & ~0x3Fu) == TIC_REG_FG_SKEW(0)) {
      fg_.skew[(addr & 0x3Fu) / 4] = sign_extend(data, 13);
    }
  }

  void transfer(bool write, uint32_t addr, uint32_t data) {
    tic::DpIn in;
    in.psel = true;
    in.pwrite = write;
    in.paddr = addr;
    in.pwdata = data;
    in.pstrb = write ? 0xF : 0x0;
    step(in);
    in.penable = true;
    last_.apb_done = false;
    for (int wait = 0; wait < 4 && !last_.apb_done; ++wait) step(in);
    if (!last_.apb_done) {
      std::fprintf(stderr, "gen_vectors: no APB response at 0x%03x\n", addr);
      std::exit(1);
    }
    idle(1);
  }

  tic::DpModel model_;
  tic::AdcModel adc_;
  tic::HeadModel head_;
  tic::StatsModel stats_;
  tic::LoopModel loop_;
  tic::CoefModel coef_;
  tic::LoopCfg loop_cfg_;
  std::deque<tic::HeadTag> pipe_;
  std::deque<tic::WindowVerdict> judged_;
  uint32_t ctrl_ = kCtrlReset;
  tic::CoefBank fg_;
  unsigned engine_en_ = 0;
  bool engine_watch_ = false;
  int result_swaps_ = 0;
  uint64_t first_result_cycle_ = 0;
  uint64_t result_epoch_ = 0;
  tic::CoefBank bank_before_result_;
  FILE* out_;
  tic::DpOut last_{};
  uint64_t cycle_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  if (argc != 2) {
    std::fprintf(stderr, "usage: gen_vectors FILE\n");
    return 2;
  }
  FILE* out = std::fopen(argv[1], "w");
  if (!out) {
    std::fprintf(stderr, "gen_vectors: cannot write %s\n", argv[1]);
    return 1;
  }

  Gen gen(out, 7);
  gen.idle(kResetCycles, false);

  // identity and reset values
  for (uint32_t addr : {TIC_REG_ID, TIC_REG_VERSION, TIC_REG_CONFIG, TIC_REG_CTRL, TIC_REG_WINDOW,
                        TIC_REG_STEP, TIC_REG_STATUS})
    gen.read(addr);

  // foreground set, applied at the start of window 1, then tracking
  for (uint32_t c = 0; c < kNumCh; ++c) {
    gen.write(TIC_REG_FG_OFF(c), (c * 517u + 40u) & 0x3FFFu);
    gen.write(TIC_REG_FG_GAIN(c), ((c & 1u) ? 0xFD00u : 0x0280u) + c * 11u);
    gen.write(TIC_REG_FG_SKEW(c), ((c & 2u) ? 0x1F80u : 0x0060u) + c);
  }
  gen.write(TIC_REG_APPLY, 1);
  gen.write(TIC_REG_CTRL, TIC_MODE_TRACKING | TIC_CTRL_OFF_EN | TIC_CTRL_GAIN_EN | TIC_CTRL_SKEW_EN);
  gen.write(TIC_REG_IRQ_EN, 0x7);
  gen.write(0xFFCu, 0);  // unmapped, answered with PSLVERR

  // readback of the active bank while the traffic runs through the swaps
  while (gen.cycle() < kLastCycle - 64) {
    for (uint32_t c = 0; c < kNumCh && gen.cycle() < kLastCycle - 64; ++c) {
      gen.read(TIC_REG_ACT_OFF(c));
      gen.read(TIC_REG_ACT_GAIN(c));
      gen.read(TIC_REG_ACT_SKEW(c));
      gen.read(TIC_REG_EPOCH);
      gen.idle(gen.cycle() > kSwapCycle ? 4 : 40);
    }
  }
  gen.idle(static_cast<int>(kLastCycle - gen.cycle()));
  std::fclose(out);

  if (gen.result_swaps() == 0) {
    std::fprintf(stderr, "gen_vectors: no loop result swapped in within %" PRIu64 " cycles\n",
                 kLastCycle);
    return 1;
  }
  const tic::CoefBank& before = gen.bank_before_result();
  const tic::CoefBank& after = gen.active();
  int changed = 0;
  for (int c = 0; c < kNumCh; ++c) {
    changed += before.off[c] != after.off[c];
    changed += before.gain[c] != after.gain[c];
    changed += before.skew[c] != after.skew[c];
  }
  std::printf("gen_vectors: %" PRIu64 " cycles, loop result swapped in at cycle %" PRIu64
              ", %d of %d coefficients changed\n",
              kLastCycle, gen.first_result_cycle(), changed, 3 * kNumCh);
  if (changed == 0) {
    std::fprintf(stderr, "gen_vectors: the loop result left the active bank as it was\n");
    return 1;
  }
  return 0;
}
