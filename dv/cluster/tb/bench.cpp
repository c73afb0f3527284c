#include "bench.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>

#include "../../../sw/fv_cluster_regs.h"
#include "Vfv_cluster_top.h"
#include "verilated.h"

namespace ctb {

namespace {

constexpr int kMaxReported = 30;
constexpr double kReadyHighRandom = 0.7;
constexpr double kStretchStart = 1.0 / 3000;  // per cycle, with ready high
constexpr int kStretchLongest = 4000;
constexpr int kDrainTail = 200;
constexpr uint16_t kStatusMask = 0x003F;

constexpr uint64_t kWriteGuard = 8;    // twice the four cycles in which either value is free
constexpr uint64_t kCommitGuard = 32;  // a hit is corrected within 16 cycles of a commit

// The model is constructed with the instance name top.
common::UpsetTargets upset_targets() {
  common::UpsetTargets targets;
  targets.scope = "top.fv_cluster_top";
  targets.rules = {
      {UpsetKind::kRegister, "copy_r", ""},
      {UpsetKind::kSram, "memory", "fv_sram_model"},
      {UpsetKind::kCam, "cam_entry_r", ""},
      {UpsetKind::kBoundary, "boundary_slot_r", ""},
  };
  targets.stimulus = UpsetKind::kInput;
  targets.stimulus_bits = 16;
  targets.sorted = true;
  return targets;
}

uint64_t write_guard(uint16_t address) {
  return address == reg::kCoefC2 ? kCommitGuard : kWriteGuard;
}

}  // namespace

Bench::Bench(const std::string& name, uint64_t seed, uint64_t max_cycles)
    : random(seed * 13 + 5),
      link(seed * 3 + 1),
      hits(seed * 5 + 2),
      i2c(FV_CLUSTER_I2C_ADDRESS(seed % 8)),
      checker([this](const std::string& text) { error(text); }),
      upsets(
          upset_targets(), seed * 11 + 4, [this](const std::string& text) { error(text); },
          [this](int bit) { link.flip_next(bit); }),
      name_(name),
      max_cycles_(max_cycles),
      stimulus_(seed * 7 + 3) {
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(static_cast<int>(seed & 0x7FFFFFFF) | 1);
  context_->fatalOnError(false);
  // assertions see random state until the first reset has reached every register
  context_->assertOn(false);
  top_ = std::make_unique<Vfv_cluster_top>(context_.get(), "top");
  started_ = std::chrono::steady_clock::now();

  int address_bits = static_cast<int>(seed % 8);
  top_->i_i2c_address = address_bits;
  i2c.set_period(kCyclesPerMicrosecond);

  parser.on_frame = [this](const OutputFrame& frame) { checker.frame(frame); };
  parser.on_error = [this](const std::string& text) { error(text); };

  top_->i_clk = 0;
  top_->i_rst_n = 1;
  top_->i_link_word = kIdleWord;
  top_->i_link_valid = 0;
  top_->i_ready = 1;
  top_->i_scl = 1;
  top_->i_sda = 1;
  top_->eval();

  // A synthesized netlist is flattened and holds none of the test-access arrays, so its build
  // (CTB_NETLIST) skips them. Only tests that flip no stored bit run on it.
#ifndef CTB_NETLIST
  upsets.find_targets();
  check_test_access();
#endif
}

// The arrays of the design note's Test access section must hold the entries it gives, or the
// upset figures would count flips of words that the design never uses.
void Bench::check_test_access() {
  struct Expected {
    UpsetKind kind;
    std::vector<int> words;  // sizes allowed for an array of this kind
    size_t arrays;
  };
  const Expected expected[] = {
      {UpsetKind::kCam, {kCamEntries}, kCamBanks},
      {UpsetKind::kBoundary, {kEventListEntries}, 1},
      {UpsetKind::kSram, {kStoreWords, kPixels}, 2},
  };
  for (const Expected& want : expected) {
    const std::vector<UpsetInjector::Array>& arrays = upsets.arrays(want.kind);
    if (arrays.size() != want.arrays)
      error(std::to_string(arrays.size()) + " arrays of kind " + upset_kind_name(want.kind) +
            ", the design note gives " + std::to_string(want.arrays));
    for (const UpsetInjector::Array& array : arrays) {
      bool allowed = false;
      for (int words : want.words) allowed = allowed || (array.words == words);
      if (!allowed)
        error(array.name + " has " + std::to_string(array.words) +
              " entries, not the design note's");
    }
  }
}

Bench::~Bench() { top_->final(); }

double Bench::seconds() const {
  return std::chrono::duration<double>(std::chrono::steady_clock::now() - started_).count();
}

// The mutant runs set FV_STOP_AT_FIRST_ERROR, so a test that has failed ends there.
void Bench::error(const std::string& text) {
  static const bool stop_at_first = std::getenv("FV_STOP_AT_FIRST_ERROR") != nullptr;
  ++errors_;
  if (on_error) on_error(text);
  if (errors_ <= kMaxReported)
    std::printf("  ERROR %s, cycle %" PRIu64 ": %s\n", name_.c_str(), cycle_, text.c_str());
  else if (errors_ == kMaxReported + 1)
    std::printf("  ERROR %s: further errors not shown\n", name_.c_str());
  if (stop_at_first) throw TestAbort("stopped at the first error");
}

void Bench::tolerate_assertions() {
  tolerate_assertions_ = true;
  context_->errorLimit(1 << 30);
}

// RESET

void Bench::reset(int cycles_low) {
  uint64_t resets = resets_;
  rst_low_ = true;
  for (int index = 0; index < cycles_low || resets_ == resets; ++index) step();
  rst_low_ = false;
  while (rst_sample_[1] == 0) step();
}

void Bench::enter_reset() {
  reset_entered_ = true;
  ++resets_;
  model.reset();
  checker.reset();
  parser.reset();
  i2c.abort();
  pending_writes_.clear();
  level_transfer_ = -1;
  held_valid_ = false;
  reset_output_reported_ = false;
}

// TIME

void Bench::apply_writes() {
  std::vector<I2cMaster::RegisterWrite> later;
  for (const I2cMaster::RegisterWrite& write : pending_writes_) {
    if (write.effect_cycle > cycle_) {
      later.push_back(write);
      continue;
    }
    model.write_register(write.address, write.value);
    quiet_until_ = std::max(quiet_until_, write.effect_cycle + write_guard(write.address) + 1);
  }
  pending_writes_.swap(later);
}

void Bench::step() {
  // The edge is inside the internal reset when i_rst_n was sampled low two edges before it.
  bool edge_in_reset = rst_sample_[1] == 0;
  bool outputs_in_reset = internal_reset_ && ever_reset_;  // the last edge was inside reset
  if (edge_in_reset) ever_reset_ = true;
  bool functional = ever_reset_ && !edge_in_reset;
  if (edge_in_reset && !reset_entered_) enter_reset();
  if (functional) reset_entered_ = false;
  internal_reset_ = edge_in_reset;

  // TRAFFIC
  if (traffic_ && functional) {
    std::uniform_int_distribution<int> draw(0, traffic_spacing_ - 1);
    if (draw(stimulus_) == 0) link.send(next_frame(traffic_setup_));
  }

  // I2C
  if (level_transfer_ >= 0 && i2c.result(level_transfer_).done) {
    const I2cMaster::Transfer& transfer = i2c.result(level_transfer_);
    if (!transfer.failed) {
      store_level_peak_ = std::max(store_level_peak_, transfer.data[0]);
      ++store_level_samples_;
    }
    level_transfer_ = -1;
  }
  if (sample_store_level && functional && level_transfer_ < 0 && !i2c.busy())
    level_transfer_ = i2c.read(reg::kStoreLevel, 1);
  uint8_t scl = 1, sda = 1;
  i2c.drive(scl, sda, cycle_ + 1);
  bool bus = sda && !top_->o_sda_oe;
  top_->i_scl = scl;
  top_->i_sda = bus;
  i2c.advance(bus);

  // REGISTER WRITES
  // No header word 0 and no hit is sent near the cycle in which a write takes effect, where the
  // specification lets the engine use either value.
  for (const I2cMaster::RegisterWrite& write : i2c.take_writes())
    if (functional) pending_writes_.push_back(write);
  uint64_t now = cycle_ + 1;
  uint64_t reach = now + 2 * static_cast<uint64_t>(link.spacing());
  bool quiet = now < quiet_until_;
  for (const I2cMaster::RegisterWrite& write : pending_writes_)
    quiet |= write.effect_cycle <= reach + write_guard(write.address);
  uint16_t next_address = 0;
  uint64_t next_cycles = 0;
  if (functional && i2c.next_write(&next_address, &next_cycles))
    quiet |= now + next_cycles <= reach + write_guard(next_address);
  link.set_quiet(quiet);

  // LINK
  uint16_t word = kIdleWord;
  LinkSlot slot;
  bool valid = link.next(&word, &slot);
  top_->i_link_word = word;
  top_->i_link_valid = valid;

  // READY
  bool ready = true;
  switch (ready_mode_) {
    case ReadyMode::kHigh: break;
    case ReadyMode::kLow: ready = false; break;
    case ReadyMode::kRandom:
      ready = std::uniform_real_distribution<double>(0.0, 1.0)(stimulus_) < kReadyHighRandom;
      break;
    case ReadyMode::kStretches:
      if (ready_low_left_ > 0) {
        --ready_low_left_;
        ready = false;
      } else if (std::uniform_real_distribution<double>(0.0, 1.0)(stimulus_) < kStretchStart) {
        ready_low_left_ = static_cast<int>(stimulus_() % kStretchLongest);
      }
      break;
  }
  top_->i_ready = ready;

  top_->i_rst_n = rst_low_ ? 0 : 1;

  // OUTPUT BEFORE THE EDGE
  top_->i_clk = 0;
  top_->eval();
  bool out_valid = top_->o_valid;
  uint16_t out_word = top_->o_word;
  if (functional && held_valid_ && (!out_valid || out_word != held_word_) && !hold_reported_) {
    error("o_valid or o_word changed before the word was taken: held " + hex(held_word_) +
          ", now valid " + std::to_string(out_valid) + " word " + hex(out_word));
    hold_reported_ = true;
  }
  if (outputs_in_reset && (out_valid || top_->o_sda_oe) && !reset_output_reported_) {
    error("o_valid or o_sda_oe high in reset");
    reset_output_reported_ = true;
  }

  edge();

  // AFTER THE EDGE
  held_valid_ = functional && out_valid && !ready;
  held_word_ = out_word;
  if (functional) {
    apply_writes();
    if (out_valid && ready) parser.word(out_word, cycle_);
    if (valid) {
      if (slot.crc_word) last_crc_cycle_ = cycle_;
      model.input_word(word);
      fvc::Frame frame;
      while (model.pop_frame(&frame)) checker.expect(frame, last_crc_cycle_);
    }
    upsets.cycle();
  }
  if (functional && !context_->assertOn()) context_->assertOn(true);
}

// The falling edge is evaluated with the next cycle's inputs, so a cycle takes two evaluations.
void Bench::edge() {
  context_->timeInc(1);
  top_->i_clk = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle_;
  rst_sample_[1] = rst_sample_[0];
  rst_sample_[0] = top_->i_rst_n;

  if (tolerate_assertions_) assertion_reports_ = context_->errorCount();
  if (context_->gotError() || context_->gotFinish()) {
    error("the design stopped the simulation (assertion or $fatal, message above)");
    throw TestAbort("design assertion");
  }
  if (cycle_ > max_cycles_) {
    error("watchdog: " + std::to_string(max_cycles_) + " cycles used up");
    throw TestAbort("watchdog");
  }
}

void Bench::run(uint64_t cycles) {
  for (uint64_t index = 0; index < cycles; ++index) step();
}

void Bench::drain(uint64_t max_cycles) {
  stop_traffic();
  sample_store_level = false;
  ReadyMode mode = ready_mode_;
  if (mode == ReadyMode::kLow) ready_mode_ = ReadyMode::kHigh;
  for (uint64_t index = 0; index < max_cycles; ++index) {
    if (!link.busy() && !checker.outstanding() && !parser.in_frame() && !i2c.busy()) {
      run(kDrainTail);
      if (!checker.outstanding() && !parser.in_frame()) {
        ready_mode_ = mode;
        return;
      }
    }
    step();
  }
  error("traffic did not drain within " + std::to_string(max_cycles) + " cycles, " +
        std::to_string(checker.outstanding()) + " frames outstanding");
  ready_mode_ = mode;
}

void Bench::finish() {
  drain();
  set_ready(ReadyMode::kHigh);

  // The model's store never fills, so what the engine dropped or truncated is taken from its
  // frames.
  const Tally& tally = checker.tally();
  rules.counter_added[counter::kDropped] = tally.dropped_runs + tally.lost;
  rules.counter_added[counter::kTruncated] = tally.flagged[kFlagTruncated];
  rules.counter_added[counter::kRunOverflows] = tally.lost;
  rules.counter_added[counter::kFramesOut] = -static_cast<int64_t>(tally.lost);
  if (tally.dropped_runs + tally.lost + tally.flagged[kFlagTruncated]) {
    rules.status_added |= sticky::kLoss;
    // hits of dropped events and truncated hits never reach the store
    for (int number : {counter::kOverfull, counter::kCalFallbacks}) {
      uint16_t most = model.read_register(static_cast<uint16_t>(reg::kCounter + number));
      if (!rules.counter_range.count(number)) rules.counter_range[number] = {0, most};
    }
  }
  check_registers();
  int disagree = upsets.disagreeing_registers();
  if (disagree)
    error(std::to_string(disagree) + " triplicated registers with copies that disagree");
#ifndef CTB_NETLIST
  if (upsets.arrays(UpsetKind::kRegister).empty())
    error("no triplicated register copies (copy_r) found below fv_cluster_top");
#endif
  checker.finish();
}

// TRAFFIC

void Bench::start_traffic(const TrafficSetup& setup, int mean_spacing) {
  traffic_ = true;
  traffic_setup_ = setup;
  traffic_spacing_ = mean_spacing;
}

InputFrame Bench::next_frame(const TrafficSetup& setup) {
  int tag = static_cast<int>(stimulus_() % kTagModulus);
  int bcid = static_cast<int>(stimulus_() % 3564);
  InputFrame frame = hits.frame(l1id_, bcid, tag, setup);
  l1id_ = (l1id_ + 1) % kL1idModulus;
  return frame;
}

// REGISTERS

void Bench::wait_i2c(int number) {
  while (!i2c.result(number).done) step();
  const I2cMaster::Transfer& transfer = i2c.result(number);
  if (transfer.failed)
    error("I2C " + std::string(transfer.read ? "read" : "write") + " at " + hex(transfer.address) +
          ": " + transfer.error);
}

void Bench::write(uint16_t address, const std::vector<uint16_t>& values) {
  wait_i2c(i2c.write(address, values));
}

std::vector<uint16_t> Bench::read(uint16_t address, int count) {
  int number = i2c.read(address, count);
  wait_i2c(number);
  std::vector<uint16_t> values = i2c.result(number).data;
  values.resize(count, 0);
  return values;
}

// one transfer per pixel, because the address would run on from COEF_C2 to CLEAR
void Bench::load_coefficients(int pixel, int16_t c0, int16_t c1, int16_t c2) {
  write(reg::kCoefAddress, static_cast<uint16_t>(pixel));
  write(reg::kCoefC0, {static_cast<uint16_t>(c0), static_cast<uint16_t>(c1),
                       static_cast<uint16_t>(c2)});
}

void Bench::check_registers() {
  uint16_t status = read(reg::kStatus);
  std::vector<uint16_t> counters = read(reg::kCounter, kCounters);

  uint16_t want = model.read_register(reg::kStatus) | rules.status_added;
  uint16_t compared = kStatusMask & ~rules.status_ignored;
  if ((status ^ want) & compared)
    error("STATUS: expected " + hex(want & compared) + " (mask " + hex(compared) + "), seen " +
          hex(status & compared));
  if ((status & rules.status_required) != rules.status_required)
    error("STATUS: expected bits " + hex(rules.status_required) + " set, seen " + hex(status));

  for (int number = 0; number < kCounters; ++number) {
    uint16_t seen = counters[number];
    auto rule = rules.counter_range.find(number);
    if (rule != rules.counter_range.end()) {
      if (seen < rule->second.first || seen > rule->second.second)
        error("counter " + std::to_string(number) + ": expected " +
              std::to_string(rule->second.first) + " to " + std::to_string(rule->second.second) +
              ", seen " + std::to_string(seen));
      continue;
    }
    int64_t sum = model.read_register(static_cast<uint16_t>(reg::kCounter + number));
    auto added = rules.counter_added.find(number);
    if (added != rules.counter_added.end()) sum += added->second;
    uint16_t expected = static_cast<uint16_t>(std::clamp<int64_t>(sum, 0, 0xFFFF));
    if (seen != expected)
      error("counter " + std::to_string(number) + ": expected " + std::to_string(expected) +
            ", seen " + std::to_string(seen));
  }
}

// SUMMARY

void Bench::print_summary() const {
  std::printf("  link: %" PRIu64 " frames, %" PRIu64 " words, %" PRIu64 " fill, %" PRIu64
              " link resets, %" PRIu64 " flipped words\n",
              link.frames_sent(), link.words_sent(), link.fill_words(), link.link_resets(),
              link.flipped_words());
  checker.print(stdout);
  const UpsetInjector::Figures& figures = upsets.figures();
  auto injected = [&figures](UpsetKind kind) { return figures.injected[static_cast<int>(kind)]; };
  uint64_t flips = 0;
  for (uint64_t count : figures.injected) flips += count;
  if (flips)
    std::printf("  upsets: %" PRIu64 " register copies, %" PRIu64 " SRAM words, %" PRIu64
                " CAM entries, %" PRIu64 " event list entries, %" PRIu64
                " input words; %" PRIu64 " copy checks\n",
                injected(UpsetKind::kRegister), injected(UpsetKind::kSram),
                injected(UpsetKind::kCam), injected(UpsetKind::kBoundary),
                injected(UpsetKind::kInput), figures.copies_checked);
  if (assertion_reports_)
    std::printf("  design assertions reported and passed over: %" PRIu64 "\n", assertion_reports_);
}

}  // namespace ctb
