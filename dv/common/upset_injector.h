#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "vpi_user.h"

namespace common {

enum class UpsetKind { kRegister, kSram, kFlopRam, kCam, kBoundary, kResetChain, kCommand, kInput };
constexpr int kUpsetKinds = 8;
const char* upset_kind_name(UpsetKind kind);

// Where a top keeps its test-access arrays. A register array holds the copies of one
// triplicated register, which must agree again one cycle after a flip. The stimulus kind is a
// word that the harness flips on its way into the design.
struct UpsetTargets {
  struct Rule {
    UpsetKind kind;
    std::string array;   // name of the test-access array
    std::string module;  // part of the holding module's name, empty for any
  };

  std::string scope;        // the top's scope as VPI names it
  std::vector<Rule> rules;  // the first matching rule gives the kind
  UpsetKind stimulus = UpsetKind::kCommand;
  int stimulus_bits = 8;
  bool sorted = false;  // arrays by full name, otherwise in the simulator's order
};

// Bit flips through the test-access arrays below the top, found with VPI.
class UpsetInjector {
 public:
  struct Array {
    vpiHandle handle = nullptr;
    std::string name;    // full name of the array
    std::string module;  // definition name of the instance that holds it
    int first = 0;       // lowest index
    int words = 0;
    int width = 0;  // bits per word
  };

  struct Figures {
    std::array<uint64_t, kUpsetKinds> injected{};
    uint64_t copies_checked = 0;
    uint64_t copies_disagree = 0;
    uint64_t storm_flips = 0;
    uint64_t storm_updates = 0;  // flips in a cycle that also changed the register
  };

  using ErrorSink = std::function<void(const std::string&)>;
  using StimulusFlip = std::function<void(int bit)>;

  UpsetInjector(UpsetTargets targets, uint64_t seed, ErrorSink error, StimulusFlip flip_stimulus);

  void find_targets();
  const std::vector<Array>& arrays(UpsetKind kind) const;
  size_t count(UpsetKind kind) const;  // arrays, or 1 for the stimulus
  void keep_only(UpsetKind kind, const std::vector<std::string>& name_parts);
  void list(FILE* out) const;

  // one flip per interval, each at a random cycle of its interval, kinds taken in turn
  void start(const std::vector<UpsetKind>& kinds, uint64_t interval_cycles);
  void stop() { kinds_.clear(); }
  void cycle();  // after every clock edge out of reset

  const Figures& figures() const { return figures_; }
  bool verbose = false;  // one line per flip

  // DIRECTED FLIPS
  std::vector<const Array*> matching(UpsetKind kind,
                                     const std::vector<std::string>& name_parts) const;
  std::vector<uint64_t> snapshot(const Array& array) const;  // words up to 64 bits
  uint64_t word(const Array& array, int index) const;        // low 64 bits
  void flip(const Array& array, int index, int bit);
  bool copies_agree(const Array& array) const;
  int disagreeing_registers() const;  // registers whose copies differ now

  // One flip in each listed register in every third cycle until stopped, taking the copies and
  // bits in turn. Each flip is read back one cycle later like a random one.
  void start_storm(const std::vector<const Array*>& registers);
  void stop_storm() { storm_.clear(); }
  uint64_t storm_updates(const Array& array) const {
    auto found = storm_updates_.find(&array);
    return found == storm_updates_.end() ? 0 : found->second;
  }

 private:
  const UpsetTargets::Rule* rule(const std::string& array, const std::string& module) const;
  void inject(UpsetKind kind);
  void check_copies(const Array& array, int flipped_copy);
  void storm_cycle();
  std::vector<s_vpi_vecval> read(const Array& array, int index) const;

  UpsetTargets targets_;
  std::mt19937_64 random_;
  ErrorSink error_;
  StimulusFlip flip_stimulus_;
  std::array<std::vector<Array>, kUpsetKinds> arrays_;

  // STORM
  struct StormCheck {
    const Array* array;
    int copy;                         // flipped
    std::vector<s_vpi_vecval> value;  // of another copy before the flip
  };
  std::vector<const Array*> storm_;
  std::vector<StormCheck> storm_checks_;
  std::map<const Array*, uint64_t> storm_updates_;
  uint64_t storm_step_ = 0;
  uint64_t storm_cycle_ = 0;

  // RANDOM FLIPS
  std::vector<UpsetKind> kinds_;
  size_t next_kind_ = 0;
  uint64_t interval_ = 0;
  uint64_t cycle_ = 0;
  uint64_t block_ = 0;  // first cycle of the current interval
  uint64_t due_ = 0;
  const Array* checked_ = nullptr;
  int flipped_copy_ = 0;
  Figures figures_;
};

}  // namespace common
