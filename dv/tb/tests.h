#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "bench.h"

namespace tb {

constexpr double kOneMegahertz = 1.0 / 40.0;  // L1A probability per crossing

struct TestCase {
  std::string name;
  uint64_t seed;
  uint64_t max_cycles;
  bool extended;  // long run, left out of the default suite
  std::function<void(Bench&)> body;
};

const std::vector<TestCase>& test_cases();

// 40 L1As fill the trigger FIFO, then an EC0 and a second one come while a record waits. Runs
// until the link has drained.
void run_overflow_ec0_burst(Bench& bench);

}  // namespace tb
