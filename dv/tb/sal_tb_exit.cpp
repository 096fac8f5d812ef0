// ============================================================================
// sal_tb_exit.cpp : end the simulation with the verdict as last line
// ============================================================================

#include <cstdio>
#include <cstdlib>

// Leaving here skips the simulator's closing report, which would otherwise
// follow the verdict line.
extern "C" void sal_tb_exit(int code) {
  std::fflush(stdout);
  std::fflush(stderr);
  std::exit(code);
}
