#include "helpers.h"

namespace tic {

uint32_t reg_read(Tb& tb, uint32_t addr, int idle) {
  const ApbResult r = tb.apb_read(addr, idle);
  TIC_CHECK(!r.slverr, "read 0x%03x: unexpected PSLVERR", addr);
  return r.data;
}

void reg_write(Tb& tb, uint32_t addr, uint32_t data, int idle) {
  const ApbResult r = tb.apb_write(addr, data, 0xF, idle);
  TIC_CHECK(!r.slverr, "write 0x%03x = 0x%08x: unexpected PSLVERR", addr, data);
}

void set_mode(Tb& tb, uint32_t mode) {
  reg_write(tb, TIC_REG_CTRL, mode | TIC_CTRL_OFF_EN | TIC_CTRL_GAIN_EN | TIC_CTRL_SKEW_EN);
}

void write_foreground(Tb& tb, const CoefSet& set) {
  for (int c = 0; c < tb.num_ch(); ++c) {
    reg_write(tb, TIC_REG_FG_OFF(c), static_cast<uint32_t>(set.off[c]));
    reg_write(tb, TIC_REG_FG_GAIN(c), static_cast<uint32_t>(set.gain[c]));
    reg_write(tb, TIC_REG_FG_SKEW(c), static_cast<uint32_t>(set.skew[c]));
  }
}

void request_apply(Tb& tb, int idle) { reg_write(tb, TIC_REG_APPLY, TIC_APPLY, idle); }

CoefSet random_set(Tb& tb, int32_t off_mag, int32_t gain_mag, int32_t skew_mag) {
  CoefSet s(tb.num_ch());
  for (int c = 0; c < tb.num_ch(); ++c) {
    s.off[c] = tb.rand_int(-off_mag, off_mag);
    s.gain[c] = tb.rand_int(-gain_mag, gain_mag);
    s.skew[c] = tb.rand_int(-skew_mag, skew_mag);
  }
  return s;
}

CoefSet full_range_set(Tb& tb) {
  CoefSet s(tb.num_ch());
  for (int c = 0; c < tb.num_ch(); ++c) {
    // extremes are drawn often because they carry the widest products
    auto pick = [&](int32_t mag) {
      const int r = tb.rand_int(0, 3);
      return r == 0 ? -mag : r == 1 ? mag : tb.rand_int(-mag, mag);
    };
    s.off[c] = pick(TIC_OFF_CLAMP);
    s.gain[c] = pick(TIC_GAIN_CLAMP);
    s.skew[c] = pick(TIC_SKEW_CLAMP);
  }
  return s;
}

CoefSet read_active(Tb& tb) {
  CoefSet s(tb.num_ch());
  for (int c = 0; c < tb.num_ch(); ++c) {
    s.off[c] = static_cast<int32_t>(reg_read(tb, TIC_REG_ACT_OFF(c)));
    s.gain[c] = static_cast<int32_t>(reg_read(tb, TIC_REG_ACT_GAIN(c)));
    s.skew[c] = static_cast<int32_t>(reg_read(tb, TIC_REG_ACT_SKEW(c)));
  }
  return s;
}

void run_to_window_start(Tb& tb, const DpModel& m) {
  tb.step(m.cycles_to_window_start());
}

CoefSet start_tracking(Tb& tb, const DpModel& m, int32_t skew_mag) {
  tb.set_source([&tb](uint64_t) {
    return random_source_word(tb, 1.0, 0.0, tb.sample_min() / 2, tb.sample_max() / 2);
  });
  tb.reset(2);
  const CoefSet set = random_set(tb, 300, 1000, skew_mag);
  write_foreground(tb, set);
  request_apply(tb);
  run_to_window_start(tb, m);
  set_mode(tb, TIC_MODE_TRACKING);
  return set;
}

uint64_t next_window_start(Tb& tb, const DpModel& m, uint64_t min_ahead) {
  uint64_t t = tb.cycle() + m.cycles_to_window_start();
  while (t < tb.cycle() + min_ahead) t += tb.window_cycles(static_cast<int>(m.win_log2_reg()));
  return t;
}

Word random_source_word(Tb& tb, double valid_prob, double ovr_prob, int32_t lo, int32_t hi) {
  std::uniform_real_distribution<double> u(0.0, 1.0);
  Word w;
  w.valid = u(tb.rng()) < valid_prob;
  for (int l = 0; l < kLanes; ++l) {
    w.s[l] = tb.rand_int(lo, hi);
    if (u(tb.rng()) < ovr_prob) w.ovr |= static_cast<uint16_t>(1u << l);
  }
  return w;
}

}  // namespace tic
