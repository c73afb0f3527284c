#include "tests.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>

namespace ctb {

namespace {

constexpr int kTimeCutDefault = 250;
constexpr int kMaxStoredHits = 128;
constexpr int kIsolatedHits = 100;
constexpr int kThroughputFrames = 160;
constexpr int kLatencyGap = 2000;
constexpr int kBackpressureCycles = 100 * kCyclesPerMicrosecond;
constexpr int kReadoutChipBase = 0x70;

}  // namespace

// SHARED STEPS

void begin(Bench& bench, int spacing) {
  bench.reset();
  bench.link.set_spacing(spacing);
  bench.link.start();
  bench.run(40 * spacing);
}

InputFrame empty_frame(Bench& bench, int l1id) {
  InputFrame frame;
  frame.l1id = l1id & 0xFFF;
  frame.bcid = static_cast<int>(bench.random() % 3564);
  frame.tag = static_cast<int>(bench.random() % kTagModulus);
  return frame;
}

void send_and_wait(Bench& bench, const InputFrame& frame, int gap) {
  bench.link.send(frame);
  bench.link.idle(gap);
  while (bench.link.busy()) bench.step();
}

// The link is drained before a write, so no header word 0 comes near it.
void quiet_write(Bench& bench, uint16_t address, uint16_t value) {
  bench.drain();
  bench.write(address, value);
  bench.run(20);
}

void set_mode(Bench& bench, bool singles, bool correct) {
  quiet_write(bench, reg::kMode,
              static_cast<uint16_t>((singles ? kModeSingles : 0) | (correct ? kModeCorrect : 0)));
}

void require_no_loss(Bench& bench) {
  const Tally& tally = bench.checker.tally();
  if (tally.flagged[kFlagTruncated] || tally.flagged[kFlagDropped])
    bench.error("expected no truncated or dropped frame with ready high, seen " +
                std::to_string(tally.flagged[kFlagTruncated]) + " truncated and " +
                std::to_string(tally.flagged[kFlagDropped]) + " dropped");
}

namespace {

// random coefficients for a run of pixels, loaded with the link idle through the advance
void random_coefficients(Bench& bench, int pixels) {
  int first = static_cast<int>(bench.random() % kPixels);
  bench.write(reg::kCoefAddress, static_cast<uint16_t>(first));
  for (int index = 0; index < pixels; ++index) {
    int16_t c0 = static_cast<int16_t>(static_cast<int>(bench.random() % 2001) - 1000);
    int16_t c1 = static_cast<int16_t>(static_cast<int>(bench.random() % 8001) - 4000);
    int16_t c2 = static_cast<int16_t>(static_cast<int>(bench.random() % 65536) - 32768);
    bench.write(reg::kCoefC0, {static_cast<uint16_t>(c0), static_cast<uint16_t>(c1),
                               static_cast<uint16_t>(c2)});
  }
  bench.run(40);
}

// SMOKE

void smoke(Bench& bench) {
  begin(bench);
  InputFrame frame = empty_frame(bench, 1);
  send_and_wait(bench, frame);
  frame.l1id = 2;
  frame.hits.push_back(bench.hits.hit(frame, 5, 5, 1));
  send_and_wait(bench, frame);
  frame = empty_frame(bench, 3);
  bench.hits.add_cluster(frame, 7, 8, 1, 4);
  send_and_wait(bench, frame);
  TrafficSetup setup;
  for (int index = 0; index < 20; ++index) send_and_wait(bench, bench.next_frame(setup), 40);
  bench.finish();
}

// RANDOM TRAFFIC AT THE TARGET RATE

void random_traffic(Bench& bench, bool singles, bool correct, int spacing, ReadyMode ready,
                    uint64_t cycles) {
  begin(bench, spacing);
  if (correct) random_coefficients(bench, 6);
  set_mode(bench, singles, correct);
  bench.link.set_fill(0.03);
  bench.set_ready(ready);
  TrafficSetup setup;
  setup.cal_outside = 0.01;
  bench.start_traffic(setup, kTargetFrameSpacing * spacing);
  bench.run(cycles);
  bench.finish();
  if (ready == ReadyMode::kHigh) require_no_loss(bench);
}

void random_cluster(Bench& bench) {
  random_traffic(bench, false, true, 1, ReadyMode::kHigh, 50000);
}
void random_singles(Bench& bench) {
  random_traffic(bench, true, true, 1, ReadyMode::kHigh, 50000);
}
void random_plain(Bench& bench) {
  random_traffic(bench, false, false, 2, ReadyMode::kRandom, 50000);
}
void random_singles_plain(Bench& bench) {
  random_traffic(bench, true, false, 4, ReadyMode::kStretches, 80000);
}
void random_long(Bench& bench) {
  random_traffic(bench, false, true, 1, ReadyMode::kStretches, 2000000);
}

// Settings and coefficients written while frames arrive. The harness keeps header words and
// hits away from the cycles in which the writes take effect.
void writes_during_frames(Bench& bench) {
  begin(bench);
  TrafficSetup setup;
  setup.cal_outside = 0.05;
  bench.start_traffic(setup);
  bench.run(2000);
  for (int round = 0; round < 14; ++round) {
    switch (bench.random() % 6) {
      case 0: bench.write(reg::kMode, static_cast<uint16_t>(bench.random() % 4)); break;
      case 1: bench.write(reg::kTimeCut, static_cast<uint16_t>(bench.random() % 1000)); break;
      case 2: bench.write(reg::kCalMin, static_cast<uint16_t>(16 + bench.random() % 150)); break;
      case 3: bench.write(reg::kCalMax, static_cast<uint16_t>(250 + bench.random() % 774)); break;
      case 4: bench.write(reg::kBinDefault, static_cast<uint16_t>(bench.random())); break;
      default:
        bench.load_coefficients(static_cast<int>(bench.random() % kPixels),
                                static_cast<int16_t>(bench.random() % 2000 - 1000),
                                static_cast<int16_t>(bench.random() % 8000 - 4000),
                                static_cast<int16_t>(bench.random()));
        break;
    }
  }
  bench.finish();
  require_no_loss(bench);
}

// THROUGHPUT, ready held high and frames back to back at one word per cycle

InputFrame sized_frame(Bench& bench, int l1id, int hits, bool isolated) {
  InputFrame frame = empty_frame(bench, l1id);
  if (isolated) {
    bench.hits.add_isolated(frame, hits, 0);
  } else {
    std::vector<int> slots(kPixels * 3);
    for (size_t index = 0; index < slots.size(); ++index) slots[index] = static_cast<int>(index);
    std::shuffle(slots.begin(), slots.end(), bench.hits.random());
    for (int index = 0; index < hits; ++index) {
      int pixel = slots[index] % kPixels;
      int offset = slots[index] / kPixels;
      frame.hits.push_back(bench.hits.hit(frame, pixel / kRows, pixel % kRows, offset));
    }
  }
  bench.hits.order_by_quadrant(frame);
  return frame;
}

void throughput_run(Bench& bench, const std::function<int(int)>& size_of, bool isolated,
                    int frames = kThroughputFrames) {
  begin(bench);
  bench.sample_store_level = true;
  for (int index = 0; index < frames; ++index)
    bench.link.send(sized_frame(bench, index, size_of(index), isolated));
  while (bench.link.busy()) bench.step();
  bench.finish();
  require_no_loss(bench);
  std::printf("  throughput: %d frames back to back, peak STORE_LEVEL %u over %" PRIu64
              " reads, %.3f input words per cycle\n",
              frames, bench.store_level_peak(), bench.store_level_samples(),
              static_cast<double>(bench.link.words_sent()) / static_cast<double>(bench.cycle()));
}

void throughput_100_0(Bench& bench) {
  throughput_run(bench, [](int index) { return index % 2 ? 0 : kIsolatedHits; }, true);
}
void throughput_100_1(Bench& bench) {
  throughput_run(bench, [](int index) { return index % 2 ? 1 : kIsolatedHits; }, true);
}
void throughput_128(Bench& bench) {
  throughput_run(bench, [](int) { return kMaxStoredHits; }, false);
}
void throughput_header_only(Bench& bench) {
  throughput_run(bench, [](int) { return 0; }, false);
}
void throughput_random(Bench& bench) {
  std::mt19937_64 sizes(bench.random());
  throughput_run(bench, [&sizes](int) { return static_cast<int>(sizes() % (kMaxStoredHits + 1)); },
                 false);
}
void throughput_random_long(Bench& bench) {
  std::mt19937_64 sizes(bench.random());
  throughput_run(
      bench, [&sizes](int) { return static_cast<int>(sizes() % (kMaxStoredHits + 1)); }, false,
      20 * kThroughputFrames);
}
void throughput_singles_128(Bench& bench) {
  begin(bench);
  set_mode(bench, true, true);
  bench.sample_store_level = true;
  for (int index = 0; index < kThroughputFrames; ++index)
    bench.link.send(sized_frame(bench, index, kMaxStoredHits, false));
  while (bench.link.busy()) bench.step();
  bench.finish();
  require_no_loss(bench);
  std::printf("  throughput: singles, peak STORE_LEVEL %u\n", bench.store_level_peak());
}

// LATENCY

void latency_idle(Bench& bench) {
  begin(bench);
  bench.checker.check_latency = true;
  int l1id = 0;
  for (bool singles : {false, true}) {
    set_mode(bench, singles, true);
    for (int hits : {0, 1, 2, 5, 20, 64, 100, 128}) {
      send_and_wait(bench, sized_frame(bench, l1id++, hits, false), kLatencyGap);
      InputFrame clusters = empty_frame(bench, l1id++);
      for (int index = 0; index < hits / 4; ++index)
        bench.hits.add_cluster(clusters, 1 + 3 * (index % 5), 1 + 3 * (index / 5 % 5),
                               index / 25, 4);
      send_and_wait(bench, clusters, kLatencyGap);
    }
  }
  bench.finish();
}

void latency_target(Bench& bench) {
  begin(bench);
  TrafficSetup setup;
  bench.start_traffic(setup);
  bench.run(60000);
  bench.finish();
  require_no_loss(bench);
}

// BACKPRESSURE

// Ready low for 100 us at target traffic, with an EC0 in the gap.
void long_backpressure(Bench& bench) {
  begin(bench);
  bench.checker.allow_run_overflow = true;
  TrafficSetup setup;
  bench.start_traffic(setup);
  bench.run(5000);
  bench.set_ready(ReadyMode::kLow);
  bench.run(kBackpressureCycles / 2);
  bench.restart_l1id();
  bench.run(kBackpressureCycles / 2);
  bench.set_ready(ReadyMode::kHigh);
  bench.run(20000);
  bench.finish();
  if (!bench.checker.tally().flagged[kFlagDropped])
    bench.error("expected dropped frames after 100 us of backpressure, saw none");
}

// RESETS

void reset_traffic(Bench& bench) {
  TrafficSetup setup;
  for (int round = 0; round < 4; ++round) {
    begin(bench);
    bench.start_traffic(setup);
    bench.run(3000 + bench.random() % 5000);
    bench.stop_traffic();
    // reset in the middle of whatever is on the link
    bench.reset(2 + static_cast<int>(bench.random() % 6));
    bench.run(100);
  }

  // input words and an I2C read in the first cycle after reset
  bench.reset();
  int number = bench.i2c.read(reg::kTimeCut, 1, 0);
  bench.link.start(1);
  bench.link.send(empty_frame(bench, 5));
  bench.link.idle(100);
  bench.wait_i2c(number);
  if (bench.i2c.result(number).data.empty() ||
      bench.i2c.result(number).data[0] != kTimeCutDefault)
    bench.error("TIME_CUT read in the first cycle after reset: expected 250");
  bench.finish();
}

// REGISTERS

void check_reads(Bench& bench, uint16_t first, int count) {
  std::vector<uint16_t> values = bench.read(first, count);
  for (int index = 0; index < count; ++index) {
    uint16_t address = static_cast<uint16_t>(first + index);
    uint16_t want = bench.model.read_register(address);
    if (values[index] != want)
      bench.error("register " + hex(address) + ": expected " + hex(want) + ", seen " +
                  hex(values[index]));
  }
}

void registers(Bench& bench) {
  begin(bench);

  // the readout chip's device address, and the engine's own in reset, are not acknowledged
  bench.wait_i2c(bench.i2c.probe(kReadoutChipBase | (bench.i2c.device() & 7)));
  bench.set_reset_pin(true);
  bench.run(4);
  bench.wait_i2c(bench.i2c.probe(bench.i2c.device()));
  bench.set_reset_pin(false);
  bench.run(4);
  bench.link.start();
  bench.run(40);

  // reset values, and addresses around the counters that read 0
  check_reads(bench, reg::kId, 13);
  check_reads(bench, 0x3F, kCounters + 2);
  check_reads(bench, 0xFFFF, 1);

  // read-back, fields and clamping
  const std::vector<std::pair<uint16_t, uint16_t>> writes = {
      {reg::kMode, 0xFFFF},     {reg::kTimeCut, 0xFFFF},    {reg::kCalMin, 5},
      {reg::kCalMin, 0xFC20},   {reg::kCalMax, 0xFFFF},     {reg::kBinDefault, 0xFFFF},
      {reg::kCoefAddress, 0x1FF}, {reg::kId, 0x1234},       {reg::kStatus, 0xFFFF},
      {reg::kStoreLevel, 0x00FF}, {0x0D, 0xFFFF},           {0x41, 7}};
  for (const auto& write : writes) {
    bench.write(write.first, write.second);
    check_reads(bench, write.first, 1);
  }
  bench.write(reg::kMode, {kModeCorrect, 300, 16, 1023, 6250});  // one transfer, address runs on
  check_reads(bench, reg::kId, 13);

  // sticky bits and counters: an input error, a word error, a cut frame, then CLEAR
  InputFrame frame = empty_frame(bench, 9);
  frame.crc_error = 1;
  send_and_wait(bench, frame);
  bench.link.send_words({0x8123, 0x4567, 0x89AB}, false);
  bench.link.idle(20);
  bench.link.send_words({0x1007, 0, 0, kSyncWord});
  send_and_wait(bench, empty_frame(bench, 10));
  bench.drain();
  check_reads(bench, reg::kStatus, 1);
  check_reads(bench, reg::kCounter, kCounters);
  bench.write(reg::kClear, 2);
  check_reads(bench, reg::kStatus, 1);
  bench.write(reg::kClear, 1);
  check_reads(bench, reg::kCounter, kCounters);
  send_and_wait(bench, empty_frame(bench, 11));
  bench.finish();
}

// COEFFICIENTS

void coefficient_access(Bench& bench, int pixels) {
  begin(bench);
  std::vector<int> order(kPixels);
  for (int pixel = 0; pixel < kPixels; ++pixel) order[pixel] = pixel;
  std::shuffle(order.begin(), order.end(), bench.random);

  // load with one COEF_ADDRESS write and the advance
  int first = order[0];
  bench.write(reg::kCoefAddress, static_cast<uint16_t>(first));
  for (int index = 0; index < pixels; ++index)
    bench.write(reg::kCoefC0, {static_cast<uint16_t>(bench.random()),
                               static_cast<uint16_t>(bench.random() % 8192 - 4096),
                               static_cast<uint16_t>(bench.random())});
  check_reads(bench, reg::kCoefAddress, 4);

  // read back at random places, each after a COEF_ADDRESS write
  for (int index = 0; index < 4; ++index) {
    int pixel = (first + static_cast<int>(bench.random() % (pixels + 2))) % kPixels;
    bench.write(reg::kCoefAddress, static_cast<uint16_t>(pixel));
    bench.run(20);
    check_reads(bench, reg::kCoefAddress, 4);
  }

  // hits on the loaded pixels, with correction and without
  for (bool correct : {true, false}) {
    set_mode(bench, false, correct);
    for (int index = 0; index < 20; ++index) {
      InputFrame frame = empty_frame(bench, index);
      for (int hit = 0; hit < 8; ++hit) {
        int pixel = (first + static_cast<int>(bench.random() % pixels)) % kPixels;
        frame.hits.push_back(bench.hits.hit(frame, pixel / kRows, pixel % kRows,
                                            static_cast<int>(bench.random() % 3)));
      }
      bench.link.send(frame);
      bench.link.idle(30);
    }
  }
  bench.finish();
}

void coefficients(Bench& bench) { coefficient_access(bench, 8); }
void coefficients_all(Bench& bench) { coefficient_access(bench, kPixels); }

// A single-bit flip in a table word is corrected by the scrubber, and hits never see it.
void coefficient_scrub(Bench& bench) {
  begin(bench);
  bench.run(1200);  // the clear after reset is over
  const std::vector<UpsetInjector::Array>& srams = bench.upsets.arrays(UpsetKind::kSram);
  const UpsetInjector::Array* table = nullptr;
  for (const UpsetInjector::Array& array : srams)
    if (array.words == kPixels) table = &array;
  if (!table) {
    bench.error("no SRAM model of 256 words (coefficient table) found");
    return;
  }
  constexpr int kFlipped = 3;
  int pixel = static_cast<int>(bench.random() % kPixels);
  bench.load_coefficients(pixel, 321, -1500, 12345);
  bench.run(40);
  uint64_t before = bench.upsets.word(*table, table->first + pixel);
  for (int flip = 0; flip < kFlipped; ++flip) {
    int bit = static_cast<int>(bench.random() % 48);
    bench.upsets.flip(*table, table->first + pixel, bit);

    // hits of that pixel while the word is wrong and after the scrubber has been past
    for (int round = 0; round < 2; ++round) {
      InputFrame frame = empty_frame(bench, 2 * flip + round);
      frame.hits.push_back(bench.hits.hit(frame, pixel / kRows, pixel % kRows, 1));
      send_and_wait(bench, frame, 40);
      bench.run(2100);
    }
    uint64_t after = bench.upsets.word(*table, table->first + pixel);
    if (after != before)
      bench.error("table word of pixel " + std::to_string(pixel) +
                  " not written back corrected within 2,048 cycles");
  }
  check_reads(bench, reg::kCoefC0, 3);
  bench.rules.counter_range[counter::kCoefSingle] = {kFlipped, kFlipped};
  bench.rules.status_ignored = sticky::kCoefficient;
  bench.rules.status_required = sticky::kCoefficient;
  bench.finish();
}

}  // namespace

const std::vector<TestCase>& test_cases() {
  static const std::vector<TestCase> tests = [] {
    std::vector<TestCase> list = {
        {"smoke", 1, 200000, false, smoke},
        {"random_cluster", 11, 400000, false, random_cluster},
        {"random_singles", 12, 400000, false, random_singles},
        {"random_plain", 13, 400000, false, random_plain},
        {"random_singles_plain", 14, 400000, false, random_singles_plain},
        {"random_long", 15, 3000000, true, random_long},
        {"writes_during_frames", 16, 600000, false, writes_during_frames},
        {"throughput_100_0", 21, 400000, false, throughput_100_0},
        {"throughput_100_1", 22, 400000, false, throughput_100_1},
        {"throughput_128", 23, 400000, false, throughput_128},
        {"throughput_header_only", 24, 200000, false, throughput_header_only},
        {"throughput_random", 25, 400000, false, throughput_random},
        {"throughput_singles_128", 26, 400000, false, throughput_singles_128},
        {"throughput_random_long", 27, 3000000, true, throughput_random_long},
        {"latency_idle", 31, 400000, false, latency_idle},
        {"latency_target", 32, 400000, false, latency_target},
        {"long_backpressure", 41, 400000, false, long_backpressure},
        {"reset_traffic", 42, 400000, false, reset_traffic},
        {"registers", 51, 2000000, false, registers},
        {"coefficients", 52, 2000000, false, coefficients},
        {"coefficients_all", 53, 12000000, true, coefficients_all},
        {"coefficient_scrub", 54, 400000, false, coefficient_scrub},
    };
    add_corner_tests(list);
    add_upset_tests(list);
    add_review_tests(list);
    add_state_tests(list);
    return list;
  }();
  return tests;
}

}  // namespace ctb
