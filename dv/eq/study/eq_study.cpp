#include <algorithm>
#include <atomic>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <mutex>
#include <string>
#include <thread>
#include <vector>

#include "adc_model.h"
#include "eq_model.h"

using tic::AdcModel;
namespace eq = tic::eq;
using eq::cplx;

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr uint64_t kRun = uint64_t{1} << 25;
constexpr uint64_t kHoldRun = uint64_t{1} << 24;
constexpr double kProbeAmp = 0.8912509381337456;  // -1 dBFS
constexpr double kNoiseRms = 0.2;
constexpr int kNoiseTones = 128;

struct Build {
  int num_ch;
  int in_w;
  int shapes;
  int taps;
};

struct Case {
  Build build;
  std::string group;
  double pole = 1.0;
  double lo = 0.02;
  double hi = 0.40;
  double spread = 0.02;
  bool engine = false;
  std::string hold;  // tone, tones, silence, overrange
  uint64_t seed = 1;
};

struct Candidate {
  std::string name;
  eq::Settings s;
};

struct Result {
  double at24 = -200.0;
  double at25 = -200.0;
  double quant = -200.0;
  double move = 0.0;  // hold: largest move in percent of the order's range
  double again = -200.0;
  double fixed = -200.0;  // noiseless fixed point from the final set, with STUDY_FP
  eq::Stats stats;
};

std::mutex print_lock;

uint64_t case_seed(const Case& k) {
  return k.seed * 7919 + static_cast<uint64_t>(k.lo * 1e4) * 31 + static_cast<uint64_t>(k.pole * 100);
}

int converter_width(const Case& k) {
  if (!k.engine) return k.build.in_w;
  return k.build.num_ch == 16 ? 14 : 12;
}

int engine_taps(const Case& k) { return k.build.num_ch == 16 ? 23 : 15; }

AdcModel make_adc(const Case& k) {
  AdcModel adc(k.build.num_ch, converter_width(k), case_seed(k));
  adc.set_front_end(k.pole);
  adc.randomize(0.0, 0.03, 0.005);
  adc.randomize_bandwidth(k.spread);
  adc.add_noise_band(k.lo, k.hi, kNoiseRms, kNoiseTones);
  return adc;
}

// the converter's channel responses at f, gain and skew included
void truth(const AdcModel& adc, double f, cplx* h) {
  for (int m = 0; m < adc.num_ch(); ++m) {
    const auto& ch = adc.channel(m);
    h[m] = (1.0 + ch.gain) * adc.front_end_response(m, f) * std::polar(1.0, 2.0 * kPi * f * ch.skew);
  }
}

std::vector<double> probes(double lo, double hi) {
  std::vector<double> out;
  for (int i = 0; i <= 8; ++i) out.push_back(lo + (hi - lo) * i / 8.0);
  return out;
}

double spur(const AdcModel& adc, const eq::Engine& engine, const eq::Basis& b, const eq::Coefs& c,
            double lo, double hi) {
  double worst = -200.0;
  for (double f : probes(lo, hi)) {
    cplx h[eq::kMaxCh];
    cplx e[eq::kMaxCh];
    cplx y[eq::kMaxCh];
    truth(adc, f, h);
    eq::engine_stage(engine, adc.num_ch(), f, h, e);
    eq::eq_stage(b, c, f, e, y);
    worst = std::max(worst, eq::image_dbfs(adc.num_ch(), y, kProbeAmp));
  }
  return worst;
}

