#pragma once

#include <cstdint>
#include <cstdio>
#include <fstream>
#include <map>
#include <string>
#include <utility>
#include <vector>

namespace common {

// The known failures of a top-level suite. Each entry gives a run (TEST, or TEST/SEED for one
// run of a seed sweep) and a part of the text of an error that the run is expected to report.
class KnownFailures {
 public:
  // one entry a line, the name and then the text after blanks; # starts a comment line
  bool add(const std::string& line, std::string* problem) {
    std::string entry = trim(line);
    if (entry.empty() || entry[0] == '#') return true;
    size_t blank = entry.find_first_of(" \t");
    std::string name = entry.substr(0, blank);
    std::string text = blank == std::string::npos ? "" : trim(entry.substr(blank));
    if (text.empty()) {
      *problem = "known failure " + name + " gives no error text";
      return false;
    }
    texts_[name].push_back(text);
    return true;
  }

  bool read(const std::string& path, bool required) {
    std::ifstream file(path);
    if (!file) {
      if (required) std::printf("cannot read %s\n", path.c_str());
      return !required;
    }
    std::string line, problem;
    for (int number = 1; std::getline(file, line); ++number) {
      if (add(line, &problem)) continue;
      std::printf("%s line %d: %s\n", path.c_str(), number, problem.c_str());
      return false;
    }
    return true;
  }

  std::vector<std::string> names() const {
    std::vector<std::string> names;
    for (const auto& entry : texts_) names.push_back(entry.first);
    return names;
  }

  // the entries of the run's own name and of its test's name
  std::vector<std::string> texts(const std::string& run, const std::string& test) const {
    std::vector<std::string> texts;
    for (const std::string& name : {run, test}) {
      auto entry = texts_.find(name);
      if (entry != texts_.end())
        texts.insert(texts.end(), entry->second.begin(), entry->second.end());
      if (run == test) break;
    }
    return texts;
  }

 private:
  static std::string trim(const std::string& text) {
    size_t first = text.find_first_not_of(" \t\r");
    if (first == std::string::npos) return "";
    return text.substr(first, text.find_last_not_of(" \t\r") - first + 1);
  }

  std::map<std::string, std::vector<std::string>> texts_;
};

// Sorts the errors of one run into those that its known-failure entries name and the rest.
class ErrorSorter {
 public:
  explicit ErrorSorter(std::vector<std::string> texts)
      : texts_(std::move(texts)), seen_(texts_.size(), 0) {}

  void error(const std::string& text) {
    ++errors_;
    bool named = false;
    for (size_t index = 0; index < texts_.size(); ++index) {
      if (text.find(texts_[index]) == std::string::npos) continue;
      ++seen_[index];
      named = true;
    }
    if (named) return;
    if (!others_) first_other_ = text;
    ++others_;
  }

  // the run failed, and on exactly the errors its entries name
  bool known() const { return errors_ > 0 && others_ == 0 && !texts_.empty(); }

  void print(FILE* out) const {
    if (texts_.empty() || !errors_) return;
    if (others_)
      std::fprintf(out, "  errors that no known failure names: %llu, the first: %s\n",
                   static_cast<unsigned long long>(others_), first_other_.c_str());
    for (size_t index = 0; index < texts_.size(); ++index)
      if (!seen_[index])
        std::fprintf(out, "  known failure not seen: %s\n", texts_[index].c_str());
  }

 private:
  std::vector<std::string> texts_;
  std::vector<uint64_t> seen_;
  uint64_t errors_ = 0;
  uint64_t others_ = 0;
  std::string first_other_;
};

}  // namespace common
