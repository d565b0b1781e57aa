#include "scoreboard.h"

#include <cmath>

namespace tic {

namespace {
constexpr uint64_t kReportedMismatches = 8;
}

Scoreboard::Scoreboard(Tb& tb)
    : tb_(tb), model_(std::make_unique<DpModel>(tb.num_ch(), tb.data_w(), tb.diff_taps())) {
  observer_id_ = tb_.add_observer([this](const CycleIo& io) { observe(io); });
}

Scoreboard::~Scoreboard() { tb_.remove_observer(observer_id_); }

void Scoreboard::observe(const CycleIo& io) {
  DpIn in;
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
  const DpOut p = model_->step(in);
  const auto cyc = static_cast<unsigned long long>(io.cycle);

  // stream
  if (io.out.valid != p.valid) {
    ++mismatches_;
    if (mismatches_ <= kReportedMismatches)
      TIC_CHECK(false, "cycle %llu: o_valid %d, model %d (word of cycle %llu)", cyc,
                io.out.valid, p.valid, static_cast<unsigned long long>(p.in_cycle));
  }
  if (io.out.valid && p.valid) {
    ++valid_compared_;
    if (!(io.out.ovr == p.ovr)) {
      ++mismatches_;
      if (mismatches_ <= kReportedMismatches)
        TIC_CHECK(false, "cycle %llu: o_ovr 0x%04x, model 0x%04x", cyc, io.out.ovr, p.ovr);
    }
    if (p.sat) ++saturated_words_;
    if (check_data_ && p.data_known) {
      ++data_compared_;
      for (int l = 0; l < kLanes; ++l) {
        if (io.out.y[l] != p.y[l]) {
          ++mismatches_;
          if (mismatches_ <= kReportedMismatches)
            TIC_CHECK(false,
                      "cycle %llu lane %d: o_data %d, model %d (word of cycle %llu, epoch %llu%s)",
                      cyc, l, io.out.y[l], p.y[l], static_cast<unsigned long long>(p.in_cycle),
                      static_cast<unsigned long long>(p.epoch), p.bypass ? ", bypass" : "");
          break;
        }
      }
    }
    if (check_double_ && p.data_known && !p.window_sat) {
      ++double_compared_;
      for (int l = 0; l < kLanes; ++l) {
        const double e = std::fabs(double(io.out.y[l]) - p.y_double[l]);
        if (e > worst_double_) worst_double_ = e;
        if (e > tolerance_) {
          ++mismatches_;
          if (mismatches_ <= kReportedMismatches)
            TIC_CHECK(false, "cycle %llu lane %d: o_data %d, double model %.4f", cyc, l,
                      io.out.y[l], p.y_double[l]);
        }
      }
    }
  }

  // apb
  if (check_apb_ && io.rst_n && io.apb.psel && io.apb.penable) {
    ++apb_compared_;
    bool ok = io.pready == p.pready;
    if (ok && p.apb_done) {
      ok = io.pslverr == p.pslverr && ((io.prdata ^ p.prdata) & p.prdata_known) == 0;
    }
    if (!ok) {
      ++mismatches_;
      if (mismatches_ <= kReportedMismatches)
        TIC_CHECK(false,
                  "cycle %llu: apb %s 0x%03x pready %d pslverr %d prdata 0x%08x, model pready %d "
                  "pslverr %d prdata 0x%08x (known 0x%08x)",
                  cyc, io.apb.pwrite ? "write" : "read", io.apb.paddr, io.pready, io.pslverr,
                  io.prdata, p.pready, p.pslverr, p.prdata, p.prdata_known);
    }
  }
}

}  // namespace tic
