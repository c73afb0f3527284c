#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <vector>

namespace ctb {

// LINK WORDS
constexpr uint16_t kIdleWord = 0x4B78;
constexpr uint16_t kSyncWord = 0x5AC3;
constexpr uint16_t kFillWord = 0x3C96;
constexpr uint16_t kHeaderMark = 0x1000;
constexpr uint16_t kTrailerMark = 0x2000;
constexpr uint16_t kHitMark = 0x8000;
constexpr int kSyncBurst = 16;
constexpr int kIdlesBetweenSyncs = 255;  // the 256th idle slot carries a sync word
constexpr int kItemWords = 3;

// FIELDS
constexpr int kColumns = 16;
constexpr int kRows = 16;
constexpr int kPixels = kColumns * kRows;
constexpr int kTagModulus = 1024;
constexpr int kL1idModulus = 4096;
constexpr int kToaMax = 1023;
constexpr int kTotMax = 511;
constexpr int kCalMax = 1023;
constexpr uint16_t kStatusLinkReset = 1 << 6;
constexpr uint16_t kRocStatusMask = 0x03FF;

uint16_t crc16_step(uint16_t crc, uint16_t word);
uint16_t crc16(const std::vector<uint16_t>& words, size_t count);

struct Hit {
  int column = 0;
  int row = 0;
  int toa = 0;
  int tot = 1;
  int cal = 150;
  int tag = 0;
  int pixel() const { return column * kRows + row; }
  void words(uint16_t out[kItemWords]) const;
};

// A readout-chip frame before encoding. The corruptions are applied as the words are made.
struct InputFrame {
  int l1id = 0;
  int bcid = 0;
  int trigger_type = 0;
  bool overflow = false;
  int tag = 0;  // T, the trigger crossing
  int before = 1;
  int after = 1;
  std::vector<Hit> hits;
  uint16_t status = 0;
  int count_error = 0;     // added to the trailer's hit count
  uint16_t crc_error = 0;  // XORed into the CRC word

  int tag_of(int offset) const { return (tag - before + offset + kTagModulus) % kTagModulus; }
  std::vector<uint16_t> words() const;  // header, hits, trailer, no fill
  InputFrame resend() const;            // header and empty trailer after a link reset
};

// A word offered to the link, with its place in a frame for the latency figures.
struct LinkSlot {
  uint16_t word = kIdleWord;
  bool frame_word = false;
  bool crc_word = false;
};

// The readout chip's transmitter: idle and sync words between frames, a sync burst after reset
// and after a link reset, fill words inside frames and one word per 1, 2 or 4 cycles.
class LinkEncoder {
 public:
  explicit LinkEncoder(uint64_t seed) : random_(seed) {}

  void set_spacing(int cycles) { spacing_ = cycles; }
  void set_fill(double probability) { fill_probability_ = probability; }
  int spacing() const { return spacing_; }
  // While quiet, no header or hit starts: fill words are sent inside a frame, idle words outside.
  void set_quiet(bool quiet) { quiet_ = quiet; }

  void start(int syncs = kSyncBurst);  // after reset: a burst of sync words, then idle
  void send(const InputFrame& frame);
  void send_words(const std::vector<uint16_t>& words, bool frame_words = true);
  void idle(int words);  // at least this many idle slots before the next queued item

  // Cut the frame in flight after `sent` of its words (fill not counted) and resend it.
  void cut_next(int sent) { cut_at_ = sent; }
  void link_reset();
  void flip_next(int bit) { flips_.push_back(bit); }

  // one cycle: returns valid and the word
  bool next(uint16_t* word, LinkSlot* slot);

  bool busy() const { return !queue_.empty() || in_frame_; }
  uint64_t frames_sent() const { return frames_sent_; }
  uint64_t words_sent() const { return words_sent_; }
  uint64_t fill_words() const { return fill_words_; }
  uint64_t flipped_words() const { return flipped_; }
  uint64_t link_resets() const { return link_resets_; }

 private:
  struct Item {
    LinkSlot slot;
    int64_t frame = -1;  // key into frames_ on the first word of a frame
  };

  void queue_sync_burst(bool front, int syncs = kSyncBurst);
  void queue_frame(const InputFrame& frame, bool front);
  LinkSlot between_frames();

  std::mt19937_64 random_;
  int spacing_ = 1;
  double fill_probability_ = 0.0;
  bool quiet_ = false;
  uint64_t cycle_ = 0;
  uint16_t held_ = kIdleWord;

  std::deque<Item> queue_;
  std::map<int64_t, InputFrame> frames_;  // queued frames by key, for the resend
  int64_t next_key_ = 0;
  InputFrame current_;
  bool in_frame_ = false;
  int current_sent_ = 0;
  int current_length_ = 0;
  int cut_at_ = -1;
  bool cut_after_frame_ = false;

  int idles_since_sync_ = 0;
  int idle_debt_ = 0;
  std::deque<int> flips_;
  uint64_t frames_sent_ = 0;
  uint64_t words_sent_ = 0;
  uint64_t fill_words_ = 0;
  uint64_t flipped_ = 0;
  uint64_t link_resets_ = 0;
};

// HIT GENERATORS

struct TrafficSetup {
  double occupancy = 0.02;  // per pixel and crossing of the window
  int before = 1;
  int after = 1;
  int cal_low = 120;  // calibration codes drawn in [cal_low, cal_high]
  int cal_high = 400;
  double cal_outside = 0.0;  // probability of a code below 16 or above cal_high
  double cluster_fraction = 0.3;  // share of hits that spread charge into neighbours
};

class HitGenerator {
 public:
  explicit HitGenerator(uint64_t seed) : random_(seed) {}

  InputFrame frame(int l1id, int bcid, int tag, const TrafficSetup& setup);  // Poisson hits
  void add_cluster(InputFrame& frame, int column, int row, int offset, int size);
  void add_isolated(InputFrame& frame, int count, int offset);  // no two hits adjacent
  Hit hit(const InputFrame& frame, int column, int row, int offset);
  void order_by_quadrant(InputFrame& frame);  // quadrant parts in order, shuffled inside

  std::mt19937_64& random() { return random_; }
  int draw(int low, int high) {
    return low + static_cast<int>(random_() % static_cast<uint64_t>(high - low + 1));
  }

 private:
  std::mt19937_64 random_;
};

}  // namespace ctb
