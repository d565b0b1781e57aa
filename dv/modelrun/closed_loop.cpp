#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "adc_model.h"
#include "tic_model_dp.h"
#include "tic_model_est.h"
#include "tic_regs.h"

namespace {

constexpr int kLatency = 12;
constexpr int kLanes = 16;
constexpr uint64_t kFftSamples = 65536;
constexpr uint64_t kPulsePeriod = 3333;
constexpr uint64_t kPulseBurst = 667;

struct Options {
  int num_ch = 8;
  int data_w = 12;
  int diff_taps = 15;
  uint64_t seed = 1;
  uint64_t adc_seed = 0;  // 0 takes seed
  double phase = 0.3;
  bool pulsed = false;
  uint64_t pulse_offset = 0;  // cycles added to the pulse phase
  unsigned win_log2 = 12;
  double noise_lo = 0.0;
  double noise_hi = 0.0;
  double tone = 0.0;
  int tones = 200;  // sinusoids of a noise band
  double pulse = 0.0;  // tone added on 24 words in every 128
  double pulse_amp = 0.0;
  uint64_t samples = uint64_t{1} << 24;
  uint64_t capture = kFftSamples;  // output samples of the spur measurement
  uint64_t completion = 0;  // 0 keeps the model's 2,112
  int kg_cold = -1, ks_cold = -1, n_cold = -1, kg = -1, ks = -1, ko = -1;
  int est_log2 = -1, est_cold_log2 = -1, floor_log2 = -1, hold_log2 = -1;
  bool trace = false;
  bool blocks = false;
  std::string name = "case";
  std::string out_dir = ".";
  std::string spur = "dv/scripts/spur.py";
  uint64_t override_at = 0;  // cycle of an override with random foreground values
};

double coherent(double freq, uint64_t n) {
  long bin = std::lround(freq * static_cast<double>(n));
  if (bin % 2 == 0) bin += 1;
  return static_cast<double>(bin) / static_cast<double>(n);
}

class Loop {
 public:
  explicit Loop(const Options& o)
      : o_(o),
        dp_(o.num_ch, o.data_w, o.diff_taps),
        adc_(o.num_ch, o.data_w, o.seed),
        burst_(o.num_ch, o.data_w, o.seed),
        head_(o.num_ch),
        stats_(o.num_ch),
        spectral_(o.num_ch),
        loop_(o.num_ch, o.data_w),
        coef_(o.num_ch) {
    stats_.keep_events = true;
    spectral_.keep_records = o.blocks;
    if (o.completion != 0) spectral_.completion_slots = o.completion;
    est_cfg_ = tic::kEstCfgReset;
    est_sched_ = tic::kEstSchedReset;
  }

  tic::AdcModel& adc() { return adc_; }
  tic::AdcModel& burst() { return burst_; }
  bool tone_pulsed = false;
  tic::SpectralPath& spectral() { return spectral_; }
  tic::LoopModel& loop() { return loop_; }
  tic::CoefModel& coef() { return coef_; }
  uint64_t cycle() const { return cycle_; }
  int results = 0;
  int updates = 0;

  // qualifier verdicts and epoch runs of the main run
  struct Counts {
    uint64_t sub_blocks = 0, sub_dc = 0, sub_alt = 0, sub_floored = 0;
    uint64_t blocks = 0, blocks_pass = 0, block_reason[7] = {};
    uint64_t words = 0, tone_gated = 0;
    uint64_t windows = 0, eligible = 0, window_reason[6] = {};
    int epoch_runs = 0;
    unsigned held = 0;
  } counts;
  std::vector<int16_t>* sink = nullptr;

  // bursts of the converter's signal, otherwise a copy of its channels with no signal
  void pulse(uint64_t seed) {
    quiet_ = std::make_unique<tic::AdcModel>(o_.num_ch, o_.data_w, seed);
    for (int c = 0; c < o_.num_ch; ++c) quiet_->channel(c) = adc_.channel(c);
    quiet_->commit();
    pulsed_ = true;
  }
  void stop_pulses() { pulsed_ = false; }

