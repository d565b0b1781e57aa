#include <algorithm>
#include <atomic>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <mutex>
#include <string>
#include <thread>
#include <vector>

#include "adc_model.h"
#include "tic_model_whiten.h"

using tic::AdcModel;
namespace wh = tic::whiten;

namespace {

constexpr uint64_t kRunSamples = uint64_t{1} << 24;
constexpr uint64_t kDriftSamples = uint64_t{1} << 25;
constexpr double kProbes[] = {0.031, 0.077, 0.113, 0.171, 0.219, 0.283, 0.331, 0.389, 0.40};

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
  wh::Config cfg;
};

struct Result {
  double spur = -200.0;
  double image = -200.0;
  double offset = -200.0;
  double drift = -200.0;
  wh::Extremes ext;
};

bool blind(double f, int num_ch) {
  const double step = 1.0 / (2.0 * (num_ch < 8 ? 8 : num_ch));
  return std::fabs(f - std::round(f / step) * step) < 0.002;
}

double tone_amplitude(int data_w) {
  const double fs = std::ldexp(1.0, data_w - 1);
  return std::min(std::pow(10.0, -1.0 / 20.0), (fs - 64.0 - 4.0) / 1.03 / fs);
}

void truth_at(const AdcModel& adc, int num_ch, wh::Mismatch& m) {
  for (int c = 0; c < num_ch; ++c) {
    m.offset[c] = adc.channel(c).offset_lsb;
    m.gain[c] = adc.channel(c).gain;
    m.skew[c] = adc.channel(c).skew;
  }
}

double worst_image(const wh::Mismatch& truth, const wh::Coef& coef, const Build& b, double tone) {
  const double amp = tone_amplitude(b.data_w);
  double worst = -200.0;
  for (double f : kProbes)
    worst = std::max(worst, wh::image_dbfs(truth, coef, b.num_ch, b.diff_taps, f, amp));
  if (tone > 0.0)
    worst = std::max(worst, wh::image_dbfs(truth, coef, b.num_ch, b.diff_taps, tone, amp));
  return worst;
}

std::vector<Result> run_case(const Case& k, const std::vector<Candidate>& cands) {
  const Build& b = k.build;
  AdcModel adc(b.num_ch, b.data_w, k.seed * 7919 + static_cast<uint64_t>(k.lo * 1e4 + k.tone * 1e6));
  adc.randomize(64.0, 0.03, 0.005);
  if (k.tones > 0)
    adc.add_noise_band(k.lo, k.hi, k.rms, k.tones);
  else
    adc.add_tone(k.tone, tone_amplitude(b.data_w), 0.7);
  wh::Mismatch start;
  truth_at(adc, b.num_ch, start);

  // drift rates as in the use-case test, alternating over the channels
  const uint64_t total = kRunSamples + (k.drift ? kDriftSamples : 0);
  std::vector<int16_t> codes(total);
  int32_t word[AdcModel::kLanes];
  uint16_t ovr;
  for (uint64_t n = 0; n < total; n += AdcModel::kLanes) {
    if (k.drift && n == kRunSamples) {
      for (int c = 0; c < b.num_ch; ++c) {
        const double sign = (c % 2) ? -1.0 : 1.0;
        adc.channel(c).skew_rate = sign * 0.5 / AdcModel::kSamplePeriodPs / kDriftSamples;
        adc.channel(c).gain_rate = -sign * 0.002 / kDriftSamples;
      }
      adc.commit();
    }
    adc.next_word(word, &ovr);
    for (int l = 0; l < AdcModel::kLanes; ++l) codes[n + l] = static_cast<int16_t>(word[l]);
  }

  std::vector<Result> out;
  for (const auto& cand : cands) {
    wh::Config cfg = cand.cfg;
    cfg.num_ch = b.num_ch;
    cfg.data_w = b.data_w;
    cfg.diff_taps = b.diff_taps;
    wh::Loop loop(cfg);
    const uint64_t win = static_cast<uint64_t>(b.num_ch) << cfg.win_log2;
    Result r;
    for (uint64_t s = 0; s + win <= kRunSamples; s += win) loop.run_window(codes, s);
    r.image = worst_image(start, loop.active(), b, k.tone);
    r.offset = wh::offset_dbfs(start, loop.active(), b.num_ch, b.data_w);
    r.spur = std::max(r.image, r.offset);
    if (k.drift) {
      for (uint64_t s = kRunSamples; s + win <= total; s += win) {
        loop.run_window(codes, s);
        // the mismatch at the window's end against the set that corrected it
        wh::Mismatch now = start;
        const double t = static_cast<double>(s + win - kRunSamples);
        for (int c = 0; c < b.num_ch; ++c) {
          const double sign = (c % 2) ? -1.0 : 1.0;
          now.skew[c] += sign * 0.5 / AdcModel::kSamplePeriodPs * t / kDriftSamples;
          now.gain[c] += -sign * 0.002 * t / kDriftSamples;
        }
        const double amp = tone_amplitude(b.data_w);
        r.drift = std::max(r.drift, std::max(wh::image_dbfs(now, loop.active(), b.num_ch,
                                                             b.diff_taps, k.tone, amp),
                                             wh::offset_dbfs(now, loop.active(), b.num_ch, b.data_w)));
      }
    }
    r.ext = loop.extremes();
    out.push_back(r);
  }
  return out;
}

