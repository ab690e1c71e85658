// =============================================================================
// tk_cov_probe.cpp : coverage file of each simulated model
// =============================================================================
#include <sys/stat.h>
#include <unistd.h>

#include <atomic>
#include <cstdio>
#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

namespace {

std::atomic<int> models{0};

VerilatedContext* scope_context() {
  const auto* scope = static_cast<const VerilatedScope*>(svGetScope());
  return scope->contextp();
}

}  // namespace

// One file per model and process, so runs in parallel never share one. A run
// outside the coverage flow has no folder set and must not pass unnoticed.
extern "C" void tk_cov_open() {
  const char* folder = std::getenv("TK_COVERAGE_DIR");
  if (folder == nullptr || *folder == '\0') {
    std::fprintf(stderr, "tk_cov_probe: TK_COVERAGE_DIR is not set\n");
    std::exit(3);
  }
  mkdir(folder, 0777);
  const std::string name = std::string(folder) + "/" + std::to_string(getpid()) + "_" +
                           std::to_string(models++) + ".dat";
  scope_context()->coverageFilename(name);
}

extern "C" void tk_cov_close() {
  VerilatedContext* context = scope_context();
  context->coveragep()->write(context->coverageFilename());
}
