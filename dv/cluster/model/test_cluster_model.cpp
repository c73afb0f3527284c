#include <cstdio>
#include <string>
#include <vector>

#include "fv_cluster_model.h"

using namespace fvc;

namespace {

int passed = 0;
int failed = 0;

void check(bool ok, const std::string& name) {
  if (ok) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", name.c_str());
  }
}

void check_equal(long long got, long long want, const std::string& name) {
  if (got == want) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s: got %lld (0x%llx), want %lld (0x%llx)\n", name.c_str(), got,
                static_cast<unsigned long long>(got), want, static_cast<unsigned long long>(want));
  }
}

void check_words(const std::vector<uint16_t>& got, const std::vector<uint16_t>& want,
                 const std::string& name) {
  if (got == want) {
    ++passed;
    return;
  }
  ++failed;
  std::printf("FAIL %s\n  got ", name.c_str());
  for (uint16_t word : got) std::printf(" %04X", word);
  std::printf("\n  want");
  for (uint16_t word : want) std::printf(" %04X", word);
  std::printf("\n");
}

// LINK WORDS AND REGISTERS
constexpr uint16_t kIdle = 0x4B78;
constexpr uint16_t kSync = 0x5AC3;
constexpr uint16_t kFill = 0x3C96;

constexpr uint16_t kMode = 0x01;
constexpr uint16_t kTimeCut = 0x02;
constexpr uint16_t kCalMin = 0x03;
constexpr uint16_t kCalMax = 0x04;
constexpr uint16_t kBinDefault = 0x05;
constexpr uint16_t kCoefAddress = 0x06;
constexpr uint16_t kCoefC0 = 0x07;
constexpr uint16_t kCoefC1 = 0x08;
constexpr uint16_t kCoefC2 = 0x09;
constexpr uint16_t kClear = 0x0A;
constexpr uint16_t kStatus = 0x0B;
constexpr uint16_t kCounter = 0x40;

enum CounterNumber {
  kFramesIn = 0,
  kFramesOut = 1,
  kInputErrors = 2,
  kDiscarded = 3,
  kWordErrors = 4,
  kOverfull = 7,
  kCalFallbacks = 8,
  kClaimErrors = 15,
};

struct HitFields {
  unsigned column, row, toa, tot, cal, tag;
};

std::vector<uint16_t> hit_words(const HitFields& hit) {
  const uint64_t bits = (uint64_t{hit.column} << 43) | (uint64_t{hit.row} << 39) |
                        (uint64_t{hit.toa} << 29) | (uint64_t{hit.tot} << 20) |
                        (uint64_t{hit.cal} << 10) | uint64_t{hit.tag};
  return {static_cast<uint16_t>(0x8000 | (bits >> 32)), static_cast<uint16_t>(bits >> 16),
          static_cast<uint16_t>(bits)};
}

// Input frame: the header, the hits and trailer words 0 and 1, and a CRC unless one is given.
std::vector<uint16_t> input_frame(const std::vector<uint16_t>& header,
                                  const std::vector<HitFields>& hits, uint16_t status,
                                  int count = -1, int crc = -1) {
  std::vector<uint16_t> words = header;
  for (const HitFields& hit : hits) {
    for (uint16_t word : hit_words(hit)) words.push_back(word);
  }
  const unsigned hit_count = count < 0 ? hits.size() : static_cast<unsigned>(count);
  words.push_back(static_cast<uint16_t>(0x2000 | hit_count));
  words.push_back(status);
  uint16_t computed = 0xFFFF;
  for (uint16_t word : words) computed = crc16_step(computed, word, 16);
  words.push_back(crc < 0 ? computed : static_cast<uint16_t>(crc));
  return words;
}

void send(ClusterModel& model, const std::vector<uint16_t>& words) {
  for (uint16_t word : words) model.input_word(word);
}

uint16_t counter(const ClusterModel& model, int number) {
  return model.read_register(static_cast<uint16_t>(kCounter + number));
}

// The frame of the cluster test, hits in the order B, D, A, C.
const std::vector<uint16_t> kClusterHeader = {0x1123, 0x4564, 0x190A};
const HitFields kHitA = {5, 5, 100, 50, 256, 100};
const HitFields kHitB = {5, 6, 101, 40, 256, 100};
const HitFields kHitC = {6, 5, 102, 30, 256, 100};
const HitFields kHitD = {10, 10, 200, 20, 256, 101};

