#include <sys/mman.h>
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <cstdio>
#include <ctime>
#include <cstdlib>
#include <cstring>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "known_failures.h"
#include "tests.h"
#include "verilated.h"

namespace {

constexpr const char* kKnownFailures = "dv/tb/known_failures.txt";

void usage() {
  std::printf(
      "usage: Vfv_roc_top [-v] [-j JOBS] [--scl-period CYCLES] [--known-fail 'NAME TEXT']\n"
      "                   [--known-failures FILE] [--seed N | --seeds A-B,C,...] [--targets]\n"
      "                   [all | extended | TEST...]\n"
      "With no test named the default suite runs. A known failure names a test and a part of the\n"
      "text of an error it reports, one entry a line in %s or one per --known-fail.\n"
      "A run of a known failure does not fail the suite when every error it reports contains\n"
      "the text of one of its entries.\n"
      "--seed runs every selected test with seed N in place of its own, and --seeds runs it once\n"
      "for each seed listed. Such a run is named TEST/SEED, and a known failure may name either.\n"
      "tests:\n",
      kKnownFailures);
  for (const tb::TestCase& test : tb::test_cases())
    std::printf("  %-20s%s\n", test.name.c_str(), test.extended ? " (extended)" : "");
}

// A sweep gives ranges and single seeds, for example 1-20,37.
bool parse_seeds(const std::string& list, std::vector<uint64_t>& seeds) {
  std::stringstream stream(list);
  std::string item;
  while (std::getline(stream, item, ',')) {
    if (item.empty()) continue;
    size_t dash = item.find('-');
    char* end = nullptr;
    uint64_t first = std::strtoull(item.c_str(), &end, 10);
    if (end == item.c_str() || (dash == std::string::npos ? *end != '\0' : *end != '-'))
      return false;
    uint64_t last = first;
    if (dash != std::string::npos) {
      const char* rest = item.c_str() + dash + 1;
      last = std::strtoull(rest, &end, 10);
      if (end == rest || *end != '\0' || last < first) return false;
    }
    for (uint64_t seed = first; seed <= last; ++seed) seeds.push_back(seed);
  }
  return !seeds.empty();
}

struct Run {
  const tb::TestCase* test;
  uint64_t seed;
  std::string name;  // TEST/SEED when a seed is given on the command line
  std::vector<std::string> known;  // error texts of its known-failure entries
};

enum class Outcome : int32_t { kNone, kPass, kFail, kKnown };

// what a child leaves for the runner
struct Slot {
  uint64_t cycles;
  Outcome outcome;
};

Outcome run_test(const Run& run, bool verbose, uint64_t* cycles) {
  const tb::TestCase& test = *run.test;
  std::printf("RUN  %s (seed %llu)\n", run.name.c_str(), static_cast<unsigned long long>(run.seed));
  std::fflush(stdout);
  std::clock_t started = std::clock();
  common::ErrorSorter sorter(run.known);
  tb::Bench bench(test.name, run.seed, test.max_cycles);
  bench.checker.verbose = verbose;
  bench.upsets.verbose = verbose;
  bench.on_error = [&sorter](const std::string& text) { sorter.error(text); };
  try {
    test.body(bench);
  } catch (const tb::TestAbort& abort) {
    std::printf("  %s ended early: %s\n", test.name.c_str(), abort.what());
  }
  bench.print_summary();
  bool passed = bench.errors() == 0;
  *cycles = bench.cycle();
  double cpu = static_cast<double>(std::clock() - started) / CLOCKS_PER_SEC;
  std::printf("%s %s, %d errors, %llu cycles, %.1f s (%.1f s CPU)\n", passed ? "PASS" : "FAIL",
              run.name.c_str(), bench.errors(), static_cast<unsigned long long>(bench.cycle()),
              bench.seconds(), cpu);
  sorter.print(stdout);
  std::fflush(stdout);
  if (passed) return Outcome::kPass;
  return sorter.known() ? Outcome::kKnown : Outcome::kFail;
}

void list_targets() {
  tb::Bench bench("targets", 1, 1000);
  bench.upsets.find_targets();
  bench.upsets.list(stdout);
}

void copy_out(FILE* file) {
  std::rewind(file);
  char buffer[4096];
  size_t length;
  while ((length = std::fread(buffer, 1, sizeof buffer, file)) > 0)
    std::fwrite(buffer, 1, length, stdout);
  std::fclose(file);
  std::fflush(stdout);
}

// Every test runs in a child process of its own, so a crash fails that test alone and up to
// JOBS tests run at once. The output of a test is held until it ends. The children return their
// cycle counts and outcomes through a shared page, and the total is left at 0 if there is none.
// A known failure is taken only from a child that exited with status 1 after writing it, so a
// crash, an exit from inside the simulator or a lost page fails the run.
std::map<std::string, Outcome> run_tests(const std::vector<Run>& selected, int jobs, bool verbose,
                                         uint64_t& total_cycles) {
  struct Child {
    const Run* run;
    FILE* output;
    size_t slot;
  };
  std::map<pid_t, Child> running;
  std::map<std::string, Outcome> results;
  size_t next = 0;
  size_t length = std::max<size_t>(1, selected.size()) * sizeof(Slot);
  void* shared = mmap(nullptr, length, PROT_READ | PROT_WRITE, MAP_SHARED | MAP_ANONYMOUS, -1, 0);
  std::vector<Slot> local(selected.size());
  Slot* slots = shared == MAP_FAILED ? local.data() : static_cast<Slot*>(shared);
  std::fill(slots, slots + selected.size(), Slot{0, Outcome::kNone});

  while (next < selected.size() || !running.empty()) {
    while (next < selected.size() && static_cast<int>(running.size()) < jobs) {
      size_t slot = next++;
      const Run* run = &selected[slot];
      FILE* output = std::tmpfile();
      std::fflush(stdout);
      pid_t pid = output ? fork() : -1;
      if (pid == 0) {
        dup2(fileno(output), STDOUT_FILENO);
        dup2(fileno(output), STDERR_FILENO);
        Outcome outcome = run_test(*run, verbose, &slots[slot].cycles);
        slots[slot].outcome = outcome;
        std::fflush(stdout);
        std::fflush(stderr);
        _exit(outcome == Outcome::kPass ? 0 : 1);
      }
      if (pid < 0) {
        if (output) std::fclose(output);
        results[run->name] = run_test(*run, verbose, &slots[slot].cycles);
        continue;
      }
      running[pid] = Child{run, output, slot};
    }
    if (running.empty()) continue;

    int status = 0;
    pid_t pid = wait(&status);
    auto it = running.find(pid);
    if (it == running.end()) continue;
    copy_out(it->second.output);
    bool exited = WIFEXITED(status);
    Outcome outcome = Outcome::kFail;
    bool marked_known = slots[it->second.slot].outcome == Outcome::kKnown;
    if (exited && WEXITSTATUS(status) == 0)
      outcome = Outcome::kPass;
    else if (exited && WEXITSTATUS(status) == 1 && marked_known)
      outcome = Outcome::kKnown;
    if (WIFSIGNALED(status))
      std::printf("FAIL %s, ended by signal %d\n", it->second.run->name.c_str(), WTERMSIG(status));
    results[it->second.run->name] = outcome;
    running.erase(it);
  }
  total_cycles = 0;
  if (shared == MAP_FAILED) return results;
  for (size_t slot = 0; slot < selected.size(); ++slot) total_cycles += slots[slot].cycles;
  munmap(shared, length);
  return results;
}

}  // namespace

