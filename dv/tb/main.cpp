#include <sys/mman.h>
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <cstdio>
#include <ctime>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "tests.h"
#include "verilated.h"

namespace {

constexpr const char* kKnownFailures = "dv/tb/known_failures.txt";

void usage() {
  std::printf(
      "usage: Vfv_roc_top [-v] [-j JOBS] [--scl-period CYCLES] [--known-fail NAME,...]\n"
      "                   [--known-failures FILE] [--seed N | --seeds A-B,C,...] [--targets]\n"
      "                   [all | extended | TEST...]\n"
      "With no test named the default suite runs. A known failure is run and reported but does\n"
      "not fail the run; the names come from --known-fail and from %s.\n"
      "--seed runs every selected test with seed N in place of its own, and --seeds runs it once\n"
      "for each seed listed. Such a run is named TEST/SEED, and a known failure may name either.\n"
      "tests:\n",
      kKnownFailures);
  for (const tb::TestCase& test : tb::test_cases())
    std::printf("  %-20s%s\n", test.name.c_str(), test.extended ? " (extended)" : "");
}

void add_names(const std::string& list, std::set<std::string>& names) {
  std::stringstream stream(list);
  std::string name;
  while (std::getline(stream, name, ','))
    if (!name.empty()) names.insert(name);
}

// one name a line; blank lines and lines starting with # are skipped
bool read_known(const std::string& path, bool required, std::set<std::string>& names) {
  std::ifstream file(path);
  if (!file) {
    if (required) std::printf("cannot read %s\n", path.c_str());
    return !required;
  }
  std::string line;
  while (std::getline(file, line)) {
    line.erase(0, line.find_first_not_of(" \t"));
    line.erase(line.find_last_not_of(" \t\r") + 1);
    if (!line.empty() && line[0] != '#') names.insert(line);
  }
  return true;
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
};

bool run_test(const Run& run, bool verbose, uint64_t* cycles) {
  const tb::TestCase& test = *run.test;
  std::printf("RUN  %s (seed %llu)\n", run.name.c_str(), static_cast<unsigned long long>(run.seed));
  std::fflush(stdout);
  std::clock_t started = std::clock();
  tb::Bench bench(test.name, run.seed, test.max_cycles);
  bench.checker.verbose = verbose;
  bench.upsets.verbose = verbose;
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
  std::fflush(stdout);
  return passed;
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
// cycle counts through a shared page, and the total is left at 0 if there is none.
std::map<std::string, bool> run_tests(const std::vector<Run>& selected, int jobs, bool verbose,
                                      uint64_t& total_cycles) {
  struct Child {
    const Run* run;
    FILE* output;
  };
  std::map<pid_t, Child> running;
  std::map<std::string, bool> results;
  size_t next = 0;
  size_t length = std::max<size_t>(1, selected.size()) * sizeof(uint64_t);
  void* shared = mmap(nullptr, length, PROT_READ | PROT_WRITE, MAP_SHARED | MAP_ANONYMOUS, -1, 0);
  std::vector<uint64_t> local(selected.size(), 0);
  uint64_t* cycles = shared == MAP_FAILED ? local.data() : static_cast<uint64_t*>(shared);
  std::fill(cycles, cycles + selected.size(), 0);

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
        bool passed = run_test(*run, verbose, &cycles[slot]);
        std::fflush(stdout);
        std::fflush(stderr);
        _exit(passed ? 0 : 1);
      }
      if (pid < 0) {
        if (output) std::fclose(output);
        results[run->name] = run_test(*run, verbose, &cycles[slot]);
        continue;
      }
      running[pid] = Child{run, output};
    }
    if (running.empty()) continue;

    int status = 0;
    pid_t pid = wait(&status);
    auto it = running.find(pid);
    if (it == running.end()) continue;
    copy_out(it->second.output);
    bool passed = WIFEXITED(status) && WEXITSTATUS(status) == 0;
    if (WIFSIGNALED(status))
      std::printf("FAIL %s, ended by signal %d\n", it->second.run->name.c_str(), WTERMSIG(status));
    results[it->second.run->name] = passed;
    running.erase(it);
  }
  total_cycles = 0;
  if (shared == MAP_FAILED) return results;
  for (size_t slot = 0; slot < selected.size(); ++slot) total_cycles += cycles[slot];
  munmap(shared, length);
  return results;
}

}  // namespace

int main(int argc, char** argv) {
  std::vector<std::string> names;
  std::set<std::string> known;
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
      add_names(argv[++index], known);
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
  if (!read_known(known_file, known_file_given, known)) {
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
  for (const std::string& name : known) {
    bool exists = false;
    std::string test_name = name.substr(0, name.find('/'));
    for (const tb::TestCase& test : tb::test_cases()) exists |= test.name == test_name;
    if (!exists) std::printf("known failure %s names no test\n", name.c_str());
  }

  std::vector<Run> runs;
  for (const tb::TestCase* test : selected) {
    if (seeds.empty()) {
      runs.push_back(Run{test, test->seed, test->name});
      continue;
    }
    for (uint64_t seed : seeds)
      runs.push_back(Run{test, seed, test->name + "/" + std::to_string(seed)});
  }

  uint64_t cycles = 0;
  std::map<std::string, bool> results = run_tests(runs, jobs, verbose, cycles);

  // SUMMARY
  int passed = 0, failed = 0;
  std::vector<std::string> known_failed, known_passed, unexpected;
  for (const Run& run : runs) {
    bool pass = results[run.name];
    bool is_known = known.count(run.name) > 0 || known.count(run.test->name) > 0;
    if (pass) {
      ++passed;
      if (is_known) known_passed.push_back(run.name);
    } else if (is_known) {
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
