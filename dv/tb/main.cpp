#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "tests.h"
#include "verilated.h"

namespace {

void usage() {
  std::printf("usage: Vfv_roc_top [-v] [--scl-period CYCLES] [all | later | TEST...]\n");
  std::printf("with no argument the default suite runs; tests:\n");
  for (const tb::TestCase& test : tb::test_cases())
    std::printf("  %-18s%s\n", test.name.c_str(), test.later ? " (later)" : "");
}

bool run_test(const tb::TestCase& test, bool verbose) {
  std::printf("RUN  %s (seed %llu)\n", test.name.c_str(),
              static_cast<unsigned long long>(test.seed));
  std::fflush(stdout);
  tb::Bench bench(test.name, test.seed, test.max_cycles);
  bench.checker.verbose = verbose;
  try {
    test.body(bench);
  } catch (const tb::TestAbort& abort) {
    std::printf("  %s ended early: %s\n", test.name.c_str(), abort.what());
  }
  bench.print_summary();
  bool passed = bench.errors() == 0;
  std::printf("%s %s, %d errors, %llu cycles, %.1f s\n", passed ? "PASS" : "FAIL",
              test.name.c_str(), bench.errors(), static_cast<unsigned long long>(bench.cycle()),
              bench.seconds());
  std::fflush(stdout);
  return passed;
}

}  // namespace

int main(int argc, char** argv) {
  std::vector<const tb::TestCase*> selected;
  std::vector<std::string> names;
  bool verbose = false;
  for (int index = 1; index < argc; ++index) {
    if (argv[index][0] == '+') continue;  // simulator options
    if (std::strcmp(argv[index], "-v") == 0) {
      verbose = true;
      continue;
    }
    if (std::strcmp(argv[index], "--scl-period") == 0 && index + 1 < argc) {
      tb::Bench::scl_period = std::atoi(argv[++index]);
      continue;
    }
    names.push_back(argv[index]);
  }

  for (const std::string& name : names) {
    if (name == "-h" || name == "--help" || name == "list") {
      usage();
      return 0;
    }
  }
  if (names.empty()) names.push_back("default");

  for (const std::string& name : names) {
    bool found = false;
    for (const tb::TestCase& test : tb::test_cases()) {
      bool match = name == test.name || name == "all" || (name == "default" && !test.later) ||
                   (name == "later" && test.later);
      if (match) {
        selected.push_back(&test);
        found = true;
      }
    }
    if (!found) {
      std::printf("unknown test %s\n", name.c_str());
      usage();
      std::printf("0 passed, 1 failed\n");
      return 1;
    }
  }

  int passed = 0, failed = 0;
  for (const tb::TestCase* test : selected) (run_test(*test, verbose) ? passed : failed)++;
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