std::vector<Case> grid(const std::vector<Build>& builds, const std::vector<uint64_t>& seeds,
                       bool drift) {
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
      Case cold = base;
      cold.group = "cold";
      cold.lo = 0.02;
      cold.hi = 0.40;
      cold.rms = 0.25;
      cold.tones = 200;
      cases.push_back(cold);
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
        c.group = i < 4 ? "tone" : "grid";
        c.tone = tones[i];
        cases.push_back(c);
      }
      if (drift && b.num_ch == 8 && b.data_w == 12) {
        Case c = base;
        c.group = "drift";
        c.tone = tones[0];
        c.drift = true;
        cases.push_back(c);
      }
    }
  }
  return cases;
}

wh::Config global_whitened() {
  wh::Config c;
  c.probe_lanes = 4;
  c.load = 3;
  c.kg_cold = 2;
  c.ks_cold = 2;
  c.cold_windows = 64;
  c.kg = 5;
  c.ks = 5;
  c.norm = wh::kNormGlobal;
  return c;
}

wh::Config first_release() {
  wh::Config c;
  c.norm = wh::kNormOld;
  c.fit = false;
  c.cold_windows = 0;
  c.kg = 4;
  c.ks = 4;
  return c;
}

wh::Config gauss_newton(int source, int load, int cold, int step) {
  wh::Config c = global_whitened();
  c.norm = wh::kNormGn;
  c.lag_source = source;
  c.load = load;
  c.kg_cold = c.ks_cold = cold;
  c.kg = c.ks = step;
  return c;
}

wh::Config without_d_term(wh::Config c) {
  c.d_term = false;
  return c;
}

std::vector<Candidate> candidates(const std::string& set) {
  std::vector<Candidate> out;
  const wh::Config base = global_whitened();
  if (set == "compare") {
    out.push_back({"release", first_release()});
    out.push_back({"global", base});
    out.push_back({"gn_taps", gauss_newton(wh::kLagTaps, 4, 2, 5)});
    out.push_back({"gn_diff", gauss_newton(wh::kLagDiff, 4, 2, 5)});
    out.push_back({"gn_exact", gauss_newton(wh::kLagExact, 4, 2, 5)});
    out.push_back({"taps_L6", gauss_newton(wh::kLagTaps, 6, 2, 5)});
    out.push_back({"taps_L8a", gauss_newton(wh::kLagTaps, 8, 2, 5)});
    out.back().cfg.r_avg = 2;
    out.push_back({"taps_s6", gauss_newton(wh::kLagTaps, 4, 2, 6)});
    return out;
  }
  if (set == "gn") {
    // steps, schedule and the gain error in d, taps route at LOAD 4
    out.push_back({"global", base});
    out.push_back({"global_s7", base});
    out.back().cfg.kg = out.back().cfg.ks = 7;
    out.push_back({"taps", gauss_newton(wh::kLagTaps, 4, 2, 5)});
    out.push_back({"taps_s7", gauss_newton(wh::kLagTaps, 4, 2, 7)});
    out.push_back({"taps_c3s7", gauss_newton(wh::kLagTaps, 4, 3, 7)});
    out.back().cfg.cold_windows = 128;
    out.push_back({"taps_nod", gauss_newton(wh::kLagTaps, 4, 2, 5)});
    out.back().cfg.d_term = false;
    out.push_back({"taps_f2", gauss_newton(wh::kLagTaps, 4, 2, 5)});
    out.back().cfg.floor_log2 = 2;
    return out;
  }
  out.push_back({"global", base});
  auto add = [&](const std::string& name, int lanes, int load, int step, int norm) {
    wh::Config c = base;
    c.probe_lanes = lanes;
    c.load = load;
    c.kg = step;
    c.ks = step;
    c.norm = norm;
    out.push_back({name, c});
  };
  add("load4", 4, 4, 5, wh::kNormGlobal);
  if (set == "global") return out;

  // alternatives, one change each
  add("P2", 2, 3, 5, wh::kNormGlobal);
  add("P8", 8, 3, 5, wh::kNormGlobal);
  add("load2", 4, 2, 5, wh::kNormGlobal);
  add("load6", 4, 6, 5, wh::kNormGlobal);
  add("load10", 4, 10, 5, wh::kNormGlobal);
  add("step4", 4, 3, 4, wh::kNormGlobal);
  add("step6", 4, 3, 6, wh::kNormGlobal);
  add("normD", 4, 3, 5, wh::kNormGlobalD);
  add("mode", 4, 3, 5, wh::kNormMode);
  add("wreset", 4, 3, 5, wh::kNormGlobal);
  out.back().cfg.reset_update = true;
  return out;
}

