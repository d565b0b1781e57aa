#include <algorithm>
#include <atomic>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cctype>
#include <cstring>
#include <mutex>
#include <string>
#include <thread>
#include <vector>

#include "adc_model.h"
#include "joint_loop.h"

using tic::AdcModel;
namespace sp = tic::spectral;
namespace jt = tic::joint;

namespace {

constexpr uint64_t kRunSamples = uint64_t{1} << 24;
constexpr uint64_t kHoldSamples = uint64_t{1} << 25;
constexpr double kTonePhase = 0.7;
constexpr double kGainUnit = 0x1.0p-18;
constexpr double kSkewUnit = 0x1.0p-16;
constexpr double kHoldGain = 157;
constexpr double kHoldSkew = 13;

struct Build {
  int num_ch;
  int data_w;
  int diff_taps;
};

const Build kB8 = {8, 12, 15};
const Build kB16 = {16, 14, 23};
const Build kB4 = {4, 10, 7};

struct Case {
  Build build;
  std::string group;
  std::string name;
  std::vector<jt::Tone> tones;  // amplitudes as a fraction of full scale
  double lo = 0.0;
  double hi = 0.0;
  // hold: converge on noise, then the tones for kHoldSamples, then noise again
  bool hold = false;
  uint64_t seed = 1;
};

struct Candidate {
  std::string name;
  jt::Config cfg;
};

struct Result {
  double own = 0.0;
  double half = 0.0;  // the same after 2^23 samples
  double hold_gain = 0.0;
  double hold_skew = 0.0;
  double after = 0.0;  // target after the noise returns
  uint64_t after_samples = 0;
  jt::Stats stats;
  sp::Counts counts;
  int relations = 0;
  uint32_t coupled = 0;
};

double tone_amplitude(int data_w) {
  const double fs = std::ldexp(1.0, data_w - 1);
  return std::min(std::pow(10.0, -1.0 / 20.0), (fs - 64.0 - 4.0) / 1.03 / fs);
}

void truth_at(const AdcModel& adc, int num_ch, sp::Mismatch& m) {
  for (int c = 0; c < num_ch; ++c) {
    m.offset[c] = adc.channel(c).offset_lsb;
    m.gain[c] = adc.channel(c).gain;
    m.skew[c] = adc.channel(c).skew;
  }
}

double noise_image(const sp::Mismatch& truth, const sp::Coef& coef, const Build& b, double lo, double hi) {
  const double amp = tone_amplitude(b.data_w);
  double worst = -200.0;
  for (double f : {lo, 0.5 * (lo + hi), hi})
    worst = std::max(worst, sp::image_dbfs(truth, coef, b.num_ch, b.diff_taps, f, amp));
  return worst;
}

double own_image(const sp::Mismatch& truth, const sp::Coef& coef, const Case& k) {
  if (k.tones.empty() || k.hold) return noise_image(truth, coef, k.build, k.lo, k.hi);
  return jt::tones_spur_dbfs(truth, coef, k.build.num_ch, k.build.diff_taps, k.tones);
}

void set_tones(AdcModel& adc, const Case& k) {
  adc.clear_signal();
  for (const jt::Tone& t : k.tones) adc.add_tone(t.freq, t.amp, t.phase);
  adc.commit();
}

void set_noise(AdcModel& adc, const Case& k) {
  adc.clear_signal();
  adc.add_noise_band(k.lo, k.hi, 0.2, 128);
  adc.commit();
}

std::vector<Result> run_case(const Case& k, const std::vector<Candidate>& cands) {
  const Build& b = k.build;
  uint64_t salt = 0;
  for (const jt::Tone& t : k.tones) salt += static_cast<uint64_t>(t.freq * 1e6);
  AdcModel adc(b.num_ch, b.data_w, k.seed * 7919 + static_cast<uint64_t>(k.lo * 1e4) + salt);
  adc.randomize(64.0, 0.03, 0.005);
  if (k.tones.empty() || k.hold)
    set_noise(adc, k);
  else
    set_tones(adc, k);
  sp::Mismatch truth;
  truth_at(adc, b.num_ch, truth);

  const uint64_t total = k.hold ? 2 * kRunSamples + kHoldSamples : kRunSamples;
  std::vector<int16_t> codes(total + AdcModel::kLanes);
  int32_t word[AdcModel::kLanes];
  uint16_t ovr;
  for (uint64_t n = 0; n < codes.size(); n += AdcModel::kLanes) {
    if (k.hold && n == kRunSamples) set_tones(adc, k);
    if (k.hold && n == kRunSamples + kHoldSamples) set_noise(adc, k);
    adc.next_word(word, &ovr);
    for (int l = 0; l < AdcModel::kLanes; ++l) codes[n + l] = static_cast<int16_t>(word[l]);
  }

  std::vector<Result> out;
  for (const Candidate& cand : cands) {
    jt::Config cfg = cand.cfg;
    cfg.num_ch = b.num_ch;
    cfg.data_w = b.data_w;
    cfg.diff_taps = b.diff_taps;
    jt::JointLoop loop(cfg);
    const uint64_t win = loop.window_samples();
    Result r;
    uint64_t s = 0;
    for (; s + win <= kRunSamples; s += win) {
      loop.run_window(codes);
      if (s + win == kRunSamples / 2) r.half = own_image(truth, loop.active(), k);
    }
    r.own = own_image(truth, loop.active(), k);
    if (k.hold) {
      const sp::Coef start = loop.active();
      for (; s + win <= kRunSamples + kHoldSamples; s += win) {
        loop.run_window(codes);
        for (int c = 0; c < b.num_ch; ++c) {
          r.hold_gain = std::max(r.hold_gain, std::fabs(loop.active().gain[c] - start.gain[c]) / kGainUnit);
          r.hold_skew = std::max(r.hold_skew, std::fabs(loop.active().skew[c] - start.skew[c]) / kSkewUnit);
        }
      }
      r.relations = static_cast<int>(loop.relations().size());
      const uint64_t back = s;
      r.after_samples = 0;
      for (; s + win <= total; s += win) {
        loop.run_window(codes);
        const double now = noise_image(truth, loop.active(), b, k.lo, k.hi);
        if (now < -72.0 && r.after_samples == 0) r.after_samples = s + win - back;
        r.after = now;
      }
    }
    r.stats = loop.stats();
    r.counts = loop.counts();
    if (!k.hold) r.relations = static_cast<int>(loop.relations().size());
    out.push_back(r);
  }
  return out;
}

jt::Config base_config() {
  jt::Config c;
  c.mask = 2;
  c.floor_log2 = 16;
  c.hold_th = 1.0 / 64;
  c.mirror_hold = false;
  c.slot = 1024;
  c.est_log2 = 4;
  c.est_cold_log2 = 4;
  c.cold_epochs = 6;
  c.kg_cold = c.ks_cold = 0;
  c.kg = c.ks = 1;
  c.ko = 8;
  c.ko_ramp = true;
  c.window = sp::kBlackmanHarris;
  c.solver = jt::kLines;
  c.n_line = 2;
  c.lobe = 4;
  c.d_bins = 8;
  c.level_log2 = 10;
  c.ridge_log2 = 3;
  c.line_gate_log2 = 6;
  // quick overrides for trials, every run reported uses the values above
  auto env = [](const char* name, int& v) {
    if (const char* s = std::getenv(name)) v = std::atoi(s);
  };
  env("JOINT_NLINE", c.n_line);
  env("JOINT_LOBE", c.lobe);
  env("JOINT_D", c.d_bins);
  env("JOINT_LEVEL", c.level_log2);
  env("JOINT_RIDGE", c.ridge_log2);
  env("JOINT_GATE", c.line_gate_log2);
  return c;
}

std::vector<Candidate> candidates(const std::string& set, int kl) {
  std::vector<Candidate> out;
  jt::Config base = base_config();
  base.kl = kl;
  jt::Config c = base;
  c.solver = jt::kPerMode;
  c.line_gate_log2 = 0;
  out.push_back({"permode", c});
  c = base;
  c.solver = jt::kExact;
  c.line_gate_log2 = 0;
  out.push_back({"exact", c});
  out.push_back({"lines", base});
  if (set == "chosen") return out;
  if (set == "sweep") {
    for (int n : {3, 4}) {
      c = base;
      c.n_line = n;
      out.push_back({"n" + std::to_string(n), c});
    }
    c = base;
    c.d_bins = 4;
    out.push_back({"d4", c});
    c = base;
    c.level_log2 = 16;
    out.push_back({"level16", c});
    c = base;
    c.ridge_log2 = 2;
    out.push_back({"ridge2", c});
    c = base;
    c.line_gate_log2 = 0;
    out.push_back({"nogate", c});
    return out;
  }
  if (set == "lines") {
    out.erase(out.begin(), out.begin() + 2);
    return out;
  }
  if (set == "beat") {
    // the per-mode solve with the capture offset, the beat image, and both
    out.erase(out.begin() + 1, out.end());
    c = out[0].cfg;
    c.jitter_log2 = 5;
    out.push_back({"permode+j", c});
    c.beat = true;
    out.push_back({"permode+jb", c});
    c.jitter_log2 = 0;
    out.push_back({"permode+b", c});
    return out;
  }
  if (set == "ridge") {
    out.erase(out.begin() + 1, out.end());
    for (int r : {1, 2, 3, 4, 5, 6}) {
      c = base;
      c.ridge_log2 = r;
      out.push_back({"ridge" + std::to_string(r), c});
    }
    return out;
  }
  std::fprintf(stderr, "unknown set %s\n", set.c_str());
  std::exit(2);
}

jt::Tone tone(double f, double amp) { return {f, amp, kTonePhase}; }

std::vector<Case> cases_of(const std::string& group, int seeds) {
  std::vector<Case> out;
  for (int seed = 1; seed <= seeds; ++seed) {
    auto push = [&](const Build& b, const std::string& name, std::vector<jt::Tone> tones, double lo,
                    double hi, bool hold) {
      Case k;
      k.build = b;
      k.group = group;
      k.name = name;
      k.tones = std::move(tones);
      k.lo = lo;
      k.hi = hi;
      k.hold = hold;
      k.seed = static_cast<uint64_t>(seed);
      out.push_back(k);
    };
    const double a8 = tone_amplitude(kB8.data_w);
    const double a16 = tone_amplitude(kB16.data_w);
    if (group == "shared") {
      for (int j : {1, 3, 5}) push(kB8, std::to_string(j) + "fs16", {tone(j / 16.0, a8)}, 0, 0, false);
      for (int j = 1; j <= 11; j += 2)
        push(kB16, std::to_string(j) + "fs32", {tone(j / 32.0, a16)}, 0, 0, false);
    }
    if (group == "near") {
      for (double d : {0.25, 0.5, 1.0, 2.0, 4.0, 8.0}) {
        for (int s : {1, -1}) {
          char name[32];
          std::snprintf(name, sizeof name, "%+.2f", s * d);
          push(kB8, std::string("fs16") + name, {tone(1.0 / 16 + s * d / 512.0, a8)}, 0, 0, false);
          push(kB16, std::string("3fs32") + name, {tone(3.0 / 32 + s * d / 512.0, a16)}, 0, 0, false);
        }
      }
    }
    if (group == "odd") {
      // tones that missed on the RTL, then one draw within 0.0045 fs of every odd multiple of
      // fs / (2 NUM_CH) in 0.02 to 0.40 fs
      for (double f : {0.06192, 0.06347, 0.18854, 0.31194, 0.31196}) {
        char name[32];
        std::snprintf(name, sizeof name, "rtl%.5f", f);
        push(kB8, name, {tone(f, a8)}, 0, 0, false);
      }
      for (double f : {0.15569, 0.15571}) {
        char name[32];
        std::snprintf(name, sizeof name, "rtl%.5f", f);
        push(kB16, name, {tone(f, a16)}, 0, 0, false);
      }
      uint64_t state = 0x9E3779B97F4A7C15ull * static_cast<uint64_t>(seed);
      for (const Build& b : {kB8, kB16}) {
        const double m = b.num_ch;
        for (int j = 1; j / (2 * m) < 0.40; j += 2) {
          state = state * 6364136223846793005ull + 1442695040888963407ull;
          const double d = 0.0045 * (2.0 * static_cast<double>(state >> 11) * 0x1.0p-53 - 1.0);
          const double f = j / (2 * m) + d;
          char name[32];
          std::snprintf(name, sizeof name, "%d/%d%+.5f", j, 2 * b.num_ch, d);
          push(b, name, {tone(f, tone_amplitude(b.data_w))}, 0, 0, false);
        }
      }
    }
    if (group == "two") {
      for (const Build& b : {kB8, kB16}) {
        const double m = b.num_ch;
        const double a = 0.5 * tone_amplitude(b.data_w);
        const double f1 = 0.1017;
        push(b, "diff1", {tone(f1, a), {f1 + 1.0 / m, a, 0.2}}, 0, 0, false);
        push(b, "diff2", {tone(f1, a), {f1 + 2.0 / m, a, 0.2}}, 0, 0, false);
        if (b.num_ch == 8)
          push(b, "sum1", {tone(0.0475, a), {0.0775, a, 0.2}}, 0, 0, false);
        else
          push(b, "sum1", {tone(0.025, a), {0.0375, a, 0.2}}, 0, 0, false);
        push(b, "sum2", {tone(f1, a), {2.0 / m - f1, a, 0.2}}, 0, 0, false);
      }
    }
    if (group == "hold") {
      for (int j : {1, 3, 5}) push(kB8, std::to_string(j) + "fs16", {tone(j / 16.0, a8)}, 0.02, 0.40, true);
      for (int j = 1; j <= 11; j += 2)
        push(kB16, std::to_string(j) + "fs32", {tone(j / 32.0, a16)}, 0.02, 0.40, true);
    }
    if (group == "noise") {
      for (const Build& b : {kB8, kB16}) {
        const double wide[][2] = {{0.02, 0.40}, {0.02, 0.20}, {0.20, 0.40}, {0.10, 0.30}};
        for (const auto& w : wide) {
          char name[32];
          std::snprintf(name, sizeof name, "wide%.2f-%.2f", w[0], w[1]);
          push(b, name, {}, w[0], w[1], false);
        }
        for (double f : {0.05, 0.10, 0.20, 0.30, 0.37}) {
          char name[32];
          std::snprintf(name, sizeof name, "fs16@%.2f", f);
          push(b, name, {}, f - 1.0 / 32, f + 1.0 / 32, false);
        }
      }
    }
  }
  if (out.empty()) {
    std::fprintf(stderr, "unknown group %s\n", group.c_str());
    std::exit(2);
  }
  return out;
}

void run_group(const std::string& group, const std::string& set, int seeds, int threads, int kl) {
  const std::vector<Candidate> cands = candidates(set, kl);
  std::vector<Case> cases = cases_of(group, seeds);
  const char* only = std::getenv("JOINT_ONLY");
  if (only != nullptr && *only != '\0') {
    const std::string keep = std::string(",") + only + ",";
    std::vector<Case> kept;
    for (const Case& k : cases)
      if (keep.find("," + k.name + ",") != std::string::npos) kept.push_back(k);
    cases = kept;
  }
  std::vector<std::vector<Result>> results(cases.size());
  std::atomic<size_t> next{0};
  std::mutex lock;
  auto worker = [&]() {
    for (;;) {
      const size_t i = next++;
      if (i >= cases.size()) return;
      results[i] = run_case(cases[i], cands);
      std::lock_guard<std::mutex> guard(lock);
      const Case& k = cases[i];
      std::fprintf(stderr, "case %zu/%zu %d %s seed %llu:", i + 1, cases.size(), k.build.num_ch,
                   k.name.c_str(), static_cast<unsigned long long>(k.seed));
      for (size_t j = 0; j < cands.size(); ++j) std::fprintf(stderr, " %s %.1f", cands[j].name.c_str(), results[i][j].own);
      std::fprintf(stderr, "\n");
    }
  };
  std::vector<std::thread> pool;
  for (int t = 0; t < threads; ++t) pool.emplace_back(worker);
  for (auto& t : pool) t.join();

  // every case and candidate
  for (size_t i = 0; i < cases.size(); ++i) {
    const Case& k = cases[i];
    for (size_t j = 0; j < cands.size(); ++j) {
      const Result& r = results[i][j];
      std::printf("case %s %d %s seed %llu %s own %.1f half %.1f", group.c_str(), k.build.num_ch,
                  k.name.c_str(), static_cast<unsigned long long>(k.seed), cands[j].name.c_str(), r.own,
                  r.half);
      if (k.hold)
        std::printf(" hold_gain %.1f hold_skew %.1f after %.1f after_samples %llu", r.hold_gain, r.hold_skew,
                    r.after, static_cast<unsigned long long>(r.after_samples));
      std::printf(" gated %llu solves %llu coupled %llu relations %d min_pivot %.3g neg_pivots %llu permode_diff %.2g "
                  "updates %llu held %llu\n",
                  static_cast<unsigned long long>(r.stats.gated), static_cast<unsigned long long>(r.stats.solves),
                  static_cast<unsigned long long>(r.stats.coupled_solves), r.relations, r.stats.min_pivot,
                  static_cast<unsigned long long>(r.stats.negative_pivots), r.stats.per_mode_diff,
                  static_cast<unsigned long long>(r.counts.updates),
                  static_cast<unsigned long long>(r.counts.held));
    }
  }

  // worst per build and candidate
  for (int nc : {8, 16}) {
    for (size_t j = 0; j < cands.size(); ++j) {
      double own = -200.0;
      double half = -200.0;
      double hg = 0.0;
      double hs = 0.0;
      double after = -200.0;
      uint64_t after_samples = 0;
      uint64_t neg = 0;
      double pivot = 1.0;
      double diff = 0.0;
      bool any = false;
      for (size_t i = 0; i < cases.size(); ++i) {
        if (cases[i].build.num_ch != nc) continue;
        const Result& r = results[i][j];
        any = true;
        own = std::max(own, r.own);
        half = std::max(half, r.half);
        hg = std::max(hg, r.hold_gain);
        hs = std::max(hs, r.hold_skew);
        after = std::max(after, r.after);
        after_samples = std::max(after_samples, r.after_samples == 0 ? ~uint64_t{0} >> 1 : r.after_samples);
        neg += r.stats.negative_pivots;
        pivot = std::min(pivot, r.stats.min_pivot);
        diff = std::max(diff, r.stats.per_mode_diff);
      }
      if (!any) continue;
      std::printf("worst %s %d %-10s own %6.1f half %6.1f", group.c_str(), nc, cands[j].name.c_str(), own, half);
      if (group == "hold")
        std::printf(" hold_gain %.1f hold_skew %.1f after %.1f after_samples %llu", hg, hs, after,
                    static_cast<unsigned long long>(after_samples));
      std::printf(" min_pivot %.3g neg_pivots %llu permode_diff %.2g\n", pivot,
                  static_cast<unsigned long long>(neg), diff);
    }
  }
}

// full steps at one window per epoch on the tone of est_full_step_w20, the converter of the
// bit-exact closed loop at its seed, residuals after every update as that loop prints them
void run_step(uint64_t seed, int window, int floor_log2, int mask, double f0, int solver) {
  const Build b = kB8;
  AdcModel adc(b.num_ch, b.data_w, seed);
  adc.randomize(64.0, 0.03, 0.005);
  // trials: no skew or no offset in the converter
  for (int c = 0; c < b.num_ch; ++c) {
    if (std::getenv("JOINT_STEP_NOSKEW")) adc.channel(c).skew = 0.0;
    if (std::getenv("JOINT_STEP_NOOFF")) adc.channel(c).offset_lsb = 0.0;
    if (const char* g = std::getenv("JOINT_STEP_GSCALE")) adc.channel(c).gain *= std::atof(g);
  }
  adc.add_tone(f0, tone_amplitude(b.data_w), 0.3);
  adc.commit();
  const uint64_t total = uint64_t{1} << 26;
  std::vector<int16_t> codes(total + AdcModel::kLanes);
  int32_t word[AdcModel::kLanes];
  uint16_t ovr;
  for (uint64_t n = 0; n < codes.size(); n += AdcModel::kLanes) {
    adc.next_word(word, &ovr);
    for (int l = 0; l < AdcModel::kLanes; ++l) codes[n + l] = static_cast<int16_t>(word[l]);
  }
  jt::Config cfg = base_config();
  cfg.solver = solver;
  cfg.num_ch = b.num_ch;
  cfg.data_w = b.data_w;
  cfg.diff_taps = b.diff_taps;
  cfg.win_log2 = 20;
  cfg.kg = cfg.ks = cfg.kg_cold = cfg.ks_cold = 0;
  cfg.window = window;
  cfg.floor_log2 = floor_log2;
  cfg.mask = mask;
  cfg.trace = true;
  jt::JointLoop loop(cfg);
  const int nc = b.num_ch;
  const double d0 = sp::diff_response(b.diff_taps, f0);
  auto show = [&](const char* label) {
    double gm = 0.0, tm = 0.0, te = 0.0;
    std::vector<double> g(nc), t(nc);
    for (int c = 0; c < nc; ++c) {
      g[c] = (1.0 + adc.channel(c).gain) * (1.0 + loop.active().gain[c]);
      t[c] = adc.channel(c).skew - loop.active().skew[c];
      gm += g[c] / nc;
      tm += t[c] / nc;
    }
    double gx = 0.0, tx = 0.0;
    for (int c = 0; c < nc; ++c) {
      gx = std::max(gx, std::fabs(g[c] / gm - 1.0));
      tx = std::max(tx, std::fabs(t[c] - tm));
      te = std::max(te, std::fabs(adc.channel(c).skew - d0 * loop.active().skew[c] - tm));
    }
    std::printf("%s max gain residual %.0f ppm, max skew residual %.3f%% (at the tone, with H(w)/w %.4f: %.3f%%)\n",
                label, 1e6 * gx, 100 * tx, d0, 100 * te);
    std::printf("%s   gain_ppm", label);
    for (int c = 0; c < nc; ++c) std::printf(" %.0f", 1e6 * (g[c] / gm - 1.0));
    std::printf(" skew_e4");
    for (int c = 0; c < nc; ++c) std::printf(" %.1f", 1e4 * (t[c] - tm));
    std::printf("\n");
  };
  show("start");
  size_t shown = 0;
  const uint64_t win = loop.window_samples();
  std::vector<double> g_before(nc), t_before(nc);
  for (uint64_t s = 0; s + win <= total; s += win) {
    const sp::Coef before = loop.active();
    loop.run_window(codes);
    (void)before;
    while (shown < loop.traces().size()) {
      const jt::SolveTrace& tr = loop.traces()[shown++];
      std::printf("solve epoch %llu  estimate ge", static_cast<unsigned long long>(tr.epoch));
      for (int c = 0; c < nc; ++c) std::printf(" %.0f", 1e6 * tr.ge[c]);
      std::printf(" ppm  te");
      for (int c = 0; c < nc; ++c) std::printf(" %.1f", 1e4 * tr.te[c]);
      std::printf(" e-4\n");
      for (int k = 1; k <= nc / 2; ++k)
        std::printf("  mode %d a %.3g%+.3gj beta*512/(2pi) %.3g%+.3gj\n", k, tr.a[k].real(), tr.a[k].imag(),
                    tr.beta[k].real() * 512 / 6.283185307, tr.beta[k].imag() * 512 / 6.283185307);
    }
    char label[32];
    std::snprintf(label, sizeof label, "window %llu", static_cast<unsigned long long>(s / win + 1));
    show(label);
  }
}

// multiplies of the joint run with every relation of n_line lines present, and cycles on
// an array of four pipelined multipliers
void run_cost(int lobe, int row_latency, int multipliers) {
  const int budget[] = {960, 1920, 3840};
  int b = 0;
  for (int nc : {4, 8, 16}) {
    const int n = 2 * (nc - 1);
    // LDL^T by rows: t_k = L_ik d_k, d_i, a table-seeded reciprocal of two Newton steps,
    // then the column below the pivot
    long ldlt = 0;
    long ldlt_cycles = 0;
    for (int i = 0; i < n; ++i) {
      const long work = 2L * i + 5 + static_cast<long>(n - 1 - i) * (i + 1);
      ldlt += work;
      ldlt_cycles += std::max<long>((work + multipliers - 1) / multipliers, row_latency);
    }
    const long tri = static_cast<long>(n) * (n - 1) + n;
    const long dft = 4L * (nc / 2) * nc + nc;
    for (int lines = 2; lines <= 4; ++lines) {
      const int relations = lines * lines;
      const long products = static_cast<long>(relations) * (2 * lobe + 1);
      // r p, then times nu', nu and nu nu' for every mode k whose partner is not mode 0
      const long cross = products * (nc - 2) * 8 + products;
      const long total = cross + ldlt + tri + dft;
      const long cycles = (cross + multipliers - 1) / multipliers + ldlt_cycles +
                          (tri + dft + multipliers - 1) / multipliers + 2L * n;
      std::printf("cost num_ch %2d unknowns %2d lines %d relations %2d products %3ld: cross %6ld ldlt %5ld "
                  "triangular %4ld dft %4ld total %6ld multiplies, %5ld cycles on %d multipliers, budget %d\n",
                  nc, n, lines, relations, products, cross, ldlt, tri, dft, total, cycles, multipliers, budget[b]);
    }
    ++b;
  }
}

}  // namespace

