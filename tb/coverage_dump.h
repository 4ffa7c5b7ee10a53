// Writes a Verilator model's coverage counts to $ZDMA_COVERAGE_DIR, one file per process, in
// builds made with coverage on; in other builds it does nothing. Call it before the model is freed.
#pragma once
#include <unistd.h>
#include <verilated.h>
#if VM_COVERAGE
#include <verilated_cov.h>
#endif

#include <cstdlib>
#include <string>

inline void zdma_write_coverage(VerilatedContext* context) {
#if VM_COVERAGE
  const char* dir = std::getenv("ZDMA_COVERAGE_DIR");
  if (dir != nullptr && *dir != '\0') {
    const std::string path = std::string(dir) + "/" + std::to_string(getpid()) + ".dat";
    context->coveragep()->write(path.c_str());
  }
#else
  (void)context;
#endif
}
