#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "fv_model.h"

using namespace fv;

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

// STIMULUS HELPERS
CrossingInput command_input(Command command) {
  CrossingInput in;
  in.command = command_word(command);
  return in;
}

void add_hit(CrossingInput& in, int pixel, int toa = 100, int tot = 50, int cal = 200) {
  in.hit[pixel] = true;
  in.toa[pixel] = toa;
  in.tot[pixel] = tot;
  in.cal[pixel] = cal;
}

void idle_until(Model& model, uint64_t crossing) {
  CrossingInput in;
  while (model.crossings() < crossing) model.crossing(in);
}

// Runs idle crossings up to the one before the given crossing, then that crossing with in.
void at_crossing(Model& model, uint64_t crossing, const CrossingInput& in) {
  idle_until(model, crossing - 1);
  model.crossing(in);
}

int popcount8(unsigned value) {
  int count = 0;
  for (int bit = 0; bit < 8; ++bit) count += (value >> bit) & 1;
  return count;
}

std::multiset<int> frame_tags(const Frame& frame) {
  std::multiset<int> tags;
  for (const auto& quadrant : frame.hits)
    for (const Hit& hit : quadrant) tags.insert(hit.tag);
  return tags;
}

bool has_hit(const Frame& frame, int pixel, int tag) {
  for (const Hit& hit : frame.hits[column_quadrant(pixel_column(pixel))])
    if (hit.column == pixel_column(pixel) && hit.row == pixel_row(pixel) && hit.tag == tag)
      return true;
  return false;
}

// Bit at a time over a byte string, kept apart from the table used by the model.
uint16_t reference_crc(const std::vector<uint8_t>& bytes) {
  uint16_t crc = 0xFFFF;
  for (uint8_t byte : bytes) {
    for (int bit = 7; bit >= 0; --bit) {
      bool feedback = ((crc >> 15) & 1) ^ ((byte >> bit) & 1);
      crc = static_cast<uint16_t>(crc << 1);
      if (feedback) crc ^= 0x1021;
    }
  }
  return crc;
}

// TIME BASE AND REGISTERS
void test_reset_state() {
  Model model;
  check_equal(model.tag_now(), 0, "tag during reset");
  check_equal(model.bcid_now(), 0, "bcid during reset");
  check_equal(model.l1id_next(), 0, "l1id after reset");
  check_equal(model.read_register(reg::kChipId), 0xF5C0, "chip id");
  check_equal(model.read_register(reg::kLatency), 480, "latency default");
  check_equal(model.read_register(reg::kWindow), 0x11, "window default");
  check_equal(model.read_register(reg::kLateBound), 8, "late bound default");
  check_equal(model.read_register(reg::kLinkRate), 2, "link rate default");
  check_equal(model.read_register(reg::kTriggerSource), 0, "trigger source default");
  check_equal(model.read_register(reg::kSelfThreshold), 16, "self threshold default");
  check_equal(model.read_register(reg::kCalDelay), 481, "cal delay default");
  check_equal(model.read_register(reg::kOrbitLength), 3564, "orbit length default");
  check_equal(model.read_register(reg::kRingBusyFree), 128, "ring busy free default");
  check_equal(model.read_register(reg::kStatus), 0, "status default");
  check_equal(model.read_register(reg::kSearchLateBound), 8, "search late bound default");

  model.crossing(CrossingInput());
  check_equal(model.tag_now(), 1, "first crossing tag");
  check_equal(model.bcid_now(), 1, "first crossing bcid");
  idle_until(model, 1023);
  check_equal(model.tag_now(), 1023, "tag before wrap");
  model.crossing(CrossingInput());
  check_equal(model.tag_now(), 0, "tag wraps at 1024");
  check_equal(model.bcid_now(), 1024, "bcid keeps counting past the tag wrap");

  model.write_register(reg::kLatency, 100);
  model.write_register(reg::kPixelMask + 3, 0xFFFF);
  model.reset();
  check_equal(model.crossings(), 0, "reset clears crossing count");
  check_equal(model.read_register(reg::kLatency), 480, "reset restores latency");
  check_equal(model.read_register(reg::kPixelMask + 3), 0, "reset restores mask");
}

void test_register_clamping() {
  Model model;
  struct Case {
    uint16_t address, value, want;
    const char* name;
  };
  const Case cases[] = {
      {reg::kLatency, 5, 16, "latency below range"},
      {reg::kLatency, 500, 480, "latency above range"},
      {reg::kLatency, 200, 200, "latency in range"},
      {reg::kLatency, 0x0200 | 20, 20, "latency bits above field dropped"},
      {reg::kLatency, 600, 88, "latency field bits before the limit"},
      {reg::kLatency, 0x0205, 16, "latency field below range"},
      {reg::kWindow, 0xFFFF, 0x77, "window fields only"},
      {reg::kWindow, 0x0025, 0x25, "window before 5 after 2"},
      {reg::kLateBound, 0x00FF, 15, "late bound field"},
      {reg::kLinkRate, 3, 2, "link rate above range"},
      {reg::kLinkRate, 0, 0, "link rate 320"},
      {reg::kLinkRate, 0x0005, 1, "link rate field bits"},
      {reg::kTriggerSource, 3, 2, "trigger source above range"},
      {reg::kSelfThreshold, 0, 1, "self threshold below range"},
      {reg::kSelfThreshold, 300, 256, "self threshold above range"},
      {reg::kSelfThreshold, 0x0200, 1, "self threshold field zero"},
      {reg::kCalDelay, 5, 16, "cal delay below range"},
      {reg::kCalDelay, 511, 511, "cal delay top"},
      {reg::kOrbitLength, 10, 16, "orbit below range"},
      {reg::kOrbitLength, 4095, 4095, "orbit top"},
      {reg::kOrbitLength, 0x1005, 16, "orbit field below range"},
      {reg::kRingBusyFree, 2000, 1024, "ring busy free above range"},
      {reg::kRingBusyFree, 0, 0, "ring busy free zero"},
      {reg::kRingBusyFree, 0x0C00, 1024, "ring busy free field at the top"},
      {reg::kRingBusyFree, 0x0900, 256, "ring busy free field bits"},
      {reg::kPixelMask + 15, 0xA5A5, 0xA5A5, "pixel mask full width"},
      {reg::kInjectEnable + 0, 0x8001, 0x8001, "inject enable full width"},
  };
  for (const Case& item : cases) {
    model.write_register(item.address, item.value);
    check_equal(model.read_register(item.address), item.want, item.name);
  }

  model.write_register(reg::kChipId, 0x1234);
  check_equal(model.read_register(reg::kChipId), 0xF5C0, "chip id ignores writes");
  model.write_register(reg::kClear, 0x7);
  check_equal(model.read_register(reg::kClear), 0, "clear reads 0");
  model.write_register(0x0030, 0x1234);
  check_equal(model.read_register(0x0030), 0, "unlisted address reads 0");
  model.write_register(0x000D, 0x1234);
  check_equal(model.read_register(0x000D), 0, "unlisted address 0x000D reads 0");

  check_equal(Model::known_bits(reg::kStatus), 0x0005, "status known bits");
  check_equal(Model::known_bits(reg::kCounter + 0), 0, "hit corrected counter unknown");
  check_equal(Model::known_bits(reg::kCounter + kCounterIgnoredL1a), 0xFFFF, "ignored known");
  check_equal(Model::known_bits(reg::kLostCount + 5), 0, "lost count unknown");
  check_equal(Model::known_bits(reg::kLatency), 0xFFFF, "latency known");
}

