#include "est_env.h"

#include <unistd.h>

#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "tic_model_dp.h"
#include "tic_regs.h"

namespace tic {

namespace {

// reset values of the registers the models follow
constexpr uint32_t kCtrlReset = 0x70;
constexpr uint32_t kConvRest[3] = {32768, 4096, 48};  // CONV_GAIN, CONV_SKEW, CONV_WIN
constexpr uint32_t kQualReset[6] = {64, 19661, 65208, 55706, 128, 16};
constexpr uint32_t kQualAddr[6] = {TIC_REG_POW_MIN,    TIC_REG_TONE_TH,  TIC_REG_RHO_DC_TH,
                                   TIC_REG_RHO_NYQ_TH, TIC_REG_GATE_MAX, TIC_REG_MIN_FILL};
constexpr uint32_t kQualMask[6] = {0xFFFFFF, 0xFFFF, 0xFFFF, 0xFFFF, 0xFF, 0xFF};
constexpr uint32_t kConvAddr[4] = {TIC_REG_CONV_OFF, TIC_REG_CONV_GAIN, TIC_REG_CONV_SKEW,
                                   TIC_REG_CONV_WIN};
constexpr uint32_t kConvMask[4] = {0xFFFF, 0xFFFF, 0xFFFF, 0xFF};
constexpr uint32_t kFgBase[3] = {0x100, 0x140, 0x180};
constexpr int kFgWidth[3] = {14, 16, 13};
constexpr int32_t kFgClamp[3] = {4096, 15729, 1638};

uint32_t merge(uint32_t old, uint32_t data, uint8_t strb) {
  uint32_t r = old;
  for (int b = 0; b < 4; ++b) {
    if ((strb >> b) & 1u) {
      const uint32_t m = 0xFFu << (8 * b);
      r = (r & ~m) | (data & m);
    }
  }
  return r;
}

}  // namespace

int32_t sign_of(uint32_t v, int width) {
  const uint32_t m = 1u << (width - 1);
  const uint32_t masked = v & ((width == 32) ? 0xFFFFFFFFu : ((1u << width) - 1));
  return static_cast<int32_t>((masked ^ m) - m);
}

// environment

EstEnv::EstEnv(Tb& tb)
    : head(tb.num_ch()),
      stats(tb.num_ch()),
      spectral(tb.num_ch()),
      loop(tb.num_ch(), tb.data_w()),
      coef(tb.num_ch()),
      tb_(tb) {
  stats.keep_events = true;
  reset_shadow();
  observer_ = tb_.add_observer([this](const CycleIo& io) { observe(io); });
}

EstEnv::~EstEnv() { tb_.remove_observer(observer_); }

void EstEnv::reset_shadow() {
  ctrl_ = kCtrlReset;
  window_ = 12;
  step_ = kStepReset;
  conv_[0] = conv_off_reset(tb_.data_w());
  for (int i = 1; i < 4; ++i) conv_[i] = kConvRest[i - 1];
  for (int i = 0; i < 6; ++i) qual_[i] = kQualReset[i];
  est_cfg_ = kEstCfgReset;
  est_sched_ = kEstSchedReset;
  pending_epoch_ = EpochInput();
  for (auto& f : fg_) f.assign(tb_.num_ch(), 0);
  stats.qual = QualCfg();
  engine_watch_ = false;
}

uint64_t EstEnv::spectral_slot(uint64_t cycle) const {
  const uint64_t lag = kLatency + kQualDelay;
  if (!started_ || cycle < first_start_ + lag) return 0;
  return cycle - first_start_ - lag;
}

uint64_t EstEnv::verdict_offset() const {
  const uint64_t nc = static_cast<uint64_t>(tb_.num_ch());
  return 16 * nc + 2 * nc + 52;
}

LoopCfg EstEnv::loop_cfg() const {
  LoopCfg c;
  c.ko = step_ & 0xF;
  c.kg = (step_ >> 8) & 0xF;
  c.ks = (step_ >> 16) & 0xF;
  c.kl = (step_ >> 24) & 0x1F;
  c.conv_off = conv_[0];
  c.conv_gain = conv_[1];
  c.conv_skew = conv_[2];
  c.conv_windows = conv_[3];
  c.kg_cold = kg_cold_of(est_sched_);
  c.ks_cold = ks_cold_of(est_sched_);
  c.n_cold = n_cold_of(est_sched_);
  c.conv_epochs = conv_epochs_of(est_sched_);
  c.hold_log2 = hold_log2_of(est_cfg_);
  return c;
}

EstCfg EstEnv::est_cfg() const {
  EstCfg c;
  c.est_log2 = est_log2_of(est_cfg_);
  c.est_cold_log2 = est_cold_log2_of(est_cfg_);
  c.floor_log2 = floor_log2_of(est_cfg_);
  return c;
}

CoefBank EstEnv::fg_bank() const {
  CoefBank b;
  for (int c = 0; c < tb_.num_ch(); ++c) {
    b.off[c] = sign_of(fg_[0][c], kFgWidth[0]);
    b.gain[c] = sign_of(fg_[1][c], kFgWidth[1]);
    b.skew[c] = sign_of(fg_[2][c], kFgWidth[2]);
  }
  return b;
}

void EstEnv::observe(const CycleIo& io) {
  if (!io.rst_n) {
    reset_shadow();
    head.reset();
    stats.reset();
    spectral.reset();
    loop.reset();
    epoch_ends.clear();
    coef.reset();
    runs.clear();
    swaps.clear();
    verdicts.clear();
    judged_.clear();
    pipe_.assign(kLatency, HeadTag());
    first_start_ = 0;
    started_ = false;
    synced_ = true;
    return;
  }
  if (!synced_) return;

  // a result is cancelled by clearing an enable it started with, seen from the cycle after the
  // start and before the swap decision of the same cycle
  if (engine_watch_ && coef.result_pending() && (engine_en_ & ~loop_en()) != 0) coef.cancel();

  // swap decision and tag at the head, with the registers from before this cycle's write
  const uint64_t position = head.count();
  if (position == 0 && !started_) {
    started_ = true;
    first_start_ = io.cycle;
  }
  if (position == 0) {
    const CoefModel::SwapKind kind =
        coef.window_start(head.apply_pending(), mode() == TIC_MODE_TRACKING, fg_bank());
    if (kind != CoefModel::kNone) {
      Swap s;
      s.cycle = io.cycle;
      s.kind = kind;
      s.restart = coef.last_restart();
      s.active = coef.active;
      s.state = coef.state;
      s.epoch = coef.epoch;
      swaps.push_back(s);
      if (kind == CoefModel::kApply) loop.override_applied();
    }
  }
  // the cold phase starts again once the mode returns to tracking
  if (mode() != TIC_MODE_TRACKING) loop.restart_schedule();
  HeadTag tag = head.step(io.in.valid, mode(), win_log2());
  if (position == 0) tag.restart = coef.last_restart();
  if (!swaps.empty() && swaps.back().cycle == io.cycle) swaps.back().window = tag.window;
  pipe_.push_back(tag);
  const HeadTag out = pipe_.front();
  pipe_.pop_front();

  // statistics and qualifier on the word leaving this cycle
  if (io.out.valid != out.valid) {
    ++errors;
    TIC_CHECK(false, "cycle %llu: o_valid %d, the word entered with i_valid %d",
              static_cast<unsigned long long>(io.cycle), io.out.valid, out.valid);
  }
  EstWord w;
  w.valid = out.valid;
  w.wstart = out.wstart;
  w.restart = out.restart;
  w.bypass = out.bypass;
  w.apply = out.apply;
  w.tracking = out.tracking;
  for (int l = 0; l < est::kLanes; ++l) w.data[l] = static_cast<int16_t>(io.out.y[l]);
  w.ovr = io.out.ovr;
  stats.push(w, out.win_log2);
  for (const StatsEvent& e : stats.events) spectral.push(e);
  stats.events.clear();
  const uint64_t slot = spectral_slot(io.cycle);
  spectral.advance(slot);
  for (const WindowVerdict& v : stats.windows) judged_.push_back(v);
  stats.windows.clear();
  while (stats.blocks.size() > 4096) stats.blocks.pop_front();
  while (stats.sub_blocks.size() > 65536) stats.sub_blocks.pop_front();

  // the verdict on the window before this one at a fixed cycle, the engine start in the next
  if (position == verdict_offset()) {
    while (!judged_.empty() && judged_.front().window + 1 < tag.window) judged_.pop_front();
    if (!judged_.empty() && judged_.front().window + 1 == tag.window) {
      const WindowVerdict& v = judged_.front();
      verdicts.push_back(v);
      const LoopCfg cfg = loop_cfg();
      const bool cold = loop.cold(cfg);
      pending_epoch_ = spectral.verdict(slot, v.eligible, cold, est_cfg());
      if (pending_epoch_.ends) {
        EpochEnd e;
        e.window = v.window;
        e.cycle = io.cycle;
        e.first = pending_epoch_.first;
        e.cold = cold;
        e.count = spectral.epochs();
        epoch_ends.push_back(e);
      }
      if (!v.eligible) judged_.pop_front();
    }
  }
  if (position == start_offset() && !judged_.empty() && judged_.front().window + 1 == tag.window) {
    start_engine(judged_.front(), io.cycle - 1);
    judged_.pop_front();
  }

  // leaving tracking cancels from the start cycle itself
  if (engine_watch_ && coef.result_pending() && mode() != TIC_MODE_TRACKING) coef.cancel();

  if (io.apb.psel && io.apb.penable && io.apb.pwrite && io.pready)
    write_done(io.apb, io.pslverr, io.cycle);
}

void EstEnv::start_engine(const WindowVerdict& v, uint64_t verdict_cycle) {
  Run r;
  r.window = v.window;
  r.cycle = verdict_cycle;
  r.state_before = coef.state;
  r.run = loop.run(v.snap, coef.state, loop_cfg(), loop_en(), &pending_epoch_);
  r.ends_epoch = pending_epoch_.ends;
  r.first_epoch = pending_epoch_.first;
  r.est_epoch = spectral.epochs();
  pending_epoch_ = EpochInput();
  coef.post_result(r.run.result, r.run.trace.gs_update && (loop_en() & 6u) != 0);
  runs.push_back(r);
  engine_en_ = loop_en();
  engine_watch_ = true;
}

void EstEnv::write_done(const ApbPins& pins, bool slverr, uint64_t cycle) {
  const uint32_t addr = pins.paddr & 0xFFFu;
  const uint32_t data = pins.pwdata;
  const uint8_t strb = pins.pstrb & 0xF;
  bool illegal = false;
  bool known = true;
  const int nc = tb_.num_ch();

  if (addr == TIC_REG_CTRL) {
    const uint32_t v = merge(ctrl_, data, strb) & 0x73u;
    illegal = (v & 3u) == 3u;
    if (!illegal) ctrl_ = v;
  } else if (addr == TIC_REG_APPLY) {
    if ((strb & 1u) && (data & 1u)) head.request_apply();
  } else if (addr == TIC_REG_WINDOW) {
    const uint32_t v = merge(window_, data, strb) & 0x1Fu;
    illegal = v < 12 || v > 24;
    if (!illegal) window_ = v;
  } else if (addr == TIC_REG_STEP) {
    step_ = merge(step_, data, strb) & 0x1F0F0F0Fu;
  } else if (addr == TIC_REG_EST_CFG) {
    est_cfg_ = merge(est_cfg_, data, strb) & kEstCfgMask;
  } else if (addr == TIC_REG_EST_SCHED) {
    const uint32_t v = merge(est_sched_, data, strb) & kEstSchedMask;
    illegal = conv_epochs_of(v) == 0;
    if (!illegal) est_sched_ = v;
  } else {
    known = false;
    for (int i = 0; i < 4; ++i) {
      if (addr == kConvAddr[i]) {
        const uint32_t v = merge(conv_[i], data, strb) & kConvMask[i];
        illegal = i == 3 && v == 0;
        if (!illegal) conv_[i] = v;
        known = true;
      }
    }
    for (int i = 0; i < 6; ++i) {
      if (addr == kQualAddr[i]) {
        qual_[i] = merge(qual_[i], data, strb) & kQualMask[i];
        known = true;
      }
    }
    for (int p = 0; p < 3; ++p) {
      if (addr >= kFgBase[p] && addr < kFgBase[p] + 4u * nc && (addr & 3u) == 0) {
        const int c = static_cast<int>((addr - kFgBase[p]) / 4);
        const uint32_t mask = (1u << kFgWidth[p]) - 1;
        const uint32_t v = merge(fg_[p][c], data, strb) & mask;
        const int32_t s = sign_of(v, kFgWidth[p]);
        illegal = s > kFgClamp[p] || s < -kFgClamp[p];
        if (!illegal) fg_[p][c] = v;
        known = true;
      }
    }
  }
  stats.qual.pow_min = qual_[0];
  stats.qual.tone_th = qual_[1];
  stats.qual.rho_dc_th = qual_[2];
  stats.qual.rho_nyq_th = qual_[3];
  stats.qual.gate_max = qual_[4];
  stats.qual.min_fill = qual_[5];
  if (known && illegal != slverr) {
    ++errors;
    TIC_CHECK(false, "cycle %llu: write 0x%03x data 0x%08x: pslverr %d, expected %d",
              static_cast<unsigned long long>(cycle), addr, data, slverr, illegal);
  }
}

// stream source

AdcSource::AdcSource(Tb& tb, AdcModel& adc) : tb_(tb), adc_(adc) {
  tb_.set_source([this](uint64_t cycle) {
    Word w;
    int32_t codes[AdcModel::kLanes];
    adc_.next_word(codes, &w.ovr);
    for (int l = 0; l < kLanes; ++l) w.s[l] = codes[l];
    w.valid = true;
    ++words_;
    if (drop_every != 0 && words_ % drop_every == 0) w.valid = false;
    if (gate && !gate(cycle)) w.valid = false;
    if (override_word) override_word(cycle, w);
    if (!w.valid) w.ovr = 0;
    return w;
  });
}

AdcSource::~AdcSource() { tb_.clear_source(); }

// register helpers

uint32_t est_read(Tb& tb, uint32_t addr) {
  const ApbResult r = tb.apb_read(addr);
  TIC_CHECK(!r.slverr, "read 0x%03x: unexpected pslverr", addr);
  return r.data;
}

void est_write(Tb& tb, uint32_t addr, uint32_t data) {
  const ApbResult r = tb.apb_write(addr, data);
  TIC_CHECK(!r.slverr, "write 0x%03x data 0x%08x: unexpected pslverr", addr, data);
}

void write_loop_cfg(Tb& tb, const LoopCfg& cfg) {
  est_write(tb, TIC_REG_STEP,
            TIC_STEP_KO(cfg.ko) | TIC_STEP_KG(cfg.kg) | TIC_STEP_KS(cfg.ks) | TIC_STEP_KL(cfg.kl));
  est_write(tb, TIC_REG_CONV_OFF, cfg.conv_off);
  est_write(tb, TIC_REG_CONV_GAIN, cfg.conv_gain);
  est_write(tb, TIC_REG_CONV_SKEW, cfg.conv_skew);
  est_write(tb, TIC_REG_CONV_WIN, cfg.conv_windows);
}

void write_ctrl(Tb& tb, unsigned mode, unsigned enables) {
  est_write(tb, TIC_REG_CTRL, (mode & 3u) | ((enables & 7u) << 4));
}

ActBank read_active_bank(Tb& tb) {
  ActBank a;
  const int nc = tb.num_ch();
  for (int attempt = 0; attempt < 4 && !a.ok; ++attempt) {
    const uint32_t e0 = est_read(tb, TIC_REG_EPOCH);
    for (int c = 0; c < nc; ++c) {
      a.bank.off[c] = static_cast<int32_t>(est_read(tb, TIC_REG_ACT_OFF(c)));
      a.bank.gain[c] = static_cast<int32_t>(est_read(tb, TIC_REG_ACT_GAIN(c)));
      a.bank.skew[c] = static_cast<int32_t>(est_read(tb, TIC_REG_ACT_SKEW(c)));
    }
    const uint32_t e1 = est_read(tb, TIC_REG_EPOCH);
    a.epoch = e1;
    a.ok = e0 == e1;
  }
  return a;
}

// capture and spur measurement

std::vector<int16_t> capture_output(Tb& tb, uint64_t words) {
  std::vector<int16_t> samples;
  samples.reserve(words * kLanes);
  tb.set_sink([&samples, words](const OutWord& o) {
    if (!o.valid || samples.size() >= words * kLanes) return;
    for (int l = 0; l < kLanes; ++l) samples.push_back(static_cast<int16_t>(o.y[l]));
  });
  const uint64_t limit = tb.cycle() + 4 * words + 64;
  while (samples.size() < words * kLanes && tb.cycle() < limit) tb.step();
  tb.clear_sink();
  TIC_CHECK(samples.size() == words * kLanes, "capture: %zu samples of %llu", samples.size(),
            static_cast<unsigned long long>(words * kLanes));
  return samples;
}

std::string build_dir() {
  char path[4096];
  const ssize_t n = readlink("/proc/self/exe", path, sizeof path - 1);
  if (n <= 0) return ".";
  path[n] = 0;
  std::string s(path);
  const size_t slash = s.rfind('/');
  return slash == std::string::npos ? "." : s.substr(0, slash);
}

static std::string script_path() {
  // the test sources are compiled by absolute path, so the script sits next to them
  std::string s(__FILE__);
  const size_t slash = s.rfind('/');
  const std::string dir = slash == std::string::npos ? "." : s.substr(0, slash);
  return dir + "/../scripts/spur.py";
}

SpurResult measure_spur(Tb& tb, const std::vector<int16_t>& samples, double f0,
                        const std::string& name, int block) {
  SpurResult r;
  const std::string base = build_dir() + "/" + name + "_s" + std::to_string(tb.seed() % 100000);
  const std::string bin = base + ".bin";
  const std::string out = base + ".spur";
  FILE* f = std::fopen(bin.c_str(), "wb");
  if (!f) {
    TIC_CHECK(false, "cannot write %s", bin.c_str());
    return r;
  }
  std::fwrite(samples.data(), sizeof(int16_t), samples.size(), f);
  std::fclose(f);
  char cmd[8192];
  std::snprintf(cmd, sizeof cmd, "python3 '%s' '%s' --num-ch %d --f0 %.12f --block %d > '%s' 2>&1",
                script_path().c_str(), bin.c_str(), tb.num_ch(), f0, block, out.c_str());
  const int status = std::system(cmd);
  FILE* in = std::fopen(out.c_str(), "r");
  char line[8192] = {};
  if (in) {
    if (!std::fgets(line, sizeof line, in)) line[0] = 0;
    std::fclose(in);
  }
  r.line = line;
  while (!r.line.empty() && (r.line.back() == '\n' || r.line.back() == '\r')) r.line.pop_back();
  double worst = 0.0;
  double tone = 0.0;
  if (status == 0 && std::sscanf(line, "SPUR worst_dbfs=%lf", &worst) == 1) {
    const char* t = std::strstr(line, "tone_dbfs=");
    const char* p = std::strstr(line, "per_block=");
    if (t && std::sscanf(t, "tone_dbfs=%lf", &tone) == 1 && p) {
      r.ok = true;
      r.worst_dbfs = worst;
      r.tone_dbfs = tone;
      p += std::strlen("per_block=");
      while (*p && *p != '\n') {
        char* end = nullptr;
        const double v = std::strtod(p, &end);
        if (end == p) break;
        r.per_block.push_back(v);
        p = (*end == ',') ? end + 1 : end;
      }
    }
  }
  TIC_CHECK(r.ok, "spur.py gave no result for %s: %s", bin.c_str(), r.line.c_str());
  return r;
}

double coherent(double freq, uint64_t n) {
  long bin = std::lround(freq * static_cast<double>(n));
  if (bin % 2 == 0) bin += 1;
  return static_cast<double>(bin) / static_cast<double>(n);
}

void figure(const char* fmt, ...) {
  char msg[1024];
  va_list ap;
  va_start(ap, fmt);
  std::vsnprintf(msg, sizeof msg, fmt, ap);
  va_end(ap);
  std::printf("FIGURE %s\n", msg);
  std::fflush(stdout);
}

}  // namespace tic
