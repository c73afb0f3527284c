#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <map>
#include <string>

#include "tests.h"

namespace ctb {

namespace {

constexpr int kLargeHits = 128;
constexpr int kMixPeriods = 40;
constexpr int kSmallPeriods = 20;
constexpr int kTrainPeriods = 5;
constexpr int kTrainFrames = 40;
constexpr int kResetL1id = 0x123;
constexpr uint16_t kStatusKept = 0x0000;

// Output frames by L1ID, counted as the parser hands them to the checker.
class FrameCounter {
 public:
  explicit FrameCounter(Bench& bench) : bench_(bench), forward_(bench.parser.on_frame) {
    auto forward = forward_;
    bench.parser.on_frame = [this, forward](const OutputFrame& frame) {
      if (!frame.words.empty()) {
        int l1id = frame.words[0] & 0xFFF;
        ++count_[l1id];
        status_[l1id] = frame.status();
      }
      ++total_;
      forward(frame);
    };
  }
  ~FrameCounter() { bench_.parser.on_frame = forward_; }
  FrameCounter(const FrameCounter&) = delete;
  FrameCounter& operator=(const FrameCounter&) = delete;

  int count(int l1id) const {
    auto it = count_.find(l1id);
    return it == count_.end() ? 0 : it->second;
  }
  uint16_t last_status(int l1id) const {
    auto it = status_.find(l1id);
    return it == status_.end() ? 0 : it->second;
  }
  int total() const { return total_; }