// FAST COMMANDS
void test_command_decode() {
  int min_distance = 8;
  for (size_t i = 0; i < kCodewords.size(); ++i)
    for (size_t j = i + 1; j < kCodewords.size(); ++j)
      min_distance = std::min(min_distance, popcount8(kCodewords[i] ^ kCodewords[j]));
  check_equal(min_distance, 4, "codeword minimum distance");

  const Command named[] = {Command::kIdle, Command::kL1a,      Command::kBc0,
                           Command::kEc0,  Command::kCal,      Command::kLinkReset,
                           Command::kL1aBc0, Command::kBc0Ec0};
  const uint8_t named_word[] = {0xA9, 0x1D, 0x71, 0xC5, 0x3A, 0x8E, 0x56, 0xE2};
  for (int i = 0; i < 8; ++i) {
    check_equal(command_word(named[i]), named_word[i], "codeword " + std::to_string(i));
    check(decode_command(named_word[i]).command == named[i], "exact decode " + std::to_string(i));
  }

  bool single_ok = true;
  bool double_ok = true;
  bool exact_ok = true;
  for (size_t i = 0; i < kCodewords.size(); ++i) {
    DecodedCommand exact = decode_command(kCodewords[i]);
    exact_ok &= exact.distance == 0 && !exact.corrected && !exact.error &&
                exact.reserved == (i >= 8);
    for (int a = 0; a < 8; ++a) {
      DecodedCommand one = decode_command(static_cast<uint8_t>(kCodewords[i] ^ (1 << a)));
      single_ok &= one.corrected && !one.error && one.command == exact.command &&
                   one.reserved == exact.reserved;
      for (int b = a + 1; b < 8; ++b) {
        DecodedCommand two =
            decode_command(static_cast<uint8_t>(kCodewords[i] ^ (1 << a) ^ (1 << b)));
        double_ok &= two.error && !two.corrected && two.command == Command::kIdle;
      }
    }
  }
  check(exact_ok, "every codeword decodes at distance 0");
  check(single_ok, "every single-bit error is corrected");
  check(double_ok, "every double-bit error is a command error");
  check(decode_command(0x00).error && decode_command(0x00).distance == 2, "all-zero word");
  check(decode_command(0xFF).error && decode_command(0xFF).distance == 2, "all-one word");

  // counters and effects
  Model model;
  model.write_register(reg::kLatency, 16);
  CrossingInput in;
  in.command = 0x1D ^ 0x04;
  at_crossing(model, 20, in);
  check_equal(model.expected().size(), 1, "corrected L1A triggers");
  check_equal(model.read_register(reg::kCounter + kCounterCommandCorrected), 1, "corrected count");

  in.command = 0x1D ^ 0x41;
  at_crossing(model, 21, in);
  check_equal(model.expected().size(), 1, "L1A with two errors is idle");
  check_equal(model.read_register(reg::kCounter + kCounterCommandError), 1, "error count");
  check_equal(model.read_register(reg::kStatus), kStatusRegCommandError, "command error status");

  in.command = 0x24;
  at_crossing(model, 22, in);
  in.command = 0x24 ^ 0x80;
  at_crossing(model, 23, in);
  in.command = 0xDB;
  at_crossing(model, 24, in);
  check_equal(model.expected().size(), 1, "reserved codes do nothing");
  check_equal(model.read_register(reg::kCounter + kCounterCommandReserved), 3, "reserved count");
  check_equal(model.read_register(reg::kCounter + kCounterCommandCorrected), 2,
              "reserved code with one error also counted corrected");
  check_equal(model.bcid_now(), 24, "reserved codes leave the bcid");

  model.write_register(reg::kClear, 0x1);
  check_equal(model.read_register(reg::kCounter + kCounterCommandReserved), 0, "clear counters");
  check_equal(model.read_register(reg::kStatus), kStatusRegCommandError, "status stays sticky");
  model.write_register(reg::kClear, 0x4);
  check_equal(model.read_register(reg::kStatus), 0, "clear status");

  // saturation
  in.command = 0x00;
  for (int i = 0; i < 65540; ++i) model.crossing(in);
  check_equal(model.read_register(reg::kCounter + kCounterCommandError), 0xFFFF,
              "counter saturates");
}

