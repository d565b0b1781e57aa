#include <cmath>
#include <cstdio>
#include <vector>

#include "helpers.h"

namespace eq {

namespace {

// o_valid and o_ovr of cycle t against the input of t - 10, with no model
uint64_t check_flag_latency(const PortLog& log, uint64_t from, uint64_t to) {
  uint64_t valid = 0;
  for (uint64_t t = from + kLatency; t < to; ++t) {
    const Word& w = log.at(t - kLatency).in;
    const OutWord& o = log.at(t).out;
    valid += o.valid;
    if (!EQ_CHECK(o.valid == w.valid && o.ovr == (w.valid ? w.ovr : 0),
                  "cycle %llu: o_valid %d o_ovr 0x%04x, word of cycle %llu valid %d ovr 0x%04x",
                  static_cast<unsigned long long>(t), o.valid, o.ovr,
                  static_cast<unsigned long long>(t - kLatency), w.valid, w.ovr))
      break;
  }
  return valid;
}

// the mode of the word of every logged cycle, from the CTRL writes seen at
// the ports: a write that completes in cycle t sets the mode from t + 1
std::vector<bool> bypass_words(const PortLog& log) {
  std::vector<bool> bypass;
  uint32_t mode = 0;
  for (uint64_t t = log.first(); t < log.end(); ++t) {
    const CycleIo& io = log.at(t);
    if (!io.rst_n) mode = 0;
    bypass.push_back(mode == 0);
    const bool done = io.rst_n && io.apb.psel && io.apb.penable && io.apb.pwrite && io.pready;
    if (done && !io.pslverr && io.apb.paddr == reg::kCtrl && (io.apb.pstrb & 1u))
      mode = io.apb.pwdata & 3u;
  }
  return bypass;
}

// every sample of a bypassed word against its shifted input
uint64_t check_bypass_words(Tb& tb, const PortLog& log, uint64_t from, uint64_t to,
                            const std::vector<bool>& bypass_at) {
  uint64_t words = 0;
  for (uint64_t t = from + kLatency; t < to; ++t) {
    const uint64_t w = t - kLatency;
    if (!bypass_at[w - log.first()] || !log.at(w).in.valid) continue;
    for (int l = 0; l < kLanes; ++l) {
      const int32_t want = log.at(w).in.s[l] * (1 << tb.shift());
      if (!EQ_CHECK(log.at(t).out.y[l] == want, "cycle %llu lane %d: o_data %d, bypass expects %d",
                    static_cast<unsigned long long>(t), l, log.at(t).out.y[l], want))
        return words;
    }
    ++words;
  }
  return words;
}

}  // namespace

// exactly 10 cycles from i_valid to o_valid and for every sample, in every
// mode, with invalid words at random and mode changes in mid-stream
EQ_TEST(latency_modes, EQ_ALL) {
  Scoreboard sb(tb);
  random_source(tb, 0.6, 0.05);
  tb.set_random_idle(3);
  PortLog log(tb);
  tb.reset(3);
  write_foreground(tb, random_set(tb, 0.5));
  request_apply(tb);
  const uint32_t modes[] = {reg::kModeFrozen, reg::kModeTracking, reg::kModeBypass,
                            reg::kModeTracking, reg::kModeFrozen, reg::kModeBypass,
                            reg::kModeFrozen};
  uint64_t corrected_before = 0;
  for (uint32_t m : modes) {
    set_mode(tb, m);
    tb.step(static_cast<uint64_t>(tb.rand_int(40, 300)));
    if (m != reg::kModeBypass) {
      EQ_CHECK(sb.corrected_compared() > corrected_before, "no corrected word compared in mode %u",
               m);
      corrected_before = sb.corrected_compared();
    }
  }
  tb.step(20);

  const uint64_t valid = check_flag_latency(log, log.first(), tb.cycle());
  const uint64_t bypassed = check_bypass_words(tb, log, log.first(), tb.cycle(), bypass_words(log));
  EQ_CHECK(valid > 500, "only %llu valid words", static_cast<unsigned long long>(valid));
  EQ_CHECK(bypassed > 100, "only %llu bypass words checked", static_cast<unsigned long long>(bypassed));
  EQ_CHECK(sb.corrected_compared() > 300, "only %llu corrected words compared",
           static_cast<unsigned long long>(sb.corrected_compared()));
}

// an isolated valid word leaves exactly 10 cycles later in every mode, and an
// impulse in it reaches the output in the same word slot
EQ_TEST(latency_single_words, EQ_ALL) {
  Scoreboard sb(tb);
  PortLog log(tb);
  tb.reset(2);
  write_foreground(tb, random_set(tb, 0.3));
  request_apply(tb);
  int checked = 0;
  for (uint32_t m : {reg::kModeBypass, reg::kModeFrozen, reg::kModeTracking}) {
    set_mode(tb, m);
    tb.step(12);
    for (int i = 0; i < 20; ++i) {
      Word w;
      w.valid = true;
      w.ovr = static_cast<uint16_t>(tb.rand_int(0, 0xFFFF));
      const int lane = tb.rand_int(0, kLanes - 1);
      w.s[lane] = tb.sample_max() / 2;
      const uint64_t t = tb.cycle();
      tb.push_word(w);
      tb.step(static_cast<uint64_t>(tb.rand_int(kLatency + 1, 2 * kLatency)));
      for (uint64_t c = t; c < tb.cycle(); ++c)
        EQ_CHECK(log.at(c).out.valid == (c == t + kLatency), "mode %u: o_valid %d in cycle %llu, word of cycle %llu",
                 m, log.at(c).out.valid, static_cast<unsigned long long>(c),
                 static_cast<unsigned long long>(t));
      // the centre tap of every basis filter is small, so the impulse dominates its lane
      const OutWord& o = log.at(t + kLatency).out;
      int biggest = 0;
      for (int l = 1; l < kLanes; ++l)
        if (std::abs(o.y[l]) > std::abs(o.y[biggest])) biggest = l;
      EQ_CHECK(biggest == lane, "mode %u: impulse in lane %d leaves in lane %d", m, lane, biggest);
      ++checked;
    }
  }
  EQ_CHECK(checked == 60, "checked %d words", checked);
  EQ_CHECK(sb.data_compared() >= 60, "only %llu words compared", static_cast<unsigned long long>(sb.data_compared()));
}

// bypass output is the input shifted to the 16-bit scale, with a full-range
// set active and full-scale input including both extremes
EQ_TEST(bypass_exact, EQ_ALL) {
  Scoreboard sb(tb);
  tb.set_source([&tb](uint64_t) {
    Word w = random_word(tb, 0.8, 0.05, tb.sample_min(), tb.sample_max());
    for (int l = 0; l < kLanes; ++l) {
      const int r = tb.rand_int(0, 7);
      if (r == 0) w.s[l] = tb.sample_min();
      if (r == 1) w.s[l] = tb.sample_max();
    }
    return w;
  });
  PortLog log(tb);
  tb.reset(2);
  write_foreground(tb, full_range_set(tb));
  request_apply(tb);
  const uint64_t start = tb.cycle();
  tb.step(3000);
  std::vector<bool> all_bypass(tb.cycle() - log.first(), true);
  const uint64_t words = check_bypass_words(tb, log, start, tb.cycle(), all_bypass);
  EQ_CHECK(words > 2000, "only %llu words checked", static_cast<unsigned long long>(words));
  EQ_CHECK(sb.saturated_words() == 0, "model saturated in bypass");
  EQ_CHECK(reg_read(tb, reg::kStickyOsat) == 0, "STICKY_OSAT set in bypass");
  EQ_CHECK(reg_read(tb, reg::kSwapCount) == 1, "SWAP_COUNT after one apply in bypass");
  EQ_CHECK(read_active(tb) == sb.model().foreground(), "ACT differs from the applied set");
}

}  // namespace eq
