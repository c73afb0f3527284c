#include "register_master.h"

namespace chain {

void RegisterMaster::add(uint8_t scl, uint8_t sda, int quarters, Sample sample, int byte,
                         int bit) {
  steps_.push_back({scl, sda, quarters * quarter_, sample, byte, bit});
  level_ = sda;
}

void RegisterMaster::add_byte(uint8_t value) {
  for (int bit = 7; bit >= 0; --bit) {
    uint8_t level = (value >> bit) & 1;
    add(0, level_, 1);
    add(0, level, 1);
    add(1, level, 2);
  }
  add(0, level_, 1);
  add(0, 1, 1);
  add(1, 1, 2, Sample::kAck);
}

void RegisterMaster::add_read_byte(int index, bool acknowledge) {
  for (int bit = 7; bit >= 0; --bit) {
    add(0, level_, 1);
    add(0, 1, 1);
    add(1, 1, 2, Sample::kData, index, bit);
  }
  uint8_t ack = acknowledge ? 0 : 1;
  add(0, 1, 1);
  add(0, ack, 1);
  add(1, ack, 2);
}

void RegisterMaster::add_repeated_start() {
  add(0, level_, 1);
  add(0, 1, 1);
  add(1, 1, 1);
  add(1, 0, 1);
}

void RegisterMaster::add_stop() {
  add(0, level_, 1);
  add(0, 0, 1);
  add(1, 0, 1);
  add(1, 1, 4);
}

void RegisterMaster::begin() {
  steps_.clear();
  step_ = 0;
  step_cycle_ = 0;
  level_ = 1;
  result_ = Result();

  // bus free, then START
  add(1, 1, 4);
  add(1, 0, 1);
}

void RegisterMaster::start_write(uint16_t address, const std::vector<uint16_t>& values) {
  begin();
  read_count_ = 0;
  add_byte(static_cast<uint8_t>(device_ << 1));
  add_byte(static_cast<uint8_t>(address >> 8));
  add_byte(static_cast<uint8_t>(address & 0xFF));
  for (uint16_t value : values) {
    add_byte(static_cast<uint8_t>(value >> 8));
    add_byte(static_cast<uint8_t>(value & 0xFF));
  }
  add_stop();
}

void RegisterMaster::start_read(uint16_t address, int count) {
  begin();
  read_count_ = count;
  read_bytes_.assign(2 * count, 0);
  add_byte(static_cast<uint8_t>(device_ << 1));
  add_byte(static_cast<uint8_t>(address >> 8));
  add_byte(static_cast<uint8_t>(address & 0xFF));
  add_repeated_start();
  add_byte(static_cast<uint8_t>((device_ << 1) | 1));
  for (int index = 0; index < 2 * count; ++index) add_read_byte(index, index + 1 < 2 * count);
  add_stop();
}

void RegisterMaster::drive(uint8_t& scl, uint8_t& sda) const {
  if (!busy()) {
    scl = 1;
    sda = 1;
    return;
  }
  scl = steps_[step_].scl;
  sda = steps_[step_].sda;
}

void RegisterMaster::advance(bool bus_sda) {
  if (!busy()) return;
  const Step step = steps_[step_];
  if (++step_cycle_ < step.cycles) return;
  step_cycle_ = 0;
  ++step_;

  // A missing acknowledge ends the transfer with a STOP at once.
  if (step.sample == Sample::kAck && bus_sda && !result_.failed) {
    result_.failed = true;
    result_.error = "no acknowledge";
    steps_.resize(step_);
    level_ = steps_.back().sda;
    add_stop();
  } else if (step.sample == Sample::kData && bus_sda) {
    read_bytes_[step.byte] |= static_cast<uint8_t>(1u << step.bit);
  }

  if (busy() || result_.failed) return;
  for (int index = 0; index < read_count_; ++index)
    result_.data.push_back(
        static_cast<uint16_t>((read_bytes_[2 * index] << 8) | read_bytes_[2 * index + 1]));
}

}  // namespace chain
