#include "i2c_master.h"

#include <stdexcept>

namespace common {

namespace {

constexpr int kFirstDataByte = 3;  // device, address high and address low come first

}  // namespace

void I2cMaster::set_period(int cycles) {
  if (cycles < 8 || cycles % 4 != 0) throw std::invalid_argument("SCL period must be 4k, k >= 2");
  quarter_ = cycles / 4;
}

// TRANSFERS

int I2cMaster::queue(const Transfer& transfer) {
  transfers_.push_back(transfer);
  int number = static_cast<int>(transfers_.size()) - 1;
  queue_.push_back(number);
  return number;
}

int I2cMaster::write(uint16_t address, const std::vector<uint16_t>& values, int start_delay) {
  Transfer transfer;
  transfer.address = address;
  transfer.data = values;
  transfer.device = device_;
  transfer.start_delay = start_delay;
  return queue(transfer);
}

int I2cMaster::read(uint16_t address, int count, int start_delay) {
  Transfer transfer;
  transfer.read = true;
  transfer.address = address;
  transfer.count = count;
  transfer.device = device_;
  transfer.start_delay = start_delay;
  return queue(transfer);
}

int I2cMaster::probe(int device) {
  Transfer transfer;
  transfer.device = device;
  transfer.expect_nack = true;
  return queue(transfer);
}

std::vector<I2cMaster::RegisterWrite> I2cMaster::take_writes() {
  std::vector<RegisterWrite> writes;
  writes.swap(writes_);
  return writes;
}

bool I2cMaster::low_data_byte(int byte) const {
  const Transfer& transfer = transfers_[current_];
  return !transfer.read && !transfer.expect_nack && byte > kFirstDataByte &&
         (byte - kFirstDataByte) % 2 == 1;
}

bool I2cMaster::next_write(uint16_t* address, uint64_t* cycles) const {
  if (current_ < 0) return false;
  const Transfer& transfer = transfers_[current_];
  uint64_t ahead = 0;
  for (size_t index = step_; index < steps_.size(); ++index) {
    const Step& step = steps_[index];
    bool started = index == step_ && step_cycle_ > 0;
    if (!started && step.ended_byte >= 0 && low_data_byte(step.ended_byte)) {
      *address = static_cast<uint16_t>(transfer.address + (step.ended_byte - kFirstDataByte) / 2);
      *cycles = ahead + kWriteEffectCycles;
      return true;
    }
    ahead += index == step_ ? step.cycles - step_cycle_ : step.cycles;
  }
  return false;
}

void I2cMaster::abort() {
  for (int number : queue_) {
    transfers_[number].failed = true;
    transfers_[number].error = "dropped by reset";
    transfers_[number].done = true;
  }
  queue_.clear();
  if (current_ >= 0) {
    transfers_[current_].failed = true;
    transfers_[current_].error = "cut by reset";
    transfers_[current_].done = true;
  }
  current_ = -1;
  steps_.clear();
  writes_.clear();
  level_ = 1;
}

// BUS STEPS

void I2cMaster::add(uint8_t scl, uint8_t sda, int quarters, Sample sample, int byte, int bit) {
  Step step;
  step.scl = scl;
  step.sda = sda;
  step.cycles = quarters * quarter_;
  step.sample = sample;
  step.byte = byte;
  step.bit = bit;
  steps_.push_back(step);
  level_ = sda;
}

void I2cMaster::add_start(int delay) {
  if (delay < 0) {
    add(1, 1, 2);
  } else if (delay > 0) {
    add(1, 1, 1);
    steps_.back().cycles = delay;
  }
  add(1, 0, 1);
}

void I2cMaster::add_repeated_start() {
  add(0, level_, 1);
  add(0, 1, 1);
  add(1, 1, 1);
  add(1, 0, 1);
}

void I2cMaster::add_stop() {
  add(0, level_, 1);
  add(0, 0, 1);
  add(1, 0, 1);
  add(1, 1, 4);
}

void I2cMaster::add_byte(int byte, uint8_t value) {
  for (int bit = 7; bit >= 0; --bit) {
    uint8_t level = (value >> bit) & 1;
    add(0, level_, 1);
    add(0, level, 1);
    add(1, level, 2);
  }
  add(0, level_, 1);
  steps_.back().ended_byte = byte;
  add(0, 1, 1);
  add(1, 1, 2, Sample::kAck, byte);
}

void I2cMaster::add_read_byte(int byte, bool acknowledge) {
  for (int bit = 7; bit >= 0; --bit) {
    add(0, level_, 1);
    add(0, 1, 1);
    add(1, 1, 2, Sample::kData, byte, bit);
  }
  add(0, 1, 1);
  add(0, acknowledge ? 0 : 1, 1);
  add(1, acknowledge ? 0 : 1, 2);
}

void I2cMaster::begin(int number) {
  current_ = number;
  const Transfer& transfer = transfers_[number];
  steps_.clear();
  step_ = 0;
  step_cycle_ = 0;
  level_ = 1;

  int byte = 0;
  add_start(transfer.start_delay);
  add_byte(byte++, static_cast<uint8_t>(transfer.device << 1));
  if (!transfer.expect_nack) {
    add_byte(byte++, static_cast<uint8_t>(transfer.address >> 8));
    add_byte(byte++, static_cast<uint8_t>(transfer.address & 0xFF));
    if (transfer.read) {
      add_repeated_start();
      add_byte(byte++, static_cast<uint8_t>((transfer.device << 1) | 1));
      read_bytes_.assign(2 * transfer.count, 0);
      for (int index = 0; index < 2 * transfer.count; ++index)
        add_read_byte(byte++, index + 1 < 2 * transfer.count);
    } else {
      for (uint16_t value : transfer.data) {
        add_byte(byte++, static_cast<uint8_t>(value >> 8));
        add_byte(byte++, static_cast<uint8_t>(value & 0xFF));
      }
    }
  }
  add_stop();
}

// Drops what is left of the transfer and closes the bus from the current level.
void I2cMaster::stop_now() {
  steps_.resize(step_ + 1);
  level_ = steps_.back().sda;
  add_stop();
}

void I2cMaster::complete() {
  Transfer& transfer = transfers_[current_];
  if (transfer.read && !transfer.failed) {
    transfer.data.clear();
    for (int index = 0; index < transfer.count; ++index)
      transfer.data.push_back(
          static_cast<uint16_t>((read_bytes_[2 * index] << 8) | read_bytes_[2 * index + 1]));
  }
  transfer.done = true;
  current_ = -1;
}

// DRIVE AND SAMPLE

// The target takes a pair eight cycles after it first samples SCL low behind the last bit of the
// low data byte, long before the master samples the acknowledge.
void I2cMaster::drive(uint8_t& scl, uint8_t& sda, uint64_t cycle) {
  if (current_ < 0 && !queue_.empty()) {
    int number = queue_.front();
    queue_.pop_front();
    begin(number);
  }
  if (current_ < 0) {
    scl = 1;
    sda = 1;
    return;
  }
  const Step& step = steps_[step_];
  scl = step.scl;
  sda = step.sda;

  if (step_cycle_ == 0 && step.ended_byte >= 0 && low_data_byte(step.ended_byte)) {
    const Transfer& transfer = transfers_[current_];
    int pair = (step.ended_byte - kFirstDataByte) / 2;
    writes_.push_back({static_cast<uint16_t>(transfer.address + pair), transfer.data[pair],
                       cycle + kWriteEffectCycles});
  }
}

void I2cMaster::advance(bool bus_sda) {
  if (current_ < 0) return;
  const Step step = steps_[step_];
  if (++step_cycle_ < step.cycles) return;

  // last cycle of the step: sample, then move on
  Transfer& transfer = transfers_[current_];
  if (step.sample == Sample::kAck) {
    bool acknowledged = !bus_sda;
    if (transfer.expect_nack) {
      if (acknowledged) {
        transfer.failed = true;
        transfer.error = "device address acknowledged";
      }
      stop_now();
    } else if (!acknowledged) {
      transfer.failed = true;
      transfer.error = "no acknowledge for byte " + std::to_string(step.byte);
      stop_now();
    }
  } else if (step.sample == Sample::kData) {
    int index = step.byte - (kFirstDataByte + 1);
    if (bus_sda) read_bytes_[index] |= static_cast<uint8_t>(1u << step.bit);
  }

  step_cycle_ = 0;
  if (++step_ >= steps_.size()) complete();
}

}  // namespace common
