#include "tic_model_spectral.h"

#include <algorithm>
#include <cmath>

#include "tic_diff_coef.h"

namespace tic {

namespace spectral {

namespace {

using cplx = std::complex<double>;

constexpr double kPi = 3.14159265358979323846;
constexpr double kGainClamp = 0.06;
constexpr double kSkewClamp = 0.025;
constexpr double kOffClamp = 64.0;
constexpr int kChunk = 1 << 16;

int channel_of(int64_t n, int num_ch) {
  const int64_t c = n % num_ch;
  return static_cast<int>(c < 0 ? c + num_ch : c);
}

struct FftTables {
  cplx twiddle[kBlock / 2];
  int order[kBlock];
  FftTables() {
    for (int i = 0; i < kBlock / 2; ++i) twiddle[i] = std::polar(1.0, -2.0 * kPi * i / kBlock);
    int bits = 0;
    while ((1 << bits) < kBlock) ++bits;
    for (int i = 0; i < kBlock; ++i) {
      int r = 0;
      for (int b = 0; b < bits; ++b)
        if (i & (1 << b)) r |= 1 << (bits - 1 - b);
      order[i] = r;
    }
  }
};

// radix-2 in place, forward, kBlock points
void fft(cplx* x) {
  static const FftTables tables;
  const cplx* twiddle = tables.twiddle;
  const int* order = tables.order;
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

}  // namespace

int pass_slots(int num_ch) { return 523 - 5 * num_ch; }

int form_slots(int num_ch) { return 6 + (256 - 5 * num_ch / 2) + (256 / num_ch - 2) * (1 + 17 * num_ch / 4); }

double diff_response(int diff_taps, double f) {
  const int half = (diff_taps - 1) / 2;
  double sum = 0.0;
  for (int k = 1; k <= half; ++k)
    sum += 2.0 * std::ldexp(tic_diff_coef(diff_taps, k), -TIC_DIFF_H_FRAC) * std::sin(2.0 * kPi * f * k);
  return sum / (2.0 * kPi * f);
}

double image_dbfs(const Mismatch& truth, const Coef& coef, int num_ch, int diff_taps, double f,
                  double amp) {
  const double omega = 2.0 * kPi * f;
  const double h = diff_response(diff_taps, f) * omega;
  cplx a[kMaxCh];
  for (int c = 0; c < num_ch; ++c) {
    const double g = (1.0 + truth.gain[c]) * (1.0 + coef.gain[c]);
    a[c] = g * std::polar(1.0, omega * truth.skew[c]) * cplx(1.0, -coef.skew[c] * h);
  }
  cplx mean = 0.0;
  for (int c = 0; c < num_ch; ++c) mean += a[c];
  mean /= static_cast<double>(num_ch);
  double worst = 0.0;
  for (int k = 1; k < num_ch; ++k) {
    cplx sum = 0.0;
    for (int c = 0; c < num_ch; ++c) sum += a[c] * std::polar(1.0, -2.0 * kPi * k * c / num_ch);
    worst = std::max(worst, std::abs(sum) / num_ch / std::abs(mean));
  }
  return 20.0 * std::log10(std::max(amp * worst, 1e-12));
}

double tone_spur_dbfs(const Mismatch& truth, const Coef& coef, int num_ch, int diff_taps, double f,
                      double amp, double phase) {
  const double omega = 2.0 * kPi * f;
  const double h = diff_response(diff_taps, f) * omega;
  cplx resp[kMaxCh];
  cplx mean = 0.0;
  for (int c = 0; c < num_ch; ++c) {
    const double g = (1.0 + truth.gain[c]) * (1.0 + coef.gain[c]);
    resp[c] = g * std::polar(1.0, omega * truth.skew[c]) * cplx(1.0, -coef.skew[c] * h);
    mean += resp[c] / static_cast<double>(num_ch);
  }

  // lines at +-f + k / NUM_CH, those that fall on one frequency summed
  std::vector<double> freq;
  std::vector<cplx> line;
  std::vector<bool> carrier;
  for (int side = 0; side < 2; ++side) {
    const double sign = side == 0 ? 1.0 : -1.0;
    const cplx input = 0.5 * amp * std::polar(1.0, sign * phase);
    for (int k = 0; k < num_ch; ++k) {
      cplx mode = 0.0;
      for (int c = 0; c < num_ch; ++c) {
        const cplx r = side == 0 ? resp[c] : std::conj(resp[c]);
        mode += r * std::polar(1.0, -2.0 * kPi * k * c / num_ch);
      }
      mode /= static_cast<double>(num_ch);
      double at = sign * f + static_cast<double>(k) / num_ch;
      at -= std::floor(at);
      size_t i = 0;
      while (i < freq.size() && std::fabs(freq[i] - at) > 1e-9 && std::fabs(std::fabs(freq[i] - at) - 1.0) > 1e-9)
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

  // a real line away from DC and fs/2 shows as a pair
  double worst = 0.0;
  for (size_t i = 0; i < freq.size(); ++i) {
    if (carrier[i]) continue;
    bool mirror = false;
    for (size_t j = 0; j < freq.size(); ++j)
      if (carrier[j] && std::fabs(freq[j] + freq[i] - 1.0) < 1e-9) mirror = true;
    if (mirror) continue;
    const bool edge = std::fabs(freq[i]) < 1e-9 || std::fabs(freq[i] - 0.5) < 1e-9;
    worst = std::max(worst, (edge ? 1.0 : 2.0) * std::abs(line[i]) / std::abs(mean));
  }
  return 20.0 * std::log10(std::max(worst, 1e-12));
}

double offset_dbfs(const Mismatch& truth, const Coef& coef, int num_ch, int data_w) {
  double r[kMaxCh];
  for (int c = 0; c < num_ch; ++c)
    r[c] = (truth.offset[c] - coef.offset[c]) * (1.0 + truth.gain[c]) * (1.0 + coef.gain[c]);
  double worst = 0.0;
  for (int k = 1; k < num_ch; ++k) {
    cplx sum = 0.0;
    for (int c = 0; c < num_ch; ++c) sum += r[c] * std::polar(1.0, -2.0 * kPi * k * c / num_ch);
    const double amp = std::abs(sum) / num_ch * (2 * k == num_ch ? 1.0 : 2.0);
    worst = std::max(worst, amp);
  }
  return 20.0 * std::log10(std::max(worst / std::ldexp(1.0, data_w - 1), 1e-12));
}

void BeatSums::add(std::complex<double> y) {
  const cplx y2 = y * y;
  p += y2;
  q += std::norm(y);
  pq += y2 * std::norm(y);
  ++blocks;
}

void BeatSums::add(const BeatSums& other) {
  p += other.p;
  q += other.q;
  pq += other.pq;
  blocks += other.blocks;
}

cplx window_kernel(const std::vector<double>& taper, double x) {
  cplx sum = 0.0;
  for (int n = 0; n < kBlock; ++n) sum += taper[n] * std::polar(1.0, -2.0 * kPi * x * n / kBlock);
  return sum;
}

BeatLine find_beat(const std::vector<double>& power, const std::vector<bool>& masked,
                   const std::vector<double>& taper, int num_ch, double max_bins) {
  // the strongest peak of P, 18 dB above P three bins either side
  BeatLine line;
  int best = -1;
  for (int f = 4; f < kHalf - 3; ++f) {
    if (masked[f] || masked[f - 1] || masked[f + 1]) continue;
    if (!(power[f] > power[f - 1] && power[f] >= power[f + 1])) continue;
    if (power[f] < std::ldexp(std::max(power[f - 3], power[f + 3]), 6)) continue;
    if (best < 0 || power[f] > power[best]) best = f;
  }
  if (best < 0) return line;

  // fraction of a bin from the ratio of the neighbours, by bisection on the window's kernel
  const double ratio = power[best + 1] / std::max(power[best - 1], 1e-300);
  double lo = -0.5;
  double hi = 0.5;
  for (int i = 0; i < 30; ++i) {
    const double x = 0.5 * (lo + hi);
    const double r = std::norm(window_kernel(taper, 1.0 - x)) / std::norm(window_kernel(taper, 1.0 + x));
    (r < ratio ? lo : hi) = x;
  }
  const double freq = best + 0.5 * (lo + hi);
  const int spacing = kBlock / num_ch;
  const int mode = static_cast<int>(std::lround(2.0 * freq / spacing));
  const double offset = 2.0 * freq - mode * spacing;
  if (mode % 2 == 0 || std::fabs(offset) > max_bins) return line;
  line.bin = best;
  line.freq = freq;
  line.mode = mode % num_ch;
  line.offset = offset;
  return line;
}

// The image of mode m of the tone's negative component lies offset bins below the tone, and at
// the peak bin the block holds Y = A D0 + H conj(A) D1. Once the phase of A turns from block to
// block, cov(Y^2, |Y|^2) / mean(|Y|^2)^2 is H D1 / conj(D0).
bool beat_row(const BeatSums& sums, const BeatLine& line, const std::vector<double>& taper, int num_ch,
              const double* s0, BeatRow& row) {
  if (line.bin < 0 || sums.blocks < 2) return false;
  const double n = static_cast<double>(sums.blocks);
  const double q = sums.q / n;
  if (!(q > 0.0)) return false;
  const cplx z = (sums.pq / n - sums.p / n * q) / (q * q);
  const double x0 = line.bin - line.freq;
  const cplx d0 = window_kernel(taper, x0);
  const cplx d1 = window_kernel(taper, x0 + line.offset);
  cplx image = z * std::conj(d0) / d1;

  // mode m at the tone's negative regressor, or its mirror at the positive one
  int k = line.mode;
  double nu = -line.freq;
  if (2 * k > num_ch) {
    k = num_ch - k;
    nu = -nu;
    image = std::conj(image);
  }
  const double w = s0[k];
  if (!(w > 0.0)) return false;
  row.mode = k;
  row.s[0] = w;
  row.s[1] = w * nu;
  row.s[2] = w * nu * nu;
  row.u = w * image;
  row.v = w * nu * image;
  return true;
}

CaptureClock::CaptureClock(const Config& cfg)
    : slot_(static_cast<uint64_t>(cfg.slot)),
      period_start_(static_cast<uint64_t>(cfg.slot_phase)),
      qual_words_(static_cast<uint64_t>(16 * cfg.num_ch)),
      mask_((1u << cfg.jitter_log2) - 1) {
  draw();
}

void CaptureClock::draw() {
  const uint64_t capture = kBlock / kLanes;
  const uint64_t start = period_start_ + 8 * (lfsr_ & mask_);
  const uint64_t block = start - start % qual_words_;
  offset_ = std::min(start, block + qual_words_ - capture) - period_start_;
}

void CaptureClock::advance() {
  period_start_ += slot_;
  for (int i = 0; i < 8; ++i) lfsr_ = (lfsr_ >> 1) ^ ((lfsr_ & 1u) ? 0xB400u : 0u);
  draw();
}

Loop::Loop(const Config& cfg) : cfg_(cfg), clock_(cfg) {
  half_ = (cfg.diff_taps - 1) / 2;
  for (int k = 1; k <= half_; ++k)
    h_[k] = std::ldexp(tic_diff_coef(cfg.diff_taps, k), -TIC_DIFF_H_FRAC);
  scale_ = std::ldexp(1.0, 13 - cfg.data_w);
  window_words_ = (uint64_t{1} << cfg.win_log2) * cfg.num_ch / kLanes;
  // verdict in the word slot 18 NUM_CH + 19 after its window ends, as tic_stats sees it
  verdict_delay_ = uint64_t{18} * cfg.num_ch + 19;
  pass_len_ = cfg.pass > 0 ? cfg.pass : pass_slots(cfg.num_ch);
  form_len_ = cfg.form > 0 ? cfg.form : form_slots(cfg.num_ch);

  // periodic windows
  taper_.resize(kBlock);
  for (int n = 0; n < kBlock; ++n) {
    const double x = 2.0 * kPi * n / kBlock;
    if (cfg.window == kBlackmanHarris)
      taper_[n] = 0.35875 - 0.48829 * std::cos(x) + 0.14128 * std::cos(2 * x) - 0.01168 * std::cos(3 * x);
    else
      taper_[n] = 0.42 - 0.5 * std::cos(x) + 0.08 * std::cos(2 * x);
  }

  // bins near every multiple of kBlock / NUM_CH, DC included
  masked_.assign(kBlock, false);
  const int spacing = kBlock / cfg.num_ch;
  for (int f = 0; f < kBlock; ++f) {
    const int d = f % spacing;
    masked_[f] = std::min(d, spacing - d) <= cfg.mask;
  }

  power_.assign(kBlock, 0.0);
  r_.assign(kBlock, 0.0);
  r_next_.assign(kBlock, 0.0);
}

const Coef& Loop::set_of(int64_t i) const {
  if (i < 0) return set_prev_;
  if (static_cast<uint64_t>(i) >= window_words_ * kLanes) return set_next_;
  return set_cur_;
}

void Loop::run_window(const std::vector<int16_t>& codes) {
  const uint64_t t0 = windows_ * window_words_;

  // swap at the window start
  set_prev_ = set_cur_;
  set_cur_ = set_next_;
  if (next_moves_) {
    valid_from_ = std::max(valid_from_, t0);
    next_moves_ = false;
  }

  if (windows_ > 0) verdict(t0 + verdict_delay_);
  correct(codes);

  // captures of this window
  const uint64_t end = t0 + window_words_;
  while (clock_.next() < end) {
    const uint64_t t = clock_.next();
    clock_.advance();
    if (t >= pause_start_ && t < pause_end_) {
      ++counts_.paused;
      continue;
    }
    if (t + kBlock / kLanes > end) {
      // blocks never straddle a window at the phases the study uses
      ++counts_.dropped;
      continue;
    }
    capture(t, (t - t0) * kLanes);
  }
  ++windows_;
}

void Loop::correct(const std::vector<int16_t>& codes) {
  const int nc = cfg_.num_ch;
  const int64_t len = static_cast<int64_t>(window_words_ * kLanes);
  const int64_t base = static_cast<int64_t>(windows_ * window_words_ * kLanes);
  const int64_t size = static_cast<int64_t>(codes.size());
  const double out_scale = std::ldexp(1.0, 16 - cfg_.data_w);
  s_.resize(len);
  std::fill(s1_, s1_ + kMaxCh, 0.0);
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
      const Coef& k = set_of(i);
      const int c = channel_of(n, nc);
      zi = (codes[n] - k.offset[c]) * (1.0 + k.gain[c]);
    }
    for (int64_t i = a; i < b; ++i) {
      const int64_t j = i - a + half_;
      double d = 0.0;
      for (int t = 1; t <= half_; ++t) d += h_[t] * (z[j + t] - z[j - t]);
      const int c = channel_of(base + i, nc);
      const double y = z[j] - set_cur_.skew[c] * d;
      const double out = std::clamp(std::floor(y * out_scale + 0.5), -32768.0, 32767.0);
      const double s = std::min(std::floor((out + 4.0) / 8.0), 4095.0);
      s_[i] = static_cast<int16_t>(s);
      s1_[c] += s;
    }
  }
}

void Loop::capture(uint64_t time, uint64_t first_sample) {
  ++counts_.captured;
  if (have_r_next_ && time >= r_time_) {
    r_.swap(r_next_);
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

  // P takes the block once its pass is over
  PowerAdd add;
  add.pass_start = time + static_cast<uint64_t>(cfg_.slot);
  add.pass_end = add.pass_start + pass_len_;
  add.power.assign(power, power + kBlock);
  power_adds_.push_back(std::move(add));

  const int nc = cfg_.num_ch;
  for (int k = 1; k <= nc / 2; ++k) {
    cplx u = 0.0;
    cplx v = 0.0;
    double s0 = 0.0;
    double s1 = 0.0;
    double s2 = 0.0;
    cplx mirror_c = 0.0;
    double mirror_p = 0.0;
    if (have_r_) {
      const int shift = k * kBlock / nc;
      for (int f = 0; f < kBlock; ++f) {
        if (masked_[f]) continue;
        const int g = (f + shift) % kBlock;
        // the image of these bins falls on their own mirror, where a coherent tone leaves
        // conj(Y)^2 that the fit would read as a gain and skew error
        const int e = (2 * f + shift) % kBlock;
        if (std::min(e, kBlock - e) <= 2 * cfg_.mask) {
          mirror_c += r_[g] * y[g] * std::conj(y[f]);
          mirror_p += r_[g] * power[f];
          if (cfg_.mirror_mask) continue;
        }
        const double nu = f < kHalf ? f : f - kBlock;
        const double w = r_[g];
        const cplx c = y[g] * std::conj(y[f]);
        u += w * c;
        v += w * nu * c;
        const double p = power[f] * w;
        s0 += p;
        s1 += p * nu;
        s2 += p * nu * nu;
      }
    }
    blk.u[k] = u;
    blk.v[k] = v;
    blk.s[k][0] = s0;
    blk.s[k][1] = s1;
    blk.s[k][2] = s2;
    blk.mirror_u[k] = mirror_c;
    blk.mirror_s[k] = mirror_p;
  }
  if (have_r_ && beat_line_.bin >= 0) blk.beat.add(y[beat_line_.bin]);
  flight_.push_back(std::move(blk));
}

void Loop::verdict(uint64_t time) {
  const int nc = cfg_.num_ch;
  const uint64_t t0 = time - verdict_delay_;
  const uint64_t open = t0 - window_words_ + verdict_delay_;

  // blocks complete by the end of the judged window
  std::vector<Block> keep;
  for (Block& blk : flight_) {
    if (blk.complete >= t0) {
      keep.push_back(std::move(blk));
      continue;
    }
    const bool usable = blk.complete >= open && blk.capture >= valid_from_ &&
                        (epoch_ == 0 || blk.weighted);
    if (!usable) {
      ++counts_.dropped;
      continue;
    }
    ++counts_.used;
    if (epoch_ > 0) ++epoch_blocks_;
    for (int k = 1; k <= nc / 2; ++k) {
      u_[k] += blk.u[k];
      v_[k] += blk.v[k];
      for (int j = 0; j < 3; ++j) sums_[k][j] += blk.s[k][j];
      mirror_u_[k] += blk.mirror_u[k];
      mirror_s_[k] += blk.mirror_s[k];
    }
    beat_.add(blk.beat);
  }
  flight_.swap(keep);

  // offset loop, every window
  Coef next = set_cur_;
  int ko = cfg_.ko;
  bool skip = false;
  if (cfg_.ko_ramp) {
    // the window after the first update was corrected by the old offsets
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
  const double per_ch = static_cast<double>(window_words_ * kLanes / nc);
  for (int c = 0; c < nc && !skip; ++c) {
    const double mean = s1_[c] / per_ch / scale_;
    next.offset[c] = std::clamp(next.offset[c] + std::ldexp(mean, -ko), -kOffClamp, kOffClamp);
  }

  // epoch end
  const bool cold = epoch_ <= static_cast<uint64_t>(cfg_.cold_epochs);
  const int target_log2 = epoch_ == 0 ? cfg_.first_log2 : cold ? cfg_.est_cold_log2 : cfg_.est_log2;
  uint64_t counted = epoch_blocks_;
  if (epoch_ == 0) {
    counted = 0;
    for (const PowerAdd& a : power_adds_) counted += a.pass_end <= time;
  }
  bool moves = false;
  if (counted >= (uint64_t{1} << target_log2)) {
    ++counts_.epochs;
    if (epoch_ > 0) {
      solve(next, cold ? cfg_.kg_cold : cfg_.kg, cold ? cfg_.ks_cold : cfg_.ks);
      moves = held_mask_ != (1u << (nc / 2)) - 1;
      if (moves) ++counts_.updates;
    }

    // no pass starts from here until the weights are formed, and forming waits for a pass
    // that runs; P holds every block whose pass ran before forming
    uint64_t form_start = time + 1;
    std::vector<PowerAdd> later;
    for (PowerAdd& a : power_adds_) {
      if (a.pass_start >= time) continue;
      form_start = std::max(form_start, a.pass_end);
      for (int f = 0; f < kBlock; ++f) power_[f] += a.power[f];
    }
    power_adds_.clear();

    // weights of the next epoch, ready when the divider finishes
    double mean = 0.0;
    int bins = 0;
    for (int f = 0; f < kBlock; ++f) {
      if (masked_[f]) continue;
      mean += power_[f];
      ++bins;
    }
    const double floor = std::ldexp(mean / std::max(bins, 1), -cfg_.floor_log2);
    for (int f = 0; f < kBlock; ++f) r_next_[f] = 1.0 / (power_[f] + floor);
    beat_line_next_ = cfg_.beat ? find_beat(power_, masked_, taper_, nc, cfg_.beat_bins) : BeatLine();
    have_r_next_ = true;
    r_time_ = form_start + form_len_;
    pause_start_ = time;
    pause_end_ = r_time_;
    valid_from_ = std::max(valid_from_, pause_end_);

    std::fill(power_.begin(), power_.end(), 0.0);
    for (int k = 0; k <= kMaxCh / 2; ++k) {
      u_[k] = 0.0;
      v_[k] = 0.0;
      for (int j = 0; j < 3; ++j) sums_[k][j] = 0.0;
      mirror_u_[k] = 0.0;
      mirror_s_[k] = 0.0;
    }
    beat_ = BeatSums();
    epoch_blocks_ = 0;
    ++epoch_;
  }
  set_next_ = next;
  next_moves_ = moves;
}

void Loop::solve(Coef& next, int kg, int ks) {
  const int nc = cfg_.num_ch;
  cplx a[kMaxCh / 2 + 1] = {};
  cplx b[kMaxCh / 2 + 1] = {};
  held_mask_ = 0;

  // the beat image as one more observation of its mode
  double s0[kMaxCh / 2 + 1] = {};
  for (int k = 1; k <= nc / 2; ++k) s0[k] = sums_[k][0];
  BeatRow row;
  if (beat_row(beat_, beat_line_, taper_, nc, s0, row)) {
    for (int j = 0; j < 3; ++j) sums_[row.mode][j] += row.s[j];
    u_[row.mode] += row.u;
    v_[row.mode] += row.v;
  }

  for (int k = 1; k <= nc / 2; ++k) {
    const double s0 = sums_[k][0];
    const double s1 = sums_[k][1];
    const double s2 = sums_[k][2];
    const double det = s0 * s2 - s1 * s1;
    const bool coherent = cfg_.mirror_hold && std::abs(mirror_u_[k]) > 0.5 * mirror_s_[k];
    if (!(s0 > 0.0 && s2 > 0.0) || det < cfg_.hold_th * s0 * s2 || coherent) {
      held_mask_ |= 1u << (k - 1);
      ++counts_.held;
      continue;
    }
    a[k] = (s2 * u_[k] - s1 * v_[k]) / det;
    const cplx beta = (s0 * v_[k] - s1 * u_[k]) / det;
    // beta is per bin of nu, one bin being 1 / kBlock cycles per sample
    b[k] = beta * static_cast<double>(kBlock) / cplx(0.0, 2.0 * kPi);
  }

  // channels from the modes, mode 0 excluded
  double mg = 0.0;
  double mt = 0.0;
  for (int c = 0; c < nc; ++c) {
    double g = 0.0;
    double t = 0.0;
    for (int k = 1; k <= nc / 2; ++k) {
      const double weight = 2 * k == nc ? 1.0 : 2.0;
      const cplx rot = std::polar(1.0, 2.0 * kPi * k * c / nc);
      g += weight * (a[k] * rot).real();
      t += weight * (b[k] * rot).real();
    }
    gain_est_[c] = g;
    skew_est_[c] = t;
    next.gain[c] = std::clamp(next.gain[c] - std::ldexp(g, -kg), -kGainClamp, kGainClamp);
    next.skew[c] = std::clamp(next.skew[c] + std::ldexp(t, -ks), -kSkewClamp, kSkewClamp);
    mg += next.gain[c];
    mt += next.skew[c];
  }
  for (int c = 0; c < nc; ++c) {
    next.gain[c] -= mg / nc;
    next.skew[c] -= mt / nc;
  }
}

}  // namespace spectral

}  // namespace tic
