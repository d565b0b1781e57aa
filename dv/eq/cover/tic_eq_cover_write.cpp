#include <unistd.h>

#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// one file per model, named <TIC_EQ_COVERAGE>.<process>.<model>, so that
// shards and sets can share one name; without the variable nothing is written
extern "C" void tic_eq_cover_write() {
  static int model = 0;
  const char* base = std::getenv("TIC_EQ_COVERAGE");
  if (!base || !*base) return;
  const auto* scope = static_cast<const VerilatedScope*>(svGetScope());
  VerilatedContext* context = scope->contextp();
  const std::string file =
      std::string(base) + "." + std::to_string(getpid()) + "." + std::to_string(model++);
  context->coveragep()->write(file);
  context->coveragep()->clear();
}
