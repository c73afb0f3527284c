#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace common {

// Bit-banged master on an open-drain bus. SDA is the wired AND of the master and the target's
// pull-down (o_sda_oe), SCL is driven by the master alone. Registers are 16 bits wide and sent
// as byte pairs behind a 16-bit register address.
class I2cMaster {
 public:
  struct Transfer {
    bool read = false;
    uint16_t address = 0;
    std::vector<uint16_t> data;  // written values, or read values once done
    int count = 0;               // registers to read
    int device = 0;              // 7-bit device address
    bool expect_nack = false;    // the device address must not be acknowledged
    int start_delay = -1;  // cycles of free bus before START, -1 for the usual bus-free time
    bool done = false;
    bool failed = false;
    std::string error;
  };

  struct RegisterWrite {
    uint16_t address = 0;
    uint16_t value = 0;
    uint64_t effect_cycle = 0;  // the cycle in which the target takes the write
  };

  static constexpr int kWriteEffectCycles = 8;  // from SCL low behind the low data byte

  explicit I2cMaster(int device) { set_device(device); }

  void set_device(int device) { device_ = device & 0x7F; }
  int device() const { return device_; }
  void set_period(int cycles);  // SCL period in clock cycles, a multiple of 4

  // queue a transfer; returns its number for result()
  int write(uint16_t address, const std::vector<uint16_t>& values, int start_delay = -1);
  int read(uint16_t address, int count, int start_delay = -1);
  int probe(int device);  // address-only write that must not be acknowledged

  bool busy() const { return current_ >= 0 || !queue_.empty(); }
  const Transfer& result(int number) const { return transfers_.at(number); }

  // lines for the given cycle, then the bus level of that cycle
  void drive(uint8_t& scl, uint8_t& sda, uint64_t cycle);
  void advance(bool bus_sda);

  // register writes whose low data byte has ended since the last call
  std::vector<RegisterWrite> take_writes();

  // the next write of the transfer in progress: its register and the cycles until it takes effect
  bool next_write(uint16_t* address, uint64_t* cycles) const;

  void abort();  // target reset: the transfer in progress and those queued end as failed

 private:
  enum class Sample { kNone, kAck, kData };
  struct Step {
    uint8_t scl = 1;
    uint8_t sda = 1;
    int cycles = 1;
    Sample sample = Sample::kNone;
    int byte = -1;  // byte number of the transfer
    int bit = 0;
    int ended_byte = -1;  // first SCL-low step behind the last bit of this byte
  };

  int queue(const Transfer& transfer);
  void begin(int number);
  void add(uint8_t scl, uint8_t sda, int quarters, Sample sample = Sample::kNone, int byte = -1,
           int bit = 0);
  void add_start(int delay);
  void add_repeated_start();
  void add_stop();
  void add_byte(int byte, uint8_t value);
  void add_read_byte(int byte, bool acknowledge);
  void stop_now();
  void complete();
  bool low_data_byte(int byte) const;

  int quarter_ = 20;
  int device_ = 0;
  std::vector<Transfer> transfers_;
  std::deque<int> queue_;
  int current_ = -1;
  std::vector<Step> steps_;
  size_t step_ = 0;
  int step_cycle_ = 0;
  uint8_t level_ = 1;  // SDA level while the steps are laid out
  std::vector<uint8_t> read_bytes_;
  std::vector<RegisterWrite> writes_;
};

}  // namespace common
