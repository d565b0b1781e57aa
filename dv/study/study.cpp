#include <algorithm>
#include <atomic>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <mutex>
#include <string>
#include <thread>
#include <vector>

#include "adc_model.h"
#include "tic_model_spectral.h"

using tic::AdcModel;
namespace sp = tic::spectral;

namespace {

constexpr uint64_t kRunSamples = uint64_t{1} << 24;
constexpr uint64_t kDriftSamples = uint64_t{1} << 25;
constexpr double kTonePhase = 0.7;
constexpr double kProbes[] = {0.02, 0.031, 0.077, 0.113, 0.171, 0.219, 0.283, 0.331, 0.389, 0.40};

struct Build {
  int num_ch;
  int data_w;
  int diff_taps;
};

struct Case {
  Build build;
  std::string group;
  double lo = 0.0;
  double hi = 0.0;
  double rms = 0.0;
  int tones = 0;
  double tone = 0.0;
  bool drift = false;
  uint64_t seed = 1;
};

struct Candidate {
  std::string name;
  sp::Config cfg;
};

struct Result {
  double band = -200.0;
  double wide = -200.0;
  double offset = -200.0;
  double drift = -200.0;
  sp::Counts counts;
};

bool blind(double f, int num_ch) {
  const double step = 1.0 / (2.0 * (num_ch < 8 ? 8 : num_ch));
  return std::fabs(f - std::round(f / step) * step) < 0.002;
}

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

// own spurs: the tone, or probes at the centre and both edges of a band
double band_image(const sp::Mismatch& truth, const sp::Coef& coef, const Case& k) {
  const Build& b = k.build;
  const double amp = tone_amplitude(b.data_w);
  if (k.tones == 0)
    return sp::tone_spur_dbfs(truth, coef, b.num_ch, b.diff_taps, k.tone, amp, kTonePhase);
  double worst = -200.0;
  for (double f : {k.lo, 0.5 * (k.lo + k.hi), k.hi})
    worst = std::max(worst, sp::image_dbfs(truth, coef, b.num_ch, b.diff_taps, f, amp));
  return worst;
}

double wide_image(const sp::Mismatch& truth, const sp::Coef& coef, const Build& b) {
  const double amp = tone_amplitude(b.data_w);
  double worst = -200.0;
  for (double f : kProbes)
    worst = std::max(worst, sp::image_dbfs(truth, coef, b.num_ch, b.diff_taps, f, amp));
  return worst;
}

// drift rates of use case 3, alternating over the channels
double skew_rate(int c) { return ((c % 2) ? -0.5 : 0.5) / AdcModel::kSamplePeriodPs / kDriftSamples; }
double gain_rate(int c) { return ((c % 2) ? 0.002 : -0.002) / kDriftSamples; }

std::vector<Result> run_case(const Case& k, const std::vector<Candidate>& cands) {
  const Build& b = k.build;
  AdcModel adc(b.num_ch, b.data_w, k.seed * 7919 + static_cast<uint64_t>(k.lo * 1e4 + k.tone * 1e6));
  adc.randomize(64.0, 0.03, 0.005);
  if (k.tones > 0)
    adc.add_noise_band(k.lo, k.hi, k.rms, k.tones);
  else
    adc.add_tone(k.tone, tone_amplitude(b.data_w), kTonePhase);
  sp::Mismatch start;
  truth_at(adc, b.num_ch, start);

  // one spare word past the end for the differentiator
  const uint64_t total = kRunSamples + (k.drift ? kDriftSamples : 0);
  std::vector<int16_t> codes(total + AdcModel::kLanes);
  std::string cache;
  const char* dir = std::getenv("STUDY_CACHE");
  if (dir != nullptr && *dir != '\0') {
    char name[256];
    std::snprintf(name, sizeof(name), "/%d-%d-%d-%s-%.5f-%.5f-%.6f-%llu.bin", b.num_ch, b.data_w,
                  b.diff_taps, k.group.c_str(), k.lo, k.hi, k.tone, static_cast<unsigned long long>(k.seed));
    cache = std::string(dir) + name;
  }
  bool cached = false;
  if (!cache.empty()) {
    if (FILE* f = std::fopen(cache.c_str(), "rb")) {
      cached = std::fread(codes.data(), sizeof(int16_t), codes.size(), f) == codes.size();
      std::fclose(f);
    }
  }
  int32_t word[AdcModel::kLanes];
  uint16_t ovr;
  for (uint64_t n = 0; !cached && n < codes.size(); n += AdcModel::kLanes) {
    if (k.drift && n == kRunSamples) {
      for (int c = 0; c < b.num_ch; ++c) {
        adc.channel(c).skew_rate = skew_rate(c);
        adc.channel(c).gain_rate = gain_rate(c);
      }
      adc.commit();
    }
    adc.next_word(word, &ovr);
    for (int l = 0; l < AdcModel::kLanes; ++l) codes[n + l] = static_cast<int16_t>(word[l]);
  }
  if (!cache.empty() && !cached) {
    if (FILE* f = std::fopen(cache.c_str(), "wb")) {
      std::fwrite(codes.data(), sizeof(int16_t), codes.size(), f);
      std::fclose(f);
    }
  }

  std::vector<Result> out;
  for (const auto& cand : cands) {
    sp::Config cfg = cand.cfg;
    cfg.num_ch = b.num_ch;
    cfg.data_w = b.data_w;
    cfg.diff_taps = b.diff_taps;
    sp::Loop loop(cfg);
    const uint64_t win = loop.window_samples();
    Result r;
    for (uint64_t s = 0; s + win <= kRunSamples; s += win) loop.run_window(codes);
    r.band = band_image(start, loop.active(), k);
    r.wide = wide_image(start, loop.active(), b);
    r.offset = sp::offset_dbfs(start, loop.active(), b.num_ch, b.data_w);
    if (k.drift) {
      // the mismatch at each window end against the set that corrected the window
      for (uint64_t s = kRunSamples; s + win <= total; s += win) {
        loop.run_window(codes);
        sp::Mismatch now = start;
        const double t = static_cast<double>(s + win - kRunSamples);
        for (int c = 0; c < b.num_ch; ++c) {
          now.skew[c] += skew_rate(c) * t;
          now.gain[c] += gain_rate(c) * t;
        }
        r.drift = std::max(r.drift, std::max(band_image(now, loop.active(), k),
                                             sp::offset_dbfs(now, loop.active(), b.num_ch, b.data_w)));
      }
    }
    r.counts = loop.counts();
    out.push_back(r);
  }
  return out;
}

std::vector<Case> grid(const std::vector<Build>& builds, const std::vector<uint64_t>& seeds) {
  std::vector<Case> cases;
  for (uint64_t seed : seeds) {
    for (const Build& b : builds) {
      Case base;
      base.build = b;
      base.seed = seed;
      const double wide[][2] = {{0.02, 0.40}, {0.02, 0.20}, {0.20, 0.40}, {0.10, 0.30}};
      for (const auto& band : wide) {
        Case c = base;
        c.group = "wide";
        c.lo = band[0];
        c.hi = band[1];
        c.rms = 0.2;
        c.tones = 128;
        cases.push_back(c);
      }
      const double widths[] = {1.0 / 16, 1.0 / 64, 1.0 / 256};
      const char* names[] = {"fs16", "fs64", "fs256"};
      const double centres[] = {0.05, 0.10, 0.20, 0.30, 0.37};
      for (int i = 0; i < 3; ++i) {
        for (double f : centres) {
          Case c = base;
          c.group = names[i];
          c.lo = std::max(0.005, f - widths[i] / 2);
          c.hi = f + widths[i] / 2;
          c.rms = 0.2;
          c.tones = 128;
          cases.push_back(c);
        }
      }
      std::vector<double> tones;
      uint64_t state = seed * 0x9E3779B97F4A7C15ull + static_cast<uint64_t>(b.num_ch * 100 + b.data_w);
      while (tones.size() < 4) {
        state = state * 6364136223846793005ull + 1442695040888963407ull;
        const double f = 0.02 + 0.38 * static_cast<double>(state >> 11) * 0x1.0p-53;
        if (!blind(f, b.num_ch)) tones.push_back(f);
      }
      if (b.num_ch == 8)
        for (double f : {1.0 / 16, 3.0 / 16, 5.0 / 16}) tones.push_back(f);
      if (b.num_ch == 16)
        for (int j = 1; j <= 11; j += 2) tones.push_back(j / 32.0);
      for (size_t i = 0; i < tones.size(); ++i) {
        Case c = base;
        c.group = i < 4 ? "tone" : "shared";
        c.tone = tones[i];
        cases.push_back(c);
      }
      Case drift = base;
      drift.group = "drift";
      drift.tone = 0.40;
      drift.drift = true;
      cases.push_back(drift);
      drift.group = "ndrift";
      drift.tone = 0.0;
      drift.lo = 0.02;
      drift.hi = 0.40;
      drift.rms = 0.2;
      drift.tones = 128;
      cases.push_back(drift);
    }
  }
  return cases;
}

// the values chosen at one block per 1,024 word slots
sp::Config chosen() {
  sp::Config c;
  c.mask = 2;
  c.floor_log2 = 16;
  c.hold_th = 1.0 / 64;
  c.mirror_hold = false;
  c.slot = 1024;
  c.est_log2 = 5;
  c.est_cold_log2 = 5;
  c.cold_epochs = 4;
  c.kg_cold = c.ks_cold = 0;
  c.kg = c.ks = 2;
  c.ko = 8;
  c.ko_ramp = true;
  c.window = sp::kBlackmanHarris;
  return c;
}

std::vector<Candidate> candidates(const std::string& set) {
  std::vector<Candidate> out;
  const sp::Config base = chosen();
  out.push_back({"chosen", base});
  auto add = [&](const std::string& name, const sp::Config& c) { out.push_back({name, c}); };
  sp::Config c;
  if (set == "chosen") return out;
  if (set == "compare") {
    // a hold on coherent mirror bins, the block rate of release 1.1 and the fixed offset step
    c = base;
    c.mirror_hold = true;
    add("mirror", c);
    c = base;
    c.slot = 2048;
    c.pass = 2040;
    c.form = 6000;
    add("slot2048", c);
    c = base;
    c.ko = 4;
    c.ko_ramp = false;
    add("ko4", c);
    return out;
  }
  if (set == "offset") {
    // the offset ramp against the fixed step of release 1.0
    c = base;
    c.ko = 4;
    c.ko_ramp = false;
    add("ko4", c);
    return out;
  }
  if (set == "window") {
    c = base;
    c.win_log2 = 16;
    add("win16", c);
    c.win_log2 = 20;
    add("win20", c);
    c = base;
    c.slot_phase = 0;
    add("phase0", c);
    return out;
  }
  if (set == "tracking" || set == "steps") {
    // against the chosen values: est, est_cold, cold epochs, cold step, tracking gain step,
    // tracking skew step
    const std::vector<std::vector<int>> plans =
        set == "tracking"
            ? std::vector<std::vector<int>>{{4, 4, 6, 0, 1, 1}, {5, 5, 4, 0, 1, 1}, {4, 4, 6, 0, 2, 2},
                                            {6, 5, 4, 0, 2, 2}}
            : std::vector<std::vector<int>>{{6, 5, 4, 0, 2, 2}, {5, 5, 6, 0, 2, 2}, {5, 5, 4, 0, 3, 3},
                                            {6, 6, 4, 0, 2, 2}, {5, 5, 4, 0, 2, 3}};
    for (const auto& p : plans) {
      c = base;
      c.est_log2 = p[0];
      c.est_cold_log2 = p[1];
      c.cold_epochs = p[2];
      c.kg_cold = c.ks_cold = p[3];
      c.kg = p[4];
      c.ks = p[5];
      add("e" + std::to_string(p[0]) + "c" + std::to_string(p[1]) + "n" + std::to_string(p[2]) + "k" +
              std::to_string(p[3]) + std::to_string(p[4]) + std::to_string(p[5]),
          c);
    }
    return out;
  }
  if (set == "beat") {
    // the reset values alone, with the capture offset, and with the beat image as well
    out.clear();
    c = base;
    c.est_log2 = c.est_cold_log2 = 4;
    c.cold_epochs = 6;
    c.kg = c.ks = 1;
    add("reset", c);
    c.jitter_log2 = 5;
    add("reset+j", c);
    c.beat = true;
    add("reset+jb", c);
    return out;
  }
  if (set == "taper") {
    c = base;
    c.window = sp::kBlackman;
    add("blackman", c);
    return out;
  }
  if (set == "spectral") {
    for (int m : {3, 4}) {
      c = base;
      c.mask = m;
      add("mask" + std::to_string(m), c);
    }
    for (int f : {12, 20}) {
      c = base;
      c.floor_log2 = f;
      add("floor" + std::to_string(f), c);
    }
    for (int h : {3, 4, 8}) {
      c = base;
      c.hold_th = std::ldexp(1.0, -h);
      add("hold" + std::to_string(h), c);
    }
    c = base;
    c.window = sp::kBlackman;
    add("blackman", c);
    c = base;
    c.mirror_mask = true;
    add("mirrormask", c);
    return out;
  }
  std::fprintf(stderr, "unknown set %s\n", set.c_str());
  std::exit(2);
}

}  // namespace

