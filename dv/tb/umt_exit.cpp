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
