#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace fv {

// GEOMETRY
constexpr int kPixels = 256;
constexpr int kColumns = 16;
constexpr int kRows = 16;
constexpr int kQuadrants = 4;
constexpr int kTagModulus = 1024;
constexpr int kL1idModulus = 4096;

inline int pixel_column(int pixel) { return pixel / kRows; }
inline int pixel_row(int pixel) { return pixel % kRows; }
inline int pixel_index(int column, int row) { return column * kRows + row; }
inline int column_quadrant(int column) { return column / 4; }

// LINK WORDS
constexpr uint16_t kIdleWord = 0x4B78;
constexpr uint16_t kSyncWord = 0x5AC3;
constexpr uint16_t kFillWord = 0x3C96;
constexpr uint16_t kHeaderMarker = 0x1;
constexpr uint16_t kTrailerMarker = 0x2;

// TRAILER STATUS
enum StatusBit : int {
  kStatusOverflow = 1 << 0,
  kStatusDropped = 1 << 1,
  kStatusLate = 1 << 2,
  kStatusExpired = 1 << 3,
  kStatusIndexError = 1 << 4,
  kStatusHitError = 1 << 5,
  kStatusLinkReset = 1 << 6,
  kStatusSlotMismatch = 1 << 7,
  kStatusEntryError = 1 << 8,
  kStatusEc0Overflow = 1 << 9,
};
inline int status_quadrant_bit(int quadrant) { return 1 << (12 + quadrant); }

enum TriggerType : int { kTriggerExternal = 0, kTriggerSelf = 1, kTriggerCalibration = 2 };

struct Hit {
  int column = 0, row = 0, toa = 0, tot = 0, cal = 0, tag = 0;  // tag = crossing tag 0..1023
};

inline bool operator==(const Hit& a, const Hit& b) {
  return a.column == b.column && a.row == b.row && a.toa == b.toa && a.tot == b.tot &&
         a.cal == b.cal && a.tag == b.tag;
}
inline bool operator!=(const Hit& a, const Hit& b) { return !(a == b); }

struct Frame {
  int l1id = 0, bcid = 0, trigger_type = 0, tag = 0, before = 0, after = 0;
  bool overflow = false;
  std::array<std::vector<Hit>, 4> hits;  // per quadrant, order free
  int hit_count = 0, status = 0, crc = 0;
};

// CRC-16, polynomial 0x1021, initial 0xFFFF, MSB first, no reflection or final XOR
constexpr uint16_t kCrcInit = 0xFFFF;
uint16_t crc16_update(uint16_t crc, uint16_t word);

// hit word, 47 bits: column 46:43, row 42:39, toa 38:29, tot 28:20, cal 19:10, tag 9:0
uint64_t pack_hit(const Hit& hit);
Hit unpack_hit(uint64_t word);
std::array<uint16_t, 3> hit_link_words(const Hit& hit);

// header words 0 to 2 and trailer words 0 and 1 as sent
std::array<uint16_t, 3> header_words(const Frame& frame);
std::array<uint16_t, 2> trailer_words(const Frame& frame);

// Covers the header, every hit in quadrant order and trailer words 0 and 1.
uint16_t frame_crc(const Frame& frame);

// Header to trailer word 2, no fill. Trailer 0 and 2 carry frame.hit_count and frame.crc as given.
std::vector<uint16_t> frame_words(const Frame& frame);

// Sets hit_count to the number of hits held and crc to frame_crc.
void seal_frame(Frame& frame);

// Parses one frame from header word 0 to trailer word 2. Fill words are accepted between the
// header and the trailer outside hits. Hits keep their link order, so frame_crc of the result
// recomputes the CRC of the words received.
bool parse_frame(const std::vector<uint16_t>& words, Frame& frame, std::string* error = nullptr);

}  // namespace fv