// response of the normalised estimates to a 10^-3 gain or skew pattern of one
// spatial mode, open loop, at (8, 12, 15)
void sensitivity(double lo, double hi, int load, const wh::Config& model, const char* name) {
  const int nc = 8;
  const double pi = 3.14159265358979323846;
  std::printf("%s, band %.3f to %.3f fs, LOAD %d\n", name, lo, hi, load);
  AdcModel adc(nc, 12, 5);
  adc.zero_mismatch();
  adc.add_noise_band(lo, hi, 0.2, 128);
  const uint64_t total = uint64_t{1} << 21;
  std::vector<int16_t> codes(total);
  int32_t word[AdcModel::kLanes];
  uint16_t ovr;
  for (uint64_t n = 0; n < total; n += AdcModel::kLanes) {
    adc.next_word(word, &ovr);
    for (int l = 0; l < AdcModel::kLanes; ++l) codes[n + l] = static_cast<int16_t>(word[l]);
  }
  wh::Config cfg = model;
  cfg.load = load;
  cfg.ko = 40;
  cfg.kg_cold = cfg.ks_cold = cfg.kg = cfg.ks = 40;
  const uint64_t win = static_cast<uint64_t>(nc) << cfg.win_log2;

  for (int k = 1; k <= nc / 2; ++k) {
    // type 2 is the reference without error, subtracted to remove the signal's own scatter
    std::complex<double> m[2][3];
    for (int type = 0; type < 3; ++type) {
      // the error is made by the correction, so d carries the gain error only
      wh::Coef inject;
      for (int c = 0; c < nc; ++c) {
        const double p = 1e-3 * std::cos(2.0 * pi * k * c / nc);
        if (type == 0) inject.gain[c] = p;
        if (type == 1) inject.skew[c] = -p;
      }
      wh::Loop loop(cfg);
      loop.set_coef(inject);
      std::complex<double> gain = 0.0;
      std::complex<double> skew = 0.0;
      int count = 0;
      const double scale = 2 * k == nc ? 1.0 / nc : 2.0 / nc;
      for (uint64_t s = 0; s + win <= total; s += win) {
        loop.run_window(codes, s);
        if (s / win < 4) continue;
        for (int c = 0; c < nc; ++c) {
          const std::complex<double> rot = std::polar(scale, -2.0 * pi * k * c / nc);
          gain += loop.gain_estimate()[c] * rot;
          skew += loop.skew_estimate()[c] * rot;
        }
        ++count;
      }
      m[0][type] = gain / (count * 1e-3);
      m[1][type] = skew / (count * 1e-3);
    }
    for (int i = 0; i < 2; ++i)
      for (int j = 0; j < 2; ++j) m[i][j] -= m[i][2];

    // eigenvalues of the 2 x 2 response
    const std::complex<double> tr = m[0][0] + m[1][1];
    const std::complex<double> det = m[0][0] * m[1][1] - m[0][1] * m[1][0];
    const std::complex<double> root = std::sqrt(tr * tr - 4.0 * det);
    std::printf("mode %d  gg %+.3f  gs %+.3f%+.3fj  sg %+.3f%+.3fj  ss %+.3f  eigen %.3f %.3f\n", k,
                m[0][0].real(), m[0][1].real(), m[0][1].imag(), m[1][0].real(), m[1][0].imag(),
                m[1][1].real(), std::abs((tr + root) / 2.0), std::abs((tr - root) / 2.0));
  }
}

}  // namespace

