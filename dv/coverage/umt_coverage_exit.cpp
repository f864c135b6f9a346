#include <cstdio>
#include <unistd.h>

#include "verilated.h"
#include "verilated_cov.h"

// writes the coverage file that the normal teardown would write, then ends the run like
// the plain testbench does
extern "C" void umt_coverage_exit() {
  Verilated::threadContextp()->coveragep()->write();
  Verilated::threadContextp()->statsPrintSummary();
  std::fflush(stdout);
  std::fflush(stderr);
  _exit(0);
}
