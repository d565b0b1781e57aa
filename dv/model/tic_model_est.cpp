#include "tic_model_est.h"

#include <algorithm>

namespace tic {

namespace {

int log2_of(int v) {
  int r = 0;
  while ((1 << r) < v) ++r;
  return r;
}

constexpr int64_t kAccMax = (int64_t{1} << 47) - 1;
constexpr int64_t kAccMin = -(int64_t{1} << 47);

int64_t sat_add(int64_t a, int64_t b, bool& sat) {
  const int64_t r = a + b;
  if (r > kAccMax) {
    sat = true;
    return kAccMax;
  }
  if (r < kAccMin) {
    sat = true;
    return kAccMin;
  }
  return r;
}

}  // namespace

// head

HeadModel::HeadModel(int num_ch) : ch_log2_(log2_of(num_ch)) {}

void HeadModel::reset() {
  count_ = 0;
  length_ = 0;
  win_log2_ = 0;
  window_ = 0;
  started_ = false;
  apply_pending_ = false;
}

HeadTag HeadModel::step(bool valid, unsigned mode, unsigned win_log2_reg) {
  HeadTag tag;
  if (count_ == 0) {
    tag.wstart = true;
    win_log2_ = win_log2_reg;
    length_ = uint64_t{1} << (win_log2_ + ch_log2_ - 4);
    if (started_) ++window_;
    started_ = true;
    tag.apply = apply_pending_;
    apply_pending_ = false;
  }
  tag.valid = valid;
  tag.bypass = mode == 0;
  tag.tracking = mode == 2;
  tag.win_log2 = win_log2_;
  tag.window = window_;
  count_ = (count_ + 1) % length_;
  return tag;
}

// statistics and qualifier

StatsModel::StatsModel(int num_ch) : num_ch_(num_ch), ch_log2_(log2_of(num_ch)) {}

void StatsModel::reset() {
  const QualCfg keep = qual;
  const bool keep_events_flag = keep_events;
  *this = StatsModel(num_ch_);
  qual = keep;
  keep_events = keep_events_flag;
}

int StatsModel::s_of(int16_t y) {
  const int s = (static_cast<int>(y) + 4) >> 3;
  return s > 4095 ? 4095 : s;
}

unsigned StatsModel::judge_block(const Sums& sums, uint32_t cnt, uint32_t ovr_words,
                                 const QualCfg& cfg) const {
  using i128 = __int128;
  unsigned reasons = 0;
  const i128 nb = static_cast<i128>(cnt) << (4 - ch_log2_);
  i128 pb = 0;
  i128 m2 = 0;
  i128 a2 = 0;
  i128 xb = 0;
  for (int c = 0; c < num_ch_; ++c) {
    pb += sums.s2[c];
    m2 += static_cast<i128>(sums.s1[c]) * sums.s1[c];
    a2 += static_cast<i128>(sums.alt[c]) * sums.alt[c];
    xb += sums.x[c];
  }
  if (cnt == 0) reasons |= est::kBrEmpty;
  if (ovr_words > ovr_limit()) reasons |= est::kBrOvr;
  if (pb < static_cast<i128>(cfg.pow_min) * nb * num_ch_) reasons |= est::kBrSilence;
  if (m2 * 65536 > static_cast<i128>(cfg.tone_th) * nb * pb) reasons |= est::kBrToneDc;
  // alternating tones are left to the spectral estimator above NUM_CH 4
  if (num_ch_ == 4 && a2 * 65536 > static_cast<i128>(cfg.tone_th) * nb * pb)
    reasons |= est::kBrToneAlt;
  if (xb * 65536 > static_cast<i128>(cfg.rho_dc_th) * pb) reasons |= est::kBrRhoDc;
  if (-xb * 65536 > static_cast<i128>(cfg.rho_nyq_th) * pb) reasons |= est::kBrRhoNyq;
  return reasons;
}

unsigned StatsModel::sub_block_tones(const int64_t* s, const int64_t* alt, int64_t mag,
                                     uint32_t tone_th, bool held, bool step) const {
  using i128 = __int128;
  i128 ms = 0;
  i128 as = 0;
  for (int c = 0; c < num_ch_; ++c) {
    ms += static_cast<i128>(s[c]) * s[c];
    as += static_cast<i128>(alt[c]) * alt[c];
  }
  if (held && step) {
    ms += ms / 4 + ms / 16;
    as += as / 4 + as / 16;
  } else if (held) {
    ms += ms / 8 + ms / 16;
    as += as / 8 + as / 16;
  }
  const i128 limit = static_cast<i128>(tone_th) * mag * mag;
  unsigned reasons = 0;
  const i128 scale = step ? 65536 : 32768;
  if (num_ch_ * ms * scale > limit) reasons |= est::kBrToneDc;
  if (num_ch_ == 4 && num_ch_ * as * scale > limit) reasons |= est::kBrToneAlt;
  return reasons;
}

bool StatsModel::sub_block_quiet(int64_t mag, uint32_t pow_min) const {
  return mag * mag < static_cast<int64_t>(pow_min) << 14;
}

unsigned StatsModel::judge_window(const Snapshot& snap, const QualCfg& cfg) const {
  const uint64_t words = uint64_t{1} << (snap.win_log2 + ch_log2_ - 4);
  unsigned reasons = 0;
  if (uint64_t{snap.cnt} * 256 < uint64_t{cfg.min_fill} * words) reasons |= est::kWrFill;
  if (uint64_t{snap.gated} * 256 > uint64_t{cfg.gate_max} * words) reasons |= est::kWrGate;
  if (snap.sat) reasons |= est::kWrSat;
  if (snap.bypass) reasons |= est::kWrBypass;
  if (!snap.tracking) reasons |= est::kWrNotTracking;
  if (snap.apply) reasons |= est::kWrApply;
  return reasons;
}

void StatsModel::push(const EstWord& word, unsigned win_log2) {
  if (word.wstart) {
    in_stream_ = true;
    in_slot_ = 0;
  }
  if (!in_stream_) {
    prev_.word = word;
    return;
  }

  // thresholds at the block's first word, sub-block sums over valid slots
  const uint64_t block_slots = uint64_t{16} << ch_log2_;
  const uint64_t sub_slots = uint64_t{1} << est::kSubWordsLog2;
  if (in_slot_ % block_slots == 0) block_cfgs_.push_back(qual);
  if (word.valid) {
    ++sub_valid_;
    const uint64_t sub_slot = in_slot_ % sub_slots;
    for (int lane = 0; lane < est::kLanes; ++lane) {
      const int c = lane & (num_ch_ - 1);
      const int64_t v = s_of(word.data[lane]);
      const uint64_t j = (16 * sub_slot + lane) >> ch_log2_;
      sub_s_[c] += v;
      sub_alt_[c] += (j & 1) ? -v : v;
      sub_mag_ += v < 0 ? -v : v;
    }
  }
  Slot slot;
  slot.word = word;
  slot.win_log2 = win_log2;
  slot.sub = sub_index_;
  pending_.push_back(slot);
  ++in_slot_;
  if (in_slot_ % sub_slots == 0) close_sub_block();

  // a word is summed once the word after it and the sub-block after its own are known
  while (pending_.size() >= 2 && pending_.front().sub + 1 < sub_index_) {
    const Slot cur = pending_.front();
    pending_.pop_front();
    process(prev_, cur, pending_.front());
    prev_ = cur;
  }
}

void StatsModel::close_sub_block() {
  SubBlockVerdict v;
  v.index = sub_index_;
  const QualCfg& cfg = block_cfgs_.back();
  unsigned tones = sub_block_tones(sub_s_, sub_alt_, sub_mag_, cfg.tone_th);
  v.quiet = sub_block_quiet(sub_mag_, cfg.pow_min);

  // step tests on the change from the sub-block before, at half the threshold, when both
  // sub-blocks are whole and neither is quiet
  const bool full = sub_valid_ == (1 << est::kSubWordsLog2) && !v.quiet;
  const bool step = full && prev_full_;
  int64_t ds[est::kMaxCh] = {};
  int64_t da[est::kMaxCh] = {};
  for (int c = 0; c < num_ch_; ++c) {
    ds[c] = sub_s_[c] - prev_s_[c];
    da[c] = sub_alt_[c] - prev_alt_[c];
  }
  const int64_t step_mag = sub_mag_ + prev_mag_;
  if (step) tones |= sub_block_tones(ds, da, step_mag, cfg.tone_th, false, true);
  prev_full_ = full;
  for (int c = 0; c < est::kMaxCh; ++c) {
    prev_s_[c] = sub_s_[c];
    prev_alt_[c] = sub_alt_[c];
  }
  prev_mag_ = sub_mag_;
  if (v.quiet) {
    v.floored = tones;
  } else {
    // a test that tripped in the sub-block before holds at the lower threshold while its
    // condition was met within the 32 sub-blocks before this one
    const unsigned before = sub_trips_.empty() ? 0 : sub_trips_.back();
    unsigned recent = 0;
    if (met_end_[0] != 0 && sub_index_ - met_end_[0] < 32) recent |= est::kBrToneDc;
    if (met_end_[1] != 0 && sub_index_ - met_end_[1] < 32) recent |= est::kBrToneAlt;
    v.above_held = sub_block_tones(sub_s_, sub_alt_, sub_mag_, cfg.tone_th, true);
    if (step) v.above_held |= sub_block_tones(ds, da, step_mag, cfg.tone_th, true, true);
    v.held = v.above_held & before & recent & ~tones;
    v.reasons = tones | v.held;
    if (tones & est::kBrToneDc) met_end_[0] = sub_index_ + 1;
    if (tones & est::kBrToneAlt) met_end_[1] = sub_index_ + 1;
  }
  sub_blocks.push_back(v);
  sub_trips_.push_back(v.reasons);
  sub_quiets_.push_back(v.quiet);
  while (sub_trips_.size() > 64) {
    sub_trips_.pop_front();
    sub_quiets_.pop_front();
    ++sub_base_;
  }
  ++sub_index_;
  for (int c = 0; c < est::kMaxCh; ++c) {
    sub_s_[c] = 0;
    sub_alt_[c] = 0;
  }
  sub_mag_ = 0;
  sub_valid_ = 0;
}

unsigned StatsModel::sub_reasons(uint64_t sub) const {
  if (sub < sub_base_ || sub >= sub_base_ + sub_trips_.size()) return 0;
  return sub_trips_[sub - sub_base_];
}

bool StatsModel::sub_quiet(uint64_t sub) const {
  if (sub < sub_base_ || sub >= sub_base_ + sub_quiets_.size()) return false;
  return sub_quiets_[sub - sub_base_];
}

void StatsModel::process(const Slot& prev, const Slot& cur, const Slot& next) {
  const EstWord& word = cur.word;
  if (word.wstart) {
    if (in_window_) {
      // the window just ended waits for the verdict on its last block
      closing_ = win_;
      closing_.apply = word.apply;
      closing_.tracking = word.tracking;
      closing_blk_reasons_ = win_blk_reasons_;
      closing_window_ = window_;
      closing_open_ = true;
      ++window_;
    }
    in_window_ = true;
    slot_ = 0;
    win_ = Snapshot();
    win_.win_log2 = cur.win_log2;
    win_blk_reasons_ = 0;
  }
  if (!in_window_) return;

  const uint64_t block_slots = uint64_t{16} << ch_log2_;
  const uint64_t sub_slots = uint64_t{1} << est::kSubWordsLog2;
  const bool all_valid = prev.word.valid && word.valid && next.word.valid;
  const bool tone = sub_reasons(cur.sub) != 0 || sub_reasons(cur.sub + 1) != 0 ||
                    (cur.sub > 0 && sub_reasons(cur.sub - 1) != 0);
  const bool accept = all_valid && !tone;
  if (!all_valid) ++win_.gated;
  if (all_valid && tone) ++blk_tone_gated_;
  if (word.bypass) win_.bypass = true;
  if (word.valid && word.ovr != 0) ++blk_ovr_words_;
  if (slot_ % sub_slots == 0) blk_sub_reasons_ |= sub_reasons(cur.sub);

  if (keep_events) {
    StatsEvent ev;
    ev.block = blk_index_;
    ev.wstart = word.wstart;
    ev.restart = word.restart;
    ev.valid = word.valid;
    ev.accepted = accept;
    ev.tone_gated = all_valid && tone;
    ev.quiet = sub_quiet(cur.sub);
    ev.bypass = word.bypass;
    ev.ovr = word.ovr;
    for (int lane = 0; lane < est::kLanes; ++lane)
      ev.s[lane] = static_cast<int16_t>(s_of(word.data[lane]));
    events.push_back(ev);
  }

  if (accept) {
    ++blk_cnt_;
    for (int lane = 0; lane < est::kLanes; ++lane) {
      const int c = lane & (num_ch_ - 1);
      const int64_t s = s_of(word.data[lane]);
      const int64_t s_next =
          lane < est::kLanes - 1 ? s_of(word.data[lane + 1]) : s_of(next.word.data[0]);
      const uint64_t sample = 16 * slot_ + lane;
      blk_.s1[c] += s;
      blk_.alt[c] += ((sample >> ch_log2_) & 1) ? -s : s;
      blk_.s2[c] += s * s;
      blk_.x[c] += s * s_next;
    }
  }

  const bool block_end = next.word.wstart || (slot_ + 1) % block_slots == 0;
  ++slot_;
  if (block_end) close_block();
}

void StatsModel::close_block() {
  BlockVerdict b;
  b.index = blk_index_++;
  b.window = window_;
  b.sums = blk_;
  b.cnt = blk_cnt_;
  b.ovr_words = blk_ovr_words_;
  b.tone_gated = blk_tone_gated_;
  b.cfg = block_cfgs_.front();
  block_cfgs_.pop_front();
  const unsigned own = judge_block(blk_, blk_cnt_, blk_ovr_words_, b.cfg);
  b.pass = own == 0;
  b.reasons = own | blk_sub_reasons_;
  b.own = own;
  blocks.push_back(b);
  if (keep_events) {
    StatsEvent ev;
    ev.block_end = true;
    ev.block = b.index;
    ev.pass = b.pass;
    events.push_back(ev);
  }
  win_blk_reasons_ |= b.reasons;
  blk_ = Sums();
  blk_cnt_ = 0;
  blk_ovr_words_ = 0;
  blk_tone_gated_ = 0;
  blk_sub_reasons_ = 0;

  if (have_held_) {
    if (have_before_ && before_pass_ && held_.pass && b.pass) add_block(held_);
    if (held_.window != b.window && closing_open_) {
      WindowVerdict v;
      v.window = closing_window_;
      v.snap = closing_;
      v.snap.sums = acc_.sums;
      v.snap.cnt = acc_.cnt;
      v.snap.sat = acc_.sat;
      v.blk_reasons = closing_blk_reasons_;
      v.win_reasons = judge_window(v.snap, b.cfg);
      v.eligible = v.win_reasons == 0;
      v.freeze =
          v.snap.tracking && (v.win_reasons & (est::kWrFill | est::kWrGate | est::kWrSat)) != 0;
      windows.push_back(v);
      ++snapshots_;
      acc_ = Snapshot();
      closing_open_ = false;
    }
    before_pass_ = held_.pass;
    have_before_ = true;
  }
  held_ = b;
  have_held_ = true;
}

void StatsModel::add_block(const BlockVerdict& b) {
  for (int c = 0; c < num_ch_; ++c) {
    acc_.sums.s1[c] += b.sums.s1[c];
    acc_.sums.alt[c] += b.sums.alt[c];
    bool sat = false;
    acc_.sums.s2[c] = sat_add(acc_.sums.s2[c], b.sums.s2[c], sat);
    acc_.sums.x[c] = sat_add(acc_.sums.x[c], b.sums.x[c], sat);
    if (sat) {
      acc_.sat = true;
      acc_sat_seen_ = true;
    }
  }
  acc_.cnt += b.cnt;
}

}  // namespace tic

