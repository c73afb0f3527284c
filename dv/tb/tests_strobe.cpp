#include "tests_strobe.h"

#include "tests.h"

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>

namespace tb {

namespace {

// HELPERS

using suite::begin;
using suite::first_l1a;
using suite::pixel_of;
using suite::require_all_hits;
using suite::require_frames;

std::vector<uint16_t> setup_words(const ChipSetup& setup) {
  return {static_cast<uint16_t>(setup.latency),
          static_cast<uint16_t>(setup.before | (setup.after << 4)),
          static_cast<uint16_t>(setup.late_bound), static_cast<uint16_t>(setup.link_rate),
          static_cast<uint16_t>(setup.source), static_cast<uint16_t>(setup.self_threshold),
          static_cast<uint16_t>(setup.cal_delay), static_cast<uint16_t>(setup.orbit_length),
          static_cast<uint16_t>(setup.ring_busy_free)};
}

// Assertions are reported and passed over, so that the frames after them are still checked.
void require_no_assertions(Bench& bench, uint64_t before, const std::string& where) {
  uint64_t fired = bench.assertion_reports() - before;
  if (fired)
    bench.error("design assertions " + where + ": expected none, seen " + std::to_string(fired) +
                " (messages above)");
}

// STROBE ERRORS

// Two hits in every crossing, one in quadrant 1 and one in quadrant 2, each on a pixel that was
// not hit in the 23 crossings before. Crossing x has the strobe error. The L1A of T = x + 3 asks
// for the window x to x + 6, and those of T = x + 1 and x + 2 for windows from the two crossings
// before x, whose hits are on their way to the ring during x. Every hit must be in its frames and
// no flag set.
void strobe_window(Bench& bench, StrobeError kind) {
  ChipSetup setup;
  setup.latency = 16;
  setup.before = 3;
  setup.after = 3;
  setup.late_bound = 8;
  begin(bench, setup);
  bench.tolerate_assertions();
  bench.checker.allow_dropped = false;
  bench.checker.allow_late = false;

  uint64_t crossing = bench.crossing() + 40;
  for (uint64_t hit = bench.crossing() + 1; hit <= crossing + 40; ++hit)
    for (int quadrant : {1, 2})
      bench.front_end.add_hit(hit, pixel_of(quadrant, static_cast<int>(hit % 24)));
  bench.strobe_error(crossing, kind);
  int64_t first = static_cast<int64_t>(crossing);
  for (int offset = 1; offset <= 3; ++offset)
    bench.commands.schedule(crossing + offset + setup.latency, command::kL1a);

  int frames = 0;
  bench.checker.observer = [&](const LinkFrame& link, const fv::ExpectedFrame& expected) {
    int offset = static_cast<int>(expected.trigger_crossing - first);
    if (offset < 1 || offset > 3) return;
    ++frames;
    int start = static_cast<int>((first + offset - setup.before) % fv::kTagModulus);
    int found = 0;
    for (const auto& quadrant : link.frame.hits)
      for (const fv::Hit& hit : quadrant) found += hit.tag == start;
    std::printf("  frame of T = x + %d: %d hits (model %d), %d of the first crossing's 2, "
                "status 0x%04X\n",
                offset, link.frame.hit_count, expected.frame.hit_count, found,
                link.frame.status & 0xFFFF);
    if (link.frame.status != expected.frame.status)
      bench.error("status of the frame of T = x + " + std::to_string(offset) + ": expected " +
                  std::to_string(expected.frame.status) + ", seen " +
                  std::to_string(link.frame.status));
  };
  bench.run_until(crossing + 150);
  bench.checker.observer = nullptr;
  std::printf("  crossing x %" PRId64 " (tag %d) from cycle %" PRIu64 " to %" PRIu64 "\n", first,
              static_cast<int>(first % fv::kTagModulus), bench.strobe_cycle(first),
              bench.strobe_cycle(first + 1) - 1);

  std::vector<uint16_t> counter =
      bench.read(static_cast<uint16_t>(fv::reg::kCounter + fv::kCounterStrobeErrors), 1);
  std::printf("  COUNTER[18] strobe errors: %d\n", counter[0]);
  bench.finish();
  bench.check(frames == 3, "expected three frames for T = x + 1 to x + 3, seen " +
                               std::to_string(frames));
  require_all_hits(bench);
  require_no_assertions(bench, 0, "around the strobe error");
}

}  // namespace

// A strobe in the predicted phase-1 cycle s + 1 and the regular ones from s + 2 on make the
// crossing of s four cycles long.
void strobe_extra(Bench& bench) { strobe_window(bench, StrobeError::kExtra); }

// No strobe in the predicted phase-0 cycle s, then strobes from s + 1 on: the crossing of s is
// three cycles long and its hits are those presented in s.
void strobe_late(Bench& bench) { strobe_window(bench, StrobeError::kLate); }

// Random traffic with a strobe error in about one crossing in 100, of each kind alike.
void strobe_errors_random(Bench& bench) {
  constexpr int kCrossings = 4000;
  ChipSetup setup;
  setup.latency = 64;
  setup.before = 2;
  setup.after = 2;
  begin(bench, setup);
  bench.tolerate_assertions();
  bench.front_end.set_occupancy(0.02);
  bench.commands.set_l1a_rate(kOneMegahertz, first_l1a(bench, setup));

  const StrobeError kinds[4] = {StrobeError::kMissing, StrobeError::kEarly, StrobeError::kLate,
                                StrobeError::kExtra};
  std::array<int, 4> counts{};
  uint64_t start = bench.crossing() + 20;
  uint64_t end = bench.crossing() + kCrossings;
  for (uint64_t crossing = start; crossing < end; ++crossing) {
    if (bench.random() % 100 != 0) continue;
    int kind = static_cast<int>(bench.random() % 4);
    bench.strobe_error(crossing, kinds[kind]);
    ++counts[kind];
  }
  std::printf("  strobe errors: %d missing, %d early, %d late, %d extra\n", counts[0], counts[1],
              counts[2], counts[3]);

  bench.run(kCrossings);
  std::printf("  strobe errors counted by the model: %d\n",
              bench.model.read_register(
                  static_cast<uint16_t>(fv::reg::kCounter + fv::kCounterStrobeErrors)));
  bench.finish();
  require_frames(bench, 50);
  require_no_assertions(bench, 0, "in traffic with strobe errors");
}

// RESET PULSE

namespace {

// i_rst_n is low for one cycle while a frame is on the link, first in a phase-1 cycle, then in a
// strobe cycle. The master starts a write of the whole setup in the first cycle after the
// internal reset, and traffic follows on the model restarted at the reset.
void reset_pulse(Bench& bench, int rate) {
  ChipSetup setup;
  setup.latency = 64;
  setup.link_rate = rate;
  double l1a_rate = rate == 0 ? kOneMegahertz / 4 : kOneMegahertz;
  bench.tolerate_assertions();
  for (bool phase1 : {true, false}) {
    const char* where = phase1 ? "phase-1" : "strobe";
    begin(bench, setup);
    bench.expect_no_strobe_errors = true;
    bench.front_end.set_occupancy(0.02);
    bench.commands.set_l1a_rate(l1a_rate, first_l1a(bench, setup));
    bench.run(200);
    for (int index = 0; index < 4000 && !bench.link_busy(); ++index) bench.step();
    bench.run(2);
    bench.check(bench.link_busy(), "no frame on the link to cut by the reset pulse");

    uint64_t assertions = bench.assertion_reports();
    int transfer = -1;
    uint64_t reset_cycle = 0;
    bench.on_reset = [&](Bench& chip) {
      reset_cycle = chip.cycle() + 1;
      transfer = chip.i2c.write(fv::reg::kLatency, setup_words(setup), 1);
    };
    bench.pulse_reset(phase1);
    for (int index = 0; index < 4 && transfer < 0; ++index) bench.step();
    bench.on_reset = nullptr;
    if (transfer < 0) {
      bench.error(std::string("no internal reset after i_rst_n low in a ") + where + " cycle");
      return;
    }
    std::printf("  i_rst_n low in a %s cycle: internal reset in cycle %" PRIu64
                ", START in cycle %" PRIu64 "\n",
                where, reset_cycle, reset_cycle + 1);

    // The phase that the strobe check expects after reset is not specified.
    bench.expect_no_strobe_errors = phase1;
    bench.wait_i2c(transfer);
    bench.check_registers(fv::reg::kChipId, 13);
    bench.commands.set_orbit(bench.crossing() + 3, setup.orbit_length);
    bench.commands.set_l1a_rate(l1a_rate, first_l1a(bench, setup));
    bench.run(2000);
    bench.finish();
    require_no_assertions(bench, assertions,
                          std::string("after i_rst_n low for one ") + where + " cycle");
  }
  require_frames(bench, 20);
}

}  // namespace

void reset_pulse_320(Bench& bench) { reset_pulse(bench, 0); }
void reset_pulse_1280(Bench& bench) { reset_pulse(bench, 2); }

}  // namespace tb