  void step(tic::DpIn in) {
    int32_t codes[kLanes];
    uint16_t ovr = 0;
    adc_.next_word(codes, &ovr);
    if (tone_pulsed) {
      int32_t on[kLanes];
      uint16_t on_ovr = 0;
      burst_.next_word(on, &on_ovr);
      if (cycle_ % 128 < 24) {
        std::memcpy(codes, on, sizeof codes);
        ovr = on_ovr;
      }
    }
    if (quiet_) {
      int32_t quiet_codes[kLanes];
      uint16_t quiet_ovr = 0;
      quiet_->next_word(quiet_codes, &quiet_ovr);
      if (pulsed_ && (cycle_ + o_.pulse_offset) % kPulsePeriod >= kPulseBurst) {
        std::memcpy(codes, quiet_codes, sizeof codes);
        ovr = quiet_ovr;
      }
    }
    in.valid = in.rst_n;
    for (int l = 0; l < kLanes; ++l) in.x[l] = codes[l];
    in.ovr = in.valid ? ovr : 0;
    if (!in.rst_n) reset_est();

    const uint64_t position = head_.count();
    bool resync = false;
    if (in.rst_n && position == 0) {
      const tic::CoefModel::SwapKind kind =
          coef_.window_start(head_.apply_pending(), mode() == TIC_MODE_TRACKING, fg_);
      if (kind == tic::CoefModel::kApply) loop_.override_applied();
      if (kind == tic::CoefModel::kResult) ++results;
      resync = mode() == TIC_MODE_TRACKING && kind != tic::CoefModel::kApply;
      if (resync) dp_.set_active(tic::CoefSet(coef_.active, o_.num_ch), coef_.epoch);
    }
    const tic::DpOut out = dp_.step(in);
    if (resync) dp_.set_active(tic::CoefSet(coef_.active, o_.num_ch), coef_.epoch);
    if (out.apb_done) last_ = out;
    if (in.rst_n) estimate(in, out, position);
    if (in.rst_n && out.apb_done && in.pwrite && !out.pslverr) shadow(in.paddr, in.pwdata);
    if (sink && out.valid)
      for (int l = 0; l < kLanes; ++l) sink->push_back(static_cast<int16_t>(out.y[l]));
    ++cycle_;
  }

  void idle(uint64_t n, bool rst_n = true) {
    for (uint64_t i = 0; i < n; ++i) {
      tic::DpIn in;
      in.rst_n = rst_n;
      step(in);
    }
  }

  void write(uint32_t addr, uint32_t data) {
    tic::DpIn in;
    in.psel = true;
    in.pwrite = true;
    in.paddr = addr;
    in.pwdata = data;
    in.pstrb = 0xF;
    step(in);
    in.penable = true;
    step(in);
  }

  unsigned mode() const { return ctrl_ & 3u; }

  // gain (ppm) and skew (1e-4 sample period) left by a bank, referred to the channel means
  void residual(const char* label, const tic::CoefBank& bank) const {
    const int nc = o_.num_ch;
    std::vector<double> g(nc), t(nc);
    double gm = 0.0, tm = 0.0;
    for (int c = 0; c < nc; ++c) {
      const double corr = std::ldexp(static_cast<double>(bank.gain[c]), -28);
      g[c] = (1.0 + adc_.channel(c).gain) * (1.0 + corr);
      t[c] = adc_.channel(c).skew - std::ldexp(static_cast<double>(bank.skew[c]), -26);
      gm += g[c] / nc;
      tm += t[c] / nc;
    }
    std::printf("%s gain_ppm", label);
    for (int c = 0; c < nc; ++c) std::printf(" %.0f", 1e6 * (g[c] / gm - 1.0));
    std::printf(" skew_e4");
    for (int c = 0; c < nc; ++c) std::printf(" %.1f", 1e4 * (t[c] - tm));
    std::printf("\n");
  }
  void residual(const char* label) const { residual(label, coef_.state); }