// gain and skew of an engine fitted to its own output over the band, by Gauss-Newton
eq::Engine fit_engine(const AdcModel& adc, const Case& k) {
  eq::Engine e;
  e.on = true;
  e.data_w = converter_width(k);
  e.diff_taps = engine_taps(k);
  const int nc = adc.num_ch();
  const int np = 2 * nc;
  std::vector<double> grid;
  for (int i = 0; i < 64; ++i) grid.push_back(k.lo + (k.hi - k.lo) * (i + 0.5) / 64);
  auto residual = [&](const eq::Engine& en, std::vector<double>& r) {
    r.clear();
    for (double f : grid) {
      cplx h[eq::kMaxCh];
      cplx y[eq::kMaxCh];
      truth(adc, f, h);
      eq::engine_stage(en, nc, f, h, y);
      cplx mean = 0.0;
      for (int m = 0; m < nc; ++m) mean += y[m];
      for (int m = 0; m < nc; ++m) {
        const cplx d = y[m] / (mean / double(nc)) - 1.0;
        r.push_back(d.real());
        r.push_back(d.imag());
      }
    }
  };
  for (int iter = 0; iter < 6; ++iter) {
    std::vector<double> r0;
    residual(e, r0);
    std::vector<std::vector<double>> jac(np);
    for (int j = 0; j < np; ++j) {
      eq::Engine t = e;
      const double step = 1e-6;
      if (j < nc)
        t.gain[j] += step;
      else
        t.skew[j - nc] += step;
      std::vector<double> r1;
      residual(t, r1);
      jac[j].resize(r0.size());
      for (size_t i = 0; i < r0.size(); ++i) jac[j][i] = (r1[i] - r0[i]) / step;
    }
    std::vector<std::vector<double>> a(np, std::vector<double>(np + 1, 0.0));
    for (int i = 0; i < np; ++i) {
      for (int j = 0; j < np; ++j)
        for (size_t n = 0; n < r0.size(); ++n) a[i][j] += jac[i][n] * jac[j][n];
      for (size_t n = 0; n < r0.size(); ++n) a[i][np] -= jac[i][n] * r0[n];
      a[i][i] += 1e-9 * (a[i][i] + 1e-12);
    }
    for (int i = 0; i < np; ++i) {
      int piv = i;
      for (int j = i + 1; j < np; ++j)
        if (std::fabs(a[j][i]) > std::fabs(a[piv][i])) piv = j;
      std::swap(a[i], a[piv]);
      for (int j = i + 1; j < np; ++j) {
        const double f = a[j][i] / a[i][i];
        for (int c = i; c <= np; ++c) a[j][c] -= f * a[i][c];
      }
    }
    std::vector<double> x(np);
    for (int i = np - 1; i >= 0; --i) {
      double v = a[i][np];
      for (int j = i + 1; j < np; ++j) v -= a[i][j] * x[j];
      x[i] = v / a[i][i];
    }
    double mg = 0.0;
    double mt = 0.0;
    for (int m = 0; m < nc; ++m) {
      e.gain[m] += x[m];
      e.skew[m] += x[m + nc];
      mg += e.gain[m];
      mt += e.skew[m];
    }
    for (int m = 0; m < nc; ++m) {
      e.gain[m] -= mg / nc;
      e.skew[m] -= mt / nc;
    }
  }
  return e;
}

// the best real coefficients for the converter over the band, by Gauss-Newton on the exact stage
eq::Coefs fit_eq(const AdcModel& adc, const eq::Engine& engine, const eq::Basis& b, double lo, double hi) {
  const int nc = adc.num_ch();
  const int np = nc * b.orders;
  eq::Coefs c;
  std::vector<double> grid;
  for (int i = 0; i < 64; ++i) grid.push_back(lo + (hi - lo) * (i + 0.5) / 64);
  auto residual = [&](const eq::Coefs& cc, std::vector<double>& r) {
    r.clear();
    for (double f : grid) {
      cplx h[eq::kMaxCh];
      cplx e[eq::kMaxCh];
      cplx y[eq::kMaxCh];
      truth(adc, f, h);
      eq::engine_stage(engine, nc, f, h, e);
      eq::eq_stage(b, cc, f, e, y);
      cplx mean = 0.0;
      for (int m = 0; m < nc; ++m) mean += y[m];
      for (int m = 0; m < nc; ++m) {
        const cplx d = y[m] / (mean / double(nc)) - 1.0;
        r.push_back(d.real());
        r.push_back(d.imag());
      }
    }
  };
  for (int iter = 0; iter < 4; ++iter) {
    std::vector<double> r0;
    residual(c, r0);
    std::vector<std::vector<double>> jac(np);
    for (int j = 0; j < np; ++j) {
      eq::Coefs t = c;
      t.c[j / b.orders][j % b.orders] += 1e-6;
      std::vector<double> r1;
      residual(t, r1);
      jac[j].resize(r0.size());
      for (size_t i = 0; i < r0.size(); ++i) jac[j][i] = (r1[i] - r0[i]) / 1e-6;
    }
    std::vector<std::vector<double>> a(np, std::vector<double>(np + 1, 0.0));
    for (int i = 0; i < np; ++i) {
      for (int j = 0; j < np; ++j)
        for (size_t n = 0; n < r0.size(); ++n) a[i][j] += jac[i][n] * jac[j][n];
      for (size_t n = 0; n < r0.size(); ++n) a[i][np] -= jac[i][n] * r0[n];
    }
    // the block removes the mean of every order, so the fit is held to zero means
    double big = 0.0;
    for (int i = 0; i < np; ++i) big = std::max(big, a[i][i]);
    for (int i = 0; i < np; ++i)
      for (int j = 0; j < np; ++j)
        if (i % b.orders == j % b.orders) a[i][j] += big / nc;
    for (int i = 0; i < np; ++i) a[i][i] += 1e-12 * a[i][i];
    for (int i = 0; i < np; ++i) {
      int piv = i;
      for (int j = i + 1; j < np; ++j)
        if (std::fabs(a[j][i]) > std::fabs(a[piv][i])) piv = j;
      std::swap(a[i], a[piv]);
      for (int j = i + 1; j < np; ++j) {
        const double f = a[j][i] / a[i][i];
        for (int col = i; col <= np; ++col) a[j][col] -= f * a[i][col];
      }
    }
    std::vector<double> x(np);
    for (int i = np - 1; i >= 0; --i) {
      double v = a[i][np];
      for (int j = i + 1; j < np; ++j) v -= a[i][j] * x[j];
      x[i] = v / a[i][i];
    }
    for (int j = 0; j < np; ++j) c.c[j / b.orders][j % b.orders] += x[j];
  }
  return c;
}

