#ifndef GDR_COVERAGE_H
#define GDR_COVERAGE_H

#include <cstdint>
#include <cstdlib>
#include <string>

#include <unistd.h>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// Writes the coverage of a coverage build into $GDR_COVERAGE_DIR, one file per
// process, so a test that runs several models never overwrites its own data.
inline void gdr_write_coverage(VerilatedContext* context) {
#if VM_COVERAGE
  const char* dir = std::getenv("GDR_COVERAGE_DIR");
  std::string path = dir ? std::string(dir) : std::string(".");
  path += "/cov_" + std::to_string(getpid()) + "_" + std::to_string(reinterpret_cast<uintptr_t>(context) & 0xffff) + ".dat";
  context->coveragep()->write(path);
#else
  (void)context;
#endif
}

#endif
