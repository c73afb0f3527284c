#include "link.h"

#include <algorithm>
#include <set>
#include <utility>

namespace ctb {

constexpr uint16_t kCrcPolynomial = 0x1021;
constexpr uint16_t kCrcInitial = 0xFFFF;

uint16_t crc16_step(uint16_t crc, uint16_t word) {
  for (int bit = 15; bit >= 0; --bit) {
    bool feedback = ((crc >> 15) & 1) ^ ((word >> bit) & 1);
    crc = static_cast<uint16_t>(crc << 1);
    if (feedback) crc ^= kCrcPolynomial;
  }
  return crc;
}

uint16_t crc16(const std::vector<uint16_t>& words, size_t count) {
  uint16_t crc = kCrcInitial;
  for (size_t index = 0; index < count && index < words.size(); ++index)
    crc = crc16_step(crc, words[index]);
  return crc;
}

void Hit::words(uint16_t out[kItemWords]) const {
  uint64_t bits = static_cast<uint64_t>(column & 0xF) << 43 |
                  static_cast<uint64_t>(row & 0xF) << 39 |
                  static_cast<uint64_t>(toa & 0x3FF) << 29 |
                  static_cast<uint64_t>(tot & 0x1FF) << 20 |
                  static_cast<uint64_t>(cal & 0x3FF) << 10 | static_cast<uint64_t>(tag & 0x3FF);
  out[0] = static_cast<uint16_t>(kHitMark | ((bits >> 32) & 0x7FFF));
  out[1] = static_cast<uint16_t>(bits >> 16);
  out[2] = static_cast<uint16_t>(bits);
}

std::vector<uint16_t> InputFrame::words() const {
  std::vector<uint16_t> words;
  words.push_back(static_cast<uint16_t>(kHeaderMark | (l1id & 0xFFF)));
  words.push_back(static_cast<uint16_t>((bcid & 0xFFF) << 4 | (trigger_type & 3) << 2 |
                                        (overflow ? 2 : 0)));
  words.push_back(static_cast<uint16_t>((tag & 0x3FF) << 6 | (before & 7) << 3 | (after & 7)));
  for (const Hit& hit : hits) {
    uint16_t hit_words[kItemWords];
    hit.words(hit_words);
    words.insert(words.end(), hit_words, hit_words + kItemWords);
  }
  int count = static_cast<int>(hits.size()) + count_error;
  words.push_back(static_cast<uint16_t>(kTrailerMark | (count & 0xFFF)));
  words.push_back(status);
  words.push_back(static_cast<uint16_t>(crc16(words, words.size()) ^ crc_error));
  return words;
}

InputFrame InputFrame::resend() const {
  InputFrame frame = *this;
  frame.hits.clear();
  frame.status = static_cast<uint16_t>(status | kStatusLinkReset);
  frame.count_error = 0;
  frame.crc_error = 0;
  return frame;
}

// ENCODER

void LinkEncoder::start(int syncs) {
  queue_.clear();
  frames_.clear();
  in_frame_ = false;
  cut_at_ = -1;
  idle_debt_ = 0;
  idles_since_sync_ = 0;
  flips_.clear();
  queue_sync_burst(false, syncs);
}

void LinkEncoder::queue_sync_burst(bool front, int syncs) {
  for (int index = 0; index < syncs; ++index) {
    Item item;
    item.slot.word = kSyncWord;
    if (front)
      queue_.push_front(item);
    else
      queue_.push_back(item);
  }
}

void LinkEncoder::queue_frame(const InputFrame& frame, bool front) {
  int64_t key = next_key_++;
  frames_[key] = frame;
  std::vector<uint16_t> words = frame.words();
  std::vector<Item> items;
  for (size_t index = 0; index < words.size(); ++index) {
    Item item;
    item.slot.word = words[index];
    item.slot.frame_word = true;
    item.slot.crc_word = index + 1 == words.size();
    item.frame = index == 0 ? key : -1;
    items.push_back(item);
  }
  if (front)
    queue_.insert(queue_.begin(), items.begin(), items.end());
  else
    queue_.insert(queue_.end(), items.begin(), items.end());
}

void LinkEncoder::send(const InputFrame& frame) { queue_frame(frame, false); }

void LinkEncoder::send_words(const std::vector<uint16_t>& words, bool frame_words) {
  for (uint16_t word : words) {
    Item item;
    item.slot.word = word;
    item.slot.frame_word = frame_words;
    queue_.push_back(item);
  }
}

void LinkEncoder::idle(int words) {
  for (int index = 0; index < words; ++index) {
    Item item;
    item.slot.word = kIdleWord;
    queue_.push_back(item);
  }
}

// The rest of the frame in flight is dropped, the burst follows at once and the frame is
// resent after it. Outside a frame the burst starts, or starts again.
void LinkEncoder::link_reset() {
  ++link_resets_;
  if (in_frame_) {
    while (!queue_.empty() && queue_.front().slot.frame_word && queue_.front().frame < 0)
      queue_.pop_front();
    in_frame_ = false;
    queue_frame(current_.resend(), true);
    queue_sync_burst(true);
    return;
  }
  while (!queue_.empty() && queue_.front().slot.word == kSyncWord &&
         !queue_.front().slot.frame_word)
    queue_.pop_front();
  queue_sync_burst(true);
}

LinkSlot LinkEncoder::between_frames() {
  LinkSlot slot;
  if (idles_since_sync_ >= kIdlesBetweenSyncs) {
    slot.word = kSyncWord;
    idles_since_sync_ = 0;
  } else {
    slot.word = kIdleWord;
    ++idles_since_sync_;
  }
  return slot;
}

bool LinkEncoder::next(uint16_t* word, LinkSlot* slot) {
  bool valid = cycle_++ % static_cast<uint64_t>(spacing_) == 0;
  // words without valid are random and must be ignored
  if (!valid) {
    held_ = static_cast<uint16_t>(random_());
    *word = held_;
    *slot = LinkSlot{};
    return false;
  }

  // a cut planned for this frame, or a link reset just after it
  if (in_frame_ && cut_at_ >= 0 && current_sent_ >= cut_at_) {
    cut_at_ = -1;
    link_reset();
  } else if (cut_after_frame_) {
    cut_after_frame_ = false;
    link_reset();
  }

  LinkSlot out;
  bool inside_item = in_frame_ && current_sent_ % kItemWords != 0;
  bool fill_allowed = in_frame_ && !inside_item && current_sent_ >= kItemWords &&
                      current_sent_ <= current_length_ - kItemWords;
  bool header_next = !in_frame_ && !queue_.empty() && queue_.front().frame >= 0;
  bool hit_next = fill_allowed && !queue_.empty() && (queue_.front().slot.word & kHitMark);
  bool hold = quiet_ && (header_next || hit_next);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  if (fill_allowed && (hold || (fill_probability_ > 0.0 && uniform(random_) < fill_probability_))) {
    out.word = kFillWord;
    out.frame_word = true;
    ++fill_words_;
  } else if (hold) {
    out = between_frames();
  } else if (!queue_.empty() && (queue_.front().slot.frame_word || in_frame_ ||
                                 queue_.front().slot.word != kIdleWord)) {
    Item item = queue_.front();
    queue_.pop_front();
    out = item.slot;
    if (item.frame >= 0) {
      current_ = frames_[item.frame];
      frames_.erase(item.frame);
      current_length_ = static_cast<int>(current_.words().size());
      current_sent_ = 0;
      in_frame_ = true;
    }
    if (in_frame_) ++current_sent_;
    if (out.crc_word) {
      in_frame_ = false;
      ++frames_sent_;
      if (cut_at_ >= 0) {
        cut_at_ = -1;
        cut_after_frame_ = true;
      }
    }
    if (out.word == kSyncWord && !out.frame_word) idles_since_sync_ = 0;
  } else if (!queue_.empty()) {
    queue_.pop_front();  // a planned idle word
    out = between_frames();
  } else {
    out = between_frames();
  }

  if (!flips_.empty()) {
    out.word ^= static_cast<uint16_t>(1u << flips_.front());
    flips_.pop_front();
    ++flipped_;
  }
  ++words_sent_;
  held_ = out.word;
  *word = out.word;
  *slot = out;
  return true;
}

// HIT GENERATORS

Hit HitGenerator::hit(const InputFrame& frame, int column, int row, int offset) {
  Hit hit;
  hit.column = column;
  hit.row = row;
  hit.toa = draw(100, 900);
  hit.tot = draw(20, kTotMax);
  hit.cal = draw(120, 400);
  hit.tag = frame.tag_of(offset);
  return hit;
}

InputFrame HitGenerator::frame(int l1id, int bcid, int tag, const TrafficSetup& setup) {
  InputFrame frame;
  frame.l1id = l1id & 0xFFF;
  frame.bcid = bcid & 0xFFF;
  frame.tag = tag & 0x3FF;
  frame.before = setup.before;
  frame.after = setup.after;
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  std::set<std::pair<int, int>> taken;  // pixel and offset

  auto add = [&](Hit hit, int offset) {
    if (!taken.insert({hit.pixel(), offset}).second) return false;
    if (uniform(random_) < setup.cal_outside)
      hit.cal = random_() % 2 ? draw(0, 15) : draw(setup.cal_high + 1, kCalMax);
    else
      hit.cal = draw(setup.cal_low, setup.cal_high);
    frame.hits.push_back(hit);
    return true;
  };

  int window = setup.before + setup.after + 1;
  for (int offset = 0; offset < window; ++offset) {
    for (int pixel = 0; pixel < kPixels; ++pixel) {
      if (uniform(random_) >= setup.occupancy) continue;
      Hit seed = hit(frame, pixel / kRows, pixel % kRows, offset);
      if (!add(seed, offset)) continue;
      if (uniform(random_) >= setup.cluster_fraction) continue;

      // charge sharing: one to three neighbours, TOT falling off, TOA close to the seed's
      int neighbours = draw(1, 3);
      for (int index = 0; index < neighbours; ++index) {
        int column = seed.column + draw(-1, 1);
        int row = seed.row + draw(-1, 1);
        if (column < 0 || column >= kColumns || row < 0 || row >= kRows) continue;
        Hit shared = seed;
        shared.column = column;
        shared.row = row;
        shared.tot = std::max(1, seed.tot * draw(15, 70) / 100);
        shared.toa = std::clamp(seed.toa + draw(-14, 14), 0, kToaMax);
        add(shared, offset);
      }
    }
  }
  order_by_quadrant(frame);
  return frame;
}

void HitGenerator::add_cluster(InputFrame& frame, int column, int row, int offset, int size) {
  Hit seed = hit(frame, column, row, offset);
  seed.tot = draw(300, kTotMax);
  frame.hits.push_back(seed);
  int added = 1;
  for (int dc = -1; dc <= 1 && added < size; ++dc)
    for (int dr = -1; dr <= 1 && added < size; ++dr) {
      if (dc == 0 && dr == 0) continue;
      int c = column + dc, r = row + dr;
      if (c < 0 || c >= kColumns || r < 0 || r >= kRows) continue;
      Hit shared = seed;
      shared.column = c;
      shared.row = r;
      shared.tot = std::max(1, seed.tot * draw(10, 80) / 100);
      shared.toa = std::clamp(seed.toa + draw(-5, 5), 0, kToaMax);
      shared.cal = draw(120, 400);
      frame.hits.push_back(shared);
      ++added;
    }
}

void HitGenerator::add_isolated(InputFrame& frame, int count, int offset) {
  // even columns and rows never touch; other offsets give more room
  std::vector<std::pair<int, int>> places;
  int window = frame.before + frame.after + 1;
  for (int shift = 0; shift < window; ++shift)
    for (int column = 0; column < kColumns; column += 2)
      for (int row = 0; row < kRows; row += 2)
        places.push_back({column * kRows + row, (offset + shift) % window});
  std::shuffle(places.begin(), places.end(), random_);
  for (int index = 0; index < count && index < static_cast<int>(places.size()); ++index) {
    int pixel = places[index].first;
    frame.hits.push_back(hit(frame, pixel / kRows, pixel % kRows, places[index].second));
  }
}

void HitGenerator::order_by_quadrant(InputFrame& frame) {
  std::shuffle(frame.hits.begin(), frame.hits.end(), random_);
  std::stable_sort(frame.hits.begin(), frame.hits.end(),
                   [](const Hit& a, const Hit& b) { return a.column / 4 < b.column / 4; });
}

}  // namespace ctb
