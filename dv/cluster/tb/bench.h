#pragma once

#include <chrono>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "checker.h"
#include "fv_cluster_model.h"
#include "i2c_master.h"
#include "link.h"
#include "upset_injector.h"

class VerilatedContext;
class Vfv_cluster_top;

namespace ctb {

using common::I2cMaster;
using common::UpsetInjector;
using common::UpsetKind;
using common::upset_kind_name;

// SIZES OF THE TEST-ACCESS ARRAYS
constexpr int kCamBanks = 3;
constexpr int kCamEntries = 128;
constexpr int kEventListEntries = 64;
constexpr int kStoreWords = 1024;

// REGISTERS
namespace reg {
constexpr uint16_t kId = 0x00;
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
constexpr uint16_t kStoreLevel = 0x0C;
constexpr uint16_t kCounter = 0x40;
}  // namespace reg

constexpr uint16_t kModeSingles = 1;
constexpr uint16_t kModeCorrect = 2;
constexpr int kCounters = 16;

namespace counter {
constexpr int kFramesIn = 0;
constexpr int kFramesOut = 1;
constexpr int kInputErrors = 2;
constexpr int kDiscarded = 3;
constexpr int kWordErrors = 4;
constexpr int kDropped = 5;
constexpr int kTruncated = 6;
constexpr int kOverfull = 7;
constexpr int kCalFallbacks = 8;
constexpr int kCoefSingle = 9;
constexpr int kCoefDouble = 10;
constexpr int kCamParity = 11;
constexpr int kTmrMismatch = 12;
constexpr int kRunOverflows = 13;
constexpr int kStoreErrors = 14;
constexpr int kClaimErrors = 15;
}  // namespace counter

namespace sticky {
constexpr uint16_t kInput = 1 << 0;
constexpr uint16_t kLoss = 1 << 1;
constexpr uint16_t kOverfull = 1 << 2;
constexpr uint16_t kCoefficient = 1 << 3;
constexpr uint16_t kInternal = 1 << 4;
constexpr uint16_t kTriplication = 1 << 5;
}  // namespace sticky

constexpr int kCyclesPerMicrosecond = 80;
constexpr int kTargetFrameSpacing = 80;  // 1 MHz of triggers at 80 MHz

// thrown to end a test at once (design assertion, watchdog)
class TestAbort : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

enum class ReadyMode { kHigh, kRandom, kStretches, kLow };

// What the register check after the traffic excuses or demands beyond the model.
struct RegisterRules {
  std::map<int, std::pair<uint16_t, uint16_t>> counter_range;  // counter: low, high
  std::map<int, int64_t> counter_added;                        // counter: added to the model's
  uint16_t status_ignored = 0;
  uint16_t status_required = 0;
  uint16_t status_added = 0;  // ORed into the model's
};

class Bench {
 public:
  Bench(const std::string& name, uint64_t seed, uint64_t max_cycles);
  ~Bench();
  Bench(const Bench&) = delete;
  Bench& operator=(const Bench&) = delete;

  // RESET
  void reset(int cycles_low = 4);  // returns in the first cycle after the internal reset
  void set_reset_pin(bool low) { rst_low_ = low; }

  // TIME
  void step();
  void run(uint64_t cycles);
  void drain(uint64_t max_cycles = 200000);
  void finish();  // drain, registers against the model, copies, checker
  void check_test_access();

  // TRAFFIC: frames queued at random with the mean spacing, until stopped
  void start_traffic(const TrafficSetup& setup, int mean_spacing = kTargetFrameSpacing);
  void stop_traffic() { traffic_ = false; }
  InputFrame next_frame(const TrafficSetup& setup);  // numbered like the readout chip's frames
  void restart_l1id() { l1id_ = 0; }  // EC0

  // REGISTERS THROUGH I2C
  void write(uint16_t address, uint16_t value) { write(address, std::vector<uint16_t>{value}); }
  void write(uint16_t address, const std::vector<uint16_t>& values);
  std::vector<uint16_t> read(uint16_t address, int count);
  uint16_t read(uint16_t address) { return read(address, 1)[0]; }
  void wait_i2c(int number);
  void load_coefficients(int pixel, int16_t c0, int16_t c1, int16_t c2);
  void check_registers();  // STATUS and counters against the model and the rules

  // READY
  void set_ready(ReadyMode mode) { ready_mode_ = mode; }
  uint16_t store_level_peak() const { return store_level_peak_; }
  uint64_t store_level_samples() const { return store_level_samples_; }
  bool sample_store_level = false;  // STORE_LEVEL read over I2C again and again, peak kept

  // ERRORS
  void error(const std::string& text);
  int errors() const { return errors_; }
  std::function<void(const std::string&)> on_error;  // sees every error, shown or not
  uint64_t cycle() const { return cycle_; }
  void print_summary() const;
  double seconds() const;

  // a flip can break an invariant that the design asserts on its own state
  void tolerate_assertions();

  RegisterRules rules;

  std::mt19937_64 random;
  fvc::ClusterModel model;
  LinkEncoder link;
  HitGenerator hits;
  I2cMaster i2c;
  OutputParser parser;
  Checker checker;
  UpsetInjector upsets;

 private:
  void edge();
  void enter_reset();
  void apply_writes();

  std::string name_;
  uint64_t max_cycles_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vfv_cluster_top> top_;
  std::chrono::steady_clock::time_point started_;

  uint64_t cycle_ = 0;
  bool rst_low_ = false;
  uint8_t rst_sample_[2] = {1, 1};  // i_rst_n sampled one and two edges ago
  bool ever_reset_ = false;
  bool internal_reset_ = false;
  bool reset_entered_ = false;
  uint64_t resets_ = 0;

  std::vector<I2cMaster::RegisterWrite> pending_writes_;  // taken by the engine, not yet applied
  uint64_t quiet_until_ = 0;
  uint64_t last_crc_cycle_ = 0;

  ReadyMode ready_mode_ = ReadyMode::kHigh;
  int ready_low_left_ = 0;
  bool held_valid_ = false;  // o_valid high and not taken at the last edge
  uint16_t held_word_ = 0;
  bool hold_reported_ = false;
  bool reset_output_reported_ = false;
  uint16_t store_level_peak_ = 0;
  uint64_t store_level_samples_ = 0;
  int level_transfer_ = -1;

  bool traffic_ = false;
  TrafficSetup traffic_setup_;
  int traffic_spacing_ = kTargetFrameSpacing;
  int l1id_ = 0;

  bool tolerate_assertions_ = false;
  uint64_t assertion_reports_ = 0;
  std::mt19937_64 stimulus_;
  int errors_ = 0;
};

}  // namespace ctb