  // per completed block, the burst words of its capture and the fit of the sums it folded as
  // gain (ppm) and skew (1e-4 sample period) of each mode
  void block_trace(const std::vector<tic::spectral::ModeSums>& before) {
    const auto& records = spectral_.records;
    for (; records_seen_ < records.size(); ++records_seen_) {
      const tic::SpectralPath::Record& r = records[records_seen_];
      int burst = 0;
      for (uint64_t s = r.capture; s < r.capture + 32; ++s)
        burst += (first_start_ + s + o_.pulse_offset) % kPulsePeriod < kPulseBurst ? 1 : 0;
      std::printf("BLOCK cap=%llu burst=%d drops=0x%x exp=%d folded=%d",
                  static_cast<unsigned long long>(r.capture), burst, r.drops, r.exp, r.folded);
      if (r.folded && !before.empty()) {
        const auto& after = spectral_.window_sums();
        for (size_t k = 0; k < after.size(); ++k) {
          const tic::spectral::ModeSums& a = after[k];
          const tic::spectral::ModeSums& b = before[k];
          const double ure = double(a.ure - b.ure), uim = double(a.uim - b.uim);
          const double vre = double(a.vre - b.vre), vim = double(a.vim - b.vim);
          const double s0 = double(a.s0 - b.s0), s1 = double(a.s1 - b.s1), s2 = double(a.s2 - b.s2);
          const double det = s0 * s2 - s1 * s1;
          if (k == 0) std::printf(" s0=%.3g", s0);
          if (det <= 0.0) {
            std::printf(" m%zu=held", k + 1);
            continue;
          }
          const double are = (s2 * ure - s1 * vre) / det, aim = (s2 * uim - s1 * vim) / det;
          const double bre = (s0 * vre - s1 * ure) / det, bim = (s0 * vim - s1 * uim) / det;
          const double scale = 512.0 / (2.0 * M_PI);
          std::printf(" m%zu=%.0f,%.0f,%.1f,%.1f", k + 1, 1e6 * are, 1e6 * aim, 1e4 * scale * bim,
                      -1e4 * scale * bre);
        }
      }
      std::printf("\n");
    }
  }

 private:
  unsigned loop_en() const { return (ctrl_ >> 4) & 7u; }

  tic::LoopCfg loop_cfg() const {
    tic::LoopCfg c;
    c.ko = step_ & 0xF;
    c.kg = (step_ >> 8) & 0xF;
    c.ks = (step_ >> 16) & 0xF;
    c.kl = (step_ >> 24) & 0x1F;
    c.conv_off = tic::conv_off_reset(o_.data_w);
    c.conv_gain = 32768;
    c.conv_skew = 4096;
    c.conv_windows = 48;
    c.kg_cold = tic::kg_cold_of(est_sched_);
    c.ks_cold = tic::ks_cold_of(est_sched_);
    c.n_cold = tic::n_cold_of(est_sched_);
    c.conv_epochs = tic::conv_epochs_of(est_sched_);
    c.hold_log2 = tic::hold_log2_of(est_cfg_);
    return c;
  }

  tic::EstCfg est_cfg() const {
    tic::EstCfg c;
    c.est_log2 = tic::est_log2_of(est_cfg_);
    c.est_cold_log2 = tic::est_cold_log2_of(est_cfg_);
    c.floor_log2 = tic::floor_log2_of(est_cfg_);
    return c;
  }

  void reset_est() {
    head_.reset();
    stats_.reset();
    spectral_.reset();
    loop_.reset();
    coef_.reset();
    pipe_.assign(kLatency, tic::HeadTag());
    judged_.clear();
    ctrl_ = 0x70;
    step_ = tic::kStepReset;
    fg_ = tic::CoefBank();
    est_cfg_ = tic::kEstCfgReset;
    est_sched_ = tic::kEstSchedReset;
    win_log2_ = 12;
    started_ = false;
  }