// signal phases of a run, each a number of samples and a change of the converter's input
struct Phase {
  uint64_t samples;
  std::function<void(AdcModel&)> set;
};

std::vector<Phase> schedule(const Case& k) {
  std::vector<Phase> out;
  if (k.hold.empty()) {
    out.push_back({kRun, [](AdcModel&) {}});
    return out;
  }
  const Case c = k;
  auto noise = [c](AdcModel& adc) {
    adc.clear_signal();
    adc.add_noise_band(c.lo, c.hi, kNoiseRms, kNoiseTones);
  };
  out.push_back({kRun, [](AdcModel&) {}});
  if (k.hold == "tone") {
    out.push_back({kHoldRun, [](AdcModel& adc) {
                     adc.clear_signal();
                     adc.add_tone(0.1373, kProbeAmp, 0.3);
                   }});
  } else if (k.hold == "tones") {
    out.push_back({kHoldRun, [](AdcModel& adc) {
                     adc.clear_signal();
                     adc.add_tone(0.0917, 0.5 * kProbeAmp, 0.3);
                     adc.add_tone(0.3121, 0.5 * kProbeAmp, 1.1);
                   }});
  } else if (k.hold == "silence") {
    out.push_back({kHoldRun, [](AdcModel& adc) { adc.clear_signal(); }});
  } else if (k.hold == "overrange") {
    // noise with a clipping tone for 4,096 of every 65,536 samples, each burst over a capture
    for (int burst = 0; burst < 256; ++burst) {
      out.push_back({4096, [c](AdcModel& adc) {
                       adc.clear_signal();
                       adc.add_noise_band(c.lo, c.hi, kNoiseRms, kNoiseTones);
                       adc.add_tone(0.2113, 1.3, 0.0);
                     }});
      out.push_back({61440, noise});
    }
  }
  out.push_back({kRun, noise});
  return out;
}

uint64_t total_samples(const std::vector<Phase>& ph) {
  uint64_t n = 0;
  for (const auto& p : ph) n += p.samples;
  return n;
}

std::string cache_name(const Case& k) {
  char name[256];
  std::snprintf(name, sizeof(name), "/b-%d-%d-%d-%d-%s-%s-%.2f-%.3f-%.3f-%.3f-%d-%llu.bin", k.build.num_ch,
                k.build.in_w, k.build.shapes, k.build.taps, k.group.c_str(), k.hold.c_str(), k.pole, k.lo,
                k.hi, k.spread, k.engine ? 1 : 0, static_cast<unsigned long long>(k.seed));
  return name;
}

std::vector<eq::Capture> captures(const Case& k, AdcModel adc) {
  const std::vector<Phase> ph = schedule(k);
  const uint64_t total = total_samples(ph);
  const uint64_t slots = total / eq::kSlotSamples;
  std::vector<eq::Capture> caps(slots);
  std::string path;
  if (const char* dir = std::getenv("STUDY_CACHE"); dir != nullptr && *dir != '\0') path = dir + cache_name(k);
  if (!path.empty()) {
    if (FILE* f = std::fopen(path.c_str(), "rb")) {
      const bool ok = std::fread(caps.data(), sizeof(eq::Capture), caps.size(), f) == caps.size();
      std::fclose(f);
      if (ok) return caps;
    }
  }
  // only the samples around each capture, from the converter's exact analogue value, its thermal
  // noise of 0.5 lsb rms, rounding and clipping
  const double top = std::ldexp(1.0, adc.data_w() - 1) - 1.0;
  const double bottom = -std::ldexp(1.0, adc.data_w() - 1);
  uint64_t start = 0;
  for (const auto& p : ph) {
    p.set(adc);
    const uint64_t end = start + p.samples;
    for (uint64_t slot = start / eq::kSlotSamples; slot < slots && slot * eq::kSlotSamples < end + eq::kMargin;
         ++slot) {
      const int64_t first = static_cast<int64_t>(slot * eq::kSlotSamples) - eq::kMargin;
      const int64_t lo = std::max(first, static_cast<int64_t>(start));
      const int64_t hi = std::min(first + eq::kSegment, static_cast<int64_t>(end));
      if (hi <= lo) continue;
      double analog[eq::kSegment];
      adc.analog_block(static_cast<uint64_t>(lo), static_cast<int>(hi - lo), analog);
      for (int64_t sample = lo; sample < hi; ++sample) {
        const int at = static_cast<int>(sample - first);
        const double v = std::nearbyint(analog[sample - lo] + 0.5 * adc.gaussian());
        const bool clipped = v > top || v < bottom;
        caps[slot].code[at] = static_cast<int16_t>(std::clamp(v, bottom, top));
        if (clipped && at >= eq::kMargin && at < eq::kMargin + eq::kBlock) caps[slot].ovr = true;
      }
    }
    start = end;
  }
  if (!path.empty())
    if (FILE* f = std::fopen(path.c_str(), "wb")) {
      std::fwrite(caps.data(), sizeof(eq::Capture), caps.size(), f);
      std::fclose(f);
    }
  return caps;
}

