#include <sys/mman.h>
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <ctime>
#include <map>
#include <string>
#include <vector>

#include "known_failures.h"
#include "tests.h"
#include "verilated.h"

namespace {

constexpr const char* kKnownFailures = "dv/cluster/tb/known_failures.txt";

void usage() {
  std::printf(
      "usage: Vfv_cluster_top [-v] [-j JOBS] [--seed N] [--known-failures FILE] [--targets]\n"
      "                       [all | extended | TEST...]\n"
      "With no test named the default suite runs. Each line of %s names a\n"
      "known failure, then gives a part of the text of an error it reports. A known failure does\n"
      "not fail the suite when every error it reports contains the text of one of its lines.\n"
      "tests:\n",
      kKnownFailures);
  for (const ctb::TestCase& test : ctb::test_cases())
    std::printf("  %-24s%s\n", test.name.c_str(), test.extended ? " (extended)" : "");
}

enum class Outcome : int32_t { kNone, kPass, kFail, kKnown };

Outcome run_test(const ctb::TestCase& test, uint64_t seed, bool verbose,
                 const std::vector<std::string>& known) {
  std::printf("RUN  %s (seed %llu)\n", test.name.c_str(), static_cast<unsigned long long>(seed));
  std::fflush(stdout);
  std::clock_t started = std::clock();
  common::ErrorSorter sorter(known);
  ctb::Bench bench(test.name, seed, test.max_cycles);
  bench.checker.verbose = verbose;
  bench.upsets.verbose = verbose;
  bench.on_error = [&sorter](const std::string& text) { sorter.error(text); };
  try {
    test.body(bench);
  } catch (const ctb::TestAbort& abort) {
    std::printf("  %s ended early: %s\n", test.name.c_str(), abort.what());
  }
  bench.print_summary();
  bool passed = bench.errors() == 0;
  double cpu = static_cast<double>(std::clock() - started) / CLOCKS_PER_SEC;
  std::printf("%s %s, %d errors, %llu cycles, %.1f s (%.1f s CPU)\n", passed ? "PASS" : "FAIL",
              test.name.c_str(), bench.errors(), static_cast<unsigned long long>(bench.cycle()),
              bench.seconds(), cpu);
  sorter.print(stdout);
  std::fflush(stdout);
  if (passed) return Outcome::kPass;
  return sorter.known() ? Outcome::kKnown : Outcome::kFail;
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

// Each test runs in a child process, up to JOBS at once, and its output is shown when it ends.
// A child leaves its outcome in a shared page, and a known failure is taken only from a child
// that exited with status 1 after writing it, so a crash, an exit from inside the simulator or
// a lost page fails the run.
std::map<std::string, Outcome> run_tests(const std::vector<const ctb::TestCase*>& selected,
                                         int jobs, bool verbose, const uint64_t* seed,
                                         const common::KnownFailures& known) {
  struct Child {
    const ctb::TestCase* test;
    FILE* output;
    size_t slot;
  };
  std::map<pid_t, Child> running;
  std::map<std::string, Outcome> results;
  size_t next = 0;
  size_t length = std::max<size_t>(1, selected.size()) * sizeof(Outcome);
  void* shared = mmap(nullptr, length, PROT_READ | PROT_WRITE, MAP_SHARED | MAP_ANONYMOUS, -1, 0);
  std::vector<Outcome> local(selected.size());
  Outcome* outcomes = shared == MAP_FAILED ? local.data() : static_cast<Outcome*>(shared);
  std::fill(outcomes, outcomes + selected.size(), Outcome::kNone);

  while (next < selected.size() || !running.empty()) {
    while (next < selected.size() && static_cast<int>(running.size()) < jobs) {
      size_t slot = next++;
      const ctb::TestCase* test = selected[slot];
      uint64_t test_seed = seed ? *seed : test->seed;
      std::vector<std::string> texts = known.texts(test->name, test->name);
      FILE* output = std::tmpfile();
      std::fflush(stdout);
      pid_t pid = output ? fork() : -1;
      if (pid == 0) {
        dup2(fileno(output), STDOUT_FILENO);
        dup2(fileno(output), STDERR_FILENO);
        Outcome outcome = run_test(*test, test_seed, verbose, texts);
        outcomes[slot] = outcome;
        std::fflush(stdout);
        std::fflush(stderr);
        _exit(outcome == Outcome::kPass ? 0 : 1);
      }
      if (pid < 0) {
        if (output) std::fclose(output);
        results[test->name] = run_test(*test, test_seed, verbose, texts);
        continue;
      }
      running[pid] = Child{test, output, slot};
    }
    if (running.empty()) continue;
    int status = 0;
    pid_t pid = wait(&status);
    auto it = running.find(pid);
    if (it == running.end()) continue;
    copy_out(it->second.output);
    if (WIFSIGNALED(status))
      std::printf("FAIL %s, ended by signal %d\n", it->second.test->name.c_str(), WTERMSIG(status));
    bool exited = WIFEXITED(status);
    Outcome outcome = Outcome::kFail;
    if (exited && WEXITSTATUS(status) == 0)
      outcome = Outcome::kPass;
    else if (exited && WEXITSTATUS(status) == 1 && outcomes[it->second.slot] == Outcome::kKnown)
      outcome = Outcome::kKnown;
    results[it->second.test->name] = outcome;
    running.erase(it);
  }
  if (shared != MAP_FAILED) munmap(shared, length);
  return results;
}

std::string join(const std::vector<std::string>& names) {
  std::string text;
  for (const std::string& name : names) text += (text.empty() ? "" : ", ") + name;
  return text;
}

}  // namespace

int main(int argc, char** argv) {
  std::vector<std::string> names;
  common::KnownFailures known;
  std::string known_file = kKnownFailures;
  bool known_file_given = false;
  bool verbose = false;
  bool targets = false;
  int jobs = 1;
  uint64_t seed = 0;
  bool seed_given = false;
  for (int index = 1; index < argc; ++index) {
    std::string argument = argv[index];
    bool has_value = index + 1 < argc;
    if (argument[0] == '+') continue;  // simulator options
    if (argument == "-v") {
      verbose = true;
    } else if (argument == "-j" && has_value) {
      jobs = std::max(1, std::atoi(argv[++index]));
    } else if (argument == "--known-failures" && has_value) {
      known_file = argv[++index];
      known_file_given = true;
    } else if (argument == "--seed" && has_value) {
      seed = std::strtoull(argv[++index], nullptr, 10);
      seed_given = true;
    } else if (argument == "--targets") {
      targets = true;
    } else if (argument == "-h" || argument == "--help" || argument == "list") {
      usage();
      return 0;
    } else {
      names.push_back(argument);
    }
  }
  if (targets) {
    ctb::Bench bench("targets", 1, 1000);
    bench.upsets.list(stdout);
    return 0;
  }
  if (!known.read(known_file, known_file_given)) {
    std::printf("0 passed, 1 failed\n");
    return 1;
  }
  if (names.empty()) names.push_back("default");

  std::vector<const ctb::TestCase*> selected;
  for (const std::string& name : names) {
    bool found = false;
    for (const ctb::TestCase& test : ctb::test_cases()) {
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
    for (const ctb::TestCase& test : ctb::test_cases()) exists |= test.name == name;
    if (!exists) std::printf("known failure %s names no test\n", name.c_str());
  }

  std::map<std::string, Outcome> results =
      run_tests(selected, jobs, verbose, seed_given ? &seed : nullptr, known);

  // SUMMARY
  int passed = 0, failed = 0;
  std::vector<std::string> known_failed, known_passed, unexpected;
  for (const ctb::TestCase* test : selected) {
    Outcome outcome = results[test->name];
    if (outcome == Outcome::kPass) {
      ++passed;
      if (!known.texts(test->name, test->name).empty()) known_passed.push_back(test->name);
    } else if (outcome == Outcome::kKnown) {
      known_failed.push_back(test->name);
    } else {
      ++failed;
      unexpected.push_back(test->name);
    }
  }
  std::printf("\n");
  if (!unexpected.empty()) std::printf("failed: %s\n", join(unexpected).c_str());
  if (!known_failed.empty())
    std::printf("known failures, not counted: %s\n", join(known_failed).c_str());
  if (!known_passed.empty())
    std::printf("known failures that now pass: %s\n", join(known_passed).c_str());
  std::printf("%d passed, %d failed", passed, failed);
  if (!known_failed.empty()) std::printf(", %zu known failures", known_failed.size());
  std::printf("\n");
  return failed ? 1 : 0;
}
