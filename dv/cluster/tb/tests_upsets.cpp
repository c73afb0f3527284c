#include <cstdio>

#include "tests.h"

namespace ctb {

namespace {

constexpr uint64_t kUpsetInterval = 10000;

// Flips at one per 10,000 cycles at target traffic, the kinds in turn. Frames hit by an
// uncorrectable word carry a flag and are held to the loose rules; every other frame must equal
// the model's, which sees the flipped input words as well.
void upset_run(Bench& bench, uint64_t cycles) {
  begin(bench);
  bench.tolerate_assertions();
  bench.checker.allow_internal = true;
  TrafficSetup setup;
  bench.start_traffic(setup);
  bench.upsets.start({UpsetKind::kRegister, UpsetKind::kSram, UpsetKind::kCam,
                      UpsetKind::kBoundary, UpsetKind::kInput},
                     kUpsetInterval);
  bench.run(cycles);
  bench.upsets.stop();

  // what the model cannot know: corrected and uncorrectable words, parity and claim errors
  const UpsetInjector::Figures& figures = bench.upsets.figures();
  uint64_t register_flips = figures.injected[static_cast<int>(UpsetKind::kRegister)];
  for (int number : {counter::kCoefSingle, counter::kCoefDouble, counter::kCamParity,
                     counter::kStoreErrors, counter::kClaimErrors})
    bench.rules.counter_range[number] = {0, 0xFFFF};
  bench.rules.counter_range[counter::kTmrMismatch] = {static_cast<uint16_t>(register_flips),
                                                      static_cast<uint16_t>(register_flips)};
  bench.rules.status_ignored = sticky::kCoefficient | sticky::kInternal | sticky::kTriplication;
  if (register_flips) bench.rules.status_required = sticky::kTriplication;
  bench.finish();
}

void upsets(Bench& bench) { upset_run(bench, 300000); }
void upsets_long(Bench& bench) { upset_run(bench, 4000000); }

}  // namespace

void add_upset_tests(std::vector<TestCase>& tests) {
  tests.push_back({"upsets", 81, 1000000, false, upsets});
  tests.push_back({"upsets_long", 82, 6000000, true, upsets_long});
}

}  // namespace ctb