int main(int argc, char** argv) {
  const std::string set = argc > 1 ? argv[1] : "compare";
  if (set == "sens") {
    const std::pair<const char*, wh::Config> models[] = {
        {"global", global_whitened()},
        {"gn_taps", gauss_newton(wh::kLagTaps, 4, 2, 5)},
        {"gn_diff", gauss_newton(wh::kLagDiff, 4, 2, 5)},
        {"gn_exact", gauss_newton(wh::kLagExact, 4, 2, 5)},
        {"gn_nod", without_d_term(gauss_newton(wh::kLagTaps, 4, 2, 5))}};
    const std::string only = argc > 2 ? argv[2] : "";
    for (const auto& m : models) {
      if (!only.empty() && only != m.first) continue;
      sensitivity(0.02, 0.40, 3, m.second, m.first);
      sensitivity(0.02, 0.40, 10, m.second, m.first);
      sensitivity(0.3387, 0.4012, 3, m.second, m.first);
    }
    return 0;
  }
  const int seeds_n = argc > 2 ? std::atoi(argv[2]) : 3;
  const int threads_n = argc > 3 ? std::atoi(argv[3]) : 2;
  std::vector<Build> builds = {{8, 12, 15}, {16, 14, 23}, {4, 10, 7}, {8, 10, 15}};
  if (argc > 4) builds.resize(std::atoi(argv[4]));
  std::vector<uint64_t> seeds;
  for (int s = 1; s <= seeds_n; ++s) seeds.push_back(static_cast<uint64_t>(s));
  const std::vector<Candidate> cands = candidates(set);
  std::vector<Case> cases = grid(builds, seeds, true);
  if (argc > 5) {
    const std::string keep = std::string(",") + argv[5] + ",";
    std::vector<Case> kept;
    for (const Case& k : cases)
      if (keep.find("," + k.group + ",") != std::string::npos) kept.push_back(k);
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
      std::fprintf(stderr, "case %zu/%zu %d-%d-%d %s %.4f-%.4f tone %.4f seed %llu:", i + 1,
                   cases.size(), k.build.num_ch, k.build.data_w, k.build.diff_taps, k.group.c_str(),
                   k.lo, k.hi, k.tone, static_cast<unsigned long long>(k.seed));
      for (size_t j = 0; j < cands.size(); ++j)
        std::fprintf(stderr, " %s %.1f", cands[j].name.c_str(),
                     k.drift ? results[i][j].drift : results[i][j].image);
      std::fprintf(stderr, "\n");
    }
  };
  std::vector<std::thread> pool;
  for (int t = 0; t < threads_n; ++t) pool.emplace_back(worker);
  for (auto& t : pool) t.join();

  // worst per build and group
  const char* groups[] = {"wide", "cold", "fs16", "fs64", "fs256", "tone", "grid", "drift"};
  std::printf("%-10s %-6s", "build", "group");
  for (const auto& c : cands) std::printf(" %8s", c.name.c_str());
  std::printf("\n");
  for (const Build& b : builds) {
    for (const char* g : groups) {
      std::vector<double> worst(cands.size(), -200.0);
      bool any = false;
      for (size_t i = 0; i < cases.size(); ++i) {
        const Case& k = cases[i];
        if (k.build.num_ch != b.num_ch || k.build.data_w != b.data_w || k.group != g) continue;
        any = true;
        for (size_t j = 0; j < cands.size(); ++j)
          worst[j] = std::max(worst[j], k.drift ? results[i][j].drift : results[i][j].image);
      }
      if (!any) continue;
      double off = -200.0;
      for (size_t i = 0; i < cases.size(); ++i) {
        const Case& k = cases[i];
        if (k.build.num_ch == b.num_ch && k.build.data_w == b.data_w && k.group == g)
          off = std::max(off, results[i][0].offset);
      }
      std::printf("%2d-%2d-%-4d %-6s", b.num_ch, b.data_w, b.diff_taps, g);
      for (double v : worst) std::printf(" %8.1f", v);
      std::printf("   offset %6.1f\n", off);
    }
  }

  // datapath ranges of the first candidate
  wh::Extremes e;
  for (const auto& r : results) {
    e.v = std::max(e.v, r[0].ext.v);
    e.v_int = std::max(e.v_int, r[0].ext.v_int);
    e.gy = std::max(e.gy, r[0].ext.gy);
    e.gd = std::max(e.gd, r[0].ext.gd);
    e.r = std::max(e.r, r[0].ext.r);
    e.d = std::max(e.d, r[0].ext.d);
  }
  std::printf("%s: max |v| %.0f s units (%.1f bits with 18-bit taps), |s v| 2^%.2f, |d v| 2^%.2f, "
              "|s s| 2^%.2f, |d| %.0f\n",
              cands[0].name.c_str(), e.v, std::log2(e.v_int), std::log2(e.gy), std::log2(e.gd),
              std::log2(e.r), e.d);
  return 0;
}
