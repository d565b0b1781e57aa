#ifndef TIC_EQ_MODEL_H
#define TIC_EQ_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

namespace eq {

constexpr int kModelLanes = 16;
constexpr int kModelLatency = 10;
// a word reads the active bank this many cycles after it is presented
constexpr int kCoefReadDelay = 5;
constexpr int kCoefFrac = 20;
constexpr int kCoefBits = 18;
constexpr int kStateFrac = 30;
constexpr int kStateW = 28;

// register map as the interface specification states it
namespace reg {
constexpr uint32_t kId = 0x000;
constexpr uint32_t kVersion = 0x004;
constexpr uint32_t kConfig = 0x008;
constexpr uint32_t kCtrl = 0x010;
constexpr uint32_t kApply = 0x014;
constexpr uint32_t kFgBase = 0x200;
constexpr uint32_t kActBase = 0x400;
constexpr uint32_t kSwapCount = 0x600;
constexpr uint32_t kStatus = 0x700;
constexpr uint32_t kStickyOvr = 0x704;
constexpr uint32_t kStickyOsat = 0x708;
constexpr uint32_t kIrqEn = 0x710;
constexpr uint32_t kIrqStatus = 0x714;
constexpr uint32_t fg(int p, int c) { return kFgBase + 0x40u * p + 4u * c; }
constexpr uint32_t act(int p, int c) { return kActBase + 0x40u * p + 4u * c; }

constexpr uint32_t kIdValue = 0x54494551u;
constexpr uint32_t kVersionValue = 0x00010000u;
constexpr uint32_t kModeBypass = 0;
constexpr uint32_t kModeFrozen = 1;
constexpr uint32_t kModeTracking = 2;
constexpr uint32_t kStatusApplyPending = 1u << 3;
constexpr uint32_t kIrqSaturation = 1u << 1;
constexpr uint32_t kFieldMask = 0x3FFFFu;
}  // namespace reg

enum class RegKind { kUnmapped, kRo, kRw, kW1c, kW1s };

int32_t coef_clamp(int order);

// coefficients of every order and channel in units of 2^-20
struct CoefSet {
  int orders = 0;
  int num_ch = 0;
  std::vector<int32_t> c;
  CoefSet() = default;
  CoefSet(int orders_, int num_ch_) : orders(orders_), num_ch(num_ch_), c(orders_ * num_ch_, 0) {}
  int32_t& at(int p, int ch) { return c[p * num_ch + ch]; }
  int32_t at(int p, int ch) const { return c[p * num_ch + ch]; }
  bool operator==(const CoefSet& o) const { return c == o.c; }
  bool operator!=(const CoefSet& o) const { return c != o.c; }
};

// three consecutive words of one lane's neighbourhood, input scale
struct Neighbourhood {
  std::array<int32_t, kModelLanes> prev{};
  std::array<int32_t, kModelLanes> own{};
  std::array<int32_t, kModelLanes> next{};
};

// bit-exact correction of one word
class EqArith {
 public:
  EqArith(int num_ch, int in_w, int shapes, int taps);
  int orders() const { return shapes_ + 2; }
  int half_taps() const { return half_; }
  int tap(int p, int k) const { return h_[p][k + half_]; }

  // basis output b_p of a lane in the units of the datapath specification
  int64_t basis(const Neighbourhood& w, int lane, int p) const;
  // corrected lane, saturated to 16 bits; *sat set when the clamp acted
  int32_t correct(const Neighbourhood& w, int lane, const CoefSet& set, bool* sat) const;
  // the same in double precision, with no rounding and no saturation
  double correct_double(const Neighbourhood& w, int lane, const CoefSet& set) const;
  double basis_double(const Neighbourhood& w, int lane, int p) const;

