// Coverage data writer

#include <unistd.h>

#include <cstdio>
#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

namespace {
int written = 0;
}

// Write the counts of the calling model's context to a file of its own in BZD_COVERAGE_DIR
extern "C" void bzd_coverage_write() {
  const char* dir = std::getenv("BZD_COVERAGE_DIR");
  if (!dir || !*dir) {
    std::printf("ERROR coverage: BZD_COVERAGE_DIR is not set, so the counts are lost\nTEST FAILED\n");
    std::fflush(stdout);
    return;
  }
  const VerilatedScope* scope = static_cast<const VerilatedScope*>(svGetScope());
  VerilatedContext* context = scope->symsp()->_vm_contextp__;
  std::string path = std::string(dir) + "/part_" + std::to_string(getpid()) + "_" + std::to_string(written++) + ".dat";
  context->coveragep()->write(path);
}