// TESTS
void test_crc() {
  uint16_t crc = 0xFFFF;
  for (char c : std::string("123456789")) crc = crc16_step(crc, static_cast<uint8_t>(c), 8);
  check_equal(crc, 0x29B1, "crc of 123456789");

  uint16_t by_word = crc16_step(0xFFFF, 0x3132, 16);
  uint16_t by_byte = crc16_step(crc16_step(0xFFFF, 0x31, 8), 0x32, 8);
  check_equal(by_word, by_byte, "crc word equals its two bytes");
}

void test_bin_width() {
  bool fallback = true;
  check_equal(bin_width(256, 16, 1023, 6250, &fallback), 3125, "bin of code 256");
  check(!fallback, "code 256 in range");
  check_equal(bin_width(16, 16, 1023, 6250, &fallback), 50000, "bin of code 16");
  check(!fallback, "code 16 in range");
  check_equal(bin_width(1023, 16, 1023, 6250, &fallback), 782, "bin of code 1023");
  check_equal(bin_width(300, 16, 1023, 6250, &fallback), 2666, "bin of code 300");
  check_equal(bin_width(15, 16, 1023, 6250, &fallback), 6250, "bin of code 15");
  check(fallback, "code 15 falls back");
  check_equal(bin_width(0, 16, 1023, 6250, &fallback), 6250, "bin of code 0");
  check(fallback, "code 0 falls back");
  check_equal(bin_width(1000, 16, 999, 4321, &fallback), 4321, "bin above CAL_MAX");
  check(fallback, "code above CAL_MAX falls back");
  check_equal(bin_width(100, 100, 100, 1, &fallback), 8000, "bin at CAL_MIN equal CAL_MAX");
  check(!fallback, "code at both limits in range");
}

void test_corrected_time() {
  // a = u = 1220 for toa 100, tot 50 and B 3125
  check_equal(corrected_time(100, 50, 3125, 0, 0, 0, true), 1220, "zero coefficients");
  check_equal(corrected_time(100, 50, 3125, 100, 4096, 0, true), -100, "c0 100, c1 one");
  check_equal(corrected_time(100, 50, 3125, 100, 4096, 0, false), 1220, "correction disabled");
  check_equal(corrected_time(100, 50, 3125, 0, -1, 0, true), 1221, "negative w floors");
  check_equal(corrected_time(100, 50, 3125, 0, 0, -1000, true), 1226, "negative c2 floors");
  check_equal(corrected_time(100, 50, 3125, 7, 0, 1000, true), 1208, "positive c2");
  check_equal(corrected_time(1023, 511, 782, -5, 3, -2, true), 3128, "code 1023 mixed signs");
  check_equal(corrected_time(1023, 511, 50000, 0, 0, 0, false), 32767, "saturates high, w 0");
  check_equal(corrected_time(1023, 511, 50000, 32767, 32767, 32767, true), -32768,
              "saturates low");
  check_equal(corrected_time(1023, 511, 50000, -32768, -32768, -32768, true), 32767,
              "saturates high, negative w");
  check_equal(corrected_time(0, 0, 3125, 32767, 0, 0, true), -32767, "c0 alone");
}

void test_registers() {
  ClusterModel model;
  check_equal(model.read_register(0x00), 0xC1E0, "ID");
  check_equal(model.read_register(kMode), 2, "MODE reset");
  check_equal(model.read_register(kTimeCut), 250, "TIME_CUT reset");
  check_equal(model.read_register(kCalMin), 16, "CAL_MIN reset");
  check_equal(model.read_register(kCalMax), 1023, "CAL_MAX reset");
  check_equal(model.read_register(kBinDefault), 6250, "BIN_DEFAULT reset");
  check_equal(model.read_register(0x0C), 0, "STORE_LEVEL");
  check_equal(model.read_register(0x0D), 0, "unmapped address");
  check_equal(model.read_register(0x50), 0, "above the counters");

  model.write_register(kMode, 0xFFFF);
  check_equal(model.read_register(kMode), 3, "MODE field");
  model.write_register(kCalMin, 5);
  check_equal(model.read_register(kCalMin), 16, "CAL_MIN below 16");
  model.write_register(kCalMin, 0x0420);
  check_equal(model.read_register(kCalMin), 0x20, "CAL_MIN field bits first");
  model.write_register(kCalMin, 0x0408);
  check_equal(model.read_register(kCalMin), 16, "CAL_MIN field then floor");
  model.write_register(kCalMax, 0xFC05);
  check_equal(model.read_register(kCalMax), 5, "CAL_MAX field");
  model.write_register(0x00, 0x1234);
  check_equal(model.read_register(0x00), 0xC1E0, "ID read only");
  model.write_register(kClear, 3);
  check_equal(model.read_register(kClear), 0, "CLEAR reads 0");

  // Coefficient access: commit, advance and reload
  model.write_register(kCoefAddress, 0x1FE);
  check_equal(model.read_register(kCoefAddress), 0xFE, "COEF_ADDRESS field");
  model.write_register(kCoefC0, 0x8000);
  model.write_register(kCoefC1, 0x7FFF);
  model.write_register(kCoefC2, 0x1234);
  check_equal(model.read_register(kCoefAddress), 0xFF, "COEF_ADDRESS advances");
  check_equal(model.read_register(kCoefC0), 0, "next word loaded, c0");
  check_equal(model.read_register(kCoefC2), 0, "next word loaded, c2");
  model.write_register(kCoefC0, 1);
  model.write_register(kCoefC1, 2);
  model.write_register(kCoefC2, 3);
  check_equal(model.read_register(kCoefAddress), 0x00, "COEF_ADDRESS wraps");
  model.write_register(kCoefAddress, 0xFE);
  check_equal(model.read_register(kCoefC0), 0x8000, "loaded c0");
  check_equal(model.read_register(kCoefC1), 0x7FFF, "loaded c1");
  check_equal(model.read_register(kCoefC2), 0x1234, "loaded c2");
  model.write_register(kCoefAddress, 0xFF);
  check_equal(model.read_register(kCoefC1), 2, "loaded c1 of 255");

  model.reset();
  check_equal(model.read_register(kMode), 2, "MODE after reset");
  model.write_register(kCoefAddress, 0xFE);
  check_equal(model.read_register(kCoefC0), 0, "coefficients zero after reset");
}

