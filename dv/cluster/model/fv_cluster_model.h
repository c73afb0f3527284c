#pragma once
#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <vector>

namespace fvc {

// One output frame, header word 0 to trailer word 2, with what the model knows of its input.
struct Frame {
  std::vector<uint16_t> words;
  std::vector<uint16_t> undefined;  // per word, bits the specification leaves open; empty if none
  uint16_t l1id = 0;
  uint16_t roc_status = 0;   // input trailer status bits 9:0 (0 for a frame closed by a header)
  unsigned stored_hits = 0;  // hits of the input frame
};

// The arithmetic of the specification's section Time-walk correction.
uint32_t bin_width(uint32_t cal, uint32_t cal_min, uint32_t cal_max, uint32_t bin_default,
                   bool* fallback);
int32_t corrected_time(uint32_t toa, uint32_t tot, uint32_t bin, int16_t c0, int16_t c1,
                       int16_t c2, bool correct);

// Link CRC-16 (polynomial 0x1021, no reflection) stepped over the low bits of data, MSB first.
uint16_t crc16_step(uint16_t crc, uint32_t data, int bits);

// An output frame against the model's: equal outside the open bits, and where bits are open the
// CRC word must still cover the words seen.
bool frame_matches(const Frame& expected, const std::vector<uint16_t>& seen);

class ClusterModel {
 public:
  ClusterModel();                  // the state after reset
  void reset();                    // the reset pin: registers to defaults, counters and sticky bits
                                   // cleared, coefficients zero, receiver disarmed, partial frame dropped
  void write_register(uint16_t address, uint16_t value);  // applied between two input words
  uint16_t read_register(uint16_t address) const;          // as read once the traffic has drained
  void input_word(uint16_t word);  // one valid input word
  bool pop_frame(Frame* frame);    // the next expected output frame, in order
  size_t frames_pending() const;

 private:
  enum class Receiver { kDisarmed, kArmed, kInFrame };
  enum class Position { kItem, kHeader1, kHeader2, kHit1, kHit2, kTrailer1, kTrailer2, kDecide };

  struct Coefficients {
    int16_t c0 = 0;
    int16_t c1 = 0;
    int16_t c2 = 0;
  };

  struct Hit {
    unsigned column = 0;
    unsigned row = 0;
    unsigned offset = 0;
    unsigned tot = 0;
    int32_t time = 0;
    bool fallback = false;
    bool coef_error = false;
  };

  struct Event {
    std::array<uint16_t, 3> header{};
    bool singles = false;
    bool correct = true;
    uint16_t time_cut = 0;
    bool input_error = false;
    std::vector<Hit> hits;
  };

  struct Record {
    unsigned column = 0;
    unsigned row = 0;
    unsigned offset = 0;
    unsigned mask = 0;
    int32_t time = 0;
    unsigned tot_sum = 0;
    bool quality = false;
    bool pixel_claimed_twice = false;  // TOT sum undefined, claim check fails
  };

  // RECEIVER
  void outside_frame(uint16_t word);
  void open_frame(uint16_t word);
  void item_start(uint16_t word);
  void take_hit();
  void decide(uint16_t word);
  void send(const Event& event, uint16_t roc_status);

  // CLUSTERING
  std::vector<Record> cluster(const Event& event) const;
  static std::vector<Record> singles(const Event& event);

  // STATUS
  void step_counter(int counter);
  void set_sticky(int bit);
  void load_coefficients();

  // REGISTERS
  uint16_t mode_ = 0;
  uint16_t time_cut_ = 0;
  uint16_t cal_min_ = 0;
  uint16_t cal_max_ = 0;
  uint16_t bin_default_ = 0;
  uint16_t coef_address_ = 0;
  Coefficients coef_registers_;
  std::array<Coefficients, 256> table_{};
  std::array<uint16_t, 16> counters_{};
  uint16_t sticky_ = 0;

  // RECEIVER STATE
  Receiver receiver_ = Receiver::kDisarmed;
  Position position_ = Position::kItem;
  Event event_;
  uint16_t crc_ = 0;
  unsigned hits_received_ = 0;
  std::array<uint16_t, 3> hit_words_{};
  std::array<uint16_t, 3> trailer_words_{};

  std::deque<Frame> frames_;
};

}  // namespace fvc