double quant_spur(const eq::Basis& b, const eq::Coefs& state) {
  eq::Coefs d;
  for (int m = 0; m < b.num_ch; ++m)
    for (int p = 0; p < b.orders; ++p)
      d.c[m][p] = std::round(state.c[m][p] / eq::kCoefLsb) * eq::kCoefLsb - state.c[m][p];
  double worst = -200.0;
  for (double f : probes(0.02, 0.40)) {
    cplx h[eq::kMaxCh];
    cplx y[eq::kMaxCh];
    for (int m = 0; m < b.num_ch; ++m) h[m] = 1.0;
    eq::eq_stage(b, d, f, h, y);
    worst = std::max(worst, eq::image_dbfs(b.num_ch, y, kProbeAmp));
  }
  return worst;
}

std::vector<Result> run_case(const Case& k, const std::vector<Candidate>& cands) {
  const AdcModel adc = make_adc(k);
  const std::vector<eq::Capture> caps = captures(k, adc);
  const eq::Basis basis(k.build.num_ch, k.build.shapes, k.build.taps, std::getenv("STUDY_IDEAL") != nullptr);
  eq::Engine engine;
  if (k.engine) engine = fit_engine(adc, k);
  const int in_w = k.engine ? 16 : k.build.in_w;
  const uint64_t hold_from = kRun / eq::kSlotSamples;
  const uint64_t hold_to = (total_samples(schedule(k)) - kRun) / eq::kSlotSamples;

  if (std::getenv("STUDY_TRACE") != nullptr) {
    const eq::Coefs zero;
    const eq::Coefs best = fit_eq(adc, engine, basis, k.lo, k.hi);
    std::fprintf(stderr, "trace %s pole %.1f seed %llu: uncorrected %.1f, best fit %.1f\n", k.group.c_str(), k.pole,
                 static_cast<unsigned long long>(k.seed), spur(adc, engine, basis, zero, k.lo, k.hi),
                 spur(adc, engine, basis, best, k.lo, k.hi));
    for (int m = 0; m < k.build.num_ch; ++m) {
      std::fprintf(stderr, "trace best c[%d]", m);
      for (int p = 0; p < basis.orders; ++p) std::fprintf(stderr, " %+.5f", best.c[m][p]);
      std::fprintf(stderr, "\n");
    }
  }
  std::vector<Result> out;
  for (const auto& cand0 : cands) {
    Candidate cand = cand0;
    if (cand.s.tie_pole < 0.0) cand.s.tie_pole = k.pole;
    if (cand.s.pole_init < 0.0) {
      cand.s.pole_init = k.pole;
      cand.s.pole_track = false;
    }
    eq::Loop loop(basis, cand.s, in_w, engine);
    Result r;
    eq::Coefs ref;
    uint64_t seen = 0;
    for (uint64_t i = 1; i < caps.size(); ++i) {
      loop.slot(i, caps[i]);
      if (std::getenv("STUDY_TRACE") != nullptr && loop.commits() != seen) {
        seen = loop.commits();
        std::fprintf(stderr, "trace %s commit %llu at %.3g samples: %.1f\n", cand.name.c_str(),
                     static_cast<unsigned long long>(seen), double((i + 1) * eq::kSlotSamples),
                     spur(adc, engine, basis, loop.active(), k.lo, k.hi));
      }
      const uint64_t done = (i + 1) * eq::kSlotSamples;
      if (done == (uint64_t{1} << 24)) r.at24 = spur(adc, engine, basis, loop.active(), k.lo, k.hi);
      if (done == kRun) {
        r.at25 = spur(adc, engine, basis, loop.active(), k.lo, k.hi);
        ref = loop.active();
      }
      if (!k.hold.empty() && i + 1 > hold_from && i + 1 <= hold_to) {
        for (int m = 0; m < k.build.num_ch; ++m)
          for (int p = 0; p < basis.orders; ++p)
            r.move = std::max(r.move, 100.0 * std::fabs(loop.active().c[m][p] - ref.c[m][p]) / (2.0 * eq::kClamp[p]));
      }
    }
    if (std::getenv("STUDY_FP") != nullptr || std::getenv("STUDY_TRACE") != nullptr) {
      // output modes relative to mode 0 at every signed bin, from the exact channel responses
      const int nc = k.build.num_ch;
      auto modes = [&](const eq::Coefs& c, std::vector<cplx>& a) {
        for (int f = 0; f < eq::kBlock; ++f) {
          const double nu = f < eq::kHalf ? f : f - eq::kBlock;
          const double fr = std::max(std::fabs(nu) / eq::kBlock, 1e-6);
          cplx h[eq::kMaxCh];
          cplx e[eq::kMaxCh];
          cplx y[eq::kMaxCh];
          truth(adc, fr, h);
          eq::engine_stage(engine, nc, fr, h, e);
          eq::eq_stage(basis, c, fr, e, y);
          cplx mean = 0.0;
          for (int m = 0; m < nc; ++m) mean += y[m];
          cplx d[eq::kMaxCh];
          for (int kk = 0; kk < nc; ++kk) {
            cplx sum = 0.0;
            for (int m = 0; m < nc; ++m) sum += y[m] * std::polar(1.0, -2.0 * kPi * kk * m / nc);
            d[kk] = sum / mean;
          }
          for (int kk = 0; kk < nc; ++kk)
            a[static_cast<size_t>(f) * eq::kMaxCh + kk] = nu >= 0 ? d[kk] : std::conj(d[(nc - kk) % nc]);
        }
      };
      const int iterations = std::getenv("STUDY_FP_ITER") ? std::atoi(std::getenv("STUDY_FP_ITER")) : 30;
      const eq::Coefs fp = loop.fixed_point(loop.active(), modes, iterations);
      r.fixed = spur(adc, engine, basis, fp, k.lo, k.hi);
      if (std::getenv("STUDY_FP_MODES") != nullptr) {
        std::lock_guard<std::mutex> guard(print_lock);
        std::fprintf(stderr, "modes %s pole %.1f seed %llu %s:", k.group.c_str(), k.pole,
                     static_cast<unsigned long long>(k.seed), cand.name.c_str());
        for (double f : probes(k.lo, k.hi)) {
          cplx h[eq::kMaxCh];
          cplx e[eq::kMaxCh];
          cplx y[eq::kMaxCh];
          truth(adc, f, h);
          eq::engine_stage(engine, nc, f, h, e);
          eq::eq_stage(basis, fp, f, e, y);
          cplx mean = 0.0;
          for (int m = 0; m < nc; ++m) mean += y[m];
          std::fprintf(stderr, "\n  f %.3f", f);
          for (int kk = 1; kk < nc; ++kk) {
            cplx sum = 0.0;
            for (int m = 0; m < nc; ++m) sum += y[m] * std::polar(1.0, -2.0 * kPi * kk * m / nc);
            std::fprintf(stderr, " %6.1f", 20.0 * std::log10(kProbeAmp * std::abs(sum / mean) + 1e-15));
          }
        }
        std::fprintf(stderr, "\n");
      }
    }
    if (!k.hold.empty()) r.again = spur(adc, engine, basis, loop.active(), k.lo, k.hi);
    r.quant = quant_spur(basis, loop.state());
    r.stats = loop.stats();
    out.push_back(r);
  }
  return out;
}