// L1ID AND EC0
void test_l1id() {
  Model model;
  model.write_register(reg::kLatency, 16);
  at_crossing(model, 20, command_input(Command::kL1a));
  at_crossing(model, 21, command_input(Command::kL1a));
  at_crossing(model, 25, command_input(Command::kL1a));
  at_crossing(model, 30, command_input(Command::kEc0));
  check_equal(model.l1id_next(), 0, "EC0 makes next l1id 0");
  at_crossing(model, 31, command_input(Command::kL1a));
  at_crossing(model, 32, command_input(Command::kL1a));
  auto& frames = model.expected();
  check_equal(frames.size(), 5, "five frames");
  const int want[] = {0, 1, 2, 0, 1};
  for (int i = 0; i < 5; ++i) check_equal(frames[i].frame.l1id, want[i], "l1id " + std::to_string(i));
  check_equal(frames[0].accept_crossing, 20, "accept crossing");
  check_equal(frames[0].frame.tag, 4, "T = c - LATENCY");
  check_equal(model.read_register(reg::kCounter + kCounterAcceptedTriggers), 5, "accepted count");

  // EC0 in the crossing of a calibration trigger
  model.reset();
  model.write_register(reg::kLatency, 16);
  model.write_register(reg::kCalDelay, 16);
  model.write_register(reg::kTriggerSource, kSourceCalibration);
  at_crossing(model, 5, command_input(Command::kCal));
  at_crossing(model, 6, command_input(Command::kCal));
  at_crossing(model, 7, command_input(Command::kCal));
  at_crossing(model, 23, command_input(Command::kIdle));
  at_crossing(model, 24, command_input(Command::kEc0));
  check_equal(model.expected().size(), 3, "three calibration triggers");
  check_equal(model.expected()[0].accept_crossing, 22, "first calibration trigger at C + delay");
  check_equal(model.expected()[2].frame.l1id, 2, "trigger of the EC0 crossing numbered first");
  check_equal(model.l1id_next(), 0, "EC0 applies after the trigger");

  // BC0 + EC0 in the crossing of a self trigger
  model.reset();
  model.write_register(reg::kTriggerSource, kSourceSelf);
  model.write_register(reg::kSelfThreshold, 1);
  CrossingInput hits;
  add_hit(hits, 5);
  at_crossing(model, 10, hits);
  at_crossing(model, 20, hits);
  at_crossing(model, 21, command_input(Command::kBc0Ec0));
  check_equal(model.expected().size(), 2, "two self triggers");
  check_equal(model.expected()[1].frame.l1id, 1, "self trigger in BC0+EC0 crossing numbered first");
  check_equal(model.expected()[1].frame.bcid, 3564 - 1, "self trigger sees BCID after BC0");
  check_equal(model.l1id_next(), 0, "BC0+EC0 resets l1id");

  // wrap at 4,096
  model.reset();
  model.write_register(reg::kLatency, 16);
  CrossingInput l1a = command_input(Command::kL1a);
  for (int i = 0; i < 4097; ++i) model.crossing(l1a);
  check_equal(model.expected().size(), 4097, "4097 frames");
  check_equal(model.expected()[4095].frame.l1id, 4095, "l1id 4095");
  check_equal(model.expected()[4096].frame.l1id, 0, "l1id wraps to 0");
  check_equal(model.l1id_next(), 1, "l1id next after wrap");
}

// BCID
void test_bcid() {
  Model model;
  model.write_register(reg::kOrbitLength, 16);
  idle_until(model, 15);
  check_equal(model.bcid_now(), 15, "bcid at orbit end");
  model.crossing(CrossingInput());
  check_equal(model.bcid_now(), 0, "bcid wraps at orbit length");
  model.crossing(CrossingInput());
  check_equal(model.bcid_now(), 1, "bcid after wrap");

  // first BC0 off orbit is not counted
  at_crossing(model, 20, command_input(Command::kBc0));
  check_equal(model.bcid_now(), 0, "BC0 sets bcid 0");
  check_equal(model.read_register(reg::kCounter + kCounterBc0OffOrbit), 0, "first BC0 not counted");
  check_equal(model.read_register(reg::kStatus), 0, "first BC0 no status");

  // on orbit
  at_crossing(model, 36, command_input(Command::kBc0));
  check_equal(model.read_register(reg::kCounter + kCounterBc0OffOrbit), 0, "BC0 on orbit");

  // off orbit
  at_crossing(model, 40, command_input(Command::kBc0));
  check_equal(model.bcid_now(), 0, "off-orbit BC0 still sets 0");
  check_equal(model.read_register(reg::kCounter + kCounterBc0OffOrbit), 1, "off-orbit counted");
  check_equal(model.read_register(reg::kStatus), kStatusRegOffOrbit, "off-orbit status");
  check_equal(model.tag_now(), 40, "BC0 leaves the tag");
  model.write_register(reg::kClear, 0x4);
  check_equal(model.read_register(reg::kStatus), 0, "status cleared");
  check_equal(model.read_register(reg::kCounter + kCounterBc0OffOrbit), 1, "counter kept");

  // header bcid, plain L1A
  model.reset();
  model.write_register(reg::kLatency, 16);
  at_crossing(model, 10, command_input(Command::kL1a));
  at_crossing(model, 40, command_input(Command::kL1a));
  check_equal(model.expected()[0].frame.bcid, 3558, "header bcid before the first orbit");
  check_equal(model.expected()[0].frame.tag, 1018, "T before the reset wraps");
  check_equal(model.expected()[0].frame.hit_count, 0, "no hits from before the reset");
  check_equal(model.expected()[1].frame.bcid, 24, "header bcid");

  // L1A + BC0 sees the bcid after the BC0
  model.write_register(reg::kOrbitLength, 100);
  at_crossing(model, 50, command_input(Command::kL1aBc0));
  at_crossing(model, 51, command_input(Command::kBc0));
  check_equal(model.expected()[2].frame.bcid, 84, "L1A+BC0 header bcid");
  check_equal(model.expected()[2].frame.tag, 34, "L1A+BC0 T");
  check_equal(model.expected()[2].frame.bcid, 84, "later BC0 leaves pending header bcid");

  // orbit shortened below the current bcid
  model.write_register(reg::kOrbitLength, 3564);
  idle_until(model, 150);
  check_equal(model.bcid_now(), 99, "bcid before orbit change");
  // The crossing judged with the lowered orbit still counts on, and its header BCID counts the
  // age back from BCID_now. The wrap comes in the crossing after it.
  model.write_register(reg::kOrbitLength, 50);
  model.crossing(command_input(Command::kL1a));
  check_equal(model.bcid_now(), 100, "bcid of the crossing that lowers the orbit");
  check_equal(model.expected().back().frame.bcid, 100 - 16 % 50,
              "header bcid as the orbit is lowered");
  model.crossing(command_input(Command::kL1a));
  check_equal(model.bcid_now(), 0, "bcid past a shortened orbit returns to 0");
  check_equal(model.expected().back().frame.bcid, 50 - 16, "header bcid after the wrap");
}

