#include "checker.h"

#include <cinttypes>

#include "link.h"

namespace ctb {

constexpr int kLatencyHeader = 64;
constexpr int kLatencyPerRecord = 3;
constexpr int kFrameWordsMin = 6;

std::string hex(uint16_t value) {
  char text[8];
  std::snprintf(text, sizeof text, "0x%04X", value);
  return text;
}

std::string frame_text(const std::vector<uint16_t>& words) {
  constexpr size_t kShown = 12;
  std::string text;
  for (size_t index = 0; index < words.size() && index < kShown; ++index)
    text += (index ? " " : "") + hex(words[index]);
  if (words.size() > kShown) text += " ... " + hex(words[words.size() - 3]) + " " +
                                     hex(words[words.size() - 2]) + " " + hex(words.back());
  return text;
}

// PARSER

void OutputParser::word(uint16_t word, uint64_t cycle) {
  if (words_.empty()) {
    first_cycle_ = cycle;
    if (word >> 12 != kHeaderMark >> 12 && on_error)
      on_error("output frame starts with " + hex(word) + ", not a header word 0");
  }
  words_.push_back(word);
  size_t size = words_.size();
  if (size < kFrameWordsMin || size % kItemWords != 0) return;
  uint16_t item = words_[size - kItemWords];
  if (item & kHitMark) return;  // a record

  OutputFrame frame;
  frame.words.swap(words_);
  frame.first_cycle = first_cycle_;
  frame.last_cycle = cycle;
  if (on_frame) on_frame(frame);
}

// CHECKER

void Checker::report(const std::string& text) { error_(text); }

void Checker::expect(const fvc::Frame& frame, uint64_t crc_cycle) {
  ++tally_.expected;
  expected_.push_back({frame, crc_cycle});
}

void Checker::reset() { expected_.clear(); }

void Checker::frame(const OutputFrame& seen) {
  ++tally_.frames_out;
  const std::vector<uint16_t>& words = seen.words;
  uint16_t status = seen.status();
  int records = seen.records();
  tally_.records += records;
  for (int bit = kFlagInputError; bit <= kFlagInternal; ++bit)
    if (status >> bit & 1) ++tally_.flagged[bit];

  // FORM
  uint16_t trailer = words[words.size() - kItemWords];
  if (trailer >> 12 != kTrailerMark >> 12)
    report("output trailer word 0 " + hex(trailer) + " has no 0x2 in bits 15:12");
  if ((trailer & 0xFFF) != records)
    report("output trailer counts " + std::to_string(trailer & 0xFFF) + " records, frame holds " +
           std::to_string(records));
  uint16_t crc = crc16(words, words.size() - 1);
  if (crc != words.back())
    report("output CRC " + hex(words.back()) + ", expected " + hex(crc) + " over the frame " +
           frame_text(words));

  if (expected_.empty()) {
    report("output frame L1ID " + std::to_string(words[0] & 0xFFF) +
           " with no input frame left to stand for: " + frame_text(words));
    return;
  }
  // events lost by a run overflow are skipped up to the next frame of the seen L1ID
  size_t skip = 0;
  if (allow_run_overflow) {
    constexpr size_t kSearch = 64;
    while (skip < expected_.size() && skip < kSearch &&
           expected_[skip].frame.l1id != (words[0] & 0xFFF))
      ++skip;
    if (skip == expected_.size() || skip == kSearch) skip = 0;
  }
  tally_.lost += skip;
  expected_.erase(expected_.begin(), expected_.begin() + static_cast<std::ptrdiff_t>(skip));
  Expected want = expected_.front();
  expected_.pop_front();
  if (adjust) adjust(want.frame);

  // LATENCY
  if (want.crc_cycle) {
    int64_t header = static_cast<int64_t>(seen.first_cycle - want.crc_cycle);
    int64_t last = static_cast<int64_t>(seen.last_cycle - want.crc_cycle);
    tally_.header_latency.add(header);
    tally_.trailer_latency.add(last);
    int64_t allowed = kLatencyHeader + kLatencyPerRecord * records;
    tally_.worst_trailer_margin = std::max(tally_.worst_trailer_margin, last - allowed);
    if (check_latency && header > kLatencyHeader)
      report("header word 0 of L1ID " + std::to_string(want.frame.l1id) + " left " +
             std::to_string(header) + " cycles after the input CRC word, limit 64");
    if (check_latency && last > allowed)
      report("trailer word 2 of L1ID " + std::to_string(want.frame.l1id) + " left " +
             std::to_string(last) + " cycles after the input CRC word, limit " +
             std::to_string(allowed));
  }

  // The model sets status bit 15 itself where a seed claims two hits of one pixel.
  uint16_t predicted = want.frame.words[want.frame.words.size() - 2];
  uint16_t unpredicted = status & ~predicted;
  if ((unpredicted >> kFlagInternal & 1) && !allow_internal)
    report("internal error flag without an upset, L1ID " + std::to_string(want.frame.l1id) +
           "\n    model " + frame_text(want.frame.words) + "\n    seen  " + frame_text(words));
  if (unpredicted & kUnpredictableFlags) {
    loose(seen, want);
    return;
  }
  if (fvc::frame_matches(want.frame, words)) {
    ++tally_.exact;
    if (verbose)
      std::printf("    frame L1ID %u equal, %d records, header %" PRIu64 " trailer %" PRIu64
                  " cycles after the input CRC word\n",
                  want.frame.l1id, records, seen.first_cycle - want.crc_cycle,
                  seen.last_cycle - want.crc_cycle);
    return;
  }
  ++tally_.unflagged_differences;
  resynchronize(seen, want);
  size_t first = 0;
  while (first < words.size() && first < want.frame.words.size() &&
         words[first] == want.frame.words[first])
    ++first;
  report("unflagged output frame differs from the model at word " + std::to_string(first) +
         ", L1ID " + std::to_string(want.frame.l1id) + "\n    expected " +
         frame_text(want.frame.words) + "\n    seen     " + frame_text(words));
}

// After a frame of another L1ID the two streams are brought back in step, so one missing or
// extra frame gives one error and not one for every frame after it.
void Checker::resynchronize(const OutputFrame& seen, const Expected& want) {
  constexpr size_t kSearch = 8;
  uint16_t l1id = seen.words[0] & 0xFFF;
  if (l1id == want.frame.l1id) return;
  for (size_t index = 0; index < expected_.size() && index < kSearch; ++index) {
    if (expected_[index].frame.l1id != l1id) continue;
    report(std::to_string(index + 1) + " expected frames missing before L1ID " +
           std::to_string(l1id));
    expected_.erase(expected_.begin(), expected_.begin() + static_cast<std::ptrdiff_t>(index));
    Expected match = expected_.front();
    expected_.pop_front();
    if (fvc::frame_matches(match.frame, seen.words))
      ++tally_.exact;
    else
      report("frame of L1ID " + std::to_string(l1id) + " differs from the model as well");
    return;
  }
  report("output frame of L1ID " + std::to_string(l1id) + " stands for no expected frame");
  expected_.push_front(want);
}

// Frames that were truncated, dropped or hit by an uncorrectable word are held to what the
// specification promises for them.
void Checker::loose(const OutputFrame& seen, const Expected& want) {
  const std::vector<uint16_t>& words = seen.words;
  const std::vector<uint16_t>& model = want.frame.words;
  uint16_t status = seen.status();
  bool internal = status >> kFlagInternal & 1;
  bool truncated = status >> kFlagTruncated & 1;
  bool dropped = status >> kFlagDropped & 1;
  std::string where =
      "flagged frame " + hex(status) + " for L1ID " + std::to_string(want.frame.l1id);

  if ((words[0] & 0xFFF) != want.frame.l1id) {
    if (!internal) {
      report(where + ": L1ID " + std::to_string(words[0] & 0xFFF) + " out of order");
      return;
    }
    ++tally_.flagged_header_differences;
  }

  // a frame of a dropped run
  if (dropped && seen.records() == 0 && words[1] == 0 && words[2] == 0 && !truncated) {
    ++tally_.dropped_runs;
    uint16_t unexpected = 1u << kFlagInputError | 1u << kFlagOverfull | 1u << kFlagFallback;
    if (status & unexpected) report(where + ": dropped frame with other flags");
    if (want.frame.roc_status & ~status & kRocStatusMask)
      report(where + ": dropped frame lacks readout status " + hex(want.frame.roc_status));
    return;
  }
  if (seen.records() > static_cast<int>(want.frame.stored_hits) && !internal)
    report(where + ": " + std::to_string(seen.records()) + " records for " +
           std::to_string(want.frame.stored_hits) + " input hits");
  if (internal) return;

  bool header_equal = std::equal(words.begin(), words.begin() + kItemWords, model.begin());
  if (!header_equal) report(where + ": header differs, expected " + frame_text(model));
  uint16_t kept = kRocStatusMask | 1u << kFlagInputError;
  uint16_t model_status = model[model.size() - 2];
  if ((status ^ model_status) & kept)
    report(where + ": readout status or input error differ from the model's " + hex(model_status));
  if (truncated) return;

  // dropped flag alone: an event after a run overflow, otherwise the model's frame
  const std::vector<uint16_t>& open = want.frame.undefined;
  bool same = words.size() == model.size();
  for (size_t index = 0; same && index + 2 < words.size(); ++index)
    same = ((words[index] ^ model[index]) & ~(open.empty() ? 0 : open[index])) == 0;
  same = same && (status & ~(1u << kFlagDropped)) == model_status;
  if (!same) {
    ++tally_.unflagged_differences;
    report(where + ": differs from the model beyond the dropped flag\n    expected " +
           frame_text(model) + "\n    seen     " + frame_text(words));
  }
}

void Checker::finish() {
  if (expected_.empty()) return;
  report(std::to_string(expected_.size()) + " expected frames never left, first L1ID " +
         std::to_string(expected_.front().frame.l1id) + ": " +
         frame_text(expected_.front().frame.words));
}

void Checker::print(FILE* out) const {
  std::fprintf(out,
               "  frames: %" PRIu64 " expected, %" PRIu64 " out, %" PRIu64
               " equal to the model, %" PRIu64
               " records, %" PRIu64 " unflagged differences\n",
               tally_.expected, tally_.frames_out, tally_.exact, tally_.records,
               tally_.unflagged_differences);
  std::fprintf(out,
               "  flagged: input error %" PRIu64 ", truncated %" PRIu64 ", overfull %" PRIu64
               ", dropped %" PRIu64 " (%" PRIu64 " of runs), fallback %" PRIu64
               ", internal %" PRIu64
               " (%" PRIu64 " with another header), lost %" PRIu64 "\n",
               tally_.flagged[kFlagInputError], tally_.flagged[kFlagTruncated],
               tally_.flagged[kFlagOverfull], tally_.flagged[kFlagDropped], tally_.dropped_runs,
               tally_.flagged[kFlagFallback], tally_.flagged[kFlagInternal],
               tally_.flagged_header_differences, tally_.lost);
  if (tally_.trailer_latency.samples)
    std::fprintf(out,
                 "  latency from the input CRC word: header mean %.1f worst %" PRId64
                 ", trailer mean %.1f worst %" PRId64 " cycles, worst trailer margin %" PRId64 "\n",
                 tally_.header_latency.mean(), tally_.header_latency.worst,
                 tally_.trailer_latency.mean(), tally_.trailer_latency.worst,
                 tally_.worst_trailer_margin);
}

}  // namespace ctb
