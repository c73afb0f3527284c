#include "agents.h"

#include <stdexcept>

namespace tb {

// FRONT END

void FrontEnd::add_hit(uint64_t crossing, int pixel) {
  std::uniform_int_distribution<int> toa(0, 1023), tot(0, 511), cal(0, 1023);
  add_hit(crossing, pixel, toa(random_), tot(random_), cal(random_));
}

void FrontEnd::add_hit(uint64_t crossing, int pixel, int toa, int tot, int cal) {
  directed_.emplace(crossing, Directed{pixel, toa, tot, cal});
}

void FrontEnd::clear() {
  directed_.clear();
  inject_seen_.fill(false);
}

void FrontEnd::draw(fv::CrossingInput& in, int pixel) {
  in.hit[pixel] = true;
  in.toa[pixel] = static_cast<int>(random_() & 0x3FF);
  in.tot[pixel] = static_cast<int>(random_() & 0x1FF);
  in.cal[pixel] = static_cast<int>(random_() & 0x3FF);
}

fv::CrossingInput FrontEnd::next(uint64_t crossing) {
  fv::CrossingInput in;
  for (int pixel = 0; pixel < fv::kPixels; ++pixel) {
    if (!inject_seen_[pixel]) continue;
    draw(in, pixel);
    ++injected_;
  }
  inject_seen_.fill(false);

  // random hits, the gap to the next hit pixel drawn at once
  if (occupancy_ > 0.0) {
    std::geometric_distribution<int> gap(occupancy_);
    for (int pixel = gap(random_); pixel < fv::kPixels; pixel += 1 + gap(random_))
      if (!in.hit[pixel]) draw(in, pixel);
  }

  auto range = directed_.equal_range(crossing);
  for (auto it = range.first; it != range.second; ++it) {
    const Directed& hit = it->second;
    in.hit[hit.pixel] = true;
    in.toa[hit.pixel] = hit.toa;
    in.tot[hit.pixel] = hit.tot;
    in.cal[hit.pixel] = hit.cal;
  }
  directed_.erase(directed_.begin(), range.second);

  for (int pixel = 0; pixel < fv::kPixels; ++pixel) hits_ += in.hit[pixel];
  return in;
}

fv::CrossingInput FrontEnd::noise() {
  fv::CrossingInput in;
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  for (int pixel = 0; pixel < fv::kPixels; ++pixel)
    if (uniform(random_) < 0.05) draw(in, pixel);
  in.command = static_cast<uint8_t>(random_());
  return in;
}

// FAST COMMANDS

void CommandDriver::set_l1a_rate(double probability, uint64_t first_crossing) {
  l1a_rate_ = probability;
  l1a_first_ = first_crossing;
}

void CommandDriver::set_orbit(uint64_t first_bc0, int orbit_length) {
  bc0_enabled_ = true;
  next_bc0_ = first_bc0;
  orbit_length_ = orbit_length;
}

void CommandDriver::schedule(uint64_t crossing, uint8_t word) { scheduled_.emplace(crossing, word); }

void CommandDriver::set_bit_errors(double single, double dual) {
  single_error_ = single;
  dual_error_ = dual;
}

void CommandDriver::clear() {
  l1a_rate_ = 0.0;
  l1a_waiting_ = 0;
  bc0_enabled_ = false;
  scheduled_.clear();
  flips_.clear();
  single_error_ = dual_error_ = 0.0;
}

uint8_t CommandDriver::next(uint64_t crossing) {
  std::uniform_real_distribution<double> uniform(0.0, 1.0);

  bool bc0 = bc0_enabled_ && crossing == next_bc0_;
  if (bc0) next_bc0_ += orbit_length_;
  if (l1a_rate_ > 0.0 && crossing >= l1a_first_ && uniform(random_) < l1a_rate_) ++l1a_waiting_;

  // scheduled words first, then BC0, then a waiting Poisson L1A
  uint8_t word = command::kIdle;
  auto due = scheduled_.begin();
  if (due != scheduled_.end() && due->first <= crossing) {
    uint8_t wanted = due->second;
    if (!bc0) {
      word = wanted;
    } else if (wanted == command::kL1a) {
      word = command::kL1aBc0;
    } else if (wanted == command::kEc0) {
      word = command::kBc0Ec0;
    } else if (wanted == command::kBc0) {
      word = command::kBc0;
    } else {
      // BC0 keeps its orbit, so the scheduled word waits one crossing
      scheduled_.emplace(crossing + 1, wanted);
      word = command::kBc0;
    }
    scheduled_.erase(due);
  } else if (bc0) {
    word = command::kBc0;
    if (l1a_waiting_ > 0) {
      word = command::kL1aBc0;
      --l1a_waiting_;
    }
  } else if (l1a_waiting_ > 0) {
    word = command::kL1a;
    --l1a_waiting_;
  }
  if (word == command::kL1a || word == command::kL1aBc0) ++l1as_;

  if (!flips_.empty() && word != command::kIdle) {
    word ^= static_cast<uint8_t>(1u << flips_.front());
    flips_.pop_front();
    ++flipped_;
    return word;
  }

  // bit errors
  double draw = uniform(random_);
  if (draw < single_error_) {
    word ^= static_cast<uint8_t>(1u << (random_() % 8));
    ++flipped_;
  } else if (draw < single_error_ + dual_error_) {
    int first = static_cast<int>(random_() % 8);
    int second = (first + 1 + static_cast<int>(random_() % 7)) % 8;
    word ^= static_cast<uint8_t>((1u << first) | (1u << second));
    ++flipped_;
  }
  return word;
}

// I2C MASTER

void I2cMaster::set_period(int cycles) {
  if (cycles < 8 || cycles % 4 != 0) throw std::invalid_argument("SCL period must be 4k, k >= 2");
  quarter_ = cycles / 4;
}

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
  level_ = 1;
}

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
    add(1, 1, 0);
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
  add(1, 1, 2);
  add(1, 1, 2);
}

