#include "fv_model.h"

#include <algorithm>
#include <limits>

namespace fv {

namespace {

int modulo(int64_t value, int modulus) {
  int64_t result = value % modulus;
  return static_cast<int>(result < 0 ? result + modulus : result);
}

int clamp_field(uint16_t value, int bits, int low, int high) {
  int field = value & ((1 << bits) - 1);
  return std::min(std::max(field, low), high);
}

// byte-wise table for the link CRC
struct CrcTable {
  std::array<uint16_t, 256> entry{};
  CrcTable() {
    for (int i = 0; i < 256; ++i) {
      uint16_t crc = static_cast<uint16_t>(i << 8);
      for (int bit = 0; bit < 8; ++bit)
        crc = static_cast<uint16_t>((crc & 0x8000) ? (crc << 1) ^ 0x1021 : crc << 1);
      entry[i] = crc;
    }
  }
};

const CrcTable crc_table;

uint16_t crc16_byte(uint16_t crc, uint8_t byte) {
  return static_cast<uint16_t>((crc << 8) ^ crc_table.entry[((crc >> 8) ^ byte) & 0xFF]);
}

const Command kCommandOfCodeword[8] = {Command::kIdle, Command::kL1a,       Command::kBc0,
                                       Command::kEc0,  Command::kCal,       Command::kLinkReset,
                                       Command::kL1aBc0, Command::kBc0Ec0};

}  // namespace

// CRC AND FRAME WORDS
uint16_t crc16_update(uint16_t crc, uint16_t word) {
  crc = crc16_byte(crc, static_cast<uint8_t>(word >> 8));
  return crc16_byte(crc, static_cast<uint8_t>(word & 0xFF));
}

uint64_t pack_hit(const Hit& hit) {
  return (static_cast<uint64_t>(hit.column & 0xF) << 43) |
         (static_cast<uint64_t>(hit.row & 0xF) << 39) |
         (static_cast<uint64_t>(hit.toa & 0x3FF) << 29) |
         (static_cast<uint64_t>(hit.tot & 0x1FF) << 20) |
         (static_cast<uint64_t>(hit.cal & 0x3FF) << 10) | static_cast<uint64_t>(hit.tag & 0x3FF);
}

Hit unpack_hit(uint64_t word) {
  Hit hit;
  hit.column = static_cast<int>((word >> 43) & 0xF);
  hit.row = static_cast<int>((word >> 39) & 0xF);
  hit.toa = static_cast<int>((word >> 29) & 0x3FF);
  hit.tot = static_cast<int>((word >> 20) & 0x1FF);
  hit.cal = static_cast<int>((word >> 10) & 0x3FF);
  hit.tag = static_cast<int>(word & 0x3FF);
  return hit;
}

std::array<uint16_t, 3> hit_link_words(const Hit& hit) {
  uint64_t word = pack_hit(hit);
  return {static_cast<uint16_t>(0x8000 | ((word >> 32) & 0x7FFF)),
          static_cast<uint16_t>((word >> 16) & 0xFFFF), static_cast<uint16_t>(word & 0xFFFF)};
}

std::array<uint16_t, 3> header_words(const Frame& frame) {
  return {static_cast<uint16_t>((kHeaderMarker << 12) | (frame.l1id & 0xFFF)),
          static_cast<uint16_t>(((frame.bcid & 0xFFF) << 4) | ((frame.trigger_type & 0x3) << 2) |
                                (frame.overflow ? 0x2 : 0x0)),
          static_cast<uint16_t>(((frame.tag & 0x3FF) << 6) | ((frame.before & 0x7) << 3) |
                                (frame.after & 0x7))};
}

std::array<uint16_t, 2> trailer_words(const Frame& frame) {
  return {static_cast<uint16_t>((kTrailerMarker << 12) | (frame.hit_count & 0xFFF)),
          static_cast<uint16_t>(frame.status & 0xFFFF)};
}

uint16_t frame_crc(const Frame& frame) {
  uint16_t crc = kCrcInit;
  for (uint16_t word : header_words(frame)) crc = crc16_update(crc, word);
  for (const auto& quadrant : frame.hits)
    for (const Hit& hit : quadrant)
      for (uint16_t word : hit_link_words(hit)) crc = crc16_update(crc, word);
  for (uint16_t word : trailer_words(frame)) crc = crc16_update(crc, word);
  return crc;
}

std::vector<uint16_t> frame_words(const Frame& frame) {
  std::vector<uint16_t> words;
  for (uint16_t word : header_words(frame)) words.push_back(word);
  for (const auto& quadrant : frame.hits)
    for (const Hit& hit : quadrant)
      for (uint16_t word : hit_link_words(hit)) words.push_back(word);
  for (uint16_t word : trailer_words(frame)) words.push_back(word);
  words.push_back(static_cast<uint16_t>(frame.crc & 0xFFFF));
  return words;
}

void seal_frame(Frame& frame) {
  frame.hit_count = 0;
  for (const auto& quadrant : frame.hits) frame.hit_count += static_cast<int>(quadrant.size());
  frame.crc = frame_crc(frame);
}

bool parse_frame(const std::vector<uint16_t>& words, Frame& frame, std::string* error) {
  auto fail = [&](const std::string& text) {
    if (error) *error = text;
    return false;
  };
  frame = Frame();

  // header
  if (words.size() < 6) return fail("frame shorter than header and trailer");
  if ((words[0] >> 12) != kHeaderMarker) return fail("header word 0 without marker");
  if (words[1] & 0x1) return fail("header word 1 bit 0 set");
  frame.l1id = words[0] & 0xFFF;
  frame.bcid = words[1] >> 4;
  frame.trigger_type = (words[1] >> 2) & 0x3;
  frame.overflow = (words[1] & 0x2) != 0;
  frame.tag = words[2] >> 6;
  frame.before = (words[2] >> 3) & 0x7;
  frame.after = words[2] & 0x7;

  // hits, fill and trailer
  int last_quadrant = 0;
  size_t index = 3;
  while (index < words.size()) {
    uint16_t word = words[index];
    if (word & 0x8000) {
      if (index + 2 >= words.size()) return fail("hit cut short");
      uint64_t packed = (static_cast<uint64_t>(word & 0x7FFF) << 32) |
                        (static_cast<uint64_t>(words[index + 1]) << 16) | words[index + 2];
      Hit hit = unpack_hit(packed);
      int quadrant = column_quadrant(hit.column);
      if (quadrant < last_quadrant) return fail("hit of quadrant " + std::to_string(quadrant) +
                                                " after quadrant " + std::to_string(last_quadrant));
      last_quadrant = quadrant;
      frame.hits[quadrant].push_back(hit);
      index += 3;
    } else if (word == kFillWord) {
      ++index;
    } else if ((word >> 12) == kTrailerMarker) {
      if (index + 3 != words.size()) return fail("trailer not at the end of the frame");
      frame.hit_count = word & 0xFFF;
      frame.status = words[index + 1];
      frame.crc = words[index + 2];
      return true;
    } else {
      return fail("unexpected word inside frame");
    }
  }
  return fail("no trailer");
}

// FAST COMMANDS
uint8_t command_word(Command command) {
  for (int i = 0; i < 8; ++i)
    if (kCommandOfCodeword[i] == command) return kCodewords[i];
  return kCodewords[8];
}

DecodedCommand decode_command(uint8_t word) {
  int best = 0;
  int best_distance = 9;
  for (int i = 0; i < static_cast<int>(kCodewords.size()); ++i) {
    int distance = static_cast<int>(std::bitset<8>(word ^ kCodewords[i]).count());
    if (distance < best_distance) {
      best_distance = distance;
      best = i;
    }
  }

  DecodedCommand decoded;
  decoded.distance = best_distance;
  if (best_distance >= 2) {
    decoded.error = true;
    return decoded;
  }
  decoded.corrected = best_distance == 1;
  if (best >= 8) {
    decoded.command = Command::kReserved;
    decoded.reserved = true;
  } else {
    decoded.command = kCommandOfCodeword[best];
  }
  return decoded;
}

// WINDOW HELPERS
int window_close_crossing(const ExpectedFrame& expected) { return expected.close_crossing; }

bool window_complete(const ExpectedFrame& expected, uint64_t crossing) {
  return static_cast<int64_t>(crossing) >= expected.trigger_crossing + expected.frame.after;
}

// MODEL
Model::Model() { reset(); }

void Model::reset() {
  config_ = Config();
  counters_.fill(0);
  status_ = 0;

  count_ = 0;
  bcid_ = 0;
  previous_orbit_ = config_.orbit_length;
  l1id_ = 0;
  seen_bc0_ = false;
  cal_previous_ = false;
  inject_now_.fill(false);

  search_late_bound_ = config_.late_bound;
  lowering_countdown_ = 0;

  self_pending_.clear();
  cal_pending_.clear();

  for (auto& hits : history_hits_) hits.clear();
  for (auto& flags : history_flags_) flags.reset();
  history_crossing_.fill(-1);

  retire_limit_ = -kTagModulus;
  retired_at_.fill(0);
  holders_.clear();

  expected_.clear();
  open_frames_.clear();
  sequence_ = 0;
  collisions_ = 0;
}

void Model::write_register(uint16_t address, uint16_t value) {
  switch (address) {
    case reg::kLatency: config_.latency = clamp_field(value, 9, 16, 480); return;
    case reg::kWindow:
      config_.before = value & 0x7;
      config_.after = (value >> 4) & 0x7;
      return;
    case reg::kLateBound: {
      bool lowered = (value & 0xF) < config_.late_bound;
      config_.late_bound = value & 0xF;
      if (lowered) lowering_countdown_ = kTagModulus;
      search_late_bound_ = std::max(search_late_bound_, config_.late_bound);
      return;
    }
    case reg::kLinkRate: config_.link_rate = clamp_field(value, 2, 0, 2); return;
    case reg::kTriggerSource: config_.source = clamp_field(value, 2, 0, 2); return;
    case reg::kSelfThreshold: config_.self_threshold = clamp_field(value, 9, 1, 256); return;
    case reg::kCalDelay: config_.cal_delay = clamp_field(value, 9, 16, 511); return;
    case reg::kOrbitLength: config_.orbit_length = clamp_field(value, 12, 16, 4095); return;
    case reg::kRingBusyFree: config_.ring_busy_free = clamp_field(value, 11, 0, 1024); return;
    case reg::kClear:
      if (value & 0x1) counters_.fill(0);
      if (value & 0x4) status_ = 0;
      return;
    default: break;
  }
  if (address >= reg::kPixelMask && address < reg::kPixelMask + kColumns)
    config_.pixel_mask[address - reg::kPixelMask] = value;
  else if (address >= reg::kInjectEnable && address < reg::kInjectEnable + kColumns)
    config_.inject_enable[address - reg::kInjectEnable] = value;
}

uint16_t Model::read_register(uint16_t address) const {
  switch (address) {
    case reg::kChipId: return reg::kChipIdValue;
    case reg::kLatency: return static_cast<uint16_t>(config_.latency);
    case reg::kWindow: return static_cast<uint16_t>(config_.before | (config_.after << 4));
    case reg::kLateBound: return static_cast<uint16_t>(config_.late_bound);
    case reg::kLinkRate: return static_cast<uint16_t>(config_.link_rate);
    case reg::kTriggerSource: return static_cast<uint16_t>(config_.source);
    case reg::kSelfThreshold: return static_cast<uint16_t>(config_.self_threshold);
    case reg::kCalDelay: return static_cast<uint16_t>(config_.cal_delay);
    case reg::kOrbitLength: return static_cast<uint16_t>(config_.orbit_length);
    case reg::kRingBusyFree: return static_cast<uint16_t>(config_.ring_busy_free);
    case reg::kStatus: return status_;
    case reg::kSearchLateBound: return static_cast<uint16_t>(search_late_bound());
    default: break;
  }
  if (address >= reg::kPixelMask && address < reg::kPixelMask + kColumns)
    return config_.pixel_mask[address - reg::kPixelMask];
  if (address >= reg::kInjectEnable && address < reg::kInjectEnable + kColumns)
    return config_.inject_enable[address - reg::kInjectEnable];
  if (address >= reg::kCounter && address < reg::kCounter + kCounterCount)
    return counters_[address - reg::kCounter];
  return 0;
}

uint16_t Model::known_bits(uint16_t address) {
  if (address == reg::kStatus) return kStatusRegOffOrbit | kStatusRegCommandError;
  if (address >= reg::kCounter && address < reg::kCounter + kCounterCount) {
    switch (address - reg::kCounter) {
      case kCounterCommandCorrected:
      case kCounterCommandError:
      case kCounterCommandReserved:
      case kCounterBc0OffOrbit:
      case kCounterIgnoredL1a:
      case kCounterAcceptedTriggers: return 0xFFFF;
      default: return 0;
    }
  }
  if (address >= reg::kLostCount && address < reg::kLostCount + kPixels) return 0;
  return 0xFFFF;
}

int Model::search_late_bound() const {
  return search_late_bound_;
}

std::array<bool, 256> Model::inject_next() const {
  std::array<bool, 256> inject{};
  if (!cal_previous_) return inject;
  for (int pixel = 0; pixel < kPixels; ++pixel)
    inject[pixel] = (config_.inject_enable[pixel_column(pixel)] >> pixel_row(pixel)) & 1;
  return inject;
}

bool Model::second_hit_possible(int pixel, int tag, int depth) const {
  if (count_ == 0) return false;
  int64_t now = static_cast<int64_t>(count_);
  return second_hit_possible_at(pixel, now - modulo(now - tag, kTagModulus), depth);
}

bool Model::second_hit_possible_at(int pixel, int64_t crossing, int depth) const {
  if (pixel < 0 || pixel >= kPixels) return false;
  int64_t now = static_cast<int64_t>(count_);
  for (int64_t earlier = crossing - depth; earlier < crossing; ++earlier) {
    if (earlier < 1 || earlier <= now - kTagModulus || earlier > now) continue;
    int slot = modulo(earlier, kTagModulus);
    if (history_crossing_[slot] == earlier && history_flags_[slot].test(pixel)) return true;
  }
  return false;
}

bool Model::masked(int pixel) const {
  return (config_.pixel_mask[pixel_column(pixel)] >> pixel_row(pixel)) & 1;
}

void Model::step_counter(int counter) {
  if (counters_[counter] != 0xFFFF) ++counters_[counter];
}

void Model::collect(ExpectedFrame& expected, int64_t crossing) const {
  int64_t now = static_cast<int64_t>(count_);
  if (crossing < 1 || crossing > now || crossing <= now - kTagModulus) return;
  int slot = modulo(crossing, kTagModulus);
  if (history_crossing_[slot] != crossing) return;
  for (const Hit& hit : history_hits_[slot])
    expected.frame.hits[column_quadrant(hit.column)].push_back(hit);
}

// RETIREMENT
// R follows the registers as time passes and the limit never moves back, so a latency increase
// leaves the windows that were older than the old R retired.
void Model::advance_retirement() {
  int64_t now = static_cast<int64_t>(count_);
  int retention = config_.latency + config_.before + config_.after + search_late_bound_ +
                  kReadoutDelay + 2;
  int64_t limit = now - retention;
  if (limit <= retire_limit_) return;
  int64_t from = std::max(retire_limit_, limit - kTagModulus);
  for (int64_t crossing = from; crossing < limit; ++crossing)
    retired_at_[modulo(crossing, kTagModulus)] = now;
  retire_limit_ = limit;

  while (!holders_.empty() && holders_.front().accept < now - 2 * kTagModulus) holders_.pop_front();
}

void Model::frame_done(int sequence, int64_t crossing) {
  for (Holder& holder : holders_)
    if (holder.sequence == sequence) holder.done = crossing;
}

// A window older than R can still be complete where retirement had not yet reached its first
// crossing at acceptance, or where pending triggers held at or before that crossing from the time
// the limit passed it until the acceptance.
bool Model::held(const ExpectedFrame& expected) const {
  constexpr int64_t kPending = std::numeric_limits<int64_t>::max();
  int64_t first = expected.trigger_crossing - expected.frame.before;
  int64_t kept_until = expected.retired_crossing + kRetireBand;
  for (const Holder& holder : holders_) {
    if (holder.sequence >= expected.sequence) break;
    if (holder.hold > first || holder.accept - kRetireBand > kept_until) continue;
    int64_t until = holder.done == kPending ? kPending : holder.done + kRetireBand;
    kept_until = std::max(kept_until, until);
  }
  return kept_until >= expected.accept_crossing;
}

Expiry Model::expiry(const ExpectedFrame& expected) const {
  int64_t first = expected.trigger_crossing - expected.frame.before;
  if (first < 1) return Expiry::kRequired;
  if (first >= expected.retire_limit) return Expiry::kNone;
  if (first >= expected.retire_limit - kRetireBand || held(expected)) return Expiry::kFree;
  return Expiry::kRequired;
}

void Model::fill_open_frames() {
  int64_t now = static_cast<int64_t>(count_);
  std::vector<int> still_open;
  for (int sequence : open_frames_) {
    ExpectedFrame* found = nullptr;
    if (!expected_.empty()) {
      int64_t index = static_cast<int64_t>(sequence) - expected_.front().sequence;
      if (index >= 0 && index < static_cast<int64_t>(expected_.size()) &&
          expected_[index].sequence == sequence) {
        found = &expected_[index];
      } else {
        for (auto& candidate : expected_)
          if (candidate.sequence == sequence) found = &candidate;
      }
    }
    if (!found) continue;

    int64_t last = found->trigger_crossing + found->frame.after;
    if (now >= found->trigger_crossing - found->frame.before && now <= last) {
      collect(*found, now);
      seal_frame(found->frame);
    }
    if (now < last) still_open.push_back(sequence);
  }
  open_frames_.swap(still_open);
}

void Model::accept(int type, int age) {
  int64_t now = static_cast<int64_t>(count_);
  int64_t trigger = now - age;

  ExpectedFrame expected;
  expected.frame.l1id = l1id_;
  // ORBIT_LENGTH just lowered to this BCID or below
  int orbit = config_.orbit_length;
  expected.frame.bcid = bcid_ >= orbit ? bcid_ - age % orbit
                                       : modulo(static_cast<int64_t>(bcid_) - age, orbit);
  expected.frame.trigger_type = type;
  expected.frame.tag = modulo(trigger, kTagModulus);
  expected.frame.before = config_.before;
  expected.frame.after = config_.after;
  expected.accept_crossing = static_cast<int>(now);
  expected.trigger_crossing = static_cast<int>(trigger);
  expected.latency = type == kTriggerSelf ? config_.latency : age;
  expected.search_late_bound = search_late_bound_;
  expected.close_crossing = static_cast<int>(std::max<int64_t>(
      now, trigger + config_.after + kReadoutDelay + search_late_bound_ + 1));
  expected.sequence = sequence_++;

  int64_t first = trigger - config_.before;
  expected.retire_limit = static_cast<int>(retire_limit_);
  if (first < retire_limit_ && first >= retire_limit_ - kTagModulus)
    expected.retired_crossing = static_cast<int>(retired_at_[modulo(first, kTagModulus)]);
  holders_.push_back({expected.sequence, now, trigger - kHoldReach,
                      std::numeric_limits<int64_t>::max()});

  int64_t last = trigger + config_.after;
  for (int64_t crossing = trigger - config_.before; crossing <= std::min(last, now); ++crossing)
    collect(expected, crossing);
  seal_frame(expected.frame);

  l1id_ = (l1id_ + 1) % kL1idModulus;
  step_counter(kCounterAcceptedTriggers);
  expected_.push_back(std::move(expected));
  if (last > now) open_frames_.push_back(expected_.back().sequence);
}

void Model::crossing(const CrossingInput& in) {
  ++count_;
  int64_t now = static_cast<int64_t>(count_);
  int slot = modulo(now, kTagModulus);

  // search late bound
  if (lowering_countdown_ > 0 && --lowering_countdown_ == 0) search_late_bound_ = config_.late_bound;
  search_late_bound_ = std::max(search_late_bound_, config_.late_bound);
  advance_retirement();

  // command decode
  DecodedCommand decoded = decode_command(in.command);
  if (decoded.corrected) step_counter(kCounterCommandCorrected);
  if (decoded.error) {
    step_counter(kCounterCommandError);
    status_ |= kStatusRegCommandError;
  }
  if (decoded.reserved) step_counter(kCounterCommandReserved);
  for (int error = 0; error < in.strobe_errors; ++error) step_counter(kCounterStrobeErrors);
  if (in.strobe_errors > 0) status_ |= kStatusRegStrobeError;
  Command command = decoded.command;
  bool l1a = command == Command::kL1a || command == Command::kL1aBc0;
  bool bc0 = command == Command::kBc0 || command == Command::kL1aBc0 || command == Command::kBc0Ec0;
  bool ec0 = command == Command::kEc0 || command == Command::kBc0Ec0;
  bool cal = command == Command::kCal;

  // bunch counter, judged by the previous crossing's ORBIT_LENGTH
  int orbit = previous_orbit_;
  previous_orbit_ = config_.orbit_length;
  int previous = bcid_;
  if (bc0) {
    if (seen_bc0_ && previous != orbit - 1) {
      step_counter(kCounterBc0OffOrbit);
      status_ |= kStatusRegOffOrbit;
    }
    seen_bc0_ = true;
    bcid_ = 0;
  } else {
    bcid_ = previous >= orbit - 1 ? 0 : previous + 1;
  }

  // injection
  inject_now_ = inject_next();
  cal_previous_ = cal;

  // front-end sample
  auto& hits = history_hits_[slot];
  auto& flags = history_flags_[slot];
  hits.clear();
  flags.reset();
  history_crossing_[slot] = now;
  for (int pixel = 0; pixel < kPixels; ++pixel) {
    if (!in.hit[pixel] || masked(pixel)) continue;
    Hit hit;
    hit.column = pixel_column(pixel);
    hit.row = pixel_row(pixel);
    hit.toa = in.toa[pixel] & 0x3FF;
    hit.tot = in.tot[pixel] & 0x1FF;
    hit.cal = in.cal[pixel] & 0x3FF;
    hit.tag = slot;
    hits.push_back(hit);
    flags.set(pixel);
  }
  if (config_.source == kSourceSelf && static_cast<int>(hits.size()) >= config_.self_threshold)
    self_pending_.push_back(now + 1);

  fill_open_frames();

  // trigger of this crossing, from the selected source only
  int chosen = -1;
  int age = 0;
  if (!self_pending_.empty() && self_pending_.front() == now) {
    self_pending_.pop_front();
    if (config_.source == kSourceSelf) {
      chosen = kTriggerSelf;
      age = 1;
    }
  }
  while (!cal_pending_.empty() && cal_pending_.begin()->first == now) {
    int latency = cal_pending_.begin()->second;
    cal_pending_.erase(cal_pending_.begin());
    if (config_.source != kSourceCalibration) {
      step_counter(kCounterIgnoredL1a);
    } else if (chosen < 0) {
      chosen = kTriggerCalibration;
      age = latency;
    } else {
      step_counter(kCounterIgnoredL1a);
      ++collisions_;
    }
  }
  if (l1a) {
    if (config_.source == kSourceExternal) {
      chosen = kTriggerExternal;
      age = config_.latency;
    } else {
      step_counter(kCounterIgnoredL1a);
    }
  }
  if (chosen >= 0) accept(chosen, age);

  // The L1As due in this crossing have left the queue, so a CAL can take a place freed now.
  if (cal && config_.source == kSourceCalibration) {
    if (static_cast<int>(cal_pending_.size()) < kCalibrationQueue)
      cal_pending_.emplace(now + 1 + config_.cal_delay, config_.latency);
    else
      step_counter(kCounterIgnoredL1a);
  }

  // EC0 after numbering
  if (ec0) l1id_ = 0;
}

}  // namespace fv
