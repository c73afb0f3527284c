#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "../../sw/fv_roc_regs.h"
#include "tests.h"

namespace tb {

namespace {

constexpr int kDroppedHitCounter = FV_ROC_COUNT_DROPPED_HITS;
constexpr int kLateHitCounter = FV_ROC_COUNT_LATE_HITS;
constexpr int kExpiredCounter = FV_ROC_COUNT_EXPIRED_TRIGGERS;
constexpr int kQuadrantPixels = 64;
constexpr int kBurstWords = 16;
constexpr int kLossBits = fv::kStatusDropped | fv::kStatusLate;
constexpr int kHeaderOnly = fv::kStatusOverflow | fv::kStatusLinkReset;
constexpr int kSlotSpacing[3] = {4, 2, 1};  // cycles per word slot by LINK_RATE
constexpr const char* kRateName[3] = {"320", "640", "1280"};

// HELPERS

using suite::begin;
using suite::first_l1a;

int quadrant_pixel(int quadrant, int index) {
  return fv::pixel_index(4 * quadrant + index % 4, index / 4);
}

bool in_window(const fv::ExpectedFrame& expected, int64_t crossing) {
  return crossing >= expected.trigger_crossing - expected.frame.before &&
         crossing <= expected.trigger_crossing + expected.frame.after;
}

int tag_of(int64_t crossing) {
  return static_cast<int>(((crossing % fv::kTagModulus) + fv::kTagModulus) % fv::kTagModulus);
}

int hits_at(const fv::Frame& frame, int quadrant, int64_t crossing) {
  int count = 0;
  for (const fv::Hit& hit : frame.hits[quadrant]) count += hit.tag == tag_of(crossing);
  return count;
}

bool has_hit(const fv::Frame& frame, int pixel, int64_t crossing) {
  for (const fv::Hit& hit : frame.hits[fv::column_quadrant(fv::pixel_column(pixel))])
    if (fv::pixel_index(hit.column, hit.row) == pixel && hit.tag == tag_of(crossing)) return true;
  return false;
}

bool loss_flagged(int status, int quadrant) {
  return (status & kLossBits) && (status & fv::status_quadrant_bit(quadrant));
}

uint16_t read_counter(Bench& bench, int counter) {
  return bench.read(static_cast<uint16_t>(fv::reg::kCounter + counter), 1)[0];
}

std::string hex(int value) {
  char text[8];
  std::snprintf(text, sizeof text, "0x%04X", value & 0xFFFF);
  return text;
}

void require_one_frame_per_l1a(Bench& bench, uint64_t l1as, uint64_t frames) {
  if (frames != l1as)
    bench.error("expected one frame per L1A, " + std::to_string(l1as) + " L1As, seen " +
                std::to_string(frames) + " frames");
}

}  // namespace

// LATE HIT IN THE FIRST WINDOW CROSSING

// Twelve back-to-back L1As at the target setting keep the engines busy for some 300 crossings,
// so the last triggers reach their end markers long after the retention of their first window
// crossings has passed. A 64-pixel pulse makes 46 hits late in the first window crossing of the
// group, of its second trigger and of its last trigger.
void late_first_crossing(Bench& bench) {
  constexpr int kTriggers = 12;
  const ChipSetup setup;
  const int on_time_limit = 2 * (setup.late_bound + 1);
  begin(bench, setup);
  bench.front_end.set_occupancy(0.02);
  uint64_t first = first_l1a(bench, setup);
  bench.commands.set_l1a_rate(kOneMegahertz, first);
  bench.run_until(first + 200);

  struct LatePulse {
    int64_t crossing;
    int quadrant;
    int frames_wanted;  // triggers of the group whose window holds the crossing
    int frames = 0;
    int flagged = 0;
    int expired = 0;
  };
  int64_t first_trigger = static_cast<int64_t>(bench.crossing()) + 20;
  std::vector<LatePulse> pulses = {{first_trigger - 1, 3, 1},
                                   {first_trigger, 1, 2},
                                   {first_trigger + kTriggers - 2, 2, 3}};
  for (const LatePulse& pulse : pulses)
    for (int index = 0; index < kQuadrantPixels; ++index)
      bench.front_end.add_hit(pulse.crossing, quadrant_pixel(pulse.quadrant, index));
  for (int index = 0; index < kTriggers; ++index)
    bench.commands.schedule(first_trigger + index + setup.latency, command::kL1a);

  bench.checker.observer = [&](const LinkFrame& link, const fv::ExpectedFrame& expected) {
    int status = link.frame.status;
    if (status & kHeaderOnly) return;
    for (LatePulse& pulse : pulses) {
      if (!in_window(expected, pulse.crossing)) continue;
      ++pulse.frames;
      if (loss_flagged(status, pulse.quadrant)) {
        ++pulse.flagged;
      } else if (status & fv::kStatusExpired) {
        ++pulse.expired;
      } else {
        bench.error("frame of T crossing " + std::to_string(expected.trigger_crossing) +
                    " holds crossing " + std::to_string(pulse.crossing) + " with late hits in " +
                    "quadrant " + std::to_string(pulse.quadrant) +
                    ": expected the late or dropped flag with that quadrant, seen status " +
                    hex(status));
      }
    }
  };
  bench.run_until(first_trigger + setup.latency + kTriggers + 400);
  bench.finish();
  bench.checker.observer = nullptr;

  for (const LatePulse& pulse : pulses) {
    std::printf("  late pulse in crossing %" PRId64 ", quadrant %d: %d frames hold it, %d flagged, "
                "%d expired\n",
                pulse.crossing, pulse.quadrant, pulse.frames, pulse.flagged, pulse.expired);
    if (pulse.frames < pulse.frames_wanted)
      bench.error("crossing " + std::to_string(pulse.crossing) + ": expected at least " +
                  std::to_string(pulse.frames_wanted) + " frames holding it, seen " +
                  std::to_string(pulse.frames));
  }
  int late_wanted = static_cast<int>(pulses.size()) * (kQuadrantPixels - on_time_limit);
  uint16_t late = read_counter(bench, kLateHitCounter);
  std::printf("  late hits counted %d, at least %d from the pulses\n", late, late_wanted);
  if (late < late_wanted)
    bench.error("COUNTER[20] late hits: expected at least " + std::to_string(late_wanted) +
                ", seen " + std::to_string(late));
  require_one_frame_per_l1a(bench, bench.commands.l1as(), bench.checker.tally().frames);
}

// QUADRANT BURST PAST THE WINDOW CLOSE

// A 63-hit burst in one quadrant in crossing T - 1 holds up the single hit of that quadrant in
// crossing T, with a 0/0 window. The hit must be in the frame of T or that frame must be
// flagged, and the frame of T - 1 is always flagged late because the burst exceeds 2 (L + 1).
void burst_past_close(Bench& bench) {
  constexpr int kSpacing = 40;
  constexpr int kThreshold = 7;  // the hit of T and two hits in each other quadrant
  ChipSetup setup;
  setup.latency = 64;
  setup.before = 0;
  setup.after = 0;
  setup.self_threshold = kThreshold;
  begin(bench, setup);
  bench.front_end.set_occupancy(0.002);

  struct Case {
    int64_t trigger;
    int quadrant;
    int late_bound;
    bool self;
    bool frame_seen = false;
    bool burst_frame_seen = false;
    bool hit_found = false;
  };
  std::vector<Case> cases;

  bench.checker.observer = [&](const LinkFrame& link, const fv::ExpectedFrame& expected) {
    int status = link.frame.status;
    if (status & kHeaderOnly) return;
    for (Case& item : cases) {
      std::string what = std::string(item.self ? "self" : "external") + " trigger, L " +
                         std::to_string(item.late_bound) + ", quadrant " +
                         std::to_string(item.quadrant);
      if (expected.trigger_crossing == item.trigger - 1) {
        item.burst_frame_seen = true;
        bool late = (status & fv::kStatusLate) && (status & fv::status_quadrant_bit(item.quadrant));
        if (!late && !(status & fv::kStatusExpired))
          bench.error("frame of the 63-hit burst (" + what + "): expected the late flag with the " +
                      "quadrant bit, seen status " + hex(status));
      }
      if (expected.trigger_crossing != item.trigger) continue;
      item.frame_seen = true;
      item.hit_found = has_hit(link.frame, quadrant_pixel(item.quadrant, 0), item.trigger);
      if (!item.hit_found && !loss_flagged(status, item.quadrant) &&
          !(status & fv::kStatusExpired))
        bench.error("frame of T crossing " + std::to_string(item.trigger) + " (" + what +
                    "): the hit behind the burst is missing and the status " + hex(status) +
                    " has no late or dropped flag for its quadrant");
    }
  };

  int late_wanted = 0;
  for (bool self : {false, true}) {
    if (self) bench.write(fv::reg::kTriggerSource, fv::kSourceSelf);
    for (int bound : {8, 0}) {
      bench.write(fv::reg::kLateBound, static_cast<uint16_t>(bound));
      for (int quadrant = 0; quadrant < fv::kQuadrants; ++quadrant) {
        int64_t trigger = static_cast<int64_t>(bench.crossing()) + 10;
        for (int index = 1; index < kQuadrantPixels; ++index)
          bench.front_end.add_hit(trigger - 1, quadrant_pixel(quadrant, index));
        bench.front_end.add_hit(trigger, quadrant_pixel(quadrant, 0));
        for (int other = 0; other < fv::kQuadrants; ++other) {
          if (other == quadrant) continue;
          bench.front_end.add_hit(trigger, quadrant_pixel(other, 0));
          bench.front_end.add_hit(trigger, quadrant_pixel(other, 1));
        }
        if (!self) {
          bench.commands.schedule(trigger - 1 + setup.latency, command::kL1a);
          bench.commands.schedule(trigger + setup.latency, command::kL1a);
        }
        cases.push_back({trigger, quadrant, bound, self});
        late_wanted += kQuadrantPixels - 1 - 2 * (bound + 1);
        bench.run_until(trigger + kSpacing);
      }
      bench.run(setup.latency + 20);
      bench.drain();
    }
  }
  bench.finish();
  bench.checker.observer = nullptr;

  int found = 0;
  for (const Case& item : cases) {
    found += item.hit_found;
    if (!item.frame_seen || !item.burst_frame_seen)
      bench.error(std::string("no frame for ") + (item.frame_seen ? "T - 1" : "T") +
                  " of the burst case at crossing " + std::to_string(item.trigger));
  }
  std::printf("  %zu cases: the hit behind the burst in its frame %d times, flagged otherwise\n",
              cases.size(), found);
  uint16_t late = read_counter(bench, kLateHitCounter);
  std::printf("  late hits counted %d, at least %d from the bursts\n", late, late_wanted);
  if (late < late_wanted)
    bench.error("COUNTER[20] late hits: expected at least " + std::to_string(late_wanted) +
                ", seen " + std::to_string(late));
}

// OVERLOAD

// The target traffic at 640 and 320 Mb/s offers more words than the link carries, so the trigger
// FIFO fills, triggers wait past the expiry age and overflow records form. A trigger still
// pending at the age of 960 is marked expired by the FIFO and must be counted.
void overload(Bench& bench) {
  constexpr int kCrossings = 8000;
  constexpr int64_t kPendingAge = fv::kExpiryAge + 2;  // two crossings for the last words
  for (int rate : {1, 0}) {
    ChipSetup setup;
    setup.link_rate = rate;
    begin(bench, setup);
    bench.front_end.set_occupancy(0.02);
    uint64_t l1as = bench.commands.l1as();
    Tally before = bench.checker.tally();

    int expired_frames = 0, pending_at_expiry = 0, header_only = 0;
    bench.checker.observer = [&](const LinkFrame& link, const fv::ExpectedFrame& expected) {
      int status = link.frame.status;
      if (status & kHeaderOnly) {
        ++header_only;
        return;
      }
      expired_frames += (status & fv::kStatusExpired) != 0;
      int64_t age = static_cast<int64_t>(bench.crossing()) - expected.trigger_crossing;
      pending_at_expiry += age >= kPendingAge;
    };
    bench.commands.set_l1a_rate(kOneMegahertz, first_l1a(bench, setup));
    bench.start_measurement();
    bench.run(kCrossings);
    bench.stop_measurement();
    bench.drain(20000);
    bench.finish();
    bench.checker.observer = nullptr;

    const Tally& tally = bench.checker.tally();
    uint64_t frames = tally.frames - before.frames;
    uint16_t expired_count = read_counter(bench, kExpiredCounter);
    std::printf("  %s Mb/s: %" PRIu64 " L1As, %" PRIu64 " frames, %d overflow or resent, "
                "%d expired, %d still pending at age 962, COUNTER[24] %d, busy %.2f%%\n",
                kRateName[rate], bench.commands.l1as() - l1as, frames, header_only,
                expired_frames, pending_at_expiry, expired_count, 100.0 * bench.busy_fraction());
    require_one_frame_per_l1a(bench, bench.commands.l1as() - l1as, frames);
    if (expired_frames == 0)
      bench.error(std::string("no expired frame at ") + kRateName[rate] +
                  " Mb/s: the run did not reach the overload that it tests");
    int counted = std::max(expired_frames, pending_at_expiry);
    if (expired_count < counted)
      bench.error(std::string("COUNTER[24] expired triggers at ") + kRateName[rate] +
                  " Mb/s: expected at least " + std::to_string(counted) + ", seen " +
                  std::to_string(expired_count));
  }
}

// CALIBRATION ABOVE THE ON-TIME LIMIT

// Without other hits, a pulse on n pixels of a quadrant keeps min(n, 2 (L + 1)) hits and loses
// the rest as late hits. Quadrant 0 is pulsed at the limit, quadrant 1 one above it, quadrant 2
// well below and quadrant 3 on all 64 pixels, at late bounds 8, 15 and 3.
void calibration_limit(Bench& bench) {
  ChipSetup setup;
  setup.source = fv::kSourceCalibration;
  setup.latency = 32;
  setup.cal_delay = 33;  // T = C + 1, the crossing of the front-end response
  begin(bench, setup);

  for (int bound : {8, 15, 3}) {
    const int limit = 2 * (bound + 1);
    const std::array<int, 4> pulsed = {limit, limit + 1, 2, kQuadrantPixels};
    bench.write(fv::reg::kLateBound, static_cast<uint16_t>(bound));
    std::vector<uint16_t> enable(fv::kColumns, 0);
    int excess = 0;
    for (int quadrant = 0; quadrant < fv::kQuadrants; ++quadrant) {
      for (int index = 0; index < pulsed[quadrant]; ++index) {
        int pixel = quadrant_pixel(quadrant, index);
        enable[fv::pixel_column(pixel)] |= static_cast<uint16_t>(1u << fv::pixel_row(pixel));
      }
      excess += std::max(0, pulsed[quadrant] - limit);
    }
    bench.write(fv::reg::kInjectEnable, enable);
    uint16_t late_before = read_counter(bench, kLateHitCounter);

    bool seen = false;
    int status = 0;
    std::array<int, 4> kept{};
    bench.checker.observer = [&](const LinkFrame& link, const fv::ExpectedFrame& expected) {
      if (expected.frame.trigger_type != fv::kTriggerCalibration || seen) return;
      seen = true;
      status = link.frame.status;
      for (int quadrant = 0; quadrant < fv::kQuadrants; ++quadrant)
        kept[quadrant] = hits_at(link.frame, quadrant, expected.trigger_crossing);
    };
    bench.commands.schedule(bench.crossing() + 10, command::kCal);
    bench.run(150);
    bench.drain();
    bench.checker.observer = nullptr;
    uint16_t late = static_cast<uint16_t>(read_counter(bench, kLateHitCounter) - late_before);

    std::string label = "pulse at L " + std::to_string(bound) + " (limit " +
                        std::to_string(limit) + ")";
    std::printf("  %s: kept %d/%d %d/%d %d/%d %d/%d, status %s, late hits %d\n", label.c_str(),
                kept[0], pulsed[0], kept[1], pulsed[1], kept[2], pulsed[2], kept[3], pulsed[3],
                hex(status).c_str(), late);
    if (!seen) {
      bench.error("no frame for the calibration trigger of the " + label);
      continue;
    }
    for (int quadrant = 0; quadrant < fv::kQuadrants; ++quadrant) {
      int wanted = std::min(pulsed[quadrant], limit);
      if (kept[quadrant] != wanted)
        bench.error(label + ", quadrant " + std::to_string(quadrant) + " pulsed on " +
                    std::to_string(pulsed[quadrant]) + " pixels: expected " +
                    std::to_string(wanted) + " hits in the frame, seen " +
                    std::to_string(kept[quadrant]));
      if (pulsed[quadrant] > limit && !loss_flagged(status, quadrant))
        bench.error(label + ", quadrant " + std::to_string(quadrant) +
                    ": expected the late flag with the quadrant bit, seen status " + hex(status));
    }
    if (late != excess)
      bench.error(label + ": expected COUNTER[20] to step by " + std::to_string(excess) +
                  " late hits, seen " + std::to_string(late));
  }
  bench.finish();
}

// BACK-TO-BACK L1As AT 1,280 Mb/s

// Twenty back-to-back L1As at the target setting. The holds of the waiting triggers fill the
// rings, and a dropped hit means that a ring was full, which must have raised o_busy. The Poisson
// L1As after the burst ask for the crossings written meanwhile, so drops reach their frames.
void l1a_burst_20(Bench& bench) {
  constexpr int kBurst = 20;
  ChipSetup setup;
  begin(bench, setup);
  bench.front_end.set_occupancy(0.02);
  uint64_t first = first_l1a(bench, setup);
  bench.commands.set_l1a_rate(kOneMegahertz, first);
  bench.run_until(first + setup.latency + 100);
  bench.commands.set_l1a_rate(0.0);
  bench.drain();

  uint64_t base = bench.crossing() + 2;
  for (int index = 0; index < kBurst; ++index) bench.commands.schedule(base + index, command::kL1a);
  bench.run_until(base + kBurst);
  bench.commands.set_l1a_rate(kOneMegahertz, bench.crossing());
  int busy_crossings = 0;
  for (int index = 0; index < 1500; ++index) {
    bench.step();
    busy_crossings += bench.busy_output();
  }
  bench.finish();

  const Tally& tally = bench.checker.tally();
  auto frames_with = [&](int bit) {
    return tally.status_bits.count(bit) ? tally.status_bits.at(bit) : 0;
  };
  uint16_t dropped = read_counter(bench, kDroppedHitCounter);
  std::printf("  %d back-to-back L1As: o_busy in %d crossings, %d dropped hits, frames with the "
              "dropped flag %" PRIu64 ", expired %" PRIu64 "\n",
              kBurst, busy_crossings, dropped, frames_with(1), frames_with(3));
  require_one_frame_per_l1a(bench, bench.commands.l1as(), tally.frames);
  if ((dropped > 0 || frames_with(1) > 0) && busy_crossings == 0)
    bench.error("a ring dropped hits after " + std::to_string(kBurst) +
                " back-to-back L1As: expected o_busy from ring space, seen none");
}

// The largest burst of back-to-back L1As that the target traffic absorbs without loss. Every
// burst size runs a number of times, and the Poisson L1As pause during the burst itself. A burst
// loses data when a frame accepted in its segment is an overflow frame, or misses hits and
// carries the dropped or expired flag. Late hits are left out because they come from the hit
// rate of a quadrant and not from triggers, and so are flags that over-cover a complete frame.
// The figure is the largest size for which that and every smaller size lost nothing.
void burst_sweep(Bench& bench, int trials, int smallest, int largest, bool stop_after_loss) {
  constexpr int kLossStatus = fv::kStatusDropped | fv::kStatusExpired;
  ChipSetup setup;
  const int retention = setup.latency + setup.before + setup.after + setup.late_bound +
                         fv::kReadoutDelay + 2;
  begin(bench, setup);
  bench.front_end.set_occupancy(0.02);
  uint64_t first = first_l1a(bench, setup);
  bench.commands.set_l1a_rate(kOneMegahertz, first);
  bench.run_until(first + setup.latency + 300);

  struct Segment {
    int64_t start, end;
    int burst;
    bool lost = false;
    bool busy = false;
  };
  std::vector<Segment> segments;
  bench.checker.observer = [&](const LinkFrame& link, const fv::ExpectedFrame& expected) {
    int status = link.frame.status;
    bool lost = status & fv::kStatusOverflow;
    if (status & kLossStatus) {
      for (int quadrant = 0; quadrant < fv::kQuadrants; ++quadrant)
        for (const fv::Hit& hit : expected.frame.hits[quadrant])
          lost |= std::find(link.frame.hits[quadrant].begin(), link.frame.hits[quadrant].end(),
                            hit) == link.frame.hits[quadrant].end();
    }
    if (!lost) return;
    for (Segment& segment : segments)
      if (expected.accept_crossing >= segment.start && expected.accept_crossing < segment.end)
        segment.lost = true;
  };

  int first_loss = -1;
  for (int burst = smallest; burst <= largest; ++burst) {
    for (int trial = 0; trial < trials; ++trial) {
      int64_t start = static_cast<int64_t>(bench.crossing()) + 1;
      segments.push_back({start, INT64_MAX, burst});
      bench.commands.set_l1a_rate(0.0);
      for (int index = 0; index < burst; ++index)
        bench.commands.schedule(start + index, command::kL1a);
      bench.run_until(start + burst);
      bench.commands.set_l1a_rate(kOneMegahertz, bench.crossing());

      // Frames of the target traffic alone fill most of the link, so the backlog of a burst
      // takes a while to clear. The ring then needs one retention to come back.
      int settle = retention;
      while (settle > 0) {
        bench.step();
        segments.back().busy |= bench.busy_output();
        if (bench.model.expected().size() <= 1 || settle < retention) --settle;
      }
      segments.back().end = static_cast<int64_t>(bench.crossing()) + 1;
      if (bench.checker.verbose)
        std::printf("  burst of %d from crossing %" PRId64 " to %" PRId64 "\n", burst, start,
                    segments.back().end);
    }

    // The frames of a size have all left once the next size has run.
    bool lost = false;
    for (const Segment& segment : segments) lost |= segment.burst == burst - 1 && segment.lost;
    if (lost && first_loss < 0) first_loss = burst - 1;
    if (stop_after_loss && first_loss > 0 && burst >= first_loss + 2) break;
  }
  bench.finish();
  bench.checker.observer = nullptr;

  std::printf("  burst  lost  busy (of %d trials)\n", trials);
  int absorbed = smallest - 1;
  first_loss = -1;
  for (int burst = smallest; burst <= largest; ++burst) {
    int lost = 0, busy = 0, runs = 0;
    for (const Segment& segment : segments) {
      if (segment.burst != burst) continue;
      ++runs;
      lost += segment.lost;
      busy += segment.busy;
    }
    if (runs == 0) break;
    std::printf("  %5d  %4d  %4d\n", burst, lost, busy);
    if (lost && first_loss < 0) first_loss = burst;
    if (first_loss < 0) absorbed = burst;
  }
  std::printf("  largest burst absorbed without loss at 1280 Mb/s: %d back-to-back L1As\n",
              absorbed);
  if (first_loss < 0)
    bench.error("no burst up to " + std::to_string(largest) +
                " L1As lost data, so the figure is above the range measured");
}

void burst_absorbed(Bench& bench) { burst_sweep(bench, 4, 6, 24, true); }

void burst_absorbed_long(Bench& bench) { burst_sweep(bench, 32, 6, 14, false); }

// LINK RESET AT A FRAME BOUNDARY AND DURING A SYNC BURST

// Twelve triggers wait with frames of nine and twelve words, sent one after another. Each round
// waits for a chosen trailer on the link and sends one link reset a swept number of crossings
// later, so the sweep covers the next frame with its fill and idle words and follows the link
// rather than the internal timing of the builder. A reset right after a trailer shows as a gap
// of exactly one sync burst between two frames with no frame cut, and must be seen at least once
// at every rate. A second link reset inside the burst of the first must restart it, which shows
// as one longer burst.
void link_reset_corners(Bench& bench) {
  constexpr int kQueued = 12;
  constexpr int kFrameWords = 9;
  ChipSetup setup;
  setup.latency = 32;

  // during the start-up burst
  bench.reset();
  uint64_t bursts = bench.parser.bursts;
  uint64_t syncs = bench.parser.sync_words;
  bench.commands.schedule(bench.crossing() + 2, command::kLinkReset);
  bench.run(40);
  if (bench.parser.bursts - bursts != 1 || bench.parser.sync_words - syncs <= kBurstWords)
    bench.error("link reset in the start-up burst: expected one restarted burst, seen " +
                std::to_string(bench.parser.bursts - bursts) + " bursts of " +
                std::to_string(bench.parser.sync_words - syncs) + " sync words");
  bench.configure(setup);
  bench.commands.set_orbit(bench.crossing() + 7, setup.orbit_length);

  struct Span {
    uint64_t header, trailer;
  };
  std::vector<Span> spans;
  auto deliver = bench.parser.on_frame;
  bench.parser.on_frame = [&spans, deliver](const LinkFrame& frame) {
    deliver(frame);
    spans.push_back({frame.header_cycle, frame.trailer_cycle});
  };

  // With a hit in every third crossing each 1/1 window holds one, and a second hit in the
  // crossing of index 3 gives the triggers around it two. Frames of nine and twelve words differ
  // in parity, so at 1,280 Mb/s the boundaries fall on both cycles of a crossing even when the
  // gaps between frames are all alike.
  int pixel = 0;
  auto queue_frames = [&]() {
    uint64_t first_trigger = bench.crossing() + 2;
    for (int index = 0; index <= kQueued; index += 3) {
      bench.front_end.add_hit(first_trigger - 1 + index, pixel);
      if (index == 3)
        bench.front_end.add_hit(first_trigger - 1 + index, (pixel + 128) % fv::kPixels);
      pixel = (pixel + 37) % fv::kPixels;
    }
    for (int index = 0; index < kQueued; ++index)
      bench.commands.schedule(first_trigger + index + setup.latency, command::kL1a);
    bench.run_until(first_trigger + setup.latency);
    for (int index = 0; index < 400 && !bench.link_busy(); ++index) bench.step();
    bench.check(bench.link_busy(), "no frame on the link for the link reset");
  };

  // false when the queued frames ran out first
  auto wait_frames = [&](size_t target) {
    for (int index = 0; index < 2000 && spans.size() < target; ++index) {
      if (!bench.link_busy() && bench.model.expected().empty()) break;
      bench.step();
    }
    return spans.size() >= target;
  };

  for (int rate : {2, 1, 0}) {
    bench.drain();
    bench.write(fv::reg::kLinkRate, static_cast<uint16_t>(rate));
    const int spacing = kSlotSpacing[rate];
    const int frame_crossings = kFrameWords * spacing / 2;
    const int burst_crossings = kBurstWords * spacing / 2;

    // At 1,280 Mb/s a command lands on one cycle of its crossing only, so the rounds anchor on
    // several trailers in turn to reach boundaries of both cycles. The swept crossings span more
    // than one frame with its fill and idle words at every rate.
    const int anchors = spacing == 1 ? 8 : 2;
    const int offsets = 6 * spacing + 6;

    // one link reset per round, swept over the frame after the anchor
    bench.front_end.set_occupancy(0.0);
    int resets = 0, boundaries = 0, cuts = 0, missed_anchors = 0;
    for (int anchor = 1; anchor <= anchors; ++anchor) {
      for (int offset = 0; offset < offsets; ++offset) {
        queue_frames();
        size_t first_span = spans.size();
        uint64_t cut_before = bench.parser.cut_frames;
        if (!wait_frames(first_span + anchor)) {
          ++missed_anchors;
          bench.drain();
          continue;
        }
        bench.run(offset);
        bench.commands.schedule(bench.crossing() + 1, command::kLinkReset);
        ++resets;
        bench.drain();
        bool cut = bench.parser.cut_frames != cut_before;
        cuts += cut;
        for (size_t index = first_span + 1; index < spans.size(); ++index) {
          uint64_t gap = spans[index].header - spans[index - 1].trailer;
          if (bench.checker.verbose)
            std::printf("    anchor %d offset %d: frame %" PRIu64 " to %" PRIu64 ", gap %" PRIu64
                        " cycles%s\n",
                        anchor, offset, spans[index].header, spans[index].trailer, gap,
                        cut ? ", cut" : "");
          if (!cut && gap == static_cast<uint64_t>((kBurstWords + 1) * spacing)) ++boundaries;
        }
      }
    }
    if (missed_anchors)
      bench.error(std::to_string(missed_anchors) + " rounds at " + kRateName[rate] +
                  " Mb/s ended before their anchor trailer");

    // a second link reset inside the burst of the first, frames waiting
    bench.front_end.set_occupancy(0.005);
    int restarts = 0;
    for (int delay : {1, burst_crossings / 4, burst_crossings / 2, burst_crossings - 1}) {
      queue_frames();
      bench.run(static_cast<int>(bench.random() % frame_crossings));
      bursts = bench.parser.bursts;
      bench.commands.schedule(bench.crossing() + 1, command::kLinkReset);
      bench.commands.schedule(bench.crossing() + 1 + delay, command::kLinkReset);
      bench.drain();
      bool restarted = bench.parser.bursts - bursts == 1;
      restarts += restarted;
      if (!restarted)
        bench.error(std::string("second link reset ") + std::to_string(delay) +
                    " crossings into the burst at " + kRateName[rate] +
                    " Mb/s: expected one restarted burst, seen " +
                    std::to_string(bench.parser.bursts - bursts) + " bursts");
    }
    std::printf("  %s Mb/s: %d single link resets, %d cut a frame, %d at a frame boundary; %d of "
                "4 second link resets restarted the burst\n",
                kRateName[rate], resets, cuts, boundaries, restarts);
    if (boundaries == 0)
      bench.error(std::string("no link reset landed at a frame boundary at ") + kRateName[rate] +
                  " Mb/s");
  }
  bench.finish();
  bench.parser.on_frame = deliver;
  require_one_frame_per_l1a(bench, bench.commands.l1as(), bench.checker.tally().frames);
}

}  // namespace tb
