#include "tests_release.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "../../sw/fv_roc_regs.h"
#include "tests.h"

namespace tb {

namespace {

constexpr int kLostHitCounter = FV_ROC_COUNT_LOST_HITS;
constexpr int kLateHitCounter = FV_ROC_COUNT_LATE_HITS;
constexpr int kCommandErrorCounter = FV_ROC_COUNT_COMMAND_ERROR;
constexpr int kIgnoredCounter = FV_ROC_COUNT_IGNORED_L1A;
constexpr int kRetention = 480 + 1 + 1 + 8 + fv::kReadoutDelay + 2;  // R at the reset setup

// HELPERS

std::string hex(int value) {
  char text[8];
  std::snprintf(text, sizeof text, "0x%04X", value & 0xFFFF);
  return text;
}

// Reset, then only the registers that a test needs, which keeps the I2C time short.
void begin(Bench& bench, const std::vector<std::pair<uint16_t, uint16_t>>& writes,
           int orbit_length = FV_ROC_ORBIT_LENGTH_RESET) {
  bench.reset();
  for (const auto& write : writes) bench.write(write.first, write.second);
  bench.commands.set_orbit_length(orbit_length);
  bench.commands.set_orbit(bench.crossing() + 7, orbit_length);
}

uint16_t read_one(Bench& bench, uint16_t address) { return bench.read(address, 1)[0]; }

void expect_value(Bench& bench, uint16_t address, uint16_t seen, uint16_t want,
                  const std::string& context) {
  if (seen != want)
    bench.error("register " + hex(address) + " " + context + ": expected " + hex(want) +
                ", seen " + hex(seen));
}

void expect_values(Bench& bench, uint16_t address, const std::vector<uint16_t>& want,
                   const std::string& context) {
  std::vector<uint16_t> seen = bench.read(address, static_cast<int>(want.size()));
  for (size_t index = 0; index < want.size(); ++index)
    expect_value(bench, static_cast<uint16_t>(address + index), seen[index], want[index], context);
}

// SCL falling edge that ends byte number `byte` of a transfer whose first step is at `start`
uint64_t byte_end_cycle(uint64_t start, int byte) {
  int period = Bench::scl_period;
  return start + 3 * period / 4 + static_cast<uint64_t>(9 * period) * byte + 8 * period;
}

// A CAL placed 300 crossings before the SCL edge of a write falls due well after it, at
// CAL_DELAY 511. Returns the crossing of the CAL.
uint64_t cal_across_write(Bench& bench, uint16_t address, uint16_t value) {
  uint64_t start = bench.cycle() + 1;
  int number = bench.i2c.write(address, {value});
  uint64_t edge = byte_end_cycle(start, 4);
  uint64_t cal = bench.crossing() + (edge - bench.cycle()) / 2 - 300;
  bench.commands.schedule(cal, command::kCal);
  bench.wait_i2c(number);
  return cal;
}

int column_pixel(int column, int row) { return fv::pixel_index(column, row); }

// Register values after reset, from the register header
const std::vector<uint16_t>& reset_values() {
  static const std::vector<uint16_t> values = {
      FV_ROC_CHIP_ID_VALUE,        FV_ROC_LATENCY_RESET,        FV_ROC_WINDOW_RESET,
      FV_ROC_LATE_BOUND_RESET,     FV_ROC_LINK_RATE_RESET,      FV_ROC_TRIGGER_SOURCE_RESET,
      FV_ROC_SELF_THRESHOLD_RESET, FV_ROC_CAL_DELAY_RESET,      FV_ROC_ORBIT_LENGTH_RESET,
      FV_ROC_RING_BUSY_FREE_RESET, 0,                           0,
      FV_ROC_SEARCH_LATE_BOUND_RESET};
  return values;
}

void expect_reset_values(Bench& bench, const std::string& context, bool full,
                         const std::vector<int>& lost_columns = {}) {
  expect_values(bench, FV_ROC_CHIP_ID, reset_values(), context);
  if (!full) return;
  expect_values(bench, FV_ROC_PIXEL_MASK(0), std::vector<uint16_t>(32, 0), context);
  expect_values(bench, FV_ROC_COUNTER(0), std::vector<uint16_t>(FV_ROC_COUNTERS, 0), context);
  for (int column : lost_columns)
    expect_values(bench, FV_ROC_LOST_COUNT(column_pixel(column, 0)),
                  std::vector<uint16_t>(fv::kRows, 0), context);
}

// o_busy in every crossing from first to last
void expect_busy(Bench& bench, uint64_t first, uint64_t last, bool want, const std::string& what) {
  bench.run_until(first);
  int wrong = 0;
  uint64_t first_wrong = 0;
  while (bench.crossing() <= last) {
    if (bench.busy_output() != want && wrong++ == 0) first_wrong = bench.crossing();
    bench.step();
  }
  if (wrong)
    bench.error(what + ": expected o_busy " + std::to_string(want) + " in crossings " +
                std::to_string(first) + " to " + std::to_string(last) + ", seen " +
                std::to_string(!want) + " in " + std::to_string(wrong) + " of them from crossing " +
                std::to_string(first_wrong));
}

// STATUS read while o_busy is watched; bit 8 is only judged when o_busy held still
void expect_status_busy(Bench& bench, const std::string& what) {
  int number = bench.i2c.read(FV_ROC_STATUS, 1);
  bool high = false, low = false;
  while (!bench.i2c.result(number).done) {
    bench.step();
    high |= bench.busy_output();
    low |= !bench.busy_output();
  }
  bench.wait_i2c(number);
  if (high && low) {
    bench.error(what + ": o_busy changed during the STATUS read, bit 8 not judged");
    return;
  }
  bool bit = (bench.i2c.result(number).data[0] & FV_ROC_STATUS_BUSY) != 0;
  if (bit != high)
    bench.error(what + ": expected STATUS bit 8 equal to o_busy " + std::to_string(high) +
                ", seen " + std::to_string(bit));
}

}  // namespace

// REGISTER RESET VALUES

// The settings leave their defaults, counters and lost-hit counters step and a lowered late
// bound holds the search bound up, then reset comes with traffic running.
void register_defaults(Bench& bench) {
  bench.reset();
  bench.write(FV_ROC_LATENCY, {100, 0x0053, 15, FV_ROC_LINK_RATE_640, 0, 40, 300, 200, 500});
  bench.write(FV_ROC_PIXEL_MASK(3), 0x00F0);
  bench.write(FV_ROC_INJECT_ENABLE(7), 0x0300);
  bench.commands.set_orbit_length(200);
  bench.commands.set_orbit(bench.crossing() + 7, 200);
  bench.front_end.set_occupancy(0.02);
  bench.commands.set_l1a_rate(kOneMegahertz / 4, bench.crossing() + 10);

  uint64_t base = bench.crossing() + 20;
  for (int offset = 0; offset < 3; ++offset)
    for (int row = 0; row < fv::kRows; ++row)
      bench.front_end.add_hit(base + offset, column_pixel(5, row));
  bench.commands.schedule(base + 5, 0x00);
  bench.commands.schedule(base + 7, 0x24);
  bench.commands.schedule(base + 9, command::kCal);
  bench.run_until(base + 200);
  uint16_t lost = read_one(bench, FV_ROC_COUNTER(kLostHitCounter));
  std::printf("  before reset: %" PRIu64 " L1As, COUNTER[21] %d\n", bench.commands.l1as(), lost);

  // The lowered late bound holds SEARCH_LATE_BOUND at 15 for 1,024 crossings, so the reset
  // comes inside that time.
  bench.commands.set_l1a_rate(0.0);
  bench.drain();
  bench.write(FV_ROC_LATE_BOUND, 2);
  bench.commands.set_l1a_rate(kOneMegahertz / 4, bench.crossing());
  bench.run(100);
  bench.front_end.set_occupancy(0.0);
  bench.reset();
  expect_reset_values(bench, "after reset", true, {5});
  bench.finish();
}

// FIELD LIMITS AND UNLISTED ADDRESSES

void register_limits(Bench& bench) {
  struct Field {
    uint16_t address;
    uint16_t mask;
    int low, high;
  };
  const std::vector<Field> fields = {
      {FV_ROC_LATENCY, FV_ROC_LATENCY_MASK, FV_ROC_LATENCY_MIN, FV_ROC_LATENCY_MAX},
      {FV_ROC_WINDOW, FV_ROC_WINDOW_BEFORE_MASK | FV_ROC_WINDOW_AFTER_MASK, 0, 0xFFFF},
      {FV_ROC_LATE_BOUND, FV_ROC_LATE_BOUND_MASK, 0, FV_ROC_LATE_BOUND_MAX},
      {FV_ROC_LINK_RATE, FV_ROC_LINK_RATE_MASK, 0, FV_ROC_LINK_RATE_1280},
      {FV_ROC_TRIGGER_SOURCE, FV_ROC_TRIGGER_SOURCE_MASK, 0, FV_ROC_TRIGGER_SOURCE_CALIBRATION},
      {FV_ROC_SELF_THRESHOLD, FV_ROC_SELF_THRESHOLD_MASK, FV_ROC_SELF_THRESHOLD_MIN,
       FV_ROC_SELF_THRESHOLD_MAX},
      {FV_ROC_CAL_DELAY, FV_ROC_CAL_DELAY_MASK, FV_ROC_CAL_DELAY_MIN, FV_ROC_CAL_DELAY_MAX},
      {FV_ROC_ORBIT_LENGTH, FV_ROC_ORBIT_LENGTH_MASK, FV_ROC_ORBIT_LENGTH_MIN,
       FV_ROC_ORBIT_LENGTH_MAX},
      {FV_ROC_RING_BUSY_FREE, FV_ROC_RING_BUSY_FREE_MASK, 0, FV_ROC_RING_BUSY_FREE_MAX},
  };

  // No command or hit may come while the orbit and the source move.
  bench.reset();
  bench.commands.stop_orbit();

  // The nine settings in one transfer, read back in one: above the field, below the lower
  // limit and on the limits.
  const std::vector<std::vector<uint16_t>> passes = {
      {600, 0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF},
      {0xFE00, 0xFF88, 0xFFF0, 0xFFFC, 0xFFFC, 0xFE00, 0xFE00, 0xF00F, 0x0401},
      {0x01FF, 0x0035, 0x0009, 0x0001, 0x0001, 0x0100, 0x0010, 0x0010, 0x0400}};
  for (const std::vector<uint16_t>& written : passes) {
    std::vector<uint16_t> want;
    for (size_t index = 0; index < fields.size(); ++index) {
      const Field& field = fields[index];
      want.push_back(static_cast<uint16_t>(
          std::min(std::max(written[index] & field.mask, field.low), field.high)));
    }
    bench.write(FV_ROC_LATENCY, written);
    expect_values(bench, FV_ROC_LATENCY, want, "after writing " + hex(written[0]) + " and on");
    for (size_t index = 0; index < fields.size(); ++index) {
      uint16_t model = bench.model.read_register(fields[index].address);
      if (model != want[index])
        bench.error("model register " + hex(fields[index].address) + " after writing " +
                    hex(written[index]) + ": expected " + hex(want[index]) + ", model holds " +
                    hex(model));
    }
  }
  bench.write(FV_ROC_PIXEL_MASK(9), 0xFFFF);
  expect_values(bench, FV_ROC_PIXEL_MASK(9), {0xFFFF}, "after writing 0xFFFF");

  // Unlisted addresses ignore writes and read 0, and a write runs on through them. STATUS and
  // SEARCH_LATE_BOUND are read only.
  bench.write(FV_ROC_CLEAR, {0x0000, 0xFFFF, 0x0003});
  bench.write(0x000D, {0xFFFF, 0xFFFF, 0xFFFF, 0x1234});
  expect_values(bench, FV_ROC_CLEAR,
                {0, 0, bench.model.read_register(FV_ROC_SEARCH_LATE_BOUND), 0, 0, 0, 0x1234},
                "after writes from 0x000A on");
  bench.write(0x003E, {0xFFFF, 0xFFFF, 0x1234});
  expect_values(bench, 0x003E, {0, 0, 0}, "after writing");
  bench.write(0x005E, {0xFFFF, 0xFFFF, 0xFFFF});
  expect_values(bench, 0x005E, {0, 0, 0}, "unlisted, after writing 0xFFFF");
  bench.write(0x00FF, {0xFFFF, 0xFFFF});
  expect_values(bench, 0x00FF, {0, 0}, "after writing 0xFFFF");
  for (uint16_t address : {0x0200, 0xFFFF}) {
    bench.write(address, 0xFFFF);
    expect_values(bench, address, {0}, "unlisted, after writing 0xFFFF");
  }

  bench.write(FV_ROC_CHIP_ID, 0x0000);
  expect_values(bench, FV_ROC_CHIP_ID, {FV_ROC_CHIP_ID_VALUE}, "after writing 0");
  bench.write(FV_ROC_LOST_COUNT(40), 0x00FF);
  expect_values(bench, FV_ROC_LOST_COUNT(40), {0}, "after writing 0x00FF");

  // other device addresses get no acknowledge
  int own = bench.i2c.device() & FV_ROC_I2C_ADDRESS_PINS;
  std::vector<int> others;
  for (int pins = 0; pins < 8; ++pins)
    if (pins != own) others.push_back(FV_ROC_I2C_ADDRESS(pins));
  others.push_back(0x30 | own);
  others.push_back(0x60 | own);
  for (int device : others) bench.wait_i2c(bench.i2c.probe(device));
  bench.finish();
}

// CLEAR

// Column 5 takes a hit on all 16 pixels in 20 crossings in a row. Quadrant 1 can store at most
// two hits per crossing, so at least 320 - 64 of them are lost or late.
void clear_register(Bench& bench) {
  begin(bench, {{FV_ROC_LATENCY, 64}, {FV_ROC_ORBIT_LENGTH, 200}}, 200);
  uint64_t orbit_start = bench.crossing() + 7;
  bench.run(10);

  uint64_t base = bench.crossing() + 10;
  for (int offset = 0; offset < 20; ++offset)
    for (int row = 0; row < fv::kRows; ++row) bench.front_end.add_hit(base + offset, column_pixel(5, row));
  int word = 0;
  const std::vector<uint8_t> words = {0x00, 0xFF, 0x24, 0x90, 0xA8, 0x1C, command::kL1a,
                                      command::kL1a};
  for (uint8_t value : words) bench.commands.schedule(base + 1 + 3 * word++, value);

  // off-orbit BC0, then the orbit goes on from it
  uint64_t early = base + 40;
  if ((early - 1 - orbit_start) % 200 == 199) ++early;
  bench.commands.stop_orbit();
  bench.commands.schedule(early, command::kBc0);
  bench.run_until(early);
  bench.commands.set_orbit(early + 200, 200);
  bench.run_until(base + 150);

  std::vector<uint16_t> counters = bench.read(FV_ROC_COUNTER(0), FV_ROC_COUNTERS);
  for (int counter = 0; counter < FV_ROC_COUNTERS; ++counter) {
    uint16_t address = static_cast<uint16_t>(FV_ROC_COUNTER(counter));
    uint16_t known = fv::Model::known_bits(address);
    if ((counters[counter] ^ bench.model.read_register(address)) & known)
      bench.error("COUNTER[" + std::to_string(counter) + "]: expected " +
                  std::to_string(bench.model.read_register(address)) + ", seen " +
                  std::to_string(counters[counter]));
  }
  std::vector<uint16_t> lost = bench.read(FV_ROC_LOST_COUNT(column_pixel(5, 0)), fv::kRows);
  uint16_t status = read_one(bench, FV_ROC_STATUS);
  expect_value(bench, FV_ROC_STATUS, status, FV_ROC_STATUS_OFF_ORBIT | FV_ROC_STATUS_COMMAND_ERROR,
               "after an off-orbit BC0 and command errors");
  int lost_sum = 0, lost_pixel = -1;
  for (int row = 0; row < fv::kRows; ++row) {
    lost_sum += lost[row];
    if (lost[row] && lost_pixel < 0) lost_pixel = row;
  }
  std::printf("  COUNTER[20] %d, COUNTER[21] %d, LOST_COUNT of column 5 sum %d, STATUS %s\n",
              counters[kLateHitCounter], counters[kLostHitCounter], lost_sum, hex(status).c_str());
  if (lost_sum != counters[kLostHitCounter])
    bench.error("lost second hits: expected COUNTER[21] equal to the LOST_COUNT sum " +
                std::to_string(lost_sum) + ", seen " + std::to_string(counters[kLostHitCounter]));
  int stored_at_most = 2 * (20 + fv::kReadoutDelay + FV_ROC_LATE_BOUND_RESET + 2);
  if (counters[kLostHitCounter] + counters[kLateHitCounter] < 320 - stored_at_most)
    bench.error("320 hits in quadrant 1 in 20 crossings: expected at least " +
                std::to_string(320 - stored_at_most) + " lost or late, seen " +
                std::to_string(counters[kLostHitCounter] + counters[kLateHitCounter]));

  // sticky bits only
  bench.write(FV_ROC_CLEAR, FV_ROC_CLEAR_STICKY);
  expect_values(bench, FV_ROC_STATUS, {0}, "after CLEAR bit 2");
  std::vector<uint16_t> tail(counters.begin() + 17, counters.end());
  expect_values(bench, FV_ROC_COUNTER(17), tail, "after CLEAR bit 2");
  if (lost_pixel >= 0)
    expect_values(bench, FV_ROC_LOST_COUNT(column_pixel(5, lost_pixel)), {lost[lost_pixel]},
                  "after CLEAR bit 2");

  // lost-hit counters only
  bench.write(FV_ROC_CLEAR, FV_ROC_CLEAR_LOST);
  expect_values(bench, FV_ROC_LOST_COUNT(column_pixel(5, 0)), std::vector<uint16_t>(fv::kRows, 0),
                "after CLEAR bit 1");
  expect_values(bench, FV_ROC_COUNTER(kLostHitCounter), {counters[kLostHitCounter]},
                "after CLEAR bit 1");

  // counters
  bench.write(FV_ROC_CLEAR, FV_ROC_CLEAR_COUNTERS);
  expect_values(bench, FV_ROC_COUNTER(0), std::vector<uint16_t>(FV_ROC_COUNTERS, 0),
                "after CLEAR bit 0");

  // counting goes on after a clear
  bench.commands.schedule(bench.crossing() + 5, 0x00);
  bench.commands.schedule(bench.crossing() + 8, command::kL1a);
  bench.run(20);
  bench.finish();
}

// O_BUSY

// Header-only frames at 320 Mb/s leave one per 12 crossings, so 30 back-to-back L1As take the
// pending count past 24. Ring space is kept out with RING_BUSY_FREE at 0. The harness counts a
// trigger as pending from its L1A until its trailer has been received, and o_busy may trail that
// count by three crossings either way.
void busy_thresholds(Bench& bench) {
  constexpr int kSlack = 3;
  begin(bench, {{FV_ROC_LINK_RATE, FV_ROC_LINK_RATE_320}, {FV_ROC_RING_BUSY_FREE, 0}});
  bench.run(20);

  uint64_t base = bench.crossing() + 5;
  for (int index = 0; index < 30; ++index) bench.commands.schedule(base + index, command::kL1a);
  std::vector<int> pending;
  std::vector<bool> busy;
  while (bench.crossing() < base + 450) {
    bench.step();
    pending.push_back(static_cast<int>(bench.model.expected().size()));
    busy.push_back(bench.busy_output());
  }
  int peak = 0, high = 0, wrong_high = 0, wrong_low = 0;
  for (size_t index = kSlack; index < pending.size(); ++index) {
    int least = *std::min_element(pending.begin() + index - kSlack, pending.begin() + index + 1);
    int most = *std::max_element(pending.begin() + index - kSlack, pending.begin() + index + 1);
    peak = std::max(peak, pending[index]);
    high += busy[index];
    if (least >= 24 && !busy[index]) ++wrong_low;
    if (most < 24 && busy[index]) ++wrong_high;
  }
  std::printf("  pending triggers: peak %d, o_busy in %d crossings\n", peak, high);
  bench.check(peak >= 26, "expected more than 25 triggers pending, seen " + std::to_string(peak));
  if (wrong_low)
    bench.error("expected o_busy with 24 or more triggers pending, seen it low in " +
                std::to_string(wrong_low) + " crossings");
  if (wrong_high)
    bench.error("expected o_busy low with fewer than 24 triggers pending, seen it high in " +
                std::to_string(wrong_high) + " crossings");
  bench.drain();

  // One hit in quadrant 0 leaves 1,023 free entries and a second one 1,022. A hit is stored
  // within D + L + 1 crossings and retired after R, with a few crossings for the retire service.
  bench.write(FV_ROC_RING_BUSY_FREE, 1023);
  uint64_t first = bench.crossing() + 10;
  uint64_t second = first + 110;
  bench.front_end.add_hit(first, column_pixel(1, 3));
  bench.front_end.add_hit(second, column_pixel(2, 9));
  expect_busy(bench, first + 20, first + 100, false, "one hit in quadrant 0, RING_BUSY_FREE 1023");
  expect_busy(bench, second + 20, second + 100, true, "two hits in quadrant 0, RING_BUSY_FREE 1023");
  expect_busy(bench, first + kRetention + 20, second + kRetention - 10, false,
              "first hit retired, RING_BUSY_FREE 1023");
  expect_busy(bench, second + kRetention + 20, second + kRetention + 60, false,
              "empty rings, RING_BUSY_FREE 1023");

  // STATUS bit 8 follows o_busy; an empty ring is not busy at 1,024
  bench.write(FV_ROC_RING_BUSY_FREE, FV_ROC_RING_BUSY_FREE_MAX);
  bench.front_end.set_occupancy(0.02);
  bench.run(100);
  expect_busy(bench, bench.crossing(), bench.crossing() + 50, true, "hits in every ring, 1024");
  expect_status_busy(bench, "hits in every ring, RING_BUSY_FREE 1024");
  bench.front_end.set_occupancy(0.0);
  uint64_t last_hit = bench.crossing();
  expect_busy(bench, last_hit + kRetention + 40, last_hit + kRetention + 140, false,
              "empty rings, RING_BUSY_FREE 1024");
  expect_status_busy(bench, "empty rings, RING_BUSY_FREE 1024");
  bench.finish();
}

// FAST COMMANDS THAT MEET

// The orbit of 100 crossings is shorter than LATENCY, so header BCIDs go back over more than
// one orbit. External L1As then meet calibration and self triggers in their own crossings.
void command_meetings(Bench& bench) {
  begin(bench, {{FV_ROC_ORBIT_LENGTH, 100}}, 100);
  bench.commands.stop_orbit();
  bench.front_end.set_occupancy(0.02);

  uint64_t bc0 = bench.crossing() + 5;
  const std::vector<std::pair<int, uint8_t>> plan = {
      {0, command::kBc0},       {100, command::kL1aBc0},  {150, command::kL1a},
      {237, command::kL1aBc0},  {238, command::kL1a},     {300, command::kL1a},
      {301, command::kBc0Ec0},  {302, command::kL1a},     {401, command::kBc0Ec0},
      {402, command::kL1a},     {450, command::kEc0},     {451, command::kL1aBc0},
      {452, command::kL1a}};
  for (const auto& entry : plan) bench.commands.schedule(bc0 + entry.first, entry.second);
  bench.run_until(bc0 + 520);
  bench.drain();
  uint16_t off_orbit = read_one(bench, FV_ROC_COUNTER(17));
  std::printf("  BC0 off orbit: COUNTER[17] %d (the model counts %d)\n", off_orbit,
              bench.model.read_register(FV_ROC_COUNTER(17)));

  // an external L1A in the crossing of the internal L1A of a CAL
  bench.front_end.set_occupancy(0.0);
  bench.write(FV_ROC_LATENCY, 32);
  bench.write(FV_ROC_CAL_DELAY, 20);
  bench.write(FV_ROC_INJECT_ENABLE(2), 0x000F);
  bench.write(FV_ROC_TRIGGER_SOURCE, FV_ROC_TRIGGER_SOURCE_CALIBRATION);
  uint64_t cal = bench.crossing() + 10;
  bench.commands.schedule(cal, command::kCal);
  bench.commands.schedule(cal + 1 + 20, command::kL1a);
  bench.commands.schedule(cal + 40, command::kL1a);
  bench.run_until(cal + 100);

  // a CAL pulse on four pixels reaches SELF_THRESHOLD in the self mode, and an external L1A
  // meets the self trigger in its accepting crossing
  bench.write(FV_ROC_SELF_THRESHOLD, 4);
  bench.write(FV_ROC_TRIGGER_SOURCE, FV_ROC_TRIGGER_SOURCE_SELF);
  cal = bench.crossing() + 10;
  bench.commands.schedule(cal, command::kCal);
  bench.commands.schedule(cal + 3, command::kL1a);
  bench.run_until(cal + 60);
  uint16_t ignored = read_one(bench, FV_ROC_COUNTER(kIgnoredCounter));
  std::printf("  ignored L1As: COUNTER[22] %d (the model counts %d), %zu frames left\n", ignored,
              bench.model.read_register(FV_ROC_COUNTER(kIgnoredCounter)),
              bench.model.expected().size());
  bench.write(FV_ROC_TRIGGER_SOURCE, FV_ROC_TRIGGER_SOURCE_EXTERNAL);
  bench.finish();
  if (bench.checker.tally().frames != 11)
    bench.error("expected 11 frames (9 external, 1 calibration, 1 self), seen " +
                std::to_string(bench.checker.tally().frames));
}

// SELF-TRIGGER THRESHOLD AND MASK

// Masked pixels neither count towards SELF_THRESHOLD nor appear in frames.
void self_threshold_mask(Bench& bench) {
  begin(bench, {{FV_ROC_TRIGGER_SOURCE, FV_ROC_TRIGGER_SOURCE_SELF},
                {FV_ROC_SELF_THRESHOLD, 8},
                {FV_ROC_PIXEL_MASK(0), 0x000F}});
  auto unmasked = [](int index) { return column_pixel(1 + index % 15, (7 * index) % 16); };
  auto add = [&](uint64_t crossing, int count, int masked) {
    for (int index = 0; index < count; ++index) bench.front_end.add_hit(crossing, unmasked(index));
    for (int row = 0; row < masked; ++row) bench.front_end.add_hit(crossing, column_pixel(0, row));
  };

  uint64_t base = bench.crossing() + 20;
  add(base, 7, 4);        // 11 flags, 7 count: no trigger
  add(base + 40, 8, 0);   // trigger
  add(base + 80, 8, 4);   // trigger without the masked hits
  add(base + 120, 7, 1);  // no trigger
  bench.run_until(base + 160);
  bench.drain();
  std::printf("  threshold 8: %" PRIu64 " frames\n", bench.checker.tally().frames);
  bench.check(bench.checker.tally().frames == 2,
              "threshold 8: expected 2 frames, seen " + std::to_string(bench.checker.tally().frames));

  bench.write(FV_ROC_SELF_THRESHOLD, 1);
  base = bench.crossing() + 20;
  add(base, 0, 1);       // masked only: no trigger
  add(base + 40, 1, 0);  // one hit: trigger
  bench.run_until(base + 80);
  bench.drain();

  // 256 flags with one pixel masked stay below 256; all 256 trigger
  bench.write(FV_ROC_SELF_THRESHOLD, 0x0100);
  bench.write(FV_ROC_PIXEL_MASK(0), 0x0001);
  base = bench.crossing() + 20;
  for (int pixel = 0; pixel < fv::kPixels; ++pixel) bench.front_end.add_hit(base, pixel);
  bench.run_until(base + 60);
  bench.write(FV_ROC_PIXEL_MASK(0), 0x0000);
  base = bench.crossing() + 20;
  for (int pixel = 0; pixel < fv::kPixels; ++pixel) bench.front_end.add_hit(base, pixel);
  bench.run_until(base + 60);

  bench.write(FV_ROC_TRIGGER_SOURCE, FV_ROC_TRIGGER_SOURCE_EXTERNAL);
  bench.finish();
  bench.check(bench.checker.tally().frames == 4,
              "expected 4 self triggers in all, seen " + std::to_string(bench.checker.tally().frames));
}

// REGISTER WRITES WHILE FRAMES ARE SENT

// A LINK_RATE write lands while 3/3 frames are on the link at 320 Mb/s, then a WINDOW write
// while triggers are pending. The L1As are placed by the SCL edge that ends the low data byte,
// and none comes between that edge and the acknowledge, where the harness cannot tell old
// setting from new.
void writes_during_frames(Bench& bench) {
  begin(bench, {{FV_ROC_WINDOW, 0x0033}, {FV_ROC_LINK_RATE, FV_ROC_LINK_RATE_320}});
  bench.front_end.set_occupancy(0.01);
  bench.run(50);

  struct Seen {
    uint64_t header, trailer;
    size_t words;
  };
  std::vector<Seen> frames;
  bench.checker.observer = [&](const LinkFrame& link, const fv::ExpectedFrame&) {
    frames.push_back({link.header_cycle, link.trailer_cycle, link.words.size()});
  };

  auto write_with_frames = [&](uint16_t address, uint16_t value, int lead, int l1as) {
    uint64_t start = bench.cycle() + 1;
    int number = bench.i2c.write(address, {value});
    uint64_t edge = byte_end_cycle(start, 4);
    uint64_t edge_crossing = bench.crossing() + (edge - bench.cycle()) / 2;
    for (int index = 0; index < l1as; ++index)
      bench.commands.schedule(edge_crossing - lead + index, command::kL1a);
    bench.wait_i2c(number);
    return std::make_pair(edge, bench.cycle());
  };

  // LINK_RATE 320 to 1,280 Mb/s
  auto rate = write_with_frames(FV_ROC_LINK_RATE, FV_ROC_LINK_RATE_1280, 200, 6);
  uint64_t after_rate = bench.crossing() + 5;
  for (int index = 0; index < 4; ++index)
    bench.commands.schedule(after_rate + 3 * index, command::kL1a);
  bench.run_until(after_rate + 200);
  bench.drain();

  int across = 0, wrong = 0;
  for (const Seen& seen : frames) {
    double spacing = static_cast<double>(seen.trailer - seen.header) / (seen.words - 1);
    if (seen.header < rate.first && seen.trailer > rate.first + 16) ++across;
    int want = seen.header < rate.first ? 4 : seen.header > rate.second ? 1 : 0;
    if (want && spacing != want) {
      if (wrong++ < 3)
        bench.error("frame from cycle " + std::to_string(seen.header) + ": expected word slots " +
                    std::to_string(want) + " cycles apart, seen " + std::to_string(spacing) +
                    " (LINK_RATE written at cycle " + std::to_string(rate.first) + ")");
    }
  }
  std::printf("  LINK_RATE write: %zu frames, %d on the link across the write\n", frames.size(),
              across);
  bench.check(across > 0, "no frame on the link across the LINK_RATE write");

  // WINDOW 3/3 to 0/0 with triggers waiting; each frame keeps the window of its acceptance
  size_t before_window = frames.size();
  write_with_frames(FV_ROC_WINDOW, 0x0000, 40, 10);
  size_t pending = bench.model.expected().size();
  uint64_t after_window = bench.crossing() + 5;
  for (int index = 0; index < 4; ++index)
    bench.commands.schedule(after_window + 3 * index, command::kL1a);
  bench.run_until(after_window + 200);
  bench.checker.observer = nullptr;
  bench.finish();
  std::printf("  WINDOW write: %zu frames, %zu pending at the acknowledge\n",
              frames.size() - before_window, pending);
}

// RESET DURING AN I2C TRANSFER

// A nine-register write is cut by reset in the device address, inside the first pair, after
// the first pair and after four pairs. The registers keep their defaults, and the target
// answers the next transfer.
void reset_during_i2c(Bench& bench) {
  struct Cut {
    int byte;
    int offset;
    const char* where;
  };
  const std::vector<Cut> cuts = {{0, 300, "in the device address"},
                                 {3, 400, "in the high byte of the first pair"},
                                 {5, 100, "after the first pair"},
                                 {11, 200, "after four pairs"}};
  const std::vector<uint16_t> setup = {100, 0x0022, 12, 1, 0, 30, 200, 300, 200};
  int period = Bench::scl_period;
  for (const Cut& cut : cuts) {
    bench.reset();
    uint64_t start = bench.cycle() + 1;
    int number = bench.i2c.write(FV_ROC_LATENCY, setup);
    uint64_t at = start + 3 * period / 4 + static_cast<uint64_t>(9 * period) * cut.byte + cut.offset;
    while (bench.cycle() < at) bench.step();
    bench.reset(3);
    bench.check(bench.i2c.result(number).done, std::string("write not ended by reset ") + cut.where);
    expect_reset_values(bench, std::string("after a write cut ") + cut.where, false);
    bench.write(FV_ROC_LATENCY, 100);
    expect_values(bench, FV_ROC_LATENCY, {100}, std::string("written after a cut ") + cut.where);
  }

  // a read cut while the target drives data
  bench.reset();
  uint64_t start = bench.cycle() + 1;
  int number = bench.i2c.read(FV_ROC_CHIP_ID, 4);
  uint64_t at = start + 3 * period / 4 + static_cast<uint64_t>(9 * period) * 4 + 3 * period + 10;
  while (bench.cycle() < at) bench.step();
  bench.reset(3);
  bench.check(bench.i2c.result(number).done, "read not ended by reset");
  expect_reset_values(bench, "after a read cut in its data", false);
  bench.finish();
}

// SATURATION

// 65,600 command words at distance 2 from every codeword, one per crossing.
void counter_saturation(Bench& bench) {
  begin(bench, {});
  bench.commands.stop_orbit();
  constexpr int kWords = 65600;
  uint64_t base = bench.crossing() + 5;
  for (int index = 0; index < kWords; ++index) bench.commands.schedule(base + index, 0x00);

  // A write to the counter itself and a CLEAR of the lost-hit counters come while it steps.
  // Either one taken as a counter clear would leave it below 0xFFFF at the end.
  bench.run(100);
  bench.write(FV_ROC_COUNTER(kCommandErrorCounter), 0x0000);
  bench.write(FV_ROC_CLEAR, FV_ROC_CLEAR_LOST);
  std::printf("  writes done %" PRIu64 " crossings into the %d error words\n",
              bench.crossing() - base, kWords);
  bench.run_until(base + kWords + 10);
  expect_values(bench, FV_ROC_COUNTER(kCommandErrorCounter), {FV_ROC_COUNTER_MAX},
                "after 65,600 command errors");
  expect_values(bench, FV_ROC_STATUS, {FV_ROC_STATUS_COMMAND_ERROR}, "after command errors");

  bench.write(FV_ROC_CLEAR, FV_ROC_CLEAR_COUNTERS | FV_ROC_CLEAR_STICKY);
  expect_values(bench, FV_ROC_COUNTER(kCommandErrorCounter), {0}, "after CLEAR");
  bench.commands.schedule(bench.crossing() + 5, 0x00);
  bench.run(20);
  bench.finish();
}

// L1ID AND BCID WRAPS

// Header-only frames, one per eight crossings, take the L1ID through its wrap, and the longest
// orbit takes the BCID through its own. L1As come in the last crossing of an orbit and with the
// BC0, an EC0 follows the L1ID wrap by two crossings and another one comes with a BC0.
void wrap_points(Bench& bench) {
  constexpr int kSpacing = 8;
  constexpr int kTriggers = fv::kL1idModulus + 100;
  constexpr int kOrbit = FV_ROC_ORBIT_LENGTH_MAX;
  begin(bench, {{FV_ROC_ORBIT_LENGTH, kOrbit}}, kOrbit);
  uint64_t orbit = bench.crossing() + 7;
  uint64_t base = bench.crossing() + 20;

  std::set<uint64_t> l1as;
  for (int index = 0; index < kTriggers; ++index) l1as.insert(base + kSpacing * index);
  l1as.insert(orbit + kOrbit - 1);
  l1as.insert(orbit + kOrbit);
  uint64_t wrap = base + kSpacing * fv::kL1idModulus;
  uint64_t with_bc0 = orbit + (wrap - orbit) / kOrbit * kOrbit + kOrbit;
  l1as.erase(with_bc0);
  l1as.insert(with_bc0 + 1);
  l1as.insert(with_bc0 + 9);
  for (uint64_t crossing : l1as) bench.commands.schedule(crossing, command::kL1a);
  bench.commands.schedule(wrap + 2, command::kEc0);
  bench.commands.schedule(with_bc0, command::kEc0);

  int zeros = 0, highest = 0;
  bench.checker.observer = [&](const LinkFrame& link, const fv::ExpectedFrame&) {
    zeros += link.frame.l1id == 0;
    highest = std::max(highest, link.frame.l1id);
  };
  bench.run_until(std::max(base + kSpacing * kTriggers, with_bc0) + 10);
  bench.finish();
  bench.checker.observer = nullptr;

  // overflow records, expired triggers, slot mismatches, accepted triggers and frames sent
  uint16_t frames = static_cast<uint16_t>(bench.checker.tally().frames);
  expect_values(bench, FV_ROC_COUNTER(23), {0, 0, 0, frames, frames}, "after the run");
  std::printf("  %" PRIu64 " frames, %" PRIu64 " overflow frames, %d with L1ID 0, highest L1ID %d\n",
              bench.checker.tally().frames, bench.checker.tally().overflow_frames, zeros, highest);
  bench.check(bench.checker.tally().overflow_frames == 0,
              "expected no overflow frame at one L1A per " + std::to_string(kSpacing) +
                  " crossings, seen " + std::to_string(bench.checker.tally().overflow_frames));
  bench.check(highest == fv::kL1idModulus - 1 && zeros == 4,
              "expected L1IDs up to 4095 and four frames with L1ID 0, seen highest " +
                  std::to_string(highest) + " and " + std::to_string(zeros));
}

// CALIBRATION QUEUE

// Five CALs in a row find four places. Then a CAL with CAL_DELAY 511 waits across a write that
// lowers CAL_DELAY to 16, and a later CAL falls due in the same crossing. Last, a CAL waits
// across a write that leaves the calibration mode. INJECT_ENABLE stays 0, so no pixel is pulsed.
void calibration_queue(Bench& bench) {
  begin(bench, {{FV_ROC_TRIGGER_SOURCE, FV_ROC_TRIGGER_SOURCE_CALIBRATION}, {FV_ROC_CAL_DELAY, 100}});
  bench.front_end.set_occupancy(0.01);
  uint64_t first = bench.crossing() + 10;
  for (int index = 0; index < 5; ++index) bench.commands.schedule(first + index, command::kCal);
  bench.run_until(first + 5 + 101 + 20);
  bench.drain();
  uint64_t queued = bench.checker.tally().frames;
  uint16_t ignored = read_one(bench, FV_ROC_COUNTER(kIgnoredCounter));
  std::printf("  five CALs: %" PRIu64 " frames, COUNTER[22] %d\n", queued, ignored);
  bench.check(queued == 4, "five CALs in a row: expected 4 frames, seen " + std::to_string(queued));
  bench.check(ignored == 1, "five CALs in a row: expected COUNTER[22] 1, seen " +
                                std::to_string(ignored));

  // two calibration L1As due in one crossing
  bench.write(FV_ROC_CAL_DELAY, FV_ROC_CAL_DELAY_MAX);
  uint64_t early = cal_across_write(bench, FV_ROC_CAL_DELAY, FV_ROC_CAL_DELAY_MIN);
  uint64_t due = early + 1 + FV_ROC_CAL_DELAY_MAX;
  uint64_t late = due - 1 - FV_ROC_CAL_DELAY_MIN;
  bench.check(late > bench.crossing() + 2, "second CAL would come before the write ended");
  bench.commands.schedule(late, command::kCal);
  bench.run_until(due + 20);
  std::printf("  two calibration L1As due in crossing %" PRIu64 ", the model counts %d meetings\n",
              due, bench.model.collisions());

  // the source leaves the calibration mode while a CAL waits
  bench.drain();
  bench.write(FV_ROC_CAL_DELAY, FV_ROC_CAL_DELAY_MAX);
  early = cal_across_write(bench, FV_ROC_TRIGGER_SOURCE, FV_ROC_TRIGGER_SOURCE_EXTERNAL);
  due = early + 1 + FV_ROC_CAL_DELAY_MAX;
  bench.run_until(due + 20);
  bench.commands.schedule(bench.crossing() + 5, command::kL1a);
  bench.run(20);
  bench.finish();

  uint64_t frames = bench.checker.tally().frames;
  ignored = read_one(bench, FV_ROC_COUNTER(kIgnoredCounter));
  std::printf("  in all: %" PRIu64 " frames, COUNTER[22] %d\n", frames, ignored);
  bench.check(frames == 6, "expected 6 frames in all, seen " + std::to_string(frames));
  bench.check(ignored == 3, "expected COUNTER[22] 3 in all, seen " + std::to_string(ignored));
}

// A CAL waits across a write that lowers LATENCY from 480 to 100. Its trigger keeps the LATENCY
// read with the CAL, and its data may be retired under the new one.
void calibration_latency(Bench& bench) {
  begin(bench, {{FV_ROC_TRIGGER_SOURCE, FV_ROC_TRIGGER_SOURCE_CALIBRATION},
                {FV_ROC_CAL_DELAY, FV_ROC_CAL_DELAY_MAX}});
  bench.front_end.set_occupancy(0.01);
  bench.run(20);
  int64_t written = static_cast<int64_t>(bench.crossing());
  uint64_t cal = cal_across_write(bench, FV_ROC_LATENCY, 100);
  uint64_t due = cal + 1 + FV_ROC_CAL_DELAY_MAX;
  bench.checker.allow_expired(written, static_cast<int64_t>(due) + 5);
  bench.checker.observer = [&](const LinkFrame& link, const fv::ExpectedFrame& expected) {
    std::printf("  trigger of the CAL in crossing %" PRIu64 ": T tag %d expected (LATENCY 480), "
                "%d seen\n",
                cal, expected.frame.tag, link.frame.tag);
  };
  bench.run_until(due + 40);
  bench.checker.observer = nullptr;
  bench.write(FV_ROC_TRIGGER_SOURCE, FV_ROC_TRIGGER_SOURCE_EXTERNAL);
  bench.finish();
  bench.check(bench.checker.tally().frames == 1,
              "expected one frame, seen " + std::to_string(bench.checker.tally().frames));
}

// A CAL waits across a write of WINDOW. Its trigger is accepted after the write and takes the
// new window.
void calibration_window(Bench& bench) {
  begin(bench, {{FV_ROC_TRIGGER_SOURCE, FV_ROC_TRIGGER_SOURCE_CALIBRATION},
                {FV_ROC_CAL_DELAY, FV_ROC_CAL_DELAY_MAX}});
  bench.front_end.set_occupancy(0.01);
  bench.run(20);
  uint64_t cal = cal_across_write(bench, FV_ROC_WINDOW, 0x0037);
  bench.run_until(cal + 1 + FV_ROC_CAL_DELAY_MAX + 40);
  bench.write(FV_ROC_TRIGGER_SOURCE, FV_ROC_TRIGGER_SOURCE_EXTERNAL);
  bench.finish();
  bench.check(bench.checker.tally().frames == 1,
              "expected one frame, seen " + std::to_string(bench.checker.tally().frames));
}

// LATENCY WRITE WITH TRIGGERS PENDING

// Eight L1As wait for the link at 640 Mb/s when a write lowers LATENCY from 200 to 32. Their
// triggers keep T, and retirement keeps their data, so their frames are complete and carry no
// expired flag. Only the L1As after the write may find their data retired.
void latency_write_pending(Bench& bench) {
  begin(bench, {{FV_ROC_LATENCY, 200},
                {FV_ROC_WINDOW, 0x0033},
                {FV_ROC_LINK_RATE, FV_ROC_LINK_RATE_640}});
  bench.front_end.set_occupancy(0.01);
  bench.run(50);

  uint64_t start = bench.cycle() + 1;
  int number = bench.i2c.write(FV_ROC_LATENCY, {32});
  uint64_t edge = byte_end_cycle(start, 4);
  uint64_t edge_crossing = bench.crossing() + (edge - bench.cycle()) / 2;
  for (int index = 0; index < 8; ++index)
    bench.commands.schedule(edge_crossing - 50 + index, command::kL1a);
  bench.wait_i2c(number);
  size_t pending = bench.model.expected().size();
  int64_t acknowledged = static_cast<int64_t>(bench.crossing());
  bench.checker.allow_expired(acknowledged, acknowledged + 100);

  uint64_t after = bench.crossing() + 5;
  for (int index = 0; index < 4; ++index) bench.commands.schedule(after + 3 * index, command::kL1a);
  bench.run_until(after + 100);
  bench.finish();
  std::printf("  %zu triggers pending at the acknowledge, %" PRIu64 " frames\n", pending,
              bench.checker.tally().frames);
  bench.check(pending >= 5, "expected at least 5 triggers pending at the LATENCY write, seen " +
                                std::to_string(pending));
  bench.check(bench.checker.tally().frames == 12,
              "expected 12 frames, seen " + std::to_string(bench.checker.tally().frames));
}

// LINK RESET OF A RESENT FRAME

// A first link reset cuts a frame, and a second one follows it by a swept number of crossings,
// so that it falls late in the sync burst, in the resent header-only frame or just after it.
void link_reset_resent(Bench& bench) {
  begin(bench, {{FV_ROC_LATENCY, 64}, {FV_ROC_WINDOW, 0x0033}});
  bench.front_end.set_occupancy(0.02);
  bench.run(100);

  for (int rate : {FV_ROC_LINK_RATE_1280, FV_ROC_LINK_RATE_320}) {
    bench.drain();
    bench.write(FV_ROC_LINK_RATE, static_cast<uint16_t>(rate));
    int slot = rate == FV_ROC_LINK_RATE_1280 ? 1 : 4;  // cycles per word
    int burst = 16 * slot / 2;                          // crossings
    int resent = 6 * slot / 2;
    for (int offset = burst - 2; offset <= burst + resent + 2; offset += slot == 1 ? 1 : 2) {
      bench.commands.schedule(bench.crossing() + 2, command::kL1a);
      for (int index = 0; index < 400 && !bench.link_busy(); ++index) bench.step();
      bench.check(bench.link_busy(), "no frame on the link for the first link reset");
      uint64_t cut = bench.crossing() + 2;
      bench.commands.schedule(cut, command::kLinkReset);
      bench.commands.schedule(cut + offset, command::kLinkReset);
      bench.run_until(cut + offset + 150);
    }
  }
  bench.finish();
  std::printf("  %" PRIu64 " frames, %" PRIu64 " resent\n", bench.checker.tally().frames,
              bench.checker.tally().resent_frames);
  if (bench.checker.tally().resent_frames == 0) bench.error("expected resent frames, seen none");
}

// ORBIT_LENGTH WRITES

// ORBIT_LENGTH goes from 200 to 3,000 and then down to 500, each time shortly after a BC0 so
// that the BCID is below both lengths while the write lands. L1As come at the new wraps, and
// one BC0 comes on the shortened orbit and one off it.
void orbit_length_write(Bench& bench) {
  begin(bench, {{FV_ROC_ORBIT_LENGTH, 200}}, 200);
  bench.commands.stop_orbit();
  bench.front_end.set_occupancy(0.005);
  bench.run(20);

  auto write_after_bc0 = [&](uint16_t length) {
    uint64_t start = bench.cycle() + 1;
    int number = bench.i2c.write(FV_ROC_ORBIT_LENGTH, {length});
    uint64_t edge = byte_end_cycle(start, 4);
    uint64_t bc0 = bench.crossing() + (edge - bench.cycle()) / 2 - 20;
    bench.commands.schedule(bc0, command::kBc0);
    bench.wait_i2c(number);
    return bc0;
  };

  uint64_t bc0 = write_after_bc0(3000);
  for (int offset : {300, 1500, 2999, 3000, 3001}) bench.commands.schedule(bc0 + offset, command::kL1a);
  bench.run_until(bc0 + 3000 + 40);

  bench.drain();
  bc0 = write_after_bc0(500);
  for (int offset : {499, 500, 501}) bench.commands.schedule(bc0 + offset, command::kL1a);
  bench.commands.schedule(bc0 + 1000, command::kBc0);
  bench.commands.schedule(bc0 + 1037, command::kBc0);
  bench.commands.schedule(bc0 + 1040, command::kL1a);
  bench.run_until(bc0 + 1100);
  bench.finish();
  uint16_t off_orbit = read_one(bench, FV_ROC_COUNTER(17));
  std::printf("  %" PRIu64 " frames, COUNTER[17] %d (the model counts %d)\n",
              bench.checker.tally().frames, off_orbit,
              bench.model.read_register(FV_ROC_COUNTER(17)));
  bench.check(bench.checker.tally().frames == 9,
              "expected 9 frames, seen " + std::to_string(bench.checker.tally().frames));
}

// READ CAPTURE

// COUNTER[9] steps in every crossing while it is read. Its high byte is sent some 240 crossings
// after the steps begin and its low byte some 360 crossings later, so a value whose two bytes
// were taken at different times falls far outside the count during the high byte.
void read_capture(Bench& bench) {
  begin(bench, {});
  bench.commands.stop_orbit();
  int period = Bench::scl_period;
  uint64_t start = bench.cycle() + 1;
  int number = bench.i2c.read(FV_ROC_COUNTER(kCommandErrorCounter), 1);
  uint64_t high_byte = start + 3 * period / 4 + static_cast<uint64_t>(9 * period) * 4 + period;
  uint64_t high_crossing = bench.crossing() + (high_byte - bench.cycle()) / 2;
  uint64_t first = high_crossing - 240;
  uint64_t last = high_crossing + 800;
  for (uint64_t crossing = first; crossing <= last; ++crossing)
    bench.commands.schedule(crossing, 0x00);
  bench.wait_i2c(number);
  uint16_t value = bench.i2c.result(number).data[0];

  // one SCL period of slack before the high byte, none after it
  int lower = 0, upper = 0;
  for (uint64_t crossing = first; crossing <= last; ++crossing) {
    uint64_t strobe = bench.strobe_cycle(static_cast<int64_t>(crossing));
    lower += strobe + period <= high_byte;
    upper += strobe <= high_byte + 8 * period;
  }
  std::printf("  COUNTER[9] read as %d, steps before the high byte %d to %d\n", value, lower,
              upper);
  if (value < lower || value > upper)
    bench.error("COUNTER[9] read while stepping: expected a count from " + std::to_string(lower) +
                " to " + std::to_string(upper) + ", seen " + std::to_string(value) + " (" +
                hex(value) + ")");
  bench.run_until(last + 5);
  bench.finish();
}

}  // namespace tb
