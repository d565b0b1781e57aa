#include <cstdio>
#include <vector>

#include "helpers.h"

namespace eq {

namespace {

uint32_t ch_mask(const Tb& tb) { return (1u << tb.num_ch()) - 1; }

// a read whose first access cycle is t (setup in t - 1)
ApbResult read_at(Tb& tb, uint32_t addr, uint64_t t) {
  EQ_REQUIRE(t >= tb.cycle() + 1, "read cannot start its access in cycle %llu",
             static_cast<unsigned long long>(t));
  return tb.apb_read(addr, static_cast<int>(t - 1 - tb.cycle()));
}

}  // namespace

// saturation to 16 bits on the channels with a raised gain, STICKY_OSAT of
// exactly those channels, and IRQ_STATUS and o_irq as specified
EQ_TEST(saturation, EQ_ALL) {
  Scoreboard sb(tb);
  random_source(tb, 0.9, 0.0);
  tb.set_random_idle(2);
  PortLog log(tb);
  tb.reset(2);

  // bypass at full scale never saturates
  tb.step(400);
  EQ_CHECK(reg_read(tb, reg::kStickyOsat) == 0, "STICKY_OSAT set in bypass");
  EQ_CHECK(reg_read(tb, reg::kIrqStatus) == 0, "IRQ_STATUS set in bypass");

  // negative gain coefficients raise the gain by up to 6.25%
  CoefSet s(tb.orders(), tb.num_ch());
  uint32_t raised = 0;
  while (raised == 0 || raised == ch_mask(tb)) raised = static_cast<uint32_t>(tb.rand_int(0, int(ch_mask(tb))));
  for (int c = 0; c < tb.num_ch(); ++c)
    if ((raised >> c) & 1u) s.at(0, c) = -coef_clamp(0);
  write_foreground(tb, s);
  request_apply(tb);
  set_mode(tb, reg::kModeFrozen);
  const uint64_t start = tb.cycle();
  tb.step(600);
  EQ_CHECK(!tb.last().irq, "o_irq high with IRQ_EN clear");
  const uint32_t osat = reg_read(tb, reg::kStickyOsat);
  EQ_CHECK(osat == raised, "STICKY_OSAT 0x%04x, channels with raised gain 0x%04x", osat, raised);
  EQ_CHECK(reg_read(tb, reg::kIrqStatus) == reg::kIrqSaturation, "IRQ_STATUS.SATURATION not set");
  EQ_CHECK(reg_read(tb, reg::kStickyOvr) == 0, "STICKY_OVR set with no overrange flag");

  // clamped samples at both rails
  int top = 0;
  int bottom = 0;
  for (uint64_t t = start; t < tb.cycle(); ++t) {
    const OutWord& o = log.at(t).out;
    if (!o.valid) continue;
    for (int l = 0; l < kLanes; ++l) {
      top += o.y[l] == 32767;
      bottom += o.y[l] == -32768;
    }
  }
  EQ_CHECK(top > 10 && bottom > 10, "only %d samples at 32767 and %d at -32768", top, bottom);
  EQ_CHECK(sb.saturated_words() > 20, "model saw %llu saturated words",
           static_cast<unsigned long long>(sb.saturated_words()));

  // the interrupt follows the enable
  reg_write(tb, reg::kIrqEn, reg::kIrqSaturation);
  tb.step(1);
  EQ_CHECK(tb.last().irq, "o_irq low with IRQ_STATUS and IRQ_EN set");

  // clearing while saturation goes on leaves the bits set
  reg_write(tb, reg::kIrqStatus, reg::kIrqSaturation);
  reg_write(tb, reg::kStickyOsat, ch_mask(tb));
  // a channel has one lane per word at 16 channels, so every channel needs a
  // few hundred words to saturate again
  tb.step(400);
  EQ_CHECK(reg_read(tb, reg::kStickyOsat) == raised, "STICKY_OSAT after a clear under saturation");
  EQ_CHECK(tb.last().irq, "o_irq low under continued saturation");

  // bypass stops the events, and a clear then sticks
  set_mode(tb, reg::kModeBypass);
  tb.step(kLatency + 2);
  reg_write(tb, reg::kStickyOsat, raised);
  reg_write(tb, reg::kIrqStatus, reg::kIrqSaturation);
  tb.step(100);
  EQ_CHECK(reg_read(tb, reg::kStickyOsat) == 0, "STICKY_OSAT after its clear in bypass");
  EQ_CHECK(reg_read(tb, reg::kIrqStatus) == 0, "IRQ_STATUS after its clear in bypass");
  EQ_CHECK(!tb.last().irq, "o_irq high after the clear");
  EQ_CHECK(sb.mismatches() == 0, "model mismatches");
}

// overrange flags of valid words set their channel's sticky bit two cycles
// after the word, and invalid words set nothing
EQ_TEST(sticky_overrange, EQ_ALL) {
  Scoreboard sb(tb);
  tb.reset(2);
  reg_write(tb, reg::kIrqEn, reg::kIrqSaturation);

  // invalid words with every flag
  for (int i = 0; i < 20; ++i) {
    Word w = random_word(tb, 0.0, 1.0, tb.sample_min(), tb.sample_max());
    tb.push_word(w);
  }
  tb.step(30);
  EQ_CHECK(reg_read(tb, reg::kStickyOvr) == 0, "STICKY_OVR set by invalid words");
  EQ_CHECK(!tb.last().irq, "o_irq set by invalid words");

  for (int round = 0; round < 2 * tb.num_ch(); ++round) {
    const int ch = round % tb.num_ch();
    const bool late = round >= tb.num_ch();
    Word w = random_word(tb, 1.0, 0.0, tb.sample_min(), tb.sample_max());
    for (int l = ch; l < kLanes; l += tb.num_ch())
      if (tb.rand_int(0, 1) || l == ch) w.ovr |= static_cast<uint16_t>(1u << l);
    tb.step(3);
    const uint64_t t = tb.cycle();
    // the word is presented in cycle t, and a read's first access in t + 1
    // still sees the old value while one in t + 2 sees the new one
    tb.push_word(w);
    const ApbResult r = read_at(tb, reg::kStickyOvr, t + (late ? 2 : 1));
    const uint32_t want = late ? (1u << ch) : 0u;
    EQ_CHECK(r.data == want, "overrange on channel %d in cycle %llu: read at +%d gives 0x%04x",
             ch, static_cast<unsigned long long>(t), late ? 2 : 1, r.data);
    tb.step(2);
    EQ_CHECK(reg_read(tb, reg::kStickyOvr) == (1u << ch), "STICKY_OVR after channel %d", ch);
    EQ_CHECK(reg_read(tb, reg::kIrqStatus) == reg::kIrqSaturation, "IRQ_STATUS after overrange");
    EQ_CHECK(tb.last().irq, "o_irq after overrange");
    reg_write(tb, reg::kStickyOvr, 1u << ch);
    reg_write(tb, reg::kIrqStatus, reg::kIrqSaturation);
    EQ_CHECK(reg_read(tb, reg::kStickyOvr) == 0, "STICKY_OVR after its clear");
    EQ_CHECK(!tb.last().irq, "o_irq after the clear");
  }
  // IRQ_STATUS sets at every event, also when the sticky bit is already set
  Word w = random_word(tb, 1.0, 0.0, -100, 100);
  w.ovr = 1;
  tb.push_word(w);
  tb.step(4);
  reg_write(tb, reg::kIrqStatus, reg::kIrqSaturation);
  EQ_CHECK(reg_read(tb, reg::kStickyOvr) == 1u && reg_read(tb, reg::kIrqStatus) == 0,
           "STICKY_OVR kept and IRQ_STATUS cleared");
  tb.push_word(w);
  tb.step(4);
  EQ_CHECK(reg_read(tb, reg::kIrqStatus) == reg::kIrqSaturation,
           "IRQ_STATUS not set again by an event on a set sticky bit");
  EQ_CHECK(sb.mismatches() == 0, "model mismatches");
  EQ_CHECK(sb.apb_compared() > static_cast<uint64_t>(10 * tb.num_ch()), "only %llu apb cycles compared",
           static_cast<unsigned long long>(sb.apb_compared()));
}

// exact timing of the sticky bits and of o_irq: an overrange word of cycle t
// raises o_irq in t + 2, a saturated word of cycle t in t + 11
EQ_TEST(sticky_timing, EQ_ALL) {
  Scoreboard sb(tb);
  PortLog log(tb);
  tb.reset(2);
  const int ch = tb.rand_int(0, tb.num_ch() - 1);
  CoefSet s(tb.orders(), tb.num_ch());
  s.at(0, ch) = -coef_clamp(0);
  write_foreground(tb, s);
  request_apply(tb);
  set_mode(tb, reg::kModeFrozen);
  reg_write(tb, reg::kIrqEn, reg::kIrqSaturation);
  int rounds = 0;
  for (int round = 0; round < 8; ++round) {
    const bool saturate = round % 2 == 1;
    const bool late = round % 4 >= 2;
    tb.step(4);
    Word w = random_word(tb, 1.0, 0.0, -100, 100);
    if (saturate)
      w.s[ch] = tb.sample_max();
    else
      w.ovr = static_cast<uint16_t>(1u << ch);
    const uint64_t t = tb.cycle();
    const uint64_t rise = t + (saturate ? kLatency + 1 : 2);
    tb.push_word(w);
    const uint64_t at = rise - (late ? 0 : 1);
    const ApbResult r = read_at(tb, saturate ? reg::kStickyOsat : reg::kStickyOvr, at);
    EQ_CHECK(r.data == (late ? 1u << ch : 0u), "%s of cycle %llu: read at %+lld gives 0x%04x",
             saturate ? "saturation" : "overrange", static_cast<unsigned long long>(t),
             static_cast<long long>(at - t), r.data);
    tb.run_until(rise + 2);
    for (uint64_t c = t; c <= rise; ++c)
      EQ_CHECK(log.at(c).irq == (c == rise), "%s of cycle %llu: o_irq %d in cycle %+lld",
               saturate ? "saturation" : "overrange", static_cast<unsigned long long>(t),
               log.at(c).irq, static_cast<long long>(c - t));
    if (saturate) EQ_CHECK(log.at(t + kLatency).out.y[ch] == 32767, "saturated lane not clamped");
    reg_write(tb, reg::kStickyOvr, 0xFFFFu);
    reg_write(tb, reg::kStickyOsat, 0xFFFFu);
    reg_write(tb, reg::kIrqStatus, reg::kIrqSaturation);
    ++rounds;
  }
  EQ_CHECK(rounds == 8 && sb.saturated_words() == 4, "%d rounds, %llu saturated words", rounds,
           static_cast<unsigned long long>(sb.saturated_words()));
}

}  // namespace eq
