#pragma once

#include <array>
#include <bitset>
#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "fv_frame.h"

namespace fv {

// REGISTER MAP
namespace reg {
constexpr uint16_t kChipId = 0x0000;
constexpr uint16_t kLatency = 0x0001;
constexpr uint16_t kWindow = 0x0002;
constexpr uint16_t kLateBound = 0x0003;
constexpr uint16_t kLinkRate = 0x0004;
constexpr uint16_t kTriggerSource = 0x0005;
constexpr uint16_t kSelfThreshold = 0x0006;
constexpr uint16_t kCalDelay = 0x0007;
constexpr uint16_t kOrbitLength = 0x0008;
constexpr uint16_t kRingBusyFree = 0x0009;
constexpr uint16_t kClear = 0x000A;
constexpr uint16_t kStatus = 0x000B;
constexpr uint16_t kSearchLateBound = 0x000C;
constexpr uint16_t kPixelMask = 0x0010;     // + column
constexpr uint16_t kInjectEnable = 0x0020;  // + column
constexpr uint16_t kCounter = 0x0040;       // + counter number
constexpr uint16_t kLostCount = 0x0100;     // + pixel
constexpr uint16_t kChipIdValue = 0xF5C0;
}  // namespace reg

enum Counter : int {
  kCounterCommandCorrected = 8,
  kCounterCommandError = 9,
  kCounterCommandReserved = 10,
  kCounterBc0OffOrbit = 17,
  kCounterStrobeErrors = 18,
  kCounterIgnoredL1a = 22,
  kCounterAcceptedTriggers = 26,
  kCounterCount = 30,
};

enum StatusRegisterBit : int {
  kStatusRegOffOrbit = 1 << 0,
  kStatusRegStrobeError = 1 << 1,
  kStatusRegCommandError = 1 << 2,
  kStatusRegUncorrectable = 1 << 3,
  kStatusRegTmrMismatch = 1 << 4,
  kStatusRegBusy = 1 << 8,
};

enum TriggerSource : int { kSourceExternal = 0, kSourceSelf = 1, kSourceCalibration = 2 };

// FAST COMMANDS
enum class Command { kIdle, kL1a, kBc0, kEc0, kCal, kLinkReset, kL1aBc0, kBc0Ec0, kReserved };

struct DecodedCommand {
  Command command = Command::kIdle;
  int distance = 0;        // to the nearest codeword
  bool corrected = false;  // distance 1
  bool error = false;      // distance 2 or more, treated as IDLE
  bool reserved = false;
};

constexpr std::array<uint8_t, 16> kCodewords = {0xA9, 0x1D, 0x71, 0xC5, 0x3A, 0x8E, 0x56, 0xE2,
                                                0x24, 0x90, 0x48, 0xFC, 0x03, 0xB7, 0x6F, 0xDB};
uint8_t command_word(Command command);  // kReserved gives the first reserved codeword
DecodedCommand decode_command(uint8_t word);

// CONSTANTS
constexpr int kReadoutDelay = 3;
constexpr int kSecondHitCrossings = 18;  // held hit read or found late within D + 15 crossings
constexpr int kExpiryAge = 960;
constexpr int kCalibrationQueue = 4;  // calibration triggers scheduled at once

// Retirement is served at least once every four crossings and lags by D, so the expired flag is
// free where a window's first crossing lies up to this many crossings below the retention limit,
// and where the limit passed it, or its last hold ended, this many crossings or fewer before its
// acceptance. A quadrant that reports the flag there may also lack the window's hits.
constexpr int kRetireBand = 8;
constexpr int kHoldReach = 7 + kReadoutDelay;  // crossings before T that a pending trigger may hold

// expired flag of a frame that is not header-only
enum class Expiry { kNone, kFree, kRequired };

struct CrossingInput {
  std::array<bool, 256> hit{};
  std::array<int, 256> toa{}, tot{}, cal{};
  uint8_t command = 0xA9;  // raw 8-bit word, may carry bit errors
  int strobe_errors = 0;   // unexpected and missing strobes in the crossing's cycles
};

struct ExpectedFrame {
  Frame frame;             // header exact, hits = every front-end hit of the window on an unmasked pixel
  int accept_crossing = 0; // crossing count since reset in which the trigger was accepted
  int close_crossing = 0;  // later of acceptance and the window close
  int trigger_crossing = 0;  // T as a crossing count, zero or negative before the reset
  int latency = 0;           // LATENCY read with the command
  int search_late_bound = 0; // L_search at acceptance
  int sequence = 0;          // accepted triggers before this one since reset
  int retire_limit = 0;      // every crossing before it was older than R at acceptance
  int retired_crossing = 0;  // crossing in which the window's first crossing became older than R
};

int window_close_crossing(const ExpectedFrame& expected);
bool window_complete(const ExpectedFrame& expected, uint64_t crossing);

class Model {
 public:
  Model();