void test_cluster_frame() {
  ClusterModel model;
  model.input_word(kSync);
  send(model, input_frame(kClusterHeader, {kHitB, kHitD, kHitA, kHitC}, 0x1005));
  check_equal(model.frames_pending(), 0, "frame decided one word after the CRC");
  model.input_word(kIdle);

  Frame frame;
  check(model.pop_frame(&frame), "cluster frame sent");
  check_words(frame.words,
              {0x1123, 0x4564, 0x190A, 0xAA8A, 0x8026, 0x20F0, 0xD510, 0x004C, 0x4828, 0x2002,
               0x0005, 0x3E0F},
              "cluster frame words");
  check_equal(frame.l1id, 0x123, "cluster frame L1ID");
  check_equal(frame.roc_status, 0x005, "cluster frame readout status");
  check_equal(frame.stored_hits, 4, "cluster frame hits");
  check(!model.pop_frame(&frame), "one frame only");
  check_equal(counter(model, kFramesIn), 1, "frames in");
  check_equal(counter(model, kFramesOut), 1, "frames out");
  check_equal(model.read_register(kStatus), 0, "no sticky status");
}

void test_single_hit_mode() {
  ClusterModel model;
  model.write_register(kMode, 3);
  model.input_word(kIdle);
  send(model, input_frame(kClusterHeader, {kHitB, kHitD, kHitA, kHitC}, 0x1005));
  model.write_register(kMode, 2);  // after header word 0, so the event keeps single hits
  model.input_word(kIdle);

  Frame frame;
  check(model.pop_frame(&frame), "single-hit frame sent");
  check_words(frame.words,
              {0x1123, 0x4564, 0x190A, 0xAB08, 0x0026, 0x8050, 0xD510, 0x004C, 0x4828, 0xAA88,
               0x0026, 0x2064, 0xB288, 0x0026, 0xE83C, 0x2004, 0x0005, 0xA54C},
              "single-hit frame words");
}

void test_mask_and_time_cut() {
  ClusterModel model;
  model.write_register(kCalMax, 16);
  model.write_register(kBinDefault, 256);  // a = toa for every fallback hit
  model.write_register(kTimeCut, 10);
  model.input_word(kSync);

  const std::vector<HitFields> hits = {
      {8, 8, 500, 100, 0, 0}, {7, 7, 505, 10, 0, 0}, {7, 8, 510, 11, 0, 0},
      {7, 9, 490, 12, 0, 0},  {8, 7, 495, 13, 0, 0}, {8, 9, 500, 14, 0, 0},
      {9, 7, 501, 15, 0, 0},  {9, 8, 499, 16, 0, 0}, {9, 9, 511, 17, 0, 0},
      {8, 8, 500, 5, 0, 1}};
  send(model, input_frame({0x1010, 0x0000, 0x0000}, hits, 0x0000));
  model.input_word(kIdle);

  Frame frame;
  check(model.pop_frame(&frame), "mask frame sent");
  check_words(frame.words,
              {0x1010, 0x0000, 0x0000, 0xC403, 0xF80F, 0xA17F, 0xCC80, 0x000F, 0xF823, 0xC408,
               0x000F, 0xA00B, 0x2003, 0x4000, 0x84A5},
              "mask frame words");
  check_equal(counter(model, kCalFallbacks), 10, "calibration fallbacks");
}

