#include "tests.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>

namespace tb {

namespace {

constexpr double kOneMegahertz = 1.0 / 40.0;          // L1A probability per crossing
constexpr double kRateScale[3] = {0.25, 0.5, 1.0};     // link capacity against 1,280 Mb/s
constexpr const char* kRateName[3] = {"320", "640", "1280"};

// HELPERS

void begin(Bench& bench, const ChipSetup& setup, bool release_in_phase1 = false) {
  bench.reset(4, release_in_phase1);
  bench.configure(setup);
  bench.commands.set_orbit(bench.crossing() + 7, setup.orbit_length);
}

// An L1A before this crossing would ask for a window from before the reset.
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

void random_2pct(Bench& bench) {
  ChipSetup setup;
  random_traffic(bench, 0.02, setup, 3000);
  require_frames(bench, 100);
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

void first_access(Bench& bench) {
  ChipSetup setup;
  for (bool phase1 : {false, true}) {
    bench.assert_reset();
    bench.run(4);
    bench.release_reset(phase1);
    bench.step();

    // I2C START in the first cycle out of reset; with a phase-1 release that cycle is no
    // strobe cycle, so only hits and commands are checked there
    int transfer = -1;
    if (!phase1) {
      transfer = bench.i2c.write(
          fv::reg::kLatency,
          {static_cast<uint16_t>(setup.latency),
           static_cast<uint16_t>(setup.before | (setup.after << 4)),
           static_cast<uint16_t>(setup.late_bound), static_cast<uint16_t>(setup.link_rate)},
          true);
    }
    for (int quadrant = 0; quadrant < 4; ++quadrant)
      for (int crossing = 1; crossing <= 3; ++crossing)
        bench.front_end.add_hit(crossing, pixel_of(quadrant, 7 * crossing + quadrant));
    bench.commands.schedule(1, command::kL1aBc0);
    bench.commands.schedule(setup.latency + 2, command::kL1a);
    wait_reset_end(bench);
    bench.check(bench.crossing() == 1, "first crossing after reset not seen");

    if (transfer >= 0) bench.wait_i2c(transfer);
    bench.run_until(setup.latency + 60);
    bench.expect_no_strobe_errors = !phase1;
    bench.configure(setup);
    bench.finish();
  }
  require_frames(bench, 4);
  require_all_hits(bench);
}

// LATER FEATURES

void overflow_ec0(Bench& bench) {
  ChipSetup setup;
  setup.latency = 32;
  setup.before = 7;
  setup.after = 7;
  setup.link_rate = 0;
  begin(bench, setup);
  bench.front_end.set_occupancy(0.005);
  bench.checker.allow_ec0_overflow = true;

  // 40 L1As fill the trigger FIFO; an EC0 and a second one come while a record waits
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
  bench.finish();
  if (bench.checker.tally().overflow_frames < 5)
    bench.error("expected overflow frames after 44 L1As at 320 Mb/s, seen " +
                std::to_string(bench.checker.tally().overflow_frames));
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
  begin(bench, setup);
  bench.front_end.set_occupancy(0.01);
  bench.commands.set_l1a_rate(kOneMegahertz, first_l1a(bench, setup));
  bench.run(700);

  // BC0 37 crossings early with triggers pending, then the orbit goes on from it
  bench.commands.stop_orbit();
  uint64_t early = bench.crossing() + 37;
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

  // eight pixels per quadrant, within the on-time limit of 24
  std::vector<uint16_t> enable(16, 0);
  for (int column = 0; column < 16; ++column) enable[column] = 0x0101;
  bench.write(fv::reg::kInjectEnable, enable);
  uint64_t base = bench.crossing() + 40;
  for (int index = 0; index < 8; ++index) bench.commands.schedule(base + 80 * index, command::kCal);
  bench.run_until(base + 80 * 8 + 60);

  // every pixel of quadrant 3: more than 24 hits, the rest late and flagged
  for (int column = 12; column < 16; ++column) enable[column] = 0xFFFF;
  bench.write(fv::reg::kInjectEnable, enable);
  bench.commands.schedule(bench.crossing() + 10, command::kCal);
  bench.run(120);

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

void upsets(Bench& bench) {
  bench.upsets_injected = true;
  bench.error("upset injection through public signals is not wired in the harness yet");
}

}  // namespace

const std::vector<TestCase>& test_cases() {
  static const std::vector<TestCase> cases = {
      {"smoke", 101, 4000000, false, smoke},
      {"random_1pct", 102, 4000000, false, random_1pct},
      {"random_2pct", 103, 4000000, false, random_2pct},
      {"tag_wrap", 104, 2000000, false, tag_wrap},
      {"overlap", 105, 2000000, false, overlap},
      {"expiry", 105, 2000000, false, expiry},
      {"header_latency", 106, 6000000, false, header_latency},
      {"target", 107, 4000000, false, target},
      {"reset_traffic", 108, 3000000, false, reset_traffic},
      {"first_access", 109, 2000000, false, first_access},
      {"overflow_ec0", 201, 4000000, true, overflow_ec0},
      {"link_reset", 202, 3000000, true, link_reset},
      {"bc0_off_orbit", 203, 2000000, true, bc0_off_orbit},
      {"self_trigger", 204, 2000000, true, self_trigger},
      {"calibration", 205, 2000000, true, calibration},
      {"late_bound_change", 206, 3000000, true, late_bound_change},
      {"latency_change", 207, 3000000, true, latency_change},
      {"ring_overflow", 208, 4000000, true, ring_overflow},
      {"command_errors", 209, 2000000, true, command_errors},
      {"upsets", 210, 100000, true, upsets},
  };
  return cases;
}

}  // namespace tb
