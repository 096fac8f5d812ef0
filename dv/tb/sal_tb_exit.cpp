// ============================================================================
// sal_tb_exit.cpp : end the simulation with the verdict as last line
// ============================================================================

#include <cstdio>
#include <cstdlib>

#if VM_COVERAGE
#include "verilated.h"
#include "verilated_cov.h"
#endif

// Leaving here skips the simulator's closing report, which would otherwise
// follow the verdict line. It also skips the coverage write at the end of a
// coverage build, so the database is written here first.
extern "C" void sal_tb_exit(int code) {
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write();
#endif
  std::fflush(stdout);
  std::fflush(stderr);
  std::exit(code);
}