 private:
  Bench& bench_;
  std::function<void(const OutputFrame&)> forward_;
  std::map<int, int> count_;
  std::map<int, uint16_t> status_;
  int total_ = 0;
};

uint16_t read_counter(Bench& bench, int number) {
  return bench.read(static_cast<uint16_t>(reg::kCounter + number));
}

uint16_t model_counter(Bench& bench, int number) {
  return bench.model.read_register(static_cast<uint16_t>(reg::kCounter + number));
}

// Counter against the figure the specification gives; the model is held to it as well.
void expect_counter(Bench& bench, int number, uint16_t want, const std::string& what) {
  bench.drain();
  uint16_t seen = read_counter(bench, number);
  uint16_t model = model_counter(bench, number);
  if (seen != want)
    bench.error(what + ": counter " + std::to_string(number) + " expected " +
                std::to_string(want) + ", seen " + std::to_string(seen));
  if (model != want)
    bench.error(what + ": the model's counter " + std::to_string(number) + " is " +
                std::to_string(model) + ", the specification gives " + std::to_string(want));
}

void expect_frames(Bench& bench, const FrameCounter& frames, int l1id, int want,
                   const std::string& what) {
  if (frames.count(l1id) != want)
    bench.error(what + ": expected " + std::to_string(want) + " output frames of L1ID " +
                hex(static_cast<uint16_t>(l1id)) + ", seen " +
                std::to_string(frames.count(l1id)));
}

// THROUGHPUT MIXES

InputFrame isolated_frame(Bench& bench, int l1id, int hits) {
  InputFrame frame = empty_frame(bench, l1id);
  bench.hits.add_isolated(frame, hits, 0);
  bench.hits.order_by_quadrant(frame);
  return frame;
}

void throughput_mixes(Bench& bench) {
  begin(bench);
  set_mode(bench, false, true);
  bench.sample_store_level = true;

  std::vector<int> sizes;
  for (int period = 0; period < kMixPeriods; ++period)
    sizes.insert(sizes.end(), {kLargeHits, 1, 1, kLargeHits});
  for (int period = 0; period < kSmallPeriods; ++period)
    sizes.insert(sizes.end(), {kLargeHits, 2, 2, kLargeHits});
  for (int period = 0; period < kTrainPeriods; ++period) {
    sizes.push_back(kLargeHits);
    sizes.insert(sizes.end(), kTrainFrames, 1);
  }

  int l1id = 0;
  uint64_t frame_words = 0;
  uint64_t first_cycle = bench.cycle();
  for (int hits : sizes) {
    InputFrame frame = isolated_frame(bench, l1id++, hits);
    frame_words += frame.words().size();
    bench.link.send(frame);
  }
  while (bench.link.busy()) bench.step();
  uint64_t busy_cycles = bench.cycle() - first_cycle;
  bench.finish();
  require_no_loss(bench);

  const Tally& tally = bench.checker.tally();
  if (tally.exact != sizes.size())
    bench.error("expected " + std::to_string(sizes.size()) + " frames equal to the model, seen " +
                std::to_string(tally.exact));
  std::printf("  mixes: %zu frames back to back, peak STORE_LEVEL %u over %" PRIu64
              " reads, %.3f frame words per cycle\n",
              sizes.size(), bench.store_level_peak(), bench.store_level_samples(),
              static_cast<double>(frame_words) / static_cast<double>(busy_cycles));
}

}  // namespace

// LINK RESET AFTER TRAILER WORD 0

// The header-only frame 1123 0824 4A09 2000 has the CRC 0x5AC3 over its words and a sync word,
// so the sync burst in the places of trailer words 1 and 2 forms a matching CRC.
void link_reset_after_trailer(Bench& bench) {
  bench.drain();
  FrameCounter frames(bench);
  uint16_t discarded = model_counter(bench, counter::kDiscarded);

  InputFrame frame;
  frame.l1id = kResetL1id;
  frame.bcid = 0x082;
  frame.trigger_type = 1;
  frame.tag = 0x128;
  frame.before = 1;
  frame.after = 1;
  frame.status = kStatusKept;
  std::vector<uint16_t> words = frame.words();
  const std::vector<uint16_t> head = {0x1123, 0x0824, 0x4A09, 0x2000};
  if (!std::equal(head.begin(), head.end(), words.begin()))
    bench.error("header-only frame encoded as " + frame_text(words));
  if (crc16({0x1123, 0x0824, 0x4A09, 0x2000, kSyncWord}, 5) != kSyncWord)
    bench.error("CRC over 1123 0824 4A09 2000 5AC3 is not 5AC3");

  bench.link.set_fill(0.0);
  send_and_wait(bench, empty_frame(bench, kResetL1id - 1), 30);
  bench.link.cut_next(4);
  send_and_wait(bench, frame, 60);
  bench.drain();
  expect_frames(bench, frames, kResetL1id, 1, "cut after trailer word 0");
  if (frames.count(kResetL1id) == 1 && !(frames.last_status(kResetL1id) & kStatusLinkReset))
    bench.error("cut after trailer word 0: the frame of L1ID 0x123 is not the resend, status " +
                hex(frames.last_status(kResetL1id)));
  expect_counter(bench, counter::kDiscarded, static_cast<uint16_t>(discarded + 1),
                 "cut after trailer word 0");

  // an ordinary frame cut after trailer word 1, with a true CRC other than the sync word
  InputFrame ordinary = empty_frame(bench, kResetL1id + 1);
  bench.hits.add_cluster(ordinary, 9, 4, 1, 3);
  while (crc16(ordinary.words(), ordinary.words().size() - 1) == kSyncWord)
    ordinary.hits[0].toa = (ordinary.hits[0].toa + 1) % (kToaMax + 1);
  bench.link.cut_next(static_cast<int>(ordinary.words().size()) - 1);
  send_and_wait(bench, ordinary, 60);
  bench.drain();
  expect_frames(bench, frames, ordinary.l1id, 1, "cut after trailer word 1");
  if (frames.count(ordinary.l1id) == 1 && !(frames.last_status(ordinary.l1id) & kStatusLinkReset))
    bench.error("cut after trailer word 1: the frame of L1ID " +
                hex(static_cast<uint16_t>(ordinary.l1id)) + " is not the resend");
  expect_counter(bench, counter::kDiscarded, static_cast<uint16_t>(discarded + 2),
                 "cut after trailer word 1");
}

// FLIPPED HIT WORD 0

// Bit 15 of hit word 0 cleared: columns 2 and 3 give bits 15:12 equal to 1, and the L1ID is
// the column's low bit, the row and the top seven TOA bits. Hit words 1 and 2 are chosen to be
// unknown words, so the receiver skips them and finds the next hit at an item start.
Hit header_like_hit(const InputFrame& frame, int l1id) {
  Hit hit;
  hit.column = 2 | (l1id >> 11 & 1);
  hit.row = l1id >> 7 & 0xF;
  hit.toa = (l1id & 0x7F) << 3;
  hit.tot = 0x0A0;  // bit 8 clear, so word 1 reads 0x0...
  hit.cal = 0x0C0;  // bits 5:2 clear, so word 2 reads 0x0...
  hit.tag = frame.tag_of(1);
  return hit;
}

void flipped_hit_word(Bench& bench) {
  bench.drain();
  FrameCounter frames(bench);
  bench.link.set_fill(0.0);

  // a header L1ID that is neither the next one nor 0: skipped with the two words after it
  const int open = 0x0A0;
  const int stray = 0xC8A;
  uint16_t word_errors = model_counter(bench, counter::kWordErrors);
  uint16_t frames_in = model_counter(bench, counter::kFramesIn);
  int total = frames.total();
  InputFrame frame = empty_frame(bench, open);
  frame.hits.push_back(header_like_hit(frame, stray));
  frame.hits.push_back(bench.hits.hit(frame, 8, 8, 1));
  frame.hits.push_back(bench.hits.hit(frame, 12, 2, 0));
  std::vector<uint16_t> words = frame.words();
  words[3] &= static_cast<uint16_t>(~kHitMark);
  if (words[3] != (kHeaderMark | stray) || (words[4] & 0xF000) != 0 || (words[5] & 0xF000) != 0)
    bench.error("flipped hit encoded as " + frame_text({words[3], words[4], words[5]}));
  bench.link.send_words(words);
  bench.link.idle(60);
  while (bench.link.busy()) bench.step();
  bench.drain();
  expect_frames(bench, frames, open, 1, "header word of another L1ID in a frame");
  expect_frames(bench, frames, stray, 0, "header word of another L1ID in a frame");
  if (frames.total() != total + 1)
    bench.error("header word of another L1ID in a frame: expected one output frame, seen " +
                std::to_string(frames.total() - total));
  if (!(frames.last_status(open) >> kFlagInputError & 1))
    bench.error("header word of another L1ID in a frame: the open frame lacks the input-error "
                "flag, status " + hex(frames.last_status(open)));
  expect_counter(bench, counter::kWordErrors, static_cast<uint16_t>(word_errors + 3),
                 "header word of another L1ID in a frame");
  expect_counter(bench, counter::kFramesIn, static_cast<uint16_t>(frames_in + 1),
                 "header word of another L1ID in a frame");

  // the next L1ID: the stated limit, an extra frame opens and both carry the flag
  const int before = 0x281;
  const int next = before + 1;
  frames_in = model_counter(bench, counter::kFramesIn);
  frame = empty_frame(bench, before);
  frame.hits.push_back(header_like_hit(frame, next));
  frame.hits.push_back(bench.hits.hit(frame, 6, 10, 1));
  words = frame.words();
  words[3] &= static_cast<uint16_t>(~kHitMark);
  if (words[3] != (kHeaderMark | next))
    bench.error("flipped hit encoded as " + hex(words[3]));
  bench.link.send_words(words);
  bench.link.idle(60);
  while (bench.link.busy()) bench.step();
  bench.drain();
  expect_frames(bench, frames, before, 1, "header word of the next L1ID in a frame");
  expect_frames(bench, frames, next, 1, "header word of the next L1ID in a frame");
  for (int l1id : {before, next})
    if (!(frames.last_status(l1id) >> kFlagInputError & 1))
      bench.error("header word of the next L1ID in a frame: frame " +
                  hex(static_cast<uint16_t>(l1id)) + " lacks the input-error flag, status " +
                  hex(frames.last_status(l1id)));
  expect_counter(bench, counter::kFramesIn, static_cast<uint16_t>(frames_in + 2),
                 "header word of the next L1ID in a frame");
}

namespace {

void cut_after_trailer0(Bench& bench) {
  begin(bench);
  link_reset_after_trailer(bench);
  bench.finish();
}

void flipped_hit_header(Bench& bench) {
  begin(bench);
  flipped_hit_word(bench);
  bench.finish();
}

}  // namespace

void add_review_tests(std::vector<TestCase>& tests) {
  const std::vector<TestCase> review = {
      {"throughput_mixes", 81, 400000, false, throughput_mixes},
      {"cut_after_trailer0", 82, 200000, false, cut_after_trailer0},
      {"flipped_hit_header", 83, 200000, false, flipped_hit_header},
  };
  tests.insert(tests.end(), review.begin(), review.end());
}

}  // namespace ctb
