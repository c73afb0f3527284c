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

namespace tb {

enum class UpsetKind { kRegister, kSram, kCommand, kFlopRam };
constexpr int kUpsetKinds = 4;
const char* upset_kind_name(UpsetKind kind);

// Bit flips through the public arrays of the design, found with VPI below fv_roc_top: the three
// copies (copy_r) of every triplicated register, the per-unit run flags (run_r), the reset
// synchronizer chains (chain_r) and the memory array of every SRAM model and flop RAM. Command
// words are flipped in the harness's own stimulus.
class UpsetInjector {
 public:
  struct Array {
    vpiHandle handle = nullptr;
    std::string name;    // full name of the array
    std::string module;  // definition name of the instance that holds it
    int first = 0;       // lowest index
    int words = 0;
    int width = 0;       // bits per word
  };

  struct Figures {
    std::array<uint64_t, kUpsetKinds> injected{};
    uint64_t copies_checked = 0;
    uint64_t copies_disagree = 0;
    uint64_t storm_flips = 0;
    uint64_t storm_updates = 0;  // flips in a cycle that also changed the register
  };

  using ErrorSink = std::function<void(const std::string&)>;
  using CommandFlip = std::function<void(int bit)>;

  UpsetInjector(uint64_t seed, ErrorSink error, CommandFlip flip_command);

  void find_targets();
  void keep_only(UpsetKind kind, const std::vector<std::string>& name_parts);
  void list(FILE* out) const;
  size_t count(UpsetKind kind) const;

  // one flip per interval, each at a random cycle of its interval, kinds taken in turn
  void start(const std::vector<UpsetKind>& kinds, uint64_t interval_cycles);
  void stop() { kinds_.clear(); }
  void cycle();  // after every clock edge out of reset

  const Figures& figures() const { return figures_; }
  bool verbose = false;  // one line per flip

  // DIRECTED FLIPS
  std::vector<const Array*> matching(UpsetKind kind, const std::vector<std::string>& name_parts);
  const std::vector<Array>& reset_chains() const { return reset_chains_; }
  std::vector<uint64_t> snapshot(const Array& array) const;  // words up to 64 bits
  uint64_t word(const Array& array, int index) const;
  void flip(const Array& array, int index, int bit);
  bool copies_agree(const Array& array) const;

  // One flip in each listed register in every third cycle until stopped, taking the copies and
  // bits in turn. Each flip is read back one cycle later like a random one.
  void start_storm(const std::vector<const Array*>& registers);
  void stop_storm() { storm_.clear(); }
  uint64_t storm_updates(const Array& array) const {
    auto it = storm_updates_.find(&array);
    return it == storm_updates_.end() ? 0 : it->second;
  }

 private:
  void inject(UpsetKind kind);
  void check_copies(const Array& array, int flipped_copy);
  void storm_cycle();
  std::vector<Array>* arrays(UpsetKind kind);
  std::vector<s_vpi_vecval> read(const Array& array, int index) const;
  void write(const Array& array, int index, std::vector<s_vpi_vecval> value);

  std::mt19937_64 random_;
  ErrorSink error_;
  CommandFlip flip_command_;
  std::vector<Array> registers_, srams_, flop_rams_, reset_chains_;
  std::vector<const Array*> storm_;
  struct StormCheck {
    const Array* array;
    int copy;  // flipped
    std::vector<s_vpi_vecval> value;  // of another copy before the flip
  };
  std::vector<StormCheck> storm_checks_;
  std::map<const Array*, uint64_t> storm_updates_;
  uint64_t storm_step_ = 0;
  uint64_t storm_cycle_ = 0;

  std::vector<UpsetKind> kinds_;
  size_t next_kind_ = 0;
  uint64_t interval_ = 0;
  uint64_t cycle_ = 0;
  uint64_t block_ = 0;  // first cycle of the current interval
  uint64_t due_ = 0;
  const Array* checked_ = nullptr;
  int flipped_copy_ = 0;
  bool check_due_ = false;
  Figures figures_;
};

}  // namespace tb
