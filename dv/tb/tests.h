#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "bench.h"

namespace tb {

struct TestCase {
  std::string name;
  uint64_t seed;
  uint64_t max_cycles;
  bool later;  // waits for a feature or step of the design; not in the default suite
  std::function<void(Bench&)> body;
};

const std::vector<TestCase>& test_cases();

}  // namespace tb