int main(int argc, char** argv) {
  std::vector<std::string> names;
  common::KnownFailures known;
  std::string known_file = kKnownFailures;
  bool known_file_given = false;
  bool verbose = false;
  int jobs = 1;
  std::vector<uint64_t> seeds;
  for (int index = 1; index < argc; ++index) {
    std::string argument = argv[index];
    bool has_value = index + 1 < argc;
    if (argument[0] == '+') continue;  // simulator options
    if (argument == "-v") {
      verbose = true;
    } else if (argument == "-j" && has_value) {
      jobs = std::max(1, std::atoi(argv[++index]));
    } else if (argument == "--scl-period" && has_value) {
      tb::Bench::scl_period = std::atoi(argv[++index]);
    } else if (argument == "--known-fail" && has_value) {
      std::string problem;
      if (!known.add(argv[++index], &problem)) {
        std::printf("%s\n", problem.c_str());
        std::printf("0 passed, 1 failed\n");
        return 1;
      }
    } else if (argument == "--known-failures" && has_value) {
      known_file = argv[++index];
      known_file_given = true;
    } else if ((argument == "--seed" || argument == "--seeds") && has_value) {
      std::string list = argv[++index];
      bool single = argument == "--seed";
      if (!seeds.empty() || !parse_seeds(list, seeds) || (single && seeds.size() != 1)) {
        std::printf("bad seed list %s\n", list.c_str());
        usage();
        std::printf("0 passed, 1 failed\n");
        return 1;
      }
    } else if (argument == "--targets") {
      list_targets();
      return 0;
    } else if (argument == "-h" || argument == "--help" || argument == "list") {
      usage();
      return 0;
    } else {
      names.push_back(argument);
    }
  }
  if (!known.read(known_file, known_file_given)) {
    std::printf("0 passed, 1 failed\n");
    return 1;
  }
  if (names.empty()) names.push_back("default");

  std::vector<const tb::TestCase*> selected;
  for (const std::string& name : names) {
    bool found = false;
    for (const tb::TestCase& test : tb::test_cases()) {
      bool match = name == test.name || name == "all" || (name == "default" && !test.extended) ||
                   (name == "extended" && test.extended);
      if (match && std::find(selected.begin(), selected.end(), &test) == selected.end())
        selected.push_back(&test);
      found |= match;
    }
    if (!found) {
      std::printf("unknown test %s\n", name.c_str());
      usage();
      std::printf("0 passed, 1 failed\n");
      return 1;
    }
  }
  for (const std::string& name : known.names()) {
    bool exists = false;
    std::string test_name = name.substr(0, name.find('/'));
    for (const tb::TestCase& test : tb::test_cases()) exists |= test.name == test_name;
    if (!exists) std::printf("known failure %s names no test\n", name.c_str());
  }

  std::vector<Run> runs;
  for (const tb::TestCase* test : selected) {
    if (seeds.empty()) {
      runs.push_back(Run{test, test->seed, test->name, known.texts(test->name, test->name)});
      continue;
    }
    for (uint64_t seed : seeds) {
      std::string name = test->name + "/" + std::to_string(seed);
      runs.push_back(Run{test, seed, name, known.texts(name, test->name)});
    }
  }

  uint64_t cycles = 0;
  std::map<std::string, Outcome> results = run_tests(runs, jobs, verbose, cycles);

  // SUMMARY
  int passed = 0, failed = 0;
  std::vector<std::string> known_failed, known_passed, unexpected;
  for (const Run& run : runs) {
    Outcome outcome = results[run.name];
    if (outcome == Outcome::kPass) {
      ++passed;
      if (!run.known.empty()) known_passed.push_back(run.name);
    } else if (outcome == Outcome::kKnown) {
      known_failed.push_back(run.name);
    } else {
      ++failed;
      unexpected.push_back(run.name);
    }
  }
  auto join = [](const std::vector<std::string>& list) {
    std::string text;
    for (const std::string& name : list) text += (text.empty() ? "" : ", ") + name;
    return text;
  };
  std::printf("\n");
  if (!unexpected.empty()) std::printf("failed: %s\n", join(unexpected).c_str());
  if (!known_failed.empty())
    std::printf("known failures, not counted: %s\n", join(known_failed).c_str());
  if (!known_passed.empty())
    std::printf("known failures that now pass: %s\n", join(known_passed).c_str());
  if (!seeds.empty() && cycles == 0) {
    std::printf("%zu seeds for each of %zu tests, cycles not counted\n", seeds.size(),
                selected.size());
  } else if (!seeds.empty()) {
    std::printf("%zu seeds for each of %zu tests, %llu cycles in all\n", seeds.size(),
                selected.size(), static_cast<unsigned long long>(cycles));
  }
  std::printf("%d passed, %d failed", passed, failed);
  if (!known_failed.empty()) std::printf(", %zu known failures", known_failed.size());
  std::printf("\n");
  return failed ? 1 : 0;
}
