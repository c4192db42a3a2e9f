#include <csignal>

#include "svdpi.h"
#include "verilated.h"

extern "C" void tb_report_stop();

namespace {

svScope report_scope;
volatile std::sig_atomic_t terminated = 0;

void report_stop(void*) {
  svSetScope(report_scope);
  tb_report_stop();
}

void on_terminate(int) { terminated = 1; }

}  // namespace

// Verilator runs exit callbacks when $fatal, $error or an internal error ends the run, but not
// after $finish. The signal is only noted here, and the testbench stops at its next cycle.
extern "C" void tb_report_at_exit() {
  report_scope = svGetScope();
  Verilated::addExitCb(report_stop, nullptr);
  std::signal(SIGTERM, on_terminate);
}

extern "C" svBit tb_terminated() { return terminated ? 1 : 0; }
