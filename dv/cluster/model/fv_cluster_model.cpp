#include "fv_cluster_model.h"

#include <algorithm>
#include <cstdlib>
#include <numeric>

namespace fvc {

namespace {

// LINK WORDS
constexpr uint16_t kIdle = 0x4B78;
constexpr uint16_t kSync = 0x5AC3;
constexpr uint16_t kFill = 0x3C96;
constexpr unsigned kHeaderCode = 0x1;
constexpr unsigned kTrailerCode = 0x2;
constexpr uint16_t kCountMask = 0x0FFF;
constexpr uint16_t kL1idMask = 0x0FFF;
constexpr uint16_t kRocStatusMask = 0x03FF;
constexpr uint16_t kCrcInitial = 0xFFFF;

bool is_header(uint16_t word) { return (word >> 12) == kHeaderCode; }
bool is_trailer(uint16_t word) { return (word >> 12) == kTrailerCode; }
bool is_hit(uint16_t word) { return (word & 0x8000) != 0; }

// A header inside a frame counts only with the next L1ID or with L1ID 0.
bool follows_open_frame(uint16_t open_header, uint16_t word) {
  const unsigned l1id = word & kL1idMask;
  return l1id == ((open_header + 1u) & kL1idMask) || l1id == 0;
}

// REGISTERS
constexpr uint16_t kAddressId = 0x00;
constexpr uint16_t kAddressMode = 0x01;
constexpr uint16_t kAddressTimeCut = 0x02;
constexpr uint16_t kAddressCalMin = 0x03;
constexpr uint16_t kAddressCalMax = 0x04;
constexpr uint16_t kAddressBinDefault = 0x05;
constexpr uint16_t kAddressCoefAddress = 0x06;
constexpr uint16_t kAddressCoefC0 = 0x07;
constexpr uint16_t kAddressCoefC1 = 0x08;
constexpr uint16_t kAddressCoefC2 = 0x09;
constexpr uint16_t kAddressClear = 0x0A;
constexpr uint16_t kAddressStatus = 0x0B;
constexpr uint16_t kAddressStoreLevel = 0x0C;
constexpr uint16_t kAddressCounter = 0x40;

constexpr uint16_t kEngineId = 0xC1E0;
constexpr uint16_t kModeSingles = 1 << 0;
constexpr uint16_t kModeCorrect = 1 << 1;
constexpr uint16_t kModeReset = kModeCorrect;
constexpr uint16_t kTimeCutReset = 250;
constexpr uint16_t kCalFloor = 16;
constexpr uint16_t kCalMask = 0x03FF;
constexpr uint16_t kCalMaxReset = 1023;
constexpr uint16_t kBinDefaultReset = 6250;
constexpr uint16_t kClearCounters = 1 << 0;
constexpr uint16_t kClearSticky = 1 << 1;
constexpr uint16_t kCounterMax = 0xFFFF;

// COUNTERS AND STICKY BITS
constexpr int kCounters = 16;
constexpr int kCountFramesIn = 0;
constexpr int kCountFramesOut = 1;
constexpr int kCountInputErrors = 2;
constexpr int kCountDiscarded = 3;
constexpr int kCountWordErrors = 4;
constexpr int kCountOverfull = 7;
constexpr int kCountCalFallbacks = 8;
constexpr int kCountClaimErrors = 15;

constexpr int kStickyInput = 0;
constexpr int kStickyOverfull = 2;
constexpr int kStickyInternal = 4;

// OUTPUT STATUS FLAGS
constexpr int kFlagInputError = 10;
constexpr int kFlagOverfull = 12;
constexpr int kFlagFallback = 14;
constexpr int kFlagInternal = 15;

// CORRECTION
constexpr int64_t kBinNumerator = 3125 * 256;
constexpr int64_t kPsMax = 65535;
constexpr int64_t kTimeMin = -32768;
constexpr int64_t kTimeMax = 32767;
constexpr int kBinShift = 8;
constexpr int kC2Shift = 16;
constexpr int kC1Shift = 12;

// CLUSTERING
constexpr size_t kCamEntries = 128;
constexpr unsigned kOffsetMax = 15;
constexpr unsigned kTagModulus = 1024;
constexpr unsigned kTotSumMax = 1023;
constexpr uint16_t kTotSumBits = 0x07FE;  // record word 2

// Division rounding towards minus infinity, for the shifts of signed values.
int64_t floor_shift(int64_t value, int shift) {
  const int64_t divisor = int64_t{1} << shift;
  int64_t quotient = value / divisor;
  if (value % divisor != 0 && value < 0) --quotient;
  return quotient;
}

unsigned pixel(unsigned column, unsigned row) { return column * 16 + row; }

}  // namespace

// ARITHMETIC
uint16_t crc16_step(uint16_t crc, uint32_t data, int bits) {
  for (int bit = bits - 1; bit >= 0; --bit) {
    const unsigned in = (data >> bit) & 1;
    const unsigned feedback = ((crc >> 15) & 1) ^ in;
    crc = static_cast<uint16_t>(crc << 1);
    if (feedback) crc ^= 0x1021;
  }
  return crc;
}

uint32_t bin_width(uint32_t cal, uint32_t cal_min, uint32_t cal_max, uint32_t bin_default,
                   bool* fallback) {
  // The register never holds less than the floor, which also keeps the division defined.
  cal_min = std::max<uint32_t>(cal_min, kCalFloor);
  const bool in_range = cal_min <= cal && cal <= cal_max;
  if (fallback) *fallback = !in_range;
  if (!in_range) return bin_default;
  return static_cast<uint32_t>(kBinNumerator / cal);
}

bool frame_matches(const Frame& expected, const std::vector<uint16_t>& seen) {
  if (seen.size() != expected.words.size()) return false;
  if (expected.undefined.empty()) return seen == expected.words;

  for (size_t index = 0; index < seen.size(); ++index)
    if ((seen[index] ^ expected.words[index]) & ~expected.undefined[index]) return false;
  uint16_t crc = kCrcInitial;
  for (size_t index = 0; index + 1 < seen.size(); ++index) crc = crc16_step(crc, seen[index], 16);
  return crc == seen.back();
}

int32_t corrected_time(uint32_t toa, uint32_t tot, uint32_t bin, int16_t c0, int16_t c1,
                       int16_t c2, bool correct) {
  const int64_t a = std::min<int64_t>(kPsMax, (int64_t{toa} * bin) >> kBinShift);
  const int64_t u = std::min<int64_t>(kPsMax, (int64_t{tot} * 2 * bin) >> kBinShift);

  int64_t w = 0;
  if (correct) {
    const int64_t inner = int64_t{c1} + floor_shift(int64_t{c2} * u, kC2Shift);
    w = int64_t{c0} + floor_shift(inner * u, kC1Shift);
  }

  const int64_t t = a - w;
  return static_cast<int32_t>(std::min(kTimeMax, std::max(kTimeMin, t)));
}

// RESET AND REGISTERS
ClusterModel::ClusterModel() { reset(); }

void ClusterModel::reset() {
  mode_ = kModeReset;
  time_cut_ = kTimeCutReset;
  cal_min_ = kCalFloor;
  cal_max_ = kCalMaxReset;
  bin_default_ = kBinDefaultReset;
  coef_address_ = 0;
  coef_registers_ = Coefficients{};
  table_.fill(Coefficients{});
  counters_.fill(0);
  sticky_ = 0;

  receiver_ = Receiver::kDisarmed;
  position_ = Position::kItem;
  event_ = Event{};
  crc_ = kCrcInitial;
  hits_received_ = 0;
  frames_.clear();
}

void ClusterModel::load_coefficients() { coef_registers_ = table_[coef_address_]; }

void ClusterModel::write_register(uint16_t address, uint16_t value) {
  switch (address) {
    case kAddressMode:
      mode_ = value & (kModeSingles | kModeCorrect);
      break;
    case kAddressTimeCut:
      time_cut_ = value;
      break;
    case kAddressCalMin:
      cal_min_ = std::max<uint16_t>(value & kCalMask, kCalFloor);
      break;
    case kAddressCalMax:
      cal_max_ = value & kCalMask;
      break;
    case kAddressBinDefault:
      bin_default_ = value;
      break;
    case kAddressCoefAddress:
      coef_address_ = value & 0xFF;
      load_coefficients();
      break;
    case kAddressCoefC0:
      coef_registers_.c0 = static_cast<int16_t>(value);
      break;
    case kAddressCoefC1:
      coef_registers_.c1 = static_cast<int16_t>(value);
      break;
    case kAddressCoefC2:
      coef_registers_.c2 = static_cast<int16_t>(value);
      table_[coef_address_] = coef_registers_;
      coef_address_ = (coef_address_ + 1) & 0xFF;
      load_coefficients();
      break;
    case kAddressClear:
      if (value & kClearCounters) counters_.fill(0);
      if (value & kClearSticky) sticky_ = 0;
      break;
    default:
      break;
  }
}

uint16_t ClusterModel::read_register(uint16_t address) const {
  switch (address) {
    case kAddressId:
      return kEngineId;
    case kAddressMode:
      return mode_;
    case kAddressTimeCut:
      return time_cut_;
    case kAddressCalMin:
      return cal_min_;
    case kAddressCalMax:
      return cal_max_;
    case kAddressBinDefault:
      return bin_default_;
    case kAddressCoefAddress:
      return coef_address_;
    case kAddressCoefC0:
      return static_cast<uint16_t>(coef_registers_.c0);
    case kAddressCoefC1:
      return static_cast<uint16_t>(coef_registers_.c1);
    case kAddressCoefC2:
      return static_cast<uint16_t>(coef_registers_.c2);
    case kAddressStatus:
      return sticky_;
    case kAddressStoreLevel:
      return 0;
    default:
      break;
  }
  if (address >= kAddressCounter && address < kAddressCounter + kCounters)
    return counters_[address - kAddressCounter];
  return 0;
}

void ClusterModel::step_counter(int counter) {
  if (counters_[counter] < kCounterMax) ++counters_[counter];
}

void ClusterModel::set_sticky(int bit) { sticky_ |= static_cast<uint16_t>(1 << bit); }

// RECEIVER
void ClusterModel::input_word(uint16_t word) {
  switch (receiver_) {
    case Receiver::kDisarmed:
      if (word == kIdle || word == kSync) receiver_ = Receiver::kArmed;
      return;
    case Receiver::kArmed:
      outside_frame(word);
      return;
    case Receiver::kInFrame:
      break;
  }

  switch (position_) {
    case Position::kItem:
      item_start(word);
      break;
    case Position::kHeader1:
      event_.header[1] = word;
      crc_ = crc16_step(crc_, word, 16);
      position_ = Position::kHeader2;
      break;
    case Position::kHeader2:
      event_.header[2] = word;
      crc_ = crc16_step(crc_, word, 16);
      position_ = Position::kItem;
      break;
    case Position::kHit1:
      hit_words_[1] = word;
      crc_ = crc16_step(crc_, word, 16);
      position_ = Position::kHit2;
      break;
    case Position::kHit2:
      hit_words_[2] = word;
      crc_ = crc16_step(crc_, word, 16);
      take_hit();
      position_ = Position::kItem;
      break;
    case Position::kTrailer1:
      trailer_words_[1] = word;
      crc_ = crc16_step(crc_, word, 16);
      position_ = Position::kTrailer2;
      break;
    case Position::kTrailer2:
      trailer_words_[2] = word;
      position_ = Position::kDecide;
      break;
    case Position::kDecide:
      decide(word);
      break;
  }
}

void ClusterModel::outside_frame(uint16_t word) {
  if (word == kIdle || word == kSync) return;
  if (is_header(word)) {
    open_frame(word);
    return;
  }
  step_counter(kCountWordErrors);
  set_sticky(kStickyInput);
  receiver_ = Receiver::kDisarmed;
}

void ClusterModel::open_frame(uint16_t word) {
  step_counter(kCountFramesIn);
  event_ = Event{};
  event_.header[0] = word;
  event_.singles = (mode_ & kModeSingles) != 0;
  event_.correct = (mode_ & kModeCorrect) != 0;
  event_.time_cut = time_cut_;
  crc_ = crc16_step(kCrcInitial, word, 16);
  hits_received_ = 0;
  receiver_ = Receiver::kInFrame;
  position_ = Position::kHeader1;
}

void ClusterModel::item_start(uint16_t word) {
  if (is_hit(word)) {
    hit_words_[0] = word;
    crc_ = crc16_step(crc_, word, 16);
    position_ = Position::kHit1;
  } else if (word == kFill) {
    return;
  } else if (is_trailer(word)) {
    trailer_words_[0] = word;
    crc_ = crc16_step(crc_, word, 16);
    position_ = Position::kTrailer1;
  } else if (word == kSync) {
    step_counter(kCountDiscarded);
    set_sticky(kStickyInput);
    receiver_ = Receiver::kArmed;
  } else if (is_header(word) && follows_open_frame(event_.header[0], word)) {
    event_.input_error = true;
    step_counter(kCountInputErrors);
    set_sticky(kStickyInput);
    send(event_, 0);
    open_frame(word);
  } else {
    // idle, unknown and a header out of sequence
    step_counter(kCountWordErrors);
    set_sticky(kStickyInput);
    event_.input_error = true;
  }
}

void ClusterModel::take_hit() {
  const uint64_t bits = (uint64_t{hit_words_[0] & 0x7FFFu} << 32) |
                        (uint64_t{hit_words_[1]} << 16) | uint64_t{hit_words_[2]};
  const unsigned column = (bits >> 43) & 0xF;
  const unsigned row = (bits >> 39) & 0xF;
  const unsigned toa = (bits >> 29) & 0x3FF;
  const unsigned tot = (bits >> 20) & 0x1FF;
  const unsigned cal = (bits >> 10) & 0x3FF;
  const unsigned tag = bits & 0x3FF;

  const unsigned trigger_tag = event_.header[2] >> 6;
  const unsigned before = (event_.header[2] >> 3) & 0x7;
  const unsigned offset = (tag + kTagModulus - trigger_tag + before) % kTagModulus;

  Hit hit;
  hit.column = column;
  hit.row = row;
  hit.offset = std::min(offset, kOffsetMax);
  hit.tot = tot;
  const uint32_t bin = bin_width(cal, cal_min_, cal_max_, bin_default_, &hit.fallback);
  const Coefficients& coefficients = table_[pixel(column, row)];
  hit.time = corrected_time(toa, tot, bin, coefficients.c0, coefficients.c1, coefficients.c2,
                            event_.correct);

  // Every hit is stored, since the store of the model never fills.
  if (hit.fallback) step_counter(kCountCalFallbacks);
  event_.hits.push_back(hit);
  ++hits_received_;
}

void ClusterModel::decide(uint16_t word) {
  const bool crc_good = crc_ == trailer_words_[2];
  const bool count_good = (trailer_words_[0] & kCountMask) == hits_received_;
  const bool sync_ending = trailer_words_[2] == kSync && word == kSync;
  const bool cut = sync_ending && (!crc_good || trailer_words_[1] == kSync);

  receiver_ = Receiver::kArmed;
  position_ = Position::kItem;
  if (cut) {
    step_counter(kCountDiscarded);
    set_sticky(kStickyInput);
  } else {
    if (!(crc_good && count_good)) event_.input_error = true;
    if (event_.input_error) {
      step_counter(kCountInputErrors);
      set_sticky(kStickyInput);
    }
    send(event_, trailer_words_[1] & kRocStatusMask);
  }

  outside_frame(word);
}

// CLUSTERING
std::vector<ClusterModel::Record> ClusterModel::singles(const Event& event) {
  std::vector<Record> records;
  for (const Hit& hit : event.hits) {
    Record record;
    record.column = hit.column;
    record.row = hit.row;
    record.offset = hit.offset;
    record.time = hit.time;
    record.tot_sum = hit.tot;
    record.quality = hit.fallback || hit.coef_error;
    records.push_back(record);
  }
  return records;
}

std::vector<ClusterModel::Record> ClusterModel::cluster(const Event& event) const {
  const std::vector<Hit>& hits = event.hits;

  // Sort by descending TOT, ascending pixel, ascending offset, then arrival.
  std::vector<size_t> order(hits.size());
  std::iota(order.begin(), order.end(), 0);
  std::stable_sort(order.begin(), order.end(), [&hits](size_t left, size_t right) {
    const Hit& a = hits[left];
    const Hit& b = hits[right];
    if (a.tot != b.tot) return a.tot > b.tot;
    if (pixel(a.column, a.row) != pixel(b.column, b.row))
      return pixel(a.column, a.row) < pixel(b.column, b.row);
    return a.offset < b.offset;
  });

  std::vector<bool> claimed(hits.size(), false);
  std::vector<Record> records;
  for (size_t seed_index : order) {
    if (claimed[seed_index]) continue;

    // Seed
    const Hit& seed = hits[seed_index];
    claimed[seed_index] = true;
    Record record;
    record.column = seed.column;
    record.row = seed.row;
    record.offset = seed.offset;
    record.time = seed.time;
    record.tot_sum = seed.tot;
    record.quality = seed.fallback || seed.coef_error;

    // Claim
    for (size_t index : order) {
      if (claimed[index]) continue;
      const Hit& hit = hits[index];
      const int column_offset = static_cast<int>(hit.column) - static_cast<int>(seed.column);
      const int row_offset = static_cast<int>(hit.row) - static_cast<int>(seed.row);
      const int64_t time_difference = int64_t{hit.time} - int64_t{seed.time};
      if (std::abs(column_offset) > 1 || std::abs(row_offset) > 1) continue;
      if (column_offset == 0 && row_offset == 0) continue;
      if (hit.offset != seed.offset) continue;
      if (std::abs(time_difference) > event.time_cut) continue;

      claimed[index] = true;
      int position = (column_offset + 1) * 3 + (row_offset + 1);
      if (position > 4) --position;  // the seed takes the centre of the 3 x 3 square
      if (record.mask >> position & 1) record.pixel_claimed_twice = true;
      record.mask |= 1u << position;
      record.tot_sum += hit.tot;
      record.quality = record.quality || hit.fallback || hit.coef_error;
    }
    records.push_back(record);
  }
  return records;
}

// OUTPUT FRAME
void ClusterModel::send(const Event& event, uint16_t roc_status) {
  const bool overfull = event.hits.size() > kCamEntries;
  const std::vector<Record> records =
      (event.singles || overfull) ? singles(event) : cluster(event);

  Frame frame;
  frame.l1id = event.header[0] & kL1idMask;
  frame.roc_status = roc_status;
  frame.stored_hits = static_cast<unsigned>(event.hits.size());

  frame.words.push_back(static_cast<uint16_t>((kHeaderCode << 12) | frame.l1id));
  frame.words.push_back(event.header[1] & 0xFFFE);
  frame.words.push_back(event.header[2]);

  bool fallback = false;
  bool claim_error = false;
  for (const Record& record : records) {
    const uint64_t bits = (uint64_t{1} << 47) | (uint64_t{record.column} << 43) |
                          (uint64_t{record.row} << 39) | (uint64_t{record.offset} << 35) |
                          (uint64_t{record.mask} << 27) |
                          (uint64_t{static_cast<uint16_t>(record.time)} << 11) |
                          (uint64_t{std::min(record.tot_sum, kTotSumMax)} << 1) |
                          uint64_t{record.quality};
    frame.words.push_back(static_cast<uint16_t>(bits >> 32));
    frame.words.push_back(static_cast<uint16_t>(bits >> 16));
    frame.words.push_back(static_cast<uint16_t>(bits));
    fallback = fallback || record.quality;

    // Two hits of one pixel under one mask bit leave the TOT sum open.
    if (record.pixel_claimed_twice) {
      frame.undefined.resize(frame.words.size(), 0);
      frame.undefined.back() = kTotSumBits;
      claim_error = true;
    }
  }

  uint16_t status = roc_status;
  if (event.input_error) status |= 1 << kFlagInputError;
  if (overfull) status |= 1 << kFlagOverfull;
  if (fallback) status |= 1 << kFlagFallback;
  if (claim_error) status |= 1 << kFlagInternal;
  frame.words.push_back(
      static_cast<uint16_t>((kTrailerCode << 12) | (records.size() & kCountMask)));
  frame.words.push_back(status);

  uint16_t crc = kCrcInitial;
  for (uint16_t word : frame.words) crc = crc16_step(crc, word, 16);
  frame.words.push_back(crc);
  if (claim_error) {
    frame.undefined.resize(frame.words.size(), 0);
    frame.undefined.back() = 0xFFFF;
  }

  if (overfull) {
    step_counter(kCountOverfull);
    set_sticky(kStickyOverfull);
  }
  if (claim_error) {
    step_counter(kCountClaimErrors);
    set_sticky(kStickyInternal);
  }
  step_counter(kCountFramesOut);
  frames_.push_back(frame);
}

bool ClusterModel::pop_frame(Frame* frame) {
  if (frames_.empty()) return false;
  *frame = frames_.front();
  frames_.pop_front();
  return true;
}

size_t ClusterModel::frames_pending() const { return frames_.size(); }

}  // namespace fvc
