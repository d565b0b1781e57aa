#include "joint_loop.h"

#include <algorithm>
#include <cmath>
#include <set>
#include <utility>

#include "tic_diff_coef.h"

namespace tic {

namespace joint {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kGainClamp = 0.06;
constexpr double kSkewClamp = 0.025;
constexpr double kOffClamp = 64.0;
constexpr int kChunk = 1 << 16;
constexpr int kBlock = sp::kBlock;
constexpr int kHalf = sp::kHalf;

int channel_of(int64_t n, int num_ch) {
  const int64_t c = n % num_ch;
  return static_cast<int>(c < 0 ? c + num_ch : c);
}

int wrap(int f) { return ((f % kBlock) + kBlock) % kBlock; }

double nu(int f) { return f < kHalf ? f : f - kBlock; }

void fft(cplx* x) {
  static cplx twiddle[kBlock / 2];
  static int order[kBlock];
  static bool ready = false;
  if (!ready) {
    for (int i = 0; i < kBlock / 2; ++i) twiddle[i] = std::polar(1.0, -2.0 * kPi * i / kBlock);
    for (int i = 0; i < kBlock; ++i) {
      int r = 0;
      for (int b = 0; b < 9; ++b)
        if (i & (1 << b)) r |= 1 << (8 - b);
      order[i] = r;
    }
    ready = true;
  }
  for (int i = 0; i < kBlock; ++i)
    if (order[i] > i) std::swap(x[i], x[order[i]]);
  for (int len = 2; len <= kBlock; len <<= 1) {
    const int stride = kBlock / len;
    for (int start = 0; start < kBlock; start += len) {
      for (int j = 0; j < len / 2; ++j) {
        const cplx t = twiddle[j * stride] * x[start + j + len / 2];
        x[start + j + len / 2] = x[start + j] - t;
        x[start + j] += t;
      }
    }
  }
}

// real unknowns of mode k: Re a, Im a, Re beta, Im beta, or Re a, Im beta at NUM_CH / 2
int real_base(int k) { return 4 * (k - 1); }
int real_count(int k, int nc) { return 2 * k == nc ? 2 : 4; }

}  // namespace

bool ldlt(std::vector<double>& a, int n, std::vector<double>& pivot) {
  pivot.assign(n, 0.0);
  bool ok = true;
  for (int i = 0; i < n; ++i) {
    double d = a[i * n + i];
    for (int k = 0; k < i; ++k) d -= a[i * n + k] * a[i * n + k] * pivot[k];
    pivot[i] = d;
    if (!(d > 0.0)) ok = false;
    const double inv = d != 0.0 ? 1.0 / d : 0.0;
    for (int j = i + 1; j < n; ++j) {
      double s = a[j * n + i];
      for (int k = 0; k < i; ++k) s -= a[j * n + k] * a[i * n + k] * pivot[k];
      a[j * n + i] = s * inv;
    }
  }
  return ok;
}

void ldlt_solve(const std::vector<double>& a, const std::vector<double>& pivot, int n,
                std::vector<double>& x) {
  for (int i = 0; i < n; ++i)
    for (int k = 0; k < i; ++k) x[i] -= a[i * n + k] * x[k];
  for (int i = 0; i < n; ++i) x[i] = pivot[i] != 0.0 ? x[i] / pivot[i] : 0.0;
  for (int i = n - 1; i >= 0; --i)
    for (int j = i + 1; j < n; ++j) x[i] -= a[j * n + i] * x[j];
}

double tones_spur_dbfs(const sp::Mismatch& truth, const sp::Coef& coef, int num_ch, int diff_taps,
                       const std::vector<Tone>& tones) {
  std::vector<double> freq;
  std::vector<cplx> line;
  std::vector<bool> carrier;
  double scale = 0.0;
  for (const Tone& t : tones) {
    const double omega = 2.0 * kPi * t.freq;
    const double h = sp::diff_response(diff_taps, t.freq) * omega;
    cplx resp[sp::kMaxCh];
    cplx mean = 0.0;
    for (int c = 0; c < num_ch; ++c) {
      const double g = (1.0 + truth.gain[c]) * (1.0 + coef.gain[c]);
      resp[c] = g * std::polar(1.0, omega * truth.skew[c]) * cplx(1.0, -coef.skew[c] * h);
      mean += resp[c] / static_cast<double>(num_ch);
    }
    scale = std::max(scale, std::abs(mean));
    for (int side = 0; side < 2; ++side) {
      const double sign = side == 0 ? 1.0 : -1.0;
      const cplx input = 0.5 * t.amp * std::polar(1.0, sign * t.phase);
      for (int k = 0; k < num_ch; ++k) {
        cplx mode = 0.0;
        for (int c = 0; c < num_ch; ++c) {
          const cplx r = side == 0 ? resp[c] : std::conj(resp[c]);
          mode += r * std::polar(1.0, -2.0 * kPi * k * c / num_ch);
        }
        mode /= static_cast<double>(num_ch);
        double at = sign * t.freq + static_cast<double>(k) / num_ch;
        at -= std::floor(at);
        size_t i = 0;
        while (i < freq.size() && std::fabs(freq[i] - at) > 1e-9 &&
               std::fabs(std::fabs(freq[i] - at) - 1.0) > 1e-9)
          ++i;
        if (i == freq.size()) {
          freq.push_back(at);
          line.push_back(0.0);
          carrier.push_back(false);
        }
        line[i] += mode * input;
        if (k == 0) carrier[i] = true;
      }
    }
  }
  double worst = 0.0;
  for (size_t i = 0; i < freq.size(); ++i) {
    if (carrier[i]) continue;
    bool mirror = false;
    for (size_t j = 0; j < freq.size(); ++j)
      if (carrier[j] && std::fabs(freq[j] + freq[i] - 1.0) < 1e-9) mirror = true;
    if (mirror) continue;
    const bool edge = std::fabs(freq[i]) < 1e-9 || std::fabs(freq[i] - 0.5) < 1e-9;
    worst = std::max(worst, (edge ? 1.0 : 2.0) * std::abs(line[i]) / scale);
  }
  return 20.0 * std::log10(std::max(worst, 1e-12));
}

JointLoop::JointLoop(const Config& cfg) : cfg_(cfg), clock_(cfg) {
  nc_ = cfg.num_ch;
  nx_ = 2 * (nc_ - 1);
  half_ = (cfg.diff_taps - 1) / 2;
  for (int k = 1; k <= half_; ++k)
    h_[k] = std::ldexp(tic_diff_coef(cfg.diff_taps, k), -TIC_DIFF_H_FRAC);
  scale_ = std::ldexp(1.0, 13 - cfg.data_w);
  window_words_ = (uint64_t{1} << cfg.win_log2) * nc_ / sp::kLanes;
  verdict_delay_ = uint64_t{18} * nc_ + 19;
  pass_len_ = cfg.pass > 0 ? cfg.pass : sp::pass_slots(nc_);
  form_len_ = cfg.form > 0 ? cfg.form : sp::form_slots(nc_);

  taper_.resize(kBlock);
  for (int n = 0; n < kBlock; ++n) {
    const double x = 2.0 * kPi * n / kBlock;
    if (cfg.window == sp::kBlackmanHarris)
      taper_[n] = 0.35875 - 0.48829 * std::cos(x) + 0.14128 * std::cos(2 * x) - 0.01168 * std::cos(3 * x);
    else
      taper_[n] = 0.42 - 0.5 * std::cos(x) + 0.08 * std::cos(2 * x);
  }

  masked_.assign(kBlock, false);
  const int spacing = kBlock / nc_;
  for (int f = 0; f < kBlock; ++f) {
    const int d = f % spacing;
    masked_[f] = std::min(d, spacing - d) <= cfg.mask;
  }

  power_.assign(kBlock, 0.0);
  r_.assign(kBlock, 0.0);
  r_next_.assign(kBlock, 0.0);
  h_sum_.assign(nx_ * nx_, 0.0);
  rhs_sum_.assign(nx_, 0.0);
}

const sp::Coef& JointLoop::set_of(int64_t i) const {
  if (i < 0) return set_prev_;
  if (static_cast<uint64_t>(i) >= window_words_ * sp::kLanes) return set_next_;
  return set_cur_;
}

void JointLoop::run_window(const std::vector<int16_t>& codes) {
  const uint64_t t0 = windows_ * window_words_;
  set_prev_ = set_cur_;
  set_cur_ = set_next_;
  if (next_moves_) {
    valid_from_ = std::max(valid_from_, t0);
    next_moves_ = false;
  }
  if (windows_ > 0) verdict(t0 + verdict_delay_);
  correct(codes);

  const uint64_t end = t0 + window_words_;
  while (clock_.next() < end) {
    const uint64_t t = clock_.next();
    clock_.advance();
    if (t >= pause_start_ && t < pause_end_) {
      ++counts_.paused;
      continue;
    }
    if (t + kBlock / sp::kLanes > end) {
      ++counts_.dropped;
      continue;
    }
    capture(t, (t - t0) * sp::kLanes);
  }
  ++windows_;
}

void JointLoop::correct(const std::vector<int16_t>& codes) {
  const int64_t len = static_cast<int64_t>(window_words_ * sp::kLanes);
  const int64_t base = static_cast<int64_t>(windows_ * window_words_ * sp::kLanes);
  const int64_t size = static_cast<int64_t>(codes.size());
  const double out_scale = std::ldexp(1.0, 16 - cfg_.data_w);
  s_.resize(len);
  std::fill(s1_, s1_ + sp::kMaxCh, 0.0);
  std::vector<double> z(kChunk + 2 * half_);

  for (int64_t a = 0; a < len; a += kChunk) {
    const int64_t b = std::min(len, a + kChunk);
    for (int64_t i = a - half_; i < b + half_; ++i) {
      const int64_t n = base + i;
      double& zi = z[i - a + half_];
      if (n < 0 || n >= size) {
        zi = 0.0;
        continue;
      }
      const sp::Coef& k = set_of(i);
      const int c = channel_of(n, nc_);
      zi = (codes[n] - k.offset[c]) * (1.0 + k.gain[c]);
    }
    for (int64_t i = a; i < b; ++i) {
      const int64_t j = i - a + half_;
      double d = 0.0;
      for (int t = 1; t <= half_; ++t) d += h_[t] * (z[j + t] - z[j - t]);
      const int c = channel_of(base + i, nc_);
      const double y = z[j] - set_cur_.skew[c] * d;
      const double out = std::clamp(std::floor(y * out_scale + 0.5), -32768.0, 32767.0);
      const double s = std::min(std::floor((out + 4.0) / 8.0), 4095.0);
      s_[i] = static_cast<int16_t>(s);
      s1_[c] += s;
    }
  }
}

void JointLoop::find_lines(const std::vector<double>& power, std::vector<Line>& lines,
                           std::vector<Relation>& relations, std::vector<BinPair>& pairs) const {
  lines.clear();
  relations.clear();
  pairs.clear();
  const int spacing = kBlock / nc_;

  // local maxima of P over the unmasked bins of 1 .. 255
  std::vector<Line> peaks;
  for (int f = 1; f < kHalf; ++f) {
    if (masked_[f]) continue;
    if (power[f] > power[f - 1] && power[f] >= power[f + 1]) peaks.push_back({f, power[f]});
  }
  std::sort(peaks.begin(), peaks.end(), [](const Line& x, const Line& y) {
    return x.power > y.power || (x.power == y.power && x.bin < y.bin);
  });
  const int n = std::min<int>(cfg_.n_line, static_cast<int>(peaks.size()));
  lines.assign(peaks.begin(), peaks.begin() + n);
  if (lines.empty()) return;
  const double level = std::ldexp(lines[0].power, -cfg_.level_log2);

  std::set<std::pair<int, int>> seen;
  auto add = [&](int f, int g) {
    f = wrap(f);
    g = wrap(g);
    if (f == g || masked_[f] || masked_[g]) return;
    const int d = wrap(f - g);
    if (d % spacing != 0) return;
    const int c = (d / spacing) % nc_;
    if (c == 0) return;
    if (!seen.insert({f, g}).second) return;
    pairs.push_back({f, g, c});
  };
  for (int i = 0; i < n; ++i) {
    for (int j = i; j < n; ++j) {
      if (lines[i].power < level || lines[j].power < level) continue;
      const int u = lines[i].bin;
      const int v = lines[j].bin;
      for (int sign : {1, -1}) {
        if (i == j && sign == 1) continue;
        const int delta = u - sign * v;
        const int c = static_cast<int>(std::lround(static_cast<double>(delta) / spacing));
        const int offset = delta - c * spacing;
        if (std::abs(offset) > cfg_.d_bins || ((c % nc_) + nc_) % nc_ == 0) continue;
        relations.push_back({u, v, sign, c, offset});
        for (int f = u - cfg_.lobe; f <= u + cfg_.lobe; ++f) {
          const int g = f - c * spacing;
          if (std::abs(g - sign * v) > cfg_.lobe) continue;
          add(f, g);
          add(g, f);
          add(-f, -g);
          add(-g, -f);
        }
      }
    }
  }
}

void JointLoop::capture(uint64_t time, uint64_t first_sample) {
  ++counts_.captured;
  if (have_r_next_ && time >= r_time_) {
    r_.swap(r_next_);
    lines_.swap(lines_next_);
    relations_.swap(relations_next_);
    pairs_.swap(pairs_next_);
    beat_line_ = beat_line_next_;
    have_r_ = true;
    have_r_next_ = false;
  }

  cplx y[kBlock];
  for (int n = 0; n < kBlock; ++n) y[n] = taper_[n] * s_[first_sample + n];
  fft(y);

  Block blk;
  blk.capture = time;
  blk.complete = time + 2 * static_cast<uint64_t>(cfg_.slot) + 64;
  blk.weighted = have_r_;
  double power[kBlock];
  for (int f = 0; f < kBlock; ++f) power[f] = std::norm(y[f]);

  PowerAdd add;
  add.pass_start = time + static_cast<uint64_t>(cfg_.slot);
  add.pass_end = add.pass_start + pass_len_;
  add.power.assign(power, power + kBlock);
  power_adds_.push_back(std::move(add));

  for (int k = 1; k <= nc_ / 2; ++k) {
    cplx u = 0.0;
    cplx v = 0.0;
    double s0 = 0.0;
    double s1 = 0.0;
    double s2 = 0.0;
    if (have_r_) {
      const int shift = k * kBlock / nc_;
      for (int f = 0; f < kBlock; ++f) {
        if (masked_[f]) continue;
        const int g = (f + shift) % kBlock;
        const double w = r_[g];
        const cplx c = y[g] * std::conj(y[f]);
        u += w * c;
        v += w * nu(f) * c;
        const double p = power[f] * w;
        s0 += p;
        s1 += p * nu(f);
        s2 += p * nu(f) * nu(f);
      }
    }
    blk.u[k] = u;
    blk.v[k] = v;
    blk.s[k][0] = s0;
    blk.s[k][1] = s1;
    blk.s[k][2] = s2;
  }

  if (have_r_ && cfg_.solver == kExact) {
    // every bin g against the regressors Y(g - s_k) (1, nu) of modes 1 .. NUM_CH - 1
    blk.h.assign(nx_ * nx_, 0.0);
    blk.rhs.assign(nx_, 0.0);
    std::vector<cplx> z(nx_);
    for (int g = 0; g < kBlock; ++g) {
      if (masked_[g]) continue;
      const double w = r_[g];
      for (int k = 1; k < nc_; ++k) {
        const int f = wrap(g - k * kBlock / nc_);
        z[index(k, 0)] = y[f];
        z[index(k, 1)] = y[f] * nu(f);
      }
      for (int i = 0; i < nx_; ++i) {
        const cplx zi = std::conj(z[i]) * w;
        blk.rhs[i] += zi * y[g];
        for (int j = i; j < nx_; ++j) blk.h[i * nx_ + j] += zi * z[j];
      }
    }
    for (int i = 0; i < nx_; ++i)
      for (int j = 0; j < i; ++j) blk.h[i * nx_ + j] = std::conj(blk.h[j * nx_ + i]);
  }
  if (have_r_ && beat_line_.bin >= 0) blk.beat.add(y[beat_line_.bin]);
  if (have_r_ && cfg_.solver != kPerMode) {
    blk.pairs.resize(pairs_.size());
    for (size_t i = 0; i < pairs_.size(); ++i) blk.pairs[i] = std::conj(y[pairs_[i].f]) * y[pairs_[i].g];
  }
  flight_.push_back(std::move(blk));
}

void JointLoop::verdict(uint64_t time) {
  const uint64_t t0 = time - verdict_delay_;
  const uint64_t open = t0 - window_words_ + verdict_delay_;

  std::vector<Block> keep;
  for (Block& blk : flight_) {
    if (blk.complete >= t0) {
      keep.push_back(std::move(blk));
      continue;
    }
    const bool usable = blk.complete >= open && blk.capture >= valid_from_ && (epoch_ == 0 || blk.weighted);
    if (!usable) {
      ++counts_.dropped;
      continue;
    }
    ++counts_.used;
    if (epoch_ > 0) ++epoch_blocks_;
    for (int k = 1; k <= nc_ / 2; ++k) {
      u_[k] += blk.u[k];
      v_[k] += blk.v[k];
      for (int j = 0; j < 3; ++j) sums_[k][j] += blk.s[k][j];
    }
    if (blk.h.size() == h_sum_.size()) {
      for (size_t i = 0; i < h_sum_.size(); ++i) h_sum_[i] += blk.h[i];
      for (size_t i = 0; i < rhs_sum_.size(); ++i) rhs_sum_[i] += blk.rhs[i];
    }
    beat_.add(blk.beat);
    if (pair_sum_.size() != pairs_.size()) pair_sum_.assign(pairs_.size(), 0.0);
    if (blk.pairs.size() == pair_sum_.size())
      for (size_t i = 0; i < pair_sum_.size(); ++i) pair_sum_[i] += blk.pairs[i];
  }
  flight_.swap(keep);

  sp::Coef next = set_cur_;
  int ko = cfg_.ko;
  bool skip = false;
  if (cfg_.ko_ramp) {
    skip = off_updates_ == 1 && !off_skipped_;
    if (skip) {
      off_skipped_ = true;
    } else {
      ++off_updates_;
      int ramp = 0;
      while ((uint64_t{2} << ramp) <= off_updates_) ++ramp;
      ko = std::min(ko, ramp);
    }
  }
  const double per_ch = static_cast<double>(window_words_ * sp::kLanes / nc_);
  for (int c = 0; c < nc_ && !skip; ++c) {
    const double mean = s1_[c] / per_ch / scale_;
    next.offset[c] = std::clamp(next.offset[c] + std::ldexp(mean, -ko), -kOffClamp, kOffClamp);
  }

  const bool cold = epoch_ <= static_cast<uint64_t>(cfg_.cold_epochs);
  const int target_log2 = epoch_ == 0 ? cfg_.first_log2 : cold ? cfg_.est_cold_log2 : cfg_.est_log2;
  uint64_t counted = epoch_blocks_;
  if (epoch_ == 0) {
    counted = 0;
    for (const PowerAdd& a : power_adds_) counted += a.pass_end < time;
  }
  bool moves = false;
  if (counted >= (uint64_t{1} << target_log2)) {
    ++counts_.epochs;
    uint64_t form_start = time + 1;
    for (PowerAdd& a : power_adds_) {
      if (a.pass_start >= time) continue;
      form_start = std::max(form_start, a.pass_end);
      for (int f = 0; f < kBlock; ++f) power_[f] += a.power[f];
    }
    power_adds_.clear();

    // the strongest line of this epoch must be in the frozen context that weighted it
    bool gate = false;
    if (cfg_.solver == kLines && cfg_.line_gate_log2 > 0 && epoch_ > 0) {
      int best = -1;
      for (int f = 4; f < kHalf - 3; ++f) {
        if (masked_[f] || !(power_[f] > power_[f - 1] && power_[f] >= power_[f + 1])) continue;
        const double side = std::max(power_[f - 3], power_[f + 3]);
        if (power_[f] < std::ldexp(side, cfg_.line_gate_log2)) continue;
        if (best < 0 || power_[f] > power_[best]) best = f;
      }
      if (best >= 0) {
        gate = true;
        for (const Line& l : lines_)
          if (std::abs(l.bin - best) <= 1) gate = false;
      }
    }

    if (epoch_ > 0 && gate) {
      ++stats_.gated;
      counts_.held += nc_ / 2;
    } else if (epoch_ > 0) {
      bool related = false;
      const uint64_t held_before = counts_.held;
      solve(next, cold ? cfg_.kg_cold : cfg_.kg, cold ? cfg_.ks_cold : cfg_.ks, related);
      moves = counts_.held - held_before < static_cast<uint64_t>(nc_ / 2);
      if (moves) ++counts_.updates;
    }

    double mean = 0.0;
    int bins = 0;
    for (int f = 0; f < kBlock; ++f) {
      if (masked_[f]) continue;
      mean += power_[f];
      ++bins;
    }
    const double floor = std::ldexp(mean / std::max(bins, 1), -cfg_.floor_log2);
    // the integer weight of the block is zero where P exceeds (2^16 - 1) times the floor
    for (int f = 0; f < kBlock; ++f) {
      const bool zero = cfg_.r_zero && power_[f] > std::ldexp(floor, 16) - floor;
      r_next_[f] = zero ? 0.0 : 1.0 / (power_[f] + floor);
    }
    if (cfg_.solver != kPerMode) find_lines(power_, lines_next_, relations_next_, pairs_next_);
    beat_line_next_ = cfg_.beat ? sp::find_beat(power_, masked_, taper_, nc_, cfg_.beat_bins) : sp::BeatLine();
    have_r_next_ = true;
    r_time_ = form_start + form_len_;
    pause_start_ = time;
    pause_end_ = r_time_;
    valid_from_ = std::max(valid_from_, pause_end_);

    std::fill(power_.begin(), power_.end(), 0.0);
    for (int k = 0; k <= sp::kMaxCh / 2; ++k) {
      u_[k] = 0.0;
      v_[k] = 0.0;
      for (int j = 0; j < 3; ++j) sums_[k][j] = 0.0;
    }
    std::fill(h_sum_.begin(), h_sum_.end(), 0.0);
    std::fill(rhs_sum_.begin(), rhs_sum_.end(), 0.0);
    pair_sum_.clear();
    beat_ = sp::BeatSums();
    epoch_blocks_ = 0;
    ++epoch_;
  }
  set_next_ = next;
  next_moves_ = moves;
}

void JointLoop::solve(sp::Coef& next, int kg, int ks, bool& related) {
  const int nc = nc_;
  const int nx = nx_;
  const int nr = nx;
  std::vector<cplx> hm(nx * nx, 0.0);
  std::vector<cplx> rv(nx, 0.0);
  uint32_t coupled = 0;

  // per-mode blocks, mode NUM_CH - k the mirror of mode k
  auto per_mode = [&]() {
    for (int k = 1; k <= nc / 2; ++k) {
      const double* s = sums_[k];
      const int a = index(k, 0);
      const int b = index(k, 1);
      hm[a * nx + a] = s[0];
      hm[a * nx + b] = hm[b * nx + a] = s[1];
      hm[b * nx + b] = s[2];
      rv[a] = u_[k];
      rv[b] = v_[k];
      if (2 * k == nc) continue;
      const int am = index(nc - k, 0);
      const int bm = index(nc - k, 1);
      hm[am * nx + am] = s[0];
      hm[am * nx + bm] = hm[bm * nx + am] = -s[1];
      hm[bm * nx + bm] = s[2];
      rv[am] = std::conj(u_[k]);
      rv[bm] = -std::conj(v_[k]);
    }
  };
  auto pair_mode = [nc](int k) { return std::min(k, nc - k); };

  // the beat image as one more observation of its mode, and of the mirror mode in the exact fit
  double s0[sp::kMaxCh / 2 + 1] = {};
  for (int k = 1; k <= nc / 2; ++k) s0[k] = sums_[k][0];
  sp::BeatRow row;
  const bool beat = sp::beat_row(beat_, beat_line_, taper_, nc, s0, row);
  if (beat) {
    for (int j = 0; j < 3; ++j) sums_[row.mode][j] += row.s[j];
    u_[row.mode] += row.u;
    v_[row.mode] += row.v;
  }

  if (cfg_.solver == kExact) {
    hm = h_sum_;
    rv = rhs_sum_;
    coupled = (1u << (nc / 2)) - 1;
    for (int k : {row.mode, nc - row.mode}) {
      if (!beat || (k != row.mode && 2 * k == nc)) continue;
      const bool mirror = k != row.mode;
      const double sign = mirror ? -1.0 : 1.0;
      const int a = index(k, 0);
      const int b = index(k, 1);
      hm[a * nx + a] += row.s[0];
      hm[a * nx + b] += sign * row.s[1];
      hm[b * nx + a] += sign * row.s[1];
      hm[b * nx + b] += row.s[2];
      rv[a] += mirror ? std::conj(row.u) : row.u;
      rv[b] += mirror ? -std::conj(row.v) : row.v;
    }
  } else {
    per_mode();
  }
  if (cfg_.solver == kLines && pair_sum_.size() == pairs_.size()) {
    const int spacing = kBlock / nc;
    for (size_t i = 0; i < pairs_.size(); ++i) {
      const BinPair& q = pairs_[i];
      const cplx p = pair_sum_[i];
      const double nf = nu(q.f);
      const double ng = nu(q.g);
      for (int k = 1; k < nc; ++k) {
        const int kk = (k + q.c) % nc;
        if (kk == 0) continue;
        const double w = r_[wrap(q.f + k * spacing)];
        const cplx e = w * p;
        const int a = index(k, 0);
        const int b = index(k, 1);
        const int a2 = index(kk, 0);
        const int b2 = index(kk, 1);
        hm[a * nx + a2] += e;
        hm[a * nx + b2] += e * ng;
        hm[b * nx + a2] += e * nf;
        hm[b * nx + b2] += e * nf * ng;
        coupled |= 1u << (pair_mode(k) - 1);
        coupled |= 1u << (pair_mode(kk) - 1);
      }
    }
  }
  related = cfg_.solver == kLines ? !relations_.empty() : cfg_.solver == kExact;

  // real unknowns x, complex unknowns theta = T x
  std::vector<cplx> t(nx * nr, 0.0);
  for (int k = 1; k <= nc / 2; ++k) {
    const int r0 = real_base(k);
    const int a = index(k, 0);
    const int b = index(k, 1);
    if (2 * k == nc) {
      t[a * nr + r0] = 1.0;
      t[b * nr + r0 + 1] = cplx(0.0, 1.0);
      continue;
    }
    const int am = index(nc - k, 0);
    const int bm = index(nc - k, 1);
    t[a * nr + r0] = 1.0;
    t[am * nr + r0] = 1.0;
    t[a * nr + r0 + 1] = cplx(0.0, 1.0);
    t[am * nr + r0 + 1] = cplx(0.0, -1.0);
    t[b * nr + r0 + 2] = 1.0;
    t[bm * nr + r0 + 2] = -1.0;
    t[b * nr + r0 + 3] = cplx(0.0, 1.0);
    t[bm * nr + r0 + 3] = cplx(0.0, 1.0);
  }
  std::vector<cplx> ht(nx * nr, 0.0);
  for (int i = 0; i < nx; ++i)
    for (int l = 0; l < nx; ++l) {
      if (hm[i * nx + l] == 0.0) continue;
      for (int j = 0; j < nr; ++j) ht[i * nr + j] += hm[i * nx + l] * t[l * nr + j];
    }
  std::vector<double> nm(nr * nr, 0.0);
  std::vector<double> rhs(nr, 0.0);
  for (int i = 0; i < nr; ++i) {
    for (int l = 0; l < nx; ++l) {
      const cplx ti = std::conj(t[l * nr + i]);
      if (ti == 0.0) continue;
      rhs[i] += (ti * rv[l]).real();
      for (int j = 0; j < nr; ++j) nm[i * nr + j] += (ti * ht[l * nr + j]).real();
    }
  }

  // the 2 x 2 hold of the modes that no relation touches
  uint32_t held = 0;
  for (int k = 1; k <= nc / 2; ++k) {
    if (coupled & (1u << (k - 1))) continue;
    const double s0 = sums_[k][0];
    const double s1 = sums_[k][1];
    const double s2 = sums_[k][2];
    const double det = s0 * s2 - s1 * s1;
    if (!(s0 > 0.0 && s2 > 0.0) || det < cfg_.hold_th * s0 * s2) held |= 1u << (k - 1);
  }
  std::vector<int> keep;
  std::vector<bool> ridge;
  for (int k = 1; k <= nc / 2; ++k) {
    if (held & (1u << (k - 1))) continue;
    for (int i = 0; i < real_count(k, nc); ++i) {
      keep.push_back(real_base(k) + i);
      ridge.push_back((coupled & (1u << (k - 1))) != 0);
    }
  }
  const int n = static_cast<int>(keep.size());
  std::vector<double> a0(n * n);
  std::vector<double> x(n);
  for (int i = 0; i < n; ++i) {
    x[i] = rhs[keep[i]];
    for (int j = 0; j < n; ++j) a0[i * n + j] = nm[keep[i] * nr + keep[j]];
  }

  SolveTrace tr;
  tr.epoch = epoch_;
  tr.relations = static_cast<int>(relations_.size());
  tr.coupled = coupled;
  tr.held = held;
  tr.min_pivot = 1.0;
  {
    std::vector<double> a = a0;
    std::vector<double> pivot;
    ldlt(a, n, pivot);
    for (int i = 0; i < n; ++i) {
      const double d = a0[i * n + i];
      const double rel = d > 0.0 ? pivot[i] / d : -1.0;
      tr.min_pivot = std::min(tr.min_pivot, rel);
      if (rel < -1e-9) ++stats_.negative_pivots;
    }
    stats_.min_pivot = std::min(stats_.min_pivot, tr.min_pivot);
  }
  std::vector<double> a = a0;
  for (int i = 0; i < n; ++i)
    if (ridge[i]) a[i * n + i] += std::ldexp(a0[i * n + i], -cfg_.ridge_log2);
  std::vector<double> pivot;
  ldlt(a, n, pivot);
  ldlt_solve(a, pivot, n, x);
  std::vector<double> xr(nr, 0.0);
  for (int i = 0; i < n; ++i) xr[keep[i]] = x[i];

  cplx am[sp::kMaxCh / 2 + 1] = {};
  cplx bm[sp::kMaxCh / 2 + 1] = {};
  for (int k = 1; k <= nc / 2; ++k) {
    const int r0 = real_base(k);
    cplx alpha;
    cplx beta;
    if (2 * k == nc) {
      alpha = xr[r0];
      beta = cplx(0.0, xr[r0 + 1]);
    } else {
      alpha = cplx(xr[r0], xr[r0 + 1]);
      beta = cplx(xr[r0 + 2], xr[r0 + 3]);
    }
    tr.a[k] = alpha;
    tr.beta[k] = beta;
    am[k] = alpha;
    bm[k] = beta * static_cast<double>(kBlock) / cplx(0.0, 2.0 * kPi);
  }

  // without relations the joint result is the per-mode 2 x 2 result
  if (coupled == 0) {
    double diff = 0.0;
    for (int k = 1; k <= nc / 2; ++k) {
      if (held & (1u << (k - 1))) continue;
      const double s0 = sums_[k][0];
      const double s1 = sums_[k][1];
      const double s2 = sums_[k][2];
      const double det = s0 * s2 - s1 * s1;
      cplx pa = (s2 * u_[k] - s1 * v_[k]) / det;
      cplx pb = (s0 * v_[k] - s1 * u_[k]) / det;
      if (2 * k == nc) {
        pa = pa.real();
        pb = cplx(0.0, pb.imag());
      }
      const double sa = std::max(std::abs(pa), 1e-300);
      const double sb = std::max(std::abs(pb), 1e-300);
      diff = std::max(diff, std::max(std::abs(pa - tr.a[k]) / sa, std::abs(pb - tr.beta[k]) / sb));
    }
    stats_.per_mode_diff = std::max(stats_.per_mode_diff, diff);
    ++stats_.per_mode_checks;
  }

  ++stats_.solves;
  if (coupled != 0) ++stats_.coupled_solves;
  stats_.relations_max = std::max<uint64_t>(stats_.relations_max, relations_.size());
  for (int k = 1; k <= nc / 2; ++k)
    if (held & (1u << (k - 1))) ++counts_.held;

  double mg = 0.0;
  double mt = 0.0;
  const bool leak = cfg_.kl > 0 && !(cfg_.leak_skip && related);
  for (int c = 0; c < nc; ++c) {
    double g = 0.0;
    double tt = 0.0;
    for (int k = 1; k <= nc / 2; ++k) {
      const double weight = 2 * k == nc ? 1.0 : 2.0;
      const cplx rot = std::polar(1.0, 2.0 * kPi * k * c / nc);
      g += weight * (am[k] * rot).real();
      tt += weight * (bm[k] * rot).real();
    }
    tr.ge[c] = g;
    tr.te[c] = tt;
    double gn = next.gain[c] - std::ldexp(g, -kg);
    double tn = next.skew[c] + std::ldexp(tt, -ks);
    if (leak) {
      gn -= std::ldexp(gn, -cfg_.kl);
      tn -= std::ldexp(tn, -cfg_.kl);
    }
    next.gain[c] = std::clamp(gn, -kGainClamp, kGainClamp);
    next.skew[c] = std::clamp(tn, -kSkewClamp, kSkewClamp);
    mg += next.gain[c];
    mt += next.skew[c];
  }
  for (int c = 0; c < nc; ++c) {
    next.gain[c] -= mg / nc;
    next.skew[c] -= mt / nc;
  }
  if (cfg_.trace) traces_.push_back(tr);
}

}  // namespace joint

}  // namespace tic