void test_order_keys() {
  ClusterModel model;
  model.input_word(kSync);
  // Equal TOT: pixel, then offset, then arrival decide. Same-pixel hits never claim each other.
  const std::vector<HitFields> hits = {
      {2, 2, 100, 20, 256, 3}, {2, 2, 200, 20, 256, 1}, {1, 15, 100, 20, 256, 0},
      {2, 2, 100, 20, 256, 1}};
  send(model, input_frame({0x1080, 0x0000, 0x0000}, hits, 0x0000));
  model.input_word(kIdle);

  Frame frame;
  check(model.pop_frame(&frame), "order frame sent");
  check_words(frame.words,
              {0x1080, 0x0000, 0x0000, 0x8F80, 0x0026, 0x2028, 0x9108, 0x004C, 0x4828, 0x9108,
               0x0026, 0x2028, 0x9118, 0x0026, 0x2028, 0x2004, 0x0000, 0xCC5A},
              "order frame words");
}

// Three hits of one neighbour pixel in the seed's crossing: one mask bit, TOT sum open, frame
// flagged with status bit 15. Times are 25 ps a TOA count at code 125.
void test_pixel_claimed_twice() {
  const std::vector<uint16_t> header = {0x1040, 0x0000, 0x1909};
  const std::vector<HitFields> hits = {
      {8, 8, 300, 150, 125, 100}, {8, 9, 305, 150, 125, 100}, {8, 9, 310, 150, 125, 100},
      {8, 9, 300, 150, 125, 100}};
  ClusterModel model;
  model.input_word(kSync);
  send(model, input_frame(header, hits, 0x0000));
  model.input_word(kIdle);

  Frame frame;
  check(model.pop_frame(&frame), "frame with a pixel claimed twice sent");
  check_words(std::vector<uint16_t>(frame.words.begin(), frame.words.begin() + 5),
              {0x1040, 0x0000, 0x1909, 0xC408, 0x80EA}, "pixel claimed twice: header and mask");
  check_equal(frame.words.size(), 9, "pixel claimed twice: one record");
  check_equal(frame.words[5] & ~0x07FE, 0x6000, "pixel claimed twice: time and quality");
  check_words(std::vector<uint16_t>(frame.words.begin() + 6, frame.words.end() - 1),
              {0x2001, 0x8000}, "pixel claimed twice: trailer with status bit 15");
  check_words(frame.undefined, {0, 0, 0, 0, 0, 0x07FE, 0, 0, 0xFFFF},
              "pixel claimed twice: TOT sum and CRC open");
  check_equal(counter(model, kClaimErrors), 1, "pixel claimed twice: claim error counted");
  check_equal(model.read_register(kStatus), 0x10, "pixel claimed twice: sticky internal");

  // any TOT sum passes with its own CRC, nothing else
  std::vector<uint16_t> seen = {0x1040, 0x0000, 0x1909, 0xC408, 0x80EA, 0x6258, 0x2001, 0x8000};
  auto with_crc = [](std::vector<uint16_t> words) {
    uint16_t crc = 0xFFFF;
    for (uint16_t word : words) crc = crc16_step(crc, word, 16);
    words.push_back(crc);
    return words;
  };
  check(frame_matches(frame, with_crc(seen)), "pixel claimed twice: TOT sum 300 matches");
  std::vector<uint16_t> bad_crc = with_crc(seen);
  bad_crc.back() ^= 1;
  check(!frame_matches(frame, bad_crc), "pixel claimed twice: wrong CRC differs");
  std::vector<uint16_t> no_flag = seen;
  no_flag[7] = 0x0000;
  check(!frame_matches(frame, with_crc(no_flag)), "pixel claimed twice: missing flag differs");
  std::vector<uint16_t> quality = seen;
  quality[5] |= 1;
  check(!frame_matches(frame, with_crc(quality)), "pixel claimed twice: quality bit differs");

  // in single-hit mode every hit is its own record
  model.write_register(kMode, 3);
  send(model, input_frame({0x1041, 0x0000, 0x1909}, hits, 0x0000));
  model.input_word(kIdle);
  check(model.pop_frame(&frame), "single hits of one pixel sent");
  check_equal(frame.words.size(), 18, "single hits of one pixel: four records");
  check(frame.undefined.empty() && frame.words[16] == 0x0000,
        "single hits of one pixel: nothing open, no flag");

  // a second hit of the pixel outside the time cut seeds a record of its own
  model.write_register(kMode, 2);
  send(model, input_frame({0x1042, 0x0000, 0x1909},
                          {hits[0], hits[1], {8, 9, 400, 150, 125, 100}}, 0x0000));
  model.input_word(kIdle);
  check(model.pop_frame(&frame), "one pixel inside and outside the cut sent");
  check_equal(frame.words.size(), 12, "one pixel inside and outside the cut: two records");
  check(frame.undefined.empty() && frame.words[10] == 0x0000,
        "one pixel inside and outside the cut: nothing open, no flag");
  check_equal(counter(model, kClaimErrors), 1, "claim error counted once");
}