  void reset();
  void write_register(uint16_t address, uint16_t value);
  uint16_t read_register(uint16_t address) const;
  static uint16_t known_bits(uint16_t address);  // bits of read_register the model predicts exactly

  void crossing(const CrossingInput& in);
  std::deque<ExpectedFrame>& expected() { return expected_; }

  // The checker reports the crossing in which each frame ended, which bounds how long its
  // trigger held retirement back.
  void frame_done(int sequence, int64_t crossing);
  Expiry expiry(const ExpectedFrame& expected) const;
  int64_t retire_limit() const { return retire_limit_; }

  int tag_now() const { return static_cast<int>(count_ % kTagModulus); }
  int bcid_now() const { return bcid_; }
  int l1id_next() const { return l1id_; }
  uint64_t crossings() const { return count_; }
  int search_late_bound() const;

  std::array<bool, 256> inject_now() const { return inject_now_; }  // crossing tag_now()
  std::array<bool, 256> inject_next() const;                        // crossing of the next call

  // A lost second hit at this tag can be excused when the pixel had an unmasked hit in one of
  // the depth crossings before it. The tag is taken as the latest crossing with that tag.
  bool second_hit_possible(int pixel, int tag, int depth = kSecondHitCrossings) const;
  bool second_hit_possible_at(int pixel, int64_t crossing, int depth = kSecondHitCrossings) const;

  // Crossings in which two calibration L1As fell due and the later one was counted as ignored.
  int collisions() const { return collisions_; }

 private:
  struct Config {
    int latency = 480;
    int before = 1;
    int after = 1;
    int late_bound = 8;
    int link_rate = 2;
    int source = kSourceExternal;
    int self_threshold = 16;
    int cal_delay = 481;
    int orbit_length = 3564;
    int ring_busy_free = 128;
    std::array<uint16_t, 16> pixel_mask{};
    std::array<uint16_t, 16> inject_enable{};
  };

  bool masked(int pixel) const;
  void step_counter(int counter);
  void accept(int type, int age);
  void collect(ExpectedFrame& expected, int64_t crossing) const;
  void fill_open_frames();
  void advance_retirement();
  bool held(const ExpectedFrame& expected) const;

  Config config_;
  std::array<uint16_t, kCounterCount> counters_{};
  uint16_t status_ = 0;

  uint64_t count_ = 0;
  int bcid_ = 0;
  int previous_orbit_ = 3564;  // ORBIT_LENGTH of the crossing before, for the wrap and BC0
  int l1id_ = 0;
  bool seen_bc0_ = false;
  bool cal_previous_ = false;
  std::array<bool, 256> inject_now_{};

  int search_late_bound_ = 8;
  int lowering_countdown_ = 0;  // crossings until a lowered late bound reaches searches

  std::deque<int64_t> self_pending_;          // crossing of acceptance
  std::multimap<int64_t, int> cal_pending_;   // crossing of the internal L1A, LATENCY at the CAL

  std::array<std::vector<Hit>, kTagModulus> history_hits_;
  std::array<std::bitset<256>, kTagModulus> history_flags_;
  std::array<int64_t, kTagModulus> history_crossing_{};

  // RETIREMENT
  struct Holder {
    int sequence;
    int64_t accept;
    int64_t hold;  // first crossing that the trigger may keep
    int64_t done;  // crossing in which its frame ended
  };
  int64_t retire_limit_ = 0;
  std::array<int64_t, kTagModulus> retired_at_{};  // by crossing, the crossing that retired it
  std::deque<Holder> holders_;

  std::deque<ExpectedFrame> expected_;
  std::vector<int> open_frames_;  // sequence numbers of windows still reaching ahead
  int sequence_ = 0;
  int collisions_ = 0;
};

}  // namespace fv
