#ifndef GDR_COVERAGE_H
#define GDR_COVERAGE_H

#include <cstdlib>
#include <string>

#include <unistd.h>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// Writes the coverage of a coverage build into $GDR_COVERAGE_DIR, one file per
// call, so a test that runs several models never overwrites its own data.
inline void gdr_write_coverage(VerilatedContext* context) {
#if VM_COVERAGE
  const char* dir = std::getenv("GDR_COVERAGE_DIR");
  std::string path = dir ? std::string(dir) : std::string(".");
  static int written = 0;
  path += "/cov_" + std::to_string(getpid()) + "_" + std::to_string(written++) + ".dat";
  // keep the scope of every point, so the bins of a cover-point loop stay apart
  context->coveragep()->forcePerInstance(true);
  context->coveragep()->write(path);
  // the points of a model are dropped with it, so a later write of a second
  // model in the same context must not read them
  context->coveragep()->clear();
#else
  (void)context;
#endif
}

#endif