void I2cMaster::add_byte(int byte_number, uint8_t value) {
  for (int bit = 7; bit >= 0; --bit) {
    uint8_t level = (value >> bit) & 1;
    add(0, level_, 1);
    add(0, level, 1);
    add(1, level, 2);
  }
  add(0, level_, 1);
  steps_.back().ended_byte = byte_number;
  add(0, 1, 1);
  add(1, 1, 2, Sample::kAck, byte_number);
}

void I2cMaster::add_read_byte(int byte_number, bool master_acks) {
  for (int bit = 7; bit >= 0; --bit) {
    add(0, level_, 1);
    add(0, 1, 1);
    add(1, 1, 2, Sample::kData, byte_number, bit);
  }
  add(0, 1, 1);
  add(0, master_acks ? 0 : 1, 1);
  add(1, master_acks ? 0 : 1, 2);
}

void I2cMaster::begin(int number) {
  current_ = number;
  Transfer& transfer = transfers_[number];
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

void I2cMaster::stop_now() {
  // drop what is left of the transfer and close the bus from the current level
  steps_.resize(step_ + 1);
  level_ = steps_.back().sda;
  add_stop();
}

// The chip takes a pair eight cycles after it first samples SCL low behind the last bit of the
// low data byte, long before the master samples the acknowledge.
void I2cMaster::byte_ended(int byte_number, uint64_t cycle) {
  Transfer& transfer = transfers_[current_];
  if (transfer.read || transfer.expect_nack || byte_number < 4 || byte_number % 2 != 0) return;
  int pair = (byte_number - 3) / 2;
  writes_.push_back(
      {static_cast<uint16_t>(transfer.address + pair), transfer.data[pair], cycle + 8});
}

void I2cMaster::complete() {
  Transfer& transfer = transfers_[current_];
  if (transfer.read && !transfer.failed) {
    transfer.data.clear();
    for (int index = 0; index < transfer.count; ++index)
      transfer.data.push_back(static_cast<uint16_t>((read_bytes_[2 * index] << 8) |
                                                    read_bytes_[2 * index + 1]));
  }
  transfer.done = true;
  current_ = -1;
}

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
  scl = steps_[step_].scl;
  sda = steps_[step_].sda;
  if (step_cycle_ == 0 && steps_[step_].ended_byte >= 0)
    byte_ended(steps_[step_].ended_byte, cycle);
}

void I2cMaster::advance(bool bus_sda) {
  if (current_ < 0) return;
  const Step step = steps_[step_];
  if (++step_cycle_ < step.cycles) return;

  // last cycle of the step: sample, then move on
  Transfer& transfer = transfers_[current_];
  if (step.sample == Sample::kAck) {
    bool ack = !bus_sda;
    if (transfer.expect_nack) {
      if (ack) {
        transfer.failed = true;
        transfer.error = "device address acknowledged";
      }
      stop_now();
    } else if (!ack) {
      transfer.failed = true;
      transfer.error = "no acknowledge for byte " + std::to_string(step.byte);
      stop_now();
    }
  } else if (step.sample == Sample::kData) {
    int index = step.byte - 4;
    if (bus_sda) read_bytes_[index] |= static_cast<uint8_t>(1u << step.bit);
  }

  step_cycle_ = 0;
  if (++step_ >= steps_.size()) complete();
}

}  // namespace tb