// WINDOWS
void test_window_wrap() {
  Model model;
  model.write_register(reg::kLatency, 16);
  model.write_register(reg::kWindow, 0x32);  // before 2, after 3

  for (int crossing = 1020; crossing <= 1027; ++crossing) {
    CrossingInput in;
    add_hit(in, crossing % 256, crossing & 0x3FF);
    at_crossing(model, crossing, in);
  }
  at_crossing(model, 1039, command_input(Command::kL1a));
  const Frame& first = model.expected().back().frame;
  check_equal(first.tag, 1023, "T at 1023");
  check_equal(first.before, 2, "before captured");
  check_equal(first.after, 3, "after captured");
  check(frame_tags(first) == std::multiset<int>{1021, 1022, 1023, 0, 1, 2},
        "window 1021..2 across the wrap");
  check_equal(first.hit_count, 6, "six hits across the wrap");

  for (int crossing = 2045; crossing <= 2052; ++crossing) {
    CrossingInput in;
    add_hit(in, crossing % 256);
    at_crossing(model, crossing, in);
  }
  at_crossing(model, 2064, command_input(Command::kL1a));
  const Frame& second = model.expected().back().frame;
  check_equal(second.tag, 0, "T at 0");
  check(frame_tags(second) == std::multiset<int>{1022, 1023, 0, 1, 2, 3}, "window 1022..3");
  check(has_hit(second, 2046 % 256, 1022) && !has_hit(second, 2045 % 256, 1021),
        "first window crossing included, one before excluded");
}

void test_overlapping_windows() {
  Model model;
  model.write_register(reg::kLatency, 16);
  for (int crossing = 100; crossing <= 104; ++crossing) {
    CrossingInput in;
    add_hit(in, crossing - 60, crossing, crossing + 1, crossing + 2);
    add_hit(in, crossing + 100, crossing, crossing + 1, crossing + 2);
    at_crossing(model, crossing, in);
  }
  at_crossing(model, 117, command_input(Command::kL1a));
  at_crossing(model, 118, command_input(Command::kL1a));
  const Frame& a = model.expected()[0].frame;
  const Frame& b = model.expected()[1].frame;
  check(frame_tags(a) == std::multiset<int>{100, 100, 101, 101, 102, 102}, "first window");
  check(frame_tags(b) == std::multiset<int>{101, 101, 102, 102, 103, 103}, "second window");
  check(has_hit(a, 41, 101) && has_hit(b, 41, 101) && has_hit(a, 202, 102) && has_hit(b, 202, 102),
        "shared hits in both frames");
  check_equal(a.hits[0].size() + a.hits[1].size() + a.hits[2].size() + a.hits[3].size(), 6,
              "hits per quadrant add up");
  check(a.hits[0].size() == 3 && a.hits[3].size() == 3, "pixels 40 to 42 in quadrant 0, 200 to 202 in 3");
}

void test_window_and_latency_capture() {
  Model model;
  model.write_register(reg::kLatency, 16);
  at_crossing(model, 30, command_input(Command::kL1a));
  model.write_register(reg::kWindow, 0x70);
  model.write_register(reg::kLatency, 20);
  at_crossing(model, 31, command_input(Command::kL1a));
  check_equal(model.expected()[0].frame.before, 1, "earlier trigger keeps before");
  check_equal(model.expected()[0].frame.tag, 14, "earlier trigger keeps T");
  check_equal(model.expected()[1].frame.before, 0, "later trigger before");
  check_equal(model.expected()[1].frame.after, 7, "later trigger after");
  check_equal(model.expected()[1].frame.tag, 11, "later trigger uses new latency");
}

void test_masks_at_sample() {
  Model model;
  model.write_register(reg::kLatency, 16);
  CrossingInput in;
  add_hit(in, 32);
  add_hit(in, 33, 0x7FF, 0x3FF, 0x7FF);
  at_crossing(model, 30, in);
  model.write_register(reg::kPixelMask + 2, 0x0001);
  at_crossing(model, 31, in);
  model.write_register(reg::kPixelMask + 2, 0x0000);
  at_crossing(model, 47, command_input(Command::kL1a));
  const Frame& frame = model.expected().back().frame;
  check(has_hit(frame, 32, 30), "hit before the mask kept");
  check(!has_hit(frame, 32, 31), "masked hit absent");
  check(has_hit(frame, 33, 31), "neighbour not masked");
  check_equal(frame.hit_count, 3, "three hits");
  const Hit& wide = frame.hits[0].back();
  check(wide.toa == 0x3FF && wide.tot == 0x1FF && wide.cal == 0x3FF, "TDC values cut to width");
}

// SELF TRIGGER
void test_self_trigger() {
  Model model;
  model.write_register(reg::kTriggerSource, kSourceSelf);
  model.write_register(reg::kSelfThreshold, 3);
  model.write_register(reg::kWindow, 0x51);  // before 1, after 5
  model.write_register(reg::kPixelMask + 0, 0x0001);

  CrossingInput below;
  add_hit(below, 0);
  add_hit(below, 1);
  add_hit(below, 2);
  at_crossing(model, 50, below);
  idle_until(model, 55);
  check_equal(model.expected().size(), 0, "masked hit does not count to the threshold");

  CrossingInput before;
  add_hit(before, 10);
  at_crossing(model, 59, before);
  CrossingInput reach = below;
  add_hit(reach, 200);
  at_crossing(model, 60, reach);
  check_equal(model.expected().size(), 0, "not accepted in x");
  model.crossing(CrossingInput());
  check_equal(model.expected().size(), 1, "accepted in x + 1");
  const ExpectedFrame& expected = model.expected().front();
  check_equal(expected.accept_crossing, 61, "accept crossing");
  check_equal(expected.frame.trigger_type, kTriggerSelf, "self trigger type");
  check_equal(expected.frame.tag, 60, "T = x");
  check_equal(expected.frame.bcid, 60, "self header bcid");
  check_equal(expected.close_crossing, 60 + 5 + 3 + 8 + 1, "self window close");

  CrossingInput later;
  add_hit(later, 11);
  at_crossing(model, 64, later);
  CrossingInput last;
  add_hit(last, 13);
  at_crossing(model, 65, last);
  CrossingInput outside;
  add_hit(outside, 12);
  at_crossing(model, 66, outside);
  idle_until(model, 70);
  const Frame& frame = model.expected().front().frame;
  check(!window_complete(model.expected().front(), 64), "window open at 64");
  check(window_complete(model.expected().front(), 65), "window complete at 65");
  check_equal(frame.hit_count, 6, "self frame hit count");
  check(has_hit(frame, 10, 59) && has_hit(frame, 11, 64) && has_hit(frame, 13, 65) &&
            has_hit(frame, 200, 60),
        "hits before and after acceptance");
  check(!has_hit(frame, 0, 60) && !has_hit(frame, 12, 66), "masked and outside hits absent");
  check_equal(frame.crc, frame_crc(frame), "crc resealed after late additions");

  // external L1A ignored
  at_crossing(model, 80, command_input(Command::kL1a));
  check_equal(model.expected().size(), 1, "L1A ignored in self mode");
  check_equal(model.read_register(reg::kCounter + kCounterIgnoredL1a), 1, "ignored L1A counted");

  // BC0 in the crossing of acceptance
  at_crossing(model, 100, reach);
  at_crossing(model, 101, command_input(Command::kBc0));
  check_equal(model.expected().back().accept_crossing, 101, "self trigger accepted with the BC0");
  check_equal(model.expected().back().frame.bcid, 3563, "self header bcid across BC0");

  // consecutive crossings
  at_crossing(model, 200, reach);
  at_crossing(model, 201, reach);
  idle_until(model, 210);
  check_equal(model.expected().size(), 4, "self triggers in consecutive crossings");
  check_equal(model.expected()[3].accept_crossing, 202, "second consecutive accepted at x + 1");
}

