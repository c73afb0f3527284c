#include "link_parser.h"

#include <algorithm>
#include <cstdio>

namespace tb {

namespace {

constexpr int kBurstLength = 16;
constexpr int kMaxIdleRun = 255;

std::string hex(uint16_t value) {
  char text[8];
  std::snprintf(text, sizeof text, "0x%04X", value);
  return text;
}

}  // namespace

void LinkParser::error(const std::string& text) {
  if (on_error) on_error("link: " + text);
}

void LinkParser::reset() {
  if (in_frame()) ++cut_frames;
  state_ = State::kOutside;
  pending_ = false;
  current_ = LinkFrame();
  positional_.clear();
  sync_run_ = 0;
  sync_cycles_.clear();
  idle_run_ = 0;
  idle_run_reported_ = false;
  resets_.assign(1, 0);
  startup_ = true;
}

void LinkParser::expect_burst(uint64_t cycle) { resets_.push_back(cycle); }

void LinkParser::finish() {
  if (sync_run_ > 0) end_sync_run();
  if (pending_) deliver();
  if (state_ != State::kOutside) error("frame still open at the end of the test");
  if (!resets_.empty())
    error(std::to_string(resets_.size()) + " sync burst(s) expected but not seen");
}

void LinkParser::word(uint16_t value, uint64_t cycle) {
  take_word(value, cycle);
  recent_cycles_[1] = recent_cycles_[0];
  recent_cycles_[0] = cycle;
}

void LinkParser::take_word(uint16_t value, uint64_t cycle) {
  // a completed frame with a bad CRC is held for one word to tell a cut from a CRC error
  if (pending_) {
    if (value == fv::kSyncWord) {
      cut(cycle, trailing_syncs());
      return;
    }
    deliver();
  }

  switch (state_) {
    case State::kOutside:
      outside(value, cycle);
      return;

    case State::kHeader:
    case State::kHit:
    case State::kTrailer:
      current_.words.push_back(value);
      positional_.push_back(true);
      if (++position_ < 3) return;
      if (state_ == State::kTrailer) {
        complete(cycle);
      } else {
        state_ = State::kBody;
      }
      return;

    case State::kBody:
      if (value == fv::kFillWord) {
        current_.words.push_back(value);
        positional_.push_back(false);
        ++current_.fill_words;
        ++fill_words;
      } else if (value & 0x8000) {
        current_.words.push_back(value);
        positional_.push_back(false);
        state_ = State::kHit;
        position_ = 1;
      } else if ((value >> 12) == fv::kTrailerMarker) {
        current_.words.push_back(value);
        positional_.push_back(false);
        state_ = State::kTrailer;
        position_ = 1;
      } else if (value == fv::kSyncWord) {
        cut(cycle, trailing_syncs());
      } else {
        error("word " + hex(value) + " inside frame L1ID " +
              std::to_string(current_.words[0] & 0xFFF) + " where a hit, fill or trailer belongs");
        ++cut_frames;
        state_ = State::kOutside;
        outside(value, cycle);
      }
      return;
  }
}

int LinkParser::trailing_syncs() const {
  int count = 0;
  for (size_t index = current_.words.size(); index > 0 && count < 2; --index) {
    if (!positional_[index - 1] || current_.words[index - 1] != fv::kSyncWord) break;
    ++count;
  }
  return count;
}

void LinkParser::cut(uint64_t cycle, int positional_syncs) {
  LinkCut info;
  info.cycle = cycle;
  info.l1id = current_.words.empty() ? -1 : current_.words[0] & 0xFFF;
  info.header_complete = current_.words.size() >= 3;
  info.words = static_cast<int>(current_.words.size());
  ++cut_frames;
  if (on_cut) on_cut(info);

  state_ = State::kOutside;
  pending_ = false;
  current_ = LinkFrame();
  positional_.clear();
  idle_before_sync_ = 0;
  idle_run_ = 0;
  sync_run_ = positional_syncs + 1;
  sync_cycles_.clear();
  for (int index = positional_syncs; index > 0; --index)
    sync_cycles_.push_back(recent_cycles_[index - 1]);
  sync_cycles_.push_back(cycle);
}

void LinkParser::outside(uint16_t value, uint64_t cycle) {
  if (value == fv::kSyncWord) {
    if (sync_run_ == 0) {
      idle_before_sync_ = idle_run_;
      sync_cycles_.clear();
    }
    ++sync_run_;
    sync_cycles_.push_back(cycle);
    idle_run_ = 0;
    idle_run_reported_ = false;
    return;
  }
  if (sync_run_ > 0) end_sync_run();

  if (value == fv::kIdleWord) {
    if (startup_) {
      error("idle word before the sync burst that follows reset");
      startup_ = false;
    }
    ++idle_words;
    ++idle_run_;
    longest_idle_run = std::max(longest_idle_run, idle_run_);
    if (idle_run_ > kMaxIdleRun && !idle_run_reported_) {
      error("more than 255 idle words in a row");
      idle_run_reported_ = true;
    }
    return;
  }
  idle_run_ = 0;
  idle_run_reported_ = false;

  if ((value >> 12) == fv::kHeaderMarker) {
    if (startup_) {
      error("frame before the sync burst that follows reset");
      startup_ = false;
    }
    start_frame(value, cycle);
    return;
  }
  error("word " + hex(value) + " between frames");
}

void LinkParser::end_sync_run() {
  int length = sync_run_;
  sync_run_ = 0;
  sync_words += length;
  bool burst = length >= 2 || startup_;
  startup_ = false;

  if (!burst) {
    ++periodic_syncs;
    return;
  }
  // A periodic sync may fall just before a burst.
  size_t first = 0;
  if (idle_before_sync_ == kMaxIdleRun && length == kBurstLength + 1) {
    length = kBurstLength;
    first = 1;
  }
  uint64_t start = sync_cycles_.size() > first ? sync_cycles_[first] : 0;

  // A link reset sampled before the first sync word of a burst is absorbed by it. One sampled
  // later restarts the burst, so 16 sync words follow it, or else it falls after the burst and
  // waits for the next one.
  int covered = 0;
  std::deque<uint64_t> waiting;
  for (uint64_t reset : resets_) {
    int after = 0;
    for (uint64_t cycle : sync_cycles_) after += cycle > reset;
    if (reset < start || after >= kBurstLength)
      ++covered;
    else
      waiting.push_back(reset);
  }
  bool caused = !resets_.empty() && resets_.front() < start;
  resets_.swap(waiting);
  if (!caused) {
    error("sync burst of " + std::to_string(length) + " words without reset or link reset");
    return;
  }
  if (length < kBurstLength || (length > kBurstLength && covered < 2) ||
      length > kBurstLength * covered) {
    error("sync burst of " + std::to_string(length) + " words, " + std::to_string(covered) +
          " link reset(s) before it or in it");
  }
  ++bursts;
}

void LinkParser::start_frame(uint16_t value, uint64_t cycle) {
  current_ = LinkFrame();
  positional_.clear();
  current_.header_cycle = cycle;
  current_.words.push_back(value);
  positional_.push_back(false);
  state_ = State::kHeader;
  position_ = 1;
}

void LinkParser::complete(uint64_t cycle) {
  current_.trailer_cycle = cycle;
  state_ = State::kOutside;

  // CRC over every word taken by marker or position, fill left out, trailer word 2 last
  uint16_t crc = fv::kCrcInit;
  for (size_t index = 0; index + 1 < current_.words.size(); ++index)
    if (positional_[index] || current_.words[index] != fv::kFillWord)
      crc = fv::crc16_update(crc, current_.words[index]);
  current_.crc_computed = crc;
  current_.crc_ok = crc == current_.words.back();

  if (!current_.crc_ok && trailing_syncs() > 0) {
    pending_ = true;
    return;
  }
  deliver();
}

void LinkParser::deliver() {
  pending_ = false;
  LinkFrame& frame = current_;
  const std::vector<uint16_t>& words = frame.words;

  frame.frame.l1id = words[0] & 0xFFF;
  frame.frame.bcid = words[1] >> 4;
  frame.frame.trigger_type = (words[1] >> 2) & 0x3;
  frame.frame.overflow = (words[1] & 0x2) != 0;
  frame.frame.tag = words[2] >> 6;
  frame.frame.before = (words[2] >> 3) & 0x7;
  frame.frame.after = words[2] & 0x7;
  if (words[1] & 0x1) error("header word 1 bit 0 set in frame L1ID " + std::to_string(frame.frame.l1id));

  for (size_t index = 3; index + 3 <= words.size(); ++index) {
    if (positional_[index] || !(words[index] & 0x8000)) continue;
    uint64_t packed = (static_cast<uint64_t>(words[index] & 0x7FFF) << 32) |
                      (static_cast<uint64_t>(words[index + 1]) << 16) | words[index + 2];
    frame.hit_words.push_back(packed);
    fv::Hit hit = fv::unpack_hit(packed);
    frame.frame.hits[fv::column_quadrant(hit.column)].push_back(hit);
  }
  size_t trailer = words.size() - 3;
  frame.frame.hit_count = words[trailer] & 0xFFF;
  frame.frame.status = words[trailer + 1];
  frame.frame.crc = words[trailer + 2];

  ++frames;
  if (on_frame) on_frame(frame);
  current_ = LinkFrame();
  positional_.clear();
}

}  // namespace tb
