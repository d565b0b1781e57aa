#include "helpers.h"

namespace tic {

namespace {

constexpr uint32_t kAllEnables = TIC_CTRL_OFF_EN | TIC_CTRL_GAIN_EN | TIC_CTRL_SKEW_EN;

void traffic(Tb& tb, double valid_prob, double ovr_prob) {
  tb.set_source([&tb, valid_prob, ovr_prob](uint64_t) {
    return random_source_word(tb, valid_prob, ovr_prob, tb.sample_min(), tb.sample_max());
  });
}

// registers that a reset must return, checked against the model
void check_reset_state(Tb& tb, const DpModel& m, const char* when, bool with_ctrl = true) {
  if (with_ctrl) {
    const uint32_t r = reg_read(tb, TIC_REG_CTRL);
    TIC_CHECK(r == m.reset_value(TIC_REG_CTRL), "%s: CTRL reads 0x%08x", when, r);
  }
  for (uint32_t a : {TIC_REG_APPLY, TIC_REG_WINDOW, TIC_REG_STEP, TIC_REG_EPOCH,
                     TIC_REG_IRQ_EN, TIC_REG_CONV_OFF, TIC_REG_CONV_WIN, TIC_REG_POW_MIN}) {
    const uint32_t r = reg_read(tb, a);
    TIC_CHECK(r == m.reset_value(a), "%s: 0x%03x reads 0x%08x, reset value 0x%08x", when, a, r,
              m.reset_value(a));
  }
  for (int c = 0; c < tb.num_ch(); ++c) {
    for (uint32_t a : {TIC_REG_FG_OFF(c), TIC_REG_FG_GAIN(c), TIC_REG_FG_SKEW(c),
                       TIC_REG_ACT_OFF(c), TIC_REG_ACT_GAIN(c), TIC_REG_ACT_SKEW(c)}) {
      const uint32_t r = reg_read(tb, a);
      TIC_CHECK(r == 0, "%s: 0x%03x reads 0x%08x, expected 0", when, a, r);
    }
  }
}

void load_and_freeze(Tb& tb, const DpModel& m) {
  reg_write(tb, TIC_REG_CTRL, TIC_MODE_FROZEN | kAllEnables);
  write_foreground(tb, full_range_set(tb));
  request_apply(tb);
  run_to_window_start(tb, m);
}

// apb master that the reset does not reach: setup in the first cycle, access
// from the next one until o_pready, and i_rst_n low for len cycles from cycle
// from of the transfer; returns the cycle that completed it
CycleIo held_transfer(Tb& tb, bool write, uint32_t addr, uint32_t data, int from, int len) {
  ApbPins& p = tb.apb_pins();
  p = ApbPins{};
  p.psel = true;
  p.pwrite = write;
  p.paddr = addr;
  p.pwdata = data;
  p.pstrb = 0xF;
  const uint64_t start = tb.cycle();
  int reset_cycles = 0;

  // a transfer that never completes is stopped by the watchdog
  for (;;) {
    const uint64_t k = tb.cycle() - start;
    tb.set_rst_n(k < static_cast<uint64_t>(from) || k >= static_cast<uint64_t>(from + len));
    p.penable = k > 0;
    tb.step(1);
    const CycleIo& io = tb.last();
    if (!io.rst_n) {
      ++reset_cycles;
      TIC_CHECK(!io.pready, "cycle %llu: o_pready high in reset", static_cast<unsigned long long>(io.cycle));
    } else if (io.pready) {
      break;
    }
  }
  TIC_CHECK(reset_cycles == len, "%d reset cycles driven, %d expected", reset_cycles, len);
  return tb.last();
}

// the transfer ends in the first cycle after reset with an error and no data
void check_error_end(const CycleIo& io, uint64_t first, const char* what, int len) {
  TIC_CHECK(io.cycle == first, "%s, %d-cycle reset: o_pready in cycle +%lld after the reset", what, len,
            static_cast<long long>(io.cycle - first));
  TIC_CHECK(io.pready && io.pslverr, "%s, %d-cycle reset: o_pready %d o_pslverr %d", what, len, io.pready,
            io.pslverr);
  TIC_CHECK(io.prdata == 0, "%s, %d-cycle reset: o_prdata 0x%08x", what, len, io.prdata);
}

}  // namespace

// reset under traffic: o_valid low in every reset cycle and for every word in
// flight, clean restart after
TIC_TEST(reset_under_traffic, TIC_ALL) {
  Scoreboard sb(tb);
  traffic(tb, 0.9, 0.02);
  tb.reset(3);
  const DpModel& m = sb.model();
  for (int round = 0; round < 6; ++round) {
    load_and_freeze(tb, m);
    reg_write(tb, TIC_REG_WINDOW, 13);
    reg_write(tb, TIC_REG_IRQ_EN, TIC_IRQ_SATURATION);
    tb.step(tb.rand_int(0, 40));
    const uint64_t r0 = tb.cycle();
    const int len = (round == 0) ? 1 : tb.rand_int(1, 20);
    tb.reset(len);
    // nothing of the words before the reset may leave
    bool leaked = false;
    const int id = tb.add_observer([&](const CycleIo& io) {
      if (io.cycle < r0 + len + kLatency && io.out.valid) leaked = true;
    });
    tb.step(kLatency);
    tb.remove_observer(id);
    TIC_CHECK(!leaked, "a word from before the reset of cycle %llu left valid",
              static_cast<unsigned long long>(r0));
    check_reset_state(tb, m, "after reset under traffic");
    tb.step(tb.rand_int(10, 200));
  }
  TIC_CHECK(sb.data_compared() > 2000, "only %llu words compared",
            static_cast<unsigned long long>(sb.data_compared()));
}

// a reset discards a pending apply
TIC_TEST(reset_apply_pending, TIC_ALL) {
  Scoreboard sb(tb);
  traffic(tb, 0.8, 0.0);
  tb.reset(2);
  const DpModel& m = sb.model();
  reg_write(tb, TIC_REG_CTRL, TIC_MODE_FROZEN | kAllEnables);
  write_foreground(tb, full_range_set(tb));
  if (m.cycles_to_window_start() < 20) run_to_window_start(tb, m), tb.step(2);
  request_apply(tb);
  TIC_CHECK(reg_read(tb, TIC_REG_APPLY) == 1, "apply not pending");
  tb.reset(2);
  TIC_CHECK(reg_read(tb, TIC_REG_APPLY) == 0, "apply still pending after reset");
  TIC_CHECK(!(reg_read(tb, TIC_REG_STATUS) & TIC_STATUS_APPLY_PENDING), "APPLY_PENDING after reset");
  reg_write(tb, TIC_REG_CTRL, TIC_MODE_FROZEN | kAllEnables);
  for (int i = 0; i < 3; ++i) {
    run_to_window_start(tb, m);
    tb.step(5);
  }
  TIC_CHECK(reg_read(tb, TIC_REG_EPOCH) == 0, "EPOCH moved after a discarded apply");
  check_reset_state(tb, m, "after the discarded apply", false);
  TIC_CHECK(sb.data_compared() > 1000, "only %llu words compared",
            static_cast<unsigned long long>(sb.data_compared()));
}

// a word and an apb access in the first cycle after reset are accepted
TIC_TEST(reset_first_cycle, TIC_ALL) {
  Scoreboard sb(tb);
  tb.capture(true);
  const DpModel& m = sb.model();
  for (int round = 0; round < 4; ++round) {
    // frozen with a nonzero set before the reset
    traffic(tb, 1.0, 0.0);
    tb.reset(2);
    load_and_freeze(tb, m);
    tb.step(7);
    tb.clear_source();
    tb.set_rst_n(false);
    tb.step(static_cast<uint64_t>(round + 1));
    tb.set_rst_n(true);

    const uint64_t first = tb.cycle();
    Word w = tb.random_word(1.0, 0.0);
    w.ovr = 0x8001;
    tb.push_word(w);
    if (round % 2 == 0) {
      // write in the first cycle: setup now, access next
      const ApbResult r = tb.apb_write(TIC_REG_FG_GAIN(0), 1234);
      TIC_CHECK(!r.slverr && r.cycle == first + 1, "write with setup in the first cycle after reset");
      TIC_CHECK(reg_read(tb, TIC_REG_FG_GAIN(0)) == 1234, "write in the first cycle after reset lost");
    } else {
      const ApbResult r = tb.apb_read(TIC_REG_ID);
      TIC_CHECK(!r.slverr && r.data == TIC_BLOCK_ID && r.cycle == first + 2,
                "read with setup in the first cycle after reset: 0x%08x in cycle %llu", r.data,
                static_cast<unsigned long long>(r.cycle));
    }
    tb.run_until(first + kLatency + 1);
    const OutWord& o = tb.captured()[first + kLatency];
    TIC_CHECK(o.valid && o.ovr == 0x8001, "first word after reset: o_valid %d o_ovr 0x%04x", o.valid,
              o.ovr);
    for (int l = 0; l < kLanes; ++l)
      TIC_CHECK(o.y[l] == w.s[l] * (1 << (16 - tb.data_w())), "first word lane %d: %d, expected %d", l,
                o.y[l], w.s[l] * (1 << (16 - tb.data_w())));
    TIC_CHECK(m.last_window_start() == first, "model: the first cycle after reset starts a window");
  }
}

// a one-cycle reset is a full reset
TIC_TEST(reset_one_cycle, TIC_ALL) {
  Scoreboard sb(tb);
  traffic(tb, 1.0, 0.05);
  tb.reset(1);
  const DpModel& m = sb.model();
  for (int round = 0; round < 3; ++round) {
    load_and_freeze(tb, m);
    reg_write(tb, TIC_REG_IRQ_EN, TIC_IRQ_SATURATION);
    tb.step(tb.rand_int(3, 30));
    TIC_CHECK(tb.last().irq, "o_irq low with overrange traffic");
    tb.reset(1);
    TIC_CHECK(!tb.last().irq, "o_irq high in the reset cycle");
    tb.step(kLatency + 2);
    // the first window starts with the first cycle after the reset
    write_foreground(tb, random_set(tb, 100, 100, 100));
    reg_write(tb, TIC_REG_CTRL, TIC_MODE_FROZEN | kAllEnables);
    request_apply(tb);
    run_to_window_start(tb, m);
    tb.step(40);
    TIC_CHECK(reg_read(tb, TIC_REG_EPOCH) == 1, "EPOCH after the apply following a one-cycle reset");
  }
  TIC_CHECK(sb.data_compared() > 1000, "only %llu words compared",
            static_cast<unsigned long long>(sb.data_compared()));
}

// an apb transfer that its master drops at reset has no effect
TIC_TEST(reset_abandons_apb, TIC_ALL) {
  Scoreboard sb(tb);
  traffic(tb, 0.5, 0.0);
  tb.reset(2);
  for (int len : {1, 3}) {
    ApbPins& p = tb.apb_pins();
    p = ApbPins{};
    p.psel = true;
    p.pwrite = true;
    p.paddr = TIC_REG_WINDOW;
    p.pwdata = 20;
    p.pstrb = 0xF;
    tb.step(1);
    p.penable = true;
    tb.set_rst_n(false);
    tb.step(static_cast<uint64_t>(len));
    p = ApbPins{};
    tb.set_rst_n(true);
    tb.step(2);
    TIC_CHECK(reg_read(tb, TIC_REG_WINDOW) == 12, "write abandoned by reset took effect");
  }
  // a read abandoned in its wait cycle
  ApbPins& p = tb.apb_pins();
  p = ApbPins{};
  p.psel = true;
  p.paddr = TIC_REG_ID;
  tb.step(1);
  p.penable = true;
  tb.step(1);
  tb.set_rst_n(false);
  tb.step(1);
  p = ApbPins{};
  tb.set_rst_n(true);
  tb.step(1);
  TIC_CHECK(reg_read(tb, TIC_REG_ID) == TIC_BLOCK_ID, "ID after an abandoned read");
}

// a write to CONV_WIN whose access phase is cut by a reset of 1 to 3 cycles,
// with the master holding it after the reset
TIC_TEST(reset_held_write, TIC_ALL) {
  tb.set_cycle_limit(20000);
  Scoreboard sb(tb);
  traffic(tb, 0.5, 0.0);
  tb.reset(2);
  const uint32_t conv_win = sb.model().reset_value(TIC_REG_CONV_WIN);
  for (int len = 1; len <= 3; ++len) {
    const uint64_t start = tb.cycle();
    const CycleIo io = held_transfer(tb, true, TIC_REG_CONV_WIN, 77, 1, len);
    check_error_end(io, start + 1 + len, "held CONV_WIN write", len);

    const ApbResult r = tb.apb_read(TIC_REG_CONV_WIN);
    TIC_CHECK(!r.slverr && r.data == conv_win, "%d-cycle reset: CONV_WIN reads 0x%08x, reset value 0x%08x",
              len, r.data, conv_win);
    const ApbResult w = tb.apb_write(TIC_REG_CONV_WIN, 77);
    TIC_CHECK(!w.slverr, "%d-cycle reset: CONV_WIN write after the held one refused", len);
    TIC_CHECK(reg_read(tb, TIC_REG_CONV_WIN) == 77, "%d-cycle reset: CONV_WIN write after the held one lost",
              len);
  }
}

// reset in the setup cycle only, so the access that follows has no setup
TIC_TEST(reset_held_setup, TIC_ALL) {
  tb.set_cycle_limit(20000);
  Scoreboard sb(tb);
  traffic(tb, 0.5, 0.0);
  tb.reset(2);
  const uint32_t conv_win = sb.model().reset_value(TIC_REG_CONV_WIN);
  for (int round = 0; round < 2; ++round) {
    reg_write(tb, TIC_REG_CONV_WIN, 20);
    const uint64_t start = tb.cycle();
    const CycleIo w = held_transfer(tb, true, TIC_REG_CONV_WIN, 77, 0, 1);
    check_error_end(w, start + 1, "CONV_WIN write with its setup in reset", 1);
    const ApbResult r = tb.apb_read(TIC_REG_CONV_WIN);
    TIC_CHECK(!r.slverr && r.data == conv_win, "CONV_WIN reads 0x%08x, reset value 0x%08x", r.data, conv_win);

    const uint64_t read_start = tb.cycle();
    const CycleIo id = held_transfer(tb, false, TIC_REG_ID, 0, 0, 1);
    check_error_end(id, read_start + 1, "ID read with its setup in reset", 1);
    const ApbResult next = tb.apb_read(TIC_REG_ID);
    TIC_CHECK(!next.slverr && next.data == TIC_BLOCK_ID, "ID read after the held one: 0x%08x", next.data);
  }
}

// a read of ID with reset from its second access cycle, held after the reset
TIC_TEST(reset_held_read, TIC_ALL) {
  tb.set_cycle_limit(20000);
  Scoreboard sb(tb);
  traffic(tb, 0.5, 0.0);
  tb.reset(2);
  for (int len = 1; len <= 3; ++len) {
    const uint64_t start = tb.cycle();
    const CycleIo io = held_transfer(tb, false, TIC_REG_ID, 0, 2, len);
    check_error_end(io, start + 2 + len, "held ID read", len);

    const ApbResult r = tb.apb_read(TIC_REG_ID);
    TIC_CHECK(!r.slverr && r.data == TIC_BLOCK_ID, "%d-cycle reset: ID read after the held one: 0x%08x", len,
              r.data);
    const ApbResult w = tb.apb_write(TIC_REG_CONV_WIN, 77);
    TIC_CHECK(!w.slverr && reg_read(tb, TIC_REG_CONV_WIN) == 77, "%d-cycle reset: CONV_WIN write after it",
              len);
  }
}

// SATURATION from overrange: raised per event, masked by IRQ_EN, cleared by W1C
TIC_TEST(irq_overrange, TIC_ALL) {
  Scoreboard sb(tb);
  tb.set_source([&tb](uint64_t) { return random_source_word(tb, 1.0, 0.0, -500, 500); });
  tb.reset(2);
  TIC_CHECK(reg_read(tb, TIC_REG_IRQ_STATUS) == 0, "IRQ_STATUS after reset");

  auto overrange_on = [&](int lane, bool valid) {
    Word w = tb.random_word(1.0, 0.0);
    w.valid = valid;
    w.ovr = static_cast<uint16_t>(1u << lane);
    tb.push_word(w);
    tb.step(30);
  };

  // an overrange on an invalid word is no event
  overrange_on(3, false);
  TIC_CHECK(reg_read(tb, TIC_REG_STICKY_OVR) == 0, "STICKY_OVR from an invalid word");
  TIC_CHECK(reg_read(tb, TIC_REG_IRQ_STATUS) == 0, "SATURATION from an invalid word");

  // masked: status set, o_irq low
  // channel 1, through a lane above NUM_CH where there is one
  const int lane = (tb.num_ch() + 1) % kLanes;
  overrange_on(lane, true);
  TIC_CHECK(reg_read(tb, TIC_REG_STICKY_OVR) == (1u << (lane % tb.num_ch())),
            "STICKY_OVR after an overrange on lane %d", lane);
  TIC_CHECK(reg_read(tb, TIC_REG_IRQ_STATUS) == TIC_IRQ_SATURATION, "SATURATION not set");
  TIC_CHECK(!tb.last().irq, "o_irq high while masked");
  reg_write(tb, TIC_REG_IRQ_EN, TIC_IRQ_CONVERGED | TIC_IRQ_FREEZE);
  tb.step(2);
  TIC_CHECK(!tb.last().irq, "o_irq high with only other enables");
  reg_write(tb, TIC_REG_IRQ_EN, TIC_IRQ_SATURATION);
  tb.step(2);
  TIC_CHECK(tb.last().irq, "o_irq low with SATURATION pending and enabled");

  // cleared by W1C of its own bit only
  reg_write(tb, TIC_REG_IRQ_STATUS, TIC_IRQ_CONVERGED | TIC_IRQ_FREEZE);
  tb.step(2);
  TIC_CHECK(tb.last().irq, "W1C of other bits cleared SATURATION");
  reg_write(tb, TIC_REG_IRQ_STATUS, TIC_IRQ_SATURATION, 0);
  tb.step(2);
  TIC_CHECK(!tb.last().irq, "o_irq high after the W1C");
  TIC_CHECK(reg_read(tb, TIC_REG_IRQ_STATUS) == 0, "IRQ_STATUS after the W1C");

  // raised again while the sticky bit is still set
  overrange_on(lane, true);
  TIC_CHECK(reg_read(tb, TIC_REG_IRQ_STATUS) == TIC_IRQ_SATURATION,
            "SATURATION not raised by a second overrange on a set sticky bit");
  TIC_CHECK(tb.last().irq, "o_irq low after the second overrange");

  // w1c only on strobed bytes
  tb.apb_write(TIC_REG_STICKY_OVR, 0xFFFFFFFFu, 0x0);
  tb.apb_write(TIC_REG_IRQ_STATUS, 0xFFFFFFFFu, 0xE);
  TIC_CHECK(reg_read(tb, TIC_REG_STICKY_OVR) == (1u << (lane % tb.num_ch())),
            "W1C without strobes cleared STICKY_OVR");
  TIC_CHECK(reg_read(tb, TIC_REG_IRQ_STATUS) == TIC_IRQ_SATURATION,
            "W1C without byte 0 cleared IRQ_STATUS");

  // every channel through every lane
  reg_write(tb, TIC_REG_STICKY_OVR, 0xFFFFFFFFu);
  tb.step(2);
  TIC_CHECK(reg_read(tb, TIC_REG_STICKY_OVR) == 0, "STICKY_OVR not cleared");
  for (int l = 0; l < kLanes; ++l) {
    overrange_on(l, true);
    const uint32_t r = reg_read(tb, TIC_REG_STICKY_OVR);
    TIC_CHECK(r == (1u << (l % tb.num_ch())), "lane %d: STICKY_OVR 0x%x", l, r);
    reg_write(tb, TIC_REG_STICKY_OVR, r);
    tb.step(2);
  }

  // low in reset, including its first cycle
  overrange_on(0, true);
  TIC_CHECK(tb.last().irq, "o_irq low before the reset");
  tb.reset(1);
  TIC_CHECK(!tb.last().irq, "o_irq high in the reset cycle");
  tb.step(1);
  TIC_CHECK(!tb.last().irq, "o_irq high after reset");
  TIC_CHECK(reg_read(tb, TIC_REG_IRQ_STATUS) == 0 && reg_read(tb, TIC_REG_IRQ_EN) == 0,
            "interrupt registers after reset");
}

// o_valid is low in every reset cycle, so o_ovr must be zero there as well
TIC_TEST(reset_ovr_zero, TIC_ALL) {
  Word w;
  w.valid = true;
  w.ovr = 0xFFFF;
  tb.set_source([w](uint64_t) { return w; });
  tb.reset(2);
  uint64_t reset_cycles = 0;
  const int id = tb.add_observer([&](const CycleIo& io) {
    if (io.rst_n) return;
    ++reset_cycles;
    TIC_CHECK(io.out.ovr == 0, "cycle %llu: o_ovr 0x%04x in reset",
              static_cast<unsigned long long>(io.cycle), io.out.ovr);
  });
  for (int len : {1, 2, 5, 13}) {
    tb.step(30);
    tb.reset(len);
  }
  tb.remove_observer(id);
  TIC_CHECK(reset_cycles == 21, "%llu reset cycles observed", static_cast<unsigned long long>(reset_cycles));
}

// overrange words presented in reset leave no event behind
TIC_TEST(reset_drops_events, TIC_ALL) {
  bool dirty = true;
  tb.set_source([&](uint64_t) {
    Word w = tb.random_word(1.0, 0.0);
    if (dirty) w.ovr = 0xFFFF;
    return w;
  });
  tb.reset(2);
  for (int len : {1, 2, 4}) {
    dirty = true;
    tb.step(20);
    tb.set_rst_n(false);
    tb.step(static_cast<uint64_t>(len));
    tb.set_rst_n(true);
    dirty = false;
    tb.step(30);
    TIC_CHECK(reg_read(tb, TIC_REG_STICKY_OVR) == 0, "STICKY_OVR set by words in a %d-cycle reset", len);
    TIC_CHECK(reg_read(tb, TIC_REG_IRQ_STATUS) == 0, "IRQ_STATUS set by words in a %d-cycle reset", len);
  }
}

// a loop result pending at reset is discarded
TIC_TEST(reset_discards_result, TIC_ALL) {
  tb.set_cycle_limit(40 * tb.window_cycles(12));
  Scoreboard sb(tb);
  const DpModel& m = sb.model();
  start_tracking(tb, m, 200);
  bool caught = false;
  for (int i = 0; i < 2000 && !caught; ++i) {
    caught = (reg_read(tb, TIC_REG_STATUS) & TIC_STATUS_RESULT_PENDING) != 0;
    if (!caught) tb.step(8);
  }
  TIC_REQUIRE(caught, "no loop result became pending in tracking mode");
  tb.reset(1);
  // straight back to tracking, so only a result that survived the reset could
  // swap at the next window start
  set_mode(tb, TIC_MODE_TRACKING);
  TIC_CHECK(!(reg_read(tb, TIC_REG_STATUS) & TIC_STATUS_RESULT_PENDING), "result pending after reset");
  run_to_window_start(tb, m);
  tb.step(10);
  TIC_CHECK(reg_read(tb, TIC_REG_EPOCH) == 0, "a swap at the first window start after reset");
  TIC_CHECK(read_active(tb) == CoefSet(tb.num_ch()), "active bank not the identity set after reset");
}

}  // namespace tic