const std::vector<Build> kBuilds = {{8, 16, 3, 15}, {4, 10, 2, 7}, {16, 16, 3, 23}};

// with STUDY_QUICK set, only the wide band and no spread take every seed
std::vector<Case> grid(const std::vector<Build>& builds, int seeds, const std::string& set) {
  std::vector<Case> all;
  std::vector<Case>& cases = all;
  const double bands[][2] = {{0.02, 0.40}, {0.02, 0.20}, {0.20, 0.40}, {0.10, 0.30}};
  const char* names[] = {"wide", "low", "high", "mid"};
  for (int seed = 1; seed <= seeds; ++seed) {
    for (const Build& b : builds) {
      for (double pole : {0.8, 1.0, 1.5}) {
        Case base;
        base.build = b;
        base.seed = static_cast<uint64_t>(seed);
        base.pole = pole;
        for (int i = 0; i < 4; ++i) {
          Case c = base;
          c.group = names[i];
          c.lo = bands[i][0];
          c.hi = bands[i][1];
          cases.push_back(c);
        }
        Case c = base;
        c.group = "nospread";
        c.spread = 0.0;
        cases.push_back(c);
        if (b.in_w == 16) {
          c = base;
          c.group = "engine";
          c.engine = true;
          cases.push_back(c);
        }
        if (pole == 1.0 && set != "sums")
          for (const char* h : {"tone", "tones", "silence", "overrange"}) {
            c = base;
            c.group = std::string("hold-") + h;
            c.hold = h;
            cases.push_back(c);
          }
      }
    }
  }
  if (std::getenv("STUDY_QUICK") == nullptr) return all;
  std::vector<Case> kept;
  for (const Case& c : all)
    if (c.seed == 1 || c.group == "wide" || c.group == "nospread") kept.push_back(c);
  return kept;
}

