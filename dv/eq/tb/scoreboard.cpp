#include "scoreboard.h"

#include <cmath>
#include <cstdarg>
#include <cstdio>

namespace eq {

namespace {
constexpr uint64_t kReportedMismatches = 8;
}

Scoreboard::Scoreboard(Tb& tb)
    : tb_(tb), model_(std::make_unique<EqModel>(tb.num_ch(), tb.in_w(), tb.shapes(), tb.taps())) {
  observer_id_ = tb_.add_observer([this](const CycleIo& io) { observe(io); });
}

Scoreboard::~Scoreboard() { tb_.remove_observer(observer_id_); }

void Scoreboard::report(const char* fmt, ...) {
  ++mismatches_;
  if (mismatches_ > kReportedMismatches) return;
  char msg[480];
  va_list ap;
  va_start(ap, fmt);
  std::vsnprintf(msg, sizeof msg, fmt, ap);
  va_end(ap);
  EQ_CHECK(false, "%s", msg);
}

void Scoreboard::observe(const CycleIo& io) {
  ModelIn in;
  in.rst_n = io.rst_n;
  in.valid = io.in.valid;
  in.x = io.in.s;
  in.ovr = io.in.ovr;
  in.psel = io.apb.psel;
  in.penable = io.apb.penable;
  in.pwrite = io.apb.pwrite;
  in.paddr = io.apb.paddr & 0xFFFu;
  in.pwdata = io.apb.pwdata;
  in.pstrb = io.apb.pstrb & 0xFu;
  const ModelOut p = model_->step(in);
  last_ = p;
  if (!p.known) return;
  const auto cyc = static_cast<unsigned long long>(io.cycle);
  const auto from = static_cast<unsigned long long>(p.in_cycle);

  // stream
  if (io.out.valid != p.valid)
    report("cycle %llu: o_valid %d, model %d (word of cycle %llu)", cyc, io.out.valid, p.valid,
           from);
  if (io.out.valid && p.valid) {
    ++valid_compared_;
    if (io.out.ovr != p.ovr)
      report("cycle %llu: o_ovr 0x%04x, model 0x%04x (word of cycle %llu)", cyc, io.out.ovr, p.ovr,
             from);
    if (p.sat) ++saturated_words_;
    if (check_data_ && p.data_known) {
      ++data_compared_;
      if (!p.bypass) ++corrected_compared_;
      for (int l = 0; l < kLanes; ++l) {
        if (io.out.y[l] != p.y[l]) {
          report("cycle %llu lane %d: o_data %d, model %d (word of cycle %llu, swap %llu%s)", cyc,
                 l, io.out.y[l], p.y[l], from, static_cast<unsigned long long>(p.swap),
                 p.bypass ? ", bypass" : "");
          break;
        }
      }
    }
    if (check_double_ && p.data_known && !p.bypass && !p.near_sat) {
      ++double_compared_;
      for (int l = 0; l < kLanes; ++l) {
        const double e = std::fabs(double(io.out.y[l]) - p.y_double[l]);
        if (e > worst_double_) worst_double_ = e;
        if (e > tolerance_) {
          report("cycle %llu lane %d: o_data %d, double model %.4f", cyc, l, io.out.y[l],
                 p.y_double[l]);
          break;
        }
      }
    }
  }

  // apb and interrupt
  if (io.rst_n && io.apb.psel && io.apb.penable) {
    ++apb_compared_;
    bool ok = io.pready == p.pready;
    if (ok && p.apb_done) ok = io.pslverr == p.pslverr && io.prdata == p.prdata;
    if (!ok)
      report("cycle %llu: apb %s 0x%03x pready %d pslverr %d prdata 0x%08x, model pready %d "
             "pslverr %d prdata 0x%08x",
             cyc, io.apb.pwrite ? "write" : "read", io.apb.paddr, io.pready, io.pslverr,
             io.prdata, p.pready, p.pslverr, p.prdata);
  }
  if (io.rst_n && !p.apb_done && io.prdata != 0)
    report("cycle %llu: o_prdata 0x%08x outside the last cycle of a read", cyc, io.prdata);
  if (io.irq != p.irq) report("cycle %llu: o_irq %d, model %d", cyc, io.irq, p.irq);

  if (hook_) hook_(io, p);
}

}  // namespace eq