  void estimate(const tic::DpIn& in, const tic::DpOut& o, uint64_t position) {
    if (position == 0 && !started_) {
      started_ = true;
      first_start_ = cycle_;
    }
    const uint64_t lag = kLatency + 21;
    const uint64_t slot = started_ && cycle_ >= first_start_ + lag ? cycle_ - first_start_ - lag : 0;
    if (mode() != TIC_MODE_TRACKING) loop_.restart_schedule();
    tic::HeadTag tag = head_.step(in.valid, mode(), win_log2_);
    if (position == 0) tag.restart = coef_.last_restart();
    pipe_.push_back(tag);
    const tic::HeadTag w_tag = pipe_.front();
    pipe_.pop_front();

    tic::EstWord w;
    w.valid = w_tag.valid;
    w.wstart = w_tag.wstart;
    w.restart = w_tag.restart;
    w.bypass = w_tag.bypass;
    w.apply = w_tag.apply;
    w.tracking = w_tag.tracking;
    for (int l = 0; l < kLanes; ++l) w.data[l] = static_cast<int16_t>(o.y[l]);
    w.ovr = o.ovr;
    stats_.push(w, w_tag.win_log2);
    for (const tic::StatsEvent& e : stats_.events) spectral_.push(e);
    stats_.events.clear();
    std::vector<tic::spectral::ModeSums> before;
    if (o_.blocks) before = spectral_.window_sums();
    spectral_.advance(slot);
    if (o_.blocks) block_trace(before);
    for (const tic::WindowVerdict& v : stats_.windows) {
      judged_.push_back(v);
      ++counts.windows;
      if (v.eligible) ++counts.eligible;
      for (int i = 0; i < 6; ++i)
        if (v.win_reasons >> i & 1u) ++counts.window_reason[i];
    }
    stats_.windows.clear();
    for (const tic::SubBlockVerdict& v : stats_.sub_blocks) {
      ++counts.sub_blocks;
      if (v.reasons & tic::est::kBrToneDc) ++counts.sub_dc;
      if (v.reasons & tic::est::kBrToneAlt) ++counts.sub_alt;
      if (v.floored) ++counts.sub_floored;
    }
    stats_.sub_blocks.clear();
    for (const tic::BlockVerdict& b : stats_.blocks) {
      ++counts.blocks;
      if (b.pass) ++counts.blocks_pass;
      for (int i = 0; i < 7; ++i)
        if (b.own >> i & 1u) ++counts.block_reason[i];
      counts.words += b.cnt + b.tone_gated;
      counts.tone_gated += b.tone_gated;
    }
    stats_.blocks.clear();

    const uint64_t nc = static_cast<uint64_t>(o_.num_ch);
    const uint64_t verdict = 16 * nc + 2 * nc + 52;
    if (position == verdict) {
      while (!judged_.empty() && judged_.front().window + 1 < tag.window) judged_.pop_front();
      if (!judged_.empty() && judged_.front().window + 1 == tag.window) {
        const tic::WindowVerdict& v = judged_.front();
        const bool cold = loop_.cold(loop_cfg());
        epoch_ = spectral_.verdict(slot, v.eligible, cold, est_cfg());
        if (o_.trace && !v.eligible) ++ineligible_;
        if (o_.trace && epoch_.ends) {
          const uint64_t* d = spectral_.drop_reason;
          std::printf("TRACE cycle=%" PRIu64 " epoch_end=%u first=%d cold=%d eligible=%d drops=%u "
                      "used=%u ineligible=%u by_reason=%llu,%llu,%llu,%llu,%llu line=%d,%d,%d,%d,%d,%lld\n",
                      cycle_, spectral_.epochs(), epoch_.first, cold, v.eligible,
                      spectral_.dropped(), spectral_.used(), ineligible_,
                      static_cast<unsigned long long>(d[0]), static_cast<unsigned long long>(d[1]),
                      static_cast<unsigned long long>(d[2]), static_cast<unsigned long long>(d[3]),
                      static_cast<unsigned long long>(d[4]), epoch_.ctx.valid, epoch_.ctx.bin,
                      epoch_.ctx.mode, epoch_.ctx.mirror, epoch_.ctx.freq,
                      static_cast<long long>(epoch_.ctx.factor));
          ineligible_ = 0;
        }
        if (!v.eligible) judged_.pop_front();
      }
    }
    if (position == verdict + 1 && !judged_.empty() && judged_.front().window + 1 == tag.window) {
      const tic::LoopRun run =
          loop_.run(judged_.front().snap, coef_.state, loop_cfg(), loop_en(), &epoch_);
      if (run.trace.ends_epoch && !run.trace.modes.empty()) {
        ++counts.epoch_runs;
        counts.held = run.trace.held;
      }
      if (run.trace.gs_update) {
        ++updates;
        if (o_.trace) {
          int64_t gmax = 0, tmax = 0;
          for (int c = 0; c < o_.num_ch; ++c) {
            gmax = std::max<int64_t>(gmax, std::llabs(run.trace.e[c]));
            tmax = std::max<int64_t>(tmax, std::llabs(run.trace.a[c]));
          }
          const tic::spectral::BeatRow& b = run.trace.beat;
          std::printf("TRACE cycle=%" PRIu64 " update=%d held=0x%x kg=%u ks=%u max_ge=%lld max_te=%lld "
                      "beat=%d mode=%d nu=%d h=%lld,%lld beat_blocks=%u\n",
                      cycle_, updates, run.trace.held, run.trace.kg, run.trace.ks,
                      static_cast<long long>(gmax), static_cast<long long>(tmax), b.formed, b.mode,
                      b.nu, static_cast<long long>(b.hre), static_cast<long long>(b.him),
                      epoch_.beat.n);
          residual("TRACE residual", run.result);
        }
      }
      coef_.post_result(run.result, run.trace.gs_update && (loop_en() & 6u) != 0);
      engine_en_ = loop_en();
      engine_watch_ = true;
      epoch_ = tic::EpochInput();
      judged_.pop_front();
    }
    if (engine_watch_ && coef_.result_pending() && mode() != TIC_MODE_TRACKING) coef_.cancel();
  }