 private:
  int32_t sample(const Neighbourhood& w, int lane, int k) const;
  int num_ch_;
  int in_w_;
  int shapes_;
  int taps_;
  int half_;
  std::vector<std::vector<int>> h_;
};

// inputs of one cycle as sampled at the rising edge
struct ModelIn {
  bool rst_n = true;
  bool valid = false;
  std::array<int32_t, kModelLanes> x{};
  uint16_t ovr = 0;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
};

// outputs expected in the same cycle
struct ModelOut {
  bool valid = false;
  bool data_known = false;
  std::array<int32_t, kModelLanes> y{};
  std::array<double, kModelLanes> y_double{};
  uint16_t sat = 0;
  bool near_sat = false;  // this word or a neighbour saturated
  uint16_t ovr = 0;
  uint64_t in_cycle = 0;
  uint64_t swap = 0;  // swaps since reset when the word read its set
  bool bypass = false;
  bool pready = false;
  bool pready_known = false;
  bool pslverr = false;
  uint32_t prdata = 0;
  bool apb_done = false;
  bool irq = false;
  bool known = false;  // false before the first reset
};

// cycle model of the block as seen at its ports
class EqModel {
 public:
  EqModel(int num_ch, int in_w, int shapes, int taps);

  // outputs expected before the rising edge, then the state after it
  ModelOut step(const ModelIn& in);

  const EqArith& arith() const { return arith_; }
  int num_ch() const { return num_ch_; }
  int orders() const { return orders_; }

  uint64_t cycle() const { return cycle_; }
  uint32_t mode() const { return mode_; }
  bool apply_pending() const { return apply_pending_; }
  uint64_t swaps() const { return swaps_total_; }
  uint32_t swap_count() const { return swap_count_; }
  const CoefSet& active() const { return active_; }
  const CoefSet& foreground() const { return fg_; }
  // loop state in units of 2^-30
  int64_t state(int p, int ch) const { return state_[p * num_ch_ + ch]; }
  uint32_t sticky_ovr() const { return sticky_ovr_; }
  uint32_t sticky_osat() const { return sticky_osat_; }
  uint32_t irq_status() const { return irq_status_; }
  uint32_t irq_en() const { return irq_en_; }
  // cycle of the last swap edge (the swap is at the edge ending it)
  uint64_t last_swap_cycle() const { return last_swap_cycle_; }

  RegKind decode(uint32_t addr) const;
  uint32_t read_reg(uint32_t addr) const;
  uint32_t reset_value(uint32_t addr) const;
  uint32_t config_value() const;
  // true when the merged value of a write is legal
  bool legal_write(uint32_t addr, uint32_t merged) const;

  uint64_t valid_words() const { return valid_words_; }

 private:
  struct WordRec {
    uint64_t cycle = 0;
    bool valid = false;
    bool known = false;
    bool bypass = true;
    uint16_t ovr = 0;
    std::array<int32_t, kModelLanes> x{};
    bool coef_read = false;
    CoefSet set;
    uint64_t swap = 0;
  };
  enum class Apb { kIdle, kSetup, kReadWait };

  void reset_state();
  void write_reg(uint32_t addr, uint32_t data, uint8_t strb);

  EqArith arith_;
  int num_ch_;
  int in_w_;
  int shapes_;
  int taps_;
  int orders_;
  uint64_t cycle_ = 0;
  bool seen_reset_ = false;

  uint32_t mode_ = 0;
  bool apply_pending_ = false;
  CoefSet fg_;
  CoefSet active_;
  std::vector<int64_t> state_;
  uint32_t swap_count_ = 0;
  uint64_t swaps_total_ = 0;
  uint64_t last_swap_cycle_ = 0;
  uint32_t sticky_ovr_ = 0;
  uint32_t sticky_osat_ = 0;
  uint32_t irq_en_ = 0;
  uint32_t irq_status_ = 0;
  uint32_t pending_ovr_ = 0;  // channels of the word presented last cycle

  Apb apb_ = Apb::kIdle;
  uint32_t read_data_ = 0;
  bool read_err_ = false;

  std::deque<WordRec> words_;
  uint64_t valid_words_ = 0;
};

}  // namespace eq

#endif
