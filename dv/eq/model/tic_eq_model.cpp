#include "tic_eq_model.h"

#include <cstdlib>

#include "tic_eq_basis_coef.h"

namespace eq {

namespace {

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

int32_t coef_clamp(int order) {
  if (order == 0) return 65536;
  if (order == 1) return 32768;
  return 131071;
}

// arithmetic

EqArith::EqArith(int num_ch, int in_w, int shapes, int taps)
    : num_ch_(num_ch), in_w_(in_w), shapes_(shapes), taps_(taps), half_((taps - 1) / 2) {
  h_.assign(orders(), std::vector<int>(taps, 0));
  for (int p = 1; p < orders(); ++p)
    for (int k = -half_; k <= half_; ++k) h_[p][k + half_] = tic_eq_basis_tap(taps, shapes, p, k);
}

int32_t EqArith::sample(const Neighbourhood& w, int lane, int k) const {
  const int i = lane + k;
  if (i < 0) return w.prev[i + kModelLanes];
  if (i >= kModelLanes) return w.next[i - kModelLanes];
  return w.own[i];
}

int64_t EqArith::basis(const Neighbourhood& w, int lane, int p) const {
  const int shift = 16 - in_w_;
  if (p == 0) return int64_t{sample(w, lane, 0)} << shift;
  int64_t acc = 0;
  for (int k = -half_; k <= half_; ++k) acc += int64_t{h_[p][k + half_]} * sample(w, lane, k);
  acc <<= shift;
  const int drop = TIC_EQ_BASIS_H_FRAC - TIC_EQ_BASIS_B_FRAC;
  return (acc + (int64_t{1} << (drop - 1))) >> drop;
}

double EqArith::basis_double(const Neighbourhood& w, int lane, int p) const {
  const double scale = static_cast<double>(1 << (16 - in_w_));
  if (p == 0) return sample(w, lane, 0) * scale;
  double acc = 0.0;
  for (int k = -half_; k <= half_; ++k) acc += double(h_[p][k + half_]) * sample(w, lane, k);
  return acc * scale / double(1 << TIC_EQ_BASIS_H_FRAC);
}

int32_t EqArith::correct(const Neighbourhood& w, int lane, const CoefSet& set, bool* sat) const {
  const int ch = lane % num_ch_;
  const int bf = TIC_EQ_BASIS_B_FRAC;
  int64_t acc = (int64_t{sample(w, lane, 0)} << (16 - in_w_)) << (kCoefFrac + bf);
  for (int p = 0; p < orders(); ++p) {
    const int64_t b = p == 0 ? basis(w, lane, 0) << bf : basis(w, lane, p);
    acc -= int64_t{set.at(p, ch)} * b;
  }
  const int drop = kCoefFrac + bf;
  int64_t r = (acc + (int64_t{1} << (drop - 1))) >> drop;
  bool s = false;
  if (r > 32767) {
    r = 32767;
    s = true;
  } else if (r < -32768) {
    r = -32768;
    s = true;
  }
  if (sat) *sat = s;
  return static_cast<int32_t>(r);
}

double EqArith::correct_double(const Neighbourhood& w, int lane, const CoefSet& set) const {
  const int ch = lane % num_ch_;
  double y = basis_double(w, lane, 0);
  for (int p = 0; p < orders(); ++p)
    y -= double(set.at(p, ch)) / double(1 << kCoefFrac) * basis_double(w, lane, p);
  return y;
}

// cycle model

EqModel::EqModel(int num_ch, int in_w, int shapes, int taps)
    : arith_(num_ch, in_w, shapes, taps),
      num_ch_(num_ch),
      in_w_(in_w),
      shapes_(shapes),
      taps_(taps),
      orders_(shapes + 2) {
  reset_state();
}

void EqModel::reset_state() {
  mode_ = reg::kModeBypass;
  apply_pending_ = false;
  fg_ = CoefSet(orders_, num_ch_);
  active_ = CoefSet(orders_, num_ch_);
  state_.assign(static_cast<size_t>(orders_ * num_ch_), 0);
  swap_count_ = 0;
  sticky_ovr_ = 0;
  sticky_osat_ = 0;
  irq_en_ = 0;
  irq_status_ = 0;
  pending_ovr_ = 0;
  apb_ = Apb::kIdle;
  read_data_ = 0;
  read_err_ = false;
}

uint32_t EqModel::config_value() const {
  return static_cast<uint32_t>(num_ch_) | (uint32_t(in_w_) << 8) | (uint32_t(shapes_) << 13) |
         (uint32_t(taps_) << 16) | (uint32_t(kModelLatency) << 24);
}

RegKind EqModel::decode(uint32_t addr) const {
  addr &= 0xFFFu;
  if (addr & 3u) return RegKind::kUnmapped;
  switch (addr) {
    case reg::kId:
    case reg::kVersion:
    case reg::kConfig:
    case reg::kSwapCount:
    case reg::kStatus:
      return RegKind::kRo;
    case reg::kCtrl:
    case reg::kIrqEn:
      return RegKind::kRw;
    case reg::kApply:
      return RegKind::kW1s;
    case reg::kStickyOvr:
    case reg::kStickyOsat:
    case reg::kIrqStatus:
      return RegKind::kW1c;
    default:
      break;
  }
  for (uint32_t base : {reg::kFgBase, reg::kActBase}) {
    if (addr < base || addr >= base + 0x200u) continue;
    const uint32_t p = (addr - base) / 0x40u;
    const uint32_t c = ((addr - base) % 0x40u) / 4u;
    if (p < static_cast<uint32_t>(orders_) && c < static_cast<uint32_t>(num_ch_))
      return base == reg::kFgBase ? RegKind::kRw : RegKind::kRo;
  }
  return RegKind::kUnmapped;
}

uint32_t EqModel::reset_value(uint32_t addr) const {
  switch (addr) {
    case reg::kId:
      return reg::kIdValue;
    case reg::kVersion:
      return reg::kVersionValue;
    case reg::kConfig:
      return config_value();
    default:
      return 0;
  }
}

uint32_t EqModel::read_reg(uint32_t addr) const {
  addr &= 0xFFFu;
  const uint32_t ch_mask = (1u << num_ch_) - 1;
  if (decode(addr) == RegKind::kUnmapped) return 0;
  switch (addr) {
    case reg::kId:
    case reg::kVersion:
    case reg::kConfig:
      return reset_value(addr);
    case reg::kCtrl:
      return mode_;
    case reg::kApply:
      return apply_pending_ ? 1u : 0u;
    case reg::kSwapCount:
      return swap_count_;
    case reg::kStatus:
      return mode_ | (apply_pending_ ? reg::kStatusApplyPending : 0u);
    case reg::kStickyOvr:
      return sticky_ovr_ & ch_mask;
    case reg::kStickyOsat:
      return sticky_osat_ & ch_mask;
    case reg::kIrqEn:
      return irq_en_;
    case reg::kIrqStatus:
      return irq_status_;
    default:
      break;
  }
  const bool is_fg = addr < reg::kActBase;
  const uint32_t off = addr - (is_fg ? reg::kFgBase : reg::kActBase);
  const int p = static_cast<int>(off / 0x40u);
  const int c = static_cast<int>((off % 0x40u) / 4u);
  if (is_fg) return static_cast<uint32_t>(fg_.at(p, c)) & reg::kFieldMask;
  return static_cast<uint32_t>(active_.at(p, c));
}

bool EqModel::legal_write(uint32_t addr, uint32_t merged) const {
  const RegKind kind = decode(addr);
  if (kind == RegKind::kUnmapped || kind == RegKind::kRo) return false;
  if (addr == reg::kCtrl) return (merged & 0x3u) != 3u;
  if (kind == RegKind::kRw && addr >= reg::kFgBase && addr < reg::kActBase) {
    const int p = static_cast<int>((addr - reg::kFgBase) / 0x40u);
    const int32_t v = sign_extend(merged & reg::kFieldMask, kCoefBits);
    return std::abs(v) <= coef_clamp(p);
  }
  return true;
}

void EqModel::write_reg(uint32_t addr, uint32_t data, uint8_t strb) {
  addr &= 0xFFFu;
  const RegKind kind = decode(addr);
  const uint32_t bm = strobe_mask(strb);
  const uint32_t ch_mask = (1u << num_ch_) - 1;
  if (kind == RegKind::kW1s) {
    if (data & bm & 1u) apply_pending_ = true;
    return;
  }
  if (kind == RegKind::kW1c) {
    const uint32_t bits = data & bm;
    if (addr == reg::kStickyOvr) sticky_ovr_ &= ~(bits & ch_mask);
    if (addr == reg::kStickyOsat) sticky_osat_ &= ~(bits & ch_mask);
    if (addr == reg::kIrqStatus) irq_status_ &= ~(bits & reg::kIrqSaturation);
    return;
  }
  const uint32_t merged = (read_reg(addr) & ~bm) | (data & bm);
  if (addr == reg::kCtrl) {
    mode_ = merged & 0x3u;
  } else if (addr == reg::kIrqEn) {
    irq_en_ = merged & reg::kIrqSaturation;
  } else {
    const int p = static_cast<int>((addr - reg::kFgBase) / 0x40u);
    const int c = static_cast<int>(((addr - reg::kFgBase) % 0x40u) / 4u);
    fg_.at(p, c) = sign_extend(merged & reg::kFieldMask, kCoefBits);
  }
}

ModelOut EqModel::step(const ModelIn& in) {
  ModelOut out;
  const bool rst = !in.rst_n;
  if (rst) seen_reset_ = true;
  out.known = seen_reset_;

  // word entering
  WordRec w;
  w.cycle = cycle_;
  w.known = seen_reset_;
  w.valid = in.rst_n && in.valid;
  w.bypass = mode_ == reg::kModeBypass;
  if (w.valid) {
    w.x = in.x;
    w.ovr = in.ovr;
  }
  if (rst)
    for (auto& old : words_) old.valid = false;
  words_.push_back(w);
  while (words_.size() > kModelLatency + 2) words_.pop_front();
  const size_t n = words_.size();

  // coefficient read
  if (n > kCoefReadDelay) {
    WordRec& r = words_[n - 1 - kCoefReadDelay];
    r.coef_read = true;
    r.set = active_;
    r.swap = swaps_total_;
  }

  // word leaving
  uint32_t osat_channels = 0;
  if (n >= kModelLatency + 2) {
    const WordRec& prev = words_[n - 2 - kModelLatency];
    const WordRec& own = words_[n - 1 - kModelLatency];
    const WordRec& next = words_[n - kModelLatency];
    out.in_cycle = own.cycle;
    out.valid = in.rst_n && own.valid;
    out.data_known = own.known && prev.known && next.known && own.coef_read;
    out.bypass = own.bypass;
    out.swap = own.swap;
    if (out.valid) {
      out.ovr = own.ovr;
      Neighbourhood nb;
      nb.prev = prev.x;
      nb.own = own.x;
      nb.next = next.x;
      for (int l = 0; l < kModelLanes; ++l) {
        if (own.bypass) {
          out.y[l] = own.x[l] * (1 << (16 - in_w_));
          out.y_double[l] = out.y[l];
          continue;
        }
        bool s = false;
        out.y[l] = arith_.correct(nb, l, own.set, &s);
        out.y_double[l] = arith_.correct_double(nb, l, own.set);
        if (s) {
          out.sat |= static_cast<uint16_t>(1u << l);
          osat_channels |= 1u << (l % num_ch_);
        }
      }
      out.near_sat = out.sat != 0;
      ++valid_words_;
    }
  } else {
    out.valid = false;
    out.data_known = false;
  }

  // apb
  Apb apb_next = apb_;
  uint32_t write_addr = 0;
  uint32_t write_data = 0;
  uint8_t write_strb = 0;
  bool write_now = false;
  if (rst) {
    out.pready_known = true;
    apb_next = Apb::kIdle;
  } else if (in.psel && !in.penable) {
    apb_next = Apb::kSetup;
  } else if (in.psel && in.penable) {
    out.pready_known = true;
    const uint32_t addr = in.paddr & 0xFFFu;
    if (apb_ == Apb::kSetup && in.pwrite) {
      out.pready = true;
      out.apb_done = true;
      const uint32_t merged =
          (read_reg(addr) & ~strobe_mask(in.pstrb)) | (in.pwdata & strobe_mask(in.pstrb));
      const RegKind kind = decode(addr);
      const bool ok = (kind == RegKind::kW1c || kind == RegKind::kW1s) ? true
                                                                          : legal_write(addr, merged);
      out.pslverr = !ok;
      if (ok) {
        write_now = true;
        write_addr = addr;
        write_data = in.pwdata;
        write_strb = in.pstrb;
      }
      apb_next = Apb::kIdle;
    } else if (apb_ == Apb::kSetup) {
      read_err_ = decode(addr) == RegKind::kUnmapped;
      read_data_ = read_err_ ? 0u : read_reg(addr);
      apb_next = Apb::kReadWait;
    } else if (apb_ == Apb::kReadWait) {
      out.pready = true;
      out.apb_done = true;
      out.pslverr = read_err_;
      out.prdata = read_data_;
      apb_next = Apb::kIdle;
    } else {
      // an access with no setup of its own, one held through a reset
      out.pready = true;
      out.apb_done = true;
      out.pslverr = true;
      apb_next = Apb::kIdle;
    }
  } else {
    apb_next = Apb::kIdle;
  }
  out.irq = in.rst_n && (irq_status_ & irq_en_ & reg::kIrqSaturation) != 0;

  // edge
  if (rst) {
    reset_state();
  } else {
    if (apply_pending_) {
      active_ = fg_;
      for (int i = 0; i < orders_ * num_ch_; ++i) state_[i] = int64_t{fg_.c[i]} << 10;
      swap_count_ = (swap_count_ + 1) & 0xFFFFu;
      ++swaps_total_;
      last_swap_cycle_ = cycle_;
      apply_pending_ = false;
    }
    const uint32_t set_ovr = pending_ovr_;
    if (write_now) write_reg(write_addr, write_data, write_strb);
    sticky_ovr_ |= set_ovr;
    sticky_osat_ |= osat_channels;
    if (set_ovr | osat_channels) irq_status_ |= reg::kIrqSaturation;
    pending_ovr_ = 0;
    if (w.valid)
      for (int l = 0; l < kModelLanes; ++l)
        if ((w.ovr >> l) & 1u) pending_ovr_ |= 1u << (l % num_ch_);
  }
  apb_ = apb_next;
  ++cycle_;
  return out;
}

}  // namespace eq
