#include <cstdio>
#include "est_env.h"
#include "est_usecase.h"
#include "tic_model_dp.h"
#include "tic_regs.h"
namespace tic {
TIC_TEST(zdebug_counters, TIC_ALL) {
  tb.set_cycle_limit(2000000);
  EstEnv env(tb);
  env.spectral.keep_records = true;
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  adc.add_tone(random_tone(tb), tone_amplitude(tb.data_w()), 0.3);
  AdcSource src(tb, adc);
  tb.reset(4);
  write_loop_cfg(tb, spec_loop_cfg(tb.data_w()));
  est_write(tb, TIC_REG_WINDOW, 14);
  write_ctrl(tb, TIC_MODE_TRACKING, 7);
  uint32_t lu = 99, ld = 99, le = 99;
  uint32_t mu = 99, md = 99, me = 99;
  size_t recs = 0, vrecs = 0;
  for (int i = 0; i < 1200; ++i) {
    tb.step(200);
    const uint32_t u = est_read(tb, TIC_REG_EST_USED), d = est_read(tb, TIC_REG_EST_DROP), e = est_read(tb, TIC_REG_EST_EPOCH);
    const uint32_t a = env.spectral.used(), b = env.spectral.dropped(), c = env.spectral.epochs();
    if (u != lu || d != ld || e != le || a != mu || b != md || c != me)
      std::printf("cycle %llu slot %llu: rtl used %u drop %u epoch %u | model used %u drop %u epoch %u\n",
                  (unsigned long long)tb.cycle(), (unsigned long long)env.spectral_slot(tb.cycle()), u, d, e, a, b, c);
    lu = u; ld = d; le = e; mu = a; md = b; me = c;
    for (; recs < env.spectral.records.size(); ++recs) {
      const auto& r = env.spectral.records[recs];
      std::printf("  block cap %llu done %llu drops 0x%x pass %d p %d folded %d E %d\n", (unsigned long long)r.capture,
                  (unsigned long long)r.completion, r.drops, r.pass_run, r.p_added, r.folded, r.exp);
    }
    for (; vrecs < env.spectral.verdict_records.size(); ++vrecs) {
      const auto& r = env.spectral.verdict_records[vrecs];
      std::printf("  verdict slot %llu elig %d end %d first %d folded %u p %u\n", (unsigned long long)r.slot, r.eligible, r.epoch_end, r.first, r.folded, r.p_blocks);
    }
  }
}
}
namespace tic {
TIC_TEST(zdebug_silence, TIC_ALL) {
  const uint64_t window = tb.window_cycles(14);
  tb.set_cycle_limit(64 * window);
  EstEnv env(tb);
  env.spectral.keep_records = true;
  AdcModel adc(tb.num_ch(), tb.data_w(), tb.seed());
  adc.randomize(kOffsetRange, kGainRange, kSkewRange);
  adc.add_tone(random_tone(tb), tone_amplitude(tb.data_w()), 0.3);
  AdcSource src(tb, adc);
  tb.reset(4);
  write_loop_cfg(tb, spec_loop_cfg(tb.data_w()));
  est_write(tb, TIC_REG_WINDOW, 14);
  write_ctrl(tb, TIC_MODE_TRACKING, 7);
  tb.step(12 * window);
  adc.clear_signal();
  adc.commit();
  tb.step(6 * window);
  unsigned reasons = 0; int pass = 0, fail = 0;
  for (const auto& b : env.stats.blocks) { reasons |= b.reasons; b.pass ? ++pass : ++fail; }
  std::printf("blocks pass %d fail %d reasons 0x%x drops:", pass, fail, reasons);
  for (int i = 0; i < 5; ++i) std::printf(" %llu", (unsigned long long)env.spectral.drop_reason[i]);
  std::printf("\n");
  const auto& b = env.stats.blocks.back();
  int64_t pb = 0; for (int c = 0; c < tb.num_ch(); ++c) pb += b.sums.s2[c];
  std::printf("last block cnt %u pb %lld s1[0] %lld\n", b.cnt, (long long)pb, (long long)b.sums.s1[0]);
}
}
