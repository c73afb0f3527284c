#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "bench.h"

namespace ctb {

struct TestCase {
  std::string name;
  uint64_t seed;
  uint64_t max_cycles;
  bool extended;  // long run, left out of the default suite
  std::function<void(Bench&)> body;
};

const std::vector<TestCase>& test_cases();
void add_corner_tests(std::vector<TestCase>& tests);
void add_upset_tests(std::vector<TestCase>& tests);
void add_review_tests(std::vector<TestCase>& tests);
void add_state_tests(std::vector<TestCase>& tests);

// SHARED STEPS
void begin(Bench& bench, int spacing = 1);  // reset, sync burst, link at one word per spacing
void send_and_wait(Bench& bench, const InputFrame& frame, int gap = 200);
void set_mode(Bench& bench, bool singles, bool correct);  // between frames, link idle
void quiet_write(Bench& bench, uint16_t address, uint16_t value);
void require_no_loss(Bench& bench);  // no truncated or dropped frame
InputFrame empty_frame(Bench& bench, int l1id);
void link_reset_after_trailer(Bench& bench);  // header-only frame with the CRC of a sync word
void flipped_hit_word(Bench& bench);          // hit word 0 read as a header word

}  // namespace ctb
