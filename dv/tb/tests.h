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

// Helpers of the test files, taken by a using-declaration where a file has no helper of its own
// by that name.
namespace suite {

// Reset, settings and orbit of a test's start
void begin(Bench& bench, const ChipSetup& setup, bool release_in_phase1 = false);

// An L1A before this crossing would ask for a window from before the reset.
uint64_t first_l1a(const Bench& bench, const ChipSetup& setup);

int pixel_of(int quadrant, int index);  // index-th pixel of a quadrant, column first
void require_all_hits(Bench& bench);
void require_frames(Bench& bench, uint64_t frames);

}  // namespace suite

// 40 L1As fill the trigger FIFO, then an EC0 and a second one come while a record waits. Runs
// until the link has drained.
void run_overflow_ec0_burst(Bench& bench);

}  // namespace tb
