#include <algorithm>

#include "i2c.h"

namespace ctb {

constexpr int kDataByteFirst = 3;  // device, address high, address low come first

int I2cMaster::write(uint16_t address, const std::vector<uint16_t>& values, int start_delay) {
  Transfer transfer;
  transfer.address = address;
  transfer.data = values;
  transfer.device = device_;
  transfer.start_delay = start_delay;
  transfers_.push_back(transfer);
  queue_.push_back(static_cast<int>(transfers_.size()) - 1);
  return static_cast<int>(transfers_.size()) - 1;
}

int I2cMaster::read(uint16_t address, int count, int start_delay) {
  Transfer transfer;
  transfer.read = true;
  transfer.address = address;
  transfer.count = count;
  transfer.device = device_;
  transfer.start_delay = start_delay;
  transfers_.push_back(transfer);
  queue_.push_back(static_cast<int>(transfers_.size()) - 1);
  return static_cast<int>(transfers_.size()) - 1;
}

int I2cMaster::probe(int device) {
  Transfer transfer;
  transfer.device = device;
  transfer.expect_nack = true;
  transfers_.push_back(transfer);
  queue_.push_back(static_cast<int>(transfers_.size()) - 1);
  return static_cast<int>(transfers_.size()) - 1;
}

std::vector<I2cMaster::RegisterWrite> I2cMaster::take_writes() {
  std::vector<RegisterWrite> writes;
  writes.swap(writes_);
  return writes;
}

bool I2cMaster::next_write(uint16_t* address, uint64_t* cycles) const {
  if (current_ < 0) return false;
  const Transfer& transfer = transfers_[current_];
  if (transfer.read || transfer.expect_nack) return false;
  uint64_t ahead = 0;
  for (size_t index = step_; index < steps_.size(); ++index) {
    const Step& step = steps_[index];
    int ended = step.ended_byte;
    bool started = index == step_ && step_cycle_ > 0;
    if (!started && ended > kDataByteFirst && (ended - kDataByteFirst) % 2 == 1) {
      *address = static_cast<uint16_t>(transfer.address + (ended - kDataByteFirst) / 2);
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

void I2cMaster::add_stop() {
  add(0, level_, 1);
  add(0, 0, 1);
  add(1, 0, 1);
  add(1, 1, 4);
}

void I2cMaster::begin(int number) {
  current_ = number;
  const Transfer& transfer = transfers_[number];
  steps_.clear();
  step_ = 0;
  step_cycle_ = 0;
  level_ = 1;

  // START
  if (transfer.start_delay < 0) {
    add(1, 1, 2);
  } else if (transfer.start_delay > 0) {
    add(1, 1, 1);
    steps_.back().cycles = transfer.start_delay;
  }
  add(1, 0, 1);

  int byte = 0;
  add_byte(byte++, static_cast<uint8_t>(transfer.device << 1));
  if (!transfer.expect_nack) {
    add_byte(byte++, static_cast<uint8_t>(transfer.address >> 8));
    add_byte(byte++, static_cast<uint8_t>(transfer.address & 0xFF));
    if (transfer.read) {
      // repeated START
      add(0, level_, 1);
      add(0, 1, 1);
      add(1, 1, 1);
      add(1, 0, 1);
      add_byte(byte++, static_cast<uint8_t>(transfer.device << 1 | 1));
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

void I2cMaster::stop_now() {
  steps_.resize(step_ + 1);
  level_ = steps_.back().sda;
  add_stop();
}

// DRIVE AND SAMPLE

void I2cMaster::drive(uint8_t* scl, uint8_t* sda, uint64_t cycle) {
  if (current_ < 0 && !queue_.empty()) {
    int number = queue_.front();
    queue_.pop_front();
    begin(number);
  }
  if (current_ < 0) {
    *scl = 1;
    *sda = 1;
    return;
  }
  const Step& step = steps_[step_];
  *scl = step.scl;
  *sda = step.sda;

  // a pair is taken once the low data byte ends
  const Transfer& transfer = transfers_[current_];
  if (step_cycle_ == 0 && step.ended_byte > kDataByteFirst && !transfer.read &&
      !transfer.expect_nack && (step.ended_byte - kDataByteFirst) % 2 == 1) {
    int pair = (step.ended_byte - kDataByteFirst) / 2;
    writes_.push_back({static_cast<uint16_t>(transfer.address + pair), transfer.data[pair],
                       cycle + kWriteEffectCycles});
  }
}

void I2cMaster::advance(bool bus_sda) {
  if (current_ < 0) return;
  const Step step = steps_[step_];
  if (++step_cycle_ < step.cycles) return;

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
    int index = step.byte - (kDataByteFirst + 1);
    if (bus_sda) read_bytes_[index] |= static_cast<uint8_t>(1u << step.bit);
  }

  step_cycle_ = 0;
  if (++step_ < steps_.size()) return;
  if (transfer.read && !transfer.failed) {
    transfer.data.clear();
    for (int index = 0; index < transfer.count; ++index)
      transfer.data.push_back(
          static_cast<uint16_t>(read_bytes_[2 * index] << 8 | read_bytes_[2 * index + 1]));
  }
  transfer.done = true;
  current_ = -1;
}

}  // namespace ctb
