#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "tests.h"

namespace ctb {

namespace {

constexpr int kFillerHits = 120;  // more records than the output FIFO holds
constexpr int kEvictHits = 16;
constexpr int kCalExact = 125;  // bin width 6,400, so a = 25 x TOA with zero coefficients

// Output frames in the order they leave, handed on to the checker.
class FrameLog {
 public:
  explicit FrameLog(Bench& bench) : bench_(bench), forward_(bench.parser.on_frame) {
    auto forward = forward_;
    bench.parser.on_frame = [this, forward](const OutputFrame& frame) {
      frames_.push_back(frame);
      forward(frame);
    };
  }
  ~FrameLog() { bench_.parser.on_frame = forward_; }
  FrameLog(const FrameLog&) = delete;
  FrameLog& operator=(const FrameLog&) = delete;

  const std::vector<OutputFrame>& frames() const { return frames_; }
  const OutputFrame* last(int l1id) const {
    for (auto it = frames_.rbegin(); it != frames_.rend(); ++it)
      if ((it->words[0] & 0xFFF) == l1id) return &*it;
    return nullptr;
  }
  int count(int l1id) const {
    int total = 0;
    for (const OutputFrame& frame : frames_) total += (frame.words[0] & 0xFFF) == l1id;
    return total;
  }

