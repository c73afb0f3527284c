#pragma once

#include <algorithm>
#include <array>
#include <climits>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "fv_cluster_model.h"

namespace ctb {

// STATUS WORD FLAGS
constexpr int kFlagInputError = 10;
constexpr int kFlagTruncated = 11;
constexpr int kFlagOverfull = 12;
constexpr int kFlagDropped = 13;
constexpr int kFlagFallback = 14;
constexpr int kFlagInternal = 15;
constexpr uint16_t kUnpredictableFlags =
    1u << kFlagTruncated | 1u << kFlagDropped | 1u << kFlagInternal;

struct OutputFrame {
  std::vector<uint16_t> words;
  uint64_t first_cycle = 0;  // header word 0 taken
  uint64_t last_cycle = 0;   // trailer word 2 taken
  uint16_t status() const { return words.size() >= 2 ? words[words.size() - 2] : 0; }
  int records() const { return words.size() >= 6 ? static_cast<int>(words.size()) / 3 - 2 : 0; }
};

// Gathers the output words into frames: a header, records (bit 15 set in their first word) and a
// trailer, three words each.
class OutputParser {
 public:
  std::function<void(const OutputFrame&)> on_frame;
  std::function<void(const std::string&)> on_error;

  void reset() { words_.clear(); }
  void word(uint16_t word, uint64_t cycle);
  bool in_frame() const { return !words_.empty(); }

 private:
  std::vector<uint16_t> words_;
  uint64_t first_cycle_ = 0;
};

struct LatencyFigure {
  uint64_t samples = 0;
  int64_t worst = 0;
  int64_t total = 0;
  void add(int64_t cycles) {
    ++samples;
    total += cycles;
    worst = std::max(worst, cycles);
  }
  double mean() const { return samples ? static_cast<double>(total) / samples : 0.0; }
};

struct Tally {
  uint64_t expected = 0;  // frames of the model
  uint64_t frames_out = 0;
  uint64_t exact = 0;
  uint64_t records = 0;
  std::array<uint64_t, 16> flagged{};  // frames by status bit, bits 10 to 15
  uint64_t dropped_runs = 0;           // header-only frames of a dropped run
  uint64_t lost = 0;                   // model frames with no output frame (run overflow)
  uint64_t unflagged_differences = 0;
  uint64_t flagged_header_differences = 0;
  LatencyFigure header_latency;   // input CRC word to output header word 0
  LatencyFigure trailer_latency;  // input CRC word to output trailer word 2
  int64_t worst_trailer_margin = INT64_MIN;  // trailer latency minus 64 + 3 x records
};

// Compares each output frame with the model's frame of the same input frame, in order.
class Checker {
 public:
  using ErrorSink = std::function<void(const std::string&)>;
  explicit Checker(ErrorSink error) : error_(std::move(error)) {}

  void expect(const fvc::Frame& frame, uint64_t crc_cycle);
  void frame(const OutputFrame& frame);
  void reset();  // expected frames are dropped with the engine's events
  void finish();

  size_t outstanding() const { return expected_.size(); }
  const Tally& tally() const { return tally_; }
  void print(FILE* out) const;

  // Latency limits of the specification, for runs with an idle engine and ready high.
  bool check_latency = false;
  // Upsets may cause the internal error flag; without them it is a failure.
  bool allow_internal = false;
  // A dropped event that cannot join the waiting run is lost without a frame.
  bool allow_run_overflow = false;
  // Changes the model's frame before the comparison, for the cases the model cannot know.
  std::function<void(fvc::Frame&)> adjust;
  bool verbose = false;

 private:
  struct Expected {
    fvc::Frame frame;
    uint64_t crc_cycle = 0;
  };

  void loose(const OutputFrame& seen, const Expected& want);
  void resynchronize(const OutputFrame& seen, const Expected& want);
  void report(const std::string& text);

  ErrorSink error_;
  std::deque<Expected> expected_;
  Tally tally_;
};

std::string hex(uint16_t value);
std::string frame_text(const std::vector<uint16_t>& words);

}  // namespace ctb
