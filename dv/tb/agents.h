#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <random>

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

}  // namespace tb
