#include "tests_errors.h"

#include "tests.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <map>

namespace tb {

namespace {

using Array = UpsetInjector::Array;
using Snapshot = std::vector<std::vector<uint64_t>>;


// Random traffic loses the odd hit as late, which the frames of its windows carry.
constexpr int kTrafficStatus = fv::kStatusLate | 0xF000;

constexpr const char* kCounterNames[fv::kCounterCount] = {
    "hit corrected",           "hit uncorrectable",
    "index corrected",         "index uncorrectable",
    "event word corrected",    "event word uncorrectable",
    "trigger entry corrected", "trigger entry uncorrectable",
    "command corrected",       "command error",
    "command reserved",        "mismatch, timing",
    "mismatch, collector",     "mismatch, ring",
    "mismatch, matcher",       "mismatch, builder",
    "mismatch, configuration", "BC0 off orbit",
    "strobe error",            "dropped hits",
    "late hits",               "lost second hits",
    "ignored L1As",            "triggers put in overflow records",
    "expired triggers",        "slot mismatches",
    "accepted triggers",       "frames sent",
    "EC0 overflows",           "link resets"};

// HELPERS

void begin(Bench& bench, const ChipSetup& setup) {
  bench.reset();
  bench.configure(setup);
  bench.commands.set_orbit(bench.crossing() + 7, setup.orbit_length);
  bench.upsets.find_targets();
  bench.upsets_injected = true;
}

using suite::pixel_of;

std::string hex(int value) {
  char text[8];
  std::snprintf(text, sizeof text, "0x%04X", value & 0xFFFF);
  return text;
}

std::string hit_text(const fv::Hit& hit) {
  char text[96];
  std::snprintf(text, sizeof text, "pixel (%d,%d) tag %d toa %d tot %d cal %d", hit.column, hit.row,
                hit.tag, hit.toa, hit.tot, hit.cal);
  return text;
}

fv::Hit hit_at(int pixel, int64_t crossing, int toa, int tot, int cal) {
  fv::Hit hit;
  hit.column = fv::pixel_column(pixel);
  hit.row = fv::pixel_row(pixel);
  hit.toa = toa;
  hit.tot = tot;
  hit.cal = cal;
  hit.tag = static_cast<int>(crossing % fv::kTagModulus);
  return hit;
}

// Every frame matched to its trigger, kept for checks after the run.
class FrameLog {
 public:
  struct Entry {
    fv::ExpectedFrame expected;
    fv::Frame seen;
    std::vector<fv::Hit> hits;  // link order
  };

  explicit FrameLog(Bench& bench) : bench_(bench) {
    bench.checker.observer = [this](const LinkFrame& link, const fv::ExpectedFrame& expected) {
      Entry entry{expected, link.frame, {}};
      for (uint64_t word : link.hit_words) entry.hits.push_back(fv::unpack_hit(word));
      entries_.push_back(std::move(entry));
    };
  }
  ~FrameLog() { bench_.checker.observer = nullptr; }
  FrameLog(const FrameLog&) = delete;
  FrameLog& operator=(const FrameLog&) = delete;

  const std::vector<Entry>& entries() const { return entries_; }
  const Entry* find(int64_t trigger_crossing) const {
    for (const Entry& entry : entries_)
      if (entry.expected.trigger_crossing == trigger_crossing) return &entry;
    return nullptr;
  }

