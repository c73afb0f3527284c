#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "fv_frame.h"

namespace tb {

struct LinkFrame {
  fv::Frame frame;  // fields as received, hits in link order per quadrant
  std::vector<uint64_t> hit_words;  // 47-bit hit words in link order
  std::vector<uint16_t> words;      // header word 0 to trailer word 2, fill included
  uint64_t header_cycle = 0;
  uint64_t trailer_cycle = 0;
  int fill_words = 0;
  uint16_t crc_computed = 0;
  bool crc_ok = false;
};

struct LinkCut {
  uint64_t cycle = 0;
  bool header_complete = false;
  int l1id = -1;  // from header word 0
  int words = 0;
};

// Rebuilds frames from the word stream. Words after the first of a header, hit or trailer carry
// any value, so a link reset that cuts a frame there is only seen at the next position that must
// hold a marker; the sync words taken as data on the way are counted back into the burst.
class LinkParser {
 public:
  std::function<void(const LinkFrame&)> on_frame;
  std::function<void(const LinkCut&)> on_cut;
  std::function<void(const std::string&)> on_error;

  void reset();         // chip reset: drop any open frame, the start-up burst comes next
  void expect_burst(uint64_t cycle);  // a link reset was sampled in this cycle
  void word(uint16_t value, uint64_t cycle);
  void finish();        // end of a test: nothing open, no burst outstanding

  bool in_frame() const { return state_ != State::kOutside || pending_; }
  int bursts_expected() const { return static_cast<int>(resets_.size()); }

  uint64_t frames = 0;
  uint64_t cut_frames = 0;
  uint64_t fill_words = 0;
  uint64_t idle_words = 0;
  uint64_t sync_words = 0;
  uint64_t bursts = 0;
  uint64_t periodic_syncs = 0;
  int longest_idle_run = 0;

 private:
  enum class State { kOutside, kHeader, kBody, kHit, kTrailer };

  void take_word(uint16_t value, uint64_t cycle);
  void outside(uint16_t value, uint64_t cycle);
  void end_sync_run();
  void start_frame(uint16_t value, uint64_t cycle);
  void complete(uint64_t cycle);
  void deliver();
  void cut(uint64_t cycle, int positional_syncs);
  int trailing_syncs() const;
  void error(const std::string& text);

  State state_ = State::kOutside;
  int position_ = 0;
  LinkFrame current_;
  std::vector<bool> positional_;  // word taken by position rather than by marker
  bool pending_ = false;          // trailer done, CRC failed, trailing data looked like sync

  int sync_run_ = 0;
  std::vector<uint64_t> sync_cycles_;  // words of the current sync run
  uint64_t recent_cycles_[2] = {0, 0};  // the two words before the current one
  int idle_run_ = 0;
  int idle_before_sync_ = 0;
  std::deque<uint64_t> resets_;  // link resets without their burst yet, 0 for the chip reset
  bool startup_ = false;
  bool idle_run_reported_ = false;
};

}  // namespace tb