// CALIBRATION
void test_calibration() {
  Model model;
  model.write_register(reg::kLatency, 16);
  model.write_register(reg::kCalDelay, 17);
  model.write_register(reg::kTriggerSource, kSourceCalibration);
  model.write_register(reg::kInjectEnable + 3, 0x0005);

  at_crossing(model, 10, command_input(Command::kCal));
  std::array<bool, 256> none{};
  std::array<bool, 256> pulse{};
  pulse[48] = true;
  pulse[50] = true;
  check(model.inject_now() == none, "no inject in the CAL crossing");
  check(model.inject_next() == pulse, "inject next crossing");

  CrossingInput injected;
  add_hit(injected, 48);
  add_hit(injected, 50);
  model.crossing(injected);
  check(model.inject_now() == pulse, "inject during C = c + 1");
  model.crossing(CrossingInput());
  check(model.inject_now() == none, "inject for one crossing");

  idle_until(model, 27);
  check_equal(model.expected().size(), 0, "no trigger before C + delay");
  model.crossing(CrossingInput());
  check_equal(model.expected().size(), 1, "internal L1A at C + delay");
  const Frame& frame = model.expected().front().frame;
  check_equal(model.expected().front().accept_crossing, 28, "calibration accept crossing");
  check_equal(frame.trigger_type, kTriggerCalibration, "calibration trigger type");
  check_equal(frame.tag, 12, "T = C + delay - LATENCY");
  check_equal(frame.bcid, 12, "calibration header bcid");
  check(has_hit(frame, 48, 11) && has_hit(frame, 50, 11), "injected hits in the window");

  // external L1A ignored
  at_crossing(model, 40, command_input(Command::kL1a));
  check_equal(model.expected().size(), 1, "L1A ignored in calibration mode");
  check_equal(model.read_register(reg::kCounter + kCounterIgnoredL1a), 1, "ignored in calibration");

  // source left before the internal L1A
  at_crossing(model, 50, command_input(Command::kCal));
  idle_until(model, 55);
  model.write_register(reg::kTriggerSource, kSourceExternal);
  idle_until(model, 70);
  check_equal(model.expected().size(), 1, "internal L1A dropped after a source change");
  check_equal(model.read_register(reg::kCounter + kCounterIgnoredL1a), 2, "dropped counted ignored");

  // CAL outside calibration mode injects only
  at_crossing(model, 80, command_input(Command::kCal));
  model.crossing(CrossingInput());
  check(model.inject_now() == pulse, "CAL injects in external mode");
  idle_until(model, 120);
  check_equal(model.expected().size(), 1, "CAL schedules nothing in external mode");
  check_equal(model.read_register(reg::kCounter + kCounterIgnoredL1a), 2,
              "nothing scheduled to drop in external mode");

  // back to back
  model.write_register(reg::kTriggerSource, kSourceCalibration);
  at_crossing(model, 130, command_input(Command::kCal));
  at_crossing(model, 131, command_input(Command::kCal));
  check(model.inject_now() == pulse, "first of two pulses");
  model.crossing(CrossingInput());
  check(model.inject_now() == pulse, "second of two pulses");
  idle_until(model, 160);
  check_equal(model.expected().size(), 3, "each CAL schedules its own trigger");
  check_equal(model.expected()[1].accept_crossing, 148, "first of two");
  check_equal(model.expected()[2].accept_crossing, 149, "second of two");

  // delay captured with the CAL
  at_crossing(model, 200, command_input(Command::kCal));
  model.write_register(reg::kCalDelay, 40);
  idle_until(model, 230);
  check_equal(model.expected().back().accept_crossing, 218, "delay in force at the CAL");

  // latency captured with the CAL
  at_crossing(model, 300, command_input(Command::kCal));
  model.write_register(reg::kLatency, 30);
  idle_until(model, 345);
  check_equal(model.expected().back().accept_crossing, 341, "latency change leaves the due crossing");
  check_equal(model.expected().back().frame.tag, 341 - 16, "T uses LATENCY at the CAL");
  check_equal(model.expected().back().frame.bcid, 341 - 16, "header bcid uses LATENCY at the CAL");
}

