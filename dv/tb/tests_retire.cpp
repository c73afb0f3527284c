#include "tests_retire.h"

#include <cinttypes>
#include <cstdio>
#include <random>
#include <string>

#include "../../sw/fv_roc_regs.h"
#include "tests.h"

namespace tb {

namespace {

constexpr int kQuiet = 4;  // crossings without triggers either side of a register write

// TIMED WRITES

struct TimedWrite {
  int number = -1;
  uint64_t effect_cycle = 0;  // the cycle in which the chip takes the write
  uint64_t crossing = 0;      // first crossing whose strobe cycle is at or after it
};

// Cycles from the first bus cycle of a one-register write to the cycle in which the chip takes
// it, laid out on a spare master.
uint64_t effect_delay(Bench& bench, uint16_t address, uint16_t value, int start_delay) {
  common::I2cMaster spare(bench.i2c.device());
  spare.set_period(Bench::scl_period);
  spare.write(address, {value}, start_delay);
  uint8_t scl = 1, sda = 1;
  spare.drive(scl, sda, 0);
  uint16_t target = 0;
  uint64_t cycles = 0;
  if (!spare.next_write(&target, &cycles)) {
    bench.error("cannot lay out the write of register " + std::to_string(address));
    throw TestAbort("untimed write");
  }
  return cycles;
}

// Starts a one-register write on an idle bus and runs one crossing.
TimedWrite start_write(Bench& bench, uint16_t address, uint16_t value, int start_delay = -1) {
  TimedWrite write;
  write.number = bench.i2c.write(address, {value}, start_delay);
  bench.step();
  uint16_t target = 0;
  uint64_t cycles = 0;
  if (!bench.i2c.next_write(&target, &cycles) || target != address) {
    bench.error("cannot time the write of register " + std::to_string(address));
    throw TestAbort("untimed write");
  }
  write.effect_cycle = bench.cycle() + 1 + cycles;
  write.crossing = bench.crossing() + 1 + (cycles + 1) / 2;
  return write;
}

// Runs up to the write's crossing and checks that the model takes it there.
void step_into_write(Bench& bench, const TimedWrite& write, uint16_t address, uint16_t value) {
  bench.run_until(write.crossing - 1);
  bool early = bench.model.read_register(address) == value;
  bench.step();
  bool taken = bench.model.read_register(address) == value;
  if (early || !taken)
    bench.error("write of register " + std::to_string(address) + ": expected the model to take "
                "it in crossing " + std::to_string(write.crossing));
}

// Poisson triggers of one source up to the given crossing, none near a write taking effect
void run_traffic(Bench& bench, uint64_t until, bool calibration, uint64_t write_crossing) {
  std::bernoulli_distribution cal(1.0 / 40);
  while (bench.crossing() < until) {
    uint64_t next = bench.crossing() + 1;
    bool quiet = next + kQuiet >= write_crossing && next <= write_crossing + kQuiet;
    bench.commands.set_l1a_rate(calibration || quiet ? 0.0 : kOneMegahertz);
    if (calibration && !quiet && cal(bench.random)) bench.commands.schedule(next, command::kCal);
    bench.step();
  }
}

int pixel_in(int quadrant, int index) {
  return fv::pixel_index(4 * quadrant + index % 4, (index / 4) % fv::kRows);
}

int quadrant_hits(const fv::Frame& frame) {
  int hits = 0;
  for (const auto& quadrant : frame.hits) hits += static_cast<int>(quadrant.size());
  return hits;
}

}  // namespace

// RETIRED WINDOW, HITS LOST LATE

// At 6% occupancy and LATE_BOUND 2 each quadrant stores about two hits a crossing and loses the
// rest as late hits. A write of LATENCY 390 ends the hits, and an L1A every fourth crossing then
// asks for a window about 390 crossings back, retired under LATENCY 106. The search bound stays
// at 8 after the lowering.
void retired_window_lost_hits(Bench& bench) {
  constexpr int kTriggers = 48;
  bench.reset();
  bench.write(FV_ROC_LATENCY, {106, 0x33, 2});
  bench.check_registers(FV_ROC_LATENCY, 3);
  bench.check_registers(FV_ROC_SEARCH_LATE_BOUND, 1);
  bench.front_end.set_occupancy(0.06);

  TimedWrite write = start_write(bench, FV_ROC_LATENCY, 390);
  for (int index = 0; index < kTriggers; ++index)
    bench.commands.schedule(write.crossing + 4 * index, command::kL1a);
  int required = 0;
  bench.checker.observer = [&](const LinkFrame& link, const fv::ExpectedFrame& expected) {
    required += bench.model.expiry(expected) == fv::Expiry::kRequired;
    if (expected.frame.l1id != 0) return;
    std::printf("  L1ID 0: window crossings %d to %d, %d hits in the model, %d in the frame, "
                "status 0x%04X\n",
                expected.trigger_crossing - expected.frame.before,
                expected.trigger_crossing + expected.frame.after, quadrant_hits(expected.frame),
                link.frame.hit_count, link.frame.status & 0xFFFF);
  };

  bench.run_until(write.crossing - 1);
  bench.front_end.set_occupancy(0.0);
  step_into_write(bench, write, FV_ROC_LATENCY, 390);
  bench.wait_i2c(write.number);
  bench.run_until(write.crossing + 4 * kTriggers + 20);
  bench.finish();
  bench.checker.observer = nullptr;

  uint16_t late = bench.read(FV_ROC_COUNTER(FV_ROC_COUNT_LATE_HITS), 1)[0];
  std::printf("  %" PRIu64 " frames, %d with a window older than R, COUNTER[20] late hits %d\n",
              bench.checker.tally().frames, required, late);
  bench.check(bench.checker.tally().frames == kTriggers,
              "expected " + std::to_string(kTriggers) + " frames, seen " +
                  std::to_string(bench.checker.tally().frames));
  bench.check(required == kTriggers, "expected every window older than R, the model finds " +
                                         std::to_string(required));
  bench.check(late > 0, "expected late hits before the write, seen none");
}

// Latency increases and decreases under traffic at 0.5% occupancy, first with external L1As, then
// with calibration triggers whose CALs read LATENCY before a write and fall due after it.
void retired_window_random(Bench& bench) {
  bench.reset();
  bench.write(FV_ROC_LATENCY, {106, 0x11});
  bench.write(FV_ROC_CAL_DELAY, 200);
  bench.front_end.set_occupancy(0.005);

  int required[3] = {0, 0, 0};
  bench.checker.observer = [&](const LinkFrame&, const fv::ExpectedFrame& expected) {
    if (bench.model.expiry(expected) == fv::Expiry::kRequired)
      ++required[expected.frame.trigger_type % 3];
  };

  std::uniform_int_distribution<int> high(300, 480), low(16, 80);
  struct Step {
    uint16_t address;
    int value;
    bool calibration_after;
    int tail;  // crossings of traffic after the write
  };
  const Step steps[] = {
      {FV_ROC_LATENCY, high(bench.random), false, 400},
      {FV_ROC_LATENCY, low(bench.random), false, 300},
      {FV_ROC_TRIGGER_SOURCE, FV_ROC_TRIGGER_SOURCE_CALIBRATION, true, 100},
      {FV_ROC_LATENCY, high(bench.random), true, 300},
      {FV_ROC_LATENCY, low(bench.random), true, 300},
  };
  run_traffic(bench, bench.crossing() + 300, false, 0);
  bool calibration = false;
  for (const Step& step : steps) {
    std::printf("  write 0x%04X = %d\n", step.address, step.value);
    TimedWrite write = start_write(bench, step.address, static_cast<uint16_t>(step.value));
    run_traffic(bench, write.crossing - 1, calibration, write.crossing);
    step_into_write(bench, write, step.address, static_cast<uint16_t>(step.value));
    calibration = step.calibration_after;
    run_traffic(bench, write.crossing + step.tail, calibration, write.crossing);
    bench.wait_i2c(write.number);
  }

  // calibration L1As still waiting fall due within CAL_DELAY + 1
  bench.commands.set_l1a_rate(0.0);
  bench.run(220);
  bench.finish();
  bench.checker.observer = nullptr;

  std::printf("  windows older than R: %d external, %d calibration\n",
              required[fv::kTriggerExternal], required[fv::kTriggerCalibration]);
  bench.check(required[fv::kTriggerExternal] > 0,
              "expected external triggers with a window older than R, the model finds none");
  bench.check(required[fv::kTriggerCalibration] > 0,
              "expected calibration triggers with a window older than R, the model finds none");
}

// LATENCY DECREASE AFTER AN ACCEPTANCE

// LATENCY 480, WINDOW 1/1 and two hits in every crossing. An L1A is sampled in strobe cycle s and
// a write of LATENCY 16 takes effect in cycle s + d. The trigger read LATENCY 480 and is pending
// from its acceptance, so its frame holds every hit of its window.
void latency_decrease_pending(Bench& bench) {
  std::string failed;
  for (int d = 1; d <= 10; ++d) {
    bench.reset();
    int errors = bench.errors();

    // The START waits 40 or 41 cycles, so that s falls on a strobe cycle.
    int start_delay = 40;
    uint64_t cycles = effect_delay(bench, FV_ROC_LATENCY, 16, start_delay);
    if ((cycles - d) % 2 != 0) cycles = effect_delay(bench, FV_ROC_LATENCY, 16, ++start_delay);
    uint64_t first_strobe = bench.cycle() + 1;
    uint64_t first_crossing = bench.crossing() + 1;
    TimedWrite write = start_write(bench, FV_ROC_LATENCY, 16, start_delay);
    bench.check(write.effect_cycle == first_strobe + cycles,
                "write effect cycle " + std::to_string(write.effect_cycle) + ", laid out for " +
                    std::to_string(first_strobe + cycles));
    uint64_t strobe = write.effect_cycle - d;
    uint64_t l1a = first_crossing + (strobe - first_strobe) / 2;
    bench.check(write.crossing == l1a + (d + 1) / 2, "write and L1A crossings out of step");

    // quadrants x and x + 2 in crossing x, each pixel again after 128 crossings
    for (uint64_t crossing = bench.crossing() + 1; crossing <= l1a + 2; ++crossing) {
      int quadrant = static_cast<int>(crossing % 4);
      int index = static_cast<int>(crossing / 4 * 2);
      bench.front_end.add_hit(crossing, pixel_in(quadrant, index));
      bench.front_end.add_hit(crossing, pixel_in((quadrant + 2) % 4, index + 1));
    }
    bench.commands.schedule(l1a, command::kL1a);
    bench.checker.observer = [&](const LinkFrame& link, const fv::ExpectedFrame& expected) {
      std::printf("  d = %d: L1A in crossing %" PRIu64 " (strobe cycle %" PRIu64 "), LATENCY 16 "
                  "from cycle %" PRIu64 ", %d of %d hits, status 0x%04X\n",
                  d, l1a, bench.strobe_cycle(static_cast<int64_t>(l1a)), write.effect_cycle,
                  link.frame.hit_count, quadrant_hits(expected.frame), link.frame.status & 0xFFFF);
      bench.check(expected.latency == 480, "the model read LATENCY " +
                                               std::to_string(expected.latency) + " with the L1A");
    };
    step_into_write(bench, write, FV_ROC_LATENCY, 16);
    bench.check(bench.strobe_cycle(static_cast<int64_t>(l1a)) == strobe,
                "L1A strobe cycle off the plan");
    bench.wait_i2c(write.number);
    bench.drain();
    bench.checker.observer = nullptr;
    if (bench.errors() != errors) failed += (failed.empty() ? "" : ", ") + std::to_string(d);
  }
  bench.finish();
  if (!failed.empty()) std::printf("  trials failed: d = %s\n", failed.c_str());
}

// WINDOWS AT THE RESET

// Register defaults, a few hits in crossings 1 to 9 and L1As in crossings 477 to 483, whose
// windows start at crossings -4 to 2. Every window from crossing 0 or earlier is expired.
void window_before_reset(Bench& bench) {
  bench.assert_reset();
  bench.run(4);
  bench.release_reset();
  for (uint64_t crossing = 1; crossing <= 9; ++crossing)
    for (int quadrant = 0; quadrant < fv::kQuadrants; ++quadrant)
      bench.front_end.add_hit(crossing, pixel_in(quadrant, 3 * static_cast<int>(crossing)));
  for (uint64_t crossing = 477; crossing <= 483; ++crossing)
    bench.commands.schedule(crossing, command::kL1a);
  bench.checker.observer = [&](const LinkFrame& link, const fv::ExpectedFrame& expected) {
    std::printf("  window %d to %d: %d of %d hits, status 0x%04X\n",
                expected.trigger_crossing - expected.frame.before,
                expected.trigger_crossing + expected.frame.after, link.frame.hit_count,
                quadrant_hits(expected.frame), link.frame.status & 0xFFFF);
  };
  bench.run_until(483 + 40);
  bench.finish();
  bench.checker.observer = nullptr;
  bench.check(bench.checker.tally().frames == 7,
              "expected 7 frames, seen " + std::to_string(bench.checker.tally().frames));
}

}  // namespace tb
