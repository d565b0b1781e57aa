#include <vector>

#include "helpers.h"

namespace tic {

namespace {

constexpr uint32_t kAllEnables = TIC_CTRL_OFF_EN | TIC_CTRL_GAIN_EN | TIC_CTRL_SKEW_EN;

struct RegSpec {
  uint32_t addr;
  uint32_t mask;  // field bits
};

// every rw register outside the channel arrays, with its field
const RegSpec kRwRegs[] = {
    {TIC_REG_CTRL, 0x73u},           {TIC_REG_WINDOW, 0x1Fu},      {TIC_REG_STEP, 0x1F0F0F0Fu},
    {TIC_REG_CONV_OFF, 0xFFFFu},     {TIC_REG_CONV_GAIN, 0xFFFFu}, {TIC_REG_CONV_SKEW, 0xFFFFu},
    {TIC_REG_CONV_WIN, 0xFFu},       {TIC_REG_POW_MIN, 0xFFFFFFu}, {TIC_REG_TONE_TH, 0xFFFFu},
    {TIC_REG_RHO_DC_TH, 0xFFFFu},    {TIC_REG_RHO_NYQ_TH, 0xFFFFu}, {TIC_REG_GATE_MAX, 0xFFu},
    {TIC_REG_MIN_FILL, 0xFFu},       {TIC_REG_IRQ_EN, 0x7u},       {TIC_REG_EST_CFG, 0x1F1F0F0Fu},
    {TIC_REG_EST_SCHED, 0x0F0F0303u},
};

std::vector<uint32_t> mapped_addresses(const Tb& tb) {
  std::vector<uint32_t> a = {TIC_REG_ID,          TIC_REG_VERSION,     TIC_REG_CONFIG,
                             TIC_REG_CTRL,        TIC_REG_APPLY,       TIC_REG_WINDOW,
                             TIC_REG_STEP,        TIC_REG_CONV_OFF,    TIC_REG_CONV_GAIN,
                             TIC_REG_CONV_SKEW,   TIC_REG_CONV_WIN,    TIC_REG_POW_MIN,
                             TIC_REG_TONE_TH,     TIC_REG_RHO_DC_TH,   TIC_REG_RHO_NYQ_TH,
                             TIC_REG_GATE_MAX,    TIC_REG_MIN_FILL,    TIC_REG_EPOCH,
                             TIC_REG_WIN_COUNT,   TIC_REG_SNAP_CNT,    TIC_REG_SNAP_INFO,
                             TIC_REG_SNAP_GATED,  TIC_REG_STATUS,      TIC_REG_STICKY_OVR,
                             TIC_REG_STICKY_OSAT, TIC_REG_STICKY_MISC, TIC_REG_IRQ_EN,
                             TIC_REG_IRQ_STATUS,  TIC_REG_EST_CFG,     TIC_REG_EST_SCHED,
                             TIC_REG_EST_EPOCH,   TIC_REG_EST_USED,    TIC_REG_EST_DROP,
                             TIC_REG_EST_HELD};
  for (int c = 0; c < tb.num_ch(); ++c) {
    for (uint32_t r : {TIC_REG_FG_OFF(c), TIC_REG_FG_GAIN(c), TIC_REG_FG_SKEW(c),
                       TIC_REG_ACT_OFF(c), TIC_REG_ACT_GAIN(c), TIC_REG_ACT_SKEW(c)})
      a.push_back(r);
    for (uint32_t k = 0; k < 32; k += 4) a.push_back(TIC_REG_SNAP(c) + k);
  }
  return a;
}

bool is_read_only(uint32_t addr, const DpModel& m) { return m.decode(addr) == RegKind::kRo; }

// a write that must be refused and change nothing
void expect_refused(Tb& tb, uint32_t addr, uint32_t data, uint8_t strb, const char* what) {
  const ApbResult before = tb.apb_read(addr & ~3u);
  const ApbResult w = tb.apb_write(addr, data, strb);
  TIC_CHECK(w.slverr, "%s: write 0x%03x = 0x%08x strb 0x%x without PSLVERR", what, addr, data, strb);
  const ApbResult after = tb.apb_read(addr & ~3u);
  if (!before.slverr)
    TIC_CHECK(after.data == before.data, "%s: 0x%03x changed from 0x%08x to 0x%08x", what,
              addr & ~3u, before.data, after.data);
}

void expect_accepted(Tb& tb, uint32_t addr, uint32_t data, uint8_t strb, uint32_t readback,
                     const char* what) {
  const ApbResult w = tb.apb_write(addr, data, strb);
  TIC_CHECK(!w.slverr, "%s: write 0x%03x = 0x%08x strb 0x%x refused", what, addr, data, strb);
  const uint32_t r = reg_read(tb, addr);
  TIC_CHECK(r == readback, "%s: 0x%03x reads 0x%08x, expected 0x%08x", what, addr, r, readback);
}

// zero-sample valid words: the output then shows the offset of each set
void zero_stream(Tb& tb) {
  tb.set_source([](uint64_t) {
    Word w;
    w.valid = true;
    return w;
  });
}

// zero stream, reset, then frozen mode with every loop enabled
void start_frozen(Tb& tb) {
  zero_stream(tb);
  tb.reset(2);
  reg_write(tb, TIC_REG_CTRL, TIC_MODE_FROZEN | kAllEnables);
}

// input cycles of the valid words whose lane 0 output differs from the valid
// word before them
class ChangeLog {
 public:
  explicit ChangeLog(Tb& tb) : tb_(tb) {
    id_ = tb_.add_observer([this](const CycleIo& io) {
      if (!io.rst_n || !io.out.valid) return;
      if (have_ && io.out.y[0] != prev_) changes_.push_back(io.cycle - kLatency);
      prev_ = io.out.y[0];
      have_ = true;
    });
  }
  ~ChangeLog() { tb_.remove_observer(id_); }
  // first change of a word presented after cycle 'from'; 0 if none
  uint64_t first_after(uint64_t from) const {
    for (uint64_t c : changes_)
      if (c > from) return c;
    return 0;
  }