void test_coefficients_in_frame() {
  ClusterModel model;
  model.write_register(kCoefAddress, 5 * 16 + 5);
  model.write_register(kCoefC0, 100);
  model.write_register(kCoefC1, 4096);
  model.write_register(kCoefC2, 0);
  model.input_word(kSync);
  send(model, input_frame({0x1050, 0x0000, 0x0000}, {{5, 5, 100, 50, 256, 0}}, 0x0000));
  model.input_word(kIdle);

  Frame frame;
  check(model.pop_frame(&frame), "corrected frame sent");
  check_words(frame.words, {0x1050, 0x0000, 0x0000, 0xAA80, 0x07FC, 0xE064, 0x2001, 0x0000, 0x7ABE},
              "corrected frame words");
}

void test_cut_frame() {
  ClusterModel model;
  model.input_word(kSync);
  const HitFields hit = {1, 2, 300, 7, 256, 0};

  // CRC word replaced by a sync word, then a sync word
  std::vector<uint16_t> words = input_frame({0x1020, 0x0100, 0x0000}, {hit}, 0x0203, -1, kSync);
  check(input_frame({0x1020, 0x0100, 0x0000}, {hit}, 0x0203).back() != kSync, "CRC is not sync");
  send(model, words);
  model.input_word(kSync);
  check_equal(model.frames_pending(), 0, "cut at the decision, no frame");
  check_equal(counter(model, kDiscarded), 1, "discarded after the trailer");

  // sync word at an item start
  send(model, {0x1021, 0x0100, 0x0000});
  send(model, hit_words(hit));
  model.input_word(kSync);
  check_equal(model.frames_pending(), 0, "cut inside the frame, no frame");
  check_equal(counter(model, kDiscarded), 2, "discarded inside the frame");
  check_equal(counter(model, kInputErrors), 0, "cut frames are no input errors");
  check_equal(model.read_register(kStatus), 1, "sticky input bit");

  // armed again: the next frame is taken
  send(model, input_frame({0x1022, 0x0000, 0x0000}, {}, 0x0000));
  model.input_word(kIdle);
  check_equal(model.frames_pending(), 1, "frame after the cut");
  check_equal(counter(model, kFramesIn), 3, "frames in with cuts");

  // CRC word equal to sync but decided by an idle word: kept with the input error
  send(model, words);
  model.input_word(kIdle);
  check_equal(model.frames_pending(), 2, "sync CRC without sync after it is kept");
  check_equal(counter(model, kInputErrors), 1, "kept with an input error");
}

