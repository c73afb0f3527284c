// Seeds of the sweep that failed, each kept as a named test of its own.

#include "tests_soak.h"

#include "tests.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>

namespace tb {

namespace {


struct BusyEpisode {
  uint64_t first = 0;  // crossing
  uint64_t crossings = 0;
  size_t outstanding = 0;  // most triggers whose frames the harness still expects
  int64_t oldest_age = 0;  // most crossings since T of the oldest of them
  uint64_t l1as = 0;       // in the 500 crossings before it
  uint64_t idle_words = 0; // sent in those crossings while a frame was outstanding
};

}  // namespace

// TARGET RUN, BUSY EPISODES

// The target run of the default suite at seed 20, with every stretch of o_busy listed against
// the frames still outstanding and the idle words that the link sent before it.
void target_busy_seed20(Bench& bench) {
  constexpr int kCrossings = 100000;
  constexpr uint64_t kLookBack = 500;
  ChipSetup setup;
  bench.reset();
  bench.configure(setup);
  bench.commands.set_orbit(bench.crossing() + 7, setup.orbit_length);
  bench.front_end.set_occupancy(0.02);
  uint64_t first = std::max<uint64_t>(bench.crossing() + 1, setup.latency + setup.before + 8);
  bench.commands.set_l1a_rate(kOneMegahertz, first);

  std::vector<BusyEpisode> episodes;
  std::vector<uint64_t> l1as_by_crossing, idle_by_crossing;
  bool busy = false;
  bench.start_measurement();
  for (int index = 0; index < kCrossings; ++index) {
    uint64_t l1as = bench.commands.l1as();
    uint64_t idle = bench.parser.idle_words;
    bool waiting = !bench.model.expected().empty();
    bench.step();
    l1as_by_crossing.push_back(bench.commands.l1as() - l1as);
    idle_by_crossing.push_back(waiting ? bench.parser.idle_words - idle : 0);

    if (bench.busy_output() && !busy) {
      BusyEpisode episode;
      episode.first = bench.crossing();
      for (size_t back = 1; back <= kLookBack && back <= l1as_by_crossing.size(); ++back) {
        episode.l1as += l1as_by_crossing[l1as_by_crossing.size() - back];
        episode.idle_words += idle_by_crossing[idle_by_crossing.size() - back];
      }
      episodes.push_back(episode);
    }
    busy = bench.busy_output();
    if (!busy) continue;

    BusyEpisode& episode = episodes.back();
    episode.crossings++;
    episode.outstanding = std::max(episode.outstanding, bench.model.expected().size());
    if (!bench.model.expected().empty()) {
      int64_t age = static_cast<int64_t>(bench.crossing()) -
                    bench.model.expected().front().trigger_crossing;
      episode.oldest_age = std::max(episode.oldest_age, age);
    }
  }
  bench.stop_measurement();
  bench.finish();

  for (const BusyEpisode& episode : episodes)
    std::printf("  busy from crossing %" PRIu64 " for %" PRIu64 " crossings: up to %zu frames "
                "outstanding, the oldest %" PRId64 " crossings after its T; %" PRIu64
                " L1As and %" PRIu64 " idle words with frames outstanding in the %" PRIu64
                " crossings before\n",
                episode.first, episode.crossings, episode.outstanding, episode.oldest_age,
                episode.l1as, episode.idle_words, kLookBack);

  const Tally& tally = bench.checker.tally();
  double busy_fraction = bench.busy_fraction();
  std::printf("  %" PRIu64 " L1As, matching efficiency %.4f%%, busy fraction %.4f%%\n",
              bench.commands.l1as(), 100.0 * tally.efficiency(), 100.0 * busy_fraction);
  if (tally.efficiency() < 0.999)
    bench.error("matching efficiency: expected at least 99.9%, seen " +
                std::to_string(100.0 * tally.efficiency()) + "%");
  if (busy_fraction >= 0.001)
    bench.error("busy fraction: expected under 0.1%, seen " +
                std::to_string(100.0 * busy_fraction) + "%");
}

}  // namespace tb
