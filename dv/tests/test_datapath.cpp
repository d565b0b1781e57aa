#include <array>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "helpers.h"

namespace tic {

namespace {

void full_stream(Tb& tb, double valid_prob, double ovr_prob) {
  tb.set_source([&tb, valid_prob, ovr_prob](uint64_t) {
    return random_source_word(tb, valid_prob, ovr_prob, tb.sample_min(), tb.sample_max());
  });
}

// samples within a fraction of full scale
void scaled_stream(Tb& tb, double valid_prob, double scale) {
  const int32_t mag = static_cast<int32_t>(std::floor(scale * tb.sample_max()));
  tb.set_source([&tb, valid_prob, mag](uint64_t) {
    return random_source_word(tb, valid_prob, 0.0, -mag, mag);
  });
}

std::string set_text(const CoefSet& s, int c) {
  char b[96];
  std::snprintf(b, sizeof b, "off %d gain %d skew %d", s.off[c], s.gain[c], s.skew[c]);
  return b;
}

void check_active(Tb& tb, const CoefSet& want, const char* what) {
  const CoefSet act = read_active(tb);
  for (int c = 0; c < tb.num_ch(); ++c) {
    if (!TIC_CHECK(act.off[c] == want.off[c] && act.gain[c] == want.gain[c] &&
                       act.skew[c] == want.skew[c],
                   "%s: ACT of channel %d is %s, expected %s", what, c, set_text(act, c).c_str(),
                   set_text(want, c).c_str()))
      return;
  }
}

}  // namespace

// o_valid and o_ovr 12 cycles after i_valid and i_ovr, through mode changes
TIC_TEST(latency_modes, TIC_ALL) {
  Scoreboard sb(tb);
  full_stream(tb, 0.7, 0.02);
  tb.capture(true);
  std::vector<Word> inputs;
  const int id = tb.add_observer([&](const CycleIo& io) {
    Word w = io.in;
    if (!io.rst_n) w = Word{};
    inputs.push_back(w);
  });
  tb.reset(2);
  const uint64_t start = tb.cycle();

  const uint32_t modes[] = {TIC_MODE_BYPASS,   TIC_MODE_FROZEN, TIC_MODE_TRACKING,
                            TIC_MODE_BYPASS,   TIC_MODE_TRACKING, TIC_MODE_FROZEN,
                            TIC_MODE_BYPASS,   TIC_MODE_FROZEN,   TIC_MODE_TRACKING};
  for (uint32_t m : modes) {
    set_mode(tb, m);
    tb.step(tb.rand_int(30, 400));
  }
  // a mode change in the cycle of a window start
  run_to_window_start(tb, sb.model());
  tb.step(tb.rand_int(5, 50));
  const uint64_t ws = next_window_start(tb, sb.model(), 2);
  tb.apb_write(TIC_REG_CTRL, TIC_MODE_BYPASS | 0x70u, 0xF, tb.write_idle_for(ws));
  TIC_CHECK(sb.model().last_window_start() == ws, "mode write missed the window start");
  tb.step(100);
  tb.remove_observer(id);

  // independent of the model: the output of cycle t is the input of t - 12
  const auto& out = tb.captured();
  uint64_t valid_seen = 0;
  for (uint64_t t = start + kLatency; t < out.size(); ++t) {
    const Word& w = inputs[t - kLatency];
    valid_seen += out[t].valid;
    if (!TIC_CHECK(out[t].valid == w.valid && out[t].ovr == (w.valid ? w.ovr : 0),
                   "cycle %llu: o_valid %d o_ovr 0x%04x, input of cycle %llu valid %d ovr 0x%04x",
                   static_cast<unsigned long long>(t), out[t].valid, out[t].ovr,
                   static_cast<unsigned long long>(t - kLatency), w.valid, w.ovr))
      break;
  }
  TIC_CHECK(valid_seen > 1000, "only %llu valid words seen", static_cast<unsigned long long>(valid_seen));
  TIC_CHECK(sb.data_compared() > 500, "only %llu words compared bit for bit",
            static_cast<unsigned long long>(sb.data_compared()));
}

// bypass output is the input shifted to the 16-bit scale
TIC_TEST(bypass_exact, TIC_ALL) {
  Scoreboard sb(tb);
  full_stream(tb, 0.8, 0.05);
  tb.capture(true);
  std::vector<Word> inputs;
  tb.add_observer([&](const CycleIo& io) { inputs.push_back(io.rst_n ? io.in : Word{}); });
  tb.reset(2);
  // a nonzero active bank must not reach bypass words
  write_foreground(tb, full_range_set(tb));
  request_apply(tb);
  run_to_window_start(tb, sb.model());
  const uint64_t start = tb.cycle();
  tb.step(3000);

  const int shift = 16 - tb.data_w();
  uint64_t checked = 0;
  const auto& out = tb.captured();
  for (uint64_t t = start + kLatency; t < out.size(); ++t) {
    const Word& w = inputs[t - kLatency];
    if (!w.valid) continue;
    for (int l = 0; l < kLanes; ++l) {
      const int32_t want = w.s[l] * (1 << shift);
      if (!TIC_CHECK(out[t].y[l] == want, "cycle %llu lane %d: o_data %d, expected %d",
                     static_cast<unsigned long long>(t), l, out[t].y[l], want))
        return;
    }
    ++checked;
  }
  TIC_CHECK(checked > 1500, "only %llu words checked", static_cast<unsigned long long>(checked));
  TIC_CHECK(sb.model().epoch() == 1, "model epoch %llu", static_cast<unsigned long long>(sb.model().epoch()));
  TIC_CHECK(reg_read(tb, TIC_REG_EPOCH) == 1, "EPOCH after one apply");
}

// random sets by foreground writes and APPLY, bit exact in frozen mode
TIC_TEST(frozen_random_sets, TIC_ALL) {
  Scoreboard sb(tb);
  full_stream(tb, 0.8, 0.01);
  tb.reset(3);
  set_mode(tb, TIC_MODE_FROZEN);
  for (int i = 0; i < 24; ++i) {
    const CoefSet s = (i % 2) ? full_range_set(tb) : random_set(tb, 1500, 6000, 900);
    write_foreground(tb, s);
    request_apply(tb, tb.rand_int(0, 3));
    run_to_window_start(tb, sb.model());
    tb.step(tb.rand_int(20, 400));
    check_active(tb, s, "after apply");
    TIC_CHECK(reg_read(tb, TIC_REG_EPOCH) == static_cast<uint32_t>(i + 1), "EPOCH after apply %d",
              i + 1);
  }
  tb.step(200);
  TIC_CHECK(sb.data_compared() > 12000, "only %llu words compared",
            static_cast<unsigned long long>(sb.data_compared()));
}

// with fixed coefficients and no saturation, within 1 lsb of the double model
TIC_TEST(double_model, TIC_ALL) {
  Scoreboard sb(tb);
  sb.check_double(true, 1.0);
  scaled_stream(tb, 0.9, 0.85);
  tb.reset(2);
  set_mode(tb, TIC_MODE_FROZEN);
  for (int i = 0; i < 3; ++i) {
    write_foreground(tb, random_set(tb, TIC_OFF_CLAMP, TIC_GAIN_CLAMP, TIC_SKEW_CLAMP));
    request_apply(tb);
    run_to_window_start(tb, sb.model());
    // let the window of the new set run alone
    tb.step(sb.model().window_length() - 200);
  }
  TIC_CHECK(sb.double_compared() > 3000, "only %llu words compared with the double model",
            static_cast<unsigned long long>(sb.double_compared()));
  std::printf("  worst error against the double model %.4f lsb\n", sb.worst_double_error());
}

// full-range coefficient steps at consecutive window starts
TIC_TEST(swap_full_range, TIC_ALL) {
  Scoreboard sb(tb);
  full_stream(tb, 1.0, 0.0);
  tb.reset(2);
  set_mode(tb, TIC_MODE_FROZEN);

  CoefSet lo(tb.num_ch());
  CoefSet hi(tb.num_ch());
  for (int c = 0; c < tb.num_ch(); ++c) {
    lo.off[c] = -TIC_OFF_CLAMP;
    lo.gain[c] = 0;
    lo.skew[c] = -TIC_SKEW_CLAMP;
    hi.off[c] = TIC_OFF_CLAMP;
    hi.gain[c] = TIC_GAIN_CLAMP;
    hi.skew[c] = TIC_SKEW_CLAMP;
  }
  // alternate whole sets, then mixed per channel
  std::vector<CoefSet> steps = {hi, lo, hi, lo};
  for (int i = 0; i < 4; ++i) {
    CoefSet m(tb.num_ch());
    for (int c = 0; c < tb.num_ch(); ++c) {
      const bool a = tb.rand_int(0, 1);
      m.off[c] = a ? lo.off[c] : hi.off[c];
      m.gain[c] = tb.rand_int(0, 1) ? lo.gain[c] : hi.gain[c];
      m.skew[c] = tb.rand_int(0, 1) ? lo.skew[c] : hi.skew[c];
    }
    steps.push_back(m);
  }

  uint64_t words_at_boundary = 0;
  const int id = tb.add_observer([&](const CycleIo& io) {
    if (io.out.valid && sb.model().last_window_start() + kLatency >= io.cycle &&
        sb.model().last_window_start() + kLatency <= io.cycle + 1)
      ++words_at_boundary;
  });
  for (const CoefSet& s : steps) {
    write_foreground(tb, s);
    request_apply(tb);
    run_to_window_start(tb, sb.model());
    tb.step(40);
  }
  tb.step(50);
  tb.remove_observer(id);
  TIC_CHECK(reg_read(tb, TIC_REG_EPOCH) == steps.size(), "EPOCH after %zu applies", steps.size());
  TIC_CHECK(sb.data_compared() > 1000, "only %llu words compared",
            static_cast<unsigned long long>(sb.data_compared()));
  TIC_CHECK(words_at_boundary >= 2 * steps.size(), "only %llu words next to a swap compared",
            static_cast<unsigned long long>(words_at_boundary));
}

// saturation at full scale with full-range coefficients
TIC_TEST(saturation_full_scale, TIC_ALL) {
  Scoreboard sb(tb);
  tb.set_source([&tb](uint64_t) {
    Word w;
    w.valid = true;
    for (int l = 0; l < kLanes; ++l) {
      const int r = tb.rand_int(0, 3);
      w.s[l] = r == 0 ? tb.sample_min() : r == 1 ? tb.sample_max() : tb.rand_int(tb.sample_min(), tb.sample_max());
    }
    return w;
  });
  tb.reset(2);
  TIC_CHECK(!tb.last().irq, "o_irq high after reset");
  set_mode(tb, TIC_MODE_FROZEN);
  CoefSet s(tb.num_ch());
  for (int c = 0; c < tb.num_ch(); ++c) {
    s.off[c] = (c % 2) ? TIC_OFF_CLAMP : -TIC_OFF_CLAMP;
    s.gain[c] = TIC_GAIN_CLAMP;
    s.skew[c] = (c % 2) ? -TIC_SKEW_CLAMP : TIC_SKEW_CLAMP;
  }
  write_foreground(tb, s);
  request_apply(tb);
  run_to_window_start(tb, sb.model());
  tb.step(600);
  TIC_CHECK(sb.saturated_words() > 100, "model saw only %llu saturated words",
            static_cast<unsigned long long>(sb.saturated_words()));
  const uint32_t all = (1u << tb.num_ch()) - 1;
  TIC_CHECK(reg_read(tb, TIC_REG_STICKY_OSAT) == all, "STICKY_OSAT not set for every channel");
  TIC_CHECK(reg_read(tb, TIC_REG_STICKY_OVR) == 0, "STICKY_OVR set without overrange");
  TIC_CHECK(reg_read(tb, TIC_REG_IRQ_STATUS) & TIC_IRQ_SATURATION, "SATURATION not in IRQ_STATUS");
  TIC_CHECK(!tb.last().irq, "o_irq high with IRQ_EN clear");
  reg_write(tb, TIC_REG_IRQ_EN, TIC_IRQ_SATURATION);
  tb.step(2);
  TIC_CHECK(tb.last().irq, "o_irq low with SATURATION enabled and pending");

  // back to bypass: no more events, so W1C clears for good
  set_mode(tb, TIC_MODE_BYPASS);
  tb.step(40);
  reg_write(tb, TIC_REG_STICKY_OSAT, all);
  reg_write(tb, TIC_REG_IRQ_STATUS, TIC_IRQ_SATURATION);
  tb.step(2);
  TIC_CHECK(reg_read(tb, TIC_REG_STICKY_OSAT) == 0, "STICKY_OSAT not cleared");
  TIC_CHECK(reg_read(tb, TIC_REG_IRQ_STATUS) == 0, "IRQ_STATUS not cleared");
  TIC_CHECK(!tb.last().irq, "o_irq high after the clear");
}

// sixteen channels at the full skew range
TIC_TEST(ch16_full_skew, TIC_CFG_LARGE) {
  TIC_REQUIRE(tb.num_ch() == 16, "needs NUM_CH 16");
  Scoreboard sb(tb);
  sb.check_double(true, 1.0);
  scaled_stream(tb, 0.95, 0.8);
  tb.reset(2);
  set_mode(tb, TIC_MODE_FROZEN);
  for (int i = 0; i < 3; ++i) {
    CoefSet s = random_set(tb, 2000, 8000, TIC_SKEW_CLAMP);
    for (int c = 0; c < 16; ++c)
      if (tb.rand_int(0, 1)) s.skew[c] = (c % 2) ? TIC_SKEW_CLAMP : -TIC_SKEW_CLAMP;
    write_foreground(tb, s);
    request_apply(tb);
    run_to_window_start(tb, sb.model());
    tb.step(1500);
    check_active(tb, s, "16 channels");
  }
  TIC_CHECK(sb.data_compared() > 3000, "only %llu words compared",
            static_cast<unsigned long long>(sb.data_compared()));
  TIC_CHECK(sb.double_compared() > 2000, "only %llu words compared with the double model",
            static_cast<unsigned long long>(sb.double_compared()));
}

// the model's own arithmetic: identity with zero coefficients and the 1 lsb
// bound against its double form (no dut involved)
TIC_TEST(model_arith_selfcheck, TIC_ALL) {
  const DpArith a(tb.num_ch(), tb.data_w(), tb.diff_taps());
  const int shift = 16 - tb.data_w();
  for (int32_t x = tb.sample_min(); x <= tb.sample_max(); ++x) {
    bool zs = false;
    bool ys = false;
    const int32_t z = a.z(x, 0, 0, &zs);
    const int32_t y = a.y(z, 12345, 0, &ys);
    if (!TIC_CHECK(y == x * (1 << shift) && !zs && !ys, "identity fails at x %d: y %d", x, y)) break;
  }
  double worst = 0.0;
  for (int i = 0; i < 20000; ++i) {
    std::array<int32_t, 48> z{};
    std::array<double, 48> zd{};
    std::array<int32_t, 48> off{}, gain{}, skew{};
    bool sat = false;
    for (int n = 0; n < 48; ++n) {
      off[n] = tb.rand_int(-TIC_OFF_CLAMP, TIC_OFF_CLAMP);
      gain[n] = tb.rand_int(-TIC_GAIN_CLAMP, TIC_GAIN_CLAMP);
      skew[n] = tb.rand_int(-TIC_SKEW_CLAMP, TIC_SKEW_CLAMP);
      const int32_t x = tb.rand_int(tb.sample_min() * 3 / 4, tb.sample_max() * 3 / 4);
      bool s = false;
      z[n] = a.z(x, off[n], gain[n], &s);
      zd[n] = a.z_double(x, off[n], gain[n]);
      sat |= s;
    }
    for (int l = 0; l < 16 && !sat; ++l) {
      const int64_t d = a.d(&z[0], &z[16], &z[32], l);
      const double dd = a.d_double(&zd[0], &zd[16], &zd[32], l);
      bool ys = false;
      const int32_t y = a.y(z[16 + l], d, skew[16 + l], &ys);
      if (ys) continue;
      const double e = std::fabs(y - a.y_double(zd[16 + l], dd, skew[16 + l]));
      if (e > worst) worst = e;
    }
  }
  TIC_CHECK(worst <= 1.0, "model exceeds 1 lsb against its double form: %.4f", worst);
}

// a loop result pending when the mode leaves tracking is discarded, and the
// frozen bank then changes only through applies
TIC_TEST(frozen_after_tracking, TIC_ALL) {
  tb.set_cycle_limit(40 * tb.window_cycles(12));
  Scoreboard sb(tb);
  const DpModel& m = sb.model();
  start_tracking(tb, m, 200);

  bool caught = false;
  uint32_t epoch = 0;
  CoefSet act(tb.num_ch());
  for (int i = 0; i < 2000 && !caught; ++i) {
    const uint32_t status = reg_read(tb, TIC_REG_STATUS);
    if (!(status & TIC_STATUS_RESULT_PENDING) || m.cycles_to_window_start() < 60) {
      tb.step(8);
      continue;
    }
    epoch = reg_read(tb, TIC_REG_EPOCH);
    set_mode(tb, TIC_MODE_FROZEN);
    caught = m.cycles_to_window_start() > 4;
  }
  TIC_REQUIRE(caught, "no loop result became pending in tracking mode");
  std::printf("  left tracking with a result pending in cycle %llu, EPOCH %u\n",
              static_cast<unsigned long long>(tb.cycle()), epoch);
  act = read_active(tb);
  for (int w = 0; w < 3; ++w) {
    run_to_window_start(tb, m);
    tb.step(20);
  }
  TIC_CHECK(reg_read(tb, TIC_REG_EPOCH) == epoch, "EPOCH moved in frozen mode without an apply");
  TIC_CHECK(read_active(tb) == act, "active bank changed in frozen mode without an apply");
  TIC_CHECK(!(reg_read(tb, TIC_REG_STATUS) & TIC_STATUS_RESULT_PENDING),
            "loop result still pending in frozen mode");

  // bit exact again once the model has the bank
  sb.model().set_active(act, epoch);
  const uint64_t before = sb.data_compared();
  tb.step(tb.window_cycles(12));
  write_foreground(tb, full_range_set(tb));
  request_apply(tb);
  run_to_window_start(tb, m);
  tb.step(500);
  TIC_CHECK(sb.data_compared() > before + 1000, "only %llu words compared after tracking",
            static_cast<unsigned long long>(sb.data_compared() - before));
  TIC_CHECK(reg_read(tb, TIC_REG_EPOCH) == epoch + 1, "EPOCH after the apply");
}

// correction saturation is recorded for the channel of the lane that clipped
TIC_TEST(osat_per_channel, TIC_ALL) {
  Scoreboard sb(tb);
  tb.set_source([&tb](uint64_t) {
    Word w;
    w.valid = true;
    w.s.fill(tb.sample_max());
    return w;
  });
  tb.reset(2);
  set_mode(tb, TIC_MODE_FROZEN);
  for (int c = 0; c < tb.num_ch(); ++c) {
    CoefSet s(tb.num_ch());
    s.off[c] = -TIC_OFF_CLAMP;
    s.gain[c] = TIC_GAIN_CLAMP;
    write_foreground(tb, s);
    request_apply(tb);
    run_to_window_start(tb, sb.model());
    tb.step(40);
    reg_write(tb, TIC_REG_STICKY_OSAT, 0xFFFFFFFFu);
    tb.step(20);
    const uint32_t r = reg_read(tb, TIC_REG_STICKY_OSAT);
    TIC_CHECK(r == (1u << c), "saturating channel %d only: STICKY_OSAT 0x%x", c, r);
  }
  TIC_CHECK(sb.saturated_words() > 100, "model saw only %llu saturated words",
            static_cast<unsigned long long>(sb.saturated_words()));
}

// in tracking mode the datapath uses exactly the bank that ACT_* shows, for
// every loop result swapped in; the model takes the bank from a readback in
// the middle of each window
TIC_TEST(tracking_matches_act, TIC_ALL) {
  tb.set_cycle_limit(40 * tb.window_cycles(12));
  Scoreboard sb(tb);
  const DpModel& m = sb.model();
  const CoefSet start = start_tracking(tb, m, 100);

  int synced = 0;
  int moved = 0;
  uint32_t last_epoch = reg_read(tb, TIC_REG_EPOCH);
  for (int w = 0; w < 12; ++w) {
    run_to_window_start(tb, m);
    tb.step(tb.window_cycles(12) / 4);
    const uint32_t e0 = reg_read(tb, TIC_REG_EPOCH);
    const CoefSet act = read_active(tb);
    const uint32_t e1 = reg_read(tb, TIC_REG_EPOCH);
    if (e0 != e1 || m.cycles_to_window_start() < 100) continue;
    sb.model().set_active(act, e0);
    ++synced;
    if (e0 != last_epoch) ++moved;
    last_epoch = e0;
  }
  std::printf("  %d windows synced, %d with a new loop result, %llu words compared\n", synced,
              moved, static_cast<unsigned long long>(sb.data_compared()));
  TIC_CHECK(synced >= 8, "only %d windows could be synced", synced);
  TIC_CHECK(moved >= 3, "only %d loop results swapped in", moved);
  TIC_CHECK(!(read_active(tb) == start), "the loops never changed the active bank");
  TIC_CHECK(sb.data_compared() > 8 * tb.window_cycles(12) / 2, "only %llu words compared",
            static_cast<unsigned long long>(sb.data_compared()));
}

}  // namespace tic