int main(int argc, char** argv) {
  const std::string set = argc > 1 ? argv[1] : "chosen";
  const int seeds_n = argc > 2 ? std::atoi(argv[2]) : 3;
  const int threads_n = argc > 3 ? std::atoi(argv[3]) : 4;
  std::vector<Build> builds = {{8, 12, 15}, {16, 14, 23}, {4, 10, 7}, {8, 10, 15}};
  builds.resize(argc > 4 ? std::atoi(argv[4]) : 3);
  std::vector<uint64_t> seeds;
  for (int s = 1; s <= seeds_n; ++s) seeds.push_back(static_cast<uint64_t>(s));
  const std::vector<Candidate> cands = candidates(set);
  std::vector<Case> cases = grid(builds, seeds);
  if (argc > 5 && std::strlen(argv[5]) > 0) {
    const std::string keep = std::string(",") + argv[5] + ",";
    std::vector<Case> kept;
    for (const Case& k : cases)
      if (keep.find("," + k.group + ",") != std::string::npos) kept.push_back(k);
    cases = kept;
  }

  // longest cases first
  std::stable_sort(cases.begin(), cases.end(), [](const Case& a, const Case& b) {
    return (a.drift ? 3 : 1) * (a.tones + 1) > (b.drift ? 3 : 1) * (b.tones + 1);
  });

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
      std::fprintf(stderr, "case %zu/%zu %d-%d-%d %s %.4f-%.4f tone %.4f seed %llu:", i + 1,
                   cases.size(), k.build.num_ch, k.build.data_w, k.build.diff_taps, k.group.c_str(),
                   k.lo, k.hi, k.tone, static_cast<unsigned long long>(k.seed));
      for (size_t j = 0; j < cands.size(); ++j)
        std::fprintf(stderr, " %s %.1f/%.1f", cands[j].name.c_str(),
                     k.drift ? results[i][j].drift : results[i][j].band, results[i][j].wide);
      std::fprintf(stderr, "\n");
    }
  };
  std::vector<std::thread> pool;
  for (int t = 0; t < threads_n; ++t) pool.emplace_back(worker);
  for (auto& t : pool) t.join();

  // every case, figure of its own spurs then the worst probe over the band
  std::printf("case build group lo hi tone seed");
  for (const auto& c : cands) std::printf(" %s:own %s:wide %s:offset", c.name.c_str(), c.name.c_str(), c.name.c_str());
  std::printf("\n");
  for (size_t i = 0; i < cases.size(); ++i) {
    const Case& k = cases[i];
    std::printf("case %d-%d-%d %s %.4f %.4f %.5f %llu", k.build.num_ch, k.build.data_w,
                k.build.diff_taps, k.group.c_str(), k.lo, k.hi, k.tone,
                static_cast<unsigned long long>(k.seed));
    for (const auto& r : results[i])
      std::printf(" %.1f %.1f %.1f", k.drift ? r.drift : r.band, r.wide, r.offset);
    std::printf("\n");
  }

  // worst per build and group: own spurs, probes over the band, offset
  const char* groups[] = {"wide", "fs16", "fs64", "fs256", "tone", "shared", "drift", "ndrift"};
  std::printf("\n%-10s %-6s", "build", "group");
  for (const auto& c : cands) std::printf(" %20s", c.name.c_str());
  std::printf("\n");
  std::vector<double> total(cands.size(), -200.0);
  for (const Build& b : builds) {
    for (const char* g : groups) {
      std::vector<double> own(cands.size(), -200.0);
      std::vector<double> wide(cands.size(), -200.0);
      std::vector<double> off(cands.size(), -200.0);
      bool any = false;
      for (size_t i = 0; i < cases.size(); ++i) {
        const Case& k = cases[i];
        if (k.build.num_ch != b.num_ch || k.build.data_w != b.data_w || k.group != g) continue;
        any = true;
        for (size_t j = 0; j < cands.size(); ++j) {
          const double v = k.drift ? results[i][j].drift : results[i][j].band;
          own[j] = std::max(own[j], v);
          wide[j] = std::max(wide[j], results[i][j].wide);
          off[j] = std::max(off[j], results[i][j].offset);
          total[j] = std::max(total[j], v);
        }
      }
      if (!any) continue;
      std::printf("%2d-%2d-%-4d %-6s", b.num_ch, b.data_w, b.diff_taps, g);
      for (size_t j = 0; j < cands.size(); ++j) std::printf(" %6.1f/%6.1f/%6.1f", own[j], wide[j], off[j]);
      std::printf("\n");
    }
  }
  std::printf("%-17s", "worst own");
  for (double v : total) std::printf(" %20.1f", v);
  std::printf("\n\n");

  // block accounting of the first case per build
  for (const Build& b : builds) {
    for (size_t i = 0; i < cases.size(); ++i) {
      const Case& k = cases[i];
      if (k.build.num_ch != b.num_ch || k.build.data_w != b.data_w || k.drift) continue;
      for (size_t j = 0; j < cands.size(); ++j) {
        const sp::Counts& n = results[i][j].counts;
        std::printf("blocks %d-%d %s: captured %llu paused %llu used %llu dropped %llu epochs %llu "
                    "updates %llu held modes %llu\n",
                    b.num_ch, b.data_w, cands[j].name.c_str(), (unsigned long long)n.captured,
                    (unsigned long long)n.paused, (unsigned long long)n.used,
                    (unsigned long long)n.dropped, (unsigned long long)n.epochs,
                    (unsigned long long)n.updates, (unsigned long long)n.held);
      }
      break;
    }
  }
  return 0;
}
