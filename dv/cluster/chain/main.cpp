#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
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

void usage() { std::printf("usage: Vfv_chain_top [--seed N] [run ...]\n"); }

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(1, argv);
  uint64_t seed = 1;
  std::vector<std::string> wanted;
  for (int index = 1; index < argc; ++index) {
    if (!std::strcmp(argv[index], "--seed") && index + 1 < argc) {
      seed = std::strtoull(argv[++index], nullptr, 0);
    } else if (argv[index][0] == '-') {
      usage();
      return 2;
    } else {
      wanted.push_back(argv[index]);
    }
  }

  // The runs are independent, so each has its own thread and its log is printed when it ends.
  std::vector<chain::RunSetup> selected;
  for (const chain::RunSetup& setup : runs(seed)) {
    bool chosen = wanted.empty();
    for (const std::string& name : wanted) chosen |= name == setup.name;
    if (chosen) selected.push_back(setup);
  }
  std::vector<Outcome> outcomes(selected.size());
  std::vector<std::thread> threads;
  for (size_t index = 0; index < selected.size(); ++index)
    threads.emplace_back([&, index] { outcomes[index] = run(selected[index]); });

  int passed = 0, failed = 0;
  for (size_t index = 0; index < selected.size(); ++index) {
    threads[index].join();
    std::printf("%s", outcomes[index].log.c_str());
    std::fflush(stdout);
    passed += outcomes[index].passed;
    failed += outcomes[index].failed;
  }

  if (passed + failed == 0) {
    std::printf("no run selected\n");
    failed = 1;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
