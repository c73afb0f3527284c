#include <unistd.h>

#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// The top-level runner ends every test in a child process with _exit(), so the coverage of a
// test is written from the final block of its model instead of at exit. Each child writes a
// file of its own.
extern "C" void fv_coverage_write() {
  const char* folder = std::getenv("FV_COVERAGE_DIR");
  std::string path = std::string(folder ? folder : ".") + "/coverage_" +
                     std::to_string(static_cast<long>(getpid())) + ".dat";
  Verilated::threadContextp()->coveragep()->write(path);
}