 private:
  Bench& bench_;
  std::function<void(const OutputFrame&)> forward_;
  std::vector<OutputFrame> frames_;
};

// A counter against the specification's figure, read once the traffic has drained.
void expect_count(Bench& bench, int number, uint16_t want, const std::string& what) {
  bench.drain();
  uint16_t seen = bench.read(static_cast<uint16_t>(reg::kCounter + number));
  if (seen != want)
    bench.error(what + ": counter " + std::to_string(number) + " expected " +
                std::to_string(want) + ", seen " + std::to_string(seen));
}

Hit exact_hit(const InputFrame& frame, int column, int row, int offset, int toa, int tot) {
  Hit hit;
  hit.column = column;
  hit.row = row;
  hit.toa = toa;
  hit.tot = tot;
  hit.cal = kCalExact;
  hit.tag = frame.tag_of(offset);
  return hit;
}

InputFrame filler_frame(Bench& bench, int l1id) {
  InputFrame frame = empty_frame(bench, l1id);
  bench.hits.add_isolated(frame, kFillerHits, 0);
  return frame;
}

InputFrame clusters_frame(Bench& bench, int l1id, int hits) {
  InputFrame frame = empty_frame(bench, l1id);
  int place = 0;
  while (static_cast<int>(frame.hits.size()) < hits) {
    int size = std::min(hits - static_cast<int>(frame.hits.size()), 1 + place % 4);
    bench.hits.add_cluster(frame, 1 + 3 * (place % 5), 1 + 3 * (place / 5 % 5), place / 25 % 3,
                           size);
    ++place;
  }
  bench.hits.order_by_quadrant(frame);
  return frame;
}

std::vector<std::vector<uint64_t>> cam_snapshot(Bench& bench) {
  std::vector<std::vector<uint64_t>> banks;
  for (const UpsetInjector::Array& bank : bench.upsets.arrays(UpsetKind::kCam)) {
    std::vector<uint64_t> entries;
    for (int index = 0; index < bank.words; ++index)
      entries.push_back(bench.upsets.word(bank, bank.first + index));
    banks.push_back(entries);
  }
  return banks;
}

void require_exact(Bench& bench, uint64_t frames) {
  const Tally& tally = bench.checker.tally();
  if (tally.exact != frames)
    bench.error("expected " + std::to_string(frames) + " frames equal to the model, seen " +
                std::to_string(tally.exact));
}

// CAM BANKS

// With the output stopped, a filler event keeps one bank clustering while later events wait in
// the other two. Events that find no bank are loaded from the store later, and a newer event
// pushes out the waiting bank with the fewest hits when it holds at most 16.
void bank_states(Bench& bench) {
  begin(bench);
  int l1id = 0;
  const std::vector<std::vector<int>> rounds = {
      {20, 20, 4, 6, 1},          // none evictable, so later events wait for the loader
      {10, 5, 12, 3, 30, 2},      // each newer event evicts the smallest waiting one
      {16, 17, 8, 140, 9, 0, 4},  // eviction at exactly 16 hits, an overfull event
  };
  const std::vector<int> banked = {2, 6, 6};  // events with hits that a bank takes from the tap
  uint64_t frames = 0;
  for (size_t round = 0; round < rounds.size(); ++round) {
    bench.set_ready(ReadyMode::kLow);
    send_and_wait(bench, filler_frame(bench, l1id++), 20);
    int loaded = 0;
    for (int hits : rounds[round]) {
      std::vector<std::vector<uint64_t>> before = cam_snapshot(bench);
      send_and_wait(bench, clusters_frame(bench, l1id++, hits), 20);
      loaded += hits && cam_snapshot(bench) != before;
    }
    if (loaded != banked[round])
      bench.error("round " + std::to_string(round) + ": " + std::to_string(loaded) +
                  " waiting events were written into a bank, the bank rules give " +
                  std::to_string(banked[round]));
    bench.run(200);
    bench.set_ready(ReadyMode::kHigh);
    bench.drain();
    frames += 1 + rounds[round].size();
  }

  // small events behind large ones with ready at random
  bench.set_ready(ReadyMode::kRandom);
  for (int index = 0; index < 30; ++index) {
    int hits = index % 5 == 0 ? 100 : static_cast<int>(bench.random() % (kEvictHits + 8));
    send_and_wait(bench, clusters_frame(bench, l1id++, hits), 10);
  }
  frames += 30;
  bench.finish();
  require_no_loss(bench);
  require_exact(bench, frames);
}

// LINK RESETS BEHIND WAITING EVENTS

// A link reset cuts frames at several positions while earlier events wait in the store and the
// banks, so the rollback lands behind stored words. Each cut frame is resent after the burst.
void cut_while_waiting(Bench& bench) {
  begin(bench);
  int l1id = 0;
  bench.set_ready(ReadyMode::kLow);
  send_and_wait(bench, filler_frame(bench, l1id++), 20);

  constexpr int kCutHits = 7;
  const int length = (kCutHits + 2) * kItemWords;
  const std::vector<int> cuts = {1,          2,          3,          4,          5,
                                 6,          10,         length - 4, length - 3, length - 2,
                                 length - 1, length};
  int discarded = 0;
  for (int cut : cuts) {
    send_and_wait(bench, clusters_frame(bench, l1id++, 5), 20);
    InputFrame frame = clusters_frame(bench, l1id++, kCutHits);
    while (crc16(frame.words(), frame.words().size() - 1) == kSyncWord)
      frame.hits[0].toa = (frame.hits[0].toa + 1) % (kToaMax + 1);
    frame.status = static_cast<uint16_t>(bench.random() & 0x3BF);
    bench.link.cut_next(cut);
    send_and_wait(bench, frame, 40);
    discarded += cut < length;
  }
  bench.run(200);
  bench.set_ready(ReadyMode::kHigh);
  expect_count(bench, counter::kDiscarded, static_cast<uint16_t>(discarded),
               "frames cut behind waiting events");
  bench.finish();
  require_no_loss(bench);
}

// SETTINGS OF WAITING EVENTS

// MODE and TIME_CUT change between frames while the earlier frames still wait, so each waiting
// event must keep the settings of its own header.
void settings_while_waiting(Bench& bench) {
  begin(bench);
  int l1id = 0;
  bench.set_ready(ReadyMode::kLow);
  send_and_wait(bench, filler_frame(bench, l1id++), 20);
  const std::vector<std::pair<uint16_t, uint16_t>> writes = {
      {reg::kMode, kModeSingles | kModeCorrect}, {reg::kMode, 0},
      {reg::kTimeCut, 0},                        {reg::kMode, kModeSingles},
      {reg::kTimeCut, 2000},                     {reg::kMode, kModeCorrect}};
  for (const auto& write : writes) {
    send_and_wait(bench, clusters_frame(bench, l1id++, 12), 20);
    bench.write(write.first, write.second);
  }
  send_and_wait(bench, clusters_frame(bench, l1id++, 12), 20);
  bench.run(200);
  bench.set_ready(ReadyMode::kRandom);
  bench.finish();
  require_no_loss(bench);
  require_exact(bench, writes.size() + 2);
}

// DROPPED RUNS

// The event list is filled behind a stopped output, so later frames are dropped into one waiting
// run. A gap in the L1IDs, also in the count after an EC0, cannot join and is lost.
void dropped_run_overflow(Bench& bench) {
  begin(bench);
  bench.checker.allow_run_overflow = true;
  FrameLog log(bench);
  constexpr int kFirst = 0x100;
  constexpr int kHeaderOnly = 100;
  bench.set_ready(ReadyMode::kLow);
  send_and_wait(bench, filler_frame(bench, kFirst), 20);

  auto dropped = [&bench](int l1id) {
    InputFrame frame = empty_frame(bench, l1id);
    frame.status = static_cast<uint16_t>(bench.random() & 0x3BF);
    send_and_wait(bench, frame, 10);
  };
  int last = kFirst + kHeaderOnly;
  for (int l1id = kFirst + 1; l1id <= last; ++l1id) dropped(l1id);
  const int lost_before = last + 2;
  const int lost_after = 4;
  dropped(lost_before);
  dropped(last + 1);
  for (int l1id : {0, 1, 2, lost_after, 3}) dropped(l1id);
  bench.run(200);
  bench.set_ready(ReadyMode::kHigh);
  bench.drain();

  // the next stored event carries the dropped flag
  const int next = 5;
  InputFrame stored = clusters_frame(bench, next, 6);
  send_and_wait(bench, stored, 40);
  bench.drain();

  for (int l1id : {lost_before, lost_after})
    if (log.count(l1id))
      bench.error("L1ID " + hex(static_cast<uint16_t>(l1id)) +
                  " could not join the waiting run but has a frame");
  for (int l1id : {last + 1, 0, 1, 2, 3}) {
    const OutputFrame* frame = log.last(l1id);
    if (!frame || !(frame->status() >> kFlagDropped & 1) || frame->records() ||
        frame->words[1] || frame->words[2])
      bench.error("L1ID " + hex(static_cast<uint16_t>(l1id)) +
                  " joined the waiting run but has no header-only frame with the dropped flag");
  }
  const OutputFrame* after = log.last(next);
  if (!after || !(after->status() >> kFlagDropped & 1))
    bench.error("the first event stored after the run overflow lacks the dropped flag");
  if (bench.checker.tally().lost != 2)
    bench.error("expected 2 events lost to the run overflow, the checker skipped " +
                std::to_string(bench.checker.tally().lost));
  expect_count(bench, counter::kRunOverflows, 2, "run overflow");
  bench.finish();
}

// A run of consecutive L1IDs through the wrap takes 4,095 events. Every later event is lost while
// the full run waits.
void dropped_run_limit(Bench& bench) {
  begin(bench);
  bench.checker.allow_run_overflow = true;
  FrameLog log(bench);
  constexpr int kFirst = 0xE00;
  constexpr int kRunLimit = 4095;
  constexpr int kBeyond = 100;  // more than the event list and the FIFO hold ahead of the run
  bench.set_ready(ReadyMode::kLow);
  send_and_wait(bench, filler_frame(bench, kFirst), 20);

  const int sent = kRunLimit + kBeyond;
  for (int index = 1; index <= sent; ++index) bench.link.send(empty_frame(bench, kFirst + index));
  while (bench.link.busy()) bench.step();
  bench.run(200);
  bench.set_ready(ReadyMode::kHigh);
  bench.run(1000);
  const int next = (kFirst + sent + 1) % kL1idModulus;
  send_and_wait(bench, clusters_frame(bench, next, 4), 40);
  bench.drain();

  int stored = 0, run = 0;
  for (const OutputFrame& frame : log.frames()) {
    if (frame.records()) continue;
    if (frame.status() >> kFlagDropped & 1)
      ++run;
    else
      ++stored;
  }
  const int lost = sent - stored - run;
  std::printf("  run limit: %d header-only frames stored, %d in the run, %d lost\n", stored, run,
              lost);
  if (run != kRunLimit)
    bench.error("the dropped run gave " + std::to_string(run) + " frames, its limit is 4,095");
  if (lost < 1)
    bench.error("no event was lost past the run's count limit");
  const OutputFrame* after = log.last(next);
  if (!after || !(after->status() >> kFlagDropped & 1))
    bench.error("the first event stored after the run overflow lacks the dropped flag");
  expect_count(bench, counter::kRunOverflows, static_cast<uint16_t>(lost), "run count limit");
  bench.finish();
}

// RECEIVER

// The receiver's cases beyond those of input_errors: words while disarmed, a header of L1ID 0
// inside a frame, an unknown word at the first item start and an idle word after a fill word.
void receiver_kinds(Bench& bench) {
  bench.reset();
  bench.link.start(0);
  bench.link.send_words({0x8001, 0x1234, 0x5678, 0x2003, 0x0000, 0x1111, kFillWord, 0x7777}, false);
  bench.link.send(empty_frame(bench, 0x010));
  bench.link.send_words({kSyncWord, 0x2003, 0x0000, 0x1111, kIdleWord}, false);
  bench.link.idle(20);
  int frames_in = 0, input_errors = 0, discarded = 0, word_errors = 1;

  // a header of L1ID 0 closes the open frame, also after L1ID 4,095
  for (int open : {0x345, 0xFFF}) {
    std::vector<uint16_t> words = clusters_frame(bench, open, 2).words();
    std::vector<uint16_t> second = clusters_frame(bench, 0, 2).words();
    words.resize(6);
    words.insert(words.end(), second.begin(), second.end());
    bench.link.send_words(words);
    bench.link.idle(20);
    frames_in += 2;
    ++input_errors;
  }

  // an unknown word right after the header, and an idle word after a fill word
  std::vector<uint16_t> words = clusters_frame(bench, 0x020, 3).words();
  words.insert(words.begin() + 3, 0x4000);
  bench.link.send_words(words);
  bench.link.idle(20);
  words = clusters_frame(bench, 0x021, 3).words();
  words.insert(words.begin() + 6, {kFillWord, kIdleWord});
  bench.link.send_words(words);
  bench.link.idle(20);
  frames_in += 2;
  input_errors += 2;
  word_errors += 2;

  // a sync word after a fill word cuts the frame
  words = clusters_frame(bench, 0x022, 3).words();
  words.resize(6);
  words.insert(words.end(), {kFillWord, kSyncWord});
  bench.link.send_words(words);
  bench.link.idle(20);
  ++frames_in;
  ++discarded;
  while (bench.link.busy()) bench.step();
  bench.drain();

  const std::vector<std::pair<int, int>> wanted = {{counter::kFramesIn, frames_in},
                                                   {counter::kInputErrors, input_errors},
                                                   {counter::kDiscarded, discarded},
                                                   {counter::kWordErrors, word_errors}};
  std::vector<uint16_t> seen = bench.read(reg::kCounter, counter::kWordErrors + 1);
  for (const auto& want : wanted)
    if (seen[want.first] != want.second)
      bench.error("counter " + std::to_string(want.first) + ": the specification gives " +
                  std::to_string(want.second) + ", seen " + std::to_string(seen[want.first]));
  bench.finish();
}

// CLAIM COUNT

// The place of a 4-bit field in the CAM entries, found from hits with known values. The entries
// hold the hits in the bank's order, so the i-th entry is the hit of the i-th highest TOT.
int field_shift(const std::vector<uint64_t>& entries, const std::vector<int>& values) {
  int found = -1;
  for (int shift = 0; shift + 4 <= 64; ++shift) {
    bool match = true;
    for (size_t index = 0; match && index < values.size(); ++index)
      match = static_cast<int>(entries[index] >> shift & 0xF) == values[index];
    if (match && found >= 0) return -2;
    if (match) found = shift;
  }
  return found;
}

// An even number of flips moves a loaded hit onto the pixel of the seed's neighbour, so its
// parity still holds. The seed then claims two hits under one mask bit, which the claim check flags.
void claim_count_flip(Bench& bench) {
  begin(bench);
  const std::vector<UpsetInjector::Array>& banks = bench.upsets.arrays(UpsetKind::kCam);
  if (banks.empty()) {
    bench.error("no CAM entry arrays (cam_entry_r) found");
    return;
  }
  bench.checker.allow_internal = true;
  FrameLog log(bench);
  bench.set_ready(ReadyMode::kLow);
  send_and_wait(bench, filler_frame(bench, 0), 200);
  std::vector<std::vector<uint64_t>> before = cam_snapshot(bench);

  // seed, neighbour and a distant hit in one crossing, then hits of lower TOT to place the fields,
  // all in the order of the bank
  InputFrame target = empty_frame(bench, 1);
  target.hits = {exact_hit(target, 5, 5, 1, 400, 300),  exact_hit(target, 5, 6, 1, 402, 250),
                 exact_hit(target, 10, 10, 1, 403, 200), exact_hit(target, 0, 14, 0, 300, 180),
                 exact_hit(target, 14, 0, 2, 500, 160),  exact_hit(target, 3, 9, 1, 600, 140),
                 exact_hit(target, 12, 3, 0, 700, 120),  exact_hit(target, 8, 1, 2, 200, 100),
                 exact_hit(target, 1, 12, 1, 100, 80)};
  constexpr int kMoved = 2;
  constexpr int kOnto = 1;
  send_and_wait(bench, target, 200);
  std::vector<std::vector<uint64_t>> after = cam_snapshot(bench);

  std::vector<int> columns, rows;
  for (const Hit& hit : target.hits) {
    columns.push_back(hit.column);
    rows.push_back(hit.row);
  }
  int bank = -1, column_shift = -1, row_shift = -1;
  for (size_t index = 0; index < banks.size(); ++index) {
    if (after[index] == before[index]) continue;
    int column = field_shift(after[index], columns);
    int row = field_shift(after[index], rows);
    if (column >= 0 && row >= 0) {
      bank = static_cast<int>(index);
      column_shift = column;
      row_shift = row;
    }
  }
  if (bank < 0) {
    bench.error("the column and row fields of the loaded hits were not found in any CAM bank");
    bench.set_ready(ReadyMode::kHigh);
    bench.finish();
    return;
  }
  const Hit& moved = target.hits[kMoved];
  const Hit& onto = target.hits[kOnto];
  const UpsetInjector::Array& array = banks[bank];
  for (int bit = 0; bit < 4; ++bit) {
    if ((moved.column ^ onto.column) >> bit & 1)
      bench.upsets.flip(array, array.first + kMoved, column_shift + bit);
    if ((moved.row ^ onto.row) >> bit & 1)
      bench.upsets.flip(array, array.first + kMoved, row_shift + bit);
  }
  bench.set_ready(ReadyMode::kHigh);
  send_and_wait(bench, empty_frame(bench, 2), 200);
  bench.drain();

  // the model's frame of the moved hit, with the seed's TOT sum left open and bit 15 set
  InputFrame shifted = target;
  shifted.hits[kMoved].column = onto.column;
  shifted.hits[kMoved].row = onto.row;
  fvc::ClusterModel reference;
  reference.input_word(kSyncWord);
  for (uint16_t word : shifted.words()) reference.input_word(word);
  reference.input_word(kIdleWord);
  fvc::Frame want;
  const OutputFrame* seen = log.last(target.l1id);
  if (!reference.pop_frame(&want)) {
    bench.error("the model gave no frame for the moved hit");
  } else if (!seen) {
    bench.error("no output frame of L1ID 1");
  } else {
    std::vector<uint16_t> expected = want.words;
    std::vector<uint16_t> output = seen->words;
    constexpr uint16_t kTotSum = 0x07FE;
    if (expected.size() == output.size() && expected.size() > 6) {
      expected[5] &= ~kTotSum;
      output[5] &= ~kTotSum;
      expected[expected.size() - 2] |= 1u << kFlagInternal;
      expected.back() = output.back();
    }
    if (output != expected)
      bench.error("frame with two claimed hits under one mask bit\n    expected " +
                  frame_text(expected) + " (seed TOT sum open)\n    seen     " +
                  frame_text(seen->words));
  }
  bench.rules.counter_range[counter::kClaimErrors] = {1, 1};
  bench.rules.counter_range[counter::kCamParity] = {0, 0};
  bench.rules.status_ignored = sticky::kInternal;
  bench.rules.status_required = sticky::kInternal;
  bench.finish();
}

// OUTPUT BACKPRESSURE

// Events of 100 records fill the record FIFO with ready at random and in a long stop.
void fifo_full_ready(Bench& bench) {
  begin(bench);
  int l1id = 0;
  auto large = [&bench, &l1id]() {
    InputFrame frame = empty_frame(bench, l1id);
    bench.hits.add_isolated(frame, 100, l1id++ % 3);
    bench.hits.order_by_quadrant(frame);
    return frame;
  };
  bench.set_ready(ReadyMode::kRandom);
  for (int index = 0; index < 8; ++index)
    send_and_wait(bench, index % 2 ? clusters_frame(bench, l1id++, 20) : large(), 400);

  bench.set_ready(ReadyMode::kLow);
  send_and_wait(bench, large(), 20);
  send_and_wait(bench, large(), 20);
  send_and_wait(bench, clusters_frame(bench, l1id++, 9), 20);
  bench.run(3000);

  bench.set_ready(ReadyMode::kRandom);
  for (int index = 0; index < 4; ++index) send_and_wait(bench, large(), 400);
  bench.finish();
  require_no_loss(bench);
  require_exact(bench, static_cast<uint64_t>(l1id));
}

// SCRUB WRITE-BACK AGAINST A COMMIT

constexpr int kScrubLimit = 2048;
constexpr int kScrubSearch = 64;
constexpr int kScrubBit = 5;
constexpr uint64_t kDataBits = (uint64_t{1} << 48) - 1;

const UpsetInjector::Array* table_array(Bench& bench) {
  for (const UpsetInjector::Array& array : bench.upsets.arrays(UpsetKind::kSram))
    if (array.words == kPixels) return &array;
  bench.error("no SRAM model of 256 words (coefficient table) found");
  return nullptr;
}

void run_until(Bench& bench, uint64_t cycle) {
  while (bench.cycle() < cycle) bench.step();
}

// The cycle after whose edge the word of the pixel first equals want in the masked bits, or 0.
uint64_t step_until(Bench& bench, const UpsetInjector::Array& table, int pixel, uint64_t want,
                    uint64_t limit, uint64_t mask = ~uint64_t{0}) {
  for (uint64_t count = 0; count < limit; ++count) {
    bench.step();
    if ((bench.upsets.word(table, table.first + pixel) & mask) == want) return bench.cycle();
  }
  return 0;
}

// The scrubber's visits are timed first: the period between two write-backs of one pixel, and how
// close before a write-back a flip is still seen by its read. Commits are then aimed at cycles
// before the read, between the read and the write-back, and after it. A commit between read and
// write-back must cancel the write-back, so the word keeps the committed value and the
// single-error counter does not step for it.
void scrub_commit_race(Bench& bench) {
  begin(bench);
  bench.run(1200);  // the clear after reset is over
  const UpsetInjector::Array* table = table_array(bench);
  if (!table) return;
  auto word = [&bench, table](int pixel) {
    return bench.upsets.word(*table, table->first + pixel);
  };
  auto flip = [&bench, table](int pixel) {
    bench.upsets.flip(*table, table->first + pixel, kScrubBit);
  };
  const int first = 16 + static_cast<int>(bench.random() % 200);
  bench.write(reg::kCoefAddress, static_cast<uint16_t>(first));
  bench.run(40);
  int writebacks = 0;
  auto give_up = [&bench](const std::string& text) {
    bench.error(text);
    bench.rules.counter_range[counter::kCoefSingle] = {0, 0xFFFF};
    bench.rules.status_ignored = sticky::kCoefficient;
    bench.finish();
  };

  // PERIOD
  uint64_t good = word(first);
  flip(first);
  uint64_t last = step_until(bench, *table, first, good, kScrubLimit + 1);
  flip(first);
  uint64_t next = last ? step_until(bench, *table, first, good, kScrubLimit + 1) : 0;
  if (!last || !next)
    return give_up("a single-bit error was not written back within 2,048 cycles");
  writebacks += 2;
  uint64_t period = next - last;
  last = next;

  // READ AHEAD OF THE WRITE-BACK
  int low = 0, high = kScrubSearch + 1;
  for (int trial = kScrubSearch; high - low > 1; trial = (low + high) / 2) {
    uint64_t due = last + period;
    run_until(bench, due - trial);
    flip(first);
    uint64_t fixed = step_until(bench, *table, first, good, 2 * kScrubLimit);
    if (!fixed) return give_up("a flip of the table word was never written back");
    ++writebacks;
    if (fixed == due)
      high = trial;
    else if (trial == kScrubSearch)
      return give_up("a flip 64 cycles ahead of a write-back was not seen by its read");
    else
      low = trial;
    last = fixed;
  }
  const int gap = high;  // a change at due - gap or earlier is read in that visit

  // COMMIT LATENCY, an unaimed commit of the first pixel
  uint64_t submit = bench.cycle();
  int number = bench.i2c.write(reg::kCoefC2, {static_cast<uint16_t>(1000)});
  uint64_t committed =
      step_until(bench, *table, first, uint64_t{1000} << 32, 4 * kScrubLimit, kDataBits);
  bench.wait_i2c(number);
  if (!committed)
    return give_up("the commit of pixel " + std::to_string(first) + " never reached the table");
  uint64_t latency = committed - submit;

  // AIMED COMMITS
  std::vector<int> leads = {gap + 3, gap - 1, gap / 2, 0, -3};
  std::sort(leads.begin(), leads.end(), std::greater<int>());
  leads.erase(std::unique(leads.begin(), leads.end()), leads.end());
  int raced = 0;
  std::vector<int> pixels;
  for (size_t index = 0; index < leads.size(); ++index) {
    int lead = leads[index];
    int pixel = (first + 1 + static_cast<int>(index)) % kPixels;
    pixels.push_back(pixel);
    int16_t c2 = static_cast<int16_t>(20000 + 1500 * static_cast<int>(index));
    uint64_t fresh = static_cast<uint64_t>(static_cast<uint16_t>(c2)) << 32;
    uint64_t clean = word(pixel);
    flip(pixel);
    last = step_until(bench, *table, pixel, clean, kScrubLimit + 1);
    if (!last) return give_up("pixel " + std::to_string(pixel) + " was not scrubbed");
    ++writebacks;

    // a visit far enough ahead, with no write-back before it
    uint64_t due = last + period;
    while (due < bench.cycle() + latency + lead + period) due += period - 1;
    run_until(bench, due - lead - latency);
    number = bench.i2c.write(reg::kCoefC2, {static_cast<uint16_t>(c2)});
    run_until(bench, due - period / 2);
    flip(pixel);

    uint64_t commit = 0, scrubbed = 0, stale = 0;
    while (bench.cycle() < due + 2 * period || !bench.i2c.result(number).done) {
      bench.step();
      uint64_t value = word(pixel);
      if (!commit && (value & kDataBits) == fresh) commit = bench.cycle();
      if (value == clean && !commit && !scrubbed) scrubbed = bench.cycle();
      if (value == clean && commit && !stale) stale = bench.cycle();
    }
    bench.wait_i2c(number);
    if (!commit) return give_up("the commit of pixel " + std::to_string(pixel) + " was not seen");
    writebacks += scrubbed != 0;
    int64_t before_due = static_cast<int64_t>(due) - static_cast<int64_t>(commit);
    bool race = before_due >= 0 && before_due < gap;
    std::printf("  scrub: pixel %d committed %" PRId64 " cycles before the write-back slot%s\n",
                pixel, before_due, race ? ", after the read" : "");
    if (stale)
      bench.error("pixel " + std::to_string(pixel) + ": the scrubber wrote back the old word " +
                  std::to_string(stale - commit) + " cycles after the commit");
    if (race && scrubbed)
      bench.error("pixel " + std::to_string(pixel) + ": written back before a commit that came "
                  "after the read");
    if (before_due < 0 && !scrubbed)
      bench.error("pixel " + std::to_string(pixel) + ": no write-back before a late commit");
    raced += race;
  }
  if (!raced)
    bench.error("no commit landed between the scrubber's read and its write-back");

  // hits of the committed pixels see the I2C words
  bench.run(100);
  InputFrame frame = empty_frame(bench, 1);
  for (int pixel : pixels)
    frame.hits.push_back(bench.hits.hit(frame, pixel / kRows, pixel % kRows, 1));
  frame.hits.push_back(bench.hits.hit(frame, first / kRows, first % kRows, 0));
  send_and_wait(bench, frame, 100);
  bench.rules.counter_range[counter::kCoefSingle] = {static_cast<uint16_t>(writebacks),
                                                     static_cast<uint16_t>(writebacks)};
  bench.rules.status_ignored = sticky::kCoefficient;
  bench.rules.status_required = sticky::kCoefficient;
  bench.finish();
}

}  // namespace

void add_state_tests(std::vector<TestCase>& tests) {
  const std::vector<TestCase> states = {
      {"bank_states", 91, 400000, false, bank_states},
      {"cut_while_waiting", 92, 400000, false, cut_while_waiting},
      {"settings_while_waiting", 93, 400000, false, settings_while_waiting},
      {"dropped_run_overflow", 94, 400000, false, dropped_run_overflow},
      {"dropped_run_limit", 95, 400000, false, dropped_run_limit},
      {"receiver_kinds", 96, 400000, false, receiver_kinds},
      {"claim_count_flip", 97, 400000, false, claim_count_flip},
      {"fifo_full_ready", 98, 400000, false, fifo_full_ready},
      {"scrub_commit_race", 99, 400000, false, scrub_commit_race},
  };
  tests.insert(tests.end(), states.begin(), states.end());
}

}  // namespace ctb
