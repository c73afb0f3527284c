#include "tests.h"
#include "tests_errors.h"
#include "tests_release.h"
#include "tests_retire.h"
#include "tests_soak.h"
#include "tests_strobe.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>

namespace tb {

// SHARED HELPERS

namespace suite {

void begin(Bench& bench, const ChipSetup& setup, bool release_in_phase1) {
  bench.reset(4, release_in_phase1);
  bench.configure(setup);
  bench.commands.set_orbit(bench.crossing() + 7, setup.orbit_length);
}

uint64_t first_l1a(const Bench& bench, const ChipSetup& setup) {
  return std::max<uint64_t>(bench.crossing() + 1, setup.latency + setup.before + 8);
}

int pixel_of(int quadrant, int index) {
  return fv::pixel_index(4 * quadrant + index % 4, (index / 4) % 16);
}

void require_all_hits(Bench& bench) {
  const Tally& tally = bench.checker.tally();
  if (tally.found_hits != tally.expected_hits)
    bench.error("expected every window hit in its frame, seen " +
                std::to_string(tally.found_hits) + " of " + std::to_string(tally.expected_hits));
}

void require_frames(Bench& bench, uint64_t frames) {
  if (bench.checker.tally().frames < frames)
    bench.error("expected at least " + std::to_string(frames) + " frames, seen " +
                std::to_string(bench.checker.tally().frames));
}

}  // namespace suite

namespace {

using namespace suite;

constexpr double kRateScale[3] = {0.25, 0.5, 1.0};     // link capacity against 1,280 Mb/s
constexpr const char* kRateName[3] = {"320", "640", "1280"};

// HELPERS

// LINK_RATE changes between frames, so the link is drained first to keep the cases apart.
void switch_rate(Bench& bench, int rate) {
  bench.drain();
  bench.write(fv::reg::kLinkRate, static_cast<uint16_t>(rate));
}

void wait_reset_end(Bench& bench) {
  for (int index = 0; index < 8 && bench.crossing() == 0; ++index) bench.step();
}

// SMOKE

void smoke(Bench& bench) {
  uint64_t triggers = 0;
  for (int latency : {480, 32}) {
    ChipSetup setup;
    setup.latency = latency;
    begin(bench, setup);
    for (int rate : {2, 1, 0}) {
      switch_rate(bench, rate);

      // one pixel per quadrant in each crossing from T - 2 to T + 2; window 1/1 keeps three
      uint64_t base = bench.crossing() + 20;
      for (int trigger = 0; trigger < 3; ++trigger) {
        uint64_t crossing = base + 30 * trigger;
        for (int quadrant = 0; quadrant < 4; ++quadrant)
          for (int offset = -2; offset <= 2; ++offset)
            bench.front_end.add_hit(crossing + offset,
                                    pixel_of(quadrant, 5 * trigger + offset + 2 + quadrant));
        bench.commands.schedule(crossing + latency, command::kL1a);
        ++triggers;
      }
      bench.run_until(base + 60 + latency + 20);
    }
    bench.finish();
  }
  require_frames(bench, triggers);
  require_all_hits(bench);
}

// RANDOM TRAFFIC

void random_traffic(Bench& bench, double occupancy, const ChipSetup& setup, int crossings) {
  begin(bench, setup);
  bench.front_end.set_occupancy(occupancy);
  uint64_t first = first_l1a(bench, setup);
  for (int rate : {2, 1, 0}) {
    switch_rate(bench, rate);
    uint64_t l1as = bench.commands.l1as();
    bench.commands.set_l1a_rate(kOneMegahertz * kRateScale[rate], std::max(first, bench.crossing()));
    bench.start_measurement();
    bench.run(crossings);
    bench.stop_measurement();
    bench.commands.set_l1a_rate(0.0);
    std::printf("  %s Mb/s: %" PRIu64 " L1As, busy %.4f%%\n", kRateName[rate],
                bench.commands.l1as() - l1as, 100.0 * bench.busy_fraction());
  }
  bench.finish();
}

void random_1pct(Bench& bench) {
  ChipSetup setup;
  setup.latency = 100;
  setup.before = 2;
  setup.after = 3;
  setup.late_bound = 5;
  random_traffic(bench, 0.01, setup, 3000);
  require_frames(bench, 100);
}

// The draw at 320 Mb/s goes on until 100 L1As have been sent, so every seed asks for the same
// number of frames.
void random_2pct(Bench& bench) {
  constexpr uint64_t kFrames = 100;
  ChipSetup setup;
  begin(bench, setup);
  bench.front_end.set_occupancy(0.02);
  uint64_t first = first_l1a(bench, setup);
  for (int rate : {2, 1, 0}) {
    switch_rate(bench, rate);
    uint64_t l1as = bench.commands.l1as();
    bench.commands.set_l1a_rate(kOneMegahertz * kRateScale[rate],
                                std::max(first, bench.crossing()));
    bench.start_measurement();
    bench.run(3000);
    while (rate == 0 && bench.commands.l1as() < kFrames) bench.step();
    bench.stop_measurement();
    bench.commands.set_l1a_rate(0.0);
    std::printf("  %s Mb/s: %" PRIu64 " L1As, busy %.4f%%\n", kRateName[rate],
                bench.commands.l1as() - l1as, 100.0 * bench.busy_fraction());
  }
  bench.finish();
  require_frames(bench, kFrames);
}

// WINDOWS

void tag_wrap(Bench& bench) {
  for (int latency : {32, 480}) {
    ChipSetup setup;
    setup.latency = latency;
    setup.before = latency == 32 ? 7 : 1;
    setup.after = latency == 32 ? 7 : 1;
    begin(bench, setup);
    bench.front_end.set_occupancy(latency == 32 ? 0.005 : 0.02);

    uint64_t wrap = (bench.crossing() / fv::kTagModulus + 1) * fv::kTagModulus;
    if (wrap < bench.crossing() + 40) wrap += fv::kTagModulus;
    for (int offset = -3; offset <= 2; ++offset)
      for (int quadrant = 0; quadrant < 4; ++quadrant)
        bench.front_end.add_hit(wrap + offset, pixel_of(quadrant, 20 + offset + quadrant));
    for (int offset : {-8, -4, -1, 0, 3, 7})
      bench.commands.schedule(wrap + offset + latency, command::kL1a);

    bench.run_until(wrap + 7 + latency + 30);
    bench.finish();
  }
  require_frames(bench, 12);
}

// Eight L1As in a row and four more two crossings apart share most of their window crossings,
// so every shared hit must go into each of the frames.
void overlap(Bench& bench) {
  {
    ChipSetup setup;
    setup.latency = 64;
    setup.before = 3;
    setup.after = 3;
    begin(bench, setup);
    bench.front_end.set_occupancy(0.02);
    uint64_t base = bench.crossing() + 100;
    for (int index = 0; index < 8; ++index) bench.commands.schedule(base + index, command::kL1a);
    for (int index = 0; index < 4; ++index)
      bench.commands.schedule(base + 20 + 2 * index, command::kL1a);
    bench.run_until(base + 30 + 64 + 30);
    bench.finish();
  }
  {
    ChipSetup setup;
    begin(bench, setup);
    bench.front_end.set_occupancy(0.02);
    uint64_t base = bench.crossing() + 20;
    for (int index = 0; index < 10; ++index) bench.commands.schedule(base + index, command::kL1a);
    bench.run_until(base + 40);
    bench.finish();
  }
  require_frames(bench, 22);
}

// Twelve frames of 15-crossing windows at 2% hold the link for longer than the expiry age, so
// the later frames expire part way through their searches.
void expiry(Bench& bench) {
  ChipSetup setup;
  setup.latency = 64;
  setup.before = 7;
  setup.after = 7;
  begin(bench, setup);
  bench.front_end.set_occupancy(0.02);
  uint64_t base = bench.crossing() + 100;
  for (int index = 0; index < 8; ++index) bench.commands.schedule(base + index, command::kL1a);
  for (int index = 0; index < 4; ++index)
    bench.commands.schedule(base + 20 + 2 * index, command::kL1a);
  bench.run_until(base + 30 + 64 + 30);
  bench.finish();
  require_frames(bench, 12);
  if (bench.checker.tally().status_bits.count(3) == 0)
    bench.error("expected expired frames behind twelve long frames, seen none");
}

// HEADER LATENCY

void header_latency(Bench& bench) {
  for (int variant = 0; variant < 2; ++variant) {
    ChipSetup setup;
    if (variant == 1) {
      // the window closes after the L1A: after + D + L + 2 = 27 > 16
      setup.latency = 16;
      setup.after = 7;
      setup.late_bound = 15;
    }
    begin(bench, setup);
    bench.front_end.set_occupancy(0.005);
    for (int rate : {2, 1, 0}) {
      switch_rate(bench, rate);
      uint64_t base = bench.crossing() + 100;
      for (int index = 0; index < 10; ++index)
        bench.commands.schedule(base + 150 * index, command::kL1a);
      bench.run_until(base + 1500 + 50);
    }
    bench.finish();
  }
  for (int rate = 0; rate < 3; ++rate) {
    const LatencyFigure& figure = bench.checker.tally().header_latency[rate];
    std::printf("  header latency at %s Mb/s: worst %" PRId64 " cycles, mean %.1f, %" PRIu64
                " frames\n",
                kRateName[rate], figure.worst, figure.mean(), figure.samples);
    if (figure.samples < 16)
      bench.error(std::string("header latency at ") + kRateName[rate] +
                  " Mb/s: expected at least 16 frames on an idle link, seen " +
                  std::to_string(figure.samples));
  }
}

// TARGET RUN

void target(Bench& bench) {
  constexpr int kCrossings = 100000;
  ChipSetup setup;
  begin(bench, setup);
  bench.front_end.set_occupancy(0.02);
  bench.commands.set_l1a_rate(kOneMegahertz, first_l1a(bench, setup));

  double started = bench.seconds();
  bench.start_measurement();
  bench.run(kCrossings);
  bench.stop_measurement();
  double elapsed = bench.seconds() - started;
  bench.finish();

  const Tally& tally = bench.checker.tally();
  double efficiency = tally.efficiency();
  double busy = bench.busy_fraction();
  std::printf("  target run: %d crossings, %" PRIu64 " L1As, %" PRIu64 " window hits, %.1f s\n",
              kCrossings, bench.commands.l1as(), tally.expected_hits, elapsed);
  std::printf("  matching efficiency %.4f%% (target >= 99.9%%), busy fraction %.4f%% "
              "(target < 0.1%%)\n",
              100.0 * efficiency, 100.0 * busy);
  if (efficiency < 0.999)
    bench.error("matching efficiency: expected at least 99.9%, seen " +
                std::to_string(100.0 * efficiency) + "%");
  if (busy >= 0.001)
    bench.error("busy fraction: expected under 0.1%, seen " + std::to_string(100.0 * busy) + "%");
}

// RESET

void reset_traffic(Bench& bench) {
  ChipSetup setup;
  setup.latency = 64;

  for (bool phase1 : {false, true}) {
    begin(bench, setup);
    bench.front_end.set_occupancy(0.02);
    bench.commands.set_l1a_rate(kOneMegahertz, first_l1a(bench, setup));
    bench.run(800);

    // reset while a frame is on the link, with hits and random commands on the inputs
    for (int index = 0; index < 2000 && !bench.link_busy(); ++index) bench.step();
    bench.check(bench.link_busy(), "no frame on the link to cut by reset");
    bench.set_reset_noise(true);
    bench.assert_reset();
    bench.run(3);

    // the target must not answer while the chip is in reset
    int probe = bench.i2c.probe(bench.i2c.device());
    bench.wait_i2c(probe);

    bench.release_reset(phase1);
    wait_reset_end(bench);
    bench.set_reset_noise(false);

    // The phase that the strobe check expects after reset is not specified.
    bench.expect_no_strobe_errors = !phase1;
    bench.configure(setup);
    bench.commands.set_orbit(bench.crossing() + 3, setup.orbit_length);
    bench.commands.set_l1a_rate(kOneMegahertz, first_l1a(bench, setup));
    bench.run(1500);
    bench.finish();
  }
  require_frames(bench, 40);
}

// An I2C START, a hit and a command word each come in the first cycle after reset. After a
// phase-1 release that cycle is no strobe cycle, so it carries random hits and a random command
// that must be ignored, and the directed ones follow in the strobe cycle of crossing 1.
void first_access(Bench& bench) {
  ChipSetup setup;
  for (bool phase1 : {false, true}) {
    bench.set_reset_noise(true);
    bench.assert_reset();
    bench.run(4);
    bench.release_reset(phase1);
    bench.step();

    int transfer = bench.i2c.write(
        fv::reg::kLatency,
        {static_cast<uint16_t>(setup.latency),
         static_cast<uint16_t>(setup.before | (setup.after << 4)),
         static_cast<uint16_t>(setup.late_bound), static_cast<uint16_t>(setup.link_rate)},
        phase1 ? 1 : 0);
    for (int quadrant = 0; quadrant < 4; ++quadrant)
      for (int crossing = 1; crossing <= 3; ++crossing)
        bench.front_end.add_hit(crossing, pixel_of(quadrant, 7 * crossing + quadrant));

    // the first window lies before the reset and is expired, the second holds every hit
    bench.commands.schedule(1, command::kL1aBc0);
    bench.commands.schedule(setup.latency + 2, command::kL1a);
    wait_reset_end(bench);
    bench.set_reset_noise(false);
    bench.check(bench.crossing() == 1, "first crossing after reset not seen");

    bench.wait_i2c(transfer);
    bench.run_until(setup.latency + 60);
    bench.expect_no_strobe_errors = !phase1;
    bench.configure(setup);
    bench.finish();
  }
  require_frames(bench, 4);
  require_all_hits(bench);
  if (bench.checker.tally().status_bits.count(3) == 0)
    bench.error("expected the expired flag on the windows from before the reset, seen none");
}

// Reset with frames on the link, triggers pending, the ring partly full and an I2C read on the
// bus. RING_BUSY_FREE at 900 makes o_busy show that a ring holds more than 124 hits. The
// register defaults are the target setup, so the chip is not configured after the reset.
void reset_mid_traffic(Bench& bench) {
  struct Variant {
    int crossings_low;
    bool phase1;
  };
  ChipSetup setup;
  for (Variant variant : {Variant{3, false}, Variant{1, false}, Variant{5, true}}) {
    bench.reset();
    bench.expect_no_strobe_errors = true;
    bench.write(fv::reg::kRingBusyFree, 900);
    bench.commands.set_orbit(bench.crossing() + 7, setup.orbit_length);
    bench.front_end.set_occupancy(0.02);
    uint64_t first = first_l1a(bench, setup);
    bench.commands.set_l1a_rate(kOneMegahertz, first);
    bench.run_until(first + 200);

    // six L1As three crossings apart, reset while the second frame is on the link
    bench.commands.set_l1a_rate(0.0);
    uint64_t base = bench.crossing() + 2;
    for (int index = 0; index < 6; ++index)
      bench.commands.schedule(base + 3 * index, command::kL1a);
    bench.run_until(base + 16);
    for (int index = 0; index < 500 && !bench.link_busy(); ++index) bench.step();
    size_t pending = bench.model.expected().size();
    bench.check(bench.link_busy(), "no frame on the link to cut by reset");
    bench.check(pending >= 3,
                "expected at least 3 triggers pending at the reset, seen " + std::to_string(pending));
    bench.check(bench.busy_output(), "expected o_busy from a ring with more than 124 hits");

    int transfer = bench.i2c.read(fv::reg::kCounter, fv::kCounterCount);
    bench.run(40);
    bench.set_reset_noise(true);
    bench.reset(variant.crossings_low, variant.phase1);
    bench.set_reset_noise(false);
    bench.check(bench.i2c.result(transfer).done, "I2C read not ended by the reset");
    bench.check(!bench.busy_output(), "o_busy after reset with empty rings and no trigger");
    std::printf("  reset for %d crossings, released in phase %d: %zu triggers pending before it\n",
                variant.crossings_low, variant.phase1 ? 1 : 0, pending);

    // The phase that the strobe check expects after reset is not specified.
    bench.expect_no_strobe_errors = !variant.phase1;
    bench.commands.set_orbit(bench.crossing() + 3, setup.orbit_length);
    first = first_l1a(bench, setup);
    bench.commands.set_l1a_rate(kOneMegahertz, first);
    bench.run_until(first + 1000);
    bench.finish();
  }
  require_frames(bench, 60);
}

// EC0 and link resets at random crossings of the target traffic. Then EC0s fall in the
// crossings where calibration and self triggers are accepted, and each such trigger takes its
// L1ID before the EC0 takes effect.
void ec0_link_reset(Bench& bench) {
  ChipSetup setup;
  begin(bench, setup);
  bench.front_end.set_occupancy(0.02);
  uint64_t first = first_l1a(bench, setup);
  bench.commands.set_l1a_rate(kOneMegahertz, first);
  bench.run_until(first + 100);

  int ec0s = 0, link_resets = 0;
  for (int round = 0; round < 16; ++round) {
    bench.run(50 + static_cast<int>(bench.random() % 250));
    bool link = bench.random() % 3 == 0;
    bench.commands.schedule(bench.crossing() + 1, link ? command::kLinkReset : command::kEc0);
    (link ? link_resets : ec0s)++;
  }
  bench.run(500);
  std::printf("  traffic: %d EC0s, %d link resets\n", ec0s, link_resets);

  // calibration trigger in the crossing of an EC0
  bench.commands.set_l1a_rate(0.0);
  bench.drain();
  bench.write(fv::reg::kLatency, {32, 0x11, 8, 2, fv::kSourceCalibration, 12, 33});
  std::vector<uint16_t> enable(16, 0x0001);
  bench.write(fv::reg::kInjectEnable, enable);
  for (int index = 0; index < 3; ++index) {
    uint64_t cal = bench.crossing() + 10;
    bench.commands.schedule(cal, command::kCal);
    bench.commands.schedule(cal + 1 + 33, command::kEc0);
    bench.run_until(cal + 120);
  }

  // self trigger in the crossing of an EC0
  bench.front_end.set_occupancy(0.005);
  bench.write(fv::reg::kTriggerSource, fv::kSourceSelf);
  bench.run(20);
  for (int index = 0; index < 3; ++index) {
    uint64_t burst = bench.crossing() + 10;
    for (int hit = 0; hit < 14; ++hit)
      bench.front_end.add_hit(burst, pixel_of(hit % 4, 5 * index + hit));
    bench.commands.schedule(burst + 1, command::kEc0);
    bench.run_until(burst + 100);
  }

  // no self trigger may come while finish() reads the counters
  bench.front_end.set_occupancy(0.0);
  bench.finish();
  require_frames(bench, 60);
}

// TRIGGERS AND LINK

void overflow_ec0(Bench& bench) {
  ChipSetup setup;
  setup.latency = 32;
  setup.before = 7;
  setup.after = 7;
  setup.link_rate = 0;
  begin(bench, setup);
  bench.front_end.set_occupancy(0.005);
  bench.checker.allow_ec0_overflow = true;

  run_overflow_ec0_burst(bench);
  bench.finish();
  if (bench.checker.tally().overflow_frames < 5)
    bench.error("expected overflow frames after 44 L1As at 320 Mb/s, seen " +
                std::to_string(bench.checker.tally().overflow_frames));
  if (bench.checker.tally().status_bits.count(9) == 0)
    bench.error("expected the EC0-overflow flag after two EC0s while a record waits, seen none");
}

void link_reset(Bench& bench) {
  ChipSetup setup;
  setup.latency = 64;
  setup.before = 3;
  setup.after = 3;
  begin(bench, setup);
  bench.front_end.set_occupancy(0.02);
  bench.commands.set_l1a_rate(1.0 / 60.0, first_l1a(bench, setup));
  bench.run(500);

  // in mid-frame
  for (int round = 0; round < 4; ++round) {
    for (int index = 0; index < 2000 && !bench.link_busy(); ++index) bench.step();
    bench.run(round);
    bench.commands.schedule(bench.crossing() + 1, command::kLinkReset);
    bench.run(300);
  }

  // between frames
  bench.commands.set_l1a_rate(0.0);
  bench.drain();
  bench.commands.schedule(bench.crossing() + 1, command::kLinkReset);
  bench.front_end.set_occupancy(0.02);
  bench.commands.schedule(bench.crossing() + 2, command::kL1a);
  bench.run(200);

  // during the sync burst
  bench.commands.schedule(bench.crossing() + 1, command::kLinkReset);
  bench.commands.schedule(bench.crossing() + 5, command::kLinkReset);
  bench.run(200);

  bench.commands.set_l1a_rate(1.0 / 60.0, bench.crossing());
  bench.run(1000);
  bench.finish();
  if (bench.checker.tally().resent_frames == 0) bench.error("expected resent frames, seen none");
}

void bc0_off_orbit(Bench& bench) {
  ChipSetup setup;
  setup.orbit_length = 200;
  setup.latency = 64;
  setup.before = 7;
  setup.after = 7;
  begin(bench, setup);
  bench.front_end.set_occupancy(0.01);
  bench.commands.set_l1a_rate(kOneMegahertz, first_l1a(bench, setup));
  bench.run(700);

  // BC0 37 crossings early with triggers pending, then the orbit goes on from it. The L1As just
  // before it have wide windows, so their triggers are still queued when the BC0 arrives.
  bench.commands.stop_orbit();
  uint64_t early = bench.crossing() + 37;
  for (int ahead = 4; ahead >= 1; --ahead) bench.commands.schedule(early - ahead, command::kL1a);
  bench.commands.schedule(early, command::kBc0);
  bench.run_until(early);
  bench.commands.set_orbit(early + 200, 200);
  bench.run(700);
  bench.finish();
  bench.check_registers(fv::reg::kStatus, 1);
}

void self_trigger(Bench& bench) {
  ChipSetup setup;
  setup.source = fv::kSourceSelf;
  setup.self_threshold = 12;
  setup.before = 2;
  setup.after = 2;
  begin(bench, setup);
  bench.front_end.set_occupancy(0.002);

  uint64_t base = bench.crossing() + 50;
  for (int burst = 0; burst < 15; ++burst)
    for (int index = 0; index < 14; ++index)
      bench.front_end.add_hit(base + 60 * burst, pixel_of(index % 4, 3 * burst + index));
  for (int index = 0; index < 5; ++index)
    bench.commands.schedule(base + 30 + 120 * index, command::kL1a);  // ignored and counted
  bench.run_until(base + 60 * 15 + 40);
  bench.finish();
  require_frames(bench, 15);
}

void calibration(Bench& bench) {
  ChipSetup setup;
  setup.source = fv::kSourceCalibration;
  setup.latency = 32;
  setup.cal_delay = 33;  // T = C + 1, the crossing of the front-end response
  begin(bench, setup);
  bench.front_end.set_occupancy(0.005);

  // one pixel per column, four per quadrant
  std::vector<uint16_t> enable(16, 0);
  for (int column = 0; column < 16; ++column) enable[column] = 0x0101;
  bench.write(fv::reg::kInjectEnable, enable);
  uint64_t base = bench.crossing() + 40;
  for (int index = 0; index < 8; ++index) bench.commands.schedule(base + 80 * index, command::kCal);
  bench.run_until(base + 80 * 8 + 60);

  // Every pixel of quadrant 3 gives 64 hits in one crossing, of which at most 2 (L + 1) = 18
  // are on time. The rest are late and flagged.
  const int on_time_limit = 2 * (setup.late_bound + 1);
  for (int column = 12; column < 16; ++column) enable[column] = 0xFFFF;
  bench.write(fv::reg::kInjectEnable, enable);
  uint64_t cal = bench.crossing() + 10;
  int64_t response = static_cast<int64_t>(cal) + 2;
  int pulse_hits = -1, pulse_status = 0;
  bench.checker.observer = [&](const LinkFrame& link, const fv::ExpectedFrame& expected) {
    if (expected.trigger_crossing != response) return;
    pulse_hits = 0;
    pulse_status = link.frame.status;
    for (const fv::Hit& hit : link.frame.hits[3])
      pulse_hits += hit.tag == static_cast<int>(response % fv::kTagModulus);
  };
  bench.commands.schedule(cal, command::kCal);
  bench.run(250);
  bench.checker.observer = nullptr;
  std::printf("  64-pixel pulse in quadrant 3: %d hits on time (limit %d), status 0x%04X\n",
              pulse_hits, on_time_limit, pulse_status);
  if (pulse_hits < 0)
    bench.error("no frame for the trigger of the 64-pixel pulse");
  else if (pulse_hits > on_time_limit)
    bench.error("64-pixel pulse in quadrant 3: expected at most " +
                std::to_string(on_time_limit) + " hits on time, seen " +
                std::to_string(pulse_hits));
  if (pulse_hits >= 0 &&
      (!(pulse_status & fv::kStatusLate) || !(pulse_status & fv::status_quadrant_bit(3))))
    bench.error("64-pixel pulse in quadrant 3: expected the late flag with quadrant 3, seen "
                "status " + std::to_string(pulse_status));

  // CAL in the external mode injects without a trigger
  bench.write(fv::reg::kTriggerSource, fv::kSourceExternal);
  bench.commands.schedule(bench.crossing() + 10, command::kCal);
  bench.run(120);
  bench.finish();
  require_frames(bench, 9);
}

void late_bound_change(Bench& bench) {
  ChipSetup setup;
  setup.latency = 100;
  setup.late_bound = 15;
  begin(bench, setup);
  bench.front_end.set_occupancy(0.02);
  bench.commands.set_l1a_rate(kOneMegahertz, first_l1a(bench, setup));
  bench.run(1500);

  // lowered from 15 to 0, searches keep 15 for 1,024 crossings; then raised to 8 at once
  for (int bound : {0, 8}) {
    bench.commands.set_l1a_rate(0.0);
    bench.write(fv::reg::kLateBound, static_cast<uint16_t>(bound));
    bench.run(5);
    bench.commands.set_l1a_rate(kOneMegahertz, bench.crossing());
    bench.run(600);
    bench.check_registers(fv::reg::kLateBound, 1);
    bench.check_registers(fv::reg::kSearchLateBound, 1);
    bench.run(900);
  }
  bench.finish();
}

void latency_change(Bench& bench) {
  ChipSetup setup;
  setup.latency = 32;
  begin(bench, setup);
  bench.front_end.set_occupancy(0.02);
  bench.commands.set_l1a_rate(kOneMegahertz, first_l1a(bench, setup));
  bench.run(1000);

  // No L1A may meet a register write, whose exact crossing the harness does not know. Triggers
  // soon after a latency increase may find their data retired.
  bench.commands.set_l1a_rate(0.0);
  int64_t written = static_cast<int64_t>(bench.crossing());
  bench.write(fv::reg::kLatency, 480);
  bench.checker.allow_expired(written, static_cast<int64_t>(bench.crossing()) + 520);
  bench.run(5);
  bench.commands.set_l1a_rate(kOneMegahertz, bench.crossing());
  bench.run(1500);

  bench.commands.set_l1a_rate(0.0);
  bench.write(fv::reg::kLatency, 100);
  bench.run(5);
  bench.commands.set_l1a_rate(kOneMegahertz, bench.crossing());
  bench.run(1000);
  bench.finish();
}

void ring_overflow(Bench& bench) {
  ChipSetup setup;
  begin(bench, setup);
  bench.front_end.set_occupancy(0.02);
  bench.run(setup.latency + 20);

  // 24 back-to-back L1As: the engines block on full event FIFOs, their holds keep the data of
  // the waiting triggers and the ring fills before the link catches up
  uint64_t base = bench.crossing() + 2;
  for (int index = 0; index < 24; ++index) bench.commands.schedule(base + index, command::kL1a);
  bench.start_measurement();
  bench.run_until(base + 30);
  bench.commands.set_l1a_rate(kOneMegahertz, bench.crossing());
  bench.run(1500);
  bench.stop_measurement();
  std::printf("  busy %.3f%% after the burst, frames with the dropped flag %" PRIu64 "\n",
              100.0 * bench.busy_fraction(),
              bench.checker.tally().status_bits.count(1) ? bench.checker.tally().status_bits.at(1)
                                                         : 0);
  bench.check(bench.busy_fraction() > 0.0, "expected o_busy after 24 back-to-back L1As, seen none");
  bench.finish();
  require_frames(bench, 24);
}

void command_errors(Bench& bench) {
  ChipSetup setup;
  setup.latency = 64;
  begin(bench, setup);
  bench.front_end.set_occupancy(0.01);
  bench.commands.set_bit_errors(0.02, 0.01);
  bench.commands.set_l1a_rate(kOneMegahertz, first_l1a(bench, setup));
  for (uint8_t reserved : {0x24, 0x90, 0x48, 0xFC, 0x03, 0xB7, 0x6F, 0xDB, 0x00, 0xFF})
    bench.commands.schedule(bench.crossing() + 100 + reserved, reserved);
  bench.run(3000);
  bench.commands.set_bit_errors(0.0, 0.0);
  bench.finish();
}

// UPSETS

// Target traffic with one bit flip per 10,000 cycles. Corrupted hits may leave in flagged frames
// only, every L1A must give one frame in L1ID order, and the three copies of a flipped register
// are read back one cycle after the flip. A burst of L1As every 2,000 crossings, when asked
// for, keeps the FIFOs filled for a while, so more flips land in words that are still read.
void upset_run(Bench& bench, const std::vector<UpsetKind>& kinds, int crossings,
               const ChipSetup& setup, int burst = 0,
               const std::vector<std::string>& flop_rams = {}) {
  constexpr uint64_t kInterval = 10000;
  constexpr int kBurstSpacing = 2000;
  begin(bench, setup);
  bench.upsets.find_targets();
  if (!flop_rams.empty()) bench.upsets.keep_only(UpsetKind::kFlopRam, flop_rams);
  bench.upsets_injected = true;
  bench.tolerate_assertions();
  bench.checker.allow_upset_flags = true;
  bench.front_end.set_occupancy(0.02);
  bench.commands.set_l1a_rate(kOneMegahertz, first_l1a(bench, setup));
  bench.upsets.start(kinds, kInterval);
  uint64_t end = bench.crossing() + crossings;
  while (bench.crossing() < end) {
    for (int index = 0; index < burst; ++index)
      bench.commands.schedule(bench.crossing() + 1 + index, command::kL1a);
    bench.run(std::min<int>(kBurstSpacing, static_cast<int>(end - bench.crossing())));
  }
  bench.upsets.stop();
  bench.finish();

  std::vector<uint16_t> counters = bench.read(fv::reg::kCounter, fv::kCounterCount);
  uint16_t status = bench.read(fv::reg::kStatus, 1)[0];
  const UpsetInjector::Figures& figures = bench.upsets.figures();
  const Tally& tally = bench.checker.tally();
  for (UpsetKind kind : kinds)
    std::printf("  flips into %s: %" PRIu64 " (%zu targets)\n", upset_kind_name(kind),
                figures.injected[static_cast<int>(kind)], bench.upsets.count(kind));
  std::printf("  copies read back %" PRIu64 ", disagreeing %" PRIu64 "\n", figures.copies_checked,
              figures.copies_disagree);
  std::printf("  L1As %" PRIu64 ", frames %" PRIu64 ", flagged %" PRIu64
              ", unflagged corruptions %" PRIu64 "\n",
              bench.commands.l1as(), tally.frames, tally.flagged_frames,
              tally.unflagged_corruptions);
  int mismatches = 0;
  for (int counter = 11; counter <= 16; ++counter) mismatches += counters[counter];
  std::printf("  counters: hit %d/%d, index %d/%d, event word %d/%d, trigger entry %d/%d "
              "(corrected/uncorrectable), command corrected %d, triplication mismatches %d, "
              "status 0x%04X\n",
              counters[0], counters[1], counters[2], counters[3], counters[4], counters[5],
              counters[6], counters[7], counters[8], mismatches, status);

  if (tally.frames != bench.commands.l1as())
    bench.error("expected one frame per L1A, " + std::to_string(bench.commands.l1as()) +
                " L1As, seen " + std::to_string(tally.frames) + " frames");
  uint64_t register_flips = figures.injected[static_cast<int>(UpsetKind::kRegister)];
  if (register_flips > 0 && !(status & fv::kStatusRegTmrMismatch))
    bench.error("STATUS: expected the triplication mismatch bit after " +
                std::to_string(register_flips) + " register flips, seen " +
                std::to_string(status));
}

void upsets(Bench& bench) {
  upset_run(bench, {UpsetKind::kRegister, UpsetKind::kSram, UpsetKind::kCommand}, 300000,
            ChipSetup());
}

// Event FIFO words and trigger FIFO entries. LATENCY is 100 so that no trigger of a burst
// waits long enough to expire.
void upsets_flop_ram(Bench& bench) {
  ChipSetup setup;
  setup.latency = 100;
  upset_run(bench, {UpsetKind::kFlopRam}, 150000, setup, 16, {".u_builder.", ".u_matcher."});
}

void upsets_long(Bench& bench) {
  upset_run(bench,
            {UpsetKind::kRegister, UpsetKind::kSram, UpsetKind::kCommand, UpsetKind::kFlopRam},
            3000000, ChipSetup(), 0, {".u_builder.", ".u_matcher."});
}

}  // namespace

void run_overflow_ec0_burst(Bench& bench) {
  uint64_t base = bench.crossing() + 50;
  for (int index = 0; index < 40; ++index) bench.commands.schedule(base + 2 * index, command::kL1a);
  bench.commands.schedule(base + 80, command::kEc0);
  bench.commands.schedule(base + 82, command::kL1a);
  bench.commands.schedule(base + 84, command::kL1a);
  bench.commands.schedule(base + 86, command::kEc0);
  bench.commands.schedule(base + 88, command::kL1a);
  bench.commands.schedule(base + 90, command::kL1a);
  bench.run_until(base + 100);
  bench.drain(20000);
}

// CORNER CASES, in tests_corners.cpp
void late_first_crossing(Bench& bench);
void burst_past_close(Bench& bench);
void overload(Bench& bench);
void calibration_limit(Bench& bench);
void l1a_burst_20(Bench& bench);
void burst_absorbed(Bench& bench);
void burst_absorbed_long(Bench& bench);
void link_reset_corners(Bench& bench);

const std::vector<TestCase>& test_cases() {
  static const std::vector<TestCase> cases = {
      {"upsets", 210, 1200000, false, upsets},
      {"upsets_flop_ram", 211, 800000, false, upsets_flop_ram},
      {"hit_double_error", 213, 600000, false, hit_double_error},
      {"reset_chain_upset", 214, 1500000, false, reset_chain_upset},
      {"index_error_lookup", 215, 600000, false, index_error_lookup},
      {"index_error_retire", 216, 1000000, false, index_error_retire},
      {"tmr_at_use_datapath", 217, 1000000, false, tmr_at_use_datapath},
      {"tmr_at_use_control", 218, 1500000, false, tmr_at_use_control},
      {"tmr_at_use_overflow", 220, 4000000, false, tmr_at_use_overflow},
      {"run_flag_upset", 219, 1500000, false, run_flag_upset},
      {"target", 107, 4000000, false, target},
      {"smoke", 101, 4000000, false, smoke},
      {"random_1pct", 102, 4000000, false, random_1pct},
      {"random_2pct", 103, 4000000, false, random_2pct},
      {"tag_wrap", 104, 2000000, false, tag_wrap},
      {"overlap", 105, 2000000, false, overlap},
      {"expiry", 105, 2000000, false, expiry},
      {"header_latency", 106, 6000000, false, header_latency},
      {"reset_traffic", 108, 3000000, false, reset_traffic},
      {"reset_mid_traffic", 110, 3000000, false, reset_mid_traffic},
      {"first_access", 109, 2000000, false, first_access},
      {"ec0_link_reset", 111, 3000000, false, ec0_link_reset},
      {"overflow_ec0", 201, 4000000, false, overflow_ec0},
      {"link_reset", 202, 3000000, false, link_reset},
      {"bc0_off_orbit", 203, 2000000, false, bc0_off_orbit},
      {"self_trigger", 204, 2000000, false, self_trigger},
      {"calibration", 205, 2000000, false, calibration},
      {"late_bound_change", 206, 3000000, false, late_bound_change},
      {"latency_change", 207, 3000000, false, latency_change},
      {"ring_overflow", 208, 4000000, false, ring_overflow},
      {"command_errors", 209, 2000000, false, command_errors},
      {"late_first_crossing", 301, 2000000, false, late_first_crossing},
      {"burst_past_close", 302, 2000000, false, burst_past_close},
      {"overload", 303, 4000000, false, overload},
      {"calibration_limit", 304, 2000000, false, calibration_limit},
      {"l1a_burst_20", 305, 2000000, false, l1a_burst_20},
      {"burst_absorbed", 306, 4000000, false, burst_absorbed},
      {"link_reset_corners", 307, 3000000, false, link_reset_corners},
      {"register_defaults", 401, 1000000, false, register_defaults},
      {"register_limits", 402, 1000000, false, register_limits},
      {"clear_register", 403, 1000000, false, clear_register},
      {"busy_thresholds", 404, 1000000, false, busy_thresholds},
      {"command_meetings", 405, 1000000, false, command_meetings},
      {"self_threshold_mask", 406, 1000000, false, self_threshold_mask},
      {"writes_during_frames", 407, 1000000, false, writes_during_frames},
      {"reset_during_i2c", 408, 1000000, false, reset_during_i2c},
      {"counter_saturation", 409, 1000000, false, counter_saturation},
      {"wrap_points", 410, 1000000, false, wrap_points},
      {"calibration_queue", 411, 1000000, false, calibration_queue},
      {"read_capture", 412, 1000000, false, read_capture},
      {"calibration_latency", 413, 1000000, false, calibration_latency},
      {"calibration_window", 414, 1000000, false, calibration_window},
      {"latency_write_pending", 415, 1000000, false, latency_write_pending},
      {"link_reset_resent", 416, 1000000, false, link_reset_resent},
      {"orbit_length_write", 417, 1000000, false, orbit_length_write},
      {"retired_window_lost_hits", 501, 1000000, false, retired_window_lost_hits},
      {"retired_window_random", 502, 3000000, false, retired_window_random},
      {"latency_decrease_pending", 503, 1000000, false, latency_decrease_pending},
      {"window_before_reset", 504, 200000, false, window_before_reset},
      {"target_busy_seed20", 20, 4000000, false, target_busy_seed20},
      {"strobe_extra", 501, 1000000, false, strobe_extra},
      {"strobe_late", 502, 1000000, false, strobe_late},
      {"strobe_errors_random", 503, 2000000, false, strobe_errors_random},
      {"reset_pulse_320", 504, 2000000, false, reset_pulse_320},
      {"reset_pulse_1280", 505, 2000000, false, reset_pulse_1280},
      {"burst_absorbed_long", 308, 12000000, true, burst_absorbed_long},
      {"upsets_long", 212, 7000000, true, upsets_long},
  };
  return cases;
}

}  // namespace tb
