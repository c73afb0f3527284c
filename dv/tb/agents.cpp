#include "agents.h"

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

}  // namespace tb