  void shadow(uint32_t addr, uint32_t data) {
    auto sx = [](uint32_t v, int width) {
      const uint32_t m = 1u << (width - 1);
      return static_cast<int32_t>(((v & ((1u << width) - 1u)) ^ m) - m);
    };
    if (addr == TIC_REG_CTRL) {
      ctrl_ = data & 0x73u;
    } else if (addr == TIC_REG_APPLY) {
      if (data & 1u) head_.request_apply();
    } else if (addr == TIC_REG_WINDOW) {
      win_log2_ = data & 0x1Fu;
    } else if (addr == TIC_REG_STEP) {
      step_ = data & 0x1F0F0F0Fu;
    } else if (addr == TIC_REG_EST_CFG) {
      est_cfg_ = data & tic::kEstCfgMask;
    } else if (addr == TIC_REG_EST_SCHED) {
      est_sched_ = data & tic::kEstSchedMask;
    } else if ((addr & ~0x3Fu) == TIC_REG_FG_OFF(0)) {
      fg_.off[(addr & 0x3Fu) / 4] = sx(data, 14);
    } else if ((addr & ~0x3Fu) == TIC_REG_FG_GAIN(0)) {
      fg_.gain[(addr & 0x3Fu) / 4] = sx(data, 16);
    } else if ((addr & ~0x3Fu) == TIC_REG_FG_SKEW(0)) {
      fg_.skew[(addr & 0x3Fu) / 4] = sx(data, 13);
    }
  }

