#include <vector>

#include "helpers.h"

namespace tic {

namespace {

constexpr uint32_t kAllEnables = TIC_CTRL_OFF_EN | TIC_CTRL_GAIN_EN | TIC_CTRL_SKEW_EN;

// stimulus profile of the stream, changed between operations
struct Profile {
  double valid = 1.0;
  double ovr = 0.0;
  int kind = 0;  // 0 uniform, 1 small, 2 extremes, 3 slow ramp
  int32_t mag = 0;
};

Word profile_word(Tb& tb, const Profile& p, uint64_t cycle) {
  std::uniform_real_distribution<double> u(0.0, 1.0);
  Word w;
  w.valid = u(tb.rng()) < p.valid;
  for (int l = 0; l < kLanes; ++l) {
    switch (p.kind) {
      case 0:
        w.s[l] = tb.rand_int(tb.sample_min(), tb.sample_max());
        break;
      case 1:
        w.s[l] = tb.rand_int(-p.mag, p.mag);
        break;
      case 2:
        w.s[l] = tb.rand_int(0, 1) ? tb.sample_min() : tb.sample_max();
        break;
      default: {
        const int64_t n = static_cast<int64_t>(cycle) * kLanes + l;
        const int32_t span = tb.sample_max() - tb.sample_min() + 1;
        w.s[l] = tb.sample_min() + static_cast<int32_t>((n * 7) % span);
        break;
      }
    }
    if (u(tb.rng()) < p.ovr) w.ovr |= static_cast<uint16_t>(1u << l);
  }
  return w;
}

Profile random_profile(Tb& tb) {
  Profile p;
  const double valids[] = {1.0, 1.0, 0.95, 0.5, 0.1, 0.0};
  p.valid = valids[tb.rand_int(0, 5)];
  p.ovr = tb.rand_int(0, 3) == 0 ? 0.01 : 0.0;
  p.kind = tb.rand_int(0, 3);
  p.mag = tb.rand_int(0, tb.sample_max());
  return p;
}

}  // namespace

// random register operations, resets and stream profiles with every output,
// register read and response compared against the model
TIC_TEST(soak_random_ops, TIC_ALL) {
  const uint64_t length = 150 * tb.window_cycles(12);
  tb.set_cycle_limit(length + 20 * tb.window_cycles(13));
  Scoreboard sb(tb);
  sb.check_double(true, 1.0);
  Profile prof;
  tb.set_source([&](uint64_t c) { return profile_word(tb, prof, c); });
  tb.reset(3);
  const DpModel& m = sb.model();
  std::vector<int> ops(16, 0);

  while (tb.cycle() < length) {
    const int op = tb.rand_int(0, 15);
    ++ops[op];
    switch (op) {
      case 0:
        prof = random_profile(tb);
        break;
      case 1:
        reg_write(tb, TIC_REG_CTRL, (tb.rand_int(0, 1) ? TIC_MODE_FROZEN : TIC_MODE_BYPASS) |
                                        (static_cast<uint32_t>(tb.rand_int(0, 7)) << 4),
                  tb.rand_int(0, 3));
        break;
      case 2: {
        const CoefSet s = tb.rand_int(0, 1) ? full_range_set(tb) : random_set(tb, 500, 2000, 400);
        write_foreground(tb, s);
        break;
      }
      case 3: {
        const int c = tb.rand_int(0, tb.num_ch() - 1);
        const uint32_t regs[] = {TIC_REG_FG_OFF(c), TIC_REG_FG_GAIN(c), TIC_REG_FG_SKEW(c)};
        // any value: illegal ones must be refused, as the model predicts
        tb.apb_write(regs[tb.rand_int(0, 2)], static_cast<uint32_t>(tb.rng()()),
                     static_cast<uint8_t>(tb.rand_int(0, 15)), tb.rand_int(0, 2));
        break;
      }
      case 4:
        request_apply(tb, tb.rand_int(0, 5));
        break;
      case 5: {
        // an apb write that completes exactly in a window start cycle
        const uint64_t ws = next_window_start(tb, m, 2);
        if (ws - tb.cycle() > 3 * tb.window_cycles(13)) break;
        const int c = tb.rand_int(0, tb.num_ch() - 1);
        const uint32_t choice[] = {TIC_REG_APPLY, TIC_REG_FG_OFF(c), TIC_REG_FG_SKEW(c), TIC_REG_CTRL,
                                   TIC_REG_WINDOW};
        const uint32_t a = choice[tb.rand_int(0, 4)];
        uint32_t v = TIC_APPLY;
        if (a == TIC_REG_FG_OFF(c)) v = static_cast<uint32_t>(tb.rand_int(-TIC_OFF_CLAMP, TIC_OFF_CLAMP));
        if (a == TIC_REG_FG_SKEW(c)) v = static_cast<uint32_t>(tb.rand_int(-TIC_SKEW_CLAMP, TIC_SKEW_CLAMP));
        if (a == TIC_REG_CTRL) v = (tb.rand_int(0, 1) ? TIC_MODE_FROZEN : TIC_MODE_BYPASS) | kAllEnables;
        if (a == TIC_REG_WINDOW) v = static_cast<uint32_t>(tb.rand_int(12, 13));
        tb.apb_write(a, v, 0xF, tb.write_idle_for(ws));
        break;
      }
      case 6:
        tb.apb_write(TIC_REG_WINDOW, static_cast<uint32_t>(tb.rand_int(11, 13)),
                     static_cast<uint8_t>(tb.rand_int(0, 15)));
        break;
      case 7:
      case 8: {
        // reads of any register, mapped or not
        const uint32_t a = tb.rand_int(0, 3) == 0 ? static_cast<uint32_t>(tb.rand_int(0, 0xFFF))
                                                  : static_cast<uint32_t>(tb.rand_int(0, 0x3FF) * 4);
        tb.apb_read(a, tb.rand_int(0, 2));
        break;
      }
      case 9:
        read_active(tb);
        break;
      case 10: {
        const uint32_t a[] = {TIC_REG_STICKY_OVR, TIC_REG_STICKY_OSAT, TIC_REG_IRQ_STATUS, TIC_REG_IRQ_EN};
        tb.apb_write(a[tb.rand_int(0, 3)], static_cast<uint32_t>(tb.rng()()),
                     static_cast<uint8_t>(tb.rand_int(0, 15)));
        break;
      }
      case 11:
        if (tb.rand_int(0, 3) == 0) tb.reset(tb.rand_int(1, 16));
        break;
      case 12: {
        // writes anywhere, including read-only and unmapped addresses
        const uint32_t a = static_cast<uint32_t>(tb.rand_int(0, 0x7FF)) * 2;
        // mode and window are left to their own operations, to stay out of
        // tracking and out of long windows
        if ((a & ~3u) == TIC_REG_CTRL || (a & ~3u) == TIC_REG_WINDOW) break;
        tb.apb_write(a, static_cast<uint32_t>(tb.rng()()), static_cast<uint8_t>(tb.rand_int(0, 15)));
        break;
      }
      default:
        tb.step(static_cast<uint64_t>(tb.rand_int(0, 200)));
        break;
    }
  }
  tb.step(50);
  std::printf("  %llu words compared, %llu against the double model, %llu apb cycles\n",
              static_cast<unsigned long long>(sb.data_compared()),
              static_cast<unsigned long long>(sb.double_compared()),
              static_cast<unsigned long long>(sb.apb_compared()));
  TIC_CHECK(sb.data_compared() > length / 4, "only %llu words compared",
            static_cast<unsigned long long>(sb.data_compared()));
  TIC_CHECK(ops[4] > 10 && ops[5] > 10 && ops[11] > 10, "too few applies, timed writes or resets");
}

}  // namespace tic
