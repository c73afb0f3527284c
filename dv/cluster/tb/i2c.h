#pragma once

#include <algorithm>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace ctb {

constexpr int kDeviceBase = 0x68;  // 0b1101 followed by i_i2c_address
constexpr int kWriteEffectCycles = 8;  // from SCL low behind the low data byte to the write

// Bit-banged master on an open-drain bus: SDA is the wired AND of the master and the target's
// pull-down (o_sda_oe), SCL is the master's alone.
class I2cMaster {
 public:
  struct Transfer {
    bool read = false;
    uint16_t address = 0;
    std::vector<uint16_t> data;  // written values, or the values read
    int count = 0;
    int device = 0;
    bool expect_nack = false;
    int start_delay = -1;  // free-bus cycles before START, -1 for the usual time
    bool done = false;
    bool failed = false;
    std::string error;
  };

  struct RegisterWrite {
    uint16_t address = 0;
    uint16_t value = 0;
    uint64_t effect_cycle = 0;
  };

  void set_period(int cycles) { quarter_ = std::max(1, cycles / 4); }
  void set_device(int low_bits) { device_ = kDeviceBase | (low_bits & 7); }
  int device() const { return device_; }

  int write(uint16_t address, const std::vector<uint16_t>& values, int start_delay = -1);
  int read(uint16_t address, int count, int start_delay = -1);
  int probe(int device);  // address byte only, must not be acknowledged

  bool busy() const { return current_ >= 0 || !queue_.empty(); }
  const Transfer& result(int number) const { return transfers_.at(number); }

  // the lines for this cycle; then advance with the bus level seen in it
  void drive(uint8_t* scl, uint8_t* sda, uint64_t cycle);
  void advance(bool bus_sda);
  std::vector<RegisterWrite> take_writes();
  // the next write of the transfer in progress: its register and the cycles until it takes effect
  bool next_write(uint16_t* address, uint64_t* cycles) const;
  void abort();  // reset: the transfer in progress and those queued are ended

 private:
  enum class Sample { kNone, kAck, kData };
  struct Step {
    uint8_t scl = 1;
    uint8_t sda = 1;
    int cycles = 1;
    Sample sample = Sample::kNone;
    int byte = -1;
    int bit = 0;
    int ended_byte = -1;  // first SCL-low step behind the last bit of this byte
  };

  void begin(int number);
  void add(uint8_t scl, uint8_t sda, int quarters, Sample sample = Sample::kNone, int byte = -1,
           int bit = 0);
  void add_byte(int byte, uint8_t value);
  void add_read_byte(int byte, bool acknowledge);
  void add_stop();
  void stop_now();

  int quarter_ = 20;
  int device_ = kDeviceBase;
  std::vector<Transfer> transfers_;
  std::deque<int> queue_;
  int current_ = -1;
  std::vector<Step> steps_;
  size_t step_ = 0;
  int step_cycle_ = 0;
  uint8_t level_ = 1;
  std::vector<uint8_t> read_bytes_;
  std::vector<RegisterWrite> writes_;
};

}  // namespace ctb
