#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace chain {

// Bit-banged I2C master for the cluster engine's register port, one transfer at a time. The
// readout chip's master in the top-level harness fixes the device address to 0b1110, so the
// engine's 0b1101 needs this one.
class RegisterMaster {
 public:
  struct Result {
    bool failed = false;
    std::string error;
    std::vector<uint16_t> data;  // values read
  };

  void set_device(int device) { device_ = device & 0x7F; }
  void set_period(int cycles) { quarter_ = cycles / 4; }

  void start_write(uint16_t address, const std::vector<uint16_t>& values);
  void start_read(uint16_t address, int count);
  bool busy() const { return step_ < steps_.size(); }
  const Result& result() const { return result_; }

  // lines for this cycle, then the bus level seen in it
  void drive(uint8_t& scl, uint8_t& sda) const;
  void advance(bool bus_sda);

 private:
  enum class Sample { kNone, kAck, kData };
  struct Step {
    uint8_t scl, sda;
    int cycles;
    Sample sample;
    int byte;
    int bit;
  };

  void begin();
  void add(uint8_t scl, uint8_t sda, int quarters, Sample sample = Sample::kNone, int byte = 0,
           int bit = 0);
  void add_byte(uint8_t value);
  void add_read_byte(int index, bool acknowledge);
  void add_repeated_start();
  void add_stop();

  int device_ = 0x68;
  int quarter_ = 20;
  std::vector<Step> steps_;
  size_t step_ = 0;
  int step_cycle_ = 0;
  uint8_t level_ = 1;
  int read_count_ = 0;
  std::vector<uint8_t> read_bytes_;
  Result result_;
};

}  // namespace chain
