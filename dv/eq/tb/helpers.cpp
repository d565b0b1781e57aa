#include "helpers.h"

#include <algorithm>
#include <cmath>
#include <memory>
#include <numeric>

namespace eq {

namespace {

int32_t clip(Tb& tb, double v) {
  const double r = std::nearbyint(v);
  return static_cast<int32_t>(std::clamp(r, double(tb.sample_min()), double(tb.sample_max())));
}

}  // namespace

uint32_t reg_read(Tb& tb, uint32_t addr, int idle) {
  const ApbResult r = tb.apb_read(addr, idle);
  EQ_CHECK(!r.slverr, "read 0x%03x: unexpected PSLVERR", addr);
  return r.data;
}

void reg_write(Tb& tb, uint32_t addr, uint32_t data, int idle) {
  const ApbResult r = tb.apb_write(addr, data, 0xF, idle);
  EQ_CHECK(!r.slverr, "write 0x%03x = 0x%08x: unexpected PSLVERR", addr, data);
}

void set_mode(Tb& tb, uint32_t mode, int idle) { reg_write(tb, reg::kCtrl, mode, idle); }

void write_foreground(Tb& tb, const CoefSet& set) {
  std::vector<int> order(static_cast<size_t>(set.orders * set.num_ch));
  std::iota(order.begin(), order.end(), 0);
  std::shuffle(order.begin(), order.end(), tb.rng());
  for (int i : order) {
    const int p = i / set.num_ch;
    const int c = i % set.num_ch;
    reg_write(tb, reg::fg(p, c), static_cast<uint32_t>(set.at(p, c)));
  }
}

uint64_t request_apply(Tb& tb, int idle) {
  const ApbResult r = tb.apb_write(reg::kApply, 1u, 0xF, idle);
  EQ_CHECK(!r.slverr, "APPLY write: unexpected PSLVERR");
  return r.cycle;
}

CoefSet read_active(Tb& tb) {
  CoefSet s(tb.orders(), tb.num_ch());
  for (int p = 0; p < tb.orders(); ++p)
    for (int c = 0; c < tb.num_ch(); ++c)
      s.at(p, c) = static_cast<int32_t>(reg_read(tb, reg::act(p, c)));
  return s;
}

CoefSet random_set(Tb& tb, double fraction) {
  CoefSet s(tb.orders(), tb.num_ch());
  for (int p = 0; p < tb.orders(); ++p) {
    const int32_t mag = static_cast<int32_t>(std::floor(fraction * coef_clamp(p)));
    for (int c = 0; c < tb.num_ch(); ++c) s.at(p, c) = tb.rand_int(-mag, mag);
  }
  return s;
}

CoefSet full_range_set(Tb& tb) {
  CoefSet s(tb.orders(), tb.num_ch());
  for (int p = 0; p < tb.orders(); ++p) {
    const int32_t mag = coef_clamp(p);
    for (int c = 0; c < tb.num_ch(); ++c) {
      const int r = tb.rand_int(0, 3);
      s.at(p, c) = r == 0 ? -mag : r == 1 ? mag : tb.rand_int(-mag, mag);
    }
  }
  return s;
}

Word random_word(Tb& tb, double valid_prob, double ovr_prob, int32_t lo, int32_t hi) {
  Word w;
  w.valid = tb.rand_unit() < valid_prob;
  for (int l = 0; l < kLanes; ++l) {
    w.s[l] = tb.rand_int(lo, hi);
    if (tb.rand_unit() < ovr_prob) w.ovr |= static_cast<uint16_t>(1u << l);
  }
  return w;
}

void random_source(Tb& tb, double valid_prob, double ovr_prob, double scale) {
  const int32_t hi = static_cast<int32_t>(std::floor(scale * tb.sample_max()));
  const int32_t lo = scale >= 1.0 ? tb.sample_min() : -hi;
  tb.set_source([&tb, valid_prob, ovr_prob, lo, hi](uint64_t) {
    return random_word(tb, valid_prob, ovr_prob, lo, hi);
  });
}

// the source counts presented words so a tone runs on across invalid slots
void tone_source(Tb& tb, const std::vector<Tone>& tones, double valid_prob, double noise_rms) {
  auto index = std::make_shared<uint64_t>(0);
  tb.set_source([&tb, tones, valid_prob, noise_rms, index](uint64_t) {
    std::normal_distribution<double> g(0.0, 1.0);
    Word w;
    w.valid = tb.rand_unit() < valid_prob;
    const double fs = double(tb.sample_max());
    for (int l = 0; l < kLanes; ++l) {
      const double n = double(*index * kLanes + static_cast<uint64_t>(l));
      double v = 0.0;
      for (const Tone& t : tones) v += t.amp * std::sin(2.0 * M_PI * t.freq * n + t.phase);
      v = v * fs + noise_rms * fs * g(tb.rng());
      w.s[l] = clip(tb, v);
    }
    ++*index;
    return w;
  });
}

void noise_source(Tb& tb, double rms, double valid_prob) { tone_source(tb, {}, valid_prob, rms); }

std::vector<Tone> random_tones(Tb& tb, int count, double total_amp) {
  std::vector<Tone> t(static_cast<size_t>(count));
  for (auto& x : t) {
    x.freq = 0.01 + 0.48 * tb.rand_unit();
    x.amp = total_amp / count;
    x.phase = 2.0 * M_PI * tb.rand_unit();
  }
  return t;
}

PortLog::PortLog(Tb& tb) : tb_(tb), first_(tb.cycle()) {
  id_ = tb_.add_observer([this](const CycleIo& io) {
    io_.push_back(io);
    if (!io.rst_n) io_.back().in.valid = false;
  });
}

PortLog::~PortLog() { tb_.remove_observer(id_); }

}  // namespace eq
