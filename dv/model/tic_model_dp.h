#ifndef TIC_MODEL_DP_H
#define TIC_MODEL_DP_H

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "tic_regs.h"

namespace tic {

constexpr int kDpLanes = 16;
constexpr int kDpLatency = 12;

// per-channel coefficients in register units
struct CoefSet {
  std::vector<int32_t> off;
  std::vector<int32_t> gain;
  std::vector<int32_t> skew;
  explicit CoefSet(int num_ch = 16) : off(num_ch, 0), gain(num_ch, 0), skew(num_ch, 0) {}
  // from a loop state or bank of wider values
  template <typename Bank>
  CoefSet(const Bank& bank, int num_ch) : CoefSet(num_ch) {
    for (int c = 0; c < num_ch; ++c) {
      off[c] = static_cast<int32_t>(bank.off[c]);
      gain[c] = static_cast<int32_t>(bank.gain[c]);
      skew[c] = static_cast<int32_t>(bank.skew[c]);
    }
  }
  bool operator==(const CoefSet& o) const {
    return off == o.off && gain == o.gain && skew == o.skew;
  }
};

// inputs of one cycle, as the rtl samples them at the rising edge
struct DpIn {
  bool rst_n = true;
  bool valid = false;
  std::array<int32_t, kDpLanes> x{};
  uint16_t ovr = 0;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
};

// predicted outputs of the same cycle
struct DpOut {
  bool valid = false;
  bool data_known = false;  // false where a loop result may have been swapped in
  std::array<int32_t, kDpLanes> y{};
  std::array<double, kDpLanes> y_double{};
  uint16_t sat = 0;    // lanes whose correction saturated
  bool window_sat = false;  // this word or a neighbour saturated (double check void)
  uint16_t ovr = 0;
  uint64_t in_cycle = 0;    // cycle the word was presented
  uint64_t epoch = 0;       // swap epoch that corrected the word
  bool bypass = false;
  bool pready = false;
  bool pslverr = false;
  uint32_t prdata = 0;
  uint32_t prdata_known = 0;  // bits of prdata the model predicts
  bool apb_done = false;      // o_pready expected high this cycle
};

// CONV_OFF reset value, which follows the input lsb
uint32_t conv_off_reset(int data_w);

// estimator and step registers: field masks, reset values and field readers
constexpr uint32_t kStepReset = 0x00010108u;
constexpr uint32_t kEstCfgMask = 0x1F1F0F0Fu;
constexpr uint32_t kEstSchedMask = 0x0F0F0303u;
constexpr uint32_t kEstCfgReset = TIC_EST_CFG_RESET;
constexpr uint32_t kEstSchedReset = TIC_EST_SCHED_RESET;
inline unsigned est_log2_of(uint32_t cfg) { return cfg & 0xFu; }
inline unsigned est_cold_log2_of(uint32_t cfg) { return (cfg >> 8) & 0xFu; }
inline unsigned floor_log2_of(uint32_t cfg) { return (cfg >> 16) & 0x1Fu; }
inline unsigned hold_log2_of(uint32_t cfg) { return (cfg >> 24) & 0x1Fu; }
inline unsigned kg_cold_of(uint32_t sched) { return sched & 0x3u; }
inline unsigned ks_cold_of(uint32_t sched) { return (sched >> 8) & 0x3u; }
inline unsigned n_cold_of(uint32_t sched) { return (sched >> 16) & 0xFu; }
inline unsigned conv_epochs_of(uint32_t sched) { return (sched >> 24) & 0xFu; }

// register access classes
enum class RegKind { kUnmapped, kRo, kRw, kW1c, kW1s };

// datapath arithmetic of one word, exact and in double precision
class DpArith {
 public:
  DpArith(int num_ch, int data_w, int diff_taps);
  int num_ch() const { return num_ch_; }
  int half_taps() const { return half_taps_; }
  int h(int k) const { return h_[k]; }

  // z of one sample with its channel's offset and gain; sets sat on clamp
  int32_t z(int32_t x, int32_t off, int32_t gain, bool* sat) const;
  double z_double(int32_t x, int32_t off, int32_t gain) const;
  // d of lane l from three consecutive words of z (previous, own, next)
  int64_t d(const int32_t* prev, const int32_t* own, const int32_t* next, int lane) const;
  double d_double(const double* prev, const double* own, const double* next, int lane) const;
  int32_t y(int32_t z, int64_t d, int32_t skew, bool* sat) const;
  double y_double(double z, double d, int32_t skew) const;

 private:
  int num_ch_;
  int data_w_;
  int half_taps_;
  std::vector<int> h_;  // h_[k], k = 1..half_taps
};

// cycle model of the pipeline head, register file and datapath
class DpModel {
 public:
  DpModel(int num_ch, int data_w, int diff_taps);

