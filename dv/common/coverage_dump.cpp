#include <unistd.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// A model that links Verilator libraries carries one dump in each of them, because a library frees
// its counters in its own final(). The first dump of a final() writes while every counter is still
// there, and the others at the same time in the same context are skipped. A process can build
// several models one after another, and each gets its own file.
extern "C" void hbc_coverage_write() {
#if VM_COVERAGE
  static const VerilatedContext* last_context = nullptr;
  static uint64_t last_time = 0;
  static int count = 0;
  VerilatedContext* context = Verilated::threadContextp();
  const char* dir = std::getenv("HBC_COVERAGE_DIR");
  if (!dir || !*dir) return;
  if (context == last_context && context->time() == last_time) return;
  last_context = context;
  last_time = context->time();
  char name[64];
  std::snprintf(name, sizeof name, "/%ld_%d.dat", long(getpid()), count++);
  context->coveragep()->write(std::string(dir) + name);
#endif
}