void test_calibration_queue() {
  Model model;
  model.write_register(reg::kLatency, 16);
  model.write_register(reg::kCalDelay, 20);
  model.write_register(reg::kTriggerSource, kSourceCalibration);
  model.write_register(reg::kInjectEnable + 0, 0x0001);

  // four scheduled, the fifth is ignored
  for (int crossing = 10; crossing <= 16; crossing += 2)
    at_crossing(model, crossing, command_input(Command::kCal));
  at_crossing(model, 18, command_input(Command::kCal));
  check(model.inject_next()[0], "fifth CAL still injects");
  check_equal(model.read_register(reg::kCounter + kCounterIgnoredL1a), 1, "fifth CAL L1A ignored");
  idle_until(model, 31);
  check_equal(model.expected().size(), 1, "first of four at C + delay");

  // a place freed by the first trigger
  at_crossing(model, 32, command_input(Command::kCal));
  idle_until(model, 60);
  check_equal(model.read_register(reg::kCounter + kCounterIgnoredL1a), 1, "CAL after a free place");
  check_equal(model.expected().size(), 5, "four triggers and one after the free place");
  const int want[] = {31, 33, 35, 37, 53};
  for (int i = 0; i < 5; ++i)
    check_equal(model.expected()[i].accept_crossing, want[i], "queued trigger " + std::to_string(i));
  check_equal(model.collisions(), 0, "no collision in the queue");

  // two internal L1As due in one crossing after CAL_DELAY was lowered
  model.reset();
  model.write_register(reg::kLatency, 16);
  model.write_register(reg::kCalDelay, 40);
  model.write_register(reg::kTriggerSource, kSourceCalibration);
  at_crossing(model, 10, command_input(Command::kCal));
  model.write_register(reg::kCalDelay, 20);
  model.write_register(reg::kLatency, 20);
  at_crossing(model, 30, command_input(Command::kCal));
  idle_until(model, 60);
  check_equal(model.expected().size(), 1, "one trigger for two L1As due together");
  check_equal(model.expected().front().accept_crossing, 51, "due crossing of both");
  check_equal(model.expected().front().frame.tag, 51 - 16, "the earlier CAL makes the trigger");
  check_equal(model.read_register(reg::kCounter + kCounterIgnoredL1a), 1, "second L1A ignored");
  check_equal(model.collisions(), 1, "collision counted");
}

// SOURCE CHANGE BETWEEN COUNT AND ACCEPTANCE
void test_source_change() {
  Model model;
  model.write_register(reg::kLatency, 16);
  model.write_register(reg::kTriggerSource, kSourceSelf);
  model.write_register(reg::kSelfThreshold, 1);
  CrossingInput in;
  add_hit(in, 3);
  at_crossing(model, 50, in);
  model.write_register(reg::kTriggerSource, kSourceExternal);
  at_crossing(model, 51, command_input(Command::kL1a));
  check_equal(model.expected().size(), 1, "one trigger per crossing");
  check_equal(model.expected().front().frame.trigger_type, kTriggerExternal,
              "only the selected source triggers");
  check_equal(model.expected().front().frame.tag, 51 - 16, "external T");
  check_equal(model.read_register(reg::kCounter + kCounterIgnoredL1a), 0, "L1A not ignored");
  check_equal(model.collisions(), 0, "no collision between sources");
  at_crossing(model, 52, in);
  idle_until(model, 60);
  check_equal(model.expected().size(), 1, "no self trigger after the source change");
}

// RESET UNDER TRAFFIC
void test_reset_drops_pending() {
  Model model;
  model.write_register(reg::kLatency, 16);
  model.write_register(reg::kTriggerSource, kSourceSelf);
  model.write_register(reg::kSelfThreshold, 1);
  CrossingInput in;
  add_hit(in, 9);
  for (int i = 0; i < 100; ++i) model.crossing(in);
  model.reset();
  model.write_register(reg::kLatency, 16);
  idle_until(model, 5);
  check_equal(model.expected().size(), 0, "pending self triggers dropped by reset");
  at_crossing(model, 17, command_input(Command::kL1a));
  check_equal(model.expected().back().frame.hit_count, 0, "no hits from before reset");
}

// CLOSE AND SEARCH LATE BOUND
void test_close_and_search_bound() {
  Model model;
  at_crossing(model, 600, command_input(Command::kL1a));
  check_equal(model.expected().back().close_crossing, 600, "long latency closes at acceptance");

  model.write_register(reg::kLatency, 16);
  model.write_register(reg::kWindow, 0x70);
  model.write_register(reg::kLateBound, 15);
  check_equal(model.read_register(reg::kSearchLateBound), 15, "raised bound at once");
  at_crossing(model, 610, command_input(Command::kL1a));
  check_equal(model.expected().back().search_late_bound, 15, "L_search captured");
  check_equal(model.expected().back().close_crossing, 610 - 16 + 7 + 3 + 15 + 1, "close after");

  model.reset();
  model.write_register(reg::kLateBound, 12);
  idle_until(model, 10);
  model.write_register(reg::kLateBound, 4);
  check_equal(model.read_register(reg::kSearchLateBound), 12, "lowered bound held");
  idle_until(model, 1030);
  check_equal(model.read_register(reg::kSearchLateBound), 12, "held for 1,024 crossings");
  idle_until(model, 1040);
  check_equal(model.read_register(reg::kSearchLateBound), 4, "lowered bound after 1,024");

  model.reset();
  model.write_register(reg::kLateBound, 2);
  idle_until(model, 1000);
  check_equal(model.read_register(reg::kSearchLateBound), 8, "reset value held after reset");
  idle_until(model, 1030);
  check_equal(model.read_register(reg::kSearchLateBound), 2, "lowered after reset");

  // lowering, raise and lowering
  model.reset();
  model.write_register(reg::kLateBound, 12);
  check_equal(model.read_register(reg::kSearchLateBound), 12, "raise from the default at once");
  idle_until(model, 10);
  model.write_register(reg::kLateBound, 3);
  idle_until(model, 500);
  check_equal(model.read_register(reg::kSearchLateBound), 12, "first lowering held");
  model.write_register(reg::kLateBound, 6);
  check_equal(model.read_register(reg::kSearchLateBound), 12, "raise below the held value");
  idle_until(model, 900);
  model.write_register(reg::kLateBound, 5);
  idle_until(model, 1100);
  check_equal(model.read_register(reg::kSearchLateBound), 12, "second lowering restarts the hold");
  at_crossing(model, 1200, command_input(Command::kL1a));
  check_equal(model.expected().back().search_late_bound, 12, "held value captured");
  idle_until(model, 1920);
  check_equal(model.read_register(reg::kSearchLateBound), 12, "held until 1,024 after the write");
  idle_until(model, 1930);
  check_equal(model.read_register(reg::kSearchLateBound), 5, "current value after the hold");
  check_equal(model.read_register(reg::kLateBound), 5, "late bound itself");

  model.write_register(reg::kLateBound, 15);
  check_equal(model.read_register(reg::kSearchLateBound), 15, "raise above the held value");
  idle_until(model, 1940);
  model.write_register(reg::kLateBound, 0);
  idle_until(model, 2960);
  check_equal(model.read_register(reg::kSearchLateBound), 15, "lowered to 0, held");
  idle_until(model, 2970);
  check_equal(model.read_register(reg::kSearchLateBound), 0, "0 after the hold");
}