  Options o_;
  tic::DpModel dp_;
  tic::AdcModel adc_;
  tic::AdcModel burst_;
  tic::HeadModel head_;
  tic::StatsModel stats_;
  tic::SpectralPath spectral_;
  tic::LoopModel loop_;
  tic::CoefModel coef_;
  std::deque<tic::HeadTag> pipe_;
  std::deque<tic::WindowVerdict> judged_;
  tic::EpochInput epoch_;
  uint32_t ctrl_ = 0x70;
  uint32_t step_ = tic::kStepReset;
  bool started_ = false;
  uint64_t first_start_ = 0;
  uint32_t est_cfg_ = 0;
  uint32_t est_sched_ = 0;
  unsigned win_log2_ = 12;
  tic::CoefBank fg_;
  unsigned engine_en_ = 0;
  bool engine_watch_ = false;
  tic::DpOut last_{};
  uint64_t cycle_ = 0;
  std::unique_ptr<tic::AdcModel> quiet_;
  bool pulsed_ = false;
  unsigned ineligible_ = 0;
  size_t records_seen_ = 0;
};

double spur_of(Loop& lp, const Options& o, double f0, const std::string& tag) {
  std::vector<int16_t> samples;
  lp.sink = &samples;
  while (samples.size() < o.capture) lp.idle(1);
  lp.sink = nullptr;
  samples.resize(o.capture);
  const std::string bin = o.out_dir + "/" + o.name + "_" + tag + ".bin";
  FILE* f = std::fopen(bin.c_str(), "wb");
  if (!f) return 0.0;
  std::fwrite(samples.data(), sizeof(int16_t), samples.size(), f);
  std::fclose(f);
  char cmd[4096];
  std::snprintf(cmd, sizeof cmd, "python3 '%s' '%s' --num-ch %d --f0 %.12f --block 0", o.spur.c_str(),
                bin.c_str(), o.num_ch, f0);
  FILE* p = popen(cmd, "r");
  char line[8192] = {};
  double worst = 0.0;
  if (p) {
    if (std::fgets(line, sizeof line, p)) std::sscanf(line, "SPUR worst_dbfs=%lf", &worst);
    pclose(p);
  }
  if (o.trace) std::printf("TRACE %s %s", tag.c_str(), line);
  std::remove(bin.c_str());
  return worst;
}

double amplitude(int data_w) {
  const double fs = std::ldexp(1.0, data_w - 1);
  const double headroom = (fs - 64.0 - 4.0) / 1.03 / fs;
  return std::min(std::pow(10.0, -1.0 / 20.0), headroom);
}

}  // namespace

