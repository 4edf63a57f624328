#include <unistd.h>

#include <cstdio>
#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// The testbenches keep their own contexts and never write coverage, so the final block of the bound
// module writes it. Each call gets its own file, because one process can finalize several models.
extern "C" void pys_lpm_coverage_write() {
  static unsigned calls = 0;
  const char* folder = std::getenv("PYS_COVERAGE_DIR");
  if (!folder || !*folder) {
    // Leave with a failing status, so that a run whose counts are lost never passes
    std::fprintf(stderr, "ERROR coverage build run without PYS_COVERAGE_DIR, counts not written\n");
    std::fflush(stdout);
    std::_Exit(3);
  }
  std::string path = std::string(folder) + "/run_" + std::to_string(getpid()) + "_" + std::to_string(calls++) + ".dat";
  Verilated::threadContextp()->coveragep()->write(path);
}