void test_sync_trailer() {
  // Sync status, CRC and deciding word
  ClusterModel model;
  model.input_word(kSync);
  send(model, {0x1123, 0x0824, 0x4A09, 0x2000, kSync, kSync, kSync});
  check_equal(model.frames_pending(), 0, "sync status and CRC is a cut");
  check_equal(counter(model, kFramesIn), 1, "sync status frame counted in");
  check_equal(counter(model, kDiscarded), 1, "sync status frame discarded");
  check_equal(counter(model, kInputErrors), 0, "sync status cut is no input error");
  check_equal(counter(model, kWordErrors), 0, "sync status cut is no word error");
  check_equal(model.read_register(kStatus), 1, "sticky input bit for the sync status cut");

  // Resend with the link-reset bit
  send(model, {0x1123, 0x0824, 0x4A09, 0x2000, 0x0040, 0x1A5C, kIdle});
  Frame frame;
  check(model.pop_frame(&frame), "resend after the sync status cut sent");
  check_words(frame.words, {0x1123, 0x0824, 0x4A09, 0x2000, 0x0040, 0x1A5C}, "resend words");
  check_equal(counter(model, kFramesOut), 1, "resend counted out");

  // The same frame decided by an idle word is complete.
  ClusterModel kept;
  kept.input_word(kSync);
  send(kept, {0x1123, 0x0824, 0x4A09, 0x2000, kSync, kSync, kIdle});
  check(kept.pop_frame(&frame), "sync CRC decided by idle sent");
  check_words(frame.words, {0x1123, 0x0824, 0x4A09, 0x2000, 0x02C3, 0xDDD5},
              "sync CRC decided by idle words");
  check_equal(frame.roc_status, 0x2C3, "sync CRC decided by idle readout status");
  check_equal(counter(kept, kInputErrors), 0, "sync CRC decided by idle is complete");
  check_equal(counter(kept, kDiscarded), 0, "sync CRC decided by idle not discarded");

  // With only the status word a sync word, the frame is kept with its CRC error.
  ClusterModel status_only;
  status_only.input_word(kSync);
  send(status_only, {0x1123, 0x0824, 0x4A09, 0x2000, kSync, 0x1234, kSync});
  check(status_only.pop_frame(&frame), "sync status with another CRC word sent");
  check_words(frame.words, {0x1123, 0x0824, 0x4A09, 0x2000, 0x06C3, 0x1111},
              "sync status with another CRC word words");
  check_equal(counter(status_only, kInputErrors), 1, "sync status with another CRC word flagged");
  check_equal(counter(status_only, kDiscarded), 0, "sync status with another CRC word kept");

  // A true CRC equal to the sync word followed by a sync word is taken as complete.
  ClusterModel limit;
  limit.input_word(kSync);
  send(limit, {0x1036, 0x0100, 0x0000, 0x2000, 0x023A, kSync, kSync});
  check(limit.pop_frame(&frame), "true sync CRC then sync sent");
  check_words(frame.words, {0x1036, 0x0100, 0x0000, 0x2000, 0x023A, 0x5AC3},
              "true sync CRC then sync words");
  check_equal(counter(limit, kInputErrors), 0, "true sync CRC then sync is complete");
  check_equal(counter(limit, kDiscarded), 0, "true sync CRC then sync not discarded");
}

void test_crc_error() {
  ClusterModel model;
  model.input_word(kSync);
  send(model, input_frame({0x1020, 0x0100, 0x0000}, {{1, 2, 300, 7, 256, 0}}, 0x0203, -1, 0x5027));
  model.input_word(kIdle);

  Frame frame;
  check(model.pop_frame(&frame), "CRC error frame sent");
  check_words(frame.words, {0x1020, 0x0100, 0x0000, 0x8900, 0x0072, 0x700E, 0x2001, 0x0603, 0x9A42},
              "CRC error frame words");
  check_equal(counter(model, kInputErrors), 1, "input errors");
  check_equal(model.read_register(kStatus), 1, "sticky input bit");

  // the same frame with its right CRC and a wrong hit count
  send(model, input_frame({0x1020, 0x0100, 0x0000}, {{1, 2, 300, 7, 256, 0}}, 0x0203, 2));
  model.input_word(kIdle);
  check(model.pop_frame(&frame), "count error frame sent");
  check_equal(frame.words[7], 0x0603, "count error flagged");
  check_equal(counter(model, kInputErrors), 2, "input errors with the count");
}

void test_header_inside_frame() {
  ClusterModel model;
  model.input_word(kSync);
  send(model, {0x1030, 0x0100, 0x0000});
  send(model, hit_words({1, 2, 300, 7, 256, 0}));
  send(model, input_frame({0x1031, 0x0200, 0x0000}, {}, 0x0001));
  model.input_word(kIdle);

  Frame frame;
  check(model.pop_frame(&frame), "closed frame sent");
  check_words(frame.words, {0x1030, 0x0100, 0x0000, 0x8900, 0x0072, 0x700E, 0x2001, 0x0400, 0x82C9},
              "closed frame words");
  check_equal(frame.roc_status, 0, "closed frame readout status");
  check(model.pop_frame(&frame), "second frame sent");
  check_words(frame.words, {0x1031, 0x0200, 0x0000, 0x2000, 0x0001, 0xC247}, "second frame words");
  check_equal(counter(model, kFramesIn), 2, "both frames counted in");
  check_equal(counter(model, kInputErrors), 1, "one input error");
  check_equal(counter(model, kWordErrors), 0, "next L1ID is no word error");
}

