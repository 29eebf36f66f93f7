#include <atomic>
#include <cstdlib>
#include <string>
#include <unistd.h>

#include "verilated.h"
#include "verilated_cov.h"

// The benches delete their models but never write coverage, so the base
// destructor of the symbol table is wrapped at link time (--wrap) and the
// counters are written just before the model memory is released.
extern "C" void __real__ZN13VerilatedSymsD2Ev(VerilatedSyms *self);

extern "C" void __wrap__ZN13VerilatedSymsD2Ev(VerilatedSyms *self) {
  static std::atomic<int> serial{0};
  const char *directory = std::getenv("GDF_COVERAGE_DIR");
  if (directory && *directory && self->_vm_contextp__) {
    std::string path = std::string(directory) + "/" + std::to_string(getpid()) + "_" +
                       std::to_string(serial++) + ".dat";
    self->_vm_contextp__->coveragep()->write(path);
  }
  __real__ZN13VerilatedSymsD2Ev(self);
}