eq::Settings chosen() {
  eq::Settings s;
  s.est_log2 = 6;
  s.est_cold_log2 = 4;
  s.n_cold = 4;
  s.ridge = 10;
  s.floor_log2 = 16;
  for (int p = 0; p < eq::kMaxOrders; ++p) {
    s.k_cold[p] = 0;
    s.k_track[p] = 1;
  }
  s.leak = 0;
  s.sums = eq::kBands;
  s.bands = 32;
  return s;
}

// the exact shape targets fitted to the open-loop sums and projected onto the basis, overrange hold
eq::Settings second() {
  eq::Settings s = chosen();
  s.fit = eq::kFitShapes;
  s.ovr_hold = true;
  return s;
}

std::vector<Candidate> candidates(const std::string& set) {
  std::vector<Candidate> out;
  // fills the cache of converter codes alone
  if (set == "gen") return out;
  const eq::Settings base = chosen();
  out.push_back({"chosen", base});
  eq::Settings c;
  if (set == "chosen") return out;
  if (set == "sums") {
    c = base;
    c.sums = eq::kExact;
    out.push_back({"exact", c});
    for (int bands : {4, 8, 16}) {
      c = base;
      c.bands = bands;
      out.push_back({"bands" + std::to_string(bands), c});
    }
    for (int bands : {16, 32}) {
      c = base;
      c.sums = eq::kFlat;
      c.bands = bands;
      out.push_back({"flat" + std::to_string(bands), c});
    }
    return out;
  }
  if (set == "loop") {
    const int plans[][5] = {{5, 4, 4, 0, 1}, {7, 4, 4, 0, 1}, {6, 5, 4, 0, 1}, {6, 4, 2, 0, 1},
                            {6, 4, 8, 0, 1}, {6, 4, 4, 0, 2}, {6, 4, 4, 1, 1}, {6, 4, 4, 0, 0}};
    for (const auto& p : plans) {
      c = base;
      c.est_log2 = p[0];
      c.est_cold_log2 = p[1];
      c.n_cold = p[2];
      for (int o = 0; o < eq::kMaxOrders; ++o) {
        c.k_cold[o] = p[3];
        c.k_track[o] = p[4];
      }
      out.push_back({"e" + std::to_string(p[0]) + "c" + std::to_string(p[1]) + "n" + std::to_string(p[2]) +
                         "k" + std::to_string(p[3]) + std::to_string(p[4]),
                     c});
    }
    for (int ridge : {6, 8, 14}) {
      c = base;
      c.ridge = ridge;
      out.push_back({"ridge" + std::to_string(ridge), c});
    }
    for (int f : {12, 20}) {
      c = base;
      c.floor_log2 = f;
      out.push_back({"floor" + std::to_string(f), c});
    }
    c = base;
    c.leak = 10;
    out.push_back({"leak10", c});
    c = base;
    c.swap = 32768;
    c.pause = 32768;
    out.push_back({"swap32k", c});
    c = base;
    c.count_ratio = false;
    out.push_back({"noratio", c});
    return out;
  }
  if (set == "final") {
    c = second();
    out.push_back({"second", c});
    return out;
  }
  if (set == "tie") {
    // the shapes tied to one combination at a nominal pole, the case's own pole or 1.0 fs
    c = base;
    c.tie_pole = -1.0;
    out.push_back({"tie_own", c});
    c.tie_pole = 1.0;
    out.push_back({"tie_1.0", c});
    c = base;
    c.tie_pole = -1.0;
    for (int o = 0; o < eq::kMaxOrders; ++o) c.k_track[o] = 2;
    out.push_back({"tie_k2", c});
    c.est_log2 = 7;
    out.push_back({"tie_k2e7", c});
    c = base;
    for (int o = 0; o < eq::kMaxOrders; ++o) c.k_track[o] = 2;
    c.est_log2 = 7;
    out.push_back({"full_k2e7", c});
    return out;
  }
  if (set == "fit") {
    // estimator-side fits compared with the basis fit
    c = base;
    c.fit = eq::kFitWls;
    c.sums = eq::kBins;
    out.push_back({"wls", c});
    c = base;
    c.fit = eq::kFitBandLs;
    out.push_back({"bandls", c});
    c = base;
    c.fit = eq::kFitShapes;
    out.push_back({"shapes", c});
    c = base;
    c.fit = eq::kFitPole;
    c.pole_init = -1.0;
    out.push_back({"pole_own", c});
    c = base;
    c.fit = eq::kFitPole;
    c.pole_step = 2;
    out.push_back({"pole_trk", c});
    return out;
  }
  if (set == "hold") {
    // overrange rules: neighbours dropped, the epoch held
    c = base;
    c.ovr_guard = 1;
    out.push_back({"guard1", c});
    c = base;
    c.ovr_hold = true;
    out.push_back({"ovr_hold", c});
    c.ovr_guard = 1;
    out.push_back({"guard_hold", c});
    return out;
  }
  if (set == "ridge") {
    // the second form with a heavier ridge, a minimum-norm step
    for (int ridge : {4, 6, 8}) {
      c = second();
      c.ridge = ridge;
      out.push_back({"ridge" + std::to_string(ridge), c});
    }
    return out;
  }
  if (set == "cross") {
    c = base;
    c.fit = eq::kFitPole;
    c.pole_init = -1.0;
    out.push_back({"pole_own", c});
    c.cross = true;
    c.passes = 1;
    out.push_back({"cross1", c});
    c.passes = 2;
    out.push_back({"cross2", c});
    return out;
  }
  std::fprintf(stderr, "unknown set %s\n", set.c_str());
  std::exit(2);
}

}  // namespace

