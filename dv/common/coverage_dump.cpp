#include <unistd.h>

#include <cstdio>
#include <cstdlib>
#include <string>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// A process can build several models one after another, and each final() gets its own file.
extern "C" void hbc_coverage_write() {
#if VM_COVERAGE
  static int count = 0;
  const char* dir = std::getenv("HBC_COVERAGE_DIR");
  if (!dir || !*dir) return;
  char name[64];
  std::snprintf(name, sizeof name, "/%ld_%d.dat", long(getpid()), count++);
  Verilated::threadContextp()->coveragep()->write(std::string(dir) + name);
#endif
}
