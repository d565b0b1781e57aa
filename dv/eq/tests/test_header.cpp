#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "eq_spec_regs.h"
#include "helpers.h"
#include "tic_eq_regs.h"

namespace eq {

namespace {

struct HeaderReg {
  const char* name;
  uint32_t (*addr)(int p, int c);
  bool indexed;
};

#define EQ_FIXED(n) {#n, [](int, int) { return uint32_t(TIC_EQ_REG_##n); }, false}
#define EQ_INDEXED(n) {#n, [](int p, int c) { return uint32_t(TIC_EQ_REG_##n(p, c)); }, true}

const HeaderReg kHeaderRegs[] = {
    EQ_FIXED(ID),         EQ_FIXED(VERSION),    EQ_FIXED(CONFIG),      EQ_FIXED(CTRL),
    EQ_FIXED(APPLY),      EQ_INDEXED(FG),       EQ_INDEXED(ACT),       EQ_FIXED(SWAP_COUNT),
    EQ_FIXED(STATUS),     EQ_FIXED(STICKY_OVR), EQ_FIXED(STICKY_OSAT), EQ_FIXED(IRQ_EN),
    EQ_FIXED(IRQ_STATUS),
};

// the model's own restatement of the map
uint32_t model_addr(const std::string& n, int p, int c) {
  if (n == "ID") return reg::kId;
  if (n == "VERSION") return reg::kVersion;
  if (n == "CONFIG") return reg::kConfig;
  if (n == "CTRL") return reg::kCtrl;
  if (n == "APPLY") return reg::kApply;
  if (n == "FG") return reg::fg(p, c);
  if (n == "ACT") return reg::act(p, c);
  if (n == "SWAP_COUNT") return reg::kSwapCount;
  if (n == "STATUS") return reg::kStatus;
  if (n == "STICKY_OVR") return reg::kStickyOvr;
  if (n == "STICKY_OSAT") return reg::kStickyOsat;
  if (n == "IRQ_EN") return reg::kIrqEn;
  if (n == "IRQ_STATUS") return reg::kIrqStatus;
  return 0xFFFFFFFFu;
}

const SpecReg* spec_reg(const char* name) {
  for (int i = 0; i < kSpecRegCount; ++i)
    if (std::strcmp(kSpecRegs[i].name, name) == 0) return &kSpecRegs[i];
  return nullptr;
}

const SpecField* spec_field(const char* reg_name, const char* field) {
  const SpecReg* r = spec_reg(reg_name);
  if (!r) return nullptr;
  for (int i = 0; i < r->field_count; ++i)
    if (std::strcmp(r->fields[i].name, field) == 0) return &r->fields[i];
  return nullptr;
}

uint32_t field_mask(const SpecField& f) {
  const int w = f.msb - f.lsb + 1;
  return (w >= 32 ? 0xFFFFFFFFu : ((1u << w) - 1)) << f.lsb;
}

// an extractor macro reads exactly the field of the specification
void check_extractor(const char* reg_name, const char* field, uint32_t (*get)(uint32_t)) {
  const SpecField* f = spec_field(reg_name, field);
  if (!EQ_CHECK(f, "%s.%s is not in the specification's table", reg_name, field)) return;
  const uint32_t m = field_mask(*f);
  const uint32_t ones = m >> f->lsb;
  EQ_CHECK(get(0xFFFFFFFFu) == ones && get(~m) == 0 && get(1u << f->lsb) == 1,
           "header extractor of %s.%s does not read bits [%d:%d]", reg_name, field, f->msb, f->lsb);
}

void check_bit(const char* reg_name, const char* field, uint32_t value) {
  const SpecField* f = spec_field(reg_name, field);
  if (!EQ_CHECK(f, "%s.%s is not in the specification's table", reg_name, field)) return;
  EQ_CHECK(value == field_mask(*f), "header %s.%s is 0x%08x, specification bits [%d:%d]", reg_name,
           field, value, f->msb, f->lsb);
}

void check_unnamed(const char* reg_name, uint32_t mask) {
  const SpecReg* r = spec_reg(reg_name);
  if (!EQ_CHECK(r && r->field_count == 1, "%s has no single field in the specification", reg_name))
    return;
  EQ_CHECK(mask == field_mask(r->fields[0]), "header mask of %s is 0x%08x, specification [%d:%d]",
           reg_name, mask, r->fields[0].msb, r->fields[0].lsb);
}

}  // namespace

// include/tic_eq_regs.h and the model's map against the register table of the
// interface specification, parsed from the document at build time
EQ_TEST(regs_header, EQ_ALL) {
  EQ_REQUIRE(kSpecError[0] == '\0', "register table not parsed: %s", kSpecError);
  EQ_REQUIRE(kSpecRegCount >= 10, "only %d registers parsed", kSpecRegCount);
  const int orders = tb.orders();

  // addresses, both ways
  for (const HeaderReg& h : kHeaderRegs) {
    const SpecReg* s = spec_reg(h.name);
    if (!EQ_CHECK(s, "header register %s is not in the specification", h.name)) continue;
    EQ_CHECK(h.indexed == (s->order_stride != 0), "%s indexed in one and not the other", h.name);
    const int pmax = h.indexed ? 5 : 1;
    const int cmax = h.indexed ? 16 : 1;
    for (int p = 0; p < pmax; ++p)
      for (int c = 0; c < cmax; ++c) {
        const uint32_t want = s->base + s->order_stride * p + s->channel_stride * c;
        EQ_CHECK(h.addr(p, c) == want, "header %s(%d, %d) is 0x%03x, specification 0x%03x",
                 h.name, p, c, h.addr(p, c), want);
        EQ_CHECK(model_addr(h.name, p, c) == want,
                 "model address of %s(%d, %d) is 0x%03x, specification 0x%03x", h.name, p, c,
                 model_addr(h.name, p, c), want);
      }
  }
  for (int i = 0; i < kSpecRegCount; ++i) {
    bool found = false;
    for (const HeaderReg& h : kHeaderRegs) found |= std::strcmp(h.name, kSpecRegs[i].name) == 0;
    EQ_CHECK(found, "specification register %s has no address in the header", kSpecRegs[i].name);
  }

  // access types as the model decodes them
  EqModel m(tb.num_ch(), tb.in_w(), tb.shapes(), tb.taps());
  for (int i = 0; i < kSpecRegCount; ++i) {
    const SpecReg& s = kSpecRegs[i];
    const RegKind k = m.decode(s.base);
    const char* kind = k == RegKind::kRo    ? "RO"
                       : k == RegKind::kRw  ? "RW"
                       : k == RegKind::kW1c ? "W1C"
                       : k == RegKind::kW1s ? "W1S"
                                            : "unmapped";
    EQ_CHECK(std::strcmp(kind, s.access) == 0, "%s is %s in the specification, %s in the model",
             s.name, s.access, kind);
    if (std::strcmp(s.reset, "build") != 0) {
      const uint32_t rv = static_cast<uint32_t>(std::strtoul(s.reset, nullptr, 0));
      EQ_CHECK(m.reset_value(s.base) == rv, "model reset of %s is 0x%08x, specification %s",
               s.name, m.reset_value(s.base), s.reset);
    }
  }

  // identity values
  EQ_CHECK(std::strtoul(spec_reg("ID")->reset, nullptr, 0) == TIC_EQ_BLOCK_ID, "TIC_EQ_BLOCK_ID");
  EQ_CHECK(std::strtoul(spec_reg("VERSION")->reset, nullptr, 0) == TIC_EQ_BLOCK_VERSION,
           "TIC_EQ_BLOCK_VERSION");

  // fields
  check_extractor("CONFIG", "NUM_CH", [](uint32_t v) { return uint32_t(TIC_EQ_CONFIG_NUM_CH(v)); });
  check_extractor("CONFIG", "IN_W", [](uint32_t v) { return uint32_t(TIC_EQ_CONFIG_IN_W(v)); });
  check_extractor("CONFIG", "EQ_SHAPES", [](uint32_t v) { return uint32_t(TIC_EQ_CONFIG_EQ_SHAPES(v)); });
  check_extractor("CONFIG", "BASIS_TAPS", [](uint32_t v) { return uint32_t(TIC_EQ_CONFIG_BASIS_TAPS(v)); });
  check_extractor("CONFIG", "EQ_LATENCY", [](uint32_t v) { return uint32_t(TIC_EQ_CONFIG_EQ_LATENCY(v)); });
  check_extractor("VERSION", "MAJOR", [](uint32_t v) { return uint32_t(TIC_EQ_VERSION_MAJOR(v)); });
  check_extractor("VERSION", "MINOR", [](uint32_t v) { return uint32_t(TIC_EQ_VERSION_MINOR(v)); });
  check_extractor("STATUS", "MODE", [](uint32_t v) { return uint32_t(TIC_EQ_STATUS_MODE(v)); });
  check_extractor("STATUS", "DISCARDED", [](uint32_t v) { return uint32_t(TIC_EQ_STATUS_DISCARDED(v)); });
  check_bit("STATUS", "APPLY_PENDING", TIC_EQ_STATUS_APPLY_PENDING);
  check_bit("CTRL", "MODE", TIC_EQ_CTRL_MODE_MASK);
  check_bit("APPLY", "APPLY", TIC_EQ_APPLY);
  check_bit("IRQ_EN", "SATURATION", TIC_EQ_IRQ_SATURATION);
  check_bit("IRQ_STATUS", "SATURATION", TIC_EQ_IRQ_SATURATION);
  check_unnamed("FG", TIC_EQ_COEF_FIELD_MASK);
  check_unnamed("SWAP_COUNT", TIC_EQ_SWAP_COUNT_MASK);
  EQ_CHECK(TIC_EQ_COEF_BITS == 18 && TIC_EQ_COEF_FRAC == 20, "coefficient format 18 bits at 2^-20");
  EQ_CHECK(TIC_EQ_MODE_BYPASS == 0 && TIC_EQ_MODE_FROZEN == 1 && TIC_EQ_MODE_TRACKING == 2,
           "mode values of the Modes table");
  EQ_CHECK(TIC_EQ_ORDERS(tb.shapes()) == orders && TIC_EQ_ORDER_GAIN == 0 &&
               TIC_EQ_ORDER_SKEW == 1 && TIC_EQ_ORDER_SHAPE(0) == 2,
           "order numbering");

  // clamps
  EQ_REQUIRE(kSpecClampCount == 3, "%d clamp rows parsed", kSpecClampCount);
  for (int p = 0; p < 5; ++p) {
    int32_t want = 0;
    for (int i = 0; i < kSpecClampCount; ++i)
      if (kSpecClamps[i].first_order <= p) want = kSpecClamps[i].clamp;
    EQ_CHECK(TIC_EQ_CLAMP(p) == want, "TIC_EQ_CLAMP(%d) is %d, specification %d", p, TIC_EQ_CLAMP(p),
             want);
    EQ_CHECK(coef_clamp(p) == want, "model clamp of order %d is %d, specification %d", p,
             coef_clamp(p), want);
  }
  EQ_CHECK(TIC_EQ_GAIN_CLAMP == kSpecClamps[0].clamp && TIC_EQ_SKEW_CLAMP == kSpecClamps[1].clamp &&
               TIC_EQ_SHAPE_CLAMP == kSpecClamps[2].clamp,
           "named clamps");
}

}  // namespace eq
