#include "tic_model_dp.h"

#include <cstdlib>

#include "tic_diff_coef.h"
#include "tic_regs.h"

namespace tic {

namespace {

constexpr int32_t kZMin = -(1 << 17);
constexpr int32_t kZMax = (1 << 17) - 1;
constexpr int32_t kYMin = -32768;
constexpr int32_t kYMax = 32767;

// the estimator's first pass ends more than 1,536 word slots after the first window start,
// so its counters are known before that
constexpr uint64_t kEstQuietCycles = 1536;

// a sticky bit stays uncertain while an event is this close to a clear or a read
constexpr int64_t kEventSlack = 16;
constexpr int64_t kNever = -(int64_t{1} << 40);

int32_t sign_extend(uint32_t v, int width) {
  const uint32_t m = 1u << (width - 1);
  return static_cast<int32_t>(((v & ((1u << width) - 1)) ^ m) - m);
}

uint32_t strobe_mask(uint8_t strb) {
  uint32_t m = 0;
  for (int b = 0; b < 4; ++b)
    if ((strb >> b) & 1) m |= 0xFFu << (8 * b);
  return m;
}

}  // namespace

DpArith::DpArith(int num_ch, int data_w, int diff_taps)
    : num_ch_(num_ch), data_w_(data_w), half_taps_((diff_taps - 1) / 2), h_(half_taps_ + 1, 0) {
  for (int k = 1; k <= half_taps_; ++k) h_[k] = tic_diff_coef(diff_taps, k);
}

int32_t DpArith::z(int32_t x, int32_t off, int32_t gain, bool* sat) const {
  const int sh = data_w_ + 6;
  const int64_t v = int64_t{x} * 64 - off;
  const int64_t p = v * ((int64_t{1} << 18) + gain);
  int64_t r = (p + (int64_t{1} << (sh - 1))) >> sh;
  bool s = false;
  if (r < kZMin) {
    r = kZMin;
    s = true;
  } else if (r > kZMax) {
    r = kZMax;
    s = true;
  }
  if (sat) *sat = s;
  return static_cast<int32_t>(r);
}

double DpArith::z_double(int32_t x, int32_t off, int32_t gain) const {
  const double v = double(x) * 64.0 - double(off);
  return v * (262144.0 + double(gain)) / double(int64_t{1} << (data_w_ + 6));
}

int64_t DpArith::d(const int32_t* prev, const int32_t* own, const int32_t* next, int lane) const {
  int64_t acc = 0;
  for (int k = 1; k <= half_taps_; ++k) {
    const int up = lane + k;
    const int dn = lane - k;
    const int64_t zu = up < kDpLanes ? own[up] : next[up - kDpLanes];
    const int64_t zd = dn >= 0 ? own[dn] : prev[dn + kDpLanes];
    acc += int64_t{h_[k]} * (zu - zd);
  }
  return (acc + (1 << 13)) >> 14;
}

double DpArith::d_double(const double* prev, const double* own, const double* next,
                         int lane) const {
  double acc = 0.0;
  for (int k = 1; k <= half_taps_; ++k) {
    const int up = lane + k;
    const int dn = lane - k;
    const double zu = up < kDpLanes ? own[up] : next[up - kDpLanes];
    const double zd = dn >= 0 ? own[dn] : prev[dn + kDpLanes];
    acc += double(h_[k]) * (zu - zd);
  }
  return acc / 16384.0;
}

int32_t DpArith::y(int32_t z, int64_t d, int32_t skew, bool* sat) const {
  int64_t r = (int64_t{z} * 65536 - int64_t{skew} * d + (1 << 17)) >> 18;
  bool s = false;
  if (r < kYMin) {
    r = kYMin;
    s = true;
  } else if (r > kYMax) {
    r = kYMax;
    s = true;
  }
  if (sat) *sat = s;
  return static_cast<int32_t>(r);
}

double DpArith::y_double(double z, double d, int32_t skew) const {
  return (z * 65536.0 - double(skew) * d) / 262144.0;
}

uint32_t conv_off_reset(int data_w) {
  const uint64_t scaled = (uint64_t{16384} << data_w) >> 12;
  return scaled > 0xFFFFu ? 0xFFFFu : static_cast<uint32_t>(scaled);
}

DpModel::DpModel(int num_ch, int data_w, int diff_taps)
    : arith_(num_ch, data_w, diff_taps),
      num_ch_(num_ch),
      data_w_(data_w),
      diff_taps_(diff_taps),
      ch_log2_(num_ch == 4 ? 2 : num_ch == 8 ? 3 : 4),
      fg_(num_ch),
      active_(num_ch) {
  reset_state();
  // the words before the first cycle are unknown and never leave valid
  WordRec idle;
  idle.known = false;
  words_.push_back(idle);
}

void DpModel::reset_state() {
  since_reset_ = 0;
  ctrl_ = TIC_CTRL_OFF_EN | TIC_CTRL_GAIN_EN | TIC_CTRL_SKEW_EN;
  window_ = 12;
  step_ = kStepReset;
  conv_off_ = conv_off_reset(data_w_);
  conv_gain_ = 32768;
  conv_skew_ = 4096;
  conv_win_ = 48;
  pow_min_ = 64;
  tone_th_ = 19661;
  rho_dc_th_ = 65208;
  rho_nyq_th_ = 55706;
  gate_max_ = 128;
  min_fill_ = 16;
  est_cfg_ = kEstCfgReset;
  est_sched_ = kEstSchedReset;
  irq_en_ = 0;
  fg_ = CoefSet(num_ch_);
  active_ = CoefSet(num_ch_);
  apply_pending_ = false;
  epoch_ = 0;
  bank_known_ = true;
  epoch_known_ = true;
  tracking_seen_ = false;
  for (Sticky* s : {&sticky_ovr_, &sticky_osat_, &irq_sat_}) {
    s->value = 0;
    s->uncertain = 0;
    s->last_event.assign(32, kNever);
  }
  count_ = 0;
  win_len_ = 1;
  apb_ = Apb::kIdle;
}

void DpModel::set_active(const CoefSet& set, uint64_t epoch) {
  active_ = set;
  epoch_ = epoch;
  bank_known_ = true;
  epoch_known_ = true;
}

void DpModel::sticky_event(Sticky& s, int bit, int64_t when) {
  s.value |= 1u << bit;
  s.last_event[bit] = when;
}

void DpModel::sticky_clear(Sticky& s, uint32_t bits, int64_t when) {
  for (int b = 0; b < 32; ++b) {
    if (!((bits >> b) & 1)) continue;
    if (std::llabs(when - s.last_event[b]) < kEventSlack) {
      s.uncertain |= 1u << b;
    } else {
      s.value &= ~(1u << b);
      s.uncertain &= ~(1u << b);
    }
  }
}

uint32_t DpModel::sticky_known(const Sticky& s, int64_t now) const {
  uint32_t known = ~s.uncertain;
  for (int b = 0; b < 32; ++b)
    if (std::llabs(now - s.last_event[b]) < kEventSlack) known &= ~(1u << b);
  return known;
}

RegKind DpModel::decode(uint32_t addr) const {
  addr &= 0xFFFu;
  if (addr & 3u) return RegKind::kUnmapped;
  const uint32_t n = static_cast<uint32_t>(num_ch_);
  switch (addr) {
    case TIC_REG_ID:
    case TIC_REG_VERSION:
    case TIC_REG_CONFIG:
    case TIC_REG_EPOCH:
    case TIC_REG_WIN_COUNT:
    case TIC_REG_SNAP_CNT:
    case TIC_REG_SNAP_INFO:
    case TIC_REG_SNAP_GATED:
    case TIC_REG_STATUS:
    case TIC_REG_EST_EPOCH:
    case TIC_REG_EST_USED:
    case TIC_REG_EST_DROP:
    case TIC_REG_EST_HELD:
      return RegKind::kRo;
    case TIC_REG_CTRL:
    case TIC_REG_WINDOW:
    case TIC_REG_STEP:
    case TIC_REG_CONV_OFF:
    case TIC_REG_CONV_GAIN:
    case TIC_REG_CONV_SKEW:
    case TIC_REG_CONV_WIN:
    case TIC_REG_POW_MIN:
    case TIC_REG_TONE_TH:
    case TIC_REG_RHO_DC_TH:
    case TIC_REG_RHO_NYQ_TH:
    case TIC_REG_GATE_MAX:
    case TIC_REG_MIN_FILL:
    case TIC_REG_IRQ_EN:
    case TIC_REG_EST_CFG:
    case TIC_REG_EST_SCHED:
      return RegKind::kRw;
    case TIC_REG_APPLY:
      return RegKind::kW1s;
    case TIC_REG_STICKY_OVR:
    case TIC_REG_STICKY_OSAT:
    case TIC_REG_STICKY_MISC:
    case TIC_REG_IRQ_STATUS:
      return RegKind::kW1c;
    default:
      break;
  }
  for (uint32_t base : {TIC_REG_FG_OFF(0), TIC_REG_FG_GAIN(0), TIC_REG_FG_SKEW(0)})
    if (addr >= base && addr < base + 64 && (addr - base) / 4 < n) return RegKind::kRw;
  for (uint32_t base : {TIC_REG_ACT_OFF(0), TIC_REG_ACT_GAIN(0), TIC_REG_ACT_SKEW(0)})
    if (addr >= base && addr < base + 64 && (addr - base) / 4 < n) return RegKind::kRo;
  if (addr >= TIC_REG_SNAP(0) && addr < TIC_REG_SNAP(n)) return RegKind::kRo;
  return RegKind::kUnmapped;
}

uint32_t DpModel::reset_value(uint32_t addr) const {
  switch (addr) {
    case TIC_REG_ID:
      return 0x54494143u;
    case TIC_REG_VERSION:
      return 0x00010001u;
    case TIC_REG_CONFIG:
      return static_cast<uint32_t>(num_ch_) | (uint32_t(data_w_) << 8) |
             (uint32_t(diff_taps_) << 16) | (uint32_t(kDpLatency) << 24);
    case TIC_REG_CTRL:
      return TIC_CTRL_OFF_EN | TIC_CTRL_GAIN_EN | TIC_CTRL_SKEW_EN;
    case TIC_REG_WINDOW:
      return 12;
    case TIC_REG_STEP:
      return kStepReset;
    case TIC_REG_CONV_OFF:
      return conv_off_reset(data_w_);
    case TIC_REG_CONV_GAIN:
      return 32768;
    case TIC_REG_CONV_SKEW:
      return 4096;
    case TIC_REG_CONV_WIN:
      return 48;
    case TIC_REG_POW_MIN:
      return 64;
    case TIC_REG_TONE_TH:
      return 19661;
    case TIC_REG_RHO_DC_TH:
      return 65208;
    case TIC_REG_RHO_NYQ_TH:
      return 55706;
    case TIC_REG_GATE_MAX:
      return 128;
    case TIC_REG_MIN_FILL:
      return 16;
    case TIC_REG_EST_CFG:
      return kEstCfgReset;
    case TIC_REG_EST_SCHED:
      return kEstSchedReset;
    default:
      return 0;
  }
}

uint32_t DpModel::read_reg(uint32_t addr, uint32_t* known) const {
  addr &= 0xFFFu;
  *known = 0xFFFFFFFFu;
  const RegKind kind = decode(addr);
  if (kind == RegKind::kUnmapped) {
    *known = 0;
    return 0;
  }
  const int64_t now = static_cast<int64_t>(cycle_);
  const uint32_t ch_mask = (num_ch_ >= 32) ? 0xFFFFFFFFu : ((1u << num_ch_) - 1);
  switch (addr) {
    case TIC_REG_ID:
    case TIC_REG_VERSION:
    case TIC_REG_CONFIG:
      return reset_value(addr);
    case TIC_REG_CTRL:
      return ctrl_;
    case TIC_REG_APPLY:
      return apply_pending_ ? 1u : 0u;
    case TIC_REG_WINDOW:
      return window_;
    case TIC_REG_STEP:
      return step_;
    case TIC_REG_CONV_OFF:
      return conv_off_;
    case TIC_REG_CONV_GAIN:
      return conv_gain_;
    case TIC_REG_CONV_SKEW:
      return conv_skew_;
    case TIC_REG_CONV_WIN:
      return conv_win_;
    case TIC_REG_POW_MIN:
      return pow_min_;
    case TIC_REG_TONE_TH:
      return tone_th_;
    case TIC_REG_RHO_DC_TH:
      return rho_dc_th_;
    case TIC_REG_RHO_NYQ_TH:
      return rho_nyq_th_;
    case TIC_REG_GATE_MAX:
      return gate_max_;
    case TIC_REG_MIN_FILL:
      return min_fill_;
    case TIC_REG_IRQ_EN:
      return irq_en_;
    case TIC_REG_EST_CFG:
      return est_cfg_;
    case TIC_REG_EST_SCHED:
      return est_sched_;
    case TIC_REG_EST_EPOCH:
    case TIC_REG_EST_USED:
    case TIC_REG_EST_DROP:
    case TIC_REG_EST_HELD:
      if (since_reset_ >= kEstQuietCycles) *known = 0;
      return 0;
    case TIC_REG_EPOCH:
      if (!epoch_known_) *known = 0;
      return static_cast<uint32_t>(epoch_);
    case TIC_REG_WIN_COUNT:
    case TIC_REG_SNAP_CNT:
    case TIC_REG_SNAP_INFO:
    case TIC_REG_SNAP_GATED:
      // no snapshot before the first window has ended
      if (since_reset_ >= (uint64_t{1} << (12 + ch_log2_ - 4))) *known = 0;
      return 0;
    case TIC_REG_STATUS: {
      uint32_t v = mode();
      if (apply_pending_) v |= TIC_STATUS_APPLY_PENDING;
      *known = 0x3u | TIC_STATUS_APPLY_PENDING;
      if (!tracking_seen_)
        *known |= TIC_STATUS_CONVERGED | TIC_STATUS_RESULT_PENDING | TIC_STATUS_ELIGIBLE;
      if (since_reset_ < (uint64_t{1} << (12 + ch_log2_ - 4))) *known = 0xFFFFFFFFu;
      return v;
    }
    case TIC_REG_STICKY_OVR:
      *known = sticky_known(sticky_ovr_, now) | ~ch_mask;
      return sticky_ovr_.value & ch_mask;
    case TIC_REG_STICKY_OSAT:
      *known = sticky_known(sticky_osat_, now) | ~ch_mask;
      return sticky_osat_.value & ch_mask;
    case TIC_REG_STICKY_MISC:
      // loop clamps and freeze need tracking, statistics saturation a window
      // far longer than any test here
      *known = tracking_seen_ ? ~0x1Fu : 0xFFFFFFFFu;
      if (since_reset_ >= kEstQuietCycles) *known &= ~TIC_SM_EST_SAT;
      return 0;
    case TIC_REG_IRQ_STATUS:
      *known = (sticky_known(irq_sat_, now) & TIC_IRQ_SATURATION) | ~0x7u;
      if (!tracking_seen_) *known |= TIC_IRQ_CONVERGED | TIC_IRQ_FREEZE;
      return irq_sat_.value & TIC_IRQ_SATURATION;
    default:
      break;
  }

  const uint32_t idx = (addr & 0x3Fu) / 4;
  const uint32_t base = addr & ~0x3Fu;
  if (base == TIC_REG_FG_OFF(0)) return uint32_t(fg_.off[idx]) & TIC_OFF_FIELD_MASK;
  if (base == TIC_REG_FG_GAIN(0)) return uint32_t(fg_.gain[idx]) & TIC_GAIN_FIELD_MASK;
  if (base == TIC_REG_FG_SKEW(0)) return uint32_t(fg_.skew[idx]) & TIC_SKEW_FIELD_MASK;
  if (!bank_known_) *known = 0;
  if (base == TIC_REG_ACT_OFF(0)) return uint32_t(active_.off[idx]);
  if (base == TIC_REG_ACT_GAIN(0)) return uint32_t(active_.gain[idx]);
  if (base == TIC_REG_ACT_SKEW(0)) return uint32_t(active_.skew[idx]);
  // snapshot records
  if (since_reset_ >= (uint64_t{1} << (12 + ch_log2_ - 4))) *known = 0;
  return 0;
}

bool DpModel::write_reg(uint32_t addr, uint32_t data, uint8_t strb) {
  addr &= 0xFFFu;
  const RegKind kind = decode(addr);
  if (kind == RegKind::kUnmapped || kind == RegKind::kRo) return true;
  const uint32_t bm = strobe_mask(strb);
  const int64_t now = static_cast<int64_t>(cycle_);

  if (kind == RegKind::kW1s) {
    if (data & bm & TIC_APPLY) apply_pending_ = true;
    return false;
  }
  if (kind == RegKind::kW1c) {
    const uint32_t bits = data & bm;
    if (addr == TIC_REG_STICKY_OVR) sticky_clear(sticky_ovr_, bits & ((1u << num_ch_) - 1), now);
    if (addr == TIC_REG_STICKY_OSAT)
      sticky_clear(sticky_osat_, bits & ((1u << num_ch_) - 1), now);
    if (addr == TIC_REG_IRQ_STATUS) sticky_clear(irq_sat_, bits & TIC_IRQ_SATURATION, now);
    return false;
  }

  uint32_t known = 0;
  const uint32_t cur = read_reg(addr, &known);
  const uint32_t merged = (cur & ~bm) | (data & bm);
  switch (addr) {
    case TIC_REG_CTRL:
      if ((merged & TIC_CTRL_MODE_MASK) == 3u) return true;
      ctrl_ = merged & 0x73u;
      return false;
    case TIC_REG_WINDOW: {
      const uint32_t w = merged & TIC_WIN_LOG2_MASK;
      if (w < TIC_WIN_LOG2_MIN || w > TIC_WIN_LOG2_MAX) return true;
      window_ = w;
      return false;
    }
    case TIC_REG_STEP:
      step_ = merged & 0x1F0F0F0Fu;
      return false;
    case TIC_REG_CONV_OFF:
      conv_off_ = merged & 0xFFFFu;
      return false;
    case TIC_REG_CONV_GAIN:
      conv_gain_ = merged & 0xFFFFu;
      return false;
    case TIC_REG_CONV_SKEW:
      conv_skew_ = merged & 0xFFFFu;
      return false;
    case TIC_REG_CONV_WIN:
      if ((merged & 0xFFu) == 0) return true;
      conv_win_ = merged & 0xFFu;
      return false;
    case TIC_REG_POW_MIN:
      pow_min_ = merged & 0xFFFFFFu;
      return false;
    case TIC_REG_TONE_TH:
      tone_th_ = merged & 0xFFFFu;
      return false;
    case TIC_REG_RHO_DC_TH:
      rho_dc_th_ = merged & 0xFFFFu;
      return false;
    case TIC_REG_RHO_NYQ_TH:
      rho_nyq_th_ = merged & 0xFFFFu;
      return false;
    case TIC_REG_GATE_MAX:
      gate_max_ = merged & 0xFFu;
      return false;
    case TIC_REG_MIN_FILL:
      min_fill_ = merged & 0xFFu;
      return false;
    case TIC_REG_IRQ_EN:
      irq_en_ = merged & 0x7u;
      return false;
    case TIC_REG_EST_CFG:
      est_cfg_ = merged & kEstCfgMask;
      return false;
    case TIC_REG_EST_SCHED:
      if (conv_epochs_of(merged) == 0) return true;
      est_sched_ = merged & kEstSchedMask;
      return false;
    default:
      break;
  }
  const uint32_t idx = (addr & 0x3Fu) / 4;
  const uint32_t base = addr & ~0x3Fu;
  if (base == TIC_REG_FG_OFF(0)) {
    const int32_t v = sign_extend(merged, 14);
    if (std::abs(v) > TIC_OFF_CLAMP) return true;
    fg_.off[idx] = v;
    return false;
  }
  if (base == TIC_REG_FG_GAIN(0)) {
    const int32_t v = sign_extend(merged, 16);
    if (std::abs(v) > TIC_GAIN_CLAMP) return true;
    fg_.gain[idx] = v;
    return false;
  }
  if (base == TIC_REG_FG_SKEW(0)) {
    const int32_t v = sign_extend(merged, 13);
    if (std::abs(v) > TIC_SKEW_CLAMP) return true;
    fg_.skew[idx] = v;
    return false;
  }
  return true;
}

void DpModel::finish_word(const WordRec& prev, const WordRec& own, const WordRec& next) {
  DpOut o;
  o.valid = own.valid;
  o.ovr = own.valid ? own.ovr : 0;
  o.in_cycle = own.cycle;
  o.epoch = own.epoch;
  o.bypass = own.bypass;
  o.data_known = own.known && prev.known && next.known;
  o.window_sat = (prev.zsat | own.zsat | next.zsat) != 0;
  for (int l = 0; l < kDpLanes; ++l) {
    const int64_t d = arith_.d(prev.z.data(), own.z.data(), next.z.data(), l);
    bool ysat = false;
    o.y[l] = arith_.y(own.z[l], d, own.skew[l], &ysat);
    const double dd = arith_.d_double(prev.zd.data(), own.zd.data(), next.zd.data(), l);
    o.y_double[l] = arith_.y_double(own.zd[l], dd, own.skew[l]);
    if (ysat || ((own.zsat >> l) & 1)) o.sat |= static_cast<uint16_t>(1u << l);
  }
  if (o.sat) o.window_sat = true;
  const uint64_t out_cycle = own.cycle + kDpLatency;
  if (own.valid && o.sat) {
    for (int l = 0; l < kDpLanes; ++l)
      if ((o.sat >> l) & 1) sticky_event(sticky_osat_, l % num_ch_, int64_t(out_cycle));
    sticky_event(irq_sat_, 1, int64_t(out_cycle));
  }
  if (own.valid) ++valid_words_;
  out_.emplace_back(out_cycle, o);
}

DpOut DpModel::step(const DpIn& in) {
  DpOut o;
  const uint64_t t = cycle_;

  // outputs of the word presented 12 cycles ago
  while (!out_.empty() && out_.front().first < t) out_.pop_front();
  if (!out_.empty() && out_.front().first == t) {
    o = out_.front().second;
    out_.pop_front();
  }
  if (!in.rst_n) {
    o.valid = false;
    o.ovr = 0;
  }

  // apb phase
  o.pready = false;
  o.pslverr = false;
  o.prdata = 0;
  o.prdata_known = 0xFFFFFFFFu;
  o.apb_done = false;
  bool write_now = false;
  if (!in.rst_n || !in.psel) {
    apb_ = Apb::kIdle;
  } else if (!in.penable) {
    apb_ = Apb::kSetup;
  } else if (apb_ == Apb::kSetup) {
    if (in.pwrite) {
      o.pready = true;
      o.apb_done = true;
      write_now = true;
      apb_ = Apb::kIdle;
    } else {
      read_data_ = read_reg(in.paddr, &read_known_);
      read_err_ = decode(in.paddr) == RegKind::kUnmapped;
      apb_ = Apb::kReadWait;
    }
  } else if (apb_ == Apb::kReadWait) {
    o.pready = true;
    o.apb_done = true;
    o.pslverr = read_err_;
    o.prdata = read_err_ ? 0 : read_data_;
    o.prdata_known = read_err_ ? 0xFFFFFFFFu : read_known_;
    apb_ = Apb::kIdle;
  } else {
    // an access with no setup of its own, one held through a reset
    o.pready = true;
    o.apb_done = true;
    o.pslverr = true;
  }

  // reset
  if (!in.rst_n) {
    reset_state();
    for (auto& w : words_) w.valid = false;
    out_.clear();
    WordRec r;
    r.cycle = t;
    for (int l = 0; l < kDpLanes; ++l) r.z[l] = 0;
    words_.push_back(r);
    if (words_.size() >= 3) finish_word(words_[words_.size() - 3], words_[words_.size() - 2], r);
    while (words_.size() > 2) words_.pop_front();
    ++cycle_;
    return o;
  }

  // window start and swap
  const bool wstart = count_ == 0;
  if (wstart) {
    last_wstart_ = t;
    win_len_ = uint64_t{1} << ((window_ & 0x1Fu) + ch_log2_ - 4);
    if (apply_pending_) {
      active_ = fg_;
      ++epoch_;
      apply_pending_ = false;
      bank_known_ = true;
    } else if (mode() == TIC_MODE_TRACKING) {
      bank_known_ = false;
      epoch_known_ = false;
    }
  }

  // correct the word with its set
  WordRec w;
  w.cycle = t;
  w.valid = in.valid;
  w.bypass = mode() == TIC_MODE_BYPASS;
  w.known = w.bypass || bank_known_;
  w.epoch = epoch_;
  w.ovr = in.valid ? in.ovr : 0;
  if (mode() == TIC_MODE_TRACKING) tracking_seen_ = true;
  for (int l = 0; l < kDpLanes; ++l) {
    const int c = l % num_ch_;
    const int32_t x = in.valid ? in.x[l] : 0;
    const int32_t off = w.bypass ? 0 : active_.off[c];
    const int32_t gain = w.bypass ? 0 : active_.gain[c];
    bool zs = false;
    w.z[l] = arith_.z(x, off, gain, &zs);
    w.zd[l] = arith_.z_double(x, off, gain);
    w.skew[l] = w.bypass ? 0 : active_.skew[c];
    if (zs) w.zsat |= static_cast<uint16_t>(1u << l);
  }
  if (in.valid && in.ovr) {
    for (int l = 0; l < kDpLanes; ++l)
      if ((in.ovr >> l) & 1) sticky_event(sticky_ovr_, l % num_ch_, int64_t(t));
    sticky_event(irq_sat_, 1, int64_t(t));
  }
  words_.push_back(w);
  if (words_.size() >= 3) finish_word(words_[words_.size() - 3], words_[words_.size() - 2], w);
  while (words_.size() > 2) words_.pop_front();

  // window counter
  if (++count_ >= win_len_) count_ = 0;

  // register write completing in this cycle
  if (write_now) o.pslverr = write_reg(in.paddr, in.pwdata, in.pstrb);

  ++since_reset_;
  ++cycle_;
  return o;
}

}  // namespace tic
