#include <cstdio>
#include <vector>

#include "helpers.h"

namespace eq {

namespace {

// the registers that a reset returns to zero, and the mode to bypass
void check_reset_state(Tb& tb, const char* when) {
  for (uint32_t a : {reg::kCtrl, reg::kApply, reg::kSwapCount, reg::kStatus, reg::kStickyOvr,
                     reg::kStickyOsat, reg::kIrqEn, reg::kIrqStatus}) {
    const uint32_t r = reg_read(tb, a);
    EQ_CHECK(r == 0, "%s: 0x%03x reads 0x%08x", when, a, r);
  }
  for (int p = 0; p < tb.orders(); ++p)
    for (int c = 0; c < tb.num_ch(); ++c) {
      EQ_CHECK(reg_read(tb, reg::fg(p, c)) == 0, "%s: FG[%d][%d] not zero", when, p, c);
      EQ_CHECK(reg_read(tb, reg::act(p, c)) == 0, "%s: ACT[%d][%d] not zero", when, p, c);
    }
}

// frozen with a full-range set, overrange and saturation under way and the
// interrupt raised
void busy_state(Tb& tb) {
  write_foreground(tb, full_range_set(tb));
  request_apply(tb);
  set_mode(tb, reg::kModeFrozen);
  reg_write(tb, reg::kIrqEn, reg::kIrqSaturation);
  write_foreground(tb, random_set(tb, 1.0));
}

}  // namespace

// resets of 1 to 20 cycles under traffic: o_valid, o_pready and o_irq low in
// every reset cycle (checked by the harness), words in flight leave invalid
// (checked against the model), and every register back at reset
EQ_TEST(reset_under_traffic, EQ_ALL) {
  Scoreboard sb(tb);
  random_source(tb, 0.9, 0.05);
  tb.set_random_idle(3);
  PortLog log(tb);
  tb.reset(3);
  int irq_at_reset = 0;
  for (int round = 0; round < 8; ++round) {
    busy_state(tb);
    tb.step(static_cast<uint64_t>(tb.rand_int(0, 30)));
    irq_at_reset += tb.last().irq;
    const int len = round == 0 ? 1 : tb.rand_int(1, 20);
    // in odd rounds a write is in its access phase when the reset arrives, and
    // is abandoned
    if (round % 2) {
      tb.apb_pins() = ApbPins{true, false, true, reg::kCtrl, reg::kModeTracking, 0xF, 0};
      tb.step(1);
      tb.apb_pins().penable = true;
    }
    const uint64_t r0 = tb.cycle();
    tb.set_rst_n(false);
    tb.step(static_cast<uint64_t>(len));
    // no overrange after the reset, so the sticky bits stay at their reset value
    random_source(tb, 0.9, 0.0);
    tb.set_rst_n(true);
    // an access phase held into the cycles after reset has no setup of its own
    // and must not complete
    if (round % 4 == 3) {
      const uint64_t held = tb.cycle();
      tb.step(2);
      for (uint64_t t = held; t < tb.cycle(); ++t)
        EQ_CHECK(!log.at(t).pready, "round %d: o_pready for an access with no setup after reset",
                 round);
    }
    tb.apb_pins() = ApbPins{};
    tb.step(kLatency + 1);
    for (uint64_t t = r0; t < r0 + len + kLatency; ++t)
      EQ_CHECK(!log.at(t).out.valid, "round %d: o_valid in cycle %llu, reset from %llu for %d cycles",
               round, static_cast<unsigned long long>(t), static_cast<unsigned long long>(r0), len);
    check_reset_state(tb, "after a reset under traffic");
    random_source(tb, 0.9, 0.05);
    tb.step(static_cast<uint64_t>(tb.rand_int(10, 100)));
  }
  EQ_CHECK(irq_at_reset > 4, "o_irq was high at only %d of 8 resets", irq_at_reset);
  EQ_CHECK(sb.data_compared() > 2000, "only %llu words compared",
           static_cast<unsigned long long>(sb.data_compared()));
}

// a word and an apb access in the first cycle after reset are both accepted
EQ_TEST(reset_first_cycle, EQ_ALL) {
  Scoreboard sb(tb);
  PortLog log(tb);
  random_source(tb, 1.0, 0.0);
  tb.reset(2);
  for (int round = 0; round < 6; ++round) {
    busy_state(tb);
    tb.step(7);
    tb.reset(1 + round % 3);
    const uint64_t first = tb.cycle();
    // setup of a write in the first cycle, so the write completes in the second
    const bool write_first = round % 2 == 0;
    if (write_first) {
      const ApbResult w = tb.apb_write(reg::kCtrl, reg::kModeFrozen, 0xF, 0);
      EQ_CHECK(!w.slverr && w.cycle == first + 1, "write from the first cycle completes in %llu",
               static_cast<unsigned long long>(w.cycle - first));
      EQ_CHECK(reg_read(tb, reg::kCtrl) == reg::kModeFrozen, "CTRL write from the first cycle lost");
    } else {
      const ApbResult r = tb.apb_read(reg::kId, 0);
      EQ_CHECK(!r.slverr && r.data == 0x54494551u && r.cycle == first + 2,
               "read from the first cycle: data 0x%08x in cycle +%llu", r.data,
               static_cast<unsigned long long>(r.cycle - first));
    }
    tb.run_until(first + kLatency + 1);
    const OutWord& o = log.at(first + kLatency).out;
    EQ_CHECK(o.valid, "word of the first cycle after reset did not leave");
    for (int l = 0; l < kLanes && o.valid; ++l)
      EQ_CHECK(o.y[l] == log.at(first).in.s[l] * (1 << tb.shift()),
               "word of the first cycle after reset, lane %d: %d", l, o.y[l]);
    EQ_CHECK(!log.at(first + kLatency - 1).out.valid, "o_valid in the cycle before the first word");
  }
  EQ_CHECK(sb.mismatches() == 0, "model mismatches");
}

// a reset in the cycle in which an apply is pending discards it and clears
// the banks
EQ_TEST(reset_pending_apply, EQ_ALL) {
  Scoreboard sb(tb);
  random_source(tb, 0.9, 0.0, 0.5);
  tb.reset(2);
  for (int round = 0; round < 4; ++round) {
    set_mode(tb, reg::kModeFrozen);
    write_foreground(tb, full_range_set(tb));
    const uint64_t t = request_apply(tb, 0);
    EQ_CHECK(tb.cycle() == t + 1, "harness: apply returned late");
    tb.reset(1 + round);
    check_reset_state(tb, "after a reset with the apply pending");
    EQ_CHECK(sb.model().swaps() == static_cast<uint64_t>(0), "model swapped");
  }
  EQ_CHECK(sb.data_compared() > 300, "only %llu words compared",
           static_cast<unsigned long long>(sb.data_compared()));
}

}  // namespace eq