  // one clock cycle: returns the outputs expected before the rising edge and
  // then advances the state over it
  DpOut step(const DpIn& in);

  const DpArith& arith() const { return arith_; }
  int num_ch() const { return num_ch_; }

  // state after the last step
  uint64_t cycle() const { return cycle_; }
  uint32_t mode() const { return ctrl_ & 0x3u; }
  bool apply_pending() const { return apply_pending_; }
  uint64_t epoch() const { return epoch_; }
  const CoefSet& active() const { return active_; }
  const CoefSet& foreground() const { return fg_; }
  bool bank_known() const { return bank_known_; }
  // takes the active bank and EPOCH as read back from the dut, for a bank
  // that a loop result has changed
  void set_active(const CoefSet& set, uint64_t epoch);
  bool tracking_seen() const { return tracking_seen_; }
  uint32_t win_log2_reg() const { return window_ & 0x1Fu; }
  // cycles to step until the cycle about to be driven starts a window
  uint64_t cycles_to_window_start() const { return count_ == 0 ? 0 : win_len_ - count_; }
  uint64_t window_count_pos() const { return count_; }
  uint64_t window_length() const { return win_len_; }
  uint64_t last_window_start() const { return last_wstart_; }

  // sticky and interrupt state as far as the datapath decides it; a bit is
  // uncertain for a while around an event because the pipeline stage that
  // records it is not specified
  uint32_t sticky_ovr() const { return sticky_ovr_.value; }
  uint32_t sticky_osat() const { return sticky_osat_.value; }
  uint32_t irq_status() const { return irq_sat_.value & 2u; }
  uint32_t irq_en() const { return irq_en_; }

  // register decode and value as the model knows it
  RegKind decode(uint32_t addr) const;
  uint32_t read_reg(uint32_t addr, uint32_t* known) const;
  uint32_t reset_value(uint32_t addr) const;

  // counts of words seen at the output
  uint64_t valid_words() const { return valid_words_; }

 private:
  struct WordRec {
    uint64_t cycle = 0;
    bool valid = false;
    bool known = true;
    bool bypass = false;
    uint64_t epoch = 0;
    uint16_t ovr = 0;
    std::array<int32_t, kDpLanes> z{};
    std::array<double, kDpLanes> zd{};
    std::array<int32_t, kDpLanes> skew{};
    uint16_t zsat = 0;
  };
  struct Sticky {
    uint32_t value = 0;
    uint32_t uncertain = 0;
    std::vector<int64_t> last_event;
  };

  void reset_state();
  void finish_word(const WordRec& prev, const WordRec& own, const WordRec& next);
  bool write_reg(uint32_t addr, uint32_t data, uint8_t strb);
  void sticky_event(Sticky& s, int bit, int64_t when);
  void sticky_clear(Sticky& s, uint32_t bits, int64_t when);
  uint32_t sticky_known(const Sticky& s, int64_t now) const;

  DpArith arith_;
  int num_ch_;
  int data_w_;
  int diff_taps_;
  int ch_log2_;
  uint64_t cycle_ = 0;
  uint64_t since_reset_ = 0;

  // registers
  uint32_t ctrl_ = 0;
  uint32_t window_ = 0;
  uint32_t step_ = 0;
  uint32_t conv_off_ = 0, conv_gain_ = 0, conv_skew_ = 0, conv_win_ = 0;
  uint32_t pow_min_ = 0, tone_th_ = 0, rho_dc_th_ = 0, rho_nyq_th_ = 0;
  uint32_t gate_max_ = 0, min_fill_ = 0;
  uint32_t est_cfg_ = 0, est_sched_ = 0;
  uint32_t irq_en_ = 0;
  CoefSet fg_;
  CoefSet active_;
  bool apply_pending_ = false;
  uint64_t epoch_ = 0;
  bool bank_known_ = true;
  bool epoch_known_ = true;
  bool tracking_seen_ = false;
  Sticky sticky_ovr_;
  Sticky sticky_osat_;
  Sticky irq_sat_;

  // window counter
  uint64_t count_ = 0;
  uint64_t win_len_ = 1;
  uint64_t last_wstart_ = 0;

  // apb phase
  enum class Apb { kIdle, kSetup, kReadWait };
  Apb apb_ = Apb::kIdle;
  uint32_t read_data_ = 0;
  uint32_t read_known_ = 0;
  bool read_err_ = false;

  // datapath
  std::deque<WordRec> words_;                  // the last two words presented
  std::deque<std::pair<uint64_t, DpOut>> out_;  // predictions by output cycle
  uint64_t valid_words_ = 0;
};

}  // namespace tic

#endif