int main(int argc, char** argv) {
  Options o;
  for (int i = 1; i < argc; ++i) {
    const std::string a = argv[i];
    auto next = [&]() { return std::string(i + 1 < argc ? argv[++i] : ""); };
    if (a == "--num-ch") o.num_ch = std::stoi(next());
    else if (a == "--data-w") o.data_w = std::stoi(next());
    else if (a == "--taps") o.diff_taps = std::stoi(next());
    else if (a == "--seed") o.seed = std::stoull(next());
    else if (a == "--adc-seed") o.adc_seed = std::stoull(next());
    else if (a == "--phase") o.phase = std::stod(next());
    else if (a == "--pulsed") o.pulsed = true;
    else if (a == "--pulse-offset") o.pulse_offset = std::stoull(next());
    else if (a == "--win-log2") o.win_log2 = std::stoul(next());
    else if (a == "--noise") std::sscanf(next().c_str(), "%lf,%lf", &o.noise_lo, &o.noise_hi);
    else if (a == "--tone") o.tone = std::stod(next());
    else if (a == "--tones") o.tones = std::stoi(next());
    else if (a == "--pulse") std::sscanf(next().c_str(), "%lf,%lf", &o.pulse, &o.pulse_amp);
    else if (a == "--samples") o.samples = std::stoull(next());
    else if (a == "--capture") o.capture = std::stoull(next());
    else if (a == "--completion") o.completion = std::stoull(next());
    else if (a == "--kg-cold") o.kg_cold = std::stoi(next());
    else if (a == "--ks-cold") o.ks_cold = std::stoi(next());
    else if (a == "--n-cold") o.n_cold = std::stoi(next());
    else if (a == "--kg") o.kg = std::stoi(next());
    else if (a == "--ko") o.ko = std::stoi(next());
    else if (a == "--ks") o.ks = std::stoi(next());
    else if (a == "--est-log2") o.est_log2 = std::stoi(next());
    else if (a == "--est-cold-log2") o.est_cold_log2 = std::stoi(next());
    else if (a == "--floor-log2") o.floor_log2 = std::stoi(next());
    else if (a == "--hold-log2") o.hold_log2 = std::stoi(next());
    else if (a == "--name") o.name = next();
    else if (a == "--out") o.out_dir = next();
    else if (a == "--spur") o.spur = next();
    else if (a == "--trace") o.trace = true;
    else if (a == "--blocks") o.blocks = true;
    else {
      std::fprintf(stderr, "unknown option %s\n", a.c_str());
      return 2;
    }
  }

  Options adc_o = o;
  if (o.adc_seed != 0) adc_o.seed = o.adc_seed;
  Loop lp(adc_o);
  tic::AdcModel& adc = lp.adc();
  adc.randomize(64.0, 0.03, 0.005);
  const double amp = amplitude(o.data_w);
  if (o.tone > 0.0)
    adc.add_tone(o.tone, amp, o.phase);
  else
    adc.add_noise_band(o.noise_lo, o.noise_hi, 0.25, o.tones);
  adc.commit();
  if (o.pulse > 0.0) {
    // the same converter and signal, with the pulsed tone on top
    tic::AdcModel& burst = lp.burst();
    burst.randomize(64.0, 0.03, 0.005);
    for (int c = 0; c < o.num_ch; ++c) burst.channel(c) = adc.channel(c);
    if (o.tone > 0.0)
      burst.add_tone(o.tone, amp, 0.3);
    else
      burst.add_noise_band(o.noise_lo, o.noise_hi, 0.25, o.tones);
    burst.add_tone(o.pulse, o.pulse_amp, 0.0);
    burst.commit();
    lp.tone_pulsed = true;
  }
  if (o.pulsed) lp.pulse(o.seed + 1);

  lp.idle(4, false);
  uint32_t cfg = tic::kEstCfgReset;
  uint32_t sched = tic::kEstSchedReset;
  auto field = [](uint32_t reg, uint32_t mask, int value) {
    return value < 0 ? reg : (reg & ~mask) | ((static_cast<uint32_t>(value) * (mask & -mask)) & mask);
  };
  cfg = field(cfg, 0xFu, o.est_log2);
  cfg = field(cfg, 0xF00u, o.est_cold_log2);
  cfg = field(cfg, 0x1F0000u, o.floor_log2);
  cfg = field(cfg, 0x1F000000u, o.hold_log2);
  sched = field(sched, 0x3u, o.kg_cold);
  sched = field(sched, 0x300u, o.ks_cold);
  sched = field(sched, 0xF0000u, o.n_cold);
  uint32_t step = tic::kStepReset;
  step = field(step, 0xFu, o.ko);
  step = field(step, 0xF00u, o.kg);
  step = field(step, 0xF0000u, o.ks);
  lp.write(TIC_REG_EST_CFG, cfg);
  lp.write(TIC_REG_EST_SCHED, sched);
  lp.write(TIC_REG_STEP, step);
  lp.write(TIC_REG_WINDOW, o.win_log2);
  lp.write(TIC_REG_CTRL, TIC_MODE_TRACKING | TIC_CTRL_OFF_EN | TIC_CTRL_GAIN_EN | TIC_CTRL_SKEW_EN);
  const uint64_t start = lp.cycle();
  const uint64_t words = o.samples / kLanes;
  const uint64_t run = o.pulsed ? 2 * words : words - o.capture / kLanes;
  while (lp.cycle() - start < run) lp.idle(1);

  const tic::SpectralPath& sp = lp.spectral();
  std::printf("RESULT %s num_ch=%d seed=%llu epochs=%u updates=%d results=%d used_now=%u dropped=%u "
              "completions=%llu drop_gated=%llu drop_blind=%llu drop_window_end=%llu "
              "drop_restart=%llu drop_epoch=%llu p_blocks=%llu converged=%d\n",
              o.name.c_str(), o.num_ch, static_cast<unsigned long long>(o.seed), sp.epochs(),
              lp.updates, lp.results, sp.used(), sp.dropped(),
              static_cast<unsigned long long>(sp.completions),
              static_cast<unsigned long long>(sp.drop_reason[0]),
              static_cast<unsigned long long>(sp.drop_reason[1]),
              static_cast<unsigned long long>(sp.drop_reason[2]),
              static_cast<unsigned long long>(sp.drop_reason[3]),
              static_cast<unsigned long long>(sp.drop_reason[4]),
              static_cast<unsigned long long>(sp.p_blocks_total), lp.loop().converged());

  const Loop::Counts& n = lp.counts;
  std::printf("DROPS %s gated_invalid=%llu gated_bypass=%llu gated_overrange=%llu gated_quiet=%llu\n",
              o.name.c_str(), static_cast<unsigned long long>(sp.gate_cause[0]),
              static_cast<unsigned long long>(sp.gate_cause[1]),
              static_cast<unsigned long long>(sp.gate_cause[2]),
              static_cast<unsigned long long>(sp.gate_cause[3]));
  std::printf("QUAL %s sub_blocks=%llu sub_dc=%llu sub_alt=%llu sub_floored=%llu blocks=%llu "
              "blocks_pass=%llu",
              o.name.c_str(), static_cast<unsigned long long>(n.sub_blocks),
              static_cast<unsigned long long>(n.sub_dc), static_cast<unsigned long long>(n.sub_alt),
              static_cast<unsigned long long>(n.sub_floored),
              static_cast<unsigned long long>(n.blocks),
              static_cast<unsigned long long>(n.blocks_pass));
  const char* block_names[7] = {"empty", "ovr", "silence", "tone_dc", "tone_alt", "rho_dc", "rho_nyq"};
  for (int i = 0; i < 7; ++i)
    std::printf(" fail_%s=%llu", block_names[i], static_cast<unsigned long long>(n.block_reason[i]));
  std::printf(" tone_gated_words=%llu of %llu\n", static_cast<unsigned long long>(n.tone_gated),
              static_cast<unsigned long long>(n.words));
  std::printf("WINDOWS %s windows=%llu eligible=%llu", o.name.c_str(),
              static_cast<unsigned long long>(n.windows), static_cast<unsigned long long>(n.eligible));
  const char* window_names[6] = {"fill", "gate", "sat", "bypass", "not_tracking", "apply"};
  for (int i = 0; i < 6; ++i)
    std::printf(" %s=%llu", window_names[i], static_cast<unsigned long long>(n.window_reason[i]));
  std::printf(" epoch_runs=%d held=0x%x\n", n.epoch_runs, n.held);

  if (o.pulsed) {
    lp.stop_pulses();
    lp.write(TIC_REG_CTRL, TIC_MODE_FROZEN | TIC_CTRL_OFF_EN | TIC_CTRL_GAIN_EN | TIC_CTRL_SKEW_EN);
    lp.idle(64);
  }
  if (o.trace) lp.residual("TRACE final");
  if (o.tone > 0.0) {
    lp.tone_pulsed = false;
    const double s = spur_of(lp, o, o.tone, "own");
    std::printf("SPUR %s tone=%.6f spur_dbfs=%.2f\n", o.name.c_str(), o.tone, s);
    return 0;
  }
  lp.tone_pulsed = false;
  lp.write(TIC_REG_CTRL, TIC_MODE_FROZEN | TIC_CTRL_OFF_EN | TIC_CTRL_GAIN_EN | TIC_CTRL_SKEW_EN);
  const double centre = 0.5 * (o.noise_lo + o.noise_hi);
  const double own[3] = {o.noise_lo, centre, o.noise_hi};
  double worst_own = -200.0;
  for (double p : own) {
    const double f0 = coherent(std::max(0.02, std::min(0.40, p)), kFftSamples);
    adc.clear_signal();
    adc.add_tone(f0, amp, 0.2);
    adc.commit();
    lp.idle(64);
    const double s = spur_of(lp, o, f0, "probe");
    worst_own = std::max(worst_own, s);
    std::printf("PROBE %s f0=%.6f spur_dbfs=%.2f\n", o.name.c_str(), f0, s);
  }
  const double band[] = {0.031, 0.077, 0.113, 0.171, 0.219, 0.283, 0.331, 0.389};
  double worst_band = -200.0;
  for (double p : band) {
    const double f0 = coherent(p, kFftSamples);
    adc.clear_signal();
    adc.add_tone(f0, amp, 0.2);
    adc.commit();
    lp.idle(64);
    worst_band = std::max(worst_band, spur_of(lp, o, f0, "band"));
  }
  std::printf("SPUR %s noise=%.3f,%.3f own_dbfs=%.2f band_dbfs=%.2f\n", o.name.c_str(), o.noise_lo,
              o.noise_hi, worst_own, worst_band);
  return 0;
}