 private:
  Tb& tb_;
  int id_;
  bool have_ = false;
  int32_t prev_ = 0;
  std::vector<uint64_t> changes_;
};

CoefSet offset_set(int num_ch, int32_t off) {
  CoefSet s(num_ch);
  for (int c = 0; c < num_ch; ++c) s.off[c] = off;
  return s;
}

}  // namespace

// identity, CONFIG and the reset value of every register
TIC_TEST(regs_reset_values, TIC_ALL) {
  Scoreboard sb(tb);
  tb.reset(3);
  const DpModel& m = sb.model();
  const uint32_t config = reg_read(tb, TIC_REG_CONFIG);
  TIC_CHECK(TIC_CONFIG_NUM_CH(config) == static_cast<uint32_t>(tb.num_ch()), "CONFIG NUM_CH %u",
            TIC_CONFIG_NUM_CH(config));
  TIC_CHECK(TIC_CONFIG_DATA_W(config) == static_cast<uint32_t>(tb.data_w()), "CONFIG DATA_W %u",
            TIC_CONFIG_DATA_W(config));
  TIC_CHECK(TIC_CONFIG_DIFF_TAPS(config) == static_cast<uint32_t>(tb.diff_taps()),
            "CONFIG DIFF_TAPS %u", TIC_CONFIG_DIFF_TAPS(config));
  TIC_CHECK(TIC_CONFIG_LATENCY(config) == 12u, "CONFIG LATENCY %u", TIC_CONFIG_LATENCY(config));
  TIC_CHECK((config & 0xE0E0E0E0u) == 0, "CONFIG unlisted bits 0x%08x", config);
  TIC_CHECK(reg_read(tb, TIC_REG_ID) == TIC_BLOCK_ID, "ID");
  TIC_CHECK(reg_read(tb, TIC_REG_VERSION) == TIC_BLOCK_VERSION, "VERSION");

  // CONV_OFF scales with the input lsb
  const uint32_t conv_off_by_width[5] = {4096, 8192, 16384, 32768, 65535};
  const uint32_t conv_off = conv_off_by_width[tb.data_w() - 10];
  TIC_CHECK(m.reset_value(TIC_REG_CONV_OFF) == conv_off, "model CONV_OFF reset %u, expected %u",
            m.reset_value(TIC_REG_CONV_OFF), conv_off);
  TIC_CHECK(TIC_CONV_OFF_RESET(tb.data_w()) == conv_off, "header CONV_OFF reset %u, expected %u",
            TIC_CONV_OFF_RESET(tb.data_w()), conv_off);

  // estimator settings as the register map lists them
  const uint32_t est_cfg = TIC_EST_CFG_EST_LOG2(4) | TIC_EST_CFG_EST_COLD_LOG2(4) |
                           TIC_EST_CFG_FLOOR_LOG2(16) | TIC_EST_CFG_HOLD_LOG2(6);
  const uint32_t est_sched = TIC_EST_SCHED_KG_COLD(0) | TIC_EST_SCHED_KS_COLD(0) |
                             TIC_EST_SCHED_N_COLD(6) | TIC_EST_SCHED_CONV_EPOCHS(3);
  TIC_CHECK(m.reset_value(TIC_REG_EST_CFG) == est_cfg, "model EST_CFG reset 0x%08x, expected 0x%08x",
            m.reset_value(TIC_REG_EST_CFG), est_cfg);
  TIC_CHECK(m.reset_value(TIC_REG_EST_SCHED) == est_sched,
            "model EST_SCHED reset 0x%08x, expected 0x%08x", m.reset_value(TIC_REG_EST_SCHED),
            est_sched);

  // every register before the first window ends
  for (uint32_t a : mapped_addresses(tb)) {
    const uint32_t r = reg_read(tb, a);
    TIC_CHECK(r == m.reset_value(a), "0x%03x reads 0x%08x after reset, expected 0x%08x", a, r,
              m.reset_value(a));
  }
  TIC_CHECK(tb.cycle() < 16 + tb.window_cycles(12), "reset values read too late");

  // the rest of the space is unmapped
  const auto mapped = mapped_addresses(tb);
  int unmapped = 0;
  for (uint32_t a = 0; a < 0x1000; a += 4) {
    bool is_mapped = false;
    for (uint32_t b : mapped) is_mapped |= (a == b);
    if (is_mapped) continue;
    ++unmapped;
    const ApbResult r = tb.apb_read(a);
    TIC_CHECK(r.slverr, "read of unmapped 0x%03x without PSLVERR", a);
    const ApbResult w = tb.apb_write(a, static_cast<uint32_t>(tb.rng()()));
    TIC_CHECK(w.slverr, "write of unmapped 0x%03x without PSLVERR", a);
  }
  TIC_CHECK(unmapped > 700, "only %d unmapped addresses", unmapped);
  TIC_CHECK(sb.apb_compared() > 2000, "model compared %llu apb cycles",
            static_cast<unsigned long long>(sb.apb_compared()));
}

// fields of every rw register: unlisted bits read zero and ignore writes
TIC_TEST(regs_rw_fields, TIC_ALL) {
  Scoreboard sb(tb);
  tb.reset(2);
  for (int round = 0; round < 6; ++round) {
    for (const RegSpec& r : kRwRegs) {
      uint32_t v = static_cast<uint32_t>(tb.rng()());
      if (r.addr == TIC_REG_CTRL && (v & 3u) == 3u) v &= ~1u;
      if (r.addr == TIC_REG_WINDOW) v = (v & ~0x1Fu) | static_cast<uint32_t>(tb.rand_int(12, 24));
      if (r.addr == TIC_REG_CONV_WIN && (v & 0xFFu) == 0) v |= 1u;
      if (r.addr == TIC_REG_EST_SCHED && TIC_EST_SCHED_CONV_EPOCHS(v >> 24) == 0)
        v |= TIC_EST_SCHED_CONV_EPOCHS(1);
      // keep the mode out of tracking so nothing but writes changes state
      if (r.addr == TIC_REG_CTRL && (v & 3u) == 2u) v &= ~3u;
      expect_accepted(tb, r.addr, v, 0xF, v & r.mask, "rw field");
    }
    for (int c = 0; c < tb.num_ch(); ++c) {
      const int32_t off = tb.rand_int(-TIC_OFF_CLAMP, TIC_OFF_CLAMP);
      const int32_t gain = tb.rand_int(-TIC_GAIN_CLAMP, TIC_GAIN_CLAMP);
      const int32_t skew = tb.rand_int(-TIC_SKEW_CLAMP, TIC_SKEW_CLAMP);
      // bits above the field are ignored, so any upper bits are legal
      const uint32_t junk = static_cast<uint32_t>(tb.rng()());
      expect_accepted(tb, TIC_REG_FG_OFF(c), (junk & ~TIC_OFF_FIELD_MASK) | (uint32_t(off) & TIC_OFF_FIELD_MASK),
                      0xF, uint32_t(off) & TIC_OFF_FIELD_MASK, "FG_OFF");
      expect_accepted(tb, TIC_REG_FG_GAIN(c), (junk & ~TIC_GAIN_FIELD_MASK) | (uint32_t(gain) & TIC_GAIN_FIELD_MASK),
                      0xF, uint32_t(gain) & TIC_GAIN_FIELD_MASK, "FG_GAIN");
      expect_accepted(tb, TIC_REG_FG_SKEW(c), (junk & ~TIC_SKEW_FIELD_MASK) | (uint32_t(skew) & TIC_SKEW_FIELD_MASK),
                      0xF, uint32_t(skew) & TIC_SKEW_FIELD_MASK, "FG_SKEW");
    }
  }
  TIC_CHECK(sb.apb_compared() > 300, "model compared %llu apb cycles",
            static_cast<unsigned long long>(sb.apb_compared()));
}

// every class of illegal write answers PSLVERR and changes nothing
TIC_TEST(regs_illegal_writes, TIC_ALL) {
  Scoreboard sb(tb);
  tb.reset(2);
  const DpModel& m = sb.model();
  const int last = tb.num_ch() - 1;

  // illegal field values, full word and merged
  for (uint32_t mode : {3u, 0x73u, 0xFFFFFFFFu}) expect_refused(tb, TIC_REG_CTRL, mode, 0xF, "MODE 3");
  for (uint32_t w : {0u, 1u, 11u, 25u, 31u, 0xFFFFFFE0u | 11u})
    expect_refused(tb, TIC_REG_WINDOW, w, 0xF, "WIN_LOG2 outside 12 to 24");
  expect_refused(tb, TIC_REG_CONV_WIN, 0, 0xF, "CONV_WIN 0");
  expect_refused(tb, TIC_REG_CONV_WIN, 0xFFFFFF00u, 0xF, "CONV_WIN 0 with upper bits");
  expect_refused(tb, TIC_REG_EST_SCHED, 0, 0xF, "CONV_EPOCHS 0");
  expect_refused(tb, TIC_REG_EST_SCHED, 0xF0FFFFFFu, 0xF, "CONV_EPOCHS 0 with the other fields");
  for (int c : {0, last}) {
    expect_refused(tb, TIC_REG_FG_OFF(c), TIC_OFF_CLAMP + 1, 0xF, "FG_OFF +4097");
    expect_refused(tb, TIC_REG_FG_OFF(c), uint32_t(-TIC_OFF_CLAMP - 1), 0xF, "FG_OFF -4097");
    expect_refused(tb, TIC_REG_FG_OFF(c), 0x1FFFu, 0xF, "FG_OFF +8191");
    expect_refused(tb, TIC_REG_FG_OFF(c), 0x2000u, 0xF, "FG_OFF -8192");
    expect_refused(tb, TIC_REG_FG_GAIN(c), TIC_GAIN_CLAMP + 1, 0xF, "FG_GAIN +15730");
    expect_refused(tb, TIC_REG_FG_GAIN(c), uint32_t(-TIC_GAIN_CLAMP - 1), 0xF, "FG_GAIN -15730");
    expect_refused(tb, TIC_REG_FG_GAIN(c), 0x8000u, 0xF, "FG_GAIN -32768");
    expect_refused(tb, TIC_REG_FG_SKEW(c), TIC_SKEW_CLAMP + 1, 0xF, "FG_SKEW +1639");
    expect_refused(tb, TIC_REG_FG_SKEW(c), uint32_t(-TIC_SKEW_CLAMP - 1), 0xF, "FG_SKEW -1639");
    expect_refused(tb, TIC_REG_FG_SKEW(c), 0x0FFFu, 0xF, "FG_SKEW +4095");
  }

  // the limits themselves are legal
  for (int c : {0, last}) {
    expect_accepted(tb, TIC_REG_FG_OFF(c), TIC_OFF_CLAMP, 0xF, TIC_OFF_CLAMP, "FG_OFF +4096");
    expect_accepted(tb, TIC_REG_FG_OFF(c), uint32_t(-TIC_OFF_CLAMP), 0xF,
                    uint32_t(-TIC_OFF_CLAMP) & TIC_OFF_FIELD_MASK, "FG_OFF -4096");
    expect_accepted(tb, TIC_REG_FG_GAIN(c), TIC_GAIN_CLAMP, 0xF, TIC_GAIN_CLAMP, "FG_GAIN +15729");
    expect_accepted(tb, TIC_REG_FG_GAIN(c), uint32_t(-TIC_GAIN_CLAMP), 0xF,
                    uint32_t(-TIC_GAIN_CLAMP) & TIC_GAIN_FIELD_MASK, "FG_GAIN -15729");
    expect_accepted(tb, TIC_REG_FG_SKEW(c), TIC_SKEW_CLAMP, 0xF, TIC_SKEW_CLAMP, "FG_SKEW +1638");
    expect_accepted(tb, TIC_REG_FG_SKEW(c), uint32_t(-TIC_SKEW_CLAMP), 0xF,
                    uint32_t(-TIC_SKEW_CLAMP) & TIC_SKEW_FIELD_MASK, "FG_SKEW -1638");
  }
  expect_accepted(tb, TIC_REG_WINDOW, 24, 0xF, 24, "WIN_LOG2 24");
  expect_accepted(tb, TIC_REG_WINDOW, 12, 0xF, 12, "WIN_LOG2 12");
  expect_accepted(tb, TIC_REG_CONV_WIN, 1, 0xF, 1, "CONV_WIN 1");
  expect_accepted(tb, TIC_REG_EST_SCHED, TIC_EST_SCHED_CONV_EPOCHS(1), 0xF,
                  TIC_EST_SCHED_CONV_EPOCHS(1), "CONV_EPOCHS 1");
  expect_accepted(tb, TIC_REG_EST_SCHED, 0xFFFFFFFFu, 0xF, 0x0F0F0303u, "EST_SCHED all ones");
  expect_accepted(tb, TIC_REG_CTRL, TIC_MODE_FROZEN, 0xF, TIC_MODE_FROZEN, "CTRL frozen, no enables");
  expect_accepted(tb, TIC_REG_CTRL, kAllEnables, 0xF, kAllEnables, "CTRL bypass");

  // read-only registers
  for (uint32_t a : mapped_addresses(tb)) {
    if (!is_read_only(a, m)) continue;
    expect_refused(tb, a, static_cast<uint32_t>(tb.rng()()), 0xF, "read-only");
  }

  // misaligned addresses, mapped or not
  for (uint32_t a : {TIC_REG_CTRL + 1, TIC_REG_CTRL + 2, TIC_REG_CTRL + 3, TIC_REG_ID + 1,
                     TIC_REG_FG_OFF(0) + 2, TIC_REG_IRQ_EN + 3, TIC_REG_WINDOW + 1}) {
    const ApbResult r = tb.apb_read(a);
    TIC_CHECK(r.slverr, "read of misaligned 0x%03x without PSLVERR", a);
    expect_refused(tb, a, 0x11111111u, 0xF, "misaligned");
  }
  // a misaligned write must not land on the aligned register either
  const uint32_t ctrl = reg_read(tb, TIC_REG_CTRL);
  tb.apb_write(TIC_REG_CTRL + 1, TIC_MODE_FROZEN);
  TIC_CHECK(reg_read(tb, TIC_REG_CTRL) == ctrl, "misaligned write changed CTRL");

  // channel index NUM_CH and above
  if (tb.num_ch() < 16) {
    for (uint32_t a : {TIC_REG_FG_OFF(tb.num_ch()), TIC_REG_FG_GAIN(15), TIC_REG_FG_SKEW(tb.num_ch()),
                       TIC_REG_ACT_OFF(tb.num_ch()), TIC_REG_ACT_SKEW(15), TIC_REG_SNAP(tb.num_ch()),
                       TIC_REG_SNAP(15) + 28}) {
      TIC_CHECK(tb.apb_read(a).slverr, "read of channel beyond NUM_CH at 0x%03x without PSLVERR", a);
      expect_refused(tb, a, 1, 0xF, "channel beyond NUM_CH");
    }
  }
  TIC_CHECK(sb.apb_compared() > 300, "model compared %llu apb cycles",
            static_cast<unsigned long long>(sb.apb_compared()));
}

// byte strobes merge into the register and legality applies to the merge
TIC_TEST(regs_pstrb, TIC_ALL) {
  Scoreboard sb(tb);
  tb.reset(2);
  expect_accepted(tb, TIC_REG_STEP, 0, 0xF, 0, "STEP clear");
  expect_accepted(tb, TIC_REG_STEP, 0xFFFFFFFFu, 0x1, 0x0000000Fu, "STEP byte 0");
  expect_accepted(tb, TIC_REG_STEP, 0xFFFFFFFFu, 0x4, 0x000F000Fu, "STEP byte 2");
  expect_accepted(tb, TIC_REG_STEP, 0x12345678u, 0xA, 0x120F060Fu, "STEP bytes 1, 3");
  expect_accepted(tb, TIC_REG_POW_MIN, 0x00ABCDEFu, 0xF, 0x00ABCDEFu, "POW_MIN");
  expect_accepted(tb, TIC_REG_POW_MIN, 0x55667788u, 0x2, 0x00AB77EFu, "POW_MIN byte 1");
  expect_accepted(tb, TIC_REG_POW_MIN, 0x55667788u, 0x0, 0x00AB77EFu, "POW_MIN no strobe");

  // a legal merge of an illegal word, and an illegal merge of legal bytes
  expect_accepted(tb, TIC_REG_FG_GAIN(0), 0, 0xF, 0, "FG_GAIN clear");
  expect_accepted(tb, TIC_REG_FG_GAIN(0), 0xFFFF0080u, 0x1, 0x0080u, "FG_GAIN low byte");
  expect_refused(tb, TIC_REG_FG_GAIN(0), 0x0000C000u, 0x2, "FG_GAIN merged to -16256");
  expect_refused(tb, TIC_REG_FG_GAIN(0), 0x00003D00u, 0x2, "FG_GAIN merged to 15744");
  expect_accepted(tb, TIC_REG_FG_GAIN(0), 0x0000C500u, 0x2, 0xC580u, "FG_GAIN merged to -14976");
  expect_accepted(tb, TIC_REG_FG_OFF(0), 0xFFFF1001u, 0x1, 0x0001u, "FG_OFF byte 0 of +4097");
  expect_refused(tb, TIC_REG_FG_OFF(0), 0x00001000u, 0x2, "FG_OFF merged to +4097");
  expect_accepted(tb, TIC_REG_CTRL, 0x00000003u, 0x2, kAllEnables, "CTRL mode byte not strobed");
  expect_refused(tb, TIC_REG_CTRL, 0x00000073u, 0x1, "CTRL mode 3 in byte 0");
  expect_accepted(tb, TIC_REG_WINDOW, 0x00000000u, 0xE, 12, "WINDOW byte 0 not strobed");
  expect_refused(tb, TIC_REG_WINDOW, 0x00000000u, 0x1, "WINDOW merged to 0");
  expect_accepted(tb, TIC_REG_EST_SCHED, 0x00000000u, 0x7, 0x03000000u,
                  "EST_SCHED byte 3 not strobed");
  expect_refused(tb, TIC_REG_EST_SCHED, 0x00000000u, 0x8, "EST_SCHED merged to CONV_EPOCHS 0");
  expect_accepted(tb, TIC_REG_EST_CFG, 0xFFFFFFFFu, 0x4, 0x061F0404u, "EST_CFG byte 2");

  // w1s and w1c only on strobed bytes
  expect_accepted(tb, TIC_REG_APPLY, 0xFFFFFFFFu, 0xE, 0, "APPLY without byte 0");
  TIC_CHECK(!(reg_read(tb, TIC_REG_STATUS) & TIC_STATUS_APPLY_PENDING), "apply pending after unstrobed APPLY");
  expect_accepted(tb, TIC_REG_APPLY, 0x00000001u, 0x1, 1, "APPLY");
  TIC_CHECK(reg_read(tb, TIC_REG_STATUS) & TIC_STATUS_APPLY_PENDING, "STATUS without apply pending");
  expect_accepted(tb, TIC_REG_APPLY, 0x00000001u, 0x1, 1, "second APPLY");
  expect_accepted(tb, TIC_REG_APPLY, 0x00000000u, 0xF, 1, "APPLY write of 0");
  TIC_CHECK(sb.apb_compared() > 60, "model compared %llu apb cycles",
            static_cast<unsigned long long>(sb.apb_compared()));
}

// the use case of freezing and overriding, with readback
TIC_TEST(use_case_override, TIC_ALL) {
  Scoreboard sb(tb);
  tb.set_source([&tb](uint64_t) {
    return random_source_word(tb, 0.9, 0.0, tb.sample_min() / 2, tb.sample_max() / 2);
  });
  tb.reset(2);
  const DpModel& m = sb.model();
  reg_write(tb, TIC_REG_CTRL, TIC_MODE_FROZEN | kAllEnables, 2);
  TIC_CHECK(TIC_STATUS_MODE(reg_read(tb, TIC_REG_STATUS, 1)) == TIC_MODE_FROZEN, "STATUS MODE");

  for (int i = 0; i < 3; ++i) {
    const CoefSet s = random_set(tb, TIC_OFF_CLAMP, TIC_GAIN_CLAMP, TIC_SKEW_CLAMP);
    for (int c = 0; c < tb.num_ch(); ++c) {
      reg_write(tb, TIC_REG_FG_OFF(c), uint32_t(s.off[c]), tb.rand_int(0, 2));
      reg_write(tb, TIC_REG_FG_GAIN(c), uint32_t(s.gain[c]), tb.rand_int(0, 2));
      reg_write(tb, TIC_REG_FG_SKEW(c), uint32_t(s.skew[c]), tb.rand_int(0, 2));
    }
    if (m.cycles_to_window_start() < 40) run_to_window_start(tb, m), tb.step(2);
    request_apply(tb, 1);
    TIC_CHECK(reg_read(tb, TIC_REG_APPLY) == 1, "APPLY does not read 1 while pending");
    TIC_CHECK(reg_read(tb, TIC_REG_STATUS) & TIC_STATUS_APPLY_PENDING, "APPLY_PENDING clear");
    run_to_window_start(tb, m);
    tb.step(3);
    TIC_CHECK(reg_read(tb, TIC_REG_APPLY) == 0, "APPLY still pending after the window start");

    // firmware readback: EPOCH before and after the ACT reads
    const uint32_t e0 = reg_read(tb, TIC_REG_EPOCH, tb.rand_int(0, 3));
    const CoefSet act = read_active(tb);
    const uint32_t e1 = reg_read(tb, TIC_REG_EPOCH);
    TIC_CHECK(e0 == e1, "EPOCH moved during the readback in frozen mode");
    TIC_CHECK(e0 == static_cast<uint32_t>(i + 1), "EPOCH %u after %d applies", e0, i + 1);
    TIC_CHECK(act == s, "ACT_* differ from the foreground after apply %d", i + 1);
    tb.step(tb.rand_int(0, 500));
  }
  TIC_CHECK(sb.data_compared() > 1000, "only %llu words compared",
            static_cast<unsigned long long>(sb.data_compared()));
}

namespace {

// WINDOW rewritten mid-window from a to b and back; applies show where the
// windows start, found from the output alone and by the model
void window_rewrite(Tb& tb, int a, int b) {
  Scoreboard sb(tb);
  zero_stream(tb);
  ChangeLog changes(tb);
  tb.reset(2);
  const uint64_t t0 = tb.cycle();
  const DpModel& m = sb.model();
  reg_write(tb, TIC_REG_CTRL, TIC_MODE_FROZEN | kAllEnables);
  uint64_t start = t0;  // start of the current window
  uint64_t len = tb.window_cycles(12);
  if (a != 12) {
    reg_write(tb, TIC_REG_WINDOW, static_cast<uint32_t>(a));
    tb.run_until(start + len);
    start += len;
    len = tb.window_cycles(a);
  }

  // a to b in the middle of a window of a: this window keeps a
  tb.run_until(start + len / 2);
  reg_write(tb, TIC_REG_WINDOW, static_cast<uint32_t>(b));
  write_foreground(tb, offset_set(tb.num_ch(), 1000));
  request_apply(tb);
  const uint64_t from = tb.cycle();
  tb.run_until(start + len + 30);
  uint64_t seen = changes.first_after(from);
  TIC_CHECK(seen == start + len, "apply after WINDOW %d to %d took effect in cycle %llu, expected %llu", a,
            b, static_cast<unsigned long long>(seen), static_cast<unsigned long long>(start + len));
  start += len;
  len = tb.window_cycles(b);

  // the next apply waits for the end of the window of b
  write_foreground(tb, offset_set(tb.num_ch(), -1000));
  tb.run_until(start + len / 3);
  request_apply(tb);
  reg_write(tb, TIC_REG_WINDOW, static_cast<uint32_t>(a));
  const uint64_t from2 = tb.cycle();
  tb.run_until(start + len + 30);
  seen = changes.first_after(from2);
  TIC_CHECK(seen == start + len, "apply after WINDOW %d to %d took effect in cycle %llu, expected %llu", b,
            a, static_cast<unsigned long long>(seen), static_cast<unsigned long long>(start + len));
  start += len;
  len = tb.window_cycles(a);

  // and one more in a window of a again
  write_foreground(tb, offset_set(tb.num_ch(), 2000));
  request_apply(tb);
  const uint64_t from3 = tb.cycle();
  tb.run_until(start + len + 30);
  seen = changes.first_after(from3);
  TIC_CHECK(seen == start + len, "apply in the window of %d after the rewrite took effect in cycle %llu, expected %llu",
            a, static_cast<unsigned long long>(seen), static_cast<unsigned long long>(start + len));
  TIC_CHECK(m.epoch() == 3 && reg_read(tb, TIC_REG_EPOCH) == 3, "EPOCH after three applies");
  TIC_CHECK(sb.data_compared() > 1000, "only %llu words compared",
            static_cast<unsigned long long>(sb.data_compared()));
}

}  // namespace

TIC_TEST(window_rewrite_12_14, TIC_ALL) { window_rewrite(tb, 12, 14); }
TIC_TEST(window_rewrite_14_12, TIC_ALL) { window_rewrite(tb, 14, 12); }

// both directions with a window of 24 in between: in every ci run of the
// smallest build, whose windows are shortest, and in every build with PERF
TIC_TEST(window_rewrite_12_24, TIC_CFG_SMALL) {
  tb.set_cycle_limit(uint64_t{1} << 26);
  window_rewrite(tb, 12, 24);
}
TIC_TEST(window_rewrite_12_24_perf, TIC_PERF) {
  tb.set_cycle_limit(uint64_t{1} << 26);
  window_rewrite(tb, 12, 24);
}
TIC_TEST(window_rewrite_24_12, TIC_PERF) {
  tb.set_cycle_limit(uint64_t{1} << 26);
  window_rewrite(tb, 24, 12);
}

// a window of 24 keeps the next apply away for long (short form of 12 to 24)
TIC_TEST(window_24_holds_apply, TIC_ALL) {
  Scoreboard sb(tb);
  ChangeLog changes(tb);
  start_frozen(tb);
  reg_write(tb, TIC_REG_WINDOW, 24);
  tb.run_until(2 + tb.window_cycles(12) + 5);
  write_foreground(tb, offset_set(tb.num_ch(), 700));
  request_apply(tb);
  const uint64_t from = tb.cycle();
  tb.step(4 * tb.window_cycles(12));
  TIC_CHECK(changes.first_after(from) == 0, "apply took effect inside a window of 24");
  TIC_CHECK(reg_read(tb, TIC_REG_APPLY) == 1, "apply no longer pending inside a window of 24");
  TIC_CHECK(reg_read(tb, TIC_REG_WINDOW) == 24, "WINDOW");
}

// APPLY written in the cycle of a window start waits for the next one
TIC_TEST(apply_at_window_start, TIC_ALL) {
  Scoreboard sb(tb);
  ChangeLog changes(tb);
  start_frozen(tb);
  const DpModel& m = sb.model();
  write_foreground(tb, offset_set(tb.num_ch(), -3000));
  const uint64_t from = tb.cycle();
  const uint64_t ws = next_window_start(tb, m, 2);
  tb.apb_write(TIC_REG_APPLY, TIC_APPLY, 0xF, tb.write_idle_for(ws));
  TIC_CHECK(m.last_window_start() == ws, "write did not meet the window start");
  TIC_CHECK(reg_read(tb, TIC_REG_APPLY) == 1, "apply not pending after the window start");
  const uint64_t next = ws + tb.window_cycles(12);
  tb.run_until(next + 30);
  const uint64_t seen = changes.first_after(from);
  TIC_CHECK(seen == next, "apply written at the window start of cycle %llu took effect in %llu, expected %llu",
            static_cast<unsigned long long>(ws), static_cast<unsigned long long>(seen),
            static_cast<unsigned long long>(next));
  TIC_CHECK(reg_read(tb, TIC_REG_EPOCH) == 1, "EPOCH");
}

// APPLY written again while pending is still one apply
TIC_TEST(apply_twice, TIC_ALL) {
  Scoreboard sb(tb);
  start_frozen(tb);
  const DpModel& m = sb.model();
  write_foreground(tb, offset_set(tb.num_ch(), 321));
  request_apply(tb);
  request_apply(tb, 3);
  run_to_window_start(tb, m);
  tb.step(3);
  TIC_CHECK(reg_read(tb, TIC_REG_APPLY) == 0, "apply pending after the swap");
  TIC_CHECK(reg_read(tb, TIC_REG_EPOCH) == 1, "EPOCH after two APPLY writes");
  run_to_window_start(tb, m);
  tb.step(3);
  TIC_CHECK(reg_read(tb, TIC_REG_EPOCH) == 1, "a second swap from two APPLY writes");
}

// FG written in the cycle its apply takes effect: the swap takes the old value
TIC_TEST(fg_write_at_swap, TIC_ALL) {
  Scoreboard sb(tb);
  start_frozen(tb);
  const DpModel& m = sb.model();
  write_foreground(tb, offset_set(tb.num_ch(), 1111));
  request_apply(tb);
  const uint64_t ws = next_window_start(tb, m, 2);
  tb.apb_write(TIC_REG_FG_OFF(0), 2222, 0xF, tb.write_idle_for(ws));
  TIC_CHECK(m.last_window_start() == ws, "write did not meet the window start");
  tb.step(5);
  TIC_CHECK(static_cast<int32_t>(reg_read(tb, TIC_REG_ACT_OFF(0))) == 1111, "ACT_OFF[0] took the new value");
  TIC_CHECK(reg_read(tb, TIC_REG_FG_OFF(0)) == 2222, "FG_OFF[0] lost the write");
  TIC_CHECK(reg_read(tb, TIC_REG_APPLY) == 0, "apply still pending");
  request_apply(tb);
  run_to_window_start(tb, m);
  tb.step(5);
  TIC_CHECK(static_cast<int32_t>(reg_read(tb, TIC_REG_ACT_OFF(0))) == 2222, "ACT_OFF[0] after the next apply");
  TIC_CHECK(reg_read(tb, TIC_REG_EPOCH) == 2, "EPOCH");
  TIC_CHECK(sb.data_compared() > 100, "no words compared");
}

// CTRL written at a window start: the word of that cycle keeps the old mode
TIC_TEST(ctrl_write_at_window_start, TIC_ALL) {
  Scoreboard sb(tb);
  tb.set_source([&tb](uint64_t) { return random_source_word(tb, 1.0, 0.0, -100, 100); });
  tb.reset(2);
  const DpModel& m = sb.model();
  write_foreground(tb, offset_set(tb.num_ch(), 2500));
  request_apply(tb);
  run_to_window_start(tb, m);
  tb.step(10);
  for (uint32_t mode : {TIC_MODE_FROZEN, TIC_MODE_BYPASS, TIC_MODE_FROZEN}) {
    const uint64_t ws = next_window_start(tb, m, 2);
    tb.apb_write(TIC_REG_CTRL, mode | kAllEnables, 0xF, tb.write_idle_for(ws));
    TIC_CHECK(m.last_window_start() == ws, "write did not meet the window start");
    tb.step(20);
  }
  TIC_CHECK(sb.data_compared() > 100, "no words compared");
}

namespace {

// queues three clean valid words and one with an overrange on lane 0; returns
// the cycle of the overrange word
uint64_t queue_overrange(Tb& tb) {
  Word w;
  w.valid = true;
  for (int i = 0; i < 3; ++i) tb.push_word(w);
  w.ovr = 1;
  tb.push_word(w);
  return tb.cycle() + 3;
}

// cycle whose edge records an overrange presented in cycle 0 of the probe, found
// by reading the register with the first access cycle k cycles later
int find_event_delay(Tb& tb, uint32_t addr, uint32_t bit) {
  for (int k = 1; k <= 20; ++k) {
    tb.reset(2);
    const uint64_t t = queue_overrange(tb);
    // first access cycle t + k: setup in t + k - 1
    const ApbResult r = tb.apb_read(addr, static_cast<int>(t + k - 1 - tb.cycle()));
    if (r.data & bit) return k - 1;
  }
  return -1;
}

void w1c_race(Tb& tb, uint32_t addr, uint32_t bit, const char* name) {
  const int e = find_event_delay(tb, addr, bit);
  TIC_REQUIRE(e >= 0, "%s never set by an overrange word", name);
  std::printf("  %s records an overrange %d cycles after the word\n", name, e);
  // w1c completing before, in and after the cycle of the event
  for (int d = -1; d <= 1; ++d) {
    tb.reset(2);
    const uint64_t t = queue_overrange(tb);
    const uint64_t done = t + static_cast<uint64_t>(e + d);
    if (done < t + 1) continue;
    tb.apb_write(addr, bit, 0xF, tb.write_idle_for(done));
    tb.step(30);
    const bool set = (reg_read(tb, addr) & bit) != 0;
    const bool want = d <= 0;
    TIC_CHECK(set == want, "%s: W1C %d cycle(s) %s the overrange event leaves the bit %s", name,
              d < 0 ? -d : d, d < 0 ? "before" : d == 0 ? "in the cycle of" : "after",
              set ? "set" : "clear");
  }
}

}  // namespace

// W1C meeting a new overrange event in the same cycle leaves the bit set
TIC_TEST(w1c_meets_event, TIC_ALL) {
  tb.set_source([](uint64_t) {
    Word w;
    w.valid = true;
    return w;
  });
  w1c_race(tb, TIC_REG_STICKY_OVR, 1u, "STICKY_OVR");
  w1c_race(tb, TIC_REG_IRQ_STATUS, TIC_IRQ_SATURATION, "IRQ_STATUS");
}

// o_irq follows IRQ_STATUS and IRQ_EN continuously under steady events
TIC_TEST(irq_w1c_under_events, TIC_ALL) {
  Word ovr_word;
  ovr_word.valid = true;
  ovr_word.ovr = 0x0001;
  tb.set_source([ovr_word](uint64_t) { return ovr_word; });
  tb.reset(2);
  reg_write(tb, TIC_REG_IRQ_EN, TIC_IRQ_SATURATION);
  tb.step(30);
  bool dropped = false;
  const int id = tb.add_observer([&](const CycleIo& io) { dropped |= io.rst_n && !io.irq; });
  for (int i = 0; i < 10; ++i) reg_write(tb, TIC_REG_IRQ_STATUS, TIC_IRQ_SATURATION, i % 3);
  for (int i = 0; i < 10; ++i) reg_write(tb, TIC_REG_STICKY_OVR, 1, i % 3);
  tb.step(5);
  tb.remove_observer(id);
  TIC_CHECK(!dropped, "o_irq dropped while overrange events arrive every cycle");
  TIC_CHECK(reg_read(tb, TIC_REG_STICKY_OVR) & 1u, "STICKY_OVR clear under steady overrange");
}

// a read whose first access cycle is a window start sees the state before
// the swap of that cycle; the swap is visible from the next cycle
TIC_TEST(read_at_swap, TIC_ALL) {
  Scoreboard sb(tb);
  start_frozen(tb);
  const DpModel& m = sb.model();
  for (int d = -1; d <= 1; ++d) {
    write_foreground(tb, offset_set(tb.num_ch(), 100 * (d + 5)));
    request_apply(tb);
    const uint32_t before = reg_read(tb, TIC_REG_EPOCH);
    const uint64_t ws = next_window_start(tb, m, 4);
    const uint64_t first_access = static_cast<uint64_t>(static_cast<int64_t>(ws) + d);
    const uint32_t addr = (d == 0) ? TIC_REG_ACT_OFF(0) : TIC_REG_EPOCH;
    const ApbResult r = tb.apb_read(addr, static_cast<int>(first_access - 1 - tb.cycle()));
    if (d == 0) {
      // ACT_OFF[0] still holds the previous set in the swap cycle
      TIC_CHECK(int32_t(r.data) == 400, "ACT_OFF[0] read in the swap cycle: %d, expected 400",
                int32_t(r.data));
    } else {
      const uint32_t want = before + (d > 0 ? 1u : 0u);
      TIC_CHECK(r.data == want, "EPOCH read %s the swap cycle: %u, expected %u",
                d < 0 ? "one cycle before" : "one cycle after", r.data, want);
    }
    tb.step(20);
  }
}

// WINDOW written in the cycle of a window start: that window keeps the old length
TIC_TEST(window_write_at_window_start, TIC_ALL) {
  Scoreboard sb(tb);
  ChangeLog changes(tb);
  start_frozen(tb);
  const DpModel& m = sb.model();
  const uint64_t ws = next_window_start(tb, m, 2);
  tb.apb_write(TIC_REG_WINDOW, 13, 0xF, tb.write_idle_for(ws));
  TIC_CHECK(m.last_window_start() == ws, "write did not meet the window start");
  const uint64_t next = ws + tb.window_cycles(12);
  write_foreground(tb, offset_set(tb.num_ch(), 900));
  request_apply(tb);
  uint64_t from = tb.cycle();
  tb.run_until(next + 30);
  uint64_t seen = changes.first_after(from);
  TIC_CHECK(seen == next, "window started with a WINDOW write: apply in cycle %llu, expected %llu",
            static_cast<unsigned long long>(seen), static_cast<unsigned long long>(next));
  write_foreground(tb, offset_set(tb.num_ch(), -900));
  request_apply(tb);
  from = tb.cycle();
  const uint64_t after = next + tb.window_cycles(13);
  tb.run_until(after + 30);
  seen = changes.first_after(from);
  TIC_CHECK(seen == after, "window after it: apply in cycle %llu, expected %llu",
            static_cast<unsigned long long>(seen), static_cast<unsigned long long>(after));
}

}  // namespace tic