int main(int argc, char** argv) {
  const std::string group = argc > 1 ? argv[1] : "shared";
  // cost and step take numbers only, so the settings of the other groups are dropped
  if ((group == "cost" || group == "step") && argc > 2 && !std::isdigit(static_cast<unsigned char>(argv[2][0])))
    argc = 2;
  if (group == "cost") {
    run_cost(argc > 2 ? std::atoi(argv[2]) : 4, argc > 3 ? std::atoi(argv[3]) : 24,
             argc > 4 ? std::atoi(argv[4]) : 4);
    return 0;
  }
  if (group == "step") {
    // seed, window (0 Blackman, 1 four-term Blackman-Harris), FLOOR_LOG2, MASK, tone, solver
    run_step(argc > 2 ? std::strtoull(argv[2], nullptr, 10) : 1, argc > 3 ? std::atoi(argv[3]) : 1,
             argc > 4 ? std::atoi(argv[4]) : 16, argc > 5 ? std::atoi(argv[5]) : 2,
             argc > 6 ? std::atof(argv[6]) : 0.054703, argc > 7 ? std::atoi(argv[7]) : jt::kPerMode);
    return 0;
  }
  const std::string set = argc > 2 ? argv[2] : "chosen";
  const int seeds = argc > 3 ? std::atoi(argv[3]) : 6;
  const int threads = std::min(3, argc > 4 ? std::atoi(argv[4]) : 3);
  const int kl = argc > 5 ? std::atoi(argv[5]) : 0;
  run_group(group, set, seeds, threads, kl);
  return 0;
}