// RETIREMENT AND EXPIRY
void test_retirement_band() {
  // R = 106 + 3 + 3 + 8 + 3 + 2 = 125 until crossing 599, so the limit stays at 474 after the
  // write of LATENCY 390 until crossing 883
  Model model;
  model.write_register(reg::kLatency, 106);
  model.write_register(reg::kWindow, 0x33);
  idle_until(model, 599);
  check_equal(model.retire_limit(), 474, "limit under LATENCY 106");
  model.write_register(reg::kLatency, 390);
  idle_until(model, 700);
  check_equal(model.retire_limit(), 474, "limit kept after the increase");

  struct Case {
    int crossing;  // of the L1A, first window crossing 393 before it
    Expiry want;
    const char* name;
  };
  const Case cases[] = {
      {858, Expiry::kRequired, "first crossing 9 below the limit"},
      {859, Expiry::kFree, "first crossing 8 below the limit"},
      {866, Expiry::kFree, "first crossing 1 below the limit"},
      {867, Expiry::kNone, "first crossing at the limit"},
  };
  for (const Case& item : cases) {
    at_crossing(model, item.crossing, command_input(Command::kL1a));
    const ExpectedFrame& expected = model.expected().back();
    check_equal(expected.trigger_crossing - expected.frame.before, item.crossing - 393,
                std::string("window start, ") + item.name);
    check_equal(static_cast<int>(model.expiry(expected)), static_cast<int>(item.want),
                std::string("expiry, ") + item.name);
  }
  check_equal(model.expected().front().retired_crossing, 465 + 125 + 1,
              "crossing in which the window start became older than R");

  // the limit moves on once the new R has caught up
  idle_until(model, 884);
  check_equal(model.retire_limit(), 475, "limit moves again under LATENCY 390");
}

void test_expiry_before_reset() {
  // defaults: T = c - 480, window 1/1
  Model model;
  at_crossing(model, 480, command_input(Command::kL1a));
  at_crossing(model, 481, command_input(Command::kL1a));
  at_crossing(model, 482, command_input(Command::kL1a));
  const auto& expected = model.expected();
  check_equal(expected[0].trigger_crossing - expected[0].frame.before, -1, "window from -1");
  check(model.expiry(expected[0]) == Expiry::kRequired, "window from -1 expired");
  check_equal(expected[1].trigger_crossing - expected[1].frame.before, 0, "window from 0");
  check(model.expiry(expected[1]) == Expiry::kRequired, "window from 0 expired");
  check_equal(expected[2].trigger_crossing - expected[2].frame.before, 1, "window from 1");
  check(model.expiry(expected[2]) == Expiry::kNone, "window from 1 not expired");
}

void test_expiry_latency_decrease() {
  // A trigger pending across a decrease keeps its window. A calibration trigger that read
  // LATENCY 480 with its CAL and is accepted after the decrease finds its window retired,
  // unless the earlier trigger was pending from the time the limit passed it.
  Model model;
  model.write_register(reg::kTriggerSource, kSourceCalibration);
  at_crossing(model, 100, command_input(Command::kCal));
  at_crossing(model, 130, command_input(Command::kCal));
  idle_until(model, 599);
  check_equal(model.expected().size(), 1, "first calibration trigger accepted");
  check_equal(model.expected()[0].accept_crossing, 582, "accepted at C + CAL_DELAY");
  model.write_register(reg::kLatency, 16);
  idle_until(model, 620);
  check_equal(model.retire_limit(), 620 - 31, "limit under LATENCY 16");

  const auto& expected = model.expected();
  check_equal(expected.size(), 2, "second calibration trigger accepted");
  check(model.expiry(expected[0]) == Expiry::kNone, "pending trigger keeps its window");
  check_equal(expected[1].trigger_crossing, 612 - 480, "LATENCY read with the CAL");
  check_equal(expected[1].retired_crossing, 600, "window start passed at the write");
  check(model.expiry(expected[1]) == Expiry::kFree, "held by the pending trigger");
  model.frame_done(0, 590);
  check(model.expiry(expected[1]) == Expiry::kRequired, "hold ended before the limit passed");
  model.frame_done(0, 603);
  check(model.expiry(expected[1]) == Expiry::kRequired, "hold ended long before acceptance");
  model.frame_done(0, 604);
  check(model.expiry(expected[1]) == Expiry::kFree, "hold ended inside the band");

  // accepted just after the limit jumped past its window
  model.reset();
  model.write_register(reg::kTriggerSource, kSourceCalibration);
  at_crossing(model, 122, command_input(Command::kCal));
  at_crossing(model, 140, command_input(Command::kCal));
  idle_until(model, 599);
  model.write_register(reg::kLatency, 16);
  idle_until(model, 630);
  check_equal(expected.size(), 2, "two calibration triggers after the write");
  check(model.expiry(expected[0]) == Expiry::kFree, "accepted 4 crossings after the limit passed");
  check(model.expiry(expected[1]) == Expiry::kFree, "held by the trigger accepted in the band");
  model.frame_done(0, 605);
  check(model.expiry(expected[1]) == Expiry::kRequired, "accepted 22 crossings after");
}

// SECOND HITS
void test_second_hit() {
  Model model;
  CrossingInput in;
  add_hit(in, 7);
  at_crossing(model, 100, in);
  at_crossing(model, 105, in);
  model.write_register(reg::kPixelMask + 0, 0x0080);
  at_crossing(model, 130, in);
  model.write_register(reg::kPixelMask + 0, 0x0000);
  at_crossing(model, 145, in);
  idle_until(model, 200);
  check(model.second_hit_possible(7, 105), "hit 5 crossings earlier");
  check(!model.second_hit_possible(7, 100), "no earlier hit");
  check(model.second_hit_possible(7, 123), "hit 18 crossings earlier, at the bound");
  check(!model.second_hit_possible(7, 124), "hit 19 crossings earlier, one past the bound");
  check(!model.second_hit_possible(7, 145), "masked hit does not count");
  check(model.second_hit_possible(7, 145, 40), "wider depth");
  check(!model.second_hit_possible(8, 105), "other pixel");
  idle_until(model, 1123);
  check(model.second_hit_possible(7, 105), "lookup near the end of the history");
}

