#include "checker.h"

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>

namespace tb {

namespace {

constexpr int kMaxPending = 32;
constexpr int64_t kHeaderLatencyLimit = 64;
constexpr int64_t kGiveUpAge = 956;  // a quadrant gives up, the FIFO marks expired at 960
constexpr int kStatusCauses = fv::kStatusDropped | fv::kStatusLate | fv::kStatusExpired |
                              fv::kStatusIndexError | fv::kStatusHitError | fv::kStatusEntryError;
constexpr int kStatusQuadrantCauses =
    fv::kStatusDropped | fv::kStatusLate | fv::kStatusIndexError | fv::kStatusHitError;
constexpr int kStatusQuadrants = 0xF000;
constexpr int kStatusUpsets = fv::kStatusIndexError | fv::kStatusHitError |
                              fv::kStatusSlotMismatch | fv::kStatusEntryError;

std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));
std::string format(const char* pattern, ...) {
  char text[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

std::string hit_text(const fv::Hit& hit) {
  return format("pixel (%d,%d) tag %d toa %d tot %d cal %d", hit.column, hit.row, hit.tag, hit.toa,
                hit.tot, hit.cal);
}

uint64_t hit_key(const fv::Hit& hit) {
  return (static_cast<uint64_t>(hit.column) << 14) | (hit.row << 10) | hit.tag;
}

const char* cause_name(int status) {
  if (status & fv::kStatusDropped) return "dropped";
  if (status & fv::kStatusLate) return "late";
  if (status & fv::kStatusExpired) return "expired";
  if (status & fv::kStatusIndexError) return "index error";
  if (status & fv::kStatusHitError) return "hit error";
  return "entry error";
}

}  // namespace

void Checker::reset() {
  second_hits_.clear();
  second_hits_done_ = -1;
  second_hit_pixels_.clear();
  frame_end_cycles_.clear();
  last_frame_end_ = 0;
  cut_l1ids_.clear();
  link_resets_.clear();
  expired_allowed_.clear();
  record_frames_ = 0;
  record_restarts_ = 0;
}

void Checker::allow_expired(int64_t first_accept, int64_t last_accept) {
  expired_allowed_.emplace_back(first_accept, last_accept);
}

void Checker::link_reset_sent(uint64_t crossing) { link_resets_.push_back(crossing); }

void Checker::crossing_done(uint64_t crossing) {
  for (const fv::ExpectedFrame& expected : model_.expected()) {
    if (expected.sequence <= second_hits_done_ || second_hits_.count(expected.sequence)) continue;
    if (!fv::window_complete(expected, crossing)) continue;
    std::set<uint64_t>& possible = second_hits_[expected.sequence];
    int64_t first = expected.trigger_crossing - expected.frame.before;
    for (const auto& quadrant : expected.frame.hits) {
      for (const fv::Hit& hit : quadrant) {
        int64_t when = first + ((hit.tag - first) % fv::kTagModulus + fv::kTagModulus) %
                                   fv::kTagModulus;
        if (model_.second_hit_possible_at(fv::pixel_index(hit.column, hit.row), when))
          possible.insert(hit_key(hit));
      }
    }
  }
}

std::string Checker::describe(const fv::ExpectedFrame& expected) const {
  const fv::Frame& frame = expected.frame;
  return format("L1ID %d (T tag %d, crossing %d, window %d/%d, type %d, accepted in crossing %d)",
                frame.l1id, frame.tag, expected.trigger_crossing, frame.before, frame.after,
                frame.trigger_type, expected.accept_crossing);
}

bool Checker::resync(int l1id) {
  auto& queue = model_.expected();
  size_t limit = std::min<size_t>(queue.size(), kMaxPending + 1);
  for (size_t index = 1; index < limit; ++index) {
    if (queue[index].frame.l1id != l1id) continue;
    for (size_t skipped = 0; skipped < index; ++skipped) {
      error("no frame for " + describe(queue.front()) +
            format(": expected before L1ID %d, seen L1ID %d first", l1id, l1id));
      count_lost(queue.front());
      forget(queue.front().sequence);
      queue.pop_front();
    }
    return true;
  }
  error(format("frame L1ID %d out of order: expected %s next", l1id,
               describe(queue.front()).c_str()));
  return false;
}

void Checker::frame(const LinkFrame& link, uint64_t crossing) {
  ++tally_.frames;
  const fv::Frame& seen = link.frame;
  if (!link.crc_ok)
    error(format("CRC of frame L1ID %d: expected 0x%04X over the words received, seen 0x%04X",
                 seen.l1id, link.crc_computed, seen.crc & 0xFFFF));

  auto& queue = model_.expected();
  if (queue.empty()) {
    error(format("frame L1ID %d with no trigger pending", seen.l1id));
    return;
  }
  bool ec0_record = (seen.status & fv::kStatusEc0Overflow) && (seen.status & fv::kStatusOverflow);
  if (ec0_record) {
    int want = record_l1id(link);
    if (want != seen.l1id)
      error(format("L1ID of a frame of an overflow record after two EC0s: expected %d, seen %d",
                   want, seen.l1id));
  } else {
    record_frames_ = 0;
    record_restarts_ = 0;
    if (queue.front().frame.l1id != seen.l1id && !resync(seen.l1id)) return;
  }
  const fv::ExpectedFrame& expected = queue.front();
  if (observer) observer(link, expected);

  if (!fv::window_complete(expected, crossing))
    error("frame ended before its window: " + describe(expected) +
          format(", trailer in crossing %" PRIu64, crossing));

  if (verbose) {
    std::printf("  frame L1ID %d, status 0x%04X, trailer in crossing %" PRIu64 ", hits per quadrant",
                seen.l1id, seen.status & 0xFFFF, crossing);
    for (int quadrant = 0; quadrant < fv::kQuadrants; ++quadrant)
      std::printf(" %zu/%zu", seen.hits[quadrant].size(), expected.frame.hits[quadrant].size());
    std::printf("\n");
  }

  if (seen.overflow || (seen.status & fv::kStatusOverflow)) {
    check_overflow(link, expected);
  } else {
    check_header(link, expected);
    check_hits(link, expected);
    measure_latency(link, expected);
  }
  check_status(link, expected, crossing);

  frame_end_cycles_.push_back(link.trailer_cycle);
  last_frame_end_ = link.trailer_cycle;
  model_.frame_done(queue.front().sequence, static_cast<int64_t>(crossing));
  forget(queue.front().sequence);
  queue.pop_front();
}

// The record restarts its numbering at the first EC0 only. The triggers after a further EC0
// go on from the first restart, while the model starts again from 0.
int Checker::record_l1id(const LinkFrame& link) {
  int model_l1id = model_.expected().front().frame.l1id;
  if (record_frames_ > 0 && model_l1id != (record_model_l1id_ + 1) % fv::kL1idModulus)
    ++record_restarts_;
  int want = record_restarts_ >= 2 ? (record_link_l1id_ + 1) % fv::kL1idModulus : model_l1id;
  record_model_l1id_ = model_l1id;
  record_link_l1id_ = link.frame.l1id;
  ++record_frames_;
  return want;
}

void Checker::corrupt(bool flagged, const std::string& text) {
  if (flagged) {
    ++tally_.flagged_corruptions;
    return;
  }
  ++tally_.unflagged_corruptions;
  error(text);
}

void Checker::check_header(const LinkFrame& link, const fv::ExpectedFrame& expected) {
  const fv::Frame& seen = link.frame;
  const fv::Frame& want = expected.frame;
  bool flagged = allow_upset_flags && (seen.status & kStatusUpsets);
  if (seen.bcid != want.bcid || seen.trigger_type != want.trigger_type || seen.tag != want.tag ||
      seen.before != want.before || seen.after != want.after) {
    corrupt(flagged, "header of " + describe(expected) +
          format(": expected BCID %d type %d T %d window %d/%d, seen BCID %d type %d T %d "
                 "window %d/%d",
                 want.bcid, want.trigger_type, want.tag, want.before, want.after, seen.bcid,
                 seen.trigger_type, seen.tag, seen.before, seen.after));
  }
}

void Checker::check_overflow(const LinkFrame& link, const fv::ExpectedFrame& expected) {
  const fv::Frame& seen = link.frame;
  ++tally_.overflow_frames;
  if (!seen.overflow || !(seen.status & fv::kStatusOverflow))
    error("overflow flag of " + describe(expected) +
          format(": expected in header and status, seen header %d status 0x%04X", seen.overflow,
                 seen.status));
  if (seen.bcid != 0 || seen.trigger_type != 0 || seen.tag != 0 || seen.before != 0 ||
      seen.after != 0 || seen.hit_count != 0 || !link.hit_words.empty())
    error("overflow frame of " + describe(expected) +
          format(": expected BCID 0, type 0, header word 2 zero, no hits; seen BCID %d type %d "
                 "word 2 0x%04X, %zu hits",
                 seen.bcid, seen.trigger_type, link.words[2], link.hit_words.size()));

  // The chip frees an entry when the last word of its frame leaves, which may be a few cycles
  // before the parser sees that word, so one frame of slack is allowed on 32 pending.
  uint64_t accept_cycle = strobe_cycle_(expected.accept_crossing);
  int64_t received = std::lower_bound(frame_end_cycles_.begin(), frame_end_cycles_.end(),
                                      accept_cycle) -
                     frame_end_cycles_.begin();
  int64_t pending = expected.sequence - received;
  if (pending < kMaxPending - 1)
    error("overflow frame for " + describe(expected) +
          format(": expected a full trigger FIFO, seen only %" PRId64 " triggers pending",
                 pending));

  for (const auto& quadrant : expected.frame.hits) {
    tally_.expected_hits += quadrant.size();
    if (!quadrant.empty()) tally_.excused["overflow"] += quadrant.size();
  }
}

void Checker::check_hits(const LinkFrame& link, const fv::ExpectedFrame& expected) {
  const fv::Frame& seen = link.frame;
  bool flagged = allow_upset_flags && (seen.status & kStatusUpsets);

  std::map<uint64_t, fv::Hit> wanted;
  for (const auto& quadrant : expected.frame.hits)
    for (const fv::Hit& hit : quadrant) wanted[hit_key(hit)] = hit;

  std::set<uint64_t> found;
  int last_quadrant = 0;
  for (uint64_t word : link.hit_words) {
    fv::Hit hit = fv::unpack_hit(word);
    int quadrant = fv::column_quadrant(hit.column);
    if (quadrant < last_quadrant)
      error("hit order in " + describe(expected) +
            format(": expected quadrants in rising order, seen quadrant %d after %d (%s)",
                   quadrant, last_quadrant, hit_text(hit).c_str()));
    last_quadrant = std::max(last_quadrant, quadrant);

    auto it = wanted.find(hit_key(hit));
    if (it == wanted.end()) {
      corrupt(flagged, "extra hit in " + describe(expected) + ": expected none, seen " +
                           hit_text(hit));
    } else if (!found.insert(it->first).second) {
      corrupt(flagged, "duplicate hit in " + describe(expected) + ": seen twice " + hit_text(hit));
    } else if (it->second != hit) {
      corrupt(flagged, "hit data in " + describe(expected) + ": expected " +
                           hit_text(it->second) + ", seen " + hit_text(hit));
    }
  }

  if (seen.hit_count != static_cast<int>(link.hit_words.size()))
    corrupt(flagged, "hit count of " + describe(expected) +
          format(": expected %zu (hits in the frame), seen %d", link.hit_words.size(),
                 seen.hit_count));

  tally_.expected_hits += wanted.size();
  tally_.found_hits += found.size();

  // every hit not found needs a cause
  int status = seen.status;
  int64_t first = expected.trigger_crossing - expected.frame.before;
  for (const auto& [key, hit] : wanted) {
    if (found.count(key)) continue;
    int quadrant = fv::column_quadrant(hit.column);
    int64_t crossing = first + ((hit.tag - first) % fv::kTagModulus + fv::kTagModulus) %
                                   fv::kTagModulus;
    int pixel = fv::pixel_index(hit.column, hit.row);
    if (status & fv::kStatusLinkReset) {
      ++tally_.excused["link reset"];
    } else if ((status & fv::status_quadrant_bit(quadrant)) && (status & kStatusCauses)) {
      ++tally_.excused[cause_name(status)];
    } else if (flagged) {
      ++tally_.excused["upset flag"];
    } else if (second_hits_[expected.sequence].count(key)) {
      ++tally_.excused["second hit"];
      second_hit_pixels_.insert(pixel);
      if (verbose)
        std::printf("    L1ID %d: %s from crossing %" PRId64 " excused as a lost second hit\n",
                    seen.l1id, hit_text(hit).c_str(), crossing);
    } else {
      ++tally_.excused["unexcused"];
      error("missing hit in " + describe(expected) + ": expected " + hit_text(hit) +
            format(" from crossing %" PRId64 ", seen no hit and status 0x%04X", crossing, status));
    }
  }
}

void Checker::check_status(const LinkFrame& link, const fv::ExpectedFrame& expected,
                           uint64_t crossing) {
  const fv::Frame& seen = link.frame;
  int status = seen.status;
  for (int bit = 0; bit < 16; ++bit)
    if (status & (1 << bit)) ++tally_.status_bits[bit];
  auto bad = [&](const std::string& what) {
    error("status of " + describe(expected) + format(": 0x%04X, ", status) + what);
  };

  if (status & 0x0C00) bad("bits 11:10 must be 0");
  if ((status & kStatusQuadrants) && !(status & kStatusCauses))
    bad("quadrant bits set without a cause bit");
  // Expiry and entry errors can be found outside the quadrants, for example by the FIFO sweep
  // after every quadrant has been searched, so only the other causes need a quadrant.
  if ((status & kStatusQuadrantCauses) && !(status & kStatusQuadrants))
    bad("loss or error bit set without a quadrant bit");
  if ((status & fv::kStatusDropped) && !allow_dropped) bad("dropped flag where no ring can fill");
  if ((status & fv::kStatusLate) && !allow_late) bad("late flag where no hit can be late");
  if ((status & (fv::kStatusIndexError | fv::kStatusHitError | fv::kStatusEntryError |
                 fv::kStatusSlotMismatch)) &&
      !allow_upset_flags)
    bad("error flag without an injected upset");
  if ((status & fv::kStatusEc0Overflow) && !(allow_ec0_overflow && seen.overflow))
    bad("EC0-overflow flag outside an overflow record after two EC0s");

  if (status & kStatusUpsets) ++tally_.flagged_frames;

  // Every quadrant reports a window that reaches back before reset or that was retired before
  // acceptance, and a trigger that a quadrant gave up at the age of 956 crossings or the FIFO
  // marked at 960 may carry the flag.
  int first = expected.trigger_crossing - expected.frame.before;
  bool header_only = seen.overflow || (status & (fv::kStatusOverflow | fv::kStatusLinkReset));
  fv::Expiry expiry = model_.expiry(expected);
  if (expiry == fv::Expiry::kRequired && !header_only &&
      (!(status & fv::kStatusExpired) || (status & kStatusQuadrants) != kStatusQuadrants))
    bad(format("expected the expired flag and all four quadrant bits for a window from crossing "
               "%d, %s",
               first, first < 1 ? "before the reset"
                                : format("older than R before acceptance (limit crossing %d)",
                                         expected.retire_limit).c_str()));
  if (status & fv::kStatusExpired) {
    int64_t age = static_cast<int64_t>(crossing) - expected.trigger_crossing;
    bool allowed = age >= kGiveUpAge || expiry != fv::Expiry::kNone;
    for (const auto& [from, to] : expired_allowed_)
      allowed |= expected.accept_crossing >= from && expected.accept_crossing <= to;
    if (!allowed)
      bad(format("expired flag at age %" PRId64 ", below %" PRId64 ", for a window from crossing "
                 "%d that was never older than R (limit crossing %d at acceptance)",
                 age, kGiveUpAge, first, expected.retire_limit));

    // A quadrant with the flag may deliver the hits it found before it stopped. They are
    // window hits like any other, which the hit checks above already hold them to.
  }

  bool cut_before = cut_l1ids_.erase(seen.l1id) > 0;
  if (status & fv::kStatusLinkReset) {
    ++tally_.resent_frames;
    if (!cut_before) bad("link-reset flag on a frame that was not cut");
    if (seen.hit_count != 0 || !link.hit_words.empty()) bad("resent frame must have no hits");
  } else if (cut_before) {
    bad("frame cut by a link reset is resent without the link-reset flag");
  }
}

void Checker::measure_latency(const LinkFrame& link, const fv::ExpectedFrame& expected) {
  if (link.frame.status & fv::kStatusLinkReset) return;
  if (expected.close_crossing < 64) return;  // start-up burst still on the link
  uint64_t close_cycle = strobe_cycle_(expected.close_crossing);
  if (last_frame_end_ >= close_cycle) return;
  for (uint64_t reset_crossing : link_resets_)
    if (strobe_cycle_(reset_crossing) + 200 > close_cycle) return;

  int64_t latency = static_cast<int64_t>(link.header_cycle) - static_cast<int64_t>(close_cycle);
  int rate = model_.read_register(fv::reg::kLinkRate) & 0x3;
  LatencyFigure& figure = tally_.header_latency[std::min(rate, 2)];
  ++figure.samples;
  figure.total += latency;
  figure.worst = std::max(figure.worst, latency);
  if (latency > kHeaderLatencyLimit || latency < 0)
    error("header latency of " + describe(expected) +
          format(" with the link idle: expected 0 to 64 cycles after the window closes in "
                 "crossing %d, seen %" PRId64,
                 expected.close_crossing, latency));
}

void Checker::cut(const LinkCut& cut) {
  if (link_resets_.empty())
    error(format("frame L1ID %d cut by sync words without a link reset", cut.l1id));
  if (cut.l1id >= 0) cut_l1ids_.insert(cut.l1id);
}

void Checker::forget(int sequence) {
  second_hits_.erase(sequence);
  second_hits_done_ = std::max(second_hits_done_, sequence);
}

void Checker::count_lost(const fv::ExpectedFrame& expected) {
  for (const auto& quadrant : expected.frame.hits) {
    tally_.expected_hits += quadrant.size();
    if (!quadrant.empty()) tally_.excused["no frame"] += quadrant.size();
  }
}

void Checker::finish() {
  for (const fv::ExpectedFrame& expected : model_.expected()) count_lost(expected);
  int reported = 0;
  for (const fv::ExpectedFrame& expected : model_.expected()) {
    if (++reported > 8) {
      error(format("... %zu frames missing in all", model_.expected().size()));
      break;
    }
    error("no frame for " + describe(expected));
  }
  for (int l1id : cut_l1ids_) error(format("frame L1ID %d cut and never resent", l1id));
}

void Checker::print(FILE* out) const {
  std::fprintf(out, "  frames %" PRIu64 " (overflow %" PRIu64 ", resent %" PRIu64 ")\n",
               tally_.frames, tally_.overflow_frames, tally_.resent_frames);
  std::fprintf(out, "  window hits %" PRIu64 ", in frames %" PRIu64 ", efficiency %.4f%%\n",
               tally_.expected_hits, tally_.found_hits, 100.0 * tally_.efficiency());
  for (const auto& [cause, count] : tally_.excused)
    std::fprintf(out, "  missing hits, %s: %" PRIu64 "\n", cause.c_str(), count);
  for (const auto& [bit, count] : tally_.status_bits)
    std::fprintf(out, "  frames with status bit %d: %" PRIu64 "\n", bit, count);
  if (allow_upset_flags)
    std::fprintf(out,
                 "  frames with an upset flag %" PRIu64 ", wrong fields or hits in them %" PRIu64
                 ", unflagged %" PRIu64 "\n",
                 tally_.flagged_frames, tally_.flagged_corruptions, tally_.unflagged_corruptions);
  static const char* const kRates[3] = {"320", "640", "1280"};
  for (int rate = 0; rate < 3; ++rate) {
    const LatencyFigure& figure = tally_.header_latency[rate];
    if (!figure.samples) continue;
    std::fprintf(out,
                 "  header latency at %s Mb/s, link idle: %" PRIu64 " frames, mean %.1f, "
                 "worst %" PRId64 " cycles\n",
                 kRates[rate], figure.samples, figure.mean(), figure.worst);
  }
}

}  // namespace tb
