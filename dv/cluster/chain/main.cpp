#include <algorithm>
#include <atomic>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>
#include <thread>
#include <vector>

#include "chain_bench.h"
#include "verilated.h"

namespace {

// RUNS
// Both runs use the engine's default cluster mode with correction on. The wider time cut of the
// second run claims every neighbour of the seed's crossing.
std::vector<chain::RunSetup> runs(uint64_t seed) {
  chain::RunSetup ready_high;
  ready_high.name = "ready_high";
  ready_high.seed = seed;
  ready_high.time_cut = 30000;
  ready_high.first_pixel = 80;  // column 5
  ready_high.pixels = 16;

  chain::RunSetup ready_random = ready_high;
  ready_random.name = "ready_random";
  ready_random.seed = seed + 1;
  ready_random.random_ready = true;
  ready_random.time_cut = 65535;
  ready_random.first_pixel = 152;  // rows 8 to 15 of column 9, rows 0 to 7 of column 10
  return {ready_high, ready_random};
}

struct Outcome {
  std::string log;
  int passed = 0;
  int failed = 0;
};

Outcome run(const chain::RunSetup& setup) {
  auto started = std::chrono::steady_clock::now();
  chain::ChainBench bench(setup);
  bench.power_up();
  bench.configure_engine();
  bench.start_readout();
  bench.run_traffic();
  bench.drain();
  bench.stop_readout();
  bench.check_frames();
  bench.check_engine_registers();
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();

  Outcome outcome;
  char title[160];
  std::snprintf(title, sizeof title, "%s (seed %llu, %.1f s)\n", setup.name.c_str(),
                static_cast<unsigned long long>(setup.seed), seconds);
  outcome.log = title + bench.log();
  outcome.passed = bench.passed();
  outcome.failed = bench.failed();
  return outcome;
}

void usage() {
  std::printf("usage: Vfv_chain_top [--seed N | --seeds LIST] [-j THREADS] [run ...]\n"
              "LIST holds seeds and ranges, for example 1,2,3 or 1-8.\n");
}

bool parse_seeds(const std::string& text, std::vector<uint64_t>& seeds) {
  size_t start = 0;
  while (start <= text.size()) {
    size_t end = text.find(',', start);
    if (end == std::string::npos) end = text.size();
    std::string item = text.substr(start, end - start);
    char* rest = nullptr;
    uint64_t first = std::strtoull(item.c_str(), &rest, 10);
    uint64_t last = first;
    if (rest == item.c_str()) return false;
    if (*rest == '-') {
      const char* from = rest + 1;
      last = std::strtoull(from, &rest, 10);
      if (rest == from || last < first) return false;
    }
    if (*rest != '\0') return false;
    for (uint64_t seed = first; seed <= last; ++seed) seeds.push_back(seed);
    start = end + 1;
  }
  return !seeds.empty();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(1, argv);
  std::vector<uint64_t> seeds;
  int threads_wanted = 2;
  std::vector<std::string> wanted;
  for (int index = 1; index < argc; ++index) {
    std::string argument = argv[index];
    bool has_value = index + 1 < argc;
    if (argument == "--seed" && has_value) {
      seeds.push_back(std::strtoull(argv[++index], nullptr, 0));
    } else if (argument == "--seeds" && has_value) {
      if (!parse_seeds(argv[++index], seeds)) {
        usage();
        return 2;
      }
    } else if (argument == "-j" && has_value) {
      threads_wanted = std::max(1, std::atoi(argv[++index]));
    } else if (argument[0] == '-') {
      usage();
      return 2;
    } else {
      wanted.push_back(argument);
    }
  }
  if (seeds.empty()) seeds.push_back(1);

  std::vector<chain::RunSetup> selected;
  std::vector<uint64_t> selected_seeds;
  for (uint64_t seed : seeds) {
    for (const chain::RunSetup& setup : runs(seed)) {
      bool chosen = wanted.empty();
      for (const std::string& name : wanted) chosen |= name == setup.name;
      if (!chosen) continue;
      selected.push_back(setup);
      selected_seeds.push_back(seed);
    }
  }

  // The runs are independent, so they share a few threads, and the logs are printed in order.
  std::vector<Outcome> outcomes(selected.size());
  std::atomic<size_t> next{0};
  std::vector<std::thread> threads;
  int count = std::min<int>(threads_wanted, static_cast<int>(selected.size()));
  for (int thread = 0; thread < count; ++thread)
    threads.emplace_back([&] {
      for (size_t index = next++; index < selected.size(); index = next++)
        outcomes[index] = run(selected[index]);
    });
  for (std::thread& thread : threads) thread.join();

  int passed = 0, failed = 0;
  std::map<uint64_t, std::pair<int, int>> by_seed;
  for (size_t index = 0; index < selected.size(); ++index) {
    std::printf("%s", outcomes[index].log.c_str());
    passed += outcomes[index].passed;
    failed += outcomes[index].failed;
    by_seed[selected_seeds[index]].first += outcomes[index].passed;
    by_seed[selected_seeds[index]].second += outcomes[index].failed;
  }

  if (passed + failed == 0) {
    std::printf("no run selected\n");
    failed = 1;
  }
  for (const auto& [seed, counts] : by_seed)
    std::printf("seed %llu: %d passed, %d failed\n", static_cast<unsigned long long>(seed),
                counts.first, counts.second);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
