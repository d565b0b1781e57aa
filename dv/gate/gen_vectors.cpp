#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <string>

#include "adc_model.h"
#include "tic_model_dp.h"
#include "tic_regs.h"

namespace {

constexpr int kNumCh = 8;
constexpr int kDataW = 12;
constexpr int kDiffTaps = 15;
constexpr int kResetCycles = 6;

// the first loop result can swap in at the start of window 2, after 4,096 cycles
constexpr uint64_t kLastCycle = 4000;

class Gen {
 public:
  Gen(FILE* out, uint64_t seed) : model_(kNumCh, kDataW, kDiffTaps), adc_(kNumCh, kDataW, seed), out_(out) {
    adc_.randomize(48.0, 0.02, 0.004);
    adc_.add_tone(0.1371, 0.45, 0.3);
    adc_.add_noise_band(0.05, 0.35, 0.08, 64);
    adc_.commit();
  }

  uint64_t cycle() const { return cycle_; }

  void step(tic::DpIn in) {
    int32_t codes[tic::kDpLanes];
    uint16_t ovr = 0;
    adc_.next_word(codes, &ovr);
    in.valid = in.rst_n && (cycle_ % 23) != 7;
    for (int l = 0; l < tic::kDpLanes; ++l) in.x[l] = codes[l];
    in.ovr = ovr;
    const tic::DpOut o = model_.step(in);
    if (o.apb_done) last_ = o;

    const uint32_t mask = (1u << kDataW) - 1u;
    std::fprintf(out_, "%d %d %04x", in.rst_n, in.valid, in.ovr);
    for (int l = tic::kDpLanes - 1; l >= 0; --l) std::fprintf(out_, " %03x", in.x[l] & mask);
    std::fprintf(out_, " %d %d %d %03x %08x %x", in.psel, in.penable, in.pwrite, in.paddr, in.pwdata,
                 in.pstrb);
    std::fprintf(out_, " %d %d %04x", o.valid, o.valid && o.data_known, o.ovr);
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

  // foreground set, applied at the next window start, then tracking
  for (uint32_t c = 0; c < kNumCh; ++c) {
    gen.write(TIC_REG_FG_OFF(c), (c * 517u + 40u) & 0x3FFFu);
    gen.write(TIC_REG_FG_GAIN(c), ((c & 1u) ? 0xFD00u : 0x0280u) + c * 11u);
    gen.write(TIC_REG_FG_SKEW(c), ((c & 2u) ? 0x1F80u : 0x0060u) + c);
  }
  gen.write(TIC_REG_APPLY, 1);
  gen.write(TIC_REG_CTRL, TIC_MODE_TRACKING | TIC_CTRL_OFF_EN | TIC_CTRL_GAIN_EN | TIC_CTRL_SKEW_EN);
  gen.write(TIC_REG_IRQ_EN, 0x7);
  gen.write(0xFFCu, 0);  // unmapped, answered with PSLVERR

  // readback while the traffic runs through the window start that applies the set
  while (gen.cycle() < kLastCycle - 64) {
    for (uint32_t c = 0; c < kNumCh && gen.cycle() < kLastCycle - 64; ++c) {
      gen.read(TIC_REG_ACT_OFF(c));
      gen.read(TIC_REG_ACT_GAIN(c));
      gen.read(TIC_REG_ACT_SKEW(c));
      gen.read(TIC_REG_EPOCH);
      gen.idle(40);
    }
  }
  gen.idle(static_cast<int>(kLastCycle - gen.cycle()));
  std::fclose(out);
  return 0;
}
