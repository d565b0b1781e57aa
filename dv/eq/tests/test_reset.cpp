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

// apb master that the reset does not reach: setup in the first cycle, access
// from the next one until o_pready, and i_rst_n low for len cycles from cycle
// from of the transfer; returns the cycle that completed it
CycleIo held_transfer(Tb& tb, bool write, uint32_t addr, uint32_t data, int from, int len) {
  tb.apb_pins() = ApbPins{true, false, write, addr, data, 0xF, 0};
  const uint64_t start = tb.cycle();
  int reset_cycles = 0;

  // a transfer that never completes is stopped by the watchdog
  for (;;) {
    const uint64_t k = tb.cycle() - start;
    tb.set_rst_n(k < static_cast<uint64_t>(from) || k >= static_cast<uint64_t>(from + len));
    tb.apb_pins().penable = k > 0;
    tb.step(1);
    const CycleIo& io = tb.last();
    if (!io.rst_n) {
      ++reset_cycles;
      EQ_CHECK(!io.pready, "cycle %llu: o_pready high in reset", static_cast<unsigned long long>(io.cycle));
    } else if (io.pready) {
      break;
    }
  }
  EQ_CHECK(reset_cycles == len, "%d reset cycles driven, %d expected", reset_cycles, len);
  return tb.last();
}

// the transfer ends in the first cycle after reset with an error and no data
void check_error_end(const CycleIo& io, uint64_t first, const char* what, int len) {
  EQ_CHECK(io.cycle == first, "%s, %d-cycle reset: o_pready in cycle +%lld after the reset", what, len,
           static_cast<long long>(io.cycle - first));
  EQ_CHECK(io.pready && io.pslverr, "%s, %d-cycle reset: o_pready %d o_pslverr %d", what, len, io.pready,
           io.pslverr);
  EQ_CHECK(io.prdata == 0, "%s, %d-cycle reset: o_prdata 0x%08x", what, len, io.prdata);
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
    // in odd rounds a write is in its access phase when the reset arrives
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
    // and ends in the first of them with an error
    if (round % 4 == 3) {
      const uint64_t held = tb.cycle();
      tb.step(1);
      EQ_CHECK(log.at(held).pready && log.at(held).pslverr,
               "round %d: access held after reset not ended with PSLVERR", round);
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

// a CTRL write whose access phase is cut by a reset of 1 to 3 cycles, with the
// master holding it after the reset
EQ_TEST(reset_held_write, EQ_ALL) {
  tb.set_cycle_limit(20000);
  Scoreboard sb(tb);
  random_source(tb, 0.5, 0.0);
  tb.reset(2);
  for (int len = 1; len <= 3; ++len) {
    const uint64_t start = tb.cycle();
    const CycleIo io = held_transfer(tb, true, reg::kCtrl, reg::kModeFrozen, 1, len);
    check_error_end(io, start + 1 + len, "held CTRL write", len);

    const ApbResult r = tb.apb_read(reg::kCtrl);
    EQ_CHECK(!r.slverr && r.data == reg::kModeBypass, "%d-cycle reset: CTRL reads 0x%08x", len, r.data);
    const ApbResult w = tb.apb_write(reg::kCtrl, reg::kModeFrozen);
    EQ_CHECK(!w.slverr, "%d-cycle reset: CTRL write after the held one refused", len);
    EQ_CHECK(reg_read(tb, reg::kCtrl) == reg::kModeFrozen, "%d-cycle reset: CTRL write after the held one lost",
             len);
  }
  EQ_CHECK(sb.mismatches() == 0, "model mismatches");
}

// reset in the setup cycle only, so the access that follows has no setup
EQ_TEST(reset_held_setup, EQ_ALL) {
  tb.set_cycle_limit(20000);
  Scoreboard sb(tb);
  random_source(tb, 0.5, 0.0);
  tb.reset(2);
  for (int round = 0; round < 2; ++round) {
    reg_write(tb, reg::kCtrl, reg::kModeTracking);
    const uint64_t start = tb.cycle();
    const CycleIo w = held_transfer(tb, true, reg::kCtrl, reg::kModeFrozen, 0, 1);
    check_error_end(w, start + 1, "CTRL write with its setup in reset", 1);
    const ApbResult r = tb.apb_read(reg::kCtrl);
    EQ_CHECK(!r.slverr && r.data == reg::kModeBypass, "CTRL reads 0x%08x", r.data);

    const uint64_t read_start = tb.cycle();
    const CycleIo id = held_transfer(tb, false, reg::kId, 0, 0, 1);
    check_error_end(id, read_start + 1, "ID read with its setup in reset", 1);
    const ApbResult next = tb.apb_read(reg::kId);
    EQ_CHECK(!next.slverr && next.data == reg::kIdValue, "ID read after the held one: 0x%08x", next.data);
  }
  EQ_CHECK(sb.mismatches() == 0, "model mismatches");
}

// a read of ID with reset from its second access cycle, held after the reset
EQ_TEST(reset_held_read, EQ_ALL) {
  tb.set_cycle_limit(20000);
  Scoreboard sb(tb);
  random_source(tb, 0.5, 0.0);
  tb.reset(2);
  for (int len = 1; len <= 3; ++len) {
    const uint64_t start = tb.cycle();
    const CycleIo io = held_transfer(tb, false, reg::kId, 0, 2, len);
    check_error_end(io, start + 2 + len, "held ID read", len);

    const ApbResult r = tb.apb_read(reg::kId);
    EQ_CHECK(!r.slverr && r.data == reg::kIdValue, "%d-cycle reset: ID read after the held one: 0x%08x", len,
             r.data);
    const ApbResult w = tb.apb_write(reg::kCtrl, reg::kModeFrozen);
    EQ_CHECK(!w.slverr && reg_read(tb, reg::kCtrl) == reg::kModeFrozen, "%d-cycle reset: CTRL write after it",
             len);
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
