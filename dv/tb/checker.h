#pragma once

#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "fv_model.h"
#include "link_parser.h"

namespace tb {

struct LatencyFigure {
  uint64_t samples = 0;
  int64_t worst = 0;
  int64_t total = 0;
  double mean() const { return samples ? static_cast<double>(total) / samples : 0.0; }
};

struct Tally {
  uint64_t frames = 0;
  uint64_t overflow_frames = 0;
  uint64_t resent_frames = 0;
  uint64_t expected_hits = 0;
  uint64_t found_hits = 0;
  std::map<std::string, uint64_t> excused;  // missing hits by cause
  std::map<int, uint64_t> status_bits;      // frames carrying each status bit
  uint64_t flagged_frames = 0;              // frames with an upset flag
  uint64_t flagged_corruptions = 0;         // wrong header fields or hits in those frames
  uint64_t unflagged_corruptions = 0;       // wrong header fields or hits in any other frame
  std::array<LatencyFigure, 3> header_latency;  // by LINK_RATE, link idle only
  double efficiency() const {
    return expected_hits ? static_cast<double>(found_hits) / expected_hits : 1.0;
  }
};

// Compares every frame on the link with the model's expected frame of the same trigger.
class Checker {
 public:
  using ErrorSink = std::function<void(const std::string&)>;
  using CycleOfCrossing = std::function<uint64_t(int64_t)>;

  Checker(fv::Model& model, ErrorSink error, CycleOfCrossing strobe_cycle)
      : model_(model), error_(std::move(error)), strobe_cycle_(std::move(strobe_cycle)) {}

  void reset();
  void frame(const LinkFrame& link, uint64_t crossing);
  void cut(const LinkCut& cut);
  void link_reset_sent(uint64_t crossing);
  void crossing_done(uint64_t crossing);  // after the model has taken the crossing
  void finish();

  // Tests open these for the conditions that they create.
  bool allow_upset_flags = false;  // index, hit, entry error and slot mismatch
  bool allow_ec0_overflow = false;
  bool allow_dropped = true;
  bool allow_late = true;
  bool verbose = false;  // one line per frame
  void allow_expired(int64_t first_accept, int64_t last_accept);

  // sees every frame matched to its trigger, before the checks
  std::function<void(const LinkFrame&, const fv::ExpectedFrame&)> observer;

  bool outstanding() const { return !model_.expected().empty(); }
  const std::set<int>& second_hit_pixels() const { return second_hit_pixels_; }
  const Tally& tally() const { return tally_; }
  Tally& tally() { return tally_; }
  void print(FILE* out) const;

 private:
  void check_header(const LinkFrame& link, const fv::ExpectedFrame& expected);
  void check_overflow(const LinkFrame& link, const fv::ExpectedFrame& expected);
  void check_status(const LinkFrame& link, const fv::ExpectedFrame& expected, uint64_t crossing);
  void check_hits(const LinkFrame& link, const fv::ExpectedFrame& expected);
  void measure_latency(const LinkFrame& link, const fv::ExpectedFrame& expected);
  bool resync(int l1id);
  int record_l1id(const LinkFrame& link);
  void corrupt(bool flagged, const std::string& text);
  void count_lost(const fv::ExpectedFrame& expected);
  void forget(int sequence);
  std::string describe(const fv::ExpectedFrame& expected) const;
  void error(const std::string& text) { error_(text); }

  fv::Model& model_;
  ErrorSink error_;
  CycleOfCrossing strobe_cycle_;

  std::vector<uint64_t> frame_end_cycles_;  // complete frames since reset, for the pending count
  uint64_t last_frame_end_ = 0;
  std::set<int> cut_l1ids_;
  std::vector<uint64_t> link_resets_;
  std::vector<std::pair<int64_t, int64_t>> expired_allowed_;
  // Hits that may be lost second hits, by trigger sequence. They are found when the window
  // completes, while the model still holds the crossings before it.
  std::map<int, std::set<uint64_t>> second_hits_;
  int second_hits_done_ = -1;
  std::set<int> second_hit_pixels_;  // since reset

  // frames of an overflow record with the EC0-overflow flag, in a row
  int record_frames_ = 0;
  int record_restarts_ = 0;
  int record_model_l1id_ = 0;
  int record_link_l1id_ = 0;
  Tally tally_;
};

}  // namespace tb
