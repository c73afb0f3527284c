#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "fv_model.h"

namespace tb {

// FRONT END

// Hits are drawn per pixel and crossing with the set occupancy as probability. The front end
// answers charge injection one crossing late: a pixel whose o_inject is high in crossing C (seen
// in the phase-1 cycle) gives a hit in crossing C + 1, on top of any random hit.
class FrontEnd {
 public:
  explicit FrontEnd(uint64_t seed) : random_(seed) {}

  void set_occupancy(double occupancy) { occupancy_ = occupancy; }

  void add_hit(uint64_t crossing, int pixel);
  void add_hit(uint64_t crossing, int pixel, int toa, int tot, int cal);
  void note_inject(const std::array<bool, 256>& inject) { inject_seen_ = inject; }
  void clear();

  fv::CrossingInput next(uint64_t crossing);
  fv::CrossingInput noise();  // random hits for cycles that the chip must ignore

  uint64_t hits() const { return hits_; }
  uint64_t injected() const { return injected_; }

 private:
  struct Directed {
    int pixel, toa, tot, cal;
  };

  void draw(fv::CrossingInput& in, int pixel);

  std::mt19937_64 random_;
  double occupancy_ = 0.0;
  std::multimap<uint64_t, Directed> directed_;
  std::array<bool, 256> inject_seen_{};
  uint64_t hits_ = 0;
  uint64_t injected_ = 0;
};

// FAST COMMANDS

namespace command {
constexpr uint8_t kIdle = 0xA9;
constexpr uint8_t kL1a = 0x1D;
constexpr uint8_t kBc0 = 0x71;
constexpr uint8_t kEc0 = 0xC5;
constexpr uint8_t kCal = 0x3A;
constexpr uint8_t kLinkReset = 0x8E;
constexpr uint8_t kL1aBc0 = 0x56;
constexpr uint8_t kBc0Ec0 = 0xE2;
}  // namespace command

class CommandDriver {
 public:
  explicit CommandDriver(uint64_t seed) : random_(seed) {}

  // Poisson L1As, as a probability per crossing, from the given crossing on
  void set_l1a_rate(double probability, uint64_t first_crossing = 0);

  // BC0 in the given crossing and then every orbit; the orbit is read at each BC0
  void set_orbit(uint64_t first_bc0, int orbit_length);
  void stop_orbit() { bc0_enabled_ = false; }
  void set_orbit_length(int orbit_length) { orbit_length_ = orbit_length; }

  // A scheduled word that cannot share its crossing moves to the next free one.
  void schedule(uint64_t crossing, uint8_t word);
  bool scheduled_pending() const { return !scheduled_.empty(); }

  // probability per crossing of one and of two flipped bits
  void set_bit_errors(double single, double dual);

  // one flipped bit in the next word that is not IDLE
  void flip_next(int bit) { flips_.push_back(bit); }

  void clear();
  uint8_t next(uint64_t crossing);

  uint64_t l1as() const { return l1as_; }
  uint64_t flipped_words() const { return flipped_; }

 private:
  std::mt19937_64 random_;
  double l1a_rate_ = 0.0;
  uint64_t l1a_first_ = 0;
  int l1a_waiting_ = 0;
  bool bc0_enabled_ = false;
  uint64_t next_bc0_ = 0;
  int orbit_length_ = 3564;
  std::multimap<uint64_t, uint8_t> scheduled_;
  std::deque<int> flips_;
  double single_error_ = 0.0;
  double dual_error_ = 0.0;
  uint64_t l1as_ = 0;
  uint64_t flipped_ = 0;
};

// I2C MASTER

// Bit-banged master on an open-drain bus. The bus line is the wired AND of the master's SDA and
// the target's pull-down (o_sda_oe); SCL is driven by the master alone.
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
    uint16_t address, value;
    uint64_t effect_cycle;  // the cycle in which the chip takes the write
  };

  void set_period(int cycles);
  void set_device(int low_bits) { device_ = 0x70 | (low_bits & 0x7); }
  int device() const { return device_; }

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

  void abort();  // chip reset: the bus goes free

 private:
  enum class Sample { kNone, kAck, kData };
  struct Step {
    uint8_t scl, sda;
    int cycles;
    Sample sample = Sample::kNone;
    int byte = -1;  // byte number of the transfer
    int bit = 0;
    int ended_byte = -1;  // first SCL-low step after the last bit of this byte
  };

  void begin(int number);
  void add(uint8_t scl, uint8_t sda, int quarters, Sample sample = Sample::kNone, int byte = -1,
           int bit = 0);
  void add_start(int delay);
  void add_repeated_start();
  void add_stop();
  void add_byte(int byte_number, uint8_t value);
  void add_read_byte(int byte_number, bool master_acks);
  void byte_ended(int byte_number, uint64_t cycle);
  void stop_now();
  void complete();

  int quarter_ = 10;
  int device_ = 0x70;
  std::vector<Transfer> transfers_;
  std::deque<int> queue_;
  int current_ = -1;
  std::vector<Step> steps_;
  size_t step_ = 0;
  int step_cycle_ = 0;
  std::vector<uint8_t> read_bytes_;
  uint8_t level_ = 1;  // SDA level while the steps are laid out
  std::vector<RegisterWrite> writes_;
};

}  // namespace tb