// loop engine

namespace tic {

namespace {

using i128 = __int128;

i128 sh(i128 x, int k) { return k >= 0 ? (x >> k) : x * (static_cast<i128>(1) << -k); }

i128 rnd(i128 x, int k) {
  return k > 0 ? ((x + (static_cast<i128>(1) << (k - 1))) >> k) : sh(x, k);
}

i128 sat(i128 x, int w) {
  const i128 hi = (static_cast<i128>(1) << (w - 1)) - 1;
  const i128 lo = -(static_cast<i128>(1) << (w - 1));
  return x > hi ? hi : (x < lo ? lo : x);
}

// leading one of a positive value
int lead(i128 x) {
  int r = -1;
  while (x > 0) {
    x >>= 1;
    ++r;
  }
  return r;
}

i128 norm(i128 x) { return sh(x, lead(x) - 23); }

i128 clamp_abs(i128 x, i128 lim) { return x > lim ? lim : (x < -lim ? -lim : x); }

i128 abs128(i128 x) { return x < 0 ? -x : x; }

}  // namespace

LoopModel::LoopModel(int num_ch, int data_w)
    : num_ch_(num_ch), ch_log2_(log2_of(num_ch)), data_w_(data_w) {}

void LoopModel::reset() {
  quiet_count_ = 0;
  gs_quiet_count_ = 0;
  updates_ = 0;
  offset_updates_ = 0;
  offset_skip_ = false;
  held_ = 0;
  converged_ = false;
}

int64_t LoopModel::rec(int64_t n) { return ((int64_t{1} << 47) - 1) / n; }

LoopRun LoopModel::run(const Snapshot& snap, const CoefBank& state, const LoopCfg& cfg,
                       unsigned enables, const EpochInput* epoch) {
  const int nc = num_ch_;
  const int lc = ch_log2_;
  LoopRun r;
  LoopTrace& t = r.trace;

  // window scalars
  const i128 n = static_cast<i128>(snap.cnt) << (4 - lc);
  t.n = static_cast<int64_t>(n);
  t.void_window = n == 0;
  i128 w2 = 0;
  for (int c = 0; c < nc; ++c) w2 |= snap.sums.s2[c] > 0 ? snap.sums.s2[c] : 0;
  const int l = w2 > 0 ? lead(w2) : 0;

  // offset ramp since the cold restart
  // The run after the first update saw a window corrected by the set from before that update,
  // so it keeps the committed offsets and is not counted. Any run clears the skip.
  t.off_skip = offset_skip_;
  offset_skip_ = false;
  const bool en_off = (enables & 1u) && !t.off_skip;
  if (en_off && offset_updates_ < 65535) ++offset_updates_;
  if (en_off && offset_updates_ == 1) offset_skip_ = true;
  const unsigned ramp = offset_updates_ > 0 ? static_cast<unsigned>(lead(offset_updates_)) : 0u;
  t.off_count = offset_updates_;
  t.koe = ramp < cfg.ko ? ramp : cfg.ko;

  // channel means and the offset step
  i128 f[est::kMaxCh] = {};
  if (!t.void_window) {
    const int en = lead(n);
    const i128 rn = rec(static_cast<int64_t>(norm(n)));
    const int span = l + 1 - en;
    const int em = (span + 1) >> 1;
    const int p = 2 * em - span;
    const int sa = en + em - 23;
    t.em = em;
    t.p = p;
    t.rn = static_cast<int64_t>(rn);
    const int so = 21 + static_cast<int>(t.koe) - em - data_w_;
    for (int c = 0; c < nc; ++c) {
      const i128 s1m = sat(sh(snap.sums.s1[c], sa), 25);
      const i128 m = sat(rnd(s1m * rn, 23), 25);
      t.m[c] = static_cast<int64_t>(m);
      f[c] = sat(rnd(m, so), 25);
    }
  }

  // gain and skew estimates of a run that ends an epoch
  int64_t ge[est::kMaxCh] = {};
  int64_t te[est::kMaxCh] = {};
  t.ends_epoch = epoch != nullptr && epoch->ends;
  if (t.ends_epoch && !epoch->first) {
    std::vector<spectral::ModeSums> sums = epoch->sums;
    t.beat = spectral::beat_row(epoch->beat, epoch->ctx, sums);
    unsigned held = 0;
    for (int k = 0; k < nc / 2; ++k) {
      const spectral::ModeEst m = spectral::solve_mode(sums[k], static_cast<int>(cfg.hold_log2));
      if (m.held) held |= 1u << k;
      t.modes.push_back(m);
    }
    held_ = held;
    t.held = held;
    // an update needs a mode that is not held and gain or skew enabled
    t.gs_update = held != (1u << (nc / 2)) - 1 && (enables & 6u) != 0;
    if (t.gs_update) spectral::channel_estimates(t.modes, nc, ge, te);
  }
  const bool cold_phase = updates_ < cfg.n_cold;
  t.kg = cold_phase ? cfg.kg_cold : cfg.kg;
  t.ks = cold_phase ? cfg.ks_cold : cfg.ks;
  for (int c = 0; c < nc; ++c) {
    t.f[c] = static_cast<int64_t>(f[c]);
    t.e[c] = ge[c];
    t.a[c] = te[c];
  }

  // update
  const bool en_gain = (enables & 2u) && t.gs_update;
  const bool en_skew = (enables & 4u) && t.gs_update;
  const i128 lim_off = static_cast<i128>(est::kOffClamp) << 10;
  const i128 lim_gain = static_cast<i128>(est::kGainClamp) << 10;
  const i128 lim_skew = static_cast<i128>(est::kSkewClamp) << 10;
  const int kl = static_cast<int>(cfg.kl);
  auto leak = [kl](i128 x) { return kl > 0 ? x - rnd(x, kl) : x; };

  i128 o3[est::kMaxCh];
  i128 g3[est::kMaxCh];
  i128 k3[est::kMaxCh];
  i128 gsum = 0;
  i128 ksum = 0;
  for (int c = 0; c < nc; ++c) {
    const i128 o2 = leak(state.off[c] + f[c]);
    const i128 g2 = leak(state.gain[c] - rnd(ge[c], static_cast<int>(t.kg)));
    const i128 k2 = leak(state.skew[c] + rnd(te[c], static_cast<int>(t.ks)));
    o3[c] = clamp_abs(o2, lim_off);
    g3[c] = clamp_abs(g2, lim_gain);
    k3[c] = clamp_abs(k2, lim_skew);
    if (en_off && o3[c] != o2) r.clamp_hit |= 1u;
    if (en_gain && g3[c] != g2) r.clamp_hit |= 2u;
    if (en_skew && k3[c] != k2) r.clamp_hit |= 4u;
    gsum += g3[c];
    ksum += k3[c];
  }
  const i128 gmean = rnd(gsum, lc);
  const i128 kmean = rnd(ksum, lc);

  bool quiet = true;
  bool gs_quiet = true;
  for (int c = 0; c < nc; ++c) {
    r.result.off[c] = en_off ? static_cast<int64_t>(o3[c]) : state.off[c];
    r.result.gain[c] = en_gain ? static_cast<int64_t>(g3[c] - gmean) : state.gain[c];
    r.result.skew[c] = en_skew ? static_cast<int64_t>(k3[c] - kmean) : state.skew[c];
    if (en_off && abs128(static_cast<i128>(r.result.off[c]) - state.off[c]) >= cfg.conv_off)
      quiet = false;
    if (en_gain && abs128(static_cast<i128>(r.result.gain[c]) - state.gain[c]) >= cfg.conv_gain)
      gs_quiet = false;
    if (en_skew && abs128(static_cast<i128>(r.result.skew[c]) - state.skew[c]) >= cfg.conv_skew)
      gs_quiet = false;
  }

  // convergence: offset over runs, gain and skew over the epochs that give an update
  if (quiet) {
    if (quiet_count_ < 255) ++quiet_count_;
  } else {
    quiet_count_ = 0;
  }
  if (t.gs_update) {
    if (gs_quiet) {
      if (gs_quiet_count_ < 15) ++gs_quiet_count_;
    } else {
      gs_quiet_count_ = 0;
    }
    if (updates_ < 255) ++updates_;
  }
  // with gain and skew both disabled there are no updates to count
  const bool gs_done = gs_quiet_count_ >= cfg.conv_epochs || (enables & 6u) == 0;
  converged_ = quiet && quiet_count_ >= cfg.conv_windows && gs_done;
  r.quiet = quiet;
  r.gs_quiet = gs_quiet;
  r.converged = converged_;
  return r;
}

// spectral path

namespace {

constexpr uint64_t kSlotPeriod = 1024;
constexpr uint64_t kCaptureSlot = 512;
constexpr uint64_t kBlockWords = 32;
constexpr uint16_t kLfsrTaps = 0xB400;
constexpr int kLfsrSteps = 8;
constexpr uint64_t kOffsetStep = 8;
constexpr uint64_t kBeatFormSlots = 48;
constexpr uint64_t kPassStart = 1024;
constexpr uint32_t kFirstEpochBlocks = 16;

void fold_sums(spectral::ModeSums& acc, const spectral::ModeSums& x, int exp, bool* sat) {
  acc.ure = spectral::fold(acc.ure, x.ure, exp, sat);
  acc.uim = spectral::fold(acc.uim, x.uim, exp, sat);
  acc.vre = spectral::fold(acc.vre, x.vre, exp, sat);
  acc.vim = spectral::fold(acc.vim, x.vim, exp, sat);
  acc.s0 = spectral::fold(acc.s0, x.s0, exp, sat);
  acc.s1 = spectral::fold(acc.s1, x.s1, exp, sat);
  acc.s2 = spectral::fold(acc.s2, x.s2, exp, sat);
}

void add_sums(spectral::ModeSums& acc, const spectral::ModeSums& x, bool* sat) {
  acc.ure = spectral::add_sat(acc.ure, x.ure, sat);
  acc.uim = spectral::add_sat(acc.uim, x.uim, sat);
  acc.vre = spectral::add_sat(acc.vre, x.vre, sat);
  acc.vim = spectral::add_sat(acc.vim, x.vim, sat);
  acc.s0 = spectral::add_sat(acc.s0, x.s0, sat);
  acc.s1 = spectral::add_sat(acc.s1, x.s1, sat);
  acc.s2 = spectral::add_sat(acc.s2, x.s2, sat);
}

}  // namespace

SpectralPath::SpectralPath(int num_ch)
    : num_ch_(num_ch),
      modes_(num_ch / 2),
      win_(num_ch / 2, spectral::ModeSums{}),
      epoch_(num_ch / 2, spectral::ModeSums{}) {
  pass_slots = pass_length(num_ch);
  form_slots = form_length(num_ch);
  capture_ = capture_of(lfsr_, num_ch);
}

// the capture moves back to the last sub-block that keeps it inside its qualifier block
uint64_t SpectralPath::capture_of(uint16_t lfsr, int num_ch) {
  const uint64_t qual = 16 * static_cast<uint64_t>(num_ch);
  const uint64_t a = kCaptureSlot + kOffsetStep * (lfsr & 31u);
  const uint64_t a0 = a - a % qual;
  return std::min(a, a0 + qual - kBlockWords);
}

void SpectralPath::next_period() {
  for (int i = 0; i < kLfsrSteps; ++i) lfsr_ = (lfsr_ >> 1) ^ ((lfsr_ & 1u) ? kLfsrTaps : 0);
  capture_ = capture_of(lfsr_, num_ch_);
}

uint64_t SpectralPath::pass_length(int num_ch) { return 523 - 5 * static_cast<uint64_t>(num_ch); }

// the total over the unmasked bins, four quotients of 17 cycles at a time per row, then the
// beat line
uint64_t SpectralPath::form_length(int num_ch) {
  const uint64_t m = static_cast<uint64_t>(num_ch);
  const uint64_t bins = 256 - 5 * m / 2;
  return 6 + bins + (256 / m - 2) * (1 + 17 * m / 4) + kBeatFormSlots;
}

void SpectralPath::reset() {
  const uint64_t keep_pass = pass_slots;
  const uint64_t keep_form = form_slots;
  const uint64_t keep_completion = completion_slots;
  const bool keep = keep_records;
  *this = SpectralPath(num_ch_);
  pass_slots = keep_pass;
  form_slots = keep_form;
  completion_slots = keep_completion;
  keep_records = keep;
}

void SpectralPath::clear_window() {
  win_.assign(modes_, spectral::ModeSums{});
  win_beat_ = spectral::BeatSums();
  win_blocks_ = 0;
}

void SpectralPath::clear_epoch() {
  epoch_.assign(modes_, spectral::ModeSums{});
  epoch_beat_ = spectral::BeatSums();
  epoch_blocks_ = 0;
}

bool SpectralPath::blind_block(uint64_t index) const {
  for (const auto& q : qual_)
    if (q.first == index) return !q.second;
  return true;
}

bool SpectralPath::pass_running(uint64_t t) const {
  for (const Block& b : flight_) {
    const uint64_t start = b.rec.capture + kPassStart;
    if (b.rec.pass_run && t >= start && t < start + pass_slots) return true;
  }
  return false;
}

void SpectralPath::push(const StatsEvent& e) {
  if (e.block_end) {
    qual_.emplace_back(e.block, e.pass);
    while (qual_.size() > 1024) qual_.pop_front();
    return;
  }
  if (e.wstart) started_ = true;
  if (started_) queue_.push_back(e);
}

void SpectralPath::advance(uint64_t slot) {
  while (slot_ < slot && !queue_.empty()) {
    const StatsEvent& e = queue_.front();
    if (!head_restart_done_) restart_phase(e);
    rest_phase(e);
    queue_.pop_front();
    head_restart_done_ = false;
    ++slot_;
  }
}

EpochInput SpectralPath::verdict(uint64_t slot, bool eligible, bool cold, const EstCfg& cfg) {
  advance(slot);
  if (slot_ < slot || queue_.empty()) {
    ++late_verdicts;
  } else if (!head_restart_done_) {
    restart_phase(queue_.front());
    head_restart_done_ = true;
  }
  EpochInput out;
  judge(eligible, cold, cfg, out);
  return out;
}

void SpectralPath::restart_phase(const StatsEvent& e) {
  if (!e.wstart) return;
  if (slot_ != 0) verdict_pending_ = true;
  if (e.restart) {
    clear_window();
    clear_epoch();
    er_set_ = false;
    for (Block& b : flight_) b.doomed_restart = true;
  }
}

void SpectralPath::rest_phase(const StatsEvent& e) {
  const uint64_t t = slot_;
  if (t > 0 && t % kSlotPeriod == 0) next_period();

  // weight forming, after the pass that ran at the epoch end
  if (forming_ && t >= form_end_) {
    forming_ = false;
    for (int f = 0; f < 256; ++f) r_[f] = r_next_[f];
    ctx_ = ctx_next_;
  }
  if (form_pending_ && t >= form_after_ && !pass_running(t)) {
    form_pending_ = false;
    forming_ = true;
    form_end_ = t + form_slots;
    spectral::form_weights(p_, num_ch_, static_cast<int>(floor_log2_), r_next_);
    spectral::BeatLine line;
    ctx_next_ = spectral::beat_line(p_, num_ch_, &line);
    for (uint64_t& v : p_) v = 0;
    p_blocks_ = 0;
    FormRecord fr;
    fr.start = t;
    fr.end = form_end_;
    fr.r.assign(r_next_, r_next_ + 256);
    fr.ctx = ctx_next_;
    fr.line = line;
    form_records.push_back(fr);
    while (form_records.size() > 64) form_records.pop_front();
  }

  // completion
  while (!flight_.empty() && flight_.front().rec.capture + completion_slots <= t) {
    complete(flight_.front());
    flight_.pop_front();
  }

  // capture
  if (t % kSlotPeriod == capture_ && !forming_ && !form_pending_) {
    Block b;
    b.rec.capture = t;
    b.s.assign(spectral::kNb, 0);
    flight_.push_back(b);
  }
  for (Block& b : flight_) {
    if (t < b.rec.capture || t >= b.rec.capture + kBlockWords) continue;
    const uint64_t w = t - b.rec.capture;
    for (int l = 0; l < est::kLanes; ++l) b.s[16 * w + l] = e.s[l];
    // a tone-gated word is left to the masked bins and the block verdict
    if (!e.accepted && !e.tone_gated) b.gate_cause |= 1u;
    if (e.bypass) b.gate_cause |= 2u;
    if (e.ovr != 0) b.gate_cause |= 4u;
    if (e.quiet) b.gate_cause |= 8u;
    if (b.gate_cause != 0) b.gated = true;
    if (w == 0) b.qblock = e.block;
  }

  // cross-spectral pass and P; no pass starts from an epoch end until the weights are formed
  for (Block& b : flight_) {
    if (t != b.rec.capture + kPassStart) continue;
    b.rec.pass_run = !forming_ && !form_pending_;
    if (!b.rec.pass_run) continue;
    b.y = spectral::transform(b.s.data());
    b.rec.exp = b.y.exp;
    b.blind = blind_block(b.qblock);
    b.sums = spectral::block_sums(b.y, r_, num_ch_);
    b.beat = spectral::beat_products(b.y, ctx_);
    b.rec.beat = b.beat.valid;
    if (!b.gated && !b.blind) {
      spectral::power_add(p_, b.y);
      b.rec.p_added = true;
    }
  }

  // P holds the block once its pass is over, for a verdict in the slot after its last one
  for (const Block& b : flight_) {
    if (b.rec.p_added && t + 1 == b.rec.capture + kPassStart + pass_slots) {
      ++p_blocks_;
      ++p_blocks_total;
    }
  }
}

void SpectralPath::complete(Block& b) {
  b.rec.completion = slot_;
  ++completions;
  if (!b.rec.pass_run) b.blind = blind_block(b.qblock);
  const bool reason[5] = {b.gated, b.blind, verdict_pending_, b.doomed_restart, b.doomed_epoch};
  int first = -1;
  for (int i = 4; i >= 0; --i) {
    if (!reason[i]) continue;
    b.rec.drops |= 1u << i;
    first = i;
  }
  if (first >= 0) {
    ++drop_reason[first];
    for (int i = 0; i < 4; ++i)
      if (first == kDropGated && (b.gate_cause >> i & 1u)) ++gate_cause[i];
    if (dropped_ != 0xFFFFFFFFu) ++dropped_;
  } else if (!first_epoch_ && b.rec.pass_run) {
    for (int k = 0; k < modes_; ++k) fold_sums(win_[k], b.sums[k], b.y.exp, &sat_seen_);
    ++win_blocks_;
    b.rec.folded = true;
    if (b.beat.valid) {
      if (!er_set_) {
        er_ = b.y.exp;
        er_set_ = true;
      }
      b.rec.beat_added = spectral::beat_add(win_beat_, b.beat, b.y.exp - er_, &sat_seen_);
    }
  }
  if (keep_records) {
    records.push_back(b.rec);
    while (records.size() > 65536) records.pop_front();
  }
}

void SpectralPath::judge(bool eligible, bool cold, const EstCfg& cfg, EpochInput& out) {
  verdict_pending_ = false;
  if (clear_epoch_next_) {
    clear_epoch();
    clear_epoch_next_ = false;
  }

  bool end = false;
  const bool first = first_epoch_;
  if (first) {
    end = p_blocks_ >= kFirstEpochBlocks;
  } else if (eligible) {
    for (int k = 0; k < modes_; ++k) add_sums(epoch_[k], win_[k], &sat_seen_);
    spectral::beat_fold(epoch_beat_, win_beat_, &sat_seen_);
    epoch_blocks_ += win_blocks_;
    const unsigned lg = cold ? cfg.est_cold_log2 : cfg.est_log2;
    end = epoch_blocks_ >= (uint64_t{1} << lg);
  }
  clear_window();

  if (keep_records) {
    VerdictRecord v;
    v.slot = slot_;
    v.eligible = eligible;
    v.epoch_end = end;
    v.first = first;
    v.folded = static_cast<uint32_t>(epoch_blocks_);
    v.p_blocks = p_blocks_;
    v.sums = epoch_;
    v.beat = epoch_beat_;
    v.er_set = er_set_;
    v.er = er_;
    verdict_records.push_back(v);
    while (verdict_records.size() > 4096) verdict_records.pop_front();
  }
  if (!end) return;

  // epoch end: blocks in flight dropped, weights formed once no pass runs
  for (Block& b : flight_) b.doomed_epoch = true;
  er_set_ = false;
  form_pending_ = true;
  form_after_ = slot_ + 1;
  floor_log2_ = cfg.floor_log2;
  ++epochs_;
  out.ends = true;
  out.first = first;
  if (first) {
    first_epoch_ = false;
  } else {
    out.sums = epoch_;
    out.beat = epoch_beat_;
    out.ctx = ctx_;
    clear_epoch_next_ = true;
  }
}

// coefficient banks

CoefModel::CoefModel(int num_ch) : num_ch_(num_ch) {}

void CoefModel::reset() {
  state = CoefBank();
  active = CoefBank();
  epoch = 0;
  result_pending_ = false;
  cancelled_ = false;
  shadow_restart_ = false;
  last_restart_ = false;
}

void CoefModel::post_result(const CoefBank& shadow, bool restart) {
  shadow_ = shadow;
  shadow_restart_ = restart;
  result_pending_ = true;
  cancelled_ = false;
}

CoefModel::SwapKind CoefModel::window_start(bool apply_pending, bool tracking,
                                            const CoefBank& fg) {
  SwapKind kind = kNone;
  last_restart_ = false;
  if (apply_pending) {
    for (int c = 0; c < num_ch_; ++c) {
      active.off[c] = fg.off[c];
      active.gain[c] = fg.gain[c];
      active.skew[c] = fg.skew[c];
      state.off[c] = fg.off[c] * 1024;
      state.gain[c] = fg.gain[c] * 1024;
      state.skew[c] = fg.skew[c] * 1024;
    }
    kind = kApply;
    last_restart_ = true;
  } else if (result_pending_ && tracking && !cancelled_) {
    state = shadow_;
    for (int c = 0; c < num_ch_; ++c) {
      active.off[c] = active_of(shadow_.off[c]);
      active.gain[c] = active_of(shadow_.gain[c]);
      active.skew[c] = active_of(shadow_.skew[c]);
    }
    kind = kResult;
    last_restart_ = shadow_restart_;
  }
  result_pending_ = false;
  cancelled_ = false;
  if (kind != kNone) ++epoch;
  return kind;
}

}  // namespace tic
