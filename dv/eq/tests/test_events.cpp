#include <cstdio>
#include <vector>

#include "helpers.h"

namespace eq {

namespace {

Word ovr_word(Tb& tb, int ch) {
  Word w = random_word(tb, 1.0, 0.0, -100, 100);
  w.ovr = static_cast<uint16_t>(1u << ch);
  return w;
}

Word quiet_word(Tb& tb) { return random_word(tb, 1.0, 0.0, -100, 100); }

// queue quiet words so that the next pushed word is presented in cycle t
void queue_until(Tb& tb, uint64_t t) {
  EQ_REQUIRE(t >= tb.cycle() + tb.queued(), "cannot present a word in cycle %llu",
             static_cast<unsigned long long>(t));
  while (tb.cycle() + tb.queued() < t) tb.push_word(quiet_word(tb));
}

}  // namespace

// a W1C write and a new event on the same bit in one cycle leave the bit set;
// an event one cycle earlier is cleared by the write (STICKY_OVR, STICKY_OSAT
// and IRQ_STATUS)
EQ_TEST(event_w1c_meets_event, EQ_ALL) {
  Scoreboard sb(tb);
  tb.set_source([&tb](uint64_t) { return quiet_word(tb); });
  tb.reset(2);
  // every channel's gain raised, so a rail sample saturates and a quiet one
  // does not
  CoefSet raised(tb.orders(), tb.num_ch());
  for (int c = 0; c < tb.num_ch(); ++c) raised.at(0, c) = -coef_clamp(0);
  write_foreground(tb, raised);
  request_apply(tb);
  set_mode(tb, reg::kModeFrozen);
  auto event_word = [&tb](int ch, bool saturate) {
    Word w = quiet_word(tb);
    if (saturate) {
      for (int l = ch; l < kLanes; l += tb.num_ch()) w.s[l] = tb.sample_max();
    } else {
      w.ovr = static_cast<uint16_t>(1u << ch);
    }
    return w;
  };
  int kept = 0;
  int cleared = 0;
  const int rounds = 6 * tb.num_ch();
  for (int round = 0; round < rounds; ++round) {
    const int ch = (round / 2) % tb.num_ch();
    const bool same = round % 2 == 0;
    const int variant = (round / 2) % 3;
    const bool saturate = variant == 2;
    const uint32_t addr = variant == 0 ? reg::kStickyOvr : variant == 1 ? reg::kIrqStatus : reg::kStickyOsat;
    const uint32_t bit = variant == 1 ? reg::kIrqSaturation : 1u << ch;
    // the delay from a word to its event
    const uint64_t delay = saturate ? kLatency : 1;
    // the bits set beforehand by an earlier event
    tb.push_word(event_word(ch, saturate));
    tb.step(kLatency + 4);
    EQ_CHECK(reg_read(tb, addr) == bit, "0x%03x before the clear", addr);
    EQ_CHECK(reg_read(tb, reg::kIrqStatus) == reg::kIrqSaturation, "IRQ_STATUS before the clear");
    // the write completes in t, and the new event sets at the edge ending
    // t (same) or t - 1
    const uint64_t t = tb.cycle() + kLatency + 8;
    queue_until(tb, t - delay - (same ? 0 : 1));
    tb.push_word(event_word(ch, saturate));
    const ApbResult w = tb.apb_write(addr, bit, 0xF, tb.write_idle_for(t));
    EQ_CHECK(w.cycle == t, "harness: write completed in %llu, not %llu",
             static_cast<unsigned long long>(w.cycle), static_cast<unsigned long long>(t));
    tb.step(2);
    const uint32_t r = reg_read(tb, addr);
    if (EQ_CHECK(r == (same ? bit : 0u), "W1C of 0x%03x %s the event: reads 0x%04x", addr,
                 same ? "in the cycle of" : "one cycle after", r))
      (same ? kept : cleared) += 1;
    reg_write(tb, reg::kStickyOvr, 0xFFFFu);
    reg_write(tb, reg::kStickyOsat, 0xFFFFu);
    reg_write(tb, reg::kIrqStatus, reg::kIrqSaturation);
  }
  EQ_CHECK(kept == rounds / 2 && cleared == rounds / 2, "kept %d, cleared %d", kept, cleared);
  EQ_CHECK(sb.saturated_words() >= static_cast<uint64_t>(rounds / 3), "only %llu saturated words",
           static_cast<unsigned long long>(sb.saturated_words()));
  EQ_CHECK(sb.mismatches() == 0, "model mismatches");
}

// an IRQ_EN write and a new event in one cycle: o_irq follows both from the
// next cycle
EQ_TEST(event_irq_en_meets_event, EQ_ALL) {
  Scoreboard sb(tb);
  tb.set_source([&tb](uint64_t) { return quiet_word(tb); });
  PortLog log(tb);
  tb.reset(2);
  for (int round = 0; round < 8; ++round) {
    reg_write(tb, reg::kIrqStatus, reg::kIrqSaturation);
    reg_write(tb, reg::kIrqEn, 0);
    tb.step(4);
    const uint64_t t = tb.cycle() + 6;
    queue_until(tb, t - 1);
    tb.push_word(ovr_word(tb, round % tb.num_ch()));
    tb.apb_write(reg::kIrqEn, reg::kIrqSaturation, 0xF, tb.write_idle_for(t));
    tb.step(3);
    EQ_CHECK(!log.at(t).irq, "o_irq in the cycle of the IRQ_EN write");
    EQ_CHECK(log.at(t + 1).irq, "o_irq low in the cycle after the IRQ_EN write and the event");
  }
  EQ_CHECK(sb.mismatches() == 0, "model mismatches");
}

// an apply in bypass swaps, and its set is used by the first word after the
// mode leaves bypass; a mode write right after an apply and a foreground
// write right after an apply are the nearest the one APB master can come to
// the rows of a pending apply
EQ_TEST(event_apply_and_writes, EQ_ALL) {
  Scoreboard sb(tb);
  random_source(tb, 1.0, 0.0, 0.8);
  tb.reset(2);
  for (int round = 0; round < 6; ++round) {
    set_mode(tb, reg::kModeBypass);
    const CoefSet a = full_range_set(tb);
    write_foreground(tb, a);
    const uint64_t swaps = sb.model().swaps();
    request_apply(tb, 0);
    if (round % 2) {
      // FG write directly behind the apply
      const int p = tb.rand_int(0, tb.orders() - 1);
      const int c = tb.rand_int(0, tb.num_ch() - 1);
      const int32_t v = a.at(p, c) == 0 ? 1 : -a.at(p, c) / 2;
      tb.apb_write(reg::fg(p, c), static_cast<uint32_t>(v) & reg::kFieldMask, 0xF, 0);
      EQ_CHECK(reg_read(tb, reg::act(p, c)) == static_cast<uint32_t>(a.at(p, c)),
               "FG write after the apply reached ACT[%d][%d]", p, c);
    } else {
      set_mode(tb, reg::kModeFrozen, 0);
    }
    EQ_CHECK(sb.model().swaps() == swaps + 1, "model did not swap");
    EQ_CHECK(read_active(tb) == a, "ACT after an apply in bypass");
    set_mode(tb, reg::kModeFrozen);
    tb.step(kLatency + 20);
  }
  EQ_CHECK(sb.corrected_compared() > 100, "only %llu corrected words compared",
           static_cast<unsigned long long>(sb.corrected_compared()));
}

// random accesses of every kind with random idle cycles and back-to-back
// transfers under traffic, every response against the model
EQ_TEST(apb_random_traffic, EQ_ALL) {
  Scoreboard sb(tb);
  random_source(tb, 0.7, 0.01, 1.0);
  tb.reset(2);
  tb.set_random_idle(3);
  std::vector<uint32_t> addrs = {reg::kId,   reg::kVersion,    reg::kConfig,     reg::kCtrl,
                                 reg::kApply, reg::kSwapCount, reg::kStatus,     reg::kStickyOvr,
                                 reg::kStickyOsat, reg::kIrqEn, reg::kIrqStatus, 0x00C, 0x018, 0x604,
                                 0x70C, 0x718, 0xFFC, 0x002};
  for (int i = 0; i < 3000; ++i) {
    uint32_t a;
    const int kind = tb.rand_int(0, 9);
    if (kind < 4) {
      const int p = tb.rand_int(0, 7);
      const int c = tb.rand_int(0, 15);
      a = (kind < 2 ? reg::kFgBase : reg::kActBase) + 0x40u * p + 4u * c;
    } else {
      a = addrs[static_cast<size_t>(tb.rand_int(0, static_cast<int>(addrs.size()) - 1))];
    }
    if (tb.rand_int(0, 1)) {
      uint32_t d = static_cast<uint32_t>(tb.rng()());
      if (a == reg::kCtrl && tb.rand_int(0, 3)) d &= ~1u;
      if (a >= reg::kFgBase && a < reg::kActBase && tb.rand_int(0, 2))
        d = static_cast<uint32_t>(tb.rand_int(-65536, 65536)) & reg::kFieldMask;
      tb.apb_write(a, d, static_cast<uint8_t>(tb.rand_int(0, 15)), -1);
    } else {
      tb.apb_read(a, -1);
    }
  }
  EQ_CHECK(sb.apb_compared() > 4000, "only %llu apb cycles compared",
           static_cast<unsigned long long>(sb.apb_compared()));
  EQ_CHECK(sb.mismatches() == 0, "model mismatches");
  EQ_CHECK(sb.model().swaps() > 5, "only %llu swaps", static_cast<unsigned long long>(sb.model().swaps()));
}

}  // namespace eq
