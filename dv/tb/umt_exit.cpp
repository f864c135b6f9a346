#include <cstdio>
#include <unistd.h>

#include "verilated.h"

// ends the run after the final blocks without destroying the model, because Verilator
// 5.052 can crash while it frees queues of class handles at teardown
extern "C" void umt_quick_exit() {
  Verilated::threadContextp()->statsPrintSummary();
  std::fflush(stdout);
  std::fflush(stderr);
  _exit(0);
}

// a failed assertion or model check counts here and the run goes on, so the watchdog can
// end the test with its FAILED line rather than Verilator's stop
extern "C" void umt_error_limit(int limit) { Verilated::threadContextp()->errorLimit(limit); }

extern "C" int umt_error_count() { return Verilated::threadContextp()->errorCount(); }