void test_header_with_l1id_zero() {
  ClusterModel model;
  model.input_word(kSync);
  send(model, {0x1555, 0x0100, 0x0000});
  send(model, hit_words({1, 2, 300, 7, 256, 0}));
  send(model, input_frame({0x1000, 0x0200, 0x0000}, {}, 0x0001));
  model.input_word(kIdle);

  Frame frame;
  check(model.pop_frame(&frame), "frame closed by L1ID 0 sent");
  check_words(frame.words, {0x1555, 0x0100, 0x0000, 0x8900, 0x0072, 0x700E, 0x2001, 0x0400, 0x286C},
              "frame closed by L1ID 0 words");
  check(model.pop_frame(&frame), "frame of L1ID 0 sent");
  check_words(frame.words, {0x1000, 0x0200, 0x0000, 0x2000, 0x0001, 0xDD66},
              "frame of L1ID 0 words");
  check(!model.pop_frame(&frame), "two frames only with L1ID 0");
  check_equal(counter(model, kFramesIn), 2, "L1ID 0 counted in");
  check_equal(counter(model, kInputErrors), 1, "L1ID 0 closes with one input error");
  check_equal(counter(model, kWordErrors), 0, "L1ID 0 is no word error");
}

void test_header_out_of_sequence() {
  ClusterModel model;
  model.input_word(kSync);
  send(model, {0x1030, 0x0100, 0x0000});
  send(model, hit_words({1, 2, 300, 7, 256, 0}));

  // L1ID 0x032 is skipped, and so are its two unknown words. L1ID 0x030 is skipped as well.
  send(model, {0x1032, 0x0200, 0x0000});
  model.input_word(0x1030);
  send(model, {0x2001, 0x0000, 0x48AD});
  check_equal(model.frames_pending(), 0, "out-of-sequence header opens no frame");
  model.input_word(kIdle);

  Frame frame;
  check(model.pop_frame(&frame), "frame with skipped headers sent");
  check_words(frame.words, {0x1030, 0x0100, 0x0000, 0x8900, 0x0072, 0x700E, 0x2001, 0x0400, 0x82C9},
              "frame with skipped headers words");
  check_equal(frame.roc_status, 0, "frame with skipped headers readout status");
  check(!model.pop_frame(&frame), "one frame only with skipped headers");
  check_equal(counter(model, kFramesIn), 1, "skipped headers not counted in");
  check_equal(counter(model, kWordErrors), 4, "skipped header words are word errors");
  check_equal(counter(model, kInputErrors), 1, "one input error for skipped headers");
  check_equal(counter(model, kDiscarded), 0, "skipped headers discard nothing");
  check_equal(model.read_register(kStatus), 1, "sticky input bit for skipped headers");
}

void test_skipped_words() {
  ClusterModel model;
  model.input_word(kIdle);
  std::vector<uint16_t> words = input_frame(kClusterHeader, {kHitB, kHitD, kHitA, kHitC}, 0x1005);

  // Fill words between items are skipped and kept out of the CRC.
  std::vector<uint16_t> filled(words.begin(), words.begin() + 3);
  filled.push_back(kFill);
  filled.insert(filled.end(), words.begin() + 3, words.begin() + 6);
  filled.push_back(kFill);
  filled.push_back(kFill);
  filled.insert(filled.end(), words.begin() + 6, words.end());
  send(model, filled);
  model.input_word(kIdle);
  Frame frame;
  check(model.pop_frame(&frame), "frame with fill words sent");
  check_equal(frame.words.back(), 0x3E0F, "fill words leave the frame unchanged");
  check_equal(counter(model, kWordErrors), 0, "fill words are no word errors");

  // An idle word inside the frame is a word error and flags the event.
  std::vector<uint16_t> idled(words.begin(), words.begin() + 6);
  idled.push_back(kIdle);
  idled.push_back(0x0123);  // unknown
  idled.insert(idled.end(), words.begin() + 6, words.end());
  send(model, idled);
  model.input_word(kIdle);
  check(model.pop_frame(&frame), "frame with skipped words sent");
  check_equal(frame.words[3 + 6 + 1], 0x0405, "skipped words flag the frame");
  check_equal(counter(model, kWordErrors), 2, "two word errors");
  check_equal(counter(model, kInputErrors), 1, "one input error for the frame");

  // The deciding word may open the next frame.
  std::vector<uint16_t> first = input_frame({0x1060, 0x0000, 0x0000}, {}, 0x0000);
  std::vector<uint16_t> second = input_frame({0x1061, 0x0000, 0x0000}, {}, 0x0000);
  send(model, first);
  send(model, second);
  model.input_word(kIdle);
  check_equal(model.frames_pending(), 2, "back-to-back frames");
  check(model.pop_frame(&frame) && frame.l1id == 0x060, "first of back-to-back frames");
  check(model.pop_frame(&frame) && frame.l1id == 0x061, "second of back-to-back frames");
}

