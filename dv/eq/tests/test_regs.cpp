#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>
#include <vector>

#include "helpers.h"

namespace eq {

namespace {

uint32_t ch_mask(const Tb& tb) { return (1u << tb.num_ch()) - 1; }

int32_t sign18(uint32_t v) { return static_cast<int32_t>(((v & 0x3FFFFu) ^ 0x20000u)) - 0x20000; }

uint32_t strobe_mask(uint8_t strb) {
  uint32_t m = 0;
  for (int b = 0; b < 4; ++b)
    if ((strb >> b) & 1) m |= 0xFFu << (8 * b);
  return m;
}

// every mapped address of the build
std::vector<uint32_t> mapped(const Tb& tb) {
  std::vector<uint32_t> a = {reg::kId,         reg::kVersion,    reg::kConfig, reg::kCtrl,
                             reg::kApply,      reg::kSwapCount,  reg::kStatus, reg::kStickyOvr,
                             reg::kStickyOsat, reg::kIrqEn,      reg::kIrqStatus};
  for (int p = 0; p < tb.orders(); ++p)
    for (int c = 0; c < tb.num_ch(); ++c) {
      a.push_back(reg::fg(p, c));
      a.push_back(reg::act(p, c));
    }
  return a;
}

bool is_mapped(const Tb& tb, uint32_t addr) {
  for (uint32_t a : mapped(tb))
    if (a == addr) return true;
  return false;
}

// holes, reserved ranges, orders above P, channels beyond NUM_CH, unaligned
// addresses and random addresses that the map does not hold
std::vector<uint32_t> unmapped(Tb& tb) {
  std::vector<uint32_t> a = {0x00C, 0x018, 0x01C, 0x100, 0x1FC, 0x604, 0x680, 0x6FC, 0x70C,
                             0x718, 0x800, 0xFFC, 0x001, 0x002, 0x003, 0x013, 0x202, 0x601,
                             0x7FF, 0x0C,  0x6F0};
  for (uint32_t base : {reg::kFgBase, reg::kActBase}) {
    for (int p = tb.orders(); p < 8; ++p)
      a.push_back(base + 0x40u * p + 4u * static_cast<uint32_t>(tb.rand_int(0, 15)));
    for (int c = tb.num_ch(); c < 16; ++c)
      a.push_back(base + 0x40u * static_cast<uint32_t>(tb.rand_int(0, tb.orders() - 1)) + 4u * c);
    a.push_back(base + 1);
  }
  while (a.size() < 80) {
    const uint32_t r = static_cast<uint32_t>(tb.rand_int(0, 0xFFF));
    if (!is_mapped(tb, r)) a.push_back(r);
  }
  for (uint32_t x : a) EQ_REQUIRE(!is_mapped(tb, x), "address 0x%03x is mapped", x);
  return a;
}

std::map<uint32_t, uint32_t> read_all(Tb& tb) {
  std::map<uint32_t, uint32_t> m;
  for (uint32_t a : mapped(tb)) m[a] = reg_read(tb, a);
  return m;
}

void compare_all(Tb& tb, const std::map<uint32_t, uint32_t>& before, const char* what) {
  int reported = 0;
  for (const auto& kv : read_all(tb)) {
    if (kv.second != before.at(kv.first) && reported++ < 4)
      EQ_CHECK(false, "%s: 0x%03x reads 0x%08x, before 0x%08x", what, kv.first, kv.second,
               before.at(kv.first));
  }
}

uint32_t spec_reset(const Tb& tb, uint32_t addr) {
  if (addr == reg::kId) return 0x54494551u;
  if (addr == reg::kVersion) return 0x00010000u;
  if (addr == reg::kConfig)
    return uint32_t(tb.num_ch()) | uint32_t(tb.in_w()) << 8 | uint32_t(tb.shapes()) << 13 |
           uint32_t(tb.taps()) << 16 | uint32_t(kLatency) << 24;
  return 0;
}

}  // namespace

// identity and build values
EQ_TEST(regs_identity, EQ_ALL) {
  Scoreboard sb(tb);
  tb.reset(2);
  tb.set_random_idle(3);
  EQ_CHECK(reg_read(tb, reg::kId) == 0x54494551u, "ID");
  const uint32_t v = reg_read(tb, reg::kVersion);
  EQ_CHECK((v >> 16) == 1 && (v & 0xFFFFu) == 0, "VERSION 0x%08x, expected 1.0", v);
  const uint32_t c = reg_read(tb, reg::kConfig);
  EQ_CHECK((c & 0x1Fu) == uint32_t(tb.num_ch()), "CONFIG.NUM_CH %u", c & 0x1Fu);
  EQ_CHECK(((c >> 8) & 0x1Fu) == uint32_t(tb.in_w()), "CONFIG.IN_W %u", (c >> 8) & 0x1Fu);
  EQ_CHECK(((c >> 13) & 0x7u) == uint32_t(tb.shapes()), "CONFIG.EQ_SHAPES %u", (c >> 13) & 0x7u);
  EQ_CHECK(((c >> 16) & 0x1Fu) == uint32_t(tb.taps()), "CONFIG.BASIS_TAPS %u", (c >> 16) & 0x1Fu);
  EQ_CHECK(((c >> 24) & 0x1Fu) == uint32_t(kLatency), "CONFIG.EQ_LATENCY %u", (c >> 24) & 0x1Fu);
  EQ_CHECK((c & 0xE0E000E0u) == 0, "CONFIG unlisted bits 0x%08x", c & 0xE0E000E0u);
  EQ_CHECK(sb.apb_compared() > 0, "no access compared");
}

// every register at its reset value after a reset from random state
EQ_TEST(regs_reset_values, EQ_ALL) {
  Scoreboard sb(tb);
  random_source(tb, 0.5, 0.0);
  tb.reset(3);
  tb.set_random_idle(2);
  for (uint32_t a : mapped(tb)) {
    const uint32_t r = reg_read(tb, a);
    EQ_CHECK(r == spec_reset(tb, a), "0x%03x reads 0x%08x, reset value 0x%08x", a, r,
             spec_reset(tb, a));
  }
}

// write and read back every writable register, with bits outside the fields
EQ_TEST(regs_read_write, EQ_ALL) {
  Scoreboard sb(tb);
  random_source(tb, 0.8, 0.0, 0.5);
  tb.reset(2);
  tb.set_random_idle(3);
  for (int round = 0; round < 3; ++round) {
    std::map<uint32_t, uint32_t> want;
    for (int p = 0; p < tb.orders(); ++p)
      for (int c = 0; c < tb.num_ch(); ++c) {
        const int32_t v = tb.rand_int(-coef_clamp(p), coef_clamp(p));
        const uint32_t garbage = static_cast<uint32_t>(tb.rng()()) & ~reg::kFieldMask;
        reg_write(tb, reg::fg(p, c), (static_cast<uint32_t>(v) & reg::kFieldMask) | garbage);
        want[reg::fg(p, c)] = static_cast<uint32_t>(v) & reg::kFieldMask;
      }
    const uint32_t mode = static_cast<uint32_t>(tb.rand_int(0, 2));
    reg_write(tb, reg::kCtrl, mode | (static_cast<uint32_t>(tb.rng()()) & ~0x3u));
    want[reg::kCtrl] = mode;
    const uint32_t en = static_cast<uint32_t>(tb.rng()());
    reg_write(tb, reg::kIrqEn, en);
    want[reg::kIrqEn] = en & reg::kIrqSaturation;
    for (const auto& kv : want) {
      const uint32_t r = reg_read(tb, kv.first);
      EQ_CHECK(r == kv.second, "0x%03x reads 0x%08x, written 0x%08x", kv.first, r, kv.second);
    }
    const uint32_t st = reg_read(tb, reg::kStatus);
    EQ_CHECK(st == mode, "STATUS 0x%08x with mode %u", st, mode);
    // the foreground reaches the active bank only through an apply
    for (int p = 0; p < tb.orders(); ++p)
      for (int c = 0; c < tb.num_ch(); ++c) {
        const uint32_t r = reg_read(tb, reg::act(p, c));
        const uint32_t expect = round == 0 ? 0u : static_cast<uint32_t>(sb.model().active().at(p, c));
        EQ_CHECK(r == expect, "ACT[%d][%d] 0x%08x before the apply", p, c, r);
      }
    request_apply(tb);
    for (int p = 0; p < tb.orders(); ++p)
      for (int c = 0; c < tb.num_ch(); ++c) {
        const uint32_t r = reg_read(tb, reg::act(p, c));
        const uint32_t expect = static_cast<uint32_t>(sign18(want[reg::fg(p, c)]));
        EQ_CHECK(r == expect, "ACT[%d][%d] 0x%08x, applied 0x%08x", p, c, r, expect);
      }
  }
  EQ_CHECK(sb.mismatches() == 0, "model mismatches");
}

// illegal values, read-only registers and unmapped addresses answer PSLVERR,
// reads of them return zero, and none of them changes anything
EQ_TEST(regs_illegal, EQ_ALL) {
  Scoreboard sb(tb);
  random_source(tb, 0.8, 0.0, 0.5);
  tb.reset(2);
  tb.set_random_idle(3);
  write_foreground(tb, random_set(tb, 1.0));
  request_apply(tb);
  write_foreground(tb, random_set(tb, 1.0));
  set_mode(tb, reg::kModeFrozen);
  reg_write(tb, reg::kIrqEn, reg::kIrqSaturation);
  const auto before = read_all(tb);
  int errors = 0;
  auto expect_error = [&](bool write, uint32_t addr, uint32_t data, uint8_t strb, const char* what) {
    const ApbResult r = write ? tb.apb_write(addr, data, strb, -1) : tb.apb_read(addr, -1);
    EQ_CHECK(r.slverr, "%s 0x%03x (0x%08x): no PSLVERR", what, addr, data);
    if (!write) EQ_CHECK(r.data == 0, "%s 0x%03x: data 0x%08x with PSLVERR", what, addr, r.data);
    errors += r.slverr;
  };

  expect_error(true, reg::kCtrl, 3u, 0xF, "MODE 3");
  expect_error(true, reg::kCtrl, 0xFFFFFFFFu, 0xF, "MODE 3");
  expect_error(true, reg::kCtrl, 0x7u, 0x1, "MODE 3 in byte 0");
  for (int p = 0; p < tb.orders(); ++p) {
    const int c = tb.rand_int(0, tb.num_ch() - 1);
    const int32_t k = coef_clamp(p);
    for (int32_t v : {k + 1, -k - 1, -131072, 131071 + (p < 2 ? 0 : 1)}) {
      if (v > 131071 || std::abs(v) <= k) continue;
      expect_error(true, reg::fg(p, c), static_cast<uint32_t>(v) & reg::kFieldMask, 0xF,
                   "FG beyond the clamp");
    }
    if (p < 2)
      expect_error(true, reg::fg(p, c),
                   static_cast<uint32_t>(tb.rand_int(k + 1, 131071)) | 0xFFFC0000u, 0xF,
                   "FG beyond the clamp with high bits");
  }
  for (uint32_t a : {reg::kId, reg::kVersion, reg::kConfig, reg::kSwapCount, reg::kStatus,
                     reg::act(0, 0), reg::act(tb.orders() - 1, tb.num_ch() - 1)})
    expect_error(true, a, static_cast<uint32_t>(tb.rng()()), 0xF, "read-only write");
  for (uint32_t a : unmapped(tb)) {
    expect_error(true, a, static_cast<uint32_t>(tb.rng()()) | 1u, 0xF, "unmapped write");
    expect_error(false, a, 0, 0, "unmapped read");
  }
  compare_all(tb, before, "after the refused accesses");
  EQ_CHECK(errors > 150, "only %d error responses", errors);
  EQ_CHECK(sb.mismatches() == 0, "model mismatches");
}

// byte strobes merge into the register, the legality check applies to the
// merged value, and W1C and W1S act only on strobed bytes
EQ_TEST(regs_strobes, EQ_ALL) {
  Scoreboard sb(tb);
  random_source(tb, 0.8, 0.3, 0.5);
  tb.reset(2);
  tb.set_random_idle(2);
  int refused = 0;
  int merged_writes = 0;
  for (int i = 0; i < 300; ++i) {
    const int p = tb.rand_int(0, tb.orders() - 1);
    const int c = tb.rand_int(0, tb.num_ch() - 1);
    const uint32_t old = reg_read(tb, reg::fg(p, c));
    const uint32_t data = static_cast<uint32_t>(tb.rng()());
    const uint8_t strb = static_cast<uint8_t>(tb.rand_int(0, 15));
    const uint32_t bm = strobe_mask(strb);
    const uint32_t merged = ((old & ~bm) | (data & bm)) & reg::kFieldMask;
    const bool legal = std::abs(sign18(merged)) <= coef_clamp(p);
    const ApbResult r = tb.apb_write(reg::fg(p, c), data, strb, -1);
    EQ_CHECK(r.slverr == !legal, "FG[%d][%d] 0x%05x, data 0x%08x strb 0x%x: PSLVERR %d", p, c, old,
             data, strb, r.slverr);
    const uint32_t now = reg_read(tb, reg::fg(p, c));
    EQ_CHECK(now == (legal ? merged : old), "FG[%d][%d] reads 0x%05x after data 0x%08x strb 0x%x, "
             "expected 0x%05x", p, c, now, data, strb, legal ? merged : old);
    refused += !legal;
    merged_writes += legal && strb != 0xF && strb != 0;
  }
  EQ_CHECK(refused > 20 && merged_writes > 50, "%d refused and %d merged writes", refused,
           merged_writes);

  // CTRL with byte 0 off keeps the mode, even with 3 in the data
  set_mode(tb, reg::kModeFrozen);
  const ApbResult r = tb.apb_write(reg::kCtrl, 0xFFFFFF03u, 0xE, -1);
  EQ_CHECK(!r.slverr, "CTRL write without byte 0 answered PSLVERR");
  EQ_CHECK(reg_read(tb, reg::kCtrl) == reg::kModeFrozen, "CTRL changed without byte 0");
  tb.apb_write(reg::kIrqEn, 0xFFFFFFFFu, 0xE, -1);
  EQ_CHECK(reg_read(tb, reg::kIrqEn) == 0, "IRQ_EN changed without byte 0");

  // APPLY without byte 0 is no apply
  const uint32_t swaps = reg_read(tb, reg::kSwapCount);
  tb.apb_write(reg::kApply, 0xFFFFFFFFu, 0xE, -1);
  tb.step(4);
  EQ_CHECK(reg_read(tb, reg::kSwapCount) == swaps, "APPLY without byte 0 swapped");
  tb.apb_write(reg::kApply, 0xFFFFFFFEu, 0xF, -1);
  tb.step(4);
  EQ_CHECK(reg_read(tb, reg::kSwapCount) == swaps, "APPLY with bit 0 clear swapped");
  tb.apb_write(reg::kApply, 0x00000001u, 0x1, -1);
  tb.step(4);
  EQ_CHECK(reg_read(tb, reg::kSwapCount) == swaps + 1, "APPLY with byte 0 did not swap");

  // W1C without the byte of the bits clears nothing
  tb.step(50);
  const uint32_t ovr = reg_read(tb, reg::kStickyOvr);
  EQ_CHECK(ovr == ch_mask(tb), "STICKY_OVR 0x%04x under overrange traffic", ovr);
  random_source(tb, 0.8, 0.0, 0.5);
  tb.step(4);
  tb.apb_write(reg::kStickyOvr, 0xFFFFFFFFu, 0x0, -1);
  tb.apb_write(reg::kIrqStatus, 0xFFFFFFFFu, 0xE, -1);
  EQ_CHECK(reg_read(tb, reg::kStickyOvr) == ch_mask(tb), "STICKY_OVR cleared with no strobe");
  EQ_CHECK(reg_read(tb, reg::kIrqStatus) == reg::kIrqSaturation, "IRQ_STATUS cleared without byte 0");
  if (tb.num_ch() > 8) {
    tb.apb_write(reg::kStickyOvr, 0xFFFFFFFFu, 0x2, -1);
    EQ_CHECK(reg_read(tb, reg::kStickyOvr) == 0xFFu, "STICKY_OVR after a clear of byte 1");
  }
  tb.apb_write(reg::kStickyOvr, 0xFFFFFFFFu, 0x1, -1);
  EQ_CHECK(reg_read(tb, reg::kStickyOvr) == 0, "STICKY_OVR after a clear of byte 0");
  tb.apb_write(reg::kIrqStatus, reg::kIrqSaturation, 0x1, -1);
  EQ_CHECK(reg_read(tb, reg::kIrqStatus) == 0, "IRQ_STATUS clear");
  EQ_CHECK(sb.mismatches() == 0, "model mismatches");
}

// APPLY is write-one-to-set and every apply is a swap, the same set included
EQ_TEST(regs_apply_w1s, EQ_ALL) {
  Scoreboard sb(tb);
  random_source(tb, 0.8, 0.0, 0.5);
  tb.reset(2);
  tb.set_random_idle(3);
  set_mode(tb, reg::kModeFrozen);
  const CoefSet s = random_set(tb, 0.8);
  write_foreground(tb, s);
  uint32_t count = 0;
  for (int i = 0; i < 6; ++i) {
    reg_write(tb, reg::kApply, 0);
    EQ_CHECK(reg_read(tb, reg::kSwapCount) == count, "APPLY of 0 swapped");
    request_apply(tb);
    ++count;
    EQ_CHECK(reg_read(tb, reg::kApply) == 0, "APPLY reads 1 after the swap");
    EQ_CHECK((reg_read(tb, reg::kStatus) & reg::kStatusApplyPending) == 0, "APPLY_PENDING after the swap");
    EQ_CHECK(reg_read(tb, reg::kSwapCount) == count, "SWAP_COUNT %u after %u applies",
             reg_read(tb, reg::kSwapCount), count);
  }
  EQ_CHECK(read_active(tb) == s, "ACT after repeated applies");
}

// a mode write that completes in cycle t changes the mode of the word of
// cycle t + 1 and leaves the word of cycle t alone
EQ_TEST(freeze_boundary, EQ_ALL) {
  Scoreboard sb(tb);
  random_source(tb, 1.0, 0.0, 0.8);
  PortLog log(tb);
  tb.reset(2);
  write_foreground(tb, full_range_set(tb));
  request_apply(tb);
  int seen = 0;
  uint32_t mode = reg::kModeBypass;
  for (int i = 0; i < 24; ++i) {
    uint32_t next = static_cast<uint32_t>(tb.rand_int(0, 2));
    if ((next == reg::kModeBypass) == (mode == reg::kModeBypass))
      next = mode == reg::kModeBypass ? reg::kModeFrozen + tb.rand_int(0, 1) : reg::kModeBypass;
    const ApbResult r = tb.apb_write(reg::kCtrl, next, 0xF, tb.rand_int(0, 30));
    EQ_CHECK(!r.slverr, "CTRL write refused");
    tb.step(kLatency + 3);
    const uint64_t t = r.cycle;
    for (uint64_t w : {t - 1, t, t + 1, t + 2}) {
      const bool bypass = (w <= t ? mode : next) == reg::kModeBypass;
      bool differs = false;
      for (int l = 0; l < kLanes; ++l)
        differs |= log.at(w + kLatency).out.y[l] != log.at(w).in.s[l] * (1 << tb.shift());
      if (bypass)
        EQ_CHECK(!differs, "CTRL write in cycle %llu: word of cycle %llu not bypassed",
                 static_cast<unsigned long long>(t), static_cast<unsigned long long>(w));
      else
        EQ_CHECK(differs, "CTRL write in cycle %llu: word of cycle %llu not corrected",
                 static_cast<unsigned long long>(t), static_cast<unsigned long long>(w));
    }
    EQ_CHECK((reg_read(tb, reg::kStatus) & 3u) == next, "STATUS.MODE after the write");
    mode = next;
    ++seen;
  }
  EQ_CHECK(seen == 24 && sb.corrected_compared() > 100, "%d mode changes, %llu corrected words",
           seen, static_cast<unsigned long long>(sb.corrected_compared()));
}

// in this release tracking holds the active set like frozen mode: no swap,
// no discarded commit
EQ_TEST(tracking_holds, EQ_ALL) {
  Scoreboard sb(tb);
  noise_source(tb, 0.3, 0.95);
  tb.reset(2);
  const CoefSet s = random_set(tb, 0.5);
  write_foreground(tb, s);
  request_apply(tb);
  set_mode(tb, reg::kModeTracking);
  tb.step(40000);
  EQ_CHECK(read_active(tb) == s, "ACT moved in tracking");
  EQ_CHECK(reg_read(tb, reg::kSwapCount) == 1, "SWAP_COUNT moved in tracking");
  EQ_CHECK(reg_read(tb, reg::kStatus) == reg::kModeTracking, "STATUS 0x%08x in tracking",
           reg_read(tb, reg::kStatus));
  EQ_CHECK(sb.corrected_compared() > 30000, "only %llu corrected words compared",
           static_cast<unsigned long long>(sb.corrected_compared()));
}

// override: each applied set reads back whole through ACT, the swap counter
// counts every apply and wraps at 16 bits
EQ_TEST(override_readback, EQ_ALL) {
  Scoreboard sb(tb);
  random_source(tb, 0.9, 0.0, 0.6);
  tb.reset(2);
  tb.set_random_idle(4);
  set_mode(tb, reg::kModeFrozen);
  for (int i = 1; i <= 5; ++i) {
    const CoefSet s = i % 2 ? full_range_set(tb) : random_set(tb, 0.3);
    write_foreground(tb, s);
    request_apply(tb);
    const uint32_t before = reg_read(tb, reg::kSwapCount);
    const CoefSet act = read_active(tb);
    const uint32_t after = reg_read(tb, reg::kSwapCount);
    EQ_CHECK(before == after && after == static_cast<uint32_t>(i), "SWAP_COUNT %u then %u after apply %d",
             before, after, i);
    EQ_CHECK(act == s, "ACT differs from the set of apply %d", i);
    for (int p = 0; p < tb.orders(); ++p)
      for (int c = 0; c < tb.num_ch(); ++c)
        EQ_CHECK(reg_read(tb, reg::fg(p, c)) == (static_cast<uint32_t>(s.at(p, c)) & reg::kFieldMask),
                 "FG[%d][%d] changed by the apply", p, c);
  }

  // wrap of the swap counter with back-to-back applies
  tb.clear_source();
  sb.check_data(false);
  for (uint32_t i = 5; i < 0x10000u + 1; ++i) tb.apb_write(reg::kApply, 1, 0xF, 0);
  tb.step(2);
  const uint32_t count = reg_read(tb, reg::kSwapCount);
  EQ_CHECK(count == 1, "SWAP_COUNT %u after 65,537 applies", count);
}

}  // namespace eq