 private:
  Bench& bench_;
  std::vector<Entry> entries_;
};

// Frames not named carry no status bit outside the ignored ones. The named ones carry exactly
// the status given.
void require_status(Bench& bench, const FrameLog& log, const std::map<int64_t, int>& flagged,
                    int ignored = 0) {
  int reported = 0;
  for (const FrameLog::Entry& entry : log.entries()) {
    auto it = flagged.find(entry.expected.trigger_crossing);
    int want = it == flagged.end() ? 0 : it->second;
    int seen = entry.seen.status & ~ignored;
    if (seen == want || ++reported > 8) continue;
    bench.error("status of the frame of L1ID " + std::to_string(entry.seen.l1id) + " (T crossing " +
                std::to_string(entry.expected.trigger_crossing) + "): expected " + hex(want) +
                ", seen " + hex(entry.seen.status));
  }
  for (const auto& [crossing, status] : flagged)
    if (!log.find(crossing))
      bench.error("no frame for the trigger of crossing " + std::to_string(crossing));
}

// Every expected hit of the frame once and exact, except the ones left out, which must not
// appear. Hits of the free quadrant may be missing.
void require_hits(Bench& bench, const FrameLog::Entry& entry, const std::vector<fv::Hit>& left_out,
                  int free_quadrant = -1) {
  std::string frame = "frame of L1ID " + std::to_string(entry.seen.l1id);
  std::vector<fv::Hit> wanted;
  for (const auto& quadrant : entry.expected.frame.hits)
    for (const fv::Hit& hit : quadrant)
      if (std::find(left_out.begin(), left_out.end(), hit) == left_out.end())
        wanted.push_back(hit);

  std::vector<bool> found(wanted.size(), false);
  for (const fv::Hit& hit : entry.hits) {
    auto it = std::find(wanted.begin(), wanted.end(), hit);
    if (it == wanted.end()) {
      bench.error(frame + ": expected no hit " + hit_text(hit) + ", seen it");
    } else if (found[it - wanted.begin()]) {
      bench.error(frame + ": hit sent twice, " + hit_text(hit));
    } else {
      found[it - wanted.begin()] = true;
    }
  }
  for (size_t index = 0; index < wanted.size(); ++index)
    if (!found[index] && fv::column_quadrant(wanted[index].column) != free_quadrant)
      bench.error(frame + ": expected hit " + hit_text(wanted[index]) + ", seen none");
  if (entry.seen.hit_count != static_cast<int>(entry.hits.size()))
    bench.error(frame + ": hit count " + std::to_string(entry.seen.hit_count) + " for " +
                std::to_string(entry.hits.size()) + " hits sent");
}

void require_counter(Bench& bench, const std::vector<uint16_t>& counters, int counter, int low,
                     int high) {
  int seen = counters[counter];
  if (seen >= low && seen <= high) return;
  std::string want = low == high ? std::to_string(low)
                     : high >= 0xFFFF ? "at least " + std::to_string(low)
                                      : std::to_string(low) + " to " + std::to_string(high);
  bench.error("COUNTER[" + std::to_string(counter) + "] " + kCounterNames[counter] +
              ": expected " + want + ", seen " + std::to_string(seen));
}

void require_zero(Bench& bench, const std::vector<uint16_t>& counters,
                  const std::vector<int>& numbers) {
  for (int counter : numbers) require_counter(bench, counters, counter, 0, 0);
}

int mismatch_count(const std::vector<uint16_t>& counters) {
  int sum = 0;
  for (int counter = 11; counter <= 16; ++counter) sum += counters[counter];
  return sum;
}

void require_status_register(Bench& bench, uint16_t status, bool uncorrectable, int mismatch) {
  bool seen_uncorrectable = status & fv::kStatusRegUncorrectable;
  bool seen_mismatch = status & fv::kStatusRegTmrMismatch;
  if (seen_uncorrectable != uncorrectable)
    bench.error(std::string("STATUS bit 3 uncorrectable: expected ") + (uncorrectable ? "1" : "0") +
                ", seen " + hex(status));
  if (mismatch >= 0 && seen_mismatch != (mismatch == 1))
    bench.error(std::string("STATUS bit 4 triplication mismatch: expected ") +
                (mismatch == 1 ? "1" : "0") + ", seen " + hex(status));
}

void require_one_frame_per_l1a(Bench& bench, const FrameLog& log) {
  uint64_t frames = bench.checker.tally().frames;
  if (frames != bench.commands.l1as())
    bench.error("expected one frame per L1A, " + std::to_string(bench.commands.l1as()) +
                " L1As, seen " + std::to_string(frames) + " frames");
  int previous = -1;
  for (const FrameLog::Entry& entry : log.entries()) {
    int l1id = entry.seen.l1id;
    if (previous >= 0 && l1id != (previous + 1) % fv::kL1idModulus) {
      bench.error("L1ID " + std::to_string(l1id) + " follows L1ID " + std::to_string(previous) +
                  " on the link");
      break;
    }
    previous = l1id;
  }
}

// STORED WORDS

struct StoredWord {
  const Array* array;
  int index;
  uint64_t value;
};

Snapshot take(Bench& bench, const std::vector<const Array*>& arrays) {
  Snapshot snapshot;
  for (const Array* array : arrays) snapshot.push_back(bench.upsets.snapshot(*array));
  return snapshot;
}

// words written since the snapshot
std::vector<StoredWord> changed(Bench& bench, const std::vector<const Array*>& arrays,
                                const Snapshot& before) {
  std::vector<StoredWord> words;
  for (size_t which = 0; which < arrays.size(); ++which) {
    std::vector<uint64_t> now = bench.upsets.snapshot(*arrays[which]);
    for (size_t index = 0; index < now.size(); ++index)
      if (now[index] != before[which][index])
        words.push_back(
            {arrays[which], arrays[which]->first + static_cast<int>(index), now[index]});
  }
  return words;
}

// Bits that differ between the words belong to the stored code, whatever its layout, while
// unused bits of a RAM word read the same in all of them.
std::vector<int> live_bits(const std::vector<StoredWord>& words, int width) {
  uint64_t differ = 0;
  for (const StoredWord& word : words) differ |= word.value ^ words.front().value;
  std::vector<int> bits;
  for (int bit = 0; bit < width; ++bit)
    if ((differ >> bit) & 1) bits.push_back(bit);
  return bits;
}

void flip_word(Bench& bench, const StoredWord& word, const std::vector<int>& bits) {
  for (int bit : bits) bench.upsets.flip(*word.array, word.index, bit);
}

// TRIPLICATED REGISTERS

std::vector<const Array*> registers(Bench& bench, const std::vector<std::string>& name_parts) {
  std::vector<const Array*> found = bench.upsets.matching(UpsetKind::kRegister, name_parts);
  for (const std::string& part : name_parts) {
    bool seen = false;
    for (const Array* array : found) seen |= array->name.find(part) != std::string::npos;
    if (!seen) bench.error("no triplicated register named like " + part);
  }
  return found;
}

int disagreeing(Bench& bench, const std::vector<const Array*>& arrays, std::string* first) {
  int count = 0;
  for (const Array* array : arrays) {
    if (bench.upsets.copies_agree(*array)) continue;
    if (count++ == 0 && first) *first = array->name;
  }
  return count;
}

// Flips in each register while the body runs. For each key at least one flip must fall in a
// cycle that updated a register named like it.
template <typename Body>
void storm(Bench& bench, const std::string& group, const std::vector<const Array*>& arrays,
           const std::vector<std::string>& keys, Body body) {
  auto updates_of = [&](const std::string& key) {
    uint64_t sum = 0;
    for (const Array* array : arrays)
      if (array->name.find(key) != std::string::npos) sum += bench.upsets.storm_updates(*array);
    return sum;
  };
  std::vector<uint64_t> before;
  for (const std::string& key : keys) before.push_back(updates_of(key));
  uint64_t flips = bench.upsets.figures().storm_flips;
  uint64_t updates = bench.upsets.figures().storm_updates;

  bench.upsets.start_storm(arrays);
  body();
  bench.upsets.stop_storm();
  bench.step();

  std::printf("  %s: %zu registers, %" PRIu64 " flips, %" PRIu64 " in a cycle of update\n",
              group.c_str(), arrays.size(), bench.upsets.figures().storm_flips - flips,
              bench.upsets.figures().storm_updates - updates);
  for (size_t index = 0; index < keys.size(); ++index)
    if (updates_of(keys[index]) == before[index])
      bench.error(group + ": expected a flip in a cycle that updated " + keys[index] +
                  ", seen none");
}

void wait_frame(Bench& bench, int max_crossings = 2000) {
  for (int index = 0; index < max_crossings && !bench.link_busy(); ++index) bench.step();
  bench.check(bench.link_busy(), "no frame on the link");
}

void wait_idle(Bench& bench, int max_crossings = 2000) {
  for (int index = 0; index < max_crossings && bench.link_busy(); ++index) bench.step();
}

void print_counters(const std::vector<uint16_t>& counters, uint16_t status) {
  std::printf("  counters: hit %d/%d, index %d/%d, event word %d/%d, trigger entry %d/%d "
              "(corrected/uncorrectable), mismatches %d, status 0x%04X\n",
              counters[0], counters[1], counters[2], counters[3], counters[4], counters[5],
              counters[6], counters[7], mismatch_count(counters), status);
}

}  // namespace

// SECDED IN THE RING

// Quadrant 1 stores two hits in the middle window, one at each edge of it. The ring words that
// hold them are found by comparing the quadrant's banks before and after each is stored. Two bits
// of the first and one bit of the second are flipped after the window has closed and long before
// the L1A.
void hit_double_error(Bench& bench) {
  ChipSetup setup;
  setup.latency = 100;
  setup.before = 7;
  setup.after = 7;
  begin(bench, setup);
  bench.checker.allow_upset_flags = true;
  bench.checker.allow_dropped = false;
  bench.checker.allow_late = false;
  FrameLog log(bench);
  std::vector<const Array*> ring =
      bench.upsets.matching(UpsetKind::kSram, {".g_quadrant[1].u_ring."});
  bench.check(ring.size() == 2, "expected two ring banks in quadrant 1, seen " +
                                    std::to_string(ring.size()));

  const int64_t first = static_cast<int64_t>(bench.crossing()) + 30;
  const std::vector<int64_t> triggers = {first, first + 40, first + 80};
  const int64_t target = triggers[1];
  for (int64_t trigger : triggers) {
    for (int quadrant = 0; quadrant < fv::kQuadrants; ++quadrant) {
      if (quadrant == 1 && trigger == target) continue;
      for (int offset : {-6, 0, 6})
        bench.front_end.add_hit(trigger + offset, pixel_of(quadrant, 20 + offset));
    }
    bench.commands.schedule(trigger + setup.latency, command::kL1a);
  }
  const int64_t early = target - setup.before;
  const int64_t late = target + setup.after;
  const int early_pixel = pixel_of(1, 5);
  const int late_pixel = pixel_of(1, 42);
  bench.front_end.add_hit(early, early_pixel, 0x155, 0x0AA, 0x2D3);
  bench.front_end.add_hit(late, late_pixel, 0x0F0, 0x13C, 0x111);
  const fv::Hit double_hit = hit_at(early_pixel, early, 0x155, 0x0AA, 0x2D3);

  // A hit is stored no earlier than D crossings after its own and no later than D + L.
  bench.run_until(early - 1);
  Snapshot before_early = take(bench, ring);
  bench.run_until(early + fv::kReadoutDelay + setup.late_bound + 1);
  std::vector<StoredWord> early_words = changed(bench, ring, before_early);
  Snapshot before_late = take(bench, ring);
  bench.run_until(late + fv::kReadoutDelay + setup.late_bound + 4);
  std::vector<StoredWord> late_words = changed(bench, ring, before_late);

  bool found = early_words.size() == 1 && late_words.size() == 1;
  bench.check(found, "expected one ring write in quadrant 1 for each stored hit, seen " +
                         std::to_string(early_words.size()) + " and " +
                         std::to_string(late_words.size()));
  if (found) {
    std::vector<int> bits = live_bits({early_words[0], late_words[0]}, early_words[0].array->width);
    bench.check(bits.size() >= 3, "the two ring words differ in fewer than three bits");
    if (bits.size() >= 3) {
      std::printf("  ring words %s[%d] and %s[%d], flipped bits %d and %d of the first, %d of the "
                  "second\n",
                  early_words[0].array->name.c_str(), early_words[0].index,
                  late_words[0].array->name.c_str(), late_words[0].index, bits[0],
                  bits[bits.size() / 2], bits.back());
      flip_word(bench, early_words[0], {bits[0], bits[bits.size() / 2]});
      flip_word(bench, late_words[0], {bits.back()});
    }
  }

  bench.run_until(triggers.back() + setup.latency + 30);
  bench.finish();
  std::vector<uint16_t> counters = bench.read(fv::reg::kCounter, fv::kCounterCount);
  uint16_t status = bench.read(fv::reg::kStatus, 1)[0];
  print_counters(counters, status);

  // the uncorrectable hit is discarded and flagged, the corrected one is sent as it came in
  const int flagged = fv::kStatusHitError | fv::status_quadrant_bit(1);
  require_status(bench, log, {{target, flagged}});
  if (const FrameLog::Entry* entry = log.find(target)) require_hits(bench, *entry, {double_hit});
  for (int64_t trigger : {triggers[0], triggers[2]})
    if (const FrameLog::Entry* entry = log.find(trigger)) require_hits(bench, *entry, {});
  require_counter(bench, counters, 0, 1, 1);
  require_counter(bench, counters, 1, 1, 1);
  require_zero(bench, counters, {2, 3, 4, 5, 6, 7, 11, 12, 13, 14, 15, 16, 24, 25});
  require_status_register(bench, status, true, 0);
}

// RESET CHAINS

// Each stage of each of the three reset chains is pulled low for one cycle under the target
// traffic, with frames on the link and triggers pending. The settings differ from their defaults
// so that a copy that was reset would be seen in the read-back.
void reset_chain_upset(Bench& bench) {
  ChipSetup setup;
  setup.self_threshold = 40;
  setup.cal_delay = 300;
  setup.ring_busy_free = 100;
  begin(bench, setup);
  std::vector<uint16_t> masks(16, 0);
  masks[2] = 0x0180;
  masks[13] = 0x4001;
  bench.write(fv::reg::kPixelMask, masks);
  std::vector<uint16_t> enable(16, 0);
  enable[6] = 0x0210;
  bench.write(fv::reg::kInjectEnable, enable);
  bench.checker.allow_dropped = false;
  FrameLog log(bench);

  const std::vector<Array>& chains = bench.upsets.arrays(UpsetKind::kResetChain);
  std::vector<const Array*> all = bench.upsets.matching(UpsetKind::kRegister, {"."});
  if (chains.size() != 1 || chains[0].words != 3) {
    bench.error("expected one reset synchronizer with three chains, seen " +
                std::to_string(chains.size()) + " arrays");
    return;
  }
  const Array& chain = chains[0];
  const uint64_t released = (uint64_t{1} << chain.width) - 1;
  auto chains_released = [&]() {
    for (int copy = 0; copy < chain.words; ++copy)
      if (bench.upsets.word(chain, chain.first + copy) != released) return false;
    return true;
  };

  bench.front_end.set_occupancy(0.02);
  uint64_t first = std::max<uint64_t>(bench.crossing() + 1, setup.latency + setup.before + 8);
  bench.commands.set_l1a_rate(kOneMegahertz, first);
  bench.run_until(first + 600);

  for (int copy = 0; copy < chain.words; ++copy) {
    for (int stage = 0; stage < chain.width; ++stage) {
      wait_frame(bench);
      size_t pending = bench.model.expected().size();
      bench.check(chains_released(), "reset chains not all high before the upset");
      bench.upsets.flip(chain, chain.first + copy, stage);
      bench.run(4);
      bench.check(chains_released(), "reset chain " + std::to_string(copy) +
                                         " not high again four crossings after the upset");
      std::string name;
      int count = disagreeing(bench, all, &name);
      std::printf("  chain %d bit %d low for one cycle with %zu triggers pending: %d registers "
                  "disagree four crossings later\n",
                  copy, stage, pending, count);
      if (count)
        bench.error("copies of " + std::to_string(count) +
                    " registers disagree after reset chain " + std::to_string(copy) + " bit " +
                    std::to_string(stage) + " was low for one cycle, first " + name);
      bench.run(150);
    }
  }

  bench.commands.set_l1a_rate(0.0);
  bench.check_registers(fv::reg::kLatency, 9);
  bench.check_registers(fv::reg::kPixelMask + 2, 1);
  bench.check_registers(fv::reg::kPixelMask + 13, 1);
  bench.check_registers(fv::reg::kInjectEnable + 6, 1);
  bench.finish();
  std::vector<uint16_t> counters = bench.read(fv::reg::kCounter, fv::kCounterCount);
  uint16_t status = bench.read(fv::reg::kStatus, 1)[0];
  print_counters(counters, status);

  require_one_frame_per_l1a(bench, log);
  require_status(bench, log, {}, kTrafficStatus);
  require_zero(bench, counters, {0, 1, 2, 3, 4, 5, 6, 7, 19, 24, 25});
  require_status_register(bench, status, false, -1);
}

// SECDED IN THE INDEX

// Every index entry of quadrant 2 written from a few crossings before the middle window until
// its search could need it gets a double error, so whichever entries the lookup takes are
// uncorrectable. The same entries of quadrant 0 get a single error each.
void index_error_lookup(Bench& bench) {
  ChipSetup setup;
  setup.latency = 100;
  begin(bench, setup);
  bench.checker.allow_upset_flags = true;
  bench.checker.allow_dropped = false;
  bench.checker.allow_late = false;
  FrameLog log(bench);
  std::vector<const Array*> index = bench.upsets.matching(
      UpsetKind::kSram, {".g_quadrant[2].u_collector.", ".g_quadrant[0].u_collector."});
  bench.check(index.size() == 2, "expected index RAMs in quadrants 0 and 2, seen " +
                                     std::to_string(index.size()));
  if (index.size() != 2) return;
  if (index[0]->name.find(".g_quadrant[2].") == std::string::npos) std::swap(index[0], index[1]);

  const int64_t first = static_cast<int64_t>(bench.crossing()) + 30;
  const std::vector<int64_t> triggers = {first, first + 60, first + 120};
  const int64_t target = triggers[1];
  for (int64_t trigger : triggers) {
    for (int quadrant = 0; quadrant < fv::kQuadrants; ++quadrant)
      for (int offset = -1; offset <= 1; ++offset)
        bench.front_end.add_hit(trigger + offset, pixel_of(quadrant, 10 + 3 * offset + quadrant));
    bench.commands.schedule(trigger + setup.latency, command::kL1a);
  }

  bench.run_until(target - setup.before - 4);
  Snapshot before = take(bench, index);
  bench.run_until(target + setup.after + fv::kReadoutDelay + setup.late_bound + 4);
  for (size_t which = 0; which < index.size(); ++which) {
    std::vector<StoredWord> entries = changed(bench, {index[which]}, {before[which]});
    std::vector<int> bits = entries.empty() ? std::vector<int>{} : live_bits(entries, 16);
    bench.check(entries.size() >= 16 && bits.size() >= 2,
                "expected at least 16 index entries written with two bits varying, seen " +
                    std::to_string(entries.size()) + " and " + std::to_string(bits.size()));
    if (bits.size() < 2) continue;
    std::vector<int> flipped = {bits.front()};
    if (which == 0) flipped.push_back(bits.back());
    std::printf("  %zu entries of %s from %d to %d, %zu bits flipped in each\n", entries.size(),
                index[which]->name.c_str(), entries.front().index, entries.back().index,
                flipped.size());
    for (const StoredWord& entry : entries) flip_word(bench, entry, flipped);
  }

  bench.run_until(triggers.back() + setup.latency + 30);
  bench.finish();
  std::vector<uint16_t> counters = bench.read(fv::reg::kCounter, fv::kCounterCount);
  uint16_t status = bench.read(fv::reg::kStatus, 1)[0];
  print_counters(counters, status);

  // quadrant 2 may deliver none of its hits, the other quadrants all of theirs
  const int flagged = fv::kStatusIndexError | fv::status_quadrant_bit(2);
  require_status(bench, log, {{target, flagged}});
  if (const FrameLog::Entry* entry = log.find(target)) require_hits(bench, *entry, {}, 2);
  for (int64_t trigger : {triggers[0], triggers[2]})
    if (const FrameLog::Entry* entry = log.find(trigger)) require_hits(bench, *entry, {});
  require_counter(bench, counters, 2, 1, 0xFFFF);
  require_counter(bench, counters, 3, 1, 0xFFFF);
  require_zero(bench, counters, {0, 1, 4, 5, 6, 7, 11, 12, 13, 14, 15, 16, 24, 25});
  require_status_register(bench, status, true, 0);
}

// Four index entries in a row of every quadrant get a double error where no trigger will look.
// Retirement is served at least once every four crossings, so it meets at least one of them in
// each quadrant. RING_BUSY_FREE at 624 raises o_busy once a ring holds more than 400 hits, which
// it would within a few hundred crossings at 2% if retirement stopped.
void index_error_retire(Bench& bench) {
  ChipSetup setup;
  setup.latency = 100;
  setup.ring_busy_free = 624;
  begin(bench, setup);
  bench.checker.allow_dropped = false;
  FrameLog log(bench);
  std::vector<const Array*> index = bench.upsets.matching(UpsetKind::kSram, {".u_collector."});
  bench.check(index.size() == 4, "expected four index RAMs, seen " + std::to_string(index.size()));
  bench.front_end.set_occupancy(0.02);

  const int64_t region = static_cast<int64_t>(bench.crossing()) + 400;
  const int64_t end = region + 1200;
  for (int64_t trigger = static_cast<int64_t>(bench.crossing()) + 20; trigger < end; trigger += 50)
    if (trigger < region - 40 || trigger > region + 44)
      bench.commands.schedule(trigger + setup.latency, command::kL1a);

  bench.run_until(region - 1);
  Snapshot before = take(bench, index);
  bench.run_until(region + 3);
  std::vector<StoredWord> entries = changed(bench, index, before);
  std::vector<int> bits = entries.empty() ? std::vector<int>{} : live_bits(entries, 16);
  bench.check(entries.size() >= 12 && bits.size() >= 2,
              "expected at least 12 index entries written with two bits varying, seen " +
                  std::to_string(entries.size()) + " and " + std::to_string(bits.size()));
  if (bits.size() >= 2) {
    std::printf("  %zu index entries in four quadrants, flipped bits %d and %d\n", entries.size(),
                bits.front(), bits.back());
    for (const StoredWord& entry : entries) flip_word(bench, entry, {bits.front(), bits.back()});
  }

  bench.run_until(region + 100);
  bench.start_measurement();
  bench.run_until(end + setup.latency);
  bench.stop_measurement();
  bench.finish();
  std::vector<uint16_t> counters = bench.read(fv::reg::kCounter, fv::kCounterCount);
  uint16_t status = bench.read(fv::reg::kStatus, 1)[0];
  print_counters(counters, status);
  std::printf("  busy %.4f%% after retirement reached the flipped entries\n",
              100.0 * bench.busy_fraction());

  require_one_frame_per_l1a(bench, log);
  require_status(bench, log, {}, kTrafficStatus);
  if (bench.busy_fraction() > 0.0)
    bench.error("o_busy: expected low with every ring below 400 hits, seen " +
                std::to_string(100.0 * bench.busy_fraction()) + "% of the cycles");
  require_counter(bench, counters, 3, 4, 0xFFFF);
  require_zero(bench, counters, {0, 1, 2, 4, 5, 6, 7, 11, 12, 13, 14, 15, 16, 19, 24, 25});
  require_status_register(bench, status, true, 0);
}

// TRIPLICATED GROUPS AT THE MOMENT OF USE

// Each group below takes a flip in one copy every third cycle through a stretch that holds several
// uses of it, so flips land in cycles of use in both phases. Every frame must come out as the
// model expects.
void tmr_at_use_datapath(Bench& bench) {
  ChipSetup setup;
  setup.latency = 64;
  setup.before = 2;
  setup.after = 2;
  begin(bench, setup);
  bench.checker.allow_dropped = false;
  FrameLog log(bench);
  bench.front_end.set_occupancy(0.01);

  // ring write pointers, collectors and columns while 14 hits of one crossing are stored
  auto write_side = registers(bench, {".g_quadrant[0].u_ring.u_write_pointer.",
                                      ".g_quadrant[3].u_ring.u_write_pointer.",
                                      ".g_quadrant[0].u_collector.", ".g_quadrant[3].u_collector.",
                                      ".u_column_readout."});
  for (int round = 0; round < 3; ++round) {
    int64_t burst = static_cast<int64_t>(bench.crossing()) + 10;
    for (int index = 0; index < 14; ++index) {
      bench.front_end.add_hit(burst, pixel_of(0, 3 * index + round));
      bench.front_end.add_hit(burst, pixel_of(3, 3 * index + round));
    }
    bench.commands.schedule(burst + setup.latency, command::kL1a);
    bench.run_until(burst - 1);
    storm(bench, "ring write pointers, collectors, columns", write_side,
          {".u_write_pointer.", ".u_collector.", ".u_column_readout."}, [&] {
      bench.run_until(burst + fv::kReadoutDelay + setup.late_bound + 2);
    });
    bench.run(20);
  }

  // Late-loss tables and the late side of a collector. 40 hits of one crossing in quadrant 2 are
  // more than the 2 (L + 1) = 18 that can be on time, so the rest are late and the frame of
  // their crossing must carry the late flag for quadrant 2.
  auto late_side = registers(bench, {".u_matcher.g_quadrant[2].u_late_table.",
                                     ".g_quadrant[2].u_collector."});
  int64_t pulse = static_cast<int64_t>(bench.crossing()) + 10;
  for (int index = 0; index < 40; ++index) bench.front_end.add_hit(pulse, pixel_of(2, index));
  bench.commands.schedule(pulse + setup.latency, command::kL1a);
  bench.run_until(pulse - 1);
  storm(bench, "late-loss table, collector", late_side, {".u_late_table.", ".u_collector."},
        [&] { bench.run_until(pulse + setup.latency + 20); });

  // retirement, drop tables and read stages of every ring under traffic
  auto rings = registers(bench, {".u_ring."});
  bench.commands.set_l1a_rate(kOneMegahertz, bench.crossing() + 1);
  storm(bench, "rings", rings, {".u_retire_pointer.", ".u_request.", ".u_response."},
        [&] { bench.run(300); });
  bench.commands.set_l1a_rate(0.0);

  bench.run(setup.latency + 20);
  bench.finish();
  std::vector<uint16_t> counters = bench.read(fv::reg::kCounter, fv::kCounterCount);
  uint16_t status = bench.read(fv::reg::kStatus, 1)[0];
  print_counters(counters, status);
  std::printf("  storm flips %" PRIu64 ", copies read back %" PRIu64 "\n",
              bench.upsets.figures().storm_flips, bench.upsets.figures().copies_checked);

  require_one_frame_per_l1a(bench, log);
  require_status(bench, log, {}, kTrafficStatus);
  const int late_flag = fv::kStatusLate | fv::status_quadrant_bit(2);
  const FrameLog::Entry* pulse_frame = log.find(pulse);
  if (!pulse_frame)
    bench.error("no frame for the trigger of the 40-hit pulse");
  else if ((pulse_frame->seen.status & late_flag) != late_flag)
    bench.error("frame of the 40-hit pulse: expected the late flag with quadrant 2, seen status " +
                hex(pulse_frame->seen.status));
  require_zero(bench, counters, {0, 1, 2, 3, 4, 5, 6, 7, 19, 24, 25});
  require_status_register(bench, status, false, 1);
}

void tmr_at_use_control(Bench& bench) {
  ChipSetup setup;
  setup.latency = 64;
  setup.before = 2;
  setup.after = 2;
  begin(bench, setup);
  bench.checker.allow_dropped = false;
  FrameLog log(bench);
  bench.front_end.set_occupancy(0.01);

  // trigger FIFO pointers at push and pop, L1ID and pulses in the cycle of a trigger
  auto trigger_side = registers(bench, {".u_matcher.u_fifo.u_pointers.", ".u_timing.u_command.",
                                        ".u_timing.u_count.", ".u_timing.u_phase.",
                                        ".u_trigger_bcid."});
  storm(bench, "trigger FIFO pointers, timing", trigger_side,
        {".u_fifo.u_pointers.", ".u_command.", ".u_count.", ".u_trigger_bcid."}, [&] {
    int64_t base = static_cast<int64_t>(bench.crossing()) + 5;
    for (int index = 0; index < 4; ++index)
      bench.commands.schedule(base + index, command::kL1a);
    bench.commands.schedule(base + 20, command::kEc0);
    bench.commands.schedule(base + 21, command::kL1a);
    bench.commands.schedule(base + 30, command::kEc0);
    bench.commands.schedule(base + 30, command::kL1a);
    bench.commands.set_l1a_rate(kOneMegahertz, base + 40);
    bench.run_until(base + 400);
    bench.commands.set_l1a_rate(0.0);
    bench.drain();
  });

  // builder through ten frames
  auto builder = registers(bench, {".u_builder."});
  bench.commands.set_l1a_rate(kOneMegahertz, bench.crossing() + 1);
  storm(bench, "builder", builder, {".u_framer.", ".u_reader."}, [&] {
    for (int frame = 0; frame < 10; ++frame) {
      wait_frame(bench);
      wait_idle(bench);
    }
  });

  // engines, late tables and the overflow record while triggers are searched
  auto matcher = registers(bench, {".u_matcher."});
  storm(bench, "matcher", matcher, {".u_engine.u_search.", ".u_engine.u_control.", ".u_hold."},
        [&] { bench.run(200); });
  bench.commands.set_l1a_rate(0.0);
  bench.drain();

  // Settings and the I2C target while registers are written, used and read back. The harness
  // knows the crossing of a write only roughly, so no window or acceptance may come near it.
  auto configuration = registers(bench, {".u_config."});
  storm(bench, "configuration", configuration, {".u_target."}, [&] {
    bench.write(fv::reg::kWindow, 0x0031);
    std::vector<uint16_t> masks(16, 0);
    masks[5] = 0x00F0;
    bench.write(fv::reg::kPixelMask, masks);
    bench.commands.set_l1a_rate(kOneMegahertz, bench.crossing() + setup.latency + 10);
    bench.run(setup.latency + 100);
    bench.check_registers(fv::reg::kWindow, 1);
    bench.check_registers(fv::reg::kPixelMask + 5, 1);
  });

  bench.commands.set_l1a_rate(0.0);
  bench.drain();

  // calibration slots from eight CALs, up to four waiting at once, until their triggers are framed
  auto slots = registers(bench, {".u_timing.g_slot["});
  bench.write(fv::reg::kTriggerSource, fv::kSourceCalibration);
  bench.write(fv::reg::kCalDelay, 70);
  std::vector<uint16_t> enable(16, 0);
  enable[1] = 0x0003;
  enable[9] = 0x0300;
  bench.write(fv::reg::kInjectEnable, enable);
  storm(bench, "calibration slots", slots, {".g_slot["}, [&] {
    int64_t cal = static_cast<int64_t>(bench.crossing()) + 5;
    for (int index = 0; index < 8; ++index)
      bench.commands.schedule(cal + 20 * index, command::kCal);
    bench.run_until(cal + 140 + 1 + 70 + 5);
  });
  bench.write(fv::reg::kTriggerSource, fv::kSourceExternal);

  bench.finish();
  std::vector<uint16_t> counters = bench.read(fv::reg::kCounter, fv::kCounterCount);
  uint16_t status = bench.read(fv::reg::kStatus, 1)[0];
  print_counters(counters, status);
  std::printf("  storm flips %" PRIu64 ", copies read back %" PRIu64 "\n",
              bench.upsets.figures().storm_flips, bench.upsets.figures().copies_checked);

  require_status(bench, log, {}, kTrafficStatus);
  require_zero(bench, counters, {0, 1, 2, 3, 4, 5, 6, 7, 19, 24, 25});
  require_status_register(bench, status, false, 1);
}

// The overflow record and the trigger FIFO pointers while 40 L1As overrun the FIFO at 320 Mb/s
// and two EC0s come while a record waits, as in the overflow test without flips.
void tmr_at_use_overflow(Bench& bench) {
  ChipSetup setup;
  setup.latency = 32;
  setup.before = 7;
  setup.after = 7;
  setup.link_rate = 0;
  begin(bench, setup);
  bench.checker.allow_ec0_overflow = true;
  bench.front_end.set_occupancy(0.005);

  auto overflow_side = registers(bench, {".u_matcher.u_fifo.", ".u_builder.u_framer.",
                                         ".u_builder.u_reader."});
  storm(bench, "overflow record, FIFO pointers, framer", overflow_side,
        {".u_record.", ".u_fifo.u_pointers.", ".u_framer."},
        [&] { run_overflow_ec0_burst(bench); });

  bench.finish();
  std::vector<uint16_t> counters = bench.read(fv::reg::kCounter, fv::kCounterCount);
  uint16_t status = bench.read(fv::reg::kStatus, 1)[0];
  print_counters(counters, status);

  const Tally& tally = bench.checker.tally();
  if (tally.frames != bench.commands.l1as())
    bench.error("expected one frame per L1A, " + std::to_string(bench.commands.l1as()) +
                " L1As, seen " + std::to_string(tally.frames) + " frames");
  if (tally.overflow_frames < 5)
    bench.error("expected overflow frames after 44 L1As at 320 Mb/s, seen " +
                std::to_string(tally.overflow_frames));
  require_zero(bench, counters, {0, 1, 2, 3, 4, 5, 6, 7, 25});
  require_status_register(bench, status, false, 1);
}

// The out-of-reset flag of every unit under the target traffic.
void run_flag_upset(Bench& bench) {
  ChipSetup setup;
  begin(bench, setup);
  bench.checker.allow_dropped = false;
  FrameLog log(bench);
  bench.front_end.set_occupancy(0.02);
  uint64_t first = std::max<uint64_t>(bench.crossing() + 1, setup.latency + setup.before + 8);
  bench.commands.set_l1a_rate(kOneMegahertz, first);
  bench.run_until(first + 300);

  auto run_flags = registers(bench, {"run_r"});
  std::printf("  %zu run flags\n", run_flags.size());
  if (!run_flags.empty()) storm(bench, "run flags", run_flags, {}, [&] { bench.run(600); });
  bench.commands.set_l1a_rate(0.0);

  bench.finish();
  std::vector<uint16_t> counters = bench.read(fv::reg::kCounter, fv::kCounterCount);
  uint16_t status = bench.read(fv::reg::kStatus, 1)[0];
  print_counters(counters, status);
  std::printf("  storm flips %" PRIu64 ", copies read back %" PRIu64 "\n",
              bench.upsets.figures().storm_flips, bench.upsets.figures().copies_checked);

  require_one_frame_per_l1a(bench, log);
  require_status(bench, log, {}, kTrafficStatus);
  require_zero(bench, counters, {0, 1, 2, 3, 4, 5, 6, 7, 19, 24, 25});
  require_status_register(bench, status, false, -1);
}

}  // namespace tb
