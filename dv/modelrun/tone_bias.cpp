#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "tic_model_spectral.h"

namespace sp = tic::spectral;

namespace {

constexpr uint64_t kBlockSpacing = 32768;
constexpr uint64_t kCaptureSample = 512 * 16;
constexpr int kEpochBlocks = 16;
constexpr int kFloorLog2 = 16;
constexpr int kHoldLog2 = 6;

struct Bias {
  int mode = 0;
  double image_dbfs = -200.0;
  unsigned held = 0;
};

// a -1 dBFS tone with no mismatch, so every mode estimate is bias
Bias bias_of(int num_ch, double f0, double phase, std::mt19937_64& rng) {
  std::normal_distribution<double> noise(0.0, 0.3);
  const double amp = std::pow(10.0, -1.0 / 20.0) * 4096.0;
  auto block = [&](uint64_t start) {
    int32_t s[sp::kNb];
    for (int n = 0; n < sp::kNb; ++n) {
      const double v = amp * std::cos(2.0 * M_PI * f0 * static_cast<double>(start + n) + phase);
      s[n] = static_cast<int32_t>(std::lround(v + noise(rng)));
    }
    return sp::transform(s);
  };

  // 16 blocks for P, then one epoch
  uint64_t t = kCaptureSample;
  uint64_t p[256] = {};
  for (int b = 0; b < kEpochBlocks; ++b, t += kBlockSpacing) sp::power_add(p, block(t));
  uint16_t r[256];
  sp::form_weights(p, num_ch, kFloorLog2, r);

  std::vector<sp::ModeSums> epoch(num_ch / 2);
  bool sat = false;
  for (int b = 0; b < kEpochBlocks; ++b, t += kBlockSpacing) {
    const sp::Spectrum y = block(t);
    const std::vector<sp::ModeSums> sums = sp::block_sums(y, r, num_ch);
    for (int k = 0; k < num_ch / 2; ++k) {
      sp::ModeSums& e = epoch[k];
      e.ure = sp::fold(e.ure, sums[k].ure, y.exp, &sat);
      e.uim = sp::fold(e.uim, sums[k].uim, y.exp, &sat);
      e.vre = sp::fold(e.vre, sums[k].vre, y.exp, &sat);
      e.vim = sp::fold(e.vim, sums[k].vim, y.exp, &sat);
      e.s0 = sp::fold(e.s0, sums[k].s0, y.exp, &sat);
      e.s1 = sp::fold(e.s1, sums[k].s1, y.exp, &sat);
      e.s2 = sp::fold(e.s2, sums[k].s2, y.exp, &sat);
    }
  }

  // image of the tone left by a residual of minus the estimate, both sidebands
  Bias out;
  const double w = 2.0 * M_PI * f0;
  for (int k = 0; k < num_ch / 2; ++k) {
    const sp::ModeEst m = sp::solve_mode(epoch[k], kHoldLog2);
    if (m.held) {
      out.held |= 1u << k;
      continue;
    }
    const double are = std::ldexp(static_cast<double>(m.are), -28);
    const double aim = std::ldexp(static_cast<double>(m.aim), -28);
    const double bre = std::ldexp(static_cast<double>(m.bim), -34) * 512.0 / (2.0 * M_PI);
    const double bim = -std::ldexp(static_cast<double>(m.bre), -34) * 512.0 / (2.0 * M_PI);
    const double image = std::max(std::hypot(are - w * bim, aim + w * bre),
                                  std::hypot(are + w * bim, aim - w * bre));
    const double dbfs = 20.0 * std::log10(std::max(image, 1e-12)) - 1.0;
    if (dbfs > out.image_dbfs) {
      out.image_dbfs = dbfs;
      out.mode = k + 1;
    }
  }
  return out;
}

}  // namespace

int main(int argc, char** argv) {
  int num_ch = 8;
  double phase = 0.4;
  bool scan = false;
  std::vector<double> tones;
  for (int i = 1; i < argc; ++i) {
    const std::string a = argv[i];
    if (a == "--num-ch" && i + 1 < argc) num_ch = std::atoi(argv[++i]);
    else if (a == "--phase" && i + 1 < argc) phase = std::atof(argv[++i]);
    else if (a == "--scan") scan = true;
    else tones.push_back(std::atof(a.c_str()));
  }
  // odd bins of 65536 from 0.02 to 0.40 fs, 66 bins apart
  if (scan)
    for (long bin = 1311; bin < 26214; bin += 66)
      tones.push_back(static_cast<double>(bin) / 65536.0);

  std::mt19937_64 rng(1);
  const double spacing = 512.0 / num_ch;
  for (double f0 : tones) {
    const Bias b = bias_of(num_ch, f0, phase, rng);
    const double twice = 2.0 * f0 * 512.0;
    const double off_mode = std::fabs(twice - std::round(twice / spacing) * spacing);
    std::printf("BIAS num_ch=%d f0=%.10f twice_f0_off_mode_bins=%.2f mode=%d image_dbfs=%.1f "
                "held=0x%x\n",
                num_ch, f0, off_mode, b.mode, b.image_dbfs, b.held);
  }
  return 0;
}