// FRAMES AND CRC
void test_crc_and_frame() {
  std::vector<uint8_t> check_string = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  check_equal(reference_crc(check_string), 0x29B1, "bitwise reference check value");

  Frame frame;
  frame.l1id = 0x123;
  frame.bcid = 0xABC;
  frame.trigger_type = kTriggerSelf;
  frame.tag = 0x3FF;
  frame.before = 7;
  frame.after = 2;
  frame.hits[0].push_back(Hit{1, 2, 0x155, 0x0AA, 0x3C3, 0x201});
  frame.hits[3].push_back(Hit{15, 15, 0x3FF, 0x1FF, 0x3FF, 0x3FF});
  frame.status = kStatusLate | status_quadrant_bit(0);
  seal_frame(frame);
  check_equal(frame.hit_count, 2, "sealed hit count");

  const std::vector<uint16_t> body = {0x1123, 0xABC4, 0xFFFA, 0x892A, 0xAAAF, 0x0E01,
                                      0xFFFF, 0xFFFF, 0xFFFF, 0x2002, 0x1004};
  std::vector<uint8_t> bytes;
  for (uint16_t word : body) {
    bytes.push_back(static_cast<uint8_t>(word >> 8));
    bytes.push_back(static_cast<uint8_t>(word & 0xFF));
  }
  uint16_t want_crc = reference_crc(bytes);
  check_equal(frame_crc(frame), want_crc, "frame crc against bitwise reference");

  std::vector<uint16_t> words = frame_words(frame);
  std::vector<uint16_t> want_words = body;
  want_words.push_back(want_crc);
  check(words == want_words, "frame words");

  uint16_t crc = kCrcInit;
  for (uint16_t word : body) crc = crc16_update(crc, word);
  check_equal(crc, want_crc, "word crc update");
  check_equal(crc16_update(0x0000, 0x0000), 0x0000, "zero crc of zero word");

  // hit word
  check_equal(static_cast<long long>(pack_hit(frame.hits[0][0])), 0x092AAAAF0E01LL, "pack hit");
  check(unpack_hit(0x092AAAAF0E01ULL) == frame.hits[0][0], "unpack hit");
  check(unpack_hit(pack_hit(frame.hits[3][0])) == frame.hits[3][0], "hit round trip");
  check_equal(static_cast<long long>(pack_hit(frame.hits[3][0])), (1LL << 47) - 1, "all ones");

  // parse with fill words
  std::vector<uint16_t> stream = {words[0], words[1], words[2], kFillWord, words[3], words[4],
                                  words[5], kFillWord, kFillWord, words[6], words[7], words[8],
                                  kFillWord, words[9], words[10], words[11]};
  Frame parsed;
  std::string error;
  check(parse_frame(stream, parsed, &error), "parse with fill: " + error);
  check(parsed.l1id == 0x123 && parsed.bcid == 0xABC && parsed.trigger_type == 1 &&
            parsed.tag == 0x3FF && parsed.before == 7 && parsed.after == 2 && !parsed.overflow,
        "parsed header");
  check(parsed.hits[0].size() == 1 && parsed.hits[3].size() == 1 &&
            parsed.hits[3][0] == frame.hits[3][0],
        "parsed hits");
  check(parsed.hit_count == 2 && parsed.status == 0x1004 && parsed.crc == want_crc,
        "parsed trailer");
  check_equal(frame_crc(parsed), parsed.crc, "crc of parsed frame");

  std::vector<uint16_t> swapped = {words[0], words[1], words[2], words[6], words[7], words[8],
                                   words[3], words[4], words[5], words[9], words[10], words[11]};
  check(!parse_frame(swapped, parsed, &error), "quadrant order enforced");
  std::vector<uint16_t> extra = words;
  extra.push_back(kIdleWord);
  check(!parse_frame(extra, parsed, &error), "word after trailer rejected");

  // header-only overflow frame
  Frame overflow;
  overflow.l1id = 0xFFF;
  overflow.overflow = true;
  overflow.status = kStatusOverflow;
  seal_frame(overflow);
  std::vector<uint16_t> overflow_words = frame_words(overflow);
  check(overflow_words.size() == 6 && overflow_words[0] == 0x1FFF && overflow_words[1] == 0x0002 &&
            overflow_words[2] == 0 && overflow_words[3] == 0x2000 && overflow_words[4] == 0x0001,
        "overflow frame words");
  std::vector<uint8_t> overflow_bytes;
  for (int i = 0; i < 5; ++i) {
    overflow_bytes.push_back(static_cast<uint8_t>(overflow_words[i] >> 8));
    overflow_bytes.push_back(static_cast<uint8_t>(overflow_words[i] & 0xFF));
  }
  check_equal(overflow_words[5], reference_crc(overflow_bytes), "overflow frame crc");

  // expected frames carry a consistent crc
  Model model;
  model.write_register(reg::kLatency, 16);
  CrossingInput in;
  add_hit(in, 80, 1, 2, 3);
  add_hit(in, 250, 4, 5, 6);
  at_crossing(model, 30, in);
  at_crossing(model, 46, command_input(Command::kL1a));
  const Frame& expected = model.expected().back().frame;
  Frame reparsed;
  check(parse_frame(frame_words(expected), reparsed, &error), "expected frame parses");
  check_equal(reparsed.crc, frame_crc(reparsed), "expected frame crc consistent");
  check(reparsed.hits[1].size() == 1 && reparsed.hits[3].size() == 1, "expected hits by quadrant");
}

}  // namespace

int main() {
  test_reset_state();
  test_register_clamping();
  test_command_decode();
  test_l1id();
  test_bcid();
  test_window_wrap();
  test_overlapping_windows();
  test_window_and_latency_capture();
  test_masks_at_sample();
  test_self_trigger();
  test_calibration();
  test_calibration_queue();
  test_source_change();
  test_reset_drops_pending();
  test_close_and_search_bound();
  test_retirement_band();
  test_expiry_before_reset();
  test_expiry_latency_decrease();
  test_second_hit();
  test_crc_and_frame();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
