#include <algorithm>
#include <cstdio>

#include "tests.h"

namespace ctb {

namespace {

constexpr int kCalExact = 125;  // bin width 6,400, so a = 25 x TOA with zero coefficients
constexpr int kPsPerToa = 25;
constexpr uint16_t kTimeCut = 250;

Hit plain_hit(const InputFrame& frame, int column, int row, int offset, int toa, int tot) {
  Hit hit;
  hit.column = column;
  hit.row = row;
  hit.toa = toa;
  hit.tot = tot;
  hit.cal = kCalExact;
  hit.tag = frame.tag_of(offset);
  return hit;
}

// LINK RESETS

// A link reset cuts a frame after every number of its words, then the frame is resent.
void link_reset_positions(Bench& bench) {
  begin(bench);
  int l1id = 0;
  for (double fill : {0.0, 0.3}) {
    bench.link.set_fill(fill);
    InputFrame frame = empty_frame(bench, 0);
    bench.hits.add_cluster(frame, 6, 6, 1, 2);
    int length = static_cast<int>(frame.words().size());
    for (int cut = 1; cut <= length; ++cut) {
      frame.l1id = l1id++;
      frame.status = static_cast<uint16_t>(bench.random() & 0x3BF);
      bench.link.cut_next(cut);
      send_and_wait(bench, frame, 60);
    }
  }

  // link resets during a sync burst and between frames
  bench.link.set_fill(0.0);
  for (int round = 0; round < 4; ++round) {
    bench.link.link_reset();
    bench.run(5 + bench.random() % 10);
    bench.link.link_reset();
    send_and_wait(bench, bench.next_frame(TrafficSetup()), 10);
  }

  // a link reset after trailer word 0 where the syncs form a matching CRC
  link_reset_after_trailer(bench);
  bench.finish();
}

// DATA WORDS EQUAL TO THE LINK PATTERNS

Hit hit_with_word1(const InputFrame& frame, uint16_t word, int column, int row) {
  Hit hit = plain_hit(frame, column, row, 1, 0, 0);
  hit.toa = (word >> 13) | 0x100;
  hit.tot = (word >> 4) & 0x1FF;
  hit.cal = (word & 0xF) << 6 | 0x20;
  return hit;
}

Hit hit_with_word2(InputFrame& frame, uint16_t word, int column, int row) {
  Hit hit = plain_hit(frame, column, row, 1, 300, 200);
  hit.tag = word & 0x3FF;
  hit.cal = 2 << 6 | word >> 10;
  frame.tag = (hit.tag + frame.before - 1 + kTagModulus) % kTagModulus;  // offset 1
  return hit;
}

void data_patterns(Bench& bench) {
  begin(bench);
  const std::vector<uint16_t> patterns = {kSyncWord, kIdleWord, kFillWord, 0x1005,
                                          0x2001,    0x8000,    0x0000,    0xFFFF};
  int l1id = 0;
  for (uint16_t pattern : patterns) {
    // the calibration code 150 at tag 707 gives hit word 2 equal to the sync word
    InputFrame frame = empty_frame(bench, l1id++);
    frame.before = 1;
    Hit second = hit_with_word2(frame, pattern, 4, 4);
    frame.hits.push_back(second);
    frame.hits.push_back(plain_hit(frame, 9, 9, 1, 200, 100));
    send_and_wait(bench, frame, 30);

    frame = empty_frame(bench, l1id++);
    frame.hits.push_back(hit_with_word1(frame, pattern, 2, 3));
    frame.hits.push_back(hit_with_word1(frame, pattern, 2, 4));
    send_and_wait(bench, frame, 30);
  }

  // header words 1 and 2 equal to idle and sync, status equal to sync
  InputFrame frame = empty_frame(bench, l1id++);
  frame.bcid = 0x4B7;
  frame.trigger_type = 2;
  frame.tag = 0x16B;
  frame.before = 0;
  frame.after = 3;
  frame.hits.push_back(plain_hit(frame, 1, 1, 0, 500, 50));
  frame.status = kSyncWord;
  send_and_wait(bench, frame, 30);

  // a CRC equal to the sync word, then an idle and then a sync as the deciding word
  for (bool sync_next : {false, true}) {
    InputFrame crafted = empty_frame(bench, l1id++);
    crafted.hits.push_back(plain_hit(crafted, 3, 3, 1, 0, 77));
    for (int toa = 0; toa <= kToaMax; ++toa) {
      bool found = false;
      for (int bcid = 0; bcid < 4096 && !found; ++bcid) {
        crafted.hits[0].toa = toa;
        crafted.bcid = bcid;
        found = crafted.words().back() == kSyncWord;
      }
      if (found) break;
    }
    if (crafted.words().back() != kSyncWord) {
      bench.error("no frame with a CRC equal to the sync word found");
      break;
    }
    bench.link.send(crafted);
    if (sync_next) bench.link.send_words({kSyncWord}, false);
    bench.link.idle(30);
    while (bench.link.busy()) bench.step();
  }
  bench.finish();
}

// RESET ENDING IN A FRAME

void reset_mid_frame(Bench& bench) {
  begin(bench);
  TrafficSetup setup;
  setup.occupancy = 0.08;
  for (int round = 0; round < 6; ++round) {
    for (int index = 0; index < 3; ++index) bench.link.send(bench.next_frame(setup));
    bench.run(20 + bench.random() % 120);
    bench.reset(1 + static_cast<int>(bench.random() % 4));
    while (bench.link.busy()) bench.step();
    bench.link.idle(40);
    for (int index = 0; index < 3; ++index) bench.link.send(bench.next_frame(setup));
    while (bench.link.busy()) bench.step();
    bench.drain();
  }
  bench.finish();
}

// CLUSTERING CORNERS

void cluster_boundaries(Bench& bench) {
  begin(bench);
  int l1id = 0;
  for (int column : {3, 7, 11, 0, 15}) {
    for (int row : {0, 7, 15}) {
      InputFrame frame = empty_frame(bench, l1id++);
      bench.hits.add_cluster(frame, column, row, 1, 9);
      // a neighbour in the crossing before and after, never claimed
      frame.hits.push_back(bench.hits.hit(frame, std::min(column + 1, 15), row, 0));
      frame.hits.push_back(bench.hits.hit(frame, std::max(column - 1, 0), row, 2));
      bench.hits.order_by_quadrant(frame);
      send_and_wait(bench, frame, 40);
    }
  }
  // a chain across every quadrant boundary in one row
  InputFrame chain = empty_frame(bench, l1id++);
  for (int column = 0; column < kColumns; ++column)
    chain.hits.push_back(plain_hit(chain, column, 5, 1, 400 + column, 400 - 20 * column));
  send_and_wait(bench, chain, 40);
  bench.finish();
}

void tot_ties(Bench& bench) {
  begin(bench);
  int l1id = 0;
  for (bool singles : {false, true}) {
    set_mode(bench, singles, true);
    // a block of nine with one TOT
    InputFrame frame = empty_frame(bench, l1id++);
    for (int column = 4; column <= 6; ++column)
      for (int row = 4; row <= 6; ++row)
        frame.hits.push_back(plain_hit(frame, column, row, 1, 300, 200));
    std::shuffle(frame.hits.begin(), frame.hits.end(), bench.random);
    send_and_wait(bench, frame, 40);

    // one pixel in three crossings with one TOT, and its neighbour
    frame = empty_frame(bench, l1id++);
    for (int offset : {2, 0, 1}) frame.hits.push_back(plain_hit(frame, 8, 8, offset, 300, 150));
    frame.hits.push_back(plain_hit(frame, 8, 9, 1, 305, 150));
    send_and_wait(bench, frame, 40);

    // two seeds of one TOT side by side
    frame = empty_frame(bench, l1id++);
    frame.hits.push_back(plain_hit(frame, 10, 2, 1, 100, 400));
    frame.hits.push_back(plain_hit(frame, 11, 2, 1, 100, 400));
    frame.hits.push_back(plain_hit(frame, 12, 2, 1, 100, 400));
    frame.hits.push_back(plain_hit(frame, 11, 3, 1, 100, 399));
    send_and_wait(bench, frame, 40);
  }
  bench.finish();
}

// Hits equal in TOT, pixel and offset keep their order of arrival, and a seed claims every
// one of them that is its neighbour.
void equal_keys(Bench& bench) {
  begin(bench);
  int l1id = 0;
  for (bool singles : {false, true}) {
    set_mode(bench, singles, true);
    InputFrame frame = empty_frame(bench, l1id++);
    frame.hits.push_back(plain_hit(frame, 8, 8, 1, 300, 150));
    frame.hits.push_back(plain_hit(frame, 8, 9, 1, 305, 150));
    frame.hits.push_back(plain_hit(frame, 8, 9, 1, 310, 150));
    frame.hits.push_back(plain_hit(frame, 8, 9, 1, 300, 150));
    send_and_wait(bench, frame, 40);

    // equal seeds, the later ones outside the time cut of the first
    frame = empty_frame(bench, l1id++);
    frame.hits.push_back(plain_hit(frame, 3, 3, 0, 100, 200));
    frame.hits.push_back(plain_hit(frame, 3, 3, 0, 600, 200));
    frame.hits.push_back(plain_hit(frame, 3, 4, 0, 600, 50));
    send_and_wait(bench, frame, 40);
  }
  bench.finish();
}

// Times are 25 ps a TOA count here, so neighbours 10 counts away sit exactly on a cut of 250.
void time_cut_edges(Bench& bench) {
  begin(bench);
  int l1id = 0;
  for (uint16_t cut : {kTimeCut, uint16_t(249), uint16_t(251), uint16_t(0), uint16_t(25),
                       uint16_t(0xFFFF)}) {
    quiet_write(bench, reg::kTimeCut, cut);
    for (bool correct : {true, false}) {
      set_mode(bench, false, correct);
      InputFrame frame = empty_frame(bench, l1id++);
      int seed_toa = 500;
      frame.hits.push_back(plain_hit(frame, 7, 7, 1, seed_toa, 300));
      const int steps[8] = {10, -10, 11, -11, 9, 0, 1, -1};  // TOA counts from the seed
      int index = 0;
      for (int dc = -1; dc <= 1; ++dc)
        for (int dr = -1; dr <= 1; ++dr) {
          if (dc == 0 && dr == 0) continue;
          int toa = seed_toa + steps[index];
          frame.hits.push_back(plain_hit(frame, 7 + dc, 7 + dr, 1, toa, 101 + index));
          ++index;
        }
      send_and_wait(bench, frame, 40);
    }
  }
  std::printf("  time cut: TOA steps of %d ps\n", kPsPerToa);
  bench.finish();
}

void pixel_two_crossings(Bench& bench) {
  begin(bench);
  for (int l1id = 0; l1id < 6; ++l1id) {
    InputFrame frame = empty_frame(bench, l1id);
    frame.before = 2;
    frame.after = 2;
    for (int offset = 0; offset < 5; ++offset) {
      frame.hits.push_back(plain_hit(frame, 5, 5, offset, 300, 200 + offset));
      if (offset % 2) frame.hits.push_back(plain_hit(frame, 5, 6, offset, 302, 100));
    }
    frame.hits.push_back(plain_hit(frame, 4, 4, (l1id + 1) % 5, 299, 250));
    std::shuffle(frame.hits.begin(), frame.hits.end(), bench.random);
    send_and_wait(bench, frame, 40);
  }
  // offsets past 15 and tags that wrap
  InputFrame wide = empty_frame(bench, 7);
  wide.tag = 3;
  wide.before = 7;
  wide.after = 7;
  for (int offset : {0, 6, 7, 8, 14}) wide.hits.push_back(plain_hit(wide, 2, 2, offset, 100, 90));
  Hit far = plain_hit(wide, 2, 3, 0, 100, 80);
  far.tag = 500;
  wide.hits.push_back(far);
  send_and_wait(bench, wide, 40);
  bench.finish();
}

// INPUT ERRORS

void input_errors(Bench& bench) {
  begin(bench);
  TrafficSetup setup;
  setup.occupancy = 0.01;
  auto frame_with_hits = [&bench, &setup]() {
    InputFrame frame = bench.next_frame(setup);
    while (frame.hits.size() < 2) frame.hits.push_back(bench.hits.hit(frame, 3, 4, 1));
    return frame;
  };

  // wrong CRC, hit count one over and one under
  InputFrame frame = frame_with_hits();
  frame.crc_error = 0x0100;
  send_and_wait(bench, frame, 20);
  frame = frame_with_hits();
  frame.count_error = 1;
  send_and_wait(bench, frame, 20);
  frame = frame_with_hits();
  frame.count_error = -1;
  send_and_wait(bench, frame, 20);

  // a flipped bit in each word of a frame in turn
  InputFrame base = frame_with_hits();
  int length = static_cast<int>(base.words().size());
  for (int position = 0; position < length; ++position) {
    InputFrame flipped = bench.next_frame(setup);
    flipped.hits = base.hits;
    std::vector<uint16_t> words = flipped.words();
    words[position] ^= static_cast<uint16_t>(1u << (bench.random() % 16));
    bench.link.send_words(words);
    bench.link.idle(20);
    while (bench.link.busy()) bench.step();
  }

  // idle, unknown and fill words inside a frame, at item starts
  for (uint16_t inside : {kIdleWord, uint16_t(0x7123), kFillWord, uint16_t(0x0000)}) {
    std::vector<uint16_t> words = frame_with_hits().words();
    words.insert(words.begin() + 6, inside);
    bench.link.send_words(words);
    bench.link.idle(20);
  }

  // a header inside a frame, and a frame cut by a sync word
  std::vector<uint16_t> first = frame_with_hits().words();
  std::vector<uint16_t> second = frame_with_hits().words();
  first.resize(6);
  first.insert(first.end(), second.begin(), second.end());
  bench.link.send_words(first);
  bench.link.idle(20);
  std::vector<uint16_t> cut = frame_with_hits().words();
  cut.resize(6);
  cut.push_back(kSyncWord);
  bench.link.send_words(cut);
  bench.link.idle(20);

  // stray hit and trailer words between frames, then a word error followed by a header
  bench.link.send_words({0x8001, 0x0203, 0x0405}, false);
  bench.link.idle(5);
  bench.link.send_words({0x2000, 0xFFFF, 0x1234}, false);
  bench.link.idle(5);
  bench.link.send_words({kFillWord, 0x7777}, false);
  bench.link.send(frame_with_hits());
  bench.link.idle(20);
  bench.link.send_words({0x8001}, false);
  bench.link.send(frame_with_hits());
  bench.link.idle(20);
  bench.link.send(frame_with_hits());
  bench.link.idle(20);
  while (bench.link.busy()) bench.step();

  // a flipped bit 15 turns hit word 0 into a header word
  flipped_hit_word(bench);
  bench.finish();
}

// The trailer's 12-bit count can never equal 4,096 hits received, so the frame fails its count
// check. The store keeps only the first hits, and the frame is also truncated and overfull.
void hit_count_4096(Bench& bench) {
  constexpr int kHits = 4096;
  begin(bench);
  InputFrame frame = empty_frame(bench, 0);
  frame.before = 7;
  frame.after = 7;
  for (int index = 0; index < kHits; ++index) {
    int pixel = index % kPixels;
    frame.hits.push_back(bench.hits.hit(frame, pixel / kRows, pixel % kRows, index / kPixels));
  }
  frame.count_error = -1;  // trailer counts 4,095
  send_and_wait(bench, frame, 100);
  bench.finish();
}

void stray_after_reset(Bench& bench) {
  begin(bench);
  for (int round = 0; round < 3; ++round) {
    bench.reset();
    bench.link.start(0);
    bench.link.send_words({0x8001, 0x1234, 0x5678, 0x2000, kFillWord, 0x7777}, false);
    bench.link.send(empty_frame(bench, 1));  // no idle or sync yet, so ignored
    bench.link.send_words({kSyncWord}, false);
    bench.link.send(empty_frame(bench, 2));
    bench.link.idle(30);
    while (bench.link.busy()) bench.step();
  }
  bench.finish();
}

// OVERFULL EVENTS

void overfull(Bench& bench) {
  begin(bench);
  int l1id = 0;
  for (bool singles : {false, true}) {
    set_mode(bench, singles, true);
    for (int hits : {128, 129, 200}) {
      InputFrame frame = empty_frame(bench, l1id++);
      std::vector<int> slots(kPixels * 3);
      for (size_t index = 0; index < slots.size(); ++index) slots[index] = static_cast<int>(index);
      std::shuffle(slots.begin(), slots.end(), bench.random);
      for (int index = 0; index < hits; ++index) {
        int pixel = slots[index] % kPixels;
        int offset = slots[index] / kPixels;
        frame.hits.push_back(bench.hits.hit(frame, pixel / kRows, pixel % kRows, offset));
      }
      send_and_wait(bench, frame, 100);
    }
  }
  bench.finish();
  if (bench.checker.tally().flagged[kFlagOverfull] != 4)
    bench.error("expected 4 overfull frames, seen " +
                std::to_string(bench.checker.tally().flagged[kFlagOverfull]));
}

// A full store under backpressure truncates and drops; ready then comes back.
void full_store(Bench& bench) {
  begin(bench);
  bench.checker.allow_run_overflow = true;
  bench.set_ready(ReadyMode::kLow);
  for (int index = 0; index < 30; ++index) {
    InputFrame frame = empty_frame(bench, index);
    bench.hits.add_isolated(frame, 60, 0);
    bench.link.send(frame);
    bench.link.idle(10);
  }
  for (int index = 30; index < 110; ++index) {
    bench.link.send(empty_frame(bench, index));
    bench.link.idle(5);
  }
  while (bench.link.busy()) bench.step();
  bench.run(500);
  bench.set_ready(ReadyMode::kRandom);
  bench.finish();
  const Tally& tally = bench.checker.tally();
  if (!tally.flagged[kFlagTruncated] || !tally.flagged[kFlagDropped])
    bench.error("expected truncated and dropped frames with the store full");
}

// CALIBRATION CODES AND COEFFICIENT ERRORS

void cal_outside(Bench& bench) {
  begin(bench);
  int l1id = 0;
  auto frame_of_codes = [&bench, &l1id](const std::vector<int>& codes) {
    InputFrame frame = empty_frame(bench, l1id++);
    int place = 0;
    for (int code : codes) {
      Hit hit = bench.hits.hit(frame, 2 * (place % 8), 2 * (place / 8), 1);
      hit.cal = code;
      frame.hits.push_back(hit);
      ++place;
    }
    send_and_wait(bench, frame, 40);
  };
  const std::vector<int> codes = {0, 1, 15, 16, 17, 99, 100, 101, 499, 500, 501, 1022, 1023};
  frame_of_codes(codes);
  quiet_write(bench, reg::kCalMin, 100);
  quiet_write(bench, reg::kCalMax, 500);
  quiet_write(bench, reg::kBinDefault, 5000);
  frame_of_codes(codes);
  quiet_write(bench, reg::kCalMin, 3);
  quiet_write(bench, reg::kCalMax, 10);
  frame_of_codes(codes);
  set_mode(bench, true, true);
  frame_of_codes(codes);
  bench.finish();
}

const UpsetInjector::Array* coefficient_table(Bench& bench) {
  for (const UpsetInjector::Array& array : bench.upsets.arrays(UpsetKind::kSram))
    if (array.words == kPixels) return &array;
  bench.error("no SRAM model of 256 words (coefficient table) found");
  return nullptr;
}

// Two flipped bits in one table word: the pixel's hits get w = 0 and the quality bit.
void coef_double_error(Bench& bench) {
  begin(bench);
  bench.run(1200);  // the clear after reset is over
  const UpsetInjector::Array* table = coefficient_table(bench);
  if (!table) return;
  int pixel = static_cast<int>(bench.random() % kPixels);
  int first_bit = static_cast<int>(bench.random() % 48);
  int second_bit = (first_bit + 1 + static_cast<int>(bench.random() % 47)) % 48;
  bench.upsets.flip(*table, table->first + pixel, first_bit);
  bench.upsets.flip(*table, table->first + pixel, second_bit);
  set_mode(bench, true, true);

  // The model keeps zero coefficients for the pixel, so only the quality bits and bit 14 differ.
  bench.checker.adjust = [pixel](fvc::Frame& frame) {
    std::vector<uint16_t>& words = frame.words;
    bool marked = false;
    for (size_t record = 3; record + 3 < words.size(); record += 3) {
      int column = words[record] >> 11 & 0xF;
      int row = words[record] >> 7 & 0xF;
      if (column * kRows + row != pixel) continue;
      words[record + 2] |= 1;
      marked = true;
    }
    if (!marked) return;
    words[words.size() - 2] |= 1u << kFlagFallback;
    words.back() = crc16(words, words.size() - 1);
  };
  for (int index = 0; index < 6; ++index) {
    InputFrame frame = empty_frame(bench, index);
    frame.hits.push_back(bench.hits.hit(frame, pixel / kRows, pixel % kRows, index % 3));
    int other = (pixel + 1 + static_cast<int>(bench.random() % 200)) % kPixels;
    frame.hits.push_back(bench.hits.hit(frame, other / kRows, other % kRows, 1));
    send_and_wait(bench, frame, 500);
  }
  bench.run(4200);
  bench.rules.counter_range[counter::kCoefDouble] = {1, 0xFFFF};
  bench.rules.status_ignored = sticky::kCoefficient;
  bench.rules.status_required = sticky::kCoefficient;
  bench.finish();
}

// A flipped bit in a loaded CAM entry fails its parity check in the clusterer.
void cam_parity(Bench& bench) {
  begin(bench);
  const std::vector<UpsetInjector::Array>& banks = bench.upsets.arrays(UpsetKind::kCam);
  if (banks.empty()) {
    bench.error("no CAM entry arrays (cam_entry_r) found");
    return;
  }
  constexpr int kTargetHits = 10;
  bench.checker.allow_internal = true;
  bench.set_ready(ReadyMode::kLow);

  // a first event with more records than the output FIFO holds keeps the clusterer busy
  InputFrame filler = empty_frame(bench, 0);
  bench.hits.add_isolated(filler, 120, 0);
  send_and_wait(bench, filler, 200);
  std::vector<std::vector<uint64_t>> before;
  for (const UpsetInjector::Array& bank : banks) {
    std::vector<uint64_t> words;
    for (int index = 0; index < bank.words; ++index)
      words.push_back(bench.upsets.word(bank, bank.first + index));
    before.push_back(words);
  }
  InputFrame target = empty_frame(bench, 1);
  bench.hits.add_isolated(target, kTargetHits, 1);
  send_and_wait(bench, target, 200);

  std::vector<std::pair<const UpsetInjector::Array*, int>> loaded;
  for (size_t bank = 0; bank < banks.size(); ++bank)
    for (int index = 0; index < kTargetHits && index < banks[bank].words; ++index)
      if (bench.upsets.word(banks[bank], banks[bank].first + index) != before[bank][index])
        loaded.push_back({&banks[bank], banks[bank].first + index});
  if (loaded.empty()) {
    bench.error("no CAM entry changed while the second event arrived");
  } else {
    const auto& entry = loaded[bench.random() % loaded.size()];
    bench.upsets.flip(*entry.first, entry.second,
                      static_cast<int>(bench.random() % entry.first->width));
  }
  bench.set_ready(ReadyMode::kHigh);
  send_and_wait(bench, empty_frame(bench, 2), 200);
  bench.rules.counter_range[counter::kCamParity] = {1, 1};
  bench.rules.counter_range[counter::kClaimErrors] = {0, 1};
  bench.rules.status_ignored = sticky::kInternal;
  bench.rules.status_required = sticky::kInternal;
  bench.finish();
  if (bench.checker.tally().flagged[kFlagInternal] != 1)
    bench.error("expected one frame with the internal error flag, seen " +
                std::to_string(bench.checker.tally().flagged[kFlagInternal]));
}

// SETTINGS BETWEEN FRAMES

void mode_changes(Bench& bench) {
  begin(bench);
  TrafficSetup setup;
  setup.occupancy = 0.05;
  const std::vector<uint16_t> cuts = {0, 50, 250, 1000, 0xFFFF};
  for (int round = 0; round < 8; ++round) {
    quiet_write(bench, reg::kMode, static_cast<uint16_t>(bench.random() % 4));
    quiet_write(bench, reg::kTimeCut, cuts[bench.random() % cuts.size()]);
    for (int index = 0; index < 4; ++index) send_and_wait(bench, bench.next_frame(setup), 30);
  }
  bench.finish();
}

}  // namespace

void add_corner_tests(std::vector<TestCase>& tests) {
  const std::vector<TestCase> corners = {
      {"link_reset_positions", 61, 400000, false, link_reset_positions},
      {"data_patterns", 62, 400000, false, data_patterns},
      {"reset_mid_frame", 63, 400000, false, reset_mid_frame},
      {"cluster_boundaries", 64, 400000, false, cluster_boundaries},
      {"tot_ties", 65, 400000, false, tot_ties},
      {"equal_keys", 76, 400000, false, equal_keys},
      {"time_cut_edges", 66, 800000, false, time_cut_edges},
      {"pixel_two_crossings", 67, 400000, false, pixel_two_crossings},
      {"input_errors", 68, 400000, false, input_errors},
      {"hit_count_4096", 77, 400000, false, hit_count_4096},
      {"stray_after_reset", 69, 400000, false, stray_after_reset},
      {"overfull", 70, 400000, false, overfull},
      {"full_store", 71, 400000, false, full_store},
      {"cal_outside", 72, 800000, false, cal_outside},
      {"coef_double_error", 73, 400000, false, coef_double_error},
      {"cam_parity", 74, 400000, false, cam_parity},
      {"mode_changes", 75, 1200000, false, mode_changes},
  };
  tests.insert(tests.end(), corners.begin(), corners.end());
}

}  // namespace ctb