void test_arming() {
  ClusterModel model;
  std::vector<uint16_t> frame_words = input_frame({0x1070, 0x0000, 0x0000}, {}, 0x0000);

  // disarmed after reset: no count
  send(model, frame_words);
  model.input_word(kIdle);
  check_equal(model.frames_pending(), 0, "no frame before the first idle or sync");
  check_equal(counter(model, kFramesIn), 0, "no frame counted in while disarmed");
  check_equal(counter(model, kWordErrors), 0, "no word error while disarmed");

  send(model, frame_words);
  model.input_word(kIdle);
  check_equal(model.frames_pending(), 1, "frame once armed");

  // a word error disarms
  model.input_word(kFill);
  check_equal(counter(model, kWordErrors), 1, "fill outside a frame");
  send(model, frame_words);
  model.input_word(kSync);
  check_equal(model.frames_pending(), 1, "no frame while disarmed by the error");
  check_equal(counter(model, kWordErrors), 1, "one word error only");
  send(model, frame_words);
  model.input_word(kSync);
  check_equal(model.frames_pending(), 2, "frame after the sync");

  // a bad deciding word is a word error and disarms
  send(model, frame_words);
  send(model, hit_words({1, 1, 1, 1, 256, 0}));
  check_equal(model.frames_pending(), 3, "frame decided by a hit word");
  check_equal(counter(model, kWordErrors), 2, "deciding hit word is a word error");
  send(model, frame_words);
  model.input_word(kIdle);
  check_equal(model.frames_pending(), 3, "disarmed after the deciding word");

  // reset drops the partial frame and disarms
  model.input_word(kIdle);
  send(model, {0x1071, 0x0000, 0x0000});
  model.reset();
  check_equal(model.frames_pending(), 0, "reset drops frames");
  check_equal(counter(model, kFramesIn), 0, "reset clears counters");
  send(model, frame_words);
  model.input_word(kIdle);
  check_equal(model.frames_pending(), 0, "disarmed after reset");
}

void test_overfull() {
  ClusterModel model;
  model.input_word(kSync);
  std::vector<HitFields> hits;
  for (unsigned i = 0; i < 129; ++i) hits.push_back({3, 4, i, i, 256, 0});

  send(model, input_frame({0x1040, 0x0000, 0x0010}, hits, 0x0000));
  model.input_word(kIdle);
  Frame frame;
  check(model.pop_frame(&frame), "129-hit frame sent");
  check_equal(frame.words.size(), 3 + 3 * 129 + 3, "129 records");
  check_words(std::vector<uint16_t>(frame.words.begin() + 3, frame.words.begin() + 6),
              {0x9A10, 0x0000, 0x0000}, "first record in arrival order");
  check_words(std::vector<uint16_t>(frame.words.end() - 6, frame.words.end()),
              {0x9A10, 0x0030, 0xD100, 0x2081, 0x1000, 0x0595}, "last record and trailer");
  check_equal(counter(model, kOverfull), 1, "overfull counter");
  check_equal(model.read_register(kStatus), 4, "sticky overfull bit");

  hits.pop_back();
  send(model, input_frame({0x1041, 0x0000, 0x0010}, hits, 0x0000));
  model.input_word(kIdle);
  check(model.pop_frame(&frame), "128-hit frame sent");
  check_words(std::vector<uint16_t>(frame.words.begin() + 3, frame.words.begin() + 6),
              {0x9A10, 0x0030, 0x70FE}, "first record by TOT");
  check_words(std::vector<uint16_t>(frame.words.end() - 6, frame.words.end()),
              {0x9A10, 0x0000, 0x0000, 0x2080, 0x0000, 0xB86C}, "last record and trailer");
  check_equal(counter(model, kOverfull), 1, "128 hits are not overfull");
}

void test_clear() {
  ClusterModel model;
  model.input_word(kFill);
  model.input_word(kSync);
  model.input_word(kFill);
  check_equal(counter(model, kWordErrors), 1, "word error counted");
  model.write_register(kClear, 1);
  check_equal(counter(model, kWordErrors), 0, "counters cleared");
  check_equal(model.read_register(kStatus), 1, "sticky kept by counter clear");
  model.write_register(kClear, 2);
  check_equal(model.read_register(kStatus), 0, "sticky cleared");
}

}  // namespace

int main() {
  test_crc();
  test_bin_width();
  test_corrected_time();
  test_registers();
  test_cluster_frame();
  test_single_hit_mode();
  test_mask_and_time_cut();
  test_coefficients_in_frame();
  test_order_keys();
  test_pixel_claimed_twice();
  test_cut_frame();
  test_sync_trailer();
  test_crc_error();
  test_header_inside_frame();
  test_header_with_l1id_zero();
  test_header_out_of_sequence();
  test_skipped_words();
  test_arming();
  test_overfull();
  test_clear();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
