#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "agents.h"
#include "checker.h"
#include "fv_cluster_model.h"
#include "fv_cluster_regs.h"
#include "fv_model.h"
#include "i2c_master.h"
#include "link_parser.h"

class VerilatedContext;
class Vfv_chain_top;

namespace chain {

struct RunSetup {
  std::string name;
  uint64_t seed = 1;
  bool random_ready = false;
  uint16_t time_cut = 250;
  int first_pixel = 0;  // of the block of pixels given coefficients
  int pixels = 32;
  int traffic_crossings = 4000;
};

struct Tally {
  uint64_t l1as = 0;
  uint64_t model_frames = 0;    // frames of the engine's model
  uint64_t engine_frames = 0;   // output frames of the engine
  uint64_t frames = 0;          // compared and equal
  uint64_t records = 0;
  uint64_t hits = 0;
  uint64_t mismatches = 0;
  uint64_t claimed = 0;         // records with a claimed neighbour
  uint64_t fallback_frames = 0;
  uint64_t link_words = 0;      // valid words taken by the engine
  uint64_t readout_errors = 0;  // findings of the readout chip's checker
};

class ChainBench {
 public:
  explicit ChainBench(const RunSetup& setup);
  ~ChainBench();
  ChainBench(const ChainBench&) = delete;
  ChainBench& operator=(const ChainBench&) = delete;

  // PHASES
  void power_up();
  void configure_engine();
  void start_readout();
  void run_traffic();
  void drain();
  void stop_readout();
  void check_engine_registers();
  void check_frames();

  const Tally& tally() const { return tally_; }
  int passed() const { return passed_; }
  int failed() const { return failed_; }
  void check(bool ok, const std::string& name, const std::string& detail = "");
  void note(const std::string& text);
  const std::string& log() const { return log_; }

 private:
  // TIME
  void cycle(bool roc_clock, uint8_t strobe);
  void crossing();
  void engine_cycle() { cycle(false, 0); }
  void step();  // a crossing while the readout chip runs, else one engine cycle
  void enter_readout_reset();
  void drive_front_end(const fv::CrossingInput& in);

  // I2C
  bool transfer_done(int number, const std::string& what);
  bool engine_write(uint16_t address, const std::vector<uint16_t>& values);
  bool engine_read(uint16_t address, int count, std::vector<uint16_t>& values);

  // FRAMES
  uint64_t strobe_cycle(int64_t crossing) const;
  void readout_error(const std::string& text);
  void take_link_word(uint16_t word);
  void take_output(uint16_t word);
  void compare(const std::vector<uint16_t>& seen);
  void report_mismatch(const fvc::Frame& want, const std::vector<uint16_t>& seen);

  RunSetup setup_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vfv_chain_top> top_;

  std::mt19937_64 random_;
  std::mt19937_64 noise_;
  fv::Model model_;
  tb::FrontEnd front_end_;
  tb::CommandDriver commands_;
  tb::LinkParser parser_;
  tb::Checker readout_checker_;
  fvc::ClusterModel cluster_;
  common::I2cMaster i2c_{FV_CLUSTER_I2C_ADDRESS_BASE};

  uint64_t cycle_ = 0;
  bool roc_running_ = false;
  bool roc_reset_request_ = true;
  uint8_t cluster_rst_n_ = 0;
  uint8_t rst_sample_[2] = {0, 0};  // i_roc_rst_n one and two edges ago, low from power-up
  bool reset_entered_ = false;
  bool functional_ = false;
  bool aborted_ = false;

  std::vector<uint64_t> strobe_cycles_;  // by crossing since the readout chip's reset
  std::deque<fvc::Frame> expected_;      // engine model frames not yet seen
  std::map<int, std::vector<uint16_t>> link_words_;  // readout frames on the link by L1ID
  std::vector<uint16_t> output_;         // engine frame being received
  bool output_trailer_ = false;

  Tally tally_;
  std::string log_;
  int passed_ = 0;
  int failed_ = 0;
  int reported_ = 0;
};

}  // namespace chain
