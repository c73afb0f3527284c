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

#include "agents.h"
#include "checker.h"
#include "fv_model.h"
#include "i2c_master.h"
#include "link_parser.h"
#include "upset_injector.h"

class VerilatedContext;
class Vfv_roc_top;

namespace tb {

using common::I2cMaster;
using common::UpsetInjector;
using common::UpsetKind;
using common::upset_kind_name;

// thrown to end a test at once (assertion in the design, watchdog, hang)
class TestAbort : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

// Strobes of one crossing, whose predicted phase-0 cycle is s
enum class StrobeError {
  kNone,
  kMissing,  // none in s, the next in s + 2
  kEarly,    // the next crossing's strobe in s + 1
  kLate,     // none in s, one in s + 1 and every second cycle after
  kExtra,    // a further strobe in s + 1, the regular ones go on from s + 2
};

struct ChipSetup {
  int latency = 480;
  int before = 1;
  int after = 1;
  int late_bound = 8;
  int link_rate = 2;
  int source = fv::kSourceExternal;
  int self_threshold = 16;
  int cal_delay = 481;
  int orbit_length = 3564;
  int ring_busy_free = 128;
};

class Bench {
 public:
  Bench(const std::string& name, uint64_t seed, uint64_t max_cycles);
  ~Bench();
  Bench(const Bench&) = delete;
  Bench& operator=(const Bench&) = delete;

  // RESET
  void reset(int crossings_low = 4, bool release_in_phase1 = false);
  void assert_reset() { reset_requested_ = true; }
  void release_reset(bool in_phase1 = false);
  void set_reset_noise(bool noise) { reset_noise_ = noise; }
  void pulse_reset(bool in_phase1);  // i_rst_n low for one cycle of the next crossing
  std::function<void(Bench&)> on_reset;  // runs as the model restarts

  // STROBE ERRORS, by crossing since reset
  void strobe_error(uint64_t crossing, StrobeError kind) { strobe_errors_[crossing] = kind; }

  // TIME
  void step();
  void run(int crossings);
  void run_until(uint64_t crossing);
  void drain(int max_crossings = 4000);
  void finish();  // drain, status registers, parser and checker end checks

  // CONFIGURATION THROUGH I2C, each call runs the chip until the transfer ends
  void write(uint16_t address, uint16_t value) { write(address, std::vector<uint16_t>{value}); }
  void write(uint16_t address, const std::vector<uint16_t>& values);
  std::vector<uint16_t> read(uint16_t address, int count);
  void configure(const ChipSetup& setup);
  void check_registers(uint16_t address, int count);
  void check_status_registers();
  void wait_i2c(int number);

  // MEASUREMENT
  void start_measurement();
  void stop_measurement() { measuring_ = false; }
  double busy_fraction() const {
    return measured_cycles_ ? static_cast<double>(busy_cycles_) / measured_cycles_ : 0.0;
  }
  double seconds() const;
  void print_summary() const;

  // ERRORS
  void error(const std::string& text);
  void check(bool condition, const std::string& text) {
    if (!condition) error(text);
  }
  int errors() const { return errors_; }
  const std::string& name() const { return name_; }
  std::function<void(const std::string&)> on_error;  // sees every error, shown or not

  uint64_t crossing() const { return model.crossings(); }
  uint64_t cycle() const { return cycle_; }
  uint64_t strobe_cycle(int64_t crossing) const;
  bool link_busy() const { return parser.in_frame(); }
  bool busy_output() const;

  // SCL period in core cycles for every bench; 80 is the 1 MHz limit of the target
  static int scl_period;

  // Harness rules that tests relax for the cases they create
  bool expect_no_strobe_errors = true;  // other than those the bench puts in
  bool upsets_injected = false;

  // A flip can break an invariant that the design asserts on its own state, for example a
  // stored word against a copy of it. Upset runs count such reports and go on.
  void tolerate_assertions();
  uint64_t assertion_reports() const { return assertion_reports_; }

  // Triplicated copies are compared after each test through the mismatch counters and the
  // status register.
  std::function<void(Bench&)> triplication_check;

  std::mt19937_64 random;  // for test bodies
  fv::Model model;
  FrontEnd front_end;
  CommandDriver commands;
  I2cMaster i2c;
  LinkParser parser;
  Checker checker;
  UpsetInjector upsets;

 private:
  void edge(bool strobe, uint8_t rst_n);
  void after_edge();
  void drive_inputs(const fv::CrossingInput& in);
  void enter_reset();
  void check_inject(bool strobe_edge);
  void check_link();
  void apply_writes();

  std::string name_;
  uint64_t max_cycles_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vfv_roc_top> top_;
  std::chrono::steady_clock::time_point started_;

  uint64_t cycle_ = 0;
  uint8_t rst_sample_[2] = {1, 1};  // i_rst_n sampled one and two edges ago
  bool ever_reset_ = false;
  bool internal_reset_ = false;
  bool reset_requested_ = false;
  int release_phase_ = -1;
  bool pulse_phase1_ = false;
  bool reset_noise_ = false;
  bool reset_output_reported_ = false;
  bool was_functional_ = false;
  bool reset_entered_ = false;
  uint64_t resets_ = 0;
  bool first_slot_ = true;

  std::vector<uint64_t> strobe_cycles_;  // by crossing since reset
  std::map<uint64_t, StrobeError> strobe_errors_;

  uint64_t last_valid_cycle_ = 0;
  uint16_t last_word_ = 0;
  bool word_change_reported_ = false;
  bool slot_gap_reported_ = false;
  int frame_spacing_ = 0;
  bool spacing_reported_ = false;
  std::vector<I2cMaster::RegisterWrite> pending_writes_;  // taken by the chip, not yet by the model
  uint64_t rate_written_cycle_ = 0;
  int previous_rate_ = 2;

  uint64_t busy_cycles_ = 0;
  uint64_t measured_cycles_ = 0;
  bool measuring_ = false;
  uint64_t link_resets_ = 0;

  bool tolerate_assertions_ = false;
  uint64_t assertion_reports_ = 0;

  std::mt19937_64 noise_;
  int errors_ = 0;
  int reported_ = 0;
};

}  // namespace tb