int main(int argc, char** argv) {
  const std::string set = argc > 1 ? argv[1] : "chosen";
  const int seeds = argc > 2 ? std::atoi(argv[2]) : 3;
  const int threads_n = std::min(3, argc > 3 ? std::atoi(argv[3]) : 3);
  const std::string which = argc > 4 ? argv[4] : "all";
  std::vector<Build> builds;
  if (which == "all") {
    builds = kBuilds;
  } else {
    // any builds, as NUM_CH-IN_W-EQ_SHAPES-BASIS_TAPS separated by commas
    size_t at = 0;
    while (at < which.size()) {
      const size_t end = std::min(which.find(',', at), which.size());
      Build b{};
      if (std::sscanf(which.substr(at, end - at).c_str(), "%d-%d-%d-%d", &b.num_ch, &b.in_w, &b.shapes, &b.taps) == 4)
        builds.push_back(b);
      at = end + 1;
    }
  }
  const std::vector<Candidate> cands = candidates(set);
  std::vector<Case> cases = grid(builds, seeds, set);
  if (argc > 5 && std::strlen(argv[5]) > 0) {
    const std::string keep = std::string(",") + argv[5] + ",";
    std::vector<Case> kept;
    for (const Case& k : cases)
      if (keep.find("," + k.group + ",") != std::string::npos) kept.push_back(k);
    cases = kept;
  }
  // the hold runs are the longest and go last
  std::stable_sort(cases.begin(), cases.end(),
                   [](const Case& a, const Case& b) { return a.hold.size() < b.hold.size(); });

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
      std::fprintf(stderr, "case %zu/%zu %d-%d-%d-%d %s pole %.1f seed %llu:", i + 1, cases.size(),
                   k.build.num_ch, k.build.in_w, k.build.shapes, k.build.taps, k.group.c_str(), k.pole,
                   static_cast<unsigned long long>(k.seed));
      for (size_t j = 0; j < cands.size(); ++j)
        std::fprintf(stderr, " %s %.1f (fp %.1f, pole %.3f)", cands[j].name.c_str(), results[i][j].at25,
                     results[i][j].fixed, results[i][j].stats.pole);
      std::fprintf(stderr, "\n");
    }
  };
  std::vector<std::thread> pool;
  for (int t = 0; t < threads_n; ++t) pool.emplace_back(worker);
  for (auto& t : pool) t.join();

  std::printf("case build group pole lo hi seed");
  for (const auto& c : cands)
    std::printf(" %s:2^24 %s:2^25 %s:quant %s:move %s:again %s:fixed", c.name.c_str(), c.name.c_str(),
                c.name.c_str(), c.name.c_str(), c.name.c_str(), c.name.c_str());
  std::printf("\n");
  for (size_t i = 0; i < cases.size(); ++i) {
    const Case& k = cases[i];
    std::printf("case %d-%d-%d-%d %s %.1f %.2f %.2f %llu", k.build.num_ch, k.build.in_w, k.build.shapes,
                k.build.taps, k.group.c_str(), k.pole, k.lo, k.hi, static_cast<unsigned long long>(k.seed));
    for (const auto& r : results[i])
      std::printf(" %.1f %.1f %.1f %.3f %.1f %.1f", r.at24, r.at25, r.quant, r.move, r.again, r.fixed);
    std::printf("\n");
  }

  // worst per build, group and pole: at 2^24, at 2^25, hold move, after the hold
  const char* groups[] = {"wide",      "low",        "high",         "mid",           "nospread",
                          "engine",    "hold-tone", "hold-tones",   "hold-silence", "hold-overrange"};
  std::printf("\n%-12s %-15s %4s", "build", "group", "pole");
  for (const auto& c : cands) std::printf(" %27s", c.name.c_str());
  std::printf("\n");
  for (const Build& b : builds)
    for (const char* g : groups)
      for (double pole : {0.8, 1.0, 1.5}) {
        std::vector<Result> worst(cands.size());
        bool any = false;
        for (size_t i = 0; i < cases.size(); ++i) {
          const Case& k = cases[i];
          if (k.build.num_ch != b.num_ch || k.build.taps != b.taps || k.group != g || k.pole != pole) continue;
          any = true;
          for (size_t j = 0; j < cands.size(); ++j) {
            Result& w = worst[j];
            const Result& r = results[i][j];
            w.at24 = std::max(w.at24, r.at24);
            w.at25 = std::max(w.at25, r.at25);
            w.quant = std::max(w.quant, r.quant);
            w.move = std::max(w.move, r.move);
            w.again = std::max(w.again, r.again);
            w.fixed = std::max(w.fixed, r.fixed);
          }
        }
        if (!any) continue;
        std::printf("%2d-%2d-%d-%-3d %-15s %4.1f", b.num_ch, b.in_w, b.shapes, b.taps, g, pole);
        for (const auto& w : worst) {
          if (std::string(g).rfind("hold", 0) == 0)
            std::printf("   move %5.2f%% again %6.1f", w.move, w.again);
          else
            std::printf("  %6.1f %6.1f fp %6.1f", w.at24, w.at25, w.fixed);
        }
        std::printf("\n");
      }

  // condition of S and the pivots, worst over the cases of each build and group
  std::printf("\n%-12s %-15s %-10s %10s %10s %9s %8s %8s %8s %8s %8s %9s %9s %9s %9s\n", "build", "group", "candidate",
              "cond", "cond_diag", "pivot", "used", "dropped", "updates", "lines", "silent", "line_min", "line_max",
              "overrange", "ovr_holds");
  for (const Build& b : builds)
    for (const char* g : groups)
      for (size_t j = 0; j < cands.size(); ++j) {
        eq::Stats w;
        bool any = false;
        for (size_t i = 0; i < cases.size(); ++i) {
          const Case& k = cases[i];
          if (k.build.num_ch != b.num_ch || k.build.taps != b.taps || k.group != g) continue;
          const eq::Stats& s = results[i][j].stats;
          if (!any) w = s;
          any = true;
          w.cond = std::max(w.cond, s.cond);
          w.cond_scaled = std::max(w.cond_scaled, s.cond_scaled);
          w.pivot = std::min(w.pivot, s.pivot);
          w.used = std::min(w.used, s.used);
          w.dropped = std::max(w.dropped, s.dropped);
          w.updates = std::min(w.updates, s.updates);
          w.line_holds = std::max(w.line_holds, s.line_holds);
          w.silent = std::max(w.silent, s.silent);
          w.line_max = std::max(w.line_max, s.line_max);
          w.line_min = std::min(w.line_min, s.line_min);
          w.overrange = std::max(w.overrange, s.overrange);
          w.ovr_holds = std::max(w.ovr_holds, s.ovr_holds);
        }
        if (!any) continue;
        std::printf("%2d-%2d-%d-%-3d %-15s %-10s %10.3g %10.3g %9.2e %8llu %8llu %8llu %8llu %8llu %9.3f %9.3f %9llu %9llu\n",
                    b.num_ch, b.in_w, b.shapes, b.taps, g, cands[j].name.c_str(), w.cond, w.cond_scaled, w.pivot,
                    (unsigned long long)w.used, (unsigned long long)w.dropped, (unsigned long long)w.updates,
                    (unsigned long long)w.line_holds, (unsigned long long)w.silent, w.line_min, w.line_max,
                    (unsigned long long)w.overrange, (unsigned long long)w.ovr_holds);
      }
  return 0;
}
