#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "vpi_user.h"

namespace ctb {

enum class UpsetKind { kRegister, kSram, kCam, kBoundary, kInput };
constexpr int kUpsetKinds = 5;
const char* upset_kind_name(UpsetKind kind);

// Bit flips through the test-access arrays below fv_cluster_top, found with VPI: copy_r (the
// copies of each triplicated register), memory (each SRAM model), cam_entry_r (CAM entries) and
// boundary_slot_r (event list entries). Input words are flipped in the link encoder.
class UpsetInjector {
 public:
  struct Array {
    vpiHandle handle = nullptr;
    std::string name;
    int first = 0;
    int words = 0;
    int width = 0;
  };

  using ErrorSink = std::function<void(const std::string&)>;
  using InputFlip = std::function<void(int bit)>;

  UpsetInjector(uint64_t seed, ErrorSink error, InputFlip flip_input);

  void find_targets();
  const std::vector<Array>& arrays(UpsetKind kind) const;
  void list(FILE* out) const;

  // one flip per interval at a random cycle of it, the kinds in turn
  void start(const std::vector<UpsetKind>& kinds, uint64_t interval_cycles);
  void stop() { kinds_.clear(); }
  void cycle();  // after every clock edge out of reset

  // DIRECTED FLIPS
  uint64_t word(const Array& array, int index) const;  // low 64 bits
  void flip(const Array& array, int index, int bit);
  bool copies_agree(const Array& array) const;
  int disagreeing_registers() const;  // registers whose copies differ now

  std::array<uint64_t, kUpsetKinds> injected{};
  uint64_t copies_checked = 0;
  bool verbose = false;

 private:
  void inject(UpsetKind kind);
  std::vector<s_vpi_vecval> read(const Array& array, int index) const;

  std::mt19937_64 random_;
  ErrorSink error_;
  InputFlip flip_input_;
  std::array<std::vector<Array>, kUpsetKinds> arrays_;
  std::vector<UpsetKind> kinds_;
  size_t next_kind_ = 0;
  uint64_t interval_ = 0;
  uint64_t cycle_ = 0;
  uint64_t block_ = 0;
  uint64_t due_ = 0;
  const Array* checked_ = nullptr;
  int flipped_copy_ = 0;
};

}  // namespace ctb
